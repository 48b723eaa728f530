// Active-alloc bitmap walk

`include "gd_assert.svh"

module gd_est_bitmap #(
  parameter  int unsigned WIDTH = 512,
  localparam int unsigned PosW  = $clog2(WIDTH)
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic [WIDTH-1:0] bits_i,
  input  logic             start_i,
  input  logic [ PosW-1:0] start_pos_i,
  input  logic             take_i,
  output logic             valid_o,
  output logic [ PosW-1:0] pos_o,
  output logic             busy_o
);

  localparam int unsigned GroupW = (WIDTH >= 32) ? 32 : WIDTH;
  localparam int unsigned Groups = WIDTH / GroupW;
  localparam int unsigned BitW = $clog2(GroupW);
  localparam int unsigned GroupIdxW = (Groups > 1) ? $clog2(Groups) : 1;
  localparam int unsigned Virtual = Groups + 1;
  localparam int unsigned VirtW = $clog2(Virtual + 1);

  typedef logic [GroupW-1:0] word_t;
  typedef logic [GroupIdxW-1:0] group_t;
  typedef logic [VirtW-1:0] virt_t;

  localparam group_t GroupMask = group_t'(Groups - 1);

  // The walk visits the groups from the start group on, with the start group split in two: its
  // bits from the start position come first and its bits below the start position come last.
  // Virtual group v is real group (start group + v) mod Groups.

  word_t words[Groups];
  group_t start_group;
  logic [BitW-1:0] start_bit;

  always_comb begin
    for (int g = 0; g < Groups; g++) begin
      words[g] = bits_i[g*GroupW+:GroupW];
    end
  end

  if (Groups > 1) begin : g_groups
    assign start_group = start_pos_i[PosW-1:BitW];
  end else begin : g_one_group
    assign start_group = '0;
  end
  assign start_bit = start_pos_i[BitW-1:0];

  // Walk state
  logic                 active_q;
  virt_t                virt_next_q;
  group_t               rot_group_q;
  word_t                high_mask_q;
  word_t                low_mask_q;
  logic                 next_valid_q;
  word_t                next_word_q;
  group_t               next_group_q;
  word_t                cur_word_q;
  group_t               cur_group_q;

  // Find the next virtual group that holds a set bit
  logic   [Virtual-1:0] virt_any;
  logic   [Virtual-1:0] virt_open;
  logic                 found;
  virt_t                virt_sel;
  group_t               sel_group;
  word_t                sel_mask;
  word_t                sel_word;

  always_comb begin
    for (int v = 0; v < Virtual; v++) begin
      group_t g;
      word_t  mask;

      g = (rot_group_q + group_t'(v)) & GroupMask;
      if (v == 0) begin
        mask = high_mask_q;
      end else if (v == Groups) begin
        mask = low_mask_q;
      end else begin
        mask = '1;
      end
      virt_any[v]  = |(words[g] & mask);
      virt_open[v] = virt_any[v] && (virt_t'(v) >= virt_next_q);
    end
  end

  always_comb begin
    found    = 1'b0;
    virt_sel = '0;
    for (int v = Virtual - 1; v >= 0; v--) begin
      if (virt_open[v]) begin
        found    = 1'b1;
        virt_sel = virt_t'(v);
      end
    end
  end

  always_comb begin
    sel_group = (rot_group_q + group_t'(virt_sel)) & GroupMask;
    if (virt_sel == '0) begin
      sel_mask = high_mask_q;
    end else if (virt_sel == virt_t'(Groups)) begin
      sel_mask = low_mask_q;
    end else begin
      sel_mask = '1;
    end
    sel_word = words[sel_group] & sel_mask;
  end

  // Take the lowest bit of the current word
  word_t            cur_first;
  logic  [BitW-1:0] cur_bit;
  word_t            cur_rest;
  logic             take_next;
  logic             fetch;
  logic             exhausted;

  always_comb begin
    word_t below;

    below     = '0;
    cur_first = '0;
    for (int b = 0; b < GroupW; b++) begin
      cur_first[b] = cur_word_q[b] & ~below[b];
      if (b + 1 < GroupW) begin
        below[b+1] = below[b] | cur_word_q[b];
      end
    end

    cur_bit = '0;
    for (int b = 0; b < GroupW; b++) begin
      if (cur_first[b]) begin
        cur_bit = cur_bit | BitW'(b);
      end
    end
  end

  assign valid_o = |cur_word_q;
  if (Groups > 1) begin : g_pos_group
    assign pos_o = {cur_group_q, cur_bit};
  end else begin : g_pos_bit
    logic unused_group;

    assign pos_o        = cur_bit;
    assign unused_group = ^cur_group_q;
  end

  assign cur_rest  = take_i ? (cur_word_q & ~cur_first) : cur_word_q;
  assign take_next = next_valid_q && (cur_rest == '0);
  assign fetch     = active_q && found && (!next_valid_q || take_next);
  assign exhausted = active_q && !found && !next_valid_q && (cur_word_q == '0);
  assign busy_o    = active_q || next_valid_q || (cur_word_q != '0);

  // Advance the walk
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q     <= 1'b0;
      virt_next_q  <= '0;
      rot_group_q  <= '0;
      high_mask_q  <= '0;
      low_mask_q   <= '0;
      next_valid_q <= 1'b0;
      next_word_q  <= '0;
      next_group_q <= '0;
      cur_word_q   <= '0;
      cur_group_q  <= '0;
    end else if (start_i) begin
      active_q     <= 1'b1;
      virt_next_q  <= '0;
      rot_group_q  <= start_group;
      high_mask_q  <= word_t'('1) << start_bit;
      low_mask_q   <= ~(word_t'('1) << start_bit);
      next_valid_q <= 1'b0;
      cur_word_q   <= '0;
    end else begin
      if (exhausted) begin
        active_q <= 1'b0;
      end
      if (fetch) begin
        virt_next_q  <= virt_sel + 1'b1;
        next_word_q  <= sel_word;
        next_group_q <= sel_group;
      end
      next_valid_q <= fetch || (next_valid_q && !take_next);
      if (take_next) begin
        cur_word_q  <= next_word_q;
        cur_group_q <= next_group_q;
      end else begin
        cur_word_q <= cur_rest;
      end
    end
  end

  // Walk checks
  `GD_ASSERT_PARAM(a_width_param, WIDTH >= 4 && (WIDTH & (WIDTH - 1)) == 0)
  `GD_ASSERT(a_take_valid, take_i |-> valid_o, clk_i, rst_ni)
  `GD_ASSERT(a_start_idle, start_i |-> !busy_o, clk_i, rst_ni)
  `GD_ASSERT(a_virt_bound, 32'(virt_next_q) <= Virtual, clk_i, rst_ni)
  `GD_ASSERT(a_fetch_nonzero, fetch |-> (sel_word != '0), clk_i, rst_ni)

endmodule
