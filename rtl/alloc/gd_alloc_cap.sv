// Allocator cycle capacity

`include "gd_assert.svh"

module gd_alloc_cap
  import gd_pkg::*;
  import gd_alloc_pkg::*;
(
  input  logic                              clk_i,
  input  logic                              rst_ni,
  input  logic                              start_i,
  input  rate_e                             rate_i,
  input  cycle_len_e                        cycle_len_i,
  input  profile_t     [   NumProfiles-1:0] profile_i,
  input  words_t       [MaxCycleFrames-1:0] dyn_start_i,
  input  logic         [  OverheadSumW-1:0] overhead_i,
  input  logic         [GuaranteedSumW-1:0] guaranteed_i,
  output logic                              done_o,
  output cap_t                              fill_cap_o,
  output job_summary_t                      summary_o
);

  localparam int unsigned RegionW = WordW + 4;
  localparam int unsigned SpareW = 12;

  logic                       region_valid_q;
  logic signed  [RegionW-1:0] region_q;
  logic         [ SpareW-1:0] spare_q;
  logic                       capacity_valid_q;
  cap_t                       capacity_q;
  logic                       done_q;
  cap_t                       fill_cap_q;
  job_summary_t               summary_q;

  logic signed  [RegionW-1:0] region_d;
  logic         [ SpareW-1:0] spare_unit;
  logic         [ SpareW-1:0] spare_d;
  logic signed  [RegionW+1:0] capacity_raw;
  logic                       overcommit;

  // Sum the dynamic regions of the cycle and find the spare overhead
  always_comb begin
    region_d   = '0;
    spare_unit = '0;
    for (int unsigned k = 0; k < MaxCycleFrames; k++) begin
      if (k < 32'(cycle_frames(cycle_len_i))) begin
        region_d = region_d + $signed(RegionW'(frame_words(rate_i))) -
          $signed(RegionW'(dyn_start_i[k]));
      end
    end
    for (int unsigned r = 0; r < NumProfiles; r++) begin
      if (SpareW'(profile_i[r].guard) + SpareW'(profile_i[r].preamble) +
          (profile_i[r].fec ? SpareW'(16) : '0) > spare_unit) begin
        spare_unit = SpareW'(profile_i[r].guard) + SpareW'(profile_i[r].preamble) +
                     (profile_i[r].fec ? SpareW'(16) : '0);
      end
    end
  end

  // Take one spare overhead for every frame after the first
  always_comb begin
    unique case (cycle_len_i)
      Cycle2:  spare_d = spare_unit;
      Cycle4:  spare_d = 3 * spare_unit;
      default: spare_d = '0;
    endcase
  end

  // Take off the ONU and spare overheads, clamping at zero
  assign capacity_raw = (RegionW + 2)'(region_q) - $signed(
    (RegionW + 2)'(overhead_i)
  ) - $signed(
    (RegionW + 2)'(spare_q)
  );

  // Compare the guaranteed words in two parts, the capacity being below 2^20
  assign overcommit = ((guaranteed_i >> CapW) != '0) | (CapW'(guaranteed_i) > capacity_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      region_valid_q   <= 1'b0;
      region_q         <= '0;
      spare_q          <= '0;
      capacity_valid_q <= 1'b0;
      capacity_q       <= '0;
      done_q           <= 1'b0;
      fill_cap_q       <= '0;
      summary_q        <= '0;
    end else begin
      region_valid_q   <= start_i;
      capacity_valid_q <= region_valid_q;
      done_q           <= capacity_valid_q;
      if (start_i) begin
        region_q <= region_d;
        spare_q  <= spare_d;
      end
      if (region_valid_q) begin
        capacity_q <= (capacity_raw < 0) ? '0 : CapW'(capacity_raw);
      end
      if (capacity_valid_q) begin
        fill_cap_q <= overcommit ? '0 : capacity_q - CapW'(guaranteed_i);
        summary_q <= '{
          capacity: capacity_q,
          guaranteed: ((guaranteed_i >> CapW) != '0) ? '1 : CapW'(guaranteed_i),
          overcommit: overcommit
        };
      end
    end
  end

  assign done_o     = done_q;
  assign fill_cap_o = fill_cap_q;
  assign summary_o  = summary_q;

  // Capacity checks
  `GD_ASSERT_KNOWN(a_start_known, start_i, clk_i, rst_ni)
  `GD_ASSERT(a_start_idle, start_i |-> !region_valid_q && !capacity_valid_q, clk_i, rst_ni)
  `GD_ASSERT(a_capacity_range, 32'(capacity_q) <= MaxCycleFrames * FrameWords10G, clk_i, rst_ni)
  `GD_ASSERT(a_spare_range, 32'(spare_q) <= 3 * (2 * 255 + 16), clk_i, rst_ni)

endmodule
