// Allocator work list and pass pipeline

`include "gd_assert.svh"

module gd_alloc_pass
  import gd_pkg::*;
  import gd_alloc_pkg::*;
#(
  parameter  int unsigned NUM_ALLOCS = 1024,
  localparam int unsigned ListDepth  = NUM_ALLOCS / 2,
  localparam int unsigned ListAddrW  = $clog2(ListDepth)
) (
  input logic clk_i,
  input logic rst_ni,

  // Gather writes
  input logic                  gather_write_i,
  input logic  [ListAddrW-1:0] gather_addr_i,
  input work_t                 gather_entry_i,
  input logic                  gather_hist_i,

  // Pass control
  input pass_e                   mode_i,
  input fill_e                   fill_i,
  input logic  [       BinW-1:0] bin_i,
  input logic                    hist_clear_i,
  input logic                    all_fit_i,
  input logic  [     LevelW-1:0] level_i,
  input logic  [LevelShiftW-1:0] shift_i,
  input logic                    read_i,
  input logic  [  ListAddrW-1:0] read_addr_i,
  input logic                    read_last_i,

  // Histogram reads for the scan
  input  logic                  hist_read_i,
  input  logic [      BinW-1:0] hist_read_bin_i,
  output logic [  BinWantW-1:0] hist_want_o,
  output logic [BinWeightW-1:0] hist_weight_o,

  // Results
  output logic        fill_grant_valid_o,
  output wire_words_t fill_grant_o,
  output weight_t     open_weight_o,
  output logic        rec_valid_o,
  output grant_rec_t  rec_o,
  output logic        rec_last_o,
  output logic        busy_o,
  output logic        hist_busy_o,

  // Spare word request of an open member and its answer
  input  logic  late_clear_i,
  output logic  request_o,
  output rank_e rank_o,
  output logic  late_o,
  input  logic  take_i
);

  // Position and step end carried beside the share
  typedef struct packed {
    logic [ListAddrW-1:0] addr;
    logic                 last;
  } step_t;

  // Record fields carried beside the payload conversion
  typedef struct packed {
    grant_rec_t rec;
    sla_words_t base;
    logic       last;
  } record_side_t;

  // Work list
  logic                         ram_write;
  logic         [ListAddrW-1:0] ram_write_addr;
  work_t                        ram_write_entry;
  work_t                        ram_read_entry;

  // Read stages
  logic                         read1_valid_q;
  step_t                        read1_step_q;
  logic                         read2_valid_q;
  step_t                        read2_step_q;
  work_t                        read2_entry_q;

  // Histogram updates
  logic                         hist_add;
  logic         [     BinW-1:0] hist_bin;
  wire_words_t                  hist_want;
  weight_t                      hist_weight;
  logic                         refine_add;
  logic                         grant_add;

  // Share
  logic                         share_in;
  logic                         share_valid;
  logic                         share_member;
  logic                         share_open;
  wire_words_t                  share_grant;
  credit_t                      share_credit;
  work_t                        share_entry;
  step_t                        share_step;
  logic                         share_busy;
  logic                         write_back;
  work_t                        write_back_entry;

  // Final records
  logic                         final_in;
  wire_words_t                  final_grant;
  record_side_t                 final_side_d;
  logic                         payload_valid;
  logic                         payload_busy;
  wire_words_t                  payload_words;
  record_side_t                 payload_side;
  logic                         rec_valid_q;
  grant_rec_t                   rec_q;
  logic                         rec_last_q;

  // Write the gather items, then the non-assured grants in their place
  assign ram_write       = gather_write_i | write_back;
  assign ram_write_addr  = gather_write_i ? gather_addr_i : share_step.addr;
  assign ram_write_entry = gather_write_i ? gather_entry_i : write_back_entry;

  gd_ram_1r1w #(
    .DEPTH(ListDepth),
    .WIDTH($bits(work_t))
  ) u_list (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .read_i (read_i),
    .raddr_i(read_addr_i),
    .rdata_o(ram_read_entry),
    .write_i(ram_write),
    .waddr_i(ram_write_addr),
    .wdata_i(ram_write_entry)
  );

  // Register the entry after the read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read1_valid_q <= 1'b0;
      read2_valid_q <= 1'b0;
    end else begin
      read1_valid_q <= read_i;
      read2_valid_q <= read1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_i) begin
      read1_step_q <= '{addr: read_addr_i, last: read_last_i};
    end
    if (read1_valid_q) begin
      read2_step_q  <= read1_step_q;
      read2_entry_q <= ram_read_entry;
    end
  end

  // Bin the members of the level bin into sub-bins
  assign refine_add = read2_valid_q & (mode_i == PassRefine) & (read2_entry_q.fill == fill_i) &
                      (read2_entry_q.bin == bin_i);

  // Bin the best-effort wants behind the non-assured grants
  assign grant_add = share_valid & (mode_i == PassGrant) & (share_entry.fill == FillBestEffort);

  always_comb begin
    hist_add    = 1'b0;
    hist_bin    = gather_entry_i.bin;
    hist_want   = gather_entry_i.want;
    hist_weight = gather_entry_i.weight;
    if (gather_hist_i) begin
      hist_add = 1'b1;
    end else if (refine_add) begin
      hist_add    = 1'b1;
      hist_bin    = read2_entry_q.sub_bin;
      hist_want   = read2_entry_q.want;
      hist_weight = read2_entry_q.weight;
    end else if (grant_add) begin
      hist_add    = 1'b1;
      hist_bin    = share_entry.bin;
      hist_want   = share_entry.want;
      hist_weight = share_entry.weight;
    end
  end

  gd_alloc_hist u_hist (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .clear_i      (hist_clear_i),
    .add_valid_i  (hist_add),
    .add_bin_i    (hist_bin),
    .add_want_i   (hist_want),
    .add_weight_i (hist_weight),
    .read_i       (hist_read_i),
    .read_bin_i   (hist_read_bin_i),
    .read_want_o  (hist_want_o),
    .read_weight_o(hist_weight_o),
    .busy_o       (hist_busy_o)
  );

  // Share the level among the members of the fill
  assign share_in = read2_valid_q & ((mode_i == PassOpen) | (mode_i == PassFloor) |
                                     (mode_i == PassGrant) | (mode_i == PassFinal));

  gd_alloc_share #(
    .SIDE_W($bits(step_t))
  ) u_share (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .all_fit_i   (all_fit_i),
    .level_i     (level_i),
    .shift_i     (shift_i),
    .valid_i     (share_in),
    .member_i    (read2_entry_q.fill == fill_i),
    .entry_i     (read2_entry_q),
    .side_i      (read2_step_q),
    .valid_o     (share_valid),
    .member_o    (share_member),
    .open_o      (share_open),
    .grant_o     (share_grant),
    .credit_o    (share_credit),
    .entry_o     (share_entry),
    .side_o      (share_step),
    .busy_o      (share_busy),
    .late_clear_i(late_clear_i),
    .request_o   (request_o),
    .rank_o      (rank_o),
    .late_o      (late_o),
    .take_i      (take_i)
  );

  // Keep each non-assured grant and credit in its entry for the final pass
  assign write_back = share_valid & share_member & (mode_i == PassGrant);

  always_comb begin
    write_back_entry        = share_entry;
    write_back_entry.want   = share_grant;
    write_back_entry.credit = share_credit;
  end

  // Sum the wants of the full members and the weights of the open ones for the second level
  assign fill_grant_valid_o = share_valid & share_member;
  assign fill_grant_o       = ((mode_i == PassOpen) & share_open) ? '0 : share_grant;
  assign open_weight_o      = share_open ? share_entry.weight : '0;

  // Form the record of every work item
  assign final_in           = share_valid & (mode_i == PassFinal);

  always_comb begin
    final_grant              = '0;
    final_side_d             = '0;
    final_side_d.rec.index   = share_entry.index;
    final_side_d.rec.gen     = share_entry.gen;
    final_side_d.rec.onu     = share_entry.onu;
    final_side_d.rec.profile = share_entry.profile;
    final_side_d.rec.credit  = share_entry.credit;
    final_side_d.rec.elig    = elig_e'(share_entry.fill);
    final_side_d.base        = share_entry.base;
    final_side_d.last        = share_step.last;
    if (share_member) begin
      final_grant                   = share_grant;
      final_side_d.rec.credit       = share_credit;
      final_side_d.rec.credit_write = 1'b1;
    end else if (share_entry.fill == FillNonAssured) begin
      final_grant                   = share_entry.want;
      final_side_d.rec.credit_write = 1'b1;
    end
  end

  // Convert the fill grant back to payload words
  gd_alloc_wire #(
    .TO_WIRE(1'b0),
    .SIDE_W ($bits(record_side_t))
  ) u_payload (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(final_in),
    .fec_i  (share_entry.fec),
    .words_i(final_grant),
    .side_i (final_side_d),
    .valid_o(payload_valid),
    .words_o(payload_words),
    .side_o (payload_side),
    .busy_o (payload_busy)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_valid_q <= 1'b0;
    end else begin
      rec_valid_q <= payload_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (payload_valid) begin
      rec_q         <= payload_side.rec;
      rec_q.payload <= WireW'(payload_side.base) + payload_words;
      rec_q.fill    <= payload_words;
      rec_last_q    <= payload_side.last;
    end
  end

  assign rec_valid_o = rec_valid_q;
  assign rec_o = rec_q;
  assign rec_last_o = rec_last_q;
  assign busy_o      = read_i | read1_valid_q | read2_valid_q | share_busy | payload_busy |
                       payload_valid | rec_valid_q | hist_busy_o;

  // The record takes the fill class as the elig code of its alloc
  `GD_ASSERT_PARAM(
    a_fill_codes,
    int'(FillNonAssured) == int'(EligNonAssured) && int'(FillBestEffort) == int'(EligBestEffort))

  // Work list checks
  `GD_ASSERT(a_one_writer, !(gather_write_i && write_back), clk_i, rst_ni)
  `GD_ASSERT(a_no_gather_in_pass, gather_write_i |-> (mode_i == PassIdle), clk_i, rst_ni)
  `GD_ASSERT(a_no_read_of_write, read_i && ram_write |-> (read_addr_i != ram_write_addr), clk_i,
             rst_ni)
  `GD_ASSERT_ONEHOT0(a_one_hist_source, {gather_hist_i, refine_add, grant_add}, clk_i, rst_ni)
  `GD_ASSERT(a_read_in_pass, read_i |-> (mode_i != PassIdle), clk_i, rst_ni)

  // Fill payloads stay within the maximum, so the sum fits the payload width
  `GD_ASSERT(a_payload_width, rec_valid_q |-> (rec_q.payload <= WireW'(SlaW'('1))), clk_i, rst_ni)

endmodule
