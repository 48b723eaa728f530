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
  output words_t   [MaxCycleFrames-1:0] dyn_start_o,
  output logic                          dyn_ready_o,
  output cal_due_t                      cal_due_o,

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

  // Entries of the new calendar, or empty entries while the hint store is cleared
  logic      init_active;
  cal_idx_t  init_entry;
  logic      load;
  cal_copy_t load_entry;

  assign load = init_active || (cal_copy_valid_i && cal_copy_ready_o);

  always_comb begin
    load_entry = cal_copy_i;
    if (init_active) begin
      load_entry       = '0;
      load_entry.index = init_entry;
    end
  end

  // Low-latency view, in flops since gd_hint compares a hint with every entry in one cycle
  cal_ll_t [CalEntries-1:0] ll_view_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ll_view_q <= '0;
    end else if (load) begin
      ll_view_q[load_entry.index].valid    <= load_entry.used &&
                                             (load_entry.cal_class == CalLowLatency);
      ll_view_q[load_entry.index].alloc_id <= load_entry.alloc_id;
      ll_view_q[load_entry.index].max_size <= load_entry.max_size;
    end
  end

  assign ll_view_o = ll_view_q;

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

  // Alloc fields by entry, read by the generation reads during a copy and by the walk
  logic       entry_read;
  cal_idx_t   entry_raddr;
  cal_alloc_t entry_rdata;
  logic       entry_write;
  cal_idx_t   entry_waddr;
  cal_alloc_t entry_wdata;
  logic       walk_entry_read;
  cal_idx_t   walk_entry_index;

  gd_ram_1r1w #(
    .DEPTH(CalEntries),
    .WIDTH($bits(cal_alloc_t))
  ) u_entries (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .read_i (entry_read),
    .raddr_i(entry_raddr),
    .rdata_o(entry_rdata),
    .write_i(entry_write),
    .waddr_i(entry_waddr),
    .wdata_i(entry_wdata)
  );

  // Read the generation of each used entry's alloc, one read at a time. Each entry's
  // fields are read one cycle ahead, and the answer is written back into them.
  logic     [PosW-1:0] gen_pos_q;
  logic                gen_wait_q;
  cal_idx_t            gen_entry;
  logic                gen_used;
  logic                gen_step;
  logic                gen_read;

  assign gen_entry = gen_pos_q[CalIdxW-1:0];
  assign gen_used = entry_rdata.used;
  assign gen_req_valid_o = gen_busy_q && !gen_pos_q[CalIdxW] && !gen_wait_q && gen_used;
  assign gen_req_index_o = entry_rdata.alloc;
  assign gen_step = gen_busy_q && (gen_wait_q ? gen_rsp_valid_i : !gen_pos_q[CalIdxW] && !gen_used);
  assign gen_read = order_start || gen_step;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_busy_q <= 1'b0;
      gen_wait_q <= 1'b0;
      gen_pos_q  <= '0;
    end else begin
      if (order_start) begin
        gen_busy_q <= 1'b1;
        gen_pos_q  <= '0;
      end else if (gen_busy_q) begin
        if (gen_step) begin
          gen_wait_q <= 1'b0;
          gen_pos_q  <= gen_pos_q + 1'b1;
        end else if (gen_pos_q[CalIdxW]) begin
          gen_busy_q <= 1'b0;
        end else if (!gen_wait_q && gen_req_ready_i) begin
          gen_wait_q <= 1'b1;
        end
      end
    end
  end

  assign entry_read  = gen_read || walk_entry_read;
  assign entry_raddr = order_start ? '0 : gen_read ? gen_entry + 1'b1 : walk_entry_index;

  always_comb begin
    entry_write              = load;
    entry_waddr              = load_entry.index;
    entry_wdata.used         = load_entry.used;
    entry_wdata.alloc        = load_entry.alloc;
    entry_wdata.gen          = '0;
    entry_wdata.phase        = load_entry.phase;
    entry_wdata.default_size = load_entry.default_size;
    if (gen_busy_q && gen_wait_q && gen_rsp_valid_i) begin
      entry_write     = 1'b1;
      entry_waddr     = gen_entry;
      entry_wdata     = entry_rdata;
      entry_wdata.gen = gen_rsp_gen_i;
    end
  end

  // Slot order, anchors and region
  words_t    region;
  logic      walk_slot_read;
  cal_idx_t  walk_slot_pos;
  cal_slot_t slot;

  gd_cal_order u_order (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .load_i      (load),
    .load_entry_i(load_entry),
    .start_i     (order_start),
    .profile_i   (port_cfg_i.profile),
    .walk_read_i (walk_slot_read),
    .walk_pos_i  (walk_slot_pos),
    .slot_o      (slot),
    .region_o    (region),
    .cal_due_o   (cal_due_o),
    .busy_o      (order_busy)
  );

  // Calendar region of every frame
  for (genvar k = 0; k < MaxCycleFrames; k++) begin : g_dyn_start
    assign dyn_start_o[k] = region;
  end

  // Grants of each frame
  gd_cal_walk u_walk (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .init_done_o       (init_done_o),
    .port_cfg_i        (port_cfg_i),
    .frame_evt_i       (frame_evt_i),
    .hold_i            (copy_busy_o),
    .init_active_o     (init_active),
    .init_entry_o      (init_entry),
    .slot_read_o       (walk_slot_read),
    .slot_pos_o        (walk_slot_pos),
    .slot_i            (slot),
    .entry_read_o      (walk_entry_read),
    .entry_index_o     (walk_entry_index),
    .entry_i           (entry_rdata),
    .ll_view_i         (ll_view_q),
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
  `GD_ASSERT(a_view_stable, !$past(load) |-> $stable(ll_view_o), clk_i, rst_ni)
  `GD_ASSERT(a_start_after_init, cal_copy_start_i |-> !init_active, clk_i, rst_ni)
  `GD_ASSERT(a_one_entry_reader, !(gen_read && walk_entry_read), clk_i, rst_ni)
  `GD_ASSERT(a_one_entry_writer, !(load && gen_wait_q && gen_rsp_valid_i), clk_i, rst_ni)
  `GD_ASSERT_STABLE_HS(a_copy_stable, cal_copy_valid_i, cal_copy_ready_o, cal_copy_i, clk_i, rst_ni)
  `GD_ASSERT_KNOWN(a_hint_write_known, hint_write_valid_i, clk_i, rst_ni)
  `GD_ASSERT_KNOWN_IF(a_hint_entry_known, hint_write_i, hint_write_valid_i, clk_i, rst_ni)
  `GD_ASSERT_KNOWN(a_copy_known, {cal_copy_start_i, cal_copy_valid_i, cal_copy_done_i}, clk_i,
                   rst_ni)

endmodule
