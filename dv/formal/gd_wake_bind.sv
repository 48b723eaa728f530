// Bind the wake intake checks

bind gd_pwr_wake gd_wake_sva #(
  .NUM_PORTS(NUM_PORTS),
  .NUM_ONUS (NUM_ONUS)
) u_wake_sva (
  .clk_i           (clk_i),
  .rst_ni          (rst_ni),
  .wake_tdata_i    (wake_tdata_i),
  .wake_tvalid_i   (wake_tvalid_i),
  .wake_tready_o   (wake_tready_o),
  .frame_evt_i     (frame_evt_i),
  .port_on_i       (port_on_i),
  .wake_req_o      (wake_req_o),
  .wake_req_valid_o(wake_req_valid_o),
  .drop_q          (drop_q),
  .type_evt_q      (type_evt_q)
);
