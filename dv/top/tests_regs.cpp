// ============================================================================
// tests_regs.cpp : register, APB, shadow group and reset tests
// ============================================================================
#include <algorithm>
#include <array>
#include <cstdint>
#include <functional>
#include <map>
#include <random>
#include <vector>

#include "harness.h"
#include "plants.h"
#include "ref_model.h"
#include "snap_model.h"
#include "throttle_check.h"

namespace {

// ============================================================================
// Register offsets
// ============================================================================
constexpr uint32_t kId            = MVP_ID;
constexpr uint32_t kCtrl          = MVP_CTRL;
constexpr uint32_t kCommit        = MVP_COMMIT;
constexpr uint32_t kPeriod        = MVP_PERIOD;
constexpr uint32_t kStatus        = MVP_STATUS;
constexpr uint32_t kIrqEn         = MVP_IRQ_EN;
constexpr uint32_t kCounterClear  = MVP_COUNTER_CLEAR;
constexpr uint32_t kTime          = MVP_TIME;
constexpr uint32_t kDvfsTimeout   = MVP_DVFS_TIMEOUT;
constexpr uint32_t kRailStatus    = MVP_RAIL_STATUS;
constexpr uint32_t kLimitShadow   = MVP_LIMIT_SHADOW(0);
constexpr uint32_t kLimitActive   = MVP_LIMIT_ACTIVE(0);
constexpr uint32_t kVfShadow      = MVP_VF_SHADOW(0);
constexpr uint32_t kVfCfgShadow   = MVP_VF_CFG_SHADOW;
constexpr uint32_t kVfActive      = MVP_VF_ACTIVE(0);
constexpr uint32_t kVfCfgActive   = MVP_VF_CFG_ACTIVE;
constexpr uint32_t kWeightShadow  = MVP_WEIGHT_SHADOW(0);
constexpr uint32_t kWeightActive  = MVP_WEIGHT_ACTIVE(0);
constexpr uint32_t kCoreBase      = MVP_CORE_BASE;
constexpr uint32_t kCoreStride    = MVP_CORE_STRIDE;

constexpr uint32_t kDroopCfg       = MVP_DROOP_CFG;
constexpr uint32_t kDroopCal       = MVP_DROOP_CAL;
constexpr uint32_t kCoreReq        = MVP_CORE_REQ;
constexpr uint32_t kSensorStatus   = MVP_SENSOR_STATUS;
constexpr uint32_t kSensorFlags    = MVP_SENSOR_FLAGS;
constexpr uint32_t kDvfsStatus     = MVP_DVFS_STATUS;
constexpr uint32_t kThrottleStatus = MVP_THROTTLE_STATUS;
constexpr uint32_t kDroopCount1    = MVP_DROOP_COUNT1;
constexpr uint32_t kDroopCount2    = MVP_DROOP_COUNT2;
constexpr uint32_t kResDroop       = MVP_RES_DROOP;

constexpr unsigned kCommitVf      = MVP_COMMIT_VF_MASK;
constexpr unsigned kCommitWeights = MVP_COMMIT_WEIGHTS_MASK;
constexpr unsigned kCommitLimits  = MVP_COMMIT_LIMITS_MASK;

constexpr uint32_t kRailBootDone  = MVP_RAIL_STATUS_BOOT_DONE_MASK;
constexpr uint32_t kRailAdopting  = MVP_RAIL_STATUS_ADOPTING_MASK;
constexpr uint32_t kRailCodes     = MVP_RAIL_STATUS_ACK_CODE_MASK | MVP_RAIL_STATUS_REQ_CODE_MASK |
                                MVP_RAIL_STATUS_TARGET_CODE_MASK;
constexpr uint32_t kDvfsRatios    = MVP_DVFS_STATUS_ACK_RATIO_MASK | MVP_DVFS_STATUS_REQ_RATIO_MASK |
                                 MVP_DVFS_STATUS_TARGET_MASK;
constexpr uint32_t kLevelEnables  = MVP_DROOP_CFG_L1_EN_MASK | MVP_DROOP_CFG_L2_EN_MASK;
constexpr uint32_t kFaultBits     = MVP_ST_REG_FAULT | MVP_ST_CLK_FAULT;
constexpr uint64_t kInterval      = RefModel::kIntervalCycles;
constexpr uint64_t kBootTimeout   = 20000;

uint32_t core_addr(int core, uint32_t offset) { return MVP_CORE_REG(core, offset); }

// CORE_REQ with the reset floor and weight
uint32_t core_req(unsigned ratio) {
  return MVP_FIELD_PUT(MVP_CORE_REQ_RATIO, ratio) | MVP_FIELD_PUT(MVP_CORE_REQ_FLOOR, 8u) |
         MVP_FIELD_PUT(MVP_CORE_REQ_WEIGHT, 1u);
}

// ============================================================================
// Bench: a model of its own, fed with every access and every sensor sample
// ============================================================================
class Bench {
 public:
  explicit Bench(Harness& harness) : h(harness), m(harness.build()) {
    m.attach_telemetry(&harness.telemetry());
    m.reset();
    m.track_status(kFaultBits);
    h.add_apb_observer([this](Harness&, const ApbTransfer& t) { observe(t); });
    h.add_checker([this](Harness& hh) { feed(hh); });
  }

  Harness& h;
  RefModel m;
  uint64_t compared     = 0;      // accesses compared with the model
  uint64_t reads_full   = 0;      // reads predicted in every bit
  uint64_t reads_part   = 0;      // reads predicted in some bits
  uint64_t vf_adoptions = 0;
  bool     held_access  = false;  // an access was held through reset
  // Droop state after each sample of each core, as the model gives it
  std::function<void(int, uint64_t, const RefModel::DroopOut&)> on_droop;

  void report(const char* what) {
    h.info("%s: %llu accesses compared, reads predicted fully %llu, partly %llu, V/F adoptions %llu",
           what, static_cast<unsigned long long>(compared),
           static_cast<unsigned long long>(reads_full), static_cast<unsigned long long>(reads_part),
           static_cast<unsigned long long>(vf_adoptions));
  }

  int      cores() const { return h.build().num_cores; }
  uint64_t now() const { return h.cycles_since_reset(); }

  // Reset with the plants left running; the model follows
  void reset(int cycles) {
    h.reset(cycles);
    m.reset();
    m.track_status(kFaultBits);
  }

  ApbResult wr(uint32_t addr, uint32_t data, uint8_t strb = 0xF) {
    if ((addr & 0xFFFu) == kPeriod) keep_period_write_clear();
    return h.write(addr, data, strb);
  }
  ApbResult rd(uint32_t addr) { return h.read(addr); }

  // Accesses placed at an exact cycle: the access cycle of a write, the first
  // access cycle of a read
  ApbResult write_at(uint64_t cycle, uint32_t addr, uint32_t data, uint8_t strb = 0xF) {
    step_to(cycle - 1);
    h.apb_begin(true, addr, data, strb);
    while (h.apb_busy()) h.step();
    return h.apb_last();
  }
  ApbResult read_at(uint64_t cycle, uint32_t addr) {
    step_to(cycle - 1);
    h.apb_begin(false, addr, 0, 0);
    while (h.apb_busy()) h.step();
    return h.apb_last();
  }

  void step_to(uint64_t cycle) {
    if (now() > cycle) {
      h.fail("test placement: cycle %llu already passed (now %llu)",
             static_cast<unsigned long long>(cycle), static_cast<unsigned long long>(now()));
      return;
    }
    while (now() < cycle) h.step();
  }

  // Next boundary at least `margin` cycles ahead
  uint64_t boundary_after(uint64_t margin) { return m.next_boundary(now() + margin); }

  // Waits for the resynchronization at the ports and in RAIL_STATUS
  bool wait_boot() {
    if (!h.wait_until([](Harness& hh) { return hh.boot_done(); }, kBootTimeout, "boot handshakes"))
      return false;
    for (int i = 0; i < 200; ++i) {
      if (rd(kRailStatus).data & kRailBootDone) return true;
    }
    h.fail("RAIL_STATUS.BOOT_DONE not set after the boot handshakes completed");
    return false;
  }

  // Polls COMMIT until the sequencer has adopted a pending V/F group
  bool sync_vf(uint64_t max_cycles = 60000) {
    uint64_t start = now();
    while (m.vf_pending()) {
      if (now() - start > max_cycles) {
        h.fail("V/F group not adopted within %llu cycles", static_cast<unsigned long long>(max_cycles));
        return false;
      }
      rd(kCommit);
      if (m.vf_pending()) h.step(8);
    }
    return true;
  }

  // Waits until the sequencer has settled, then checks the DVFS status
  // registers and ports against the targets
  void check_settled(const char* where) {
    bool settled = h.wait_until(
        [this](Harness& hh) {
          if (hh.rail_req() || hh.rail_vcode() != m.rail_target()) return false;
          for (int c = 0; c < cores(); ++c) {
            if (hh.ratio_req(c) || hh.ratio(c) != m.target(c)) return false;
          }
          return true;
        },
        20000, "DVFS outputs to settle on the targets");
    if (!settled) {
      h.info("%s: rail %u (target %u)", where, h.rail_vcode(), m.rail_target());
      for (int c = 0; c < cores(); ++c) {
        if (h.ratio(c) != m.target(c) || h.ratio_req(c))
          h.info("%s: core %d ratio %u request %d (target %u)", where, c, h.ratio(c), h.ratio_req(c),
                 m.target(c));
      }
      return;
    }
    h.step(8);
    uint32_t rail = rd(kRailStatus).data;
    if (rail != m.rail_status_settled())
      h.fail("%s: RAIL_STATUS 0x%08x, expected 0x%08x", where, rail, m.rail_status_settled());
    for (int c = 0; c < cores(); ++c) {
      uint32_t dvfs = rd(core_addr(c, kDvfsStatus)).data;
      if (dvfs != m.dvfs_status_settled(c))
        h.fail("%s: core %d DVFS_STATUS 0x%08x, expected 0x%08x", where, c, dvfs,
               m.dvfs_status_settled(c));
    }
  }

  // irq_o against the model in the four cycles from now. Sensor flags set by
  // the plants can leave STATUS unpredicted, so cycles the model does not
  // predict are passed over.
  void check_irq(const char* where) {
    int checked = 0;
    for (int wait = 0; wait < 64 && checked < 4; ++wait) {
      auto expected = m.irq_at(now());
      if (expected) {
        ++checked;
        if (h.irq() != *expected) {
          h.fail("%s: irq_o %d in cycle %llu, expected %d", where, h.irq(),
                 static_cast<unsigned long long>(now()), *expected);
          return;
        }
      }
      h.step();
    }
    if (checked == 0) h.fail("%s: irq not predicted by the model for 64 cycles", where);
  }

  void expect(bool ok, const char* fmt, unsigned long long a = 0, unsigned long long b = 0) {
    if (!ok) h.fail(fmt, a, b);
  }

 private:
  // Every completed access against the model
  void observe(const ApbTransfer& t) {
    if (h.in_reset()) return;
    ++compared;
    if (held_access) {
      // Its length includes the reset cycles
      held_access = false;
      if (t.write) {
        h.fail("held write reached the observer");
        return;
      }
      m.advance_to(t.cycle > 0 ? t.cycle - 1 : 0);
      ApbExpect e = m.read(t.addr);
      if (t.result.slverr != e.slverr || (e.data && ((t.result.data ^ *e.data) & e.mask)))
        h.fail("read held through reset: 0x%08x slverr %d, expected 0x%08x slverr %d",
               t.result.data, t.result.slverr, e.data.value_or(0), e.slverr);
      return;
    }
    if (t.write) {
      m.advance_to(t.cycle);
      ApbExpect e = m.write(t.addr, t.data, t.strb);
      if (t.result.cycles != 2)
        h.fail("write 0x%03x took %d cycles, expected 2", t.addr, t.result.cycles);
      if (t.result.slverr != e.slverr)
        h.fail("write 0x%03x data 0x%08x strb 0x%x at cycle %llu: pslverr %d, expected %d", t.addr,
               t.data, t.strb, static_cast<unsigned long long>(t.cycle), t.result.slverr, e.slverr);
      return;
    }
    m.advance_to(t.cycle - 1);
    ApbExpect e = m.read(t.addr);
    if (t.result.cycles != 3)
      h.fail("read 0x%03x took %d cycles, expected 3", t.addr, t.result.cycles);
    if (t.result.slverr != e.slverr)
      h.fail("read 0x%03x at cycle %llu: pslverr %d, expected %d", t.addr,
             static_cast<unsigned long long>(t.cycle - 1), t.result.slverr, e.slverr);
    if (e.data && e.mask == 0xFFFFFFFFu) {
      ++reads_full;
    } else if (e.data && e.mask != 0) {
      ++reads_part;
    }
    if (e.data && ((t.result.data ^ *e.data) & e.mask))
      h.fail("read 0x%03x at cycle %llu: 0x%08x, expected 0x%08x under mask 0x%08x", t.addr,
             static_cast<unsigned long long>(t.cycle - 1), t.result.data, *e.data, e.mask);
    if ((t.addr & 0xFFFu) == kCommit && !t.result.slverr && !(t.result.data & kCommitVf) &&
        m.vf_pending() && m.vf_adoption_due()) {
      m.vf_adopted();
      ++vf_adoptions;
    }
  }

  // Sensor samples of the cycle that just ended
  void feed(Harness& hh) {
    if (hh.in_reset() || hh.cycles_since_reset() == 0) return;
    uint64_t sample = hh.cycles_since_reset() - 1;
    for (int c = 0; c < cores(); ++c) {
      RefModel::DroopOut out = m.droop_sample(c, {hh.droop_code(c)}, sample);
      if (on_droop) on_droop(c, sample, out);
    }
  }

  // Keeps a PERIOD write at least four cycles away from an interval start
  void keep_period_write_clear() {
    for (;;) {
      uint64_t access = now() + 1;
      uint64_t phase  = access % kInterval;
      if (phase >= 4 && phase <= kInterval - 5) return;
      h.step();
    }
  }
};

// Every word address of the map
std::vector<uint32_t> all_addresses() {
  std::vector<uint32_t> list;
  for (uint32_t a = 0; a < 0x1000; a += 4) list.push_back(a);
  return list;
}

// A non-decreasing V/F group that a commit accepts
struct VfGroup {
  std::array<uint8_t, 64> code{};
  unsigned guard = 4, vmax = 240, ratio_min = 8;
  unsigned headroom = MVP_CORE_RAIL_EN ? rails::kHeadroomReset : 0;

  uint32_t word(int i) const {
    uint32_t value = 0;
    for (int k = 0; k < 4; ++k) value |= static_cast<uint32_t>(code[4 * i + k]) << MVP_VF_CODE_SHIFT(k);
    return value;
  }
  uint32_t cfg() const {
    return MVP_FIELD_PUT(MVP_VF_CFG_GUARD, guard) | MVP_FIELD_PUT(MVP_VF_CFG_VMAX, vmax) |
           MVP_FIELD_PUT(MVP_VF_CFG_RATIO_MIN, ratio_min) | (headroom << rails::kHeadroomShift);
  }
};

VfGroup random_vf_group(std::mt19937_64& rng) {
  VfGroup g;
  unsigned base = 70 + rng() % 60;
  unsigned step = 1 + rng() % 3;
  unsigned code = base;
  for (int r = 0; r < 64; ++r) {
    g.code[r] = static_cast<uint8_t>(std::min(code, 250u));
    if (rng() % 4 != 0) code += step;
  }
  g.guard     = rng() % 9;
  g.ratio_min = 1 + rng() % 16;
  unsigned low  = g.code[g.ratio_min] + g.guard + g.headroom;
  g.vmax        = std::min(240u, low + static_cast<unsigned>(rng() % 120));
  // With per-core rails VMAX less HEADROOM stays at or below 232, and VMAX
  // covers the active group's ratio-0 need
  if (MVP_CORE_RAIL_EN) g.vmax = std::max(std::min(g.vmax, 232 + g.headroom), std::min(low, 240u));
  if (MVP_CORE_RAIL_EN) g.vmax = std::max(g.vmax, 120u);
  return g;
}

void write_vf_group(Bench& b, const VfGroup& g) {
  for (int i = 0; i < 16; ++i) b.wr(kVfShadow + 4 * i, g.word(i));
  b.wr(kVfCfgShadow, g.cfg());
}

// ============================================================================
// Random register traffic
// ============================================================================
struct TrafficOptions {
  int  accesses   = 2000;
  bool allow_lock = false;
};

uint32_t constrained_data(uint32_t addr, std::mt19937_64& rng, bool allow_lock) {
  uint32_t data = static_cast<uint32_t>(rng());
  switch (addr) {
    case kCtrl:
      return allow_lock ? (data & 3u) : (data & 2u);
    case kPeriod: return data % 4;
    case kDvfsTimeout: {
      // Timeouts long enough for the plants, or disabled
      uint32_t reg = rng() % 8 == 0 ? 0 : 0x1000u + (data & 0xEFFFu);
      uint32_t clk = rng() % 8 == 0 ? 0 : 0x1000u + ((data >> 16) & 0xEFFFu);
      return MVP_FIELD_PUT(MVP_DVFS_TIMEOUT_REG, reg) | MVP_FIELD_PUT(MVP_DVFS_TIMEOUT_CLK, clk);
    }
    case rails::kVregTimeout:
      // Long enough for the core regulators, or disabled
      if (MVP_CORE_RAIL_EN) return rng() % 8 == 0 ? 0 : 0x1000u + (data & 0xEFFFu);
      break;
    default: break;
  }
  if (addr >= kCoreBase && ((addr - kCoreBase) % kCoreStride) == kDroopCal) {
    // Short release times keep the trips moving
    return (data & ~MVP_DROOP_CAL_RELEASE_MASK) | MVP_FIELD_PUT(MVP_DROOP_CAL_RELEASE, rng() % 24);
  }
  return data;
}

void random_traffic(Bench& b, const TrafficOptions& options) {
  Harness&         h   = b.h;
  std::mt19937_64& rng = h.rng();
  auto             all = all_addresses();
  std::vector<uint32_t> mapped, writable, unmapped;
  for (uint32_t a : all) {
    if (b.m.mapped(a)) {
      mapped.push_back(a);
      if (b.m.writable(a)) writable.push_back(a);
    } else {
      unmapped.push_back(a);
    }
  }

  for (int i = 0; i < options.accesses && h.failures() < 20; ++i) {
    unsigned pick = rng() % 100;
    if (pick < 45) {
      b.rd(mapped[rng() % mapped.size()]);
    } else if (pick < 80) {
      uint32_t addr = writable[rng() % writable.size()];
      bool     vf   = (addr >= kVfShadow && addr <= kVfCfgShadow) || addr == kCommit;
      if (vf && b.m.vf_adoption_due()) b.sync_vf();
      b.wr(addr, constrained_data(addr, rng, options.allow_lock));
    } else if (pick < 85) {
      uint32_t addr = all[rng() % all.size()];
      if (addr == kCtrl && !options.allow_lock) continue;
      bool vf = (addr >= kVfShadow && addr <= kVfCfgShadow) || addr == kCommit;
      if (vf && b.m.vf_adoption_due()) b.sync_vf();
      uint8_t strb = rng() % 15;  // never 4'hF
      b.wr(addr, static_cast<uint32_t>(rng()), strb);
    } else if (pick < 90) {
      uint32_t addr = unmapped[rng() % unmapped.size()];
      if (rng() & 1) {
        b.rd(addr);
      } else {
        b.wr(addr, static_cast<uint32_t>(rng()));
      }
    } else if (pick < 93) {
      // A whole valid V/F group, then its commit
      if (b.m.vf_adoption_due()) b.sync_vf();
      if (!b.m.vf_pending()) {
        write_vf_group(b, random_vf_group(rng));
        b.wr(kCommit, kCommitVf);
      }
    } else if (pick < 97) {
      if (b.m.vf_adoption_due()) b.sync_vf();
      b.wr(kCommit, rng() % 8);
    } else {
      b.rd(kTime);
    }
    unsigned gap = rng() % 6;
    if (gap >= 3) h.step(static_cast<int>(gap - 2));
  }
}

// Reads every address and compares it with the model
void sweep_read(Bench& b) {
  for (uint32_t a : all_addresses()) b.rd(a);
}

}  // namespace

// ============================================================================
// Reset values and access types
// ============================================================================
MVP_TEST(regs_reset_values) {
  Bench b(h);
  const BuildConfig& build = h.build();

  // The first access starts in the first cycle after the power-on reset
  ApbResult id = b.rd(kId);
  uint32_t  expected_id = MVP_FIELD_PUT(MVP_ID_MAGIC, MVP_ID_MAGIC_VALUE) | MVP_FIELD_PUT(MVP_ID_VERSION, MVP_ID_VERSION_VALUE) |
                         MVP_FIELD_PUT(MVP_ID_RESIDENCY_EN, build.residency_en ? 1u : 0u) |
                         MVP_FIELD_PUT(MVP_ID_CURRENT_LIMIT_EN, build.current_limit_en ? 1u : 0u) |
                         (build.core_rail_en ? rails::kIdCoreRailEn : 0u) |
                         MVP_FIELD_PUT(MVP_ID_NUM_CORES, static_cast<uint32_t>(build.num_cores));
  b.expect(id.data == expected_id, "ID 0x%08llx, expected 0x%08llx", id.data, expected_id);

  // Every word of the map
  sweep_read(b);

  // Live status registers still at their reset fields during the boot
  for (int c = 0; c < b.cores(); ++c) {
    uint32_t dvfs = b.rd(core_addr(c, kDvfsStatus)).data;
    b.expect((dvfs & kDvfsRatios) == 0x00080808u, "DVFS_STATUS fields 0x%08llx during boot",
             dvfs & kDvfsRatios);
  }
  uint32_t rail       = b.rd(kRailStatus).data;
  uint32_t rail_codes = build.core_rail_en ? rails::kRailStatusReset : 0x00787878u;
  b.expect((rail & kRailCodes) == rail_codes, "RAIL_STATUS codes 0x%08llx, expected 0x%08llx",
           rail & kRailCodes, rail_codes);
  for (int c = 0; c < b.cores() && build.core_rail_en; ++c) {
    uint32_t vreg = b.rd(core_addr(c, rails::kVregStatus)).data;
    b.expect((vreg & 0x00FFFFFFu) == 0x00787878u, "VREG_STATUS codes 0x%08llx during boot", vreg & 0x00FFFFFFu);
  }
  int mapped = 0;
  for (uint32_t a : all_addresses()) mapped += b.m.mapped(a);
  h.info("%d mapped words of 1024", mapped);
  b.report("reset values");
}

MVP_TEST(regs_access_types) {
  Bench b(h);
  const uint32_t patterns[] = {0xFFFFFFFFu, 0x00000000u, 0xA5A5A5A5u, 0x5A5A5A5Au};
  for (uint32_t pattern : patterns) {
    for (uint32_t a : all_addresses()) {
      if (a == kCtrl || a == kCommit) continue;
      b.wr(a, pattern);
      b.rd(a);
    }
  }
  // CTRL: AUTO_MODE is RW, LOCK is not written here
  b.wr(kCtrl, 0xFFFFFFFEu);
  b.rd(kCtrl);
  b.wr(kCtrl, 0);
  b.rd(kCtrl);
  // COMMIT: W1S of the reset groups, reads pending
  b.wr(kCommit, 0xFFFFFFF8u);
  b.expect(b.rd(kCommit).data == 0, "COMMIT reserved bits set a group: 0x%08llx");
  b.report("access types");
}

// ============================================================================
// PSLVERR cases
// ============================================================================
MVP_TEST(regs_strobe_errors) {
  Bench b(h);
  std::mt19937_64& rng = h.rng();
  const uint8_t strobes[] = {0x0, 0x1, 0x2, 0x4, 0x8, 0x3, 0x7, 0xE, 0xC};
  for (uint32_t a : all_addresses()) {
    if (!b.m.mapped(a)) continue;
    uint8_t   strb = strobes[rng() % (sizeof(strobes))];
    ApbResult r    = b.wr(a, static_cast<uint32_t>(rng()) | 1u, strb);
    b.expect(r.slverr, "partial strobe write to 0x%03llx not refused", a);
    b.rd(a);
  }
  // A locking write with a partial strobe must not lock
  b.wr(kCtrl, 1, 0x1);
  b.expect(b.rd(kCtrl).data == 0, "CTRL 0x%08llx after a partial-strobe lock write");
  b.expect(!b.wr(kPeriod, 3).slverr, "write refused after a refused lock");
}

MVP_TEST(regs_unmapped) {
  Bench b(h);
  std::mt19937_64& rng = h.rng();
  int checked = 0;
  for (uint32_t a : all_addresses()) {
    if (b.m.mapped(a)) continue;
    ApbResult w = b.wr(a, static_cast<uint32_t>(rng()));
    ApbResult r = b.rd(a);
    b.expect(w.slverr && r.slverr && r.data == 0, "unmapped 0x%03llx not refused", a);
    ++checked;
  }
  // Per-core blocks above NUM_CORES
  for (int c = b.cores(); c < RefModel::kMaxCores; ++c) {
    b.expect(b.rd(core_addr(c, kDroopCfg)).slverr, "core block %llu read not refused", c);
  }
  // Writes to read-only registers change nothing
  for (uint32_t a : all_addresses()) {
    if (!b.m.mapped(a) || b.m.writable(a)) continue;
    ApbResult w = b.wr(a, 0xFFFFFFFFu);
    b.expect(w.slverr || b.m.removed(a), "write to read-only 0x%03llx not refused", a);
    b.rd(a);
  }
  h.info("%d unmapped words checked", checked);
}

MVP_TEST(regs_unaligned_address) {
  // Reading of the datasheet: no register sits at an unaligned byte address
  Bench b(h);
  const uint32_t targets[] = {kCtrl, kPeriod, kIrqEn, kLimitShadow, core_addr(0, kCoreReq)};
  for (uint32_t a : targets) {
    for (uint32_t low = 1; low < 4; ++low) {
      ApbResult w = b.wr(a + low, 0x3u);
      ApbResult r = b.rd(a + low);
      b.expect(w.slverr && r.slverr && r.data == 0, "unaligned access 0x%03llx not refused",
               a + low);
      b.rd(a);
    }
  }
}

// ============================================================================
// Lock
// ============================================================================
MVP_TEST(regs_lock) {
  Bench b(h);
  std::mt19937_64& rng = h.rng();
  b.wait_boot();

  // Some RW content, a refused V/F commit and a pending limit commit
  for (uint32_t a : all_addresses()) {
    if (a == kCtrl || a == kCommit || a == kCounterClear || a == kStatus) continue;
    if (!b.m.writable(a)) continue;
    uint32_t data = constrained_data(a, rng, false);
    if (a >= kCoreBase && (a - kCoreBase) % kCoreStride == kDroopCfg) data &= ~kLevelEnables;
    b.wr(a, data);
  }
  b.wr(kPeriod, 1);
  b.wr(kVfShadow, 0x00FF0000u);  // decreasing
  b.wr(kCommit, kCommitVf);
  b.expect(b.rd(kStatus).data & MVP_ST_VF_TABLE_ERR, "VF_TABLE_ERR not set by a refused commit");
  b.wr(kLimitShadow, 0x1234);
  b.wr(kCommit, kCommitLimits);

  // Lock
  b.expect(!b.wr(kCtrl, 1).slverr, "lock write refused");
  b.expect(b.rd(kCtrl).data == 1, "CTRL 0x%08llx after lock, expected 1", b.rd(kCtrl).data);

  // Every RW register, CTRL and COMMIT now refuse writes
  for (uint32_t a : all_addresses()) {
    if (!b.m.writable(a) || a == kStatus) continue;
    b.wr(a, static_cast<uint32_t>(rng()));
    b.rd(a);
  }
  b.expect(b.wr(kCtrl, 0).slverr, "CTRL write accepted under lock");
  b.expect(b.rd(kCtrl).data == 1, "lock cleared by a write: CTRL 0x%08llx", b.rd(kCtrl).data);
  b.expect(b.wr(kCommit, kCommitWeights).slverr, "COMMIT write accepted under lock");

  // W1C and COUNTER_CLEAR still accepted
  b.expect(!b.wr(kStatus, 1).slverr, "STATUS W1C refused under lock");
  b.expect((b.rd(kStatus).data & MVP_ST_VF_TABLE_ERR) == 0, "VF_TABLE_ERR not cleared under lock");
  b.expect(!b.wr(kCounterClear, 3).slverr, "COUNTER_CLEAR refused under lock");
  b.expect(!b.wr(core_addr(0, kSensorFlags), 3).slverr, "SENSOR_FLAGS W1C refused under lock");

  // A commit made before the lock is still adopted
  uint64_t boundary = b.boundary_after(4);
  b.read_at(boundary + 1, kLimitActive);
  b.expect(b.rd(kCommit).data == 0, "limit commit still pending after the boundary");

  // The lock holds until reset
  h.step(3000);
  b.expect(b.wr(kPeriod, 2).slverr, "PERIOD write accepted under lock");
  b.reset(3);
  b.expect(b.rd(kCtrl).data == 0, "CTRL 0x%08llx after reset, expected 0", b.rd(kCtrl).data);
  b.expect(!b.wr(kPeriod, 2).slverr, "PERIOD write refused after reset");
  b.rd(kPeriod);
}

// ============================================================================
// Shadow groups
// ============================================================================
MVP_TEST(regs_commit_timing) {
  Bench b(h);
  std::mt19937_64& rng = h.rng();
  auto limits = [&](uint32_t seed) {
    std::array<uint32_t, 12> v{};
    for (auto& w : v) w = (seed = seed * 1103515245u + 12345u) & 0xFFu;
    return v;
  };
  auto write_limits = [&](const std::array<uint32_t, 12>& v, int first, int last) {
    for (int i = first; i <= last; ++i) b.wr(kLimitShadow + 4 * i, v[i]);
  };
  auto active0 = [&]() { return b.rd(kLimitActive).data; };

  // Boundaries every two intervals
  b.wr(kPeriod, 1);

  // Commit in the last cycle before a boundary: adopted there
  auto a = limits(static_cast<uint32_t>(rng()));
  write_limits(a, 0, 11);
  uint64_t boundary = b.boundary_after(40);
  b.write_at(boundary - 1, kCommit, kCommitLimits);
  ApbResult r = b.read_at(boundary + 1, kLimitActive);
  b.expect(r.data == a[0], "commit at boundary-1: LIMIT_ACTIVE 0x%llx, expected 0x%llx", r.data, a[0]);
  b.expect(b.rd(kCommit).data == 0, "commit at boundary-1 still pending after the boundary");
  for (int i = 0; i < 12; ++i) b.rd(kLimitActive + 4 * i);

  // At the boundary cycle itself the old group and the pending bit are seen
  auto c = limits(static_cast<uint32_t>(rng()));
  write_limits(c, 0, 11);
  boundary = b.boundary_after(40);
  b.write_at(boundary - 20, kCommit, kCommitLimits);
  r = b.read_at(boundary, kLimitActive);
  b.expect(r.data == a[0], "LIMIT_ACTIVE in the boundary cycle 0x%llx, expected old 0x%llx", r.data, a[0]);
  r = b.read_at(boundary + 3, kLimitActive);
  b.expect(r.data == c[0], "LIMIT_ACTIVE after the boundary 0x%llx, expected 0x%llx", r.data, c[0]);

  auto d = limits(static_cast<uint32_t>(rng()));
  write_limits(d, 0, 11);
  boundary = b.boundary_after(40);
  b.write_at(boundary - 20, kCommit, kCommitLimits);
  r = b.read_at(boundary, kCommit);
  b.expect(r.data == kCommitLimits, "COMMIT in the boundary cycle 0x%llx, expected pending", r.data);
  r = b.read_at(boundary + 3, kCommit);
  b.expect(r.data == 0, "COMMIT after the boundary cycle 0x%llx, expected clear", r.data);

  // Commit in the cycle of a boundary: adopted at the next one
  auto e = limits(static_cast<uint32_t>(rng()));
  write_limits(e, 0, 11);
  boundary = b.boundary_after(40);
  b.write_at(boundary, kCommit, kCommitLimits);
  r = b.rd(kCommit);
  b.expect(r.data == kCommitLimits, "commit in the boundary cycle not pending: 0x%llx", r.data);
  b.expect(active0() == d[0], "commit in the boundary cycle adopted at once: 0x%llx", active0());
  b.expect(b.wr(kLimitShadow, 0x55).slverr, "shadow write accepted while pending");
  uint64_t next = b.m.next_boundary(boundary + 1);
  r = b.read_at(next, kLimitActive);
  b.expect(r.data == d[0], "LIMIT_ACTIVE 0x%llx before the next boundary, expected 0x%llx", r.data, d[0]);
  r = b.read_at(next + 3, kLimitActive);
  b.expect(r.data == e[0], "LIMIT_ACTIVE 0x%llx after the next boundary, expected 0x%llx", r.data, e[0]);
  for (int i = 0; i < 12; ++i) b.rd(kLimitActive + 4 * i);

  // A group written across a boundary without a commit is not adopted
  auto f = limits(static_cast<uint32_t>(rng()));
  boundary = b.boundary_after(200);
  b.step_to(boundary - 60);
  write_limits(f, 0, 5);
  b.step_to(boundary + 2);
  write_limits(f, 6, 11);
  for (int i = 0; i < 12; ++i) b.rd(kLimitActive + 4 * i);
  b.expect(active0() == e[0], "uncommitted group adopted: 0x%llx", active0());
  b.step_to(b.m.next_boundary(b.now()) + 4);
  b.expect(active0() == e[0], "uncommitted group adopted at a later boundary: 0x%llx", active0());
  b.wr(kCommit, kCommitLimits);
  b.step_to(b.m.next_boundary(b.now()) + 2);
  for (int i = 0; i < 12; ++i) b.rd(kLimitActive + 4 * i);
  b.expect(active0() == f[0], "committed group not adopted: 0x%llx", active0());

  // Shadow write in the boundary cycle is still refused, one cycle later accepted
  boundary = b.boundary_after(40);
  b.write_at(boundary - 20, kCommit, kCommitLimits);
  r = b.write_at(boundary, kLimitShadow + 4, 0x77);
  b.expect(r.slverr, "shadow write in the boundary cycle accepted while pending");
  boundary = b.boundary_after(40);
  b.write_at(boundary - 20, kCommit, kCommitLimits);
  r = b.write_at(boundary + 1, kLimitShadow + 4, 0x66);
  b.expect(!r.slverr, "shadow write refused in the cycle after adoption");
  b.rd(kLimitShadow + 4);

  // A second commit while pending has no effect and no error
  write_limits(a, 0, 11);
  b.wr(kCommit, kCommitLimits);
  b.expect(!b.wr(kCommit, kCommitLimits).slverr, "commit while pending refused");
  b.step_to(b.m.next_boundary(b.now()) + 2);
  b.expect(b.rd(kCommit).data == 0, "second commit left the group pending");

  // Weights: commit in the boundary cycle and in the cycle before
  std::array<uint32_t, 24> w{};
  for (auto& x : w) x = static_cast<uint32_t>(rng()) & 0xFFFu;
  for (int i = 0; i < 24; ++i) b.wr(kWeightShadow + 4 * i, w[i]);
  boundary = b.boundary_after(40);
  b.write_at(boundary, kCommit, kCommitWeights);
  r = b.read_at(boundary + 2, kWeightActive);
  b.expect(r.data == 1, "weights adopted in their commit's boundary cycle: 0x%llx", r.data);
  next = b.m.next_boundary(boundary + 1);
  r = b.read_at(next + 1, kWeightActive);
  b.expect(r.data == w[0], "WEIGHT_ACTIVE 0x%llx, expected 0x%llx", r.data, w[0]);
  for (int i = 0; i < 24; ++i) b.rd(kWeightActive + 4 * i);
  for (int i = 0; i < 24; ++i) b.wr(kWeightShadow + 4 * i, w[23 - i]);
  boundary = b.boundary_after(40);
  b.write_at(boundary - 1, kCommit, kCommitWeights | kCommitLimits);
  r = b.read_at(boundary + 1, kWeightActive);
  b.expect(r.data == w[23], "weights committed at boundary-1: 0x%llx, expected 0x%llx", r.data, w[23]);
  b.expect(b.rd(kCommit).data == 0, "COMMIT 0x%llx after adopting weights and limits", b.rd(kCommit).data);
}

// Accesses on the edges of the rule that the state in the access cycle
// decides: a shadow write set up in the adopting boundary cycle, one whose
// access cycle is that boundary, a write at once after the lock and a
// shadow write at once after a commit
MVP_TEST(regs_apb_edges) {
  Bench b(h);
  std::mt19937_64& rng = h.rng();
  b.wr(kPeriod, 1);

  struct Group {
    unsigned bit;
    uint32_t shadow;
    uint32_t active;
  };
  const Group groups[] = {{kCommitLimits, kLimitShadow, kLimitActive},
                          {kCommitWeights, kWeightShadow, kWeightActive}};
  for (const Group& g : groups) {
    // Access cycle on the boundary: still pending, refused
    uint64_t boundary = b.boundary_after(40);
    b.write_at(boundary - 20, kCommit, g.bit);
    ApbResult r = b.write_at(boundary, g.shadow, 0x11);
    b.expect(r.slverr, "shadow write 0x%03llx with its access cycle on the boundary accepted", g.shadow);

    // Setup cycle on the boundary, access cycle after it: adopted, accepted
    boundary = b.boundary_after(40);
    b.write_at(boundary - 20, kCommit, g.bit);
    r = b.write_at(boundary + 1, g.shadow, 0x22);
    b.expect(!r.slverr, "shadow write 0x%03llx set up in the adopting boundary cycle refused", g.shadow);
    b.expect(b.rd(g.shadow).data == 0x22, "shadow 0x%03llx reads 0x%llx, expected 0x22", g.shadow,
             b.rd(g.shadow).data);

    // Commit, then a shadow write at once: pending, refused
    b.step_to(b.boundary_after(60) - 40);
    b.wr(kCommit, g.bit);
    r = b.wr(g.shadow, 0x33);
    b.expect(r.slverr, "shadow write 0x%03llx right after its commit accepted", g.shadow);

    // Commit in the cycle before a boundary, shadow write at once after it:
    // the access cycle follows the adoption, accepted
    boundary = b.boundary_after(40);
    b.write_at(boundary - 1, kCommit, g.bit);
    r = b.wr(g.shadow, 0x44);
    b.expect(!r.slverr, "shadow write 0x%03llx after the boundary that adopted its commit refused", g.shadow);

    // Commit in the boundary cycle, shadow write at once after it: pending
    // until the next boundary, refused
    boundary = b.boundary_after(40);
    b.write_at(boundary, kCommit, g.bit);
    r = b.wr(g.shadow, 0x55);
    b.expect(r.slverr, "shadow write 0x%03llx after a commit in the boundary cycle accepted", g.shadow);
    b.step_to(b.m.next_boundary(b.now()) + 2);
    b.rd(g.active);
    b.rd(kCommit);
  }

  // Lock, then an RW write at once: refused, and so is every later one
  for (int round = 0; round < 3; ++round) {
    b.expect(!b.wr(kCtrl, 1).slverr, "lock write refused");
    uint32_t targets[] = {kPeriod, kIrqEn, kLimitShadow, core_addr(0, kCoreReq)};
    uint32_t addr      = targets[rng() % 4];
    ApbResult r        = b.wr(addr, 3);
    b.expect(r.slverr, "RW write to 0x%03llx right after the lock accepted", addr);
    b.expect(b.wr(kCommit, kCommitLimits).slverr, "commit after the lock accepted");
    b.rd(addr);
    b.reset(1 + static_cast<int>(rng() % 3));
    b.wr(kPeriod, 1);
  }
}

MVP_TEST(regs_pending_refused) {
  Bench b(h);
  std::mt19937_64& rng = h.rng();
  b.wait_boot();
  b.wr(kPeriod, 3);

  struct Group {
    unsigned bit;
    uint32_t first;
    int      words;
  };
  const Group groups[] = {{kCommitLimits, kLimitShadow, 12},
                          {kCommitWeights, kWeightShadow, 24},
                          {kCommitVf, kVfShadow, 17}};  // 16 table words and VF_CFG
  for (const Group& g : groups) {
    b.step_to(b.boundary_after(0) + 10);
    b.expect(!b.wr(kCommit, g.bit).slverr, "commit 0x%llx refused", g.bit);
    b.expect(b.rd(kCommit).data & g.bit, "commit 0x%llx not pending", g.bit);
    for (int i = 0; i < g.words; ++i) {
      uint32_t  addr = g.bit == kCommitVf && i == 16 ? kVfCfgShadow : g.first + 4 * i;
      ApbResult r    = b.wr(addr, static_cast<uint32_t>(rng()));
      b.expect(r.slverr || b.m.removed(addr), "write to pending shadow 0x%03llx accepted", addr);
      b.rd(addr);
    }
    // Other groups' shadows stay writable
    for (const Group& other : groups) {
      if (other.bit == g.bit) continue;
      b.expect(!b.wr(other.first, other.bit == kCommitVf ? 0x69676563u : 5u).slverr,
               "shadow 0x%03llx of a group not pending refused", other.first);
    }
    if (g.bit == kCommitVf) {
      b.sync_vf();
    } else {
      b.step_to(b.m.next_boundary(b.now()) + 2);
      b.expect((b.rd(kCommit).data & g.bit) == 0, "group 0x%llx still pending", g.bit);
    }
    b.expect(!b.wr(g.first, 0x69676563u).slverr, "shadow 0x%03llx refused after adoption", g.first);
    b.rd(g.first);
  }
}

MVP_TEST(regs_vf_commit) {
  Bench b(h);
  std::mt19937_64& rng = h.rng();
  b.wait_boot();
  b.wr(kPeriod, 1);
  b.wr(kIrqEn, 1);

  // A valid table: pending until the sequencer adopts it after a boundary
  VfGroup g = random_vf_group(rng);
  write_vf_group(b, g);
  uint64_t  commit_cycle = b.now() + 1;
  b.wr(kCommit, kCommitVf);
  uint64_t  boundary     = b.m.next_boundary(commit_cycle + 1);
  while (b.now() + 4 < boundary) {
    b.expect(b.rd(kCommit).data & kCommitVf, "COMMIT.VF cleared before the boundary");
    h.step(static_cast<int>(rng() % 64));
  }
  b.sync_vf();
  for (int i = 0; i < 16; ++i) {
    uint32_t v = b.rd(kVfActive + 4 * i).data;
    b.expect(v == g.word(i), "VF_ACTIVE 0x%08llx, expected 0x%08llx", v, g.word(i));
  }
  b.expect(b.rd(kVfCfgActive).data == g.cfg(), "VF_CFG_ACTIVE 0x%08llx, expected 0x%08llx",
           b.rd(kVfCfgActive).data, g.cfg());
  b.expect((b.rd(kRailStatus).data & kRailAdopting) == 0, "ADOPTING still set after adoption");
  b.expect((b.rd(kStatus).data & MVP_ST_VF_TABLE_ERR) == 0, "VF_TABLE_ERR set by a valid commit");
  b.check_irq("after a valid V/F commit");
  b.check_settled("after adoption");

  // Refused tables leave the active group and set VF_TABLE_ERR
  auto refuse = [&](const VfGroup& bad, const char* what) {
    write_vf_group(b, bad);
    ApbResult r = b.wr(kCommit, kCommitVf);
    b.expect(!r.slverr, "refused V/F commit returned PSLVERR");
    b.expect((b.rd(kCommit).data & kCommitVf) == 0, "refused V/F commit left COMMIT.VF set");
    uint32_t status = b.rd(kStatus).data;
    if (!(status & MVP_ST_VF_TABLE_ERR)) h.fail("%s: VF_TABLE_ERR not set (STATUS 0x%08x)", what, status);
    b.check_irq(what);
    b.wr(kStatus, 0xFFFFFFFEu);  // zero in bit 0 leaves it set
    b.expect(b.rd(kStatus).data & MVP_ST_VF_TABLE_ERR, "VF_TABLE_ERR cleared by a zero bit");
    b.wr(kStatus, 1);
    b.expect((b.rd(kStatus).data & MVP_ST_VF_TABLE_ERR) == 0, "VF_TABLE_ERR not cleared by W1C");
    b.check_irq("after W1C");
    for (int i = 0; i < 16; ++i) b.rd(kVfActive + 4 * i);
    b.rd(kVfCfgActive);
  };
  VfGroup dec = g;
  int     r   = 1 + static_cast<int>(rng() % 62);
  dec.code[r] = static_cast<uint8_t>(dec.code[r - 1] > 0 ? dec.code[r - 1] - 1 : 0);
  dec.code[r + 1] = std::max(dec.code[r + 1], dec.code[r - 1]);
  refuse(dec, "decreasing entry");
  VfGroup top = g;
  top.vmax    = std::min(255u, top.code[top.ratio_min] + top.guard - 1);
  refuse(top, "CODE[RATIO_MIN] + GUARD above VMAX");
  VfGroup wrap;
  for (int i = 0; i < 64; ++i) wrap.code[i] = 250;
  wrap.guard = 10;
  wrap.vmax = 240;
  wrap.ratio_min = 8;
  refuse(wrap, "sum past 8 bits");

  // Exactly at VMAX, with equal neighbours: accepted
  VfGroup edge = g;
  for (int i = 1; i < 64; i += 5) edge.code[i] = edge.code[i - 1];
  edge.guard = std::min(edge.guard, 255u - edge.code[edge.ratio_min]);
  edge.vmax  = edge.code[edge.ratio_min] + edge.guard + edge.headroom;
  write_vf_group(b, edge);
  b.wr(kCommit, kCommitVf);
  b.expect(b.rd(kCommit).data & kCommitVf, "table at exactly VMAX refused");
  b.sync_vf();
  b.rd(kVfCfgActive);
  b.expect((b.rd(kStatus).data & MVP_ST_VF_TABLE_ERR) == 0, "VF_TABLE_ERR set by a table at VMAX");
  b.check_settled("after the table at VMAX");
}

// ============================================================================
// Status, interrupt and counters
// ============================================================================
MVP_TEST(regs_status_irq) {
  Bench b(h);
  // Clean sensor codes keep STATUS.SENSOR out of the interrupt. The bits of
  // the interval and control paths are left to their own tests, because
  // this model does not predict them.
  const uint32_t predicted = MVP_ST_ALL_MASK & ~(MVP_ST_FLOOR_CONFLICT | MVP_ST_CURRENT | MVP_ST_CAP);
  h.plants().set_fault_all(SensorFault::kForce);
  b.wr(kIrqEn, 0);
  b.wr(kVfShadow, 0x0000FF00u);
  b.wr(kCommit, kCommitVf);
  b.check_irq("status set, interrupt disabled");
  b.wr(kIrqEn, predicted & ~MVP_ST_VF_TABLE_ERR);
  b.check_irq("other enables");
  b.wr(kIrqEn, predicted);
  b.check_irq("enabled");
  b.rd(kIrqEn);
  b.wr(kStatus, 0);
  b.check_irq("zero W1C");
  b.wr(kStatus, 1);
  b.check_irq("W1C");
  b.rd(kStatus);
  b.wr(kCommit, kCommitVf);
  b.check_irq("set again");
  b.wr(kIrqEn, 0);
  b.check_irq("disabled again");
  b.rd(kStatus);
}

MVP_TEST(regs_counter_clear) {
  Bench b(h);
  const BuildConfig& build = h.build();
  b.wait_boot();

  // Level 63 with offset -32 puts both trip positions at 62, so every code
  // short of all ones trips and nothing releases
  const uint32_t tripped = MVP_FIELD_PUT(MVP_DROOP_CFG_LEVEL1, 63u) | MVP_FIELD_PUT(MVP_DROOP_CFG_LEVEL2, 63u) |
                           MVP_FIELD_PUT(MVP_DROOP_CFG_THROTTLE, 5u) | kLevelEnables;
  for (int c = 0; c < b.cores(); ++c) b.wr(core_addr(c, kDroopCal), MVP_FIELD_PUT(MVP_DROOP_CAL_OFFSET, 0x20u));
  for (int c = 0; c < b.cores(); ++c) b.wr(core_addr(c, kDroopCfg), tripped);
  h.step(400);
  for (int c = 0; c < b.cores(); ++c) {
    uint32_t count1 = b.rd(core_addr(c, kDroopCount1)).data;
    b.expect(count1 == 1, "core %llu DROOP_COUNT1 %llu, expected 1", c, count1);
    b.rd(core_addr(c, kDroopCount2));
    uint32_t status = b.rd(core_addr(c, kThrottleStatus)).data;
    const uint32_t tripped_status = MVP_FIELD_PUT(MVP_THROTTLE_STATUS_LEVEL, 5u) |
                                    MVP_FIELD_PUT(MVP_THROTTLE_STATUS_CAUSE, 1u) |
                                    MVP_THROTTLE_STATUS_STRETCH_MASK;
    b.expect(status == tripped_status, "THROTTLE_STATUS 0x%llx", status);
    b.expect(h.stretch(c) && h.throttle(c) == 5, "core %llu outputs not tripped", c);
    b.rd(core_addr(c, kResDroop));
    b.rd(core_addr(c, kSensorStatus));
  }
  b.expect(b.rd(kStatus).data & MVP_ST_DROOP, "STATUS.DROOP not set");

  // The clear reaches the counters in the cycle after the write, which still
  // counts, so a read right after it sees one cycle
  b.wr(kCounterClear, 2);
  uint32_t res = b.rd(core_addr(0, kResDroop)).data;
  if (build.residency_en) b.expect(res == 1, "RES_DROOP %llu right after a clear, expected 1", res);
  b.rd(core_addr(0, kDroopCount1));
  b.wr(kCounterClear, 1);
  h.step(30);
  for (int c = 0; c < b.cores(); ++c) {
    b.rd(core_addr(c, kDroopCount1));
    b.rd(core_addr(c, kDroopCount2));
    b.rd(core_addr(c, kResDroop));
  }

  // New onsets count again
  for (int round = 0; round < 3; ++round) {
    b.wr(core_addr(1, kDroopCfg), tripped & ~kLevelEnables);
    h.step(40);
    b.wr(core_addr(1, kDroopCfg), tripped);
    h.step(40);
  }
  b.expect(b.rd(core_addr(1, kDroopCount1)).data == 3, "core 1 DROOP_COUNT1 after three onsets");
  b.rd(core_addr(1, kDroopCount2));
  b.rd(core_addr(1, kResDroop));
  b.wr(kCounterClear, 3);
  h.step(30);
  for (int c = 0; c < b.cores(); ++c) {
    b.rd(core_addr(c, kDroopCount1));
    b.rd(core_addr(c, kResDroop));
  }

  // Levels off: the outputs fall after the dwell, counts hold
  for (int c = 0; c < b.cores(); ++c) b.wr(core_addr(c, kDroopCfg), 0);
  h.step(400);
  for (int c = 0; c < b.cores(); ++c) {
    b.expect(b.rd(core_addr(c, kThrottleStatus)).data == 0, "THROTTLE_STATUS after release");
    b.rd(core_addr(c, kDroopCount1));
    b.rd(core_addr(c, kResDroop));
    b.rd(core_addr(c, kSensorStatus));
  }
  b.wr(kStatus, MVP_ST_DROOP);
  b.expect((b.rd(kStatus).data & MVP_ST_DROOP) == 0, "STATUS.DROOP not cleared");
}

// Cycle-exact latencies of the droop registers, with forced sensor codes on
// core 0 and a clean code of 40 on the others
MVP_TEST(regs_droop_timing) {
  Bench b(h);
  Plants& p = h.plants();
  const BuildConfig& build = h.build();
  constexpr int kBase = 40;

  // Sensor script: the code of each sample cycle of core 0
  int                          base = kBase;
  std::vector<std::pair<uint64_t, int>> counts;  // sample cycle, ones count (-1 all ones)
  auto code_of = [&](uint64_t sample) {
    for (const auto& entry : counts)
      if (entry.first == sample) return entry.second;
    return base;
  };
  auto drive = [&](Harness& hh) {
    uint64_t sample = hh.cycles_since_reset();
    for (int c = 0; c < b.cores(); ++c) {
      int count = c == 0 ? code_of(sample) : kBase;
      p.sensors[c].fault       = count < 0 ? SensorFault::kAllOnes : SensorFault::kForce;
      p.sensors[c].force_count = std::max(count, 0);
    }
  };
  h.add_checker(drive);
  drive(h);

  // Level one at 35 on core 0: a sample of 30 trips it and the next sample of
  // 40 releases it (RELEASE 0)
  const uint32_t level1 = MVP_FIELD_PUT(MVP_DROOP_CFG_LEVEL1, 35u) | MVP_DROOP_CFG_L1_EN_MASK;
  b.wr(core_addr(0, kDroopCal), 0);
  b.wr(core_addr(0, kDroopCfg), level1);
  b.step_to(100);

  auto sensor_code = [&](uint64_t t) {
    return MVP_FIELD_GET(b.read_at(t, core_addr(0, kSensorStatus)).data, MVP_SENSOR_STATUS_CODE);
  };
  auto next = [&](uint64_t gap = 12) { return b.now() + gap; };

  // SENSOR_STATUS.CODE shows the sample of three cycles before
  for (int lag = 2; lag <= 4; ++lag) {
    uint64_t n = next();
    counts.push_back({n, 30});
    unsigned code     = sensor_code(n + static_cast<uint64_t>(lag));
    unsigned expected = lag == 3 ? 30u : 40u;
    if (code != expected) h.fail("CODE %u at sample+%d, expected %u", code, lag, expected);
  }

  // A DROOP_CAL write applies to CODE from the sample of the cycle before its
  // access cycle
  for (int round = 0; round < 2; ++round) {
    uint64_t w = next(20);
    for (uint64_t s = w - 8; s <= w + 8; ++s) counts.push_back({s, 41 + static_cast<int>(s - (w - 8))});
    int offset = round == 0 ? 5 : 0;
    b.write_at(w, core_addr(0, kDroopCal), MVP_FIELD_PUT(MVP_DROOP_CAL_OFFSET, static_cast<uint32_t>(offset)));
    uint64_t t        = w + 2 + static_cast<uint64_t>(round);
    unsigned code     = sensor_code(t);
    unsigned expected = static_cast<unsigned>(code_of(t - 3) + offset);
    if (code != expected)
      h.fail("CODE %u in cycle w+%llu after a DROOP_CAL write (offset %d), expected %u", code,
             static_cast<unsigned long long>(t - w), offset, expected);
  }

  // SENSOR_FLAGS.ALL_ONES reads set from sample+2, and a W1C in the cycle the
  // set lands (sample+1) loses to it
  const uint32_t flags = core_addr(0, kSensorFlags);
  for (int lag = 1; lag <= 2; ++lag) {
    uint64_t n = next();
    counts.push_back({n, -1});
    uint32_t value = b.read_at(n + static_cast<uint64_t>(lag), flags).data & MVP_SENSOR_FLAGS_ALL_ONES;
    if (value != (lag == 2 ? 1u : 0u)) h.fail("ALL_ONES %u at sample+%d", value, lag);
    b.step_to(n + 8);
    b.wr(flags, 3);
  }
  for (int lag = 1; lag <= 2; ++lag) {
    uint64_t n = next();
    counts.push_back({n, -1});
    b.write_at(n + static_cast<uint64_t>(lag), flags, 1);
    uint32_t value = b.rd(flags).data & MVP_SENSOR_FLAGS_ALL_ONES;
    if (value != (lag == 1 ? 1u : 0u))
      h.fail("ALL_ONES %u after a W1C at sample+%d, expected %u", value, lag, lag == 1 ? 1 : 0);
    b.wr(flags, 3);
  }

  // STATUS.SENSOR with the same latency
  const uint32_t sensor_bit = MVP_ST_SENSOR;
  b.wr(kStatus, sensor_bit);
  for (int lag = 1; lag <= 2; ++lag) {
    uint64_t n = next();
    counts.push_back({n, -1});
    uint32_t value = b.read_at(n + static_cast<uint64_t>(lag), kStatus).data & sensor_bit;
    if ((value != 0) != (lag == 2)) h.fail("STATUS.SENSOR %u at sample+%d", value != 0, lag);
    b.step_to(n + 8);
    b.wr(kStatus, sensor_bit);
  }
  for (int lag = 1; lag <= 2; ++lag) {
    uint64_t n = next();
    counts.push_back({n, -1});
    b.write_at(n + static_cast<uint64_t>(lag), kStatus, sensor_bit);
    uint32_t value = b.rd(kStatus).data & sensor_bit;
    if ((value != 0) != (lag == 1))
      h.fail("STATUS.SENSOR %u after a W1C at sample+%d", value != 0, lag);
    b.wr(kStatus, sensor_bit);
    b.wr(flags, 3);
  }

  // DROOP_COUNT1 changes in sample+3
  const uint32_t count1 = core_addr(0, kDroopCount1);
  for (int lag = 2; lag <= 3; ++lag) {
    uint32_t before = b.rd(count1).data;
    uint64_t n      = next();
    counts.push_back({n, 30});
    uint32_t value    = b.read_at(n + static_cast<uint64_t>(lag), count1).data;
    uint32_t expected = before + (lag == 3 ? 1u : 0u);
    if (value != expected)
      h.fail("DROOP_COUNT1 %u at sample+%d, expected %u", value, lag, expected);
  }
  // The onset lands at the end of sample+2; a clear written in sample+1
  // reaches the counter in that cycle, which still counts
  for (int lag = 0; lag <= 3; ++lag) {
    uint64_t n = next();
    counts.push_back({n, 30});
    b.write_at(n + static_cast<uint64_t>(lag), kCounterClear, 1);
    uint32_t value    = b.read_at(n + 8, count1).data;
    uint32_t expected = lag <= 1 ? 1u : 0u;
    if (value != expected)
      h.fail("DROOP_COUNT1 %u after COUNTER_CLEAR at sample+%d, expected %u", value, lag, expected);
  }

  // STATUS.DROOP changes in sample+3, a W1C in sample+2 loses to the set
  const uint32_t droop_bit = MVP_ST_DROOP;
  b.wr(kStatus, droop_bit);
  for (int lag = 2; lag <= 3; ++lag) {
    uint64_t n = next();
    counts.push_back({n, 30});
    uint32_t value = b.read_at(n + static_cast<uint64_t>(lag), kStatus).data & droop_bit;
    if ((value != 0) != (lag == 3)) h.fail("STATUS.DROOP %u at sample+%d", value != 0, lag);
    b.step_to(n + 8);
    b.wr(kStatus, droop_bit);
  }
  for (int lag = 2; lag <= 3; ++lag) {
    uint64_t n = next();
    counts.push_back({n, 30});
    b.write_at(n + static_cast<uint64_t>(lag), kStatus, droop_bit);
    uint32_t value = b.rd(kStatus).data & droop_bit;
    if ((value != 0) != (lag == 2))
      h.fail("STATUS.DROOP %u after a W1C at sample+%d", value != 0, lag);
    b.wr(kStatus, droop_bit);
  }

  // RES_DROOP: one trip makes droop the cause in cycle sample+3 only
  if (build.residency_en) {
    const uint32_t res = core_addr(0, kResDroop);
    for (int lag = 3; lag <= 4; ++lag) {
      uint32_t before = b.rd(res).data;
      uint64_t n      = next();
      counts.push_back({n, 30});
      uint32_t value    = b.read_at(n + static_cast<uint64_t>(lag), res).data;
      uint32_t expected = before + (lag == 4 ? 1u : 0u);
      if (value != expected) h.fail("RES_DROOP %u at sample+%d, expected %u", value, lag, expected);
    }
    for (int lag = 2; lag <= 3; ++lag) {
      uint64_t n = next();
      counts.push_back({n, 30});
      b.write_at(n + static_cast<uint64_t>(lag), kCounterClear, 2);
      uint32_t value    = b.read_at(n + 8, res).data;
      uint32_t expected = lag == 2 ? 1u : 0u;
      if (value != expected)
        h.fail("RES_DROOP %u after COUNTER_CLEAR at sample+%d, expected %u", value, lag, expected);
    }
  }

  // WINMIN over one-interval windows: the value shown in the last cycle of
  // an interval belongs to it, the one shown in its first cycle to the next
  auto winmin = [&](uint64_t t) {
    return MVP_FIELD_GET(b.read_at(t, core_addr(0, kSensorStatus)).data, MVP_SENSOR_STATUS_WINMIN);
  };
  uint64_t k = b.now() / kInterval + 2;
  counts.push_back({(k + 1) * kInterval - 4, 25});
  counts.push_back({(k + 2) * kInterval - 3, 26});
  unsigned value = winmin((k + 1) * kInterval + 20);
  if (value != 25) h.fail("WINMIN %u with a dip shown in the window's last cycle, expected 25", value);
  value = winmin((k + 2) * kInterval + 20);
  if (value != kBase) h.fail("WINMIN %u, expected %d (dip shown after the window)", value, kBase);
  value = winmin((k + 3) * kInterval + 20);
  if (value != 26) h.fail("WINMIN %u with a dip shown in the window's first cycle, expected 26", value);

  // WINDOW lowered from 2 to 0 in mid-window ends the window at the next
  // interval start
  k = (b.now() / kInterval + 4) / 4 * 4 + 4;
  b.wr(core_addr(0, kDroopCal), 2u << 8);
  counts.push_back({(k - 2) * kInterval + 50, 33});
  counts.push_back({(k + 1) * kInterval + 50, 31});
  value = winmin(k * kInterval + 30);
  if (value != 33) h.fail("WINMIN %u of a four-interval window, expected 33", value);
  b.step_to((k + 1) * kInterval + 100);
  b.wr(core_addr(0, kDroopCal), 0);
  value = winmin((k + 2) * kInterval + 20);
  if (value != 31) h.fail("WINMIN %u after WINDOW 2 -> 0 in mid-window, expected 31", value);
  value = winmin((k + 3) * kInterval + 20);
  if (value != kBase) h.fail("WINMIN %u one interval later, expected %d", value, kBase);

  // After reset the values CODE shows in the first three cycles are left out
  base = 10;
  counts.clear();
  b.reset(4);
  base = kBase;
  drive(h);
  value = sensor_code(3);
  if (value != kBase) h.fail("CODE %u in cycle 3 after reset, expected %d", value, kBase);
  value = winmin(kInterval + 20);
  if (value != kBase) h.fail("WINMIN %u of the first window, expected %d", value, kBase);
  b.report("droop timing");
}

MVP_TEST(regs_status_settled) {
  Bench b(h);
  std::mt19937_64& rng = h.rng();
  b.wait_boot();
  b.check_settled("after boot");
  for (int c = 0; c < b.cores(); ++c) {
    b.expect(b.rd(core_addr(c, kThrottleStatus)).data == 0, "THROTTLE_STATUS 0x%llx idle",
             b.rd(core_addr(c, kThrottleStatus)).data);
    b.rd(core_addr(c, kSensorStatus));
    b.rd(core_addr(c, kSensorFlags));
  }

  // Software targets, including requests below RATIO_MIN and above RMAX
  for (int round = 0; round < 3; ++round) {
    for (int c = 0; c < b.cores(); ++c) {
      uint32_t ratio = rng() % 64;
      if (c == 0) ratio = 2;
      if (c == 1) ratio = 63;
      b.wr(core_addr(c, kCoreReq), core_req(ratio));
    }
    b.check_settled("software targets");
  }

  // A table with a lower RMAX clamps the targets
  VfGroup g;
  for (int r = 0; r < 64; ++r) g.code[r] = static_cast<uint8_t>(std::min(90 + 3 * r, 255));
  g.guard = 6;
  g.vmax  = 200;
  g.ratio_min = 5;
  write_vf_group(b, g);
  b.wr(kCommit, kCommitVf);
  b.sync_vf();
  h.info("RMAX %u, rail target %u", b.m.rmax(), b.m.rail_target());
  b.check_settled("clamped by the new table");
}

// Automatic mode with no allocator built: every core targets the boot ratio
MVP_TEST(regs_auto_mode) {
  Bench b(h);
  std::mt19937_64& rng = h.rng();
  b.wait_boot();
  for (int c = 0; c < b.cores(); ++c) {
    b.wr(core_addr(c, kCoreReq), core_req(static_cast<uint32_t>(10 + rng() % 30)));
  }
  b.check_settled("software targets");
  b.wr(kCtrl, 2);
  b.expect(b.rd(kCtrl).data == 2, "CTRL 0x%08llx, expected AUTO_MODE only", b.rd(kCtrl).data);
  for (int c = 0; c < b.cores(); ++c) {
    b.expect(b.m.target(c) == 8, "model target %llu in automatic mode, expected the boot ratio",
             b.m.target(c));
  }
  b.check_settled("automatic mode, reset group");

  // A group with a lower RATIO_MIN leaves the boot-ratio targets in place
  VfGroup g;
  for (int r = 0; r < 64; ++r) g.code[r] = static_cast<uint8_t>(std::min(96 + 2 * r, 255));
  g.ratio_min = 4;
  write_vf_group(b, g);
  b.wr(kCommit, kCommitVf);
  b.sync_vf();
  h.step(200);
  for (int c = 0; c < b.cores(); ++c) {
    uint32_t target = MVP_FIELD_GET(b.rd(core_addr(c, kDvfsStatus)).data, MVP_DVFS_STATUS_TARGET);
    if (target != b.m.target(c))
      h.fail("core %d DVFS_STATUS.TARGET %u in automatic mode, expected %u", c, target,
             b.m.target(c));
  }
  b.check_settled("automatic mode, RATIO_MIN 4");

  // CORE_REQ written in automatic mode is stored and taken once it ends
  for (int c = 0; c < b.cores(); ++c) b.wr(core_addr(c, kCoreReq), core_req(12u));
  b.check_settled("automatic mode after CORE_REQ writes");
  b.wr(kCtrl, 0);
  b.check_settled("software mode again");
}

// ============================================================================
// Timebase
// ============================================================================
MVP_TEST(regs_time) {
  Bench b(h);
  // Interval edges under the reset period
  for (uint64_t k = 1; k < 3; ++k) {
    b.read_at(k * kInterval - 1, kTime);
    b.read_at(k * kInterval + 2, kTime);
  }
  b.read_at(8 * kInterval - 2, kTime);
  ApbResult r = b.read_at(8 * kInterval + 1, kTime);
  b.expect(r.data == (8u << 16), "TIME 0x%08llx at the second boundary, expected 0x00080000", r.data);

  // A shorter period wraps an index already past it
  b.step_to(11 * kInterval + 100);
  b.wr(kPeriod, 1);
  r = b.read_at(12 * kInterval + 5, kTime);
  b.expect((r.data & 0xFFu) == 0, "index %llu after lowering PERIOD, expected 0", r.data & 0xFFu);
  for (uint64_t k = 13; k < 17; ++k) b.read_at(k * kInterval, kTime);

  // Every interval a boundary
  b.wr(kPeriod, 0);
  for (uint64_t k = 18; k < 21; ++k) b.read_at(k * kInterval + 1, kTime);
  b.wr(kPeriod, 0xFF);
  b.step_to(30 * kInterval);
  b.rd(kTime);
}

// ============================================================================
// Random traffic
// ============================================================================
MVP_TEST(regs_random_traffic) {
  Bench b(h);
  b.wait_boot();
  TrafficOptions options;
  options.accesses = 6000;
  random_traffic(b, options);
  sweep_read(b);

  // Under lock for the last stretch
  b.wr(kCtrl, 1);
  options.accesses   = 1500;
  options.allow_lock = true;
  random_traffic(b, options);
  b.report("random traffic");
}

// ============================================================================
// Reset
// ============================================================================
MVP_TEST(regs_access_after_reset) {
  Bench b(h);
  // Cycle 0 was a boundary, so a commit just after it waits for the next one
  b.expect(!b.wr(kWeightShadow, 7).slverr, "write in cycle 1 refused");
  b.expect(!b.wr(kCommit, kCommitWeights).slverr, "commit in cycle 3 refused");
  b.expect(b.wr(kWeightShadow + 4, 9).slverr, "weight shadow written while pending");
  b.expect(b.rd(kWeightActive).data == 1, "weights adopted before the second boundary");
  uint64_t boundary = b.m.next_boundary(1);
  b.expect(boundary == 8 * kInterval, "second boundary at %llu, expected %llu", boundary, 8 * kInterval);
  b.expect(b.read_at(boundary, kCommit).data == kCommitWeights, "COMMIT not pending at the boundary");
  b.expect(b.read_at(boundary + 3, kWeightActive).data == 7, "weights not adopted at the second boundary");
  b.rd(kCommit);

  // Write and read with their setup cycles in the first cycle after reset
  for (int round = 0; round < 3; ++round) {
    b.wr(kPeriod, 5);
    b.wr(kLimitShadow, 0x99);
    b.reset(2 + round);
    if (b.now() != 0) h.fail("not at cycle 0 after reset");
    ApbResult w = b.wr(kPeriod, 2u + static_cast<uint32_t>(round));
    b.expect(!w.slverr && w.cycles == 2, "first write after reset: slverr %llu cycles %llu", w.slverr,
             w.cycles);
    b.rd(kPeriod);
    b.rd(kLimitShadow);
    b.reset(1);
    ApbResult r = b.rd(kId);
    b.expect(!r.slverr && r.cycles == 3 && (r.data >> 16) == 0x4D56u,
             "first read after reset: 0x%08llx", r.data);
    b.rd(kPeriod);
  }
}

MVP_TEST(regs_reset_mid_access) {
  Bench b(h);
  std::mt19937_64& rng = h.rng();
  b.wait_boot();
  for (int round = 0; round < 6; ++round) {
    bool write = round % 2 == 0;
    b.wr(kPeriod, 3);
    b.wr(kLimitShadow, 0x42);
    if (round == 2) b.wr(kCommit, kCommitLimits | kCommitWeights);
    // Reset in the access phase: a write's only access cycle, a read's first
    // or second
    h.apb_begin(write, write ? kPeriod : kLimitShadow, 6);
    h.step(write ? 1 : 1 + static_cast<int>(rng() % 2));
    b.reset(1 + static_cast<int>(rng() % 4));
    if (h.apb_busy()) {
      h.fail("access still in progress after reset");
      return;
    }
    b.expect(h.apb_last().aborted, "access cut by reset not reported as aborted");
    for (uint32_t a : {kPeriod, kLimitShadow, kLimitActive, kCommit, kCtrl, kStatus}) b.rd(a);
  }
  sweep_read(b);

  // A read held through reset: pready stays low in reset (checked by the
  // harness every reset cycle) and the read completes afterwards
  for (uint32_t a : {kId, kPeriod}) {
    h.apb_begin(false, a, 0, 0);
    h.step(1);
    b.held_access = true;
    h.reset_holding_apb(3);
    b.m.reset();
    b.m.track_status(kFaultBits);
    while (h.apb_busy()) h.step();
    b.expect(!h.apb_last().aborted && !b.held_access, "held read at 0x%03llx did not complete", a);
    b.rd(kPeriod);
  }
}

MVP_TEST(regs_reset_mid_traffic) {
  Bench b(h);
  std::mt19937_64& rng = h.rng();
  for (int round = 0; round < 4; ++round) {
    b.wait_boot();
    TrafficOptions options;
    options.accesses = 300 + static_cast<int>(rng() % 600);
    random_traffic(b, options);

    // Targets moving and trips active when the reset comes
    for (int c = 0; c < b.cores(); ++c) {
      b.wr(core_addr(c, kCoreReq), static_cast<uint32_t>(rng() % 64));
    }
    h.step(static_cast<int>(rng() % 40));
    b.reset(1 + static_cast<int>(rng() % 8));
    sweep_read(b);
    b.wait_boot();
    b.check_settled("after reset in mid-traffic");
  }
}

// ============================================================================
// Limit-residency counters
// ============================================================================
namespace {

constexpr uint32_t kResCurrent = MVP_RES_CURRENT;
constexpr uint32_t kResThermal = MVP_RES_THERMAL;
constexpr uint32_t kResCap     = MVP_RES_CAP;
constexpr uint32_t kPowerMaxLimit = MVP_LIM_POWER_MASK;

// THROTTLE_STATUS.CAUSE codes, which also index the counters below
enum Cause : int { kCauseNone = 0, kCauseDroop = 1, kCauseCurrent = 2, kCauseThermal = 3, kCauseCap = 4 };
constexpr int         kCauses             = 5;
constexpr uint32_t    kResidencyRegs[]    = {kResDroop, kResCurrent, kResThermal, kResCap};
const char* const     kCauseNames[kCauses] = {"none", "droop", "current", "thermal", "cap"};

// State of a source in one cycle
constexpr uint8_t kSourceOff     = 0;
constexpr uint8_t kSourceOn      = 1;
constexpr uint8_t kSourceUnknown = 2;

// Activity of the four throttle sources in every cycle, and the cause
// counts that follow from them since the last COUNTER_CLEAR.RESIDENCY
class CauseModel {
 public:
  CauseModel(Harness& harness, int cores, uint64_t horizon, bool report = true)
      : h_(harness),
        report_(report),
        cores_(cores),
        horizon_(horizon),
        droop_(cores, std::vector<uint8_t>(horizon, kSourceUnknown)),
        thermal_(cores, std::vector<uint8_t>(horizon, kSourceUnknown)),
        current_(horizon, kSourceUnknown),
        current_level_(horizon, kSourceOn),
        cap_(horizon, kSourceOff),
        counts_(cores),
        totals_(cores),
        last_(cores, kCauseNone) {}

  bool     started() const { return started_; }
  uint64_t switches() const { return switches_; }
  uint64_t unpredicted() const { return unpredicted_; }
  uint64_t total(int cause) const {
    uint64_t sum = 0;
    for (const auto& core : totals_) sum += core[cause];
    return sum;
  }
  uint8_t current(uint64_t cycle) const { return cycle < horizon_ ? current_[cycle] : kSourceUnknown; }

  void droop(int core, uint64_t cycle, bool on) { put(droop_[core], cycle, on ? kSourceOn : kSourceOff); }
  void thermal(int core, uint64_t cycle, bool on) { put(thermal_[core], cycle, on ? kSourceOn : kSourceOff); }

  // Package-wide sources over a range of cycles, both ends included
  void current_range(uint64_t from, uint64_t to, uint8_t state) { fill(current_, from, to, state); }
  void current_level_range(uint64_t from, uint64_t to, uint8_t state) { fill(current_level_, from, to, state); }
  void cap_range(uint64_t from, uint64_t to, uint8_t state) { fill(cap_, from, to, state); }
  uint64_t last_cycle() const { return horizon_ - 1; }

  // COUNTER_CLEAR.RESIDENCY in its access cycle; the counts restart with the
  // cycle after it, which counts
  void clear(uint64_t access) {
    if (started_) advance(access);
    for (auto& core : counts_) core.fill(0);
    next_    = access + 1;
    started_ = true;
  }

  // Cause cycles of one source up to and including the given cycle
  uint64_t count(int core, int cause, uint64_t through) {
    advance(through);
    return counts_[core][cause];
  }

 private:
  void put(std::vector<uint8_t>& line, uint64_t cycle, uint8_t state) {
    if (cycle < horizon_) line[cycle] = state;
  }
  void fill(std::vector<uint8_t>& line, uint64_t from, uint64_t to, uint8_t state) {
    for (uint64_t x = from; x <= to && x < horizon_; ++x) line[x] = state;
  }

  // First active source in the order droop, current, thermal, cap; -1 when
  // a source not yet decided by then could be the cause
  int cause_of(int core, uint64_t x) const {
    uint8_t droop = droop_[core][x];
    if (droop != kSourceOff) return droop == kSourceOn ? kCauseDroop : -1;
    uint8_t current = current_[x] == kSourceOff || current_level_[x] == kSourceOff ? kSourceOff
                      : current_[x] == kSourceOn && current_level_[x] == kSourceOn ? kSourceOn
                                                                                    : kSourceUnknown;
    if (current != kSourceOff) return current == kSourceOn ? kCauseCurrent : -1;
    uint8_t thermal = thermal_[core][x];
    if (thermal != kSourceOff) return thermal == kSourceOn ? kCauseThermal : -1;
    uint8_t cap = cap_[x];
    if (cap != kSourceOff) return cap == kSourceOn ? kCauseCap : -1;
    return kCauseNone;
  }

  void advance(uint64_t through) {
    if (through >= horizon_) {
      h_.fail("residency model: cycle %llu past the modelled horizon", static_cast<unsigned long long>(through));
      throw HarnessAbort{"residency horizon"};
    }
    for (; next_ <= through; ++next_) {
      for (int c = 0; c < cores_; ++c) {
        int cause = cause_of(c, next_);
        if (cause < 0) {
          if (++unpredicted_ <= 4 && report_)
            h_.fail("test placement: cause of core %d in cycle %llu not predicted, a source changes there "
                    "without a droop trip over it",
                    c, static_cast<unsigned long long>(next_));
          cause = kCauseNone;
        }
        ++counts_[c][cause];
        ++totals_[c][cause];
        if (cause != last_[c]) ++switches_;
        last_[c] = cause;
      }
    }
  }

  Harness&                             h_;
  bool                                 report_;
  int                                  cores_;
  uint64_t                             horizon_;
  std::vector<std::vector<uint8_t>>    droop_;
  std::vector<std::vector<uint8_t>>    thermal_;
  std::vector<uint8_t>                 current_;        // peak-current throttle on
  std::vector<uint8_t>                 current_level_;  // THROTTLE_CFG.CURRENT_LEVEL not zero
  std::vector<uint8_t>                 cap_;
  std::vector<std::array<uint64_t, kCauses>> counts_;
  std::vector<std::array<uint64_t, kCauses>> totals_;
  std::vector<int>                     last_;
  uint64_t                             next_        = 0;
  bool                                 started_     = false;
  uint64_t                             switches_    = 0;
  uint64_t                             unpredicted_ = 0;
};

// Cap throttle level with one capping run at every interval start
// (PERIOD_M1 zero): up by one in a run whose limit group holds the budget
// at MF with SHORT_AVG above SHORT_LIMIT, down by one in any other run
struct CapPlan {
  std::vector<std::pair<uint64_t, bool>> modes;  // adopting boundary, budget held at MF
  uint64_t change = 0;                           // boundary to the cycle t + 8 of its run

  unsigned level_after(uint64_t boundary) const {
    if (modes.empty()) return 0;
    unsigned level = 0;
    for (uint64_t run = modes.front().first; run <= boundary; run += kInterval) {
      bool clamped = false;
      for (const auto& mode : modes) {
        if (mode.first <= run) clamped = mode.second;
      }
      level = clamped ? std::min(7u, level + 1) : (level > 0 ? level - 1 : 0);
    }
    return level;
  }

  // Level shown in cycle t
  int level_at(uint64_t t) const {
    if (modes.empty() || t < modes.front().first) return 0;
    uint64_t run = t - t % kInterval;
    if (t < run + change) return run == modes.front().first ? 0 : static_cast<int>(level_after(run - kInterval));
    return static_cast<int>(level_after(run));
  }
};

}  // namespace

// Every source of the throttle arbiter in turn and in overlap, with droop
// trips switching the cause every few cycles; every read of RES_* is
// compared with the cause model at its own cycle
MVP_TEST(regs_residency_sources) {
  Bench              b(h);
  Plants&            p     = h.plants();
  const BuildConfig& build = h.build();
  const int          n     = b.cores();
  std::mt19937_64&   rng   = h.rng();
  constexpr uint64_t kHorizon    = 120000;
  constexpr int      kTripCount  = 30;
  constexpr int      kQuietCount = 40;
  constexpr unsigned kDwell      = 4;
  constexpr unsigned kCurrentLevel = 5;
  const bool         zero_weight = MVP_FIELD_GET(MVP_CORE_REQ_RESET, MVP_CORE_REQ_WEIGHT) == 0;
  const uint64_t     change      = cap_run_delay(n, zero_weight) + 8;
  h.set_watchdog(kHorizon - 2000);
  // CAUSE and LEVEL belong to the outputs of the same cycle, so a source
  // whose request reaches the arbiter in cycle x is the cause from x + 1,
  // when the level it sets is on throttle_o. Droop is given by its outputs
  // already (stretch_o in cycle n + 3).
  CauseModel cause(h, n, kHorizon);
  // The same sources counted in the cycle of their request; it only
  // describes a mismatch and never passes a read
  CauseModel early(h, n, kHorizon, false);
  CapPlan    plan;
  plan.change = change;

  // Droop script: bursts of 1 to 5 tripping samples per core, and ranges in
  // which every core trips
  std::vector<std::vector<uint8_t>> bursts(n, std::vector<uint8_t>(kHorizon, 0));
  for (int c = 0; c < n; ++c) {
    bool on = false;
    for (uint64_t s = 0; s < kHorizon;) {
      uint64_t length = on ? 1 + rng() % 5 : 2 + rng() % 13;
      for (uint64_t k = s; k < s + length && k < kHorizon; ++k) bursts[c][k] = on;
      s += length;
      on = !on;
    }
  }
  std::vector<bool>                          bursting(n, false);
  std::vector<std::pair<uint64_t, uint64_t>> masks;  // sample cycles
  auto masked = [&](uint64_t sample) {
    for (const auto& range : masks) {
      if (sample >= range.first && sample <= range.second) return true;
    }
    return false;
  };
  // Droop over every core for the cause cycles given
  auto cover = [&](uint64_t from, uint64_t to) { masks.push_back({from - 4, to - 2}); };
  auto drive = [&](Harness& hh) {
    uint64_t sample = hh.cycles_since_reset();
    bool     all    = masked(sample);
    for (int c = 0; c < n; ++c) {
      bool low                 = all || (bursting[c] && sample < kHorizon && bursts[c][sample]);
      p.sensors[c].fault       = SensorFault::kForce;
      p.sensors[c].force_count = low ? kTripCount : kQuietCount;
    }
  };
  h.add_checker(drive);
  drive(h);

  // Droop from the reference model, thermal from the telemetry model
  b.on_droop = [&](int c, uint64_t sample, const RefModel::DroopOut& out) {
    cause.droop(c, sample + RefModel::kDroopLatency, out.stretch);
    early.droop(c, sample + RefModel::kDroopLatency, out.stretch);
  };
  h.add_cycle_observer([&](Harness& hh, const PortCycle& ports) {
    if (ports.in_reset) return;
    for (int c = 0; c < n; ++c) {
      bool on = hh.telemetry().thermal_request(c) != 0;
      cause.thermal(c, ports.cycle + 2, on);
      early.thermal(c, ports.cycle + 1, on);
    }
  });
  if (!build.current_limit_en) {
    cause.current_range(0, cause.last_cycle(), kSourceOff);
    early.current_range(0, early.last_cycle(), kSourceOff);
  }

  // Mismatches: the first few of each register in detail, then a total
  std::array<uint64_t, kCauses> mismatches{};
  uint64_t early_matches = 0;

  // Reads against the model
  uint64_t compared = 0, nonzero = 0, cap_compared = 0;
  h.add_apb_observer([&](Harness& hh, const ApbTransfer& t) {
    if (hh.in_reset()) return;
    uint32_t addr = t.addr & 0xFFFu;
    if (t.write) {
      if (addr == kCounterClear && !t.result.slverr && (t.data & MVP_COUNTER_CLEAR_RESIDENCY)) {
        cause.clear(t.cycle);
        early.clear(t.cycle);
      }
      return;
    }
    uint64_t first = t.cycle - 1;
    if (addr == MVP_CAP_STATUS) {
      int level = plan.level_at(first);
      if (level >= 0) {
        ++cap_compared;
        unsigned got = MVP_FIELD_GET(t.result.data, MVP_CAP_STATUS_CAP_LEVEL);
        if (got != static_cast<unsigned>(level))
          h.fail("CAP_STATUS.CAP_LEVEL %u in cycle %llu, expected %d", got, static_cast<unsigned long long>(first),
                 level);
      }
      uint8_t on = early.current(first);
      if (on != kSourceUnknown) {
        bool got = MVP_FIELD_GET(t.result.data, MVP_CAP_STATUS_CURRENT_THROTTLE);
        if (got != (on == kSourceOn))
          h.fail("CAP_STATUS.CURRENT_THROTTLE %d in cycle %llu, expected %d", got,
                 static_cast<unsigned long long>(first), on == kSourceOn);
      }
      return;
    }
    if (addr < kCoreBase) return;
    int      core   = static_cast<int>((addr - kCoreBase) / kCoreStride);
    uint32_t offset = (addr - kCoreBase) % kCoreStride;
    int      source = kCauseNone;
    for (int i = 0; i < 4; ++i) {
      if (offset == kResidencyRegs[i]) source = i + 1;
    }
    if (source == kCauseNone || core >= n) return;
    bool present = build.residency_en && (source != kCauseCurrent || build.current_limit_en);
    if (present && !cause.started()) return;
    uint64_t want = present ? cause.count(core, source, first - 1) : 0;
    uint64_t want_early = present ? early.count(core, source, first - 1) : 0;
    ++compared;
    nonzero += want != 0;
    if (t.result.slverr || t.result.data != want) {
      early_matches += !t.result.slverr && t.result.data == want_early;
      if (++mismatches[source] <= 3)
        h.fail("core %d %s read in cycle %llu: %u (pslverr %d), expected %llu", core,
               source == kCauseDroop     ? "RES_DROOP"
               : source == kCauseCurrent ? "RES_CURRENT"
               : source == kCauseThermal ? "RES_THERMAL"
                                         : "RES_CAP",
               static_cast<unsigned long long>(first), t.result.data, t.result.slverr,
               static_cast<unsigned long long>(want));
    }
  });

  // Helpers for placement and reading
  auto at_phase = [&](uint64_t k) {
    uint64_t now    = b.now();
    uint64_t target = now - now % kInterval + k;
    if (target <= now + 2) target += kInterval;
    b.step_to(target);
  };
  auto read_until = [&](uint64_t until) {
    while (b.now() + 8 < until) {
      b.rd(core_addr(static_cast<int>(rng() % n), kResidencyRegs[rng() % 4]));
      uint64_t gap = rng() % 12;
      if (b.now() + gap + 8 < until) h.step(static_cast<int>(gap));
    }
    b.step_to(until);
  };
  auto sweep = [&]() {
    for (int c = 0; c < n; ++c) {
      for (uint32_t reg : kResidencyRegs) b.rd(core_addr(c, reg));
    }
    b.rd(MVP_CAP_STATUS);
  };

  // Limit group with the three fields this test moves; returns the
  // adopting boundary
  auto commit_limits = [&](uint32_t peak, uint32_t budget_max, uint32_t short_limit) {
    std::array<uint32_t, MVP_LIMIT_WORDS> words = {
        MVP_LIM_SHORT_LIMIT_RESET,  MVP_LIM_LONG_LIMIT_RESET,  MVP_LIM_THERMAL_LIMIT_RESET,
        MVP_LIM_PEAK_CURRENT_RESET, MVP_LIM_CURRENT_HYST_RESET, MVP_LIM_BUDGET_MAX_RESET,
        MVP_LIM_SHORT_GAIN_RESET,   MVP_LIM_LONG_GAIN_RESET,   MVP_LIM_THERMAL_GAIN_RESET,
        MVP_LIM_SHORT_MARGIN_RESET, MVP_LIM_LONG_MARGIN_RESET, MVP_LIM_THERMAL_MARGIN_RESET};
    words[MVP_LIM_PEAK_CURRENT] = peak;
    words[MVP_LIM_CURRENT_HYST] = 0;
    words[MVP_LIM_BUDGET_MAX]   = budget_max;
    words[MVP_LIM_SHORT_LIMIT]  = short_limit;
    for (unsigned w = 0; w < MVP_LIMIT_WORDS; ++w) b.wr(MVP_LIMIT_SHADOW(w), words[w]);
    uint64_t access = b.now() + 2;
    if (b.write_at(access, kCommit, kCommitLimits).slverr) h.fail("limit commit refused");
    uint64_t boundary = b.m.next_boundary(access + 1);
    if (boundary != (access / kInterval + 1) * kInterval)
      h.fail("test placement: limit commit in cycle %llu adopted at %llu, not the next interval start",
             static_cast<unsigned long long>(access), static_cast<unsigned long long>(boundary));
    // The peak-current compare of the adopting interval uses the new limit,
    // and the request changes in its cycle 561
    if (build.current_limit_en) {
      cause.current_range(boundary + 562, cause.last_cycle(), peak == 0 ? kSourceOn : kSourceOff);
      early.current_range(boundary + 561, early.last_cycle(), peak == 0 ? kSourceOn : kSourceOff);
    }
    return boundary;
  };

  // Cap source from the plan. The run of a boundary changes the cap
  // request in cycle t + 8 and in no other, so the cap is the cause from
  // the cycle after.
  std::vector<uint64_t> placed;
  auto replan = [&]() {
    uint64_t first = plan.modes.front().first;
    for (uint64_t run = first; run < kHorizon; run += kInterval) {
      bool before = run > first && plan.level_after(run - kInterval) != 0;
      bool after  = plan.level_after(run) != 0;
      uint64_t end = run + kInterval - 1;
      cause.cap_range(run, run + change, before);
      cause.cap_range(run + change + 1, end, after);
      early.cap_range(run, run + change - 1, before);
      early.cap_range(run + change, end, after);
      if (before != after && std::find(placed.begin(), placed.end(), run) == placed.end()) {
        if (run + change < b.now() + 8)
          h.fail("test placement: cap change in cycle %llu too close", static_cast<unsigned long long>(run + change));
        placed.push_back(run);
      }
    }
  };
  auto throttle_cfg = [](unsigned level) {
    return MVP_FIELD_PUT(MVP_THROTTLE_CFG_DWELL, kDwell) | MVP_FIELD_PUT(MVP_THROTTLE_CFG_CURRENT_LEVEL, level);
  };
  // CURRENT_LEVEL written in a cycle with droop over every core, because
  // its latency to the arbiter is not given
  auto set_current_level = [&](unsigned level) {
    at_phase(150);
    uint64_t access = b.now() + 30;
    cover(access - 4, access + 12);
    for (CauseModel* model : {&cause, &early}) {
      model->current_level_range(access + 7, model->last_cycle(), level != 0 ? kSourceOn : kSourceOff);
      model->current_level_range(access - 2, access + 6, kSourceUnknown);
    }
    b.write_at(access, MVP_THROTTLE_CFG, throttle_cfg(level));
  };

  // --------------------------------------------------------------------------
  // Set-up: droop levels, one-interval periods, instant thermal filter
  // --------------------------------------------------------------------------
  b.wait_boot();
  for (int c = 0; c < n; ++c) {
    b.wr(core_addr(c, kDroopCal), MVP_FIELD_PUT(MVP_DROOP_CAL_RELEASE, static_cast<unsigned>(c % 4)));
    uint32_t cfg = MVP_FIELD_PUT(MVP_DROOP_CFG_LEVEL1, 35u) | MVP_DROOP_CFG_L1_EN_MASK;
    if (c % 2) {
      cfg |= MVP_FIELD_PUT(MVP_DROOP_CFG_LEVEL2, 35u) | MVP_DROOP_CFG_L2_EN_MASK |
             MVP_FIELD_PUT(MVP_DROOP_CFG_THROTTLE, 1u + static_cast<unsigned>(c % 7));
    }
    b.wr(core_addr(c, kDroopCfg), cfg);
  }
  for (auto& sensor : p.thermals) {
    sensor.forced         = true;
    sensor.forced_celsius = 45.0;
  }
  b.wr(kPeriod, 0);
  b.wr(MVP_TELEM_CFG, MVP_FIELD_PUT(MVP_TELEM_CFG_FIRST_BEAT_TIMEOUT, 0x30u) |
                          MVP_FIELD_PUT(MVP_TELEM_CFG_STALL_LIMIT, 8u));
  b.wr(MVP_THERMAL_CFG, MVP_FIELD_PUT(MVP_THERMAL_CFG_HOT, 100u) | MVP_FIELD_PUT(MVP_THERMAL_CFG_CRITICAL, 0x9Bu) |
                            MVP_FIELD_PUT(MVP_THERMAL_CFG_HOT_THROTTLE, 3u));
  b.wr(MVP_THROTTLE_CFG, throttle_cfg(kCurrentLevel));
  at_phase(100);
  uint64_t adopt = commit_limits(kPowerMaxLimit, MVP_LIM_BUDGET_MAX_RESET, MVP_LIM_SHORT_LIMIT_RESET);
  b.step_to(adopt + kInterval + 60);
  sweep();

  // Writes to the counters: refused as read-only, or ignored when removed
  for (uint32_t reg : kResidencyRegs) {
    bool      present = build.residency_en && (reg != kResCurrent || build.current_limit_en);
    ApbResult result  = b.wr(core_addr(n - 1, reg), 0xFFFFFFFFu);
    if (result.slverr != present)
      h.fail("write to RES register 0x%02x: pslverr %d, expected %d", reg, result.slverr, present);
  }
  b.wr(kCounterClear, MVP_COUNTER_CLEAR_RESIDENCY);
  sweep();

  // --------------------------------------------------------------------------
  // Droop alone, then thermal under it
  // --------------------------------------------------------------------------
  std::fill(bursting.begin(), bursting.end(), true);
  read_until(b.now() + 500);
  sweep();
  for (int c = 0; c < n; c += 2) p.thermals[c].forced_celsius = 70.0;
  for (int c = 0; c < n; ++c) bursting[c] = c % 3 != 0;
  read_until(b.now() + 600);
  sweep();
  for (int c = 0; c < n; c += 4) p.thermals[c].forced_celsius = 45.0;
  read_until(b.now() + 300);
  sweep();

  // --------------------------------------------------------------------------
  // Peak-current throttle over thermal, a clear while counting, and a
  // current level of zero, which leaves the source inactive
  // --------------------------------------------------------------------------
  at_phase(100);
  adopt = commit_limits(0, MVP_LIM_BUDGET_MAX_RESET, MVP_LIM_SHORT_LIMIT_RESET);
  read_until(adopt + 561 + 250);
  h.step(static_cast<int>(rng() % 40));
  b.wr(kCounterClear, MVP_COUNTER_CLEAR_RESIDENCY);
  read_until(b.now() + 300);
  sweep();
  set_current_level(0);
  read_until(b.now() + 250);
  sweep();
  set_current_level(kCurrentLevel);
  read_until(b.now() + 250);
  sweep();

  // --------------------------------------------------------------------------
  // Cap throttle: budget held at MF below BUDGET_MAX of zero, first under
  // the current throttle, then alone
  // --------------------------------------------------------------------------
  uint32_t short_avg = b.rd(MVP_SHORT_AVG).data & MVP_POWER_MASK;
  if (short_avg == 0) h.fail("SHORT_AVG zero, so a SHORT_LIMIT of zero cannot raise the cap level");
  at_phase(100);
  adopt = commit_limits(0, 0, 0);
  plan.modes.push_back({adopt, true});
  replan();
  read_until(adopt + 2 * kInterval + 200);
  sweep();
  at_phase(100);
  adopt = commit_limits(kPowerMaxLimit, 0, 0);
  read_until(adopt + 561 + 300);
  sweep();
  for (int c = 1; c < n; c += 4) p.thermals[c].forced_celsius = 70.0;
  read_until(b.now() + 500);
  sweep();

  // --------------------------------------------------------------------------
  // Limits restored: the level falls one step per run to zero
  // --------------------------------------------------------------------------
  at_phase(100);
  adopt = commit_limits(kPowerMaxLimit, MVP_LIM_BUDGET_MAX_RESET, MVP_LIM_SHORT_LIMIT_RESET);
  unsigned level = plan.level_after(adopt - kInterval);
  plan.modes.push_back({adopt, false});
  replan();
  h.info("cap level %u when the limits are restored", level);
  if (level < 3) h.fail("cap level %u, expected at least 3 after the runs at MF", level);
  for (unsigned run = 0; run <= level; ++run) {
    read_until(adopt + run * kInterval + change + 150);
    sweep();
  }

  // Quiet again, then a last clear
  std::fill(bursting.begin(), bursting.end(), false);
  for (auto& sensor : p.thermals) sensor.forced_celsius = 45.0;
  read_until(b.now() + 300);
  b.wr(kCounterClear, MVP_COUNTER_CLEAR_RESIDENCY | MVP_COUNTER_CLEAR_DROOP_COUNTS);
  read_until(b.now() + 200);
  sweep();

  h.info("%llu RES reads compared (%llu non-zero), %llu CAP_STATUS reads, %llu cause changes over all cores; "
         "cause cycles droop %llu, current %llu, thermal %llu, cap %llu, none %llu",
         static_cast<unsigned long long>(compared), static_cast<unsigned long long>(nonzero),
         static_cast<unsigned long long>(cap_compared), static_cast<unsigned long long>(cause.switches()),
         static_cast<unsigned long long>(cause.total(kCauseDroop)),
         static_cast<unsigned long long>(cause.total(kCauseCurrent)),
         static_cast<unsigned long long>(cause.total(kCauseThermal)),
         static_cast<unsigned long long>(cause.total(kCauseCap)),
         static_cast<unsigned long long>(cause.total(kCauseNone)));
  uint64_t mismatched = 0;
  for (uint64_t count : mismatches) mismatched += count;
  if (mismatched > 0)
    h.fail("%llu RES reads differ from the datasheet timing (droop %llu, current %llu, thermal %llu, cap %llu); "
           "%llu of them match the sources counted in the cycle of their request",
           static_cast<unsigned long long>(mismatched), static_cast<unsigned long long>(mismatches[kCauseDroop]),
           static_cast<unsigned long long>(mismatches[kCauseCurrent]),
           static_cast<unsigned long long>(mismatches[kCauseThermal]),
           static_cast<unsigned long long>(mismatches[kCauseCap]), static_cast<unsigned long long>(early_matches));
  if (compared < 200) h.fail("only %llu counter reads compared", static_cast<unsigned long long>(compared));
  if (build.residency_en) {
    for (int cause_index : {kCauseDroop, kCauseThermal, kCauseCap}) {
      if (cause.total(cause_index) == 0) h.fail("no %s cause cycles in the run", kCauseNames[cause_index]);
    }
    if (build.current_limit_en && cause.total(kCauseCurrent) == 0) h.fail("no current cause cycles in the run");
  }
  b.report("residency sources");
}

// ============================================================================
// Interrupt sources
// ============================================================================
namespace {

// STATUS bits the model predicts in every cycle, and the two whose set cycle
// the datasheet bounds but does not fix (publication and cap run)
constexpr uint32_t kExactBits = MVP_ST_VF_TABLE_ERR | MVP_ST_REG_FAULT | MVP_ST_CLK_FAULT | MVP_ST_DROOP |
                                MVP_ST_SENSOR | MVP_ST_HOT | MVP_ST_CRITICAL | MVP_ST_STALE | MVP_ST_CURRENT;
constexpr uint32_t kLearnedBits = MVP_ST_FLOOR_CONFLICT | MVP_ST_CAP;

// irq_o of every cycle against the model, compared as soon as the model
// knows STATUS and IRQ_EN of the cycle before
class IrqWatch {
 public:
  static constexpr uint64_t kHorizon = 400;  // cycles a level may wait for its prediction

  explicit IrqWatch(Bench& bench) : b_(bench) {
    b_.h.add_checker([this](Harness& hh) {
      if (hh.in_reset()) return;
      pending_.push_back({hh.cycles_since_reset(), hh.irq()});
      resolve(false);
    });
  }

  // Levels still unpredicted are counted once they pass the horizon, or all
  // of them when `final` is set
  void resolve(bool final) {
    const uint64_t     now = b_.now();
    std::vector<Level> kept;
    for (const Level& level : pending_) {
      auto expected = b_.m.irq_at(level.cycle);
      if (expected) {
        ++checked;
        high += *expected ? 1 : 0;
        if (level.irq != *expected) {
          ++mismatches;
          if (++reported <= 6)
            b_.h.fail("irq_o %d in cycle %llu, expected %d", level.irq,
                      static_cast<unsigned long long>(level.cycle), *expected);
        }
      } else if (final || level.cycle + kHorizon < now) {
        ++unpredicted;
      } else {
        kept.push_back(level);
      }
    }
    pending_.swap(kept);
  }

  void restart() { checked = high = unpredicted = 0; }

  uint64_t checked     = 0;  // since restart()
  uint64_t high        = 0;  // compared cycles with irq_o expected high
  uint64_t unpredicted = 0;
  uint64_t mismatches  = 0;  // whole test

 private:
  struct Level {
    uint64_t cycle;
    bool     irq;
  };
  Bench&             b_;
  std::vector<Level> pending_;
  uint64_t           reported = 0;
};

struct IrqSource {
  const char*           name;
  uint32_t              bit;
  bool                  removed;  // left out by a build option
  std::function<void()> raise;    // returns once STATUS reads the bit set
  std::function<void()> quiet;    // keeps the source from setting it again
  std::function<void()> rearm;    // before the second raise
};

}  // namespace

// Each STATUS source raised with its enable clear and then with only its
// enable set. irq_o is compared with the model in every cycle, which checks
// its rise one cycle after the bit or the enable and its fall one cycle
// after the W1C.
MVP_TEST(regs_irq_sources) {
  Bench              b(h);
  Plants&            p     = h.plants();
  const BuildConfig& build = h.build();
  const int          n     = b.cores();
  constexpr int      kQuietCount  = 40;
  constexpr int      kTripCount   = 30;
  constexpr unsigned kRegTimeout  = 300;
  constexpr unsigned kClkTimeout  = 100;  // below 128, so the clock timeout is exact
  const int          hot_core     = 1 % n;
  const int          crit_core    = 2 % n;
  const int          clk_core     = n - 2;
  const int          mute_core    = n - 1;
  const double       hot_celsius  = static_cast<double>(MVP_FIELD_GET(MVP_THERMAL_CFG_RESET, MVP_THERMAL_CFG_HOT)) - 37.0;
  const double       crit_celsius = static_cast<double>(MVP_FIELD_GET(MVP_THERMAL_CFG_RESET, MVP_THERMAL_CFG_CRITICAL)) - 37.0;
  h.set_watchdog(400000);

  auto arm_model = [&]() {
    b.m.track_status(kFaultBits | MVP_ST_CURRENT);
    b.m.learn_status(kLearnedBits);
  };
  arm_model();

  // Sensor script of core 0 by sample cycle (-1 all ones), clean codes elsewhere
  std::map<uint64_t, int> script;
  auto drive = [&](Harness& hh) {
    auto it    = script.find(hh.cycles_since_reset());
    int  count = it == script.end() ? kQuietCount : it->second;
    for (int c = 0; c < n; ++c) {
      int value               = c == 0 ? count : kQuietCount;
      p.sensors[c].fault       = value < 0 ? SensorFault::kAllOnes : SensorFault::kForce;
      p.sensors[c].force_count = std::max(value, 0);
    }
  };
  h.add_checker(drive);
  drive(h);
  for (auto& thermal : p.thermals) {
    thermal.forced         = true;
    thermal.forced_celsius = 45.0;
    thermal.invalid_rate   = 0.0;
  }

  // Request rises of the hung regulator and clock
  bool     reg_armed = false, clk_armed = false, rail_prev = false, ratio_prev = false;
  uint64_t reg_rise = 0, clk_rise = 0;
  h.add_checker([&](Harness& hh) {
    if (hh.in_reset()) return;
    bool rail = hh.rail_req(), ratio = hh.ratio_req(clk_core);
    if (reg_armed && rail && !rail_prev) {
      reg_armed = false;
      reg_rise  = hh.cycles_since_reset();
      if (auto from = b.m.reg_fault_from(reg_rise)) b.m.status_set(RefModel::kStRegFault, *from);
    }
    if (clk_armed && ratio && !ratio_prev) {
      clk_armed = false;
      clk_rise  = hh.cycles_since_reset();
      if (auto from = b.m.clk_fault_from(clk_rise)) b.m.status_set(RefModel::kStClkFault, *from);
    }
    rail_prev  = rail;
    ratio_prev = ratio;
  });

  IrqWatch watch(b);

  // STATUS reads, which also teach the model the two learned bits
  uint32_t last_status = 0;
  h.add_apb_observer([&](Harness& hh, const ApbTransfer& t) {
    if (hh.in_reset() || t.write || (t.addr & 0xFFFu) != kStatus || t.result.slverr) return;
    last_status = t.result.data;
    b.m.status_read(t.cycle - 1, t.result.data);
  });
  auto poll_to = [&](uint64_t until) {
    while (b.now() < until && h.failures() < 20) b.rd(kStatus);
  };
  auto poll_for = [&](const std::function<bool()>& done, uint64_t max_cycles, const char* what) {
    const uint64_t end = b.now() + max_cycles;
    while (!done()) {
      if (b.now() >= end || h.failures() >= 20) {
        h.fail("timed out after %llu cycles waiting for %s", static_cast<unsigned long long>(max_cycles), what);
        return false;
      }
      b.rd(kStatus);
    }
    return true;
  };
  auto await_bit = [&](uint32_t bit, uint64_t max_cycles, const char* what) {
    last_status = 0;
    poll_for([&]() { return (last_status & bit) != 0; }, max_cycles, what);
  };
  auto settled = [&]() {
    if (h.rail_req() || !p.regulator.idle()) return false;
    for (int c = 0; c < n; ++c) {
      if (h.ratio_req(c) || !p.clocks[c].idle()) return false;
    }
    return true;
  };

  // Limit group with the fields the current, cap and floor sources move,
  // returning the adopting boundary
  auto commit_limits = [&](uint32_t peak, uint32_t budget_max, uint32_t short_limit) {
    std::array<uint32_t, MVP_LIMIT_WORDS> words = {
        MVP_LIM_SHORT_LIMIT_RESET,  MVP_LIM_LONG_LIMIT_RESET,   MVP_LIM_THERMAL_LIMIT_RESET,
        MVP_LIM_PEAK_CURRENT_RESET, MVP_LIM_CURRENT_HYST_RESET, MVP_LIM_BUDGET_MAX_RESET,
        MVP_LIM_SHORT_GAIN_RESET,   MVP_LIM_LONG_GAIN_RESET,    MVP_LIM_THERMAL_GAIN_RESET,
        MVP_LIM_SHORT_MARGIN_RESET, MVP_LIM_LONG_MARGIN_RESET,  MVP_LIM_THERMAL_MARGIN_RESET};
    words[MVP_LIM_PEAK_CURRENT] = peak;
    words[MVP_LIM_BUDGET_MAX]   = budget_max;
    words[MVP_LIM_SHORT_LIMIT]  = short_limit;
    for (unsigned w = 0; w < MVP_LIMIT_WORDS; ++w) b.wr(MVP_LIMIT_SHADOW(w), words[w]);
    uint64_t access = b.now() + 2;
    if (b.write_at(access, kCommit, kCommitLimits).slverr) h.fail("limit commit refused");
    return b.m.next_boundary(access + 1);
  };

  // --------------------------------------------------------------------------
  // Set-up
  // --------------------------------------------------------------------------
  b.wait_boot();
  b.wr(kDvfsTimeout, MVP_FIELD_PUT(MVP_DVFS_TIMEOUT_REG, kRegTimeout) | MVP_FIELD_PUT(MVP_DVFS_TIMEOUT_CLK, kClkTimeout));
  b.wr(MVP_TELEM_CFG, MVP_TELEM_CFG_RESET & ~MVP_TELEM_CFG_TEMP_FILTER_SHIFT_MASK);
  b.wr(core_addr(0, kDroopCfg), MVP_FIELD_PUT(MVP_DROOP_CFG_LEVEL1, 35u) | MVP_DROOP_CFG_L1_EN_MASK);
  b.wr(core_addr(clk_core, kCoreReq), core_req(14));
  poll_for(settled, 20000, "the sequencer to settle");

  // --------------------------------------------------------------------------
  // Sources
  // --------------------------------------------------------------------------
  auto nothing = []() {};
  unsigned reg_ratio = 20, clk_ratio = 12;
  int      reg_raises = 0, clk_raises = 0;
  bool     floor_limits = false;
  std::vector<IrqSource> sources;

  sources.push_back({"VF_TABLE_ERR", MVP_ST_VF_TABLE_ERR, false,
                     [&]() {
                       b.wr(kVfShadow, 0x0000FF00u);  // decreasing
                       b.wr(kCommit, kCommitVf);
                       await_bit(MVP_ST_VF_TABLE_ERR, 100, "VF_TABLE_ERR");
                     },
                     nothing, nothing});

  sources.push_back({"SENSOR", MVP_ST_SENSOR, false,
                     [&]() {
                       script[b.now() + 6] = -1;
                       await_bit(MVP_ST_SENSOR, 100, "STATUS.SENSOR");
                     },
                     nothing, nothing});

  sources.push_back({"DROOP", MVP_ST_DROOP, false,
                     [&]() {
                       script[b.now() + 6] = kTripCount;
                       await_bit(MVP_ST_DROOP, 100, "STATUS.DROOP");
                     },
                     nothing, nothing});

  // Silent across one request only
  sources.push_back({"STALE", MVP_ST_STALE, false,
                     [&]() {
                       uint64_t start = (b.now() / kInterval + 1) * kInterval;
                       if (start < b.now() + 40) start += kInterval;
                       poll_to(start - 20);
                       p.snaps[mute_core].mode = SnapMode::kSilent;
                       poll_to(start + 10);
                       p.snaps[mute_core].mode = SnapMode::kPrompt;
                       await_bit(MVP_ST_STALE, kInterval, "STATUS.STALE");
                     },
                     nothing, nothing});

  sources.push_back({"HOT", MVP_ST_HOT, false,
                     [&]() {
                       p.thermals[hot_core].forced_celsius = hot_celsius;
                       await_bit(MVP_ST_HOT, 600, "STATUS.HOT");
                     },
                     [&]() {
                       p.thermals[hot_core].forced_celsius = 45.0;
                       poll_to(b.now() + 300);
                     },
                     nothing});

  // A rail rise the regulator never acknowledges, with STATUS read on both
  // sides of the cycle REG_FAULT is due
  sources.push_back({"REG_FAULT", MVP_ST_REG_FAULT, false,
                     [&]() {
                       poll_for(settled, 20000, "the sequencer to settle");
                       p.regulator.mode = AckMode::kNever;
                       reg_armed        = true;
                       b.wr(core_addr(0, kCoreReq), core_req(reg_ratio));
                       reg_ratio += 10;
                       if (!poll_for([&]() { return !reg_armed; }, 2000, "the rail request")) return;

                       // One cycle before and two after the first set cycle, then on it
                       if (!b.m.reg_fault_from(reg_rise)) {
                         h.fail("REG_FAULT cycle not predicted with DVFS_TIMEOUT 0x%08x",
                                b.m.plain_reg(kDvfsTimeout));
                         return;
                       }
                       const uint64_t reached   = *b.m.reg_timeout_reached(reg_rise);
                       const uint64_t first_set = *b.m.reg_fault_from(reg_rise);
                       const bool     before    = reg_raises++ == 0;
                       const uint64_t at        = first_set - (before ? 1 : 0);
                       poll_to(at - 8);
                       const bool set = b.read_at(at, kStatus).data & MVP_ST_REG_FAULT;
                       if (set == before)
                         h.fail("STATUS.REG_FAULT %d in cycle %llu, rail request rose in cycle %llu, timeout "
                                "reached in cycle %llu",
                                set, static_cast<unsigned long long>(at), static_cast<unsigned long long>(reg_rise),
                                static_cast<unsigned long long>(reached));
                       b.read_at(at + 3, kStatus);
                       if (!(last_status & MVP_ST_REG_FAULT)) h.fail("STATUS.REG_FAULT clear after REG_TIMEOUT");
                     },
                     [&]() { p.regulator.mode = AckMode::kNormal; },
                     nothing});

  // A ratio decrease the clock generator never acknowledges
  sources.push_back({"CLK_FAULT", MVP_ST_CLK_FAULT, false,
                     [&]() {
                       poll_for(settled, 20000, "the sequencer to settle");
                       p.clocks[clk_core].mode = AckMode::kNever;
                       clk_armed               = true;
                       b.wr(core_addr(clk_core, kCoreReq), core_req(clk_ratio));
                       clk_ratio -= 2;
                       if (!poll_for([&]() { return !clk_armed; }, 2000, "the ratio request")) return;

                       // TIMED_OUT one cycle before its first set cycle, then on it.
                       // No STATUS read fits in the cycle after, so the CLK_FAULT
                       // edge is checked through irq_o in the second round.
                       if (!b.m.timed_out_from(clk_rise)) {
                         h.fail("TIMED_OUT cycle not predicted with DVFS_TIMEOUT 0x%08x",
                                b.m.plain_reg(kDvfsTimeout));
                         return;
                       }
                       const bool     before = clk_raises++ == 0;
                       const uint64_t at     = *b.m.timed_out_from(clk_rise) - (before ? 1 : 0);
                       poll_to(at - 8);
                       uint32_t dvfs = b.read_at(at, core_addr(clk_core, kDvfsStatus)).data;
                       if (((dvfs & MVP_DVFS_STATUS_TIMED_OUT_MASK) != 0) == before)
                         h.fail("DVFS_STATUS 0x%08x in cycle %llu, %u cycles after the ratio request rose", dvfs,
                                static_cast<unsigned long long>(at), static_cast<unsigned>(at - clk_rise));
                       b.read_at(at + 3, kStatus);
                       if (!(last_status & MVP_ST_CLK_FAULT)) h.fail("STATUS.CLK_FAULT clear after CLK_TIMEOUT");
                     },
                     [&]() { p.clocks[clk_core].mode = AckMode::kNormal; },
                     nothing});

  // PEAK_CURRENT at zero turns the throttle on in cycle 560 of the adopting
  // interval, so STATUS.CURRENT reads set from its cycle 561
  sources.push_back({"CURRENT", MVP_ST_CURRENT, !build.current_limit_en,
                     [&]() {
                       b.wr(kPeriod, 0);
                       uint64_t boundary = commit_limits(0, MVP_LIM_BUDGET_MAX_RESET, MVP_LIM_SHORT_LIMIT_RESET);
                       if (build.current_limit_en) b.m.status_set(RefModel::kStCurrent, boundary + 561);
                       poll_to(boundary + 550);
                       b.read_at(boundary + 560, kStatus);
                       b.read_at(boundary + 563, kStatus);
                       bool set = last_status & MVP_ST_CURRENT;
                       if (set != build.current_limit_en)
                         h.fail("STATUS.CURRENT %d after PEAK_CURRENT 0, expected %d", set, build.current_limit_en);
                     },
                     [&]() {
                       uint64_t boundary = commit_limits(MVP_LIM_PEAK_CURRENT_RESET, MVP_LIM_BUDGET_MAX_RESET,
                                                         MVP_LIM_SHORT_LIMIT_RESET);
                       poll_to(boundary + 600);
                     },
                     nothing});

  // BUDGET_MAX and SHORT_LIMIT at zero hold the budget at MF with SHORT_AVG
  // above the limit, so every run raises the cap level
  sources.push_back({"CAP", MVP_ST_CAP, false,
                     [&]() {
                       b.wr(kPeriod, 2);
                       uint64_t boundary = commit_limits(MVP_LIM_PEAK_CURRENT_RESET, 0, 0);
                       poll_to(boundary);
                       await_bit(MVP_ST_CAP, 3 * 3 * kInterval, "STATUS.CAP");
                     },
                     [&]() {
                       uint64_t boundary = commit_limits(MVP_LIM_PEAK_CURRENT_RESET, MVP_LIM_BUDGET_MAX_RESET,
                                                         MVP_LIM_SHORT_LIMIT_RESET);
                       poll_to(boundary + 400);
                     },
                     nothing});

  // Floors at ratio 30 cost more than MF, and BUDGET_MAX at zero holds the
  // budget there
  sources.push_back({"FLOOR_CONFLICT", MVP_ST_FLOOR_CONFLICT, false,
                     [&]() {
                       for (int c = 0; c < n; ++c) {
                         b.wr(core_addr(c, kCoreReq), MVP_FIELD_PUT(MVP_CORE_REQ_RATIO, 30u) |
                                                          MVP_FIELD_PUT(MVP_CORE_REQ_FLOOR, 30u) |
                                                          MVP_FIELD_PUT(MVP_CORE_REQ_WEIGHT, 1u));
                       }
                       if (!floor_limits) {
                         poll_to(commit_limits(MVP_LIM_PEAK_CURRENT_RESET, 0, MVP_LIM_SHORT_LIMIT_RESET));
                         floor_limits = true;
                       }
                       await_bit(MVP_ST_FLOOR_CONFLICT, 4 * 3 * kInterval, "STATUS.FLOOR_CONFLICT");
                     },
                     [&]() {
                       // The run under way still publishes, and the next one samples the new floors
                       for (int c = 0; c < n; ++c) b.wr(core_addr(c, kCoreReq), core_req(30));
                       poll_to(b.m.next_boundary(b.now() + 1) + 20);
                     },
                     nothing});

  // HOT out of reach, so the critical trip is the only thermal event
  auto critical_cfg = [&]() {
    b.wr(MVP_THERMAL_CFG, (MVP_THERMAL_CFG_RESET & ~MVP_THERMAL_CFG_HOT_MASK) | MVP_FIELD_PUT(MVP_THERMAL_CFG_HOT, 0xBEu));
  };
  sources.push_back({"CRITICAL", MVP_ST_CRITICAL, false,
                     [&]() {
                       critical_cfg();
                       p.thermals[crit_core].forced_celsius = crit_celsius;
                       await_bit(MVP_ST_CRITICAL, 600, "STATUS.CRITICAL");
                     },
                     nothing,
                     // The trip holds until reset, so the second raise follows one
                     [&]() {
                       p.thermals[crit_core].forced_celsius = 45.0;
                       poll_to(b.now() + 20);
                       watch.resolve(true);
                       b.reset(3);
                       arm_model();
                       script.clear();
                       b.wr(MVP_TELEM_CFG, MVP_TELEM_CFG_RESET & ~MVP_TELEM_CFG_TEMP_FILTER_SHIFT_MASK);
                       b.wr(kIrqEn, MVP_ST_CRITICAL);
                       poll_to(b.now() + 200);
                     }});

  // --------------------------------------------------------------------------
  // Rounds
  // --------------------------------------------------------------------------
  for (const IrqSource& source : sources) {
    const bool learned = source.bit & kLearnedBits;
    watch.resolve(true);
    watch.restart();
    b.wr(kStatus, MVP_ST_ALL_MASK);

    // Raised with its enable clear
    b.wr(kIrqEn, kExactBits & ~source.bit);
    source.raise();
    poll_to(b.now() + 30);
    watch.resolve(false);
    uint64_t high_disabled = watch.high;

    // Its enable alone, then the W1C
    b.wr(kIrqEn, source.bit);
    b.rd(kIrqEn);
    poll_to(b.now() + 20);
    source.quiet();
    b.wr(kStatus, source.bit);
    poll_to(b.now() + 40);

    // Raised again with its enable alone, then the W1C
    source.rearm();
    source.raise();
    poll_to(b.now() + 20);
    source.quiet();
    b.wr(kStatus, source.bit);
    poll_to(b.now() + 40);
    b.wr(kIrqEn, 0);
    poll_to(b.now() + 8);
    watch.resolve(true);

    h.info("%-14s irq_o compared in %llu cycles, expected high in %llu, not predicted in %llu", source.name,
           static_cast<unsigned long long>(watch.checked), static_cast<unsigned long long>(watch.high),
           static_cast<unsigned long long>(watch.unpredicted));
    if (high_disabled != 0)
      h.fail("%s: irq_o expected high in %llu cycles with the enable clear", source.name,
             static_cast<unsigned long long>(high_disabled));
    if (!source.removed && watch.high == 0) h.fail("%s: irq_o never expected high", source.name);
    if (source.removed && watch.high != 0) h.fail("%s: irq_o expected high for a removed bit", source.name);
    // A learned bit leaves the cycles between the last read that saw it
    // clear and the first that saw it set
    if (watch.unpredicted > (learned ? 8u : 0u))
      h.fail("%s: irq_o not predicted in %llu cycles", source.name,
             static_cast<unsigned long long>(watch.unpredicted));
  }
  if (watch.mismatches > 0)
    h.fail("irq_o differs from the model in %llu cycles", static_cast<unsigned long long>(watch.mismatches));
  b.report("interrupt sources");
}

// ============================================================================
// WINMIN around window starts
// ============================================================================
// WINMIN read in the last cycle of a window, in cycle 0 of the next and in
// cycles 1 to 5 after it, with a distinct minimum in every window shown in
// its first, last or a middle cycle. Windows of one and four intervals, a
// WINDOW change in mid-window and the first window after reset.
MVP_TEST(regs_winmin_edges) {
  Bench         b(h);
  Plants&       p = h.plants();
  const int     n = b.cores();
  constexpr int kBase  = 40;
  constexpr int kReset = 10;  // code driven while rst_ni is low
  const uint32_t status_addr = core_addr(0, kSensorStatus);

  // Core 0 from a script of sample cycles, every other core steady
  std::map<uint64_t, int> script;
  auto drive = [&](Harness& hh) {
    auto it    = script.find(hh.cycles_since_reset());
    int  count = hh.in_reset() ? kReset : it == script.end() ? kBase : it->second;
    for (int c = 0; c < n; ++c) {
      p.sensors[c].fault       = SensorFault::kForce;
      p.sensors[c].force_count = c == 0 ? count : kBase;
    }
  };
  h.add_checker(drive);
  drive(h);

  // A dip of CODE shown in a given cycle comes from the sample three before
  auto show = [&](uint64_t cycle, int value) { script[cycle - 3] = value; };
  int  compared = 0;
  auto winmin   = [&](uint64_t cycle, unsigned expected, const char* what) {
    ApbResult r = b.read_at(cycle, status_addr);
    ApbExpect e = b.m.read(status_addr);
    if (!(e.mask & MVP_SENSOR_STATUS_WINMIN_MASK))
      h.fail("%s: WINMIN in cycle %llu not predicted by the model", what, static_cast<unsigned long long>(cycle));
    unsigned value = MVP_FIELD_GET(r.data, MVP_SENSOR_STATUS_WINMIN);
    if (value != expected)
      h.fail("%s: WINMIN %u in cycle %llu (interval cycle %llu), expected %u", what, value,
             static_cast<unsigned long long>(cycle), static_cast<unsigned long long>(cycle % kInterval), expected);
    ++compared;
  };

  // --------------------------------------------------------------------------
  // One-interval windows
  // --------------------------------------------------------------------------
  b.wr(core_addr(0, kDroopCal), 0);
  const uint64_t first = b.now() / kInterval + 2;
  constexpr int  kWindows = 10;
  std::map<uint64_t, unsigned> minimum;  // by interval
  for (int j = 0; j < kWindows; ++j) {
    uint64_t interval = first + static_cast<uint64_t>(j);
    unsigned value    = 20u + static_cast<unsigned>(j);
    uint64_t start    = interval * kInterval;
    uint64_t at       = j % 3 == 0 ? start : j % 3 == 1 ? start + kInterval - 1 : start + 287;
    show(at, static_cast<int>(value));
    minimum[interval] = value;
  }
  // Read pairs three cycles apart, starting one cycle before the window
  // start up to two after it
  const int64_t offsets[] = {-1, 0, 1, 2};
  for (int j = 2; j < kWindows; ++j) {
    uint64_t start = (first + static_cast<uint64_t>(j)) * kInterval;
    int64_t  lead  = offsets[j % 4];
    for (int64_t offset : {lead, lead + 3}) {
      uint64_t cycle = static_cast<uint64_t>(static_cast<int64_t>(start) + offset);
      // Cycle 0 of a window still shows the window before the last
      uint64_t shown = (cycle - 1) / kInterval - 1;
      winmin(cycle, minimum[shown], "one-interval windows");
    }
  }

  // --------------------------------------------------------------------------
  // Four-interval windows, then WINDOW lowered in mid-window
  // --------------------------------------------------------------------------
  uint64_t m = (b.now() / kInterval + 3) / 4 + 1;  // windows start at 4m, 4m + 4 and 4m + 8
  b.step_to((4 * m - 1) * kInterval + 100);
  b.wr(core_addr(0, kDroopCal), MVP_FIELD_PUT(MVP_DROOP_CAL_WINDOW, 2u));
  const uint64_t a_start = 4 * m * kInterval;
  const uint64_t b_start = a_start + 4 * kInterval;
  const uint64_t c_start = b_start + 4 * kInterval;
  show(a_start - 1, 27);           // last cycle of the one-interval window 4m - 1
  show(a_start + 2 * kInterval, 25);
  show(b_start - 1, 22);           // last cycle of window A
  show(b_start, 24);               // first cycle of window B
  show(c_start - 1, 23);           // last cycle of window B
  show(c_start + kInterval + 40, 21);
  show(c_start + 2 * kInterval, 26);  // first cycle after window C
  winmin(b_start, 27, "cycle 0 of window B");
  winmin(b_start + 3, 22, "cycle 3 of window B");
  winmin(c_start - 1, 22, "last cycle of window B");
  winmin(c_start + 2, 23, "cycle 2 of window C");
  // WINDOW 0 from the interval after c_start + 1 ends window C there
  b.step_to(c_start + kInterval + 200);
  b.wr(core_addr(0, kDroopCal), 0);
  const uint64_t d_start = c_start + 2 * kInterval;
  winmin(d_start, 23, "cycle 0 after WINDOW lowered");
  winmin(d_start + 3, 21, "cycle 3 after WINDOW lowered");
  winmin(d_start + kInterval + 1, 26, "cycle 1 of the next one-interval window");

  // --------------------------------------------------------------------------
  // First window after reset, without the codes shown in cycles 0 to 2
  // --------------------------------------------------------------------------
  for (uint64_t lead : {kInterval, kInterval + 1}) {
    script.clear();
    b.reset(4);
    drive(h);
    show(300, 33);
    winmin(lead, lead == kInterval ? 0x3Fu : 33u, "first window after reset");
    winmin(lead + 3, 33, "first window after reset");
  }
  h.info("%d WINMIN reads around window starts compared by hand and with the model", compared);
  b.report("WINMIN edges");
}

// ============================================================================
// V/F shadow written across a boundary without a commit
// ============================================================================
// Half the V/F shadow written before a boundary that adopts a weight commit
// and the rest after it, with no V/F commit. The active group, COMMIT and
// RAIL_STATUS.ADOPTING stay as they were over that boundary and two more,
// and a commit afterwards adopts the whole group.
MVP_TEST(regs_vf_uncommitted) {
  Bench            b(h);
  std::mt19937_64& rng = h.rng();
  b.wait_boot();
  b.wr(kPeriod, 1);
  b.check_settled("before the shadow writes");

  VfGroup  g        = random_vf_group(rng);
  uint64_t boundary = b.boundary_after(300);
  b.step_to(boundary - 120);
  for (int i = 0; i < 8; ++i) b.wr(kVfShadow + 4 * i, g.word(i));
  b.wr(kWeightShadow, 5);
  b.wr(kCommit, kCommitWeights);
  while (b.now() + 4 < boundary) b.rd(kRailStatus);
  b.step_to(boundary + 1);
  for (int i = 8; i < 16; ++i) b.wr(kVfShadow + 4 * i, g.word(i));
  b.wr(kVfCfgShadow, g.cfg());
  b.expect(b.rd(kWeightActive).data == 5, "weight commit not adopted at the boundary: 0x%llx",
           b.rd(kWeightActive).data);

  // Active group against its reset value, read directly and by the model
  int adopting = 0;
  for (int round = 0; round < 3; ++round) {
    for (int i = 0; i < 16; ++i) {
      uint32_t v = b.rd(kVfActive + 4 * i).data;
      b.expect(v == b.m.reset_value(kVfActive + 4 * i), "VF_ACTIVE word %llu 0x%08llx after an uncommitted write",
               static_cast<unsigned long long>(i), v);
    }
    b.expect(b.rd(kVfCfgActive).data == b.m.reset_value(kVfCfgActive), "VF_CFG_ACTIVE 0x%08llx changed",
             b.rd(kVfCfgActive).data);
    b.expect((b.rd(kCommit).data & kCommitVf) == 0, "COMMIT.VF set without a commit");
    uint64_t next = b.m.next_boundary(b.now() + 1);
    while (b.now() < next + 40) adopting += (b.rd(kRailStatus).data & kRailAdopting) ? 1 : 0;
  }
  if (adopting) h.fail("RAIL_STATUS.ADOPTING read set %d times without a V/F commit", adopting);
  for (int i = 0; i < 16; ++i) b.rd(kVfShadow + 4 * i);
  b.rd(kVfCfgShadow);
  b.check_settled("old group over three boundaries");

  // The commit adopts the whole group
  b.wr(kCommit, kCommitVf);
  b.sync_vf();
  for (int i = 0; i < 16; ++i) {
    uint32_t v = b.rd(kVfActive + 4 * i).data;
    b.expect(v == g.word(i), "VF_ACTIVE 0x%08llx after the commit, expected 0x%08llx", v, g.word(i));
  }
  b.expect(b.rd(kVfCfgActive).data == g.cfg(), "VF_CFG_ACTIVE 0x%08llx after the commit, expected 0x%08llx",
           b.rd(kVfCfgActive).data, g.cfg());
  b.check_settled("after the commit");
  b.report("uncommitted V/F group");
}
