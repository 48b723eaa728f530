// Demand estimation types

package gd_est_pkg;

  import gd_pkg::*;

  // Demand state, held in a live and a snapshot copy
  typedef struct packed {
    logic       rep_valid;
    occ_t       occ;
    rec_frame_t rep_frame;
    tm_est_t    tm;
  } est_demand_t;

  // Est entry, one RAM word
  typedef struct packed {
    sla_entry_t             sla;
    gen_t                   gen;
    recip_t                 recip;
    est_demand_t            live;
    est_demand_t            snap;
    epoch_t                 snap_epoch;
    words_t [HistSlots-1:0] hist;
    rec_frame_t             hist_last;
    credit_t                credit;
    epoch_t                 last_grant_epoch;
    logic                   poll_pending;
  } est_entry_t;

  // Snapshot event, queued until its marker is applied
  typedef struct packed {
    logic   boundary;
    logic   job;
    frame_t map_frame;
    count_t cycle_count;
    epoch_t epoch;
  } snap_evt_t;

  // Sequencer states
  typedef enum logic [1:0] {
    EstInit  = 2'd0,
    EstRun   = 2'd1,
    EstCopy  = 2'd2,
    EstSweep = 2'd3
  } est_state_e;

  // Gather lane states
  typedef enum logic [1:0] {
    LaneIdle  = 2'd0,
    LaneDrain = 2'd1,
    LaneRun   = 2'd2,
    LaneFlush = 2'd3
  } lane_state_e;

  // Entry operations of the update pipeline
  typedef enum logic [2:0] {
    OpRecord    = 3'd0,
    OpCopy      = 3'd1,
    OpSweep     = 3'd2,
    OpWriteBack = 3'd3,
    OpTrim      = 3'd4
  } est_op_e;

  typedef struct packed {
    logic       report_valid;
    gen_t       gen;
    rec_frame_t frame;
    occ_t       occupancy;
    words_t     used;
    rec_frame_t cycle_last;
  } rec_op_t;

  typedef struct packed {
    sla_entry_t sla;
    recip_t     recip;
  } copy_op_t;

  typedef struct packed {
    rec_frame_t frame;
    logic [3:0] stale_limit;
    logic [3:0] poll_interval;
  } sweep_op_t;

  typedef struct packed {
    rec_frame_t                  first_frame;
    cycle_len_e                  cycle_len;
    words_t [MaxCycleFrames-1:0] packed_words;
    credit_t                     credit;
    logic                        credit_write;
  } wb_op_t;

  typedef struct packed {
    rec_frame_t frame;
    words_t     words;
  } trim_op_t;

  localparam int unsigned OpDataW = $bits(copy_op_t);

  typedef struct packed {
    logic [OpDataW-$bits(rec_op_t)-1:0] pad;
    rec_op_t                            op;
  } rec_op_pad_t;

  typedef struct packed {
    logic [OpDataW-$bits(sweep_op_t)-1:0] pad;
    sweep_op_t                            op;
  } sweep_op_pad_t;

  typedef struct packed {
    logic [OpDataW-$bits(wb_op_t)-1:0] pad;
    wb_op_t                            op;
  } wb_op_pad_t;

  typedef struct packed {
    logic [OpDataW-$bits(trim_op_t)-1:0] pad;
    trim_op_t                            op;
  } trim_op_pad_t;

  typedef union packed {
    rec_op_pad_t   rec;
    copy_op_t      copy;
    sweep_op_pad_t sweep;
    wb_op_pad_t    wb;
    trim_op_pad_t  trim;
  } est_op_data_u;

  // One operation on one entry. An operation without access reads and writes no entry.
  typedef struct packed {
    est_op_e      kind;
    alloc_idx_t   index;
    logic access;
    epoch_t       epoch;
    est_op_data_u data;
  } est_op_t;

  // Entry fields that the gather carries beside the demand pipeline
  typedef struct packed {
    gen_t          gen;
    onu_t          onu;
    profile_idx_t  profile;
    sla_words_t    fixed;
    sla_words_t    assured;
    sla_words_t    maximum;
    logic [SlaW:0] fixed_assured;
    elig_e         elig;
    weight_t       weight;
    recip_t        recip;
    credit_t       credit;
    logic          poll_pending;
    logic          dynamic;
    logic          onu_valid;
    logic          onu_awake;
  } gather_side_t;

  // Longest poll interval in frames
  localparam int unsigned PollFramesMax = 128;

  // Stored epoch bits of a build, all others ignored
  function automatic epoch_t epoch_mask(int unsigned bits);
    return epoch_t'((32'(1) << bits) - 1);
  endfunction

  // Frames of a cycle as a shift
  function automatic logic [1:0] cycle_shift(cycle_len_e len);
    unique case (len)
      Cycle2:  return 2'd1;
      Cycle4:  return 2'd2;
      default: return 2'd0;
    endcase
  endfunction

endpackage
