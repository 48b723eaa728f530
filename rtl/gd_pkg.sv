// Gerygone-DBA shared definitions

package gd_pkg;

  // Block sizes
  localparam int unsigned MaxPorts = 4;
  localparam int unsigned MaxOnus = 256;
  localparam int unsigned MaxAllocs = 1024;
  localparam int unsigned CalEntries = 64;
  localparam int unsigned MaxCycleFrames = 4;

  // Index and field widths
  localparam int unsigned PortW = 2;
  localparam int unsigned OnuW = 8;
  localparam int unsigned AllocW = 10;
  localparam int unsigned GenW = 4;
  localparam int unsigned AllocIdW = 14;
  localparam int unsigned FrameW = 16;
  localparam int unsigned RecFrameW = 8;
  localparam int unsigned EpochW = 16;
  localparam int unsigned WordW = 16;
  localparam int unsigned SlaW = 18;
  localparam int unsigned WireW = 19;
  localparam int unsigned OccW = 20;
  localparam int unsigned WeightW = 8;
  localparam int unsigned RecipW = 18;
  localparam int unsigned CreditW = 10;
  localparam int unsigned TmW = 24;
  localparam int unsigned HistSlots = 8;
  localparam int unsigned CapW = 20;
  localparam int unsigned CountW = 16;
  localparam int unsigned PeriodW = 17;
  localparam int unsigned ProfileW = 2;
  localparam int unsigned NumProfiles = 3;

  // Frame geometry in 32-bit upstream words
  localparam int unsigned FrameWords10G = 38880;
  localparam int unsigned FrameWords2G5 = 9720;
  localparam int unsigned NominalPeriod = 53125;
  localparam int unsigned DeadlineLead = 8500;
  // The guard covers an edge 15 cycles early, the three cycles from the sync pin to the edge
  // and a last beat that waits in the second entry of the output buffer
  localparam int unsigned DeadlineGuard = 20;
  // Fewest cycles from one snapshot of a port to the next, longer than the commit copy,
  // settling and sweep of one snapshot
  localparam int unsigned SnapshotSpacing = 4096;

  // FEC codeword: 8 parity words per 54 data words
  localparam int unsigned FecData = 54;
  localparam int unsigned FecParity = 8;

  typedef logic [PortW-1:0] port_t;
  typedef logic [OnuW-1:0] onu_t;
  typedef logic [AllocW-1:0] alloc_idx_t;
  typedef logic [GenW-1:0] gen_t;
  typedef logic [AllocIdW-1:0] alloc_id_t;
  typedef logic [FrameW-1:0] frame_t;
  typedef logic [RecFrameW-1:0] rec_frame_t;
  typedef logic [EpochW-1:0] epoch_t;
  typedef logic [WordW-1:0] words_t;
  typedef logic [SlaW-1:0] sla_words_t;
  typedef logic [WireW-1:0] wire_words_t;
  typedef logic [OccW-1:0] occ_t;
  typedef logic [WeightW-1:0] weight_t;
  typedef logic [RecipW-1:0] recip_t;
  typedef logic [CreditW-1:0] credit_t;
  typedef logic [TmW-1:0] tm_est_t;
  typedef logic [CapW-1:0] cap_t;
  typedef logic [CountW-1:0] count_t;
  typedef logic [PeriodW-1:0] period_t;
  typedef logic [ProfileW-1:0] profile_idx_t;

  localparam int unsigned CalIdxW = $clog2(CalEntries);
  typedef logic [CalIdxW-1:0] cal_idx_t;

  typedef struct packed {
    gen_t       gen;
    alloc_idx_t index;
  } tag_t;

  // Enumerations
  typedef enum logic [1:0] {
    RateOff = 2'd0,
    Rate2G5 = 2'd1,
    Rate10G = 2'd2
  } rate_e;

  typedef enum logic [1:0] {
    Cycle1 = 2'd0,
    Cycle2 = 2'd1,
    Cycle4 = 2'd2
  } cycle_len_e;

  typedef enum logic [1:0] {
    EligNone = 2'd0,
    EligNonAssured = 2'd1,
    EligBestEffort = 2'd2
  } elig_e;

  typedef enum logic {
    EstStatus  = 1'b0,
    EstTraffic = 1'b1
  } est_mode_e;

  typedef enum logic [1:0] {
    TimingDynamic = 2'd0,
    TimingFixedInterval = 2'd1,
    TimingLowLatency = 2'd2
  } timing_e;

  typedef enum logic [1:0] {
    PwrAwake = 2'd0,
    PwrDoze = 2'd1,
    PwrCyclicSleep = 2'd2,
    PwrWatchfulSleep = 2'd3
  } pwr_state_e;

  // Descriptor types, bits 63:60 of every 64-bit stream beat
  typedef enum logic [3:0] {
    DescAllocRecord = 4'h1,
    DescRangingResult = 4'h2,
    DescHint = 4'h3,
    DescWake = 4'h4,
    DescMapHeader = 4'h8,
    DescGrant = 4'h9,
    DescMapTruncated = 4'hE
  } desc_type_e;

  typedef enum logic [1:0] {
    GrantDynamic  = 2'd0,
    GrantCalendar = 2'd1,
    GrantReport   = 2'd2,
    GrantWindow   = 2'd3
  } grant_kind_e;

  // Allocation record, deframer to block
  typedef struct packed {
    desc_type_e dtype;
    logic       reserved;
    logic       report_valid;
    tag_t       tag;
    rec_frame_t frame;
    occ_t       occupancy;
    words_t     used;
  } rec_desc_t;

  // Ranging result, deframer to block
  typedef struct packed {
    desc_type_e         dtype;
    onu_t               onu;
    rec_frame_t         frame;
    logic [23:0]        reserved;
    logic signed [19:0] offset;
  } ranging_desc_t;

  // Mobile scheduling hint
  typedef struct packed {
    desc_type_e dtype;
    port_t      port;
    logic [1:0] reserved;
    alloc_id_t  alloc_id;
    logic [9:0] reserved_b;
    frame_t     target_frame;
    words_t     size;
  } hint_desc_t;

  // Wake request
  typedef struct packed {
    desc_type_e  dtype;
    port_t       port;
    logic [1:0]  reserved;
    onu_t        onu;
    logic [47:0] reserved_b;
  } wake_desc_t;

  // Map header, first beat of every map
  typedef struct packed {
    desc_type_e  dtype;
    port_t       port;
    logic [1:0]  reserved;
    frame_t      frame;
    count_t      grant_count;
    logic [23:0] reserved_b;
  } map_header_t;

  // Grant descriptor
  typedef struct packed {
    desc_type_e   dtype;
    grant_kind_e  kind;
    profile_idx_t profile;
    logic         burst_first;
    logic         report_request;
    tag_t         tag;
    onu_t         onu;
    words_t       start;
    words_t       size;
  } grant_desc_t;

  // Truncation marker, closes the maps missed since the previous marker
  typedef struct packed {
    desc_type_e dtype;
    port_t      port;
    logic [1:0] reserved;
    frame_t     frame;
    count_t     grants_sent;
    logic [6:0] reserved_b;
    logic       no_job;
    count_t     maps_missed;
  } map_trunc_t;

  // Burst profile, one of three per port
  typedef struct packed {
    logic       fec;
    logic [7:0] preamble;
    logic [7:0] guard;
  } profile_t;

  // Active port configuration, copied at each cycle boundary commit. The window grant words
  // lead, so that the fields below keep the bit positions that the unit benches drive.
  typedef struct packed {
    logic [7:0]                 window_words;
    rate_e                      rate;
    cycle_len_e                 cycle_len;
    profile_t [NumProfiles-1:0] profile;
    words_t                     snapshot_offset;
    logic [3:0]                 poll_interval_log2;
    logic [7:0]                 poll_size;
    logic [3:0]                 stale_limit;
    logic [7:0]                 report_words;
    words_t                     discovery_period;
    words_t                     window_len;
    logic [3:0]                 sync_tolerance;
    period_t                    nominal_period;
  } port_cfg_t;

  // Shadow and active SLA entry
  typedef struct packed {
    logic       valid;
    alloc_id_t  alloc_id;
    onu_t       onu;
    sla_words_t fixed;
    sla_words_t assured;
    sla_words_t maximum;
    elig_e      elig;
    weight_t    weight;
    est_mode_e  est_mode;
    timing_e    timing;
  } sla_entry_t;

  // Shadow and active ONU entry
  typedef struct packed {
    logic         valid;
    profile_idx_t profile;
    logic         calendar;
    alloc_idx_t   report_alloc;
    words_t       doze_frames;
    words_t       sleep_frames;
    words_t       aware_frames;
  } onu_entry_t;

  // Commit copy of one SLA entry into its est entry
  typedef struct packed {
    alloc_idx_t index;
    sla_entry_t sla;
    recip_t     recip;
  } sla_copy_t;

  // Commit copy of one ONU entry
  typedef struct packed {
    onu_t       onu;
    onu_entry_t entry;
  } onu_copy_t;

  // Used low-latency calendar entry as gd_hint sees it
  typedef struct packed {
    logic      valid;
    alloc_id_t alloc_id;
    words_t    max_size;
  } cal_ll_t;

  // Accepted hint, gd_hint to the hint store of its port. The target is the epoch of the
  // frame that the hint names, so a renumbering does not move it to another frame.
  typedef struct packed {
    cal_idx_t  entry;
    epoch_t    target_epoch;
    alloc_id_t alloc_id;
    words_t    size;
  } hint_write_t;

  // Calendar entry classes, in slot order
  typedef enum logic [1:0] {
    CalConstant   = 2'd0,
    CalPeriodic   = 2'd1,
    CalLowLatency = 2'd2
  } cal_class_e;

  localparam int unsigned CalEntryIntervalW = 3;
  localparam int unsigned CalEntryPhaseW = 4;

  // Calendar entry with the fields that place it, gd_cfg to gd_cal at an applied commit
  typedef struct packed {
    cal_idx_t                     index;
    logic                         used;
    cal_class_e                   cal_class;
    alloc_idx_t                   alloc;
    alloc_id_t                    alloc_id;
    onu_t                         onu;
    profile_idx_t                 profile;
    logic [CalEntryIntervalW-1:0] interval;
    logic [CalEntryPhaseW-1:0]    phase;
    words_t                       fixed_size;
    words_t                       default_size;
    words_t                       max_size;
  } cal_copy_t;

  // Slot order rank of a calendar entry, unused entries last. The interval is 0 unless the
  // entry is periodic.
  typedef struct packed {
    logic                         unused;
    onu_t                         onu;
    cal_class_e                   cal_class;
    logic [CalEntryIntervalW-1:0] interval;
  } cal_rank_t;

  // Calendar entry in map order, sorted with its rank and entry index. The size is the
  // largest size of its class, and the anchor is set on the first slot of each ONU.
  typedef struct packed {
    cal_rank_t                 rank;
    cal_idx_t                  entry;
    profile_idx_t              profile;
    logic [CalEntryPhaseW-1:0] phase;
    words_t                    size;
    logic                      first;
    words_t                    first_start;
  } cal_slot_t;

  // Alloc fields of an active calendar entry, by entry index
  typedef struct packed {
    logic                      used;
    alloc_idx_t                alloc;
    gen_t                      gen;
    logic [CalEntryPhaseW-1:0] phase;
    words_t                    default_size;
  } cal_alloc_t;

  // Frame tag of a snapshot, the low bits of the port's snapshot count. A FRAME_NUM write does
  // not change it.
  localparam int unsigned FrameTagW = 4;
  typedef logic [FrameTagW-1:0] frame_tag_t;

  // Calendar grant of one map, gd_cal to gd_burst. A beat with last set ends the list and
  // carries no grant. The frame tag leads, so that the fields below keep the bit positions that
  // the unit benches read.
  typedef struct packed {
    frame_tag_t   frame_tag;
    logic         last;
    profile_idx_t profile;
    logic         burst_first;
    tag_t         tag;
    onu_t         onu;
    words_t       start;
    words_t       size;
  } cal_grant_t;

  // Dynamic region start of each frame of a DBA cycle
  typedef words_t [MaxCycleFrames-1:0] dyn_starts_t;

  // First due calendar slot start by frame number modulo 16, all ones when none
  localparam int unsigned CalDueResidues = 16;
  typedef words_t [CalDueResidues-1:0] cal_due_t;

  // Equalization delay in words
  localparam int unsigned EqdW = 20;
  typedef logic [EqdW-1:0] eqd_t;

  // Ranging result, gd_rpt to gd_qwin
  typedef struct packed {
    onu_t                   onu;
    rec_frame_t             frame;
    logic signed [EqdW-1:0] offset;
  } rng_result_t;

  // Equalization delay post, gd_qwin to the EQD_FIFO register
  typedef struct packed {
    onu_t onu;
    eqd_t eqd;
  } eqd_post_t;

  // Window grant of one frame, gd_qwin to gd_burst. A discovery grant has onu all ones.
  typedef struct packed {
    logic   present;
    logic   discovery;
    onu_t   onu;
    words_t start;
    words_t size;
  } win_grant_t;

  typedef win_grant_t [MaxCycleFrames-1:0] win_plan_t;

  // Window field of a window grant, in place of the tag
  typedef struct packed {
    logic        ranging;
    logic [12:0] reserved;
  } win_field_t;

  // Ranging grant of a built map header, gd_burst to gd_qwin
  typedef struct packed {
    onu_t       onu;
    rec_frame_t frame;
  } rng_mark_t;

  // Power command of one ONU, gd_cfg to gd_pwr
  typedef struct packed {
    onu_t       onu;
    pwr_state_e state;
  } pwr_cmd_t;

  // Power state of one ONU as PWR_STATE reads it
  typedef struct packed {
    words_t     left;
    logic       cmd_pending;
    logic       woken;
    logic       aware;
    pwr_state_e state;
  } pwr_status_t;

  // Accepted wake request, wake intake to the gd_pwr of its port
  typedef struct packed {
    onu_t   onu;
    epoch_t stamp;
  } wake_req_t;

  // Report grant of one map, gd_pwr to gd_burst. A beat with last set ends the list and
  // carries no grant. start is the payload start of a planned slot.
  typedef struct packed {
    logic         last;
    logic         planned;
    profile_idx_t profile;
    tag_t         tag;
    onu_t         onu;
    words_t       start;
  } rep_grant_t;

  // History trim of one dynamic grant, gd_burst to gd_est
  typedef struct packed {
    alloc_idx_t index;
    frame_t     frame;
    words_t     words;
  } hist_trim_t;

  // Frame events from gd_out to the units of its port
  typedef struct packed {
    logic   frame_start;
    logic   snapshot;
    logic   boundary;
    logic   deadline;
    frame_t map_frame;
    epoch_t epoch;
    count_t cycle_count;
  } frame_evt_t;

  // Allocation record after ingest checks, gd_rpt to gd_est
  typedef struct packed {
    logic       marker;
    logic       report_valid;
    tag_t       tag;
    rec_frame_t frame;
    occ_t       occupancy;
    words_t     used;
  } est_rec_t;

  // Gather item, one est entry as the gather sees it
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
    wire_words_t  demand;
    credit_t      credit;
    logic         poll_pending;
  } gather_item_t;

  // Grant record, gd_alloc to gd_burst
  typedef struct packed {
    alloc_idx_t   index;
    gen_t         gen;
    onu_t         onu;
    profile_idx_t profile;
    wire_words_t  payload;
    wire_words_t  fill;
    elig_e        elig;
    credit_t      credit;
    logic         credit_write;
  } grant_rec_t;

  // Job summary, gd_alloc to gd_burst with the last grant record
  typedef struct packed {
    cap_t capacity;
    cap_t guaranteed;
    logic overcommit;
  } job_summary_t;

  // History and credit write-back, gd_burst to gd_est
  typedef struct packed {
    alloc_idx_t                  index;
    frame_t                      first_frame;
    cycle_len_e                  cycle_len;
    words_t [MaxCycleFrames-1:0] packed_words;
    credit_t                     credit;
    logic                        credit_write;
  } hist_wb_t;

  // Per-port event pulses counted in gd_cfg
  typedef struct packed {
    logic range_refused;
    logic record_bad_tag;
    logic record_bad_type;
    logic ranging_dropped;
    logic window_open;
    logic window_moved;
    logic window_skip;
    logic eqd_posted;
    logic eqd_lost;
    logic sync_missing;
    logic sync_relock;
    logic deadline_miss;
    logic overcommit;
    logic burst_shortened;
    logic commit_done;
    logic commit_refused;
  } port_evt_t;

  // Frame length of a rate in words
  function automatic words_t frame_words(rate_e rate);
    unique case (rate)
      Rate10G: return words_t'(FrameWords10G);
      Rate2G5: return words_t'(FrameWords2G5);
      default: return '0;
    endcase
  endfunction

  // Frames per DBA cycle
  function automatic logic [2:0] cycle_frames(cycle_len_e len);
    unique case (len)
      Cycle2:  return 3'd2;
      Cycle4:  return 3'd4;
      default: return 3'd1;
    endcase
  endfunction

endpackage
