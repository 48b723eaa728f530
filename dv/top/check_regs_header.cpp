// Register header against the harness

#include "gd_model.h"
#include "tb_common.h"
#include "tb_tables.h"

// Include the header last so that its macros cannot reach the other headers
#include "gd_regs.h"

namespace tb {
namespace {

// Global offsets
static_assert(GD_ID == kRegId, "ID");
static_assert(GD_VERSION == kRegVersion, "VERSION");
static_assert(GD_CONFIG == kRegConfig, "CONFIG");
static_assert(GD_STATUS == kRegStatus, "STATUS");
static_assert(GD_IRQ_STATUS == kRegIrqStatus, "IRQ_STATUS");
static_assert(GD_IRQ_ENABLE == kRegIrqEnable, "IRQ_ENABLE");
static_assert(GD_IRQ_GLB == kRegIrqGlb, "IRQ_GLB");
static_assert(GD_IRQ_GLB_EN == kRegIrqGlbEn, "IRQ_GLB_EN");
static_assert(GD_TBL_SEL == kRegTblSel, "TBL_SEL");
static_assert(GD_TBL_CMD == kRegTblCmd, "TBL_CMD");
static_assert(GD_TBL_DATA0 == kRegTblData0, "TBL_DATA0");
static_assert(GD_TBL_DATA1 == kRegTblData0 + 4, "TBL_DATA1");
static_assert(GD_TBL_DATA2 == kRegTblData0 + 8, "TBL_DATA2");
static_assert(GD_TBL_DATA3 == kRegTblData0 + 12, "TBL_DATA3");
static_assert(GD_HINT_LATE == kRegHintLate, "HINT_LATE");
static_assert(GD_HINT_FAR == kRegHintFar, "HINT_FAR");
static_assert(GD_HINT_UNKNOWN == kRegHintUnknown, "HINT_UNKNOWN");
static_assert(GD_HINT_SIZE == kRegHintSize, "HINT_SIZE");
static_assert(GD_HINT_STALE == kRegHintStale, "HINT_STALE");
static_assert(GD_HINT_TYPE == kRegHintType, "HINT_TYPE");
static_assert(GD_WAKE_DROP == kRegWakeDrop, "WAKE_DROP");
static_assert(GD_WAKE_TYPE == kRegWakeType, "WAKE_TYPE");

// Port offsets
static_assert(GD_PORT_CTRL == kPortCtrl, "PORT_CTRL");
static_assert(GD_COMMIT == kPortCommit, "COMMIT");
static_assert(GD_FRAME_NUM == kPortFrameNum, "FRAME_NUM");
static_assert(GD_SNAPSHOT == kPortSnapshot, "SNAPSHOT");
static_assert(GD_SYNC == kPortSync, "SYNC");
static_assert(GD_PROFILE0 == kPortProfile0, "PROFILE0");
static_assert(GD_PROFILE1 == kPortProfile0 + 4, "PROFILE1");
static_assert(GD_PROFILE2 == kPortProfile0 + 8, "PROFILE2");
static_assert(GD_POLL == kPortPoll, "POLL");
static_assert(GD_STALE == kPortStale, "STALE");
static_assert(GD_DISCOVERY == kPortDiscovery, "DISCOVERY");
static_assert(GD_REPORT == kPortReport, "REPORT");
static_assert(GD_PORT_STATUS == kPortStatus, "port STATUS");
static_assert(GD_PERIOD == kPortPeriod, "PERIOD");
static_assert(GD_MAP_END == kPortMapEnd, "MAP_END");
static_assert(GD_MIN_MARGIN == kPortMinMargin, "MIN_MARGIN");
static_assert(GD_CNT_BAD_TAG == kPortCntBadTag, "CNT_BAD_TAG");
static_assert(GD_CNT_BAD_TYPE == kPortCntBadType, "CNT_BAD_TYPE");
static_assert(GD_CNT_RANGING == kPortCntRanging, "CNT_RANGING");
static_assert(GD_CNT_MISS == kPortCntMiss, "CNT_MISS");
static_assert(GD_CNT_SYNC_MISS == kPortCntSyncMiss, "CNT_SYNC_MISS");
static_assert(GD_CNT_RELOCK == kPortCntRelock, "CNT_RELOCK");
static_assert(GD_CNT_OVERCOMMIT == kPortCntOvercommit, "CNT_OVERCOMMIT");
static_assert(GD_CNT_SHORTENED == kPortCntShortened, "CNT_SHORTENED");
static_assert(GD_CNT_REFUSED == kPortCntRefused, "CNT_REFUSED");
static_assert(GD_CNT_WIN_OPEN == kPortCntWinOpen, "CNT_WIN_OPEN");
static_assert(GD_CNT_WIN_MOVED == kPortCntWinMoved, "CNT_WIN_MOVED");
static_assert(GD_CNT_WIN_SKIP == kPortCntWinSkip, "CNT_WIN_SKIP");
static_assert(GD_CNT_EQD_LOST == kPortCntEqdLost, "CNT_EQD_LOST");
static_assert(GD_CNT_RANGE_REFUSED == kPortCntRangeRefused, "CNT_RANGE_REFUSED");
static_assert(GD_PWR_CMD == kPortPwrCmd, "PWR_CMD");
static_assert(GD_PWR_STATE == kPortPwrState, "PWR_STATE");
static_assert(GD_RANGE_CMD == kPortRangeCmd, "RANGE_CMD");
static_assert(GD_EQD_FIFO == kPortEqdFifo, "EQD_FIFO");

// Port blocks of every port of the full build
constexpr bool port_blocks_match() {
  for (int port = 0; port < kPorts; ++port) {
    if (GD_PORT_BASE(port) != port_reg(port, 0)) return false;
    if (GD_PORT_BASE(port) + GD_EQD_FIFO != port_reg(port, kPortEqdFifo)) return false;
  }
  return true;
}
static_assert(port_blocks_match(), "GD_PORT_BASE");

// Register fields, shift and mask together
constexpr bool is_field(uint32_t shift, uint32_t mask) {
  return mask != 0 && ((mask >> shift) & 1) != 0 && (mask & ((1u << shift) - 1)) == 0;
}

static_assert(is_field(GD_CONFIG_NUM_PORTS_SHIFT, GD_CONFIG_NUM_PORTS_MASK) &&
                  is_field(GD_CONFIG_NUM_ONUS_SHIFT, GD_CONFIG_NUM_ONUS_MASK) &&
                  is_field(GD_CONFIG_NUM_ALLOCS_SHIFT, GD_CONFIG_NUM_ALLOCS_MASK),
              "CONFIG shifts");
static_assert((GD_CONFIG_NUM_PORTS_MASK | GD_CONFIG_NUM_ONUS_MASK | GD_CONFIG_NUM_ALLOCS_MASK) == kConfigBits,
              "CONFIG fields");
static_assert(GD_CONFIG_NUM_PORTS_SHIFT == 0 && GD_CONFIG_NUM_ONUS_SHIFT == 4 && GD_CONFIG_NUM_ALLOCS_SHIFT == 16,
              "CONFIG as the harness reads it");
static_assert(GD_STATUS_INIT_DONE_MASK == kStatusBits && GD_STATUS_INIT_DONE_SHIFT == 0, "STATUS fields");
static_assert(is_field(GD_TBL_SEL_TABLE_SHIFT, GD_TBL_SEL_TABLE_MASK) && is_field(GD_TBL_SEL_PORT_SHIFT, GD_TBL_SEL_PORT_MASK) &&
                  is_field(GD_TBL_SEL_INDEX_SHIFT, GD_TBL_SEL_INDEX_MASK),
              "TBL_SEL shifts");
static_assert((GD_TBL_SEL_TABLE_MASK | GD_TBL_SEL_PORT_MASK | GD_TBL_SEL_INDEX_MASK) == kTblSelBits, "TBL_SEL fields");
static_assert(GD_TBL_SEL_PORT_SHIFT == 8 && GD_TBL_SEL_INDEX_SHIFT == 16, "TBL_SEL as the harness writes it");
static_assert(is_field(GD_PORT_CTRL_RATE_SHIFT, GD_PORT_CTRL_RATE_MASK) &&
                  is_field(GD_PORT_CTRL_CYCLE_LEN_SHIFT, GD_PORT_CTRL_CYCLE_LEN_MASK),
              "PORT_CTRL shifts");
static_assert((GD_PORT_CTRL_RATE_MASK | GD_PORT_CTRL_CYCLE_LEN_MASK) == kPortCtrlBits, "PORT_CTRL fields");
static_assert(is_field(GD_COMMIT_REQUEST_SHIFT, GD_COMMIT_REQUEST_MASK) &&
                  is_field(GD_COMMIT_PENDING_SHIFT, GD_COMMIT_PENDING_MASK) &&
                  is_field(GD_COMMIT_REFUSED_SHIFT, GD_COMMIT_REFUSED_MASK) &&
                  is_field(GD_COMMIT_REASON_SHIFT, GD_COMMIT_REASON_MASK) &&
                  is_field(GD_COMMIT_APPLIED_SHIFT, GD_COMMIT_APPLIED_MASK),
              "COMMIT shifts");
static_assert(GD_COMMIT_REQUEST_MASK == 1, "COMMIT request");
static_assert((GD_COMMIT_PENDING_MASK | GD_COMMIT_REFUSED_MASK | GD_COMMIT_REASON_MASK | GD_COMMIT_APPLIED_MASK) ==
                  kCommitBits,
              "COMMIT fields");
static_assert(GD_FRAME_NUM_NUMBER_MASK == kFrameNumBits && GD_FRAME_NUM_NUMBER_SHIFT == 0, "FRAME_NUM fields");
static_assert(GD_SNAPSHOT_OFFSET_MASK == kSnapshotBits && GD_SNAPSHOT_OFFSET_SHIFT == 0, "SNAPSHOT fields");
static_assert(is_field(GD_SYNC_PERIOD_SHIFT, GD_SYNC_PERIOD_MASK) && is_field(GD_SYNC_TOLERANCE_SHIFT, GD_SYNC_TOLERANCE_MASK),
              "SYNC shifts");
static_assert((GD_SYNC_PERIOD_MASK | GD_SYNC_TOLERANCE_MASK) == kSyncBits, "SYNC fields");
static_assert(is_field(GD_PROFILE0_GUARD_SHIFT, GD_PROFILE0_GUARD_MASK) &&
                  is_field(GD_PROFILE0_PREAMBLE_SHIFT, GD_PROFILE0_PREAMBLE_MASK) &&
                  is_field(GD_PROFILE0_FEC_SHIFT, GD_PROFILE0_FEC_MASK),
              "PROFILE shifts");
static_assert((GD_PROFILE0_GUARD_MASK | GD_PROFILE0_PREAMBLE_MASK | GD_PROFILE0_FEC_MASK) == kProfileBits,
              "PROFILE fields");
static_assert(is_field(GD_POLL_INTERVAL_SHIFT, GD_POLL_INTERVAL_MASK) && is_field(GD_POLL_SIZE_SHIFT, GD_POLL_SIZE_MASK),
              "POLL shifts");
static_assert((GD_POLL_INTERVAL_MASK | GD_POLL_SIZE_MASK) == kPollBits, "POLL fields");
static_assert(GD_STALE_LIMIT_MASK == kStaleBits && GD_STALE_LIMIT_SHIFT == 0, "STALE fields");
static_assert(is_field(GD_DISCOVERY_PERIOD_SHIFT, GD_DISCOVERY_PERIOD_MASK) &&
                  is_field(GD_DISCOVERY_WINDOW_SHIFT, GD_DISCOVERY_WINDOW_MASK),
              "DISCOVERY shifts");
static_assert((GD_DISCOVERY_PERIOD_MASK | GD_DISCOVERY_WINDOW_MASK) == kDiscoveryBits, "DISCOVERY fields");
static_assert(is_field(GD_REPORT_WORDS_SHIFT, GD_REPORT_WORDS_MASK) && is_field(GD_REPORT_WINDOW_SHIFT, GD_REPORT_WINDOW_MASK),
              "REPORT shifts");
static_assert((GD_REPORT_WORDS_MASK | GD_REPORT_WINDOW_MASK) == kReportBits, "REPORT fields");
static_assert(GD_PERIOD_VALUE_MASK == kCycleCountBits && GD_PERIOD_VALUE_SHIFT == 0, "PERIOD fields");
static_assert(GD_MAP_END_CYCLES_MASK == kCycleCountBits && GD_MAP_END_CYCLES_SHIFT == 0, "MAP_END fields");
static_assert(GD_MIN_MARGIN_CYCLES_MASK == kCycleCountBits && GD_MIN_MARGIN_CYCLES_SHIFT == 0, "MIN_MARGIN fields");
static_assert(is_field(GD_PWR_CMD_ONU_SHIFT, GD_PWR_CMD_ONU_MASK) && is_field(GD_PWR_CMD_STATE_SHIFT, GD_PWR_CMD_STATE_MASK),
              "PWR_CMD shifts");
static_assert((GD_PWR_CMD_ONU_MASK | GD_PWR_CMD_STATE_MASK) == kPwrCmdBits, "PWR_CMD fields");
static_assert(is_field(GD_PWR_STATE_ONU_SHIFT, GD_PWR_STATE_ONU_MASK) &&
                  is_field(GD_PWR_STATE_STATE_SHIFT, GD_PWR_STATE_STATE_MASK) &&
                  is_field(GD_PWR_STATE_AWARE_SHIFT, GD_PWR_STATE_AWARE_MASK) &&
                  is_field(GD_PWR_STATE_WOKEN_SHIFT, GD_PWR_STATE_WOKEN_MASK) &&
                  is_field(GD_PWR_STATE_CMD_PENDING_SHIFT, GD_PWR_STATE_CMD_PENDING_MASK) &&
                  is_field(GD_PWR_STATE_TIMER_SHIFT, GD_PWR_STATE_TIMER_MASK),
              "PWR_STATE shifts");
static_assert((GD_PWR_STATE_ONU_MASK | GD_PWR_STATE_STATE_MASK | GD_PWR_STATE_AWARE_MASK | GD_PWR_STATE_WOKEN_MASK |
               GD_PWR_STATE_CMD_PENDING_MASK | GD_PWR_STATE_TIMER_MASK) == kPwrStateBits,
              "PWR_STATE fields");
static_assert(GD_RANGE_CMD_ONU_MASK == kRangeCmdBits && GD_RANGE_CMD_ONU_SHIFT == 0, "RANGE_CMD fields");
static_assert(is_field(GD_EQD_FIFO_EQD_SHIFT, GD_EQD_FIFO_EQD_MASK) && is_field(GD_EQD_FIFO_ONU_SHIFT, GD_EQD_FIFO_ONU_MASK) &&
                  is_field(GD_EQD_FIFO_VALID_SHIFT, GD_EQD_FIFO_VALID_MASK),
              "EQD_FIFO shifts");
static_assert((GD_EQD_FIFO_EQD_MASK | GD_EQD_FIFO_ONU_MASK | GD_EQD_FIFO_VALID_MASK) == kEqdFifoBits, "EQD_FIFO fields");

// Port STATUS bits
constexpr uint32_t bit(int position) { return 1u << position; }
static_assert(GD_PORT_STATUS_SYNC_MISSING_MASK == bit(kStSyncMissing), "STATUS sync missing");
static_assert(GD_PORT_STATUS_SYNC_RELOCK_MASK == bit(kStSyncRelock), "STATUS sync re-lock");
static_assert(GD_PORT_STATUS_DEADLINE_MISS_MASK == bit(kStDeadlineMiss), "STATUS deadline miss");
static_assert(GD_PORT_STATUS_OVERCOMMIT_MASK == bit(kStOvercommit), "STATUS overcommit");
static_assert(GD_PORT_STATUS_BURST_SHORTENED_MASK == bit(kStShortened), "STATUS burst shortened");
static_assert(GD_PORT_STATUS_COMMIT_REFUSED_MASK == bit(kStRefused), "STATUS commit refused");
static_assert(GD_PORT_STATUS_BAD_TAG_MASK == bit(kStBadTag), "STATUS bad tag");
static_assert(GD_PORT_STATUS_BAD_TYPE_MASK == bit(kStBadType), "STATUS bad type");
static_assert(GD_PORT_STATUS_RANGING_DROPPED_MASK == bit(kStRangingDrop), "STATUS ranging dropped");
static_assert(GD_PORT_STATUS_WINDOW_SKIPPED_MASK == bit(kStWindowSkip), "STATUS window skipped");
static_assert(GD_PORT_STATUS_EQD_LOST_MASK == bit(kStEqdLost), "STATUS EQD lost");
static_assert(GD_PORT_STATUS_RANGE_REFUSED_MASK == bit(kStRangeRefused), "STATUS range refused");
static_assert(GD_PORT_STATUS_LOCKED_MASK == bit(kStLocked), "STATUS locked");
static_assert(GD_PORT_STATUS_FRAME_PENDING_MASK == bit(kStFramePending), "STATUS frame pending");
static_assert(GD_PORT_STATUS_SYNC_MISSING_SHIFT == kStSyncMissing && GD_PORT_STATUS_SYNC_RELOCK_SHIFT == kStSyncRelock &&
                  GD_PORT_STATUS_DEADLINE_MISS_SHIFT == kStDeadlineMiss &&
                  GD_PORT_STATUS_OVERCOMMIT_SHIFT == kStOvercommit &&
                  GD_PORT_STATUS_BURST_SHORTENED_SHIFT == kStShortened &&
                  GD_PORT_STATUS_COMMIT_REFUSED_SHIFT == kStRefused && GD_PORT_STATUS_BAD_TAG_SHIFT == kStBadTag &&
                  GD_PORT_STATUS_BAD_TYPE_SHIFT == kStBadType &&
                  GD_PORT_STATUS_RANGING_DROPPED_SHIFT == kStRangingDrop &&
                  GD_PORT_STATUS_WINDOW_SKIPPED_SHIFT == kStWindowSkip && GD_PORT_STATUS_EQD_LOST_SHIFT == kStEqdLost &&
                  GD_PORT_STATUS_RANGE_REFUSED_SHIFT == kStRangeRefused && GD_PORT_STATUS_LOCKED_SHIFT == kStLocked &&
                  GD_PORT_STATUS_FRAME_PENDING_SHIFT == kStFramePending,
              "STATUS shifts");
static_assert((GD_PORT_STATUS_SYNC_MISSING_MASK | GD_PORT_STATUS_SYNC_RELOCK_MASK | GD_PORT_STATUS_DEADLINE_MISS_MASK |
               GD_PORT_STATUS_OVERCOMMIT_MASK | GD_PORT_STATUS_BURST_SHORTENED_MASK |
               GD_PORT_STATUS_COMMIT_REFUSED_MASK | GD_PORT_STATUS_BAD_TAG_MASK | GD_PORT_STATUS_BAD_TYPE_MASK |
               GD_PORT_STATUS_RANGING_DROPPED_MASK | GD_PORT_STATUS_WINDOW_SKIPPED_MASK |
               GD_PORT_STATUS_EQD_LOST_MASK | GD_PORT_STATUS_RANGE_REFUSED_MASK | GD_PORT_STATUS_LOCKED_MASK |
               GD_PORT_STATUS_FRAME_PENDING_MASK) == kPortStatusBits,
              "STATUS fields");

// Reset values that the harness keeps
static_assert(GD_SYNC_RESET == (kNominalPeriod | (kResetTolerance << 24)), "SYNC reset");
static_assert(GD_PERIOD_RESET == kNominalPeriod, "PERIOD reset");

// Table entries: each field at its largest value lands exactly on its mask
constexpr SlaFields sla_only(uint32_t SlaFields::*member, uint32_t value) {
  SlaFields f{};
  f.valid = false;
  f.maximum = 0;
  f.*member = value;
  return f;
}
static_assert(GD_TBL_SLA == 0 && GD_TBL_ONU == 1 && GD_TBL_CAL == 2, "table numbers");
static_assert(sla_words(sla_only(&SlaFields::alloc_id, ~0u))[0] == GD_SLA_W0_ALLOC_ID_MASK, "SLA alloc_id");
static_assert(sla_words(sla_only(&SlaFields::onu, ~0u))[0] == GD_SLA_W0_ONU_MASK, "SLA onu");
static_assert(sla_words(SlaFields{true, 0, 0, 0, 0, 0, 0, 0, 0, 0})[0] == GD_SLA_W0_VALID_MASK, "SLA valid");
static_assert(sla_words(sla_only(&SlaFields::elig, ~0u))[0] == GD_SLA_W0_ELIG_MASK, "SLA elig");
static_assert(sla_words(sla_only(&SlaFields::est_mode, ~0u))[0] == GD_SLA_W0_EST_MODE_MASK, "SLA est_mode");
static_assert(sla_words(sla_only(&SlaFields::timing, ~0u))[0] == GD_SLA_W0_TIMING_MASK, "SLA timing");
static_assert(sla_words(sla_only(&SlaFields::fixed, ~0u))[1] == GD_SLA_W1_FIXED_MASK, "SLA fixed");
static_assert(sla_words(sla_only(&SlaFields::weight, ~0u))[1] == GD_SLA_W1_WEIGHT_MASK, "SLA weight");
static_assert(sla_words(sla_only(&SlaFields::assured, ~0u))[2] == GD_SLA_W2_ASSURED_MASK, "SLA assured");
static_assert(sla_words(sla_only(&SlaFields::maximum, ~0u))[3] == GD_SLA_W3_MAXIMUM_MASK, "SLA maximum");
static_assert(kSlaMask[0] == (GD_SLA_W0_ALLOC_ID_MASK | GD_SLA_W0_ONU_MASK | GD_SLA_W0_VALID_MASK | GD_SLA_W0_ELIG_MASK |
                              GD_SLA_W0_EST_MODE_MASK | GD_SLA_W0_TIMING_MASK) &&
                  kSlaMask[1] == (GD_SLA_W1_FIXED_MASK | GD_SLA_W1_WEIGHT_MASK) &&
                  kSlaMask[2] == GD_SLA_W2_ASSURED_MASK && kSlaMask[3] == GD_SLA_W3_MAXIMUM_MASK,
              "SLA mask");
static_assert(GD_SLA_W0_ALLOC_ID_SHIFT == 0 && GD_SLA_W0_ONU_SHIFT == 16 && GD_SLA_W0_VALID_SHIFT == 24 &&
                  GD_SLA_W0_ELIG_SHIFT == 25 && GD_SLA_W0_EST_MODE_SHIFT == 27 && GD_SLA_W0_TIMING_SHIFT == 28 &&
                  GD_SLA_W1_FIXED_SHIFT == 0 && GD_SLA_W1_WEIGHT_SHIFT == 24 && GD_SLA_W2_ASSURED_SHIFT == 0 &&
                  GD_SLA_W3_MAXIMUM_SHIFT == 0,
              "SLA shifts");

constexpr OnuFields onu_only(uint32_t OnuFields::*member, uint32_t value) {
  OnuFields f{};
  f.valid = false;
  f.*member = value;
  return f;
}
static_assert(onu_words(OnuFields{true, 0, false, 0, 0, 0, 0})[0] == GD_ONU_W0_VALID_MASK, "ONU valid");
static_assert(onu_words(onu_only(&OnuFields::profile, ~0u))[0] == GD_ONU_W0_PROFILE_MASK, "ONU profile");
static_assert(onu_words(OnuFields{false, 0, true, 0, 0, 0, 0})[0] == GD_ONU_W0_CALENDAR_MASK, "ONU calendar");
static_assert(onu_words(onu_only(&OnuFields::report_alloc, ~0u))[0] == GD_ONU_W0_REPORT_ALLOC_MASK, "ONU report_alloc");
static_assert(onu_words(onu_only(&OnuFields::doze, ~0u))[1] == GD_ONU_W1_DOZE_FRAMES_MASK, "ONU doze_frames");
static_assert(onu_words(onu_only(&OnuFields::sleep, ~0u))[1] == GD_ONU_W1_SLEEP_FRAMES_MASK, "ONU sleep_frames");
static_assert(onu_words(onu_only(&OnuFields::aware, ~0u))[2] == GD_ONU_W2_AWARE_FRAMES_MASK, "ONU aware_frames");
static_assert(kOnuMask[0] == (GD_ONU_W0_VALID_MASK | GD_ONU_W0_PROFILE_MASK | GD_ONU_W0_CALENDAR_MASK |
                              GD_ONU_W0_REPORT_ALLOC_MASK) &&
                  kOnuMask[1] == (GD_ONU_W1_DOZE_FRAMES_MASK | GD_ONU_W1_SLEEP_FRAMES_MASK) &&
                  kOnuMask[2] == GD_ONU_W2_AWARE_FRAMES_MASK && kOnuMask[3] == 0,
              "ONU mask");
static_assert(GD_ONU_W0_VALID_SHIFT == 0 && GD_ONU_W0_PROFILE_SHIFT == 1 && GD_ONU_W0_CALENDAR_SHIFT == 3 &&
                  GD_ONU_W0_REPORT_ALLOC_SHIFT == 8 && GD_ONU_W1_DOZE_FRAMES_SHIFT == 0 &&
                  GD_ONU_W1_SLEEP_FRAMES_SHIFT == 16 && GD_ONU_W2_AWARE_FRAMES_SHIFT == 0,
              "ONU shifts");

constexpr CalFields cal_only(uint32_t CalFields::*member, uint32_t value) {
  CalFields f{};
  f.valid = false;
  f.*member = value;
  return f;
}
static_assert(cal_words(cal_only(&CalFields::alloc, ~0u))[0] == GD_CAL_W0_ALLOC_MASK, "CAL alloc");
static_assert(cal_words(CalFields{0, true, 0, 0, 0, 0, 0})[0] == GD_CAL_W0_VALID_MASK, "CAL valid");
static_assert(cal_words(cal_only(&CalFields::interval, ~0u))[0] == GD_CAL_W0_INTERVAL_MASK, "CAL interval");
static_assert(cal_words(cal_only(&CalFields::fixed_size, ~0u))[1] == GD_CAL_W1_FIXED_SIZE_MASK, "CAL fixed_size");
static_assert(cal_words(cal_only(&CalFields::phase, ~0u))[1] == GD_CAL_W1_PHASE_MASK, "CAL phase");
static_assert(cal_words(cal_only(&CalFields::default_size, ~0u))[2] == GD_CAL_W2_DEFAULT_SIZE_MASK, "CAL default_size");
static_assert(cal_words(cal_only(&CalFields::max_size, ~0u))[2] == GD_CAL_W2_MAX_SIZE_MASK, "CAL max_size");
static_assert(kCalMask[0] == (GD_CAL_W0_ALLOC_MASK | GD_CAL_W0_VALID_MASK | GD_CAL_W0_INTERVAL_MASK) &&
                  kCalMask[1] == (GD_CAL_W1_FIXED_SIZE_MASK | GD_CAL_W1_PHASE_MASK) &&
                  kCalMask[2] == (GD_CAL_W2_DEFAULT_SIZE_MASK | GD_CAL_W2_MAX_SIZE_MASK) && kCalMask[3] == 0,
              "CAL mask");
static_assert(GD_CAL_W0_ALLOC_SHIFT == 0 && GD_CAL_W0_VALID_SHIFT == 16 && GD_CAL_W0_INTERVAL_SHIFT == 24 &&
                  GD_CAL_W1_FIXED_SIZE_SHIFT == 0 && GD_CAL_W1_PHASE_SHIFT == 16 && GD_CAL_W2_DEFAULT_SIZE_SHIFT == 0 &&
                  GD_CAL_W2_MAX_SIZE_SHIFT == 16,
              "CAL shifts");

// Table commands and the interrupt layout that the harness uses
static_assert(GD_TBL_CMD_READ == 1 && GD_TBL_CMD_WRITE == 2, "TBL_CMD values");
static_assert(GD_IRQ_PORT_STRIDE == 8 && GD_IRQ_DEADLINE_MISS == 0 && GD_IRQ_SYNC == 1 && GD_IRQ_OVERCOMMIT == 2 &&
                  GD_IRQ_BURST_SHORTENED == 3 && GD_IRQ_COMMIT_DONE == 4 && GD_IRQ_COMMIT_REFUSED == 5 &&
                  GD_IRQ_RECORD_DROPPED == 6 && GD_IRQ_EQD_READY == 7,
              "IRQ_STATUS events");
static_assert(GD_IRQ_BIT(1, 7) == (1u << 15) && GD_IRQ_BIT(3, 0) == (1u << 24), "GD_IRQ_BIT");

// Global interrupt bits and refusal reasons of the model
static_assert(GD_IRQ_GLB_HINT_LATE == gd::kHintLate && GD_IRQ_GLB_HINT_FAR == gd::kHintFar &&
                  GD_IRQ_GLB_HINT_UNKNOWN == gd::kHintUnknown && GD_IRQ_GLB_HINT_SIZE == gd::kHintSize &&
                  GD_IRQ_GLB_HINT_TYPE == gd::kHintType && GD_IRQ_GLB_HINT_STALE == gd::kHintStale &&
                  GD_IRQ_GLB_WAKE_DROP == gd::kGlobalWakeDrop && GD_IRQ_GLB_WAKE_TYPE == gd::kGlobalWakeType,
              "IRQ_GLB bits");
static_assert(((1u << GD_IRQ_GLB_EVENTS) - 1) == kIrqGlbBits, "IRQ_GLB fields");
static_assert(GD_REFUSE_REGION_FIT == gd::kRefuseRegionFit && GD_REFUSE_FIXED_JITTER == gd::kRefuseFixedJitter &&
                  GD_REFUSE_WINDOW_OPEN == gd::kRefuseWindowOpen,
              "refusal reasons");

}  // namespace
}  // namespace tb
