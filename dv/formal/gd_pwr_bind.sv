// Bind the power state checks

bind gd_pwr gd_pwr_sva #(
  .NUM_ONUS(NUM_ONUS)
) u_pwr_sva (
  .clk_i            (clk_i),
  .rst_ni           (rst_ni),
  .frame_evt_i      (frame_evt_i),
  .onu_copy_i       (onu_copy_i),
  .onu_copy_valid_i (onu_copy_valid_i),
  .onu_awake_o      (onu_awake_o),
  .onu_gather_o     (onu_gather_o),
  .dyn_ready_o      (dyn_ready_o),
  .pwr_frame_ready_o(pwr_frame_ready_o),
  .rep_grant_o      (rep_grant_o),
  .rep_grant_valid_o(rep_grant_valid_o),
  .onu_burst_valid_i(onu_burst_valid_i),
  .walk_start       (walk_start),
  .walk_valid_q     (walk_valid_q),
  .walk_onu_q       (walk_onu_q),
  .boundary_q       (boundary_q),
  .prov_q           (prov_q),
  .sleeping_q       (sleeping_q),
  .aware_q          (aware_q),
  .cmd_cap_q        (cmd_cap_q),
  .cmd_cap_state_q  (cmd_cap_state_q),
  .wake_cap_q       (wake_cap_q),
  .entry_rdata      (entry_rdata),
  .timer_rdata      (timer_rdata),
  .timer_wdata      (timer_wdata)
);
