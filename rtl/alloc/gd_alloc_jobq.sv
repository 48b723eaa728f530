// Allocator job queue

`include "gd_assert.svh"

module gd_alloc_jobq
  import gd_pkg::*;
#(
  parameter int unsigned NUM_PORTS = 4
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  logic  [NUM_PORTS-1:0] post_i,
  input  logic  [NUM_PORTS-1:0] cancel_i,
  input  logic                  pop_i,
  output logic                  head_valid_o,
  output port_t                 head_port_o,
  output logic  [NUM_PORTS-1:0] queued_o
);

  // A port holds at most one queued job, so the queue is a valid bit per port and an age matrix.
  // A cancel takes its port's job out wherever it stands.
  logic [NUM_PORTS-1:0] valid_q;
  logic [NUM_PORTS-1:0] older_q [NUM_PORTS];
  logic [NUM_PORTS-1:0] head;
  logic [NUM_PORTS-1:0] pop_bit;

  // Find the queued job that no other queued job is older than
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_head
    logic [NUM_PORTS-1:0] ahead;

    for (genvar q = 0; q < NUM_PORTS; q++) begin : g_ahead
      assign ahead[q] = valid_q[q] & older_q[q][p];
    end

    assign head[p] = valid_q[p] & ~(|ahead);
  end

  always_comb begin
    head_port_o = '0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (head[p]) begin
        head_port_o = port_t'(p);
      end
    end
  end

  assign head_valid_o = |valid_q;
  assign pop_bit      = head & {NUM_PORTS{pop_i}};
  assign queued_o     = valid_q;

  // Queue each post behind every queued job and behind the lower ports posted in the same cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        older_q[p] <= '0;
      end
    end else begin
      valid_q <= (valid_q & ~pop_bit & ~cancel_i) | post_i;
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        for (int unsigned q = 0; q < NUM_PORTS; q++) begin
          if (post_i[p]) begin
            older_q[p][q] <= post_i[q] && (q > p);
          end else if (post_i[q]) begin
            older_q[p][q] <= 1'b1;
          end
        end
      end
    end
  end

  // Queue checks
  `GD_ASSERT_PARAM(a_ports_param, NUM_PORTS >= 1 && NUM_PORTS <= MaxPorts)
  `GD_ASSERT_KNOWN(a_post_known, post_i, clk_i, rst_ni)
  `GD_ASSERT_KNOWN(a_pop_known, pop_i, clk_i, rst_ni)
  `GD_ASSERT(a_pop_valid, pop_i |-> head_valid_o, clk_i, rst_ni)
  `GD_ASSERT(a_one_job_per_port, (post_i & valid_q) == '0, clk_i, rst_ni)
  `GD_ASSERT(a_pop_not_cancelled, (pop_bit & cancel_i) == '0, clk_i, rst_ni)
  `GD_ASSERT_ONEHOT0(a_one_head, head, clk_i, rst_ni)
  `GD_ASSERT(a_head_when_valid, (valid_q != '0) |-> (head != '0), clk_i, rst_ni)

endmodule
