// Report list of one map

`include "gd_assert.svh"

module gd_pwr_rep
  import gd_pkg::*;
#(
  parameter int unsigned NUM_ONUS   = 256,
  parameter int unsigned NUM_ALLOCS = 1024
) (
  input logic                     clk_i,
  input logic                     rst_ni,
  input port_cfg_t                port_cfg_i,
  input logic                     start_i,
  input logic      [NUM_ONUS-1:0] plan_i,
  input words_t                   region_start_i,
  input logic      [NUM_ONUS-1:0] aware_i,
  input logic      [NUM_ONUS-1:0] woken_i,
  input logic      [NUM_ONUS-1:0] onu_burst_i,
  input logic      [     WordW:0] slot_words_i  [NumProfiles],

  // Entry RAM reads
  output logic                              entry_read_o,
  output logic       [$clog2(NUM_ONUS)-1:0] entry_raddr_o,
  input  onu_entry_t                        entry_rdata_i,

  // Report grants
  output rep_grant_t rep_grant_o,
  output logic       rep_grant_valid_o,
  input  logic       rep_grant_ready_i,

  // Generation reads
  output alloc_idx_t gen_req_index_o,
  output logic       gen_req_valid_o,
  input  logic       gen_req_ready_i,
  input  gen_t       gen_rsp_gen_i,
  input  logic       gen_rsp_valid_i
);

  localparam int unsigned OnuIdxW = $clog2(NUM_ONUS);
  localparam int unsigned Depth = 4;
  localparam int unsigned FifoCountW = $clog2(Depth + 1);

  // Report grant that waits for its generation
  typedef struct packed {
    logic         planned;
    profile_idx_t profile;
    alloc_idx_t   alloc;
    onu_t         onu;
    words_t       start;
  } rep_item_t;

  // List state
  logic                       busy_q;
  logic                       last_sent_q;
  logic      [  NUM_ONUS-1:0] need_q;
  logic      [  NUM_ONUS-1:0] plan_q;
  words_t                     pos_q;

  // Walk the planned and the needed ONUs in ascending order
  logic                       pick_valid;
  logic      [   OnuIdxW-1:0] pick_onu;
  logic                       pick_take;
  logic                       look_valid_q;
  logic      [   OnuIdxW-1:0] look_onu_q;
  logic      [FifoCountW-1:0] item_count;
  logic                       item_push;
  logic                       item_ready;
  logic                       out_ready;
  logic                       item_valid;
  logic                       item_pop;
  rep_item_t                  item_in;
  rep_item_t                  item;

  gd_pwr_pick #(
    .NUM_ONUS(NUM_ONUS)
  ) u_pick (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .load_i (start_i),
    .bits_i ((port_cfg_i.report_words != '0) ? (plan_i | aware_i | (woken_i & ~onu_burst_i)) : '0),
    .take_i (pick_take),
    .valid_o(pick_valid),
    .onu_o  (pick_onu)
  );

  assign pick_take     = busy_q && pick_valid && (32'(item_count) + 32'(look_valid_q) < Depth);
  assign entry_read_o  = pick_take;
  assign entry_raddr_o = pick_onu;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      look_valid_q <= 1'b0;
      look_onu_q   <= '0;
    end else begin
      look_valid_q <= pick_take;
      if (pick_take) begin
        look_onu_q <= pick_onu;
      end
    end
  end

  // Place the planned slots and keep the ONUs that get a report grant
  logic [WordW:0] slot;
  logic [WordW:0] overhead;
  logic           look_plan;
  logic           look_need;

  assign slot = slot_words_i[entry_rdata_i.profile];
  assign overhead  = (WordW + 1)'(port_cfg_i.profile[entry_rdata_i.profile].guard) +
                     (WordW + 1)'(port_cfg_i.profile[entry_rdata_i.profile].preamble);
  assign look_plan = plan_q[look_onu_q];
  assign look_need = need_q[look_onu_q];
  assign item_push = look_valid_q && look_need;

  always_comb begin
    item_in.planned = look_plan;
    item_in.profile = entry_rdata_i.profile;
    item_in.alloc   = entry_rdata_i.report_alloc;
    item_in.onu     = onu_t'(look_onu_q);
    item_in.start   = look_plan ? words_t'((WordW + 1)'(pos_q) + overhead) : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      need_q <= '0;
      plan_q <= '0;
      pos_q  <= '0;
    end else begin
      if (start_i) begin
        busy_q <= 1'b1;
        need_q <= aware_i | (woken_i & ~onu_burst_i);
        plan_q <= plan_i;
        pos_q  <= region_start_i;
      end else if (last_sent_q) begin
        busy_q <= 1'b0;
      end
      if (look_valid_q && look_plan) begin
        pos_q <= words_t'((WordW + 1)'(pos_q) + slot);
      end
    end
  end

  gd_fifo #(
    .WIDTH($bits(rep_item_t)),
    .DEPTH(Depth)
  ) u_items (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (item_push),
    .in_ready_o (item_ready),
    .in_data_i  (item_in),
    .out_valid_o(item_valid),
    .out_ready_i(item_pop),
    .out_data_o (item),
    .count_o    (item_count)
  );

  // Read the generation of each report alloc, one read in flight
  logic                        wait_q;
  rep_item_t                   wait_item_q;
  logic       [FifoCountW-1:0] out_count;
  logic                        out_push;
  rep_grant_t                  out_in;
  logic                        list_empty;

  assign gen_req_valid_o = item_valid && (32'(out_count) + 32'(wait_q) < Depth);
  assign gen_req_index_o = item.alloc;
  assign item_pop        = gen_req_valid_o && gen_req_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= 1'b0;
    end else begin
      wait_q <= item_pop || (wait_q && !gen_rsp_valid_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (item_pop) begin
      wait_item_q <= item;
    end
  end

  // Close the list with a last beat once every grant is out of the walk
  assign list_empty = busy_q && !start_i && !last_sent_q && !pick_valid && !look_valid_q &&
                      !item_valid && !wait_q && !gen_rsp_valid_i;

  always_comb begin
    out_in = '0;
    if (wait_q && gen_rsp_valid_i) begin
      out_in.planned   = wait_item_q.planned;
      out_in.profile   = wait_item_q.profile;
      out_in.tag.gen   = gen_rsp_gen_i;
      out_in.tag.index = wait_item_q.alloc;
      out_in.onu       = wait_item_q.onu;
      out_in.start     = wait_item_q.start;
    end else begin
      out_in.last = 1'b1;
    end
  end

  assign out_push = (wait_q && gen_rsp_valid_i) || (list_empty && (32'(out_count) < Depth));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_sent_q <= 1'b0;
    end else begin
      last_sent_q <= out_push && out_in.last;
    end
  end

  gd_fifo #(
    .WIDTH($bits(rep_grant_t)),
    .DEPTH(Depth)
  ) u_out (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (out_push),
    .in_ready_o (out_ready),
    .in_data_i  (out_in),
    .out_valid_o(rep_grant_valid_o),
    .out_ready_i(rep_grant_ready_i),
    .out_data_o (rep_grant_o),
    .count_o    (out_count)
  );

  // Unused fields
  logic unused_entry;

  assign unused_entry = ^{entry_rdata_i.valid, entry_rdata_i.calendar, entry_rdata_i.doze_frames,
                          entry_rdata_i.sleep_frames, entry_rdata_i.aware_frames,
                          port_cfg_i.rate, port_cfg_i.cycle_len, port_cfg_i.snapshot_offset,
                          port_cfg_i.poll_interval_log2, port_cfg_i.poll_size,
                          port_cfg_i.stale_limit, port_cfg_i.sync_tolerance,
                          port_cfg_i.nominal_period, port_cfg_i.discovery_period,
                          port_cfg_i.window_len, port_cfg_i.window_words};

  // List checks
  `GD_ASSERT(a_start_idle, start_i |-> !busy_q, clk_i, rst_ni)
  `GD_ASSERT(a_item_room, item_push |-> item_ready, clk_i, rst_ni)
  `GD_ASSERT(a_out_room, out_push |-> out_ready, clk_i, rst_ni)
  `GD_ASSERT(a_rsp_expected, gen_rsp_valid_i |-> wait_q, clk_i, rst_ni)
  `GD_ASSERT(a_alloc_range, gen_req_valid_o |-> (32'(gen_req_index_o) < NUM_ALLOCS), clk_i, rst_ni)
  `GD_ASSERT_STABLE_HS(a_gen_stable, gen_req_valid_o, gen_req_ready_i, gen_req_index_o, clk_i,
                       rst_ni)
  `GD_ASSERT_STABLE_HS(a_rep_stable, rep_grant_valid_o, rep_grant_ready_i, rep_grant_o, clk_i,
                       rst_ni)
  `GD_ASSERT(a_one_in_flight, item_pop |-> !wait_q || gen_rsp_valid_i, clk_i, rst_ni)
  `GD_ASSERT(a_last_alone, last_sent_q |-> !look_valid_q && !item_valid && !wait_q, clk_i, rst_ni)

endmodule
