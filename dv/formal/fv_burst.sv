// Formal harness of the burst assembly at a short frame

module fv_burst
  import gd_pkg::*;
  import gd_burst_pkg::*;
#(
  parameter  int unsigned NUM_ONUS    = 4,
  parameter  int unsigned NUM_ALLOCS  = 8,
  localparam int unsigned PieceCountW = $clog2(NUM_ALLOCS + MaxCycleFrames + 1)
) (
  input logic clk_i,
  input logic rst_ni,

  // Settings of the next cycle context
  input logic                                ctx_start_i,
  input profile_t   [NumProfiles-1:0]        profiles_i,
  input words_t                              frame_len_i,
  input logic       [              7:0]      report_words_i,
  input words_t                              dyn_start_i,
  input win_grant_t                          win_i,
  input logic       [PieceCountW-1:0]        count_i,
  input frame_t                              frame_num_i,
  input frame_tag_t                          frame_tag_i,
  input logic                                seen_i,

  // Pieces that the packer places, calendar and report lists, and the sinks
  input logic                                write_i,
  input map_entry_t                          entry_i,
  input cal_grant_t                          cal_grant_i,
  input logic                                cal_grant_valid_i,
  input logic       [         NUM_ONUS-1:0]  onu_awake_i,
  input frame_tag_t                          onu_awake_tag_i,
  input logic                                pwr_frame_ready_i,
  input rep_grant_t                          rep_grant_i,
  input logic                                rep_grant_valid_i,
  input logic                                hist_trim_ready_i,
  input logic                                map_tready_i
);

  // Keep every frame of the proof short, its overheads small and its pieces few
  localparam int unsigned FrameMax = 63;
  localparam int unsigned OverheadMax = 15;
  localparam int unsigned PiecesMax = 2;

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

  // One cycle context of one frame at a time, its settings held until it retires
  logic                                 ctx_valid_q;
  profile_t   [  NumProfiles-1:0]       profiles_q;
  words_t                               frame_len_q;
  logic       [              7:0]       report_words_q;
  words_t                               dyn_start_q;
  win_grant_t                           win_q;
  logic       [PieceCountW-1:0]         count_q;
  frame_t                               frame_num_q;
  frame_tag_t                           frame_tag_q;
  logic                                 seen_q;
  logic       [PieceCountW-1:0]         written_q;
  logic                                 write_last_q;
  logic                                 placed_q;
  logic                                 retire;
  logic                                 map_room;
  logic                                 write;

  assign write = ctx_valid_q && write_i && (written_q != count_q) && map_room;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_valid_q    <= 1'b0;
      profiles_q     <= '0;
      frame_len_q    <= '0;
      report_words_q <= '0;
      dyn_start_q    <= '0;
      win_q          <= '0;
      count_q        <= '0;
      frame_num_q    <= '0;
      frame_tag_q    <= '0;
      seen_q         <= 1'b0;
      written_q      <= '0;
      write_last_q   <= 1'b0;
      placed_q       <= 1'b0;
    end else begin
      write_last_q <= write;
      if (!ctx_valid_q && ctx_start_i) begin
        ctx_valid_q    <= 1'b1;
        profiles_q     <= profiles_i;
        frame_len_q    <= frame_len_i;
        report_words_q <= report_words_i;
        dyn_start_q    <= dyn_start_i;
        win_q          <= win_i;
        count_q        <= count_i;
        frame_num_q    <= frame_num_i;
        frame_tag_q    <= frame_tag_i;
        seen_q         <= 1'b0;
        written_q      <= '0;
        placed_q       <= 1'b0;
      end else if (ctx_valid_q) begin
        if (retire) begin
          ctx_valid_q <= 1'b0;
        end
        if (seen_i) begin
          seen_q <= 1'b1;
        end
        if (write) begin
          written_q <= written_q + 1'b1;
        end
        placed_q <= (written_q == count_q) && !write && !write_last_q;
      end
    end
  end

  always_comb begin
    if (rst_ni && init_q) begin
      assume (!ctx_start_i || ((frame_len_i != '0) && (32'(frame_len_i) <= FrameMax)));
      assume (!ctx_start_i || ((32'(dyn_start_i) <= FrameMax) && (32'(count_i) <= PiecesMax)));
      assume (!write || ((32'(entry_i.start) <= FrameMax) && (32'(entry_i.size) <= FrameMax) &&
                         (32'(entry_i.trim) <= FrameMax)));
      for (int p = 0; p < NumProfiles; p++) begin
        assume (!ctx_start_i || ((32'(profiles_i[p].guard) <= OverheadMax) &&
                                 (32'(profiles_i[p].preamble) <= OverheadMax)));
      end

      // Keep to the dynamic region, without FEC. Runs with calendar and report lists and
      // with FEC did not get past a depth of 20 in reasonable time.
      assume (!ctx_start_i || (!profiles_i[0].fec && !profiles_i[1].fec && !profiles_i[2].fec));
      assume (!ctx_start_i || !win_i.present);
      assume (!cal_grant_valid_i || cal_grant_i.last);
      assume (!rep_grant_valid_i || rep_grant_i.last);

      // Give the one context its own calendar list and awake bits, so the map is never dropped
      assume (!cal_grant_valid_i || (cal_grant_i.frame_tag == frame_tag_q));
      assume (onu_awake_tag_i == frame_tag_q);
    end
  end

  // Context as the burst builder's context queue shows it
  logic        [               2:0]                  head_seen;
  frame_t      [MaxCycleFrames-1:0]                  head_frame_num;
  frame_tag_t  [MaxCycleFrames-1:0]                  head_frame_tag;
  logic        [MaxCycleFrames-1:0][PieceCountW-1:0] head_count;
  dyn_starts_t                                       head_dyn_start;
  win_plan_t                                         head_win_plan;

  always_comb begin
    head_seen         = {2'b00, seen_q};
    head_frame_num    = '0;
    head_frame_num[0] = frame_num_q;
    head_frame_tag    = '0;
    head_frame_tag[0] = frame_tag_q;
    head_count        = '0;
    head_count[0]     = count_q;
    head_dyn_start    = '0;
    head_dyn_start[0] = dyn_start_q;
    head_win_plan     = '0;
    head_win_plan[0]  = win_q;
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
    .entry_i     (entry_i),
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

  logic          cal_grant_ready;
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
    .head_frames_i      (3'd1),
    .head_seen_i        (head_seen),
    .head_frame_num_i   (head_frame_num),
    .head_frame_tag_i   (head_frame_tag),
    .head_placed_i      (placed_q),
    .head_late_i        (1'b0),
    .head_count_i       (head_count),
    .head_job_done_i    (placed_q),
    .head_newer_i       (1'b0),
    .head_profiles_i    (profiles_q),
    .head_frame_len_i   (frame_len_q),
    .head_report_words_i(report_words_q),
    .head_dyn_start_i   (head_dyn_start),
    .head_win_plan_i    (head_win_plan),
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
    .cal_grant_ready_o  (cal_grant_ready),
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

endmodule
