// Burst builder definitions

package gd_burst_pkg;

  import gd_pkg::*;

  // Wire word counts up to twice the longest frame, saturated above
  localparam int unsigned WireCalcW = 17;

  // Cycle contexts held from boundary to the last map
  localparam int unsigned CtxDepth = 4;
  localparam int unsigned CtxW = $clog2(CtxDepth);

  typedef logic [WireCalcW-1:0] wire_calc_t;

  // Grant record as stored in a lane
  typedef struct packed {
    alloc_idx_t   seq;
    tag_t         tag;
    profile_idx_t profile;
    wire_words_t  payload;
    wire_words_t  fill;
    elig_e        elig;
    credit_t      credit;
    logic         credit_write;
  } lane_rec_t;

  // Items of the ONU walk
  typedef enum logic [1:0] {
    ItemRecord = 2'd0,
    ItemPlaced = 2'd1,
    ItemIdle   = 2'd2,
    ItemFinal  = 2'd3
  } item_kind_e;

  typedef struct packed {
    item_kind_e   kind;
    logic         last;
    onu_t         onu;
    tag_t         tag;
    profile_idx_t profile;
    wire_words_t  payload;
    wire_words_t  fill;
    elig_e        elig;
    credit_t      credit;
    logic         credit_write;
  } walk_item_t;

  // Walk item with the wire size of its payload
  typedef struct packed {
    walk_item_t item;
    wire_calc_t wire_words;
    logic [8:0] overhead;
    logic       fec;
  } pack_item_t;

  // Placed piece in the map RAM
  typedef struct packed {
    logic [1:0]   frame;
    tag_t         tag;
    onu_t         onu;
    profile_idx_t profile;
    logic         burst_first;
    words_t       start;
    words_t       size;
    words_t       trim;
    elig_e        elig;
  } map_entry_t;

  // Burst profile of an index, none for the reserved index
  function automatic profile_t profile_of(profile_t [NumProfiles-1:0] profiles, profile_idx_t idx);
    unique case (idx)
      2'd0: return profiles[0];
      2'd1: return profiles[1];
      2'd2: return profiles[2];
      default: return '0;
    endcase
  endfunction

  // Grant descriptor, asking for a report in dynamic and report grants
  function automatic grant_desc_t grant_of(grant_kind_e kind, profile_idx_t profile,
                                           logic burst_first, tag_t tag, onu_t onu, words_t start,
                                           words_t size);
    grant_desc_t desc;
    desc                = '0;
    desc.dtype          = DescGrant;
    desc.kind           = kind;
    desc.profile        = profile;
    desc.burst_first    = burst_first;
    desc.report_request = (kind == GrantDynamic) || (kind == GrantReport);
    desc.tag            = tag;
    desc.onu            = onu;
    desc.start          = start;
    desc.size           = size;
    return desc;
  endfunction

endpackage
