// Dynamic grant passes of a map

`include "gd_assert.svh"

module gd_burst_dyn
  import gd_pkg::*;
  import gd_burst_pkg::*;
#(
  parameter  int unsigned NUM_ONUS    = 256,
  parameter  int unsigned NUM_ALLOCS  = 1024,
  localparam int unsigned PieceCountW = $clog2(NUM_ALLOCS + MaxCycleFrames + 1)
) (
  input logic clk_i,
  input logic rst_ni,

  // Map settings
  input profile_t [NumProfiles-1:0] profiles_i,
  input words_t                     frame_len_i,
  input words_t                     dyn_start_i,
  input logic     [            1:0] frame_idx_i,
  input frame_t                     hist_frame_i,
  input logic     [PieceCountW-1:0] count_i,

  // Scan pass over the map's entries
  input  logic                      scan_start_i,
  output logic                      scan_done_o,
  output wire_calc_t                end_o,
  output wire_calc_t                trim_be_o,
  output wire_calc_t                trim_na_o,
  output logic       [NUM_ONUS-1:0] onu_dyn_o,

  // Emit pass, trimmed and shifted after the extra report slots
  input  logic        emit_start_i,
  input  wire_calc_t  extra_words_i,
  output grant_desc_t grant_o,
  output logic        grant_valid_o,
  output logic        grant_last_o,
  input  logic        grant_ready_i,

  // History trims
  output hist_trim_t hist_trim_o,
  output logic       hist_trim_valid_o,
  input  logic       hist_trim_ready_i,

  // Map RAM
  output logic       map_rewind_o,
  output logic       map_scan_o,
  output logic       map_read_o,
  input  logic       map_read_grant_i,
  input  logic       map_read_valid_i,
  input  map_entry_t map_entry_i
);

  localparam int unsigned OnuIdxW = $clog2(NUM_ONUS);
  localparam int unsigned ConvDepth = 16;
  localparam int unsigned ConvCountW = $clog2(ConvDepth + 1);
  localparam int unsigned TrimDepth = 4;
  localparam int unsigned TrimCountW = $clog2(TrimDepth + 1);
  localparam int unsigned SumW = WireCalcW + 1;

  typedef enum logic [1:0] {
    PhaseIdle,
    PhaseScan,
    PhaseEmit
  } phase_e;

  // Entry with the wire words of its size and of its size less the trimmable words
  typedef struct packed {
    map_entry_t entry;
    wire_calc_t whole;
    wire_calc_t kept;
  } conv_t;

  phase_e                       phase_q;
  logic       [PieceCountW-1:0] issue_left_q;
  logic       [PieceCountW-1:0] proc_left_q;
  logic       [ ConvCountW-1:0] credit_q;
  wire_calc_t                   end_q;
  wire_calc_t                   trim_be_q;
  wire_calc_t                   trim_na_q;
  logic       [   NUM_ONUS-1:0] onu_dyn_q;
  wire_calc_t                   need_be_q;
  wire_calc_t                   need_na_q;
  wire_calc_t                   freed_q;
  wire_calc_t                   extra_q;
  logic                         part_busy_q;
  logic                         part_have_q;
  wire_calc_t                   part_wire_q;

  // Reads and conversions
  logic                         read_take;
  logic                         fec_in;
  logic                         whole_valid;
  wire_calc_t                   whole_wire;
  map_entry_t                   whole_entry;
  logic                         kept_valid;
  wire_calc_t                   kept_wire;
  logic                         kept_tag;
  conv_t                        conv_in;
  logic                         conv_ready;
  logic                         conv_valid;
  conv_t                        conv;
  logic                         conv_pop;
  logic       [ ConvCountW-1:0] conv_count;

  // Head entry of the emit pass
  wire_calc_t                   trim_wire;
  wire_calc_t                   need;
  wire_calc_t                   trim;
  logic                         trim_whole;
  logic                         trim_part;
  wire_calc_t                   cut;
  wire_calc_t                   freed;
  wire_calc_t                   need_left;
  logic       [       SumW-1:0] shifted;
  logic       [       SumW-1:0] new_end;
  logic                         part_fire;
  logic                         part_done;
  wire_calc_t                   part_result;
  logic                         part_tag;
  logic                         emit_go;
  logic                         trim_push;
  logic                         trim_ready;
  hist_trim_t                   trim_data;
  logic       [ TrimCountW-1:0] trim_count;
  profile_t                     head_prof;

  // Need of the map from the extra words and the room behind the last grant
  wire_calc_t                   room_end;
  wire_calc_t                   total_need;
  wire_calc_t                   need_na_start;

  assign room_end = wire_calc_t'(frame_len_i) - end_q;
  assign total_need = (extra_words_i > room_end) ? (extra_words_i - room_end) : '0;
  assign need_na_start = (total_need > trim_be_q) ? (total_need - trim_be_q) : '0;

  // Read one entry per cycle while the conversion buffer has room for it
  assign map_rewind_o = scan_start_i;
  assign map_scan_o = (phase_q == PhaseScan);
  assign map_read_o   = (phase_q != PhaseIdle) && (issue_left_q != '0) &&
                        (credit_q != ConvCountW'(ConvDepth));
  assign read_take = map_read_o && map_read_grant_i;

  // Size each entry and its kept part on the wire
  assign fec_in = profile_of(profiles_i, map_entry_i.profile).fec;

  gd_burst_wire #(
    .TAG_W($bits(map_entry_t))
  ) u_whole_wire (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .valid_i  (map_read_valid_i),
    .payload_i(1'b1),
    .fec_i    (fec_in),
    .value_i  (wire_words_t'(map_entry_i.size)),
    .tag_i    (map_entry_i),
    .valid_o  (whole_valid),
    .value_o  (whole_wire),
    .tag_o    (whole_entry)
  );

  gd_burst_wire #(
    .TAG_W(1)
  ) u_kept_wire (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .valid_i  (map_read_valid_i),
    .payload_i(1'b1),
    .fec_i    (fec_in),
    .value_i  (wire_words_t'(map_entry_i.size) - wire_words_t'(map_entry_i.trim)),
    .tag_i    (1'b0),
    .valid_o  (kept_valid),
    .value_o  (kept_wire),
    .tag_o    (kept_tag)
  );

  assign conv_in.entry = whole_entry;
  assign conv_in.whole = whole_wire;
  assign conv_in.kept  = kept_wire;

  gd_fifo #(
    .WIDTH($bits(conv_t)),
    .DEPTH(ConvDepth)
  ) u_conv (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (whole_valid),
    .in_ready_o (conv_ready),
    .in_data_i  (conv_in),
    .out_valid_o(conv_valid),
    .out_ready_i(conv_pop),
    .out_data_o (conv),
    .count_o    (conv_count)
  );

  // Trim of the head entry, best-effort and non-assured needs apart
  assign head_prof = profile_of(profiles_i, conv.entry.profile);
  assign trim_wire = conv.whole - conv.kept;
  assign need       = (conv.entry.elig == EligBestEffort) ? need_be_q :
                      (conv.entry.elig == EligNonAssured) ? need_na_q : '0;
  assign trim = wire_calc_t'(conv.entry.trim);
  assign trim_whole = (trim != '0) && (need != '0) && (trim <= need);
  assign trim_part = (trim != '0) && (need != '0) && (trim > need);
  assign cut = trim_whole ? trim : trim_part ? need : '0;
  assign freed = trim_whole ? trim_wire : trim_part ? (conv.whole - part_wire_q) : '0;
  assign need_left = (need > freed) ? (need - freed) : '0;
  assign shifted = SumW'(conv.entry.start) + SumW'(extra_q) - SumW'(freed_q);
  assign new_end = shifted + SumW'(conv.whole) - SumW'(freed);

  // Size a partly trimmed entry on the wire once, and hold the pass meanwhile
  assign part_fire = (phase_q == PhaseEmit) && conv_valid && trim_part && !part_busy_q &&
                     !part_have_q;

  gd_burst_wire #(
    .TAG_W(1)
  ) u_part_wire (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .valid_i  (part_fire),
    .payload_i(1'b1),
    .fec_i    (head_prof.fec),
    .value_i  (wire_words_t'(conv.entry.size) - wire_words_t'(need)),
    .tag_i    (1'b0),
    .valid_o  (part_done),
    .value_o  (part_result),
    .tag_o    (part_tag)
  );

  // Emit the head entry when the output and the trim buffer take it
  assign grant_valid_o = (phase_q == PhaseEmit) && conv_valid && (!trim_part || part_have_q) &&
                         ((cut == '0) || trim_ready);
  assign emit_go = grant_valid_o && grant_ready_i;
  assign grant_last_o = (proc_left_q == PieceCountW'(1));
  assign grant_o = grant_of(
    GrantDynamic,
    conv.entry.profile,
    conv.entry.burst_first,
    conv.entry.tag,
    conv.entry.onu,
    words_t'(shifted),
    conv.entry.size - words_t'(cut)
  );
  assign conv_pop = ((phase_q == PhaseScan) && conv_valid) || emit_go;

  // Take the trimmed words off the alloc's history of the frame
  assign trim_push = emit_go && (cut != '0);
  assign trim_data.index = conv.entry.tag.index;
  assign trim_data.frame = hist_frame_i;
  assign trim_data.words = words_t'(cut);

  gd_fifo #(
    .WIDTH($bits(hist_trim_t)),
    .DEPTH(TrimDepth)
  ) u_trim (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (trim_push),
    .in_ready_o (trim_ready),
    .in_data_i  (trim_data),
    .out_valid_o(hist_trim_valid_o),
    .out_ready_i(hist_trim_ready_i),
    .out_data_o (hist_trim_o),
    .count_o    (trim_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q      <= PhaseIdle;
      issue_left_q <= '0;
      proc_left_q  <= '0;
      credit_q     <= '0;
      end_q        <= '0;
      trim_be_q    <= '0;
      trim_na_q    <= '0;
      onu_dyn_q    <= '0;
      need_be_q    <= '0;
      need_na_q    <= '0;
      freed_q      <= '0;
      extra_q      <= '0;
      part_busy_q  <= 1'b0;
      part_have_q  <= 1'b0;
      part_wire_q  <= '0;
    end else begin
      credit_q <= credit_q + ConvCountW'(read_take) - ConvCountW'(conv_pop);
      if (read_take) begin
        issue_left_q <= issue_left_q - 1'b1;
      end

      // Start the scan at the region start with no grant seen
      if (scan_start_i) begin
        phase_q      <= PhaseScan;
        issue_left_q <= count_i;
        proc_left_q  <= count_i;
        end_q        <= wire_calc_t'(dyn_start_i);
        trim_be_q    <= '0;
        trim_na_q    <= '0;
        onu_dyn_q    <= '0;
      end else if (emit_start_i) begin
        phase_q      <= (count_i == '0) ? PhaseIdle : PhaseEmit;
        issue_left_q <= count_i;
        proc_left_q  <= count_i;
        need_be_q    <= total_need;
        need_na_q    <= need_na_start;
        freed_q      <= '0;
        extra_q      <= extra_words_i;
      end

      // Add up the ends, trimmable words and ONUs of the scan
      if (phase_q == PhaseScan && conv_valid) begin
        proc_left_q                            <= proc_left_q - 1'b1;
        end_q                                  <= wire_calc_t'(conv.entry.start) + conv.whole;
        onu_dyn_q[conv.entry.onu[OnuIdxW-1:0]] <= 1'b1;
        if (conv.entry.elig == EligBestEffort) begin
          trim_be_q <= trim_be_q + trim_wire;
        end else if (conv.entry.elig == EligNonAssured) begin
          trim_na_q <= trim_na_q + trim_wire;
        end
      end

      // Run down the need of the entry's class and shift the later entries
      if (emit_go) begin
        proc_left_q <= proc_left_q - 1'b1;
        freed_q     <= freed_q + freed;
        if (conv.entry.elig == EligBestEffort) begin
          need_be_q <= need_left;
        end else if (conv.entry.elig == EligNonAssured) begin
          need_na_q <= need_left;
        end
        if (proc_left_q == PieceCountW'(1)) begin
          phase_q <= PhaseIdle;
        end
      end

      if (part_fire) begin
        part_busy_q <= 1'b1;
      end
      if (part_done) begin
        part_busy_q <= 1'b0;
        part_have_q <= 1'b1;
        part_wire_q <= part_result;
      end else if (emit_go) begin
        part_have_q <= 1'b0;
      end
    end
  end

  assign scan_done_o = (phase_q == PhaseScan) && (proc_left_q == '0);
  assign end_o       = end_q;
  assign trim_be_o   = trim_be_q;
  assign trim_na_o   = trim_na_q;
  assign onu_dyn_o   = onu_dyn_q;

  logic unused_tags;
  assign unused_tags = ^{kept_tag, part_tag, kept_valid, head_prof.guard, head_prof.preamble};

  // Handshake and buffer checks
  `GD_ASSERT(a_start_idle, (scan_start_i || emit_start_i) |-> (credit_q == '0), clk_i, rst_ni)
  `GD_ASSERT(a_start_alone, !(scan_start_i && emit_start_i), clk_i, rst_ni)
  `GD_ASSERT(a_conv_room, whole_valid |-> conv_ready, clk_i, rst_ni)
  `GD_ASSERT(a_conv_pair, whole_valid == kept_valid, clk_i, rst_ni)
  `GD_ASSERT(a_credit_bound, (32'(credit_q) <= ConvDepth) && (credit_q >= conv_count), clk_i,
             rst_ni)
  `GD_ASSERT(a_no_stray_data, map_read_valid_i |-> (phase_q != PhaseIdle), clk_i, rst_ni)
  `GD_ASSERT(a_entry_frame, map_read_valid_i |-> (map_entry_i.frame == frame_idx_i), clk_i, rst_ni)
  `GD_ASSERT(a_trim_room, trim_push |-> trim_ready, clk_i, rst_ni)
  `GD_ASSERT(a_trim_bound, 32'(trim_count) <= TrimDepth, clk_i, rst_ni)
  `GD_ASSERT(a_part_reply, part_done |-> part_busy_q, clk_i, rst_ni)
  `GD_ASSERT_STABLE_HS(a_trim_stable, hist_trim_valid_o, hist_trim_ready_i, hist_trim_o, clk_i,
                       rst_ni)
  `GD_ASSERT_STABLE_HS(a_grant_stable, grant_valid_o, grant_ready_i, {grant_last_o, grant_o},
                       clk_i, rst_ni)

  // Layout checks of the emit pass
  `GD_ASSERT(
    a_end_inside,
    (phase_q == PhaseScan && conv_valid) |-> (32'(conv.entry.start) + 32'(conv.whole) <= 32'(frame_len_i)),
    clk_i, rst_ni)
  `GD_ASSERT(a_kept_word, emit_go |-> (32'(cut) < 32'(conv.entry.size)), clk_i, rst_ni)
  `GD_ASSERT(a_freed_cut, emit_go |-> (freed >= cut), clk_i, rst_ni)
  `GD_ASSERT(a_shift_inside, emit_go |-> (32'(new_end) <= 32'(frame_len_i)), clk_i, rst_ni)

endmodule
