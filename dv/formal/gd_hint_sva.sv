// Hint intake order checks

`include "gd_fv.svh"

module gd_hint_sva
  import gd_pkg::*;
#(
  parameter int unsigned NUM_PORTS = 4
) (
  input logic                        clk_i,
  input logic                        rst_ni,
  input logic        [         63:0] hint_tdata_i,
  input logic                        hint_tvalid_i,
  input logic                        hint_tready_o,
  input frame_evt_t  [NUM_PORTS-1:0] frame_evt_i,
  input hint_write_t [NUM_PORTS-1:0] hint_write_o,
  input logic        [NUM_PORTS-1:0] hint_write_valid_o,
  input logic        [          4:0] hint_evt_o
);

  // Every hint is judged two cycles after its acceptance
  localparam int unsigned Latency = 2;
  localparam int unsigned OwedW = 3;

  // Pick the tracked hint, free in the formal build
  logic fv_pick;

`ifndef GD_FORMAL
  assign fv_pick = 1'b1;
`endif

  hint_desc_t desc;
  logic       accept;
  logic       written;
  logic       dropped;
  logic       outcome;

  assign desc    = hint_desc_t'(hint_tdata_i);
  assign accept  = hint_tvalid_i && hint_tready_o;
  assign written = (hint_write_valid_o != '0);
  assign dropped = (hint_evt_o != '0);
  assign outcome = written || dropped;

  // Name the hint's frame by the epoch of its port, counted from the map frame
  epoch_t target_epoch;

  always_comb begin
    target_epoch = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (32'(desc.port) == p) begin
        target_epoch = frame_evt_i[p].epoch +
                       epoch_t'(desc.target_frame - frame_evt_i[p].map_frame);
      end
    end
  end

  // Count the hints that still owe an outcome
  logic [OwedW-1:0] owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_q + OwedW'(accept) - OwedW'(outcome);
    end
  end

  // Track one hint with the outcomes ahead of it and its age
  logic             tracked_q;
  logic [OwedW-1:0] ahead_q;
  logic [OwedW-1:0] age_q;
  hint_desc_t       desc_q;
  epoch_t           epoch_q;
  logic             take;

  assign take = fv_pick && accept && !tracked_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracked_q <= 1'b0;
      ahead_q   <= '0;
      age_q     <= '0;
      desc_q    <= '0;
      epoch_q   <= '0;
    end else if (take) begin
      tracked_q <= 1'b1;
      ahead_q   <= owed_q - OwedW'(outcome);
      age_q     <= OwedW'(1);
      desc_q    <= desc;
      epoch_q   <= target_epoch;
    end else if (tracked_q) begin
      age_q <= age_q + 1'b1;
      if (outcome) begin
        if (ahead_q == '0) begin
          tracked_q <= 1'b0;
        end else begin
          ahead_q <= ahead_q - 1'b1;
        end
      end
    end
  end

  logic        due;
  logic        port_ok;
  hint_write_t write_seen;

  assign due     = tracked_q && outcome && (ahead_q == '0);
  assign port_ok = (32'(desc_q.port) < NUM_PORTS);

  always_comb begin
    write_seen = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (hint_write_valid_o[p]) begin
        write_seen = hint_write_o[p];
      end
    end
  end

  // Order, integrity, latency and nothing made up
  `GD_FV_ASSERT(a_fv_one_outcome, 1'b1, !(written && dropped) && ((hint_write_valid_o & (hint_write_valid_o - 1'b1)) == '0) &&
                ((hint_evt_o & (hint_evt_o - 1'b1)) == '0), clk_i, rst_ni)
  `GD_FV_ASSERT(a_fv_in_time, tracked_q && (32'(age_q) == Latency), due, clk_i, rst_ni)
  `GD_FV_ASSERT(a_fv_write_port, due && written,
                port_ok && (hint_write_valid_o == NUM_PORTS'(32'(1) << desc_q.port)), clk_i, rst_ni)
  `GD_FV_ASSERT(a_fv_write_fields, due && written,
                (write_seen.alloc_id == desc_q.alloc_id) && (write_seen.target_epoch == epoch_q) &&
                (write_seen.size == desc_q.size), clk_i, rst_ni)
  `GD_FV_ASSERT(a_fv_tracked_owed, tracked_q, ahead_q < owed_q, clk_i, rst_ni)
  `GD_FV_ASSERT(a_fv_nothing_extra, outcome, owed_q != '0, clk_i, rst_ni)
  `GD_FV_ASSERT(a_fv_owed_bound, 1'b1, 32'(owed_q) <= Latency, clk_i, rst_ni)

endmodule
