// Configuration unit definitions

package gd_cfg_pkg;

  import gd_pkg::*;
  import gd_reg_pkg::*;

  localparam int unsigned DataW = 32;
  localparam int unsigned AddrW = 16;
  localparam int unsigned TblWords = 4;
  localparam int unsigned IrqEvents = 8;
  localparam int unsigned IntervalW = 3;
  localparam int unsigned PhaseW = 4;
  localparam int unsigned MaxInterval = 4;
  localparam int unsigned ReasonW = 4;

  // Calendar region sums in wire words
  localparam int unsigned RegionW = 24;

  // Start movement limit of a fixed-interval alloc in words
  localparam int unsigned JitterLimit = 256;

  typedef logic [DataW-1:0] data_t;
  typedef logic [AddrW-1:0] addr_t;
  typedef data_t [TblWords-1:0] tbl_data_t;
  typedef logic [RegionW-1:0] region_t;
  typedef logic [ReasonW-1:0] reason_t;

  typedef enum logic [1:0] {
    TableSla = 2'd0,
    TableOnu = 2'd1,
    TableCal = 2'd2
  } table_e;

  typedef enum logic [1:0] {
    CmdNone  = 2'd0,
    CmdRead  = 2'd1,
    CmdWrite = 2'd2
  } tbl_cmd_e;

  typedef enum logic [1:0] {
    CopyIdle = 2'd0,
    CopyWait = 2'd1,
    CopyRun  = 2'd2
  } copy_state_e;

  typedef enum logic [2:0] {
    TblIdle = 3'd0,
    TblHold = 3'd1,
    TblRead = 3'd2,
    TblData = 3'd3,
    TblWrite = 3'd4,
    TblWaitCheck = 3'd5,
    TblDone = 3'd6,
    TblCount = 3'd7
  } tbl_state_e;

  // Shadow calendar entry
  typedef struct packed {
    logic                 valid;
    alloc_idx_t           alloc;
    logic [IntervalW-1:0] interval;
    logic [PhaseW-1:0]    phase;
    words_t               fixed_size;
    words_t               default_size;
    words_t               max_size;
  } cal_entry_t;

  // Shadow ONU entry
  typedef struct packed {onu_entry_t entry;} onu_shadow_t;

  // Burst overhead and start movement limits
  localparam int unsigned OverheadW = 9;
  localparam int unsigned MoveW = 9;

  // Extract a field of a table word
  function automatic data_t word_field(data_t word, int unsigned lsb, int unsigned width);
    return (word >> lsb) & ((data_t'(1) << width) - data_t'(1));
  endfunction

  // Convert an SLA entry from and to its table words
  function automatic sla_entry_t sla_from_words(tbl_data_t words);
    sla_entry_t sla;
    sla.alloc_id = alloc_id_t'(word_field(words[SlaAllocIdWord], SlaAllocIdLsb, SlaAllocIdW));
    sla.onu      = onu_t'(word_field(words[SlaOnuWord], SlaOnuLsb, SlaOnuW));
    sla.valid    = word_field(words[SlaValidWord], SlaValidLsb, SlaValidW) != '0;
    sla.elig     = elig_e'(word_field(words[SlaEligWord], SlaEligLsb, SlaEligW));
    sla.est_mode = est_mode_e'(word_field(words[SlaEstModeWord], SlaEstModeLsb, SlaEstModeW));
    sla.timing   = timing_e'(word_field(words[SlaTimingWord], SlaTimingLsb, SlaTimingW));
    sla.fixed    = sla_words_t'(word_field(words[SlaFixedWord], SlaFixedLsb, SlaFixedW));
    sla.weight   = weight_t'(word_field(words[SlaWeightWord], SlaWeightLsb, SlaWeightW));
    sla.assured  = sla_words_t'(word_field(words[SlaAssuredWord], SlaAssuredLsb, SlaAssuredW));
    sla.maximum  = sla_words_t'(word_field(words[SlaMaximumWord], SlaMaximumLsb, SlaMaximumW));
    return sla;
  endfunction

  function automatic tbl_data_t sla_to_words(sla_entry_t sla);
    tbl_data_t words;
    words = '0;
    words[SlaAllocIdWord] |= data_t'(sla.alloc_id) << SlaAllocIdLsb;
    words[SlaOnuWord] |= data_t'(sla.onu) << SlaOnuLsb;
    words[SlaValidWord] |= data_t'(sla.valid) << SlaValidLsb;
    words[SlaEligWord] |= data_t'(sla.elig) << SlaEligLsb;
    words[SlaEstModeWord] |= data_t'(sla.est_mode) << SlaEstModeLsb;
    words[SlaTimingWord] |= data_t'(sla.timing) << SlaTimingLsb;
    words[SlaFixedWord] |= data_t'(sla.fixed) << SlaFixedLsb;
    words[SlaWeightWord] |= data_t'(sla.weight) << SlaWeightLsb;
    words[SlaAssuredWord] |= data_t'(sla.assured) << SlaAssuredLsb;
    words[SlaMaximumWord] |= data_t'(sla.maximum) << SlaMaximumLsb;
    return words;
  endfunction

  // Convert an ONU entry from and to its table words
  function automatic onu_shadow_t onu_from_words(tbl_data_t words);
    onu_shadow_t onu;
    onu.entry.valid = word_field(words[OnuValidWord], OnuValidLsb, OnuValidW) != '0;
    onu.entry.profile =
      profile_idx_t'(word_field(words[OnuProfileWord], OnuProfileLsb, OnuProfileW));
    onu.entry.calendar = word_field(words[OnuCalendarWord], OnuCalendarLsb, OnuCalendarW) != '0;
    onu.entry.report_alloc =
      alloc_idx_t'(word_field(words[OnuReportAllocWord], OnuReportAllocLsb, OnuReportAllocW));
    onu.entry.doze_frames =
      words_t'(word_field(words[OnuDozeFramesWord], OnuDozeFramesLsb, OnuDozeFramesW));
    onu.entry.sleep_frames =
      words_t'(word_field(words[OnuSleepFramesWord], OnuSleepFramesLsb, OnuSleepFramesW));
    onu.entry.aware_frames =
      words_t'(word_field(words[OnuAwareFramesWord], OnuAwareFramesLsb, OnuAwareFramesW));
    return onu;
  endfunction

  function automatic tbl_data_t onu_to_words(onu_shadow_t onu);
    tbl_data_t words;
    words = '0;
    words[OnuValidWord] |= data_t'(onu.entry.valid) << OnuValidLsb;
    words[OnuProfileWord] |= data_t'(onu.entry.profile) << OnuProfileLsb;
    words[OnuCalendarWord] |= data_t'(onu.entry.calendar) << OnuCalendarLsb;
    words[OnuReportAllocWord] |= data_t'(onu.entry.report_alloc) << OnuReportAllocLsb;
    words[OnuDozeFramesWord] |= data_t'(onu.entry.doze_frames) << OnuDozeFramesLsb;
    words[OnuSleepFramesWord] |= data_t'(onu.entry.sleep_frames) << OnuSleepFramesLsb;
    words[OnuAwareFramesWord] |= data_t'(onu.entry.aware_frames) << OnuAwareFramesLsb;
    return words;
  endfunction

  // Convert a calendar entry from and to its table words
  function automatic cal_entry_t cal_from_words(tbl_data_t words);
    cal_entry_t cal;
    cal.alloc = alloc_idx_t'(word_field(words[CalAllocWord], CalAllocLsb, CalAllocW));
    cal.valid = word_field(words[CalValidWord], CalValidLsb, CalValidW) != '0;
    cal.interval = IntervalW'(word_field(words[CalIntervalWord], CalIntervalLsb, CalIntervalW));
    cal.fixed_size = words_t'(word_field(words[CalFixedSizeWord], CalFixedSizeLsb, CalFixedSizeW));
    cal.phase = PhaseW'(word_field(words[CalPhaseWord], CalPhaseLsb, CalPhaseW));
    cal.default_size =
      words_t'(word_field(words[CalDefaultSizeWord], CalDefaultSizeLsb, CalDefaultSizeW));
    cal.max_size = words_t'(word_field(words[CalMaxSizeWord], CalMaxSizeLsb, CalMaxSizeW));
    return cal;
  endfunction

  function automatic tbl_data_t cal_to_words(cal_entry_t cal);
    tbl_data_t words;
    words = '0;
    words[CalAllocWord] |= data_t'(cal.alloc) << CalAllocLsb;
    words[CalValidWord] |= data_t'(cal.valid) << CalValidLsb;
    words[CalIntervalWord] |= data_t'(cal.interval) << CalIntervalLsb;
    words[CalFixedSizeWord] |= data_t'(cal.fixed_size) << CalFixedSizeLsb;
    words[CalPhaseWord] |= data_t'(cal.phase) << CalPhaseLsb;
    words[CalDefaultSizeWord] |= data_t'(cal.default_size) << CalDefaultSizeLsb;
    words[CalMaxSizeWord] |= data_t'(cal.max_size) << CalMaxSizeLsb;
    return words;
  endfunction

endpackage
