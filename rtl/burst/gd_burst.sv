// Burst builder of one port

`include "gd_assert.svh"

module gd_burst
  import gd_pkg::*;
  import gd_burst_pkg::*;
#(
  parameter int unsigned PORT = 0,
  parameter int unsigned NUM_ONUS = 256,
  parameter int unsigned NUM_ALLOCS = 1024
) (
  input logic clk_i,
  input logic rst_ni,

  input port_cfg_t   port_cfg_i,
  input frame_evt_t  frame_evt_i,
  input dyn_starts_t dyn_start_i,
  input win_plan_t   win_plan_i,
  input logic        place_done_i,

  // Grant records of the port's jobs
  input  grant_rec_t   [1:0] grant_rec_i,
  input  logic         [1:0] grant_rec_valid_i,
  output logic               grant_rec_ready_o,
  input  logic               grant_job_last_i,
  input  job_summary_t       grant_summary_i,

  // Context of each boundary, cycles that got none, and late jobs
  output logic job_open_o,
  output logic cycle_skipped_o,
  input  logic job_late_i,

  // History and credit write-back, and the first frame of each job whose write-backs are all
  // taken
  output hist_wb_t hist_wb_o,
  output logic     hist_wb_valid_o,
  input  logic     hist_wb_ready_i,
  output logic     wb_done_o,
  output frame_t   wb_done_frame_o,

  // Calendar grants of each map and the ONUs that may be granted
  input  cal_grant_t                cal_grant_i,
  input  logic                      cal_grant_valid_i,
  output logic                      cal_grant_ready_o,
  input  logic       [NUM_ONUS-1:0] onu_awake_i,
  input  frame_tag_t                onu_awake_tag_i,
  input  logic                      pwr_frame_ready_i,

  // ONUs with a burst in each map, and the report grants that answer
  output logic       [NUM_ONUS-1:0] onu_burst_o,
  output logic                      onu_burst_valid_o,
  input  rep_grant_t                rep_grant_i,
  input  logic                      rep_grant_valid_i,
  output logic                      rep_grant_ready_o,

  // History trims of the dynamic grants cut for extra report slots
  output hist_trim_t hist_trim_o,
  output logic       hist_trim_valid_o,
  input  logic       hist_trim_ready_i,

  // Ranging grant of each built map header
  output rng_mark_t rng_mark_o,
  output logic      rng_mark_valid_o,

  // Maps to the output unit
  output logic [63:0] map_tdata_o,
  output logic        map_tvalid_o,
  input  logic        map_tready_i,
  output logic        map_tlast_o,

  output port_evt_t port_evt_o
);

  localparam int unsigned OnuIdxW = $clog2(NUM_ONUS);
  localparam int unsigned PieceCountW = $clog2(NUM_ALLOCS + MaxCycleFrames + 1);
  localparam int unsigned PtrW = CtxW + 1;

  // Cycle context, from its boundary to its last map
  typedef struct packed {
    frame_t [MaxCycleFrames-1:0]                frame_num;
    frame_tag_t [MaxCycleFrames-1:0]            frame_tag;
    logic [2:0]                                 seen;
    logic [OnuIdxW-1:0]                         rotation;
    port_cfg_t                                  cfg;
    logic                                       cfg_valid;
    logic                                       received;
    logic                                       placed;
    logic                                       late;
    logic [MaxCycleFrames-1:0][PieceCountW-1:0] count;
    logic                                       regions_taken;
    dyn_starts_t                                dyn_start;
    win_plan_t                                  win_plan;
  } ctx_t;

  ctx_t                                             ctx_q          [CtxDepth];
  logic       [          PtrW-1:0]                  head_q;
  logic       [          PtrW-1:0]                  job_q;
  logic       [          PtrW-1:0]                  tail_q;
  logic       [          PtrW-1:0]                  live;
  logic       [          PtrW-1:0]                  pending;
  logic       [          CtxW-1:0]                  head_idx;
  logic       [          CtxW-1:0]                  job_idx;
  logic       [          CtxW-1:0]                  tail_idx;
  logic       [          CtxW-1:0]                  newest_idx;
  logic                                             cfg_load_q;
  logic       [          CtxW-1:0]                  cfg_idx_q;
  logic                                             open_cycle;
  logic                                             skip_cycle;
  logic                                             skipped_q;
  logic       [      CtxDepth-1:0]                  take_regions;
  logic                                             add_snapshot;
  logic       [       OnuIdxW-1:0]                  rotation_new;
  logic                                             job_skip;
  logic                                             job_advance;
  ctx_t                                             job_ctx;
  ctx_t                                             head_ctx;
  logic                                             job_open;
  logic                                             job_drop;
  logic                                             job_received;

  // Walk and placement
  logic                                             item_valid;
  logic                                             item_ready;
  walk_item_t                                       item;
  logic                                             map_write;
  map_entry_t                                       map_entry;
  logic                                             map_room;
  logic                                             placed;
  logic       [MaxCycleFrames-1:0][PieceCountW-1:0] frame_count;
  logic                                             job_done;
  logic                                             shortened;

  // Assembly
  logic                                             retire;
  logic                                             map_rewind;
  logic                                             map_scan;
  logic                                             map_read;
  logic                                             map_read_grant;
  logic                                             map_read_valid;
  map_entry_t                                       map_read_entry;
  logic                                             map_skip;
  logic       [   PieceCountW-1:0]                  map_skip_count;

  // Pipeline stages that move data this cycle, probed by the activity measurement
  logic                                             stage_enable;

  assign stage_enable = (|grant_rec_valid_i) | grant_job_last_i | item_valid | map_write |
                        map_read | hist_wb_valid_o | map_tvalid_o | rep_grant_valid_i |
                        hist_trim_valid_o;

  assign live = tail_q - head_q;
  assign pending = tail_q - job_q;
  assign head_idx = head_q[CtxW-1:0];
  assign job_idx = job_q[CtxW-1:0];
  assign tail_idx = tail_q[CtxW-1:0];
  assign newest_idx = tail_idx - 1'b1;
  assign job_ctx = ctx_q[job_idx];
  assign head_ctx = ctx_q[head_idx];

  // Rotation start of the cycle's ONU walk
  always_comb begin
    for (int i = 0; i < OnuIdxW; i++) begin
      rotation_new[i] = frame_evt_i.cycle_count[OnuIdxW-1-i];
    end
  end

  // Open a context at each boundary that finds one free, and skip the cycle otherwise. No job
  // is posted for a skipped cycle, so a port whose maps are not drained cannot hold up the
  // allocator.
  assign open_cycle   = frame_evt_i.snapshot & frame_evt_i.boundary & (live != PtrW'(CtxDepth));
  assign skip_cycle   = frame_evt_i.snapshot & frame_evt_i.boundary & (live == PtrW'(CtxDepth));

  // Record the frame of every later snapshot of an open cycle
  assign add_snapshot = frame_evt_i.snapshot & ~frame_evt_i.boundary & (live != '0) & ~skipped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skipped_q <= 1'b0;
    end else if (open_cycle || skip_cycle) begin
      skipped_q <= skip_cycle;
    end
  end

  // Take the regions at the end of the placement into every held context still without them.
  // The records of a job that waits behind a blocked port can arrive after the next boundary,
  // when the regions on the inputs belong to the next cycle.
  for (genvar c = 0; c < CtxDepth; c++) begin : g_take
    logic [CtxW-1:0] offset;

    assign offset          = CtxW'(c) - head_idx;
    assign take_regions[c] = place_done_i && (PtrW'(offset) < live) && !ctx_q[c].regions_taken;
  end

  assign job_open_o = open_cycle;
  assign cycle_skipped_o = skipped_q;

  // Pass over cycles that post no job and cycles whose job was late
  assign job_skip    = (pending != '0) & job_ctx.cfg_valid &
                       ((job_ctx.cfg.rate == RateOff) | job_ctx.late);
  assign job_advance = job_done | job_skip;
  assign job_open    = (pending != '0) & job_ctx.cfg_valid & (job_ctx.cfg.rate != RateOff) &
                       job_ctx.regions_taken & ~job_ctx.received & ~job_ctx.late;
  assign job_drop = (pending == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < CtxDepth; c++) begin
        ctx_q[c] <= '0;
      end
      head_q     <= '0;
      job_q      <= '0;
      tail_q     <= '0;
      cfg_load_q <= 1'b0;
      cfg_idx_q  <= '0;
    end else begin
      if (open_cycle) begin
        ctx_q[tail_idx]              <= '0;
        ctx_q[tail_idx].frame_num[0] <= frame_evt_i.map_frame;
        ctx_q[tail_idx].frame_tag[0] <= frame_evt_i.epoch[FrameTagW-1:0];
        ctx_q[tail_idx].seen         <= 3'd1;
        ctx_q[tail_idx].rotation     <= rotation_new;
        tail_q                       <= tail_q + 1'b1;
      end
      cfg_load_q <= open_cycle;
      if (open_cycle) begin
        cfg_idx_q <= tail_idx;
      end

      // Take the settings that the boundary's commit put in use
      if (cfg_load_q) begin
        ctx_q[cfg_idx_q].cfg       <= port_cfg_i;
        ctx_q[cfg_idx_q].cfg_valid <= 1'b1;
      end

      if (add_snapshot && ctx_q[newest_idx].seen < 3'(MaxCycleFrames)) begin
        ctx_q[newest_idx].frame_num[ctx_q[newest_idx].seen[1:0]] <= frame_evt_i.map_frame;
        ctx_q[newest_idx].frame_tag[ctx_q[newest_idx].seen[1:0]] <= frame_evt_i.epoch[FrameTagW-1:0];
        ctx_q[newest_idx].seen <= ctx_q[newest_idx].seen + 1'b1;
      end

      for (int c = 0; c < CtxDepth; c++) begin
        if (take_regions[c]) begin
          ctx_q[c].regions_taken <= 1'b1;
          ctx_q[c].dyn_start     <= dyn_start_i;
          ctx_q[c].win_plan      <= win_plan_i;
        end
      end
      if (job_received) begin
        ctx_q[job_idx].received <= 1'b1;
      end

      // Mark the cycle of a late job, which is always the newest before the boundary that finds
      // it late
      if (job_late_i) begin
        ctx_q[newest_idx].late <= 1'b1;
      end
      if (placed) begin
        ctx_q[job_idx].placed <= 1'b1;
        ctx_q[job_idx].count  <= frame_count;
      end
      if (job_advance) begin
        job_q <= job_q + 1'b1;
      end
      if (retire) begin
        head_q <= head_q + 1'b1;
      end
    end
  end

  // Report each packed job once its write-back buffer has drained. A job that finishes while
  // the buffer still holds an earlier job's write-backs takes over the report.
  logic   wb_drain_q;
  frame_t wb_frame_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_drain_q <= 1'b0;
      wb_frame_q <= '0;
    end else if (job_done) begin
      wb_drain_q <= 1'b1;
      wb_frame_q <= job_ctx.frame_num[0];
    end else if (wb_done_o) begin
      wb_drain_q <= 1'b0;
    end
  end

  assign wb_done_o       = wb_drain_q && !hist_wb_valid_o;
  assign wb_done_frame_o = wb_frame_q;

  // Record lists and the ONU walk
  gd_burst_link #(
    .NUM_ONUS  (NUM_ONUS),
    .NUM_ALLOCS(NUM_ALLOCS)
  ) u_link (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .job_open_i       (job_open),
    .job_drop_i       (job_drop),
    .rotation_i       (job_ctx.rotation),
    .job_received_o   (job_received),
    .grant_rec_i      (grant_rec_i),
    .grant_rec_valid_i(grant_rec_valid_i),
    .grant_rec_ready_o(grant_rec_ready_o),
    .grant_job_last_i (grant_job_last_i),
    .item_valid_o     (item_valid),
    .item_ready_i     (item_ready),
    .item_o           (item)
  );

  // Placement and write-back
  gd_burst_pack #(
    .NUM_ALLOCS(NUM_ALLOCS)
  ) u_pack (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .rate_i         (job_ctx.cfg.rate),
    .cycle_len_i    (job_ctx.cfg.cycle_len),
    .profiles_i     (job_ctx.cfg.profile),
    .dyn_start_i    (job_ctx.dyn_start),
    .first_frame_i  (job_ctx.frame_num[0]),
    .item_valid_i   (item_valid),
    .item_ready_o   (item_ready),
    .item_i         (item),
    .map_write_o    (map_write),
    .map_entry_o    (map_entry),
    .map_room_i     (map_room),
    .placed_o       (placed),
    .frame_count_o  (frame_count),
    .job_done_o     (job_done),
    .hist_wb_o      (hist_wb_o),
    .hist_wb_valid_o(hist_wb_valid_o),
    .hist_wb_ready_i(hist_wb_ready_i),
    .shortened_o    (shortened)
  );

  // Placed pieces of the cycles in flight
  gd_burst_map #(
    .NUM_ALLOCS(NUM_ALLOCS)
  ) u_map (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .write_i     (map_write),
    .entry_i     (map_entry),
    .room_o      (map_room),
    .rewind_i    (map_rewind),
    .scan_i      (map_scan),
    .read_i      (map_read),
    .read_grant_o(map_read_grant),
    .read_valid_o(map_read_valid),
    .entry_o     (map_read_entry),
    .skip_i      (map_skip),
    .skip_count_i(map_skip_count)
  );

  // Frame maps in frame order
  gd_burst_asm #(
    .PORT      (PORT),
    .NUM_ONUS  (NUM_ONUS),
    .NUM_ALLOCS(NUM_ALLOCS)
  ) u_asm (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .head_valid_i       ((live != '0) && head_ctx.cfg_valid),
    .head_rate_on_i     (head_ctx.cfg.rate != RateOff),
    .head_frames_i      (cycle_frames(head_ctx.cfg.cycle_len)),
    .head_seen_i        (head_ctx.seen),
    .head_frame_num_i   (head_ctx.frame_num),
    .head_frame_tag_i   (head_ctx.frame_tag),
    .head_placed_i      (head_ctx.placed),
    .head_late_i        (head_ctx.late),
    .head_count_i       (head_ctx.count),
    .head_job_done_i    (job_q != head_q),
    .head_newer_i       (live > PtrW'(1)),
    .head_profiles_i    (head_ctx.cfg.profile),
    .head_frame_len_i   (frame_words(head_ctx.cfg.rate)),
    .head_report_words_i(head_ctx.cfg.report_words),
    .head_dyn_start_i   (head_ctx.dyn_start),
    .head_win_plan_i    (head_ctx.win_plan),
    .retire_o           (retire),
    .map_rewind_o       (map_rewind),
    .map_scan_o         (map_scan),
    .map_read_o         (map_read),
    .map_read_grant_i   (map_read_grant),
    .map_read_valid_i   (map_read_valid),
    .map_entry_i        (map_read_entry),
    .map_skip_o         (map_skip),
    .map_skip_count_o   (map_skip_count),
    .cal_grant_i        (cal_grant_i),
    .cal_grant_valid_i  (cal_grant_valid_i),
    .cal_grant_ready_o  (cal_grant_ready_o),
    .onu_awake_i        (onu_awake_i),
    .onu_awake_tag_i    (onu_awake_tag_i),
    .pwr_frame_ready_i  (pwr_frame_ready_i),
    .snapshot_i         (frame_evt_i.snapshot),
    .snapshot_tag_i     (frame_evt_i.epoch[FrameTagW-1:0]),
    .onu_burst_o        (onu_burst_o),
    .onu_burst_valid_o  (onu_burst_valid_o),
    .rep_grant_i        (rep_grant_i),
    .rep_grant_valid_i  (rep_grant_valid_i),
    .rep_grant_ready_o  (rep_grant_ready_o),
    .hist_trim_o        (hist_trim_o),
    .hist_trim_valid_o  (hist_trim_valid_o),
    .hist_trim_ready_i  (hist_trim_ready_i),
    .rng_mark_o         (rng_mark_o),
    .rng_mark_valid_o   (rng_mark_valid_o),
    .map_tdata_o        (map_tdata_o),
    .map_tvalid_o       (map_tvalid_o),
    .map_tready_i       (map_tready_i),
    .map_tlast_o        (map_tlast_o)
  );

  // Events
  always_comb begin
    port_evt_o                 = '0;
    port_evt_o.burst_shortened = shortened;
  end

  // Inputs that the burst builder does not use
  logic unused_inputs;
  assign unused_inputs = ^{frame_evt_i.frame_start, frame_evt_i.deadline,
                           frame_evt_i.epoch[EpochW-1:FrameTagW],
                           frame_evt_i.cycle_count[FrameW-1:OnuIdxW], grant_summary_i};

  // Context fields that one side does not read
  logic unused_ctx;
  assign unused_ctx = ^{job_ctx.frame_num[MaxCycleFrames-1:1], job_ctx.frame_tag, job_ctx.seen,
                        job_ctx.placed, head_ctx.regions_taken,
                        job_ctx.count, job_ctx.cfg.report_words, job_ctx.win_plan,
                        head_ctx.rotation, head_ctx.received};

  // Parameter checks
  `GD_ASSERT_PARAM(a_port_param, PORT < MaxPorts)
  `GD_ASSERT_PARAM(a_onus_param,
                   NUM_ONUS >= 4 && NUM_ONUS <= MaxOnus && (NUM_ONUS & (NUM_ONUS - 1)) == 0)
  `GD_ASSERT_PARAM(
    a_allocs_param,
    NUM_ALLOCS >= 8 && NUM_ALLOCS <= MaxAllocs && (NUM_ALLOCS & (NUM_ALLOCS - 1)) == 0)

  // Context checks
  `GD_COVER(c_cycle_skipped, skip_cycle, clk_i, rst_ni)
  `GD_ASSERT(a_ctx_order, (pending <= live) && (live <= PtrW'(CtxDepth)), clk_i, rst_ni)
  `GD_ASSERT(a_snapshot_count, add_snapshot |-> (ctx_q[newest_idx].seen < 3'(MaxCycleFrames)),
             clk_i, rst_ni)
  `GD_ASSERT(a_retire_done, retire |-> (job_q != head_q), clk_i, rst_ni)
  `GD_ASSERT(a_placed_job, (placed || job_done) |-> (pending != '0), clk_i, rst_ni)
  `GD_ASSERT(a_no_skip_busy, job_skip |-> !job_done, clk_i, rst_ni)
  `GD_ASSERT(
    a_late_unreceived,
    job_late_i |-> (live != '0) && !ctx_q[newest_idx].received && !ctx_q[newest_idx].late && (pending != '0),
    clk_i, rst_ni)
  `GD_ASSERT(a_late_no_records, job_ctx.late && (pending != '0) |-> !job_received, clk_i, rst_ni)
  `GD_ASSERT(a_record_after_place, grant_rec_ready_o && !job_drop |-> job_ctx.regions_taken, clk_i,
             rst_ni)
  `GD_ASSERT_KNOWN(a_snapshot_known, frame_evt_i.snapshot, clk_i, rst_ni)
  `GD_ASSERT_STABLE_HS(a_hist_stable, hist_wb_valid_o, hist_wb_ready_i, hist_wb_o, clk_i, rst_ni)

  `GD_ASSERT_KNOWN(a_stage_enable_known, stage_enable, clk_i, rst_ni)

`ifndef SYNTHESIS
  // Check the regions of the cycle taken with the job
  logic regions_inside;

  always_comb begin
    regions_inside = 1'b1;
    for (int k = 0; k < MaxCycleFrames; k++) begin
      if (3'(k) < cycle_frames(job_ctx.cfg.cycle_len)) begin
        if (job_ctx.dyn_start[k] > frame_words(job_ctx.cfg.rate)) begin
          regions_inside = 1'b0;
        end
        if (job_ctx.win_plan[k].present &&
            (32'(job_ctx.win_plan[k].start) + 32'(job_ctx.win_plan[k].size) >
             32'(job_ctx.dyn_start[k]))) begin
          regions_inside = 1'b0;
        end
      end
    end
  end

  `GD_ASSERT(a_regions_inside, job_received |-> regions_inside, clk_i, rst_ni)

  // Records that wait for the end of the placement
  logic record_waits;

  assign record_waits = ((|grant_rec_valid_i) || grant_job_last_i) && (pending != '0) &&
                        job_ctx.cfg_valid && (job_ctx.cfg.rate != RateOff) &&
                        !job_ctx.regions_taken;

  `GD_COVER(c_record_waits_place, record_waits, clk_i, rst_ni)

  // Check that taken regions stay until the context is opened again. The last values are kept in
  // flops of their own, because Verilator compared $past of a wire in this loop with the wrong
  // context.
  for (genvar c = 0; c < CtxDepth; c++) begin : g_regions_checks
    logic                                             taken;
    logic [$bits(dyn_starts_t)+$bits(win_plan_t)-1:0] regions;
    logic                                             taken_last_q;
    logic [$bits(dyn_starts_t)+$bits(win_plan_t)-1:0] regions_last_q;

    assign taken   = ctx_q[c].regions_taken;
    assign regions = {ctx_q[c].dyn_start, ctx_q[c].win_plan};

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        taken_last_q   <= 1'b0;
        regions_last_q <= '0;
      end else begin
        taken_last_q   <= taken;
        regions_last_q <= regions;
      end
    end

    `GD_ASSERT(a_regions_held, taken && taken_last_q |-> (regions == regions_last_q), clk_i, rst_ni)
  end
`endif

endmodule
