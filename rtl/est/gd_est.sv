// Demand estimation

`include "gd_assert.svh"

module gd_est
  import gd_pkg::*;
  import gd_est_pkg::*;
#(
  parameter int unsigned NUM_ONUS   = 256,
  parameter int unsigned NUM_ALLOCS = 1024,
  parameter int unsigned EPOCH_BITS = EpochW
) (
  input  logic                        clk_i,
  input  logic                        rst_ni,
  output logic                        init_done_o,
  input  port_cfg_t                   port_cfg_i,
  input  frame_evt_t                  frame_evt_i,
  input  est_rec_t                    est_rec_i,
  input  logic                        est_rec_valid_i,
  output logic                        est_rec_ready_o,
  input  sla_copy_t                   sla_copy_i,
  input  logic                        sla_copy_valid_i,
  output logic                        sla_copy_ready_o,
  input  onu_copy_t                   onu_copy_i,
  input  logic                        onu_copy_valid_i,
  output logic                        onu_copy_ready_o,
  input  logic                        copy_done_i,
  input  logic                        job_open_i,
  input  logic                        job_late_i,
  output logic                        gather_ready_o,
  input  logic                        gather_start_i,
  output gather_item_t [         1:0] gather_item_o,
  output logic         [         1:0] gather_item_valid_o,
  input  logic         [         1:0] gather_item_ready_i,
  output logic         [         1:0] gather_done_o,
  input  alloc_idx_t                  gen_req_index_i,
  input  logic                        gen_req_valid_i,
  output logic                        gen_req_ready_o,
  output gen_t                        gen_rsp_gen_o,
  output logic                        gen_rsp_valid_o,
  input  alloc_idx_t                  pwr_gen_req_index_i,
  input  logic                        pwr_gen_req_valid_i,
  output logic                        pwr_gen_req_ready_o,
  output gen_t                        pwr_gen_rsp_gen_o,
  output logic                        pwr_gen_rsp_valid_o,
  input  logic         [NUM_ONUS-1:0] onu_gather_i,
  input  logic                        ranged_i,
  input  onu_t                        ranged_onu_i,
  input  logic         [NUM_ONUS-1:0] onu_awake_i,
  input  logic                        pwr_frame_ready_i,
  input  hist_trim_t                  hist_trim_i,
  input  logic                        hist_trim_valid_i,
  output logic                        hist_trim_ready_o,
  input  hist_wb_t                    hist_wb_i,
  input  logic                        hist_wb_valid_i,
  output logic                        hist_wb_ready_o,
  input  logic                        wb_done_i,
  input  frame_t                      wb_done_frame_i,
  output port_evt_t                   port_evt_o
);

  localparam int unsigned Half = NUM_ALLOCS / 2;
  localparam int unsigned PosW = $clog2(Half);
  localparam int unsigned IndexW = $clog2(NUM_ALLOCS);
  localparam int unsigned OnuIdxW = $clog2(NUM_ONUS);
  localparam int unsigned SweepW = IndexW + 1;
  localparam int unsigned EventDepth = 4;

  // Sequencer state
  est_state_e                              state_q;
  logic         [                PosW-1:0] init_pos_q;
  logic                                    init_done_q;
  epoch_t                                  epoch_q;
  logic                                    boundary_q;
  logic                                    job_q;
  rec_frame_t                              cycle_first_q;
  rec_frame_t                              cycle_last_q;
  epoch_t                                  job_epoch_q;
  frame_t                                  job_frame_q;
  epoch_t                                  last_job_epoch_q;
  frame_t                                  last_job_frame_q;
  epoch_t                                  wb_epoch;
  count_t                                  job_count_q;
  logic                                    copy_done_q;
  logic         [              IndexW-1:0] sweep_pos_q;
  logic         [              SweepW-1:0] sweep_left_q;
  rec_frame_t                              sweep_frame_q;
  logic                                    gather_ready_q;
  logic                                    rate_on_q;
  logic         [                     3:0] job_stale_q;
  cycle_len_e                              job_cycle_len_q;
  logic         [                     7:0] job_poll_size_q;
  logic                                    renumber_q;
  logic                                    rearm;

  // Active ONU bits
  logic         [            NUM_ONUS-1:0] onu_valid_q;
  profile_idx_t [            NUM_ONUS-1:0] onu_profile_q;

  // Active-alloc and parked-alloc bitmaps, one word per half
  logic         [                Half-1:0] bitmap_q         [2];
  logic         [                Half-1:0] parked_q         [2];

  // Parked lists
  logic                                    copy_hit_q;
  logic                                    return_all;
  logic                                    lane_start;
  logic                                    park_busy;
  logic         [                     1:0] park_push;
  logic         [                     1:0] park_ret;
  logic         [                PosW-1:0] park_ret_pos     [2];
  logic         [             OnuIdxW-1:0] lane_park_onu    [2];

  // Update pipeline
  est_op_t                                 op;
  logic                                    op_valid;
  logic                                    op_ready;
  logic         [                     1:0] apply_read;
  logic         [                PosW-1:0] apply_read_pos;
  logic         [                     1:0] apply_write;
  logic         [                PosW-1:0] apply_write_pos;
  est_entry_t                              apply_write_data;
  logic         [                     1:0] apply_inflight;
  logic                                    apply_set;
  logic                                    apply_set_half;
  logic         [                PosW-1:0] apply_set_pos;
  logic                                    apply_bad_tag;
  logic         [                     1:0] gen_block;

  // Gather lanes
  logic         [                     1:0] lane_busy;
  logic         [                     1:0] lane_active;
  logic         [                     1:0] lane_read;
  logic         [                PosW-1:0] lane_read_pos    [2];
  logic         [                     1:0] lane_clear;
  logic         [                     1:0] lane_park;
  logic         [                PosW-1:0] lane_clear_pos   [2];
  logic         [                     1:0] lane_set;
  est_entry_t   [                     1:0] ram_rdata;
  logic         [                PosW-1:0] rot;

  // Snapshot events wait here for their markers
  snap_evt_t                               evt_in;
  snap_evt_t                               evt;
  logic                                    evt_valid;
  logic                                    evt_push_ready;
  logic                                    marker_take;
  logic         [$clog2(EventDepth+1)-1:0] evt_count;

  assign evt_in.boundary    = frame_evt_i.boundary;
  assign evt_in.job         = frame_evt_i.boundary & job_open_i;
  assign evt_in.map_frame   = frame_evt_i.map_frame;
  assign evt_in.cycle_count = frame_evt_i.cycle_count;
  assign evt_in.epoch       = frame_evt_i.epoch;

  gd_fifo #(
    .WIDTH($bits(snap_evt_t)),
    .DEPTH(EventDepth)
  ) u_events (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (frame_evt_i.snapshot),
    .in_ready_o (evt_push_ready),
    .in_data_i  (evt_in),
    .out_valid_o(evt_valid),
    .out_ready_i(marker_take),
    .out_data_o (evt),
    .count_o    (evt_count)
  );

  // Drop a late job, whether its marker has been taken or its event still waits here. Late jobs
  // are cancelled in order, so a count of the waiting events whose jobs are cancelled serves.
  localparam int unsigned CancelW = $clog2(EventDepth + 1);

  logic               job_live_q;
  logic [CancelW-1:0] cancel_count_q;
  logic               cancel_live;
  logic               cancel_queued;
  logic               evt_cancelled;
  logic               take_job;

  assign cancel_live   = job_late_i && job_live_q;
  assign cancel_queued = job_late_i && !job_live_q;
  assign evt_cancelled = (cancel_count_q != '0) || cancel_queued;
  assign take_job      = marker_take && evt.job && !evt_cancelled;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cancel_count_q <= '0;
    end else begin
      cancel_count_q <= cancel_count_q + CancelW'(cancel_queued) -
                        CancelW'(marker_take && evt.job && evt_cancelled);
    end
  end

  // Take a marker once the gather of the last job has read every entry
  logic head_marker;
  logic job_pending;

  assign head_marker = est_rec_valid_i && est_rec_i.marker;
  assign job_pending = gather_ready_q || park_busy || (lane_active != '0);
  assign marker_take = (state_q == EstRun) && head_marker && !job_pending;

  // Sweep length
  logic [SweepW-1:0] sweep_span;
  logic [SweepW-1:0] sweep_count;

  assign sweep_span  = SweepW'(NUM_ALLOCS) >> port_cfg_i.poll_interval_log2;
  assign sweep_count = (sweep_span == '0) ? SweepW'(1) : sweep_span;

  // Build the operation of each source
  est_op_t rec_op;
  est_op_t copy_op;
  est_op_t sweep_op;
  est_op_t wb_op;
  est_op_t trim_op;

  always_comb begin
    rec_op                               = '0;
    rec_op.kind                          = OpRecord;
    rec_op.index                         = est_rec_i.tag.index;
    rec_op.access                        = (32'(est_rec_i.tag.index) < NUM_ALLOCS) && rate_on_q;
    rec_op.epoch                         = epoch_q;
    rec_op.data.rec.op.report_valid      = est_rec_i.report_valid;
    rec_op.data.rec.op.gen               = est_rec_i.tag.gen;
    rec_op.data.rec.op.frame             = est_rec_i.frame;
    rec_op.data.rec.op.occupancy         = est_rec_i.occupancy;
    rec_op.data.rec.op.used              = est_rec_i.used;
    rec_op.data.rec.op.cycle_last        = cycle_last_q;

    copy_op                              = '0;
    copy_op.kind                         = OpCopy;
    copy_op.index                        = sla_copy_i.index;
    copy_op.access                       = (32'(sla_copy_i.index) < NUM_ALLOCS);
    copy_op.epoch                        = epoch_q;
    copy_op.data.copy.sla                = sla_copy_i.sla;
    copy_op.data.copy.recip              = sla_copy_i.recip;

    sweep_op                             = '0;
    sweep_op.kind                        = OpSweep;
    sweep_op.index                       = alloc_idx_t'(sweep_pos_q);
    sweep_op.access                      = 1'b1;
    sweep_op.epoch                       = epoch_q;
    sweep_op.data.sweep.op.frame         = sweep_frame_q;
    sweep_op.data.sweep.op.stale_limit   = port_cfg_i.stale_limit;
    sweep_op.data.sweep.op.poll_interval = port_cfg_i.poll_interval_log2;

    wb_op                                = '0;
    wb_op.kind                           = OpWriteBack;
    wb_op.index                          = hist_wb_i.index;
    wb_op.access                         = (32'(hist_wb_i.index) < NUM_ALLOCS);
    wb_op.epoch                          = wb_epoch;
    wb_op.data.wb.op.first_frame         = hist_wb_i.first_frame[RecFrameW-1:0];
    wb_op.data.wb.op.cycle_len           = hist_wb_i.cycle_len;
    wb_op.data.wb.op.packed_words        = hist_wb_i.packed_words;
    wb_op.data.wb.op.credit              = hist_wb_i.credit;
    wb_op.data.wb.op.credit_write        = hist_wb_i.credit_write;

    trim_op                              = '0;
    trim_op.kind                         = OpTrim;
    trim_op.index                        = hist_trim_i.index;
    trim_op.access                       = (32'(hist_trim_i.index) < NUM_ALLOCS);
    trim_op.epoch                        = epoch_q;
    trim_op.data.trim.op.frame           = hist_trim_i.frame[RecFrameW-1:0];
    trim_op.data.trim.op.words           = hist_trim_i.words;
  end

  // Take the epoch of the job that packed the write-back. A write-back of the last job can
  // still arrive after the marker of the next boundary.
  assign wb_epoch = ((hist_wb_i.first_frame != job_frame_q) &&
                     (hist_wb_i.first_frame == last_job_frame_q)) ? last_job_epoch_q : job_epoch_q;

  // Select the operation of this cycle
  logic sel_rec;
  logic rec_hold;
  logic sel_copy;
  logic sel_sweep;
  logic sel_wb;
  logic sel_trim;

  always_comb begin
    sel_rec   = 1'b0;
    sel_copy  = 1'b0;
    sel_sweep = 1'b0;
    sel_wb    = 1'b0;
    sel_trim  = 1'b0;
    unique case (state_q)
      EstRun: begin
        if (!marker_take) begin
          if (hist_wb_valid_i) begin
            sel_wb = 1'b1;
          end else if (hist_trim_valid_i) begin
            sel_trim = 1'b1;
          end else if (est_rec_valid_i && !est_rec_i.marker && !rec_hold) begin
            sel_rec = 1'b1;
          end
        end
      end
      EstCopy: begin
        sel_copy = sla_copy_valid_i;
      end
      EstSweep: begin
        sel_sweep = pwr_frame_ready_i;
      end
      default: begin
      end
    endcase
  end

  always_comb begin
    op = sweep_op;
    if (sel_wb) begin
      op = wb_op;
    end else if (sel_trim) begin
      op = trim_op;
    end else if (sel_rec) begin
      op = rec_op;
    end else if (sel_copy) begin
      op = copy_op;
    end
  end

  assign op_valid          = sel_rec || sel_copy || sel_sweep || sel_wb || sel_trim;
  assign est_rec_ready_o   = marker_take || (sel_rec && op_ready);
  assign sla_copy_ready_o  = sel_copy && op_ready;
  assign onu_copy_ready_o  = (state_q == EstCopy);
  assign hist_wb_ready_o   = sel_wb && op_ready;
  assign hist_trim_ready_o = sel_trim && op_ready;

  // Sequence the snapshot steps
  logic copy_seen;
  logic copy_end;
  logic sweep_step;
  logic sweep_end;
  logic init_end;

  assign copy_seen = copy_done_q || copy_done_i;
  assign copy_end = (state_q == EstCopy) && copy_seen && !sla_copy_valid_i && !onu_copy_valid_i;
  assign sweep_step = sel_sweep && op_ready;
  assign sweep_end = sweep_step && (sweep_left_q == SweepW'(1));
  assign init_end = (state_q == EstInit) && (init_pos_q == PosW'(Half - 1));

  // A larger stale limit can give demand again to an entry whose bit the gather cleared for a
  // stale report, so set every bit when a commit raises the limit over that of the last copy.
  // The first commit always sets them, which costs one walk over every entry.
  assign rearm = copy_end && ((port_cfg_i.stale_limit > job_stale_q) || renumber_q);

  // Note a snapshot whose map frame does not follow the last one. A renumbering to lower numbers
  // can make a stale report count again, so the next copy sets every bit as for a raised limit.
  rec_frame_t next_frame;

  assign next_frame = sweep_frame_q + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      renumber_q <= 1'b0;
    end else if (marker_take && (evt.map_frame[RecFrameW-1:0] != next_frame)) begin
      renumber_q <= 1'b1;
    end else if (copy_end) begin
      renumber_q <= 1'b0;
    end
  end

  // Hold the settings of the job, so that a gather that starts late still uses them. Records
  // take the rate of the last commit copy, so a record ahead of a boundary marker sees the rate
  // of the DBA cycle that accepted it and a record behind it sees the rate of the commit.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rate_on_q       <= 1'b0;
      cycle_last_q    <= '0;
      job_stale_q     <= '0;
      job_cycle_len_q <= Cycle1;
      job_poll_size_q <= '0;
    end else if (copy_end) begin
      rate_on_q       <= (port_cfg_i.rate != RateOff);
      cycle_last_q    <= cycle_first_q + RecFrameW'(cycle_frames(port_cfg_i.cycle_len)) - 1'b1;
      job_stale_q     <= port_cfg_i.stale_limit;
      job_cycle_len_q <= port_cfg_i.cycle_len;
      job_poll_size_q <= port_cfg_i.poll_size;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q          <= EstInit;
      init_pos_q       <= '0;
      init_done_q      <= 1'b0;
      epoch_q          <= '0;
      boundary_q       <= 1'b0;
      job_q            <= 1'b0;
      cycle_first_q    <= '0;
      job_epoch_q      <= '0;
      job_frame_q      <= '0;
      last_job_epoch_q <= '0;
      last_job_frame_q <= '0;
      job_count_q      <= '0;
      copy_done_q      <= 1'b0;
      sweep_pos_q      <= '0;
      sweep_left_q     <= '0;
      sweep_frame_q    <= '0;
      gather_ready_q   <= 1'b0;
    end else begin
      copy_done_q <= copy_seen && !copy_end;

      unique case (state_q)
        EstInit: begin
          init_pos_q <= init_pos_q + 1'b1;
          if (init_end) begin
            state_q     <= EstRun;
            init_done_q <= 1'b1;
          end
        end

        EstRun: begin
          if (marker_take) begin
            epoch_q       <= epoch_q + 1'b1;
            boundary_q    <= evt.boundary;
            job_q         <= take_job;
            sweep_frame_q <= evt.map_frame[RecFrameW-1:0];
            if (evt.boundary) begin
              cycle_first_q <= evt.map_frame[RecFrameW-1:0];
              state_q       <= EstCopy;
            end else begin
              sweep_left_q <= sweep_count;
              state_q      <= EstSweep;
            end

            // Keep the epochs of the last two jobs for their write-backs
            if (take_job) begin
              job_epoch_q      <= epoch_q + 1'b1;
              job_frame_q      <= evt.map_frame;
              last_job_epoch_q <= job_epoch_q;
              last_job_frame_q <= job_frame_q;
              job_count_q      <= evt.cycle_count;
            end
          end
        end

        EstCopy: begin
          if (copy_end) begin
            sweep_left_q <= sweep_count;
            state_q      <= EstSweep;
          end
        end

        EstSweep: begin
          if (sweep_step) begin
            sweep_pos_q  <= sweep_pos_q + 1'b1;
            sweep_left_q <= sweep_left_q - 1'b1;
          end
          if (sweep_end) begin
            state_q <= EstRun;
            if (job_q && rate_on_q) begin
              gather_ready_q <= 1'b1;
            end
          end
        end

        default: begin
          state_q <= EstInit;
        end
      endcase

      if (gather_start_i) begin
        gather_ready_q <= 1'b0;
      end

      // Forget a late job, so that its write-backs are never expected
      if (cancel_live) begin
        job_q          <= 1'b0;
        gather_ready_q <= 1'b0;
        job_epoch_q    <= last_job_epoch_q;
        job_frame_q    <= last_job_frame_q;
      end
    end
  end

  // Follow the taken job until its gather starts, or until no gather can come
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_live_q <= 1'b0;
    end else if (take_job) begin
      job_live_q <= 1'b1;
    end else if (gather_start_i || job_late_i || (sweep_end && !rate_on_q)) begin
      job_live_q <= 1'b0;
    end
  end

  assign init_done_o    = init_done_q;
  assign gather_ready_o = gather_ready_q;

  // Store the active ONU bits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      onu_valid_q   <= '0;
      onu_profile_q <= '0;
    end else if (onu_copy_valid_i && onu_copy_ready_o && ((32'(onu_copy_i.onu) >> OnuIdxW) == 0)) begin
      onu_valid_q[onu_copy_i.onu[OnuIdxW-1:0]]   <= onu_copy_i.entry.valid;
      onu_profile_q[onu_copy_i.onu[OnuIdxW-1:0]] <= onu_copy_i.entry.profile;
    end
  end

  // Poll only the valid ONUs that are awake in the frame, as settled at this snapshot. The
  // sweep waits for the settled frame, and the awake bits hold until the next snapshot.
  logic [NUM_ONUS-1:0] onu_poll;

  assign onu_poll = onu_valid_q & onu_awake_i;

  // Apply records, copies, sweep marks and write-backs
  gd_est_apply #(
    .NUM_ONUS  (NUM_ONUS),
    .NUM_ALLOCS(NUM_ALLOCS),
    .EPOCH_BITS(EPOCH_BITS)
  ) u_apply (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .op_i        (op),
    .op_valid_i  (op_valid),
    .op_ready_o  (op_ready),
    .block_i     (lane_busy | gen_block),
    .onu_poll_i  (onu_poll),
    .read_o      (apply_read),
    .read_pos_o  (apply_read_pos),
    .rdata_i     (ram_rdata),
    .write_o     (apply_write),
    .write_pos_o (apply_write_pos),
    .write_data_o(apply_write_data),
    .inflight_o  (apply_inflight),
    .set_o       (apply_set),
    .set_half_o  (apply_set_half),
    .set_pos_o   (apply_set_pos),
    .bad_tag_o   (apply_bad_tag)
  );

  // Serve generation reads once the commit copy of the last boundary has been applied, on a
  // cycle in which the half has no other access. A read that has waited holds new updates of
  // its half until the updates in flight are out, so that records cannot starve it.
  localparam int unsigned GenWaitLimit = 4;

  logic                                gen_open_q;
  logic [$clog2(GenWaitLimit + 1)-1:0] gen_wait_q;
  logic                                gen_half;
  logic [                    PosW-1:0] gen_pos;
  logic                                gen_free;
  logic                                gen_take;
  logic                                gen_rsp_half_q;

  assign gen_half = gen_req_index_i[0];
  assign gen_pos = gen_req_index_i[PosW:1];
  assign gen_free = !apply_read[gen_half] && !apply_write[gen_half] && !lane_read[gen_half] &&
                    !apply_inflight[gen_half] && (state_q != EstInit);
  assign gen_take = gen_req_valid_i && gen_open_q && gen_free;
  assign gen_req_ready_o = gen_take;

  // Serve the reads of gd_pwr the same way, after those of gd_cal in a half that both want
  logic [$clog2(GenWaitLimit + 1)-1:0] pwr_wait_q;
  logic                                pwr_half;
  logic [                    PosW-1:0] pwr_pos;
  logic                                pwr_free;
  logic                                pwr_take;
  logic                                pwr_rsp_half_q;

  assign pwr_half = pwr_gen_req_index_i[0];
  assign pwr_pos = pwr_gen_req_index_i[PosW:1];
  assign pwr_free = !apply_read[pwr_half] && !apply_write[pwr_half] && !lane_read[pwr_half] &&
                    !apply_inflight[pwr_half] && (state_q != EstInit) &&
                    !(gen_take && (gen_half == pwr_half));
  assign pwr_take = pwr_gen_req_valid_i && gen_open_q && pwr_free;
  assign pwr_gen_req_ready_o = pwr_take;

  always_comb begin
    gen_block = '0;
    if (gen_req_valid_i && gen_open_q && gen_wait_q == GenWaitLimit[$bits(gen_wait_q)-1:0]) begin
      gen_block[gen_half] = 1'b1;
    end
    if (pwr_gen_req_valid_i && gen_open_q && pwr_wait_q == GenWaitLimit[$bits(
        pwr_wait_q
      )-1:0]) begin
      gen_block[pwr_half] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_open_q      <= 1'b0;
      gen_wait_q      <= '0;
      gen_rsp_valid_o <= 1'b0;
      gen_rsp_half_q  <= 1'b0;
    end else begin
      if (frame_evt_i.snapshot && frame_evt_i.boundary) begin
        gen_open_q <= 1'b0;
      end else if (copy_end) begin
        gen_open_q <= 1'b1;
      end
      if (gen_take || !gen_req_valid_i || !gen_open_q) begin
        gen_wait_q <= '0;
      end else if (gen_wait_q != GenWaitLimit[$bits(gen_wait_q)-1:0]) begin
        gen_wait_q <= gen_wait_q + 1'b1;
      end
      gen_rsp_valid_o <= gen_take;
      if (gen_take) begin
        gen_rsp_half_q <= gen_half;
      end
    end
  end

  assign gen_rsp_gen_o = ram_rdata[gen_rsp_half_q].gen;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pwr_wait_q          <= '0;
      pwr_gen_rsp_valid_o <= 1'b0;
      pwr_rsp_half_q      <= 1'b0;
    end else begin
      if (pwr_take || !pwr_gen_req_valid_i || !gen_open_q) begin
        pwr_wait_q <= '0;
      end else if (pwr_wait_q != GenWaitLimit[$bits(pwr_wait_q)-1:0]) begin
        pwr_wait_q <= pwr_wait_q + 1'b1;
      end
      pwr_gen_rsp_valid_o <= pwr_take;
      if (pwr_take) begin
        pwr_rsp_half_q <= pwr_half;
      end
    end
  end

  assign pwr_gen_rsp_gen_o = ram_rdata[pwr_rsp_half_q].gen;

  // Return every parked entry at the next gather when a commit copy writes one, since its ONU
  // may have changed while the entry stays in the list of the old ONU
  assign return_all = gather_start_i && copy_hit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_hit_q <= 1'b0;
    end else if (rearm || return_all) begin
      copy_hit_q <= 1'b0;
    end else if (sla_copy_ready_o && parked_q[sla_copy_i.index[0]][sla_copy_i.index[PosW:1]]) begin
      copy_hit_q <= 1'b1;
    end
  end

  // Return the parked entries of the ONUs that woke since the last gather, then start the lanes
  gd_est_park #(
    .NUM_ONUS  (NUM_ONUS),
    .NUM_ALLOCS(NUM_ALLOCS)
  ) u_park (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .start_i     (gather_start_i),
    .all_i       (copy_hit_q),
    .clear_i     (rearm || return_all),
    .onu_gather_i(onu_gather_i),
    .push_i      (park_push),
    .push_pos_i  (lane_clear_pos),
    .push_onu_i  (lane_park_onu),
    .ret_o       (park_ret),
    .ret_pos_o   (park_ret_pos),
    .busy_o      (park_busy),
    .done_o      (lane_start)
  );

  // Rotation start of the job
  always_comb begin
    for (int b = 0; b < PosW; b++) begin
      rot[b] = job_count_q[PosW-1-b];
    end
  end

  for (genvar h = 0; h < 2; h++) begin : g_half
    logic                  init_write;
    logic                  ram_req;
    logic                  ram_write;
    logic       [PosW-1:0] ram_addr;
    est_entry_t            ram_wdata;
    logic       [Half-1:0] set_bits;
    logic       [Half-1:0] clear_bits;
    logic       [Half-1:0] park_bits;
    logic       [Half-1:0] ret_bits;

    // Share the single port: the initialization, the update reads and writes, and the gather
    // reads never meet in one cycle
    assign init_write = (state_q == EstInit);
    assign ram_req    = init_write || apply_read[h] || apply_write[h] || lane_read[h] ||
                        (gen_take && (gen_half == h[0])) || (pwr_take && (pwr_half == h[0]));
    assign ram_write = init_write || apply_write[h];
    assign ram_wdata = init_write ? '0 : apply_write_data;

    always_comb begin
      if (init_write) begin
        ram_addr = init_pos_q;
      end else if (apply_write[h]) begin
        ram_addr = apply_write_pos;
      end else if (apply_read[h]) begin
        ram_addr = apply_read_pos;
      end else if (gen_take && (gen_half == h[0])) begin
        ram_addr = gen_pos;
      end else if (pwr_take && (pwr_half == h[0])) begin
        ram_addr = pwr_pos;
      end else begin
        ram_addr = lane_read_pos[h];
      end
    end

    gd_ram_1rw #(
      .DEPTH(Half),
      .WIDTH($bits(est_entry_t))
    ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_req),
      .write_i(ram_write),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata[h])
    );

    // Walk, read and clear this half
    assign lane_set[h] = apply_set && (apply_set_half == h[0]);

    gd_est_gather #(
      .NUM_ONUS  (NUM_ONUS),
      .NUM_ALLOCS(NUM_ALLOCS),
      .EPOCH_BITS(EPOCH_BITS),
      .LANE      (h)
    ) u_gather (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (lane_start),
      .rot_i           (rot),
      .job_epoch_i     (job_epoch_q),
      .job_frame_i     (job_frame_q[RecFrameW-1:0]),
      .stale_limit_i   (job_stale_q),
      .cycle_len_i     (job_cycle_len_q),
      .poll_size_i     (job_poll_size_q),
      .apply_inflight_i(apply_inflight[h]),
      .bits_i          (bitmap_q[h]),
      .set_i           (lane_set[h]),
      .set_pos_i       (apply_set_pos),
      .clear_o         (lane_clear[h]),
      .park_o          (lane_park[h]),
      .park_onu_o      (lane_park_onu[h]),
      .clear_pos_o     (lane_clear_pos[h]),
      .onu_valid_i     (onu_valid_q),
      .onu_gather_i    (onu_gather_i),
      .ranged_i        (ranged_i),
      .ranged_onu_i    (ranged_onu_i),
      .onu_profile_i   (onu_profile_q),
      .read_o          (lane_read[h]),
      .read_pos_o      (lane_read_pos[h]),
      .rdata_i         (ram_rdata[h]),
      .busy_o          (lane_busy[h]),
      .active_o        (lane_active[h]),
      .item_o          (gather_item_o[h]),
      .item_valid_o    (gather_item_valid_o[h]),
      .item_ready_i    (gather_item_ready_i[h]),
      .done_o          (gather_done_o[h])
    );

    // List a parked entry once. A set of the same bit in that cycle keeps the entry active and
    // unlisted, and an entry that is listed already stays in its list.
    assign park_push[h] = lane_park[h] && !parked_q[h][lane_clear_pos[h]] &&
                          !(lane_set[h] && (apply_set_pos == lane_clear_pos[h]));

    // Update the bitmaps, a set winning over a clear or a park of the same bit
    always_comb begin
      set_bits   = '0;
      clear_bits = '0;
      park_bits  = '0;
      ret_bits   = '0;
      if (lane_set[h]) begin
        set_bits[apply_set_pos] = 1'b1;
      end
      if (lane_clear[h]) begin
        clear_bits[lane_clear_pos[h]] = 1'b1;
      end
      if (park_push[h]) begin
        park_bits[lane_clear_pos[h]] = 1'b1;
      end
      if (park_ret[h]) begin
        ret_bits[park_ret_pos[h]] = 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bitmap_q[h] <= '0;
        parked_q[h] <= '0;
      end else if (rearm) begin
        bitmap_q[h] <= '1;
        parked_q[h] <= '0;
      end else if (return_all) begin
        bitmap_q[h] <= bitmap_q[h] | parked_q[h] | set_bits;
        parked_q[h] <= '0;
      end else begin
        bitmap_q[h] <= (bitmap_q[h] & ~clear_bits) | set_bits | ret_bits;
        parked_q[h] <= (parked_q[h] | park_bits) & ~ret_bits;
      end
    end

    // Port checks
    `GD_ASSERT_ONEHOT0(a_ram_one_user, {
                       init_write,
                       apply_read[h],
                       apply_write[h],
                       lane_read[h],
                       gen_take && (gen_half == h[0]),
                       pwr_take && (pwr_half == h[0])
                       }, clk_i, rst_ni)
    `GD_ASSERT(a_lane_read_alone, lane_read[h] |-> !apply_inflight[h], clk_i, rst_ni)
    `GD_ASSERT(a_park_clears, lane_park[h] |-> lane_clear[h], clk_i, rst_ni)
    `GD_ASSERT(a_return_listed, park_ret[h] |-> parked_q[h][park_ret_pos[h]], clk_i, rst_ni)
    `GD_ASSERT(a_return_alone, park_ret[h] |-> !lane_clear[h] && !lane_park[h], clk_i, rst_ni)
  end

  // Events
  always_comb begin
    port_evt_o                = '0;
    port_evt_o.record_bad_tag = apply_bad_tag;
  end

  // Unused configuration and event fields
  logic unused_inputs;

  assign unused_inputs = ^{port_cfg_i.profile, port_cfg_i.snapshot_offset, port_cfg_i.report_words,
                           port_cfg_i.discovery_period, port_cfg_i.window_len,
                           port_cfg_i.window_words, port_cfg_i.sync_tolerance,
                           port_cfg_i.nominal_period,
                           port_cfg_i.discovery_period, port_cfg_i.window_len,
                           frame_evt_i.frame_start, frame_evt_i.deadline,
                           onu_copy_i.entry.calendar, onu_copy_i.entry.report_alloc,
                           onu_copy_i.entry.doze_frames, onu_copy_i.entry.sleep_frames,
                           onu_copy_i.entry.aware_frames,
                           hist_trim_i.frame[FrameW-1:RecFrameW],
                           job_frame_q[FrameW-1:RecFrameW], job_count_q[CountW-1:PosW],
                           evt.map_frame[FrameW-1:RecFrameW], evt.epoch, evt_count};

  // Follow the records and write-backs of the newest cycle's job, for the record checks below
  logic       cycle_job_q;
  logic       wb_landed_q;
  logic       rec_applied_q;
  logic       rec_newest;
  logic       newest_rec;
  logic       newest_wb;

  // Hold the records behind the boundary marker of a job until its write-backs have landed when
  // the job's first frame is not newer than the last frame of every earlier job. A renumbering
  // to lower numbers can give a late record of an earlier frame the number of a frame that the
  // write-back overwrites, and the record must see the history after the write-back.
  rec_frame_t jobs_last_q;
  logic       jobs_seen_q;
  logic       renumber_hold_q;
  logic       late_hold;
  rec_frame_t hold_last;
  rec_frame_t hold_ahead;
  rec_frame_t hold_newer;

  assign hold_last  = cycle_first_q + RecFrameW'(cycle_frames(port_cfg_i.cycle_len)) - 1'b1;
  assign hold_ahead = jobs_last_q - cycle_first_q;
  assign hold_newer = hold_last - jobs_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      jobs_last_q     <= '0;
      jobs_seen_q     <= 1'b0;
      renumber_hold_q <= 1'b0;
    end else if ((marker_take && evt.boundary) || cancel_live) begin
      renumber_hold_q <= 1'b0;
    end else if (copy_end && cycle_job_q) begin
      renumber_hold_q <= jobs_seen_q && !hold_ahead[RecFrameW-1] && (port_cfg_i.rate != RateOff);
      jobs_seen_q     <= 1'b1;
      if (!jobs_seen_q || !hold_newer[RecFrameW-1]) begin
        jobs_last_q <= hold_last;
      end
    end
  end

  // Hold a record for a frame of the newest cycle until the job's write-backs have landed as
  // well. Such a frame has started, so the record comes first only when the job started its
  // gather after the cycle's first deadline, as after a re-lock edge or in frames shorter than
  // the deadline count.
  assign late_hold = est_rec_valid_i && !est_rec_i.marker && rec_op.access && cycle_job_q &&
                     rec_newest;
  assign rec_hold = (renumber_hold_q || late_hold) && !wb_landed_q;

  assign newest_rec = sel_rec && op_ready && rec_op.access && cycle_job_q && rec_newest;
  assign newest_wb = sel_wb && op_ready && (hist_wb_i.first_frame == job_frame_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_job_q   <= 1'b0;
      wb_landed_q   <= 1'b0;
      rec_applied_q <= 1'b0;
    end else if (marker_take && evt.boundary) begin
      cycle_job_q   <= take_job;
      wb_landed_q   <= 1'b0;
      rec_applied_q <= 1'b0;
    end else if (cancel_live) begin
      cycle_job_q <= 1'b0;
    end else begin
      if (wb_done_i && (wb_done_frame_i == job_frame_q)) begin
        wb_landed_q <= 1'b1;
      end
      if (newest_rec) begin
        rec_applied_q <= 1'b1;
      end
    end
  end

  assign rec_newest = (rec_frame_t'(cycle_last_q - est_rec_i.frame) < rec_frame_t'(cycle_frames(
    job_cycle_len_q
  )));

  // Parameter checks
  `GD_ASSERT_PARAM(
    a_allocs_param,
    NUM_ALLOCS >= 8 && NUM_ALLOCS <= MaxAllocs && (NUM_ALLOCS & (NUM_ALLOCS - 1)) == 0)
  `GD_ASSERT_PARAM(a_onus_param,
                   NUM_ONUS >= 4 && NUM_ONUS <= MaxOnus && (NUM_ONUS & (NUM_ONUS - 1)) == 0)

  // Input handshakes
  `GD_ASSERT_STABLE_HS(a_rec_stable, est_rec_valid_i, est_rec_ready_o, est_rec_i, clk_i, rst_ni)
  `GD_ASSERT_STABLE_HS(a_sla_stable, sla_copy_valid_i, sla_copy_ready_o, sla_copy_i, clk_i, rst_ni)
  `GD_ASSERT_STABLE_HS(a_onu_stable, onu_copy_valid_i, onu_copy_ready_o, onu_copy_i, clk_i, rst_ni)
  `GD_ASSERT_STABLE_HS(a_wb_stable, hist_wb_valid_i, hist_wb_ready_o, hist_wb_i, clk_i, rst_ni)
  `GD_ASSERT(a_sla_range, sla_copy_valid_i |-> 32'(sla_copy_i.index) < NUM_ALLOCS, clk_i, rst_ni)
  `GD_ASSERT(a_onu_range, onu_copy_valid_i |-> 32'(onu_copy_i.onu) < NUM_ONUS, clk_i, rst_ni)
  `GD_ASSERT(
    a_wb_job,
    hist_wb_valid_i |-> (hist_wb_i.first_frame == job_frame_q) || (hist_wb_i.first_frame == last_job_frame_q),
    clk_i, rst_ni)
  `GD_ASSERT(a_wb_range, hist_wb_valid_i |-> 32'(hist_wb_i.index) < NUM_ALLOCS, clk_i, rst_ni)
  `GD_ASSERT(a_record_after_wb, newest_wb |-> !rec_applied_q, clk_i, rst_ni)
  `GD_ASSERT(a_hold_until_wb, frame_evt_i.snapshot && frame_evt_i.boundary |-> !rec_hold, clk_i,
             rst_ni)
  `GD_ASSERT(a_wb_before_done, newest_wb |-> !wb_landed_q, clk_i, rst_ni)

  // Sequence checks
  `GD_ASSERT(a_start_ready, gather_start_i |-> gather_ready_q, clk_i, rst_ni)
  `GD_ASSERT(a_event_room, frame_evt_i.snapshot |-> evt_push_ready, clk_i, rst_ni)
  `GD_ASSERT(a_late_job_known, job_late_i |-> job_live_q || evt_valid, clk_i, rst_ni)
  `GD_ASSERT(a_cancel_waits, 32'(cancel_count_q) <= 32'(evt_count), clk_i, rst_ni)
  `GD_ASSERT(a_no_late_gather, gather_start_i |-> job_live_q && !job_late_i, clk_i, rst_ni)
  `GD_ASSERT(a_marker_event, marker_take |-> evt_valid, clk_i, rst_ni)
  `GD_ASSERT(a_marker_epoch, marker_take |-> evt.epoch == epoch_q + 1'b1, clk_i, rst_ni)
  `GD_ASSERT(a_epoch_step, marker_take |=> epoch_q == $past(epoch_q) + 1'b1, clk_i, rst_ni)
  `GD_ASSERT(a_epoch_hold, !marker_take |=> $stable(epoch_q), clk_i, rst_ni)
  `GD_ASSERT(a_copy_done_once, copy_done_i |-> !copy_done_q, clk_i, rst_ni)
  `GD_ASSERT(a_copy_after_marker, sla_copy_ready_o |-> boundary_q, clk_i, rst_ni)
  `GD_ASSERT(a_rearm_idle, rearm |-> (lane_active == '0), clk_i, rst_ni)
  `GD_ASSERT(a_return_idle, park_busy |-> (lane_active == '0) && !rearm, clk_i, rst_ni)
  `GD_ASSERT(a_lane_start_once, lane_start |-> (lane_active == '0), clk_i, rst_ni)
  `GD_ASSERT(a_poll_range,
             (state_q == EstSweep) |-> (port_cfg_i.poll_interval_log2 inside {[4'd3 : 4'd7]}),
             clk_i, rst_ni)
  `GD_ASSERT(a_sweep_alone, (state_q == EstSweep) |-> !sel_rec && !sel_wb && (lane_active == '0),
             clk_i, rst_ni)
  `GD_ASSERT(a_no_ops_in_init, state_q == EstInit |-> !op_valid, clk_i, rst_ni)
  `GD_ASSERT(a_gen_range, gen_req_valid_i |-> 32'(gen_req_index_i) < NUM_ALLOCS, clk_i, rst_ni)
  `GD_ASSERT(a_pwr_gen_range, pwr_gen_req_valid_i |-> 32'(pwr_gen_req_index_i) < NUM_ALLOCS, clk_i,
             rst_ni)
  `GD_ASSERT_STABLE_HS(a_pwr_gen_stable, pwr_gen_req_valid_i, pwr_gen_req_ready_o,
                       pwr_gen_req_index_i, clk_i, rst_ni)
  `GD_ASSERT_STABLE_HS(a_trim_stable, hist_trim_valid_i, hist_trim_ready_o, hist_trim_i, clk_i,
                       rst_ni)
  `GD_ASSERT(a_trim_range, hist_trim_valid_i |-> 32'(hist_trim_i.index) < NUM_ALLOCS, clk_i, rst_ni)
  `GD_ASSERT_STABLE_HS(a_gen_stable, gen_req_valid_i, gen_req_ready_o, gen_req_index_i, clk_i,
                       rst_ni)
  `GD_ASSERT(a_lanes_together, gather_done_o != '0 |-> gather_ready_q == 1'b0, clk_i, rst_ni)

endmodule
