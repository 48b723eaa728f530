// Demand of the read and live copies

`include "gd_assert.svh"

module gd_est_demand
  import gd_pkg::*;
  import gd_est_pkg::*;
(
  input  logic                        clk_i,
  input  logic                        rst_ni,
  input  est_demand_t                 read_copy_i,
  input  est_demand_t                 live_copy_i,
  input  est_mode_e                   est_mode_i,
  input  words_t      [HistSlots-1:0] hist_i,
  input  rec_frame_t                  hist_last_i,
  input  rec_frame_t                  frame_i,
  input  logic        [          3:0] stale_limit_i,
  input  cycle_len_e                  cycle_len_i,
  output wire_words_t                 read_demand_o,
  output wire_words_t                 live_demand_o,
  output logic                        live_ahead_o
);

  localparam int unsigned Copies = 2;
  localparam int unsigned HalfSlots = HistSlots / 2;
  localparam int unsigned PartW = WordW + $clog2(HalfSlots);
  localparam int unsigned DiffW = OccW + 1;
  localparam int unsigned ScaledW = OccW + 2;
  localparam wire_words_t DemandMax = '1;

  est_demand_t [Copies-1:0] copy_in;

  assign copy_in[0] = read_copy_i;
  assign copy_in[1] = live_copy_i;

  // Frame of each history slot
  rec_frame_t [HistSlots-1:0] slot_frame;

  always_comb begin
    for (int k = 0; k < HistSlots; k++) begin
      slot_frame[k] = hist_last_i - rec_frame_t'(3'(hist_last_i[2:0] - 3'(k)));
    end
  end

  // Stage 1: report age, in-flight slots, traffic demand
  logic        [   Copies-1:0]                counts_d;
  logic                                       ahead_d;
  logic        [   Copies-1:0][HistSlots-1:0] slot_mask_d;
  wire_words_t [   Copies-1:0]                traffic_d;

  logic        [   Copies-1:0]                counts_q;
  logic                                       ahead_q;
  logic        [   Copies-1:0][HistSlots-1:0] slot_mask_q;
  wire_words_t [   Copies-1:0]                traffic_q;
  occ_t        [   Copies-1:0]                occ_q;
  words_t      [HistSlots-1:0]                hist_q;
  est_mode_e                                  mode_q;

  always_comb begin
    for (int c = 0; c < Copies; c++) begin
      rec_frame_t               age;
      rec_frame_t               ahead;
      logic       [ScaledW-1:0] scaled;

      age = frame_i - copy_in[c].rep_frame;
      counts_d[c] = copy_in[c].rep_valid && (age <= rec_frame_t'(stale_limit_i));

      for (int k = 0; k < HistSlots; k++) begin
        ahead = slot_frame[k] - copy_in[c].rep_frame;
        slot_mask_d[c][k] = (ahead != '0) && !ahead[RecFrameW-1];
      end

      scaled = ScaledW'(copy_in[c].tm[TmW-1:4]) << cycle_shift(cycle_len_i);
      traffic_d[c] = (scaled > ScaledW'(DemandMax)) ? DemandMax : scaled[WireW-1:0];
    end
  end

  // Flag a live report whose frame lies ahead of the job's frame after a renumbering
  rec_frame_t live_age;

  assign live_age = frame_i - live_copy_i.rep_frame;
  assign ahead_d  = live_copy_i.rep_valid && live_age[RecFrameW-1];

  always_ff @(posedge clk_i) begin
    counts_q    <= counts_d;
    ahead_q     <= ahead_d;
    slot_mask_q <= slot_mask_d;
    traffic_q   <= traffic_d;
    for (int c = 0; c < Copies; c++) begin
      occ_q[c] <= copy_in[c].occ;
    end
    hist_q <= hist_i;
    mode_q <= est_mode_i;
  end

  // Stage 2: in-flight words in two halves
  logic        [Copies-1:0][PartW-1:0] low_d;
  logic        [Copies-1:0][PartW-1:0] high_d;
  logic        [Copies-1:0][PartW-1:0] low_q;
  logic        [Copies-1:0][PartW-1:0] high_q;
  logic        [Copies-1:0]            counts2_q;
  logic                                ahead2_q;
  wire_words_t [Copies-1:0]            traffic2_q;
  occ_t        [Copies-1:0]            occ2_q;
  est_mode_e                           mode2_q;

  always_comb begin
    for (int c = 0; c < Copies; c++) begin
      low_d[c]  = '0;
      high_d[c] = '0;
      for (int k = 0; k < HalfSlots; k++) begin
        if (slot_mask_q[c][k]) begin
          low_d[c] = low_d[c] + PartW'(hist_q[k]);
        end
        if (slot_mask_q[c][k+HalfSlots]) begin
          high_d[c] = high_d[c] + PartW'(hist_q[k+HalfSlots]);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    low_q      <= low_d;
    high_q     <= high_d;
    counts2_q  <= counts_q;
    ahead2_q   <= ahead_q;
    traffic2_q <= traffic_q;
    occ2_q     <= occ_q;
    mode2_q    <= mode_q;
  end

  // Stage 3: reported words left after the in-flight words
  wire_words_t [Copies-1:0] demand_d;
  wire_words_t [Copies-1:0] demand_q;
  logic                     ahead3_q;

  always_comb begin
    for (int c = 0; c < Copies; c++) begin
      logic        [DiffW-1:0] left;
      wire_words_t             status;

      left = DiffW'(occ2_q[c]) - DiffW'(low_q[c]) - DiffW'(high_q[c]);
      if (left[DiffW-1]) begin
        status = '0;
      end else if (left[DiffW-2:WireW] != '0) begin
        status = DemandMax;
      end else begin
        status = left[WireW-1:0];
      end

      if (mode2_q == EstTraffic) begin
        demand_d[c] = traffic2_q[c];
      end else begin
        demand_d[c] = counts2_q[c] ? status : '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    demand_q <= demand_d;
    ahead3_q <= ahead2_q;
  end

  assign read_demand_o = demand_q[0];
  assign live_demand_o = demand_q[1];
  assign live_ahead_o  = ahead3_q;

  // Range checks
  `GD_ASSERT_PARAM(a_slots_param, HistSlots == 8)
  `GD_ASSERT(a_stale_range, stale_limit_i <= 4'd8, clk_i, rst_ni)

endmodule
