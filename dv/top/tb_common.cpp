// Harness common helpers

#include "tb_common.h"

#include <cstdarg>
#include <cstdio>

#include "tb_report.h"

namespace tb {

namespace {

constexpr uint64_t kPrintedErrors = 40;

std::string vstrf(const char* fmt, va_list args) {
  char buffer[1024];
  vsnprintf(buffer, sizeof(buffer), fmt, args);
  return buffer;
}

}  // namespace

std::string strf(const char* fmt, ...) {
  va_list args;
  va_start(args, fmt);
  std::string text = vstrf(fmt, args);
  va_end(args);
  return text;
}

std::string describe_beat(uint64_t beat) {
  const uint32_t type = static_cast<uint32_t>(bits(beat, 63, 60));
  switch (type) {
    case kDescHeader:
      return strf("header port %u frame %u count %u", static_cast<unsigned>(bits(beat, 59, 58)),
                  static_cast<unsigned>(bits(beat, 55, 40)), static_cast<unsigned>(bits(beat, 39, 24)));
    case kDescTrunc:
      return strf("trunc port %u frame %u sent %u", static_cast<unsigned>(bits(beat, 59, 58)),
                  static_cast<unsigned>(bits(beat, 55, 40)), static_cast<unsigned>(bits(beat, 39, 24)));
    case kDescGrant: {
      const GrantDesc g = decode_grant(beat);
      return strf("grant kind %u prof %u first %d rr %d tag %u.%u onu %u start %u size %u", g.kind,
                  g.profile, g.burst_first, g.report_request, g.tag >> 10, g.tag & 0x3FF, g.onu,
                  g.start, g.size);
    }
    default:
      return strf("beat type 0x%X data 0x%016llx", type, static_cast<unsigned long long>(beat));
  }
}

Report& Report::get() {
  static Report report;
  return report;
}

void Report::begin(const std::string& test) {
  test_ = test;
  errors_ = 0;
  first_error_.clear();
  cycle_ = 0;
  line_cycle_ = 0;
}

void Report::info(const char* fmt, ...) {
  va_list args;
  va_start(args, fmt);
  std::string text = vstrf(fmt, args);
  va_end(args);
  printf("[%s @%llu] %s\n", test_.c_str(), static_cast<unsigned long long>(cycle_), text.c_str());
  fflush(stdout);
  line_cycle_ = cycle_;
}

void Report::error(const char* fmt, ...) {
  va_list args;
  va_start(args, fmt);
  std::string text = vstrf(fmt, args);
  va_end(args);
  if (muted_) {
    ++muted_errors_;
    return;
  }
  if (errors_ == 0) first_error_ = text;
  ++errors_;
  if (errors_ <= kPrintedErrors) {
    printf("[%s @%llu] ERROR %s\n", test_.c_str(), static_cast<unsigned long long>(cycle_),
           text.c_str());
    line_cycle_ = cycle_;
  } else if (errors_ == kPrintedErrors + 1) {
    printf("[%s @%llu] ERROR further errors are counted but not printed\n", test_.c_str(),
           static_cast<unsigned long long>(cycle_));
    line_cycle_ = cycle_;
  }
  fflush(stdout);
}

void Report::fatal(const char* fmt, ...) {
  va_list args;
  va_start(args, fmt);
  std::string text = vstrf(fmt, args);
  va_end(args);
  if (errors_ == 0) first_error_ = text;
  ++errors_;
  printf("[%s @%llu] FATAL %s\n", test_.c_str(), static_cast<unsigned long long>(cycle_),
         text.c_str());
  fflush(stdout);
  line_cycle_ = cycle_;
  throw TestFailure(text);
}

}  // namespace tb
