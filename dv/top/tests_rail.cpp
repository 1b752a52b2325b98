// ============================================================================
// tests_rail.cpp : per-core rails, three-level sequencing and faults
// ============================================================================
#include <algorithm>
#include <array>
#include <cstdio>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "harness.h"
#include "plants.h"
#include "ref_model.h"

namespace {

// ----------------------------------------------------------------------------
// Register map
// ----------------------------------------------------------------------------
constexpr uint32_t kRegId          = MVP_ID;
constexpr uint32_t kRegCtrl        = MVP_CTRL;
constexpr uint32_t kRegCommit      = MVP_COMMIT;
constexpr uint32_t kRegStatus      = MVP_STATUS;
constexpr uint32_t kRegIrqEn       = MVP_IRQ_EN;
constexpr uint32_t kRegDvfsTimeout = MVP_DVFS_TIMEOUT;
constexpr uint32_t kRegRailStatus  = MVP_RAIL_STATUS;
constexpr uint32_t kVfShadow       = MVP_VF_SHADOW(0);
constexpr uint32_t kVfCfgShadow    = MVP_VF_CFG_SHADOW;
constexpr uint32_t kVfCfgActive    = MVP_VF_CFG_ACTIVE;
constexpr uint32_t kCoreReq        = MVP_CORE_REQ;
constexpr uint32_t kDvfsStatus     = MVP_DVFS_STATUS;

constexpr uint32_t kStVfTableErr = MVP_ST_VF_TABLE_ERR;
constexpr uint32_t kStRegFault   = MVP_ST_REG_FAULT;
constexpr uint32_t kStClkFault   = MVP_ST_CLK_FAULT;
constexpr uint32_t kStCoreFault  = 1u << rails::kStCoreFault;
constexpr uint32_t kBootDoneBit  = MVP_RAIL_STATUS_BOOT_DONE_MASK;
constexpr uint32_t kAdoptingBit  = MVP_RAIL_STATUS_ADOPTING_MASK;

constexpr unsigned kBootRatio = 8;

using Table = std::array<uint8_t, 64>;

uint32_t core_reg(int core, uint32_t offset) { return MVP_CORE_REG(core, offset); }

// Core code target of the specification, CODE[target] + GUARD
unsigned core_target(const RefModel& m, int core) { return m.table_code(m.target(core)) + m.guard(); }

uint32_t core_req(unsigned ratio, unsigned floor, unsigned weight) {
  return MVP_FIELD_PUT(MVP_CORE_REQ_RATIO, ratio) | MVP_FIELD_PUT(MVP_CORE_REQ_FLOOR, floor) |
         MVP_FIELD_PUT(MVP_CORE_REQ_WEIGHT, weight);
}

// ----------------------------------------------------------------------------
// V/F groups with HEADROOM
// ----------------------------------------------------------------------------
struct Group {
  Table    codes{};
  unsigned guard     = 4;
  unsigned vmax      = 240;
  unsigned ratio_min = 8;
  unsigned headroom  = rails::kHeadroomReset;

  unsigned need(unsigned ratio) const { return codes[ratio & 63] + guard; }
};

Group reset_group() {
  Group g;
  for (unsigned r = 0; r < 64; ++r) g.codes[r] = static_cast<uint8_t>(100 + 2 * r);
  return g;
}

uint32_t cfg_word(const Group& g) {
  return MVP_FIELD_PUT(MVP_VF_CFG_GUARD, g.guard) | MVP_FIELD_PUT(MVP_VF_CFG_VMAX, g.vmax) |
         MVP_FIELD_PUT(MVP_VF_CFG_RATIO_MIN, g.ratio_min) | (g.headroom << rails::kHeadroomShift);
}

// Commit check of the interface datasheet, written out independently of the
// reference model
bool commit_ok(const Group& g, const Group& active) {
  for (int r = 0; r + 1 < 64; ++r) {
    if (g.codes[r + 1] < g.codes[r]) return false;
  }
  if (g.vmax > 240) return false;
  if (g.codes[g.ratio_min & 63] + g.guard > g.vmax) return false;
  // Ratio 0 of both groups with the larger HEADROOM, as an adoption applies
  unsigned need = std::max(active.codes[0] + active.guard, g.codes[0] + g.guard) + std::max(active.headroom, g.headroom);
  if (need > std::min(active.vmax, g.vmax)) return false;
  if (g.codes[g.ratio_min & 63] + g.guard + g.headroom > g.vmax) return false;
  if (g.headroom > g.vmax) return false;
  return g.vmax - g.headroom <= 240 - rails::kHeadroomReset;
}

// Writes the shadow group and commits it; checks COMMIT and VF_TABLE_ERR
// against the expected outcome and returns whether the commit was taken
bool commit_group(Harness& h, const Group& g, bool expect_taken) {
  for (unsigned w = 0; w < 16; ++w) {
    uint32_t word = 0;
    for (unsigned k = 0; k < 4; ++k) word |= static_cast<uint32_t>(g.codes[4 * w + k]) << MVP_VF_CODE_SHIFT(k);
    if (h.write(kVfShadow + 4 * w, word).slverr) h.fail("VF_SHADOW[%u] write refused", w);
  }
  if (h.write(kVfCfgShadow, cfg_word(g)).slverr) h.fail("VF_CFG_SHADOW write refused");
  uint32_t shadow = h.read(kVfCfgShadow).data;
  if (shadow != cfg_word(g)) h.fail("VF_CFG_SHADOW reads 0x%08x, written 0x%08x", shadow, cfg_word(g));
  if (h.model().vf_commit_ok(g.codes, g.guard, g.vmax, g.ratio_min, g.headroom) != expect_taken)
    h.fail("reference model and the test disagree on the commit check");
  h.write(kRegCommit, MVP_COMMIT_VF_MASK);
  uint32_t commit = h.read(kRegCommit).data;
  uint32_t status = h.read(kRegStatus).data;
  bool     taken  = (commit & MVP_COMMIT_VF_MASK) != 0;
  if (taken != expect_taken)
    h.fail("V/F commit %s (GUARD %u, VMAX %u, HEADROOM %u), expected %s", taken ? "taken" : "refused", g.guard,
           g.vmax, g.headroom, expect_taken ? "taken" : "refused");
  if (!expect_taken && !(status & kStVfTableErr)) h.fail("STATUS.VF_TABLE_ERR clear after a refused commit");
  if (expect_taken && (status & kStVfTableErr)) h.fail("STATUS.VF_TABLE_ERR set after a valid commit");
  if (status & kStVfTableErr) h.write(kRegStatus, kStVfTableErr);
  return taken;
}

// Polls COMMIT until the V/F group is adopted
bool wait_adopted(Harness& h, const Group& g, uint64_t max_cycles) {
  uint64_t start = h.cycle();
  while (h.cycle() - start < max_cycles) {
    h.step(20);
    if (!(h.read(kRegCommit).data & MVP_COMMIT_VF_MASK)) {
      uint32_t cfg = h.read(kVfCfgActive).data;
      if (cfg != cfg_word(g)) h.fail("VF_CFG_ACTIVE 0x%08x after adoption, committed 0x%08x", cfg, cfg_word(g));
      return true;
    }
  }
  return false;
}

// A random group that the commit check takes against the active one
Group random_group(Plants& p, const Group& active) {
  for (;;) {
    Group g;
    unsigned code = p.uniform(60, 110);
    for (unsigned r = 0; r < 64; ++r) {
      if (p.uniform(0, 3) != 0) code += p.uniform(0, 4);
      g.codes[r] = static_cast<uint8_t>(std::min(code, 250u));
    }
    g.guard     = p.uniform(0, 10);
    g.headroom  = p.uniform(0, 16);
    g.vmax      = std::min(240u, 232 + g.headroom - p.uniform(0, 40));
    g.ratio_min = p.uniform(1, 16);
    if (commit_ok(g, active)) return g;
  }
}

// ----------------------------------------------------------------------------
// Plants, targets and settling
// ----------------------------------------------------------------------------
void request(Harness& h, int core, unsigned ratio) {
  h.write(core_reg(core, kCoreReq), core_req(ratio, h.model().ratio_min(), 1));
}

bool idle(Harness& h) {
  Plants& p = h.plants();
  if (h.rail_req() || !p.regulator.idle()) return false;
  for (int c = 0; c < h.build().num_cores; ++c) {
    if (h.ratio_req(c) || !p.clocks[c].idle()) return false;
    if (h.core_vreq(c) || !p.core_regs[c].idle()) return false;
  }
  return true;
}

bool at_targets(Harness& h) {
  Plants&   p = h.plants();
  RefModel& m = h.model();
  if (p.regulator.present != m.rail_target()) return false;
  for (int c = 0; c < h.build().num_cores; ++c) {
    if (p.clocks[c].present != m.target(c)) return false;
    if (p.core_regs[c].present != core_target(m, c)) return false;
  }
  return true;
}

void dump(Harness& h) {
  Plants&   p = h.plants();
  RefModel& m = h.model();
  h.info("rail %u (target %u, req %d code %u)", p.regulator.present, m.rail_target(), h.rail_req(), h.rail_vcode());
  for (int c = 0; c < h.build().num_cores; ++c) {
    h.info("  core %d: ratio %u (target %u, req %d %u), core code %u (target %u, req %d %u)", c,
           p.clocks[c].present, m.target(c), h.ratio_req(c), h.ratio(c), p.core_regs[c].present,
           core_target(m, c), h.core_vreq(c), h.core_vcode(c));
  }
}

uint32_t settled_vreg(unsigned code) { return code | (code << 8) | (code << 16); }

// Waits for every handshake to go idle at the model's targets, checks that
// nothing moves, then compares the status registers with the settled state
bool settle(Harness& h, uint64_t max_cycles = 60000) {
  if (!h.wait_until([](Harness& hh) { return idle(hh) && at_targets(hh); }, max_cycles,
                    "every level at the model's targets")) {
    dump(h);
    return false;
  }
  for (int i = 0; i < 64; ++i) {
    h.step();
    if (!idle(h)) {
      h.fail("a handshake started after the targets were reached");
      dump(h);
      return false;
    }
  }
  RefModel& m  = h.model();
  bool      ok = true;
  for (int c = 0; c < h.build().num_cores; ++c) {
    uint32_t vreg = h.read(core_reg(c, rails::kVregStatus)).data;
    if (vreg != settled_vreg(core_target(m, c))) {
      h.fail("core %d: VREG_STATUS 0x%08x, settled 0x%08x", c, vreg, settled_vreg(core_target(m, c)));
      ok = false;
    }
    uint32_t dvfs = h.read(core_reg(c, kDvfsStatus)).data;
    if (dvfs != m.dvfs_status_settled(c)) {
      h.fail("core %d: DVFS_STATUS 0x%08x, settled 0x%08x", c, dvfs, m.dvfs_status_settled(c));
      ok = false;
    }
  }
  uint32_t rail = h.read(kRegRailStatus).data;
  if (rail != m.rail_status_settled()) {
    h.fail("RAIL_STATUS 0x%08x, settled 0x%08x", rail, m.rail_status_settled());
    ok = false;
  }
  return ok;
}

// Resynchronization at the ports, then the boot state of every level
bool wait_boot(Harness& h) {
  if (!h.wait_until([](Harness& hh) { return hh.boot_done(); }, 60000, "resynchronization")) return false;
  h.wait_until([](Harness& hh) { return idle(hh); }, 4000, "boot handshakes to end");
  Plants& p = h.plants();
  if (p.regulator.present != rails::kBootRailVcode)
    h.fail("rail at %u after resynchronization, expected %u", p.regulator.present, rails::kBootRailVcode);
  for (int c = 0; c < h.build().num_cores; ++c) {
    if (p.core_regs[c].present != rails::kBootCoreVcode)
      h.fail("core %d: core code %u after resynchronization", c, p.core_regs[c].present);
    if (p.clocks[c].present != kBootRatio) h.fail("core %d: ratio %u after resynchronization", c, p.clocks[c].present);
  }
  if (!(h.read(kRegRailStatus).data & kBootDoneBit)) h.fail("RAIL_STATUS.BOOT_DONE clear after resynchronization");
  return true;
}

void random_latencies(Harness& h) {
  Plants& p                   = h.plants();
  p.regulator.slew_codes      = p.uniform(1, 3);
  p.regulator.slew_cycles     = p.uniform(1, 10);
  p.regulator.ack_delay_min   = p.uniform(0, 3);
  p.regulator.ack_delay_max   = p.regulator.ack_delay_min + p.uniform(0, 40);
  p.regulator.fall_delay_max  = p.uniform(0, 5);
  for (auto& clock : p.clocks) {
    clock.latency_min    = p.uniform(1, 10);
    clock.latency_max    = clock.latency_min + p.uniform(0, 60);
    clock.fall_delay_max = p.uniform(0, 5);
  }
  p.randomize_core_regs(p.uniform(1, 12), p.uniform(0, 30));
}

// Reads the rail and every core's VREG_STATUS
uint32_t vreg_status(Harness& h, int core) { return h.read(core_reg(core, rails::kVregStatus)).data; }

// ----------------------------------------------------------------------------
// Port order of one transition
// ----------------------------------------------------------------------------
// Records the first request rise at each core's new ratio, core code and the
// rail's new code, and every acknowledge taken at the ports, from the moment
// the targets are written
struct OrderLog {
  struct Event {
    uint64_t cycle;
    unsigned code;
  };
  std::vector<Event>              rail_req, rail_ack;
  std::vector<std::vector<Event>> core_req, core_ack, ratio_req, ratio_ack;
  bool                            on = false;
  bool                            rail_prev = false;
  std::vector<bool>               core_prev, ratio_prev;
  unsigned                        rail_ack_prev = 0;
  std::vector<unsigned>           core_ack_prev, ratio_ack_prev;

  void start(Harness& h) {
    int n = h.build().num_cores;
    rail_req.clear();
    rail_ack.clear();
    core_req.assign(n, {});
    core_ack.assign(n, {});
    ratio_req.assign(n, {});
    ratio_ack.assign(n, {});
    core_prev.assign(n, false);
    ratio_prev.assign(n, false);
    core_ack_prev.assign(n, 0);
    ratio_ack_prev.assign(n, 0);
    rail_prev     = h.rail_req();
    rail_ack_prev = h.port_ack_rail();
    for (int c = 0; c < n; ++c) {
      core_prev[c]      = h.core_vreq(c);
      ratio_prev[c]     = h.ratio_req(c);
      core_ack_prev[c]  = h.port_ack_core(c);
      ratio_ack_prev[c] = h.port_ack_ratio(c);
    }
    on = true;
  }

  void cycle(Harness& h) {
    if (!on) return;
    uint64_t t = h.cycle();
    if (h.rail_req() && !rail_prev) rail_req.push_back({t, h.rail_vcode()});
    rail_prev = h.rail_req();
    if (h.port_ack_rail() != rail_ack_prev) rail_ack.push_back({t, h.port_ack_rail()});
    rail_ack_prev = h.port_ack_rail();
    for (int c = 0; c < h.build().num_cores; ++c) {
      if (h.core_vreq(c) && !core_prev[c]) core_req[c].push_back({t, h.core_vcode(c)});
      if (h.ratio_req(c) && !ratio_prev[c]) ratio_req[c].push_back({t, h.ratio(c)});
      core_prev[c]  = h.core_vreq(c);
      ratio_prev[c] = h.ratio_req(c);
      if (h.port_ack_core(c) != core_ack_prev[c]) core_ack[c].push_back({t, h.port_ack_core(c)});
      if (h.port_ack_ratio(c) != ratio_ack_prev[c]) ratio_ack[c].push_back({t, h.port_ack_ratio(c)});
      core_ack_prev[c]  = h.port_ack_core(c);
      ratio_ack_prev[c] = h.port_ack_ratio(c);
    }
  }

  static const Event* first(const std::vector<Event>& events, unsigned code) {
    for (const auto& e : events) {
      if (e.code == code) return &e;
    }
    return nullptr;
  }
  // First acknowledge at or above (or at or below) code
  static const Event* first_ack(const std::vector<Event>& events, unsigned code, bool above) {
    for (const auto& e : events) {
      if (above ? e.code >= code : e.code <= code) return &e;
    }
    return nullptr;
  }
};

// Operating point before a transition, as acknowledged at the ports
struct Point {
  unsigned              rail = 0;
  std::vector<unsigned> core, ratio;
};

Point port_point(Harness& h) {
  Point pt;
  pt.rail = h.port_ack_rail();
  for (int c = 0; c < h.build().num_cores; ++c) {
    pt.core.push_back(h.port_ack_core(c));
    pt.ratio.push_back(h.port_ack_ratio(c));
  }
  return pt;
}

// Checks the order of a settled transition from `from` to the model's targets:
// going up the rail is acknowledged before a core code rises past it and the
// core code before the ratio rises; going down the ratio is acknowledged
// before the core code falls below its need, and every core code before the
// rail falls below it plus HEADROOM
int check_order(Harness& h, const OrderLog& log, const Point& from) {
  RefModel& m      = h.model();
  unsigned  room   = m.headroom();
  unsigned  rail   = m.rail_target();
  int       checks = 0;
  if (rail != from.rail && !OrderLog::first(log.rail_req, rail))
    h.fail("rail never requested at its target %u", rail);

  for (int c = 0; c < h.build().num_cores; ++c) {
    unsigned ratio = m.target(c);
    unsigned code  = core_target(m, c);
    const auto* core_rise  = OrderLog::first(log.core_req[c], code);
    const auto* ratio_rise = OrderLog::first(log.ratio_req[c], ratio);
    if (code != from.core[c] && !core_rise) h.fail("core %d: core code never requested at its target %u", c, code);
    if (ratio != from.ratio[c] && !ratio_rise) h.fail("core %d: ratio never requested at its target %u", c, ratio);

    if (code > from.core[c] && core_rise && code + room > from.rail) {
      const auto* ack = OrderLog::first_ack(log.rail_ack, code + room, true);
      ++checks;
      if (!ack || ack->cycle > core_rise->cycle)
        h.fail("core %d: core code %u requested in cycle %llu before the rail reached %u", c, code,
               static_cast<unsigned long long>(core_rise->cycle), code + room);
    }
    if (ratio > from.ratio[c] && ratio_rise && m.table_code(ratio) + m.guard() > from.core[c]) {
      const auto* ack = OrderLog::first_ack(log.core_ack[c], m.table_code(ratio) + m.guard(), true);
      ++checks;
      if (!ack || ack->cycle > ratio_rise->cycle)
        h.fail("core %d: ratio %u requested in cycle %llu before its core code reached %u", c, ratio,
               static_cast<unsigned long long>(ratio_rise->cycle), m.table_code(ratio) + m.guard());
    }
    if (code < from.core[c] && core_rise && m.table_code(from.ratio[c]) + m.guard() > code) {
      const auto* ack = OrderLog::first_ack(log.ratio_ack[c], ratio, false);
      ++checks;
      if (!ack || ack->cycle > core_rise->cycle)
        h.fail("core %d: core code %u requested in cycle %llu before the ratio fell to %u", c, code,
               static_cast<unsigned long long>(core_rise->cycle), ratio);
    }
    if (rail < from.rail && from.core[c] + room > rail) {
      const auto* rail_rise = OrderLog::first(log.rail_req, rail);
      const auto* ack       = OrderLog::first_ack(log.core_ack[c], rail - room, false);
      ++checks;
      if (rail_rise && (!ack || ack->cycle > rail_rise->cycle))
        h.fail("core %d: rail %u requested in cycle %llu before the core code fell to %u", c, rail,
               static_cast<unsigned long long>(rail_rise->cycle), rail - room);
    }
  }
  return checks;
}

// Sets the targets, settles and checks the port order of the transition
int transition(Harness& h, OrderLog& log, const std::vector<unsigned>& ratios) {
  Point from = port_point(h);
  log.start(h);
  for (int c = 0; c < h.build().num_cores; ++c) request(h, c, ratios[c]);
  bool ok = settle(h);
  log.on  = false;
  return ok ? check_order(h, log, from) : 0;
}

// Every core at its DVFS_STATUS target with its core code and the rail from
// the specification's rule, in automatic mode
bool settle_auto(Harness& h, uint64_t max_cycles) {
  RefModel& m = h.model();
  int       n = h.build().num_cores;
  uint64_t  start = h.cycle();
  while (h.cycle() - start < max_cycles) {
    h.wait_until([](Harness& hh) { return idle(hh); }, max_cycles, "idle handshakes");
    std::vector<unsigned> targets(n);
    for (int c = 0; c < n; ++c) targets[c] = MVP_FIELD_GET(h.read(core_reg(c, kDvfsStatus)).data, MVP_DVFS_STATUS_TARGET);
    if (!idle(h)) continue;
    Plants&  p    = h.plants();
    unsigned top  = 0;
    bool     done = true;
    for (int c = 0; c < n; ++c) {
      unsigned code = m.table_code(targets[c]) + m.guard();
      top           = std::max(top, code);
      done          = done && p.clocks[c].present == targets[c] && p.core_regs[c].present == code;
    }
    if (done && p.regulator.present == top + m.headroom()) {
      h.info("automatic mode settled at rail %u", p.regulator.present);
      for (int c = 0; c < n; ++c) {
        uint32_t vreg = vreg_status(h, c);
        unsigned code = m.table_code(targets[c]) + m.guard();
        if (rails::target_code(vreg) != code || rails::ack_code(vreg) != code)
          h.fail("core %d: VREG_STATUS 0x%08x at target ratio %u, core code %u", c, vreg, targets[c], code);
      }
      return true;
    }
    h.step(200);
  }
  dump(h);
  h.fail("automatic mode did not settle on the allocator's targets in %llu cycles",
         static_cast<unsigned long long>(max_cycles));
  return false;
}

}  // namespace

#if MVP_CORE_RAIL_EN

// ============================================================================
// Plants
// ============================================================================
// The core regulator model on its own: slew, acknowledge, dropout under the
// rail, the low and high codes of the invariant, never and late modes, and
// power and sensors on each core's own voltage
MVP_TEST(rail_plants) {
  Plants     p(3, h.seed());
  PlantDrive drive;
  PlantView  view;
  p.enable_core_rails(rails::kBootRailVcode, rails::kBootCoreVcode);
  view.ratio_req.assign(3, false);
  view.ratio.assign(3, kBootRatio);
  view.snap_req.assign(3, false);
  view.snap_ready.assign(3, false);
  view.core_vreq.assign(3, false);
  view.core_vcode.assign(3, rails::kBootCoreVcode);
  view.rail_vcode = rails::kBootRailVcode;
  for (auto& reg : p.core_regs) {
    reg.slew_codes    = 1;
    reg.slew_cycles   = 1;
    reg.ack_delay_min = 2;
    reg.ack_delay_max = 2;
    reg.dropout       = 4;
  }
  if (p.core_code(0) != rails::kBootCoreVcode) h.fail("core 0 runs at %u at boot", p.core_code(0));

  // Rise past the rail less the dropout: the output stays at 124
  view.core_vreq[0]  = true;
  view.core_vcode[0] = 150;
  int acked_at       = -1;
  for (int i = 0; i < 100 && acked_at < 0; ++i) {
    p.tick(view, drive);
    if (p.real_core_low(view, 0) != std::min(p.core_regs[0].present, 150u))
      h.fail("low core code %u while slewing at %u", p.real_core_low(view, 0), p.core_regs[0].present);
    if (p.real_core_high(view, 0) != 150) h.fail("high core code %u while requested at 150", p.real_core_high(view, 0));
    if (drive.core_vack[0]) acked_at = i;
  }
  if (acked_at != 30 + 2) h.fail("core regulator acknowledged after %d cycles, expected 32", acked_at);
  if (p.core_code(0) != rails::kBootRailVcode - 4) h.fail("core 0 output %u under rail 128 with dropout 4", p.core_code(0));
  view.core_vreq[0] = false;
  for (int i = 0; i < 4; ++i) p.tick(view, drive);
  if (drive.core_vack[0]) h.fail("core regulator acknowledge held after the request fell");

  // Rail raised: the output follows the code
  view.rail_req   = true;
  view.rail_vcode = 170;
  for (int i = 0; i < 400 && !drive.rail_ack; ++i) p.tick(view, drive);
  view.rail_req = false;
  for (int i = 0; i < 4; ++i) p.tick(view, drive);
  if (p.core_code(0) != 150) h.fail("core 0 output %u with its code at 150 and the rail at 170", p.core_code(0));

  // Never, then late
  p.core_regs[1].mode = AckMode::kNever;
  view.core_vreq[1]   = true;
  view.core_vcode[1]  = 140;
  for (int i = 0; i < 300; ++i) {
    p.tick(view, drive);
    if (drive.core_vack[1]) h.fail("core regulator acknowledged in never mode");
  }
  p.core_regs[1].mode       = AckMode::kLate;
  p.core_regs[1].late_delay = 50;
  int late_at = -1;
  for (int i = 0; i < 200 && late_at < 0; ++i) {
    p.tick(view, drive);
    if (drive.core_vack[1]) late_at = i;
  }
  if (late_at < 50 || p.core_regs[1].present != 140) h.fail("late acknowledge after %d cycles at %u", late_at, p.core_regs[1].present);
  view.core_vreq[1] = false;
  for (int i = 0; i < 4; ++i) p.tick(view, drive);

  // Power at each core's own voltage: core 0 at 150 draws more than core 2
  // at 120 at the same ratio and activity
  p.set_activity_all(0.5);
  p.cores[0].c_eff = p.cores[2].c_eff;
  p.cores[0].temperature = p.cores[2].temperature;
  for (int i = 0; i < 50; ++i) p.tick(view, drive);
  double ratio = p.cores[0].power / p.cores[2].power;
  if (ratio < 1.3) h.fail("core power %.2f W at code 150 against %.2f W at 120", p.cores[0].power, p.cores[2].power);

  // Sensors track their own core's voltage, so a quiet core reads its base
  for (int c = 0; c < 3; ++c) {
    int expected = static_cast<int>(p.sensors[c].base) + p.sensors[c].cal_error;
    if (std::abs(p.sensors[c].count - expected) > 2)
      h.fail("core %d sensor count %d on a quiet supply, expected about %d", c, p.sensors[c].count, expected);
  }
  h.info("core regulator acknowledged after %d cycles, late after %d, power ratio %.2f", acked_at, late_at, ratio);
}

// ============================================================================
// Targets up and down
// ============================================================================
// Several cores at once, in software mode with the port order checked at
// every transition, then in automatic mode with floors moved up and down
MVP_TEST(rail_targets_order) {
  wait_boot(h);
  Plants&  p = h.plants();
  int      n = h.build().num_cores;
  OrderLog log;
  h.add_checker([&log](Harness& hh) { log.cycle(hh); });
  p.set_ack_delays(4, 12, 30);
  p.randomize_core_regs(6, 10);

  // Reset values of the new fields
  uint32_t cfg = h.read(kVfCfgActive).data;
  if ((cfg & rails::kHeadroomMask) >> rails::kHeadroomShift != rails::kHeadroomReset)
    h.fail("VF_CFG_ACTIVE 0x%08x, HEADROOM not %u", cfg, rails::kHeadroomReset);
  if (!(h.read(kRegId).data & rails::kIdCoreRailEn)) h.fail("ID.CORE_RAIL_EN clear with per-core rails");

  int checks = 0;
  for (int round = 0; round < 6; ++round) {
    std::vector<unsigned> up(n), down(n), mixed(n);
    for (int c = 0; c < n; ++c) {
      up[c]    = p.uniform(30, 63);  // clamped to RMAX by the block and the model
      down[c]  = p.uniform(8, 26);
      mixed[c] = p.uniform(8, 63);
    }
    checks += transition(h, log, up);
    checks += transition(h, log, down);
    checks += transition(h, log, mixed);
  }
  h.info("port order checked %d times in software mode", checks);
  if (checks < 6 * n) h.fail("only %d order checks made", checks);

  // Automatic mode: the allocator's targets, raised and lowered by the floors
  h.write(kRegCtrl, 2);
  for (int round = 0; round < 3; ++round) {
    for (int c = 0; c < n; ++c)
      h.write(core_reg(c, kCoreReq), core_req(p.uniform(8, 63), round % 2 ? 8 : p.uniform(20, 40), p.uniform(1, 9)));
    h.step(static_cast<int>(2 * 8 * RefModel::kIntervalCycles));
    settle_auto(h, 200000);
  }
  h.write(kRegCtrl, 0);
  for (int c = 0; c < n; ++c) request(h, c, p.uniform(8, 63));
  settle(h);
}

// ============================================================================
// Faults
// ============================================================================
// One core regulator never acknowledges while the other cores change targets:
// only its fault and interrupt, the others at their targets, the rail never
// below its code plus HEADROOM (the harness), then a W1C clear and a late
// acknowledge
MVP_TEST(rail_core_reg_dead) {
  wait_boot(h);
  Plants&   p    = h.plants();
  RefModel& m    = h.model();
  int       n    = h.build().num_cores;
  int       dead = p.uniform(0, n - 1);
  constexpr unsigned kTimeout = 100;  // below 128, so counted exactly

  // The short timeout applies only while the dead core's request is the one
  // outstanding, because the other regulators slew for longer than that
  h.write(kRegIrqEn, kStCoreFault);
  request(h, dead, 30);
  settle(h);
  h.write(rails::kVregTimeout, kTimeout);
  if (h.read(rails::kVregTimeout).data != kTimeout) h.fail("VREG_TIMEOUT does not read back");
  p.core_regs[dead].mode = AckMode::kNever;

  // Core code rise on the dead regulator, timed at the ports
  request(h, dead, 50);
  if (!h.wait_until([&](Harness& hh) { return hh.core_vreq(dead); }, 20000, "the dead core's code request")) return;
  uint64_t rise     = h.cycles_since_reset();
  unsigned hung     = h.core_vcode(dead);
  unsigned ack_code = h.port_ack_core(dead);
  uint64_t seen     = 0;
  while (h.cycles_since_reset() < rise + kTimeout + 40) {
    uint32_t vreg = vreg_status(h, dead);
    if ((vreg & rails::kTimedOutBit) && !seen) seen = h.cycles_since_reset();
    if (!(vreg & rails::kPendingBit)) h.fail("VREG_STATUS.PENDING clear while the request hangs");
  }
  // A read returns the state of its first access cycle, which is two cycles
  // before the harness counts it complete
  if (!seen) {
    h.fail("VREG_STATUS.TIMED_OUT never set, request at %u rose in cycle %llu", hung,
           static_cast<unsigned long long>(rise));
  } else if (seen - 2 < rise + kTimeout || seen - 2 > rise + kTimeout + 4) {
    h.fail("VREG_STATUS.TIMED_OUT first read set in cycle %llu, request rose in cycle %llu, timeout %u",
           static_cast<unsigned long long>(seen - 2), static_cast<unsigned long long>(rise), kTimeout);
  }
  h.info("core %d: request at %u rose in cycle %llu, TIMED_OUT first read in cycle %llu", dead, hung,
         static_cast<unsigned long long>(rise), static_cast<unsigned long long>(seen - 2));
  uint32_t fault  = h.read(rails::kVregFault).data;
  uint32_t status = h.read(kRegStatus).data;
  if (fault != (1u << dead)) h.fail("VREG_FAULT 0x%08x, expected only core %d", fault, dead);
  if (!(status & kStCoreFault)) h.fail("STATUS.CORE_FAULT clear after the timeout");
  if (status & (kStRegFault | kStClkFault)) h.fail("STATUS 0x%08x: rail or clock fault on a core regulator timeout", status);
  h.step(2);
  if (!h.irq()) h.fail("irq_o low with STATUS.CORE_FAULT and its enable set");
  h.write(rails::kVregTimeout, rails::kVregTimeoutReset);

  // The other cores move while the dead one stays frozen
  unsigned frozen_ratio = h.port_ack_ratio(dead);
  auto     frozen       = [&, dead](Harness& hh) {
    if (hh.core_vreq(dead) && hh.core_vcode(dead) != hung) hh.fail("frozen core %d: new core code request", dead);
    if (hh.ratio_req(dead) && hh.ratio(dead) > frozen_ratio) hh.fail("frozen core %d: ratio rise", dead);
  };
  bool watching = true;
  h.add_checker([&](Harness& hh) {
    if (watching) frozen(hh);
  });
  for (int round = 0; round < 4; ++round) {
    for (int c = 0; c < n; ++c) {
      if (c != dead) request(h, c, p.uniform(8, 63));
    }
    bool reached = h.wait_until(
        [&](Harness& hh) {
          for (int c = 0; c < n; ++c) {
            if (c == dead) continue;
            if (hh.plants().clocks[c].present != m.target(c) || hh.plants().core_regs[c].present != core_target(m, c) ||
                hh.ratio_req(c) || hh.core_vreq(c))
              return false;
          }
          return !hh.rail_req();
        },
        60000, "the other cores at their targets");
    if (!reached) dump(h);
    unsigned need = hung + m.headroom();
    if (h.plants().regulator.present < need)
      h.fail("rail at %u below the dead core's requested code %u plus HEADROOM", h.plants().regulator.present, hung);
  }
  // A decrease of the frozen core's ratio is still allowed
  if (frozen_ratio <= m.ratio_min()) h.fail("frozen core %d at ratio %u, no decrease to make", dead, frozen_ratio);
  request(h, dead, m.ratio_min());
  h.wait_until([&](Harness& hh) { return hh.plants().clocks[dead].present == hh.model().ratio_min() && !hh.ratio_req(dead); },
               20000, "the frozen core's ratio decrease");
  frozen_ratio = m.ratio_min();
  if (h.read(rails::kVregFault).data != (1u << dead)) h.fail("VREG_FAULT changed while the others moved");

  // W1C clear, then the late acknowledge
  h.write(kRegStatus, kStCoreFault);
  h.write(rails::kVregFault, 1u << dead);
  watching = false;
  if (h.read(rails::kVregFault).data != 0) h.fail("VREG_FAULT not cleared by W1C");
  h.step(2);
  if (h.irq()) h.fail("irq_o high after the fault was cleared");
  uint32_t vreg = vreg_status(h, dead);
  if (!(vreg & rails::kTimedOutBit) || !(vreg & rails::kPendingBit) || rails::req_code(vreg) != hung ||
      rails::ack_code(vreg) != ack_code)
    h.fail("VREG_STATUS 0x%08x after the clear, request at %u still outstanding", vreg, hung);
  p.core_regs[dead].mode = AckMode::kNormal;
  if (!h.wait_until([&](Harness& hh) { return hh.port_ack_core(dead) == hung; }, 20000, "the late acknowledge")) return;
  vreg = vreg_status(h, dead);
  if (rails::ack_code(vreg) != hung && !(vreg & rails::kPendingBit))
    h.fail("VREG_STATUS.ACK_CODE %u after the late acknowledge of %u", rails::ack_code(vreg), hung);
  settle(h);
  vreg = vreg_status(h, dead);
  if (vreg & rails::kTimedOutBit) h.fail("VREG_STATUS.TIMED_OUT set after the late acknowledge");
  if (h.read(rails::kVregFault).data != 0) h.fail("VREG_FAULT set again after the late acknowledge");
  h.info("core %d frozen at core code %u through four rounds of the other cores, released by the clear", dead, hung);
}

// A late acknowledge and the W1C clear of the core's VREG_FAULT bit in one
// cycle t, then a new target: ACK_CODE takes the late code, TIMED_OUT clears,
// the bit stays clear, and the next core code request is for the new target
MVP_TEST(rail_clear_with_late_ack) {
  wait_boot(h);
  Plants&   p    = h.plants();
  RefModel& m    = h.model();
  int       n    = h.build().num_cores;
  int       core = p.uniform(0, n - 1);
  request(h, core, 30);
  settle(h);
  h.write(rails::kVregTimeout, 100);
  p.core_regs[core].mode = AckMode::kNever;
  request(h, core, 50);
  if (!h.wait_until([&](Harness& hh) { return (hh.read(rails::kVregFault).data >> core) & 1u; }, 20000,
                    "the core regulator fault"))
    return;
  h.write(rails::kVregTimeout, rails::kVregTimeoutReset);
  unsigned hung = h.core_vcode(core);
  h.write(kRegStatus, kStCoreFault);
  CoreRegulator& reg = p.core_regs[core];
  h.wait_until([&](Harness&) { return reg.busy && reg.present == reg.target; }, 4000, "the dead regulator's slew");

  // Clear write in its access cycle t with the acknowledge first high in t
  h.apb_begin(true, rails::kVregFault, 1u << core);
  h.step();
  uint64_t t = h.cycles_since_reset();
  reg.mode   = AckMode::kNormal;
  reg.busy   = false;
  reg.ack    = true;
  reg.acked  = reg.target;
  reg.wait   = -1;
  ++reg.handshakes;
  h.step();
  if (h.apb_busy() || h.apb_last().slverr) h.fail("VREG_FAULT clear not completed in cycle %llu", static_cast<unsigned long long>(t));
  if (h.port_ack_core(core) != hung) h.fail("late acknowledge in cycle %llu not taken at the ports", static_cast<unsigned long long>(t));

  // The next core code request of the core
  unsigned first_code = 0;
  bool     seen       = false;
  bool     prev       = h.core_vreq(core);
  h.add_checker([&](Harness& hh) {
    if (!seen && hh.core_vreq(core) && !prev) {
      seen       = true;
      first_code = hh.core_vcode(core);
    }
    prev = hh.core_vreq(core);
  });
  request(h, core, 12);
  uint32_t vreg  = vreg_status(h, core);
  uint32_t fault = h.read(rails::kVregFault).data;
  if (rails::ack_code(vreg) != hung || (vreg & rails::kTimedOutBit))
    h.fail("VREG_STATUS 0x%08x after the late acknowledge of %u in the clear's cycle", vreg, hung);
  if (fault & (1u << core)) h.fail("VREG_FAULT 0x%08x after its clear in the acknowledge's cycle", fault);
  settle(h);
  if (!seen) {
    h.fail("no core code request after the clear");
  } else if (first_code != core_target(m, core)) {
    h.fail("first core code request after the clear at %u, new target %u", first_code, core_target(m, core));
  }
  h.info("core %d: late acknowledge of %u and the clear in cycle %llu, next request at %u", core, hung,
         static_cast<unsigned long long>(t), first_code);
}

// A core regulator request timed out across a V/F adoption. The W1C clear
// of the core's VREG_FAULT bit falls in the cycle the timeout sets it, then a
// group that needs more core code at the frozen core's ratio than its held
// code is adopted by lowering that ratio, and the late acknowledge arrives a
// control period after the adoption started
MVP_TEST(rail_adopt_past_timeout) {
  wait_boot(h);
  Plants&   p    = h.plants();
  RefModel& m    = h.model();
  int       n    = h.build().num_cores;
  int       dead = p.uniform(0, n - 1);
  constexpr unsigned kTimeout      = 100;  // below 128, so the tick is one cycle
  constexpr unsigned kStartRatio   = 20;
  constexpr unsigned kDeadRatio    = 40;
  const uint64_t     period_cycles = 8 * RefModel::kIntervalCycles;

  Group old_group = reset_group();
  if (h.read(kVfCfgActive).data != cfg_word(old_group)) h.fail("VF_CFG_ACTIVE not at its reset value");
  for (int c = 0; c < n; ++c) request(h, c, kStartRatio);
  if (!settle(h)) return;

  // Core code rise on the dead regulator, timed at the ports
  h.write(rails::kVregTimeout, kTimeout);
  p.core_regs[dead].mode = AckMode::kNever;
  request(h, dead, kDeadRatio);
  if (!h.wait_until([&](Harness& hh) { return hh.core_vreq(dead); }, 20000, "the dead core's code request")) return;
  uint64_t rise = h.cycles_since_reset();
  unsigned hung = h.core_vcode(dead);
  unsigned held = h.port_ack_core(dead);
  if (hung != old_group.need(kDeadRatio)) h.fail("core %d: core code request at %u, need %u", dead, hung, old_group.need(kDeadRatio));
  if (held != old_group.need(kStartRatio)) h.fail("core %d: acknowledged core code %u, need %u", dead, held, old_group.need(kStartRatio));

  // The hardware set of the VREG_FAULT bit is made in cycle rise + kTimeout,
  // the cycle TIMED_OUT first reads set, so the W1C access goes there. A read
  // returns its access cycle's state two cycles before it completes.
  const uint64_t collide = rise + kTimeout;
  auto           run_to  = [&](uint64_t cycle) {
    while (h.cycles_since_reset() < cycle) h.step();
  };
  if (h.cycles_since_reset() + 1 > collide - 3) return h.fail("request rise seen too late to time the clear");
  run_to(collide - 4);
  uint32_t before = vreg_status(h, dead);
  if (!(before & rails::kPendingBit) || (before & rails::kTimedOutBit) || rails::req_code(before) != hung)
    h.fail("VREG_STATUS 0x%08x three cycles before the timeout, request at %u", before, hung);
  if (h.cycles_since_reset() != collide - 1)
    return h.fail("clear cannot start in cycle %llu", static_cast<unsigned long long>(collide - 1));
  h.apb_begin(true, rails::kVregFault, 1u << dead);
  h.step();
  if (h.cycles_since_reset() != collide) h.fail("clear access not in cycle %llu", static_cast<unsigned long long>(collide));
  while (h.apb_busy()) h.step();
  if (h.apb_last().slverr) h.fail("VREG_FAULT clear refused");
  uint32_t fault = h.read(rails::kVregFault).data;
  uint32_t vreg  = vreg_status(h, dead);
  if (fault != (1u << dead))
    h.fail("VREG_FAULT 0x%08x after a clear in the cycle of the hardware set, expected core %d set", fault, dead);
  if (!(vreg & rails::kTimedOutBit) || !(vreg & rails::kPendingBit))
    h.fail("VREG_STATUS 0x%08x after the timeout, request at %u outstanding", vreg, hung);
  if (!(h.read(kRegStatus).data & kStCoreFault)) h.fail("STATUS.CORE_FAULT clear after the timeout");
  h.info("core %d: request at %u rose in cycle %llu, VREG_FAULT clear written in cycle %llu, reads 0x%08x", dead, hung,
         static_cast<unsigned long long>(rise), static_cast<unsigned long long>(collide), fault);
  h.write(rails::kVregTimeout, rails::kVregTimeoutReset);

  // Frozen core watched at the ports
  Group next = reset_group();
  for (unsigned r = 0; r < 64; ++r) next.codes[r] = static_cast<uint8_t>(110 + 2 * r);
  unsigned limit = kStartRatio;
  while (limit > 0 && std::max(old_group.need(limit), next.need(limit)) > held) --limit;
  if (std::max(old_group.need(kStartRatio), next.need(kStartRatio)) <= held)
    return h.fail("new group needs no more than the held code at ratio %u", kStartRatio);
  unsigned lowest    = kStartRatio;
  unsigned last_req  = kStartRatio;
  int      decreases = 0;
  bool     prev_req  = false;
  bool     watching  = true;
  h.add_checker([&](Harness& hh) {
    if (!watching) return;
    if (hh.core_vreq(dead) && hh.core_vcode(dead) != hung) hh.fail("frozen core %d: new core code request", dead);
    bool req = hh.ratio_req(dead);
    if (req && !prev_req) {
      unsigned ratio = hh.ratio(dead);
      if (ratio >= last_req) hh.fail("frozen core %d: ratio request %u after %u", dead, ratio, last_req);
      last_req = ratio;
      lowest   = std::min(lowest, ratio);
      ++decreases;
    }
    prev_req = req;
  });

  // Adoption with the request outstanding
  if (!commit_group(h, next, commit_ok(next, old_group))) return;
  uint64_t commit_cycle = h.cycle();
  uint64_t adopt_start  = 0;
  bool     adopted      = false;
  while (!adopted && h.cycle() - commit_cycle < 3 * period_cycles) {
    if (!adopt_start && (h.read(kRegRailStatus).data & kAdoptingBit)) {
      adopt_start = h.cycle();
      if (!h.core_vreq(dead) || h.port_ack_core(dead) != held) h.fail("dead core's request ended before the adoption");
    }
    adopted = !(h.read(kRegCommit).data & MVP_COMMIT_VF_MASK);
  }
  if (!adopted) return h.fail("group not adopted within three control periods with the held code covering ratio %u", limit);
  if (!adopt_start) h.fail("RAIL_STATUS.ADOPTING never read set before the switch");
  if (!h.core_vreq(dead) || h.port_ack_core(dead) != held) h.fail("dead core acknowledged before the switch");
  uint32_t cfg = h.read(kVfCfgActive).data;
  if (cfg != cfg_word(next)) h.fail("VF_CFG_ACTIVE 0x%08x after adoption, committed 0x%08x", cfg, cfg_word(next));
  h.wait_until([&](Harness& hh) { return !hh.ratio_req(dead) && hh.plants().clocks[dead].idle(); }, 4000,
               "the frozen core's clock handshake");
  if (h.plants().clocks[dead].present != limit)
    h.fail("frozen core %d at ratio %u after the adoption, held code %u covers ratio %u", dead,
           h.plants().clocks[dead].present, held, limit);
  if (lowest != limit) h.fail("frozen core %d: lowest ratio request %u, expected %u", dead, lowest, limit);
  h.info("core %d: ratio %u to %u in %d requests, adopted %llu cycles after the commit with the fault set", dead,
         kStartRatio, lowest, decreases, static_cast<unsigned long long>(h.cycle() - commit_cycle));

  // Clear and late acknowledge, a control period after the adoption started
  if (h.cycle() < adopt_start + period_cycles) h.step(static_cast<int>(adopt_start + period_cycles - h.cycle()));
  if (h.plants().clocks[dead].present != limit || h.ratio_req(dead)) h.fail("frozen core %d moved after the switch", dead);
  if (h.read(rails::kVregFault).data != (1u << dead)) h.fail("VREG_FAULT changed while the core was frozen");
  h.write(rails::kVregFault, 1u << dead);
  h.write(kRegStatus, kStCoreFault);
  watching = false;
  if (h.read(rails::kVregFault).data != 0) h.fail("VREG_FAULT not cleared by W1C");
  p.core_regs[dead].mode = AckMode::kNormal;
  if (!h.wait_until([&](Harness& hh) { return hh.port_ack_core(dead) == hung; }, 20000, "the late acknowledge")) return;
  settle(h);
  vreg = vreg_status(h, dead);
  if (vreg & rails::kTimedOutBit) h.fail("VREG_STATUS.TIMED_OUT set after the late acknowledge");
  if (h.read(rails::kVregFault).data != 0) h.fail("VREG_FAULT set again after the late acknowledge");
  if (h.plants().core_regs[dead].present != next.need(m.target(dead)))
    h.fail("core %d settled at core code %u, need %u", dead, h.plants().core_regs[dead].present,
           next.need(m.target(dead)));
}

// A rail timeout, then a clock timeout on one core, each with the blocked and
// the allowed requests checked at the ports
MVP_TEST(rail_timeouts) {
  wait_boot(h);
  Plants&   p = h.plants();
  RefModel& m = h.model();
  int       n = h.build().num_cores;
  for (int c = 0; c < n; ++c) request(h, c, 20);
  settle(h);

  // Rail timeout: no rail request, no core code rise, no ratio rise
  h.write(kRegDvfsTimeout, MVP_FIELD_PUT(MVP_DVFS_TIMEOUT_REG, 300) | MVP_FIELD_PUT(MVP_DVFS_TIMEOUT_CLK, 0x400));
  p.regulator.mode = AckMode::kLate;
  p.regulator.late_delay = 3000;
  request(h, 0, 50);
  if (!h.wait_until([](Harness& hh) { return (hh.read(kRegStatus).data & kStRegFault) != 0; }, 5000,
                    "STATUS.REG_FAULT"))
    return;
  unsigned hung = h.rail_vcode();
  if (!h.rail_req()) h.fail("rail request withdrawn at the timeout");
  int rises = 0, falls = 0;
  bool watching = true;
  std::vector<unsigned> ack_core(n), ack_ratio(n);
  for (int c = 0; c < n; ++c) {
    ack_core[c]  = h.port_ack_core(c);
    ack_ratio[c] = h.port_ack_ratio(c);
  }
  h.add_checker([&](Harness& hh) {
    if (!watching) return;
    for (int c = 0; c < hh.build().num_cores; ++c) {
      if (hh.core_vreq(c) && hh.core_vcode(c) > hh.port_ack_core(c)) {
        hh.fail("core %d: core code rise to %u under a rail fault", c, hh.core_vcode(c));
        watching = false;
      }
      if (hh.ratio_req(c) && hh.ratio(c) > hh.port_ack_ratio(c)) {
        hh.fail("core %d: ratio rise to %u under a rail fault", c, hh.ratio(c));
        watching = false;
      }
    }
  });
  // Allowed: decreases of ratio and core code on the other cores
  for (int c = 1; c < n; ++c) request(h, c, 8);
  h.wait_until(
      [&](Harness& hh) {
        for (int c = 1; c < n; ++c) {
          if (hh.port_ack_ratio(c) != hh.model().target(c) || hh.port_ack_core(c) != core_target(hh.model(), c) ||
              hh.ratio_req(c) || hh.core_vreq(c))
            return false;
        }
        return true;
      },
      20000, "ratio and core code decreases under the rail fault");
  for (int c = 1; c < n; ++c) {
    if (h.port_ack_core(c) < ack_core[c]) ++falls;
    if (h.port_ack_ratio(c) < ack_ratio[c]) ++falls;
  }
  if (falls != 2 * (n - 1)) h.fail("%d of %d decreases taken under the rail fault", falls, 2 * (n - 1));

  // Blocked: rises on the other cores, watched by the checker above
  for (int c = 1; c < n; ++c) request(h, c, 40);
  h.step(600);
  unsigned base = m.table_code(m.ratio_min()) + m.guard();
  for (int c = 1; c < n; ++c) {
    if (h.port_ack_ratio(c) > m.ratio_min() || h.port_ack_core(c) > base) ++rises;
  }
  if (rises) h.fail("%d cores rose under the rail fault", rises);
  if (!h.rail_req() || h.rail_vcode() != hung) h.fail("outstanding rail request at %u lost", hung);
  h.info("%d decreases taken under the rail fault", falls);

  // Late acknowledge, clear, and on to the targets
  h.wait_until([&](Harness& hh) { return hh.port_ack_rail() == hung; }, 5000, "the late rail acknowledge");
  p.regulator.mode = AckMode::kNormal;
  watching = false;
  h.write(kRegStatus, kStRegFault);
  for (int c = 0; c < n; ++c) request(h, c, 30);
  settle(h);

  // Clock timeout on one core: its code decreases wait for the acknowledge,
  // and the rail comes down past it only as far as its code plus HEADROOM
  int slow  = p.uniform(0, n - 1);
  int other = (slow + 1) % n;
  for (int c = 0; c < n; ++c) request(h, c, c == slow ? 30 : 45);
  settle(h);
  const unsigned room      = m.headroom();
  const unsigned slow_code = core_target(m, slow);
  const unsigned rail_high = h.port_ack_rail();
  h.write(kRegDvfsTimeout, MVP_FIELD_PUT(MVP_DVFS_TIMEOUT_REG, 0x2000) | MVP_FIELD_PUT(MVP_DVFS_TIMEOUT_CLK, 100));
  p.clocks[slow].mode = AckMode::kNever;
  request(h, slow, 8);
  if (!h.wait_until([&](Harness& hh) { return (hh.read(core_reg(slow, kDvfsStatus)).data & MVP_DVFS_STATUS_TIMED_OUT_MASK) != 0; },
                    3000, "DVFS_STATUS.TIMED_OUT"))
    return;
  if (h.port_ack_core(slow) != slow_code || h.core_vreq(slow))
    h.fail("core %d: core code %u, request %d at the clock timeout, expected %u and idle", slow, h.port_ack_core(slow),
           h.core_vreq(slow), slow_code);

  // Watched until the clock acknowledge, each kind reported once
  struct ClockWatch {
    bool on        = true;
    bool code_seen = false;
    bool rail_seen = false;
  };
  auto clock_watch = std::make_shared<ClockWatch>();
  h.add_checker([clock_watch, slow, slow_code, room](Harness& hh) {
    if (!clock_watch->on) return;
    if (hh.ratio_ack(slow)) {
      clock_watch->on = false;
      return;
    }
    if (hh.core_vreq(slow) && hh.core_vcode(slow) < slow_code && !clock_watch->code_seen) {
      clock_watch->code_seen = true;
      hh.fail("core %d: core code decrease to %u during its clock timeout", slow, hh.core_vcode(slow));
    }
    if (hh.rail_req() && hh.rail_vcode() < slow_code + room && !clock_watch->rail_seen) {
      clock_watch->rail_seen = true;
      hh.fail("rail request at %u during the clock timeout on core %d, below its code %u plus HEADROOM %u",
              hh.rail_vcode(), slow, slow_code, room);
    }
  });

  // The other cores fall in two steps, first with one of them still above
  // the slow core's code, then all below it. The rail must follow down to
  // the larger of the slow core's code and the other cores' codes, plus
  // HEADROOM.
  const unsigned other_ratio[2] = {38, 8};
  unsigned       rail_before    = rail_high;
  for (int round = 0; round < 2; ++round) {
    for (int c = 0; c < n; ++c) {
      if (c != slow) request(h, c, c == other ? other_ratio[round] : 8);
    }
    unsigned want = slow_code;
    for (int c = 0; c < n; ++c) {
      if (c != slow) want = std::max(want, core_target(m, c));
    }
    want += room;
    if (want >= rail_before) return h.fail("test setup: rail %u expected after the fall, from %u", want, rail_before);
    bool lowered = h.wait_until(
        [&](Harness& hh) {
          for (int c = 0; c < n; ++c) {
            if (c == slow) continue;
            if (hh.port_ack_ratio(c) != hh.model().target(c) || hh.ratio_req(c)) return false;
            if (hh.port_ack_core(c) != core_target(hh.model(), c) || hh.core_vreq(c)) return false;
          }
          return !hh.rail_req() && hh.port_ack_rail() == want;
        },
        30000, "the other cores and the rail during the clock timeout");
    if (!lowered) {
      dump(h);
      h.info("rail acknowledged at %u, expected %u", h.port_ack_rail(), want);
      break;
    }
    h.step(300);
    if (h.rail_req() || h.port_ack_rail() != want)
      h.fail("rail moved from %u during the clock timeout (request %d at %u)", want, h.rail_req(), h.rail_vcode());
    h.info("rail lowered from %u to %u past the timed-out core %d at core code %u", rail_before, want, slow, slow_code);
    rail_before = want;
  }

  // Still timed out, with the core code held and its target below it
  uint32_t dvfs = h.read(core_reg(slow, kDvfsStatus)).data;
  uint32_t vreg = vreg_status(h, slow);
  uint32_t held = slow_code | (slow_code << rails::kReqShift) | (core_target(m, slow) << rails::kTargetShift);
  if (!(dvfs & MVP_DVFS_STATUS_TIMED_OUT_MASK)) h.fail("core %d: TIMED_OUT clear before the acknowledge", slow);
  if (vreg != held) h.fail("core %d: VREG_STATUS 0x%08x during the clock timeout, expected 0x%08x", slow, vreg, held);
  if (!clock_watch->on) h.fail("core %d: clock acknowledge seen while the plant held it", slow);

  // Late acknowledge, then the core code and the rail come down
  p.clocks[slow].mode = AckMode::kNormal;
  h.wait_until([&](Harness& hh) { return hh.port_ack_ratio(slow) == hh.model().target(slow); }, 6000,
               "the late clock acknowledge");
  clock_watch->on = false;
  h.step(4);
  if (h.read(core_reg(slow, kDvfsStatus)).data & MVP_DVFS_STATUS_TIMED_OUT_MASK)
    h.fail("core %d: TIMED_OUT still set after the acknowledge", slow);
  h.write(kRegStatus, kStClkFault);
  settle(h);
}

// ============================================================================
// Review findings
// ============================================================================
// P1: reset values, the refused group, and the largest accepted groups with a
// core at its top ratio through a reset with the plants running
MVP_TEST(rail_review_p1) {
  wait_boot(h);
  Plants& p = h.plants();
  int     n = h.build().num_cores;
  uint32_t cfg = h.read(kVfCfgActive).data;
  if (MVP_FIELD_GET(cfg, MVP_VF_CFG_VMAX) != 240 || MVP_FIELD_GET(cfg, MVP_VF_CFG_GUARD) != 4 ||
      (cfg & rails::kHeadroomMask) >> rails::kHeadroomShift != 8)
    h.fail("VF_CFG_ACTIVE 0x%08x, expected VMAX 240, HEADROOM 8, GUARD 4", cfg);

  Group active = reset_group();
  Group bad    = reset_group();
  bad.headroom    = 2;
  bad.codes[63]   = 234;
  commit_group(h, bad, false);

  // Largest accepted groups: VMAX less HEADROOM at 232, the top ratio at it
  Group wide = reset_group();
  for (unsigned r = 0; r < 64; ++r) wide.codes[r] = static_cast<uint8_t>(102 + 2 * r);
  wide.codes[63] = 228;
  Group flat = reset_group();
  flat.vmax      = 232;
  flat.headroom  = 0;
  flat.guard     = 0;
  for (unsigned r = 0; r < 64; ++r) flat.codes[r] = static_cast<uint8_t>(std::min(232u, 110 + 2 * r));
  for (const Group* g : {&wide, &flat}) {
    bool ok = commit_ok(*g, active);
    if (!ok) h.fail("test group refused by the test's own check");
    if (!commit_group(h, *g, true)) continue;
    if (!wait_adopted(h, *g, 40000)) h.fail("V/F group not adopted");
    active = *g;
    p.set_ack_delays(p.uniform(2, 8), p.uniform(5, 30), p.uniform(10, 60));
    p.randomize_core_regs(p.uniform(2, 10), p.uniform(2, 20));
    for (int c = 0; c < n; ++c) request(h, c, c == 0 ? 63 : p.uniform(8, 63));
    settle(h);
    if (h.plants().clocks[0].present != 63) h.fail("core 0 at ratio %u, not its top ratio", h.plants().clocks[0].present);

    // Reset with the plants running, settled and again in mid-transition
    uint64_t before = h.fv_violations();
    h.reset(p.uniform(1, 5));
    wait_boot(h);
    for (int c = 0; c < n; ++c) request(h, c, c == 0 ? 63 : p.uniform(8, 63));
    settle(h);
    for (int c = 0; c < n; ++c) request(h, c, c % 2 ? 8 : 63);
    h.step(p.uniform(20, 400));
    h.reset(p.uniform(1, 5));
    wait_boot(h);
    if (h.fv_violations() != before) h.fail("invariant broken during the resynchronizations");
    // Reset brings back the reset group
    active = reset_group();
    h.info("group VMAX %u HEADROOM %u GUARD %u: two resets with core 0 at ratio 63", g->vmax, g->headroom, g->guard);
  }
}

// P2 (a): an adoption that raises CODE[25] from 172 to 176, with a cut to
// ratio 25 during the rail rise; the core code keeps the higher need of the
// two groups from the cut to the switch
MVP_TEST(rail_review_p2a) {
  wait_boot(h);
  Plants&   p = h.plants();
  RefModel& m = h.model();
  int       n = h.build().num_cores;
  Group old_group = reset_group();
  for (unsigned r = 0; r < 64; ++r) old_group.codes[r] = static_cast<uint8_t>(std::min(220u, 122 + 2 * r));
  if (!commit_group(h, old_group, commit_ok(old_group, reset_group()))) return;
  if (!wait_adopted(h, old_group, 40000)) return h.fail("first group not adopted");
  Group new_group = old_group;
  for (unsigned r = 25; r < 64; ++r) new_group.codes[r] = static_cast<uint8_t>(std::min(224u, old_group.codes[r] + 4u));
  if (old_group.codes[25] != 172 || new_group.codes[25] != 176) return h.fail("test tables wrong");

  // Each round adopts the raised table with the cut, then the old one back,
  // which needs no rail rise
  for (int round = 0; round < 2; ++round) {
    if (round > 0) {
      if (!commit_group(h, old_group, commit_ok(old_group, new_group))) return;
      if (!wait_adopted(h, old_group, 40000)) return h.fail("old group not adopted back");
    }
    for (int c = 0; c < n; ++c) request(h, c, 40);
    settle(h);
    // Slow rail rise so the cut lands inside it
    p.regulator.slew_cycles = 30;
    Group& next = new_group;
    Group& prev = old_group;
    if (!commit_group(h, next, commit_ok(next, prev))) return;
    if (!h.wait_until([](Harness& hh) { return hh.rail_req() && hh.rail_vcode() > hh.port_ack_rail(); }, 40000,
                      "the adoption's rail rise"))
      return;
    h.write(core_reg(0, kCoreReq), core_req(25, 8, 1));
    bool during = (h.read(kRegRailStatus).data & kAdoptingBit) != 0;
    if (!during) h.info("round %d: ADOPTING already clear at the cut", round);

    // From the cut to the switch both groups count for core 0. The switch is
    // seen only through COMMIT, so a low code is a failure when a later COMMIT
    // read still showed the group pending, or when the new group needs 180 too.
    uint64_t cut       = h.cycle();
    uint64_t first_low = 0;
    unsigned low_ratio = 0, low_code = 0;
    bool     watching  = true;
    h.add_checker([&](Harness& hh) {
      if (!watching || first_low) return;
      unsigned f    = hh.plants().clocks[0].real_ratio(hh.ratio_req(0), hh.ratio(0));
      unsigned v    = hh.plants().core_regs[0].real_code(hh.core_vreq(0), hh.core_vcode(0));
      unsigned need = std::max(old_group.need(f), new_group.need(f));
      if (f <= 25 && v < need) {
        first_low = hh.cycle();
        low_ratio = f;
        low_code  = v;
      }
    });
    uint64_t last_pending = 0;
    bool     adopted      = false;
    while (!adopted && h.cycle() - cut < 40000) {
      adopted = !(h.read(kRegCommit).data & MVP_COMMIT_VF_MASK);
      if (!adopted) last_pending = h.cycle() - 2;
    }
    if (!adopted) h.fail("group not adopted after the cut");
    if (first_low && (first_low < last_pending || next.need(25) == 180))
      h.fail("core 0 at ratio %u with core code %u, %llu cycles after the cut, both groups need %u", low_ratio,
             low_code, static_cast<unsigned long long>(first_low - cut),
             std::max(old_group.need(low_ratio), new_group.need(low_ratio)));
    uint32_t cfg = h.read(kVfCfgActive).data;
    if (cfg != cfg_word(next)) h.fail("VF_CFG_ACTIVE 0x%08x after adoption, committed 0x%08x", cfg, cfg_word(next));
    watching = false;
    p.regulator.slew_cycles = 2;
    settle(h);
    if (h.plants().core_regs[0].present != next.need(25))
      h.fail("core 0 settled at core code %u, need %u", h.plants().core_regs[0].present, next.need(25));
    h.info("round %d: cut during the adoption %s, core code %u after it", round, during ? "taken" : "late",
           h.plants().core_regs[0].present);
    (void)m;
  }
}

// P2 (b): a dead core regulator during a commit that raises HEADROOM from 6
// to 12, with a late acknowledge during the fault. A group the faulted core
// fits is adopted; one it cannot fit stays pending until the fault clears.
MVP_TEST(rail_review_p2b) {
  wait_boot(h);
  Plants&   p = h.plants();
  RefModel& m = h.model();
  int       n = h.build().num_cores;

  Group low_room = reset_group();
  low_room.vmax     = 238;
  low_room.headroom = 6;
  for (unsigned r = 0; r < 64; ++r) low_room.codes[r] = static_cast<uint8_t>(std::min(228u, 104 + 2 * r));
  if (!commit_group(h, low_room, commit_ok(low_room, reset_group()))) return;
  if (!wait_adopted(h, low_room, 40000)) return h.fail("HEADROOM 6 group not adopted");

  // Two cases: the new group fits the faulted core, and it does not
  for (int fits = 1; fits >= 0; --fits) {
    for (int c = 0; c < n; ++c) request(h, c, 20);
    settle(h);
    int dead = p.uniform(0, n - 1);
    p.core_regs[dead].mode = AckMode::kNever;
    h.write(rails::kVregTimeout, 100);
    request(h, dead, 59);  // core code 226, the one the review names
    unsigned hung_code = core_target(m, dead);
    if (!h.wait_until([&](Harness& hh) { return (hh.read(rails::kVregFault).data >> dead) & 1u; }, 40000,
                      "the dead core's fault"))
      return;
    h.write(rails::kVregTimeout, rails::kVregTimeoutReset);
    if (h.core_vcode(dead) != hung_code)
      h.fail("core %d: core code request at %u, target %u", dead, h.core_vcode(dead), hung_code);

    Group high_room = low_room;
    high_room.vmax     = fits ? 240 : 236;
    high_room.headroom = 12;
    for (unsigned r = 0; r < 64; ++r) high_room.codes[r] = static_cast<uint8_t>(std::min(224u, 104 + 2 * r));
    if (!commit_group(h, high_room, commit_ok(high_room, low_room))) return;

    // Late acknowledge while the fault is still set
    h.step(p.uniform(0, 600));
    p.core_regs[dead].mode = AckMode::kNormal;
    h.wait_until([&](Harness& hh) { return hh.port_ack_core(dead) == hung_code; }, 4000, "the late acknowledge");

    // Adoption, or none until the clear; checked at each COMMIT read against
    // the port view of the new group
    unsigned periods  = 3;
    uint64_t horizon  = periods * 8 * RefModel::kIntervalCycles;
    uint64_t start    = h.cycle();
    bool     adopted  = false;
    while (h.cycle() - start < horizon && !adopted) {
      h.step(10);
      adopted = !(h.read(kRegCommit).data & MVP_COMMIT_VF_MASK);
    }
    if (adopted) {
      unsigned top = 0;
      for (int c = 0; c < n; ++c) top = std::max(top, std::max(h.port_ack_core(c), h.core_vreq(c) ? h.core_vcode(c) : 0u));
      if (top + high_room.headroom > h.port_ack_rail())
        h.fail("adopted with a core code %u plus HEADROOM %u above the rail %u", top, high_room.headroom,
               h.port_ack_rail());
    }
    if (fits && !adopted) h.fail("group that fits the faulted core not adopted within %u control periods", periods);
    if (!fits && adopted) h.fail("group the faulted core cannot fit adopted while the fault is set");
    if (!fits) {
      if (!h.write(kVfCfgShadow, cfg_word(low_room)).slverr) h.fail("VF_CFG_SHADOW write taken while pending");
    }
    h.info("HEADROOM 12 with VMAX %u: %s while core %d is faulted", high_room.vmax,
           adopted ? "adopted" : "pending", dead);

    // Clear the fault; a pending group is then adopted
    h.write(rails::kVregFault, 1u << dead);
    h.write(kRegStatus, kStCoreFault);
    if (!adopted && !wait_adopted(h, high_room, 80000)) h.fail("group not adopted after the fault was cleared");
    settle(h);

    // Back to the HEADROOM 6 group for the next case
    if (!commit_group(h, low_room, commit_ok(low_room, high_room))) return;
    if (!wait_adopted(h, low_room, 60000)) return h.fail("HEADROOM 6 group not adopted again");
  }
}

// ============================================================================
// Reset
// ============================================================================
// A reset of the block in mid core-regulator handshake, with an access in the
// first cycle after it, then a core regulator's own reset in mid-handshake
// for each way it can answer afterwards
MVP_TEST(rail_reset_mid_handshake) {
  wait_boot(h);
  Plants& p = h.plants();
  int     n = h.build().num_cores;
  for (int round = 0; round < 6; ++round) {
    p.randomize_core_regs(20, 40);
    for (int c = 0; c < n; ++c) request(h, c, h.model().target(c) > 20 ? 8 : p.uniform(30, 63));
    if (!h.wait_until(
            [&](Harness& hh) {
              for (int c = 0; c < n; ++c) {
                if (hh.core_vreq(c)) return true;
              }
              return false;
            },
            40000, "a core regulator request"))
      return;
    h.step(p.uniform(0, 6));
    h.reset(p.uniform(1, 4));

    // The first access after reset completes normally
    uint32_t addr = round % 3 == 0 ? core_reg(p.uniform(0, n - 1), rails::kVregStatus)
                                   : (round % 3 == 1 ? rails::kVregTimeout : rails::kVregFault);
    uint32_t want = round % 3 == 0 ? rails::kVregStatusReset : (round % 3 == 1 ? rails::kVregTimeoutReset : 0u);
    ApbResult r = h.read(addr);
    if (r.slverr || r.data != want)
      h.fail("first read after reset of 0x%03x: 0x%08x%s, expected 0x%08x", addr, r.data, r.slverr ? " with PSLVERR" : "",
             want);
    if (r.cycles != 3) h.fail("first read after reset took %d cycles", r.cycles);
    wait_boot(h);
  }
  for (int c = 0; c < n; ++c) request(h, c, 30);
  settle(h);

  // A core regulator reset on its own in mid-handshake
  const ResetAnswer answers[] = {ResetAnswer::kRetake, ResetAnswer::kAtOnce, ResetAnswer::kIgnore};
  for (ResetAnswer answer : answers) {
    int core = p.uniform(0, n - 1);
    p.core_regs[core].reset_answer = answer;
    p.core_regs[core].slew_cycles  = 20;
    request(h, core, h.model().target(core) > 30 ? 12 : 50);
    if (!h.wait_until([&](Harness& hh) { return hh.core_vreq(core) && hh.plants().core_regs[core].busy; }, 20000,
                      "the core regulator busy"))
      return;
    h.step(p.uniform(0, 10));
    p.core_regs[core].hold_reset(p.uniform(2, 30));
    if (answer != ResetAnswer::kIgnore) {
      settle(h);
      if (h.read(rails::kVregFault).data != 0) h.fail("VREG_FAULT set after the core regulator answered");
    } else {
      // The lost request times out; only a reset of the block restores it
      h.write(rails::kVregTimeout, 400);
      if (!h.wait_until([&](Harness& hh) { return (hh.read(rails::kVregFault).data >> core) & 1u; }, 20000,
                        "the lost request's fault"))
        return;
      if (!h.core_vreq(core)) h.fail("lost core regulator request withdrawn");
      h.reset(3);
      wait_boot(h);
      request(h, core, 30);
      settle(h);
    }
    p.core_regs[core].reset_answer = ResetAnswer::kRetake;
    h.info("core %d regulator reset mid-handshake, %s", core,
           answer == ResetAnswer::kRetake ? "request taken again" : answer == ResetAnswer::kAtOnce ? "acknowledged at once" : "request lost");
  }
}

// ============================================================================
// Random
// ============================================================================
// Random targets, plant latencies and V/F commits in both modes over many
// control periods
MVP_TEST(rail_random) {
  wait_boot(h);
  Plants& p = h.plants();
  int     n = h.build().num_cores;
  h.set_watchdog(4'000'000);
  Group    active   = reset_group();
  int      commits  = 0;
  int      refused  = 0;
  int      adopted  = 0;
  bool     pending  = false;
  Group    waiting;
  uint64_t periods  = 0;
  const uint64_t period_cycles = 8 * RefModel::kIntervalCycles;
  const uint64_t end = h.cycle() + 60 * period_cycles;
  while (h.cycle() < end) {
    int action = p.uniform(0, 9);
    if (action < 5) {
      int burst = p.uniform(1, n);
      for (int k = 0; k < burst; ++k) request(h, p.uniform(0, n - 1), p.uniform(0, 63));
    } else if (action == 5) {
      random_latencies(h);
    } else if (action == 6 && !pending) {
      Group g = random_group(p, active);
      int kind = p.uniform(0, 5);
      if (kind == 0) {
        g.headroom = 40;  // a large HEADROOM, taken or refused by the check
        g.vmax     = 200;
      } else if (kind == 1) {
        g.headroom = p.uniform(0, 7);  // VMAX less HEADROOM above 232, refused
        g.vmax     = 240;
      }
      bool ok = commit_ok(g, active);
      if (commit_group(h, g, ok)) {
        pending = true;
        waiting = g;
        ++commits;
      } else {
        ++refused;
      }
    } else if (action == 7) {
      h.write(kRegCtrl, p.uniform(0, 1) ? 2u : 0u);
    }
    if (pending && !(h.read(kRegCommit).data & MVP_COMMIT_VF_MASK)) {
      pending = false;
      active  = waiting;
      ++adopted;
    }
    h.step(p.uniform(50, 3000));
    periods = (h.cycle() + period_cycles - end) / period_cycles;
  }
  (void)periods;
  h.write(kRegCtrl, 0);
  random_latencies(h);
  if (pending && !wait_adopted(h, waiting, 60000)) h.fail("last group not adopted");
  settle(h, 120000);
  h.info("%d commits taken (%d adopted before the end), %d refused, %llu core-cycles on both parts", commits, adopted,
         refused, static_cast<unsigned long long>(h.headroom_core_cycles()));
  if (commits < 3) h.fail("only %d V/F commits taken", commits);
}

#else

// ============================================================================
// Without per-core rails
// ============================================================================
// The core regulator ports stay at zero (the harness, every cycle) while
// core_vack_i toggles at random, and the new registers read zero and take
// writes without an error
MVP_TEST(rail_option_off) {
  Plants& p = h.plants();
  int     n = h.build().num_cores;
  h.set_core_vack_noise(true);
  h.wait_until([](Harness& hh) { return hh.boot_done(); }, 30000, "resynchronization");

  std::vector<uint32_t> addrs = {rails::kVregTimeout, rails::kVregFault};
  for (int c = 0; c < n; ++c) {
    addrs.push_back(core_reg(c, rails::kVregStatus));
    addrs.push_back(core_reg(c, rails::kCoreCurrent));
  }
  // One failure per kind, with the first address and the count
  int         bad_reads = 0, bad_writes = 0;
  std::string first_read, first_write;
  for (int pass = 0; pass < 2; ++pass) {
    for (uint32_t addr : addrs) {
      ApbResult r = h.read(addr);
      if ((r.slverr || r.data != 0) && bad_reads++ == 0) {
        char text[96];
        snprintf(text, sizeof(text), "0x%03x reads 0x%08x%s", addr, r.data, r.slverr ? " with PSLVERR" : "");
        first_read = text;
      }
      uint32_t  data = pass ? 0xFFFFFFFFu : static_cast<uint32_t>(h.rng()());
      ApbResult w    = h.write(addr, data);
      if (w.slverr && bad_writes++ == 0) {
        char text[64];
        snprintf(text, sizeof(text), "write to 0x%03x refused", addr);
        first_write = text;
      }
    }
  }
  if (bad_reads) h.fail("%d reads of the per-core rail registers wrong without the option, first %s", bad_reads, first_read.c_str());
  if (bad_writes) h.fail("%d writes to the per-core rail registers refused without the option, first %s", bad_writes, first_write.c_str());
  if (h.read(kRegId).data & rails::kIdCoreRailEn) h.fail("ID.CORE_RAIL_EN set without per-core rails");
  h.write(kRegIrqEn, 0xFFFu);
  if (h.read(kRegIrqEn).data & kStCoreFault) h.fail("IRQ_EN.CORE_FAULT writable without per-core rails");
  h.write(kRegIrqEn, 0);

  // HEADROOM is ignored in the shadow and never reaches the active group
  Group g = reset_group();
  g.headroom = 0x5A;
  h.write(kVfCfgShadow, cfg_word(g));
  if (h.read(kVfCfgShadow).data & rails::kHeadroomMask) h.fail("VF_CFG_SHADOW keeps HEADROOM without per-core rails");
  h.write(kRegCommit, MVP_COMMIT_VF_MASK);
  h.step(static_cast<int>(9 * RefModel::kIntervalCycles));
  if (h.read(kVfCfgActive).data & rails::kHeadroomMask) h.fail("VF_CFG_ACTIVE shows HEADROOM without per-core rails");
  if (h.read(kRegStatus).data & kStCoreFault) h.fail("STATUS.CORE_FAULT set without per-core rails");

  // Targets move with core_vack_i toggling; the rail follows the shared rule
  for (int round = 0; round < 3; ++round) {
    for (int c = 0; c < n; ++c) request(h, c, p.uniform(8, 63));
    h.wait_until(
        [](Harness& hh) {
          Plants& pp = hh.plants();
          if (hh.rail_req() || !pp.regulator.idle() || pp.regulator.present != hh.model().rail_target()) return false;
          for (int c = 0; c < hh.build().num_cores; ++c) {
            if (hh.ratio_req(c) || !pp.clocks[c].idle() || pp.clocks[c].present != hh.model().target(c)) return false;
          }
          return true;
        },
        40000, "the shared rail at its targets");
  }
  for (uint32_t addr : addrs) {
    if (h.read(addr).data != 0) h.fail("0x%03x nonzero at the end without per-core rails", addr);
  }
}

#endif
