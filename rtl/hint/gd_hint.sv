// Hint intake

`include "gd_assert.svh"

module gd_hint
  import gd_pkg::*;
#(
  parameter int unsigned NUM_PORTS = 4
) (
  input  logic                                        clk_i,
  input  logic                                        rst_ni,
  input  logic                                        init_done_i,
  input  logic        [         63:0]                 hint_tdata_i,
  input  logic                                        hint_tvalid_i,
  output logic                                        hint_tready_o,
  input  frame_evt_t  [NUM_PORTS-1:0]                 frame_evt_i,
  input  cal_ll_t     [NUM_PORTS-1:0][CalEntries-1:0] ll_view_i,
  input  logic        [NUM_PORTS-1:0]                 copy_busy_i,
  input  logic        [NUM_PORTS-1:0]                 port_on_i,
  output hint_write_t [NUM_PORTS-1:0]                 hint_write_o,
  output logic        [NUM_PORTS-1:0]                 hint_write_valid_o,
  output logic        [          4:0]                 hint_evt_o
);

  // Drop reasons, one event bit each
  localparam int unsigned EvtLate = 0;
  localparam int unsigned EvtFar = 1;
  localparam int unsigned EvtUnknown = 2;
  localparam int unsigned EvtSize = 3;
  localparam int unsigned EvtType = 4;
  localparam int unsigned Events = 5;

  // Hints name frames 1 to HorizonFrames - 1 after the map frame
  localparam int unsigned HorizonFrames = 16;

  // Find the lowest matching entry with a tree of pairs, and carry its size check along
  typedef struct packed {
    logic     found;
    logic     fits;
    cal_idx_t entry;
  } pick_t;

  function automatic pick_t pick_lowest(logic [CalEntries-1:0] match, logic [CalEntries-1:0] fits);
    logic     [CalEntries-1:0] node_found;
    logic     [CalEntries-1:0] node_fits;
    cal_idx_t [CalEntries-1:0] node_entry;
    pick_t                     pick;
    node_found = match;
    node_fits  = fits;
    node_entry = '0;
    for (int level = 0; level < CalIdxW; level++) begin
      for (int n = 0; n < (CalEntries >> (level + 1)); n++) begin
        if (node_found[2*n]) begin
          node_found[n] = 1'b1;
          node_fits[n]  = node_fits[2*n];
          node_entry[n] = node_entry[2*n];
        end else begin
          node_found[n] = node_found[2*n+1];
          node_fits[n]  = node_fits[2*n+1];
          node_entry[n] = node_entry[2*n+1] | cal_idx_t'(1 << level);
        end
      end
    end
    pick.found = node_found[0];
    pick.fits  = node_fits[0];
    pick.entry = node_entry[0];
    return pick;
  endfunction

  // Accept once out of reset, while the tables are initialized and no calendar copy runs
  hint_desc_t desc;
  logic       accept;
  logic       live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  assign desc          = hint_desc_t'(hint_tdata_i);
  assign hint_tready_o = live_q && init_done_i && (copy_busy_i == '0);
  assign accept        = hint_tvalid_i && hint_tready_o;

  // Select the port's state in the cycle of acceptance
  logic                     port_ok;
  logic                     type_ok;
  cal_ll_t [CalEntries-1:0] view;
  frame_t                   stamp;
  epoch_t                   stamp_epoch;
  logic                     port_on;

  assign port_ok = (32'(desc.port) < NUM_PORTS);
  assign type_ok = (desc.dtype == DescHint) && port_ok;

  always_comb begin
    view        = '0;
    stamp       = '0;
    stamp_epoch = '0;
    port_on     = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (32'(desc.port) == p) begin
        view        = ll_view_i[p];
        stamp       = frame_evt_i[p].map_frame;
        stamp_epoch = frame_evt_i[p].epoch;
        port_on     = port_on_i[p];
      end
    end
  end

  // Compare the alloc-ID and the size with every entry of the port. Both are taken in the
  // cycle of acceptance, because a calendar copy may change the view from the next cycle on.
  logic [CalEntries-1:0] match;
  logic [CalEntries-1:0] fits;

  for (genvar e = 0; e < CalEntries; e++) begin : g_entry
    assign match[e] = view[e].valid && (view[e].alloc_id == desc.alloc_id);
    assign fits[e]  = (desc.size <= view[e].max_size);
  end

  // Stage 1: the stamped hint with its entry compares
  logic                       s1_valid_q;
  logic                       s1_type_ok_q;
  logic                       s1_port_on_q;
  port_t                      s1_port_q;
  alloc_id_t                  s1_alloc_id_q;
  frame_t                     s1_target_q;
  words_t                     s1_size_q;
  frame_t                     s1_stamp_q;
  epoch_t                     s1_stamp_epoch_q;
  logic      [CalEntries-1:0] s1_match_q;
  logic      [CalEntries-1:0] s1_fits_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= accept;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      s1_type_ok_q     <= type_ok;
      s1_port_on_q     <= port_on;
      s1_port_q        <= desc.port;
      s1_alloc_id_q    <= desc.alloc_id;
      s1_target_q      <= desc.target_frame;
      s1_size_q        <= desc.size;
      s1_stamp_q       <= stamp;
      s1_stamp_epoch_q <= stamp_epoch;
      s1_match_q       <= match;
      s1_fits_q        <= fits;
    end
  end

  // Judge the hint, first reason wins
  pick_t               pick;
  frame_t              ahead;
  logic                late;
  logic                far;
  logic   [Events-1:0] reason;
  logic                store;

  assign pick  = pick_lowest(s1_match_q, s1_fits_q);
  assign ahead = s1_target_q - s1_stamp_q;
  assign late  = (ahead == '0) || ahead[FrameW-1];
  assign far   = (ahead >= frame_t'(HorizonFrames));

  always_comb begin
    reason = '0;
    if (!s1_type_ok_q) begin
      reason[EvtType] = 1'b1;
    end else if (!s1_port_on_q || !pick.found) begin
      reason[EvtUnknown] = 1'b1;
    end else if (late) begin
      reason[EvtLate] = 1'b1;
    end else if (far) begin
      reason[EvtFar] = 1'b1;
    end else if (!pick.fits) begin
      reason[EvtSize] = 1'b1;
    end
  end

  assign store = s1_valid_q && (reason == '0);

  // Stage 2: the store write or the drop pulse
  logic        [NUM_PORTS-1:0] write_valid_q;
  hint_write_t                 write_q;
  logic        [   Events-1:0] evt_q;
  logic                        s2_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_q <= '0;
      evt_q         <= '0;
      s2_valid_q    <= 1'b0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        write_valid_q[p] <= store && (32'(s1_port_q) == p);
      end
      evt_q      <= s1_valid_q ? reason : '0;
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (store) begin
      write_q.entry        <= pick.entry;
      write_q.target_epoch <= s1_stamp_epoch_q + epoch_t'(ahead);
      write_q.alloc_id     <= s1_alloc_id_q;
      write_q.size         <= s1_size_q;
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_write
    assign hint_write_o[p] = write_q;
  end

  assign hint_write_valid_o = write_valid_q;
  assign hint_evt_o         = evt_q;

  // Unused fields
  logic unused_inputs;

  always_comb begin
    unused_inputs = ^{desc.reserved, desc.reserved_b};
    for (int p = 0; p < NUM_PORTS; p++) begin
      unused_inputs ^= ^{frame_evt_i[p].frame_start, frame_evt_i[p].snapshot,
                         frame_evt_i[p].boundary, frame_evt_i[p].deadline,
                         frame_evt_i[p].cycle_count};
    end
  end

  // Parameter checks
  `GD_ASSERT_PARAM(a_ports_param, NUM_PORTS >= 1 && NUM_PORTS <= MaxPorts)
  `GD_ASSERT_PARAM(a_entries_param, CalEntries == (1 << CalIdxW))

  // Stream checks
  `GD_ASSERT_KNOWN(a_valid_known, hint_tvalid_i, clk_i, rst_ni)
  `GD_ASSERT_KNOWN_IF(a_data_known, hint_tdata_i, hint_tvalid_i, clk_i, rst_ni)
  `GD_ASSERT_STABLE_HS(a_hint_stable, hint_tvalid_i, hint_tready_o, hint_tdata_i, clk_i, rst_ni)
  `GD_ASSERT(a_ready_init, !(live_q && init_done_i) |-> !hint_tready_o, clk_i, rst_ni)
  `GD_ASSERT(a_no_accept_busy, accept |-> (copy_busy_i == '0), clk_i, rst_ni)
  `GD_ASSERT_KNOWN(a_busy_known, {init_done_i, copy_busy_i}, clk_i, rst_ni)
  `GD_ASSERT_KNOWN_IF(a_state_known, {port_on, stamp, stamp_epoch, match, fits}, accept && type_ok,
                      clk_i, rst_ni)

  // Pipeline checks
  `GD_ASSERT(a_s2_follows, s2_valid_q == $past(accept, 2), clk_i, rst_ni)
  `GD_ASSERT_ONEHOT0(a_one_write, hint_write_valid_o, clk_i, rst_ni)
  `GD_ASSERT(a_write_stamped, (hint_write_valid_o != '0) |-> s2_valid_q, clk_i, rst_ni)
  `GD_ASSERT(a_one_outcome, s2_valid_q == $onehot({hint_write_valid_o != '0, hint_evt_o}), clk_i,
             rst_ni)
  `GD_ASSERT(a_store_ahead, store |-> (ahead != '0) && (ahead < frame_t'(HorizonFrames)), clk_i,
             rst_ni)
  logic [CalEntries-1:0] match_below_pick;

  assign match_below_pick = s1_match_q & ((CalEntries'(1) << pick.entry) - 1'b1);

  `GD_ASSERT(a_store_lowest, store |-> s1_match_q[pick.entry] && s1_fits_q[pick.entry], clk_i,
             rst_ni)
  `GD_ASSERT(a_pick_lowest, s1_valid_q && pick.found |-> (match_below_pick == '0), clk_i, rst_ni)
  `GD_ASSERT_KNOWN_IF(a_write_known, write_q, hint_write_valid_o != '0, clk_i, rst_ni)

  // Outcomes
  `GD_COVER(c_store, store, clk_i, rst_ni)
  `GD_COVER(c_back_to_back, accept && s1_valid_q && s2_valid_q, clk_i, rst_ni)
  for (genvar i = 0; i < Events; i++) begin : g_cover
    `GD_COVER(c_drop, evt_q[i], clk_i, rst_ni)
  end

endmodule
