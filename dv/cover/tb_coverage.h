// Coverage files of the benches

#pragma once

#include <cstdio>
#include <filesystem>
#include <string>

#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace gd_cover {

inline std::string& base_path() {
  static std::string path;
  return path;
}

inline std::string& run_tag() {
  static std::string tag;
  return tag;
}

// Take the file named by +verilator+coverage+file+, and remove the files that an earlier run
// of the same process wrote beside it, so that no count of an old run is merged
inline void start(int argc, char** argv) {
  static const std::string flag = "+verilator+coverage+file+";
  for (int i = 1; i < argc; ++i) {
    const std::string arg = argv[i];
    if (arg.rfind(flag, 0) == 0) base_path() = arg.substr(flag.size());
  }
#if VM_COVERAGE
  if (base_path().empty()) return;
  namespace fs = std::filesystem;
  const fs::path base(base_path());
  const fs::path folder = base.parent_path().empty() ? fs::path(".") : base.parent_path();
  const std::string prefix = base.stem().string() + ".";
  fs::create_directories(folder);
  std::error_code error;
  fs::remove(base, error);
  for (const fs::directory_entry& entry : fs::directory_iterator(folder)) {
    const std::string name = entry.path().filename().string();
    if (name.rfind(prefix, 0) == 0 && entry.path().extension() == ".dat") fs::remove(entry.path(), error);
  }
#endif
}

// Name the files of the next contexts after a test
inline void set_tag(const std::string& tag) { run_tag() = tag; }

// Write the counts of one context. The first context of a tag writes the named file, or
// <stem>.<tag>.dat under a tag, and later ones add their number to the name.
inline void write(VerilatedContext* context) {
#if VM_COVERAGE
  static int written = 0;
  static std::string last_tag;
  static int tag_count = 0;
  if (base_path().empty()) return;
  namespace fs = std::filesystem;
  const fs::path base(base_path());
  std::string name = base.stem().string();
  tag_count = (run_tag() == last_tag && written != 0) ? tag_count + 1 : 0;
  last_tag = run_tag();
  if (!run_tag().empty()) name += "." + run_tag();
  if (tag_count != 0 || (run_tag().empty() && written != 0)) name += "." + std::to_string(tag_count);
  const fs::path path = base.parent_path() / (name + ".dat");
  context->coveragep()->write(path.string());
  std::printf("coverage: wrote %s\n", path.string().c_str());
  ++written;
#else
  (void)context;
#endif
}

}  // namespace gd_cover
