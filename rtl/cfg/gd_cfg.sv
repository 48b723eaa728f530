// Configuration unit

`include "gd_assert.svh"

module gd_cfg
  import gd_pkg::*;
  import gd_cfg_pkg::*;
#(
  parameter int unsigned NUM_PORTS  = 4,
  parameter int unsigned NUM_ONUS   = 256,
  parameter int unsigned NUM_ALLOCS = 1024
) (
  input logic clk_i,
  input logic rst_ni,

  input  logic [15:0] s_axil_awaddr_i,
  input  logic        s_axil_awvalid_i,
  output logic        s_axil_awready_o,
  input  logic [31:0] s_axil_wdata_i,
  input  logic [ 3:0] s_axil_wstrb_i,
  input  logic        s_axil_wvalid_i,
  output logic        s_axil_wready_o,
  output logic [ 1:0] s_axil_bresp_o,
  output logic        s_axil_bvalid_o,
  input  logic        s_axil_bready_i,
  input  logic [15:0] s_axil_araddr_i,
  input  logic        s_axil_arvalid_i,
  output logic        s_axil_arready_o,
  output logic [31:0] s_axil_rdata_o,
  output logic [ 1:0] s_axil_rresp_o,
  output logic        s_axil_rvalid_o,
  input  logic        s_axil_rready_i,

  output logic irq_o,

  input  logic init_done_i,
  output logic init_done_o,

  input  frame_evt_t [NUM_PORTS-1:0] frame_evt_i,
  output port_cfg_t  [NUM_PORTS-1:0] port_cfg_o,
  output logic       [NUM_PORTS-1:0] frame_load_o,
  output frame_t                     frame_load_value_o,
  input  frame_t     [NUM_PORTS-1:0] frame_num_i,
  input  logic       [NUM_PORTS-1:0] frame_pending_i,
  input  port_evt_t  [NUM_PORTS-1:0] port_evt_i,
  input  logic       [NUM_PORTS-1:0] sync_locked_i,
  input  period_t    [NUM_PORTS-1:0] sync_period_i,
  input  period_t    [NUM_PORTS-1:0] map_end_i,
  input  period_t    [NUM_PORTS-1:0] min_margin_i,
  output logic       [NUM_PORTS-1:0] min_margin_clear_o,
  input  logic       [          4:0] hint_evt_i,
  input  logic       [NUM_PORTS-1:0] hint_stale_i,
  input  logic       [          1:0] wake_evt_i,

  output pwr_cmd_t    [NUM_PORTS-1:0] pwr_cmd_o,
  output logic        [NUM_PORTS-1:0] pwr_cmd_valid_o,
  output onu_t        [NUM_PORTS-1:0] pwr_sel_o,
  input  pwr_status_t [NUM_PORTS-1:0] pwr_status_i,
  input  logic        [NUM_PORTS-1:0] pwr_status_valid_i,

  output onu_t      [NUM_PORTS-1:0] range_cmd_o,
  output logic      [NUM_PORTS-1:0] range_cmd_valid_o,
  input  logic      [NUM_PORTS-1:0] range_full_i,
  input  logic      [NUM_PORTS-1:0] range_busy_i,
  input  eqd_post_t [NUM_PORTS-1:0] eqd_head_i,
  input  logic      [NUM_PORTS-1:0] eqd_valid_i,
  output logic      [NUM_PORTS-1:0] eqd_pop_o,
  input  logic      [NUM_PORTS-1:0] win_spill_i,
  output logic      [NUM_PORTS-1:0] commit_pending_o,

  output sla_copy_t [NUM_PORTS-1:0] sla_copy_o,
  output logic      [NUM_PORTS-1:0] sla_copy_valid_o,
  input  logic      [NUM_PORTS-1:0] sla_copy_ready_i,
  output onu_copy_t [NUM_PORTS-1:0] onu_copy_o,
  output logic      [NUM_PORTS-1:0] onu_copy_valid_o,
  input  logic      [NUM_PORTS-1:0] onu_copy_ready_i,
  output logic      [NUM_PORTS-1:0] copy_done_o,

  output logic      [NUM_PORTS-1:0] cal_copy_start_o,
  output cal_copy_t [NUM_PORTS-1:0] cal_copy_o,
  output logic      [NUM_PORTS-1:0] cal_copy_valid_o,
  input  logic      [NUM_PORTS-1:0] cal_copy_ready_i,
  output logic      [NUM_PORTS-1:0] cal_copy_done_o,

  // ONUs with a used entry in the active calendar of each port
  output logic [NUM_PORTS-1:0][NUM_ONUS-1:0] cal_onus_o,
  output logic [NUM_PORTS-1:0]               cal_onus_valid_o
);

  localparam int unsigned SlaAddrW = $clog2(NUM_ALLOCS);
  localparam int unsigned OnuAddrW = $clog2(NUM_ONUS);
  localparam int unsigned SlaCountW = $clog2(NUM_ALLOCS + 1);

  // AXI4-Lite slave
  logic        wr_start;
  addr_t       wr_addr;
  data_t       wr_data;
  logic  [3:0] wr_strb;
  logic        wr_done;
  logic        wr_error;
  logic        rd_start;
  addr_t       rd_addr;
  data_t       rd_data;
  logic        rd_error;
  logic        wr_table;
  logic        tbl_busy;

  // Hold a table register write while the last table command still has to store its entry
  assign wr_table = (wr_addr[15:2] == gd_reg_pkg::RegTblSel[15:2]) |
                    (wr_addr[15:2] == gd_reg_pkg::RegTblCmd[15:2]) |
                    (wr_addr[15:4] == gd_reg_pkg::RegTblData0[15:4]);

  // Hold a RANGE_CMD write while its port copies a calendar into use or judges the head of its
  // ranging queue, so that the write is judged with the calendar and the queue of the boundary.
  // Hold it too while an earlier request of the port waits to be queued, so that the queue-full
  // check of the write counts that request.
  logic [NUM_PORTS-1:0] range_hold;
  logic [NUM_PORTS-1:0] range_wait;
  logic                 wr_range_hold;

  always_comb begin
    wr_range_hold = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if ((32'(wr_addr[15:8]) == p + 1) && (wr_addr[7:2] == gd_reg_pkg::OffRangeCmd[7:2]) &&
          (range_hold[p] || range_wait[p])) begin
        wr_range_hold = 1'b1;
      end
    end
  end

  // Hold a PWR_STATE read while its port settles the power states of a snapshot
  logic rd_pwr_hold;

  always_comb begin
    rd_pwr_hold = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if ((32'(rd_addr[15:8]) == p + 1) && (rd_addr[7:2] == gd_reg_pkg::OffPwrState[7:2]) &&
          !pwr_status_valid_i[p]) begin
        rd_pwr_hold = 1'b1;
      end
    end
  end

  gd_cfg_axil u_axil (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .enable_i        (init_done_i),
    .wr_hold_i       ((wr_table & tbl_busy) | wr_range_hold),
    .rd_hold_i       (rd_pwr_hold),
    .s_axil_awaddr_i (s_axil_awaddr_i),
    .s_axil_awvalid_i(s_axil_awvalid_i),
    .s_axil_awready_o(s_axil_awready_o),
    .s_axil_wdata_i  (s_axil_wdata_i),
    .s_axil_wstrb_i  (s_axil_wstrb_i),
    .s_axil_wvalid_i (s_axil_wvalid_i),
    .s_axil_wready_o (s_axil_wready_o),
    .s_axil_bresp_o  (s_axil_bresp_o),
    .s_axil_bvalid_o (s_axil_bvalid_o),
    .s_axil_bready_i (s_axil_bready_i),
    .s_axil_araddr_i (s_axil_araddr_i),
    .s_axil_arvalid_i(s_axil_arvalid_i),
    .s_axil_arready_o(s_axil_arready_o),
    .s_axil_rdata_o  (s_axil_rdata_o),
    .s_axil_rresp_o  (s_axil_rresp_o),
    .s_axil_rvalid_o (s_axil_rvalid_o),
    .s_axil_rready_i (s_axil_rready_i),
    .wr_start_o      (wr_start),
    .wr_addr_o       (wr_addr),
    .wr_data_o       (wr_data),
    .wr_strb_o       (wr_strb),
    .wr_done_i       (wr_done),
    .wr_error_i      (wr_error),
    .rd_start_o      (rd_start),
    .rd_addr_o       (rd_addr),
    .rd_data_i       (rd_data),
    .rd_error_i      (rd_error)
  );

  // Global registers and decode
  logic      [NUM_PORTS-1:0]                port_wr_en;
  logic      [NUM_PORTS-1:0]                port_rd_en;
  logic                                     port_wr_full;
  logic      [          7:0]                port_wr_offset;
  data_t                                    port_wr_data;
  logic      [NUM_PORTS-1:0]                port_wr_error;
  logic      [NUM_PORTS-1:0]                port_check_dirty;
  logic      [          7:0]                port_rd_offset;
  data_t     [NUM_PORTS-1:0]                port_rd_data;
  logic      [NUM_PORTS-1:0]                port_rd_error;
  logic      [NUM_PORTS-1:0][IrqEvents-1:0] irq_event;
  logic      [NUM_PORTS-1:0]                check_current;
  logic                                     tbl_sel_write;
  logic      [ TblWords-1:0]                tbl_data_write;
  data_t                                    tbl_sel;
  tbl_data_t                                tbl_data;
  logic                                     tbl_cmd_start;
  logic                                     tbl_cmd_done;
  logic                                     tbl_cmd_error;

  gd_cfg_regs #(
    .NUM_PORTS (NUM_PORTS),
    .NUM_ONUS  (NUM_ONUS),
    .NUM_ALLOCS(NUM_ALLOCS)
  ) u_regs (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .init_done_i       (init_done_i),
    .wr_start_i        (wr_start),
    .wr_addr_i         (wr_addr),
    .wr_data_i         (wr_data),
    .wr_strb_i         (wr_strb),
    .wr_done_o         (wr_done),
    .wr_error_o        (wr_error),
    .rd_start_i        (rd_start),
    .rd_addr_i         (rd_addr),
    .rd_data_o         (rd_data),
    .rd_error_o        (rd_error),
    .port_wr_en_o      (port_wr_en),
    .port_wr_full_o    (port_wr_full),
    .port_wr_offset_o  (port_wr_offset),
    .port_wr_data_o    (port_wr_data),
    .port_wr_error_i   (port_wr_error),
    .port_check_dirty_i(port_check_dirty),
    .port_rd_en_o      (port_rd_en),
    .port_rd_offset_o  (port_rd_offset),
    .port_rd_data_i    (port_rd_data),
    .port_rd_error_i   (port_rd_error),
    .irq_event_i       (irq_event),
    .hint_evt_i        (hint_evt_i),
    .hint_stale_i      (hint_stale_i),
    .wake_evt_i        (wake_evt_i),
    .check_current_i   (check_current),
    .frame_load_value_o(frame_load_value_o),
    .irq_o             (irq_o),
    .tbl_sel_write_o   (tbl_sel_write),
    .tbl_data_write_o  (tbl_data_write),
    .tbl_sel_i         (tbl_sel),
    .tbl_data_i        (tbl_data),
    .tbl_cmd_start_o   (tbl_cmd_start),
    .tbl_cmd_done_i    (tbl_cmd_done),
    .tbl_cmd_error_i   (tbl_cmd_error)
  );

  // Table command engine
  logic        [               NUM_PORTS-1:0]                tbl_hold;
  logic        [               NUM_PORTS-1:0]                tbl_over;
  table_e                                                    tbl_over_table;
  logic        [               NUM_PORTS-1:0]                tbl_over_cal_valid;
  logic        [               NUM_PORTS-1:0]                tbl_lock;
  logic        [               NUM_PORTS-1:0]                tbl_check_dirty;
  logic        [               NUM_PORTS-1:0]                tbl_check_relevant;
  logic        [               NUM_PORTS-1:0]                cal_any_valid;
  logic        [               NUM_PORTS-1:0]                tbl_sla_req;
  logic                                                      tbl_sla_write;
  logic        [                SlaAddrW-1:0]                tbl_sla_addr;
  sla_entry_t                                                tbl_sla_wdata;
  sla_entry_t  [               NUM_PORTS-1:0]                sla_rdata;
  logic        [               NUM_PORTS-1:0]                tbl_onu_req;
  logic                                                      tbl_onu_write;
  logic        [                OnuAddrW-1:0]                tbl_onu_addr;
  onu_shadow_t                                               tbl_onu_wdata;
  onu_shadow_t [               NUM_PORTS-1:0]                onu_rdata;
  logic        [               NUM_PORTS-1:0]                tbl_cal_write;
  cal_idx_t                                                  tbl_cal_index;
  cal_entry_t                                                tbl_cal_wdata;
  cal_entry_t  [               NUM_PORTS-1:0]                cal_rdata;
  logic        [               NUM_PORTS-1:0]                tbl_count_req;
  logic                                                      tbl_count_write;
  logic        [                OnuAddrW-1:0]                tbl_count_addr;
  logic        [               SlaCountW-1:0]                tbl_count_wdata;
  logic        [               NUM_PORTS-1:0][SlaCountW-1:0] count_rdata;

  logic        [gd_reg_pkg::TblSelIndexW-1:0]                tbl_over_index;

  gd_cfg_tables #(
    .NUM_PORTS (NUM_PORTS),
    .NUM_ONUS  (NUM_ONUS),
    .NUM_ALLOCS(NUM_ALLOCS)
  ) u_tables (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .sel_write_i     (tbl_sel_write),
    .data_write_i    (tbl_data_write),
    .wdata_i         (wr_data),
    .sel_o           (tbl_sel),
    .data_o          (tbl_data),
    .cmd_start_i     (tbl_cmd_start),
    .cmd_done_o      (tbl_cmd_done),
    .cmd_error_o     (tbl_cmd_error),
    .hold_i          (tbl_hold),
    .busy_o          (tbl_busy),
    .lock_o          (tbl_lock),
    .check_dirty_o   (tbl_check_dirty),
    .check_relevant_o(tbl_check_relevant),
    .check_current_i (check_current),
    .cal_any_valid_i (cal_any_valid),
    .over_o          (tbl_over),
    .over_table_o    (tbl_over_table),
    .over_index_o    (tbl_over_index),
    .over_cal_valid_o(tbl_over_cal_valid),
    .sla_req_o       (tbl_sla_req),
    .sla_write_o     (tbl_sla_write),
    .sla_addr_o      (tbl_sla_addr),
    .sla_wdata_o     (tbl_sla_wdata),
    .sla_rdata_i     (sla_rdata),
    .onu_req_o       (tbl_onu_req),
    .onu_write_o     (tbl_onu_write),
    .onu_addr_o      (tbl_onu_addr),
    .onu_wdata_o     (tbl_onu_wdata),
    .onu_rdata_i     (onu_rdata),
    .cal_write_o     (tbl_cal_write),
    .cal_index_o     (tbl_cal_index),
    .cal_wdata_o     (tbl_cal_wdata),
    .cal_rdata_i     (cal_rdata),
    .count_req_o     (tbl_count_req),
    .count_write_o   (tbl_count_write),
    .count_addr_o    (tbl_count_addr),
    .count_wdata_o   (tbl_count_wdata),
    .count_rdata_i   (count_rdata)
  );

  // Calendar region check and calendar copy
  profile_t [NUM_PORTS-1:0][NumProfiles-1:0] shadow_profile;
  logic     [NUM_PORTS-1:0]                  check_cal_read;
  logic     [NUM_PORTS-1:0]                  copy_busy;
  logic     [NUM_PORTS-1:0]                  copy_apply;
  logic     [NUM_PORTS-1:0]                  cal_copy_busy;
  region_t  [NUM_PORTS-1:0]                  region_words;
  logic     [NUM_PORTS-1:0]                  jitter_ok;
  logic     [NUM_PORTS-1:0]                  check_dirty;
  cal_idx_t                                  check_cal_index;
  logic     [NUM_PORTS-1:0]                  check_sla_req;
  logic     [ SlaAddrW-1:0]                  check_sla_addr;
  logic     [NUM_PORTS-1:0]                  check_onu_req;
  logic     [ OnuAddrW-1:0]                  check_onu_addr;
  logic     [NUM_PORTS-1:0]                  check_grant;
  logic     [NUM_PORTS-1:0]                  check_cal_valid;

  assign check_dirty = tbl_check_dirty | port_check_dirty;

  // Count a calendar write that waits for its store as a valid entry of its port
  assign check_cal_valid = cal_any_valid | tbl_over_cal_valid;

  gd_cfg_check #(
    .NUM_PORTS (NUM_PORTS),
    .NUM_ONUS  (NUM_ONUS),
    .NUM_ALLOCS(NUM_ALLOCS)
  ) u_check (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .dirty_i         (check_dirty),
    .current_o       (check_current),
    .region_words_o  (region_words),
    .jitter_ok_o     (jitter_ok),
    .over_i          (tbl_over),
    .over_table_i    (tbl_over_table),
    .over_index_i    (tbl_over_index),
    .over_sla_i      (tbl_sla_wdata),
    .over_onu_i      (tbl_onu_wdata),
    .over_cal_i      (tbl_cal_wdata),
    .profile_i       (shadow_profile),
    .cal_any_valid_i (check_cal_valid),
    .cal_read_o      (check_cal_read),
    .cal_index_o     (check_cal_index),
    .cal_entry_i     (cal_rdata),
    .sla_req_o       (check_sla_req),
    .sla_addr_o      (check_sla_addr),
    .onu_req_o       (check_onu_req),
    .onu_addr_o      (check_onu_addr),
    .grant_i         (check_grant),
    .sla_rdata_i     (sla_rdata),
    .onu_rdata_i     (onu_rdata),
    .copy_req_i      (copy_apply),
    .copy_hold_i     (copy_busy),
    .copy_busy_o     (cal_copy_busy),
    .cal_copy_o      (cal_copy_o),
    .cal_copy_valid_o(cal_copy_valid_o),
    .cal_copy_ready_i(cal_copy_ready_i),
    .cal_copy_done_o (cal_copy_done_o)
  );

  // Ports
  logic [NUM_PORTS-1:0] init_done;
  logic [NUM_PORTS-1:0] cal_init_done;
  logic [NUM_PORTS-1:0] count_init_done;
  logic [NUM_PORTS-1:0] copy_start;
  onu_t [NUM_PORTS-1:0] port_range_cmd;
  logic [NUM_PORTS-1:0] port_range_valid;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    localparam int unsigned DoneOwedW = 2;

    logic                 check_stale;
    logic                 frame_evt_unused;
    logic                 copy_running;
    logic [DoneOwedW-1:0] done_owed_q;
    logic                 done_last_q;
    logic                 range_wait_q;
    onu_t                 range_onu_q;

    // Hold table commands from the boundary until both copies have ended
    assign tbl_hold[p] = frame_evt_i[p].boundary | copy_start[p] | copy_busy[p] | cal_copy_busy[p];

    // Hold ranging requests from the boundary until the calendar copy and the placement have ended
    assign range_hold[p] = frame_evt_i[p].boundary | copy_start[p] | cal_copy_busy[p] |
                           range_busy_i[p];

    // Owe every boundary one done pulse, and send the pulses one at a time once no copy of the
    // port runs. A boundary that comes during a copy gets its pulse after that copy, so the
    // pulses keep the order of the boundaries.
    assign copy_running = copy_apply[p] | copy_busy[p] | cal_copy_busy[p];
    assign copy_done_o[p] = (done_owed_q != '0) & ~copy_running & ~done_last_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        done_owed_q <= '0;
        done_last_q <= 1'b0;
      end else begin
        done_owed_q <= done_owed_q + DoneOwedW'(copy_start[p]) - DoneOwedW'(copy_done_o[p]);
        done_last_q <= copy_done_o[p];
      end
    end

    `GD_ASSERT(a_done_is_pulse, copy_done_o[p] |=> !copy_done_o[p], clk_i, rst_ni)
    `GD_ASSERT(a_done_after_copies, copy_done_o[p] |-> !(copy_busy[p] || cal_copy_busy[p]), clk_i,
               rst_ni)
    `GD_ASSERT(a_done_owed_room, copy_start[p] && !copy_done_o[p] |-> done_owed_q != '1, clk_i,
               rst_ni)

    // Queue a ranging request in its response cycle. A request answered while the port holds
    // RANGE_CMD writes waits in its register until the hold ends, so that it is not judged at
    // the boundary of that cycle.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        range_wait_q <= 1'b0;
        range_onu_q  <= '0;
      end else if (port_range_valid[p]) begin
        range_wait_q <= 1'b1;
        range_onu_q  <= port_range_cmd[p];
      end else if (!range_hold[p]) begin
        range_wait_q <= 1'b0;
      end
    end

    assign range_wait[p] = range_wait_q;
    assign range_cmd_o[p] = range_onu_q;
    assign range_cmd_valid_o[p] = range_wait_q & ~range_hold[p];

    assign cal_copy_start_o[p] = copy_apply[p];
    assign check_stale = ~check_current[p] | tbl_check_relevant[p];

    assign frame_evt_unused = ^{frame_evt_i[p].frame_start, frame_evt_i[p].snapshot,
                                frame_evt_i[p].deadline, frame_evt_i[p].map_frame,
                                frame_evt_i[p].epoch, frame_evt_i[p].cycle_count};

    gd_cfg_port #(
      .NUM_ONUS(NUM_ONUS)
    ) u_port (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .wr_en_i           (port_wr_en[p]),
      .wr_full_i         (port_wr_full),
      .wr_offset_i       (port_wr_offset),
      .wr_data_i         (port_wr_data),
      .wr_error_o        (port_wr_error[p]),
      .check_dirty_o     (port_check_dirty[p]),
      .rd_en_i           (port_rd_en[p]),
      .rd_offset_i       (port_rd_offset),
      .rd_data_o         (port_rd_data[p]),
      .rd_error_o        (port_rd_error[p]),
      .boundary_i        (frame_evt_i[p].boundary),
      .port_cfg_o        (port_cfg_o[p]),
      .frame_load_o      (frame_load_o[p]),
      .frame_num_i       (frame_num_i[p]),
      .frame_pending_i   (frame_pending_i[p]),
      .port_evt_i        (port_evt_i[p]),
      .sync_locked_i     (sync_locked_i[p]),
      .sync_period_i     (sync_period_i[p]),
      .map_end_i         (map_end_i[p]),
      .min_margin_i      (min_margin_i[p]),
      .min_margin_clear_o(min_margin_clear_o[p]),
      .irq_event_o       (irq_event[p]),
      .pwr_cmd_o         (pwr_cmd_o[p]),
      .pwr_cmd_valid_o   (pwr_cmd_valid_o[p]),
      .pwr_sel_o         (pwr_sel_o[p]),
      .pwr_status_i      (pwr_status_i[p]),
      .range_cmd_o       (port_range_cmd[p]),
      .range_cmd_valid_o (port_range_valid[p]),
      .range_full_i      (range_full_i[p]),
      .eqd_head_i        (eqd_head_i[p]),
      .eqd_valid_i       (eqd_valid_i[p]),
      .eqd_pop_o         (eqd_pop_o[p]),
      .win_spill_i       (win_spill_i[p]),
      .commit_pending_o  (commit_pending_o[p]),
      .shadow_profile_o  (shadow_profile[p]),
      .cal_any_valid_i   (check_cal_valid[p]),
      .cal_onus_i        (cal_onus_o[p]),
      .check_stale_i     (check_stale),
      .region_words_i    (region_words[p]),
      .jitter_ok_i       (jitter_ok[p]),
      .copy_busy_i       (copy_busy[p] | cal_copy_busy[p]),
      .copy_start_o      (copy_start[p]),
      .copy_apply_o      (copy_apply[p])
    );

    gd_cfg_cal u_cal (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .init_done_o  (cal_init_done[p]),
      .write_i      (tbl_cal_write[p]),
      .write_index_i(tbl_cal_index),
      .write_entry_i(tbl_cal_wdata),
      .check_read_i (check_cal_read[p]),
      .check_index_i(check_cal_index),
      .table_index_i(tbl_cal_index),
      .entry_o      (cal_rdata[p]),
      .any_valid_o  (cal_any_valid[p])
    );

    gd_cfg_count #(
      .NUM_ONUS  (NUM_ONUS),
      .NUM_ALLOCS(NUM_ALLOCS)
    ) u_count (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .init_done_o(count_init_done[p]),
      .req_i      (tbl_count_req[p]),
      .write_i    (tbl_count_write),
      .addr_i     (tbl_count_addr),
      .wdata_i    (tbl_count_wdata),
      .rdata_o    (count_rdata[p])
    );

    gd_cfg_onus #(
      .NUM_ONUS(NUM_ONUS)
    ) u_onus (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .copy_start_i(copy_apply[p]),
      .copy_beat_i (cal_copy_o[p]),
      .copy_take_i (cal_copy_valid_o[p] & cal_copy_ready_i[p]),
      .copy_done_i (cal_copy_done_o[p]),
      .onus_o      (cal_onus_o[p]),
      .valid_o     (cal_onus_valid_o[p])
    );

    gd_cfg_shadow #(
      .NUM_ONUS  (NUM_ONUS),
      .NUM_ALLOCS(NUM_ALLOCS)
    ) u_shadow (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .init_done_o     (init_done[p]),
      .tbl_sla_req_i   (tbl_sla_req[p]),
      .tbl_sla_write_i (tbl_sla_write),
      .tbl_sla_addr_i  (tbl_sla_addr),
      .tbl_sla_wdata_i (tbl_sla_wdata),
      .tbl_onu_req_i   (tbl_onu_req[p]),
      .tbl_onu_write_i (tbl_onu_write),
      .tbl_onu_addr_i  (tbl_onu_addr),
      .tbl_onu_wdata_i (tbl_onu_wdata),
      .tbl_lock_i      (tbl_lock[p]),
      .sla_rdata_o     (sla_rdata[p]),
      .onu_rdata_o     (onu_rdata[p]),
      .check_sla_req_i (check_sla_req[p]),
      .check_sla_addr_i(check_sla_addr),
      .check_onu_req_i (check_onu_req[p]),
      .check_onu_addr_i(check_onu_addr),
      .check_grant_o   (check_grant[p]),
      .copy_start_i    (copy_start[p]),
      .copy_apply_i    (copy_apply[p]),
      .copy_busy_o     (copy_busy[p]),
      .sla_copy_o      (sla_copy_o[p]),
      .sla_copy_valid_o(sla_copy_valid_o[p]),
      .sla_copy_ready_i(sla_copy_ready_i[p]),
      .onu_copy_o      (onu_copy_o[p]),
      .onu_copy_valid_o(onu_copy_valid_o[p]),
      .onu_copy_ready_i(onu_copy_ready_i[p])
    );
  end

  assign init_done_o = (&init_done) & (&cal_init_done) & (&count_init_done);

  // Unit checks
  `GD_ASSERT_PARAM(a_ports_param, NUM_PORTS >= 1 && NUM_PORTS <= MaxPorts)
  `GD_ASSERT_PARAM(a_onus_param,
                   NUM_ONUS >= 4 && NUM_ONUS <= MaxOnus && (NUM_ONUS & (NUM_ONUS - 1)) == 0)
  `GD_ASSERT_PARAM(
    a_allocs_param,
    NUM_ALLOCS >= 8 && NUM_ALLOCS <= MaxAllocs && (NUM_ALLOCS & (NUM_ALLOCS - 1)) == 0)
  `GD_ASSERT(a_init_before_access, !init_done_o |-> !init_done_i, clk_i, rst_ni)
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_range_checks
    `GD_ASSERT(a_range_judged_after_copy,
               port_wr_en[p] && (port_wr_offset == gd_reg_pkg::OffRangeCmd) |-> cal_onus_valid_o[p],
               clk_i, rst_ni)
    `GD_ASSERT(a_range_judged_after_place,
               port_wr_en[p] && (port_wr_offset == gd_reg_pkg::OffRangeCmd) |-> !range_busy_i[p],
               clk_i, rst_ni)
    `GD_ASSERT(a_range_judged_alone,
               port_wr_en[p] && (port_wr_offset == gd_reg_pkg::OffRangeCmd) |-> !range_wait[p],
               clk_i, rst_ni)
    `GD_ASSERT(a_range_queued_after_hold, range_cmd_valid_o[p] |-> !range_hold[p], clk_i, rst_ni)
    `GD_ASSERT(a_range_queued_in_response,
               port_range_valid[p] |=> s_axil_bvalid_o && (range_cmd_valid_o[p] || range_hold[p]),
               clk_i, rst_ni)
  end

  // Profile checks
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_profile_checks
    logic profile_write;

    assign profile_write = port_wr_en[p] && port_wr_full && !port_wr_error[p] &&
                           (port_wr_offset inside {gd_reg_pkg::OffProfile0, gd_reg_pkg::OffProfile1,
                                                   gd_reg_pkg::OffProfile2});

    `GD_ASSERT(a_profile_dirty_with_calendar,
               profile_write && check_cal_valid[p] |-> check_dirty[p], clk_i, rst_ni)
  end

  `GD_ASSERT_KNOWN(a_boundary_known, frame_evt_i, clk_i, rst_ni)
  `GD_ASSERT_KNOWN(a_copy_ready_known, {sla_copy_ready_i, onu_copy_ready_i, cal_copy_ready_i},
                   clk_i, rst_ni)

endmodule
