// Allocator level histogram

`include "gd_assert.svh"

module gd_alloc_hist
  import gd_pkg::*;
  import gd_alloc_pkg::*;
(
  input  logic                         clk_i,
  input  logic                         rst_ni,
  input  logic                         clear_i,
  input  logic                         add_valid_i,
  input  logic        [      BinW-1:0] add_bin_i,
  input  wire_words_t                  add_want_i,
  input  weight_t                      add_weight_i,
  input  logic                         read_i,
  input  logic        [      BinW-1:0] read_bin_i,
  output logic        [  BinWantW-1:0] read_want_o,
  output logic        [BinWeightW-1:0] read_weight_o,
  output logic                         busy_o
);

  // Sums of one bin
  typedef struct packed {
    logic [BinWantW-1:0]   want;
    logic [BinWeightW-1:0] weight;
  } bin_sum_t;

  // Bins written since the last clear, the others read as zero
  logic        [NumBins-1:0] live_q;

  // Input register, so the register file address comes straight from a flop
  logic                      in_valid_q;
  logic        [   BinW-1:0] in_bin_q;
  wire_words_t               in_want_q;
  weight_t                   in_weight_q;

  // Register file port, shared by the updates and, while they rest, the scan
  logic                      ram_read;
  logic        [   BinW-1:0] ram_read_bin;
  bin_sum_t                  ram_rdata;
  logic                      read_live_q;
  bin_sum_t                  read_sum;

  // Stage A add and write back
  logic                      add_valid_q;
  logic        [   BinW-1:0] add_bin_q;
  wire_words_t               add_want_q;
  weight_t                   add_weight_q;
  logic                      forward;
  bin_sum_t                  base;
  bin_sum_t                  sum;

  // Last write, which the read of the next add missed
  logic                      last_valid_q;
  logic        [   BinW-1:0] last_bin_q;
  bin_sum_t                  last_sum_q;

  // Register the update
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= add_valid_i & ~clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (add_valid_i) begin
      in_bin_q    <= add_bin_i;
      in_want_q   <= add_want_i;
      in_weight_q <= add_weight_i;
    end
  end

  // Read the bin of the update, or the bin that the scan names
  assign ram_read     = in_valid_q | read_i;
  assign ram_read_bin = in_valid_q ? in_bin_q : read_bin_i;

  gd_ram_1r1w #(
    .DEPTH    (NumBins),
    .WIDTH    ($bits(bin_sum_t)),
    .HOLD_DATA(1'b0)
  ) u_bins (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .read_i (ram_read),
    .raddr_i(ram_read_bin),
    .rdata_o(ram_rdata),
    .write_i(add_valid_q),
    .waddr_i(add_bin_q),
    .wdata_i(sum)
  );

  // Mark written bins, and clear the histogram by forgetting them
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q      <= '0;
      read_live_q <= 1'b0;
    end else begin
      if (clear_i) begin
        live_q <= '0;
      end else if (add_valid_q) begin
        live_q[add_bin_q] <= 1'b1;
      end
      if (ram_read) begin
        read_live_q <= live_q[ram_read_bin];
      end
    end
  end

  assign read_sum = read_live_q ? ram_rdata : '0;

  // Pass the update to the add
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      add_valid_q  <= 1'b0;
      last_valid_q <= 1'b0;
    end else begin
      add_valid_q  <= in_valid_q & ~clear_i;
      last_valid_q <= add_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_q) begin
      add_bin_q    <= in_bin_q;
      add_want_q   <= in_want_q;
      add_weight_q <= in_weight_q;
    end
  end

  // Add to the read bin, or to the write that the read missed
  assign forward    = last_valid_q & (last_bin_q == add_bin_q);
  assign base       = forward ? last_sum_q : read_sum;
  assign sum.want   = base.want + BinWantW'(add_want_q);
  assign sum.weight = base.weight + BinWeightW'(add_weight_q);

  always_ff @(posedge clk_i) begin
    if (add_valid_q) begin
      last_bin_q <= add_bin_q;
      last_sum_q <= sum;
    end
  end

  // Read for the scan, one cycle after it names the bin
  assign read_want_o   = read_sum.want;
  assign read_weight_o = read_sum.weight;
  assign busy_o        = in_valid_q | add_valid_q;

  // Update checks
  `GD_ASSERT_PARAM(a_want_width, 64'(MaxAllocs / 2) * WantMax < (64'd1 << BinWantW))
  `GD_ASSERT_PARAM(a_weight_width, 64'(MaxAllocs / 2) * 255 < (64'd1 << BinWeightW))
  `GD_ASSERT_KNOWN(a_clear_known, clear_i, clk_i, rst_ni)
  `GD_ASSERT_KNOWN(a_add_known, add_valid_i, clk_i, rst_ni)
  `GD_ASSERT_KNOWN(a_read_known, read_i, clk_i, rst_ni)
  `GD_ASSERT_KNOWN_IF(a_add_data_known, {add_bin_i, add_want_i, add_weight_i}, add_valid_i, clk_i,
                      rst_ni)
  `GD_ASSERT_KNOWN_IF(a_read_bin_known, read_bin_i, read_i, clk_i, rst_ni)
  `GD_ASSERT(a_no_add_at_clear, clear_i |-> !add_valid_i && !busy_o, clk_i, rst_ni)
  `GD_ASSERT(a_no_read_at_clear, clear_i |-> !read_i, clk_i, rst_ni)
  `GD_ASSERT(a_one_reader, !(in_valid_q && read_i), clk_i, rst_ni)
  `GD_ASSERT(a_want_no_wrap, add_valid_q |-> (sum.want >= base.want), clk_i, rst_ni)
  `GD_ASSERT(a_weight_no_wrap, add_valid_q |-> (sum.weight >= base.weight), clk_i, rst_ni)

endmodule
