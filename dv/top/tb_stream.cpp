// AXI4-Stream agents

#include "tb_stream.h"

#include "tb_report.h"

namespace tb {

namespace {

// Take the 64-bit lane of a port, from a wide bus or from the one lane of a one-port build
template <std::size_t Words>
uint64_t get_lane(const VlWide<Words>& bus, int port) {
  return (static_cast<uint64_t>(bus[2 * port + 1]) << 32) | bus[2 * port];
}

uint64_t get_lane(uint64_t bus, int port) {
  (void)port;
  return bus;
}

template <std::size_t Words>
void set_lane(VlWide<Words>& bus, int port, uint64_t value) {
  bus[2 * port] = static_cast<uint32_t>(value);
  bus[2 * port + 1] = static_cast<uint32_t>(value >> 32);
}

void set_lane(uint64_t& bus, int port, uint64_t value) {
  (void)port;
  bus = value;
}

void set_bit(uint8_t& vector, int port, bool value) {
  vector = static_cast<uint8_t>((vector & ~(1u << port)) | (value ? 1u << port : 0u));
}

}  // namespace

void RptDriver::drive(Vgd_top& dut, uint64_t cycle, bool in_reset) {
  (void)cycle;
  if (in_reset) {
    valid_ = false;
  } else if (!valid_ && !queue_.empty() && !hold_ && !rng_.chance(gap_prob_)) {
    data_ = queue_.front();
    queue_.pop_front();
    valid_ = true;
  }
  set_lane(dut.rpt_tdata_i, port_, valid_ ? data_ : rng_.next());
  set_bit(dut.rpt_tvalid_i, port_, valid_);
}

void RptDriver::sample(Vgd_top& dut, uint64_t cycle, bool in_reset) {
  const bool ready = (dut.rpt_tready_o >> port_) & 1;
  last_ready_ = ready;
  if (ready) ready_seen_ = true;
  if (in_reset) return;
  if (valid_ && ready) {
    valid_ = false;
    ++accepted_;
    if (listener_) listener_(port_, data_, cycle);
  }
}

void GntSink::drive(Vgd_top& dut, uint64_t cycle, bool in_reset) {
  (void)cycle;
  ready_ = !in_reset && !hold_ && rng_.chance(ready_prob_);
  set_bit(dut.gnt_tready_i, port_, ready_);
}

void GntSink::sample(Vgd_top& dut, uint64_t cycle, bool in_reset) {
  const bool valid = (dut.gnt_tvalid_o >> port_) & 1;
  const bool last = (dut.gnt_tlast_o >> port_) & 1;
  const uint64_t data = get_lane(dut.gnt_tdata_o, port_);
  if (in_reset) {
    held_ = false;
    return;
  }

  // Check stream stability while stalled
  if (held_) {
    if (!valid) {
      rep().error("gnt[%d]: tvalid fell before the beat was taken", port_);
    } else if (data != held_data_ || last != held_last_) {
      rep().error("gnt[%d]: beat changed while stalled (%s -> %s)", port_,
                  describe_beat(held_data_).c_str(), describe_beat(data).c_str());
    }
  }
  held_ = valid && !ready_;
  held_data_ = data;
  held_last_ = last;
  if (valid && ready_ && listener_) listener_(port_, data, last, cycle);
}

void SideDriver::drive(uint64_t& data, uint8_t& valid, uint64_t cycle, bool in_reset) {
  (void)cycle;
  if (in_reset) {
    valid_ = false;
  } else if (!valid_ && !queue_.empty() && !(gap_prob_ > 0 && rng_.chance(gap_prob_))) {
    data_ = queue_.front();
    queue_.pop_front();
    valid_ = true;
  }
  data = valid_ ? data_ : rng_.next();
  valid = valid_;
}

void SideDriver::sample(bool ready, uint64_t cycle, bool in_reset) {
  if (ready) ++ready_cycles_;
  if (in_reset) return;
  if (valid_ && !ready) ++stall_cycles_;
  if (valid_ && ready) {
    valid_ = false;
    ++accepted_;
    if (listener_) listener_(data_, cycle);
  }
}

}  // namespace tb
