// Synchronous FIFO

`include "gd_assert.svh"

module gd_fifo #(
  parameter  int unsigned WIDTH  = 32,
  parameter  int unsigned DEPTH  = 4,
  localparam int unsigned PtrW   = (DEPTH > 1) ? $clog2(DEPTH) : 1,
  localparam int unsigned CountW = $clog2(DEPTH + 1)
) (
  input  logic              clk_i,
  input  logic              rst_ni,
  input  logic              in_valid_i,
  output logic              in_ready_o,
  input  logic [ WIDTH-1:0] in_data_i,
  output logic              out_valid_o,
  input  logic              out_ready_i,
  output logic [ WIDTH-1:0] out_data_o,
  output logic [CountW-1:0] count_o
);

  import gd_macro_pkg::FlopMaxBits;

  localparam bit UseRam = DEPTH * WIDTH > FlopMaxBits;

  logic              push;
  logic              pop;
  logic [CountW-1:0] count_q;

  assign push = in_valid_i & in_ready_o;
  assign pop  = out_valid_o & out_ready_i;

  // Count every entry held, in storage or on its way out
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_q + CountW'(push) - CountW'(pop);
    end
  end

  assign in_ready_o = (count_q != CountW'(DEPTH));
  assign count_o    = count_q;

  if (!UseRam) begin : g_flops
    logic [WIDTH-1:0] mem_q    [DEPTH];
    logic [ PtrW-1:0] wr_ptr_q;
    logic [ PtrW-1:0] rd_ptr_q;

    // Advance the pointers
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_ptr_q <= '0;
        rd_ptr_q <= '0;
      end else begin
        if (push) begin
          wr_ptr_q <= wr_ptr_q + 1'b1;
        end
        if (pop) begin
          rd_ptr_q <= rd_ptr_q + 1'b1;
        end
      end
    end

    // Store the entry
    always_ff @(posedge clk_i) begin
      if (push) begin
        mem_q[wr_ptr_q] <= in_data_i;
      end
    end

    assign out_valid_o = (count_q != '0);
    assign out_data_o  = mem_q[rd_ptr_q];

  end else begin : g_ram
    localparam int unsigned BufferDepth = 2;

    logic [  PtrW-1:0] wr_ptr_q;
    logic [  PtrW-1:0] rd_ptr_q;
    logic [CountW-1:0] ram_count_q;
    logic              pending_q;
    logic [ WIDTH-1:0] ram_rdata;
    logic              ram_read;
    logic              ram_write;
    logic              bypass;
    logic [ WIDTH-1:0] buffer_q       [BufferDepth];
    logic [       1:0] buffer_count_q;
    logic [       1:0] buffer_next;
    logic              buffer_head_q;
    logic              buffer_tail_q;
    logic              bypass_slot;
    logic [CountW-1:0] held_count;

    // Count the output buffer after this cycle's pop and landing read
    assign buffer_next = buffer_count_q + 2'(pending_q) - 2'(pop);

    // Write around the RAM when it is empty and the buffer has room behind the landing read. The
    // landing read and the bypass may fill both slots in one cycle, so the head never waits on
    // a read while entries are held.
    assign bypass      = push & (ram_count_q == '0) & (buffer_next < 2'(BufferDepth));
    assign ram_write   = push & ~bypass;

    // Read ahead while the buffer can take the data next cycle
    assign ram_read    = (ram_count_q != '0) & (buffer_next < 2'(BufferDepth));

    gd_ram_1r1w #(
      .DEPTH    (DEPTH),
      .WIDTH    (WIDTH),
      .HOLD_DATA(1'b0)
    ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .read_i (ram_read),
      .raddr_i(rd_ptr_q),
      .rdata_o(ram_rdata),
      .write_i(ram_write),
      .waddr_i(wr_ptr_q),
      .wdata_i(in_data_i)
    );

    // Track the RAM pointers and the read in flight
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_ptr_q    <= '0;
        rd_ptr_q    <= '0;
        ram_count_q <= '0;
        pending_q   <= 1'b0;
      end else begin
        if (ram_write) begin
          wr_ptr_q <= wr_ptr_q + 1'b1;
        end
        if (ram_read) begin
          rd_ptr_q <= rd_ptr_q + 1'b1;
        end
        ram_count_q <= ram_count_q + CountW'(ram_write) - CountW'(ram_read);
        pending_q   <= ram_read;
      end
    end

    // Track the output buffer, with the landing read ahead of the bypass
    assign bypass_slot = buffer_tail_q ^ pending_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        buffer_count_q <= '0;
        buffer_head_q  <= 1'b0;
        buffer_tail_q  <= 1'b0;
      end else begin
        buffer_count_q <= buffer_next + 2'(bypass);
        buffer_tail_q  <= bypass_slot ^ bypass;
        if (pop) begin
          buffer_head_q <= ~buffer_head_q;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (pending_q) begin
        buffer_q[buffer_tail_q] <= ram_rdata;
      end
      if (bypass) begin
        buffer_q[bypass_slot] <= in_data_i;
      end
    end

    assign out_valid_o = (buffer_count_q != '0);
    assign out_data_o  = buffer_q[buffer_head_q];
    assign held_count  = ram_count_q + CountW'(pending_q) + CountW'(buffer_count_q);

    // Buffer checks
    `GD_ASSERT(a_buf_bound, buffer_count_q + 2'(pending_q) <= 2'(BufferDepth), clk_i, rst_ni)
    `GD_ASSERT(a_primed,
               (ram_count_q != '0) |-> (buffer_count_q + 2'(pending_q) == 2'(BufferDepth)), clk_i,
               rst_ni)
    `GD_ASSERT(a_count_sum, count_q == held_count, clk_i, rst_ni)
    `GD_ASSERT(a_head_shown, (count_q != '0) |-> out_valid_o, clk_i, rst_ni)
  end

  // Parameter checks
  `GD_ASSERT_PARAM(a_depth_param, DEPTH >= 2 && (DEPTH & (DEPTH - 1)) == 0)
  `GD_ASSERT_PARAM(a_width_param, WIDTH > 0)

  // Handshake checks
  `GD_ASSERT_KNOWN(a_in_valid_known, in_valid_i, clk_i, rst_ni)
  `GD_ASSERT_KNOWN(a_out_ready_known, out_ready_i, clk_i, rst_ni)
  `GD_ASSERT_KNOWN_IF(a_in_data_known, in_data_i, push, clk_i, rst_ni)
  `GD_ASSERT_STABLE_HS(a_out_stable, out_valid_o, out_ready_i, out_data_o, clk_i, rst_ni)

  // Occupancy checks
  `GD_ASSERT(a_count_bound, 32'(count_q) <= DEPTH, clk_i, rst_ni)
  `GD_ASSERT(a_no_push_full, (32'(count_q) == DEPTH) |-> !push, clk_i, rst_ni)
  `GD_ASSERT(a_no_pop_empty, (count_q == '0) |-> !pop, clk_i, rst_ni)
  `GD_ASSERT(a_valid_count, out_valid_o |-> (count_q != '0), clk_i, rst_ni)

endmodule
