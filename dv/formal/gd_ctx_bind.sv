// Bind the cycle context checks

bind gd_burst gd_ctx_sva #(
  .DEPTH(CtxDepth)
) u_ctx_sva (
  .clk_i          (clk_i),
  .rst_ni         (rst_ni),
  .port_cfg_i     (port_cfg_i),
  .open_cycle     (open_cycle),
  .tail_idx       (tail_idx),
  .cfg_i          ({ctx_q[3].cfg, ctx_q[2].cfg, ctx_q[1].cfg, ctx_q[0].cfg}),
  .cfg_valid_i    ({ctx_q[3].cfg_valid, ctx_q[2].cfg_valid, ctx_q[1].cfg_valid, ctx_q[0].cfg_valid}),
  .place_done_i   (place_done_i),
  .dyn_start_i    (dyn_start_i),
  .win_plan_i     (win_plan_i),
  .taken_i        ({ctx_q[3].regions_taken, ctx_q[2].regions_taken, ctx_q[1].regions_taken,
                    ctx_q[0].regions_taken}),
  .dyn_start_ctx_i({ctx_q[3].dyn_start, ctx_q[2].dyn_start, ctx_q[1].dyn_start,
                    ctx_q[0].dyn_start}),
  .win_plan_ctx_i ({ctx_q[3].win_plan, ctx_q[2].win_plan, ctx_q[1].win_plan, ctx_q[0].win_plan})
);
