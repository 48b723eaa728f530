// Burst placement across the frames of a cycle

`include "gd_assert.svh"

module gd_burst_pack
  import gd_pkg::*;
  import gd_burst_pkg::*;
#(
  parameter  int unsigned NUM_ALLOCS  = 1024,
  localparam int unsigned PieceCountW = $clog2(NUM_ALLOCS + MaxCycleFrames + 1)
) (
  input logic clk_i,
  input logic rst_ni,

  // Job settings
  input rate_e                           rate_i,
  input cycle_len_e                      cycle_len_i,
  input profile_t   [   NumProfiles-1:0] profiles_i,
  input words_t     [MaxCycleFrames-1:0] dyn_start_i,
  input frame_t                          first_frame_i,

  // Walk items
  input  logic       item_valid_i,
  output logic       item_ready_o,
  input  walk_item_t item_i,

  // Placed pieces
  output logic       map_write_o,
  output map_entry_t map_entry_o,
  input  logic       map_room_i,

  // Job progress
  output logic                                       placed_o,
  output logic [MaxCycleFrames-1:0][PieceCountW-1:0] frame_count_o,
  output logic                                       job_done_o,

  // History and credit write-back
  output hist_wb_t hist_wb_o,
  output logic     hist_wb_valid_o,
  input  logic     hist_wb_ready_i,

  output logic shortened_o
);

  localparam int unsigned ItemDepth = 16;
  localparam int unsigned ItemCountW = $clog2(ItemDepth + 1);
  localparam int unsigned WbDepth = 4;
  localparam int unsigned FrameIdxW = 2;
  localparam int unsigned RoomW = 18;

  typedef enum logic [1:0] {
    StRun,
    StPiece,
    StRest
  } pack_state_e;

  // Item buffer behind the wire size unit
  logic                                              accept;
  logic        [    ItemCountW-1:0]                  held_q;
  logic                                              sized_valid;
  pack_item_t                                        sized_item;
  wire_calc_t                                        sized_wire;
  walk_item_t                                        sized_tag;
  logic                                              head_valid;
  pack_item_t                                        head;
  logic                                              pop;
  logic        [    ItemCountW-1:0]                  fifo_count;

  // Placement state
  pack_state_e                                       state_q;
  pack_state_e                                       state_d;
  logic        [       FrameIdxW:0]                  frame_q;
  logic        [       FrameIdxW:0]                  frame_d;
  logic                                              fresh_q;
  logic                                              fresh_d;
  words_t                                            pos_q;
  words_t                                            pos_d;
  words_t                                            cur_q;
  words_t                                            cur_d;
  logic                                              open_q;
  logic                                              open_d;
  logic                                              first_q;
  logic                                              first_d;
  logic                                              short_q;
  logic                                              short_d;
  logic                                              rest_q;
  logic                                              rest_d;
  wire_words_t                                       rem_q;
  wire_words_t                                       rem_d;
  wire_calc_t                                        rem_wire_q;
  wire_calc_t                                        rem_wire_d;
  words_t      [MaxCycleFrames-1:0]                  packed_q;
  words_t      [MaxCycleFrames-1:0]                  packed_d;
  logic        [MaxCycleFrames-1:0][PieceCountW-1:0] count_q;
  logic        [MaxCycleFrames-1:0][PieceCountW-1:0] count_d;

  // Step results
  logic        [               8:0]                  overhead;
  logic        [         RoomW-1:0]                  min_room;
  words_t                                            frame_len;
  logic        [               2:0]                  frames;
  words_t                                            pos_now;
  wire_words_t                                       want;
  wire_calc_t                                        want_wire;
  logic        [         RoomW-1:0]                  fit_end;
  logic                                              fits;
  logic                                              last_frame;
  logic        [     FrameIdxW-1:0]                  frame_idx;
  logic                                              go;
  logic                                              wb_push;
  hist_wb_t                                          wb_data;
  logic                                              wb_fifo_ready;
  logic                                              items_ready;
  logic                                              calc_tag;
  logic        [               2:0]                  wb_count;
  profile_t                                          item_prof;
  profile_t                                          sized_prof;
  words_t                                            cur_now;
  logic                                              first_now;
  logic                                              room_ok;
  logic        [         RoomW-1:0]                  open_end;
  logic                                              shortened_d;
  logic                                              shortened_q;
  logic                                              calc_valid;
  logic                                              calc_payload;
  wire_words_t                                       calc_value;
  logic                                              calc_done;
  wire_calc_t                                        calc_result;
  words_t                                            piece;
  words_t      [MaxCycleFrames-1:0]                  packed_add;
  logic                                              placed_d;
  logic                                              job_done_d;
  logic                                              placed_q;
  logic                                              job_done_q;

  // Fill words of the placed piece
  wire_words_t                                       piece_size;
  wire_words_t                                       piece_offset;
  wire_words_t                                       piece_end;
  wire_words_t                                       fill_start;
  wire_words_t                                       fill_over;
  wire_words_t                                       fill_words;
  words_t                                            trim;

  // Admit walk items while the buffer has room for everything in flight
  assign item_ready_o = (held_q != ItemCountW'(ItemDepth));
  assign accept       = item_valid_i & item_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + ItemCountW'(accept) - ItemCountW'(pop);
    end
  end

  // Size each payload on the wire
  assign item_prof = profile_of(profiles_i, item_i.profile);

  logic unused_item_prof;
  assign unused_item_prof = ^{item_prof.guard, item_prof.preamble};

  gd_burst_wire #(
    .TAG_W($bits(walk_item_t))
  ) u_item_wire (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .valid_i  (accept),
    .payload_i(1'b1),
    .fec_i    (item_prof.fec),
    .value_i  (item_i.payload),
    .tag_i    (item_i),
    .valid_o  (sized_valid),
    .value_o  (sized_wire),
    .tag_o    (sized_tag)
  );

  // Keep the burst overhead and FEC of the record's profile with it
  assign sized_prof            = profile_of(profiles_i, sized_tag.profile);
  assign sized_item.item       = sized_tag;
  assign sized_item.wire_words = sized_wire;
  assign sized_item.overhead   = 9'(sized_prof.guard) + 9'(sized_prof.preamble);
  assign sized_item.fec        = sized_prof.fec;

  gd_fifo #(
    .WIDTH($bits(pack_item_t)),
    .DEPTH(ItemDepth)
  ) u_items (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (sized_valid),
    .in_ready_o (items_ready),
    .in_data_i  (sized_item),
    .out_valid_o(head_valid),
    .out_ready_i(pop),
    .out_data_o (head),
    .count_o    (fifo_count)
  );

  // Cut pieces and the rest of a cut record
  gd_burst_wire #(
    .TAG_W(1)
  ) u_cut_wire (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .valid_i  (calc_valid),
    .payload_i(calc_payload),
    .fec_i    (head.fec),
    .value_i  (calc_value),
    .tag_i    (1'b0),
    .valid_o  (calc_done),
    .value_o  (calc_result),
    .tag_o    (calc_tag)
  );

  // Burst overhead and frame geometry of the head record
  assign overhead   = head.overhead;
  assign min_room   = head.fec ? RoomW'(FecParity + 1) : RoomW'(1);
  assign frame_len  = frame_words(rate_i);
  assign frames     = cycle_frames(cycle_len_i);
  assign frame_idx  = frame_q[FrameIdxW-1:0];
  assign last_frame = (3'(frame_q) + 3'd1 >= frames);
  assign pos_now    = fresh_q ? dyn_start_i[frame_idx] : pos_q;
  assign open_end   = RoomW'(pos_now) + RoomW'(overhead);
  assign room_ok    = (open_end + min_room <= RoomW'(frame_len));
  assign cur_now    = open_q ? cur_q : words_t'(open_end);
  assign first_now  = open_q ? first_q : 1'b1;
  assign want       = rest_q ? rem_q : head.item.payload;
  assign want_wire  = rest_q ? rem_wire_q : head.wire_words;
  assign fit_end    = RoomW'(cur_now) + RoomW'(want_wire);
  assign fits       = (fit_end <= RoomW'(frame_len));
  assign piece      = words_t'(calc_result);

  assign go         = head_valid & wb_fifo_ready & map_room_i;

  // Add a placed piece to the record's frame total
  always_comb begin
    packed_add            = packed_q;
    packed_add[frame_idx] = packed_q[frame_idx] + ((state_q == StPiece) ? piece : words_t'(want));
  end

  // Count the piece's payload words that come from the record's fill, and keep one word
  assign piece_size   = (state_q == StPiece) ? wire_words_t'(piece) : want;
  assign piece_offset = rest_q ? (head.item.payload - rem_q) : '0;
  assign piece_end    = piece_offset + piece_size;
  assign fill_start   = head.item.payload - head.item.fill;
  assign fill_over    = (piece_end > fill_start) ? (piece_end - fill_start) : '0;
  assign fill_words   = (fill_over < piece_size) ? fill_over : piece_size;
  assign trim         = words_t'((fill_words < piece_size) ? fill_words : (piece_size - 1'b1));

  // Write-back of the head record
  always_comb begin
    wb_data              = '0;
    wb_data.index        = head.item.tag.index;
    wb_data.first_frame  = first_frame_i;
    wb_data.cycle_len    = cycle_len_i;
    wb_data.packed_words = packed_q;
    wb_data.credit       = head.item.credit;
    wb_data.credit_write = head.item.credit_write;
    if (head.item.kind == ItemIdle) begin
      wb_data.packed_words = '0;
    end else if (!short_q && (open_q || room_ok) && fits) begin
      wb_data.packed_words = packed_add;
    end
  end

  // Place one record step per cycle
  always_comb begin
    state_d                 = state_q;
    frame_d                 = frame_q;
    fresh_d                 = fresh_q;
    pos_d                   = pos_q;
    cur_d                   = cur_q;
    open_d                  = open_q;
    first_d                 = first_q;
    short_d                 = short_q;
    rest_d                  = rest_q;
    rem_d                   = rem_q;
    rem_wire_d              = rem_wire_q;
    packed_d                = packed_q;
    count_d                 = count_q;
    pop                     = 1'b0;
    wb_push                 = 1'b0;
    shortened_d             = 1'b0;
    placed_d                = 1'b0;
    job_done_d              = 1'b0;
    map_write_o             = 1'b0;
    map_entry_o             = '0;
    calc_valid              = 1'b0;
    calc_payload            = 1'b0;
    calc_value              = '0;

    map_entry_o.frame       = frame_idx;
    map_entry_o.tag         = head.item.tag;
    map_entry_o.onu         = head.item.onu;
    map_entry_o.profile     = head.item.profile;
    map_entry_o.burst_first = first_now;
    map_entry_o.start       = cur_now;
    map_entry_o.size        = words_t'(want);
    map_entry_o.trim        = trim;
    map_entry_o.elig        = head.item.elig;

    unique case (state_q)
      StRun: begin
        if (go) begin
          unique case (head.item.kind)
            ItemPlaced: begin
              placed_d = 1'b1;
              pop      = 1'b1;
            end

            ItemIdle: begin
              wb_push = 1'b1;
              pop     = 1'b1;
            end

            ItemFinal: begin
              job_done_d = 1'b1;
              pop        = 1'b1;
              frame_d    = '0;
              fresh_d    = 1'b1;
              open_d     = 1'b0;
              short_d    = 1'b0;
              rest_d     = 1'b0;
              packed_d   = '0;
              count_d    = '0;
            end

            default: begin
              if (short_q) begin
                // Write back what was placed and count the loss
                wb_push     = 1'b1;
                pop         = 1'b1;
                shortened_d = 1'b1;
                rest_d      = 1'b0;
                packed_d    = '0;
              end else if (!open_q && !room_ok) begin
                // Move on when the first record would get no payload word here
                if (last_frame) begin
                  short_d = 1'b1;
                end else begin
                  frame_d = frame_q + 1'b1;
                  fresh_d = 1'b1;
                end
              end else if (fits) begin
                // Place the record whole, opening the burst when needed
                map_write_o        = 1'b1;
                count_d[frame_idx] = count_q[frame_idx] + 1'b1;
                wb_push            = 1'b1;
                pop                = 1'b1;
                packed_d           = '0;
                rest_d             = 1'b0;
                open_d             = 1'b1;
                cur_d              = words_t'(fit_end);
                first_d            = 1'b0;
                if (head.item.last) begin
                  open_d  = 1'b0;
                  pos_d   = words_t'(fit_end);
                  fresh_d = 1'b0;
                end
              end else begin
                // Size the piece that fits before the frame end
                open_d       = 1'b1;
                cur_d        = cur_now;
                first_d      = first_now;
                calc_valid   = 1'b1;
                calc_payload = 1'b0;
                calc_value   = wire_words_t'(words_t'(frame_len - cur_now));
                state_d      = StPiece;
              end
            end
          endcase
        end
      end

      StPiece: begin
        if (calc_done) begin
          map_entry_o.size = piece;
          if (piece != '0) begin
            map_write_o        = 1'b1;
            count_d[frame_idx] = count_q[frame_idx] + 1'b1;
            packed_d           = packed_add;
          end
          rem_d   = want - wire_words_t'(piece);
          rest_d  = 1'b1;
          open_d  = 1'b0;
          first_d = 1'b0;
          if (last_frame) begin
            short_d = 1'b1;
            state_d = StRun;
          end else begin
            frame_d      = frame_q + 1'b1;
            fresh_d      = 1'b1;
            calc_valid   = 1'b1;
            calc_payload = 1'b1;
            calc_value   = want - wire_words_t'(piece);
            state_d      = StRest;
          end
        end
      end

      StRest: begin
        if (calc_done) begin
          rem_wire_d = calc_result;
          state_d    = StRun;
        end
      end

      default: begin
        state_d = StRun;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= StRun;
      frame_q     <= '0;
      fresh_q     <= 1'b1;
      pos_q       <= '0;
      cur_q       <= '0;
      open_q      <= 1'b0;
      first_q     <= 1'b0;
      short_q     <= 1'b0;
      rest_q      <= 1'b0;
      rem_q       <= '0;
      rem_wire_q  <= '0;
      packed_q    <= '0;
      count_q     <= '0;
      shortened_q <= 1'b0;
      placed_q    <= 1'b0;
      job_done_q  <= 1'b0;
    end else begin
      state_q     <= state_d;
      frame_q     <= frame_d;
      fresh_q     <= fresh_d;
      pos_q       <= pos_d;
      cur_q       <= cur_d;
      open_q      <= open_d;
      first_q     <= first_d;
      short_q     <= short_d;
      rest_q      <= rest_d;
      rem_q       <= rem_d;
      rem_wire_q  <= rem_wire_d;
      packed_q    <= packed_d;
      count_q     <= count_d;
      shortened_q <= shortened_d;
      placed_q    <= placed_d;
      job_done_q  <= job_done_d;
    end
  end

  assign shortened_o   = shortened_q;
  assign placed_o      = placed_q;
  assign job_done_o    = job_done_q;
  assign frame_count_o = count_q;

  // Hold each write-back until the estimator takes it
  gd_fifo #(
    .WIDTH($bits(hist_wb_t)),
    .DEPTH(WbDepth)
  ) u_wb (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (wb_push),
    .in_ready_o (wb_fifo_ready),
    .in_data_i  (wb_data),
    .out_valid_o(hist_wb_valid_o),
    .out_ready_i(hist_wb_ready_i),
    .out_data_o (hist_wb_o),
    .count_o    (wb_count)
  );

  // Buffer checks
  `GD_ASSERT(a_item_room, sized_valid |-> items_ready, clk_i, rst_ni)
  `GD_ASSERT(a_held_bound, (32'(held_q) <= ItemDepth) && (held_q >= fifo_count), clk_i, rst_ni)
  `GD_ASSERT(a_wb_bound, 32'(wb_count) <= WbDepth, clk_i, rst_ni)
  `GD_ASSERT(a_cut_tag, calc_done |-> !calc_tag, clk_i, rst_ni)
  `GD_ASSERT(a_wb_room, wb_push |-> wb_fifo_ready, clk_i, rst_ni)
  `GD_ASSERT(a_cut_reply, calc_done |-> (state_q != StRun), clk_i, rst_ni)
  `GD_ASSERT_STABLE_HS(a_wb_stable, hist_wb_valid_o, hist_wb_ready_i, hist_wb_o, clk_i, rst_ni)

  // Placement checks
  `GD_ASSERT(a_frame_range, (state_q != StRun || head_valid) |-> (frame_q < 3'(frames)), clk_i,
             rst_ni)
  `GD_ASSERT(a_piece_inside,
             map_write_o |-> (32'(map_entry_o.start) + 32'(map_entry_o.size) <= 32'(frame_len)),
             clk_i, rst_ni)
  `GD_ASSERT(a_piece_size, map_write_o |-> (map_entry_o.size != '0), clk_i, rst_ni)
  `GD_ASSERT(a_rest_left, (calc_done && state_q == StPiece) |-> (32'(piece) < 32'(want)), clk_i,
             rst_ni)
  `GD_ASSERT(a_map_room, map_write_o |-> map_room_i, clk_i, rst_ni)
  `GD_ASSERT(a_fill_inside, head_valid |-> (head.item.fill <= head.item.payload), clk_i, rst_ni)
  `GD_ASSERT(a_trim_below_size, map_write_o |-> (map_entry_o.trim < map_entry_o.size), clk_i,
             rst_ni)
  `GD_ASSERT(
    a_trim_class,
    (map_write_o && map_entry_o.trim != '0) |-> (map_entry_o.elig inside {EligNonAssured, EligBestEffort}),
    clk_i, rst_ni)

`ifndef SYNTHESIS
  // Track the last placed words of the frame for the overlap check
  logic [FrameIdxW-1:0] chk_frame_q;
  logic                 chk_any_q;
  logic [    RoomW-1:0] chk_end_q;
  logic [    RoomW-1:0] chk_end_d;

  assign chk_end_d = (state_q == StPiece) ? RoomW'(frame_len) : fit_end;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_frame_q <= '0;
      chk_any_q   <= 1'b0;
      chk_end_q   <= '0;
    end else if (job_done_d) begin
      chk_any_q <= 1'b0;
    end else if (map_write_o) begin
      chk_frame_q <= map_entry_o.frame;
      chk_any_q   <= 1'b1;
      chk_end_q   <= chk_end_d;
    end
  end

  `GD_ASSERT(a_frame_order, (map_write_o && chk_any_q) |-> (map_entry_o.frame >= chk_frame_q),
             clk_i, rst_ni)
  `GD_ASSERT(
    a_no_overlap,
    (map_write_o && chk_any_q && map_entry_o.frame == chk_frame_q && map_entry_o.burst_first) |-> (RoomW'(map_entry_o.start) >= chk_end_q + RoomW'(overhead)),
    clk_i, rst_ni)
  `GD_ASSERT(
    a_contiguous,
    (map_write_o && !map_entry_o.burst_first) |-> (chk_any_q && map_entry_o.frame == chk_frame_q && RoomW'(map_entry_o.start) == chk_end_q),
    clk_i, rst_ni)
  `GD_ASSERT(
    a_after_region,
    (map_write_o && map_entry_o.burst_first) |-> (32'(map_entry_o.start) >= 32'(dyn_start_i[map_entry_o.frame]) + 32'(overhead)),
    clk_i, rst_ni)
`endif

endmodule
