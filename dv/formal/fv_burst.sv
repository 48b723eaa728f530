// Formal harness of the burst assembly at a short frame

module fv_burst
  import gd_pkg::*;
  import gd_burst_pkg::*;
#(
  parameter  bit          CAL         = 1'b0,
  parameter  bit          REPORTS     = 1'b0,
  parameter  bit          WINDOWS     = 1'b0,
  parameter  bit          FEC         = 1'b0,
  parameter  bit          CYCLES      = 1'b0,
  parameter  int unsigned PIECES_MAX  = 2,
  parameter  int unsigned NUM_ONUS    = 4,
  parameter  int unsigned NUM_ALLOCS  = 8,
  localparam int unsigned PieceCountW = $clog2(NUM_ALLOCS + MaxCycleFrames + 1)
) (
  input logic clk_i,
  input logic rst_ni,

  // Settings of the next cycle context
  input logic                                                ctx_start_i,
  input logic       [               2:0]                     frames_i,
  input profile_t   [   NumProfiles-1:0]                     profiles_i,
  input words_t                                              frame_len_i,
  input logic       [               7:0]                     report_words_i,
  input dyn_starts_t                                         dyn_start_i,
  input win_plan_t                                           win_i,
  input logic       [MaxCycleFrames-1:0][PieceCountW-1:0]    count_i,
  input frame_t                                              frame_num_i,
  input frame_tag_t                                          frame_tag_i,
  input logic                                                seen_i,

  // Pieces that the packer places, calendar and report lists, and the sinks
  input logic                                                write_i,
  input map_entry_t                                          entry_i,
  input cal_grant_t                                          cal_grant_i,
  input logic                                                cal_grant_valid_i,
  input logic       [      NUM_ONUS-1:0]                     onu_awake_i,
  input frame_tag_t                                          onu_awake_tag_i,
  input logic                                                pwr_frame_ready_i,
  input rep_grant_t                                          rep_grant_i,
  input logic                                                rep_grant_valid_i,
  input logic                                                hist_trim_ready_i,
  input logic                                                map_tready_i
);

  // Keep every frame of the proof short, its overheads small and its pieces few
  localparam int unsigned FrameMax = 63;
  localparam int unsigned OverheadMax = 15;
  localparam int unsigned TotalW = PieceCountW + 2;

  // Start in reset
  logic init_q = 1'b0;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b1;
  end

  always_comb begin
    if (!init_q) begin
      assume (!rst_ni);
    end
  end

  // One cycle context at a time, its settings held until it retires
  logic                                                 ctx_valid_q;
  logic        [               2:0]                     frames_q;
  profile_t    [   NumProfiles-1:0]                     profiles_q;
  words_t                                               frame_len_q;
  logic        [               7:0]                     report_words_q;
  dyn_starts_t                                          dyn_start_q;
  win_plan_t                                            win_q;
  logic        [MaxCycleFrames-1:0][PieceCountW-1:0]    count_q;
  frame_t                                               frame_num_q;
  frame_tag_t                                           frame_tag_q;
  logic        [               2:0]                     seen_q;
  logic        [        TotalW-1:0]                     written_q;
  logic        [               1:0]                     list_q;
  logic                                                 write_last_q;
  logic                                                 placed_q;
  logic                                                 retire;
  logic                                                 map_room;
  logic                                                 write;
  logic        [        TotalW-1:0]                     total;
  logic        [               1:0]                     write_frame;
  map_entry_t                                           entry;
  logic                                                 cal_ready;
  logic                                                 list_end;

  // Write the pieces of the cycle in frame order, each with its frame index
  always_comb begin
    total       = '0;
    write_frame = '0;
    for (int k = 0; k < MaxCycleFrames; k++) begin
      total = total + TotalW'(count_q[k]);
      if (written_q >= total) begin
        write_frame = 2'(k + 1);
      end
    end
  end

  always_comb begin
    entry       = entry_i;
    entry.frame = write_frame;
  end

  // Tag of the map whose calendar list comes next
  frame_tag_t list_tag;

  assign list_tag = frame_tag_q + frame_tag_t'(list_q & 2'(frames_q - 1'b1));

  assign write    = ctx_valid_q && write_i && (written_q != total) && map_room;
  assign list_end = cal_grant_valid_i && cal_ready && cal_grant_i.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_valid_q    <= 1'b0;
      frames_q       <= '0;
      profiles_q     <= '0;
      frame_len_q    <= '0;
      report_words_q <= '0;
      dyn_start_q    <= '0;
      win_q          <= '0;
      count_q        <= '0;
      frame_num_q    <= '0;
      frame_tag_q    <= '0;
      seen_q         <= '0;
      written_q      <= '0;
      list_q         <= '0;
      write_last_q   <= 1'b0;
      placed_q       <= 1'b0;
    end else begin
      write_last_q <= write;
      if (!ctx_valid_q && ctx_start_i) begin
        ctx_valid_q    <= 1'b1;
        frames_q       <= frames_i;
        profiles_q     <= profiles_i;
        frame_len_q    <= frame_len_i;
        report_words_q <= report_words_i;
        dyn_start_q    <= dyn_start_i;
        win_q          <= win_i;
        count_q        <= count_i;
        frame_num_q    <= frame_num_i;
        frame_tag_q    <= frame_tag_i;
        seen_q         <= '0;
        written_q      <= '0;
        list_q         <= '0;
        placed_q       <= 1'b0;
      end else if (ctx_valid_q) begin
        if (retire) begin
          ctx_valid_q <= 1'b0;
        end
        if (seen_i && (seen_q < frames_q)) begin
          seen_q <= seen_q + 1'b1;
        end
        if (write) begin
          written_q <= written_q + 1'b1;
        end
        if (list_end) begin
          list_q <= list_q + 1'b1;
        end
        placed_q <= (written_q == total) && !write && !write_last_q;
      end
    end
  end

  // Settings as the specification gives them, with the reductions of the proof
  logic cycle_ok;
  logic fec_off;

  assign cycle_ok = (frames_i == 3'd1) || (CYCLES && ((frames_i == 3'd2) || (frames_i == 3'd4)));
  assign fec_off  = !profiles_i[0].fec && !profiles_i[1].fec && !profiles_i[2].fec;

  always_comb begin
    if (rst_ni && init_q) begin
      // Reduction: a frame has at most 63 words, not the 9,720 or 38,880 of its rate
      assume (!ctx_start_i || ((frame_len_i != '0) && (32'(frame_len_i) <= FrameMax)));
      // A DBA cycle has 1, 2 or 4 frames (PORT_CTRL), and only 1 without CYCLES
      assume (!ctx_start_i || cycle_ok);
      // A placed piece lies inside its frame
      assume (!write || ((32'(entry_i.start) <= FrameMax) && (32'(entry_i.size) <= FrameMax) &&
                         (32'(entry_i.trim) <= FrameMax)));
      for (int p = 0; p < NumProfiles; p++) begin
        // Reduction: guard and preamble are at most 15 words each, not 255
        assume (!ctx_start_i || ((32'(profiles_i[p].guard) <= OverheadMax) &&
                                 (32'(profiles_i[p].preamble) <= OverheadMax)));
      end

      for (int k = 0; k < MaxCycleFrames; k++) begin
        // Reduction: a frame has at most 2 pieces, and ds(k) lies inside the frame
        assume (!ctx_start_i || ((32'(dyn_start_i[k]) <= FrameMax) &&
                                 (32'(count_i[k]) <= PIECES_MAX)));
        // A frame past the cycle length has no pieces and no window
        assume (!ctx_start_i || (3'(k) < frames_i) || ((count_i[k] == '0) && !win_i[k].present));
        // A window grant has Wg words (REPORT, 1 to 255), and a discovery grant ONU 0xFF
        assume (!ctx_start_i || !win_i[k].present ||
                ((win_i[k].size != '0) && (32'(win_i[k].size) <= 255) &&
                 (!win_i[k].discovery || (win_i[k].onu == '1))));
      end

      // A calendar grant lies inside its frame
      assume (!cal_grant_valid_i || cal_grant_i.last || ((32'(cal_grant_i.start) <= FrameMax) &&
                                                         (32'(cal_grant_i.size) <= FrameMax)));

      // Task: FEC off in every profile without FEC
      assume (FEC || !ctx_start_i || fec_off);
      // Task: no window without WINDOWS
      assume (WINDOWS || !ctx_start_i || (win_i == '0));
      // Task: every calendar list empty without CAL
      assume (CAL || !cal_grant_valid_i || cal_grant_i.last);
      // Task: every report list empty without REPORTS
      assume (REPORTS || !rep_grant_valid_i || rep_grant_i.last);

      // A map's own calendar list carries its frame tag (Frame tags), so no map is dropped
      assume (!cal_grant_valid_i || (cal_grant_i.frame_tag == list_tag));
      // The awake bits carry the tag of the map whose list is taken (Frame tags)
      assume (onu_awake_tag_i == list_tag);
    end
  end

  // Context as the burst builder's context queue shows it
  frame_t     [MaxCycleFrames-1:0] head_frame_num;
  frame_tag_t [MaxCycleFrames-1:0] head_frame_tag;

  always_comb begin
    for (int k = 0; k < MaxCycleFrames; k++) begin
      head_frame_num[k] = frame_num_q + frame_t'(k);
      head_frame_tag[k] = frame_tag_q + frame_tag_t'(k);
    end
  end

  // Map RAM written by the packer's side
  logic                   map_rewind;
  logic                   map_scan;
  logic                   map_read;
  logic                   map_read_grant;
  logic                   map_read_valid;
  map_entry_t             map_entry;
  logic                   map_skip;
  logic [PieceCountW-1:0] map_skip_count;

  gd_burst_map #(
    .NUM_ALLOCS(NUM_ALLOCS)
  ) u_map (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .write_i     (write),
    .entry_i     (entry),
    .room_o      (map_room),
    .rewind_i    (map_rewind),
    .scan_i      (map_scan),
    .read_i      (map_read),
    .read_grant_o(map_read_grant),
    .read_valid_o(map_read_valid),
    .entry_o     (map_entry),
    .skip_i      (map_skip),
    .skip_count_i(map_skip_count)
  );

  // Read the pieces back with the bounds that they were written with
  always_comb begin
    if (rst_ni && init_q) begin
      assume (!map_read_valid || ((32'(map_entry.start) <= FrameMax) &&
                                  (32'(map_entry.size) <= FrameMax) &&
                                  (32'(map_entry.trim) <= FrameMax)));
    end
  end

  logic [NUM_ONUS-1:0] onu_burst;
  logic          onu_burst_valid;
  logic          rep_grant_ready;
  hist_trim_t    hist_trim;
  logic          hist_trim_valid;
  logic [63:0]   map_tdata;
  logic          map_tvalid;
  logic          map_tlast;

  gd_burst_asm #(
    .PORT      (0),
    .NUM_ONUS  (NUM_ONUS),
    .NUM_ALLOCS(NUM_ALLOCS)
  ) u_asm (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .head_valid_i       (ctx_valid_q),
    .head_rate_on_i     (1'b1),
    .head_frames_i      (frames_q),
    .head_seen_i        (seen_q),
    .head_frame_num_i   (head_frame_num),
    .head_frame_tag_i   (head_frame_tag),
    .head_placed_i      (placed_q),
    .head_late_i        (1'b0),
    .head_count_i       (count_q),
    .head_job_done_i    (placed_q),
    .head_newer_i       (1'b0),
    .head_profiles_i    (profiles_q),
    .head_frame_len_i   (frame_len_q),
    .head_report_words_i(report_words_q),
    .head_dyn_start_i   (dyn_start_q),
    .head_win_plan_i    (win_q),
    .retire_o           (retire),
    .map_rewind_o       (map_rewind),
    .map_scan_o         (map_scan),
    .map_read_o         (map_read),
    .map_read_grant_i   (map_read_grant),
    .map_read_valid_i   (map_read_valid),
    .map_entry_i        (map_entry),
    .map_skip_o         (map_skip),
    .map_skip_count_o   (map_skip_count),
    .cal_grant_i        (cal_grant_i),
    .cal_grant_valid_i  (cal_grant_valid_i),
    .cal_grant_ready_o  (cal_ready),
    .onu_awake_i        (onu_awake_i),
    .onu_awake_tag_i    (onu_awake_tag_i),
    .pwr_frame_ready_i  (pwr_frame_ready_i),
    .snapshot_i         (1'b0),
    .snapshot_tag_i     ('0),
    .onu_burst_o        (onu_burst),
    .onu_burst_valid_o  (onu_burst_valid),
    .rep_grant_i        (rep_grant_i),
    .rep_grant_valid_i  (rep_grant_valid_i),
    .rep_grant_ready_o  (rep_grant_ready),
    .hist_trim_o        (hist_trim),
    .hist_trim_valid_o  (hist_trim_valid),
    .hist_trim_ready_i  (hist_trim_ready_i),
    .map_tdata_o        (map_tdata),
    .map_tvalid_o       (map_tvalid),
    .map_tready_i       (map_tready_i),
    .map_tlast_o        (map_tlast)
  );

  // Beats that a cover run reaches, the report slots told apart in the first map
  grant_desc_t out_grant;
  map_header_t out_header;
  logic        out_beat;
  logic        out_grant_beat;

  assign out_grant      = grant_desc_t'(map_tdata);
  assign out_header     = map_header_t'(map_tdata);
  assign out_beat       = map_tvalid && map_tready_i;
  assign out_grant_beat = out_beat && (out_grant.dtype == DescGrant);

  always_comb begin
    if (rst_ni && init_q) begin
      cover (out_grant_beat && (out_grant.kind == GrantCalendar));
      cover (out_grant_beat && (out_grant.kind == GrantReport) &&
             (out_grant.start < dyn_start_q[0]));
      cover (out_grant_beat && (out_grant.kind == GrantReport) &&
             (out_grant.start > dyn_start_q[0]));
      cover (out_grant_beat && (out_grant.kind == GrantWindow));
      cover (out_grant_beat && profiles_q[out_grant.profile].fec);
      if (PIECES_MAX != 0) begin
        cover (out_grant_beat && (out_grant.kind == GrantDynamic));
        cover (hist_trim_valid);
      end
      cover (out_beat && (out_header.dtype == DescMapHeader) &&
             (out_header.frame == frame_num_q + 16'd1));
    end
  end

endmodule
