// Bind the ingest checks

bind gd_rpt gd_rpt_sva u_rpt_sva (
  .clk_i           (clk_i),
  .rst_ni          (rst_ni),
  .frame_evt_i     (frame_evt_i),
  .rpt_tdata_i     (rpt_tdata_i),
  .rpt_tvalid_i    (rpt_tvalid_i),
  .rpt_tready_o    (rpt_tready_o),
  .est_rec_o       (est_rec_o),
  .est_rec_valid_o (est_rec_valid_o),
  .est_rec_ready_i (est_rec_ready_i),
  .rng_o           (rng_o),
  .rng_valid_o     (rng_valid_o),
  .rng_ready_i     (rng_ready_i),
  .marker_pending_q(marker_pending_q)
);
