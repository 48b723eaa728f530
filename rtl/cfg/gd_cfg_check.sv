// Calendar region check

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

  input  profile_t   [NUM_PORTS-1:0][NumProfiles-1:0] profile_i,
  input  logic       [NUM_PORTS-1:0]                  cal_any_valid_i,
  output cal_idx_t                                    cal_index_o,
  input  cal_entry_t [NUM_PORTS-1:0]                  cal_entry_i,

  output logic        [NUM_PORTS-1:0] sla_req_o,
  output logic        [ SlaAddrW-1:0] sla_addr_o,
  output logic        [NUM_PORTS-1:0] onu_req_o,
  output logic        [ OnuAddrW-1:0] onu_addr_o,
  input  logic        [NUM_PORTS-1:0] grant_i,
  input  sla_entry_t  [NUM_PORTS-1:0] sla_rdata_i,
  input  onu_shadow_t [NUM_PORTS-1:0] onu_rdata_i
);

  localparam int unsigned PortIdxW = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam int unsigned GatherStages = 8;
  localparam int unsigned ScanStages = 4;
  localparam int unsigned Groups = CalEntries / 4;
  localparam int unsigned SumW = MoveW + 6;
  localparam int unsigned QuotW = 12;
  localparam int unsigned LowW = 19;
  localparam int unsigned HighW = 20;

  // Ceiling of x / 54 as floor((x + 53) * 1213 / 2^16) plus one correction step
  localparam int unsigned FecMagic = 1213;
  localparam int unsigned FecShift = 16;

  check_state_e                 state_q;
  logic         [ PortIdxW-1:0] port_q;
  logic         [NUM_PORTS-1:0] dirty_q;
  region_t      [NUM_PORTS-1:0] region_q;
  logic         [NUM_PORTS-1:0] jitter_ok_q;
  region_t                      region_acc_q;
  logic                         fail_q;
  cal_idx_t                     issue_q;
  logic                         issue_done_q;
  logic                         abort;
  logic                         gather_drained;
  logic                         scan_drained;
  logic         [ PortIdxW-1:0] pick;
  logic                         pick_valid;

  // Pick the lowest dirty port
  always_comb begin
    pick       = '0;
    pick_valid = 1'b0;
    for (int p = NUM_PORTS - 1; p >= 0; p--) begin
      if (dirty_q[p]) begin
        pick       = PortIdxW'(p);
        pick_valid = 1'b1;
      end
    end
  end

  // Gather stage valids, entry numbers and fields
  logic        [GatherStages-1:0] g_valid_q;
  cal_idx_t    [GatherStages-1:0] g_index_q;
  logic                           g1_valid_q;
  logic        [   IntervalW-1:0] g1_interval_q;
  words_t                         g1_fixed_q;
  words_t                         g1_max_q;
  logic                           g2_valid_q;
  logic        [   IntervalW-1:0] g2_interval_q;
  words_t                         g2_fixed_q;
  words_t                         g2_max_q;
  logic                           g2_sla_valid_q;
  timing_e                        g2_timing_q;
  onu_t                           g2_onu_q;
  logic                           g3_used_q;
  logic                           g3_varying_q;
  logic        [   IntervalW-1:0] g3_interval_q;
  words_t                         g3_size_q;
  onu_t                           g3_onu_q;
  logic                           g4_used_q;
  logic                           g4_varying_q;
  onu_t                           g4_onu_q;
  logic        [   IntervalW-1:0] g4_interval_q;
  logic        [   OverheadW-1:0] g4_overhead_q;
  logic                           g4_fec_q;
  words_t                         g4_size_q;
  cal_slot_t   [             8:5] g_slot_q;
  logic        [             8:5] g_fec_q;
  words_t      [             8:5] g_size_q;
  logic        [            16:0] g5_sum_q;
  logic        [        LowW-1:0] g6_low_q;
  logic        [       HighW-1:0] g6_high_q;
  logic        [            16:0] g6_sum_q;
  logic        [       QuotW-1:0] g7_quot_q;
  logic        [            16:0] g7_sum_q;
  logic        [       QuotW-1:0] g8_quot_q;

  cal_entry_t                     cal_entry;
  sla_entry_t                     sla_rdata;
  onu_shadow_t                    onu_rdata;
  profile_t                       profile;
  logic                           grant;

  assign cal_index_o = issue_q;
  assign cal_entry   = cal_entry_i[port_q];
  assign sla_rdata   = sla_rdata_i[port_q];
  assign onu_rdata   = onu_rdata_i[port_q];
  assign grant       = grant_i[port_q];
  assign profile     = profile_i[port_q][onu_rdata.entry.profile];

  // Use only the fields that place a calendar alloc
  logic rdata_unused;

  assign rdata_unused = ^{cal_entry.phase, cal_entry.default_size, sla_rdata.alloc_id,
                          sla_rdata.fixed, sla_rdata.assured, sla_rdata.maximum,
                          sla_rdata.elig, sla_rdata.weight, sla_rdata.est_mode,
                          onu_rdata.entry.report_alloc, onu_rdata.entry.timer_set,
                          onu_rdata.doze_frames, onu_rdata.sleep_frames,
                          onu_rdata.aware_frames};

  // Read the alloc of each calendar entry, then its ONU
  logic g_issue;
  logic g_onu_read;

  assign g_issue    = (state_q == CheckGather) & ~issue_done_q;
  assign g_onu_read = (state_q == CheckGather) & g_valid_q[1];
  assign abort      = (state_q == CheckGather) & ~grant;
  assign sla_addr_o = SlaAddrW'(cal_entry.alloc);
  assign onu_addr_o = OnuAddrW'(g2_onu_q);

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_req
    assign sla_req_o[p] = g_issue & grant & (32'(port_q) == p);
    assign onu_req_o[p] = g_onu_read & grant & (32'(port_q) == p);
  end

  assign gather_drained = issue_done_q & (g_valid_q == '0);

  // Size each entry at its largest and convert it to wire words
  logic [     16:0] quot_check;
  logic [     16:0] fec_remain;
  logic [HighW-1:0] fec_scaled;
  logic [     16:0] wire_words;
  logic [MoveW-1:0] move_words;

  // Multiply the low and high bytes apart so that no adder is wider than 20 bits
  assign fec_scaled = g6_high_q + HighW'(g6_low_q >> 8);
  assign quot_check = 17'(g7_quot_q) * 17'd54;
  assign fec_remain = g7_sum_q - quot_check;
  assign wire_words = 17'(g_size_q[8]) + (g_fec_q[8] ? {2'b00, g8_quot_q, 3'b000} : 17'd0);
  assign move_words  = (wire_words > 17'(JitterLimit)) ? MoveW'(JitterLimit + 1) :
                                                          MoveW'(wire_words);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      g_valid_q <= '0;
    end else if (state_q != CheckGather || abort) begin
      g_valid_q <= '0;
    end else begin
      g_valid_q <= {g_valid_q[GatherStages-2:0], g_issue};
    end
  end

  always_ff @(posedge clk_i) begin
    g_index_q <= {g_index_q[GatherStages-2:0], issue_q};

    // Stage 1 and 2, the calendar entry and its alloc
    g1_valid_q <= cal_entry.valid;
    g1_interval_q <= cal_entry.interval;
    g1_fixed_q <= cal_entry.fixed_size;
    g1_max_q <= cal_entry.max_size;

    g2_valid_q <= g1_valid_q;
    g2_interval_q <= g1_interval_q;
    g2_fixed_q <= g1_fixed_q;
    g2_max_q <= g1_max_q;
    g2_sla_valid_q <= sla_rdata.valid;
    g2_timing_q <= sla_rdata.timing;
    g2_onu_q <= sla_rdata.onu;

    // Stage 3, class the alloc while its ONU is read
    g3_used_q     <= g2_valid_q & g2_sla_valid_q & (32'(g2_onu_q) < NUM_ONUS) &
                     (g2_timing_q == TimingFixedInterval || g2_timing_q == TimingLowLatency);
    g3_varying_q <= (g2_timing_q == TimingFixedInterval) & (g2_interval_q != '0);
    g3_interval_q <= g2_interval_q;
    g3_size_q <= (g2_timing_q == TimingLowLatency) ? g2_max_q : g2_fixed_q;
    g3_onu_q <= g2_onu_q;

    // Stage 4, keep allocs of valid calendar ONUs
    g4_used_q <= g3_used_q & onu_rdata.entry.valid & onu_rdata.entry.calendar;
    g4_varying_q <= g3_varying_q;
    g4_onu_q <= g3_onu_q;
    g4_interval_q <= g3_interval_q;
    g4_overhead_q <= OverheadW'(profile.guard) + OverheadW'(profile.preamble);
    g4_fec_q <= profile.fec;
    g4_size_q <= g3_size_q;

    // Stage 5 to 8, the FEC parity
    g_slot_q[5].used <= g4_used_q;
    g_slot_q[5].varying <= g4_used_q & g4_varying_q;
    g_slot_q[5].onu <= g4_onu_q;
    g_slot_q[5].interval <= g4_interval_q;
    g_slot_q[5].move <= '0;
    g_slot_q[5].overhead <= g4_overhead_q;
    g_fec_q[5] <= g4_fec_q;
    g_size_q[5] <= g4_size_q;
    g5_sum_q <= 17'(g4_size_q) + 17'd53;

    g_slot_q[6] <= g_slot_q[5];
    g_fec_q[6] <= g_fec_q[5];
    g_size_q[6] <= g_size_q[5];
    g6_low_q <= LowW'(g5_sum_q[7:0]) * LowW'(FecMagic);
    g6_high_q <= HighW'(g5_sum_q[16:8]) * HighW'(FecMagic);
    g6_sum_q <= g5_sum_q;

    g_slot_q[7] <= g_slot_q[6];
    g_fec_q[7] <= g_fec_q[6];
    g_size_q[7] <= g_size_q[6];
    g7_quot_q <= QuotW'(fec_scaled >> (FecShift - 8));
    g7_sum_q <= g6_sum_q;

    g_slot_q[8] <= g_slot_q[7];
    g_fec_q[8] <= g_fec_q[7];
    g_size_q[8] <= g_size_q[7];
    g8_quot_q <= g7_quot_q + QuotW'(fec_remain >= 17'd54);
  end

  // Keep one slot record per calendar entry
  cal_slot_t [CalEntries-1:0] slot_q;
  cal_slot_t                  slot_new;

  always_comb begin
    slot_new      = g_slot_q[8];
    slot_new.move = g_slot_q[8].varying ? move_words : '0;
  end

  always_ff @(posedge clk_i) begin
    if (state_q == CheckGather && g_valid_q[GatherStages-1]) begin
      slot_q[g_index_q[GatherStages-1]] <= slot_new;
    end
  end

  // Scan each entry against the entries ahead of it in its slot
  logic     [ScanStages-1:0] s_valid_q;
  cal_idx_t                  scan_q;
  logic                      scan_done_q;
  logic                      s1_used_q;
  logic                      s1_varying_q;
  onu_t                      s1_onu_q;
  logic     [ IntervalW-1:0] s1_interval_q;
  logic     [ OverheadW-1:0] s1_overhead_q;
  cal_idx_t                  s1_index_q;
  logic     [CalEntries-1:0] s2_ahead_q;
  logic                      s2_first_q;
  logic                      s2_varying_q;
  logic     [ OverheadW-1:0] s2_overhead_q;
  logic     [      SumW-1:0] s3_group_q    [  Groups];
  logic                      s3_varying_q;
  logic     [      SumW-1:0] s4_group_q    [Groups/4];
  logic                      s4_varying_q;
  logic     [      SumW-1:0] s5_total;
  logic     [CalEntries-1:0] same_onu;
  logic     [CalEntries-1:0] ahead;
  logic                      earlier_same;

  assign scan_drained = scan_done_q & (s_valid_q == '0);

  always_comb begin
    for (int y = 0; y < CalEntries; y++) begin
      same_onu[y] = slot_q[y].used & (slot_q[y].onu == s1_onu_q);
      ahead[y]    = same_onu[y] & slot_q[y].varying &
                    ((slot_q[y].interval < s1_interval_q) ||
                     (slot_q[y].interval == s1_interval_q && cal_idx_t'(y) < s1_index_q));
    end
    earlier_same = 1'b0;
    for (int y = 0; y < CalEntries; y++) begin
      if (cal_idx_t'(y) < s1_index_q && same_onu[y]) begin
        earlier_same = 1'b1;
      end
    end
  end

  always_comb begin
    s5_total = '0;
    for (int g = 0; g < Groups / 4; g++) begin
      s5_total = s5_total + s4_group_q[g];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s_valid_q <= '0;
    end else if (state_q != CheckScan) begin
      s_valid_q <= '0;
    end else begin
      s_valid_q <= {s_valid_q[ScanStages-2:0], ~scan_done_q};
    end
  end

  always_ff @(posedge clk_i) begin
    s1_used_q     <= slot_q[scan_q].used;
    s1_varying_q  <= slot_q[scan_q].varying;
    s1_onu_q      <= slot_q[scan_q].onu;
    s1_interval_q <= slot_q[scan_q].interval;
    s1_overhead_q <= slot_q[scan_q].overhead;
    s1_index_q    <= scan_q;

    s2_ahead_q    <= ahead;
    s2_first_q    <= s1_used_q & ~earlier_same;
    s2_varying_q  <= s1_varying_q;
    s2_overhead_q <= s1_overhead_q;

    for (int g = 0; g < Groups; g++) begin
      s3_group_q[g] <= (s2_ahead_q[4*g]   ? SumW'(slot_q[4*g].move)   : '0) +
                       (s2_ahead_q[4*g+1] ? SumW'(slot_q[4*g+1].move) : '0) +
                       (s2_ahead_q[4*g+2] ? SumW'(slot_q[4*g+2].move) : '0) +
                       (s2_ahead_q[4*g+3] ? SumW'(slot_q[4*g+3].move) : '0);
    end
    s3_varying_q <= s2_varying_q;

    for (int g = 0; g < Groups / 4; g++) begin
      s4_group_q[g] <= s3_group_q[4*g] + s3_group_q[4*g+1] + s3_group_q[4*g+2] + s3_group_q[4*g+3];
    end
    s4_varying_q <= s3_varying_q;
  end

  // Step through the ports and phases
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= CheckIdle;
      port_q       <= '0;
      dirty_q      <= '0;
      region_q     <= '0;
      jitter_ok_q  <= '1;
      region_acc_q <= '0;
      fail_q       <= 1'b0;
      issue_q      <= '0;
      issue_done_q <= 1'b0;
      scan_q       <= '0;
      scan_done_q  <= 1'b0;
    end else begin
      unique case (state_q)
        CheckIdle: begin
          if (pick_valid) begin
            dirty_q[pick] <= 1'b0;
            if (cal_any_valid_i[pick]) begin
              state_q      <= CheckGather;
              port_q       <= pick;
              region_acc_q <= '0;
              fail_q       <= 1'b0;
              issue_q      <= '0;
              issue_done_q <= 1'b0;
            end else begin
              region_q[pick]    <= '0;
              jitter_ok_q[pick] <= 1'b1;
            end
          end
        end
        CheckGather: begin
          if (abort) begin
            state_q         <= CheckIdle;
            dirty_q[port_q] <= 1'b1;
          end else begin
            if (g_issue) begin
              issue_q <= issue_q + 1'b1;
              if (issue_q == cal_idx_t'(CalEntries - 1)) begin
                issue_done_q <= 1'b1;
              end
            end
            if (g_valid_q[GatherStages-1] && g_slot_q[8].used) begin
              region_acc_q <= region_acc_q + region_t'(wire_words);
            end
            if (gather_drained) begin
              state_q     <= CheckScan;
              scan_q      <= '0;
              scan_done_q <= 1'b0;
            end
          end
        end
        CheckScan: begin
          if (!scan_done_q) begin
            scan_q <= scan_q + 1'b1;
            if (scan_q == cal_idx_t'(CalEntries - 1)) begin
              scan_done_q <= 1'b1;
            end
          end
          if (s_valid_q[1] && s2_first_q) begin
            region_acc_q <= region_acc_q + region_t'(s2_overhead_q);
          end
          if (s_valid_q[ScanStages-1] && s4_varying_q && s5_total > SumW'(JitterLimit)) begin
            fail_q <= 1'b1;
          end
          if (scan_drained) begin
            state_q <= CheckFinish;
          end
        end
        CheckFinish: begin
          state_q             <= CheckIdle;
          region_q[port_q]    <= region_acc_q;
          jitter_ok_q[port_q] <= ~fail_q;
        end
        default: state_q <= CheckIdle;
      endcase

      // Mark a port dirty again when its state changes
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (dirty_i[p]) begin
          dirty_q[p] <= 1'b1;
        end
      end
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_current
    assign current_o[p] = ~dirty_q[p] & ~((state_q != CheckIdle) & (32'(port_q) == p));
  end

  assign region_words_o = region_q;
  assign jitter_ok_o    = jitter_ok_q;

  // Check sequencing
  `GD_ASSERT(a_port_in_range, (state_q != CheckIdle) |-> (32'(port_q) < NUM_PORTS), clk_i, rst_ni)
  `GD_ASSERT(a_scan_after_gather, (state_q == CheckScan) |-> (g_valid_q == '0), clk_i, rst_ni)
  `GD_ASSERT(a_region_bound, region_acc_q < region_t'(CalEntries * (75247 + 510) + 1), clk_i,
             rst_ni)
  `GD_ASSERT(a_fec_quotient,
             (state_q == CheckGather && g_valid_q[6]) |-> (fec_remain < 17'd54 * 2), clk_i, rst_ni)
  `GD_ASSERT_ONEHOT0(a_one_sla_req, sla_req_o, clk_i, rst_ni)

endmodule
