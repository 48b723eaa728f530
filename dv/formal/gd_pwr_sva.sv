// Power state checks

`include "gd_fv.svh"

module gd_pwr_sva
  import gd_pkg::*;
#(
  parameter int unsigned NUM_ONUS = 256,
  localparam int unsigned OnuIdxW = $clog2(NUM_ONUS)
) (
  input logic                      clk_i,
  input logic                      rst_ni,
  input frame_evt_t                frame_evt_i,
  input onu_copy_t                 onu_copy_i,
  input logic                      onu_copy_valid_i,
  input logic       [NUM_ONUS-1:0] onu_awake_o,
  input logic       [NUM_ONUS-1:0] onu_gather_o,
  input logic                      dyn_ready_o,
  input logic                      pwr_frame_ready_o,
  input rep_grant_t                rep_grant_o,
  input logic                      rep_grant_valid_o,
  input logic                      onu_burst_valid_i,

  // Settle state of the unit
  input logic                      walk_start,
  input logic                      walk_valid_q,
  input logic       [ OnuIdxW-1:0] walk_onu_q,
  input logic                      boundary_q,
  input logic       [NUM_ONUS-1:0] prov_q,
  input logic       [NUM_ONUS-1:0] sleeping_q,
  input logic       [NUM_ONUS-1:0] aware_q,
  input logic       [NUM_ONUS-1:0] cmd_cap_q,
  input logic       [NUM_ONUS-1:0][1:0] cmd_cap_state_q,
  input logic       [NUM_ONUS-1:0] wake_cap_q,
  input onu_entry_t                entry_rdata,
  input logic       [$bits(pwr_state_e)+1+WordW-1:0] timer_rdata,
  input logic       [$bits(pwr_state_e)+1+WordW-1:0] timer_wdata
);

  // Timer entry as the state machine keeps it
  typedef struct packed {
    pwr_state_e state;
    logic       aware;
    words_t     left;
  } timer_t;

  timer_t old_timer;
  timer_t new_timer;

  assign old_timer = timer_t'(timer_rdata);
  assign new_timer = timer_t'(timer_wdata);

  // Phase length of the active entry, a length of 0 counting as 1
  function automatic words_t phase_length(onu_entry_t entry, pwr_state_e state, logic aware);
    words_t length;
    if (aware) begin
      length = (state == PwrWatchfulSleep) ? words_t'(1) : entry.aware_frames;
    end else if (state == PwrDoze) begin
      length = entry.doze_frames;
    end else begin
      length = entry.sleep_frames;
    end
    return (length == '0) ? words_t'(1) : length;
  endfunction

  // Events of the settled ONU
  logic       old_sleeping;
  logic       new_sleeping;
  logic       woken_up;
  logic       sleep_cmd;
  pwr_state_e cmd_state;

  assign old_sleeping = sleeping_q[walk_onu_q];
  assign new_sleeping = (new_timer.state != PwrAwake);
  assign cmd_state    = pwr_state_e'(cmd_cap_state_q[walk_onu_q]);
  assign woken_up     = wake_cap_q[walk_onu_q] || (cmd_cap_q[walk_onu_q] && (cmd_state == PwrAwake));
  assign sleep_cmd    = boundary_q && cmd_cap_q[walk_onu_q] && (cmd_state != PwrAwake);

  // Legal transitions of one settled ONU
  `GD_FV_ASSERT(a_fv_sleep_by_command, walk_valid_q && !old_sleeping && new_sleeping,
                sleep_cmd && !woken_up && prov_q[walk_onu_q] && (new_timer.state == cmd_state) &&
                !new_timer.aware, clk_i, rst_ni)
  `GD_FV_ASSERT(a_fv_wake_only_by_request, walk_valid_q && old_sleeping && !new_sleeping, woken_up,
                clk_i, rst_ni)
  `GD_FV_ASSERT(a_fv_wake_forces_awake, walk_valid_q && woken_up, !new_sleeping, clk_i, rst_ni)
  `GD_FV_ASSERT(a_fv_command_enters_sleep, walk_valid_q && sleep_cmd && !woken_up && prov_q[walk_onu_q],
                new_sleeping && (new_timer.state == cmd_state) && !new_timer.aware &&
                (new_timer.left == phase_length(entry_rdata, cmd_state, 1'b0)), clk_i, rst_ni)
  `GD_FV_ASSERT(a_fv_awake_stays, walk_valid_q && !old_sleeping && !sleep_cmd, !new_sleeping, clk_i,
                rst_ni)
  `GD_FV_ASSERT(a_fv_state_kept, walk_valid_q && old_sleeping && new_sleeping && !sleep_cmd,
                new_timer.state == old_timer.state, clk_i, rst_ni)
  `GD_FV_ASSERT(a_fv_phase_timer, walk_valid_q && old_sleeping && !woken_up && !sleep_cmd,
                (old_timer.left <= words_t'(1)) ?
                ((new_timer.aware != old_timer.aware) &&
                 (new_timer.left == phase_length(entry_rdata, old_timer.state, !old_timer.aware))) :
                ((new_timer.aware == old_timer.aware) && (new_timer.left == old_timer.left - 1'b1)),
                clk_i, rst_ni)

  // Keep the last bitmaps and events, to find what changed a bit
  logic [NUM_ONUS-1:0] sleeping_last_q;
  logic [NUM_ONUS-1:0] cause_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sleeping_last_q <= '0;
      cause_q         <= '0;
    end else begin
      sleeping_last_q <= sleeping_q;
      cause_q         <= '0;
      if (walk_valid_q) begin
        cause_q[walk_onu_q] <= 1'b1;
      end
      if (onu_copy_valid_i && !onu_copy_i.entry.valid && ((32'(onu_copy_i.onu) >> OnuIdxW) == 0)) begin
        cause_q[OnuIdxW'(onu_copy_i.onu)] <= 1'b1;
      end
    end
  end

  // Check that the settled state is the one written
  logic                walk_last_q;
  logic [OnuIdxW-1:0]  walk_onu_last_q;
  logic                new_sleeping_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_last_q     <= 1'b0;
      walk_onu_last_q <= '0;
      new_sleeping_q  <= 1'b0;
    end else begin
      walk_last_q     <= walk_valid_q;
      walk_onu_last_q <= walk_onu_q;
      new_sleeping_q  <= new_sleeping;
    end
  end

  `GD_FV_ASSERT(a_fv_written, walk_last_q, sleeping_q[walk_onu_last_q] == new_sleeping_q, clk_i,
                rst_ni)

  // States change only in a settle step or by a commit that removes the ONU
  logic seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q <= 1'b0;
    end else begin
      seen_q <= 1'b1;
    end
  end

  `GD_FV_ASSERT(a_fv_change_has_cause, seen_q, ((sleeping_q ^ sleeping_last_q) & ~cause_q) == '0,
                clk_i, rst_ni)
  `GD_FV_ASSERT(a_fv_removed_awake, seen_q, ((sleeping_q | aware_q) & ~prov_q) == '0, clk_i, rst_ni)
  `GD_FV_ASSERT(a_fv_settled_before_map, walk_valid_q, !pwr_frame_ready_o, clk_i, rst_ni)

  // Settle within a bound. The walk starts three cycles after a snapshot that is not a
  // boundary, takes one ONU a cycle and writes it back in the next, and the frame is ready
  // after the pipeline drains.
  localparam int unsigned StartCycles = 3;
  localparam int unsigned DrainCycles = 4;
  localparam int unsigned SinceW = $clog2(StartCycles + NUM_ONUS + DrainCycles + 2);

  logic [SinceW-1:0] since_snapshot_q;
  logic [SinceW-1:0] since_walk_q;
  logic              walked_q;
  logic              plain_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_snapshot_q <= '0;
      since_walk_q     <= '0;
      walked_q         <= 1'b0;
      plain_q          <= 1'b0;
    end else begin
      if (frame_evt_i.snapshot) begin
        since_snapshot_q <= '0;
        plain_q          <= !frame_evt_i.boundary;
        walked_q         <= 1'b0;
      end else if (since_snapshot_q != '1) begin
        since_snapshot_q <= since_snapshot_q + 1'b1;
      end
      if (walk_start) begin
        since_walk_q <= '0;
        walked_q     <= 1'b1;
      end else if (since_walk_q != '1) begin
        since_walk_q <= since_walk_q + 1'b1;
      end
    end
  end

  `GD_FV_ASSERT(a_fv_walk_starts, plain_q && (32'(since_snapshot_q) == StartCycles - 1),
                walk_start, clk_i, rst_ni)
  `GD_FV_ASSERT(a_fv_settled_in_time, walked_q && (32'(since_walk_q) >= NUM_ONUS + DrainCycles),
                pwr_frame_ready_o, clk_i, rst_ni)

  // No grant to a sleeping ONU outside its aware phase
  logic rep_onu_ok;

  assign rep_onu_ok = ((32'(rep_grant_o.onu) >> OnuIdxW) == 0);

  // Keep the ONUs asleep outside their aware phase in the frame of the report list
  logic [NUM_ONUS-1:0] asleep_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      asleep_q <= '0;
    end else if (onu_burst_valid_i) begin
      asleep_q <= sleeping_q & ~aware_q;
    end
  end

  `GD_FV_ASSERT(a_fv_list_settled, onu_burst_valid_i, pwr_frame_ready_o, clk_i, rst_ni)
  `GD_FV_ASSERT(a_fv_report_grant_awake, rep_grant_valid_o && !rep_grant_o.last,
                rep_onu_ok && !asleep_q[OnuIdxW'(rep_grant_o.onu)], clk_i, rst_ni)
  `GD_FV_ASSERT(a_fv_aware_sleeping, 1'b1, (aware_q & ~sleeping_q) == '0, clk_i, rst_ni)
  `GD_FV_ASSERT(a_fv_awake_bits, 1'b1, onu_awake_o == ~sleeping_q, clk_i, rst_ni)
  `GD_FV_ASSERT(a_fv_gather_awake, dyn_ready_o, (onu_gather_o & sleeping_q) == '0, clk_i, rst_ni)

endmodule
