// ============================================================================
// tb_timed_access.h : register access placed in a chosen cycle
// ============================================================================

#pragma once

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <memory>
#include <string>
#include <utility>
#include <vector>

namespace tb {

constexpr uint64_t kNever = ~uint64_t{0};

// A cycle against a reference cycle, for the log
inline std::string cycles_from(uint64_t cycle, uint64_t reference) {
  if (cycle == kNever) return "none";
  char text[24];
  std::snprintf(text, sizeof(text), "%+ld", static_cast<long>(cycle) - static_cast<long>(reference));
  return text;
}

// Level of a pin from the cycles in which it changed
struct Trace {
  std::vector<std::pair<uint64_t, bool>> edges;

  void sample(uint64_t cycle, bool level) {
    if (edges.empty() || edges.back().second != level) edges.emplace_back(cycle, level);
  }
  bool at(uint64_t cycle) const {
    bool level = false;
    for (const auto& edge : edges) {
      if (edge.first > cycle) break;
      level = edge.second;
    }
    return level;
  }
  // First cycle at or after from with the level, or kNever
  uint64_t first(bool level, uint64_t from) const {
    if (at(from) == level) return from;
    for (const auto& edge : edges) {
      if (edge.first > from && edge.second == level) return edge.first;
    }
    return kNever;
  }
};

// One register access offered from a chosen cycle, with irq and job_ready
// watched in every cycle. Cycles are numbered as the harnesses number
// handshakes.
struct TimedAccess {
  bool offered = true;  // false: irq and job_ready are only watched
  bool write = false;
  uint32_t address = 0;
  uint32_t data = 0;
  uint64_t offer_cycle = kNever;
  uint64_t ar_cycle = 0;
  uint64_t aw_cycle = 0;
  uint64_t w_cycle = 0;
  bool done = false;
  uint32_t read_value = 0;
  uint64_t watch_start = 0;
  Trace irq;
  Trace job_ready;

  uint64_t write_cycle() const { return std::max(aw_cycle, w_cycle); }
  // With bready held high a response slot is always free, so a write takes
  // effect in the cycle after its address and data were taken
  uint64_t effect_cycle() const { return write ? write_cycle() + 1 : ar_cycle; }
};

// Hands AXI4-Lite to the access. job_op is held at 0, so job_ready is
// watched for the first direction.
template <typename EnvType>
void watch(EnvType& env, const std::shared_ptr<TimedAccess>& access) {
  auto* top = env.dut();
  access->watch_start = env.cycle() + 1;
  env.axi_external = true;
  env.sample_hook = [&env, top, access]() {
    const uint64_t cycle = env.cycle() + 1;
    access->irq.sample(cycle, top->irq != 0);
    access->job_ready.sample(cycle, top->job_ready != 0);
    if (top->s_axil_arvalid && top->s_axil_arready) access->ar_cycle = cycle;
    if (top->s_axil_awvalid && top->s_axil_awready) access->aw_cycle = cycle;
    if (top->s_axil_wvalid && top->s_axil_wready) access->w_cycle = cycle;
    if (top->s_axil_rvalid && top->s_axil_rready) {
      access->read_value = top->s_axil_rdata;
      access->done = true;
    }
    if (top->s_axil_bvalid && top->s_axil_bready) access->done = true;
  };
  env.drive_hook = [&env, top, access]() {
    const bool offering = env.cycle() + 1 >= access->offer_cycle;
    top->job_op = 0;
    top->s_axil_arvalid = !access->write && offering && access->ar_cycle == 0;
    top->s_axil_araddr = static_cast<uint16_t>(access->address);
    top->s_axil_awvalid = access->write && offering && access->aw_cycle == 0;
    top->s_axil_awaddr = static_cast<uint16_t>(access->address);
    top->s_axil_wvalid = access->write && offering && access->w_cycle == 0;
    top->s_axil_wdata = access->data;
    top->s_axil_wstrb = 0xf;
    top->s_axil_bready = 1;
    top->s_axil_rready = 1;
  };
  env.drive_hook();
}

template <typename EnvType>
void unwatch(EnvType& env) {
  auto* top = env.dut();
  env.sample_hook = nullptr;
  env.drive_hook = nullptr;
  env.axi_external = false;
  top->s_axil_arvalid = 0;
  top->s_axil_awvalid = 0;
  top->s_axil_wvalid = 0;
  top->s_axil_bready = 0;
  top->s_axil_rready = 0;
}

}  // namespace tb
