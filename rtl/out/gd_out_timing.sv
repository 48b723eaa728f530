// Port frame timing

`include "gd_assert.svh"

module gd_out_timing
  import gd_pkg::*;
(
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic             init_done_i,
  input  logic             frame_sync_i,
  input  period_t          nominal_period_i,
  input  logic       [3:0] sync_tolerance_i,
  input  words_t           snapshot_offset_i,
  input  cycle_len_e       cycle_len_i,
  input  logic             frame_load_i,
  input  frame_t           frame_load_value_i,
  input  logic             win_spill_i,
  output frame_t           frame_num_o,
  output logic             frame_pending_o,
  output frame_evt_t       frame_evt_o,
  output logic             sync_locked_o,
  output period_t          sync_period_o,
  output logic             sync_missing_o,
  output logic             sync_relock_o
);

  localparam int unsigned DeadlineOffset = DeadlineLead + DeadlineGuard;
  localparam int unsigned DiffW = PeriodW + 1;
  localparam int unsigned SpaceW = $clog2(SnapshotSpacing);

  typedef logic [DiffW-1:0] diff_t;
  typedef logic [1:0] frames_left_t;
  typedef logic [SpaceW-1:0] space_t;

  // Edge detection
  logic         sync_level;
  logic         level_q;
  logic         edge_seen;

  // Frame count and period
  logic         locked_q;
  logic         locked_d;
  period_t      count_q;
  period_t      count_d;
  period_t      count_next;
  period_t      period_q;
  period_t      period_d;
  period_t      period_sum;
  logic         period_carry;
  period_t      nominal_q;
  period_t      ontime_q;
  period_t      ontime_d;
  period_t      deadline_at_q;
  period_t      deadline_at_d;
  period_t      tolerance;
  diff_t        ontime_diff;
  diff_t        deadline_diff;
  logic         edge_frame_q;
  logic         edge_frame_d;
  logic         wait_q;
  logic         wait_d;
  logic         own_due;
  logic         on_time;
  logic         late_window;
  logic         start_due;
  logic         hold_q;
  logic         hold_d;
  logic         start_d;
  logic         realign;
  logic         measure;
  logic         measure_late;
  logic         prev_edge_q;
  logic         prev_edge_d;
  logic         missing_d;
  logic         relock_d;
  logic         missing_q;
  logic         relock_q;

  // Frame number
  frame_t       frame_num_q;
  frame_t       frame_num_d;
  frame_t       next_num;
  logic         frame_step;
  logic         load_now;
  logic         load_defer;
  logic         pending_q;
  logic         pending_d;
  frame_t       pending_num_q;
  frame_t       pending_num_d;
  logic         take_load;
  logic         armed_q;
  logic         armed_d;
  frame_t       armed_num_q;
  frame_t       armed_num_d;

  // Events
  logic         snap_done_q;
  logic         snap_done_d;
  logic         dl_done_q;
  logic         dl_done_d;
  logic         overdue;
  logic         snap_open;
  logic         snap_due;
  space_t       space_left_q;
  space_t       space_left_d;
  logic         space_ok;
  logic         snapshot_d;
  logic         boundary_d;
  logic         deadline_d;
  logic         reload_q;
  logic         any_boundary_q;
  frames_left_t frames_left_q;
  frames_left_t frames_left_d;
  frame_evt_t   evt_q;
  frame_evt_t   evt_d;

  // Synchronize the sync input and find its edges
  gd_sync #(
    .WIDTH(1)
  ) u_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .d_i   (frame_sync_i),
    .q_o   (sync_level)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q <= 1'b0;
    end else begin
      level_q <= sync_level;
    end
  end

  // Edges before the end of initialization are ignored, so the port locks on a later one.
  assign edge_seen     = (sync_level ^ level_q) & init_done_i;

  // Derive the compare points from the period
  assign tolerance     = period_t'(sync_tolerance_i);
  assign ontime_diff   = diff_t'(period_q) - diff_t'(tolerance);
  assign deadline_diff = diff_t'(period_q) - diff_t'(DeadlineOffset);
  assign ontime_d      = ontime_diff[DiffW-1] ? '0 : ontime_diff[PeriodW-1:0];
  assign deadline_at_d = deadline_diff[DiffW-1] ? '0 : deadline_diff[PeriodW-1:0];

  // Classify the next cycle
  assign count_next    = count_q + 1'b1;
  assign own_due       = (count_next >= period_q);
  assign on_time       = (count_next >= ontime_q);
  assign late_window   = wait_q & (count_next <= tolerance);

  always_comb begin
    locked_d     = locked_q;
    count_d      = count_next;
    edge_frame_d = edge_frame_q;
    wait_d       = wait_q;
    start_due    = 1'b0;
    realign      = 1'b0;
    measure      = 1'b0;
    measure_late = 1'b0;
    prev_edge_d  = prev_edge_q;
    missing_d    = 1'b0;
    relock_d     = 1'b0;

    if (!locked_q) begin
      count_d = '0;
      if (edge_seen) begin
        locked_d     = 1'b1;
        start_due    = 1'b1;
        edge_frame_d = 1'b1;
      end
    end else if (edge_seen) begin
      // An edge T + 1 cycles after an own start is both missing and a re-lock
      wait_d    = 1'b0;
      missing_d = wait_q & ~late_window;
      count_d   = '0;
      if (late_window) begin
        realign      = 1'b1;
        edge_frame_d = 1'b1;
        measure_late = prev_edge_q;
      end else if (on_time) begin
        start_due    = 1'b1;
        edge_frame_d = 1'b1;
        measure      = edge_frame_q;
      end else begin
        relock_d     = 1'b1;
        start_due    = 1'b1;
        edge_frame_d = 1'b1;
      end
    end else if (own_due) begin
      count_d      = '0;
      start_due    = 1'b1;
      edge_frame_d = 1'b0;
      prev_edge_d  = edge_frame_q;
      wait_d       = 1'b1;
    end else if (wait_q && !late_window) begin
      wait_d    = 1'b0;
      missing_d = 1'b1;
    end
  end

  // End a frame only after its snapshot. A start that comes first waits for the snapshot,
  // which it forces, and follows it one cycle later, with the count running on from the
  // point at which it was due.
  assign start_d = ~locked_q ? start_due : ((start_due | hold_q) & snap_done_q);
  assign hold_d = locked_q & (start_due | hold_q) & ~snap_done_q;

  // Follow the nominal period until lock and after every change of it
  assign {period_carry, period_sum} = {1'b0, period_q} + {1'b0, count_next};

  always_comb begin
    period_d = period_q;
    if (!locked_q || (nominal_period_i != nominal_q)) begin
      period_d = nominal_period_i;
    end else if (measure) begin
      period_d = count_next;
    end else if (measure_late) begin
      // A late edge measures the own-timed frame plus its overrun, so a slow source is followed.
      // Saturate at the largest period, which PERIOD can show
      period_d = period_carry ? '1 : period_sum;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      locked_q      <= 1'b0;
      count_q       <= '0;
      period_q      <= period_t'(NominalPeriod);
      nominal_q     <= period_t'(NominalPeriod);
      ontime_q      <= '0;
      deadline_at_q <= '0;
      edge_frame_q  <= 1'b0;
      prev_edge_q   <= 1'b0;
      wait_q        <= 1'b0;
      hold_q        <= 1'b0;
      missing_q     <= 1'b0;
      relock_q      <= 1'b0;
    end else begin
      locked_q      <= locked_d;
      count_q       <= count_d;
      period_q      <= period_d;
      nominal_q     <= nominal_period_i;
      ontime_q      <= ontime_d;
      deadline_at_q <= deadline_at_d;
      edge_frame_q  <= edge_frame_d;
      prev_edge_q   <= prev_edge_d;
      wait_q        <= wait_d;
      hold_q        <= hold_d;
      missing_q     <= missing_d;
      relock_q      <= relock_d;
    end
  end

  // Load at once while unlocked, otherwise keep the write for the next boundary
  assign load_now      = frame_load_i & ~locked_q;
  assign load_defer    = frame_load_i & locked_q;
  assign pending_d     = pending_q | load_defer;
  assign pending_num_d = load_defer ? frame_load_value_i : pending_num_q;

  // Hold the write at a boundary whose first frame a window of the last cycle runs into,
  // because that window was placed over the calendar slots due under the old numbers.
  assign take_load     = boundary_d & pending_d & ~win_spill_i;

  // Arm the written number for the frame that starts after the boundary
  assign armed_d       = take_load | (armed_q & ~frame_step);
  assign armed_num_d   = take_load ? pending_num_d : armed_num_q;

  // Number the frames
  assign next_num      = armed_q ? armed_num_q : frame_num_q + 1'b1;
  assign frame_step    = start_d & locked_q;

  always_comb begin
    frame_num_d = frame_num_q;
    if (load_now) begin
      frame_num_d = frame_load_value_i;
    end else if (frame_step) begin
      frame_num_d = next_num;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_num_q   <= '0;
      pending_q     <= 1'b0;
      pending_num_q <= '0;
      armed_q       <= 1'b0;
      armed_num_q   <= '0;
    end else begin
      frame_num_q   <= frame_num_d;
      pending_q     <= pending_d & ~take_load;
      pending_num_q <= pending_num_d;
      armed_q       <= armed_d;
      armed_num_q   <= armed_num_d;
    end
  end

  // A deadline still open when its frame ends fires with the next frame start, and a
  // snapshot at count 0 then waits one cycle, so that every snapshot is followed by its
  // own deadline before the next snapshot.
  assign overdue = start_d & locked_q & snap_done_q & ~dl_done_q;
  assign snap_open = start_d | ~snap_done_q;
  assign snap_due = hold_d | (count_d >= period_t'(snapshot_offset_i));
  assign snapshot_d = locked_d & snap_open & ~overdue & space_ok & snap_due;

  // Keep snapshots apart by the spacing, so that each finds the copies, settling and sweep
  // of the last one done
  assign space_ok = (space_left_q == '0);
  assign space_left_d = snapshot_d ? space_t'(SnapshotSpacing - 1) :
                        (space_ok ? space_left_q : space_left_q - 1'b1);
  assign deadline_d = overdue | (~start_d & snap_done_q & ~dl_done_q & (count_d >= deadline_at_q));
  assign boundary_d = snapshot_d & (frames_left_q == '0);

  assign snap_done_d = start_d ? snapshot_d : (snap_done_q | snapshot_d);
  assign dl_done_d = start_d ? 1'b0 : (dl_done_q | deadline_d);

  // Count down the frames of the DBA cycle, reloading after the boundary
  always_comb begin
    frames_left_d = frames_left_q;
    if (reload_q) begin
      frames_left_d = frames_left_t'(cycle_frames(cycle_len_i) - 3'd1);
    end else if (snapshot_d && !boundary_d) begin
      frames_left_d = frames_left_q - 1'b1;
    end
  end

  // Assemble the event word
  always_comb begin
    evt_d             = evt_q;
    evt_d.frame_start = start_d;
    evt_d.snapshot    = snapshot_d;
    evt_d.boundary    = boundary_d;
    evt_d.deadline    = deadline_d;
    if (snapshot_d) begin
      evt_d.map_frame = armed_d ? armed_num_d : frame_num_d + 1'b1;
      evt_d.epoch     = evt_q.epoch + 1'b1;
    end
    if (boundary_d) begin
      evt_d.cycle_count = any_boundary_q ? evt_q.cycle_count + 1'b1 : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_done_q    <= 1'b0;
      dl_done_q      <= 1'b0;
      space_left_q   <= '0;
      reload_q       <= 1'b0;
      any_boundary_q <= 1'b0;
      frames_left_q  <= '0;
      evt_q          <= '0;
    end else begin
      snap_done_q    <= snap_done_d;
      dl_done_q      <= dl_done_d;
      space_left_q   <= space_left_d;
      reload_q       <= evt_q.boundary;
      any_boundary_q <= any_boundary_q | boundary_d;
      frames_left_q  <= frames_left_d;
      evt_q          <= evt_d;
    end
  end

  assign frame_num_o     = frame_num_q;
  assign frame_pending_o = pending_q;
  assign frame_evt_o     = evt_q;
  assign sync_locked_o   = locked_q;
  assign sync_period_o   = period_q;
  assign sync_missing_o  = missing_q;
  assign sync_relock_o   = relock_q;

`ifndef GD_NO_ASSERT
  // Track the deadline owed by each snapshot
  logic check_dl_owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_dl_owed_q <= 1'b0;
    end else if (evt_q.snapshot) begin
      check_dl_owed_q <= 1'b1;
    end else if (evt_q.deadline) begin
      check_dl_owed_q <= 1'b0;
    end
  end

  // Track the map frame of the last snapshot
  logic   check_map_seen_q;
  frame_t check_map_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_map_seen_q <= 1'b0;
      check_map_q      <= '0;
    end else if (evt_q.snapshot) begin
      check_map_seen_q <= 1'b1;
      check_map_q      <= evt_q.map_frame;
    end
  end

  // Track the cycles since the last snapshot and whether the last start was held
  logic   check_snapped_q;
  logic   check_held_q;
  space_t check_space_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_snapped_q <= 1'b0;
      check_held_q    <= 1'b0;
      check_space_q   <= '0;
    end else begin
      if (snapshot_d) begin
        check_snapped_q <= 1'b1;
        check_space_q   <= '0;
      end else if (check_space_q != '1) begin
        check_space_q <= check_space_q + 1'b1;
      end
      check_held_q <= start_d & hold_q;
    end
  end
`endif

  // Frame start checks
  `GD_ASSERT(a_start_at_zero, (evt_q.frame_start && !check_held_q) |-> (count_q == '0), clk_i,
             rst_ni)
  `GD_ASSERT(a_start_locked, evt_q.frame_start |-> locked_q, clk_i, rst_ni)
  `GD_ASSERT(
    a_late_edge_no_frame,
    (locked_q && wait_q && edge_seen && (count_q < tolerance) && !hold_q) |=> !evt_q.frame_start,
    clk_i, rst_ni)
  `GD_ASSERT(a_one_start_per_edge, !(start_due && realign), clk_i, rst_ni)
  `GD_ASSERT(a_own_start_at_period,
             (start_d && !edge_seen && !hold_q) |-> (locked_q && (count_next >= period_q)), clk_i,
             rst_ni)
  `GD_ASSERT(a_no_event_unlocked,
             !locked_q |-> !(evt_q.snapshot || evt_q.deadline || evt_q.frame_start), clk_i, rst_ni)
  `GD_ASSERT(a_sync_pulses_together,
             (missing_d && relock_d) |-> (edge_seen && wait_q && (count_next == tolerance + 1'b1)),
             clk_i, rst_ni)
  `GD_COVER(c_missing_and_relock, missing_d && relock_d, clk_i, rst_ni)

  // Held start and snapshot spacing checks
  `GD_ASSERT(a_start_after_snapshot, (start_d && locked_q) |-> snap_done_q, clk_i, rst_ni)
  `GD_ASSERT(a_deadline_in_frame, (start_d && locked_q) |-> (dl_done_q || deadline_d), clk_i,
             rst_ni)
  `GD_ASSERT(a_held_start_follows, (hold_q && snap_done_q) |-> start_d, clk_i, rst_ni)
  `GD_ASSERT(a_hold_forces_snapshot, (hold_d && space_ok) |-> snapshot_d, clk_i, rst_ni)
  `GD_ASSERT(a_snapshot_spacing,
             (snapshot_d && check_snapped_q) |-> (check_space_q == space_t'(SnapshotSpacing - 1)),
             clk_i, rst_ni)
  `GD_COVER(c_start_held, hold_d && !hold_q, clk_i, rst_ni)
  `GD_COVER(c_snapshot_spaced, locked_q && snap_open && !overdue && snap_due && !space_ok, clk_i,
            rst_ni)
  `GD_COVER(c_relock_held, relock_d && hold_q, clk_i, rst_ni)

  // Frame number checks
  `GD_ASSERT(a_map_frame_next,
             evt_q.snapshot |-> (evt_q.map_frame == (armed_q ? armed_num_q : frame_num_q + 1'b1)),
             clk_i, rst_ni)
  `GD_ASSERT(a_take_at_boundary, (armed_d && !armed_q) |-> boundary_d, clk_i, rst_ni)
  `GD_ASSERT(a_armed_once, boundary_d |-> !(armed_q && !frame_step), clk_i, rst_ni)
  `GD_ASSERT(a_pending_kept, (pending_q && !boundary_d) |=> pending_q, clk_i, rst_ni)
  `GD_ASSERT(a_pending_held, (boundary_d && pending_d && win_spill_i) |=> pending_q, clk_i, rst_ni)
  `GD_ASSERT(a_unlocked_no_pending, !locked_q |-> !(pending_q || armed_q), clk_i, rst_ni)
  `GD_ASSERT(a_armed_started, (frame_step && armed_q) |=> (frame_num_q == $past(armed_num_q)),
             clk_i, rst_ni)
  `GD_ASSERT(a_number_kept, (locked_q && !start_d) |=> (frame_num_q == $past(frame_num_q)), clk_i,
             rst_ni)
  `GD_ASSERT(a_spill_steady, boundary_d |=> $stable(win_spill_i), clk_i, rst_ni)
  `GD_ASSERT(
    a_cycle_counts_up,
    (evt_q.snapshot && !evt_q.boundary && check_map_seen_q) |-> (evt_q.map_frame == check_map_q + 1'b1),
    clk_i, rst_ni)
  `GD_COVER(c_load_taken, take_load, clk_i, rst_ni)
  `GD_COVER(c_load_held, boundary_d && pending_d && win_spill_i, clk_i, rst_ni)
  `GD_COVER(c_load_in_boundary_cycle, frame_load_i && locked_q && evt_q.boundary, clk_i, rst_ni)
  `GD_COVER(c_load_replaced, load_defer && pending_q, clk_i, rst_ni)

  // Once per frame checks
  `GD_ASSERT(a_snapshot_once, (evt_q.snapshot && !evt_q.frame_start) |-> !$past(snap_done_q),
             clk_i, rst_ni)
  `GD_ASSERT(a_boundary_with_snapshot, evt_q.boundary |-> evt_q.snapshot, clk_i, rst_ni)
  `GD_ASSERT(a_deadline_after_snapshot, evt_q.deadline |-> check_dl_owed_q, clk_i, rst_ni)
  `GD_ASSERT(a_snapshot_after_deadline, evt_q.snapshot |-> !check_dl_owed_q, clk_i, rst_ni)
  `GD_ASSERT(a_snapshot_deadline_apart, !(evt_q.snapshot && evt_q.deadline), clk_i, rst_ni)

endmodule
