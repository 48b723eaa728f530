// Calendar region check and calendar copy

`include "gd_assert.svh"

module gd_cfg_check
  import gd_pkg::*;
  import gd_cfg_pkg::*;
#(
  parameter  int unsigned NUM_PORTS  = 4,
  parameter  int unsigned NUM_ONUS   = 256,
  parameter  int unsigned NUM_ALLOCS = 1024,
  localparam int unsigned SlaAddrW   = $clog2(NUM_ALLOCS),
  localparam int unsigned OnuAddrW   = $clog2(NUM_ONUS)
) (
  input logic clk_i,
  input logic rst_ni,

  input  logic    [NUM_PORTS-1:0] dirty_i,
  output logic    [NUM_PORTS-1:0] current_o,
  output region_t [NUM_PORTS-1:0] region_words_o,
  output logic    [NUM_PORTS-1:0] jitter_ok_o,

  input logic        [               NUM_PORTS-1:0] over_i,
  input table_e                                     over_table_i,
  input logic        [gd_reg_pkg::TblSelIndexW-1:0] over_index_i,
  input sla_entry_t                                 over_sla_i,
  input onu_shadow_t                                over_onu_i,
  input cal_entry_t                                 over_cal_i,

  input  profile_t   [NUM_PORTS-1:0][NumProfiles-1:0] profile_i,
  input  logic       [NUM_PORTS-1:0]                  cal_any_valid_i,
  output logic       [NUM_PORTS-1:0]                  cal_read_o,
  output cal_idx_t                                    cal_index_o,
  input  cal_entry_t [NUM_PORTS-1:0]                  cal_entry_i,

  output logic        [NUM_PORTS-1:0] sla_req_o,
  output logic        [ SlaAddrW-1:0] sla_addr_o,
  output logic        [NUM_PORTS-1:0] onu_req_o,
  output logic        [ OnuAddrW-1:0] onu_addr_o,
  input  logic        [NUM_PORTS-1:0] grant_i,
  input  sla_entry_t  [NUM_PORTS-1:0] sla_rdata_i,
  input  onu_shadow_t [NUM_PORTS-1:0] onu_rdata_i,

  // Calendar copy of each port at an applied commit
  input  logic      [NUM_PORTS-1:0] copy_req_i,
  input  logic      [NUM_PORTS-1:0] copy_hold_i,
  output logic      [NUM_PORTS-1:0] copy_busy_o,
  output cal_copy_t [NUM_PORTS-1:0] cal_copy_o,
  output logic      [NUM_PORTS-1:0] cal_copy_valid_o,
  input  logic      [NUM_PORTS-1:0] cal_copy_ready_i,
  output logic      [NUM_PORTS-1:0] cal_copy_done_o
);

  localparam int unsigned PortIdxW = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam int unsigned Stages = 4;
  localparam int unsigned IssueW = CalIdxW + 1;
  localparam int unsigned CopyDepth = 8;
  localparam int unsigned CopyCountW = $clog2(CopyDepth + 1);
  localparam int unsigned TotalW = 15;

  typedef enum logic [2:0] {
    EngIdle  = 3'd0,
    EngRun   = 3'd1,
    EngDrain = 3'd2,
    EngCheck = 3'd3,
    EngCopy  = 3'd4
  } engine_state_e;

  // Periodic start movement of one ONU so far
  typedef struct packed {
    logic                 any;
    logic [IntervalW-1:0] last_interval;
    logic [MoveW-1:0]     last_move;
    logic [TotalW-1:0]    total;
  } onu_move_t;

  engine_state_e                 state_q;
  logic                          copy_mode_q;
  logic          [ PortIdxW-1:0] port_q;
  logic          [NUM_PORTS-1:0] dirty_q;
  logic          [NUM_PORTS-1:0] copy_pend_q;
  region_t       [NUM_PORTS-1:0] region_q;
  logic          [NUM_PORTS-1:0] jitter_ok_q;
  region_t                       region_acc_q;
  logic                          fail_q;
  logic          [   IssueW-1:0] issue_q;
  logic                          abort;
  logic                          drained;

  // Pick the lowest port with a copy to send, then the lowest dirty port
  logic          [ PortIdxW-1:0] copy_pick;
  logic                          copy_pick_valid;
  logic          [ PortIdxW-1:0] check_pick;
  logic                          check_pick_valid;

  always_comb begin
    copy_pick        = '0;
    copy_pick_valid  = 1'b0;
    check_pick       = '0;
    check_pick_valid = 1'b0;
    for (int p = NUM_PORTS - 1; p >= 0; p--) begin
      if (copy_pend_q[p] && !copy_hold_i[p] && grant_i[p]) begin
        copy_pick       = PortIdxW'(p);
        copy_pick_valid = 1'b1;
      end
      if (dirty_q[p]) begin
        check_pick       = PortIdxW'(p);
        check_pick_valid = 1'b1;
      end
    end
  end

  cal_entry_t  cal_entry;
  sla_entry_t  sla_rdata;
  onu_shadow_t onu_rdata;
  logic        grant;

  assign grant = grant_i[port_q];

  // Read every entry, then its alloc, then the alloc's ONU, one entry every second cycle
  logic [Stages-1:0] g_valid_q;
  cal_idx_t [Stages-1:0] g_index_q;
  logic [CopyCountW-1:0] copy_count;
  logic issue;
  logic copy_room;

  assign copy_room = !copy_mode_q || (32'(copy_count) + 2 < CopyDepth);
  assign issue = (state_q == EngRun) && !issue_q[CalIdxW] && !g_valid_q[0] && grant && copy_room;
  assign abort = (state_q == EngRun) && !copy_mode_q && !grant;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_req
    assign cal_read_o[p] = issue && (32'(port_q) == p);
    assign sla_req_o[p]  = g_valid_q[0] && grant && (32'(port_q) == p);
    assign onu_req_o[p]  = g_valid_q[2] && grant && (32'(port_q) == p);
  end

  assign cal_index_o = issue_q[CalIdxW-1:0];

  cal_entry_t g1_cal_q;
  cal_entry_t g2_cal_q;
  sla_entry_t g2_sla_q;

  assign sla_addr_o = SlaAddrW'(cal_entry.alloc);

  // Read the entry of a table command in flight in place of its shadow entry
  logic over;
  logic over_cal;
  logic over_sla;
  logic over_onu;

  assign over = over_i[port_q] & ~copy_mode_q;
  assign over_cal = over & (over_table_i == TableCal) & (32'(over_index_i) == 32'(g_index_q[0]));
  assign over_sla = over & (over_table_i == TableSla) & (32'(over_index_i) == 32'(g1_cal_q.alloc));
  assign over_onu = over & (over_table_i == TableOnu) & (32'(over_index_i) == 32'(g2_sla_q.onu));

  assign cal_entry = over_cal ? over_cal_i : cal_entry_i[port_q];
  assign sla_rdata = over_sla ? over_sla_i : sla_rdata_i[port_q];
  assign onu_rdata = over_onu ? over_onu_i : onu_rdata_i[port_q];
  assign onu_addr_o = OnuAddrW'(g2_sla_q.onu);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      g_valid_q <= '0;
    end else if (abort) begin
      g_valid_q <= '0;
    end else begin
      g_valid_q <= {g_valid_q[Stages-2:0], issue};
    end
  end

  always_ff @(posedge clk_i) begin
    g_index_q <= {g_index_q[Stages-2:0], issue_q[CalIdxW-1:0]};
    if (g_valid_q[0]) begin
      g1_cal_q <= cal_entry;
    end
    if (g_valid_q[1]) begin
      g2_cal_q <= g1_cal_q;
      g2_sla_q <= sla_rdata;
    end
  end

  // Class the entry once its ONU is read
  cal_copy_t beat;
  logic      used;
  profile_t  profile;

  assign used = g2_cal_q.valid && g2_sla_q.valid && (32'(g2_sla_q.onu) < NUM_ONUS) &&
                (g2_sla_q.timing == TimingFixedInterval ||
                 g2_sla_q.timing == TimingLowLatency) &&
                onu_rdata.entry.valid && onu_rdata.entry.calendar;
  assign profile = (onu_rdata.entry.profile < profile_idx_t'(NumProfiles)) ?
                   profile_i[port_q][onu_rdata.entry.profile] : '0;

  always_comb begin
    beat              = '0;
    beat.index        = g_index_q[3];
    beat.used         = used;
    beat.alloc        = g2_cal_q.alloc;
    beat.alloc_id     = g2_sla_q.alloc_id;
    beat.onu          = g2_sla_q.onu;
    beat.profile      = onu_rdata.entry.profile;
    beat.interval     = g2_cal_q.interval;
    beat.phase        = g2_cal_q.phase;
    beat.fixed_size   = g2_cal_q.fixed_size;
    beat.default_size = g2_cal_q.default_size;
    beat.max_size     = g2_cal_q.max_size;
    if (g2_sla_q.timing == TimingLowLatency) begin
      beat.cal_class = CalLowLatency;
    end else if (g2_cal_q.interval == '0) begin
      beat.cal_class = CalConstant;
    end else begin
      beat.cal_class = CalPeriodic;
    end
  end

  // Send the copy beats of the port
  logic      copy_push;
  logic      copy_in_ready;
  logic      copy_valid;
  cal_copy_t copy_head;

  assign copy_push = copy_mode_q && g_valid_q[3];

  gd_fifo #(
    .WIDTH($bits(cal_copy_t)),
    .DEPTH(CopyDepth)
  ) u_copy (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (copy_push),
    .in_ready_o (copy_in_ready),
    .in_data_i  (beat),
    .out_valid_o(copy_valid),
    .out_ready_i(cal_copy_ready_i[port_q] && copy_mode_q),
    .out_data_o (copy_head),
    .count_o    (copy_count)
  );

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_copy_out
    assign cal_copy_o[p]       = copy_head;
    assign cal_copy_valid_o[p] = copy_valid && copy_mode_q && (32'(port_q) == p);
  end

  // Convert the largest size of each used entry to wire words
  typedef struct packed {
    logic                 used;
    logic                 periodic;
    onu_t                 onu;
    logic [IntervalW-1:0] interval;
    logic [OverheadW-1:0] overhead;
  } size_side_t;

  size_side_t  size_side;
  size_side_t  wire_side;
  logic        wire_valid;
  wire_words_t wire_words;
  logic        wire_busy;

  always_comb begin
    size_side          = '0;
    size_side.used     = used;
    size_side.periodic = (beat.cal_class == CalPeriodic);
    size_side.onu      = g2_sla_q.onu;
    size_side.interval = g2_cal_q.interval;
    size_side.overhead = OverheadW'(profile.guard) + OverheadW'(profile.preamble);
  end

  gd_alloc_wire #(
    .TO_WIRE(1'b1),
    .SIDE_W ($bits(size_side_t))
  ) u_wire (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .valid_i(g_valid_q[3] && !copy_mode_q && used),
    .fec_i(profile.fec),
    .words_i((beat.cal_class == CalLowLatency) ? wire_words_t'(g2_cal_q.max_size) :
                                                 wire_words_t'(g2_cal_q.fixed_size)),
    .side_i(size_side),
    .valid_o(wire_valid),
    .words_o(wire_words),
    .side_o(wire_side),
    .busy_o(wire_busy)
  );

  // Sum the region and the start movement per ONU, reading and writing one ONU record per
  // used entry. Entries arrive at most every second cycle, so a record is written before the
  // next entry reads it. The movement ahead of a periodic entry only grows along the slot
  // order, so the entry that is last in its slot decides reason 2 for the whole ONU.
  logic        [NUM_ONUS-1:0] seen_q;
  logic                       acc_valid_q;
  logic                       acc_seen_q;
  size_side_t                 acc_side_q;
  wire_words_t                acc_wire_q;
  onu_move_t                  move_rdata;
  onu_move_t                  move_old;
  onu_move_t                  move_new;
  logic        [   MoveW-1:0] move_words;
  logic        [  TotalW-1:0] ahead;

  gd_ram_1r1w #(
    .DEPTH(NUM_ONUS),
    .WIDTH($bits(onu_move_t))
  ) u_moves (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .read_i (wire_valid),
    .raddr_i(OnuAddrW'(wire_side.onu)),
    .rdata_o(move_rdata),
    .write_i(acc_valid_q),
    .waddr_i(OnuAddrW'(acc_side_q.onu)),
    .wdata_i(move_new)
  );

  assign move_old = acc_seen_q ? move_rdata : '0;
  assign move_words = (acc_wire_q > wire_words_t'(JitterLimit)) ? MoveW'(JitterLimit + 1) :
                                                                  MoveW'(acc_wire_q);

  always_comb begin
    move_new = move_old;
    if (acc_side_q.periodic) begin
      move_new.total = move_old.total + TotalW'(move_words);
      if (!move_old.any || acc_side_q.interval >= move_old.last_interval) begin
        move_new.any           = 1'b1;
        move_new.last_interval = acc_side_q.interval;
        move_new.last_move     = move_words;
      end
    end
  end

  assign ahead = move_new.total - TotalW'(move_new.last_move);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_valid_q <= 1'b0;
    end else begin
      acc_valid_q <= wire_valid && (state_q != EngIdle);
    end
  end

  always_ff @(posedge clk_i) begin
    if (wire_valid) begin
      acc_seen_q <= seen_q[OnuAddrW'(wire_side.onu)];
      acc_side_q <= wire_side;
      acc_wire_q <= wire_words;
    end
  end

  assign drained = issue_q[CalIdxW] && (g_valid_q == '0) && !wire_busy && !wire_valid &&
                   !acc_valid_q;

  // Step through the checks and copies
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= EngIdle;
      copy_mode_q     <= 1'b0;
      port_q          <= '0;
      dirty_q         <= '0;
      copy_pend_q     <= '0;
      region_q        <= '0;
      jitter_ok_q     <= '1;
      region_acc_q    <= '0;
      fail_q          <= 1'b0;
      issue_q         <= '0;
      seen_q          <= '0;
      cal_copy_done_o <= '0;
    end else begin
      cal_copy_done_o <= '0;
      unique case (state_q)
        EngIdle: begin
          if (copy_pick_valid) begin
            copy_pend_q[copy_pick] <= 1'b0;
            state_q                <= EngRun;
            copy_mode_q            <= 1'b1;
            port_q                 <= copy_pick;
            issue_q                <= '0;
          end else if (check_pick_valid) begin
            dirty_q[check_pick] <= 1'b0;
            if (cal_any_valid_i[check_pick]) begin
              state_q      <= EngRun;
              copy_mode_q  <= 1'b0;
              port_q       <= check_pick;
              region_acc_q <= '0;
              fail_q       <= 1'b0;
              issue_q      <= '0;
              seen_q       <= '0;
            end else begin
              region_q[check_pick]    <= '0;
              jitter_ok_q[check_pick] <= 1'b1;
            end
          end
        end
        EngRun: begin
          if (issue) begin
            issue_q <= issue_q + 1'b1;
          end
          if (abort) begin
            state_q         <= EngDrain;
            dirty_q[port_q] <= 1'b1;
          end else if (drained) begin
            state_q <= copy_mode_q ? EngCopy : EngCheck;
          end
        end
        EngDrain: begin
          if (!wire_busy && !wire_valid && !acc_valid_q) begin
            state_q <= EngIdle;
          end
        end
        EngCheck: begin
          state_q             <= EngIdle;
          region_q[port_q]    <= region_acc_q;
          jitter_ok_q[port_q] <= ~fail_q;
        end
        EngCopy: begin
          if (copy_count == '0) begin
            state_q                 <= EngIdle;
            copy_mode_q             <= 1'b0;
            cal_copy_done_o[port_q] <= 1'b1;
          end
        end
        default: state_q <= EngIdle;
      endcase

      // Accumulate the region and the movement ahead of the last periodic entry of each ONU
      if (wire_valid) begin
        seen_q[OnuAddrW'(wire_side.onu)] <= 1'b1;
      end
      if (acc_valid_q) begin
        region_acc_q <= region_acc_q + region_t'(acc_wire_q) +
                        (acc_seen_q ? '0 : region_t'(acc_side_q.overhead));
        if (ahead > TotalW'(JitterLimit)) begin
          fail_q <= 1'b1;
        end
      end

      // Mark a port dirty again when its state changes, and queue its copies
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (dirty_i[p]) begin
          dirty_q[p] <= 1'b1;
        end
        if (copy_req_i[p]) begin
          copy_pend_q[p] <= 1'b1;
        end
      end
    end
  end

  logic checking;

  assign checking = (state_q != EngIdle) && !copy_mode_q;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_current
    assign current_o[p]   = ~dirty_q[p] & ~(checking & (32'(port_q) == p));
    assign copy_busy_o[p] = copy_pend_q[p] | (copy_mode_q & (32'(port_q) == p));
  end

  assign region_words_o = region_q;
  assign jitter_ok_o    = jitter_ok_q;

  // Fields that the check and the copy do not use
  logic unused_rdata;

  assign unused_rdata = ^{g2_sla_q.fixed, g2_sla_q.assured, g2_sla_q.maximum, g2_sla_q.elig,
                          g2_sla_q.weight, g2_sla_q.est_mode, acc_side_q.used,
                          onu_rdata.entry.report_alloc,
                          onu_rdata.entry.doze_frames, onu_rdata.entry.sleep_frames,
                          onu_rdata.entry.aware_frames};

  // Engine checks
  `GD_ASSERT(a_port_in_range, (state_q != EngIdle) |-> (32'(port_q) < NUM_PORTS), clk_i, rst_ni)
  `GD_ASSERT(a_copy_not_aborted, (state_q == EngRun && copy_mode_q) |-> grant, clk_i, rst_ni)
  `GD_ASSERT(a_copy_room, copy_push |-> copy_in_ready, clk_i, rst_ni)
  `GD_ASSERT(a_copy_once, (copy_req_i & copy_pend_q) == '0, clk_i, rst_ni)
  `GD_ASSERT(a_acc_spacing, wire_valid |-> !acc_valid_q, clk_i, rst_ni)
  `GD_ASSERT(a_one_entry_in_flight, $onehot0(g_valid_q[1:0]), clk_i, rst_ni)
  `GD_ASSERT(a_region_bound, region_acc_q < region_t'(CalEntries * (75247 + 510) + 1), clk_i,
             rst_ni)
  `GD_ASSERT_ONEHOT0(a_one_sla_req, sla_req_o, clk_i, rst_ni)

  // Every valid SLA entry that a copy commits is dynamic exactly when its ONU is not a calendar ONU
  `GD_ASSERT(
    a_copy_calendar_rule,
    copy_mode_q && g_valid_q[3] && g2_sla_q.valid |-> ((g2_sla_q.timing == TimingDynamic) != onu_rdata.entry.calendar),
    clk_i, rst_ni)
  `GD_ASSERT_ONEHOT0(a_one_copy_out, cal_copy_valid_o, clk_i, rst_ni)
  `GD_ASSERT_STABLE_HS(a_copy_stable, copy_valid && copy_mode_q, cal_copy_ready_i[port_q],
                       copy_head, clk_i, rst_ni)

endmodule
