// Calendar grants of each frame and the hint store

`include "gd_assert.svh"

module gd_cal_walk
  import gd_pkg::*;
(
  input  logic clk_i,
  input  logic rst_ni,
  output logic init_done_o,

  input port_cfg_t  port_cfg_i,
  input frame_evt_t frame_evt_i,
  input logic       hold_i,

  // Active calendar, its slots in map order one cycle ahead
  output logic                        init_active_o,
  output cal_idx_t                    init_entry_o,
  output logic                        slot_read_o,
  output cal_idx_t                    slot_pos_o,
  input  cal_slot_t                   slot_i,
  output logic                        entry_read_o,
  output cal_idx_t                    entry_index_o,
  input  cal_alloc_t                  entry_i,
  input  cal_ll_t    [CalEntries-1:0] ll_view_i,
  input  words_t                      region_i,

  // Hint store writes
  input hint_write_t hint_write_i,
  input logic        hint_write_valid_i,

  output logic hint_stale_o,

  output cal_grant_t cal_grant_o,
  output logic       cal_grant_valid_o,
  input  logic       cal_grant_ready_i
);

  localparam int unsigned StoreSlots = 16;
  localparam int unsigned SlotW = $clog2(StoreSlots);
  localparam int unsigned StoreDepth = CalEntries * StoreSlots;
  localparam int unsigned StoreAddrW = $clog2(StoreDepth);
  localparam int unsigned SnapDelay = 8;
  localparam int unsigned DelayW = $clog2(SnapDelay + 1);
  localparam int unsigned RequestDepth = 4;
  localparam int unsigned OutDepth = 16;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  localparam int unsigned WireStages = 4;
  localparam int unsigned PosW = CalIdxW + 1;

  typedef struct packed {
    alloc_id_t alloc_id;
    epoch_t    target_epoch;
    words_t    size;
  } store_word_t;

  typedef struct packed {
    epoch_t epoch;
    logic [CalEntryPhaseW-1:0] residue;
  } walk_request_t;

  typedef logic [StoreAddrW-1:0] store_addr_t;
  typedef logic [SlotW-1:0] slot_t;
  typedef logic [PosW-1:0] pos_t;

  // Clear the store after reset
  logic        init_active_q;
  store_addr_t init_addr_q;

  gd_init_sweep #(
    .DEPTH(StoreDepth)
  ) u_init (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .active_o(init_active_q),
    .index_o (init_addr_q)
  );

  assign init_done_o   = ~init_active_q;
  assign init_active_o = init_active_q;
  assign init_entry_o  = init_addr_q[StoreAddrW-1:SlotW];

  // Store write port
  logic        store_write;
  store_addr_t store_waddr;
  store_word_t store_wdata;

  always_comb begin
    store_write = init_active_q | hint_write_valid_i;
    store_waddr = init_addr_q;
    store_wdata = '0;
    if (!init_active_q) begin
      store_waddr              = {hint_write_i.entry, hint_write_i.target_epoch[SlotW-1:0]};
      store_wdata.alloc_id     = hint_write_i.alloc_id;
      store_wdata.target_epoch = hint_write_i.target_epoch;
      store_wdata.size         = hint_write_i.size;
    end
  end

  // Discard every hint in the first cycle of a new rate and in the cycle after it, so that
  // the writes of the hints accepted up to the boundary cycle set no flag
  rate_e rate_q;
  logic  discard_q;
  logic  discard;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rate_q    <= RateOff;
      discard_q <= 1'b0;
    end else begin
      rate_q    <= port_cfg_i.rate;
      discard_q <= (port_cfg_i.rate != rate_q);
    end
  end

  assign discard = (port_cfg_i.rate != rate_q) || discard_q;

  // Hint flags, one per store word, set by a write and cleared when the walk takes the hint
  logic     [StoreSlots-1:0][CalEntries-1:0] flag_q;
  logic                                      take;
  slot_t                                     take_slot;
  cal_idx_t                                  take_entry;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flag_q <= '0;
    end else if (discard) begin
      flag_q <= '0;
    end else begin
      if (take) begin
        flag_q[take_slot][take_entry] <= 1'b0;
      end
      if (hint_write_valid_i) begin
        flag_q[store_waddr[SlotW-1:0]][hint_write_i.entry] <= 1'b1;
      end
    end
  end

  // Queue the frames to walk, one for each snapshot of a port whose rate is on
  logic                                         request_valid;
  logic                                         request_ready;
  walk_request_t                                request_in;
  walk_request_t                                request;
  logic                                         request_push_ready;
  logic          [$clog2(RequestDepth + 1)-1:0] request_count;
  logic          [                  DelayW-1:0] delay_q;

  assign request_in.epoch   = frame_evt_i.epoch;
  assign request_in.residue = frame_evt_i.map_frame[CalEntryPhaseW-1:0];

  gd_fifo #(
    .WIDTH($bits(walk_request_t)),
    .DEPTH(RequestDepth)
  ) u_requests (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (frame_evt_i.snapshot),
    .in_ready_o (request_push_ready),
    .in_data_i  (request_in),
    .out_valid_o(request_valid),
    .out_ready_i(request_ready),
    .out_data_o (request),
    .count_o    (request_count)
  );

  // Wait out the hint intake latency after each snapshot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delay_q <= '0;
    end else if (frame_evt_i.snapshot) begin
      delay_q <= DelayW'(SnapDelay);
    end else if (delay_q != '0) begin
      delay_q <= delay_q - 1'b1;
    end
  end

  // Walk state
  logic                        walking_q;
  logic   [CalEntryPhaseW-1:0] residue_q;
  epoch_t                      epoch_q;
  pos_t                        pos_q;
  logic                        issue;
  logic                        walk_start;
  logic                        walk_begin;
  logic                        end_pending_q;
  logic   [     OutCountW-1:0] out_count;
  logic   [     OutCountW-1:0] inflight;
  logic                        out_room;
  logic                        end_push;
  logic                        end_due_q;

  assign walk_start    = request_valid && !walking_q && !end_pending_q && (delay_q == '0) &&
                         !hold_i && !init_active_q;
  assign request_ready = walk_start || (request_valid && (port_cfg_i.rate == RateOff) &&
                                        !walking_q && !end_pending_q && (delay_q == '0) &&
                                        !hold_i);
  assign walk_begin = walk_start && (port_cfg_i.rate != RateOff);
  assign out_room = (32'(out_count) + 32'(inflight) + 1 < OutDepth);
  assign issue = walking_q && out_room;

  // Read each slot one cycle ahead of its position, and hold it while the output is full
  assign slot_read_o = walk_begin || issue;
  assign slot_pos_o = walk_begin ? '0 : pos_q[CalIdxW-1:0] + 1'b1;

  // W0: read the store word and the alloc fields of the slot's entry
  cal_idx_t    issue_entry;
  store_addr_t store_raddr;
  store_word_t store_rdata;

  assign issue_entry   = slot_i.entry;
  assign store_raddr   = {issue_entry, epoch_q[SlotW-1:0]};
  assign entry_read_o  = issue;
  assign entry_index_o = issue_entry;

  gd_ram_1r1w #(
    .DEPTH(StoreDepth),
    .WIDTH($bits(store_word_t))
  ) u_store (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .read_i (issue),
    .raddr_i(store_raddr),
    .rdata_o(store_rdata),
    .write_i(store_write),
    .waddr_i(store_waddr),
    .wdata_i(store_wdata)
  );

  logic      w1_valid_q;
  logic      w1_last_q;
  cal_slot_t w1_slot_q;
  logic      w1_flag_q;
  logic      w1_rewritten_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walking_q  <= 1'b0;
      residue_q  <= '0;
      epoch_q    <= '0;
      pos_q      <= '0;
      w1_valid_q <= 1'b0;
      w1_last_q  <= 1'b0;
    end else begin
      w1_valid_q <= issue;
      w1_last_q  <= issue && (pos_q == pos_t'(CalEntries - 1));
      if (walk_begin) begin
        walking_q <= 1'b1;
        residue_q <= request.residue;
        epoch_q   <= request.epoch;
        pos_q     <= '0;
      end else if (issue) begin
        pos_q <= pos_q + 1'b1;
        if (pos_q == pos_t'(CalEntries - 1)) begin
          walking_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      w1_slot_q <= slot_i;
    end
  end

  // Read the word's flag with it, and note a write to the word in the read cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w1_flag_q      <= 1'b0;
      w1_rewritten_q <= 1'b0;
    end else if (issue) begin
      w1_flag_q      <= flag_q[store_raddr[SlotW-1:0]][issue_entry];
      w1_rewritten_q <= store_write && (store_waddr == store_raddr);
    end
  end

  // Keep the frame tag of the walk until its end beat is out
  frame_tag_t frame_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_tag_q <= '0;
    end else if (walk_begin) begin
      frame_tag_q <= request.epoch[FrameTagW-1:0];
    end
  end

  // W1: judge the stored hint and size the entry. The slot size is the fixed size of a
  // constant or periodic entry and the maximum of a low-latency entry.
  cal_slot_t                      slot;
  alloc_id_t                      alloc_id;
  profile_t                       profile;
  logic                           used;
  logic                           is_ll;
  logic                           hint_here;
  logic                           hint_good;
  logic                           due;
  words_t                         size;
  logic                           grant;
  logic      [CalEntryPhaseW-1:0] phase_mask;

  assign slot = w1_slot_q;
  assign alloc_id = ll_view_i[slot.entry].alloc_id;
  assign profile    = (slot.profile < profile_idx_t'(NumProfiles)) ?
                      port_cfg_i.profile[slot.profile] : '0;
  assign used = ~slot.rank.unused;
  assign is_ll = used && (slot.rank.cal_class == CalLowLatency);
  assign hint_here = w1_flag_q && (store_rdata.target_epoch == epoch_q);
  assign hint_good  = hint_here && is_ll && (store_rdata.alloc_id == alloc_id) &&
                      (store_rdata.size <= slot.size);
  assign phase_mask = CalEntryPhaseW'((5'd1 << slot.rank.interval) - 5'd1);
  assign due = used && (is_ll || ((residue_q & phase_mask) == entry_i.phase));

  always_comb begin
    if (!is_ll) begin
      size = slot.size;
    end else if (hint_good) begin
      size = store_rdata.size;
    end else begin
      size = entry_i.default_size;
    end
  end

  assign grant      = w1_valid_q && due && (size != '0);

  // Take the hint out of the store. A write to its word since the read is for the epoch
  // 16 frames later and keeps its flag.
  assign take       = w1_valid_q && hint_here && !w1_rewritten_q;
  assign take_slot  = epoch_q[SlotW-1:0];
  assign take_entry = slot.entry;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hint_stale_o <= 1'b0;
    end else begin
      hint_stale_o <= w1_valid_q && hint_here && !hint_good;
    end
  end

  // W2 to W5: wire words of the grant
  typedef struct packed {
    logic       grant;
    logic       first;
    logic       last;
    words_t     first_start;
    cal_grant_t beat;
  } walk_side_t;

  walk_side_t  side_in;
  walk_side_t  side_out;
  logic        wire_valid;
  wire_words_t wire_words;
  logic        wire_busy;

  always_comb begin
    side_in                = '0;
    side_in.grant          = grant;
    side_in.first          = slot.first;
    side_in.last           = w1_last_q;
    side_in.first_start    = slot.first_start;
    side_in.beat.profile   = slot.profile;
    side_in.beat.tag.gen   = entry_i.gen;
    side_in.beat.tag.index = entry_i.alloc;
    side_in.beat.onu       = slot.rank.onu;
    side_in.beat.size      = size;
  end

  gd_alloc_wire #(
    .TO_WIRE(1'b1),
    .SIDE_W ($bits(walk_side_t))
  ) u_wire (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(w1_valid_q),
    .fec_i  (profile.fec),
    .words_i(grant ? wire_words_t'(size) : '0),
    .side_i (side_in),
    .valid_o(wire_valid),
    .words_o(wire_words),
    .side_o (side_out),
    .busy_o (wire_busy)
  );

  // W6: place the grant in its slot's burst
  logic       [WordW:0] cursor_q;
  logic                 open_q;
  logic       [WordW:0] base;
  logic                 open;
  cal_grant_t           beat;
  logic                 beat_push;

  assign base = side_out.first ? {1'b0, side_out.first_start} : cursor_q;
  assign open = side_out.first ? 1'b0 : open_q;

  always_comb begin
    beat             = side_out.beat;
    beat.frame_tag   = frame_tag_q;
    beat.last        = 1'b0;
    beat.burst_first = ~open;
    beat.start       = words_t'(base);
  end

  assign beat_push = wire_valid && side_out.grant;

  // End of the last grant of the list, for the overlap check
  logic [WordW:0] last_end_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_end_q <= '0;
    end else if (end_push) begin
      last_end_q <= '0;
    end else if (beat_push) begin
      last_end_q <= base + (WordW + 1)'(wire_words);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cursor_q      <= '0;
      open_q        <= 1'b0;
      end_pending_q <= 1'b0;
    end else begin
      if (wire_valid) begin
        cursor_q <= side_out.grant ? base + (WordW + 1)'(wire_words) : base;
        open_q   <= side_out.grant | open;
      end
      if (walk_begin) begin
        end_pending_q <= 1'b1;
      end else if (end_push) begin
        end_pending_q <= 1'b0;
      end
    end
  end

  // End each list with a beat of its own once the last position has left the pipeline

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_due_q <= 1'b0;
    end else begin
      end_due_q <= wire_valid && side_out.last;
    end
  end

  assign end_push = end_due_q;

  // Count the positions still on their way to the output
  always_comb begin
    inflight = OutCountW'(w1_valid_q) + OutCountW'(wire_busy) * OutCountW'(WireStages) +
               OutCountW'(end_due_q) + OutCountW'(end_pending_q);
  end

  cal_grant_t out_beat;
  logic       out_ready;

  always_comb begin
    out_beat = end_push ? cal_grant_t'('0) : beat;
    if (end_push) begin
      out_beat.frame_tag = frame_tag_q;
      out_beat.last      = 1'b1;
    end
  end

  gd_fifo #(
    .WIDTH($bits(cal_grant_t)),
    .DEPTH(OutDepth)
  ) u_out (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (beat_push || end_push),
    .in_ready_o (out_ready),
    .in_data_i  (out_beat),
    .out_valid_o(cal_grant_valid_o),
    .out_ready_i(cal_grant_ready_i),
    .out_data_o (cal_grant_o),
    .count_o    (out_count)
  );

  // Unused event fields
  logic unused_inputs;

  assign unused_inputs = ^{frame_evt_i.frame_start, frame_evt_i.boundary, frame_evt_i.deadline,
                           frame_evt_i.map_frame[FrameW-1:CalEntryPhaseW], frame_evt_i.cycle_count, request_count,
                           port_cfg_i.cycle_len, port_cfg_i.snapshot_offset,
                           port_cfg_i.poll_interval_log2, port_cfg_i.poll_size,
                           port_cfg_i.stale_limit, port_cfg_i.report_words,
                           port_cfg_i.discovery_period, port_cfg_i.window_len,
                           port_cfg_i.window_words, port_cfg_i.sync_tolerance,
                           port_cfg_i.nominal_period, entry_i.used,
                           slot.phase, profile.guard,
                           profile.preamble, wire_words[WireW-1:WordW+1]};

  // Walk checks
  `GD_ASSERT(a_request_room, frame_evt_i.snapshot |-> request_push_ready, clk_i, rst_ni)
  `GD_ASSERT(a_out_room, (beat_push || end_push) |-> out_ready, clk_i, rst_ni)
  `GD_ASSERT(a_one_push, !(beat_push && end_push), clk_i, rst_ni)
  `GD_ASSERT(a_write_after_init, hint_write_valid_i |-> !init_active_q, clk_i, rst_ni)
  `GD_ASSERT(a_size_max, grant && is_ll |-> (size <= ll_view_i[slot.entry].max_size), clk_i, rst_ni)
  `GD_ASSERT(a_grant_in_region,
             beat_push |-> (base + (WordW + 1)'(wire_words) <= (WordW + 1)'(region_i)), clk_i,
             rst_ni)
  `GD_ASSERT(a_grants_apart, beat_push |-> (base >= last_end_q), clk_i, rst_ni)
  `GD_ASSERT(a_entry_used, w1_valid_q |-> (entry_i.used == used), clk_i, rst_ni)
  `GD_ASSERT_STABLE_HS(a_grant_stable, cal_grant_valid_o, cal_grant_ready_i, cal_grant_o, clk_i,
                       rst_ni)

  // Hint store checks
  `GD_ASSERT(a_write_while_on, hint_write_valid_i |-> (port_cfg_i.rate != RateOff) || discard,
             clk_i, rst_ni)
  `GD_ASSERT(a_off_empty, (port_cfg_i.rate == RateOff) && !discard |-> (flag_q == '0), clk_i,
             rst_ni)
  `GD_ASSERT(a_take_here, take |-> (store_rdata.target_epoch == epoch_q), clk_i, rst_ni)

`ifndef GD_NO_ASSERT
  // Extend the epochs past their wrap, and count the discards
  localparam int unsigned CheckW = 32;

  typedef logic [CheckW-1:0] check_count_t;

  check_count_t                  check_epoch_q;
  check_count_t                  check_epoch_next;
  check_count_t                  check_walk_epoch_q;
  check_count_t                  check_discards_q;
  check_count_t                  check_target_q        [StoreDepth];
  check_count_t                  check_write_discards_q[StoreDepth];
  logic         [CalEntries-1:0] check_seen_q;

  always_comb begin
    check_epoch_next = {check_epoch_q[CheckW-1:EpochW], frame_evt_i.epoch};
    if (frame_evt_i.epoch < check_epoch_q[EpochW-1:0]) begin
      check_epoch_next = check_epoch_next + (CheckW'(1) << EpochW);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_epoch_q      <= '0;
      check_walk_epoch_q <= '0;
      check_discards_q   <= '0;
      check_seen_q       <= '0;
    end else begin
      if (frame_evt_i.snapshot) begin
        check_epoch_q <= check_epoch_next;
      end
      if (walk_begin) begin
        check_walk_epoch_q <= check_epoch_q - CheckW'(epoch_t'(check_epoch_q[EpochW-1:0] -
                                                               request.epoch));
      end
      if (discard_q) begin
        check_discards_q <= check_discards_q + 1'b1;
      end
      if (walk_begin) begin
        check_seen_q <= '0;
      end else if (w1_valid_q) begin
        check_seen_q[slot.entry] <= 1'b1;
      end
    end
  end

  // Stamp each write with its target epoch past the wrap and the discards before it
  always_ff @(posedge clk_i) begin
    if (hint_write_valid_i) begin
      check_target_q[store_waddr] <= check_epoch_q + CheckW'(epoch_t'(hint_write_i.target_epoch -
                                                                       check_epoch_q[EpochW-1:0]));
      check_write_discards_q[store_waddr] <= check_discards_q;
    end
  end

  // A hint is taken only in the walk of its own frame, and only when written after the last
  // discard
  `GD_ASSERT(a_take_own_frame,
             take |-> (check_target_q[{take_entry, take_slot}] == check_walk_epoch_q), clk_i,
             rst_ni)
  `GD_ASSERT(a_take_after_discard,
             take |-> (check_write_discards_q[{take_entry, take_slot}] == check_discards_q), clk_i,
             rst_ni)

  // Every walk reads the word of every entry
  `GD_ASSERT(a_walk_every_entry,
             w1_valid_q && w1_last_q |-> ((check_seen_q | (CalEntries'(1) << slot.entry)) == '1),
             clk_i, rst_ni)
`endif

endmodule
