// Two-entry skid buffer

`include "gd_assert.svh"

module gd_skid #(
  parameter int unsigned WIDTH = 64
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic             in_valid_i,
  output logic             in_ready_o,
  input  logic [WIDTH-1:0] in_data_i,
  output logic             out_valid_o,
  input  logic             out_ready_i,
  output logic [WIDTH-1:0] out_data_o
);

  logic             push;
  logic             pop;
  logic             main_load;
  logic             main_valid_q;
  logic             skid_valid_q;
  logic [WIDTH-1:0] main_q;
  logic [WIDTH-1:0] skid_q;

  assign in_ready_o  = ~skid_valid_q;
  assign out_valid_o = main_valid_q;
  assign out_data_o  = main_q;

  assign push        = in_valid_i & in_ready_o;
  assign pop         = out_valid_o & out_ready_i;
  assign main_load   = pop | ~main_valid_q;

  // Move data into the output register, parking it in the skid register when the output stalls
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      main_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      if (main_load) begin
        main_valid_q <= skid_valid_q | push;
      end
      if (skid_valid_q) begin
        if (main_load) begin
          skid_valid_q <= 1'b0;
        end
      end else if (push && !main_load) begin
        skid_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (main_load && (skid_valid_q || push)) begin
      main_q <= skid_valid_q ? skid_q : in_data_i;
    end
    if (push && !main_load) begin
      skid_q <= in_data_i;
    end
  end

  // Handshake checks
  `GD_ASSERT_KNOWN(a_in_valid_known, in_valid_i, clk_i, rst_ni)
  `GD_ASSERT_KNOWN(a_out_ready_known, out_ready_i, clk_i, rst_ni)
  `GD_ASSERT_KNOWN_IF(a_in_data_known, in_data_i, push, clk_i, rst_ni)
  `GD_ASSERT_STABLE_HS(a_out_stable, out_valid_o, out_ready_i, out_data_o, clk_i, rst_ni)

  // Occupancy checks
  `GD_ASSERT(a_skid_needs_main, skid_valid_q |-> main_valid_q, clk_i, rst_ni)
  `GD_ASSERT(a_no_push_full, skid_valid_q |-> !push, clk_i, rst_ni)

endmodule
