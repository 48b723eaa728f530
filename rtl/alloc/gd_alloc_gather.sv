// Allocator gather pass

`include "gd_assert.svh"

module gd_alloc_gather
  import gd_pkg::*;
  import gd_alloc_pkg::*;
#(
  parameter  int unsigned NUM_ONUS   = 256,
  parameter  int unsigned NUM_ALLOCS = 1024,
  localparam int unsigned ListDepth  = NUM_ALLOCS / 2,
  localparam int unsigned ListAddrW  = $clog2(ListDepth),
  localparam int unsigned ListCountW = $clog2(ListDepth + 1)
) (
  input  logic                                             clk_i,
  input  logic                                             rst_ni,
  input  logic                                             clear_i,
  input  logic         [               7:0]                poll_size_i,
  input  logic         [   NumProfiles-1:0]                fec_i,
  input  logic         [   NumProfiles-1:0][          8:0] overhead_i,
  input  logic         [               1:0]                item_valid_i,
  input  gather_item_t [               1:0]                item_i,
  output logic         [               1:0]                write_valid_o,
  output logic         [               1:0][ListAddrW-1:0] write_addr_o,
  output work_t        [               1:0]                write_entry_o,
  output logic         [               1:0]                hist_valid_o,
  output logic         [    ListCountW-1:0]                count_o      [2],
  output logic         [GuaranteedSumW-1:0]                guaranteed_o,
  output logic         [  OverheadSumW-1:0]                overhead_o,
  output logic         [      WantSumW-1:0]                na_want_o,
  output logic         [    WeightSumW-1:0]                na_weight_o,
  output logic         [      WantSumW-1:0]                be_want_o,
  output logic         [    WeightSumW-1:0]                be_weight_o,
  output logic         [               1:0]                busy_o
);

  localparam int unsigned OnuIdxW = $clog2(NUM_ONUS);

  logic        [           1:0]              lane_valid;
  logic        [           1:0]              lane_work;
  work_t       [           1:0]              lane_entry;
  wire_words_t [           1:0]              lane_guaranteed;
  logic        [           1:0]              lane_busy;
  logic        [           1:0]              stored;
  logic        [           1:0]              na_member;
  logic        [           1:0]              be_member;
  logic        [ListCountW-1:0]              count_q         [2];
  logic        [  NUM_ONUS-1:0]              onu_seen_q;
  logic        [   OnuIdxW-1:0]              onu_idx         [2];
  logic        [           1:0]              onu_new;
  logic        [           1:0][        8:0] onu_overhead;
  logic        [           1:0][  WireW-1:0] lane_want;
  logic        [           1:0][WeightW-1:0] lane_weight;
  logic        [           5:0]              sum_busy;

  // Item pipelines, lane h feeds pipeline h
  for (genvar h = 0; h < 2; h++) begin : g_lane
    gd_alloc_item u_item (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .valid_i     (item_valid_i[h]),
      .item_i      (item_i[h]),
      .poll_size_i (poll_size_i),
      .fec_i       (fec_i),
      .valid_o     (lane_valid[h]),
      .work_o      (lane_work[h]),
      .entry_o     (lane_entry[h]),
      .guaranteed_o(lane_guaranteed[h]),
      .busy_o      (lane_busy[h])
    );

    assign stored[h]      = lane_valid[h] & lane_work[h];
    assign na_member[h]   = stored[h] & (lane_entry[h].fill == FillNonAssured);
    assign be_member[h]   = stored[h] & (lane_entry[h].fill == FillBestEffort);
    assign lane_want[h]   = lane_entry[h].want;
    assign lane_weight[h] = lane_entry[h].weight;
    assign onu_idx[h]     = OnuIdxW'(lane_entry[h].onu);

    // Append work items to the work list in arrival order
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q[h] <= '0;
      end else if (clear_i) begin
        count_q[h] <= '0;
      end else if (stored[h]) begin
        count_q[h] <= count_q[h] + 1'b1;
      end
    end

    assign write_valid_o[h] = stored[h];
    assign write_addr_o[h]  = ListAddrW'(count_q[h]);
    assign write_entry_o[h] = lane_entry[h];
    assign hist_valid_o[h]  = na_member[h];
    assign count_o[h]       = count_q[h];
  end

  // Count each ONU of the job once, also when both lanes carry it in one cycle
  assign onu_new[0] = stored[0] & ~onu_seen_q[onu_idx[0]];
  assign onu_new[1] = stored[1] & ~onu_seen_q[onu_idx[1]] &
                      ~(stored[0] & (onu_idx[0] == onu_idx[1]));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      onu_seen_q <= '0;
    end else if (clear_i) begin
      onu_seen_q <= '0;
    end else begin
      for (int unsigned h = 0; h < 2; h++) begin
        if (stored[h]) begin
          onu_seen_q[onu_idx[h]] <= 1'b1;
        end
      end
    end
  end

  for (genvar h = 0; h < 2; h++) begin : g_overhead
    assign onu_overhead[h] = (32'(lane_entry[h].profile) < NumProfiles) ?
                             overhead_i[lane_entry[h].profile] : '0;
  end

  // Job sums
  gd_alloc_acc #(
    .IN_W (WireW),
    .SUM_W(GuaranteedSumW),
    .LOW_W(WireW + 3)
  ) u_guaranteed (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .clear_i(clear_i),
    .valid_i(stored),
    .value_i(lane_guaranteed),
    .sum_o  (guaranteed_o),
    .busy_o (sum_busy[0])
  );

  gd_alloc_acc #(
    .IN_W (9),
    .SUM_W(OverheadSumW),
    .LOW_W(OverheadSumW)
  ) u_overhead (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .clear_i(clear_i),
    .valid_i(onu_new),
    .value_i(onu_overhead),
    .sum_o  (overhead_o),
    .busy_o (sum_busy[1])
  );

  gd_alloc_acc #(
    .IN_W (WireW),
    .SUM_W(WantSumW),
    .LOW_W(WireW + 3)
  ) u_na_want (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .clear_i(clear_i),
    .valid_i(na_member),
    .value_i(lane_want),
    .sum_o  (na_want_o),
    .busy_o (sum_busy[2])
  );

  gd_alloc_acc #(
    .IN_W (WireW),
    .SUM_W(WantSumW),
    .LOW_W(WireW + 3)
  ) u_be_want (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .clear_i(clear_i),
    .valid_i(be_member),
    .value_i(lane_want),
    .sum_o  (be_want_o),
    .busy_o (sum_busy[3])
  );

  // Weight sums
  gd_alloc_acc #(
    .IN_W (WeightW),
    .SUM_W(WeightSumW),
    .LOW_W(WeightSumW)
  ) u_na_weight (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .clear_i(clear_i),
    .valid_i(na_member),
    .value_i(lane_weight),
    .sum_o  (na_weight_o),
    .busy_o (sum_busy[4])
  );

  gd_alloc_acc #(
    .IN_W (WeightW),
    .SUM_W(WeightSumW),
    .LOW_W(WeightSumW)
  ) u_be_weight (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .clear_i(clear_i),
    .valid_i(be_member),
    .value_i(lane_weight),
    .sum_o  (be_weight_o),
    .busy_o (sum_busy[5])
  );

  assign busy_o = lane_busy | {2{|sum_busy}};

  // Parameter checks
  `GD_ASSERT_PARAM(a_onus_param, NUM_ONUS >= 4 && NUM_ONUS <= MaxOnus)
  `GD_ASSERT_PARAM(a_allocs_param, NUM_ALLOCS >= 8 && NUM_ALLOCS <= MaxAllocs)
  `GD_ASSERT_PARAM(a_guaranteed_width,
                   64'(MaxAllocs) * GuaranteedItemMax < (64'd1 << GuaranteedSumW))
  `GD_ASSERT_PARAM(a_want_width, 64'(MaxAllocs) * WantMax < (64'd1 << WantSumW))
  `GD_ASSERT_PARAM(a_weight_width, 64'(MaxAllocs) * 255 < (64'd1 << WeightSumW))
  `GD_ASSERT_PARAM(a_overhead_width, 64'(MaxOnus) * 510 < (64'd1 << OverheadSumW))

  // Work list checks
  for (genvar h = 0; h < 2; h++) begin : g_check
    `GD_ASSERT(a_list_room, stored[h] |-> (32'(count_q[h]) < ListDepth), clk_i, rst_ni)
    `GD_ASSERT(a_lane_parity, stored[h] |-> (lane_entry[h].index[0] == 1'(h)), clk_i, rst_ni)
    `GD_ASSERT(a_onu_range, stored[h] |-> (32'(lane_entry[h].onu) < NUM_ONUS), clk_i, rst_ni)
    `GD_ASSERT(a_index_range, stored[h] |-> (32'(lane_entry[h].index) < NUM_ALLOCS), clk_i, rst_ni)
  end
  `GD_ASSERT(a_no_clear_in_flight, clear_i |-> !(|lane_busy), clk_i, rst_ni)

endmodule
