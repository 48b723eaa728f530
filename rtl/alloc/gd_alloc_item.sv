// Allocator gather item pipeline

`include "gd_assert.svh"

module gd_alloc_item
  import gd_pkg::*;
  import gd_alloc_pkg::*;
(
  input  logic                           clk_i,
  input  logic                           rst_ni,
  input  logic                           valid_i,
  input  gather_item_t                   item_i,
  input  logic         [            7:0] poll_size_i,
  input  logic         [NumProfiles-1:0] fec_i,
  output logic                           valid_o,
  output logic                           work_o,
  output work_t                          entry_o,
  output wire_words_t                    guaranteed_o,
  output logic                           busy_o
);

  localparam int unsigned DiffW = WireW + 1;

  // Entries parked from stage 4 to stage 15, which is 11 cycles at one item a cycle
  localparam int unsigned ParkLatency = 11;
  localparam int unsigned ParkDepth = 16;
  localparam int unsigned ParkAddrW = $clog2(ParkDepth);

  // Item fields kept after the demand is split
  typedef struct packed {
    alloc_idx_t   index;
    gen_t         gen;
    onu_t         onu;
    profile_idx_t profile;
    sla_words_t   fixed;
    sla_words_t   assured;
    sla_words_t   maximum;
    elig_e        elig;
    weight_t      weight;
    recip_t       recip;
    credit_t      credit;
    logic         poll_pending;
  } carry_t;

  // Entry fields that wait in a register file while the wire conversions and the multiply run
  typedef struct packed {
    alloc_idx_t   index;
    gen_t         gen;
    onu_t         onu;
    profile_idx_t profile;
    logic         fec;
    sla_words_t   base;
    weight_t      weight;
    credit_t      credit;
    logic         work;
  } park_t;

  // Words carried beside the wire conversions
  typedef struct packed {
    fill_e  fill;
    recip_t recip;
    logic   poll;
  } convert_side_t;

  // Words carried beside the scaled want multiply
  typedef struct packed {
    fill_e       fill;
    wire_words_t want;
    wire_words_t guaranteed;
  } scale_side_t;

  // Stage 0 accepted item
  logic                          valid0_q;
  gather_item_t                  item0_q;

  // Stage 1 fixed words taken off
  logic                          valid1_q;
  carry_t                        item1_q;
  logic signed   [    DiffW-1:0] after_fixed_q;
  logic signed   [    DiffW-1:0] room_q;
  sla_words_t                    poll_cap_q;

  // Stage 2 assured words taken off
  logic                          valid2_q;
  carry_t                        item2_q;
  sla_words_t                    rest_q;
  logic signed   [    DiffW-1:0] after_assured_q;
  sla_words_t                    limit_q;
  sla_words_t                    poll_cap2_q;
  wire_words_t                   rest_d;
  logic signed   [    DiffW-1:0] room_assured;

  // Stage 3 parts
  logic                          valid3_q;
  carry_t                        item3_q;
  sla_words_t                    assured_part_q;
  sla_words_t                    fill_want_q;
  sla_words_t                    poll_cap3_q;
  sla_words_t                    assured_part_d;
  wire_words_t                   over_assured;
  sla_words_t                    fill_want_d;

  // Stage 4 poll, membership and conversion inputs
  logic                          valid4_q;
  sla_words_t                    fixed4_q;
  sla_words_t                    assured4_q;
  sla_words_t                    variable4_q;
  logic                          fec4_q;
  convert_side_t                 side4_q;
  sla_words_t                    poll_d;
  logic                          poll_due;
  fill_e                         fill_d;
  convert_side_t                 side4_d;
  park_t                         park_d;

  // Parked entries
  logic          [ParkAddrW-1:0] park_write_q;
  logic          [ParkAddrW-1:0] park_read_q;
  park_t                         park_rdata;

  // Wire conversions
  logic                          wire_valid;
  wire_words_t                   wire_fixed;
  wire_words_t                   wire_assured;
  wire_words_t                   wire_variable;
  convert_side_t                 wire_side;
  logic                          unused_valid_fixed;
  logic                          unused_valid_assured;
  logic                          unused_side_fixed;
  logic                          unused_side_assured;
  logic          [          2:0] wire_busy;

  // Stage 9 guaranteed words and want
  logic                          valid9_q;
  recip_t                        recip9_q;
  scale_side_t                   side9_q;
  scale_side_t                   side9_d;

  // Scaled want
  logic                          scale_valid;
  logic                          scale_busy;
  logic          [  ScaledW-1:0] scaled;
  scale_side_t                   scale_side;

  // Stage 15 exponent
  logic                          valid15_q;
  logic          [  ScaledW-1:0] scaled15_q;
  logic          [     ExpW-1:0] exp15_q;
  scale_side_t                   side15_q;
  logic          [     ExpW-1:0] exp_d;

  // Stage 16 bin and sub-bin
  logic                          valid16_q;
  logic                          work16_q;
  work_t                         entry16_q;
  wire_words_t                   guaranteed16_q;
  logic          [     BinW+1:0] mantissa;
  logic signed   [     ExpW+1:0] bin_raw;
  logic          [     BinW-1:0] bin_d;
  logic          [     BinW-1:0] sub_bin_d;
  work_t                         entry16_d;

  // Advance the valid bits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid0_q  <= 1'b0;
      valid1_q  <= 1'b0;
      valid2_q  <= 1'b0;
      valid3_q  <= 1'b0;
      valid4_q  <= 1'b0;
      valid9_q  <= 1'b0;
      valid15_q <= 1'b0;
      valid16_q <= 1'b0;
    end else begin
      valid0_q  <= valid_i;
      valid1_q  <= valid0_q;
      valid2_q  <= valid1_q;
      valid3_q  <= valid2_q;
      valid4_q  <= valid3_q;
      valid9_q  <= wire_valid;
      valid15_q <= scale_valid;
      valid16_q <= valid15_q;
    end
  end

  // Capture the item
  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      item0_q <= item_i;
    end
  end

  // Load the stages past the input every cycle. Their inputs hold while no item flows, so they
  // do not toggle then, and no enable multiplexer is spent on each bit.

  // Take the fixed words off the demand and the maximum
  always_ff @(posedge clk_i) begin
    item1_q <= '{
      index: item0_q.index,
      gen: item0_q.gen,
      onu: item0_q.onu,
      profile: item0_q.profile,
      fixed: item0_q.fixed,
      assured: item0_q.assured,
      maximum: item0_q.maximum,
      elig: item0_q.elig,
      weight: item0_q.weight,
      recip: item0_q.recip,
      credit: item0_q.credit,
      poll_pending: item0_q.poll_pending
    };
    after_fixed_q <= $signed({1'b0, item0_q.demand}) - $signed(DiffW'(item0_q.fixed));
    room_q <= $signed(DiffW'(item0_q.maximum)) - $signed(DiffW'(item0_q.fixed));
    poll_cap_q <= (SlaW'(poll_size_i) < item0_q.maximum) ? SlaW'(poll_size_i) : item0_q.maximum;
  end

  // Take the assured words off both
  assign rest_d       = (after_fixed_q < 0) ? '0 : WireW'(after_fixed_q);
  assign room_assured = room_q - $signed(DiffW'(item1_q.assured));

  always_ff @(posedge clk_i) begin
    item2_q         <= item1_q;
    rest_q          <= SlaW'(rest_d);
    after_assured_q <= $signed({1'b0, rest_d}) - $signed(DiffW'(item1_q.assured));
    limit_q         <= (room_assured < 0) ? '0 : SlaW'(room_assured);
    poll_cap2_q     <= poll_cap_q;
  end

  // Split the rest into assured words and the fill want
  assign assured_part_d = (after_assured_q < 0) ? rest_q : item2_q.assured;
  assign over_assured = (after_assured_q < 0) ? '0 : WireW'(after_assured_q);
  assign fill_want_d    = (item2_q.elig == EligNone) ? '0 :
                          (over_assured < WireW'(limit_q)) ? SlaW'(over_assured) : limit_q;

  always_ff @(posedge clk_i) begin
    item3_q        <= item2_q;
    assured_part_q <= assured_part_d;
    fill_want_q    <= fill_want_d;
    poll_cap3_q    <= poll_cap2_q;
  end

  // Look up the FEC setting of a profile
  function automatic logic profile_fec(profile_idx_t profile);
    return (32'(profile) < NumProfiles) ? fec_i[profile] : 1'b0;
  endfunction

  // Grant a poll to a due entry without other parts
  assign poll_due = item3_q.poll_pending & (item3_q.fixed == '0) & (assured_part_q == '0) &
                    (fill_want_q == '0);
  assign poll_d = poll_due ? poll_cap3_q : '0;

  always_comb begin
    fill_d = FillNone;
    if (fill_want_q != '0) begin
      if (item3_q.elig == EligNonAssured) begin
        fill_d = FillNonAssured;
      end else if (item3_q.elig == EligBestEffort) begin
        fill_d = FillBestEffort;
      end
    end
  end

  // Build the work entry
  always_comb begin
    park_d.index = item3_q.index;
    park_d.gen = item3_q.gen;
    park_d.onu = item3_q.onu;
    park_d.profile = item3_q.profile;
    park_d.fec = profile_fec(item3_q.profile);
    park_d.base = item3_q.fixed + assured_part_q + poll_d;
    park_d.weight = item3_q.weight;
    park_d.credit = item3_q.credit;
    park_d.work    = (item3_q.fixed != '0) | (assured_part_q != '0) | (fill_want_q != '0) |
                     (poll_d != '0);
    side4_d.fill = fill_d;
    side4_d.recip = item3_q.recip;
    side4_d.poll = poll_due & (poll_cap3_q != '0);
  end

  always_ff @(posedge clk_i) begin
    fixed4_q    <= item3_q.fixed;
    assured4_q  <= assured_part_q;
    variable4_q <= (fill_want_q != '0) ? fill_want_q : poll_d;
    fec4_q      <= profile_fec(item3_q.profile);
    side4_q     <= side4_d;
  end

  // Convert the parts to wire words
  gd_alloc_wire #(
    .TO_WIRE(1'b1),
    .SIDE_W (1)
  ) u_wire_fixed (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(valid4_q),
    .fec_i  (fec4_q),
    .words_i(WireW'(fixed4_q)),
    .side_i (1'b0),
    .valid_o(unused_valid_fixed),
    .words_o(wire_fixed),
    .side_o (unused_side_fixed),
    .busy_o (wire_busy[0])
  );

  gd_alloc_wire #(
    .TO_WIRE(1'b1),
    .SIDE_W (1)
  ) u_wire_assured (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(valid4_q),
    .fec_i  (fec4_q),
    .words_i(WireW'(assured4_q)),
    .side_i (1'b0),
    .valid_o(unused_valid_assured),
    .words_o(wire_assured),
    .side_o (unused_side_assured),
    .busy_o (wire_busy[1])
  );

  gd_alloc_wire #(
    .TO_WIRE(1'b1),
    .SIDE_W ($bits(convert_side_t))
  ) u_wire_variable (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(valid4_q),
    .fec_i  (fec4_q),
    .words_i(WireW'(variable4_q)),
    .side_i (side4_q),
    .valid_o(wire_valid),
    .words_o(wire_variable),
    .side_o (wire_side),
    .busy_o (wire_busy[2])
  );

  // Park the entry until its bin is known
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      park_write_q <= '0;
      park_read_q  <= '0;
    end else begin
      if (valid3_q) begin
        park_write_q <= park_write_q + 1'b1;
      end
      if (scale_valid) begin
        park_read_q <= park_read_q + 1'b1;
      end
    end
  end

  gd_ram_1r1w #(
    .DEPTH    (ParkDepth),
    .WIDTH    ($bits(park_t)),
    .HOLD_DATA(1'b0)
  ) u_park (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .read_i (scale_valid),
    .raddr_i(park_read_q),
    .rdata_o(park_rdata),
    .write_i(valid3_q),
    .waddr_i(park_write_q),
    .wdata_i(park_d)
  );

  // Sum the guaranteed words and pick the want
  assign side9_d.fill       = wire_side.fill;
  assign side9_d.want       = (wire_side.fill != FillNone) ? wire_variable : '0;
  assign side9_d.guaranteed = wire_fixed + wire_assured + (wire_side.poll ? wire_variable : '0);

  always_ff @(posedge clk_i) begin
    recip9_q <= wire_side.recip;
    side9_q  <= side9_d;
  end

  // Scale the want by the reciprocal weight
  gd_alloc_mul #(
    .A_W    (WireW),
    .B_W    (RecipW),
    .SLICE_W(4),
    .SIDE_W ($bits(scale_side_t))
  ) u_scale (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .valid_i  (valid9_q),
    .a_i      (side9_q.want),
    .b_i      (recip9_q),
    .side_i   (side9_q),
    .valid_o  (scale_valid),
    .product_o(scaled),
    .side_o   (scale_side),
    .busy_o   (scale_busy)
  );

  // Find the leading one of the scaled want
  always_comb begin
    exp_d = '0;
    for (int unsigned i = 0; i < ScaledW; i++) begin
      if (scaled[i]) begin
        exp_d = ExpW'(i);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    scaled15_q <= scaled;
    exp15_q    <= exp_d;
    side15_q   <= scale_side;
  end

  // Take the mantissa bits below the leading one
  assign mantissa = (exp15_q >= ExpW'(7)) ? (BinW + 2)'(scaled15_q >> (exp15_q - ExpW'(7))) : '0;
  assign bin_raw = $signed(
    {1'b0, exp15_q, 1'b0}
  ) - $signed(
    (ExpW + 2)'(8)
  ) + $signed(
    {{(ExpW + 1) {1'b0}}, mantissa[BinW]}
  );
  assign bin_d = (bin_raw < 0) ? '0 : (bin_raw > $signed(
    (ExpW + 2)'(NumBins - 1)
  )) ? BinW'(NumBins - 1) : BinW'(bin_raw);
  assign sub_bin_d = mantissa[BinW-1:0];

  // Join the parked entry to its want and bin
  always_comb begin
    entry16_d         = '0;
    entry16_d.index   = park_rdata.index;
    entry16_d.gen     = park_rdata.gen;
    entry16_d.onu     = park_rdata.onu;
    entry16_d.profile = park_rdata.profile;
    entry16_d.fec     = park_rdata.fec;
    entry16_d.base    = park_rdata.base;
    entry16_d.fill    = side15_q.fill;
    entry16_d.want    = side15_q.want;
    entry16_d.weight  = park_rdata.weight;
    entry16_d.credit  = park_rdata.credit;
    if (side15_q.fill != FillNone) begin
      entry16_d.bin     = bin_d;
      entry16_d.sub_bin = sub_bin_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid15_q) begin
      work16_q       <= park_rdata.work;
      entry16_q      <= entry16_d;
      guaranteed16_q <= side15_q.guaranteed;
    end
  end

  assign valid_o = valid16_q;
  assign work_o = work16_q;
  assign entry_o = entry16_q;
  assign guaranteed_o = guaranteed16_q;
  assign busy_o       = valid0_q | valid1_q | valid2_q | valid3_q | valid4_q | (|wire_busy) |
                        wire_valid | valid9_q | scale_busy | scale_valid | valid15_q | valid16_q;

  // Item checks
  `GD_ASSERT_KNOWN(a_valid_known, valid_i, clk_i, rst_ni)
  `GD_ASSERT_KNOWN_IF(a_item_known, item_i, valid_i, clk_i, rst_ni)
  `GD_ASSERT(a_profile_range, valid_i |-> (32'(item_i.profile) < NumProfiles), clk_i, rst_ni)
  `GD_ASSERT(a_elig_range, valid_i |-> (item_i.elig != 2'd3), clk_i, rst_ni)
  `GD_ASSERT(a_member_weight, valid3_q && (fill_d != FillNone) |-> (item3_q.weight != '0), clk_i,
             rst_ni)

  // Park checks
  `GD_ASSERT_PARAM(a_park_depth, ParkDepth > ParkLatency)
  `GD_ASSERT(a_park_latency, valid3_q |-> ##ParkLatency scale_valid, clk_i, rst_ni)
  `GD_ASSERT(a_park_held, scale_valid |-> (park_write_q != park_read_q), clk_i, rst_ni)

  // Parts never exceed the maximum
  logic [31:0] parts_sum;
  logic        parts_legal;

  assign parts_sum   = 32'(item3_q.fixed) + 32'(assured_part_q) + 32'(fill_want_q) + 32'(poll_d);
  assign parts_legal = 32'(item3_q.fixed) + 32'(item3_q.assured) <= 32'(item3_q.maximum);

  `GD_ASSERT(a_parts_within_maximum,
             valid3_q && parts_legal |-> (parts_sum <= 32'(item3_q.maximum)), clk_i, rst_ni)
  `GD_ASSERT(a_guaranteed_bound, valid9_q |-> (32'(side9_q.guaranteed) <= GuaranteedItemMax),
             clk_i, rst_ni)
  `GD_ASSERT(a_want_bound, valid9_q |-> (32'(side9_q.want) <= WantMax), clk_i, rst_ni)
  `GD_ASSERT(a_member_scaled, valid15_q && (side15_q.fill != FillNone) |-> (exp15_q >= ExpW'(9)),
             clk_i, rst_ni)

endmodule
