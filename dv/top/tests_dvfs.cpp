// ============================================================================
// tests_dvfs.cpp : software DVFS, faults, resynchronization, table update
// ============================================================================
#include <algorithm>
#include <array>
#include <cmath>
#include <cstdio>
#include <functional>
#include <memory>
#include <optional>
#include <string>
#include <vector>

#include "Vmvp_pcu.h"
#include "harness.h"
#include "plants.h"
#include "ref_model.h"

namespace {

// ----------------------------------------------------------------------------
// Register map
// ----------------------------------------------------------------------------
constexpr uint32_t kRegCommit      = MVP_COMMIT;
constexpr uint32_t kRegPeriod      = MVP_PERIOD;
constexpr uint32_t kRegStatus      = MVP_STATUS;
constexpr uint32_t kRegIrqEn       = MVP_IRQ_EN;
constexpr uint32_t kRegDvfsTimeout = MVP_DVFS_TIMEOUT;
constexpr uint32_t kRegRailStatus  = MVP_RAIL_STATUS;
constexpr uint32_t kVfShadow       = MVP_VF_SHADOW(0);
constexpr uint32_t kVfCfgShadow    = MVP_VF_CFG_SHADOW;
constexpr uint32_t kVfActive       = MVP_VF_ACTIVE(0);
constexpr uint32_t kVfCfgActive    = MVP_VF_CFG_ACTIVE;
constexpr uint32_t kCoreReq        = MVP_CORE_REQ;
constexpr uint32_t kDvfsStatus     = MVP_DVFS_STATUS;

constexpr unsigned kStVfTableErr = MVP_ST_VF_TABLE_ERR;
constexpr unsigned kStRegFault   = MVP_ST_REG_FAULT;
constexpr unsigned kStClkFault   = MVP_ST_CLK_FAULT;
constexpr unsigned kPendingBit   = MVP_DVFS_STATUS_PENDING_MASK;
constexpr unsigned kTimedOutBit  = MVP_DVFS_STATUS_TIMED_OUT_MASK;
constexpr unsigned kBootDoneBit  = MVP_RAIL_STATUS_BOOT_DONE_MASK;
constexpr unsigned kAdoptingBit  = MVP_RAIL_STATUS_ADOPTING_MASK;

constexpr unsigned kBootRatio = 8;
constexpr unsigned kBootVcode = MVP_CORE_RAIL_EN ? rails::kBootRailVcode : 120;
constexpr unsigned kHeadroom  = MVP_CORE_RAIL_EN ? rails::kHeadroomReset : 0;

using Table = std::array<uint8_t, 64>;

uint32_t core_reg(int core, uint32_t offset) { return MVP_CORE_REG(core, offset); }

// Core code target of the specification, CODE[target] + GUARD
unsigned core_target(const RefModel& m, int core) { return m.table_code(m.target(core)) + m.guard(); }

uint32_t core_req(unsigned ratio, unsigned floor, unsigned weight) {
  return MVP_FIELD_PUT(MVP_CORE_REQ_RATIO, ratio) | MVP_FIELD_PUT(MVP_CORE_REQ_FLOOR, floor) |
         MVP_FIELD_PUT(MVP_CORE_REQ_WEIGHT, weight);
}

uint32_t vf_cfg(unsigned guard, unsigned vmax, unsigned ratio_min, unsigned headroom = kHeadroom) {
  return MVP_FIELD_PUT(MVP_VF_CFG_GUARD, guard) | MVP_FIELD_PUT(MVP_VF_CFG_VMAX, vmax) |
         MVP_FIELD_PUT(MVP_VF_CFG_RATIO_MIN, ratio_min) | (headroom << rails::kHeadroomShift);
}

void request(Harness& h, int core, unsigned ratio) {
  Plants& p = h.plants();
  h.write(core_reg(core, kCoreReq), core_req(ratio, p.uniform(0, 63), p.uniform(0, 255)));
}

// ----------------------------------------------------------------------------
// Settling and the settled state
// ----------------------------------------------------------------------------
bool handshakes_idle(Harness& h) {
  Plants& p = h.plants();
  if (h.rail_req() || !p.regulator.idle()) return false;
  for (int c = 0; c < h.build().num_cores; ++c) {
    if (h.ratio_req(c) || !p.clocks[c].idle()) return false;
    if (p.core_rails && (h.core_vreq(c) || !p.core_regs[c].idle())) return false;
  }
  return true;
}

bool at_targets(Harness& h) {
  Plants&   p = h.plants();
  RefModel& m = h.model();
  if (p.regulator.present != m.rail_target()) return false;
  for (int c = 0; c < h.build().num_cores; ++c) {
    if (p.clocks[c].present != m.target(c)) return false;
    if (p.core_rails && p.core_regs[c].present != core_target(m, c)) return false;
  }
  return true;
}

int& settle_count() {
  static int count = 0;
  return count;
}

void dump_state(Harness& h) {
  Plants&   p = h.plants();
  RefModel& m = h.model();
  h.info("rail present %u (model target %u), req %d code %u", p.regulator.present, m.rail_target(),
         h.rail_req(), h.rail_vcode());
  for (int c = 0; c < h.build().num_cores; ++c) {
    h.info("  core %2d: ratio %2u, model target %2u, req %d ratio_o %u", c, p.clocks[c].present,
           m.target(c), h.ratio_req(c), h.ratio(c));
  }
}

// Waits until every handshake is idle with the plants at the model's
// targets, then checks that nothing moves and that the status registers
// agree with the model
bool settle(Harness& h, uint64_t max_cycles = 40000) {
  bool ok = h.wait_until([](Harness& hh) { return handshakes_idle(hh) && at_targets(hh); },
                         max_cycles, "the sequencer to settle on the model's targets");
  if (!ok) {
    dump_state(h);
    return false;
  }
  for (int i = 0; i < 64; ++i) {
    h.step();
    if (!handshakes_idle(h)) {
      h.fail("a handshake started after the targets were reached");
      dump_state(h);
      return false;
    }
  }
  RefModel& m = h.model();
  ++settle_count();
  std::string ratios;
  for (int c = 0; c < h.build().num_cores; ++c) ratios += " " + std::to_string(h.plants().clocks[c].present);
  h.info("settled at rail %u, ratios%s", h.plants().regulator.present, ratios.c_str());
  for (int c = 0; c < h.build().num_cores; ++c) {
    uint32_t seen     = h.read(core_reg(c, kDvfsStatus)).data;
    uint32_t expected = m.dvfs_status_settled(c);
    if (seen != expected) {
      h.fail("core %d: DVFS_STATUS 0x%08x, settled model 0x%08x", c, seen, expected);
      ok = false;
    }
  }
  for (int c = 0; c < h.build().num_cores && h.build().core_rail_en; ++c) {
    uint32_t vreg = h.read(core_reg(c, rails::kVregStatus)).data;
    uint32_t code = core_target(m, c);
    if (vreg != (code | code << 8 | code << 16)) {
      h.fail("core %d: VREG_STATUS 0x%08x, settled core code %u", c, vreg, code);
      ok = false;
    }
  }
  uint32_t seen     = h.read(kRegRailStatus).data;
  uint32_t expected = m.rail_status_settled();
  if (seen != expected) {
    h.fail("RAIL_STATUS 0x%08x, settled model 0x%08x", seen, expected);
    ok = false;
  }
  return ok;
}

// Resynchronization seen at the ports, then BOOT_DONE and the boot state
bool wait_boot(Harness& h) {
  if (!h.wait_until([](Harness& hh) { return hh.boot_done(); }, 30000, "resynchronization"))
    return false;
  Plants& p = h.plants();
  h.wait_until([](Harness& hh) { return handshakes_idle(hh); }, 2000, "boot handshakes to end");
  if (p.regulator.present != kBootVcode) h.fail("rail at %u after resynchronization", p.regulator.present);
  for (int c = 0; c < h.build().num_cores; ++c) {
    if (p.clocks[c].present != kBootRatio && h.model().target(c) == kBootRatio &&
        !h.ratio_req(c))
      h.fail("core %d at ratio %u after resynchronization", c, p.clocks[c].present);
  }
  uint32_t rail = h.read(kRegRailStatus).data;
  if (!(rail & kBootDoneBit)) h.fail("RAIL_STATUS.BOOT_DONE clear after resynchronization");
  return true;
}

void randomize_plants(Harness& h) {
  Plants& p              = h.plants();
  p.regulator.slew_codes = p.uniform(1, 3);
  p.regulator.slew_cycles = p.uniform(1, 10);
  p.regulator.ack_delay_min = p.uniform(0, 3);
  p.regulator.ack_delay_max = p.regulator.ack_delay_min + p.uniform(0, 40);
  p.regulator.fall_delay_max = p.uniform(0, 5);
  for (auto& clock : p.clocks) {
    clock.latency_min    = p.uniform(1, 10);
    clock.latency_max    = clock.latency_min + p.uniform(0, 60);
    clock.fall_delay_max = p.uniform(0, 5);
  }
}

// ----------------------------------------------------------------------------
// V/F groups
// ----------------------------------------------------------------------------
struct VfGroup {
  Table    codes{};
  unsigned guard     = 4;
  unsigned vmax      = 240;
  unsigned ratio_min = 8;
  unsigned headroom  = kHeadroom;
};

VfGroup reset_group() {
  VfGroup group;
  for (unsigned r = 0; r < 64; ++r) group.codes[r] = static_cast<uint8_t>(100 + 2 * r);
  return group;
}

// Writes the shadow group and commits it; returns whether the commit was
// expected to be taken
bool commit_group(Harness& h, const VfGroup& group) {
  for (unsigned w = 0; w < 16; ++w) {
    uint32_t word = 0;
    for (unsigned k = 0; k < 4; ++k) word |= static_cast<uint32_t>(group.codes[4 * w + k]) << MVP_VF_CODE_SHIFT(k);
    if (h.write(kVfShadow + 4 * w, word).slverr) h.fail("VF_SHADOW[%u] write refused", w);
  }
  uint32_t cfg = vf_cfg(group.guard, group.vmax, group.ratio_min, group.headroom);
  if (h.write(kVfCfgShadow, cfg).slverr) h.fail("VF_CFG_SHADOW write refused");
  bool good = h.model().vf_commit_ok(group.codes, group.guard, group.vmax, group.ratio_min, group.headroom);
  h.write(kRegCommit, MVP_COMMIT_VF_MASK);
  uint32_t commit = h.read(kRegCommit).data;
  uint32_t status = h.read(kRegStatus).data;
  if (good && !(commit & MVP_COMMIT_VF_MASK)) h.fail("commit of a valid V/F group not pending");
  if (!good && (commit & MVP_COMMIT_VF_MASK)) h.fail("commit of an invalid V/F group pending");
  if (!good && !(status & kStVfTableErr)) h.fail("STATUS.VF_TABLE_ERR clear after a refused commit");
  if (good && (status & kStVfTableErr)) h.fail("STATUS.VF_TABLE_ERR set after a valid commit");
  if (status & kStVfTableErr) h.write(kRegStatus, kStVfTableErr);
  return good;
}

// Polls COMMIT until the V/F group is adopted, then checks the active copy
bool wait_adopted(Harness& h, const VfGroup& group, uint64_t max_cycles = 30000) {
  uint64_t start = h.cycle();
  while (h.cycle() - start < max_cycles) {
    h.step(40);
    uint32_t commit = h.read(kRegCommit).data;
    if (!(commit & MVP_COMMIT_VF_MASK)) {
      if (h.model().vf_pending()) {
        h.fail("COMMIT.VF cleared before the model's adoption was due");
        return false;
      }
      for (unsigned w = 0; w < 16; ++w) {
        uint32_t word = h.read(kVfActive + 4 * w).data;
        for (unsigned k = 0; k < 4; ++k) {
          unsigned code = (word & MVP_VF_CODE_MASK(k)) >> MVP_VF_CODE_SHIFT(k);
          if (code != group.codes[4 * w + k])
            h.fail("VF_ACTIVE code %u is %u, committed %u", 4 * w + k, code, group.codes[4 * w + k]);
        }
      }
      uint32_t cfg = h.read(kVfCfgActive).data;
      if (cfg != vf_cfg(group.guard, group.vmax, group.ratio_min, group.headroom))
        h.fail("VF_CFG_ACTIVE 0x%08x after adoption", cfg);
      uint32_t rail = h.read(kRegRailStatus).data;
      if (rail & kAdoptingBit) h.fail("RAIL_STATUS.ADOPTING set after adoption");
      return true;
    }
  }
  h.fail("V/F group not adopted within %llu cycles", static_cast<unsigned long long>(max_cycles));
  dump_state(h);
  return false;
}

VfGroup random_group(Plants& p) {
  VfGroup group;
  int     code = p.uniform(90, 130);
  int     step = p.uniform(1, 3);
  for (unsigned r = 0; r < 64; ++r) {
    group.codes[r] = static_cast<uint8_t>(std::min(255, code));
    if (p.uniform(0, 3) != 0) code += step;
  }
  group.guard     = p.uniform(1, 8);
  group.vmax      = p.uniform(200, 240);
  group.ratio_min = p.uniform(4, 12);
  return group;
}

// ----------------------------------------------------------------------------
// Accesses on exact cycles
// ----------------------------------------------------------------------------
uint64_t now(Harness& h) { return h.cycles_since_reset(); }

uint32_t timeouts(unsigned reg, unsigned clk) {
  return MVP_FIELD_PUT(MVP_DVFS_TIMEOUT_REG, reg) | MVP_FIELD_PUT(MVP_DVFS_TIMEOUT_CLK, clk);
}

// APB accesses and one acknowledge placed on exact cycles
struct TimedAccess {
  uint64_t first;  // access cycle of a write, first access cycle of a read
  bool     write;
  uint32_t addr;
  uint32_t data;   // write data, or the read data once run
};

// Fails when a planned cycle has already passed or two accesses overlap
bool run_timed(Harness& h, std::vector<TimedAccess>& accesses, uint64_t ack_cycle,
               const std::function<void()>& acknowledge) {
  size_t next      = 0;
  size_t in_flight = accesses.size();
  bool   ack_due   = ack_cycle != UINT64_MAX;
  for (;;) {
    const uint64_t t = now(h);
    if (ack_due && t >= ack_cycle) {
      if (t > ack_cycle) {
        h.fail("acknowledge planned for cycle %llu, now %llu", static_cast<unsigned long long>(ack_cycle),
               static_cast<unsigned long long>(t));
        return false;
      }
      acknowledge();
      ack_due = false;
    }
    if (next < accesses.size() && t + 1 >= accesses[next].first) {
      if (t + 1 > accesses[next].first || h.apb_busy()) {
        h.fail("access to 0x%03x planned for cycle %llu cannot start (now %llu)", accesses[next].addr,
               static_cast<unsigned long long>(accesses[next].first), static_cast<unsigned long long>(t));
        return false;
      }
      h.apb_begin(accesses[next].write, accesses[next].addr, accesses[next].data);
      in_flight = next++;
    }
    if (!ack_due && next == accesses.size() && !h.apb_busy()) return true;
    h.step();
    if (in_flight < accesses.size() && !h.apb_busy()) {
      ApbResult result = h.apb_last();
      if (result.slverr) h.fail("access to 0x%03x refused with PSLVERR", accesses[in_flight].addr);
      if (!accesses[in_flight].write) accesses[in_flight].data = result.data;
      in_flight = accesses.size();
    }
  }
}

// First cycle in which irq_o is high while the watch is armed
struct IrqWatch {
  bool     armed = false;
  uint64_t first = UINT64_MAX;

  void arm(Harness& h) {
    armed = true;
    first = h.irq() ? h.cycles_since_reset() : UINT64_MAX;
  }
};

std::shared_ptr<IrqWatch> watch_irq(Harness& h) {
  auto watch = std::make_shared<IrqWatch>();
  h.add_checker([watch](Harness& hh) {
    if (watch->armed && watch->first == UINT64_MAX && hh.irq()) watch->first = hh.cycles_since_reset();
  });
  return watch;
}

// ----------------------------------------------------------------------------
// Fault cycles
// ----------------------------------------------------------------------------
// Cycle from which a fault bit reads set after a timeout in cycle timeout:
// DVFS_STATUS.TIMED_OUT the cycle after, STATUS.REG_FAULT and CLK_FAULT the
// second cycle after
uint64_t set_from(uint32_t addr, uint64_t timeout) { return timeout + (addr == kRegStatus ? 2 : 1); }

// Reads of the fault bits of one held request on planned cycles, and irq_o
// with only this fault enabled, from a watch armed in the rise cycle. With P
// above 1 the window holds more than one timeout cycle, and the reads and
// irq_o must then agree with one of them, so a read may fall where the
// window leaves the bit open.
void check_fault_cycles(Harness& h, IrqWatch& irq, uint64_t rise, const RefModel::TimeoutWindow& window,
                        std::vector<TimedAccess> reads, uint32_t fault, int core) {
  if (!run_timed(h, reads, UINT64_MAX, [] {})) return;
  while (now(h) <= set_from(kRegStatus, window.latest) + 1) h.step();
  irq.armed = false;

  // irq_o follows STATUS by one cycle
  auto agrees = [&](uint64_t timeout) {
    if (irq.first != set_from(kRegStatus, timeout) + 1) return false;
    for (const TimedAccess& read : reads) {
      const uint32_t bit = read.addr == kRegStatus ? fault : kTimedOutBit;
      if (((read.data & bit) != 0) != (read.first >= set_from(read.addr, timeout))) return false;
    }
    return true;
  };
  bool agreed = false;
  for (uint64_t timeout = window.earliest; timeout <= window.latest && !agreed; ++timeout) {
    if (!agrees(timeout)) continue;
    agreed = true;
    h.info("request rose in cycle %llu, timed out in cycle %llu", static_cast<unsigned long long>(rise),
           static_cast<unsigned long long>(timeout));
  }

  if (!agreed) {
    std::string seen = "irq_o first high in ";
    seen += irq.first == UINT64_MAX ? std::string("none") : std::to_string(irq.first);
    for (const TimedAccess& read : reads) {
      const bool status = read.addr == kRegStatus;
      seen += std::string(", ") + (status ? (fault == kStRegFault ? "REG_FAULT " : "CLK_FAULT ") : "TIMED_OUT ") +
              std::to_string((read.data & (status ? fault : kTimedOutBit)) != 0) + " in " + std::to_string(read.first);
    }
    h.fail("request rose in cycle %llu, model timeout in cycle %llu to %llu, no timeout cycle agrees with %s",
           static_cast<unsigned long long>(rise), static_cast<unsigned long long>(window.earliest),
           static_cast<unsigned long long>(window.latest), seen.c_str());
  }
  for (const TimedAccess& read : reads) {
    if (read.addr != kRegStatus && !(read.data & kPendingBit))
      h.fail("core %d DVFS_STATUS 0x%08x in cycle %llu without PENDING", core, read.data,
             static_cast<unsigned long long>(read.first));
  }
}

// ============================================================================
// Tests
// ============================================================================

// Per-core software requests, one at a time and all together, with clamping
MVP_TEST(dvfs_targets) {
  Plants& p = h.plants();
  int     n = h.build().num_cores;
  wait_boot(h);
  settle(h);
  for (int c = 0; c < n; ++c) {
    request(h, c, p.uniform(0, 63));
    settle(h);
  }
  for (int round = 0; round < 3; ++round) {
    for (int c = 0; c < n; ++c) request(h, c, round == 2 ? p.uniform(0, 7) : p.uniform(0, 63));
    settle(h);
  }
}

// Random targets taken at once in the middle of transitions, with random
// regulator slew and acknowledge delays on both handshakes
MVP_TEST(dvfs_random) {
  Plants& p = h.plants();
  int     n = h.build().num_cores;
  wait_boot(h);
  for (int round = 0; round < 40; ++round) {
    randomize_plants(h);
    int writes = p.uniform(1, 12);
    for (int k = 0; k < writes; ++k) {
      request(h, p.uniform(0, n - 1), p.uniform(0, 1) ? p.uniform(8, 63) : p.uniform(0, 20));
      h.step(p.uniform(0, 400));
    }
    settle(h);
  }
}

// A regulator acknowledge that never comes: REG_FAULT, safe state, fault
// clear, and the late acknowledge of the old request
MVP_TEST(dvfs_reg_fault) {
  Plants&   p = h.plants();
  RefModel& m = h.model();
  int       n = h.build().num_cores;
  const unsigned timeout = 300;

  // Core 0 hangs the rail, core 1 asks for a rise the fault holds and the
  // lowered core falls under it. With two cores, core 1 falls first and then
  // asks for its rise.
  const int  lowered = std::min(3, n - 1);
  const bool shared  = lowered == 1;
  if (shared) h.info("%d cores: core 1 is lowered under the fault before it asks for a rise", n);
  wait_boot(h);
  h.write(kRegDvfsTimeout, MVP_FIELD_PUT(MVP_DVFS_TIMEOUT_CLK, 0x0400u) | MVP_FIELD_PUT(MVP_DVFS_TIMEOUT_REG, timeout));
  h.write(kRegIrqEn, kStRegFault | kStClkFault);
  request(h, lowered, 30);
  settle(h);

  // Rise that the regulator never acknowledges
  auto irq         = watch_irq(h);
  p.regulator.mode = AckMode::kNever;
  request(h, 0, 40);
  const unsigned hung_code = m.rail_target();
  if (!h.wait_until([](Harness& hh) { return hh.rail_req(); }, 200, "the rail request")) return;
  irq->arm(h);
  const uint64_t rise = now(h);
  if (h.rail_vcode() != hung_code) h.fail("rail requested at %u, target %u", h.rail_vcode(), hung_code);

  // REG_FAULT in its last clear cycle and once set
  const auto window = RefModel::reg_timeout(rise, timeout, {}, rise + timeout);
  if (!window) return h.fail("no model timeout for REG_TIMEOUT %u", timeout);
  const uint64_t last_clear = set_from(kRegStatus, window->earliest) - 1;
  check_fault_cycles(h, *irq, rise, *window,
                     {{last_clear, false, kRegStatus, 0}, {last_clear + 3, false, kRegStatus, 0}}, kStRegFault, 0);

  // Safe state: a legal rise is held, a decrease goes through
  bool decreased = false;
  auto hold      = [&]() {
    for (int i = 0; i < 1500; ++i) {
      h.step();
      if (!h.rail_req() || h.rail_vcode() != hung_code) {
        h.fail("rail request changed while REG_FAULT is set (req %d code %u)", h.rail_req(),
               h.rail_vcode());
        break;
      }
      for (int c = 0; c < n; ++c) {
        if (h.ratio_req(c) && h.ratio(c) > p.clocks[c].present) {
          h.fail("core %d: ratio rise to %u requested while REG_FAULT is set", c, h.ratio(c));
          i = 1500;
        }
      }
      decreased = decreased || p.clocks[lowered].present == 10;
    }
  };
  if (!shared) request(h, 1, 20);
  request(h, lowered, 10);
  hold();
  if (!decreased) h.fail("decrease of core %d not completed while REG_FAULT is set", lowered);
  if (shared) {
    request(h, 1, 20);
    hold();
  }

  // Fault clear: the old request stays up, a rise legal at the acknowledged
  // code may go, and the same request does not fault again
  h.write(kRegStatus, kStRegFault);
  if (h.read(kRegStatus).data & kStRegFault) h.fail("STATUS.REG_FAULT not cleared");
  h.step(4);
  if (h.irq()) h.fail("irq_o still high after clearing REG_FAULT");
  h.wait_until([&](Harness& hh) { return hh.plants().clocks[1].present == 20; }, 3000,
               "core 1 to rise under the acknowledged rail");
  h.step(2 * timeout);
  if (h.read(kRegStatus).data & kStRegFault) h.fail("REG_FAULT set again for the same request");

  // A higher target meanwhile; the late acknowledge belongs to the old code
  request(h, 0, 55);
  h.step(200);
  if (!h.rail_req() || h.rail_vcode() != hung_code) h.fail("outstanding rail request lost");
  int before       = p.regulator.handshakes;
  p.regulator.mode = AckMode::kNormal;
  h.wait_until([&](Harness& hh) { return hh.plants().regulator.handshakes > before; }, 3000,
               "the late acknowledge");
  if (p.regulator.present != hung_code) h.fail("late acknowledge at %u, expected %u", p.regulator.present, hung_code);
  settle(h);
  if (h.read(kRegStatus).data & kStRegFault) h.fail("REG_FAULT set after the late acknowledge");
}

// A rail request left unacknowledged past the range of the regulator timer
// with REG_TIMEOUT at zero, then the late acknowledge
MVP_TEST(dvfs_reg_timer_saturates) {
  Plants&   p = h.plants();
  RefModel& m = h.model();
  int       n = h.build().num_cores;
  if (n < 2) return h.fail("needs two cores");
  constexpr uint64_t kTimerRange = 65536;
  constexpr uint64_t kFreeRise   = 66000;  // cycles after the rail request
  constexpr uint64_t kHold       = 70000;
  constexpr unsigned kRiseRatio  = 40;
  constexpr unsigned kLowRatio   = 4;
  wait_boot(h);
  h.write(kRegDvfsTimeout, MVP_FIELD_PUT(MVP_DVFS_TIMEOUT_CLK, 0x0400u) | MVP_FIELD_PUT(MVP_DVFS_TIMEOUT_REG, 0u));
  h.write(kRegIrqEn, kStRegFault | kStClkFault);
  request(h, 1, kLowRatio);
  settle(h);

  // Rise that the regulator never acknowledges
  p.regulator.mode = AckMode::kNever;
  request(h, 0, kRiseRatio);
  const unsigned hung_code = m.rail_target();
  if (hung_code <= kBootVcode) return h.fail("rail target %u for ratio %u is not a rise", hung_code, kRiseRatio);
  if (!h.wait_until([](Harness& hh) { return hh.rail_req(); }, 200, "the rail request")) return;
  const uint64_t rise = h.cycle();
  if (h.rail_vcode() != hung_code) h.fail("rail requested at %u, target %u", h.rail_vcode(), hung_code);

  // Checks of every cycle in the hold
  struct Watch {
    bool     on         = true;
    bool     core1_free = false;
    int      failures   = 0;
    uint64_t last_cycle = 0;
  };
  auto watch = std::make_shared<Watch>();
  h.add_checker([watch, hung_code, n](Harness& hh) {
    if (!watch->on || watch->failures >= 4) return;
    watch->last_cycle = hh.cycle();
    auto report = [&](const char* what, unsigned value) {
      hh.fail("cycle %llu of the hold: %s (%u)", static_cast<unsigned long long>(hh.cycle()), what, value);
      ++watch->failures;
    };
    if (!hh.rail_req()) report("rail request withdrawn", 0);
    if (hh.rail_vcode() != hung_code) report("rail code changed", hh.rail_vcode());
    if (hh.irq()) report("irq_o raised with REG_TIMEOUT at zero", 1);
    for (int c = 0; c < n; ++c) {
      if (hh.ratio_req(c) && !(c == 1 && watch->core1_free)) report("ratio request issued", static_cast<unsigned>(c));
    }
  });

  auto check_registers = [&](const char* when) {
    uint32_t status = h.read(kRegStatus).data;
    uint32_t rail   = h.read(kRegRailStatus).data;
    uint32_t core0  = h.read(core_reg(0, kDvfsStatus)).data;
    if (status & kStRegFault) h.fail("%s: STATUS.REG_FAULT set with REG_TIMEOUT at zero", when);
    if (status & kStClkFault) h.fail("%s: STATUS.CLK_FAULT set", when);
    uint32_t want_rail = MVP_FIELD_PUT(MVP_RAIL_STATUS_ACK_CODE, kBootVcode) |
                         MVP_FIELD_PUT(MVP_RAIL_STATUS_REQ_CODE, hung_code) |
                         MVP_FIELD_PUT(MVP_RAIL_STATUS_TARGET_CODE, hung_code) | MVP_RAIL_STATUS_PENDING_MASK |
                         kBootDoneBit;
    if (rail != want_rail) h.fail("%s: RAIL_STATUS 0x%08x, expected 0x%08x", when, rail, want_rail);
    uint32_t want_core0 = MVP_FIELD_PUT(MVP_DVFS_STATUS_ACK_RATIO, kBootRatio) |
                          MVP_FIELD_PUT(MVP_DVFS_STATUS_REQ_RATIO, kBootRatio) |
                          MVP_FIELD_PUT(MVP_DVFS_STATUS_TARGET, kRiseRatio);
    if (core0 != want_core0) h.fail("%s: core 0 DVFS_STATUS 0x%08x, expected 0x%08x", when, core0, want_core0);
  };

  // Hold past the range of the timer
  uint64_t next_read = rise + 8192;
  while (h.cycle() < rise + kFreeRise) {
    h.step();
    if (h.cycle() >= next_read) {
      check_registers("hold");
      next_read += 8192;
    }
  }
  if (watch->last_cycle < rise + kTimerRange) h.fail("hold checker stopped before the timer range was passed");

  // A rise legal at the acknowledged code goes through without a fault
  watch->core1_free = true;
  request(h, 1, kBootRatio);
  if (!h.wait_until([](Harness& hh) { return hh.plants().clocks[1].present == kBootRatio && !hh.ratio_req(1); }, 3000,
                    "core 1 to rise under the acknowledged rail"))
    dump_state(h);
  watch->core1_free = false;
  while (h.cycle() < rise + kHold) h.step();
  check_registers("end of the hold");
  watch->on = false;
  h.info("rail request at %u held %llu cycles with REG_TIMEOUT 0, %d failures in the hold", hung_code,
         static_cast<unsigned long long>(h.cycle() - rise), watch->failures);

  // Late acknowledge and the held rise
  int before       = p.regulator.handshakes;
  p.regulator.mode = AckMode::kNormal;
  h.wait_until([&](Harness& hh) { return hh.plants().regulator.handshakes > before; }, 3000, "the acknowledge");
  if (p.regulator.present != hung_code) h.fail("acknowledge at %u, expected %u", p.regulator.present, hung_code);
  settle(h);
  if (p.clocks[0].present != kRiseRatio) h.fail("core 0 at ratio %u after the acknowledge", p.clocks[0].present);
  uint32_t status = h.read(kRegStatus).data;
  if (status & (kStRegFault | kStClkFault)) h.fail("STATUS 0x%03x after the acknowledge", status);
  if (h.irq()) h.fail("irq_o high after the acknowledge");
}

// A clock acknowledge that never comes: CLK_FAULT and TIMED_OUT, and until
// it arrives a shared rail held, or per-core rails lowered no further than
// the core's code plus HEADROOM; then a late acknowledge past the timeout
MVP_TEST(dvfs_clk_fault) {
  Plants&   p = h.plants();
  RefModel& m = h.model();
  // Core 2 takes the late acknowledge, or core 1 once it has fallen when
  // there are only two cores
  const int late = std::min(2, h.build().num_cores - 1);
  if (late == 1) h.info("%d cores: core 1 takes the late acknowledge", h.build().num_cores);
  const unsigned timeout = 200;
  wait_boot(h);
  h.write(kRegDvfsTimeout, MVP_FIELD_PUT(MVP_DVFS_TIMEOUT_CLK, timeout) | MVP_FIELD_PUT(MVP_DVFS_TIMEOUT_REG, 0x2000u));
  h.write(kRegIrqEn, kStClkFault);
  request(h, 0, 20);
  request(h, 1, 40);
  settle(h);
  const unsigned high_code = p.regulator.present;
  const unsigned code0     = core_target(m, 0);

  // Decrease that the clock never acknowledges
  auto irq         = watch_irq(h);
  p.clocks[0].mode = AckMode::kNever;
  request(h, 0, 10);
  if (!h.wait_until([](Harness& hh) { return hh.ratio_req(0); }, 200, "the ratio decrease")) return;
  irq->arm(h);
  const uint64_t rise = now(h);

  // CLK_TIMEOUT 200 has P = 2, so the timeout falls in one of two cycles.
  // TIMED_OUT is read in the cycle that tells them apart, and irq_o must
  // agree with the same one.
  const auto window = RefModel::clk_timeout(rise, timeout, {}, rise + 2 * timeout);
  if (!window) return h.fail("no model timeout for CLK_TIMEOUT %u", timeout);
  const uint64_t open = set_from(core_reg(0, kDvfsStatus), window->earliest);
  check_fault_cycles(h, *irq, rise, *window,
                     {{open, false, core_reg(0, kDvfsStatus), 0}, {open + 3, false, kRegStatus, 0}}, kStClkFault,
                     0);

  // Core 1 falls. On one shared rail a timed-out handshake blocks every rail
  // decrease. With per-core rails only core 0's code decreases wait, and the
  // rail comes down to the larger of core 0's code and the other cores'
  // codes, plus HEADROOM.
  request(h, 1, kBootRatio);
  if (!h.build().core_rail_en) {
    for (int i = 0; i < 1500; ++i) {
      h.step();
      if (h.rail_req() && h.rail_vcode() < high_code) {
        h.fail("rail lowered to %u while core 0 is timed out", h.rail_vcode());
        break;
      }
    }
  } else {
    const int      n    = h.build().num_cores;
    const unsigned room = m.headroom();
    unsigned       want = code0;
    for (int c = 1; c < n; ++c) want = std::max(want, core_target(m, c));
    want += room;
    if (want >= high_code) return h.fail("test setup: rail %u expected after the fall, from %u", want, high_code);
    if (h.port_ack_core(0) != code0 || h.core_vreq(0))
      h.fail("core 0: core code %u, request %d at the clock timeout, expected %u and idle", h.port_ack_core(0),
             h.core_vreq(0), code0);

    // Watched until the clock acknowledge, each kind reported once
    struct ClockWatch {
      bool on        = true;
      bool code_seen = false;
      bool rail_seen = false;
    };
    auto clock_watch = std::make_shared<ClockWatch>();
    h.add_checker([clock_watch, code0, room](Harness& hh) {
      if (!clock_watch->on) return;
      if (hh.ratio_ack(0)) {
        clock_watch->on = false;
        return;
      }
      if (hh.core_vreq(0) && hh.core_vcode(0) < code0 && !clock_watch->code_seen) {
        clock_watch->code_seen = true;
        hh.fail("core 0: core code decrease to %u during its clock timeout", hh.core_vcode(0));
      }
      if (hh.rail_req() && hh.rail_vcode() < code0 + room && !clock_watch->rail_seen) {
        clock_watch->rail_seen = true;
        hh.fail("rail request at %u during the clock timeout on core 0, below its code %u plus HEADROOM %u",
                hh.rail_vcode(), code0, room);
      }
    });

    if (h.wait_until([want](Harness& hh) { return !hh.ratio_req(1) && !hh.rail_req() && hh.port_ack_rail() == want; },
                     20000, "the rail down to core 0's code plus HEADROOM")) {
      h.step(500);
      if (h.rail_req() || h.port_ack_rail() != want)
        h.fail("rail moved from %u during the clock timeout (request %d at %u)", want, h.rail_req(), h.rail_vcode());
      h.info("rail lowered from %u to %u past the timed-out core 0 at core code %u", high_code, want, code0);
    } else {
      h.info("rail acknowledged at %u, expected %u", h.port_ack_rail(), want);
    }
    if (!(h.read(core_reg(0, kDvfsStatus)).data & kTimedOutBit))
      h.fail("core 0: TIMED_OUT clear before the acknowledge");
    if (!clock_watch->on) h.fail("core 0: clock acknowledge seen while the plant held it");
  }
  if (p.clocks[1].present != kBootRatio) h.fail("core 1 decrease not completed");

  // The acknowledge arrives: TIMED_OUT clears, the rail may fall
  p.clocks[0].mode = AckMode::kNormal;
  h.wait_until([](Harness& hh) { return hh.plants().clocks[0].present == 10; }, 500,
               "the late clock acknowledge");
  h.step(4);
  if (h.read(core_reg(0, kDvfsStatus)).data & kTimedOutBit) h.fail("TIMED_OUT still set after the acknowledge");
  settle(h);
  if (!(h.read(kRegStatus).data & kStClkFault)) h.fail("STATUS.CLK_FAULT not sticky");
  h.write(kRegStatus, kStClkFault);
  if (h.read(kRegStatus).data & kStClkFault) h.fail("STATUS.CLK_FAULT not cleared");

  // Late mode: a rise acknowledged after the timeout, with CLK_FAULT read in
  // the cycle that tells the two timeout cycles apart
  p.clocks[late].mode       = AckMode::kLate;
  p.clocks[late].late_delay = 3 * timeout;
  request(h, late, 30);
  if (!h.wait_until([late](Harness& hh) { return hh.ratio_req(late); }, 3000, "the late ratio rise")) return;
  irq->arm(h);
  const uint64_t late_rise   = now(h);
  const auto     late_window = RefModel::clk_timeout(late_rise, timeout, {}, late_rise + 2 * timeout);
  if (!late_window) return h.fail("no model timeout for CLK_TIMEOUT %u", timeout);
  const uint64_t late_open = set_from(kRegStatus, late_window->earliest);
  check_fault_cycles(h, *irq, late_rise, *late_window,
                     {{late_open, false, kRegStatus, 0}, {late_open + 3, false, core_reg(late, kDvfsStatus), 0}},
                     kStClkFault, late);
  p.clocks[late].mode = AckMode::kNormal;
  settle(h);
  if (h.read(core_reg(late, kDvfsStatus)).data & kTimedOutBit)
    h.fail("core %d TIMED_OUT after the late acknowledge", late);
  h.write(kRegStatus, kStClkFault);
}

// Reset in the middle of transitions with the plants left running; the
// sequencer resynchronizes and the invariant holds after BOOT_DONE
MVP_TEST(dvfs_reset_mid_transition) {
  Plants& p = h.plants();
  int     n = h.build().num_cores;
  wait_boot(h);
  for (int round = 0; round < 16; ++round) {
    randomize_plants(h);
    for (auto& clock : p.clocks) clock.latency_max = clock.latency_min + p.uniform(10, 80);
    for (int c = 0; c < n; ++c) request(h, c, p.uniform(8, 55));
    if (round % 3 != 2) {
      h.step(p.uniform(0, 600));
    } else {
      // Reset while an acknowledge is high
      h.wait_until(
          [n](Harness& hh) {
            bool any = hh.rail_ack();
            for (int c = 0; c < n; ++c) any = any || hh.ratio_ack(c);
            return any;
          },
          5000, "an acknowledge");
    }
    h.reset(p.uniform(1, 8));
    if (round % 4 == 1) {
      // Again in the middle of the resynchronization
      h.step(p.uniform(5, 120));
      h.reset(p.uniform(1, 4));
    }
    if (!wait_boot(h)) return;
    settle(h);
    for (int c = 0; c < n; ++c) request(h, c, p.uniform(0, 63));
    settle(h);
  }
}

// V/F group updates through commit: higher and lower tables, the adoption
// that must raise the rail first, a lower VMAX, refused tables, and a commit
// in the middle of transitions
MVP_TEST(dvfs_table_update) {
  Plants&   p = h.plants();
  RefModel& m = h.model();
  int       n = h.build().num_cores;
  wait_boot(h);
  h.write(kRegPeriod, 0);
  for (int c = 0; c < n; ++c) request(h, c, p.uniform(10, 50));
  settle(h);

  // Random groups, committed at rest
  for (int round = 0; round < 6; ++round) {
    VfGroup group = random_group(p);
    if (commit_group(h, group)) wait_adopted(h, group);
    settle(h);
    for (int c = 0; c < n; ++c) request(h, c, p.uniform(0, 63));
    settle(h);
  }

  // Flat 140 up to ratio 8 with guard 2, all cores at 8, rail at 142; the new
  // group needs 152 at ratio 8, so the rail must rise before the switch
  VfGroup old_group;
  VfGroup new_group;
  for (unsigned r = 0; r < 64; ++r) {
    old_group.codes[r] = static_cast<uint8_t>(r <= 8 ? 140 : std::min(230u, 140 + 2 * (r - 8)));
    new_group.codes[r] = static_cast<uint8_t>(r <= 8 ? 150 : std::min(230u, 150 + 2 * (r - 8)));
  }
  old_group.guard = new_group.guard = 2;
  for (int c = 0; c < n; ++c) request(h, c, 8);
  if (commit_group(h, old_group)) wait_adopted(h, old_group);
  settle(h);
  if (p.regulator.present != 142 + kHeadroom)
    h.fail("rail at %u under the flat group, expected %u", p.regulator.present, 142 + kHeadroom);
  if (commit_group(h, new_group)) wait_adopted(h, new_group);
  settle(h);
  if (p.regulator.present != 152 + kHeadroom)
    h.fail("rail at %u after adoption, expected %u", p.regulator.present, 152 + kHeadroom);

  // Lower VMAX than the running point: cores are lowered to their caps
  VfGroup low_cap = reset_group();
  low_cap.vmax    = 180;
  for (int c = 0; c < n; ++c) request(h, c, 50);
  settle(h);
  if (commit_group(h, low_cap)) wait_adopted(h, low_cap);
  settle(h);
  for (int c = 0; c < n; ++c) {
    if (!m.legal(p.clocks[c].present, low_cap.vmax - kHeadroom)) h.fail("core %d above RMAX %u", c, m.rmax());
  }

  // Refused groups: decreasing, and RATIO_MIN code plus guard above VMAX
  VfGroup decreasing = reset_group();
  decreasing.codes[20] = 50;
  commit_group(h, decreasing);
  VfGroup over = reset_group();
  over.guard   = 60;
  over.vmax    = 150;
  commit_group(h, over);
  h.step(1200);
  if (h.read(kRegCommit).data & MVP_COMMIT_VF_MASK) h.fail("COMMIT.VF pending after refused commits");

  // Commit with transitions in flight
  for (int round = 0; round < 6; ++round) {
    randomize_plants(h);
    for (int c = 0; c < n; ++c) request(h, c, p.uniform(8, 60));
    VfGroup group = random_group(p);
    if (commit_group(h, group)) wait_adopted(h, group);
    settle(h);
  }
  VfGroup back = reset_group();
  if (commit_group(h, back)) wait_adopted(h, back);
  settle(h);
}

// Reset with the rail below the boot code: a group with RATIO_MIN below the
// boot ratio lets the rail settle under what the boot ratio needs, and the
// resynchronization must still never run a core above the rail
MVP_TEST(dvfs_reset_below_boot) {
  Plants& p = h.plants();
  int     n = h.build().num_cores;
  wait_boot(h);
  h.write(kRegPeriod, 0);
  VfGroup low;
  for (unsigned r = 0; r < 64; ++r) low.codes[r] = static_cast<uint8_t>(96 + 2 * r);
  low.guard     = 4;
  low.ratio_min = 2;
  for (int c = 0; c < n; ++c) request(h, c, 2);
  if (commit_group(h, low)) wait_adopted(h, low);
  settle(h);
  if (p.regulator.present != 104 + kHeadroom)
    h.fail("rail at %u under the low group, expected %u", p.regulator.present, 104 + kHeadroom);
  h.reset(4);
  if (!wait_boot(h)) return;
  settle(h);
}

// Software targets rewritten back to back for the whole of every rail
// decrease, so the targets move while the rail is being lowered; the
// frequency and voltage invariant is checked every cycle by the harness
MVP_TEST(dvfs_targets_during_decrease) {
  Plants& p = h.plants();
  int     n = h.build().num_cores;
  wait_boot(h);
  auto lowering = [](Harness& hh) {
    const Plants& plants = hh.plants();
    bool requested = hh.rail_req() && hh.rail_vcode() < plants.regulator.present;
    bool slewing   = plants.regulator.busy && plants.regulator.target < plants.regulator.present;
    return requested || slewing;
  };
  uint64_t decrease_cycles = 0;
  uint64_t writes_inside   = 0;
  int      decreases       = 0;
  for (int round = 0; round < 12; ++round) {
    randomize_plants(h);
    p.regulator.slew_cycles = p.uniform(4, 10);
    for (int c = 0; c < n; ++c) request(h, c, p.uniform(40, 60));
    settle(h);
    for (int c = 0; c < n; ++c) request(h, c, p.uniform(8, 20));
    if (!h.wait_until(lowering, 5000, "a rail decrease")) continue;
    ++decreases;

    // One CORE_REQ write after another while the rail comes down
    int guard = 0;
    while (lowering(h) && guard++ < 3000) {
      int      core  = p.uniform(0, n - 1);
      unsigned ratio = p.uniform(0, 7) == 0 ? p.uniform(8, 63) : p.uniform(4, 24);
      h.apb_begin(true, core_reg(core, kCoreReq), core_req(ratio, p.uniform(0, 63), p.uniform(0, 255)));
      while (h.apb_busy()) {
        h.step();
        if (lowering(h)) ++decrease_cycles;
      }
      if (lowering(h)) ++writes_inside;
    }
    settle(h);
  }
  h.info("%d rail decreases, %llu cycles of decrease, %llu target writes completed inside them", decreases,
         static_cast<unsigned long long>(decrease_cycles), static_cast<unsigned long long>(writes_inside));
  if (decreases < 6 || writes_inside < 100) h.fail("too few target writes during rail decreases");
}

// A V/F group for which no ratio fits both tables under the lower VMAX is
// refused at commit; an accepted group with a lower VMAX never has the rail
// raised above either VMAX while it is adopted
MVP_TEST(dvfs_vf_pair_refused) {
  Plants&   p = h.plants();
  RefModel& m = h.model();
  int       n = h.build().num_cores;
  wait_boot(h);
  h.write(kRegPeriod, 0);

  // Rail raises recorded during every adoption window, and RAIL_STATUS
  // polled back to back so each raise can be placed inside or outside
  // ADOPTING
  struct Raise {
    uint64_t cycle;
    unsigned from;
    unsigned to;
  };
  bool               watching = false;
  bool               req_prev = false;
  std::vector<Raise> raises;
  unsigned           inside   = 0;
  h.add_checker([&](Harness& hh) {
    bool req = hh.rail_req();
    if (watching && req && !req_prev && hh.rail_vcode() > hh.plants().regulator.present)
      raises.push_back({hh.cycle(), hh.plants().regulator.present, hh.rail_vcode()});
    req_prev = req;
  });
  auto adopt = [&](const VfGroup& group) {
    unsigned cap = std::min(m.vmax(), group.vmax);
    raises.clear();
    watching = true;
    if (!commit_group(h, group)) {
      watching = false;
      return false;
    }
    std::vector<std::pair<uint64_t, bool>> samples;
    uint64_t start = h.cycle();
    while (h.cycle() - start < 30000) {
      uint32_t rail = h.read(kRegRailStatus).data;
      samples.push_back({h.cycle(), (rail & kAdoptingBit) != 0});
      if (h.model().vf_adoption_due() && !(rail & kAdoptingBit) &&
          !(h.read(kRegCommit).data & MVP_COMMIT_VF_MASK))
        break;
    }
    watching = false;
    for (const Raise& raise : raises) {
      bool before = false, after = false;
      for (const auto& sample : samples) {
        if (sample.first <= raise.cycle) before = sample.second;
        if (sample.first > raise.cycle) {
          after = sample.second;
          break;
        }
      }
      if (!(before && after)) continue;
      ++inside;
      if (raise.to > cap)
        h.fail("rail raised from %u to %u during an adoption, lower VMAX %u", raise.from, raise.to, cap);
    }
    return wait_adopted(h, group);
  };

  // Shadow VMAX below the active ratio-0 need: refused
  VfGroup low;
  for (unsigned r = 0; r < 64; ++r) low.codes[r] = static_cast<uint8_t>(60 + r);
  low.guard     = 4;
  low.vmax      = 100;
  low.ratio_min = 8;
  if (!RefModel::vf_group_ok(low.codes, low.guard, low.vmax, low.ratio_min))
    h.fail("test group is not valid on its own");
  if (m.vf_commit_ok(low.codes, low.guard, low.vmax, low.ratio_min, low.headroom))
    h.fail("model accepts a group whose VMAX is below the active ratio-0 need");
  commit_group(h, low);

  // Active VMAX below the shadow ratio-0 need: refused after a group with a
  // low VMAX is active
  for (int c = 0; c < n; ++c) request(h, c, p.uniform(20, 30));
  settle(h);
  VfGroup capped = reset_group();
  capped.vmax    = 180;
  adopt(capped);
  settle(h);
  VfGroup high;
  for (unsigned r = 0; r < 64; ++r) high.codes[r] = static_cast<uint8_t>(std::min(235u, 178 + r));
  high.guard     = 3;
  high.vmax      = 240;
  high.ratio_min = 1;
  commit_group(h, high);
  if (h.read(MVP_COMMIT).data & MVP_COMMIT_VF_MASK) h.fail("group above the active VMAX pending");

  // Exactly at the lower VMAX: accepted, and the adoption raises the rail
  // no higher than 180
  VfGroup edge = reset_group();
  for (unsigned r = 0; r < 64; ++r) edge.codes[r] = static_cast<uint8_t>(std::min(230u, 176 - kHeadroom + r));
  edge.guard     = 4;
  edge.vmax      = 230;
  edge.ratio_min = 0;
  if (!m.vf_commit_ok(edge.codes, edge.guard, edge.vmax, edge.ratio_min, edge.headroom))
    h.fail("model refuses the group at exactly the lower VMAX");
  adopt(edge);
  settle(h);

  // Random accepted groups with lower and higher VMAX, cores moving
  for (int round = 0; round < 8; ++round) {
    randomize_plants(h);
    for (int c = 0; c < n; ++c) request(h, c, p.uniform(8, 60));
    VfGroup group = random_group(p);
    if (m.vf_commit_ok(group.codes, group.guard, group.vmax, group.ratio_min, group.headroom)) {
      adopt(group);
    } else {
      commit_group(h, group);
    }
    settle(h);
  }
  h.info("%u rail raises inside ADOPTING", inside);
  VfGroup back = reset_group();
  adopt(back);
  settle(h);
}

// ============================================================================
// Timeouts written during a wait
// ============================================================================
enum class TimeoutPort { kRail, kRatio };

// What a round aims at the timeout cycle X, which the earliest and latest
// cycles of the window bound when P is above 1
enum class Probe {
  kReadAt,         // fault bit read in the earliest X, clear
  kReadLastClear,  // fault bit read in the last cycle it must read clear
  kReadAfter,      // fault bit read in the first cycle it must read set
  kAckAt,          // acknowledge first high in cycle X, in time
  kAckAfter,       // acknowledge first high in cycle X + 1, late
};

const char* probe_name(Probe probe, uint32_t probe_addr) {
  const bool status = probe_addr == kRegStatus;
  switch (probe) {
    case Probe::kReadAt: return status ? "STATUS read at the timeout" : "DVFS_STATUS read at the timeout";
    case Probe::kReadLastClear: return "STATUS read in its last clear cycle";
    case Probe::kReadAfter: return status ? "STATUS read once set" : "DVFS_STATUS read once set";
    case Probe::kAckAt: return "acknowledge in the timeout cycle";
    case Probe::kAckAfter: return "acknowledge one cycle late";
  }
  return "";
}

struct TimeoutCase {
  const char* what;
  unsigned    initial;
  std::vector<std::pair<uint64_t, unsigned>> writes;  // access cycle after the rise, value
};

struct TimeoutTotals {
  int rounds  = 0;
  int skipped = 0;  // probes that do not fit the case's cycles
  int reads   = 0;
};

constexpr uint32_t kTimeoutsReset = MVP_DVFS_TIMEOUT_RESET;
constexpr unsigned kRegReset      = MVP_FIELD_GET(kTimeoutsReset, MVP_DVFS_TIMEOUT_REG);
constexpr unsigned kClkReset      = MVP_FIELD_GET(kTimeoutsReset, MVP_DVFS_TIMEOUT_CLK);

// Cycles of a round are given from the rise, r
std::string from_rise(uint64_t cycle, uint64_t rise) {
  return cycle >= rise ? "r+" + std::to_string(cycle - rise) : "r-" + std::to_string(rise - cycle);
}

std::string describe_window(const RefModel::TimeoutWindow& window, uint64_t rise) {
  if (window.earliest == window.latest) return from_rise(window.latest, rise);
  return from_rise(window.earliest, rise) + " to " + from_rise(window.latest, rise);
}

std::string describe_writes(const TimeoutCase& one) {
  std::string text = std::to_string(one.initial) + " in r";
  for (const auto& [offset, value] : one.writes)
    text += ", " + std::to_string(value) + " written in r+" + std::to_string(offset);
  return text;
}

// Accesses and the acknowledge of one round for a request that rose in
// cycle rise, with the timeout the model gives. Guard reads of STATUS come
// three cycles before each write. Empty when the probe does not fit the
// case's cycles (a read cannot start before the last write has completed).
struct TimeoutPlan {
  RefModel::TimeoutWindow  window;
  std::vector<TimedAccess> accesses;
  uint64_t                 ack_cycle = UINT64_MAX;
};

std::optional<RefModel::TimeoutWindow> case_window(TimeoutPort port, const TimeoutCase& one, uint64_t rise) {
  std::vector<RefModel::TimeoutWrite> writes;
  for (const auto& [offset, value] : one.writes) writes.push_back({rise + offset, value});
  const uint64_t horizon = rise + 200000;
  return port == TimeoutPort::kRail ? RefModel::reg_timeout(rise, one.initial, writes, horizon)
                                    : RefModel::clk_timeout(rise, one.initial, writes, horizon);
}

std::optional<TimeoutPlan> plan_round(TimeoutPort port, const TimeoutCase& one, Probe probe, uint32_t probe_addr,
                                      uint64_t rise) {
  const bool rail   = port == TimeoutPort::kRail;
  const auto window = case_window(port, one, rise);
  if (!window) return std::nullopt;

  TimeoutPlan plan;
  plan.window        = *window;
  uint64_t free_from = rise + 2;
  for (const auto& [offset, value] : one.writes) {
    const uint64_t cycle = rise + offset;
    const uint32_t data  = rail ? timeouts(value, kClkReset) : timeouts(kRegReset, value);
    if (cycle >= free_from + 3) plan.accesses.push_back({cycle - 3, false, kRegStatus, 0});
    plan.accesses.push_back({cycle, true, kRegDvfsTimeout, data});
    free_from = cycle + 2;
  }
  const bool     exact      = window->earliest == window->latest;
  const uint64_t last_clear = set_from(probe_addr, window->earliest) - 1;
  const uint64_t first_set  = set_from(probe_addr, window->latest);
  switch (probe) {
    case Probe::kReadAt:
      if (window->earliest < free_from) return std::nullopt;
      plan.accesses.push_back({window->earliest, false, probe_addr, 0});
      break;
    case Probe::kReadLastClear:
      if (last_clear < free_from || last_clear == window->earliest) return std::nullopt;
      plan.accesses.push_back({last_clear, false, probe_addr, 0});
      break;
    case Probe::kReadAfter:
      if (first_set < free_from) return std::nullopt;
      plan.accesses.push_back({first_set, false, probe_addr, 0});
      break;
    case Probe::kAckAt:
      if (!exact) return std::nullopt;
      plan.ack_cycle = window->latest;
      break;
    case Probe::kAckAfter:
      if (!exact) return std::nullopt;
      plan.ack_cycle = window->latest + 1;
      break;
  }
  return plan;
}

// One held request with the case's timeout writes, the probe at the timeout,
// then the acknowledge, the fault cleared and the targets settled. Core 0
// moves the rail, core 1 a ratio under a rail that another core holds.
// Returns what differed from the model, empty when nothing did.
std::string timeout_round(Harness& h, IrqWatch& irq, TimeoutPort port, const TimeoutCase& one, Probe probe,
                          uint32_t probe_addr, unsigned target, TimeoutTotals& totals) {
  Plants&        p          = h.plants();
  const bool     rail       = port == TimeoutPort::kRail;
  const int      core       = rail ? 0 : 1;
  const uint32_t fault      = rail ? kStRegFault : kStClkFault;
  const char*    fault_name = rail ? "REG_FAULT" : "CLK_FAULT";

  // Request held without an acknowledge
  h.write(kRegDvfsTimeout, rail ? timeouts(one.initial, kClkReset) : timeouts(kRegReset, one.initial));
  if (rail) p.regulator.mode = AckMode::kNever;
  else p.clocks[core].mode = AckMode::kNever;
  request(h, core, target);
  auto up = [rail, core](Harness& hh) { return rail ? hh.rail_req() : hh.ratio_req(core); };
  const bool held = h.wait_until(up, 300, "the held request");
  irq.arm(h);
  const uint64_t rise = now(h);
  auto acknowledge = [&]() {
    if (rail) {
      p.regulator.ack_delay_min = 0;
      p.regulator.ack_delay_max = 0;
      p.regulator.mode          = AckMode::kNormal;
    } else {
      p.clocks[core].latency_min = 0;
      p.clocks[core].latency_max = 0;
      p.clocks[core].mode        = AckMode::kNormal;
    }
  };

  std::string findings;
  char        text[200];
  auto plan = plan_round(port, one, probe, probe_addr, rise);
  if (!plan) findings += ", no plan for a round that fitted before the request";
  const bool ran = held && plan && run_timed(h, plan->accesses, plan->ack_cycle, acknowledge);
  if (ran) {
    ++totals.rounds;
    const RefModel::TimeoutWindow& window = plan->window;

    // Every read: clear before set_from() of the earliest timeout, set from
    // set_from() of the latest, open between only when P is above 1
    for (const TimedAccess& access : plan->accesses) {
      const uint64_t clear_before = set_from(access.addr, window.earliest);
      const uint64_t set_after    = set_from(access.addr, window.latest);
      if (access.write || (access.first >= clear_before && access.first < set_after)) continue;
      const bool     want = access.first >= set_after;
      const uint32_t bit  = access.addr == kRegStatus ? fault : kTimedOutBit;
      const bool     got  = (access.data & bit) != 0;
      ++totals.reads;
      if (got == want) continue;
      snprintf(text, sizeof(text), ", %s %d in %s (expected %d)", access.addr == kRegStatus ? fault_name : "TIMED_OUT",
               got, from_rise(access.first, rise).c_str(), want);
      findings += text;
    }

    // The fault after the timeout, or none after an acknowledge in time
    if (probe == Probe::kAckAt || probe == Probe::kAckAfter) {
      h.step(16);
      const bool want   = probe == Probe::kAckAfter;
      const bool status = (h.read(kRegStatus).data & fault) != 0;
      if (status != want) {
        snprintf(text, sizeof(text), ", acknowledge first high in %s, then STATUS.%s %d (expected %d)",
                 from_rise(plan->ack_cycle, rise).c_str(), fault_name, status, want);
        findings += text;
      }
      if (!rail && (h.read(core_reg(core, kDvfsStatus)).data & kTimedOutBit))
        findings += ", TIMED_OUT still set after the acknowledge";
    } else {
      while (now(h) + 1 < set_from(kRegStatus, window.latest)) h.step();
      const uint64_t at = now(h) + 1;
      if (!(h.read(kRegStatus).data & fault)) {
        snprintf(text, sizeof(text), ", STATUS.%s still clear in %s", fault_name, from_rise(at, rise).c_str());
        findings += text;
      }
      if (!rail) {
        const uint32_t dvfs = h.read(core_reg(core, kDvfsStatus)).data;
        if (!(dvfs & kTimedOutBit) || !(dvfs & kPendingBit)) {
          snprintf(text, sizeof(text), ", DVFS_STATUS 0x%08x in %s without TIMED_OUT and PENDING", dvfs,
                   from_rise(at + 3, rise).c_str());
          findings += text;
        }
      }
    }

    // irq_o, with only this fault enabled, follows STATUS by one cycle
    irq.armed = false;
    const bool                    in_time = probe == Probe::kAckAt;
    const RefModel::TimeoutWindow rising  = {set_from(kRegStatus, window.earliest) + 1,
                                             set_from(kRegStatus, window.latest) + 1};
    if (in_time ? irq.first != UINT64_MAX : (irq.first < rising.earliest || irq.first > rising.latest)) {
      const std::string seen =
          irq.first == UINT64_MAX ? "not by " + from_rise(now(h), rise) : from_rise(irq.first, rise);
      const std::string want = in_time ? "never" : describe_window(rising, rise);
      snprintf(text, sizeof(text), ", irq_o first high %s (expected %s)", seen.c_str(), want.c_str());
      findings += text;
    }
  }
  irq.armed = false;
  if (!findings.empty()) {
    snprintf(text, sizeof(text), "%s, r = %llu", probe_name(probe, probe_addr), static_cast<unsigned long long>(rise));
    findings = text + findings;
  }

  // Acknowledge, fault cleared, back to rest
  acknowledge();
  h.wait_until([](Harness& hh) { return handshakes_idle(hh); }, 2000, "the held handshake to end");
  p.regulator.ack_delay_min  = 1;
  p.regulator.ack_delay_max  = 3;
  p.clocks[core].latency_min = 2;
  p.clocks[core].latency_max = 8;
  h.write(kRegStatus, kStRegFault | kStClkFault);
  h.write(kRegDvfsTimeout, kTimeoutsReset);
  settle(h);
  return findings;
}

void timeouts_written(Harness& h, TimeoutPort port, const std::vector<TimeoutCase>& cases) {
  Plants&    p    = h.plants();
  const bool rail = port == TimeoutPort::kRail;
  wait_boot(h);

  // Fast slew, so a held rail request is at its code long before the timeout
  p.regulator.slew_codes  = 4;
  p.regulator.slew_cycles = 1;

  // The rail for core 1's ratio is held by core 2, or by core 0 when there
  // are only two cores
  const int holder = h.build().num_cores >= 3 ? 2 : 0;
  if (!rail && holder == 0) h.info("%d cores: core 0 holds the rail", h.build().num_cores);
  if (!rail) request(h, holder, 30);
  request(h, rail ? 0 : 1, rail ? kBootRatio : 20);
  settle(h);

  auto irq = watch_irq(h);
  h.write(kRegIrqEn, rail ? kStRegFault : kStClkFault);

  // Rail: core 0 between the boot ratio and 30. Ratio: core 1 between 10 and 20.
  const unsigned low   = rail ? kBootRatio : 10;
  const unsigned high  = rail ? 30 : 20;
  unsigned       at    = rail ? low : high;
  TimeoutTotals  totals;
  const std::vector<std::pair<Probe, bool>> probes = {
      {Probe::kReadAt, true},     {Probe::kReadLastClear, true}, {Probe::kReadAfter, true},
      {Probe::kReadAt, false},    {Probe::kReadAfter, false},    {Probe::kAckAt, true},
      {Probe::kAckAfter, true}};

  // A case is one failure, with its rounds listed ahead of it, so every case
  // still runs under the failure limit
  for (const TimeoutCase& one : cases) {
    const auto window = case_window(port, one, 10000);
    if (!window) {
      h.fail("%s: no model timeout", one.what);
      continue;
    }
    int planned = 0;
    int differ  = 0;
    for (const auto& [probe, read_status] : probes) {
      if (rail && !read_status) continue;
      const uint32_t probe_addr = read_status ? kRegStatus : core_reg(1, kDvfsStatus);
      if (!plan_round(port, one, probe, probe_addr, 10000)) {
        ++totals.skipped;
        continue;
      }
      at = at == low ? high : low;
      ++planned;
      const std::string findings = timeout_round(h, *irq, port, one, probe, probe_addr, at, totals);
      if (findings.empty()) continue;
      ++differ;
      h.info("%s: %s", one.what, findings.c_str());
    }
    if (differ > 0)
      h.fail("%s: %s %s, model timeout in %s, %d of %d rounds differ", one.what, rail ? "REG_TIMEOUT" : "CLK_TIMEOUT",
             describe_writes(one).c_str(), describe_window(*window, 10000).c_str(), differ, planned);
  }
  h.info("%s timeout: %zu cases, %d rounds, %d probes not possible for their cycles, %d fault reads compared",
         rail ? "regulator" : "clock", cases.size(), totals.rounds, totals.skipped, totals.reads);
  if (totals.rounds < static_cast<int>(cases.size()) * 2) h.fail("too few rounds ran");
}

// REG_TIMEOUT written while a rail request waits: lowered to, below and just
// above the time waited, raised before and in the old timeout cycle, and 0
// for a while with the waited time still counted
MVP_TEST(dvfs_reg_timeout_written) {
  const std::vector<TimeoutCase> cases = {
      {"REG_TIMEOUT lowered below the wait", 4000, {{300, 150}}},
      {"REG_TIMEOUT lowered to the wait", 4000, {{300, 301}}},
      {"REG_TIMEOUT lowered to one above the wait", 4000, {{300, 302}}},
      {"REG_TIMEOUT lowered to two above the wait", 4000, {{300, 303}}},
      {"REG_TIMEOUT raised during the wait", 300, {{150, 700}}},
      {"REG_TIMEOUT raised in the cycle before the old timeout", 300, {{298, 700}}},
      {"REG_TIMEOUT raised in the old timeout cycle", 300, {{299, 700}}},
      {"REG_TIMEOUT at 0, then above the wait", 300, {{100, 0}, {1000, 2000}}},
      {"REG_TIMEOUT at 0, then below the wait", 300, {{100, 0}, {1000, 500}}},
  };
  timeouts_written(h, TimeoutPort::kRail, cases);
}

// CLK_TIMEOUT written while a ratio request waits, as for the regulator with
// P = 1, then with P kept at 2, with P changed both ways, and with 0 written
// while P is 2. Ticks stop while CLK_TIMEOUT is 0, so that time is not
// counted. The model follows every phase of the tick, and only the cases
// whose timeout is then exact take the acknowledge probes.
MVP_TEST(dvfs_clk_timeout_written) {
  const std::vector<TimeoutCase> cases = {
      {"CLK_TIMEOUT lowered below the wait", 120, {{60, 30}}},
      {"CLK_TIMEOUT lowered to the wait", 120, {{60, 61}}},
      {"CLK_TIMEOUT lowered to one above the wait", 120, {{60, 62}}},
      {"CLK_TIMEOUT lowered to two above the wait", 120, {{60, 63}}},
      {"CLK_TIMEOUT raised during the wait", 60, {{30, 120}}},
      {"CLK_TIMEOUT raised in the cycle before the old timeout", 60, {{58, 120}}},
      {"CLK_TIMEOUT raised in the old timeout cycle", 60, {{59, 120}}},
      {"CLK_TIMEOUT at 0, then above the count", 100, {{30, 0}, {530, 100}}},
      {"CLK_TIMEOUT at 0, then below the count", 100, {{30, 0}, {530, 20}}},
      {"CLK_TIMEOUT raised with P = 2", 130, {{100, 250}}},
      {"CLK_TIMEOUT lowered below the wait with P = 2", 250, {{200, 130}}},
      {"CLK_TIMEOUT raised from P = 1 to P = 2", 100, {{60, 200}}},
      {"CLK_TIMEOUT lowered from P = 2 to P = 1 above the count", 250, {{60, 100}}},
      {"CLK_TIMEOUT lowered from P = 2 to P = 1 below the count", 250, {{100, 40}}},
      {"CLK_TIMEOUT lowered from P = 4 to P = 2", 300, {{100, 130}}},
      {"CLK_TIMEOUT at 0 from P = 2, then P = 2 above the count", 200, {{60, 0}, {560, 200}}},
      {"CLK_TIMEOUT at 0 from P = 2, then P = 2 below the count", 250, {{150, 0}, {650, 130}}},
      {"CLK_TIMEOUT at 0 from P = 2, then P = 1 below the count", 200, {{60, 0}, {560, 20}}},
  };
  timeouts_written(h, TimeoutPort::kRatio, cases);
}

// ============================================================================
// Regulator and clock generator reset on their own
// ============================================================================
// The block sees such a reset only at the acknowledge. On the rail, core 0
// moves the rail between the boot ratio and ratio 30. On a clock, core 1
// moves between ratios 10 and 20 under the rail that core 2 holds.
struct AloneBench {
  TimeoutPort port    = TimeoutPort::kRail;
  int         core    = 0;
  unsigned    low     = 0;
  unsigned    high    = 0;
  unsigned    at      = 0;
  unsigned    timeout = 0;
  uint64_t    to      = 0;  // timeout cycle, counted from the rise
  uint32_t    fault   = 0;
  std::shared_ptr<IrqWatch> irq;
  int rounds = 0;
  int reads  = 0;
};

// First cycle in which the acknowledge and its request are both high while
// the watch is armed
struct AckWatch {
  bool     armed    = false;
  uint64_t first    = UINT64_MAX;
  bool     req_prev = false;

  void arm() {
    armed = true;
    first = UINT64_MAX;
  }
};

std::shared_ptr<AckWatch> watch_ack(Harness& h, TimeoutPort port, int core) {
  auto watch = std::make_shared<AckWatch>();
  h.add_checker([watch, port, core](Harness& hh) {
    const bool rail = port == TimeoutPort::kRail;
    const bool ack  = rail ? hh.rail_ack() : hh.ratio_ack(core);
    if (watch->armed && watch->first == UINT64_MAX && watch->req_prev && ack && hh.cycles_since_reset() > 0)
      watch->first = hh.cycles_since_reset() - 1;
    watch->req_prev = rail ? hh.rail_req() : hh.ratio_req(core);
  });
  return watch;
}

// How a round that loses its request ends
enum class LostEnd {
  kAckAt,       // served again, the status register read in the acknowledge cycle
  kAckAfter,    // served again, read in the cycle after the acknowledge
  kBlockReset,  // reset of the block
};

struct AloneCase {
  const char* what;
  ResetAnswer answer;      // kIgnore loses the request, kAtOnce answers it at release
  bool        before;      // plant reset starts before the request is written
  uint64_t    reset_from;  // first cycle of the plant's reset, from the rise
  uint64_t    length;      // cycles of the plant's reset
  std::vector<std::pair<uint64_t, uint32_t>> reads;  // first access cycle from the rise, register
  LostEnd     end = LostEnd::kAckAt;
};

uint32_t alone_status_reg(const AloneBench& b) {
  return b.port == TimeoutPort::kRail ? kRegRailStatus : core_reg(b.core, kDvfsStatus);
}

const char* alone_reg_name(const AloneBench& b, uint32_t addr) {
  if (addr == kRegStatus) return "STATUS";
  return b.port == TimeoutPort::kRail ? "RAIL_STATUS" : "DVFS_STATUS";
}

void alone_plant_reset(Harness& h, const AloneBench& b, uint64_t length) {
  Plants& p = h.plants();
  if (b.port == TimeoutPort::kRail) p.regulator.hold_reset(static_cast<int>(length));
  else p.clocks[b.core].hold_reset(static_cast<int>(length));
}

void alone_answer(Harness& h, const AloneBench& b, ResetAnswer answer) {
  Plants& p = h.plants();
  if (b.port == TimeoutPort::kRail) p.regulator.reset_answer = answer;
  else p.clocks[b.core].reset_answer = answer;
}

bool alone_plant_in_reset(Harness& h, const AloneBench& b) {
  Plants& p = h.plants();
  return b.port == TimeoutPort::kRail ? p.regulator.in_reset() : p.clocks[b.core].in_reset();
}

bool alone_req(Harness& h, const AloneBench& b) {
  return b.port == TimeoutPort::kRail ? h.rail_req() : h.ratio_req(b.core);
}

// Timeouts, interrupt enable and the starting point, also after a reset of
// the block
void alone_setup(Harness& h, AloneBench& b) {
  Plants&    p    = h.plants();
  const bool rail = b.port == TimeoutPort::kRail;
  h.write(kRegDvfsTimeout, rail ? timeouts(b.timeout, kClkReset) : timeouts(kRegReset, b.timeout));
  h.write(kRegIrqEn, b.fault);
  p.regulator.slew_codes  = 1;
  p.regulator.slew_cycles = 2;
  // Core 0 holds the rail above what the clock rounds of core 1 need
  if (!rail) request(h, 0, 30);
  b.at = b.low;
  request(h, b.core, b.at);
  settle(h);
}

// Bits that a read in cycle t must show, for a request that rose in r and
// whose acknowledge is first seen in cycle ack (UINT64_MAX for none). The
// acknowledged field takes the request in the cycle after the acknowledge,
// and PENDING holds up to it. TIMED_OUT and PENDING are judged only up to
// the acknowledge.
std::pair<uint32_t, uint32_t> alone_expect(const AloneBench& b, uint32_t addr, uint64_t t, uint64_t r, uint64_t ack,
                                           unsigned old_ack, unsigned new_ack) {
  const uint64_t timeout   = r + b.to;
  const bool     timed_out = ack > timeout;
  if (addr == kRegStatus) return {b.fault, timed_out && t >= set_from(kRegStatus, timeout) ? b.fault : 0u};
  const unsigned value = t > ack ? new_ack : old_ack;
  if (b.port == TimeoutPort::kRail) {
    uint32_t mask = MVP_RAIL_STATUS_ACK_CODE_MASK | kBootDoneBit;
    uint32_t want = MVP_FIELD_PUT(MVP_RAIL_STATUS_ACK_CODE, value) | kBootDoneBit;
    if (t <= ack) {
      mask |= MVP_RAIL_STATUS_PENDING_MASK;
      want |= MVP_RAIL_STATUS_PENDING_MASK;
    }
    return {mask, want};
  }
  uint32_t mask = MVP_DVFS_STATUS_ACK_RATIO_MASK;
  uint32_t want = MVP_FIELD_PUT(MVP_DVFS_STATUS_ACK_RATIO, value);
  if (t <= ack) {
    mask |= kPendingBit;
    want |= kPendingBit;
  }
  if (t < ack) {
    mask |= kTimedOutBit;
    if (timed_out && t >= set_from(addr, timeout)) want |= kTimedOutBit;
  }
  return {mask, want};
}

void alone_compare(Harness& h, AloneBench& b, const char* what, const std::vector<TimedAccess>& reads, uint64_t r,
                   uint64_t ack, unsigned old_ack, unsigned new_ack) {
  for (const TimedAccess& read : reads) {
    const auto [mask, want] = alone_expect(b, read.addr, read.first, r, ack, old_ack, new_ack);
    ++b.reads;
    if ((read.data & mask) == want) continue;
    const std::string acked = ack == UINT64_MAX ? std::string("none") : from_rise(ack, r);
    h.fail("%s: %s 0x%08x in %s, expected 0x%08x under mask 0x%08x (r = %llu, timeout in %s, acknowledge %s)", what,
           alone_reg_name(b, read.addr), read.data, from_rise(read.first, r).c_str(), want, mask,
           static_cast<unsigned long long>(r), from_rise(r + b.to, r).c_str(), acked.c_str());
  }
}

// The plant takes a lost request again and acknowledges it in a planned
// cycle, with the status register read in that cycle or the one after
void alone_late_ack(Harness& h, AloneBench& b, AckWatch& acks, const char* what, uint64_t r, unsigned old_ack,
                    unsigned new_ack, bool read_after) {
  Plants&    p     = h.plants();
  const bool rail  = b.port == TimeoutPort::kRail;
  ClockGen&  clock = p.clocks[b.core];
  if (rail) p.regulator.mode = AckMode::kNever;
  else clock.mode = AckMode::kNever;
  alone_answer(h, b, ResetAnswer::kRetake);
  auto taken = [rail, &clock](Harness& hh) {
    const Regulator& regulator = hh.plants().regulator;
    return rail ? regulator.busy && regulator.present == regulator.target : clock.busy;
  };
  if (!h.wait_until(taken, 1000, "the plant to take the lost request again")) return;

  const uint64_t           ack   = now(h) + 3;
  std::vector<TimedAccess> reads = {{read_after ? ack + 1 : ack, false, alone_status_reg(b), 0}};
  const bool               ran   = run_timed(h, reads, ack, [&]() {
    if (rail) {
      p.regulator.ack_delay_min = 0;
      p.regulator.ack_delay_max = 0;
      p.regulator.mode          = AckMode::kNormal;
    } else {
      clock.latency_min = 0;
      clock.latency_max = 0;
      clock.mode        = AckMode::kNormal;
    }
  });
  p.regulator.ack_delay_min = 1;
  p.regulator.ack_delay_max = 3;
  clock.latency_min         = 2;
  clock.latency_max         = 8;
  if (!ran) return;
  if (acks.first != ack)
    return h.fail("%s: late acknowledge planned in %s, seen in %s", what, from_rise(ack, r).c_str(),
                  acks.first == UINT64_MAX ? "none" : from_rise(acks.first, r).c_str());
  alone_compare(h, b, what, reads, r, ack, old_ack, new_ack);
}

// One request with the plant reset as the case gives, the reads on their
// cycles and irq_o, then the end of the request and the targets settled
void alone_round(Harness& h, AloneBench& b, AckWatch& acks, const AloneCase& one) {
  Plants&    p     = h.plants();
  const bool rail  = b.port == TimeoutPort::kRail;
  ClockGen&  clock = p.clocks[b.core];
  const unsigned old_ack = rail ? p.regulator.present : clock.present;
  alone_answer(h, b, one.answer);

  // Clock latency long enough for a reset in mid-handshake
  if (!rail) clock.latency_min = clock.latency_max = 60;
  if (one.before) alone_plant_reset(h, b, one.length);
  b.at = b.at == b.low ? b.high : b.low;
  request(h, b.core, b.at);
  if (!h.wait_until([&b](Harness& hh) { return alone_req(hh, b); }, 300, "the request")) return;
  b.irq->arm(h);
  acks.arm();
  const uint64_t r       = now(h);
  const unsigned new_ack = rail ? h.rail_vcode() : h.ratio(b.core);
  if (one.before && !alone_plant_in_reset(h, b)) h.fail("%s: request rose after the plant's reset", one.what);

  // Plant reset, reads, and the acknowledge at release for kAtOnce
  std::vector<TimedAccess> reads;
  for (const auto& [offset, addr] : one.reads) reads.push_back({r + offset, false, addr, 0});
  const bool ran = one.before ? run_timed(h, reads, UINT64_MAX, [] {})
                              : run_timed(h, reads, r + one.reset_from, [&]() { alone_plant_reset(h, b, one.length); });
  if (!rail) {
    clock.latency_min = 2;
    clock.latency_max = 8;
  }
  if (!ran) return;
  ++b.rounds;
  while (now(h) <= r + b.to + 4) h.step();
  b.irq->armed = false;

  const bool     at_once = one.answer == ResetAnswer::kAtOnce;
  const uint64_t ack     = at_once ? r + one.reset_from + one.length : UINT64_MAX;
  if (acks.first != ack) {
    h.fail("%s: acknowledge planned in %s, seen in %s", one.what,
           ack == UINT64_MAX ? "none" : from_rise(ack, r).c_str(),
           acks.first == UINT64_MAX ? "none" : from_rise(acks.first, r).c_str());
  }
  alone_compare(h, b, one.what, reads, r, ack, old_ack, new_ack);

  // irq_o, with only this fault enabled, follows STATUS by one cycle
  const bool     timed_out = ack > r + b.to;
  const uint64_t irq_want  = timed_out ? set_from(kRegStatus, r + b.to) + 1 : UINT64_MAX;
  if (b.irq->first != irq_want) {
    h.fail("%s: irq_o first high %s, expected %s", one.what,
           b.irq->first == UINT64_MAX ? "never" : from_rise(b.irq->first, r).c_str(),
           irq_want == UINT64_MAX ? "never" : from_rise(irq_want, r).c_str());
  }

  // End of the request. A reset of the block waits for the plant's own to
  // end, so that the resynchronization is answered.
  if (!at_once && one.end == LostEnd::kBlockReset) {
    acks.armed = false;
    h.wait_until([&b](Harness& hh) { return !alone_plant_in_reset(hh, b); }, 2000, "the plant's reset to end");
    h.reset(4);
    if (!wait_boot(h)) return;
    alone_answer(h, b, ResetAnswer::kRetake);
    alone_setup(h, b);
    return;
  }
  if (!at_once) {
    alone_late_ack(h, b, acks, one.what, r, old_ack, new_ack, one.end == LostEnd::kAckAfter);
    h.step(4);
  }
  acks.armed = false;
  alone_answer(h, b, ResetAnswer::kRetake);
  const uint32_t status = h.read(kRegStatus).data;
  if (((status & b.fault) != 0) != timed_out)
    h.fail("%s: STATUS 0x%03x after the acknowledge, fault bit expected %d", one.what, status, timed_out);
  h.write(kRegStatus, b.fault);
  if (!h.wait_until([](Harness& hh) { return handshakes_idle(hh); }, 2000, "the handshake to end")) return;
  settle(h);
  if (!rail && (h.read(core_reg(b.core, kDvfsStatus)).data & kTimedOutBit))
    h.fail("%s: TIMED_OUT set after the acknowledge", one.what);
}

// Resets of the plant while every handshake is idle: nothing happens at the
// ports, and the next request is answered as usual
void alone_idle(Harness& h, AloneBench& b) {
  Plants& p = h.plants();
  for (int k = 0; k < 2; ++k) {
    const int length = p.uniform(1, 300);
    alone_plant_reset(h, b, static_cast<uint64_t>(length));
    for (int i = 0; i < length + 20; ++i) {
      h.step();
      if (alone_req(h, b)) {
        h.fail("request raised by an idle block during a plant reset of %d cycles", length);
        break;
      }
    }
    const uint32_t status = h.read(kRegStatus).data;
    if (status & b.fault) h.fail("STATUS 0x%03x after a plant reset while idle", status);
    const RefModel& m    = h.model();
    const uint32_t  seen = h.read(alone_status_reg(b)).data;
    const uint32_t  want = b.port == TimeoutPort::kRail ? m.rail_status_settled() : m.dvfs_status_settled(b.core);
    if (seen != want)
      h.fail("%s 0x%08x after a plant reset while idle, settled 0x%08x", alone_reg_name(b, alone_status_reg(b)), seen,
             want);
    b.at = b.at == b.low ? b.high : b.low;
    request(h, b.core, b.at);
    settle(h);
  }
}

void reset_alone(Harness& h, TimeoutPort port) {
  Plants&    p    = h.plants();
  const bool rail = port == TimeoutPort::kRail;
  AloneBench b;
  b.port    = port;
  b.core    = rail ? 0 : 1;
  b.low     = rail ? kBootRatio : 10;
  b.high    = rail ? 30 : 20;
  b.timeout = rail ? 300 : 100;
  b.fault   = rail ? kStRegFault : kStClkFault;
  const auto window = rail ? RefModel::reg_timeout(0, b.timeout, {}, 10 * b.timeout)
                           : RefModel::clk_timeout(0, b.timeout, {}, 10 * b.timeout);
  if (!window || window->earliest != window->latest) return h.fail("no exact model timeout for %u", b.timeout);
  b.to     = window->latest;
  b.irq    = watch_irq(h);
  auto ack = watch_ack(h, port, b.core);
  wait_boot(h);
  alone_setup(h, b);
  alone_idle(h, b);

  // Plant reset placement: in mid-handshake, and the first cycle after it
  // before the timeout
  const uint64_t to   = b.to;
  const uint32_t own  = alone_status_reg(b);
  auto           from = [&]() { return static_cast<uint64_t>(p.uniform(1, rail ? 40 : 20)); };
  auto           span = [&](uint64_t lo, uint64_t hi) { return static_cast<uint64_t>(p.uniform(static_cast<int>(lo), static_cast<int>(hi))); };
  std::vector<AloneCase> cases;
  const uint64_t f1 = from(), f2 = from(), f3 = from(), f4 = from(), f5 = from(), f6 = from(), f7 = from();
  const uint64_t early1 = span(f4 + 1, to - 12);
  const uint64_t early2 = span(f5 + 1, to - 12);
  if (rail) {
    cases = {
        {"lost in mid-slew, REG_FAULT read in its last clear cycle", ResetAnswer::kIgnore, false, f1, span(1, 200),
         {{to + 1, kRegStatus}, {to + 4, kRegStatus}}, LostEnd::kAckAfter},
        {"lost in mid-slew, REG_FAULT read in its first set cycle", ResetAnswer::kIgnore, false, f2, span(1, 200),
         {{to - 30, own}, {to + 2, kRegStatus}}, LostEnd::kAckAt},
        {"lost, plant reset across the timeout", ResetAnswer::kIgnore, false, f3, to + 20,
         {{to + 2, kRegStatus}, {to + 5, own}}, LostEnd::kAckAfter},
        {"raised while the plant is in reset, lost", ResetAnswer::kIgnore, true, 0, 150,
         {{to + 2, kRegStatus}, {to + 5, own}}, LostEnd::kBlockReset},
    };
  } else {
    cases = {
        {"lost, TIMED_OUT read in its last clear cycle", ResetAnswer::kIgnore, false, f1, span(1, 60),
         {{to, own}, {to + 3, kRegStatus}}, LostEnd::kAckAfter},
        {"lost, TIMED_OUT read in its first set cycle", ResetAnswer::kIgnore, false, f2, span(1, 60),
         {{to + 1, own}, {to + 4, kRegStatus}}, LostEnd::kAckAt},
        {"lost, CLK_FAULT read in its last clear cycle", ResetAnswer::kIgnore, false, f3, to + 20,
         {{to + 1, kRegStatus}, {to + 4, own}}, LostEnd::kBlockReset},
        {"raised while the plant is in reset, lost, CLK_FAULT read in its first set cycle", ResetAnswer::kIgnore,
         true, 0, 60, {{to + 2, kRegStatus}}, LostEnd::kAckAfter},
    };
  }
  const std::vector<AloneCase> at_release = {
      {"acknowledge in the first cycle after the plant's reset, read in that cycle", ResetAnswer::kAtOnce, false, f4,
       early1 - f4, {{early1, own}, {to + 2, kRegStatus}}},
      {"acknowledge in the first cycle after the plant's reset, read in the cycle after", ResetAnswer::kAtOnce, false,
       f5, early2 - f5, {{early2 + 1, own}, {to + 2, kRegStatus}}},
      {"acknowledge in the first cycle after the plant's reset, in the timeout cycle", ResetAnswer::kAtOnce, false, f6,
       to - f6, {{to + 2, kRegStatus}, {to + 5, own}}},
      {"acknowledge in the first cycle after the plant's reset, one cycle past the timeout", ResetAnswer::kAtOnce,
       false, f7, to + 1 - f7, {{to + 2, kRegStatus}, {to + 5, own}}},
  };
  cases.insert(cases.end(), at_release.begin(), at_release.end());

  for (const AloneCase& one : cases) {
    const int before = h.failures();
    alone_round(h, b, *ack, one);
    h.info("%s: %s", one.what, h.failures() == before ? "as the datasheet gives" : "differs");
  }
  h.info("%s reset alone: %d rounds, %d register reads compared, timeout in r+%llu", rail ? "regulator" : "clock",
         b.rounds, b.reads, static_cast<unsigned long long>(b.to));
  if (b.rounds != static_cast<int>(cases.size())) h.fail("only %d of %zu rounds ran", b.rounds, cases.size());
}

// The regulator reset on its own: idle, in mid-slew losing a request up to
// REG_FAULT, with the request raised during the reset, and answering in the
// first cycle after the reset before, in and after the timeout cycle
MVP_TEST(dvfs_reg_reset_alone) { reset_alone(h, TimeoutPort::kRail); }

// The same for the clock generator of one core, with TIMED_OUT and CLK_FAULT
MVP_TEST(dvfs_clk_reset_alone) { reset_alone(h, TimeoutPort::kRatio); }

// Block outputs as the plants see them with every request low
PlantView idle_view(int cores) {
  PlantView view;
  view.ratio_req.assign(cores, false);
  view.ratio.assign(cores, kBootRatio);
  view.snap_req.assign(cores, false);
  view.snap_ready.assign(cores, false);
  return view;
}

// Plant models on their own, without the block: handshakes, slew, the rail
// droop, the sensor code and the snapshot responders
MVP_TEST(plants_models) {
  Plants    p(4, h.seed());
  PlantView view = idle_view(4);
  PlantDrive drive;

  // Regulator: slew of one code per two cycles, acknowledge after the slew
  p.regulator.slew_codes  = 1;
  p.regulator.slew_cycles = 2;
  view.rail_req           = true;
  view.rail_vcode         = 150;
  int acked_at            = -1;
  for (int i = 0; i < 200 && acked_at < 0; ++i) {
    unsigned before = p.regulator.present;
    p.tick(view, drive);
    if (p.regulator.present < before || p.regulator.present > before + 1)
      h.fail("regulator slew step from %u to %u", before, p.regulator.present);
    if (drive.rail_ack) acked_at = i;
  }
  if (acked_at < 60 || p.regulator.present != 150)
    h.fail("regulator acknowledged at cycle %d with code %u", acked_at, p.regulator.present);
  view.rail_req = false;
  for (int i = 0; i < 10; ++i) p.tick(view, drive);
  if (drive.rail_ack) h.fail("regulator acknowledge held after the request fell");

  // Never mode, then a late acknowledge of the same request
  p.regulator.mode = AckMode::kNever;
  view.rail_req    = true;
  view.rail_vcode  = 130;
  for (int i = 0; i < 600; ++i) {
    p.tick(view, drive);
    if (drive.rail_ack) h.fail("regulator acknowledged in never mode");
  }
  if (p.regulator.real_code(true, 130) != 130) h.fail("real rail above a lower request");
  p.regulator.mode = AckMode::kNormal;
  view.rail_vcode  = 200;  // a changed code is not taken while busy
  for (int i = 0; i < 20 && !drive.rail_ack; ++i) p.tick(view, drive);
  if (!drive.rail_ack || p.regulator.present != 130) h.fail("late acknowledge missing or not at 130");
  view.rail_req = false;
  for (int i = 0; i < 10; ++i) p.tick(view, drive);

  // Clock generator: the ratio changes at the acknowledge, real ratio is the
  // higher of the two before it
  view.ratio_req[1] = true;
  view.ratio[1]     = 30;
  p.tick(view, drive);
  if (p.real_ratio(view, 1) != 30) h.fail("real ratio below the requested rise");
  int ack_cycle = -1;
  for (int i = 0; i < 100 && ack_cycle < 0; ++i) {
    p.tick(view, drive);
    if (drive.ratio_ack[1]) ack_cycle = i;
  }
  if (ack_cycle < 0 || p.clocks[1].present != 30) h.fail("clock acknowledge missing");
  view.ratio_req[1] = false;
  for (int i = 0; i < 10; ++i) p.tick(view, drive);

  // Rail droop: a current step droops the cores and recovers
  double base_count = p.sensors[0].count;
  double lowest     = base_count;
  p.set_activity_all(1.0);
  for (int i = 0; i < 600; ++i) {
    p.tick(view, drive);
    lowest = std::min<double>(lowest, p.sensors[0].count);
    if (drive.droop_code[0] != thermometer(p.sensors[0].count))
      h.fail("sensor code is not the thermometer of its count");
  }
  if (lowest > base_count - 3) h.fail("current step gave no droop (count %g to %g)", base_count, lowest);
  if (std::abs(p.rail.y) > 2.0) h.fail("rail deviation %g mV did not recover", p.rail.y);

  // Sensor faults
  p.sensors[2].fault = SensorFault::kAllOnes;
  p.sensors[3].fault = SensorFault::kAllZeros;
  p.tick(view, drive);
  if (drive.droop_code[2] != thermometer(63) || drive.droop_code[3] != 0) h.fail("fault codes wrong");
  p.set_fault_all(SensorFault::kNone);

  // Snapshot responders in every mode: 24 beats, last on the 24th, nothing
  // without a request
  const SnapMode modes[] = {SnapMode::kPrompt, SnapMode::kSlow, SnapMode::kStalled,
                            SnapMode::kSaturated, SnapMode::kSilent};
  for (SnapMode mode : modes) {
    p.snaps[0].mode = mode;
    for (int i = 0; i < 50; ++i) {
      p.tick(view, drive);
      if (drive.snap_valid[0]) h.fail("snapshot beat without a request");
    }
    view.snap_req[0] = true;
    p.tick(view, drive);
    view.snap_req[0]   = false;
    int  beats         = 0;
    int  first         = -1;
    int  longest_gap   = 0;
    int  gap           = 0;
    bool last_seen     = false;
    bool saturated_all = true;
    for (int i = 0; i < 400 && !last_seen; ++i) {
      view.snap_ready[0] = (p.uniform(0, 3) != 0);
      p.tick(view, drive);
      bool taken = drive.snap_valid[0] && view.snap_ready[0];
      if (drive.snap_valid[0] && first < 0) first = i;
      gap = drive.snap_valid[0] ? 0 : gap + 1;
      if (first >= 0) longest_gap = std::max(longest_gap, gap);
      if (taken) {
        ++beats;
        saturated_all = saturated_all && drive.snap_count[0] == 0xFFFF;
        if (drive.snap_last[0]) last_seen = true;
        if (drive.snap_last[0] != (beats == 24)) h.fail("snap_last on beat %d", beats);
      }
    }
    view.snap_ready[0] = false;
    p.tick(view, drive);
    if (mode == SnapMode::kSilent) {
      if (first >= 0) h.fail("silent responder answered");
      continue;
    }
    if (beats != 24) h.fail("snapshot mode %d: %d beats", static_cast<int>(mode), beats);
    if (mode == SnapMode::kSlow && first + 1 < p.snaps[0].slow_delay) h.fail("slow responder answered at %d", first);
    if (mode == SnapMode::kStalled && longest_gap < p.snaps[0].stall_total) h.fail("no stall in the snapshot");
    if (mode == SnapMode::kSaturated && !saturated_all) h.fail("saturated responder sent a count below 0xFFFF");
  }

  // Responder faults, ready always high: beats taken up to and including the
  // first one marked last, or until the responder goes quiet
  auto answer = [&](std::vector<bool>& lasts) {
    lasts.clear();
    view.snap_req[0] = true;
    p.tick(view, drive);
    view.snap_req[0]   = false;
    view.snap_ready[0] = true;
    int quiet          = 0;
    for (int i = 0; i < 600 && quiet < 80; ++i) {
      if (drive.snap_valid[0]) {
        lasts.push_back(drive.snap_last[0]);
        quiet = 0;
      } else if (!lasts.empty()) {
        ++quiet;
      }
      p.tick(view, drive);
    }
    view.snap_ready[0] = false;
  };
  std::vector<bool> lasts;
  SnapResponder&    snap = p.snaps[0];
  snap.mode              = SnapMode::kSelfReset;
  snap.reset_after       = 10;
  answer(lasts);
  if (lasts.size() != 10 || snap.resets != 1) h.fail("self-reset responder sent %zu beats", lasts.size());
  answer(lasts);
  if (lasts.size() != 24 || !lasts.back()) h.fail("responder after its reset sent %zu beats", lasts.size());
  struct Shape {
    Misframe kind;
    int      beat;
    size_t   beats;
    int      first_last;  // index of the first beat marked last, -1 none
  };
  const Shape shapes[] = {{Misframe::kEarlyLast, 7, 24, 6},
                          {Misframe::kShort, 9, 9, 8},
                          {Misframe::kNoLast, 0, 24, -1},
                          {Misframe::kLong, 27, 27, 26}};
  for (const Shape& shape : shapes) {
    snap.mode          = SnapMode::kMisframed;
    snap.misframe      = shape.kind;
    snap.misframe_beat = shape.beat;
    answer(lasts);
    int first_last = -1;
    for (size_t i = 0; i < lasts.size() && first_last < 0; ++i) {
      if (lasts[i]) first_last = static_cast<int>(i);
    }
    if (lasts.size() != shape.beats || first_last != shape.first_last)
      h.fail("misframe %d: %zu beats, first last on %d", static_cast<int>(shape.kind), lasts.size(), first_last);
  }
  snap.mode = SnapMode::kPrompt;

  // Invalid thermal codes land outside 0x01 to 0xBE
  for (int code = 1; code <= 0xBE; ++code) {
    for (BadCode kind : {BadCode::kZero, BadCode::kAbove, BadCode::kBitFlip}) {
      uint8_t bad = ThermalSensor::bad_code(static_cast<uint8_t>(code), kind, p.rng);
      if (bad != 0 && bad <= 0xBE) h.fail("bad code 0x%02x from 0x%02x is valid", bad, code);
    }
  }
}

// Regulator and clock generator reset on their own, without the block: the
// acknowledge low and requests unseen in the reset, the acknowledged point
// held, and each answer to a request that is still up as the reset ends
MVP_TEST(plants_reset_alone) {
  Plants    p(2, h.seed());
  PlantView view = idle_view(2);
  PlantDrive drive;
  p.regulator.slew_codes  = 1;
  p.regulator.slew_cycles = 2;
  p.clocks[1].latency_min = 30;
  p.clocks[1].latency_max = 40;

  // One handshake type at a time: the rail, or the clock of core 1
  struct Port {
    const char*                         name;
    std::function<void(bool, unsigned)> set;
    std::function<bool()>               ack;
    std::function<unsigned()>           present;
    std::function<unsigned()>           acked;
    std::function<void(int)>            hold;
    std::function<void(ResetAnswer)>    answer;
    std::function<bool()>               busy;
    unsigned                            home;
    unsigned                            rise;
    unsigned                            fall;
  };
  const Port ports[] = {
      {"regulator", [&](bool req, unsigned code) {
         view.rail_req   = req;
         view.rail_vcode = code;
       },
       [&] { return drive.rail_ack; }, [&] { return p.regulator.present; }, [&] { return p.regulator.acked; },
       [&](int cycles) { p.regulator.hold_reset(cycles); },
       [&](ResetAnswer answer) { p.regulator.reset_answer = answer; }, [&] { return p.regulator.busy; }, 150, 180,
       130},
      {"clock", [&](bool req, unsigned ratio) {
         view.ratio_req[1] = req;
         view.ratio[1]     = ratio;
       },
       [&] { return static_cast<bool>(drive.ratio_ack[1]); }, [&] { return p.clocks[1].present; },
       [&] { return p.clocks[1].present; }, [&](int cycles) { p.clocks[1].hold_reset(cycles); },
       [&](ResetAnswer answer) { p.clocks[1].reset_answer = answer; }, [&] { return p.clocks[1].busy; }, 20, 40, 10},
  };

  for (const Port& port : ports) {
    // Full handshake to a code, request dropped after the acknowledge
    auto handshake = [&](unsigned code) {
      port.set(true, code);
      int cycles = 0;
      while (!port.ack() && cycles++ < 400) p.tick(view, drive);
      const bool ok = port.ack() && port.present() == code && port.acked() == code;
      port.set(false, code);
      for (int i = 0; i < 10; ++i) p.tick(view, drive);
      if (!ok) h.fail("%s: handshake to %u not completed", port.name, code);
      if (port.ack()) h.fail("%s: acknowledge held after the request fell", port.name);
      return ok;
    };
    if (!handshake(port.home)) continue;

    // Idle reset: nothing changes, the next request is answered
    port.hold(5);
    for (int i = 0; i < 5; ++i) {
      p.tick(view, drive);
      if (port.ack() || port.present() != port.home) h.fail("%s: idle reset moved the plant", port.name);
    }
    handshake(port.rise);
    handshake(port.home);

    // A request lost in mid-handshake, each answer, rising and falling
    for (ResetAnswer answer : {ResetAnswer::kIgnore, ResetAnswer::kRetake, ResetAnswer::kAtOnce}) {
      for (unsigned code : {port.rise, port.fall}) {
        port.answer(answer);
        port.set(true, code);
        for (int i = 0; i < 6; ++i) p.tick(view, drive);
        if (!port.busy() || port.ack()) h.fail("%s: request to %u not in mid-handshake", port.name, code);
        port.hold(20);
        for (int i = 0; i < 20; ++i) {
          p.tick(view, drive);
          if (port.ack()) h.fail("%s: acknowledge high in its reset", port.name);
          if (port.present() != port.home) h.fail("%s: %u in its reset, acknowledged %u", port.name, port.present(), port.home);
        }
        p.tick(view, drive);
        int extra = 0;
        if (answer == ResetAnswer::kAtOnce) {
          if (!port.ack() || port.present() != code)
            h.fail("%s: no acknowledge at %u in the first cycle after the reset", port.name, code);
        } else {
          while (!port.ack() && extra++ < 400) p.tick(view, drive);
          if (answer == ResetAnswer::kRetake && (!port.ack() || port.present() != code))
            h.fail("%s: request to %u still up after the reset not taken again", port.name, code);
          if (answer == ResetAnswer::kIgnore && port.ack())
            h.fail("%s: request to %u still up after the reset answered", port.name, code);
        }
        port.set(false, code);
        for (int i = 0; i < 10; ++i) p.tick(view, drive);
        port.answer(ResetAnswer::kRetake);
        handshake(port.home);
      }
    }

    // A request raised in the reset is not seen, and once it has fallen the
    // next one is answered
    port.answer(ResetAnswer::kIgnore);
    port.hold(10);
    p.tick(view, drive);
    port.set(true, port.rise);
    for (int i = 0; i < 400; ++i) p.tick(view, drive);
    if (port.ack() || port.present() != port.home) h.fail("%s: request raised in the reset was served", port.name);
    port.set(false, port.rise);
    p.tick(view, drive);
    handshake(port.rise);
    port.answer(ResetAnswer::kRetake);
    handshake(port.home);
  }
}

}  // namespace
