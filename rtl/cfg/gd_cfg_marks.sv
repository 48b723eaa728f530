// Written-entry marks and their walk

`include "gd_assert.svh"

module gd_cfg_marks #(
  parameter  int unsigned ENTRIES = 1024,
  localparam int unsigned IndexW  = $clog2(ENTRIES)
) (
  input logic clk_i,
  input logic rst_ni,

  input logic              set_i,
  input logic [IndexW-1:0] set_index_i,

  input  logic              start_i,
  output logic              busy_o,
  output logic              out_valid_o,
  input  logic              out_ready_i,
  output logic [IndexW-1:0] out_index_o
);

  // Two-level bitmap of words and bits
  localparam int unsigned WordBits = (ENTRIES < 32) ? ENTRIES : 32;
  localparam int unsigned Words = ENTRIES / WordBits;
  localparam int unsigned BitW = $clog2(WordBits);
  localparam int unsigned WordW = (Words > 1) ? $clog2(Words) : 1;

  typedef logic [WordBits-1:0] word_t;

  word_t [Words-1:0] marks_q;
  logic  [Words-1:0] summary;
  logic  [Words-1:0] pending_q;
  word_t             cur_q;
  logic  [WordW-1:0] cur_word_q;
  logic              busy_q;

  word_t             cur_rest;
  logic  [ BitW-1:0] cur_bit;
  logic  [WordW-1:0] next_word;
  logic              emit;
  logic              cur_empty_next;
  logic              load;

  // Find the lowest set bit of the current word
  always_comb begin
    cur_bit = '0;
    for (int i = WordBits - 1; i >= 0; i--) begin
      if (cur_q[i]) begin
        cur_bit = BitW'(i);
      end
    end
  end

  assign cur_rest = cur_q & ~(word_t'(1) << cur_bit);

  // Find the lowest word still to visit
  always_comb begin
    next_word = '0;
    for (int w = Words - 1; w >= 0; w--) begin
      if (pending_q[w]) begin
        next_word = WordW'(w);
      end
    end
  end

  for (genvar w = 0; w < Words; w++) begin : g_summary
    assign summary[w] = |marks_q[w];
  end

  assign out_valid_o    = busy_q & (cur_q != '0);
  assign emit           = out_valid_o & out_ready_i;
  assign cur_empty_next = (cur_q == '0) | (emit & (cur_rest == '0));
  assign load           = busy_q & cur_empty_next & (pending_q != '0);

  // Split the index into word and bit
  logic [WordW-1:0] set_word;

  if (Words > 1) begin : g_index
    assign out_index_o = {cur_word_q, cur_bit};
    assign set_word    = set_index_i[IndexW-1:BitW];
  end else begin : g_index_one
    logic cur_word_unused;

    assign cur_word_unused = cur_word_q;
    assign out_index_o     = cur_bit;
    assign set_word        = '0;
  end

  // Walk the marked words, one entry per cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q     <= 1'b0;
      pending_q  <= '0;
      cur_q      <= '0;
      cur_word_q <= '0;
    end else begin
      if (start_i && !busy_q) begin
        busy_q    <= 1'b1;
        pending_q <= summary;
        cur_q     <= '0;
      end else if (busy_q) begin
        if (load) begin
          cur_q                <= marks_q[next_word];
          cur_word_q           <= next_word;
          pending_q[next_word] <= 1'b0;
        end else if (emit) begin
          cur_q <= cur_rest;
        end
        if (cur_empty_next && pending_q == '0) begin
          busy_q <= 1'b0;
        end
      end
    end
  end

  assign busy_o = busy_q | start_i;

  // Clear a mark as its entry leaves, and let a new mark win
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      marks_q <= '0;
    end else begin
      if (emit) begin
        marks_q[cur_word_q][cur_bit] <= 1'b0;
      end
      if (set_i) begin
        marks_q[set_word][set_index_i[BitW-1:0]] <= 1'b1;
      end
    end
  end

  // Walk checks
  `GD_ASSERT_PARAM(a_entries_param, ENTRIES >= 4 && (ENTRIES & (ENTRIES - 1)) == 0)
  `GD_ASSERT_KNOWN(a_start_known, start_i, clk_i, rst_ni)
  `GD_ASSERT_KNOWN(a_set_known, set_i, clk_i, rst_ni)
  `GD_ASSERT_KNOWN(a_ready_known, out_ready_i, clk_i, rst_ni)
  `GD_ASSERT_STABLE_HS(a_out_stable, out_valid_o, out_ready_i, out_index_o, clk_i, rst_ni)
  `GD_ASSERT(a_out_marked, out_valid_o |-> marks_q[cur_word_q][cur_bit], clk_i, rst_ni)
  `GD_ASSERT(a_cur_subset, busy_q |-> ((cur_q & ~marks_q[cur_word_q]) == '0), clk_i, rst_ni)
  `GD_ASSERT(a_no_set_in_walk, busy_q |-> !set_i, clk_i, rst_ni)

endmodule
