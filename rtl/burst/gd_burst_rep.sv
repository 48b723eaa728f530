// Report grants of a map

`include "gd_assert.svh"

module gd_burst_rep
  import gd_pkg::*;
  import gd_burst_pkg::*;
#(
  parameter  int unsigned NUM_ONUS = 256,
  localparam int unsigned OnuIdxW  = $clog2(NUM_ONUS)
) (
  input logic clk_i,
  input logic rst_ni,

  // Map settings
  input profile_t [NumProfiles-1:0] profiles_i,
  input logic     [            7:0] report_words_i,
  input words_t                     dyn_start_i,

  // ONU that gets no report grant in this map
  input logic skip_valid_i,
  input onu_t skip_onu_i,

  // Start of a map, and the wire size of a report ready
  input  logic start_i,
  output logic ready_o,

  // Report list of the map, with the room that the extra slots may take
  input  logic       open_i,
  input  wire_calc_t limit_i,
  input  rep_grant_t rep_grant_i,
  input  logic       rep_grant_valid_i,
  output logic       rep_grant_ready_o,
  output logic       done_o,

  // Kept report grants, planned ones first, and the words of the extra slots
  output logic       [OnuIdxW:0] count_o,
  output logic       [OnuIdxW:0] planned_o,
  output wire_calc_t             extra_words_o,

  // Report grants in map order, planned then extra, one cycle after each read
  input  logic        read_i,
  output logic        read_valid_o,
  output grant_desc_t grant_o
);

  localparam int unsigned SumW = WireCalcW + 1;

  // Report slot as kept until the map is sent
  typedef struct packed {
    profile_idx_t profile;
    tag_t         tag;
    onu_t         onu;
    words_t       start;
  } slot_t;

  logic                     wire_busy_q;
  logic                     wire_have_q;
  wire_calc_t               report_wire_q;
  logic                     done_q;
  logic                     fit_q;
  logic       [  OnuIdxW:0] planned_q;
  logic       [  OnuIdxW:0] extra_q;
  wire_calc_t               words_q;
  logic       [  OnuIdxW:0] read_idx_q;
  logic                     read_valid_q;
  logic                     seen_q;
  onu_t                     last_onu_q;

  logic                     wire_done;
  wire_calc_t               wire_result;
  logic                     wire_tag;
  logic                     take;
  logic                     keep;
  profile_t                 prof;
  wire_calc_t               slot_words;
  logic       [   SumW-1:0] slot_end;
  logic                     extra_fits;
  logic                     write;
  logic       [OnuIdxW-1:0] write_addr;
  slot_t                    write_slot;
  logic       [OnuIdxW-1:0] read_addr;
  slot_t                    read_slot;

  // Size a report on the wire with FEC once per map
  gd_burst_wire #(
    .TAG_W(1)
  ) u_report_wire (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .valid_i  (start_i),
    .payload_i(1'b1),
    .fec_i    (1'b1),
    .value_i  (wire_words_t'(report_words_i)),
    .tag_i    (1'b0),
    .valid_o  (wire_done),
    .value_o  (wire_result),
    .tag_o    (wire_tag)
  );

  assign ready_o = wire_have_q;

  // Slot of the beat's ONU, overhead and report on the wire
  assign take = open_i && rep_grant_valid_i && !done_q;
  assign rep_grant_ready_o = open_i && !done_q;
  assign keep = !rep_grant_i.last && !(skip_valid_i && (rep_grant_i.onu == skip_onu_i));
  assign prof = profile_of(profiles_i, rep_grant_i.profile);
  assign slot_words        = wire_calc_t'(prof.guard) + wire_calc_t'(prof.preamble) +
                             (prof.fec ? report_wire_q : wire_calc_t'(report_words_i));
  assign slot_end = SumW'(words_q) + SumW'(slot_words);
  assign extra_fits = fit_q && (slot_end <= SumW'(limit_i));

  // Keep planned slots from the bottom of the RAM and extra slots from the top
  always_comb begin
    write = take && keep && (rep_grant_i.planned || extra_fits);
    write_addr         = rep_grant_i.planned ? planned_q[OnuIdxW-1:0] :
                         OnuIdxW'(NUM_ONUS - 1) - extra_q[OnuIdxW-1:0];
    write_slot.profile = rep_grant_i.profile;
    write_slot.tag = rep_grant_i.tag;
    write_slot.onu = rep_grant_i.onu;
    write_slot.start   = rep_grant_i.planned ? rep_grant_i.start :
                         dyn_start_i + words_t'(words_q) + words_t'(prof.guard) +
                         words_t'(prof.preamble);
  end

  // Read the planned slots upward, then the extra slots downward
  assign read_addr = (read_idx_q < planned_q) ? read_idx_q[OnuIdxW-1:0] :
                     OnuIdxW'(NUM_ONUS - 1) - OnuIdxW'(read_idx_q - planned_q);

  gd_ram_1r1w #(
    .DEPTH    (NUM_ONUS),
    .WIDTH    ($bits(slot_t)),
    .HOLD_DATA(1'b0)
  ) u_slots (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .read_i (read_i),
    .raddr_i(read_addr),
    .rdata_o(read_slot),
    .write_i(write),
    .waddr_i(write_addr),
    .wdata_i(write_slot)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wire_busy_q   <= 1'b0;
      wire_have_q   <= 1'b0;
      report_wire_q <= '0;
      done_q        <= 1'b0;
      fit_q         <= 1'b1;
      planned_q     <= '0;
      extra_q       <= '0;
      words_q       <= '0;
      read_idx_q    <= '0;
      read_valid_q  <= 1'b0;
      seen_q        <= 1'b0;
      last_onu_q    <= '0;
    end else begin
      read_valid_q <= read_i;
      if (read_i) begin
        read_idx_q <= read_idx_q + 1'b1;
      end
      if (start_i) begin
        wire_busy_q <= 1'b1;
        wire_have_q <= 1'b0;
        done_q      <= 1'b0;
        fit_q       <= 1'b1;
        planned_q   <= '0;
        extra_q     <= '0;
        words_q     <= '0;
        read_idx_q  <= '0;
        seen_q      <= 1'b0;
      end
      if (wire_done) begin
        wire_busy_q   <= 1'b0;
        wire_have_q   <= 1'b1;
        report_wire_q <= wire_result;
      end

      // Take extra slots in ONU order until the first that does not fit. The ranged ONU's
      // beat is dropped, and its planned slot stays empty.
      if (take) begin
        if (rep_grant_i.last) begin
          done_q <= 1'b1;
        end else if (keep) begin
          seen_q     <= 1'b1;
          last_onu_q <= rep_grant_i.onu;
          if (rep_grant_i.planned) begin
            planned_q <= planned_q + 1'b1;
          end else if (extra_fits) begin
            extra_q <= extra_q + 1'b1;
            words_q <= wire_calc_t'(slot_end);
          end else begin
            fit_q <= 1'b0;
          end
        end
      end
    end
  end

  assign done_o = done_q;
  assign count_o = planned_q + extra_q;
  assign planned_o = planned_q;
  assign extra_words_o = words_q;
  assign read_valid_o = read_valid_q;
  assign grant_o = grant_of(
    GrantReport,
    read_slot.profile,
    1'b1,
    read_slot.tag,
    read_slot.onu,
    read_slot.start,
    words_t'(report_words_i)
  );

  logic unused_wire;
  assign unused_wire = ^{wire_tag, wire_busy_q};

  // List checks
  `GD_ASSERT_STABLE_HS(a_rep_stable, rep_grant_valid_i, rep_grant_ready_o, rep_grant_i, clk_i,
                       rst_ni)
  `GD_ASSERT_KNOWN(a_rep_valid_known, rep_grant_valid_i, clk_i, rst_ni)
  `GD_ASSERT(a_rep_ready, open_i |-> wire_have_q, clk_i, rst_ni)
  `GD_ASSERT(a_rep_onu_range, (take && !rep_grant_i.last) |-> (32'(rep_grant_i.onu) < NUM_ONUS),
             clk_i, rst_ni)
  `GD_ASSERT(a_rep_ascending,
             (take && !rep_grant_i.last && seen_q) |-> (rep_grant_i.onu > last_onu_q), clk_i,
             rst_ni)
  `GD_ASSERT(a_rep_words, (take && !rep_grant_i.last) |-> (report_words_i != '0), clk_i, rst_ni)
  `GD_ASSERT(a_rep_profile,
             (take && !rep_grant_i.last) |-> (32'(rep_grant_i.profile) < NumProfiles), clk_i,
             rst_ni)
  `GD_ASSERT(
    a_planned_inside,
    (take && !rep_grant_i.last && rep_grant_i.planned) |-> (rep_grant_i.start < dyn_start_i),
    clk_i, rst_ni)
  `GD_ASSERT(a_slot_bound, 32'(planned_q) + 32'(extra_q) <= NUM_ONUS, clk_i, rst_ni)
  `GD_ASSERT(a_read_bound, read_i |-> (read_idx_q < count_o), clk_i, rst_ni)
  `GD_ASSERT(a_wire_once, start_i |-> !wire_busy_q, clk_i, rst_ni)

endmodule
