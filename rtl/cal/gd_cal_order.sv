// Calendar slot order and anchors

`include "gd_assert.svh"

module gd_cal_order
  import gd_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input logic                        start_i,
  input cal_copy_t [ CalEntries-1:0] entry_i,
  input profile_t  [NumProfiles-1:0] profile_i,

  output cal_idx_t [CalEntries-1:0] order_o,
  output logic     [CalEntries-1:0] first_o,
  output words_t   [CalEntries-1:0] first_start_o,
  output words_t                    region_o,
  output logic                      busy_o
);

  localparam int unsigned PosW = CalIdxW + 1;
  localparam int unsigned Passes = CalIdxW;
  localparam int unsigned KeyW = 1 + OnuW + 2 + CalEntryIntervalW + CalIdxW;
  localparam int unsigned SumW = 24;

  typedef logic [KeyW-1:0] key_t;
  typedef logic [PosW-1:0] pos_t;

  typedef enum logic [1:0] {
    OrderIdle  = 2'd0,
    OrderFetch = 2'd1,
    OrderMerge = 2'd2,
    OrderPlace = 2'd3
  } order_state_e;

  // Sort key: used entries first, then ONU, class, interval and entry index
  key_t [CalEntries-1:0] key;

  for (genvar e = 0; e < CalEntries; e++) begin : g_key
    logic [CalEntryIntervalW-1:0] interval;

    assign interval = (entry_i[e].cal_class == CalPeriodic) ? entry_i[e].interval : '0;
    assign key[e] = {
      ~entry_i[e].used, entry_i[e].onu, entry_i[e].cal_class, interval, cal_idx_t'(e)
    };
  end

  // Merge runs of doubling width between two index buffers
  order_state_e                      state_q;
  cal_idx_t     [    CalEntries-1:0] buf_q       [2];
  logic         [$clog2(Passes)-1:0] pass_q;
  pos_t                              base_q;
  pos_t                              left_q;
  pos_t                              right_q;
  pos_t                              out_q;
  cal_idx_t                          left_idx_q;
  cal_idx_t                          right_idx_q;
  logic                              src;
  pos_t                              width;
  pos_t                              left_end;
  pos_t                              right_end;
  logic                              take_left;
  logic                              run_end;
  logic                              pass_end;

  assign src = pass_q[0];
  assign width = pos_t'(1) << pass_q;
  assign left_end = base_q + width;
  assign right_end = base_q + (width << 1);
  assign take_left = (left_q < left_end) &&
                     ((right_q >= right_end) || (key[left_idx_q] < key[right_idx_q]));
  assign run_end = (out_q + 1'b1 == right_end);
  assign pass_end = (out_q == pos_t'(CalEntries - 1));

  // Place the sorted entries through the wire conversion
  logic        place_issue;
  pos_t        place_pos_q;
  cal_idx_t    place_entry;
  profile_t    place_profile;
  wire_words_t place_words;
  logic        wire_valid;
  wire_words_t wire_words;
  logic        wire_busy;
  logic        place_last_q;

  typedef struct packed {
    logic       used;
    logic       last;
    cal_idx_t   pos;
    onu_t       onu;
    logic [8:0] overhead;
  } place_side_t;

  place_side_t place_side;
  place_side_t wire_side;

  assign place_words   = (entry_i[place_entry].cal_class == CalLowLatency) ?
                         wire_words_t'(entry_i[place_entry].max_size) :
                         wire_words_t'(entry_i[place_entry].fixed_size);
  assign place_issue = (state_q == OrderPlace) && !place_last_q;
  assign place_entry = buf_q[0][place_pos_q[CalIdxW-1:0]];
  assign place_profile = (entry_i[place_entry].profile < profile_idx_t'(NumProfiles)) ?
                         profile_i[entry_i[place_entry].profile] : '0;

  always_comb begin
    place_side          = '0;
    place_side.used     = entry_i[place_entry].used;
    place_side.last     = (place_pos_q == pos_t'(CalEntries - 1));
    place_side.pos      = place_pos_q[CalIdxW-1:0];
    place_side.onu      = entry_i[place_entry].onu;
    place_side.overhead = 9'(place_profile.guard) + 9'(place_profile.preamble);
  end

  gd_alloc_wire #(
    .TO_WIRE(1'b1),
    .SIDE_W ($bits(place_side_t))
  ) u_wire (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(place_issue),
    .fec_i  (place_profile.fec),
    .words_i(place_words),
    .side_i (place_side),
    .valid_o(wire_valid),
    .words_o(wire_words),
    .side_o (wire_side),
    .busy_o (wire_busy)
  );

  // Step the sort and the placement
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= OrderIdle;
      pass_q       <= '0;
      base_q       <= '0;
      left_q       <= '0;
      right_q      <= '0;
      out_q        <= '0;
      place_pos_q  <= '0;
      place_last_q <= 1'b0;
    end else begin
      unique case (state_q)
        OrderIdle: begin
          if (start_i) begin
            state_q <= OrderFetch;
            pass_q  <= '0;
            base_q  <= '0;
            left_q  <= '0;
            right_q <= pos_t'(1);
            out_q   <= '0;
          end
        end
        OrderFetch: begin
          state_q <= OrderMerge;
        end
        OrderMerge: begin
          state_q <= OrderFetch;
          out_q   <= out_q + 1'b1;
          if (take_left) begin
            left_q <= left_q + 1'b1;
          end else begin
            right_q <= right_q + 1'b1;
          end
          if (run_end) begin
            base_q  <= right_end;
            left_q  <= right_end;
            right_q <= right_end + width;
          end
          if (pass_end) begin
            base_q  <= '0;
            left_q  <= '0;
            right_q <= width << 1;
            out_q   <= '0;
            pass_q  <= pass_q + 1'b1;
            if (32'(pass_q) == Passes - 1) begin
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

  // Fetch the heads of both runs
  always_ff @(posedge clk_i) begin
    if (state_q == OrderFetch) begin
      left_idx_q  <= buf_q[src][left_q[CalIdxW-1:0]];
      right_idx_q <= buf_q[src][right_q[CalIdxW-1:0]];
    end
  end

  // Start from the identity order and write each merged entry
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_q[0] <= '0;
      buf_q[1] <= '0;
    end else if (state_q == OrderIdle && start_i) begin
      for (int e = 0; e < CalEntries; e++) begin
        buf_q[0][e] <= cal_idx_t'(e);
      end
    end else if (state_q == OrderMerge) begin
      buf_q[~src][out_q[CalIdxW-1:0]] <= take_left ? left_idx_q : right_idx_q;
    end
  end

  // Lay the slots from word 0 in ONU order
  logic   [      SumW-1:0] cursor_q;
  logic   [      SumW-1:0] slot_start;
  logic                    slot_first;
  onu_t                    last_onu_q;
  logic                    any_q;
  logic   [CalEntries-1:0] first_q;
  words_t [CalEntries-1:0] first_start_q;
  words_t                  region_q;

  assign slot_first = wire_side.used && (!any_q || wire_side.onu != last_onu_q);
  assign slot_start = cursor_q + SumW'(wire_side.overhead);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cursor_q      <= '0;
      last_onu_q    <= '0;
      any_q         <= 1'b0;
      first_q       <= '0;
      first_start_q <= '0;
      region_q      <= '0;
    end else if (state_q == OrderIdle && start_i) begin
      cursor_q <= '0;
      any_q    <= 1'b0;
      first_q  <= '0;
    end else if (wire_valid) begin
      if (wire_side.used) begin
        any_q      <= 1'b1;
        last_onu_q <= wire_side.onu;
        if (slot_first) begin
          first_q[wire_side.pos]       <= 1'b1;
          first_start_q[wire_side.pos] <= words_t'(slot_start);
          cursor_q                     <= slot_start + SumW'(wire_words);
        end else begin
          cursor_q <= cursor_q + SumW'(wire_words);
        end
      end
      if (wire_side.last) begin
        region_q <= words_t'(wire_side.used ?
                             (slot_first ? slot_start : cursor_q) + SumW'(wire_words) : cursor_q);
      end
    end
  end

  assign order_o       = buf_q[0];
  assign first_o       = first_q;
  assign first_start_o = first_start_q;
  assign region_o      = region_q;
  assign busy_o        = (state_q != OrderIdle) || wire_busy;

  // Order checks
  `GD_ASSERT(a_start_idle, start_i |-> (state_q == OrderIdle), clk_i, rst_ni)
  `GD_ASSERT(
    a_merge_bounds,
    (state_q == OrderMerge) |-> (left_q <= left_end) && (right_q <= right_end) && (32'(right_end) <= CalEntries),
    clk_i, rst_ni)
  `GD_ASSERT(
    a_sorted,
    (state_q == OrderPlace && place_issue && place_pos_q != '0) |-> (key[buf_q[0][place_pos_q[CalIdxW-1:0]-1'b1]] < key[place_entry]),
    clk_i, rst_ni)
  `GD_ASSERT(a_region_words, wire_valid |-> (cursor_q < SumW'(1 << WordW)), clk_i, rst_ni)

endmodule
