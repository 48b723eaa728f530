// AXI4-Lite register slave

`include "gd_assert.svh"

module gd_cfg_axil
  import gd_cfg_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input logic enable_i,
  input logic wr_hold_i,
  input logic rd_hold_i,

  input  addr_t       s_axil_awaddr_i,
  input  logic        s_axil_awvalid_i,
  output logic        s_axil_awready_o,
  input  data_t       s_axil_wdata_i,
  input  logic  [3:0] s_axil_wstrb_i,
  input  logic        s_axil_wvalid_i,
  output logic        s_axil_wready_o,
  output logic  [1:0] s_axil_bresp_o,
  output logic        s_axil_bvalid_o,
  input  logic        s_axil_bready_i,
  input  addr_t       s_axil_araddr_i,
  input  logic        s_axil_arvalid_i,
  output logic        s_axil_arready_o,
  output data_t       s_axil_rdata_o,
  output logic  [1:0] s_axil_rresp_o,
  output logic        s_axil_rvalid_o,
  input  logic        s_axil_rready_i,

  output logic        wr_start_o,
  output addr_t       wr_addr_o,
  output data_t       wr_data_o,
  output logic  [3:0] wr_strb_o,
  input  logic        wr_done_i,
  input  logic        wr_error_i,

  output logic  rd_start_o,
  output addr_t rd_addr_o,
  input  data_t rd_data_i,
  input  logic  rd_error_i
);

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;

  logic        aw_full_q;
  logic        w_full_q;
  logic        wr_busy_q;
  logic        b_valid_q;
  logic        b_error_q;
  addr_t       aw_addr_q;
  data_t       w_data_q;
  logic  [3:0] w_strb_q;
  logic        aw_take;
  logic        w_take;
  logic        b_take;

  logic        ar_full_q;
  logic        r_valid_q;
  logic        r_error_q;
  addr_t       ar_addr_q;
  data_t       r_data_q;
  logic        ar_take;
  logic        r_take;

  // Take the write address and data in either order
  assign s_axil_awready_o = enable_i & ~aw_full_q;
  assign s_axil_wready_o  = enable_i & ~w_full_q;
  assign aw_take          = s_axil_awvalid_i & s_axil_awready_o;
  assign w_take           = s_axil_wvalid_i & s_axil_wready_o;
  assign b_take           = b_valid_q & s_axil_bready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_full_q <= 1'b0;
      w_full_q  <= 1'b0;
    end else begin
      if (aw_take) begin
        aw_full_q <= 1'b1;
      end else if (b_take) begin
        aw_full_q <= 1'b0;
      end
      if (w_take) begin
        w_full_q <= 1'b1;
      end else if (b_take) begin
        w_full_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_take) begin
      aw_addr_q <= s_axil_awaddr_i;
    end
    if (w_take) begin
      w_data_q <= s_axil_wdata_i;
      w_strb_q <= s_axil_wstrb_i;
    end
  end

  // Run the write once both halves are in
  assign wr_start_o = aw_full_q & w_full_q & ~wr_busy_q & ~b_valid_q & ~wr_hold_i;
  assign wr_addr_o  = aw_addr_q;
  assign wr_data_o  = w_data_q;
  assign wr_strb_o  = w_strb_q;

  // Respond once the write has taken effect
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_busy_q <= 1'b0;
      b_valid_q <= 1'b0;
      b_error_q <= 1'b0;
    end else begin
      if (wr_done_i) begin
        wr_busy_q <= 1'b0;
        b_valid_q <= 1'b1;
        b_error_q <= wr_error_i;
      end else begin
        if (wr_start_o) begin
          wr_busy_q <= 1'b1;
        end
        if (b_take) begin
          b_valid_q <= 1'b0;
        end
      end
    end
  end

  assign s_axil_bvalid_o  = b_valid_q;
  assign s_axil_bresp_o   = b_error_q ? RespSlvErr : RespOkay;

  // Take one read at a time
  assign s_axil_arready_o = enable_i & ~ar_full_q;
  assign ar_take          = s_axil_arvalid_i & s_axil_arready_o;
  assign r_take           = r_valid_q & s_axil_rready_i;
  assign rd_start_o       = ar_full_q & ~r_valid_q & ~rd_hold_i;
  assign rd_addr_o        = ar_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_full_q <= 1'b0;
      r_valid_q <= 1'b0;
      r_error_q <= 1'b0;
    end else begin
      if (ar_take) begin
        ar_full_q <= 1'b1;
      end else if (r_take) begin
        ar_full_q <= 1'b0;
      end
      if (rd_start_o) begin
        r_valid_q <= 1'b1;
        r_error_q <= rd_error_i;
      end else if (r_take) begin
        r_valid_q <= 1'b0;
      end
    end
  end

  // Return zero for an unmapped read
  always_ff @(posedge clk_i) begin
    if (ar_take) begin
      ar_addr_q <= s_axil_araddr_i;
    end
    if (rd_start_o) begin
      r_data_q <= rd_error_i ? '0 : rd_data_i;
    end
  end

  assign s_axil_rvalid_o = r_valid_q;
  assign s_axil_rdata_o  = r_data_q;
  assign s_axil_rresp_o  = r_error_q ? RespSlvErr : RespOkay;

  // Manager handshakes
  `GD_ASSERT_STABLE_HS(a_aw_stable, s_axil_awvalid_i, s_axil_awready_o, s_axil_awaddr_i, clk_i,
                       rst_ni)
  `GD_ASSERT_STABLE_HS(a_w_stable, s_axil_wvalid_i, s_axil_wready_o, {
                       s_axil_wdata_i, s_axil_wstrb_i}, clk_i, rst_ni)
  `GD_ASSERT_STABLE_HS(a_ar_stable, s_axil_arvalid_i, s_axil_arready_o, s_axil_araddr_i, clk_i,
                       rst_ni)
  `GD_ASSERT_KNOWN(a_awvalid_known, s_axil_awvalid_i, clk_i, rst_ni)
  `GD_ASSERT_KNOWN(a_wvalid_known, s_axil_wvalid_i, clk_i, rst_ni)
  `GD_ASSERT_KNOWN(a_arvalid_known, s_axil_arvalid_i, clk_i, rst_ni)
  `GD_ASSERT_KNOWN(a_bready_known, s_axil_bready_i, clk_i, rst_ni)
  `GD_ASSERT_KNOWN(a_rready_known, s_axil_rready_i, clk_i, rst_ni)

  // Subordinate handshakes
  `GD_ASSERT_STABLE_HS(a_b_stable, s_axil_bvalid_o, s_axil_bready_i, s_axil_bresp_o, clk_i, rst_ni)
  `GD_ASSERT_STABLE_HS(a_r_stable, s_axil_rvalid_o, s_axil_rready_i, {
                       s_axil_rdata_o, s_axil_rresp_o}, clk_i, rst_ni)
  `GD_ASSERT(a_ready_after_init,
             !enable_i |-> !(s_axil_awready_o || s_axil_wready_o || s_axil_arready_o), clk_i,
             rst_ni)

  // Write sequencing
  `GD_ASSERT(a_done_when_busy, wr_done_i |-> (wr_busy_q || wr_start_o), clk_i, rst_ni)
  `GD_ASSERT(a_b_has_write, b_valid_q |-> (aw_full_q && w_full_q), clk_i, rst_ni)
  `GD_ASSERT(a_r_has_read, r_valid_q |-> ar_full_q, clk_i, rst_ni)

endmodule
