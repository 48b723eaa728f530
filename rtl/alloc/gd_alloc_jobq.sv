// Allocator job queue

`include "gd_assert.svh"

module gd_alloc_jobq
  import gd_pkg::*;
#(
  parameter int unsigned NUM_PORTS = 4,
  parameter int unsigned DEPTH = 1 << $clog2(2 * NUM_PORTS),
  localparam int unsigned PtrW = $clog2(DEPTH),
  localparam int unsigned QueueCountW = $clog2(DEPTH + 1)
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  logic  [NUM_PORTS-1:0] post_i,
  input  logic                  pop_i,
  output logic                  head_valid_o,
  output port_t                 head_port_o
);

  port_t                   port_q   [    DEPTH];
  logic  [       PtrW-1:0] write_q;
  logic  [       PtrW-1:0] read_q;
  logic  [QueueCountW-1:0] count_q;
  logic  [QueueCountW-1:0] posts;
  logic  [QueueCountW-1:0] rank     [NUM_PORTS];
  logic                    pop;
  logic                    overflow;

  // Rank each post behind the lower ports posted in the same cycle
  always_comb begin
    posts = '0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      rank[p] = posts;
      posts   = posts + QueueCountW'(post_i[p]);
    end
  end

  assign pop = pop_i & (count_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= '0;
      read_q  <= '0;
      count_q <= '0;
    end else begin
      write_q <= write_q + PtrW'(posts);
      if (pop) begin
        read_q <= read_q + 1'b1;
      end
      count_q <= count_q + posts - QueueCountW'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (post_i[p]) begin
        port_q[write_q+PtrW'(rank[p])] <= port_t'(p);
      end
    end
  end

  assign head_valid_o = count_q != '0;
  assign head_port_o  = port_q[read_q];
  assign overflow     = 32'(count_q) + 32'(posts) - 32'(pop) > DEPTH;

  // Queue checks
  `GD_ASSERT_PARAM(a_depth_param, DEPTH >= NUM_PORTS && (DEPTH & (DEPTH - 1)) == 0)
  `GD_ASSERT_KNOWN(a_post_known, post_i, clk_i, rst_ni)
  `GD_ASSERT_KNOWN(a_pop_known, pop_i, clk_i, rst_ni)
  `GD_ASSERT(a_pop_valid, pop_i |-> head_valid_o, clk_i, rst_ni)
  `GD_ASSERT(a_no_overflow, !overflow, clk_i, rst_ni)

endmodule
