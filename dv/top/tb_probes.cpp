// Activity probes read through public signals

#include "tb_probes.h"

#include "tb_common.h"

#include "verilated.h"
#include "verilated_syms.h"

namespace tb {

bool Probes::resolve(VerilatedContext* context, std::string& reason) {
  values_.clear();
  if (probe_table().empty()) {
    reason = "the probe table names no signals, as in a harness built with GD_TB_PROBES=0";
    return false;
  }
  for (const ProbeSpec& spec : probe_table()) {
    if (spec.port >= kPorts) continue;
    const VerilatedScope* scope = context->scopeFind(spec.scope);
    if (!scope) {
      reason = std::string("no scope ") + spec.scope;
      return false;
    }
    VerilatedVar* var = scope->varFind(spec.signal);
    if (!var) {
      reason = std::string("no public signal ") + spec.scope + "." + spec.signal;
      return false;
    }
    ProbeValue value;
    value.label = spec.label;
    value.kind = spec.kind;
    value.port = spec.port;
    value.data = var->datap();
    value.width = static_cast<int>(var->entBits());
    if (value.width > 64) {
      reason = std::string("probe wider than 64 bits: ") + spec.signal;
      return false;
    }
    values_.push_back(value);
  }
  return true;
}

namespace {

uint64_t read_value(const ProbeValue& value) {
  uint64_t raw = 0;
  if (value.width <= 8) {
    raw = *static_cast<const uint8_t*>(value.data);
  } else if (value.width <= 16) {
    raw = *static_cast<const uint16_t*>(value.data);
  } else if (value.width <= 32) {
    raw = *static_cast<const uint32_t*>(value.data);
  } else {
    raw = *static_cast<const uint64_t*>(value.data);
  }
  if (value.width < 64) raw &= (1ULL << value.width) - 1;
  return raw;
}

}  // namespace

void Probes::sample() {
  ++cycles_;
  uint64_t previous = 0;
  for (ProbeValue& value : values_) {
    const uint64_t read = read_value(value);
    const uint64_t raw = value.kind == ProbeKind::kWithPrevious ? (read != 0 && previous != 0) : read;
    previous = read;
    value.total += value.kind == ProbeKind::kActiveCycles ? (raw != 0) : __builtin_popcountll(raw);
    if (raw == 0) continue;
    if (value.first_active == 0) value.first_active = cycles_;
    value.last_active = cycles_;
  }
}

void Probes::clear() {
  cycles_ = 0;
  for (ProbeValue& value : values_) {
    value.total = 0;
    value.first_active = 0;
    value.last_active = 0;
  }
}

uint64_t Probes::total(const std::string& label) const {
  uint64_t sum = 0;
  for (const ProbeValue& value : values_) {
    if (value.label == label) sum += value.total;
  }
  return sum;
}

uint64_t Probes::now(const std::string& label, int port) const {
  for (const ProbeValue& value : values_) {
    if (value.label == label && value.port == port) return read_value(value);
  }
  return 0;
}

bool Probes::has(const std::string& label) const {
  for (const ProbeValue& value : values_) {
    if (value.label == label) return true;
  }
  return false;
}

}  // namespace tb
