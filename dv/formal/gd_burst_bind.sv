// Bind the map layout checks and the input contracts of the burst assembly

`ifdef GD_FORMAL
`define GD_FV_ASM_ASSUME 1'b1
`else
`define GD_FV_ASM_ASSUME 1'b0
`endif

bind gd_burst_asm gd_map_sva u_map_sva (
  .clk_i           (clk_i),
  .rst_ni          (rst_ni),
  .head_profiles_i (head_profiles_i),
  .head_frame_len_i(head_frame_len_i),
  .dyn_start_i     (head_dyn_start_i[map_idx]),
  .push_i          (push),
  .push_last_i     (push_beat.last),
  .push_data_i     (push_beat.data)
);

bind gd_burst_asm gd_asm_in_sva #(
  .ASSUME  (`GD_FV_ASM_ASSUME),
  .NUM_ONUS(NUM_ONUS)
) u_asm_in_sva (
  .clk_i              (clk_i),
  .rst_ni             (rst_ni),
  .head_profiles_i    (head_profiles_i),
  .head_frame_len_i   (head_frame_len_i),
  .head_report_words_i(head_report_words_i),
  .dyn_start_i        (head_dyn_start_i[map_idx]),
  .win_i              (head_win_plan_i[map_idx]),
  .map_idx_i          (map_idx),
  .map_start_i        (map_start),
  .emit_start_i       (emit_start),
  .map_read_valid_i   (map_read_valid_i),
  .piece_frame_i      (map_entry_i.frame),
  .piece_onu_i        (map_entry_i.onu),
  .piece_profile_i    (map_entry_i.profile),
  .piece_burst_first_i(map_entry_i.burst_first),
  .piece_start_i      (map_entry_i.start),
  .piece_size_i       (map_entry_i.size),
  .piece_trim_i       (map_entry_i.trim),
  .cal_grant_i        (cal_grant_i),
  .cal_grant_valid_i  (cal_grant_valid_i),
  .cal_grant_ready_o  (cal_grant_ready_o),
  .onu_awake_i        (onu_awake_i),
  .rep_grant_i        (rep_grant_i),
  .rep_grant_valid_i  (rep_grant_valid_i),
  .rep_grant_ready_o  (rep_grant_ready_o)
);

`undef GD_FV_ASM_ASSUME
