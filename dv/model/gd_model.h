// Gerygone-DBA reference model

#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <string>
#include <vector>

namespace gd {

// Block sizes
constexpr int kMaxPorts = 4;
constexpr int kMaxOnus = 256;
constexpr int kMaxAllocs = 1024;
constexpr int kCalEntries = 64;
constexpr int kMaxCycleFrames = 4;
constexpr int kNumProfiles = 3;

// Fill credit in 1/256 words, signed and held as its 10-bit two's complement pattern
constexpr unsigned kCreditBits = 10;
constexpr uint32_t kCreditMask = (1u << kCreditBits) - 1;
constexpr int kCreditMin = -512;
constexpr int kCreditMax = 511;

// Frame geometry in words
constexpr uint32_t kFrameWords10G = 38880;
constexpr uint32_t kFrameWords2G5 = 9720;
constexpr uint32_t kNominalPeriod = 53125;

// Descriptor types
constexpr unsigned kDescRecord = 0x1;
constexpr unsigned kDescRanging = 0x2;
constexpr unsigned kDescHint = 0x3;
constexpr unsigned kDescWake = 0x4;
constexpr unsigned kDescMapHeader = 0x8;
constexpr unsigned kDescGrant = 0x9;
constexpr unsigned kDescTruncated = 0xE;

// AXI4-Lite responses
constexpr int kRespOkay = 0;
constexpr int kRespSlvErr = 2;

// Word conversions
uint32_t wire_words(uint32_t payload, bool fec);
uint32_t payload_words(int64_t wire, bool fec);
uint32_t recip_of(unsigned weight);
unsigned bit_reverse(unsigned value, unsigned bits);
int credit_value(uint16_t pattern);
uint16_t credit_pattern(int value);
int clamp_credit(int value);

struct Profile {
  bool fec = false;
  uint8_t preamble = 0;
  uint8_t guard = 0;
};

// Active or shadow port registers, the fields of port_cfg_t and the rest
struct PortCfg {
  uint8_t rate = 0;
  uint8_t cycle_len = 0;
  Profile profile[kNumProfiles];
  uint16_t snapshot_offset = 0;
  uint8_t poll_interval_log2 = 7;
  uint8_t poll_size = 4;
  uint8_t stale_limit = 6;
  uint8_t sync_tolerance = 8;
  uint32_t nominal_period = kNominalPeriod;
  uint16_t discovery_period = 0;
  uint16_t discovery_words = 0;
  uint8_t report_words = 4;
  uint8_t window_grant_words = 4;

  int frames() const;
  uint32_t frame_words() const;
  uint32_t overhead(int profile_index) const;
  uint32_t spare() const;
};

struct SlaEntry {
  bool valid = false;
  uint16_t alloc_id = 0;
  uint8_t onu = 0;
  uint32_t fixed = 0;
  uint32_t assured = 0;
  uint32_t maximum = 0;
  uint8_t elig = 0;
  uint8_t weight = 0;
  uint8_t est_mode = 0;
  uint8_t timing = 0;

  static SlaEntry decode(const uint32_t words[4]);
  void encode(uint32_t words[4]) const;
};

struct OnuEntry {
  bool valid = false;
  uint8_t profile = 0;
  bool calendar = false;
  uint16_t report_alloc = 0;
  uint16_t doze_frames = 0;
  uint16_t sleep_frames = 0;
  uint16_t aware_frames = 0;

  static OnuEntry decode(const uint32_t words[4]);
  void encode(uint32_t words[4]) const;
};

struct CalEntry {
  uint16_t alloc = 0;
  bool valid = false;
  uint8_t interval = 0;
  uint16_t fixed_size = 0;
  uint8_t phase = 0;
  uint16_t default_size = 0;
  uint16_t max_size = 0;

  static CalEntry decode(const uint32_t words[4]);
  void encode(uint32_t words[4]) const;
};

// Calendar classes in slot order
enum class CalClass : uint8_t { kConstant = 0, kPeriodic = 1, kLowLatency = 2 };

// One used entry of a calendar
struct CalUse {
  int entry = 0;
  uint16_t alloc = 0;
  uint8_t gen = 0;
  uint16_t alloc_id = 0;
  uint8_t onu = 0;
  uint8_t profile = 0;
  CalClass cls = CalClass::kConstant;
  uint8_t interval = 0;
  uint8_t phase = 0;
  uint16_t fixed_size = 0;
  uint16_t default_size = 0;
  uint16_t max_size = 0;
  uint32_t largest = 0;

  bool due(uint16_t frame) const;
};

// One calendar ONU slot, its used entries in slot order
struct CalSlot {
  uint8_t onu = 0;
  uint8_t profile = 0;
  uint32_t anchor = 0;
  uint32_t size = 0;
  std::vector<int> order;
};

// Active calendar of a port, as computed at an applied commit
struct Calendar {
  std::vector<CalUse> used;
  std::vector<CalSlot> slots;
  uint32_t region = 0;

  // Used entry of a calendar entry index, nullptr when the entry is not used
  const CalUse* find(int entry) const;
  // Lowest-numbered used low-latency entry with an alloc-ID, nullptr when none
  const CalUse* low_latency(uint16_t alloc_id) const;
  // Whether an ONU holds a used entry, and so a slot
  bool holds(int onu) const;
};

// Build a calendar from the shadow tables, gens giving each alloc's generation after the copy
Calendar build_calendar(const PortCfg& cfg, const std::vector<CalEntry>& cal,
                        const std::vector<SlaEntry>& sla, const std::vector<OnuEntry>& onu,
                        const std::vector<uint8_t>& gens);

// Commit refusal code of a calendar at a port configuration, 0 when the commit may apply
constexpr uint8_t kRefuseRegionFit = 1;
constexpr uint8_t kRefuseFixedJitter = 2;
uint8_t calendar_refusal(const Calendar& calendar, const PortCfg& cfg);


// Hint judgement, the drop codes are the IRQ_GLB bits
enum HintCode : int {
  kHintLate = 0,
  kHintFar = 1,
  kHintUnknown = 2,
  kHintSize = 3,
  kHintType = 4,
  kHintStale = 5,
  kHintStored = -1,
  kHintDiscarded = -2,
};

struct HintFields {
  unsigned type = 0;
  unsigned port = 0;
  uint16_t alloc_id = 0;
  uint16_t target_frame = 0;
  uint16_t size = 0;

  static HintFields decode(uint64_t beat);
  static uint64_t encode(unsigned port, uint16_t alloc_id, uint16_t target_frame, uint16_t size);
};

// Judge one hint against its port, entry is the used entry index that stores it
int judge_hint(const HintFields& hint, int num_ports, bool port_on, const Calendar& calendar,
               uint16_t map_frame, int& entry);

// Outcome of one accepted hint or one stored hint at use
struct HintOutcome {
  uint64_t cycle = 0;
  int port = 0;
  int code = kHintStored;
  int entry = -1;
  uint16_t map_frame = 0;
  HintFields hint;
};

// Global interrupt bits of the wake stream
constexpr int kGlobalWakeDrop = 6;
constexpr int kGlobalWakeType = 7;

// Global hint and wake counters and interrupt bits
struct GlobalCounters {
  std::array<uint64_t, 6> hint{};
  uint64_t wake_drop = 0;
  uint64_t wake_type = 0;
  uint32_t irq_glb = 0;
  uint32_t irq_glb_en = 0;
};

// Demand state, held in a live and a snapshot copy
struct DemandState {
  bool rep_valid = false;
  uint32_t occ = 0;
  uint8_t rep_frame = 0;
  uint32_t tm = 0;
};

struct EstEntry {
  SlaEntry sla;
  uint8_t gen = 0;
  uint32_t recip = 0;
  DemandState live;
  DemandState snap;
  uint16_t snap_epoch = 0;
  std::array<uint16_t, 8> hist{};
  uint8_t hist_last = 0;
  uint16_t credit = 0;
  uint16_t last_grant_epoch = 0;
  bool poll_pending = false;

  uint32_t granted(uint8_t frame) const;
  uint32_t inflight(uint8_t frame) const;
};

// gather_item_t
struct GatherItem {
  uint16_t index = 0;
  uint8_t gen = 0;
  uint8_t onu = 0;
  uint8_t profile = 0;
  uint32_t fixed = 0;
  uint32_t assured = 0;
  uint32_t maximum = 0;
  uint8_t elig = 0;
  uint8_t weight = 0;
  uint32_t recip = 0;
  uint32_t demand = 0;
  uint16_t credit = 0;
  bool poll_pending = false;
};

// grant_rec_t, a record outside the fills carries the credit that its entry keeps
struct GrantRec {
  uint16_t index = 0;
  uint8_t gen = 0;
  uint8_t onu = 0;
  uint8_t profile = 0;
  uint32_t payload = 0;
  uint16_t credit = 0;
  bool credit_write = false;
  uint32_t fill = 0;

  bool operator==(const GrantRec& other) const;
  std::string str() const;
};

// job_summary_t, guaranteed saturates at its 20-bit field
struct JobSummary {
  uint32_t capacity = 0;
  uint32_t guaranteed = 0;
  bool overcommit = false;

  bool operator==(const JobSummary& other) const;
  std::string str() const;
};

// hist_wb_t
struct HistWb {
  uint16_t index = 0;
  uint16_t first_frame = 0;
  uint8_t cycle_len = 0;
  std::array<uint16_t, kMaxCycleFrames> packed_words{};
  uint16_t credit = 0;
  bool credit_write = false;
};

// Grant descriptor of a map
struct GrantDesc {
  uint8_t kind = 0;
  uint8_t profile = 0;
  bool burst_first = false;
  bool report_request = false;
  uint16_t tag = 0;
  uint8_t onu = 0;
  uint16_t start = 0;
  uint16_t size = 0;

  uint64_t encode() const;
  static GrantDesc decode(uint64_t beat);
  std::string str() const;
};

uint64_t encode_map_header(int port, uint16_t frame, uint16_t grant_count);

// Calendar grants of one frame, sizes[i] being the size of used entry i in that frame
std::vector<GrantDesc> calendar_grants(const Calendar& calendar, const PortCfg& cfg, uint16_t frame,
                                       const std::vector<uint32_t>& sizes);
uint64_t encode_map_truncated(int port, uint16_t frame, uint16_t grants_sent, uint16_t maps_missed = 1,
                              bool no_job = false);

// Parts of one work item in payload words
struct ItemParts {
  uint32_t fixed = 0;
  uint32_t assured = 0;
  uint32_t fill_want = 0;
  uint32_t poll = 0;

  bool is_work() const { return fixed + assured + fill_want + poll != 0; }
};

ItemParts item_parts(uint32_t demand, const SlaEntry& sla, bool poll_pending, uint8_t poll_size);

// Inputs of one allocation job as gd_alloc sees them
struct JobParams {
  PortCfg cfg;
  std::array<uint16_t, kMaxCycleFrames> dyn_start{};
};

// One member of a fill, in wire words
struct FillMember {
  uint32_t want = 0;
  uint8_t weight = 0;
  uint32_t recip = 0;
  uint16_t credit = 0;
  int lane = 0;
  uint32_t position = 0;
};

// Fraction bits of a fill level, which is kept to 16 significant bits
constexpr unsigned kLevelFractionBits = 24;

// Ranks of an open fill member, the spare budget dealt in this order
constexpr int kRanks = 8;

// Least amount owed of ranks 0 to 6 in 1/256 words, rank 7 taking the rest
constexpr int kRankOwed[kRanks - 1] = {448, 384, 320, 256, 192, 128, 0};

struct FillResult {
  std::vector<uint32_t> grant;
  std::vector<uint16_t> credit;
  bool all_fit = false;
  int bin = -1;
  int sub_bin = -1;
  uint64_t wsat = 0;
  uint64_t fabove = 0;
  uint64_t level_capacity = 0;
  uint64_t level_fine = 0;
  uint64_t level_m = 0;
  unsigned level_shift = 0;
  uint64_t total = 0;
  uint64_t first_level_m = 0;
  unsigned first_level_shift = 0;
  uint64_t wfull = 0;
  uint64_t fopen = 0;
  std::vector<int> rank;
  std::array<uint32_t, kRanks> open{};
  std::array<uint32_t, kRanks> late{};
  std::vector<bool> late_member;
  uint64_t floor_total = 0;
  uint64_t budget = 0;
  std::array<uint64_t, kRanks> rank_budget{};
};

// Run one fill over its members, given in step order. A member's rank is -1 when it is full.
FillResult run_fill(const std::vector<FillMember>& members, uint64_t capacity);

struct AllocResult {
  std::vector<GrantRec> records;
  std::vector<int> lane;
  std::vector<int> step;
  JobSummary summary;
  uint64_t capacity = 0;
  uint64_t guaranteed = 0;
  uint64_t cap_non_assured = 0;
  uint64_t used_non_assured = 0;
  uint64_t cap_best_effort = 0;
  uint64_t used_best_effort = 0;
  std::vector<uint32_t> fill_wire;
  FillResult fill_na;
  FillResult fill_be;
};

// Run one allocation job over work items given per lane in work-list order
AllocResult alloc_job(const std::vector<GatherItem>& lane0, const std::vector<GatherItem>& lane1,
                      const JobParams& params);

// Split work items into the two lanes in work-list order for job number k
void worklist_order(const std::vector<GatherItem>& items, int num_allocs, uint32_t k,
                    std::vector<GatherItem>& lane0, std::vector<GatherItem>& lane1);

struct PackParams {
  PortCfg cfg;
  std::array<uint16_t, kMaxCycleFrames> dyn_start{};
  uint16_t first_frame = 0;
  uint32_t k = 0;
  int num_onus = kMaxOnus;
};

// Origin of one dynamic grant: its record and the record's payload words that it holds
struct GrantOrigin {
  uint16_t index = 0;
  uint32_t offset = 0;
  uint32_t payload = 0;
  uint32_t fill = 0;
};

struct PackResult {
  std::array<std::vector<GrantDesc>, kMaxCycleFrames> frame_grants;
  std::array<std::vector<GrantOrigin>, kMaxCycleFrames> frame_origins;
  std::vector<HistWb> writebacks;
  std::vector<uint16_t> shortened;
};

// Group, place and write back the grant records of one job
PackResult pack(const std::vector<GrantRec>& records, const PackParams& params);

// Apply one write-back to an est entry with the job's epoch
void apply_writeback(EstEntry& entry, const HistWb& wb, uint16_t epoch);

// Weighted max-min water-filling in double precision
std::vector<double> water_fill(const std::vector<double>& wants, const std::vector<double>& weights,
                               double capacity);

// Power states of an ONU, the PWR_CMD and PWR_STATE codes
enum PwrState : uint8_t { kPwrAwake = 0, kPwrDoze = 1, kPwrCyclic = 2, kPwrWatchful = 3 };

// Power class of an ONU in one frame: awake, sleeping in its aware phase, or in its sleep phase
enum PwrClass : uint8_t { kClassAwake = 0, kClassAware = 1, kClassAsleep = 2 };

// Power state of one ONU as settled at the last snapshot, with its pending requests
struct PwrOnu {
  uint8_t state = kPwrAwake;
  bool aware = false;
  uint32_t left = 0;
  bool woken = false;
  // Woken flag as settled at the last snapshot, before the frame's grants end it
  bool woken_settled = false;
  int cmd = -1;
  bool wake = false;

  bool sleeping() const { return state != kPwrAwake; }
  uint8_t power_class() const { return !sleeping() ? kClassAwake : aware ? kClassAware : kClassAsleep; }
};

// Frames of a phase, a length of 0 counting as 1
uint32_t phase_length(const OnuEntry& onu, uint8_t state, bool aware);

// Move a sleeping ONU's timer on by one frame
void step_timer(PwrOnu& pwr, const OnuEntry& onu);

// PWR_STATE read value of one ONU
uint32_t pwr_state_word(int onu, const PwrOnu& pwr);

// Report grant wanted in a frame: its ONU, and its payload start when it has a planned slot
struct ReportWant {
  uint8_t onu = 0;
  uint8_t profile = 0;
  uint16_t tag = 0;
  int64_t planned_start = -1;
};

// Frame assembly of report grants and trimmed dynamic grants
struct FrameAssembly {
  std::vector<GrantDesc> report;
  std::vector<GrantDesc> dynamic;
  std::vector<uint32_t> trim;
  std::vector<uint8_t> refused;
  uint32_t extra_words = 0;
};

// Place the report grants of a frame and trim and shift its dynamic grants, dynamic grants in
// ascending start order with the elig of each grant's alloc
FrameAssembly assemble_reports(const PortCfg& cfg, uint32_t dyn_start, const std::vector<ReportWant>& wants,
                               const std::vector<GrantDesc>& dynamic, const std::vector<GrantOrigin>& origins,
                               const std::vector<uint8_t>& elig);

// Port status bits of the window unit
constexpr int kStatusRangingDrop = 8;
constexpr int kStatusWindowSkip = 9;
constexpr int kStatusEqdLost = 10;
constexpr int kStatusRangeRefused = 11;

// Window entries, the window field of a window grant holding the ranging bit at its top
constexpr uint8_t kDiscoveryOnu = 0xFF;
constexpr uint16_t kWindowRanging = 0x2000;
constexpr uint16_t kWindowReserved = 0x1FFF;
constexpr size_t kRangeQueueDepth = 8;
constexpr size_t kEqdFifoDepth = 8;
constexpr uint32_t kEqdMax = (1u << 20) - 1;
constexpr uint8_t kRefuseWindowOpen = 3;

// Window placed in one frame of a cycle: its start w, its length Lw and the words s that run
// into the next frame
struct WindowPlace {
  bool valid = false;
  bool ranging = false;
  uint8_t onu = kDiscoveryOnu;
  uint16_t due_frame = 0;
  uint32_t start = 0;
  uint32_t length = 0;
  uint32_t spill = 0;
};

// Window length Lw of a port configuration, and the words of its window grant burst OH0 + wire0(Wg)
uint32_t window_length(const PortCfg& cfg);
uint32_t window_grant_burst(const PortCfg& cfg);

// Window grant of a placed window
GrantDesc window_grant(const PortCfg& cfg, const WindowPlace& window);

// Inputs of the window placement of one cycle
struct PlaceInput {
  PortCfg cfg;
  uint32_t cal_region = 0;
  uint16_t first_frame = 0;
  uint32_t carry = 0;
  bool commit_after = false;
  std::array<uint32_t, kMaxCycleFrames> plan_end{};
  std::array<bool, kMaxCycleFrames> discovery_due{};
  int ranging_onu = -1;
  // Calendar slot anchors and whether each is due in a frame, by frame offset from first_frame
  std::vector<std::pair<uint32_t, std::array<bool, kMaxCycleFrames + 1>>> slots;
};

struct PlaceResult {
  std::array<WindowPlace, kMaxCycleFrames> windows;
  std::array<uint32_t, kMaxCycleFrames> report_start{};
  std::array<uint32_t, kMaxCycleFrames> dyn_start{};
  uint32_t carry = 0;
  int opened = 0;
  int moved = 0;
  int skipped = 0;
  int ranging_frame = -1;
};

// Place the discovery windows in frame order, then the ranging window
PlaceResult place_windows(const PlaceInput& in);

// What a boundary does ahead of the placement: whether windows can open, and whether the
// ranging head was taken off the queue as refused or asleep
struct WindowDue {
  bool on = false;
  bool head_refused = false;
  bool head_asleep = false;
};

// Step the discovery countdown into in.discovery_due and judge the ranging head into
// in.ranging_onu, with holds and asleep telling whether an ONU holds a used calendar entry or
// is provisioned and sleeping
WindowDue windows_due(PlaceInput& in, uint16_t& disc_count, std::deque<uint8_t>& queue,
                      const std::function<bool(int)>& holds, const std::function<bool(int)>& asleep);

// Apply one ranging result to the delay and flag of its ONU, true when it is applied
bool apply_ranging_result(bool port_on, uint32_t& eqd, int& flag, int frame, int32_t offset);

// What the model expects of one map besides its beats
struct MapInfo {
  uint16_t frame = 0;
  std::vector<uint8_t> power;
  std::map<uint16_t, uint32_t> trims;
  uint32_t report_grants = 0;
  uint32_t extra_words = 0;
  uint32_t refused_reports = 0;
  uint32_t dyn_start = 0;
  uint32_t cal_region = 0;
  // Size of each used calendar entry in the frame, hints applied
  std::vector<uint32_t> cal_sizes;
  WindowPlace window;
};

// Counters and sticky status of one port
struct PortCounters {
  uint64_t bad_tag = 0;
  uint64_t bad_type = 0;
  uint64_t ranging = 0;
  uint64_t overcommit = 0;
  uint64_t shortened = 0;
  uint64_t refused = 0;
  uint64_t commits = 0;
  uint64_t records_applied = 0;
  uint64_t win_open = 0;
  uint64_t win_moved = 0;
  uint64_t win_skip = 0;
  uint64_t eqd_lost = 0;
  uint64_t eqd_posted = 0;
  uint64_t range_refused = 0;
  uint64_t range_refusals = 0;
  uint32_t status = 0;
};



// What one snapshot did
struct SnapInfo {
  bool boundary = false;
  bool commit_applied = false;
  bool commit_refused = false;
  bool commit_held = false;
  bool job = false;
  bool map = false;
  uint16_t epoch = 0;
  uint32_t job_number = 0;
  int frame_index = 0;
};

// Trace of the last job of a port
struct JobTrace {
  bool valid = false;
  uint64_t cycle = 0;
  uint16_t epoch = 0;
  uint32_t k = 0;
  uint16_t first_frame = 0;
  std::vector<GatherItem> lane0;
  std::vector<GatherItem> lane1;
  AllocResult alloc;
  PackResult pack;
  std::array<uint16_t, kMaxCycleFrames> dyn_start{};
};

// Transaction-level model of the whole block
class Model {
 public:
  Model(int ports = kMaxPorts, int onus = kMaxOnus, int allocs = kMaxAllocs);
  void reset();

  // Report events in cycle order. Events of one cycle may come in any order, since a snapshot in
  // cycle t applies the writes and records of cycles before t and leaves the rest queued.

  // Mirror a write whose response was first valid in resp_cycle, and return the expected bresp
  int reg_write(uint16_t addr, uint32_t data, uint64_t resp_cycle, uint8_t wstrb = 0xF);

  // Predict a read whose address was accepted in cycle, after every event before that cycle, false when the value
  // is not predicted. An EQD_FIFO read sees every event before its read cycle, the cycle after its address.
  bool reg_read(uint16_t addr, uint64_t cycle, uint32_t& data, int& resp);

  // Mirror one beat accepted on rpt of a port
  void rpt_accepted(int port, uint64_t beat, uint64_t cycle);

  // Mirror one beat accepted on hint, only in the cycle in which the design took it
  void hint_accepted(uint64_t beat, uint64_t cycle);

  // Mirror one beat accepted on wake
  void wake_accepted(uint64_t beat, uint64_t cycle);

  // Close the inputs of map frame map_frame at the snapshot cycle of a port. The model keeps the
  // frames-left count and decides the boundary itself. A job and its packing are applied at the
  // boundary snapshot, before any later record. Its write-backs land as report_writebacks says.
  SnapInfo snapshot(int port, uint64_t cycle, uint16_t map_frame);

  // Take the FRAME_NUM write pending at a boundary snapshot of a locked port, false when none
  // is taken. A write answered before lock_cycle was loaded at once, and a write meets a hold
  // when a window of the last cycle runs into the new one.
  bool take_frame_load(int port, uint64_t cycle, uint64_t lock_cycle, uint16_t& value);
  bool frame_load_pending(int port) const { return ports_[port].frame_load_pending; }

  // STATUS [17] of a port in a read cycle, the port locked since lock_cycle: a FRAME_NUM write
  // answered before that cycle, in or after the lock cycle, that no boundary up to it has taken
  bool frame_pending_at(int port, uint64_t cycle, uint64_t lock_cycle);

  // Header and grant beats of the map closed by the last snapshot of that frame, empty when none
  std::vector<uint64_t> expected_map(int port, uint16_t frame) const;
  bool has_map(int port, uint16_t frame) const;
  MapInfo map_info(int port, uint16_t frame) const;

  // Power state of one ONU as settled at the last snapshot
  const PwrOnu& power(int port, int onu) const { return ports_[port].pwr[onu]; }
  uint64_t woken_count(int port) const;
  uint64_t sleeping_count(int port) const;

  // Apply every queued event before cycle
  void advance(uint64_t cycle);

  // A job's write-backs land at its boundary snapshot unless the bench reports when each one
  // lands. With reports on, a write-back lands at its report or else at the next snapshot, and
  // records applied before it see the old history, as the design does.
  void report_writebacks(bool on) { report_writebacks_ = on; }
  void writeback_landed(int port, uint16_t index, uint64_t cycle);

  // Records whose traffic update would differ had the last write-back of their entry not
  // landed yet, counted while write-backs land at the boundary snapshot
  uint64_t history_races(int port) const { return ports_[port].history_races; }

  const PortCounters& counters(int port) const { return ports_[port].counters; }
  const GlobalCounters& global() const { return global_; }
  const Calendar& calendar(int port) const { return ports_[port].cal; }
  uint16_t map_frame(int port) const { return ports_[port].map_frame; }

  // Window state of a port
  const WindowPlace& window(int port, int frame_index) const { return ports_[port].windows[frame_index]; }
  uint32_t window_carry(int port) const { return ports_[port].carry; }
  size_t range_queue(int port) const { return ports_[port].range_queue.size(); }
  uint32_t eqd(int port, int onu) const { return ports_[port].eqd[onu]; }
  int range_flag(int port, int onu) const { return ports_[port].range_flag[onu]; }
  size_t eqd_fifo(int port) const { return ports_[port].eqd_fifo.size(); }
  uint32_t eqd_entry(int port, size_t index) const { return ports_[port].eqd_fifo.at(index); }

  // ONU ranged in the current cycle and the frame index of its window, -1 when none
  int ranged_onu(int port) const { return ports_[port].ranged_onu; }
  int ranged_frame(int port) const { return ports_[port].ranged_frame; }

  // Hint outcomes since the last call, judged at acceptance or dropped at use
  std::vector<HintOutcome> take_hint_outcomes();
  const PortCfg& active_cfg(int port) const { return ports_[port].active; }
  const PortCfg& shadow_cfg(int port) const { return ports_[port].shadow; }
  const EstEntry& est(int port, int index) const { return ports_[port].est[index]; }
  const OnuEntry& active_onu(int port, int onu) const { return ports_[port].onu[onu]; }
  const JobTrace& last_job(int port) const { return ports_[port].last_job; }
  uint16_t epoch(int port) const { return ports_[port].epoch; }
  bool commit_pending(int port) const { return ports_[port].commit_pending; }
  int num_ports() const { return num_ports_; }
  int num_onus() const { return num_onus_; }
  int num_allocs() const { return num_allocs_; }

  // Undo the last job of a port, which the design skipped: no gather, fill or write-back, so
  // the est state keeps its demand for the next job. False when the port has no job to undo.
  bool skip_job(int port);
  uint64_t skipped_jobs(int port) const { return ports_[port].skipped_jobs; }

  // Demand parts of one est entry as the job of map frame first_frame sees it
  ItemParts entry_parts(int port, int index, uint16_t first_frame, uint32_t& demand) const;

 private:
  struct Event {
    uint64_t cycle;
    uint64_t seq;
    int kind;
    int port;
    uint16_t addr;
    uint32_t data;
    uint64_t beat;
  };

  struct MapEntry {
    uint16_t frame;
    std::vector<uint64_t> beats;
    MapInfo info;
  };

  // Est fields of one entry before a job wrote it back
  struct EntryBefore {
    uint16_t index = 0;
    std::array<uint16_t, 8> hist{};
    uint8_t hist_last = 0;
    uint16_t credit = 0;
    uint16_t last_grant_epoch = 0;
    bool poll_pending = false;
  };

  // What the last job changed, for a job that the design turns out to have skipped
  struct JobUndo {
    bool valid = false;
    std::vector<EntryBefore> entries;
    bool overcommit = false;
    uint64_t shortened = 0;
    uint32_t status_set = 0;
    std::vector<uint8_t> woken_ended;
  };

  struct PortState {
    PortCfg shadow;
    PortCfg active;
    std::vector<SlaEntry> sla_shadow;
    std::vector<OnuEntry> onu_shadow;
    std::vector<CalEntry> cal_shadow;
    std::vector<bool> sla_mark;
    std::vector<bool> onu_mark;
    std::vector<EstEntry> est;
    std::vector<OnuEntry> onu;
    bool commit_pending = false;
    bool last_refused = false;
    uint8_t last_reason = 0;
    uint16_t epoch = 0;
    uint32_t sweep = 0;
    uint32_t frames_left = 0;
    uint32_t boundaries = 0;
    int cycle_frames = 1;
    int frame_index = 0;
    bool cycle_has_job = false;
    PackResult cycle_pack;
    std::deque<MapEntry> maps;
    PortCounters counters;
    JobTrace last_job;
    uint16_t frame_num = 0;
    bool frame_load_pending = false;
    uint64_t frame_load_cycle = 0;
    // Response cycles of the recent FRAME_NUM writes and the boundary cycles that took one
    std::deque<uint64_t> frame_writes;
    std::deque<uint64_t> frame_takes;
    uint32_t sync_word = (8u << 24) | kNominalPeriod;
    std::map<uint16_t, HistWb> pending_wb;
    uint16_t pending_epoch = 0;
    std::map<uint16_t, std::pair<std::array<uint16_t, 8>, uint8_t>> prior_hist;
    uint64_t history_races = 0;
    Calendar cal;
    Calendar prev_cal;
    bool prev_on = false;
    uint64_t cal_cycle = ~0ull;
    uint16_t map_frame = 0;
    // Count of the snapshots, which names a frame whatever number FRAME_NUM gives it
    uint64_t map_seq = 0;
    // Stored hints by (entry, frame count of the target), holding alloc-ID and size
    std::map<std::pair<int, uint64_t>, std::pair<uint16_t, uint16_t>> hints;
    // Boundary cycle of the last commit that changed the rate, whose hints are discarded
    uint64_t rate_change_cycle = ~0ull;
    bool cycle_seen = false;
    uint8_t cycle_last = 0;
    std::vector<PwrOnu> pwr;
    uint8_t pwr_sel = 0;
    uint16_t cycle_first = 0;
    std::array<uint16_t, kMaxCycleFrames> dyn_start{};
    std::array<std::vector<std::pair<uint8_t, uint32_t>>, kMaxCycleFrames> plan;
    uint16_t disc_count = 0;
    std::deque<uint8_t> range_queue;
    uint32_t carry = 0;
    std::array<WindowPlace, kMaxCycleFrames> windows;
    std::vector<uint32_t> eqd;
    std::vector<int> range_flag;
    std::deque<uint32_t> eqd_fifo;
    // Read cycle of the last EQD_FIFO pop, whose post of the same cycle still finds the entry
    uint64_t eqd_pop_cycle = ~0ull;
    int ranged_onu = -1;
    int ranged_frame = -1;
    JobUndo undo;
    uint64_t skipped_jobs = 0;
  };

  void apply_event(const Event& event);
  int check_write(const std::vector<PortState>& state, uint32_t sel, uint16_t addr, uint32_t data,
                  uint8_t wstrb) const;
  bool table_index_ok(uint32_t sel) const;
  int check_table_write(const std::vector<PortState>& state, uint32_t sel) const;
  void write_view(std::vector<PortState>& state, uint32_t& sel, std::array<uint32_t, 4>& data_regs,
                  uint16_t addr, uint32_t data, bool back);
  void queue_eqd_post(int port, uint32_t entry, uint64_t cycle);
  void apply_record(int port, uint64_t beat, uint64_t cycle);
  void apply_hint(uint64_t beat, uint64_t cycle);
  void hint_event(int code);
  std::vector<uint32_t> calendar_sizes(int port, uint16_t frame, uint64_t cycle);
  int commit(int port, uint64_t cycle, bool window_open);
  bool commit_write_at(int port, uint64_t cycle) const;
  bool frame_write_at(int port, uint64_t cycle) const;
  void open_windows(int port, uint64_t cycle);
  void apply_ranging(int port, uint64_t beat, uint64_t cycle);
  void post_eqd(int port, uint32_t entry, uint64_t cycle);
  void sweep(int port, uint16_t map_frame);
  void land_writebacks(int port);
  void run_job(int port, uint64_t cycle, uint16_t first_frame);
  void apply_wake(uint64_t beat);
  void settle_power(int port, bool boundary);
  void plan_reports(int port, uint32_t carry);
  MapEntry assemble(int port, uint16_t map_frame, uint64_t cycle);
  void trim_history(int port, uint16_t index, int frame_index, uint32_t words);
  void wake_event(int bit);
  void set_status(int port, int bit);
  void count_range_refused(int port);
  const Calendar& range_calendar(int port, uint64_t resp_cycle) const;
  uint32_t windowed_granted(const PortState& state, const EstEntry& entry, uint8_t frame) const;

  int num_ports_;
  int num_onus_;
  int num_allocs_;
  // The back view follows the events in cycle order, the front view every write at once
  std::vector<PortState> ports_;
  std::vector<PortState> front_;
  std::deque<Event> events_;
  uint64_t seq_ = 0;
  uint32_t tbl_sel_ = 0;
  std::array<uint32_t, 4> tbl_data_{};
  uint32_t front_tbl_sel_ = 0;
  std::array<uint32_t, 4> front_tbl_data_{};
  uint32_t irq_status_ = 0;
  uint32_t irq_enable_ = 0;
  GlobalCounters global_;
  std::vector<HintOutcome> hint_outcomes_;
  bool report_writebacks_ = false;
};

}  // namespace gd
