// Est entry update pipeline

`include "gd_assert.svh"

module gd_est_apply
  import gd_pkg::*;
  import gd_est_pkg::*;
#(
  parameter int unsigned NUM_ONUS = 256,
  parameter int unsigned NUM_ALLOCS = 1024,
  parameter int unsigned EPOCH_BITS = EpochW,
  localparam int unsigned Half = NUM_ALLOCS / 2,
  localparam int unsigned PosW = $clog2(Half)
) (
  input  logic                      clk_i,
  input  logic                      rst_ni,
  input  est_op_t                   op_i,
  input  logic                      op_valid_i,
  output logic                      op_ready_o,
  input  logic       [         1:0] block_i,
  input  logic       [NUM_ONUS-1:0] onu_poll_i,
  output logic       [         1:0] read_o,
  output logic       [    PosW-1:0] read_pos_o,
  input  est_entry_t [         1:0] rdata_i,
  output logic       [         1:0] write_o,
  output logic       [    PosW-1:0] write_pos_o,
  output est_entry_t                write_data_o,
  output logic       [         1:0] inflight_o,
  output logic                      set_o,
  output logic                      set_half_o,
  output logic       [    PosW-1:0] set_pos_o,
  output logic                      bad_tag_o
);

  localparam int unsigned OnuIdxW = $clog2(NUM_ONUS);
  localparam int unsigned TmSumW = TmW + 2;
  localparam tm_est_t TmMax = '1;
  localparam epoch_t EpochMask = epoch_mask(EPOCH_BITS);
  localparam epoch_t PollAgeMax = epoch_t'(PollFramesMax);

  // Stage registers. A read issued in one cycle returns in A1, and the entry is written back
  // from A4, four cycles after the read.
  logic                    a1_valid_q;
  est_op_t                 a1_op_q;
  logic                    a2_valid_q;
  est_op_t                 a2_op_q;
  est_entry_t              a2_entry_q;
  logic                    a3_valid_q;
  est_op_e                 a3_kind_q;
  alloc_idx_t              a3_index_q;
  logic                    a3_access_q;
  est_entry_t              a3_entry_q;
  logic       [TmSumW-1:0] a3_t1_q;
  logic                    a3_boost_q;
  logic                    a3_write_q;
  logic                    a3_set_q;
  logic                    a3_bad_q;
  logic                    a4_valid_q;
  alloc_idx_t              a4_index_q;
  est_entry_t              a4_entry_q;
  logic                    a4_write_q;
  logic                    a4_set_q;
  logic                    a4_bad_q;

  // Issue
  logic                    op_half;
  logic                    port_busy;
  logic                    hazard;
  logic                    issue;

  assign op_half    = op_i.index[0];

  // Hold an operation whose half is written this cycle, whose entry was read in the last cycle,
  // or whose half is taken by the gather
  assign port_busy  = a4_valid_q && a4_write_q && (a4_index_q[0] == op_half);
  assign hazard     = a1_valid_q && a1_op_q.access && (a1_op_q.index == op_i.index);
  assign op_ready_o = !op_i.access || !(port_busy || hazard || block_i[op_half]);
  assign issue      = op_valid_i && op_ready_o;

  assign read_o[0]  = issue && op_i.access && !op_half;
  assign read_o[1]  = issue && op_i.access && op_half;
  assign read_pos_o = op_i.index[PosW:1];

  // Capture the entry, taking the write of A4 over the RAM data
  logic       fwd_a1;
  est_entry_t a1_entry;

  assign fwd_a1   = a4_valid_q && a4_write_q && (a4_index_q == a1_op_q.index);
  assign a1_entry = fwd_a1 ? a4_entry_q : rdata_i[a1_op_q.index[0]];

  // Modify, taking the write of A4 over the captured entry
  logic                    fwd_a2;
  est_entry_t              entry;
  est_entry_t              next;
  logic       [TmSumW-1:0] t1;
  logic                    boost;
  logic                    write;
  logic                    set;
  logic                    bad;
  logic                    stale;

  assign fwd_a2 = a4_valid_q && a4_write_q && (a4_index_q == a2_op_q.index);
  assign entry  = fwd_a2 ? a4_entry_q : a2_entry_q;

  always_comb begin
    rec_op_t                         rec;
    copy_op_t                        copy;
    sweep_op_t                       sweep;
    wb_op_t                          wb;
    trim_op_t                        trim;
    rec_frame_t                      report_age;
    rec_frame_t                      hist_age;
    rec_frame_t                      cycle_age;
    logic                            in_window;
    logic                            refresh;
    logic                            clamp;
    words_t                          granted;
    logic                            tag_ok;
    epoch_t                          age;
    logic                            onu_ok;
    logic                            due;
    rec_frame_t                      stale_age;
    rec_frame_t                      frames;
    rec_frame_t                      last;
    rec_frame_t                      slot_frame;
    rec_frame_t                      offset;
    rec_frame_t                      newer;
    logic       [MaxCycleFrames-1:0] nonzero;

    rec        = a2_op_q.data.rec.op;
    copy       = a2_op_q.data.copy;
    sweep      = a2_op_q.data.sweep.op;
    wb         = a2_op_q.data.wb.op;
    trim       = a2_op_q.data.trim.op;
    next       = entry;
    t1         = '0;
    boost      = 1'b0;
    write      = 1'b0;
    set        = 1'b0;
    bad        = 1'b0;

    report_age = '0;
    hist_age   = '0;
    cycle_age  = '0;
    in_window  = 1'b0;
    refresh    = 1'b0;
    clamp      = 1'b0;
    granted    = '0;
    tag_ok     = 1'b0;
    age        = '0;
    onu_ok     = 1'b0;
    due        = 1'b0;
    stale_age  = '0;
    stale      = 1'b0;
    frames     = '0;
    last       = '0;
    slot_frame = '0;
    offset     = '0;
    newer      = '0;
    nonzero    = '0;

    unique case (a2_op_q.kind)
      OpRecord: begin
        tag_ok = a2_op_q.access && entry.sla.valid && (entry.gen == rec.gen);

        // Take the snapshot copy
        if (((entry.snap_epoch ^ a2_op_q.epoch) & EpochMask) != '0) begin
          next.snap       = entry.live;
          next.snap_epoch = a2_op_q.epoch;
        end

        // Take a newer report
        report_age = rec.frame - entry.live.rep_frame;
        if (rec.report_valid && (!entry.live.rep_valid || !report_age[RecFrameW-1])) begin
          next.live.rep_valid = 1'b1;
          next.live.occ       = rec.occupancy;
          next.live.rep_frame = rec.frame;
        end

        // Decay the estimate and add the used words. A frame that the newest cycle's write-back
        // overwrites reads 0 before the write-back as well, so the result does not depend on
        // whether the write-back has landed. After a renumbering to lower numbers that is not so,
        // and the records of such a cycle wait in gd_est until the write-back has landed.
        hist_age  = entry.hist_last - rec.frame;
        cycle_age = rec.cycle_last - rec.frame;
        in_window = (hist_age < rec_frame_t'(HistSlots)) && (cycle_age < rec_frame_t'(HistSlots));
        granted   = in_window ? entry.hist[rec.frame[2:0]] : '0;
        t1        = TmSumW'(entry.live.tm) - TmSumW'(entry.live.tm >> 3) + (TmSumW'(rec.used) << 1);
        boost     = (granted != '0) && (rec.used >= granted);

        write     = tag_ok;
        set       = tag_ok;
        bad       = !tag_ok;
      end

      OpCopy: begin
        if ((entry.sla.valid != copy.sla.valid) || (entry.sla.alloc_id != copy.sla.alloc_id)) begin
          next.gen              = entry.gen + 1'b1;
          next.live             = '0;
          next.snap             = '0;
          next.snap_epoch       = a2_op_q.epoch;
          next.hist             = '0;
          next.hist_last        = '0;
          next.credit           = '0;
          next.last_grant_epoch = a2_op_q.epoch;
          next.poll_pending     = 1'b0;
        end
        next.sla   = copy.sla;
        next.recip = copy.recip;
        write      = a2_op_q.access;
        set        = a2_op_q.access && copy.sla.valid;
      end

      OpSweep: begin
        // Refresh the snapshot copy so that its epoch cannot alias after a wrap
        refresh = ((entry.snap_epoch ^ a2_op_q.epoch) & EpochMask) != '0;
        if (refresh) begin
          next.snap       = entry.live;
          next.snap_epoch = a2_op_q.epoch;
        end

        // Mark a due poll
        age = (a2_op_q.epoch - entry.last_grant_epoch) & EpochMask;
        onu_ok = ((32'(entry.sla.onu) >> OnuIdxW) == 0) && onu_poll_i[entry.sla.onu[OnuIdxW-1:0]];
        due    = entry.sla.valid && (entry.sla.timing == TimingDynamic) && onu_ok &&
                 (entry.poll_pending || ((age >> sweep.poll_interval) != '0));
        next.poll_pending = entry.poll_pending || due;

        // Clamp the grant age at the longest poll interval, which every rule reads alike
        clamp = (age >= PollAgeMax);
        if (clamp) begin
          next.last_grant_epoch = a2_op_q.epoch - PollAgeMax;
        end

        // Drop a stale report before its frame number can wrap. The sweep runs after the epoch
        // change and before the records of the new epoch, so the job reads this live copy and the
        // next record copies it into the snapshot.
        stale_age = sweep.frame - entry.live.rep_frame;
        stale = entry.sla.valid && entry.live.rep_valid &&
                (stale_age > rec_frame_t'(sweep.stale_limit));
        if (stale) begin
          next.live.rep_valid = 1'b0;
        end

        write = a2_op_q.access && ((due && !entry.poll_pending) || stale || refresh || clamp);
        set   = a2_op_q.access && due;
      end

      OpWriteBack: begin
        frames = rec_frame_t'(cycle_frames(wb.cycle_len));
        last   = wb.first_frame + frames - 1'b1;

        // Store the packed words of the cycle and clear newer slots
        for (int k = 0; k < HistSlots; k++) begin
          slot_frame = last - rec_frame_t'(3'(last[2:0] - 3'(k)));
          offset     = slot_frame - wb.first_frame;
          newer      = slot_frame - entry.hist_last;
          if (offset < frames) begin
            next.hist[k] = wb.packed_words[offset[1:0]];
          end else if ((newer != '0) && !newer[RecFrameW-1]) begin
            next.hist[k] = '0;
          end
        end
        next.hist_last = last;

        if (wb.credit_write) begin
          next.credit = wb.credit;
        end

        for (int k = 0; k < MaxCycleFrames; k++) begin
          nonzero[k] = (rec_frame_t'(k) < frames) && (wb.packed_words[k] != '0);
        end
        if (nonzero != '0) begin
          next.last_grant_epoch = a2_op_q.epoch;
          next.poll_pending     = 1'b0;
        end
        write = a2_op_q.access;
      end

      OpTrim: begin
        // Take the trimmed words off the frame's slot while the slot still holds that frame
        hist_age  = entry.hist_last - trim.frame;
        in_window = (hist_age < rec_frame_t'(HistSlots));
        granted   = entry.hist[trim.frame[2:0]];
        if (in_window) begin
          next.hist[trim.frame[2:0]] = (granted > trim.words) ? (granted - trim.words) : '0;
        end
        write = a2_op_q.access && in_window;
      end

      default: begin
        write = 1'b0;
      end
    endcase
  end

  // Finish the traffic estimate
  logic       [TmSumW-1:0] t2;
  est_entry_t              a3_result;

  always_comb begin
    t2        = a3_boost_q ? (a3_t1_q + (a3_t1_q >> 2) + TmSumW'(16)) : a3_t1_q;
    a3_result = a3_entry_q;
    if (a3_kind_q == OpRecord) begin
      a3_result.live.tm = (t2 > TmSumW'(TmMax)) ? TmMax : t2[TmW-1:0];
    end
  end

  // Advance the stages
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a1_valid_q <= 1'b0;
      a2_valid_q <= 1'b0;
      a3_valid_q <= 1'b0;
      a4_valid_q <= 1'b0;
      a3_write_q <= 1'b0;
      a3_set_q   <= 1'b0;
      a3_bad_q   <= 1'b0;
      a4_write_q <= 1'b0;
      a4_set_q   <= 1'b0;
      a4_bad_q   <= 1'b0;
    end else begin
      a1_valid_q <= issue;
      a2_valid_q <= a1_valid_q;
      a3_valid_q <= a2_valid_q;
      a4_valid_q <= a3_valid_q;
      a3_write_q <= a2_valid_q && write;
      a3_set_q   <= a2_valid_q && set;
      a3_bad_q   <= a2_valid_q && bad;
      a4_write_q <= a3_write_q;
      a4_set_q   <= a3_set_q;
      a4_bad_q   <= a3_bad_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      a1_op_q <= op_i;
    end
    if (a1_valid_q) begin
      a2_op_q    <= a1_op_q;
      a2_entry_q <= a1_entry;
    end
    if (a2_valid_q) begin
      a3_kind_q   <= a2_op_q.kind;
      a3_index_q  <= a2_op_q.index;
      a3_access_q <= a2_op_q.access;
      a3_entry_q  <= next;
      a3_t1_q     <= t1;
      a3_boost_q  <= boost;
    end
    if (a3_valid_q) begin
      a4_index_q <= a3_index_q;
      a4_entry_q <= a3_result;
    end
  end

  // Write and report
  assign write_o[0]   = a4_valid_q && a4_write_q && !a4_index_q[0];
  assign write_o[1]   = a4_valid_q && a4_write_q && a4_index_q[0];
  assign write_pos_o  = a4_index_q[PosW:1];
  assign write_data_o = a4_entry_q;
  assign set_o        = a4_valid_q && a4_set_q;
  assign set_half_o   = a4_index_q[0];
  assign set_pos_o    = a4_index_q[PosW:1];
  assign bad_tag_o    = a4_valid_q && a4_bad_q;

  // Count the RAM accesses still to come on each half
  always_comb begin
    for (int h = 0; h < 2; h++) begin
      inflight_o[h] = (a1_valid_q && a1_op_q.access && (a1_op_q.index[0] == h[0])) ||
                      (a2_valid_q && a2_op_q.access && (a2_op_q.index[0] == h[0])) ||
                      (a3_valid_q && a3_access_q && (a3_index_q[0] == h[0])) ||
                      (a4_valid_q && a4_write_q && (a4_index_q[0] == h[0]));
    end
  end

  // Port checks
  `GD_ASSERT_PARAM(a_allocs_param, NUM_ALLOCS >= 8 && (NUM_ALLOCS & (NUM_ALLOCS - 1)) == 0)
  `GD_ASSERT_PARAM(a_epoch_param, EPOCH_BITS >= 9 && EPOCH_BITS <= EpochW)
  `GD_ASSERT(a_read_write_0, !(read_o[0] && write_o[0]), clk_i, rst_ni)
  `GD_ASSERT(a_read_write_1, !(read_o[1] && write_o[1]), clk_i, rst_ni)
  `GD_ASSERT(a_read_block, (read_o & block_i) == '0, clk_i, rst_ni)
  `GD_ASSERT_KNOWN(a_op_valid_known, op_valid_i, clk_i, rst_ni)
  `GD_ASSERT(a_index_range, issue && op_i.access |-> 32'(op_i.index) < NUM_ALLOCS, clk_i, rst_ni)

  // Hazard checks: no entry is modified while a newer copy of it is still being computed
  `GD_ASSERT(
    a_no_a3_hazard,
    a2_valid_q && a3_valid_q && a3_write_q && a2_op_q.access |-> (a3_index_q != a2_op_q.index),
    clk_i, rst_ni)

`ifndef GD_NO_ASSERT
  // Epoch distances of the swept entry
  logic   check_sweep;
  epoch_t check_snap_age;
  epoch_t check_grant_age;

  assign check_sweep     = a2_valid_q && (a2_op_q.kind == OpSweep);
  assign check_snap_age  = (a2_op_q.epoch - entry.snap_epoch) & EpochMask;
  assign check_grant_age = (a2_op_q.epoch - entry.last_grant_epoch) & EpochMask;
`endif

  // Sweep checks: a stale report is dropped only from an entry whose snapshot copy the job does
  // not read
  `GD_ASSERT(a_sweep_live_only, check_sweep && stale |-> (check_snap_age != '0), clk_i, rst_ni)
  `GD_ASSERT(a_sweep_access, check_sweep |-> a2_op_q.access, clk_i, rst_ni)

  // Refresh checks: the sweep finds every valid entry within the bounds that keep the
  // comparisons free of aliasing
  `GD_ASSERT(a_sweep_snap_near, check_sweep && entry.sla.valid |-> (check_snap_age <= PollAgeMax),
             clk_i, rst_ni)
  `GD_ASSERT(a_sweep_grant_near,
             check_sweep && entry.sla.valid |-> (check_grant_age <= 2 * PollAgeMax), clk_i, rst_ni)

  // Outcome checks
  `GD_ASSERT(a_set_range, set_o |-> 32'(a4_index_q) < NUM_ALLOCS, clk_i, rst_ni)
  `GD_ASSERT(a_bad_no_write, bad_tag_o |-> !set_o && (write_o == '0), clk_i, rst_ni)

endmodule
