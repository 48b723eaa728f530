// Frame map assembly

`include "gd_assert.svh"

module gd_burst_asm
  import gd_pkg::*;
  import gd_burst_pkg::*;
#(
  parameter int unsigned PORT = 0,
  parameter int unsigned NUM_ONUS = 256,
  parameter int unsigned NUM_ALLOCS = 1024,
  localparam int unsigned PieceCountW = $clog2(NUM_ALLOCS + MaxCycleFrames + 1)
) (
  input logic clk_i,
  input logic rst_ni,

  // Oldest cycle context
  input  logic                                              head_valid_i,
  input  logic                                              head_rate_on_i,
  input  logic        [               2:0]                  head_frames_i,
  input  logic        [               2:0]                  head_seen_i,
  input  frame_t      [MaxCycleFrames-1:0]                  head_frame_num_i,
  input  frame_tag_t  [MaxCycleFrames-1:0]                  head_frame_tag_i,
  input  logic                                              head_placed_i,
  input  logic                                              head_late_i,
  input  logic        [MaxCycleFrames-1:0][PieceCountW-1:0] head_count_i,
  input  logic                                              head_job_done_i,
  input  logic                                              head_newer_i,
  input  profile_t    [   NumProfiles-1:0]                  head_profiles_i,
  input  words_t                                            head_frame_len_i,
  input  logic        [               7:0]                  head_report_words_i,
  input  dyn_starts_t                                       head_dyn_start_i,
  input  win_plan_t                                         head_win_plan_i,
  output logic                                              retire_o,

  // Map RAM
  output logic                         map_rewind_o,
  output logic                         map_scan_o,
  output logic                         map_read_o,
  input  logic                         map_read_grant_i,
  input  logic                         map_read_valid_i,
  input  map_entry_t                   map_entry_i,
  output logic                         map_skip_o,
  output logic       [PieceCountW-1:0] map_skip_count_o,

  // Calendar grants of each map and the ONUs that may be granted
  input  cal_grant_t                cal_grant_i,
  input  logic                      cal_grant_valid_i,
  output logic                      cal_grant_ready_o,
  input  logic       [NUM_ONUS-1:0] onu_awake_i,
  input  frame_tag_t                onu_awake_tag_i,
  input  logic                      pwr_frame_ready_i,

  // Snapshots of the port, for the frame tag checks
  input logic       snapshot_i,
  input frame_tag_t snapshot_tag_i,

  // ONUs with a burst in the map, and the report grants that answer
  output logic       [NUM_ONUS-1:0] onu_burst_o,
  output logic                      onu_burst_valid_o,
  input  rep_grant_t                rep_grant_i,
  input  logic                      rep_grant_valid_i,
  output logic                      rep_grant_ready_o,

  // History trims
  output hist_trim_t hist_trim_o,
  output logic       hist_trim_valid_o,
  input  logic       hist_trim_ready_i,

  // Ranging grant of each built map header
  output rng_mark_t rng_mark_o,
  output logic      rng_mark_valid_o,

  // Map stream
  output logic [63:0] map_tdata_o,
  output logic        map_tvalid_o,
  input  logic        map_tready_i,
  output logic        map_tlast_o
);

  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  localparam int unsigned OnuIdxW = $clog2(NUM_ONUS);
  localparam int unsigned CalCountW = $clog2(CalEntries + 1);

  typedef struct packed {
    logic        last;
    logic [63:0] data;
  } beat_t;

  typedef enum logic [3:0] {
    StNext,
    StWait,
    StCal,
    StScan,
    StBurst,
    StList,
    StHeader,
    StCalOut,
    StRepOut,
    StWinOut,
    StGrants,
    StDrop
  } asm_state_e;

  asm_state_e                    state_q;
  asm_state_e                    state_d;
  logic        [            2:0] map_q;
  logic        [            2:0] map_d;
  logic        [  OutCountW-1:0] held_q;
  logic        [  CalCountW-1:0] cal_count_q;
  logic        [  CalCountW-1:0] cal_count_d;
  logic        [   NUM_ONUS-1:0] onu_cal_q;
  logic        [      OnuIdxW:0] rep_issue_q;
  logic        [      OnuIdxW:0] rep_issue_d;
  logic        [      OnuIdxW:0] rep_push_q;
  logic        [      OnuIdxW:0] rep_push_d;
  logic                          win_left_q;
  logic                          win_left_d;

  logic        [            1:0] map_idx;
  logic                          room;
  logic                          push;
  beat_t                         push_beat;
  logic                          reserve;
  logic                          pop;
  logic                          out_valid;
  beat_t                         out_beat;
  map_header_t                   header;
  logic                          snapped;
  logic                          all_sent;
  logic                          out_ready;
  logic        [  OutCountW-1:0] out_count;
  logic        [PieceCountW-1:0] dyn_count;
  logic                          map_start;
  logic                          map_send;

  assign map_idx   = map_q[1:0];
  assign room      = (held_q != OutCountW'(OutDepth));
  assign snapped   = (head_seen_i > map_q);
  assign all_sent  = (map_q >= head_frames_i);
  assign dyn_count = head_count_i[map_idx];
  assign map_send  = (state_q == StBurst);

  // Window grant of the map, and its ranged ONU
  win_grant_t win;
  logic       ranged;

  assign win    = head_win_plan_i[map_idx];
  assign ranged = win.present && !win.discovery;

  // Judge each calendar list by the frame tag of its first beat. A list of an earlier frame has
  // no map and is dropped whole, and a list of a later frame means that the map's own list is
  // gone, so the map is dropped and the list waits for the next map.
  logic cal_new;
  logic cal_discard;
  logic awake_match;
  logic awake_bad;
  logic cal_take;

  gd_burst_tag u_tag (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .map_start_i   (map_start),
    .map_tag_i     (head_frame_tag_i[map_idx]),
    .taking_i      (state_q == StCal),
    .map_send_i    (map_send),
    .snapshot_i    (snapshot_i),
    .snapshot_tag_i(snapshot_tag_i),
    .cal_valid_i   (cal_grant_valid_i),
    .cal_take_i    (cal_take),
    .cal_tag_i     (cal_grant_i.frame_tag),
    .cal_last_i    (cal_grant_i.last),
    .awake_tag_i   (onu_awake_tag_i),
    .cal_new_o     (cal_new),
    .cal_discard_o (cal_discard),
    .awake_match_o (awake_match),
    .awake_bad_o   (awake_bad)
  );

  // Keep the calendar grants of awake ONUs until the header is out
  logic                       cal_keep;
  logic                       cal_push;
  logic                       cal_pop;
  logic                       cal_valid;
  logic                       cal_in_ready;
  cal_grant_t                 cal_head;
  logic       [CalCountW-1:0] cal_held;
  logic       [         15:0] total_count;

  assign cal_grant_ready_o = (state_q == StCal) && cal_in_ready && !cal_new;
  assign cal_take = cal_grant_valid_i && cal_grant_ready_o;
  assign cal_keep = onu_awake_i[cal_grant_i.onu[OnuIdxW-1:0]] && !cal_discard && awake_match;
  assign cal_push = cal_take && !cal_grant_i.last && cal_keep;

  gd_fifo #(
    .WIDTH($bits(cal_grant_t)),
    .DEPTH(CalEntries)
  ) u_cal (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (cal_push),
    .in_ready_o (cal_in_ready),
    .in_data_i  (cal_grant_i),
    .out_valid_o(cal_valid),
    .out_ready_i(cal_pop),
    .out_data_o (cal_head),
    .count_o    (cal_held)
  );

  // Scan and emit the map's dynamic grants
  logic                       scan_done;
  wire_calc_t                 dyn_end;
  wire_calc_t                 trim_be;
  wire_calc_t                 trim_na;
  logic        [NUM_ONUS-1:0] onu_dyn;
  logic                       emit_start;
  wire_calc_t                 extra_words;
  grant_desc_t                dyn_grant;
  logic                       dyn_valid;
  logic                       dyn_last;
  logic                       dyn_ready;
  logic                       dyn_push;

  gd_burst_dyn #(
    .NUM_ONUS  (NUM_ONUS),
    .NUM_ALLOCS(NUM_ALLOCS)
  ) u_dyn (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .profiles_i       (head_profiles_i),
    .frame_len_i      (head_frame_len_i),
    .dyn_start_i      (head_dyn_start_i[map_idx]),
    .frame_idx_i      (map_idx),
    .hist_frame_i     (head_frame_num_i[0] + frame_t'(map_idx)),
    .count_i          (dyn_count),
    .scan_start_i     (map_start),
    .scan_done_o      (scan_done),
    .end_o            (dyn_end),
    .trim_be_o        (trim_be),
    .trim_na_o        (trim_na),
    .onu_dyn_o        (onu_dyn),
    .emit_start_i     (emit_start),
    .extra_words_i    (extra_words),
    .grant_o          (dyn_grant),
    .grant_valid_o    (dyn_valid),
    .grant_last_o     (dyn_last),
    .grant_ready_i    (dyn_ready),
    .hist_trim_o      (hist_trim_o),
    .hist_trim_valid_o(hist_trim_valid_o),
    .hist_trim_ready_i(hist_trim_ready_i),
    .map_rewind_o     (map_rewind_o),
    .map_scan_o       (map_scan_o),
    .map_read_o       (map_read_o),
    .map_read_grant_i (map_read_grant_i),
    .map_read_valid_i (map_read_valid_i),
    .map_entry_i      (map_entry_i)
  );

  assign dyn_ready = (state_q == StGrants) && room;
  assign dyn_push  = dyn_valid && dyn_ready;

  // Take the report list and place the extra slots in the room that trimming can free
  logic                    rep_ready;
  logic                    rep_done;
  logic        [OnuIdxW:0] rep_count;
  logic        [OnuIdxW:0] rep_planned;
  logic                    rep_read;
  logic                    rep_read_valid;
  grant_desc_t             rep_grant;
  wire_calc_t              limit_q;

  // Hold the room behind the last grant and the trimmable words once the scan is done
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limit_q <= '0;
    end else if (state_q == StScan) begin
      limit_q <= wire_calc_t'(head_frame_len_i) - dyn_end + trim_be + trim_na;
    end
  end

  gd_burst_rep #(
    .NUM_ONUS(NUM_ONUS)
  ) u_rep (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .profiles_i       (head_profiles_i),
    .report_words_i   (head_report_words_i),
    .dyn_start_i      (head_dyn_start_i[map_idx]),
    .skip_valid_i     (ranged),
    .skip_onu_i       (win.onu),
    .start_i          (map_start),
    .ready_o          (rep_ready),
    .open_i           (state_q == StList),
    .limit_i          (limit_q),
    .rep_grant_i      (rep_grant_i),
    .rep_grant_valid_i(rep_grant_valid_i),
    .rep_grant_ready_o(rep_grant_ready_o),
    .done_o           (rep_done),
    .count_o          (rep_count),
    .planned_o        (rep_planned),
    .extra_words_o    (extra_words),
    .read_i           (rep_read),
    .read_valid_o     (rep_read_valid),
    .grant_o          (rep_grant)
  );

  // ONUs with a kept calendar grant or a dynamic grant
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      onu_cal_q <= '0;
    end else if (map_start) begin
      onu_cal_q <= '0;
    end else if (cal_push) begin
      onu_cal_q[cal_grant_i.onu[OnuIdxW-1:0]] <= 1'b1;
    end
  end

  assign onu_burst_o       = onu_cal_q | onu_dyn;
  assign onu_burst_valid_o = (state_q == StBurst);

  // Window grant of the map, which goes between the planned and the extra report slots so that
  // the grants stay in ascending start order. Its window field takes the place of the tag.
  win_field_t              win_field;
  grant_desc_t             win_desc;
  logic        [OnuIdxW:0] rep_extra;
  logic        [OnuIdxW:0] rep_first;

  assign win_field = '{ranging: !win.discovery, reserved: '0};
  assign rep_extra = rep_count - rep_planned;
  assign rep_first = win.present ? rep_planned : rep_count;
  assign win_desc = grant_of(
    GrantWindow, '0, 1'b1, tag_t'(win_field), win.onu, win.start, win.size
  );

  // Truncation marker that stands for a dropped map
  map_trunc_t drop_marker;

  always_comb begin
    drop_marker             = '0;
    drop_marker.dtype       = DescMapTruncated;
    drop_marker.port        = port_t'(PORT);
    drop_marker.frame       = head_frame_num_i[map_idx];
    drop_marker.maps_missed = count_t'(1);
  end

  // Header of the next map
  assign total_count = 16'(cal_count_q) + 16'(rep_count) + 16'(win.present) + 16'(dyn_count);

  always_comb begin
    header             = '0;
    header.dtype       = DescMapHeader;
    header.port        = port_t'(PORT);
    header.frame       = head_frame_num_i[map_idx];
    header.grant_count = count_t'(total_count);
  end

  grant_desc_t cal_desc;

  assign cal_desc = grant_of(
    GrantCalendar,
    cal_head.profile,
    cal_head.burst_first,
    cal_head.tag,
    cal_head.onu,
    cal_head.start,
    cal_head.size
  );

  // State after a map's beat, from what the map still holds
  function automatic asm_state_e after_beat(logic reports, logic window, logic grants);
    if (reports) begin
      return StRepOut;
    end else if (window) begin
      return StWinOut;
    end else if (grants) begin
      return StGrants;
    end
    return StNext;
  endfunction

  asm_state_e after_header;
  asm_state_e after_cal;
  asm_state_e after_rep;
  asm_state_e after_win;

  assign after_header = (cal_count_q != '0) ? StCalOut : after_beat(
    rep_first != '0, win.present, dyn_count != '0
  );
  assign after_cal = after_beat(rep_push_q != '0, win_left_q, dyn_count != '0);
  assign after_rep = after_beat(1'b0, win_left_q, dyn_count != '0);
  assign after_win = after_beat(rep_extra != '0, 1'b0, dyn_count != '0);

  // Send the maps of the oldest cycle in frame order
  always_comb begin
    state_d          = state_q;
    map_d            = map_q;
    cal_count_d      = cal_count_q;
    rep_issue_d      = rep_issue_q;
    rep_push_d       = rep_push_q;
    win_left_d       = win_left_q;
    cal_pop          = 1'b0;
    retire_o         = 1'b0;
    map_start        = 1'b0;
    emit_start       = 1'b0;
    rep_read         = 1'b0;
    map_skip_o       = 1'b0;
    map_skip_count_o = dyn_count;
    push             = 1'b0;
    reserve          = 1'b0;
    push_beat        = '0;

    unique case (state_q)
      StNext: begin
        if (head_valid_i) begin
          if (!head_rate_on_i || all_sent) begin
            // Retire a cycle once its job has left the packer
            if (head_job_done_i) begin
              retire_o = 1'b1;
              map_d    = '0;
            end
          end else if ((head_placed_i || head_late_i) && snapped) begin
            map_start   = 1'b1;
            cal_count_d = '0;
            state_d     = StWait;
          end else if ((head_placed_i || head_late_i) && head_newer_i) begin
            // Drop a map whose snapshot can no longer come
            map_skip_o = 1'b1;
            map_d      = map_q + 1'b1;
          end
        end
      end

      // Wait for the power states of the frame
      StWait: begin
        if (pwr_frame_ready_i) begin
          state_d = StCal;
        end
      end

      // Take the frame's calendar list, which ends with a beat of its own
      StCal: begin
        if (cal_push) begin
          cal_count_d = cal_count_q + 1'b1;
        end
        if (cal_grant_valid_i && cal_new) begin
          state_d = StDrop;
        end else if (cal_take && cal_grant_i.last && !cal_discard && head_late_i) begin
          state_d = StDrop;
        end else if (cal_take && cal_grant_i.last && !cal_discard) begin
          state_d = (awake_bad || !awake_match) ? StDrop : StScan;
        end
      end

      // Skip the pieces of a dropped map once its scan is over, and send its marker
      StDrop: begin
        cal_pop = cal_valid;
        if (scan_done && rep_ready && !cal_valid && room) begin
          map_skip_o     = 1'b1;
          push           = 1'b1;
          reserve        = 1'b1;
          push_beat.data = drop_marker;
          push_beat.last = 1'b1;
          map_d          = map_q + 1'b1;
          state_d        = StNext;
        end
      end

      StScan: begin
        if (scan_done && rep_ready) begin
          state_d = StBurst;
        end
      end

      StBurst: begin
        state_d = StList;
      end

      StList: begin
        if (rep_done) begin
          emit_start = 1'b1;
          state_d    = StHeader;
        end
      end

      StHeader: begin
        if (room) begin
          push           = 1'b1;
          reserve        = 1'b1;
          push_beat.data = header;
          push_beat.last = (total_count == '0);
          rep_issue_d    = rep_first;
          rep_push_d     = rep_first;
          win_left_d     = win.present;
          state_d        = after_header;
          if (total_count == '0) begin
            map_d = map_q + 1'b1;
          end
        end
      end

      StCalOut: begin
        if (room) begin
          cal_pop        = 1'b1;
          push           = 1'b1;
          reserve        = 1'b1;
          push_beat.data = cal_desc;
          push_beat.last = (cal_held == CalCountW'(1)) && (after_cal == StNext);
          if (cal_held == CalCountW'(1)) begin
            state_d = after_cal;
            if (after_cal == StNext) begin
              map_d = map_q + 1'b1;
            end
          end
        end
      end

      // Read the report grants with a slot held for each read
      StRepOut: begin
        if (rep_issue_q != '0 && room) begin
          rep_read    = 1'b1;
          reserve     = 1'b1;
          rep_issue_d = rep_issue_q - 1'b1;
        end
        if (rep_read_valid) begin
          push           = 1'b1;
          push_beat.data = rep_grant;
          push_beat.last = (rep_push_q == (OnuIdxW + 1)'(1)) && (after_rep == StNext);
          rep_push_d     = rep_push_q - 1'b1;
          if (rep_push_q == (OnuIdxW + 1)'(1)) begin
            state_d = after_rep;
            if (after_rep == StNext) begin
              map_d = map_q + 1'b1;
            end
          end
        end
      end

      // Send the window grant, then the extra report slots behind the window
      StWinOut: begin
        if (room) begin
          push           = 1'b1;
          reserve        = 1'b1;
          push_beat.data = win_desc;
          push_beat.last = (after_win == StNext);
          win_left_d     = 1'b0;
          rep_issue_d    = rep_extra;
          rep_push_d     = rep_extra;
          state_d        = after_win;
          if (after_win == StNext) begin
            map_d = map_q + 1'b1;
          end
        end
      end

      StGrants: begin
        if (dyn_push) begin
          push           = 1'b1;
          reserve        = 1'b1;
          push_beat.data = dyn_grant;
          push_beat.last = dyn_last;
          if (dyn_last) begin
            map_d   = map_q + 1'b1;
            state_d = StNext;
          end
        end
      end

      default: begin
        state_d = StNext;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= StNext;
      map_q       <= '0;
      held_q      <= '0;
      cal_count_q <= '0;
      rep_issue_q <= '0;
      rep_push_q  <= '0;
      win_left_q  <= 1'b0;
    end else begin
      state_q     <= state_d;
      map_q       <= map_d;
      cal_count_q <= cal_count_d;
      rep_issue_q <= rep_issue_d;
      rep_push_q  <= rep_push_d;
      win_left_q  <= win_left_d;
      held_q      <= held_q + OutCountW'(reserve) - OutCountW'(pop);
    end
  end

  // Mark the ranging grant with the frame of its map header, from a flop so that the ranging
  // results that the mark holds back see a registered ready
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rng_mark_valid_o <= 1'b0;
    end else begin
      rng_mark_valid_o <= (state_q == StHeader) && room && ranged;
    end
  end

  always_ff @(posedge clk_i) begin
    if ((state_q == StHeader) && room && ranged) begin
      rng_mark_o.onu   <= win.onu;
      rng_mark_o.frame <= rec_frame_t'(header.frame);
    end
  end

  // Output buffer, counted with the reads in flight
  gd_fifo #(
    .WIDTH($bits(beat_t)),
    .DEPTH(OutDepth)
  ) u_out (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (push),
    .in_ready_o (out_ready),
    .in_data_i  (push_beat),
    .out_valid_o(out_valid),
    .out_ready_i(map_tready_i),
    .out_data_o (out_beat),
    .count_o    (out_count)
  );

  assign pop          = out_valid & map_tready_i;
  assign map_tvalid_o = out_valid;
  assign map_tdata_o  = out_beat.data;
  assign map_tlast_o  = out_beat.last;

  // The list end travels apart from the kept grants
  logic unused_cal;

  assign unused_cal = ^{cal_head.frame_tag, cal_head.last, cal_grant_i.onu};

  // Stream checks
  `GD_ASSERT_STABLE_HS(a_map_stable, map_tvalid_o, map_tready_i, {map_tlast_o, map_tdata_o}, clk_i,
                       rst_ni)
  `GD_ASSERT(a_out_bound, (32'(held_q) <= OutDepth) && (held_q >= out_count), clk_i, rst_ni)
  `GD_ASSERT(a_out_room, push |-> out_ready, clk_i, rst_ni)
  `GD_ASSERT(a_after_snapshot, (push && state_q == StHeader) |-> (head_seen_i > map_q), clk_i,
             rst_ni)
  `GD_ASSERT(a_cal_room, cal_take |-> cal_in_ready, clk_i, rst_ni)
  `GD_ASSERT(a_cal_list_bound, cal_push |-> (32'(cal_count_q) < CalEntries), clk_i, rst_ni)
  `GD_ASSERT(a_cal_held, (state_q == StCalOut) |-> cal_valid, clk_i, rst_ni)
  `GD_ASSERT(a_cal_empty_at_start, (state_q == StCal) |-> (cal_held == cal_count_q), clk_i, rst_ni)
  `GD_ASSERT(a_cal_before_dynamic,
             (state_q inside {StRepOut, StWinOut, StGrants}) |-> (cal_held == '0), clk_i, rst_ni)
  `GD_ASSERT_STABLE_HS(a_cal_stable, cal_grant_valid_i, cal_grant_ready_o, cal_grant_i, clk_i,
                       rst_ni)

  // Ranging checks
  `GD_ASSERT(
    a_ranged_no_calendar,
    cal_take && !cal_grant_i.last && !cal_discard && ranged |-> (cal_grant_i.onu != win.onu),
    clk_i, rst_ni)

  // Drop checks
  `GD_ASSERT(a_drop_empty, (state_q == StDrop) |-> (rep_push_q == '0) && !win_left_q, clk_i, rst_ni)
  `GD_COVER(c_map_dropped, (state_q == StDrop) && (state_d == StNext), clk_i, rst_ni)

  // Power checks
  `GD_ASSERT(
    a_awake_settled,
    ((state_q != StCal) && (state_d == StCal)) || (cal_take && !cal_discard && awake_match) |-> pwr_frame_ready_i,
    clk_i, rst_ni)
  `GD_ASSERT(a_kept_awake, cal_push |-> awake_match, clk_i, rst_ni)
  `GD_ASSERT(a_burst_pulse, onu_burst_valid_o |=> !onu_burst_valid_o, clk_i, rst_ni)
  `GD_ASSERT(a_rep_after_burst, rep_grant_ready_o |-> (state_q == StList), clk_i, rst_ni)
  `GD_ASSERT(a_rep_read_alone, rep_read_valid |-> (state_q == StRepOut), clk_i, rst_ni)
  `GD_ASSERT(a_dyn_in_order, dyn_push |-> (rep_push_q == '0) && (cal_held == '0), clk_i, rst_ni)
  `GD_ASSERT(a_win_discovery_onu, (state_q == StWinOut && win.discovery) |-> (win.onu == '1),
             clk_i, rst_ni)
  `GD_ASSERT(a_win_once, (state_q == StWinOut) |-> win_left_q && win.present, clk_i, rst_ni)
  `GD_ASSERT(a_win_before_extra, (state_q == StGrants) |-> !win_left_q, clk_i, rst_ni)
  `GD_ASSERT(a_count_fits, (state_q == StHeader) |-> (total_count < 16'hFFFF), clk_i, rst_ni)

endmodule
