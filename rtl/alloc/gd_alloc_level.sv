// Allocator fill level

`include "gd_assert.svh"

module gd_alloc_level
  import gd_pkg::*;
  import gd_alloc_pkg::*;
(
  input  logic                   clk_i,
  input  logic                   rst_ni,
  input  logic                   start_i,
  input  cap_t                   cap_i,
  input  cap_t                   want_i,
  input  logic [ WeightSumW-1:0] weight_i,
  output logic                   done_o,
  output logic [     LevelW-1:0] level_o,
  output logic [LevelShiftW-1:0] shift_o,
  output logic                   busy_o
);

  // The weight is normalized to 18 bits, so the reciprocal is 2^34 over it
  localparam int unsigned NormW = 18;
  localparam int unsigned NormExpW = $clog2(NormW);
  localparam int unsigned RemW = NormW + 1;
  localparam int unsigned ProductW = CapW + NormW;
  localparam int unsigned ScaleW = ProductW + LevelFracW - 16;
  localparam int unsigned LevelFullW = ScaleW - 1;
  localparam int unsigned StepW = $clog2(NormW + 1);
  localparam int unsigned BitLenW = $clog2(LevelFullW + 1);

  typedef enum logic [2:0] {
    LevelIdle,
    LevelNorm,
    LevelDivide,
    LevelMultiply,
    LevelScale,
    LevelQuantize,
    LevelDone
  } level_state_e;

  level_state_e                   state_q;
  cap_t                           room_q;
  logic         [ WeightSumW-1:0] weight_q;
  logic         [   NormExpW-1:0] exp_q;
  logic         [      NormW-1:0] norm_q;
  logic         [       RemW-1:0] rem_q;
  logic         [      NormW-1:0] recip_q;
  logic         [   ProductW-1:0] product_q;
  logic         [      StepW-1:0] step_q;
  logic         [ LevelFullW-1:0] scaled_q;
  logic         [     LevelW-1:0] level_q;
  logic         [LevelShiftW-1:0] shift_q;

  logic         [   NormExpW-1:0] exp_d;
  logic                           rem_ge;
  logic         [      NormW-1:0] rem_next;
  logic         [         CapW:0] product_high;
  logic         [    BitLenW-1:0] bit_len;
  logic         [LevelShiftW-1:0] shift_d;

  // Find the exponent of the weight
  always_comb begin
    exp_d = '0;
    for (int unsigned i = 0; i < NormW; i++) begin
      if (weight_q[i]) begin
        exp_d = NormExpW'(i);
      end
    end
  end

  // Divide step, one quotient bit
  assign rem_ge = rem_q >= RemW'(norm_q);
  assign rem_next = rem_ge ? NormW'(rem_q - RemW'(norm_q)) : NormW'(rem_q);

  // Multiply step, one multiplier bit
  assign product_high = (CapW + 1)'(product_q[ProductW-1:NormW]) +
                        (recip_q[0] ? (CapW + 1)'(room_q) : '0);

  // Quantize the level to 16 significant bits
  always_comb begin
    bit_len = '0;
    for (int unsigned i = 0; i < LevelFullW; i++) begin
      if (scaled_q[i]) begin
        bit_len = BitLenW'(i + 1);
      end
    end
  end

  assign shift_d = (bit_len > BitLenW'(LevelW)) ? LevelShiftW'(bit_len - BitLenW'(LevelW)) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= LevelIdle;
      room_q    <= '0;
      weight_q  <= '0;
      exp_q     <= '0;
      norm_q    <= '0;
      rem_q     <= '0;
      recip_q   <= '0;
      product_q <= '0;
      step_q    <= '0;
      scaled_q  <= '0;
      level_q   <= '0;
      shift_q   <= '0;
    end else begin
      unique case (state_q)
        LevelIdle: begin
          if (start_i) begin
            room_q   <= cap_i - want_i;
            weight_q <= weight_i;
            state_q  <= LevelNorm;
          end
        end

        // Normalize the weight and load the dividend 2^34
        LevelNorm: begin
          exp_q   <= exp_d;
          norm_q  <= NormW'(weight_q << (NormExpW'(NormW - 1) - exp_d));
          rem_q   <= RemW'(1) << (NormW - 1);
          recip_q <= '0;
          step_q  <= StepW'(NormW);
          state_q <= LevelDivide;
        end

        // Restoring division, most significant quotient bit first
        LevelDivide: begin
          recip_q <= {recip_q[NormW-2:0], rem_ge};
          rem_q   <= {rem_next, 1'b0};
          step_q  <= step_q - 1'b1;
          if (step_q == StepW'(1)) begin
            product_q <= '0;
            step_q    <= StepW'(NormW);
            state_q   <= LevelMultiply;
          end
        end

        // Shift and add, least significant multiplier bit first
        LevelMultiply: begin
          product_q <= {product_high, product_q[NormW-1:1]};
          recip_q   <= recip_q >> 1;
          step_q    <= step_q - 1'b1;
          if (step_q == StepW'(1)) begin
            state_q <= LevelScale;
          end
        end

        // Drop the reciprocal scale and keep the level's fraction bits
        LevelScale: begin
          scaled_q <= LevelFullW'((ScaleW'(product_q) << (LevelFracW - 16)) >> (32'(exp_q) + 1));
          state_q  <= LevelQuantize;
        end

        LevelQuantize: begin
          level_q <= LevelW'(scaled_q >> shift_d);
          shift_q <= shift_d;
          state_q <= LevelDone;
        end

        LevelDone: begin
          state_q <= LevelIdle;
        end

        default: begin
          state_q <= LevelIdle;
        end
      endcase
    end
  end

  assign done_o  = state_q == LevelDone;
  assign level_o = level_q;
  assign shift_o = shift_q;
  assign busy_o  = state_q != LevelIdle;

  // Level checks
  `GD_ASSERT_KNOWN(a_start_known, start_i, clk_i, rst_ni)
  `GD_ASSERT(a_start_idle, start_i |-> (state_q == LevelIdle), clk_i, rst_ni)
  `GD_ASSERT(a_room, start_i |-> (want_i <= cap_i) && (weight_i != '0), clk_i, rst_ni)
  `GD_ASSERT(a_norm_range, (state_q == LevelDivide) |-> norm_q[NormW-1], clk_i, rst_ni)
  `GD_ASSERT_PARAM(a_weight_width, WeightSumW <= NormW)
  `GD_ASSERT_PARAM(a_shift_width, MaxLevelShift < (1 << LevelShiftW))
  `GD_ASSERT_PARAM(a_fraction_width, (LevelFracW >= 16) && (LevelFullW - LevelW <= MaxLevelShift))
  `GD_ASSERT(a_shift_range, done_o |-> (32'(shift_q) <= MaxLevelShift), clk_i, rst_ni)

  // Reciprocal of a normalized weight
  logic recip_first;
  logic recip_in_range;

  assign recip_first = (state_q == LevelMultiply) && (step_q == StepW'(NormW));
  assign recip_in_range = (recip_q > (NormW'(1) << (NormW - 2))) &&
                          (recip_q <= (NormW'(1) << (NormW - 1)));

  `GD_ASSERT(a_recip_range, recip_first |-> recip_in_range, clk_i, rst_ni)

endmodule
