// Top-level harness common definitions
#pragma once

#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <random>
#include <stdexcept>
#include <string>
#include <vector>

namespace tb {

// Build sizes, the full build unless the harness is compiled for another
#ifndef GD_TB_PORTS
#define GD_TB_PORTS 4
#endif
#ifndef GD_TB_ONUS
#define GD_TB_ONUS 256
#endif
#ifndef GD_TB_ALLOCS
#define GD_TB_ALLOCS 1024
#endif

// Width of the stored epochs, 16 unless the harness is built for the EPOCH_BITS = 9 build
#ifndef GD_TB_EPOCH_BITS
#define GD_TB_EPOCH_BITS 16
#endif

constexpr int kPorts = GD_TB_PORTS;
constexpr int kOnus = GD_TB_ONUS;
constexpr int kAllocs = GD_TB_ALLOCS;
static_assert(kPorts >= 1 && kPorts <= 4, "GD_TB_PORTS must be 1 to 4");

// Range of the ONU and alloc index fields of a descriptor. The harness keeps its per-ONU and
// per-alloc lists over the whole range, so that a grant that names an entry outside a smaller
// build is reported rather than read past the end of a list.
constexpr int kOnuIds = 256;
constexpr int kAllocIndices = 1024;

// Per-port settings of the tests are written for the four ports of the full build, and a smaller
// build takes the first of them
constexpr int kMaxPorts = 4;
constexpr int kCalEntries = 64;
constexpr uint32_t kNominalPeriod = 53125;
constexpr uint32_t kDeadlineLead = 8520;
constexpr uint32_t kSnapshotSpacing = 4096;
constexpr uint32_t kReleaseMargin = 8500;
constexpr uint64_t kRangingSettle = 2000;
constexpr uint32_t kInitSweep = 1024;
constexpr uint32_t kResetSyncCycles = 2;
constexpr uint32_t kSyncEdgeDelay = 3;
constexpr uint32_t kResetTolerance = 8;
constexpr uint32_t kFrameWords10G = 38880;
constexpr uint32_t kFrameWords2G5 = 9720;

// Descriptor types
enum DescType : uint32_t {
  kDescRecord = 0x1,
  kDescRanging = 0x2,
  kDescHint = 0x3,
  kDescWake = 0x4,
  kDescHeader = 0x8,
  kDescGrant = 0x9,
  kDescTrunc = 0xE,
};

// Global registers
enum GlobalReg : uint16_t {
  kRegId = 0x0000,
  kRegVersion = 0x0004,
  kRegConfig = 0x0008,
  kRegStatus = 0x000C,
  kRegIrqStatus = 0x0010,
  kRegIrqEnable = 0x0014,
  kRegIrqGlb = 0x0018,
  kRegIrqGlbEn = 0x001C,
  kRegTblSel = 0x0020,
  kRegTblCmd = 0x0024,
  kRegTblData0 = 0x0030,
  kRegHintLate = 0x0040,
  kRegHintFar = 0x0044,
  kRegHintUnknown = 0x0048,
  kRegHintSize = 0x004C,
  kRegHintStale = 0x0050,
  kRegHintType = 0x0054,
  kRegWakeDrop = 0x0058,
  kRegWakeType = 0x005C,
};

// Port registers, offsets inside a port block
enum PortReg : uint16_t {
  kPortCtrl = 0x00,
  kPortCommit = 0x04,
  kPortFrameNum = 0x08,
  kPortSnapshot = 0x0C,
  kPortSync = 0x10,
  kPortProfile0 = 0x14,
  kPortPoll = 0x20,
  kPortStale = 0x24,
  kPortDiscovery = 0x28,
  kPortReport = 0x2C,
  kPortStatus = 0x30,
  kPortPeriod = 0x34,
  kPortMapEnd = 0x38,
  kPortMinMargin = 0x3C,
  kPortCntBadTag = 0x40,
  kPortCntBadType = 0x44,
  kPortCntRanging = 0x48,
  kPortCntMiss = 0x4C,
  kPortCntSyncMiss = 0x50,
  kPortCntRelock = 0x54,
  kPortCntOvercommit = 0x58,
  kPortCntShortened = 0x5C,
  kPortCntRefused = 0x60,
  kPortCntWinOpen = 0x64,
  kPortCntWinMoved = 0x68,
  kPortCntWinSkip = 0x6C,
  kPortCntEqdLost = 0x70,
  kPortCntRangeRefused = 0x74,
  kPortPwrCmd = 0x80,
  kPortPwrState = 0x84,
  kPortRangeCmd = 0x88,
  kPortEqdFifo = 0x8C,
};

// Port status bits
enum PortStatusBit : int {
  kStSyncMissing = 0,
  kStSyncRelock = 1,
  kStDeadlineMiss = 2,
  kStOvercommit = 3,
  kStShortened = 4,
  kStRefused = 5,
  kStBadTag = 6,
  kStBadType = 7,
  kStRangingDrop = 8,
  kStWindowSkip = 9,
  kStEqdLost = 10,
  kStRangeRefused = 11,
  kStLocked = 16,
  kStFramePending = 17,
};

// Defined bits of the registers with fields
constexpr uint32_t kConfigBits = 0xFFFFFFFF;
constexpr uint32_t kStatusBits = 0x00000001;
constexpr uint32_t kTblSelBits = 0x03FF030F;
constexpr uint32_t kIrqGlbBits = 0x000000FF;
constexpr uint32_t kPortCtrlBits = 0x00000033;
constexpr uint32_t kCommitBits = 0xFFFF00F3;
constexpr uint32_t kFrameNumBits = 0x0000FFFF;
constexpr uint32_t kSnapshotBits = 0x0000FFFF;
constexpr uint32_t kSyncBits = 0x0F01FFFF;
constexpr uint32_t kProfileBits = 0x0001FFFF;
constexpr uint32_t kPollBits = 0x0000FF0F;
constexpr uint32_t kStaleBits = 0x0000000F;
constexpr uint32_t kDiscoveryBits = 0xFFFFFFFF;
constexpr uint32_t kReportBits = 0x0000FFFF;
constexpr uint32_t kPortStatusBits = 0x00030FFF;
constexpr uint32_t kCycleCountBits = 0x0001FFFF;
constexpr uint32_t kPwrCmdBits = 0x000003FF;
constexpr uint32_t kPwrStateBits = 0xFFFF1FFF;
constexpr uint32_t kRangeCmdBits = 0x000000FF;
constexpr uint32_t kEqdFifoBits = 0x8FFFFFFF;

// Refuse a port that this build of the harness leaves out, whose registers would answer as unmapped
constexpr uint16_t port_reg(int port, uint16_t offset) {
  if (port < 0 || port >= kPorts) {
    throw std::out_of_range("port " + std::to_string(port) + " is not in this build of the harness, which has " +
                            std::to_string(kPorts) + " ports");
  }
  return static_cast<uint16_t>(0x0100 + 0x100 * port + offset);
}

constexpr uint8_t kRespOkay = 0;
constexpr uint8_t kRespSlverr = 2;

inline uint64_t bits(uint64_t value, int hi, int lo) {
  return (value >> lo) & ((hi - lo + 1 == 64) ? ~0ULL : ((1ULL << (hi - lo + 1)) - 1));
}

inline uint64_t field(uint64_t value, int hi, int lo) {
  return (value & ((hi - lo + 1 == 64) ? ~0ULL : ((1ULL << (hi - lo + 1)) - 1))) << lo;
}

// Fatal check failure, ends the running test
struct TestFailure : std::runtime_error {
  explicit TestFailure(const std::string& what) : std::runtime_error(what) {}
};

std::string strf(const char* fmt, ...) __attribute__((format(printf, 1, 2)));

// Seeded random source
class Rng {
 public:
  explicit Rng(uint64_t seed = 1) : gen_(seed) {}
  void seed(uint64_t seed) { gen_.seed(seed); }
  uint64_t next() { return gen_(); }
  uint32_t below(uint32_t n) { return n == 0 ? 0 : static_cast<uint32_t>(gen_() % n); }
  int range(int lo, int hi) { return lo + static_cast<int>(below(static_cast<uint32_t>(hi - lo + 1))); }
  bool chance(double p) { return uniform() < p; }
  double uniform() { return static_cast<double>(gen_() >> 11) * (1.0 / 9007199254740992.0); }

 private:
  std::mt19937_64 gen_;
};

// Allocation record fields
struct RecordDesc {
  bool report_valid = false;
  uint32_t tag = 0;
  uint32_t frame = 0;
  uint32_t occupancy = 0;
  uint32_t used = 0;
};

inline uint64_t encode_record(const RecordDesc& r) {
  return field(kDescRecord, 63, 60) | field(r.report_valid, 58, 58) | field(r.tag, 57, 44) |
         field(r.frame & 0xFF, 43, 36) | field(r.occupancy, 35, 16) | field(r.used, 15, 0);
}

inline uint64_t encode_ranging(uint32_t onu, uint32_t frame, int32_t offset) {
  return field(kDescRanging, 63, 60) | field(onu, 59, 52) | field(frame & 0xFF, 51, 44) |
         field(static_cast<uint32_t>(offset) & 0xFFFFF, 19, 0);
}

// Window field of a window grant (kind 3) in the tag bits: bit 53 ranging, bits 52:40 reserved
constexpr uint32_t kWindowRangingBit = 0x2000;

// Grant fields
struct GrantDesc {
  uint32_t kind = 0;
  uint32_t profile = 0;
  bool burst_first = false;
  bool report_request = false;
  uint32_t tag = 0;
  uint32_t onu = 0;
  uint32_t start = 0;
  uint32_t size = 0;
};

inline GrantDesc decode_grant(uint64_t beat) {
  GrantDesc g;
  g.kind = static_cast<uint32_t>(bits(beat, 59, 58));
  g.profile = static_cast<uint32_t>(bits(beat, 57, 56));
  g.burst_first = bits(beat, 55, 55) != 0;
  g.report_request = bits(beat, 54, 54) != 0;
  g.tag = static_cast<uint32_t>(bits(beat, 53, 40));
  g.onu = static_cast<uint32_t>(bits(beat, 39, 32));
  g.start = static_cast<uint32_t>(bits(beat, 31, 16));
  g.size = static_cast<uint32_t>(bits(beat, 15, 0));
  return g;
}

inline uint64_t encode_grant(const GrantDesc& g) {
  return field(kDescGrant, 63, 60) | field(g.kind, 59, 58) | field(g.profile, 57, 56) |
         field(g.burst_first, 55, 55) | field(g.report_request, 54, 54) | field(g.tag, 53, 40) |
         field(g.onu, 39, 32) | field(g.start, 31, 16) | field(g.size, 15, 0);
}

inline uint64_t encode_header(uint32_t port, uint32_t frame, uint32_t count) {
  return field(kDescHeader, 63, 60) | field(port, 59, 58) | field(frame, 55, 40) | field(count, 39, 24);
}

inline uint64_t encode_trunc(uint32_t port, uint32_t frame, uint32_t sent) {
  return field(kDescTrunc, 63, 60) | field(port, 59, 58) | field(frame, 55, 40) | field(sent, 39, 24);
}

std::string describe_beat(uint64_t beat);

// Wire words of a payload
inline uint32_t wire_words(uint32_t payload, bool fec) {
  return fec ? payload + 8 * ((payload + 53) / 54) : payload;
}

}  // namespace tb
