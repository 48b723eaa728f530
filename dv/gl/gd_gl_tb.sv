// Gate-level reset bench

`timescale 1ns / 1ps

module gd_gl_tb;

  // Times of the layout build's netlist, one port
  localparam real ClockPeriod = 2.353;
  localparam int unsigned ResetCycles = 8;
  localparam int unsigned SyncCycles = 2;
  localparam int unsigned SweepCycles = 1024;
  localparam int unsigned RunCycles = 1500;

  // Register offsets and reset values of the interface specification
  localparam logic [15:0] RegId = 16'h0000;
  localparam logic [15:0] RegStatus = 16'h000C;
  localparam logic [31:0] IdValue = 32'h4744_4241;

  // Control outputs checked
  localparam int unsigned NumOutputs = 11;

  logic clk;
  logic rst_n;

  logic [15:0] awaddr;
  logic awvalid;
  logic awready;
  logic [31:0] wdata;
  logic wvalid;
  logic wready;
  logic [1:0] bresp;
  logic bvalid;
  logic [15:0] araddr;
  logic arvalid;
  logic arready;
  logic [31:0] rdata;
  logic [1:0] rresp;
  logic rvalid;
  logic rready;
  logic irq;
  logic rpt_tready;
  logic [63:0] gnt_tdata;
  logic gnt_tvalid;
  logic gnt_tlast;
  logic hint_tready;
  logic wake_tready;

  int unsigned errors = 0;
  int unsigned cycle = 0;
  int unsigned checked = 0;
  int unsigned unknown_count[NumOutputs];
  string output_name[NumOutputs] = '{
    "s_axil_awready_o",
    "s_axil_wready_o",
    "s_axil_bvalid_o",
    "s_axil_arready_o",
    "s_axil_rvalid_o",
    "irq_o",
    "rpt_tready_o[0]",
    "gnt_tvalid_o[0]",
    "gnt_tlast_o[0]",
    "hint_tready_o",
    "wake_tready_o"
  };

  gd_top u_dut (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .s_axil_awaddr_i (awaddr),
    .s_axil_awprot_i (3'b000),
    .s_axil_awvalid_i(awvalid),
    .s_axil_awready_o(awready),
    .s_axil_wdata_i  (wdata),
    .s_axil_wstrb_i  (4'hF),
    .s_axil_wvalid_i (wvalid),
    .s_axil_wready_o (wready),
    .s_axil_bresp_o  (bresp),
    .s_axil_bvalid_o (bvalid),
    .s_axil_bready_i (1'b1),
    .s_axil_araddr_i (araddr),
    .s_axil_arprot_i (3'b000),
    .s_axil_arvalid_i(arvalid),
    .s_axil_arready_o(arready),
    .s_axil_rdata_o  (rdata),
    .s_axil_rresp_o  (rresp),
    .s_axil_rvalid_o (rvalid),
    .s_axil_rready_i (rready),
    .irq_o           (irq),
    .frame_sync_i    (1'b0),
    .rpt_tdata_i     (64'd0),
    .rpt_tvalid_i    (1'b0),
    .rpt_tready_o    (rpt_tready),
    .gnt_tdata_o     (gnt_tdata),
    .gnt_tvalid_o    (gnt_tvalid),
    .gnt_tready_i    (1'b1),
    .gnt_tlast_o     (gnt_tlast),
    .hint_tdata_i    (64'd0),
    .hint_tvalid_i   (1'b0),
    .hint_tready_o   (hint_tready),
    .wake_tdata_i    (64'd0),
    .wake_tvalid_i   (1'b0),
    .wake_tready_o   (wake_tready)
  );

  // Run the clock
  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2.0) clk = ~clk;
  end

  // Gather the control outputs in the order of their names
  function automatic logic [NumOutputs-1:0] control_outputs();
    return {
      wake_tready,
      hint_tready,
      gnt_tlast,
      gnt_tvalid,
      rpt_tready,
      irq,
      rvalid,
      arready,
      bvalid,
      wready,
      awready
    };
  endfunction

  // Check every control output in the middle of the low clock phase
  task automatic check_known(input string phase);
    logic [NumOutputs-1:0] values;
    values = control_outputs();
    checked++;
    for (int index = 0; index < NumOutputs; index++) begin
      if (values[index] !== 1'b0 && values[index] !== 1'b1) begin
        if (unknown_count[index] == 0) begin
          $display("gl: error: %s is %b in cycle %0d (%s)", output_name[index], values[index],
                   cycle, phase);
        end
        unknown_count[index]++;
      end
    end
  endtask

  // Check the outputs that the sweep holds low
  task automatic check_held_low();
    if (awready !== 1'b0 || wready !== 1'b0 || arready !== 1'b0 || rpt_tready !== 1'b0 ||
        hint_tready !== 1'b0 || wake_tready !== 1'b0 || gnt_tvalid !== 1'b0 || irq !== 1'b0) begin
      if (errors < 10) begin
        $display("gl: error: a ready, valid or irq output is not low in sweep cycle %0d", cycle);
      end
      errors++;
    end
  endtask

  // Read one register and return its data
  task automatic read_register(input logic [15:0] address, output logic [31:0] data);
    int unsigned wait_cycles;
    @(negedge clk);
    araddr = address;
    arvalid = 1'b1;
    rready = 1'b1;
    wait_cycles = 0;
    while (arready !== 1'b1) begin
      @(negedge clk);
      wait_cycles++;
      if (wait_cycles > 100) begin
        $display("gl: error: arready stays %b for register 0x%04h", arready, address);
        errors++;
        data = 'x;
        return;
      end
    end
    @(negedge clk);
    arvalid = 1'b0;
    wait_cycles = 0;
    while (rvalid !== 1'b1) begin
      if (wait_cycles > 100) begin
        $display("gl: error: rvalid stays %b for register 0x%04h", rvalid, address);
        errors++;
        data = 'x;
        return;
      end
      @(negedge clk);
      wait_cycles++;
    end
    data = rdata;
    @(negedge clk);
    rready = 1'b0;
  endtask

  initial begin
    logic [31:0] data;

    // Hold reset with every input quiet, and leave every flip-flop and macro unknown
    rst_n   = 1'b0;
    awaddr  = '0;
    awvalid = 1'b0;
    wdata   = '0;
    wvalid  = 1'b0;
    araddr  = '0;
    arvalid = 1'b0;
    rready  = 1'b0;
    for (int index = 0; index < NumOutputs; index++) begin
      unknown_count[index] = 0;
    end
    $display("gl: holding reset for %0d cycles", ResetCycles);
    $fflush();
    repeat (ResetCycles) begin
      @(negedge clk);
      cycle++;
      if (cycle > 1) begin
        check_known("in reset");
      end
    end

    // Release reset, and check every cycle of the synchronizer and the sweep
    rst_n = 1'b1;
    $display("gl: reset released, checking %0d cycles", RunCycles);
    $fflush();
    for (int run_cycle = 0; run_cycle < RunCycles; run_cycle++) begin
      @(negedge clk);
      cycle++;
      check_known("after reset");
      if (run_cycle < SyncCycles + SweepCycles - 1) begin
        check_held_low();
      end
      if (run_cycle % 500 == 499) begin
        $display("gl: %0d cycles after reset checked", run_cycle + 1);
        $fflush();
      end
    end

    // Read the identity and the end of the sweep through the register port
    read_register(RegId, data);
    $display("gl: ID reads 0x%08h, expected 0x%08h", data, IdValue);
    if (data !== IdValue) begin
      errors++;
    end
    read_register(RegStatus, data);
    $display("gl: STATUS reads 0x%08h, expected bit 0 set", data);
    if (data[0] !== 1'b1) begin
      errors++;
    end
    check_known("after the register reads");

    // Report each output checked
    for (int index = 0; index < NumOutputs; index++) begin
      $display("gl: %s %s, unknown in %0d of %0d checked cycles", output_name[index],
               unknown_count[index] == 0 ? "known" : "UNKNOWN", unknown_count[index], checked);
      errors += unknown_count[index];
    end
    if (errors == 0) begin
      $display(
        "gl: passed, %0d control outputs known in every cycle from the second cycle of reset",
        NumOutputs);
    end else begin
      $display("gl: failed with %0d errors", errors);
      $fatal(1, "gl: failed");
    end
    $finish;
  end

endmodule
