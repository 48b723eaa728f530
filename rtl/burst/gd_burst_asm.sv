// Frame map assembly

`include "gd_assert.svh"

module gd_burst_asm
  import gd_pkg::*;
  import gd_burst_pkg::*;
#(
  parameter int unsigned PORT = 0,
  parameter int unsigned NUM_ONUS = 256,
  parameter int unsigned NUM_ALLOCS = 1024,
  localparam int unsigned PieceCountW = $clog2(NUM_ALLOCS + MaxCycleFrames + 1)
) (
  input logic clk_i,
  input logic rst_ni,

  // Oldest cycle context
  input  logic                                         head_valid_i,
  input  logic                                         head_rate_on_i,
  input  logic   [               2:0]                  head_frames_i,
  input  logic   [               2:0]                  head_seen_i,
  input  frame_t [MaxCycleFrames-1:0]                  head_frame_num_i,
  input  logic                                         head_placed_i,
  input  logic   [MaxCycleFrames-1:0][PieceCountW-1:0] head_count_i,
  input  logic                                         head_job_done_i,
  input  logic                                         head_newer_i,
  output logic                                         retire_o,

  // Map RAM
  output logic                         map_read_o,
  input  logic                         map_read_grant_i,
  input  logic                         map_read_valid_i,
  input  map_entry_t                   map_entry_i,
  output logic                         map_skip_o,
  output logic       [PieceCountW-1:0] map_skip_count_o,

  // Calendar grants of each map and the ONUs that may be granted
  input  cal_grant_t                cal_grant_i,
  input  logic                      cal_grant_valid_i,
  output logic                      cal_grant_ready_o,
  input  logic       [NUM_ONUS-1:0] onu_awake_i,

  // Map stream
  output logic [63:0] map_tdata_o,
  output logic        map_tvalid_o,
  input  logic        map_tready_i,
  output logic        map_tlast_o
);

  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  localparam int unsigned OnuIdxW = $clog2(NUM_ONUS);
  localparam int unsigned CalCountW = $clog2(CalEntries + 1);

  typedef struct packed {
    logic        last;
    logic [63:0] data;
  } beat_t;

  typedef enum logic [2:0] {
    StNext,
    StCal,
    StHeader,
    StCalOut,
    StGrants
  } asm_state_e;

  asm_state_e                    state_q;
  asm_state_e                    state_d;
  logic        [            2:0] map_q;
  logic        [            2:0] map_d;
  logic        [PieceCountW-1:0] left_q;
  logic        [PieceCountW-1:0] left_d;
  logic                          last_read_q;
  logic                          last_read_d;
  logic        [  OutCountW-1:0] held_q;
  logic        [  CalCountW-1:0] cal_count_q;
  logic        [  CalCountW-1:0] cal_count_d;

  logic        [            1:0] map_idx;
  logic                          room;
  logic                          push;
  beat_t                         push_beat;
  logic                          pop;
  logic                          out_valid;
  beat_t                         out_beat;
  map_header_t                   header;
  grant_desc_t                   grant;
  logic                          snapped;
  logic                          all_sent;
  logic                          out_ready;
  logic        [  OutCountW-1:0] out_count;

  assign map_idx  = map_q[1:0];
  assign room     = (held_q != OutCountW'(OutDepth));
  assign snapped  = (head_seen_i > map_q);
  assign all_sent = (map_q >= head_frames_i);

  // Keep the calendar grants of awake ONUs until the header is out
  logic                       cal_take;
  logic                       cal_keep;
  logic                       cal_push;
  logic                       cal_pop;
  logic                       cal_valid;
  logic                       cal_in_ready;
  cal_grant_t                 cal_head;
  logic       [CalCountW-1:0] cal_held;
  logic       [         15:0] total_count;

  assign cal_grant_ready_o = (state_q == StCal) && cal_in_ready;
  assign cal_take          = cal_grant_valid_i && cal_grant_ready_o;
  assign cal_keep          = onu_awake_i[cal_grant_i.onu[OnuIdxW-1:0]];
  assign cal_push          = cal_take && !cal_grant_i.last && cal_keep;
  assign total_count       = 16'(cal_count_q) + 16'(head_count_i[map_idx]);

  gd_fifo #(
    .WIDTH($bits(cal_grant_t)),
    .DEPTH(CalEntries)
  ) u_cal (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (cal_push),
    .in_ready_o (cal_in_ready),
    .in_data_i  (cal_grant_i),
    .out_valid_o(cal_valid),
    .out_ready_i(cal_pop),
    .out_data_o (cal_head),
    .count_o    (cal_held)
  );

  // Header of the next map
  always_comb begin
    header             = '0;
    header.dtype       = DescMapHeader;
    header.port        = port_t'(PORT);
    header.frame       = head_frame_num_i[map_idx];
    header.grant_count = count_t'(total_count);
  end

  // Grant descriptor, asking for a report in dynamic grants only
  function automatic grant_desc_t grant_of(grant_kind_e kind, profile_idx_t profile,
                                           logic burst_first, tag_t tag, onu_t onu, words_t start,
                                           words_t size);
    grant_desc_t desc;
    desc                = '0;
    desc.dtype          = DescGrant;
    desc.kind           = kind;
    desc.profile        = profile;
    desc.burst_first    = burst_first;
    desc.report_request = (kind == GrantDynamic);
    desc.tag            = tag;
    desc.onu            = onu;
    desc.start          = start;
    desc.size           = size;
    return desc;
  endfunction

  grant_desc_t cal_desc;

  assign cal_desc = grant_of(
    GrantCalendar,
    cal_head.profile,
    cal_head.burst_first,
    cal_head.tag,
    cal_head.onu,
    cal_head.start,
    cal_head.size
  );
  assign grant = grant_of(
    GrantDynamic,
    map_entry_i.profile,
    map_entry_i.burst_first,
    map_entry_i.tag,
    map_entry_i.onu,
    map_entry_i.start,
    map_entry_i.size
  );

  // Send the maps of the oldest cycle in frame order
  always_comb begin
    state_d          = state_q;
    map_d            = map_q;
    left_d           = left_q;
    last_read_d      = last_read_q;
    cal_count_d      = cal_count_q;
    cal_pop          = 1'b0;
    retire_o         = 1'b0;
    map_read_o       = 1'b0;
    map_skip_o       = 1'b0;
    map_skip_count_o = head_count_i[map_idx];
    push             = 1'b0;
    push_beat        = '0;

    unique case (state_q)
      StNext: begin
        if (head_valid_i) begin
          if (!head_rate_on_i || all_sent) begin
            // Retire a cycle once its job has left the packer
            if (head_job_done_i) begin
              retire_o = 1'b1;
              map_d    = '0;
            end
          end else if (head_placed_i && snapped) begin
            cal_count_d = '0;
            state_d     = StCal;
          end else if (head_placed_i && head_newer_i) begin
            // Drop a map whose snapshot can no longer come
            map_skip_o = 1'b1;
            map_d      = map_q + 1'b1;
          end
        end
      end

      // Take the frame's calendar list, which ends with a beat of its own
      StCal: begin
        if (cal_push) begin
          cal_count_d = cal_count_q + 1'b1;
        end
        if (cal_take && cal_grant_i.last) begin
          state_d = StHeader;
        end
      end

      StHeader: begin
        if (room) begin
          push           = 1'b1;
          push_beat.data = header;
          push_beat.last = (total_count == '0);
          if (total_count == '0) begin
            map_d   = map_q + 1'b1;
            state_d = StNext;
          end else if (cal_count_q != '0) begin
            state_d = StCalOut;
          end else begin
            left_d  = head_count_i[map_idx];
            state_d = StGrants;
          end
        end
      end

      StCalOut: begin
        if (room) begin
          cal_pop        = 1'b1;
          push           = 1'b1;
          push_beat.data = cal_desc;
          push_beat.last = (cal_held == CalCountW'(1)) && (head_count_i[map_idx] == '0);
          if (cal_held == CalCountW'(1)) begin
            if (head_count_i[map_idx] == '0) begin
              map_d   = map_q + 1'b1;
              state_d = StNext;
            end else begin
              left_d  = head_count_i[map_idx];
              state_d = StGrants;
            end
          end
        end
      end

      StGrants: begin
        if (left_q != '0 && room) begin
          map_read_o = 1'b1;
          if (map_read_grant_i) begin
            left_d      = left_q - 1'b1;
            last_read_d = (left_q == PieceCountW'(1));
          end
        end
        if (map_read_valid_i) begin
          push           = 1'b1;
          push_beat.data = grant;
          push_beat.last = last_read_q;
          if (last_read_q) begin
            last_read_d = 1'b0;
            map_d       = map_q + 1'b1;
            state_d     = StNext;
          end
        end
      end

      default: begin
        state_d = StNext;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= StNext;
      map_q       <= '0;
      left_q      <= '0;
      last_read_q <= 1'b0;
      held_q      <= '0;
      cal_count_q <= '0;
    end else begin
      cal_count_q <= cal_count_d;
      state_q <= state_d;
      map_q <= map_d;
      left_q <= left_d;
      last_read_q <= last_read_d;
      held_q      <= held_q + OutCountW'((state_q != StGrants) && push)
                     + OutCountW'(map_read_o && map_read_grant_i) - OutCountW'(pop);
    end
  end

  // Output buffer, counted with the reads in flight
  gd_fifo #(
    .WIDTH($bits(beat_t)),
    .DEPTH(OutDepth)
  ) u_out (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (push),
    .in_ready_o (out_ready),
    .in_data_i  (push_beat),
    .out_valid_o(out_valid),
    .out_ready_i(map_tready_i),
    .out_data_o (out_beat),
    .count_o    (out_count)
  );

  assign pop          = out_valid & map_tready_i;
  assign map_tvalid_o = out_valid;
  assign map_tdata_o  = out_beat.data;
  assign map_tlast_o  = out_beat.last;

  // The list end travels apart from the kept grants
  logic unused_cal;

  assign unused_cal = ^{cal_head.last, cal_grant_i.onu};

  // Stream checks
  `GD_ASSERT_STABLE_HS(a_map_stable, map_tvalid_o, map_tready_i, {map_tlast_o, map_tdata_o}, clk_i,
                       rst_ni)
  `GD_ASSERT(a_out_bound, (32'(held_q) <= OutDepth) && (held_q >= out_count), clk_i, rst_ni)
  `GD_ASSERT(a_out_room, push |-> out_ready, clk_i, rst_ni)
  `GD_ASSERT(a_entry_frame,
             (state_q == StGrants && map_read_valid_i) |-> (map_entry_i.frame == map_idx), clk_i,
             rst_ni)
  `GD_ASSERT(a_after_snapshot, (push && state_q == StHeader) |-> (head_seen_i > map_q), clk_i,
             rst_ni)
  `GD_ASSERT(a_cal_room, cal_take |-> cal_in_ready, clk_i, rst_ni)
  `GD_ASSERT(a_cal_list_bound, cal_push |-> (32'(cal_count_q) < CalEntries), clk_i, rst_ni)
  `GD_ASSERT(a_cal_held, (state_q == StCalOut) |-> cal_valid, clk_i, rst_ni)
  `GD_ASSERT(a_cal_empty_at_start, (state_q == StCal) |-> (cal_held == cal_count_q), clk_i, rst_ni)
  `GD_ASSERT(a_cal_before_dynamic, (state_q == StGrants) |-> (cal_held == '0), clk_i, rst_ni)
  `GD_ASSERT_STABLE_HS(a_cal_stable, cal_grant_valid_i, cal_grant_ready_o, cal_grant_i, clk_i,
                       rst_ni)
  `GD_ASSERT(a_read_when_needed, map_read_o |-> (state_q == StGrants), clk_i, rst_ni)
  `GD_ASSERT(a_no_stray_data, map_read_valid_i |-> (state_q == StGrants), clk_i, rst_ni)

endmodule
