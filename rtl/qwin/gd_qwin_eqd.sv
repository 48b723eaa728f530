// Equalization delays and ranging results

`include "gd_assert.svh"

module gd_qwin_eqd
  import gd_pkg::*;
#(
  parameter int unsigned NUM_ONUS = 256
) (
  input  logic clk_i,
  input  logic rst_ni,
  output logic init_done_o,
  input  logic port_on_i,

  // Ranging grant of a placed window
  input logic       mark_valid_i,
  input onu_t       mark_onu_i,
  input rec_frame_t mark_frame_i,

  // Ranging results
  input  rng_result_t rng_i,
  input  logic        rng_valid_i,
  output logic        rng_ready_o,

  // EQD_FIFO
  output eqd_post_t eqd_head_o,
  output logic      eqd_valid_o,
  input  logic      eqd_pop_i,

  output logic evt_posted_o,
  output logic evt_lost_o,
  output logic evt_dropped_o
);

  localparam int unsigned OnuIdxW = $clog2(NUM_ONUS);
  localparam int unsigned EqdDepth = 8;
  localparam int unsigned SumW = EqdW + 2;

  typedef logic [OnuIdxW-1:0] onu_idx_t;

  // Delay word of one ONU
  typedef struct packed {
    eqd_t       eqd;
    logic       ranging;
    rec_frame_t frame;
  } delay_word_t;

  // Operation in the read stage
  typedef struct packed {
    logic                   mark;
    logic                   drop;
    onu_idx_t               onu;
    rec_frame_t             frame;
    logic signed [EqdW-1:0] offset;
  } delay_op_t;

  // Clear the delay RAM after reset
  logic     init_active;
  onu_idx_t init_onu;

  gd_init_sweep #(
    .DEPTH(NUM_ONUS)
  ) u_init (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .active_o(init_active),
    .index_o (init_onu)
  );

  assign init_done_o = ~init_active;

  // Issue a mark ahead of a result. A result for an ONU out of range, or for a port that is
  // off, goes down the pipeline marked as a drop, so that drops leave one a cycle.
  logic      rng_take;
  logic      rng_in_range;
  logic      issue;
  delay_op_t issue_op;

  assign rng_ready_o  = !init_active && !mark_valid_i;
  assign rng_take     = rng_valid_i && rng_ready_o;
  assign rng_in_range = ((32'(rng_i.onu) >> OnuIdxW) == 0);
  assign issue        = mark_valid_i || rng_take;

  always_comb begin
    issue_op        = '0;
    issue_op.mark   = mark_valid_i;
    issue_op.drop   = !mark_valid_i && !(rng_in_range && port_on_i);
    issue_op.onu    = mark_valid_i ? onu_idx_t'(mark_onu_i) : onu_idx_t'(rng_i.onu);
    issue_op.frame  = mark_valid_i ? mark_frame_i : rng_i.frame;
    issue_op.offset = rng_i.offset;
  end

  // Read stage
  logic        op_valid_q;
  delay_op_t   op_q;
  delay_word_t ram_rdata;
  logic        ram_write;
  onu_idx_t    ram_waddr;
  delay_word_t ram_wdata;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_valid_q <= 1'b0;
    end else begin
      op_valid_q <= issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      op_q <= issue_op;
    end
  end

  gd_ram_1r1w #(
    .DEPTH(NUM_ONUS),
    .WIDTH($bits(delay_word_t))
  ) u_delay_ram (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .read_i (issue),
    .raddr_i(issue_op.onu),
    .rdata_o(ram_rdata),
    .write_i(ram_write),
    .waddr_i(ram_waddr),
    .wdata_i(ram_wdata)
  );

  // Take the word written in the cycle of the read from the last write, since the RAM
  // returns the old word then
  logic        last_write_q;
  onu_idx_t    last_onu_q;
  delay_word_t last_word_q;
  delay_word_t word;

  assign word = (last_write_q && last_onu_q == op_q.onu) ? last_word_q : ram_rdata;

  // Apply the result with saturation
  logic signed [SumW-1:0] sum;
  eqd_t                   eqd_new;
  logic                   match;
  logic                   apply;
  delay_word_t            update;

  assign sum   = $signed({2'b00, word.eqd}) + SumW'(op_q.offset);
  assign match = word.ranging && (word.frame == op_q.frame);
  assign apply = op_valid_q && !op_q.mark && !op_q.drop && match;

  always_comb begin
    if (sum < 0) begin
      eqd_new = '0;
    end else if (sum > $signed(SumW'({EqdW{1'b1}}))) begin
      eqd_new = '1;
    end else begin
      eqd_new = eqd_t'(sum);
    end
  end

  always_comb begin
    update = word;
    if (op_q.mark) begin
      update.ranging = 1'b1;
      update.frame   = op_q.frame;
    end else begin
      update.ranging = 1'b0;
      update.eqd     = eqd_new;
    end
  end

  // Write the update, or clear the word during the sweep
  always_comb begin
    ram_write = init_active || (op_valid_q && op_q.mark) || apply;
    ram_waddr = init_active ? init_onu : op_q.onu;
    ram_wdata = init_active ? '0 : update;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_write_q <= 1'b0;
    end else begin
      last_write_q <= ram_write && !init_active;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ram_write) begin
      last_onu_q  <= ram_waddr;
      last_word_q <= ram_wdata;
    end
  end

  // Post the new delay
  logic                               post_ready;
  logic      [$clog2(EqdDepth+1)-1:0] eqd_count;
  eqd_post_t                          eqd_fifo_head;
  eqd_post_t                          post;

  assign post.onu = onu_t'(op_q.onu);
  assign post.eqd = eqd_new;

  gd_fifo #(
    .WIDTH($bits(eqd_post_t)),
    .DEPTH(EqdDepth)
  ) u_eqd_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (apply),
    .in_ready_o (post_ready),
    .in_data_i  (post),
    .out_valid_o(eqd_valid_o),
    .out_ready_i(eqd_pop_i),
    .out_data_o (eqd_fifo_head),
    .count_o    (eqd_count)
  );

  // Show an empty FIFO as zero, since its storage is not cleared
  assign eqd_head_o = eqd_valid_o ? eqd_fifo_head : '0;

  // Events
  assign evt_posted_o  = apply && post_ready;
  assign evt_lost_o    = apply && !post_ready;
  assign evt_dropped_o = op_valid_q && !op_q.mark && !apply;

  // Unused count
  logic unused_count;

  assign unused_count = ^eqd_count;

  // Parameter checks
  `GD_ASSERT_PARAM(a_onus_param,
                   NUM_ONUS >= 4 && NUM_ONUS <= MaxOnus && (NUM_ONUS & (NUM_ONUS - 1)) == 0)

  // Stream and queue checks
  `GD_ASSERT_KNOWN(a_rng_valid_known, rng_valid_i, clk_i, rst_ni)
  `GD_ASSERT_KNOWN_IF(a_rng_known, rng_i, rng_valid_i, clk_i, rst_ni)
  `GD_ASSERT_STABLE_HS(a_rng_stable, rng_valid_i, rng_ready_o, rng_i, clk_i, rst_ni)
  `GD_ASSERT(a_no_take_in_init, init_active |-> !rng_ready_o, clk_i, rst_ni)
  `GD_ASSERT(a_mark_after_init, mark_valid_i |-> !init_active, clk_i, rst_ni)
  `GD_ASSERT(a_mark_in_range, mark_valid_i |-> ((32'(mark_onu_i) >> OnuIdxW) == 0), clk_i, rst_ni)
  `GD_ASSERT(a_pop_valid, eqd_pop_i |-> eqd_valid_o, clk_i, rst_ni)
  `GD_ASSERT(a_write_after_read, ram_write && !init_active |-> op_valid_q, clk_i, rst_ni)
  `GD_ASSERT_ONEHOT0(a_one_event, {evt_posted_o, evt_lost_o, evt_dropped_o}, clk_i, rst_ni)

  // Outcomes
  `GD_COVER(c_post_lost, evt_lost_o, clk_i, rst_ni)
  `GD_COVER(c_forward, op_valid_q && last_write_q && last_onu_q == op_q.onu, clk_i, rst_ni)
  `GD_COVER(c_saturate, apply && (sum < 0 || sum > $signed(SumW'({EqdW{1'b1}}))), clk_i, rst_ni)

endmodule
