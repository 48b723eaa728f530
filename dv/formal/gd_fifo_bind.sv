// Bind the FIFO checks

bind gd_fifo gd_fifo_sva #(
  .WIDTH(WIDTH),
  .DEPTH(DEPTH)
) u_fifo_sva (
  .clk_i      (clk_i),
  .rst_ni     (rst_ni),
  .in_valid_i (in_valid_i),
  .in_ready_o (in_ready_o),
  .in_data_i  (in_data_i),
  .out_valid_o(out_valid_o),
  .out_ready_i(out_ready_i),
  .out_data_o (out_data_o),
  .count_o    (count_o)
);
