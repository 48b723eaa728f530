// Burst builder per-ONU record lists

`include "gd_assert.svh"

module gd_burst_link
  import gd_pkg::*;
  import gd_burst_pkg::*;
#(
  parameter int unsigned NUM_ONUS = 256,
  parameter int unsigned NUM_ALLOCS = 1024,
  localparam int unsigned OnuIdxW = $clog2(NUM_ONUS)
) (
  input logic clk_i,
  input logic rst_ni,

  // Job of the cycle being received, and its rotation start
  input  logic               job_open_i,
  input  logic               job_drop_i,
  input  logic [OnuIdxW-1:0] rotation_i,
  output logic               job_received_o,

  // Grant records from the allocator
  input  grant_rec_t [1:0] grant_rec_i,
  input  logic       [1:0] grant_rec_valid_i,
  output logic             grant_rec_ready_o,
  input  logic             grant_job_last_i,

  // Walk to the packer
  output logic       item_valid_o,
  input  logic       item_ready_i,
  output walk_item_t item_o
);

  localparam int unsigned Slots = NUM_ALLOCS / 2;
  localparam int unsigned SlotW = $clog2(Slots);
  localparam int unsigned GroupW = (NUM_ONUS < 16) ? NUM_ONUS : 16;
  localparam int unsigned Groups = NUM_ONUS / GroupW;
  localparam int unsigned GroupIdxW = (Groups > 1) ? $clog2(Groups) : 1;
  localparam int unsigned BitIdxW = $clog2(GroupW);

  typedef enum logic [2:0] {
    StRecv,
    StDrain,
    StFind,
    StEnds,
    StMerge,
    StIdleList,
    StFinal
  } walk_state_e;

  walk_state_e                               state_q;
  walk_state_e                               state_d;

  // Lane interfaces
  logic        [          1:0]               add_valid;
  logic        [          1:0]               add_idle;
  logic        [          1:0][ OnuIdxW-1:0] add_list;
  lane_rec_t   [          1:0]               add_rec;
  logic        [          1:0]               lane_busy;
  logic                                      clear;
  logic                                      list_read;
  logic        [  OnuIdxW-1:0]               list_onu;
  logic        [          1:0][   SlotW-1:0] list_head;
  logic        [          1:0][   SlotW-1:0] list_tail;
  logic        [          1:0]               rec_read;
  logic        [          1:0][   SlotW-1:0] rec_addr;
  lane_rec_t   [          1:0]               rec;
  logic        [          1:0][   SlotW-1:0] rec_next;
  logic        [          1:0][NUM_ONUS-1:0] onu_busy;
  logic                                      visit;
  logic        [          1:0]               idle_busy;
  logic        [          1:0][   SlotW-1:0] idle_head;
  logic        [          1:0][   SlotW-1:0] idle_tail;

  // Arrival
  logic                                      beat_valid;
  logic                                      beat_take;
  logic        [   AllocW-1:0]               seq_q;
  logic        [          1:0]               keep;

  // Walk
  logic        [ NUM_ONUS-1:0]               onu_any;
  logic        [   Groups-1:0]               group_any;
  logic        [GroupIdxW-1:0]               group_pick;
  logic        [   GroupW-1:0]               group_bits;
  logic        [  BitIdxW-1:0]               bit_pick;
  logic        [  OnuIdxW-1:0]               onu_pick;
  logic        [  OnuIdxW-1:0]               list_q;
  logic        [  OnuIdxW-1:0]               list_d;
  logic                                      ahead_q;
  logic                                      ahead_d;
  logic        [  OnuIdxW-1:0]               ahead_list_q;
  logic        [          1:0]               ahead_active_q;
  logic                                      ahead_read;
  logic        [  OnuIdxW-1:0]               walk_onu;
  logic                                      idle_mode_q;
  logic                                      idle_mode_d;
  logic        [          1:0]               active_q;
  logic        [          1:0]               active_d;
  logic        [          1:0][   SlotW-1:0] addr_q;
  logic        [          1:0][   SlotW-1:0] addr_d;
  logic        [          1:0][   SlotW-1:0] tail_q;
  logic        [          1:0][   SlotW-1:0] tail_d;
  logic                                      lane_pick;
  logic                                      at_tail;
  logic                                      list_last;
  lane_rec_t                                 pick_rec;

  // Lowest set bit of a group
  function automatic logic [BitIdxW-1:0] first_bit(logic [GroupW-1:0] bits);
    logic [BitIdxW-1:0] idx;
    idx = '0;
    for (int i = GroupW - 1; i >= 0; i--) begin
      if (bits[i]) begin
        idx = BitIdxW'(i);
      end
    end
    return idx;
  endfunction

  function automatic logic [GroupIdxW-1:0] first_group(logic [Groups-1:0] bits);
    logic [GroupIdxW-1:0] idx;
    idx = '0;
    for (int i = Groups - 1; i >= 0; i--) begin
      if (bits[i]) begin
        idx = GroupIdxW'(i);
      end
    end
    return idx;
  endfunction

  // Accept whole beats, the job's last beat may carry no record
  assign beat_valid        = |grant_rec_valid_i | grant_job_last_i;
  assign grant_rec_ready_o = (state_q == StRecv) & (job_open_i | job_drop_i);
  assign beat_take         = beat_valid & grant_rec_ready_o;

  // Sort each record into its ONU's list, or into the idle list when it has no payload
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      keep[b]                 = (grant_rec_i[b].payload != '0) | grant_rec_i[b].credit_write;
      add_valid[b]            = beat_take & job_open_i & grant_rec_valid_i[b] & keep[b];
      add_idle[b]             = (grant_rec_i[b].payload == '0);
      add_list[b]             = OnuIdxW'(grant_rec_i[b].onu) - rotation_i;
      add_rec[b].tag          = '{gen: grant_rec_i[b].gen, index: grant_rec_i[b].index};
      add_rec[b].profile      = grant_rec_i[b].profile;
      add_rec[b].payload      = grant_rec_i[b].payload;
      add_rec[b].fill         = grant_rec_i[b].fill;
      add_rec[b].elig         = grant_rec_i[b].elig;
      add_rec[b].credit       = grant_rec_i[b].credit;
      add_rec[b].credit_write = grant_rec_i[b].credit_write;
    end
    add_rec[0].seq = seq_q;
    add_rec[1].seq = seq_q + AllocW'(add_valid[0]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q <= '0;
    end else if (clear) begin
      seq_q <= '0;
    end else begin
      seq_q <= seq_q + AllocW'(add_valid[0]) + AllocW'(add_valid[1]);
    end
  end

  // Two-level search for the next ONU in rotation order
  assign onu_any = onu_busy[0] | onu_busy[1];

  always_comb begin
    for (int g = 0; g < Groups; g++) begin
      group_any[g] = |onu_any[g*GroupW+:GroupW];
    end
    group_pick = first_group(group_any);
    group_bits = onu_any[32'(group_pick)*GroupW+:GroupW];
    bit_pick   = first_bit(group_bits);
  end

  if (Groups > 1) begin : g_groups
    assign onu_pick = {group_pick, bit_pick};
  end else begin : g_one_group
    assign onu_pick = OnuIdxW'(bit_pick);

    logic unused_group;
    assign unused_group = group_pick[0];
  end

  // Merge the two lanes of a list in arrival order
  assign lane_pick = ~(active_q[0] & (~active_q[1] | (rec[0].seq < rec[1].seq)));
  assign pick_rec  = rec[lane_pick];
  assign at_tail   = (addr_q[lane_pick] == tail_q[lane_pick]);
  assign list_last = at_tail & ~active_q[~lane_pick];

  // Undo the rotation
  assign walk_onu  = list_q + rotation_i;

  // Arrival order is only compared, never forwarded
  logic [AllocW-1:0] unused_seq;
  assign unused_seq = pick_rec.seq;

  // Walk control
  always_comb begin
    state_d        = state_q;
    idle_mode_d    = idle_mode_q;
    active_d       = active_q;
    addr_d         = addr_q;
    tail_d         = tail_q;
    list_d         = list_q;
    ahead_d        = ahead_q;
    ahead_read     = 1'b0;
    list_read      = 1'b0;
    list_onu       = onu_pick;
    visit          = 1'b0;
    rec_read       = '0;
    rec_addr       = addr_q;
    clear          = 1'b0;
    item_valid_o   = 1'b0;
    item_o         = '0;
    job_received_o = 1'b0;

    unique case (state_q)
      StRecv: begin
        if (beat_take && grant_job_last_i && job_open_i) begin
          job_received_o = 1'b1;
          state_d        = StDrain;
        end
      end

      StDrain: begin
        if (lane_busy == '0) begin
          state_d = StFind;
        end
      end

      StFind: begin
        if (onu_any != '0) begin
          list_read   = 1'b1;
          visit       = 1'b1;
          idle_mode_d = 1'b0;
          active_d[0] = onu_busy[0][onu_pick];
          active_d[1] = onu_busy[1][onu_pick];
          list_d      = onu_pick;
          state_d     = StEnds;
        end else begin
          item_valid_o = 1'b1;
          item_o.kind  = ItemPlaced;
          if (item_ready_i) begin
            state_d = StIdleList;
          end
        end
      end

      StEnds: begin
        for (int b = 0; b < 2; b++) begin
          rec_read[b] = active_q[b];
          rec_addr[b] = list_head[b];
          addr_d[b]   = list_head[b];
          tail_d[b]   = list_tail[b];
        end
        state_d = StMerge;
      end

      StIdleList: begin
        if (idle_busy != '0) begin
          idle_mode_d = 1'b1;
          for (int b = 0; b < 2; b++) begin
            active_d[b] = idle_busy[b];
            rec_read[b] = idle_busy[b];
            rec_addr[b] = idle_head[b];
            addr_d[b]   = idle_head[b];
            tail_d[b]   = idle_tail[b];
          end
          state_d = StMerge;
        end else begin
          state_d = StFinal;
        end
      end

      StMerge: begin
        item_valid_o        = 1'b1;
        item_o.kind         = idle_mode_q ? ItemIdle : ItemRecord;
        item_o.last         = list_last;
        item_o.onu          = onu_t'(walk_onu);
        item_o.tag          = pick_rec.tag;
        item_o.profile      = pick_rec.profile;
        item_o.payload      = pick_rec.payload;
        item_o.fill         = pick_rec.fill;
        item_o.elig         = pick_rec.elig;
        item_o.credit       = pick_rec.credit;
        item_o.credit_write = pick_rec.credit_write;
        // Read the ends of the next ONU's lists while this one drains
        if (!idle_mode_q && !ahead_q && (onu_any != '0)) begin
          ahead_read = 1'b1;
          list_read  = 1'b1;
          visit      = 1'b1;
          ahead_d    = 1'b1;
        end
        if (item_ready_i) begin
          if (at_tail) begin
            active_d[lane_pick] = 1'b0;
          end else begin
            rec_read[lane_pick] = 1'b1;
            rec_addr[lane_pick] = rec_next[lane_pick];
            addr_d[lane_pick]   = rec_next[lane_pick];
          end
          if (list_last) begin
            if (idle_mode_q) begin
              state_d = StFinal;
            end else if (ahead_q) begin
              // Start the next ONU from the ends read ahead
              for (int b = 0; b < 2; b++) begin
                rec_read[b] = ahead_active_q[b];
                rec_addr[b] = list_head[b];
                addr_d[b]   = list_head[b];
                tail_d[b]   = list_tail[b];
              end
              active_d = ahead_active_q;
              list_d   = ahead_list_q;
              ahead_d  = 1'b0;
            end else if (ahead_read) begin
              active_d[0] = onu_busy[0][onu_pick];
              active_d[1] = onu_busy[1][onu_pick];
              list_d      = onu_pick;
              ahead_d     = 1'b0;
              state_d     = StEnds;
            end else begin
              state_d = StFind;
            end
          end
        end
      end

      StFinal: begin
        item_valid_o = 1'b1;
        item_o.kind  = ItemFinal;
        if (item_ready_i) begin
          clear   = 1'b1;
          state_d = StRecv;
        end
      end

      default: begin
        state_d = StRecv;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= StRecv;
      idle_mode_q    <= 1'b0;
      active_q       <= '0;
      addr_q         <= '0;
      tail_q         <= '0;
      list_q         <= '0;
      ahead_q        <= 1'b0;
      ahead_list_q   <= '0;
      ahead_active_q <= '0;
    end else begin
      state_q     <= state_d;
      idle_mode_q <= idle_mode_d;
      active_q    <= active_d;
      addr_q      <= addr_d;
      tail_q      <= tail_d;
      list_q      <= list_d;
      ahead_q     <= ahead_d;
      if (ahead_read) begin
        ahead_list_q      <= onu_pick;
        ahead_active_q[0] <= onu_busy[0][onu_pick];
        ahead_active_q[1] <= onu_busy[1][onu_pick];
      end
    end
  end

  // Record lanes, lane 0 for the even pipeline and lane 1 for the odd one
  for (genvar b = 0; b < 2; b++) begin : g_lane
    gd_burst_lane #(
      .NUM_ONUS  (NUM_ONUS),
      .NUM_ALLOCS(NUM_ALLOCS)
    ) u_lane (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear),
      .add_valid_i    (add_valid[b]),
      .add_idle_i     (add_idle[b]),
      .add_list_i     (add_list[b]),
      .add_rec_i      (add_rec[b]),
      .busy_o         (lane_busy[b]),
      .list_read_i    (list_read),
      .list_read_onu_i(list_onu),
      .list_head_o    (list_head[b]),
      .list_tail_o    (list_tail[b]),
      .rec_read_i     (rec_read[b]),
      .rec_read_addr_i(rec_addr[b]),
      .rec_o          (rec[b]),
      .rec_next_o     (rec_next[b]),
      .onu_busy_o     (onu_busy[b]),
      .visit_i        (visit),
      .visit_onu_i    (onu_pick),
      .idle_busy_o    (idle_busy[b]),
      .idle_head_o    (idle_head[b]),
      .idle_tail_o    (idle_tail[b])
    );
  end

  // Handshake checks
  `GD_ASSERT_STABLE_HS(a_item_stable, item_valid_o, item_ready_i, item_o, clk_i, rst_ni)
  `GD_ASSERT(a_grant_stable, (beat_valid && !grant_rec_ready_o) |=> (beat_valid && $stable
                             (grant_rec_valid_i) && $stable(grant_job_last_i)), clk_i, rst_ni)
  `GD_ASSERT(a_grant_lane0_stable, (grant_rec_valid_i[0] && !grant_rec_ready_o) |=> $stable
                                   (grant_rec_i[0]), clk_i, rst_ni)
  `GD_ASSERT(a_grant_lane1_stable, (grant_rec_valid_i[1] && !grant_rec_ready_o) |=> $stable
                                   (grant_rec_i[1]), clk_i, rst_ni)
  `GD_ASSERT_KNOWN(a_grant_valid_known, grant_rec_valid_i, clk_i, rst_ni)
  `GD_ASSERT_KNOWN_IF(a_grant_last_known, grant_job_last_i, |grant_rec_valid_i, clk_i, rst_ni)
  `GD_ASSERT(a_job_expected, beat_take |-> job_open_i, clk_i, rst_ni)

  // Walk checks
  `GD_ASSERT(a_visit_busy, visit |-> onu_any[onu_pick], clk_i, rst_ni)
  `GD_ASSERT(a_merge_active, (state_q == StMerge) |-> (active_q != '0), clk_i, rst_ni)
  `GD_ASSERT(a_ahead_merge, ahead_q |-> (state_q == StMerge && !idle_mode_q), clk_i, rst_ni)
  `GD_ASSERT(a_ahead_lists, ahead_q |-> (ahead_active_q != '0), clk_i, rst_ni)
  `GD_ASSERT(a_seq_distinct,
             ((state_q == StMerge) && (active_q == 2'b11)) |-> (rec[0].seq != rec[1].seq), clk_i,
             rst_ni)

endmodule
