// Shadow tables and commit copy of one port

`include "gd_assert.svh"

module gd_cfg_shadow
  import gd_pkg::*;
  import gd_cfg_pkg::*;
#(
  parameter  int unsigned NUM_ONUS   = 256,
  parameter  int unsigned NUM_ALLOCS = 1024,
  localparam int unsigned SlaAddrW   = $clog2(NUM_ALLOCS),
  localparam int unsigned OnuAddrW   = $clog2(NUM_ONUS)
) (
  input  logic clk_i,
  input  logic rst_ni,
  output logic init_done_o,

  input  logic                       tbl_sla_req_i,
  input  logic                       tbl_sla_write_i,
  input  logic        [SlaAddrW-1:0] tbl_sla_addr_i,
  input  sla_entry_t                 tbl_sla_wdata_i,
  input  logic                       tbl_onu_req_i,
  input  logic                       tbl_onu_write_i,
  input  logic        [OnuAddrW-1:0] tbl_onu_addr_i,
  input  onu_shadow_t                tbl_onu_wdata_i,
  input  logic                       tbl_lock_i,
  output sla_entry_t                 sla_rdata_o,
  output onu_shadow_t                onu_rdata_o,

  input  logic                check_sla_req_i,
  input  logic [SlaAddrW-1:0] check_sla_addr_i,
  input  logic                check_onu_req_i,
  input  logic [OnuAddrW-1:0] check_onu_addr_i,
  output logic                check_grant_o,

  input  logic      copy_start_i,
  input  logic      copy_apply_i,
  output logic      copy_busy_o,
  output sla_copy_t sla_copy_o,
  output logic      sla_copy_valid_o,
  input  logic      sla_copy_ready_i,
  output onu_copy_t onu_copy_o,
  output logic      onu_copy_valid_o,
  input  logic      onu_copy_ready_i
);

  localparam int unsigned InitCount = (NUM_ALLOCS > NUM_ONUS) ? NUM_ALLOCS : NUM_ONUS;
  localparam int unsigned InitW = $clog2(InitCount);
  localparam int unsigned SlaEntryW = $bits(sla_entry_t);
  localparam int unsigned OnuShadowW = $bits(onu_shadow_t);
  localparam int unsigned SlaCopyW = $bits(sla_copy_t);
  localparam int unsigned OnuCopyW = $bits(onu_copy_t);
  localparam int unsigned CopyDepth = 4;
  localparam int unsigned CopyCountW = $clog2(CopyDepth + 1);

  // Initialization sweep
  logic             init_active_q;
  logic [InitW-1:0] init_index_q;
  logic             init_sla;
  logic             init_onu;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_active_q <= 1'b1;
      init_index_q  <= '0;
    end else if (init_active_q) begin
      init_index_q <= init_index_q + 1'b1;
      if (init_index_q == InitW'(InitCount - 1)) begin
        init_active_q <= 1'b0;
      end
    end
  end

  assign init_sla    = init_active_q & (32'(init_index_q) < NUM_ALLOCS);
  assign init_onu    = init_active_q & (32'(init_index_q) < NUM_ONUS);
  assign init_done_o = ~init_active_q;

  // Copy control
  copy_state_e                  copy_state_q;
  logic                         walk_start;
  logic                         copy_drained;

  logic                         sla_walk_busy;
  logic                         sla_walk_valid;
  logic                         sla_walk_ready;
  logic        [  SlaAddrW-1:0] sla_walk_index;
  logic                         sla_issue;
  logic                         sla_land_q;
  logic        [  SlaAddrW-1:0] sla_land_index_q;
  sla_entry_t                   sla_land_entry;
  sla_copy_t                    sla_land_beat;
  logic        [CopyCountW-1:0] sla_fifo_count;
  logic                         sla_fifo_ready;

  logic                         onu_walk_busy;
  logic                         onu_walk_valid;
  logic                         onu_walk_ready;
  logic        [  OnuAddrW-1:0] onu_walk_index;
  logic                         onu_issue;
  logic                         onu_land_q;
  logic        [  OnuAddrW-1:0] onu_land_index_q;
  onu_copy_t                    onu_land_beat;
  logic        [CopyCountW-1:0] onu_fifo_count;
  logic                         onu_fifo_ready;

  assign walk_start = (copy_state_q == CopyWait) & ~tbl_lock_i;
  assign copy_drained = ~sla_walk_busy & ~onu_walk_busy & ~sla_land_q & ~onu_land_q &
                        (sla_fifo_count == '0) & (onu_fifo_count == '0);

  // Wait for a running table command, then walk the marks
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_state_q <= CopyIdle;
    end else begin
      unique case (copy_state_q)
        CopyIdle: begin
          if (copy_start_i && copy_apply_i) begin
            copy_state_q <= CopyWait;
          end
        end
        CopyWait: begin
          if (walk_start) begin
            copy_state_q <= CopyRun;
          end
        end
        CopyRun: begin
          if (copy_drained) begin
            copy_state_q <= CopyIdle;
          end
        end
        default: copy_state_q <= CopyIdle;
      endcase
    end
  end

  assign copy_busy_o = (copy_state_q != CopyIdle);

  // SLA marks and copy lane
  gd_cfg_marks #(
    .ENTRIES(NUM_ALLOCS)
  ) u_sla_marks (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .set_i      (tbl_sla_req_i & tbl_sla_write_i),
    .set_index_i(tbl_sla_addr_i),
    .start_i    (walk_start),
    .busy_o     (sla_walk_busy),
    .out_valid_o(sla_walk_valid),
    .out_ready_i(sla_walk_ready),
    .out_index_o(sla_walk_index)
  );

  // Issue a read only when the copy FIFO has room for everything in flight
  assign sla_issue      = sla_walk_valid & (32'(sla_fifo_count) + 32'(sla_land_q) < CopyDepth);
  assign sla_walk_ready = sla_issue;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sla_land_q <= 1'b0;
    end else begin
      sla_land_q <= sla_issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sla_issue) begin
      sla_land_index_q <= sla_walk_index;
    end
  end

  assign sla_land_entry      = sla_rdata_o;
  assign sla_land_beat.index = alloc_idx_t'(sla_land_index_q);
  assign sla_land_beat.sla   = sla_land_entry;

  gd_recip_rom u_recip_rom (
    .weight_i(sla_land_entry.weight),
    .recip_o (sla_land_beat.recip)
  );

  gd_fifo #(
    .WIDTH(SlaCopyW),
    .DEPTH(CopyDepth)
  ) u_sla_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (sla_land_q),
    .in_ready_o (sla_fifo_ready),
    .in_data_i  (sla_land_beat),
    .out_valid_o(sla_copy_valid_o),
    .out_ready_i(sla_copy_ready_i),
    .out_data_o (sla_copy_o),
    .count_o    (sla_fifo_count)
  );

  // ONU marks and copy lane
  gd_cfg_marks #(
    .ENTRIES(NUM_ONUS)
  ) u_onu_marks (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .set_i      (tbl_onu_req_i & tbl_onu_write_i),
    .set_index_i(tbl_onu_addr_i),
    .start_i    (walk_start),
    .busy_o     (onu_walk_busy),
    .out_valid_o(onu_walk_valid),
    .out_ready_i(onu_walk_ready),
    .out_index_o(onu_walk_index)
  );

  assign onu_issue      = onu_walk_valid & (32'(onu_fifo_count) + 32'(onu_land_q) < CopyDepth);
  assign onu_walk_ready = onu_issue;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      onu_land_q <= 1'b0;
    end else begin
      onu_land_q <= onu_issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (onu_issue) begin
      onu_land_index_q <= onu_walk_index;
    end
  end

  assign onu_land_beat.onu   = onu_t'(onu_land_index_q);
  assign onu_land_beat.entry = onu_rdata_o.entry;

  gd_fifo #(
    .WIDTH(OnuCopyW),
    .DEPTH(CopyDepth)
  ) u_onu_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (onu_land_q),
    .in_ready_o (onu_fifo_ready),
    .in_data_i  (onu_land_beat),
    .out_valid_o(onu_copy_valid_o),
    .out_ready_i(onu_copy_ready_i),
    .out_data_o (onu_copy_o),
    .count_o    (onu_fifo_count)
  );

  // Share each RAM in the order sweep, copy, table command and region check
  logic                       sla_req;
  logic                       sla_write;
  logic        [SlaAddrW-1:0] sla_addr;
  sla_entry_t                 sla_wdata;
  logic                       onu_req;
  logic                       onu_write;
  logic        [OnuAddrW-1:0] onu_addr;
  onu_shadow_t                onu_wdata;

  always_comb begin
    sla_req   = 1'b0;
    sla_write = 1'b0;
    sla_addr  = '0;
    sla_wdata = '0;
    if (init_active_q) begin
      sla_req   = init_sla;
      sla_write = 1'b1;
      sla_addr  = SlaAddrW'(init_index_q);
    end else if (sla_issue) begin
      sla_req  = 1'b1;
      sla_addr = sla_walk_index;
    end else if (tbl_sla_req_i) begin
      sla_req   = 1'b1;
      sla_write = tbl_sla_write_i;
      sla_addr  = tbl_sla_addr_i;
      sla_wdata = tbl_sla_wdata_i;
    end else if (check_sla_req_i) begin
      sla_req  = 1'b1;
      sla_addr = check_sla_addr_i;
    end
  end

  always_comb begin
    onu_req   = 1'b0;
    onu_write = 1'b0;
    onu_addr  = '0;
    onu_wdata = '0;
    if (init_active_q) begin
      onu_req   = init_onu;
      onu_write = 1'b1;
      onu_addr  = OnuAddrW'(init_index_q);
    end else if (onu_issue) begin
      onu_req  = 1'b1;
      onu_addr = onu_walk_index;
    end else if (tbl_onu_req_i) begin
      onu_req   = 1'b1;
      onu_write = tbl_onu_write_i;
      onu_addr  = tbl_onu_addr_i;
      onu_wdata = tbl_onu_wdata_i;
    end else if (check_onu_req_i) begin
      onu_req  = 1'b1;
      onu_addr = check_onu_addr_i;
    end
  end

  assign check_grant_o = ~init_active_q & (copy_state_q == CopyIdle) & ~tbl_lock_i &
                         ~tbl_sla_req_i & ~tbl_onu_req_i;

  gd_ram_1rw #(
    .DEPTH(NUM_ALLOCS),
    .WIDTH(SlaEntryW)
  ) u_sla_ram (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .req_i  (sla_req),
    .write_i(sla_write),
    .addr_i (sla_addr),
    .wdata_i(sla_wdata),
    .rdata_o(sla_rdata_o)
  );

  gd_ram_1rw #(
    .DEPTH(NUM_ONUS),
    .WIDTH(OnuShadowW)
  ) u_onu_ram (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .req_i  (onu_req),
    .write_i(onu_write),
    .addr_i (onu_addr),
    .wdata_i(onu_wdata),
    .rdata_o(onu_rdata_o)
  );

  // Copy stream checks
  `GD_ASSERT_STABLE_HS(a_sla_copy_stable, sla_copy_valid_o, sla_copy_ready_i, sla_copy_o, clk_i,
                       rst_ni)
  `GD_ASSERT_STABLE_HS(a_onu_copy_stable, onu_copy_valid_o, onu_copy_ready_i, onu_copy_o, clk_i,
                       rst_ni)
  `GD_ASSERT(a_sla_fifo_room, sla_land_q |-> sla_fifo_ready, clk_i, rst_ni)
  `GD_ASSERT(a_onu_fifo_room, onu_land_q |-> onu_fifo_ready, clk_i, rst_ni)
  `GD_ASSERT(a_copy_only_in_run,
             (sla_copy_valid_o || onu_copy_valid_o) |-> (copy_state_q == CopyRun), clk_i, rst_ni)

  // Access checks
  `GD_ASSERT(a_no_copy_in_init, init_active_q |-> (copy_state_q != CopyRun), clk_i, rst_ni)
  `GD_ASSERT(a_table_not_in_copy,
             (tbl_sla_req_i || tbl_onu_req_i) |-> (copy_state_q != CopyRun && !init_active_q),
             clk_i, rst_ni)
  `GD_ASSERT(a_walk_in_run, (sla_walk_valid || onu_walk_valid) |-> (copy_state_q == CopyRun),
             clk_i, rst_ni)
  `GD_ASSERT(a_apply_when_idle, (copy_start_i && copy_apply_i) |-> (copy_state_q == CopyIdle),
             clk_i, rst_ni)

endmodule
