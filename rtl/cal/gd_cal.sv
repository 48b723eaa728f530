// Service-interval calendar of one port

`include "gd_assert.svh"

module gd_cal
  import gd_pkg::*;
#(
  parameter int unsigned NUM_ALLOCS = 1024
) (
  input  logic clk_i,
  input  logic rst_ni,
  output logic init_done_o,

  input port_cfg_t  port_cfg_i,
  input frame_evt_t frame_evt_i,

  // Commit copy
  input  logic      cal_copy_start_i,
  input  cal_copy_t cal_copy_i,
  input  logic      cal_copy_valid_i,
  output logic      cal_copy_ready_o,
  input  logic      cal_copy_done_i,

  // Generation reads from the est entries
  output logic       gen_req_valid_o,
  output alloc_idx_t gen_req_index_o,
  input  logic       gen_req_ready_i,
  input  logic       gen_rsp_valid_i,
  input  gen_t       gen_rsp_gen_i,

  // Dynamic region start of every frame of the cycle
  output words_t [MaxCycleFrames-1:0] dyn_start_o,
  output logic                        dyn_ready_o,

  // Hint intake
  output cal_ll_t     [CalEntries-1:0] ll_view_o,
  output logic                         copy_busy_o,
  output logic                         hint_stale_o,
  input  hint_write_t                  hint_write_i,
  input  logic                         hint_write_valid_i,

  // Calendar grants of each map
  output cal_grant_t cal_grant_o,
  output logic       cal_grant_valid_o,
  input  logic       cal_grant_ready_i
);

  localparam int unsigned PosW = CalIdxW + 1;

  typedef enum logic [1:0] {
    CopyIdle  = 2'd0,
    CopyTake  = 2'd1,
    CopyPlace = 2'd2
  } copy_state_e;

  // Active calendar
  cal_copy_t [CalEntries-1:0] entry_q;
  gen_t      [CalEntries-1:0] gen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= '0;
    end else if (cal_copy_valid_i && cal_copy_ready_o) begin
      entry_q[cal_copy_i.index] <= cal_copy_i;
    end
  end

  // Copy sequence
  copy_state_e state_q;
  logic        order_start;
  logic        order_busy;
  logic        gen_busy_q;
  logic        placed_q;

  assign cal_copy_ready_o = (state_q == CopyTake);
  assign order_start      = (state_q == CopyTake) && cal_copy_done_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= CopyIdle;
      placed_q <= 1'b1;
    end else begin
      unique case (state_q)
        CopyIdle: begin
          if (cal_copy_start_i) begin
            state_q  <= CopyTake;
            placed_q <= 1'b0;
          end
        end
        CopyTake: begin
          if (cal_copy_done_i) begin
            state_q <= CopyPlace;
          end
        end
        CopyPlace: begin
          if (!order_start && !order_busy) begin
            placed_q <= 1'b1;
            if (!gen_busy_q) begin
              state_q <= CopyIdle;
            end
          end
        end
        default: state_q <= CopyIdle;
      endcase
    end
  end

  assign copy_busy_o = (state_q != CopyIdle) || cal_copy_start_i;
  assign dyn_ready_o = placed_q && !cal_copy_start_i;

  // Read the generation of each used entry's alloc, one read at a time
  logic     [PosW-1:0] gen_pos_q;
  logic                gen_wait_q;
  cal_idx_t            gen_entry;
  logic                gen_used;

  assign gen_entry       = gen_pos_q[CalIdxW-1:0];
  assign gen_used        = entry_q[gen_entry].used;
  assign gen_req_valid_o = gen_busy_q && !gen_pos_q[CalIdxW] && !gen_wait_q && gen_used;
  assign gen_req_index_o = entry_q[gen_entry].alloc;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_busy_q <= 1'b0;
      gen_wait_q <= 1'b0;
      gen_pos_q  <= '0;
      gen_q      <= '0;
    end else begin
      if (order_start) begin
        gen_busy_q <= 1'b1;
        gen_pos_q  <= '0;
      end else if (gen_busy_q) begin
        if (gen_wait_q) begin
          if (gen_rsp_valid_i) begin
            gen_q[gen_entry] <= gen_rsp_gen_i;
            gen_wait_q       <= 1'b0;
            gen_pos_q        <= gen_pos_q + 1'b1;
          end
        end else if (gen_pos_q[CalIdxW]) begin
          gen_busy_q <= 1'b0;
        end else if (!gen_used) begin
          gen_pos_q <= gen_pos_q + 1'b1;
        end else if (gen_req_ready_i) begin
          gen_wait_q <= 1'b1;
        end
      end
    end
  end

  // Slot order, anchors and region
  cal_idx_t [CalEntries-1:0] order;
  logic     [CalEntries-1:0] first;
  words_t   [CalEntries-1:0] first_start;
  words_t                    region;

  gd_cal_order u_order (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .start_i      (order_start),
    .entry_i      (entry_q),
    .profile_i    (port_cfg_i.profile),
    .order_o      (order),
    .first_o      (first),
    .first_start_o(first_start),
    .region_o     (region),
    .busy_o       (order_busy)
  );

  // The report region and windows are not built and take no room
  for (genvar k = 0; k < MaxCycleFrames; k++) begin : g_dyn_start
    assign dyn_start_o[k] = region;
  end

  // Low-latency entries as the hint intake sees them
  for (genvar e = 0; e < CalEntries; e++) begin : g_view
    assign ll_view_o[e].valid    = entry_q[e].used && (entry_q[e].cal_class == CalLowLatency);
    assign ll_view_o[e].alloc_id = entry_q[e].alloc_id;
    assign ll_view_o[e].max_size = entry_q[e].max_size;
  end

  // Grants of each frame
  gd_cal_walk u_walk (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .init_done_o       (init_done_o),
    .port_cfg_i        (port_cfg_i),
    .frame_evt_i       (frame_evt_i),
    .hold_i            (copy_busy_o),
    .entry_i           (entry_q),
    .gen_i             (gen_q),
    .order_i           (order),
    .first_i           (first),
    .first_start_i     (first_start),
    .region_i          (region),
    .hint_write_i      (hint_write_i),
    .hint_write_valid_i(hint_write_valid_i),
    .hint_stale_o      (hint_stale_o),
    .cal_grant_o       (cal_grant_o),
    .cal_grant_valid_o (cal_grant_valid_o),
    .cal_grant_ready_i (cal_grant_ready_i)
  );

  // Copy checks
  `GD_ASSERT_PARAM(a_allocs_param, NUM_ALLOCS >= 8 && NUM_ALLOCS <= MaxAllocs)
  `GD_ASSERT(a_start_idle, cal_copy_start_i |-> (state_q == CopyIdle), clk_i, rst_ni)
  `GD_ASSERT(a_beat_in_copy, cal_copy_valid_i |-> (state_q == CopyTake), clk_i, rst_ni)
  `GD_ASSERT(a_done_in_copy, cal_copy_done_i |-> (state_q == CopyTake) && !cal_copy_valid_i, clk_i,
             rst_ni)
  `GD_ASSERT(a_alloc_range,
             cal_copy_valid_i && cal_copy_i.used |-> (32'(cal_copy_i.alloc) < NUM_ALLOCS), clk_i,
             rst_ni)
  `GD_ASSERT(a_rsp_after_req, gen_rsp_valid_i |-> gen_wait_q, clk_i, rst_ni)
  `GD_ASSERT_STABLE_HS(a_gen_req_stable, gen_req_valid_o, gen_req_ready_i, gen_req_index_o, clk_i,
                       rst_ni)
  `GD_ASSERT(a_region_fits, dyn_ready_o && port_cfg_i.rate != RateOff |-> (region <= frame_words(
                            port_cfg_i.rate)), clk_i, rst_ni)
  `GD_ASSERT(a_view_stable, !$past(cal_copy_valid_i) |-> $stable(ll_view_o), clk_i, rst_ni)
  `GD_ASSERT_STABLE_HS(a_copy_stable, cal_copy_valid_i, cal_copy_ready_o, cal_copy_i, clk_i, rst_ni)
  `GD_ASSERT_KNOWN(a_hint_write_known, hint_write_valid_i, clk_i, rst_ni)
  `GD_ASSERT_KNOWN_IF(a_hint_entry_known, hint_write_i, hint_write_valid_i, clk_i, rst_ni)
  `GD_ASSERT_KNOWN(a_copy_known, {cal_copy_start_i, cal_copy_valid_i, cal_copy_done_i}, clk_i,
                   rst_ni)

endmodule
