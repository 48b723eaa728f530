// Demand check of status-reported allocs

#include "tb_demand.h"

#include <algorithm>
#include <string>

#include "tb_onu.h"
#include "tb_report.h"

namespace tb {

DemandWatch::DemandWatch(Env& env, std::vector<int> ports, uint64_t warm_boundaries, bool print)
    : env_(env), ports_(std::move(ports)), warm_(warm_boundaries), print_(print) {
  for (int port : ports_) {
    watch_[port].served_frame.fill(-1);
    watch_[port].served.assign(256 * kAllocIndices, 0);
  }
}

bool DemandWatch::watched(int port) const {
  return std::find(ports_.begin(), ports_.end(), port) != ports_.end();
}

void DemandWatch::attach() {
  env_.set_record_hook([this](int port, uint64_t beat, uint64_t cycle) { on_record(port, beat, cycle); });
  env_.set_map_hook([this](int port, const std::vector<uint64_t>& beats) { on_map(port, beats); });
  env_.set_frame_hook([this](const FrameEvent& event) {
    if (event.frame_start) on_frame(event.port, event.frame);
  });
  env_.set_snap_hook([this](int port, const FrameEvent& event, const gd::SnapInfo& info) {
    on_snapshot(port, event.cycle, event.map_frame, info.boundary && info.job);
  });
}

void DemandWatch::on_record(int port, uint64_t beat, uint64_t cycle) {
  if (!watched(port) || bits(beat, 63, 60) != kDescRecord || bits(beat, 58, 58) == 0) return;
  Pending record;
  record.cycle = cycle;
  record.frame = static_cast<uint8_t>(bits(beat, 43, 36));
  record.occupancy = static_cast<uint32_t>(bits(beat, 35, 16));
  watch_[port].pending[bits(beat, 53, 44)].push_back(record);
}

void DemandWatch::on_map(int port, const std::vector<uint64_t>& beats) {
  if (!watched(port) || beats.empty() || bits(beats[0], 63, 60) != kDescHeader) return;
  const uint16_t frame = static_cast<uint16_t>(bits(beats[0], 55, 40));
  std::map<int, uint64_t>& words = watch_[port].granted[frame];
  words.clear();
  for (size_t i = 1; i < beats.size(); ++i) {
    if (bits(beats[i], 63, 60) != kDescGrant) continue;
    const GrantDesc grant = decode_grant(beats[i]);
    if (grant.kind == 0) words[static_cast<int>(grant.tag & 0x3FF)] += grant.size;
  }

  // Keep the frames that a history of eight frames can still hold
  auto& granted = watch_[port].granted;
  while (!granted.empty() && static_cast<uint16_t>(frame - granted.begin()->first) > 64) {
    granted.erase(granted.begin());
  }
}

// Dynamic grant words that each ONU had served once the grants of a frame were sent
void DemandWatch::on_frame(int port, uint16_t frame) {
  if (!watched(port)) return;
  PortWatch& pw = watch_[port];
  pw.served_frame[frame & 0xFF] = frame;
  for (int index = 0; index < kAllocIndices; ++index) {
    pw.served[(frame & 0xFF) * kAllocIndices + index] = env_.onus(port).source(index).granted;
  }
}

void DemandWatch::on_snapshot(int port, uint64_t cycle, uint16_t map_frame, bool job) {
  if (!watched(port)) return;
  PortWatch& pw = watch_[port];

  // Apply the reports accepted before the snapshot cycle, an older report is ignored
  for (int index = 0; index < kAllocIndices; ++index) {
    std::deque<Pending>& queue = pw.pending[index];
    Reported& rep_state = pw.reported[index];
    while (!queue.empty() && queue.front().cycle < cycle) {
      const Pending& record = queue.front();
      if (!rep_state.valid || static_cast<uint8_t>(record.frame - rep_state.frame) < 128) {
        rep_state.valid = true;
        rep_state.frame = record.frame;
        rep_state.occupancy = record.occupancy;
      }
      queue.pop_front();
    }
  }
  if (!job) return;
  ++pw.boundaries;
  if (pw.boundaries <= warm_) return;

  // Demand of each work item as the model gathered it
  const gd::JobTrace& trace = env_.model().last_job(port);
  std::map<int, uint32_t> model_demand;
  for (const auto* lane : {&trace.lane0, &trace.lane1}) {
    for (const gd::GatherItem& item : *lane) model_demand[item.index] = item.demand;
  }

  // Grants already issued for the frames after the ONU's current frame
  const uint16_t current = env_.timer(port).frame();
  std::map<int, uint64_t> later;
  for (const auto& entry : pw.granted) {
    const int16_t ahead = static_cast<int16_t>(entry.first - current);
    if (ahead < 1) continue;
    for (const auto& words : entry.second) later[words.first] += words.second;
  }

  const gd::PortCfg& cfg = env_.model().active_cfg(port);
  std::string line;
  for (int index = 0; index < env_.model().num_allocs(); ++index) {
    const gd::EstEntry& entry = env_.model().est(port, index);
    if (!entry.sla.valid || entry.sla.timing != 0 || entry.sla.est_mode != 0) continue;
    const int onu = entry.sla.onu;
    if (onu >= env_.model().num_onus() || !env_.model().active_onu(port, onu).valid ||
        env_.model().power(port, onu).sleeping()) {
      continue;
    }

    // Demand of the allocation document from the newest counted report and the grants after it
    const Reported& report = pw.reported[index];
    const uint8_t age = static_cast<uint8_t>(static_cast<uint8_t>(map_frame) - report.frame);
    uint64_t inflight = 0;
    for (int back = 1; back <= 8; ++back) {
      const uint16_t frame = static_cast<uint16_t>(map_frame - back);
      const uint8_t distance = static_cast<uint8_t>(static_cast<uint8_t>(frame) - report.frame);
      if (distance < 1 || distance > 127) continue;
      const auto words = pw.granted.find(frame);
      if (words == pw.granted.end()) continue;
      const auto alloc = words->second.find(index);
      if (alloc != words->second.end()) inflight += alloc->second;
    }
    uint64_t demand = 0;
    const bool counts = report.valid && age <= cfg.stale_limit;
    if (counts && report.occupancy > inflight) demand = report.occupancy - inflight;
    demand = std::min<uint64_t>(demand, (1u << 19) - 1);
    if (counts) largest_age_ = std::max<unsigned>(largest_age_, age);

    // Grants that the ONU was issued after its report, served or still ahead of it
    const uint16_t report_frame = static_cast<uint16_t>(map_frame - age);
    const bool known = report.valid && pw.served_frame[report.frame] == report_frame;
    const auto issued = later.find(index);
    uint64_t after = issued == later.end() ? 0 : issued->second;
    if (known) {
      after += env_.onus(port).source(index).granted - pw.served[report.frame * kAllocIndices + index];
    }

    const auto seen = model_demand.find(index);
    const uint32_t modelled = seen == model_demand.end() ? 0 : seen->second;
    ++checked_;
    line += strf(" %d:%llu/%llu", index, static_cast<unsigned long long>(demand),
                 static_cast<unsigned long long>(env_.onus(port).source(index).queue));
    if (modelled != demand) {
      ++mismatches_;
      rep().error("port %d boundary of frame %u: alloc %d has the demand %u in the model, the allocation "
                  "document gives %llu (report of frame %u, %u words, age %u, %llu words in flight)",
                  port, map_frame, index, modelled, static_cast<unsigned long long>(demand), report.frame,
                  report.occupancy, age, static_cast<unsigned long long>(inflight));
    }

    // Hold the history to the ONU's grants while it covers every frame after the report
    if (counts && known && age <= 8 && after != inflight) {
      ++history_errors_;
      rep().error("port %d boundary of frame %u: alloc %d has %llu words taken off its report of frame %u, "
                  "the ONU was issued %llu words after it", port, map_frame, index,
                  static_cast<unsigned long long>(inflight), report.frame,
                  static_cast<unsigned long long>(after));
    }
    if (known && report.occupancy > after && (demand == 0 || modelled == 0)) {
      ++gaps_;
      const std::string why = age > cfg.stale_limit
                                  ? strf("%u frames old, above the stale limit %u", age, cfg.stale_limit)
                                  : strf("%u frames old, %llu words taken off", age,
                                         static_cast<unsigned long long>(inflight));
      rep().error("port %d boundary of frame %u: alloc %d shows zero demand while its report of frame %u "
                  "holds %u words and the ONU was issued %llu words after it (%s)", port, map_frame, index,
                  report.frame, report.occupancy, static_cast<unsigned long long>(after), why.c_str());
    }
  }
  if (print_) rep().info("port %d boundary of frame %u, demand/queue:%s", port, map_frame, line.c_str());
}

void DemandWatch::summary() const {
  rep().info("demand check: %llu alloc boundaries checked, %llu with zero demand below a reported queue, "
             "%llu model mismatches, %llu history mismatches, largest counted report age %u frames",
             static_cast<unsigned long long>(checked_), static_cast<unsigned long long>(gaps_),
             static_cast<unsigned long long>(mismatches_), static_cast<unsigned long long>(history_errors_),
             largest_age_);
  if (checked_ == 0) rep().error("demand check: no alloc was checked at a boundary");
}

}  // namespace tb
