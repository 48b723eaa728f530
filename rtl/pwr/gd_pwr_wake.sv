// Wake intake

`include "gd_assert.svh"

module gd_pwr_wake
  import gd_pkg::*;
#(
  parameter int unsigned NUM_PORTS = 4,
  parameter int unsigned NUM_ONUS  = 256
) (
  input  logic                       clk_i,
  input  logic                       rst_ni,
  input  logic                       init_done_i,
  input  logic       [         63:0] wake_tdata_i,
  input  logic                       wake_tvalid_i,
  output logic                       wake_tready_o,
  input  frame_evt_t [NUM_PORTS-1:0] frame_evt_i,
  input  logic       [NUM_PORTS-1:0] port_on_i,
  output wake_req_t                  wake_req_o,
  output logic       [NUM_PORTS-1:0] wake_req_valid_o,
  input  logic       [NUM_PORTS-1:0] port_drop_i,
  output logic       [          1:0] wake_evt_o
);

  localparam int unsigned DropW = 12;

  // Accept once out of reset and once the tables are initialized
  wake_desc_t desc;
  logic       accept;
  logic       live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  assign desc          = wake_desc_t'(wake_tdata_i);
  assign wake_tready_o = live_q && init_done_i;
  assign accept        = wake_tvalid_i && wake_tready_o;

  // Judge the beat and stamp it with its port's snapshot count in the cycle of acceptance
  logic   type_ok;
  logic   onu_ok;
  logic   port_on;
  epoch_t stamp;

  assign type_ok = (desc.dtype == DescWake) && (32'(desc.port) < NUM_PORTS);
  assign onu_ok  = (32'(desc.onu) < NUM_ONUS);

  always_comb begin
    stamp   = '0;
    port_on = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (32'(desc.port) == p) begin
        stamp   = frame_evt_i[p].epoch;
        port_on = port_on_i[p];
      end
    end
  end

  // Pass the request to its port, or raise the drop
  logic                 type_evt_q;
  logic                 drop_q;
  logic [NUM_PORTS-1:0] req_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      type_evt_q  <= 1'b0;
      drop_q      <= 1'b0;
      req_valid_q <= '0;
    end else begin
      type_evt_q <= accept && !type_ok;
      drop_q     <= accept && type_ok && !(port_on && onu_ok);
      for (int p = 0; p < NUM_PORTS; p++) begin
        req_valid_q[p] <= accept && type_ok && port_on && onu_ok && (32'(desc.port) == p);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      wake_req_o.onu   <= desc.onu;
      wake_req_o.stamp <= stamp;
    end
  end

  assign wake_req_valid_o = req_valid_q;

  // Count drops from the intake and the ports, and raise them one a cycle
  logic [DropW-1:0] drop_count_q;
  logic [DropW-1:0] drop_add;

  always_comb begin
    drop_add = DropW'(drop_q);
    for (int p = 0; p < NUM_PORTS; p++) begin
      drop_add = drop_add + DropW'(port_drop_i[p]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_count_q <= '0;
    end else begin
      drop_count_q <= drop_count_q + drop_add - DropW'(drop_count_q != '0);
    end
  end

  assign wake_evt_o[0] = (drop_count_q != '0);
  assign wake_evt_o[1] = type_evt_q;

  // Unused fields
  logic unused_desc;

  always_comb begin
    unused_desc = ^{desc.reserved, desc.reserved_b};
    for (int p = 0; p < NUM_PORTS; p++) begin
      unused_desc ^= ^{frame_evt_i[p].frame_start, frame_evt_i[p].snapshot,
                       frame_evt_i[p].boundary, frame_evt_i[p].deadline,
                       frame_evt_i[p].map_frame, frame_evt_i[p].cycle_count};
    end
  end

  // Parameter checks
  `GD_ASSERT_PARAM(a_ports_param, NUM_PORTS >= 1 && NUM_PORTS <= MaxPorts)

  // Stream checks
  `GD_ASSERT_KNOWN(a_valid_known, wake_tvalid_i, clk_i, rst_ni)
  `GD_ASSERT_KNOWN_IF(a_data_known, wake_tdata_i, wake_tvalid_i, clk_i, rst_ni)
  `GD_ASSERT_STABLE_HS(a_wake_stable, wake_tvalid_i, wake_tready_o, wake_tdata_i, clk_i, rst_ni)
  `GD_ASSERT(a_ready_init, !(live_q && init_done_i) |-> !wake_tready_o, clk_i, rst_ni)
  `GD_ASSERT_KNOWN_IF(a_stamp_known, {stamp, port_on}, accept && type_ok, clk_i, rst_ni)

  // Outcome checks
  `GD_ASSERT_ONEHOT0(a_one_port, wake_req_valid_o, clk_i, rst_ni)
  `GD_ASSERT(a_one_outcome, $past(accept) == $onehot({wake_req_valid_o != '0, drop_q, type_evt_q}),
             clk_i, rst_ni)
  `GD_ASSERT(a_drop_count_room, drop_count_q != '1, clk_i, rst_ni)
  `GD_COVER(c_back_to_back, accept && $past(accept), clk_i, rst_ni)
  `GD_COVER(c_drop_burst, drop_add > DropW'(1), clk_i, rst_ni)

endmodule
