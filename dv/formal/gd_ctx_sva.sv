// Cycle context checks of the burst builder

`include "gd_fv.svh"

module gd_ctx_sva
  import gd_pkg::*;
#(
  parameter  int unsigned DEPTH = 4,
  localparam int unsigned IdxW  = $clog2(DEPTH)
) (
  input logic                          clk_i,
  input logic                          rst_ni,
  input port_cfg_t                     port_cfg_i,
  input logic                          open_cycle,
  input logic        [ IdxW-1:0]       tail_idx,
  input port_cfg_t   [DEPTH-1:0]       cfg_i,
  input logic        [DEPTH-1:0]       cfg_valid_i,
  input logic                          place_done_i,
  input dyn_starts_t                   dyn_start_i,
  input win_plan_t                     win_plan_i,
  input logic        [DEPTH-1:0]       taken_i,
  input dyn_starts_t [DEPTH-1:0]       dyn_start_ctx_i,
  input win_plan_t   [DEPTH-1:0]       win_plan_ctx_i
);

  // Keep the last cycle's contexts, opens, settings and regions
  port_cfg_t   [DEPTH-1:0] cfg_last_q;
  logic        [DEPTH-1:0] valid_last_q;
  logic        [DEPTH-1:0] opened_q;
  port_cfg_t               port_cfg_last_q;
  logic        [DEPTH-1:0] opened_before_q;
  logic                    place_last_q;
  dyn_starts_t             dyn_start_last_q;
  win_plan_t               win_plan_last_q;
  logic        [DEPTH-1:0] taken_last_q;
  dyn_starts_t [DEPTH-1:0] dyn_start_ctx_last_q;
  win_plan_t   [DEPTH-1:0] win_plan_ctx_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_last_q           <= '0;
      valid_last_q         <= '0;
      opened_q             <= '0;
      opened_before_q      <= '0;
      port_cfg_last_q      <= '0;
      place_last_q         <= 1'b0;
      dyn_start_last_q     <= '0;
      win_plan_last_q      <= '0;
      taken_last_q         <= '0;
      dyn_start_ctx_last_q <= '0;
      win_plan_ctx_last_q  <= '0;
    end else begin
      cfg_last_q           <= cfg_i;
      valid_last_q         <= cfg_valid_i;
      port_cfg_last_q      <= port_cfg_i;
      opened_before_q      <= opened_q;
      place_last_q         <= place_done_i;
      dyn_start_last_q     <= dyn_start_i;
      win_plan_last_q      <= win_plan_i;
      taken_last_q         <= taken_i;
      dyn_start_ctx_last_q <= dyn_start_ctx_i;
      win_plan_ctx_last_q  <= win_plan_ctx_i;
      opened_q             <= '0;
      if (open_cycle) begin
        opened_q[tail_idx] <= 1'b1;
      end
    end
  end

  // A context takes the settings in use in the cycle after its boundary, and keeps them
  // unchanged until the context is opened again
  for (genvar c = 0; c < DEPTH; c++) begin : g_ctx
    `GD_FV_ASSERT(a_fv_cfg_kept, valid_last_q[c] && !opened_q[c],
                  cfg_valid_i[c] && (cfg_i[c] == cfg_last_q[c]), clk_i, rst_ni)
    `GD_FV_ASSERT(a_fv_cfg_loaded, cfg_valid_i[c] && !valid_last_q[c],
                  opened_before_q[c] && (cfg_i[c] == port_cfg_last_q), clk_i, rst_ni)
    `GD_FV_ASSERT(a_fv_opened_empty, opened_q[c], !cfg_valid_i[c], clk_i, rst_ni)
  end

  // A context takes the regions and window grants on the inputs at a placement end, and keeps
  // them unchanged until the context is opened again
  for (genvar c = 0; c < DEPTH; c++) begin : g_regions
    `GD_FV_ASSERT(a_fv_regions_kept, taken_last_q[c] && !opened_q[c],
                  taken_i[c] && (dyn_start_ctx_i[c] == dyn_start_ctx_last_q[c]) &&
                  (win_plan_ctx_i[c] == win_plan_ctx_last_q[c]), clk_i, rst_ni)
    `GD_FV_ASSERT(a_fv_regions_loaded, taken_i[c] && !taken_last_q[c],
                  place_last_q && (dyn_start_ctx_i[c] == dyn_start_last_q) &&
                  (win_plan_ctx_i[c] == win_plan_last_q), clk_i, rst_ni)
  end

endmodule
