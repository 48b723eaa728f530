// Report slot size of each burst profile

module gd_pwr_slot
  import gd_pkg::*;
(
  input  port_cfg_t           port_cfg_i,
  output logic      [WordW:0] slot_words_o[NumProfiles]
);

  localparam int unsigned ReportW = 8;

  // Count the FEC codewords of the report payload, ceil(words / 54) for up to 255 words
  logic [ReportW-1:0] report;
  logic [        2:0] codewords;

  assign report = port_cfg_i.report_words;

  always_comb begin
    codewords = '0;
    for (int c = 0; c < 5; c++) begin
      if (32'(report) > c * FecData) begin
        codewords = codewords + 1'b1;
      end
    end
  end

  // Add the guard, the preamble and the wire words
  for (genvar r = 0; r < NumProfiles; r++) begin : g_profile
    logic [WordW:0] wire_words;

    assign wire_words = (WordW + 1)'(report) +
                        (port_cfg_i.profile[r].fec ? (WordW + 1)'(codewords) * (WordW + 1)'(FecParity) : '0);
    assign slot_words_o[r] = (WordW + 1)'(port_cfg_i.profile[r].guard) +
                             (WordW + 1)'(port_cfg_i.profile[r].preamble) + wire_words;
  end

  // Unused fields
  logic unused_cfg;

  assign unused_cfg = ^{port_cfg_i.rate, port_cfg_i.cycle_len, port_cfg_i.snapshot_offset,
                        port_cfg_i.poll_interval_log2, port_cfg_i.poll_size,
                        port_cfg_i.stale_limit, port_cfg_i.sync_tolerance,
                        port_cfg_i.nominal_period, port_cfg_i.discovery_period,
                        port_cfg_i.window_len, port_cfg_i.window_words};

endmodule
