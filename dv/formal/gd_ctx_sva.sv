// Cycle context checks of the burst builder

`include "gd_fv.svh"

module gd_ctx_sva
  import gd_pkg::*;
#(
  parameter  int unsigned DEPTH = 4,
  localparam int unsigned IdxW  = $clog2(DEPTH)
) (
  input logic                         clk_i,
  input logic                         rst_ni,
  input port_cfg_t                    port_cfg_i,
  input logic                         open_cycle,
  input logic      [    IdxW-1:0]     tail_idx,
  input port_cfg_t [DEPTH-1:0]     cfg_i,
  input logic      [DEPTH-1:0]     cfg_valid_i
);

  // Keep the last cycle's contexts, opens and settings
  port_cfg_t [DEPTH-1:0] cfg_last_q;
  logic      [DEPTH-1:0] valid_last_q;
  logic      [DEPTH-1:0] opened_q;
  port_cfg_t                port_cfg_last_q;
  logic      [DEPTH-1:0] opened_before_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_last_q      <= '0;
      valid_last_q    <= '0;
      opened_q        <= '0;
      opened_before_q <= '0;
      port_cfg_last_q <= '0;
    end else begin
      cfg_last_q      <= cfg_i;
      valid_last_q    <= cfg_valid_i;
      port_cfg_last_q <= port_cfg_i;
      opened_before_q <= opened_q;
      opened_q        <= '0;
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

endmodule
