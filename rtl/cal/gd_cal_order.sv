// Calendar slot order and anchors

`include "gd_assert.svh"

module gd_cal_order
  import gd_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Entries of the new calendar, in any order
  input logic      load_i,
  input cal_copy_t load_entry_i,

  input logic                       start_i,
  input profile_t [NumProfiles-1:0] profile_i,

  // Slot reads of the walk, one cycle ahead
  input  logic      walk_read_i,
  input  cal_idx_t  walk_pos_i,
  output cal_slot_t slot_o,

  output words_t   region_o,
  output cal_due_t cal_due_o,
  output logic     busy_o
);

  localparam int unsigned PosW = CalIdxW + 1;
  localparam int unsigned Passes = CalIdxW;
  localparam int unsigned SlotAddrW = CalIdxW + 1;
  localparam int unsigned SumW = 24;

  typedef logic [PosW-1:0] pos_t;
  typedef logic [$bits(cal_rank_t)+CalIdxW-1:0] key_t;
  typedef logic [SlotAddrW-1:0] slot_addr_t;

  typedef enum logic [1:0] {
    OrderIdle  = 2'd0,
    OrderFetch = 2'd1,
    OrderMerge = 2'd2,
    OrderPlace = 2'd3
  } order_state_e;

  // Slot store of two halves, the sorted order ending in half 0. The merge moves whole
  // slots, so the placement and the walk read each slot's fields without a table lookup.
  logic       slot_read;
  slot_addr_t slot_raddr;
  logic       slot_write;
  slot_addr_t slot_waddr;
  cal_slot_t  slot_wdata;
  cal_slot_t  slot_rdata;

  gd_ram_1r1w #(
    .DEPTH(2 * CalEntries),
    .WIDTH($bits(cal_slot_t))
  ) u_slots (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .read_i (slot_read),
    .raddr_i(slot_raddr),
    .rdata_o(slot_rdata),
    .write_i(slot_write),
    .waddr_i(slot_waddr),
    .wdata_i(slot_wdata)
  );

  assign slot_o = slot_rdata;

  // Slot of a loaded entry
  cal_slot_t load_slot;

  always_comb begin
    load_slot                = '0;
    load_slot.rank.unused    = ~load_entry_i.used;
    load_slot.rank.onu       = load_entry_i.onu;
    load_slot.rank.cal_class = load_entry_i.cal_class;
    if (load_entry_i.cal_class == CalPeriodic) begin
      load_slot.rank.interval = load_entry_i.interval;
    end
    load_slot.entry = load_entry_i.index;
    load_slot.profile = load_entry_i.profile;
    load_slot.phase = load_entry_i.phase;
    load_slot.size    = (load_entry_i.cal_class == CalLowLatency) ? load_entry_i.max_size :
                                                                    load_entry_i.fixed_size;
  end

  // Merge runs of doubling width between the two halves. Each step compares the two run
  // heads, writes the smaller and reads the next slot of its run. A run start reads its
  // left head in the fetch cycle and its right head in the merge cycle that uses it.
  order_state_e                      state_q;
  logic         [$clog2(Passes)-1:0] pass_q;
  pos_t                              base_q;
  pos_t                              left_q;
  pos_t                              right_q;
  pos_t                              out_q;
  cal_slot_t                         left_head_q;
  cal_slot_t                         right_head_q;
  logic                              fill_left_q;
  logic                              run_start_q;
  logic                              right_fresh_q;
  logic                              src;
  pos_t                              width;
  pos_t                              left_end;
  pos_t                              right_end;
  cal_slot_t                         right_head;
  key_t                              left_key;
  key_t                              right_key;
  logic                              take_left;
  cal_slot_t                         winner;
  logic                              run_end;
  logic                              pass_end;
  logic                              last_pass;

  assign src        = pass_q[0];
  assign width      = pos_t'(1) << pass_q;
  assign left_end   = base_q + width;
  assign right_end  = base_q + (width << 1);
  assign right_head = right_fresh_q ? slot_rdata : right_head_q;
  assign left_key   = {left_head_q.rank, left_head_q.entry};
  assign right_key  = {right_head.rank, right_head.entry};
  assign take_left  = (left_q < left_end) && ((right_q >= right_end) || (left_key < right_key));
  assign winner     = take_left ? left_head_q : right_head;
  assign run_end    = (out_q + 1'b1 == right_end);
  assign pass_end   = (out_q == pos_t'(CalEntries - 1));
  assign last_pass  = (32'(pass_q) == Passes - 1);

  // Place the sorted slots through the wire conversion
  logic        place_issue;
  pos_t        place_pos_q;
  profile_t    place_profile;
  logic        wire_valid;
  wire_words_t wire_words;
  logic        wire_busy;
  logic        place_last_q;

  typedef struct packed {
    logic       last;
    cal_idx_t   pos;
    logic [8:0] overhead;
    cal_slot_t  slot;
  } place_side_t;

  place_side_t place_side;
  place_side_t wire_side;

  assign place_issue = (state_q == OrderPlace) && !place_last_q;
  assign place_profile = (slot_rdata.profile < profile_idx_t'(NumProfiles)) ?
                         profile_i[slot_rdata.profile] : '0;

  always_comb begin
    place_side          = '0;
    place_side.last     = (place_pos_q == pos_t'(CalEntries - 1));
    place_side.pos      = place_pos_q[CalIdxW-1:0];
    place_side.overhead = 9'(place_profile.guard) + 9'(place_profile.preamble);
    place_side.slot     = slot_rdata;
  end

  gd_alloc_wire #(
    .TO_WIRE(1'b1),
    .SIDE_W ($bits(place_side_t))
  ) u_wire (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(place_issue),
    .fec_i  (place_profile.fec),
    .words_i(wire_words_t'(slot_rdata.size)),
    .side_i (place_side),
    .valid_o(wire_valid),
    .words_o(wire_words),
    .side_o (wire_side),
    .busy_o (wire_busy)
  );

  // Step the sort and the placement
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= OrderIdle;
      pass_q        <= '0;
      base_q        <= '0;
      left_q        <= '0;
      right_q       <= '0;
      out_q         <= '0;
      fill_left_q   <= 1'b0;
      run_start_q   <= 1'b0;
      right_fresh_q <= 1'b0;
      place_pos_q   <= '0;
      place_last_q  <= 1'b0;
    end else begin
      right_fresh_q <= 1'b0;
      unique case (state_q)
        OrderIdle: begin
          if (start_i) begin
            state_q     <= OrderFetch;
            pass_q      <= '0;
            base_q      <= '0;
            left_q      <= '0;
            right_q     <= pos_t'(1);
            out_q       <= '0;
            fill_left_q <= 1'b1;
            run_start_q <= 1'b1;
          end
        end
        OrderFetch: begin
          state_q       <= OrderMerge;
          right_fresh_q <= run_start_q;
        end
        OrderMerge: begin
          state_q     <= OrderFetch;
          out_q       <= out_q + 1'b1;
          fill_left_q <= take_left;
          run_start_q <= 1'b0;
          if (take_left) begin
            left_q <= left_q + 1'b1;
          end else begin
            right_q <= right_q + 1'b1;
          end
          if (run_end) begin
            base_q      <= right_end;
            left_q      <= right_end;
            right_q     <= right_end + width;
            fill_left_q <= 1'b1;
            run_start_q <= 1'b1;
          end
          if (pass_end) begin
            base_q  <= '0;
            left_q  <= '0;
            right_q <= width << 1;
            out_q   <= '0;
            pass_q  <= pass_q + 1'b1;
            if (last_pass) begin
              state_q      <= OrderPlace;
              place_pos_q  <= '0;
              place_last_q <= 1'b0;
            end
          end
        end
        OrderPlace: begin
          if (place_issue) begin
            place_pos_q  <= place_pos_q + 1'b1;
            place_last_q <= (place_pos_q == pos_t'(CalEntries - 1));
          end
          if (wire_valid && wire_side.last) begin
            state_q <= OrderIdle;
          end
        end
        default: state_q <= OrderIdle;
      endcase
    end
  end

  // Land each read in its run head, and keep a right head that came straight from the store
  always_ff @(posedge clk_i) begin
    if (state_q == OrderFetch) begin
      if (fill_left_q) begin
        left_head_q <= slot_rdata;
      end else begin
        right_head_q <= slot_rdata;
      end
    end
    if (state_q == OrderMerge && right_fresh_q) begin
      right_head_q <= slot_rdata;
    end
  end

  // Read the slot store: the first left head, the next head after each step, the right head
  // of each run start, the placement one slot ahead, or else the walk
  logic       order_read;
  slot_addr_t order_raddr;
  logic       merge_src;
  cal_idx_t   merge_pos;

  always_comb begin
    merge_src = src;
    merge_pos = cal_idx_t'(take_left ? left_q + 1'b1 : right_q + 1'b1);
    if (pass_end) begin
      merge_src = ~src;
      merge_pos = '0;
    end else if (run_end) begin
      merge_pos = cal_idx_t'(right_end);
    end
  end

  always_comb begin
    order_read  = 1'b0;
    order_raddr = '0;
    unique case (state_q)
      OrderIdle: begin
        order_read = start_i;
      end
      OrderFetch: begin
        order_read  = run_start_q;
        order_raddr = {src, right_q[CalIdxW-1:0]};
      end
      OrderMerge: begin
        order_read  = 1'b1;
        order_raddr = {merge_src, merge_pos};
      end
      OrderPlace: begin
        order_read  = place_issue;
        order_raddr = {1'b0, place_pos_q[CalIdxW-1:0] + 1'b1};
      end
      default: ;
    endcase
  end

  assign slot_read  = order_read || walk_read_i;
  assign slot_raddr = order_read ? order_raddr : {1'b0, walk_pos_i};

  // Write the loaded slots, each merged slot, and each placed slot with its anchor
  logic      [SumW-1:0] cursor_q;
  logic      [SumW-1:0] slot_start;
  logic                 slot_first;
  onu_t                 last_onu_q;
  logic                 any_q;
  words_t               region_q;
  logic                 wire_used;
  cal_slot_t            placed;

  assign wire_used  = ~wire_side.slot.rank.unused;
  assign slot_first = wire_used && (!any_q || wire_side.slot.rank.onu != last_onu_q);
  assign slot_start = cursor_q + SumW'(wire_side.overhead);

  always_comb begin
    placed             = wire_side.slot;
    placed.first       = slot_first;
    placed.first_start = words_t'(slot_start);
  end

  always_comb begin
    slot_write = 1'b0;
    slot_waddr = '0;
    slot_wdata = load_slot;
    if (load_i) begin
      slot_write = 1'b1;
      slot_waddr = {1'b0, load_entry_i.index};
    end else if (state_q == OrderMerge) begin
      slot_write = 1'b1;
      slot_waddr = {~src, out_q[CalIdxW-1:0]};
      slot_wdata = winner;
    end else if (wire_valid) begin
      slot_write = 1'b1;
      slot_waddr = {1'b0, wire_side.pos};
      slot_wdata = placed;
    end
  end

  // Lay the slots from word 0 in ONU order
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cursor_q   <= '0;
      last_onu_q <= '0;
      any_q      <= 1'b0;
      region_q   <= '0;
    end else if (state_q == OrderIdle && start_i) begin
      cursor_q <= '0;
      any_q    <= 1'b0;
    end else if (wire_valid) begin
      if (wire_used) begin
        any_q      <= 1'b1;
        last_onu_q <= wire_side.slot.rank.onu;
        if (slot_first) begin
          cursor_q <= slot_start + SumW'(wire_words);
        end else begin
          cursor_q <= cursor_q + SumW'(wire_words);
        end
      end
      if (wire_side.last) begin
        region_q <= words_t'(wire_used ?
                             (slot_first ? slot_start : cursor_q) + SumW'(wire_words) : cursor_q);
      end
    end
  end

  assign region_o = region_q;

  // Note the first due slot of each frame residue, the slots coming in anchor order
  localparam int unsigned ResidueW = $clog2(CalDueResidues);

  words_t                        anchor;
  words_t                        anchor_q;
  logic     [CalEntryPhaseW-1:0] due_mask;
  logic     [CalDueResidues-1:0] due_found_q;
  cal_due_t                      cal_due_q;

  assign anchor   = slot_first ? words_t'(cursor_q) : anchor_q;
  assign due_mask = CalEntryPhaseW'((1 << wire_side.slot.rank.interval) - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      anchor_q    <= '0;
      due_found_q <= '0;
      cal_due_q   <= '1;
    end else if (state_q == OrderIdle && start_i) begin
      due_found_q <= '0;
      cal_due_q   <= '1;
    end else if (wire_valid && wire_used) begin
      anchor_q <= anchor;
      for (int r = 0; r < CalDueResidues; r++) begin
        if (!due_found_q[r] &&
            ((ResidueW'(r) & due_mask) == (wire_side.slot.phase & due_mask))) begin
          due_found_q[r] <= 1'b1;
          cal_due_q[r]   <= anchor;
        end
      end
    end
  end

  assign cal_due_o = cal_due_q;

  // Fields kept by gd_cal
  logic unused_fields;

  assign unused_fields = ^{load_entry_i.alloc, load_entry_i.alloc_id, load_entry_i.default_size};
  assign busy_o = (state_q != OrderIdle) || wire_busy;

  // Order checks
  key_t place_key_q;

  always_ff @(posedge clk_i) begin
    if (place_issue) begin
      place_key_q <= {slot_rdata.rank, slot_rdata.entry};
    end
  end

  `GD_ASSERT(a_start_idle, start_i |-> (state_q == OrderIdle), clk_i, rst_ni)
  `GD_ASSERT(a_load_idle, load_i |-> (state_q == OrderIdle) && !wire_busy, clk_i, rst_ni)
  `GD_ASSERT(a_one_reader, !(order_read && walk_read_i), clk_i, rst_ni)
  `GD_ASSERT(
    a_merge_bounds,
    (state_q == OrderMerge) |-> (left_q <= left_end) && (right_q <= right_end) && (32'(right_end) <= CalEntries),
    clk_i, rst_ni)
  `GD_ASSERT(
    a_sorted,
    place_issue && place_pos_q != '0 |-> (place_key_q < {slot_rdata.rank, slot_rdata.entry}),
    clk_i, rst_ni)
  `GD_ASSERT(a_region_words, wire_valid |-> (cursor_q < SumW'(1 << WordW)), clk_i, rst_ni)

endmodule
