// Gerygone-DBA top level

`include "gd_assert.svh"

module gd_top
  import gd_pkg::*;
#(
  parameter int unsigned NUM_PORTS  = 4,
  parameter int unsigned NUM_ONUS   = 256,
  parameter int unsigned NUM_ALLOCS = 1024,
  parameter int unsigned EPOCH_BITS = EpochW
) (
  input logic clk_i,
  input logic rst_ni,

  input  logic [15:0] s_axil_awaddr_i,
  input  logic [ 2:0] s_axil_awprot_i,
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
  input  logic [ 2:0] s_axil_arprot_i,
  input  logic        s_axil_arvalid_i,
  output logic        s_axil_arready_o,
  output logic [31:0] s_axil_rdata_o,
  output logic [ 1:0] s_axil_rresp_o,
  output logic        s_axil_rvalid_o,
  input  logic        s_axil_rready_i,

  output logic irq_o,

  input logic [NUM_PORTS-1:0] frame_sync_i,

  input  logic [NUM_PORTS-1:0][63:0] rpt_tdata_i,
  input  logic [NUM_PORTS-1:0]       rpt_tvalid_i,
  output logic [NUM_PORTS-1:0]       rpt_tready_o,

  output logic [NUM_PORTS-1:0][63:0] gnt_tdata_o,
  output logic [NUM_PORTS-1:0]       gnt_tvalid_o,
  input  logic [NUM_PORTS-1:0]       gnt_tready_i,
  output logic [NUM_PORTS-1:0]       gnt_tlast_o,

  input  logic [63:0] hint_tdata_i,
  input  logic        hint_tvalid_i,
  output logic        hint_tready_o,

  input  logic [63:0] wake_tdata_i,
  input  logic        wake_tvalid_i,
  output logic        wake_tready_o
);

  // Reset release
  logic rst_sync_n;

  gd_rst_sync u_rst_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .rst_no(rst_sync_n)
  );

  // Configuration to ports
  port_cfg_t    [NUM_PORTS-1:0]                 port_cfg;
  logic         [NUM_PORTS-1:0]                 frame_load;
  frame_t                                       frame_load_value;
  frame_t       [NUM_PORTS-1:0]                 frame_num;
  logic         [NUM_PORTS-1:0]                 init_done_est;
  logic         [NUM_PORTS-1:0]                 init_done_cal;
  logic         [NUM_PORTS-1:0]                 init_done_qwin;
  logic                                         init_done_cfg;
  logic                                         init_done;

  // Per-port status to configuration
  port_evt_t    [NUM_PORTS-1:0]                 evt_rpt;
  port_evt_t    [NUM_PORTS-1:0]                 evt_est;
  port_evt_t    [NUM_PORTS-1:0]                 evt_alloc;
  port_evt_t    [NUM_PORTS-1:0]                 evt_burst;
  port_evt_t    [NUM_PORTS-1:0]                 evt_out;
  port_evt_t    [NUM_PORTS-1:0]                 evt_qwin;
  port_evt_t    [NUM_PORTS-1:0]                 port_evt;
  logic         [NUM_PORTS-1:0]                 sync_locked;
  period_t      [NUM_PORTS-1:0]                 sync_period;
  period_t      [NUM_PORTS-1:0]                 map_end;
  period_t      [NUM_PORTS-1:0]                 min_margin;
  logic         [NUM_PORTS-1:0]                 min_margin_clear;

  // Frame events
  frame_evt_t   [NUM_PORTS-1:0]                 frame_evt;
  frame_evt_t   [NUM_PORTS-1:0]                 job_evt;
  logic         [NUM_PORTS-1:0]                 job_open;
  logic         [NUM_PORTS-1:0]                 cycle_skipped;
  logic         [NUM_PORTS-1:0]                 late_check;
  logic         [NUM_PORTS-1:0]                 job_late;
  logic         [NUM_PORTS-1:0]                 job_wait;
  logic         [NUM_PORTS-1:0]                 out_job_wait;

  // Commit copies
  sla_copy_t    [NUM_PORTS-1:0]                 sla_copy;
  logic         [NUM_PORTS-1:0]                 sla_copy_valid;
  logic         [NUM_PORTS-1:0]                 sla_copy_ready;
  onu_copy_t    [NUM_PORTS-1:0]                 onu_copy;
  logic         [NUM_PORTS-1:0]                 onu_copy_valid;
  logic         [NUM_PORTS-1:0]                 onu_copy_ready;
  logic         [NUM_PORTS-1:0]                 copy_done;
  logic         [NUM_PORTS-1:0]                 cal_copy_start;
  cal_copy_t    [NUM_PORTS-1:0]                 cal_copy;
  logic         [NUM_PORTS-1:0]                 cal_copy_valid;
  logic         [NUM_PORTS-1:0]                 cal_copy_ready;
  logic         [NUM_PORTS-1:0]                 cal_copy_done;

  // Calendar to estimation, allocator, burst builder and hint intake
  logic         [NUM_PORTS-1:0]                 gen_req_valid;
  alloc_idx_t   [NUM_PORTS-1:0]                 gen_req_index;
  logic         [NUM_PORTS-1:0]                 gen_req_ready;
  logic         [NUM_PORTS-1:0]                 gen_rsp_valid;
  gen_t         [NUM_PORTS-1:0]                 gen_rsp_gen;
  logic         [NUM_PORTS-1:0]                 dyn_ready;
  logic         [NUM_PORTS-1:0]                 gather_ready_est;
  cal_grant_t   [NUM_PORTS-1:0]                 cal_grant;
  logic         [NUM_PORTS-1:0]                 cal_grant_valid;
  logic         [NUM_PORTS-1:0]                 cal_grant_ready;
  cal_ll_t      [NUM_PORTS-1:0][CalEntries-1:0] ll_view;
  logic         [NUM_PORTS-1:0]                 cal_copy_busy;
  logic         [NUM_PORTS-1:0]                 hint_stale;
  hint_write_t  [NUM_PORTS-1:0]                 hint_write;
  logic         [NUM_PORTS-1:0]                 hint_write_valid;
  dyn_starts_t  [NUM_PORTS-1:0]                 cal_start;
  logic         [NUM_PORTS-1:0]                 cal_ready;
  cal_due_t     [NUM_PORTS-1:0]                 cal_due;

  // Ingest to estimation
  est_rec_t     [NUM_PORTS-1:0]                 est_rec;
  logic         [NUM_PORTS-1:0]                 est_rec_valid;
  logic         [NUM_PORTS-1:0]                 est_rec_ready;

  // Estimation to allocator
  logic         [NUM_PORTS-1:0]                 gather_ready;
  logic         [NUM_PORTS-1:0]                 gather_start;
  gather_item_t [NUM_PORTS-1:0][           1:0] gather_item;
  logic         [NUM_PORTS-1:0][           1:0] gather_item_valid;
  logic         [NUM_PORTS-1:0][           1:0] gather_item_ready;
  logic         [NUM_PORTS-1:0][           1:0] gather_done;

  // Allocator to burst builder
  grant_rec_t   [NUM_PORTS-1:0][           1:0] grant_rec;
  logic         [NUM_PORTS-1:0][           1:0] grant_rec_valid;
  logic         [NUM_PORTS-1:0]                 grant_rec_ready;
  logic         [NUM_PORTS-1:0]                 grant_job_last;
  job_summary_t [NUM_PORTS-1:0]                 grant_summary;

  // Burst builder to estimation
  hist_wb_t     [NUM_PORTS-1:0]                 hist_wb;
  logic         [NUM_PORTS-1:0]                 hist_wb_valid;
  logic         [NUM_PORTS-1:0]                 hist_wb_ready;
  logic         [NUM_PORTS-1:0]                 wb_done;
  frame_t       [NUM_PORTS-1:0]                 wb_done_frame;

  // Region starts of the frames of a cycle
  dyn_starts_t  [NUM_PORTS-1:0]                 plan_start;
  logic         [NUM_PORTS-1:0]                 plan_ready;
  dyn_starts_t  [NUM_PORTS-1:0]                 rep_end;
  logic         [NUM_PORTS-1:0]                 rep_ready;
  dyn_starts_t  [NUM_PORTS-1:0]                 rep_start;
  dyn_starts_t  [NUM_PORTS-1:0]                 dyn_start;

  // Windows and ranging
  win_plan_t    [NUM_PORTS-1:0]                 win_plan;
  logic         [NUM_PORTS-1:0]                 place_done;
  logic         [NUM_PORTS-1:0]                 win_spill;
  logic         [NUM_PORTS-1:0]                 ranged;
  onu_t         [NUM_PORTS-1:0]                 ranged_onu;
  rng_mark_t    [NUM_PORTS-1:0]                 rng_mark;
  logic         [NUM_PORTS-1:0]                 rng_mark_valid;
  logic         [NUM_PORTS-1:0]                 commit_pending;
  logic         [NUM_PORTS-1:0]                 frame_pending;
  onu_t         [NUM_PORTS-1:0]                 range_cmd;
  logic         [NUM_PORTS-1:0]                 range_cmd_valid;
  logic         [NUM_PORTS-1:0]                 range_full;
  logic         [NUM_PORTS-1:0]                 range_busy;
  logic         [NUM_PORTS-1:0][  NUM_ONUS-1:0] cal_onus;
  logic         [NUM_PORTS-1:0]                 cal_onus_valid;
  eqd_post_t    [NUM_PORTS-1:0]                 eqd_head;
  logic         [NUM_PORTS-1:0]                 eqd_valid;
  logic         [NUM_PORTS-1:0]                 eqd_pop;
  rng_result_t  [NUM_PORTS-1:0]                 rng;
  logic         [NUM_PORTS-1:0]                 rng_valid;
  logic         [NUM_PORTS-1:0]                 rng_ready;

  // Power states
  pwr_cmd_t     [NUM_PORTS-1:0]                 pwr_cmd;
  logic         [NUM_PORTS-1:0]                 pwr_cmd_valid;
  onu_t         [NUM_PORTS-1:0]                 pwr_sel;
  pwr_status_t  [NUM_PORTS-1:0]                 pwr_status;
  logic         [NUM_PORTS-1:0]                 pwr_status_valid;
  wake_req_t                                    wake_req;
  logic         [NUM_PORTS-1:0]                 wake_req_valid;
  logic         [NUM_PORTS-1:0]                 wake_drop;
  logic         [NUM_PORTS-1:0][  NUM_ONUS-1:0] onu_awake;
  frame_tag_t   [NUM_PORTS-1:0]                 onu_awake_tag;
  logic         [NUM_PORTS-1:0][  NUM_ONUS-1:0] onu_gather;
  logic         [NUM_PORTS-1:0]                 pwr_frame_ready;
  logic         [NUM_PORTS-1:0][  NUM_ONUS-1:0] onu_burst;
  logic         [NUM_PORTS-1:0]                 onu_burst_valid;
  rep_grant_t   [NUM_PORTS-1:0]                 rep_grant;
  logic         [NUM_PORTS-1:0]                 rep_grant_valid;
  logic         [NUM_PORTS-1:0]                 rep_grant_ready;
  hist_trim_t   [NUM_PORTS-1:0]                 hist_trim;
  logic         [NUM_PORTS-1:0]                 hist_trim_valid;
  logic         [NUM_PORTS-1:0]                 hist_trim_ready;
  alloc_idx_t   [NUM_PORTS-1:0]                 pwr_gen_req_index;
  logic         [NUM_PORTS-1:0]                 pwr_gen_req_valid;
  logic         [NUM_PORTS-1:0]                 pwr_gen_req_ready;
  gen_t         [NUM_PORTS-1:0]                 pwr_gen_rsp_gen;
  logic         [NUM_PORTS-1:0]                 pwr_gen_rsp_valid;

  // Burst builder to output
  logic         [NUM_PORTS-1:0][          63:0] map_tdata;
  logic         [NUM_PORTS-1:0]                 map_tvalid;
  logic         [NUM_PORTS-1:0]                 map_tready;
  logic         [NUM_PORTS-1:0]                 map_tlast;

  // Hint intake state
  logic         [NUM_PORTS-1:0]                 port_on;
  logic         [          4:0]                 hint_evt;
  logic         [          1:0]                 wake_evt;

  assign init_done = init_done_cfg & (&init_done_est) & (&init_done_cal) & (&init_done_qwin);

  // Configuration and registers
  gd_cfg #(
    .NUM_PORTS (NUM_PORTS),
    .NUM_ONUS  (NUM_ONUS),
    .NUM_ALLOCS(NUM_ALLOCS)
  ) u_cfg (
    .clk_i             (clk_i),
    .rst_ni            (rst_sync_n),
    .s_axil_awaddr_i   (s_axil_awaddr_i),
    .s_axil_awvalid_i  (s_axil_awvalid_i),
    .s_axil_awready_o  (s_axil_awready_o),
    .s_axil_wdata_i    (s_axil_wdata_i),
    .s_axil_wstrb_i    (s_axil_wstrb_i),
    .s_axil_wvalid_i   (s_axil_wvalid_i),
    .s_axil_wready_o   (s_axil_wready_o),
    .s_axil_bresp_o    (s_axil_bresp_o),
    .s_axil_bvalid_o   (s_axil_bvalid_o),
    .s_axil_bready_i   (s_axil_bready_i),
    .s_axil_araddr_i   (s_axil_araddr_i),
    .s_axil_arvalid_i  (s_axil_arvalid_i),
    .s_axil_arready_o  (s_axil_arready_o),
    .s_axil_rdata_o    (s_axil_rdata_o),
    .s_axil_rresp_o    (s_axil_rresp_o),
    .s_axil_rvalid_o   (s_axil_rvalid_o),
    .s_axil_rready_i   (s_axil_rready_i),
    .irq_o             (irq_o),
    .init_done_i       (init_done),
    .init_done_o       (init_done_cfg),
    .frame_evt_i       (frame_evt),
    .port_cfg_o        (port_cfg),
    .frame_load_o      (frame_load),
    .frame_load_value_o(frame_load_value),
    .frame_num_i       (frame_num),
    .frame_pending_i   (frame_pending),
    .port_evt_i        (port_evt),
    .sync_locked_i     (sync_locked),
    .sync_period_i     (sync_period),
    .map_end_i         (map_end),
    .min_margin_i      (min_margin),
    .min_margin_clear_o(min_margin_clear),
    .hint_evt_i        (hint_evt),
    .hint_stale_i      (hint_stale),
    .wake_evt_i        (wake_evt),
    .pwr_cmd_o         (pwr_cmd),
    .pwr_cmd_valid_o   (pwr_cmd_valid),
    .pwr_sel_o         (pwr_sel),
    .pwr_status_i      (pwr_status),
    .pwr_status_valid_i(pwr_status_valid),
    .range_cmd_o       (range_cmd),
    .range_cmd_valid_o (range_cmd_valid),
    .range_full_i      (range_full),
    .range_busy_i      (range_busy),
    .eqd_head_i        (eqd_head),
    .eqd_valid_i       (eqd_valid),
    .eqd_pop_o         (eqd_pop),
    .win_spill_i       (win_spill),
    .commit_pending_o  (commit_pending),
    .sla_copy_o        (sla_copy),
    .sla_copy_valid_o  (sla_copy_valid),
    .sla_copy_ready_i  (sla_copy_ready),
    .onu_copy_o        (onu_copy),
    .onu_copy_valid_o  (onu_copy_valid),
    .onu_copy_ready_i  (onu_copy_ready),
    .copy_done_o       (copy_done),
    .cal_copy_start_o  (cal_copy_start),
    .cal_copy_o        (cal_copy),
    .cal_copy_valid_o  (cal_copy_valid),
    .cal_copy_ready_i  (cal_copy_ready),
    .cal_copy_done_o   (cal_copy_done),
    .cal_onus_o        (cal_onus),
    .cal_onus_valid_o  (cal_onus_valid)
  );

  // Shared allocator
  gd_alloc #(
    .NUM_PORTS (NUM_PORTS),
    .NUM_ONUS  (NUM_ONUS),
    .NUM_ALLOCS(NUM_ALLOCS)
  ) u_alloc (
    .clk_i              (clk_i),
    .rst_ni             (rst_sync_n),
    .frame_evt_i        (job_evt),
    .late_check_i       (late_check),
    .port_cfg_i         (port_cfg),
    .dyn_start_i        (dyn_start),
    .dyn_ready_i        (dyn_ready),
    .gather_ready_i     (gather_ready),
    .gather_start_o     (gather_start),
    .gather_item_i      (gather_item),
    .gather_item_valid_i(gather_item_valid),
    .gather_item_ready_o(gather_item_ready),
    .gather_done_i      (gather_done),
    .grant_rec_o        (grant_rec),
    .grant_rec_valid_o  (grant_rec_valid),
    .grant_rec_ready_i  (grant_rec_ready),
    .grant_job_last_o   (grant_job_last),
    .grant_summary_o    (grant_summary),
    .job_late_o         (job_late),
    .job_wait_o         (job_wait),
    .port_evt_o         (evt_alloc)
  );

  // Hint intake
  gd_hint #(
    .NUM_PORTS(NUM_PORTS)
  ) u_hint (
    .clk_i             (clk_i),
    .rst_ni            (rst_sync_n),
    .init_done_i       (init_done),
    .hint_tdata_i      (hint_tdata_i),
    .hint_tvalid_i     (hint_tvalid_i),
    .hint_tready_o     (hint_tready_o),
    .frame_evt_i       (frame_evt),
    .ll_view_i         (ll_view),
    .copy_busy_i       (cal_copy_busy),
    .port_on_i         (port_on),
    .hint_write_o      (hint_write),
    .hint_write_valid_o(hint_write_valid),
    .hint_evt_o        (hint_evt)
  );

  // Wake intake
  gd_pwr_wake #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_ONUS (NUM_ONUS)
  ) u_wake (
    .clk_i           (clk_i),
    .rst_ni          (rst_sync_n),
    .init_done_i     (init_done),
    .wake_tdata_i    (wake_tdata_i),
    .wake_tvalid_i   (wake_tvalid_i),
    .wake_tready_o   (wake_tready_o),
    .frame_evt_i     (frame_evt),
    .port_on_i       (port_on),
    .wake_req_o      (wake_req),
    .wake_req_valid_o(wake_req_valid),
    .port_drop_i     (wake_drop),
    .wake_evt_o      (wake_evt)
  );

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port

    // Event merge
    assign port_evt[p] = evt_rpt[p] | evt_est[p] | evt_alloc[p] | evt_burst[p] | evt_out[p] |
                         evt_qwin[p];

    // Port state for the hint intake
    assign port_on[p] = (port_cfg[p].rate != RateOff);

    // Judge a job late at every snapshot of its port, and at the deadline of a cycle of one
    // frame. A job that has not started by the second snapshot of its cycle would find the power
    // states and sweep of a later frame, and one that starts after the first deadline of a longer
    // cycle runs, losing only the maps whose deadlines it missed. The N on port_cfg is the one
    // that the boundary's commit put in use from the cycle after the boundary event, before the
    // first deadline can come.
    assign late_check[p] = frame_evt[p].snapshot |
                           (frame_evt[p].deadline & (port_cfg[p].cycle_len == Cycle1));

    // Hold a skip at a snapshot inside the cycle until the next boundary, so that gd_out marks
    // the later frames of the cycle as ones without a job. The allocator holds a skip at a
    // deadline itself.
    logic late_skip_q;

    always_ff @(posedge clk_i or negedge rst_sync_n) begin
      if (!rst_sync_n) begin
        late_skip_q <= 1'b0;
      end else if (frame_evt[p].boundary) begin
        late_skip_q <= 1'b0;
      end else if (job_late[p] && frame_evt[p].snapshot) begin
        late_skip_q <= 1'b1;
      end
    end

    assign out_job_wait[p] = job_wait[p] | late_skip_q;

    // Post a job only at a boundary for which the burst builder opened a context
    always_comb begin
      job_evt[p]          = frame_evt[p];
      job_evt[p].boundary = frame_evt[p].boundary & job_open[p];
    end

    // Start the allocation job once the windows of the cycle are placed
    assign gather_ready[p] = gather_ready_est[p] & dyn_ready[p];

    // Calendar and hint store
    gd_cal #(
      .NUM_ALLOCS(NUM_ALLOCS)
    ) u_cal (
      .clk_i             (clk_i),
      .rst_ni            (rst_sync_n),
      .init_done_o       (init_done_cal[p]),
      .port_cfg_i        (port_cfg[p]),
      .frame_evt_i       (frame_evt[p]),
      .cal_copy_start_i  (cal_copy_start[p]),
      .cal_copy_i        (cal_copy[p]),
      .cal_copy_valid_i  (cal_copy_valid[p]),
      .cal_copy_ready_o  (cal_copy_ready[p]),
      .cal_copy_done_i   (cal_copy_done[p]),
      .gen_req_valid_o   (gen_req_valid[p]),
      .gen_req_index_o   (gen_req_index[p]),
      .gen_req_ready_i   (gen_req_ready[p]),
      .gen_rsp_valid_i   (gen_rsp_valid[p]),
      .gen_rsp_gen_i     (gen_rsp_gen[p]),
      .dyn_start_o       (cal_start[p]),
      .dyn_ready_o       (cal_ready[p]),
      .cal_due_o         (cal_due[p]),
      .ll_view_o         (ll_view[p]),
      .copy_busy_o       (cal_copy_busy[p]),
      .hint_stale_o      (hint_stale[p]),
      .hint_write_i      (hint_write[p]),
      .hint_write_valid_i(hint_write_valid[p]),
      .cal_grant_o       (cal_grant[p]),
      .cal_grant_valid_o (cal_grant_valid[p]),
      .cal_grant_ready_i (cal_grant_ready[p])
    );

    // Frame timing and emission
    gd_out #(
      .PORT(p)
    ) u_out (
      .clk_i             (clk_i),
      .rst_ni            (rst_sync_n),
      .init_done_i       (init_done),
      .frame_sync_i      (frame_sync_i[p]),
      .port_cfg_i        (port_cfg[p]),
      .frame_load_i      (frame_load[p]),
      .frame_load_value_i(frame_load_value),
      .win_spill_i       (win_spill[p]),
      .frame_num_o       (frame_num[p]),
      .frame_pending_o   (frame_pending[p]),
      .frame_evt_o       (frame_evt[p]),
      .sync_locked_o     (sync_locked[p]),
      .sync_period_o     (sync_period[p]),
      .map_end_o         (map_end[p]),
      .min_margin_o      (min_margin[p]),
      .min_margin_clear_i(min_margin_clear[p]),
      .map_tdata_i       (map_tdata[p]),
      .map_tvalid_i      (map_tvalid[p]),
      .map_tready_o      (map_tready[p]),
      .map_tlast_i       (map_tlast[p]),
      .cycle_skipped_i   (cycle_skipped[p]),
      .job_wait_i        (out_job_wait[p]),
      .gnt_tdata_o       (gnt_tdata_o[p]),
      .gnt_tvalid_o      (gnt_tvalid_o[p]),
      .gnt_tready_i      (gnt_tready_i[p]),
      .gnt_tlast_o       (gnt_tlast_o[p]),
      .port_evt_o        (evt_out[p])
    );

    // Record ingest
    gd_rpt #(
      .PORT(p)
    ) u_rpt (
      .clk_i          (clk_i),
      .rst_ni         (rst_sync_n),
      .init_done_i    (init_done),
      .port_cfg_i     (port_cfg[p]),
      .frame_evt_i    (frame_evt[p]),
      .rpt_tdata_i    (rpt_tdata_i[p]),
      .rpt_tvalid_i   (rpt_tvalid_i[p]),
      .rpt_tready_o   (rpt_tready_o[p]),
      .est_rec_o      (est_rec[p]),
      .est_rec_valid_o(est_rec_valid[p]),
      .est_rec_ready_i(est_rec_ready[p]),
      .rng_o          (rng[p]),
      .rng_valid_o    (rng_valid[p]),
      .rng_ready_i    (rng_ready[p]),
      .port_evt_o     (evt_rpt[p])
    );

    // Demand estimation
    gd_est #(
      .NUM_ONUS  (NUM_ONUS),
      .NUM_ALLOCS(NUM_ALLOCS),
      .EPOCH_BITS(EPOCH_BITS)
    ) u_est (
      .clk_i              (clk_i),
      .rst_ni             (rst_sync_n),
      .init_done_o        (init_done_est[p]),
      .port_cfg_i         (port_cfg[p]),
      .frame_evt_i        (frame_evt[p]),
      .est_rec_i          (est_rec[p]),
      .est_rec_valid_i    (est_rec_valid[p]),
      .est_rec_ready_o    (est_rec_ready[p]),
      .sla_copy_i         (sla_copy[p]),
      .sla_copy_valid_i   (sla_copy_valid[p]),
      .sla_copy_ready_o   (sla_copy_ready[p]),
      .onu_copy_i         (onu_copy[p]),
      .onu_copy_valid_i   (onu_copy_valid[p]),
      .onu_copy_ready_o   (onu_copy_ready[p]),
      .copy_done_i        (copy_done[p]),
      .job_open_i         (job_open[p]),
      .job_late_i         (job_late[p]),
      .gather_ready_o     (gather_ready_est[p]),
      .gather_start_i     (gather_start[p]),
      .gather_item_o      (gather_item[p]),
      .gather_item_valid_o(gather_item_valid[p]),
      .gather_item_ready_i(gather_item_ready[p]),
      .gather_done_o      (gather_done[p]),
      .gen_req_index_i    (gen_req_index[p]),
      .gen_req_valid_i    (gen_req_valid[p]),
      .gen_req_ready_o    (gen_req_ready[p]),
      .gen_rsp_gen_o      (gen_rsp_gen[p]),
      .gen_rsp_valid_o    (gen_rsp_valid[p]),
      .pwr_gen_req_index_i(pwr_gen_req_index[p]),
      .pwr_gen_req_valid_i(pwr_gen_req_valid[p]),
      .pwr_gen_req_ready_o(pwr_gen_req_ready[p]),
      .pwr_gen_rsp_gen_o  (pwr_gen_rsp_gen[p]),
      .pwr_gen_rsp_valid_o(pwr_gen_rsp_valid[p]),
      .onu_gather_i       (onu_gather[p]),
      .ranged_i           (ranged[p]),
      .ranged_onu_i       (ranged_onu[p]),
      .onu_awake_i        (onu_awake[p]),
      .pwr_frame_ready_i  (pwr_frame_ready[p]),
      .hist_trim_i        (hist_trim[p]),
      .hist_trim_valid_i  (hist_trim_valid[p]),
      .hist_trim_ready_o  (hist_trim_ready[p]),
      .hist_wb_i          (hist_wb[p]),
      .hist_wb_valid_i    (hist_wb_valid[p]),
      .hist_wb_ready_o    (hist_wb_ready[p]),
      .wb_done_i          (wb_done[p]),
      .wb_done_frame_i    (wb_done_frame[p]),
      .port_evt_o         (evt_est[p])
    );

    // Power states
    gd_pwr #(
      .NUM_ONUS  (NUM_ONUS),
      .NUM_ALLOCS(NUM_ALLOCS)
    ) u_pwr (
      .clk_i             (clk_i),
      .rst_ni            (rst_sync_n),
      .port_cfg_i        (port_cfg[p]),
      .frame_evt_i       (frame_evt[p]),
      .onu_copy_i        (onu_copy[p]),
      .onu_copy_valid_i  (onu_copy_valid[p] & onu_copy_ready[p]),
      .copy_done_i       (copy_done[p]),
      .pwr_cmd_i         (pwr_cmd[p]),
      .pwr_cmd_valid_i   (pwr_cmd_valid[p]),
      .pwr_sel_i         (pwr_sel[p]),
      .pwr_status_o      (pwr_status[p]),
      .pwr_status_valid_o(pwr_status_valid[p]),
      .wake_req_i        (wake_req),
      .wake_req_valid_i  (wake_req_valid[p]),
      .wake_drop_o       (wake_drop[p]),
      .cal_start_i       (plan_start[p]),
      .cal_ready_i       (plan_ready[p]),
      .dyn_start_o       (rep_end[p]),
      .dyn_ready_o       (rep_ready[p]),
      .rep_start_i       (rep_start[p]),
      .onu_awake_o       (onu_awake[p]),
      .onu_awake_tag_o   (onu_awake_tag[p]),
      .onu_gather_o      (onu_gather[p]),
      .pwr_frame_ready_o (pwr_frame_ready[p]),
      .onu_burst_i       (onu_burst[p]),
      .onu_burst_valid_i (onu_burst_valid[p]),
      .rep_grant_o       (rep_grant[p]),
      .rep_grant_valid_o (rep_grant_valid[p]),
      .rep_grant_ready_i (rep_grant_ready[p]),
      .gen_req_index_o   (pwr_gen_req_index[p]),
      .gen_req_valid_o   (pwr_gen_req_valid[p]),
      .gen_req_ready_i   (pwr_gen_req_ready[p]),
      .gen_rsp_gen_i     (pwr_gen_rsp_gen[p]),
      .gen_rsp_valid_i   (pwr_gen_rsp_valid[p])
    );

    // Grouping, packing and frame assembly
    gd_burst #(
      .PORT      (p),
      .NUM_ONUS  (NUM_ONUS),
      .NUM_ALLOCS(NUM_ALLOCS)
    ) u_burst (
      .clk_i            (clk_i),
      .rst_ni           (rst_sync_n),
      .port_cfg_i       (port_cfg[p]),
      .frame_evt_i      (frame_evt[p]),
      .dyn_start_i      (dyn_start[p]),
      .win_plan_i       (win_plan[p]),
      .place_done_i     (place_done[p]),
      .grant_rec_i      (grant_rec[p]),
      .grant_rec_valid_i(grant_rec_valid[p]),
      .grant_rec_ready_o(grant_rec_ready[p]),
      .grant_job_last_i (grant_job_last[p]),
      .grant_summary_i  (grant_summary[p]),
      .job_open_o       (job_open[p]),
      .cycle_skipped_o  (cycle_skipped[p]),
      .job_late_i       (job_late[p]),
      .hist_wb_o        (hist_wb[p]),
      .hist_wb_valid_o  (hist_wb_valid[p]),
      .hist_wb_ready_i  (hist_wb_ready[p]),
      .wb_done_o        (wb_done[p]),
      .wb_done_frame_o  (wb_done_frame[p]),
      .cal_grant_i      (cal_grant[p]),
      .cal_grant_valid_i(cal_grant_valid[p]),
      .cal_grant_ready_o(cal_grant_ready[p]),
      .onu_awake_i      (onu_awake[p]),
      .onu_awake_tag_i  (onu_awake_tag[p]),
      .pwr_frame_ready_i(pwr_frame_ready[p]),
      .onu_burst_o      (onu_burst[p]),
      .onu_burst_valid_o(onu_burst_valid[p]),
      .rep_grant_i      (rep_grant[p]),
      .rep_grant_valid_i(rep_grant_valid[p]),
      .rep_grant_ready_o(rep_grant_ready[p]),
      .hist_trim_o      (hist_trim[p]),
      .hist_trim_valid_o(hist_trim_valid[p]),
      .hist_trim_ready_i(hist_trim_ready[p]),
      .rng_mark_o       (rng_mark[p]),
      .rng_mark_valid_o (rng_mark_valid[p]),
      .map_tdata_o      (map_tdata[p]),
      .map_tvalid_o     (map_tvalid[p]),
      .map_tready_i     (map_tready[p]),
      .map_tlast_o      (map_tlast[p]),
      .port_evt_o       (evt_burst[p])
    );

    // Quiet windows and ranging
    gd_qwin #(
      .NUM_ONUS(NUM_ONUS)
    ) u_qwin (
      .clk_i            (clk_i),
      .rst_ni           (rst_sync_n),
      .init_done_o      (init_done_qwin[p]),
      .port_cfg_i       (port_cfg[p]),
      .frame_evt_i      (frame_evt[p]),
      .cal_start_i      (cal_start[p]),
      .cal_ready_i      (cal_ready[p]),
      .cal_due_i        (cal_due[p]),
      .plan_start_o     (plan_start[p]),
      .plan_ready_o     (plan_ready[p]),
      .rep_end_i        (rep_end[p]),
      .rep_ready_i      (rep_ready[p]),
      .onu_awake_i      (onu_awake[p]),
      .commit_pending_i (commit_pending[p]),
      .frame_pending_i  (frame_pending[p]),
      .cal_onus_i       (cal_onus[p]),
      .cal_onus_valid_i (cal_onus_valid[p]),
      .rep_start_o      (rep_start[p]),
      .dyn_start_o      (dyn_start[p]),
      .dyn_ready_o      (dyn_ready[p]),
      .place_done_o     (place_done[p]),
      .win_plan_o       (win_plan[p]),
      .win_spill_o      (win_spill[p]),
      .ranged_o         (ranged[p]),
      .ranged_onu_o     (ranged_onu[p]),
      .rng_mark_i       (rng_mark[p]),
      .rng_mark_valid_i (rng_mark_valid[p]),
      .range_cmd_i      (range_cmd[p]),
      .range_cmd_valid_i(range_cmd_valid[p]),
      .range_full_o     (range_full[p]),
      .range_busy_o     (range_busy[p]),
      .rng_i            (rng[p]),
      .rng_valid_i      (rng_valid[p]),
      .rng_ready_o      (rng_ready[p]),
      .eqd_head_o       (eqd_head[p]),
      .eqd_valid_o      (eqd_valid[p]),
      .eqd_pop_i        (eqd_pop[p]),
      .port_evt_o       (evt_qwin[p])
    );

`ifndef SYNTHESIS
    // Check that the allocator offers the records of a job only after the window placement of its
    // cycle has ended. Jobs are counted as the allocator posts them, a late job leaves the count,
    // and a placement end covers every job posted before it.
    logic       post_q;
    logic [3:0] posted_q;
    logic [3:0] placed_q;
    logic [3:0] finished_q;

    always_ff @(posedge clk_i or negedge rst_sync_n) begin
      if (!rst_sync_n) begin
        post_q     <= 1'b0;
        posted_q   <= '0;
        placed_q   <= '0;
        finished_q <= '0;
      end else begin
        post_q   <= job_evt[p].boundary;
        posted_q <= posted_q + 4'(post_q && port_on[p]) - 4'(job_late[p]);
        if (place_done[p]) begin
          placed_q <= posted_q;
        end
        if (grant_job_last[p] && grant_rec_ready[p]) begin
          finished_q <= finished_q + 1'b1;
        end
      end
    end

    `GD_ASSERT(a_offer_after_place,
               ((|grant_rec_valid[p]) || grant_job_last[p]) |-> (placed_q != finished_q), clk_i,
               rst_sync_n)

    // Note a deadline of the cycle, to cover a job that starts after it
    logic deadline_seen_q;

    always_ff @(posedge clk_i or negedge rst_sync_n) begin
      if (!rst_sync_n) begin
        deadline_seen_q <= 1'b0;
      end else if (frame_evt[p].boundary) begin
        deadline_seen_q <= 1'b0;
      end else if (frame_evt[p].deadline) begin
        deadline_seen_q <= 1'b1;
      end
    end

    `GD_COVER(c_gather_after_deadline, gather_start[p] && deadline_seen_q, clk_i, rst_sync_n)
`endif
  end

endmodule
