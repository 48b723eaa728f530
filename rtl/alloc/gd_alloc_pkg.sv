// Allocator definitions

package gd_alloc_pkg;

  import gd_pkg::*;

  // Level histogram geometry
  localparam int unsigned NumBins = 64;
  localparam int unsigned BinW = 6;
  localparam int unsigned MinRefineBin = 10;

  // Largest want, W(2^18 - 1) wire words
  localparam int unsigned WantMax = 300983;

  // Largest guaranteed words of one item, W(fx) + W(a) with fx + a below 2^18
  localparam int unsigned GuaranteedItemMax = 300991;

  // Exact sums over a whole job or one pipeline
  localparam int unsigned GuaranteedSumW = $clog2(MaxAllocs * GuaranteedItemMax + 1);
  localparam int unsigned WantSumW = $clog2(MaxAllocs * WantMax + 1);
  localparam int unsigned WeightSumW = $clog2(MaxAllocs * 255 + 1);
  localparam int unsigned BinWantW = $clog2(MaxAllocs / 2 * WantMax + 1);
  localparam int unsigned BinWeightW = $clog2(MaxAllocs / 2 * 255 + 1);
  localparam int unsigned OverheadSumW = $clog2(MaxOnus * 510 + 1);
  localparam int unsigned MemberCountW = $clog2(MaxAllocs + 1);

  // Scan sums are clamped one bit above the largest capacity
  localparam int unsigned ScanW = CapW + 1;

  // Scaled want level t = w * recip
  localparam int unsigned ScaledW = WireW + RecipW;
  localparam int unsigned ExpW = $clog2(ScaledW);

  // Fill level with 24 fraction bits, kept to 16 significant bits
  localparam int unsigned LevelW = 16;
  localparam int unsigned LevelFracW = 24;
  localparam int unsigned LevelShiftW = 5;
  localparam int unsigned MaxLevelShift = CapW + RecipW - 1 - LevelW + LevelFracW - 16;
  localparam int unsigned ShareProductW = 2 * LevelW;

  // Share fraction and signed credit, in 1/256 words
  localparam int unsigned FractionW = 8;
  localparam int signed CreditMin = -(2 ** (CreditW - 1));
  localparam int signed CreditMax = 2 ** (CreditW - 1) - 1;

  // Spare word rank of an open fill member, served in this order
  localparam int unsigned NumRanks = 8;
  localparam int unsigned RankW = $clog2(NumRanks);

  typedef enum logic [RankW-1:0] {
    RankOwed7Quarters = 3'd0,
    RankOwed6Quarters = 3'd1,
    RankOwed5Quarters = 3'd2,
    RankOwed4Quarters = 3'd3,
    RankOwed3Quarters = 3'd4,
    RankOwed2Quarters = 3'd5,
    RankNear          = 3'd6,
    RankAhead         = 3'd7
  } rank_e;

  // Quarter words owed, seven at rank 0 down to two at the last quarter rank
  localparam int unsigned QuarterShift = FractionW - 2;
  localparam int unsigned TopRankQuarters = 7;
  localparam int unsigned LowRankQuarters = 2;

  // Fill membership of a work item
  typedef enum logic [1:0] {
    FillNone = 2'd0,
    FillNonAssured = 2'd1,
    FillBestEffort = 2'd2
  } fill_e;

  // Pass over the work lists
  typedef enum logic [2:0] {
    PassIdle   = 3'd0,
    PassRefine = 3'd1,
    PassOpen   = 3'd2,
    PassFloor  = 3'd3,
    PassGrant  = 3'd4,
    PassFinal  = 3'd5
  } pass_e;

  // Work list entry
  typedef struct packed {
    alloc_idx_t      index;
    gen_t            gen;
    onu_t            onu;
    profile_idx_t    profile;
    logic            fec;
    sla_words_t      base;
    fill_e           fill;
    wire_words_t     want;
    weight_t         weight;
    logic [BinW-1:0] bin;
    logic [BinW-1:0] sub_bin;
    credit_t         credit;
  } work_t;

  // One beat of grant records towards a port
  typedef struct packed {
    port_t            port;
    logic             last;
    logic [1:0]       valid;
    grant_rec_t [1:0] rec;
  } beat_t;

endpackage
