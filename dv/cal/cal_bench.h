// Calendar bench helpers

#pragma once

#include <cstdint>
#include <string>
#include <type_traits>

namespace cal_bench {

// Write and read a bit field of a Verilated port, narrow or wide
template <typename T>
inline void set_bits(T& sig, unsigned lsb, unsigned width, uint64_t value) {
  if constexpr (std::is_integral<T>::value) {
    const uint64_t mask = (width >= 64 ? ~0ull : ((1ull << width) - 1)) << lsb;
    sig = T((uint64_t(sig) & ~mask) | ((value << lsb) & mask));
  } else {
    for (unsigned i = 0; i < width; i++) {
      const unsigned bit = lsb + i;
      const uint32_t one = 1u << (bit % 32);
      if ((value >> i) & 1) {
        sig[bit / 32] |= one;
      } else {
        sig[bit / 32] &= ~one;
      }
    }
  }
}

template <typename T>
inline uint64_t get_bits(const T& sig, unsigned lsb, unsigned width) {
  if constexpr (std::is_integral<T>::value) {
    return (uint64_t(sig) >> lsb) & (width >= 64 ? ~0ull : ((1ull << width) - 1));
  } else {
    uint64_t value = 0;
    for (unsigned i = 0; i < width; i++) {
      const unsigned bit = lsb + i;
      value |= uint64_t((sig[bit / 32] >> (bit % 32)) & 1) << i;
    }
    return value;
  }
}

// Wire words of a payload, with 8 parity words per 54 data words under FEC
inline unsigned wire(unsigned x, bool fec) { return fec ? x + 8 * ((x + 53) / 54) : x; }

// Write a register through AXI4-Lite and return the response
template <typename Top, typename Tick, typename Fail>
unsigned axil_write(Top& top, Tick tick, Fail fail, unsigned addr, uint32_t data) {
  top.s_axil_awaddr_i = addr;
  top.s_axil_awvalid_i = 1;
  top.s_axil_wdata_i = data;
  top.s_axil_wstrb_i = 0xF;
  top.s_axil_wvalid_i = 1;
  top.s_axil_bready_i = 1;
  for (int i = 0; i < 5000; i++) {
    top.eval();
    const bool aw = top.s_axil_awready_o;
    const bool w = top.s_axil_wready_o;
    const bool b = top.s_axil_bvalid_o;
    const unsigned resp = top.s_axil_bresp_o;
    tick();
    if (aw) top.s_axil_awvalid_i = 0;
    if (w) top.s_axil_wvalid_i = 0;
    if (b) {
      top.s_axil_bready_i = 0;
      return resp;
    }
  }
  fail("no write response");
  return 0;
}

// Read a register through AXI4-Lite
template <typename Top, typename Tick, typename Fail>
uint32_t axil_read(Top& top, Tick tick, Fail fail, unsigned addr) {
  top.s_axil_araddr_i = addr;
  top.s_axil_arvalid_i = 1;
  top.s_axil_rready_i = 1;
  for (int i = 0; i < 5000; i++) {
    top.eval();
    const bool ar = top.s_axil_arready_o;
    const bool r = top.s_axil_rvalid_o;
    const uint32_t data = top.s_axil_rdata_o;
    tick();
    if (ar) top.s_axil_arvalid_i = 0;
    if (r) {
      top.s_axil_rready_i = 0;
      return data;
    }
  }
  fail("no read data");
  return 0;
}

// Write one table entry with TBL_SEL, TBL_DATA and TBL_CMD
template <typename Top, typename Tick, typename Fail>
void table_write(Top& top, Tick tick, Fail fail, unsigned table, unsigned index,
                 const uint32_t words[4]) {
  axil_write(top, tick, fail, 0x20, table | (index << 16));
  for (int w = 0; w < 4; w++) axil_write(top, tick, fail, 0x30 + 4 * unsigned(w), words[w]);
  if (axil_write(top, tick, fail, 0x24, 2) != 0) {
    fail("table " + std::to_string(table) + " entry " + std::to_string(index) + " refused");
  }
}

}  // namespace cal_bench
