// Bind the hint intake checks

bind gd_hint gd_hint_sva #(
  .NUM_PORTS(NUM_PORTS)
) u_hint_sva (
  .clk_i             (clk_i),
  .rst_ni            (rst_ni),
  .hint_tdata_i      (hint_tdata_i),
  .hint_tvalid_i     (hint_tvalid_i),
  .hint_tready_o     (hint_tready_o),
  .frame_evt_i       (frame_evt_i),
  .hint_write_o      (hint_write_o),
  .hint_write_valid_o(hint_write_valid_o),
  .hint_evt_o        (hint_evt_o)
);
