// Cover points of the wake intake

`include "gd_assert.svh"

module gd_pwr_wake_cover
  import gd_pkg::*;
#(
  parameter int unsigned NUM_PORTS = 4
) (
  input logic                       clk_i,
  input logic                       rst_ni,
  input logic                       wake_i,
  input port_t                      port_i,
  input frame_evt_t [NUM_PORTS-1:0] frame_evt_i
);

  logic  wake_q;
  port_t port_q;
  logic  snapshot_now;
  logic  snapshot_next;

  // Keep the port of the wake accepted in the last cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wake_q <= 1'b0;
      port_q <= '0;
    end else begin
      wake_q <= wake_i;
      port_q <= port_i;
    end
  end

  // Look up the snapshot of each wake's port
  always_comb begin
    snapshot_now  = 1'b0;
    snapshot_next = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (32'(port_i) == p) snapshot_now = frame_evt_i[p].snapshot;
      if (32'(port_q) == p) snapshot_next = frame_evt_i[p].snapshot;
    end
  end

  // A wake is accepted in the last cycle before its port's snapshot
  `GD_COVER(c_wake_before_snapshot, wake_q && snapshot_next, clk_i, rst_ni)

  // A wake is accepted in its port's snapshot cycle
  `GD_COVER(c_wake_at_snapshot, wake_i && snapshot_now, clk_i, rst_ni)

endmodule

bind gd_pwr_wake gd_pwr_wake_cover #(
  .NUM_PORTS(NUM_PORTS)
) u_cover (
  .clk_i      (clk_i),
  .rst_ni     (rst_ni),
  .wake_i     (accept && type_ok && onu_ok && port_on),
  .port_i     (desc.port),
  .frame_evt_i(frame_evt_i)
);
