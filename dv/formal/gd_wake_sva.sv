// Wake intake order checks

`include "gd_fv.svh"

module gd_wake_sva
  import gd_pkg::*;
#(
  parameter int unsigned NUM_PORTS = 4,
  parameter int unsigned NUM_ONUS  = 256
) (
  input logic                       clk_i,
  input logic                       rst_ni,
  input logic       [         63:0] wake_tdata_i,
  input logic                       wake_tvalid_i,
  input logic                       wake_tready_o,
  input frame_evt_t [NUM_PORTS-1:0] frame_evt_i,
  input logic       [NUM_PORTS-1:0] port_on_i,
  input wake_req_t                  wake_req_o,
  input logic       [NUM_PORTS-1:0] wake_req_valid_o,
  input logic                       drop_q,
  input logic                       type_evt_q
);

  // Every request is judged one cycle after its acceptance
  localparam int unsigned OwedW = 2;

  // Pick the tracked request, free in the formal build
  logic fv_pick;

`ifndef GD_FORMAL
  assign fv_pick = 1'b1;
`endif

  wake_desc_t desc;
  logic       accept;
  logic       passed;
  logic       outcome;
  logic       type_ok;
  logic       keep;
  epoch_t     stamp;

  assign desc    = wake_desc_t'(wake_tdata_i);
  assign accept  = wake_tvalid_i && wake_tready_o;
  assign passed  = (wake_req_valid_o != '0);
  assign outcome = passed || drop_q || type_evt_q;
  assign type_ok = (desc.dtype == DescWake) && (32'(desc.port) < NUM_PORTS);

  // Find the outcome that the specification gives the request
  always_comb begin
    keep  = 1'b0;
    stamp = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (32'(desc.port) == p) begin
        keep  = port_on_i[p] && (32'(desc.onu) < NUM_ONUS);
        stamp = frame_evt_i[p].epoch;
      end
    end
  end

  // Count the requests that still owe an outcome
  logic [OwedW-1:0] owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_q + OwedW'(accept) - OwedW'(outcome);
    end
  end

  // Track one request
  typedef enum logic [1:0] {
    TrackNone,
    TrackPass,
    TrackDrop,
    TrackType
  } track_e;

  track_e     track_q;
  wake_desc_t desc_q;
  epoch_t     stamp_q;
  logic       take;

  assign take = fv_pick && accept && (track_q == TrackNone);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_q <= TrackNone;
      desc_q  <= '0;
      stamp_q <= '0;
    end else if (take) begin
      track_q <= !type_ok ? TrackType : (keep ? TrackPass : TrackDrop);
      desc_q  <= desc;
      stamp_q <= stamp;
    end else begin
      track_q <= TrackNone;
    end
  end

  // Outcome of the tracked request in the next cycle, and nothing made up
  `GD_FV_ASSERT(a_fv_one_outcome, 1'b1, (32'(passed) + 32'(drop_q) + 32'(type_evt_q) <= 1) &&
                ((wake_req_valid_o & (wake_req_valid_o - 1'b1)) == '0), clk_i, rst_ni)
  `GD_FV_ASSERT(a_fv_passed, track_q == TrackPass,
                (wake_req_valid_o == NUM_PORTS'(32'(1) << desc_q.port)) &&
                (wake_req_o.onu == desc_q.onu) && (wake_req_o.stamp == stamp_q), clk_i, rst_ni)
  `GD_FV_ASSERT(a_fv_dropped, track_q == TrackDrop, drop_q, clk_i, rst_ni)
  `GD_FV_ASSERT(a_fv_bad_type, track_q == TrackType, type_evt_q, clk_i, rst_ni)
  `GD_FV_ASSERT(a_fv_nothing_extra, outcome, owed_q != '0, clk_i, rst_ni)
  `GD_FV_ASSERT(a_fv_owed_bound, 1'b1, owed_q <= OwedW'(1), clk_i, rst_ni)

endmodule
