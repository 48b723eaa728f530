// Harness progress and error reporting
#pragma once

#include <cstdint>
#include <string>

namespace tb {

// Error log of the running test
class Report {
 public:
  static Report& get();

  void begin(const std::string& test);
  void set_cycle(uint64_t cycle) { cycle_ = cycle; }
  uint64_t cycle() const { return cycle_; }

  // Cycle of the last line printed
  uint64_t line_cycle() const { return line_cycle_; }

  void info(const char* fmt, ...) __attribute__((format(printf, 2, 3)));
  void error(const char* fmt, ...) __attribute__((format(printf, 2, 3)));
  [[noreturn]] void fatal(const char* fmt, ...) __attribute__((format(printf, 2, 3)));

  uint64_t errors() const { return errors_; }

  // Count errors apart while a checker is tested on purpose
  void mute(bool on) { muted_ = on; muted_errors_ = 0; }
  uint64_t muted_errors() const { return muted_errors_; }
  const std::string& first_error() const { return first_error_; }
  const std::string& test() const { return test_; }

 private:
  std::string test_;
  uint64_t cycle_ = 0;
  uint64_t line_cycle_ = 0;
  uint64_t errors_ = 0;
  bool muted_ = false;
  uint64_t muted_errors_ = 0;
  std::string first_error_;
};

inline Report& rep() { return Report::get(); }

}  // namespace tb
