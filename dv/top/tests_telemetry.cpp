// ============================================================================
// tests_telemetry.cpp : snapshot drain and thermal input tests
// ============================================================================
#include <algorithm>
#include <array>
#include <cstdint>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "harness.h"
#include "plants.h"
#include "ref_model.h"
#include "snap_model.h"

namespace {

constexpr uint64_t kInterval        = TelemetryModel::kInterval;
constexpr uint64_t kDeadline        = TelemetryModel::kDeadline;
constexpr int      kEvents          = SnapInterval::kEvents;
constexpr uint32_t kStaleBit        = MVP_ST_STALE;
constexpr uint32_t kHotBit          = MVP_ST_HOT;
constexpr uint32_t kCriticalBit     = MVP_ST_CRITICAL;
constexpr uint64_t kBootTimeout     = 20000;
constexpr int      kShutdownLatency = 3;  // code to shutdown_req_o

using Counts = std::array<uint16_t, kEvents>;

uint32_t telem_cfg(unsigned first_beat_timeout, unsigned stall_limit, unsigned filter_shift) {
  return MVP_FIELD_PUT(MVP_TELEM_CFG_FIRST_BEAT_TIMEOUT, first_beat_timeout) |
         MVP_FIELD_PUT(MVP_TELEM_CFG_STALL_LIMIT, stall_limit) |
         MVP_FIELD_PUT(MVP_TELEM_CFG_TEMP_FILTER_SHIFT, filter_shift);
}

uint32_t thermal_cfg(unsigned hot, unsigned critical, unsigned hot_throttle, unsigned hot_hyst) {
  return MVP_FIELD_PUT(MVP_THERMAL_CFG_HOT, hot) | MVP_FIELD_PUT(MVP_THERMAL_CFG_CRITICAL, critical) |
         MVP_FIELD_PUT(MVP_THERMAL_CFG_HOT_THROTTLE, hot_throttle) |
         MVP_FIELD_PUT(MVP_THERMAL_CFG_HOT_HYST, hot_hyst);
}

// ============================================================================
// Bench: register checks against a model of its own, snapshot audit
// ============================================================================
class TelemetryBench {
 public:
  explicit TelemetryBench(Harness& harness) : h(harness), m(harness.build()) {
    m.attach_telemetry(&harness.telemetry());
    m.reset();
    m.track_status(MVP_ST_REG_FAULT | MVP_ST_CLK_FAULT);
    h.add_apb_observer([this](Harness&, const ApbTransfer& t) { observe(t); });
    h.add_cycle_observer([this](Harness& hh, const PortCycle& ports) { latch(hh, ports); });
    h.telemetry().add_interval_listener([this](const SnapInterval& record) { audit(record); });
  }

  Harness& h;
  RefModel m;
  std::map<uint64_t, std::vector<Counts>> latched;  // interval since reset, per core
  std::vector<SnapInterval>               records;  // since reset
  std::vector<bool>                       carried;  // snapshot in progress at the last reset
  uint64_t reads_compared = 0;
  uint64_t audited        = 0;

  int      cores() const { return h.build().num_cores; }
  uint64_t now() const { return h.cycles_since_reset(); }
  uint64_t phase() const { return now() % kInterval; }
  uint64_t interval() const { return now() / kInterval; }

  // The telemetry input must answer before anything else is worth checking
  bool built() {
    if (h.in_reset() || now() < 2) h.step(static_cast<int>(2 - std::min<uint64_t>(now(), 2)));
    if (h.telemetry().built()) return true;
    h.fail("telemetry input not answering: snap_req_o low in cycle 1 after reset");
    return false;
  }

  // A wrapper that is part way through a snapshot when rst_ni rises and
  // presents its first beat after it has that snapshot taken for interval
  // 0, with counts latched before the reset, so interval 0 of such a core is
  // left out of the audit
  void reset(int cycles) {
    carried.assign(cores(), false);
    for (int c = 0; c < cores(); ++c) carried[c] = h.plants().snaps[c].sending;
    h.reset(cycles);
    m.reset();
    m.track_status(MVP_ST_REG_FAULT | MVP_ST_CLK_FAULT);
    latched.clear();
    records.clear();
  }

  void step_to_phase(uint64_t k) {
    do {
      h.step();
    } while (phase() != k);
  }

  // Until the given number of intervals more have passed their deadline
  void run_intervals(int count) {
    size_t target = records.size() + static_cast<size_t>(count);
    uint64_t limit = h.cycle() + (static_cast<uint64_t>(count) + 2) * kInterval;
    while (records.size() < target && h.cycle() < limit) h.step();
    if (records.size() < target) h.fail("interval records stopped at %zu", records.size());
  }

  // Configuration writes land after the deadline so a whole interval runs
  // under one setting
  void write_telem(uint32_t value) {
    if (phase() < 530 || phase() > 560) step_to_phase(530);
    h.write(MVP_TELEM_CFG, value);
  }
  void write_thermal(uint32_t value) { h.write(MVP_THERMAL_CFG, value); }

  // Status registers of every core, compared with the model by the observer
  void read_status() {
    for (int c = 0; c < cores(); ++c) {
      h.read(MVP_CORE_REG(c, MVP_SNAP_STATUS));
      h.read(MVP_CORE_REG(c, MVP_TEMP_STATUS));
    }
    h.read(MVP_MAX_TEMP);
    h.read(MVP_STATUS);
  }

  bool complete(size_t record, int core) const {
    return record < records.size() && records[record].complete[core];
  }

  void report(const char* what) {
    h.info("%s: %zu intervals, %llu snapshots audited against the latched counts, %llu reads "
           "compared, last beat of the last interval in cycle %d",
           what, records.size(), static_cast<unsigned long long>(audited),
           static_cast<unsigned long long>(reads_compared), h.telemetry().last_beat_cycle());
    if (h.telemetry().intervals() == 0) h.fail("no interval closed");
  }

 private:
  void latch(Harness& hh, const PortCycle& ports) {
    if (ports.in_reset) return;
    for (int c = 0; c < cores(); ++c) {
      if (!ports.snap_req[c]) continue;
      auto& row = latched[ports.cycle / kInterval];
      row.resize(cores());
      row[c] = hh.plants().snaps[c].latched;
    }
  }

  // A complete snapshot carries exactly the counts latched at its own
  // interval's request
  void audit(const SnapInterval& record) {
    records.push_back(record);
    auto it = latched.find(record.interval);
    for (int c = 0; c < cores(); ++c) {
      if (!record.complete[c]) continue;
      if (record.interval == 0 && c < static_cast<int>(carried.size()) && carried[c]) continue;
      ++audited;
      if (it == latched.end() || it->second.size() <= static_cast<size_t>(c)) {
        h.fail("core %d interval %llu: complete without a request", c,
               static_cast<unsigned long long>(record.interval));
        continue;
      }
      const Counts& want = it->second[c];
      for (int e = 0; e < kEvents; ++e) {
        if (record.counts[c][e] != want[e]) {
          h.fail("core %d interval %llu: event %d drained as 0x%04x, latched 0x%04x at the request", c,
                 static_cast<unsigned long long>(record.interval), e, record.counts[c][e], want[e]);
          break;
        }
      }
    }
    latched.erase(latched.begin(), latched.lower_bound(record.interval));
  }

  void observe(const ApbTransfer& t) {
    if (h.in_reset()) return;
    if (t.write) {
      m.advance_to(std::max(m.now(), t.cycle));
      ApbExpect e = m.write(t.addr, t.data, t.strb);
      if (t.result.slverr != e.slverr)
        h.fail("write 0x%03x: pslverr %d, expected %d", t.addr, t.result.slverr, e.slverr);
      return;
    }
    m.advance_to(std::max(m.now(), t.cycle == 0 ? 0 : t.cycle - 1));
    ApbExpect e = m.read(t.addr);
    if (t.result.slverr != e.slverr)
      h.fail("read 0x%03x: pslverr %d, expected %d", t.addr, t.result.slverr, e.slverr);
    if (e.data && e.mask) ++reads_compared;
    if (e.data && ((t.result.data ^ *e.data) & e.mask))
      h.fail("read 0x%03x in cycle %llu: 0x%08x, expected 0x%08x under mask 0x%08x", t.addr,
             static_cast<unsigned long long>(t.cycle - 1), t.result.data, *e.data, e.mask);
  }
};

void set_prompt_all(Harness& h) {
  for (auto& snap : h.plants().snaps) {
    snap.mode       = SnapMode::kPrompt;
    snap.reset_once = true;
  }
}

bool wait_boot(Harness& h) {
  return h.wait_until([](Harness& hh) { return hh.boot_done(); }, kBootTimeout, "resynchronization");
}

// ============================================================================
// Snapshot tests
// ============================================================================

// A core that never answers is stale in every interval, and no other core is
MVP_TEST(telem_silent_core) {
  TelemetryBench b(h);
  if (!b.built()) return;
  Plants& p      = h.plants();
  const int mute = b.cores() - 1;
  p.snaps[mute].mode = SnapMode::kSilent;
  b.run_intervals(2);
  size_t first = b.records.size();
  for (int k = 0; k < 6; ++k) {
    b.run_intervals(1);
    b.read_status();
  }
  for (size_t i = first; i < b.records.size(); ++i) {
    for (int c = 0; c < b.cores(); ++c) {
      if (b.complete(i, c) == (c == mute))
        h.fail("interval %zu core %d: %s", i, c, c == mute ? "silent core complete" : "healthy core stale");
    }
  }
  uint32_t snap = h.read(MVP_CORE_REG(mute, MVP_SNAP_STATUS)).data;
  if (!(snap & MVP_SNAP_STATUS_STALE_MASK)) h.fail("SNAP_STATUS.STALE clear for the silent core");
  if (!(h.read(MVP_STATUS).data & kStaleBit)) h.fail("STATUS.STALE clear with a silent core");
  b.report("silent core");
}

// First beat in cycle 1 + FIRST_BEAT_TIMEOUT is taken, one cycle later is
// stale
MVP_TEST(telem_first_beat_edge) {
  TelemetryBench b(h);
  if (!b.built()) return;
  Plants&  p       = h.plants();
  const int n      = b.cores();
  const unsigned timeout = 17 + static_cast<unsigned>(p.uniform(0, 40));
  b.write_telem(telem_cfg(timeout, 8, 2));
  const int on_time = 0;
  const int late    = n - 1;
  p.snaps[on_time].mode       = SnapMode::kSlow;
  p.snaps[on_time].slow_delay = static_cast<int>(timeout);
  p.snaps[late].mode          = SnapMode::kSlow;
  p.snaps[late].slow_delay    = static_cast<int>(timeout) + 1;
  b.run_intervals(1);
  size_t first = b.records.size() + 1;
  for (int k = 0; k < 2 * n + 2 && k < 10; ++k) {
    b.run_intervals(1);
    b.read_status();
  }
  h.info("FIRST_BEAT_TIMEOUT %u, first beats in cycles %u and %u", timeout, timeout + 1, timeout + 2);
  for (size_t i = first; i < b.records.size(); ++i) {
    if (!b.complete(i, on_time)) h.fail("interval %zu: first beat at the last allowed cycle made core %d stale", i, on_time);
    if (b.complete(i, late)) h.fail("interval %zu: first beat one cycle late taken for core %d", i, late);
    for (int c = 1; c < n - 1; ++c) {
      if (!b.complete(i, c)) h.fail("interval %zu: prompt core %d stale", i, c);
    }
  }
  b.report("first-beat edge");
}

// Stalls up to STALL_LIMIT in total are taken, one more abandons the
// snapshot; every other core stays fresh while the drain order rotates
MVP_TEST(telem_stall_limit) {
  TelemetryBench b(h);
  if (!b.built()) return;
  Plants&        p     = h.plants();
  const int      n     = b.cores();
  const unsigned limit = 6 + static_cast<unsigned>(p.uniform(0, 6));
  b.write_telem(telem_cfg(0x30, limit, 2));
  struct Role {
    int  core;
    int  total;
    int  pieces;
    bool fresh;
  };
  std::vector<Role> roles = {{0, static_cast<int>(limit), 1, true},
                             {1, static_cast<int>(limit) + 1, 1, false},
                             {2, static_cast<int>(limit) + 1, 3, false}};
  if (n > 4) roles.push_back({3, static_cast<int>(limit), 4, true});

  // Two cores run the roles of core 2 on core 1 in a second pass
  std::vector<std::vector<Role>> passes = {roles};
  if (n < 3) {
    h.info("%d cores: core 1 takes the stalls of core 2 in a second pass", n);
    passes = {{roles[0], roles[1]}, {roles[0], {1, roles[2].total, roles[2].pieces, roles[2].fresh}}};
  }
  for (const std::vector<Role>& pass : passes) {
    for (const Role& role : pass) {
      SnapResponder& snap = p.snaps[role.core];
      snap.mode           = SnapMode::kStalled;
      snap.stall_total    = role.total;
      snap.stall_pieces   = role.pieces;
    }
    b.run_intervals(1);
    size_t first = b.records.size() + 1;
    for (int k = 0; k < std::max(n, 6) + 1; ++k) {
      b.run_intervals(1);
      b.read_status();
    }
    for (size_t i = first; i < b.records.size(); ++i) {
      for (int c = 0; c < n; ++c) {
        bool fresh = true;
        for (const Role& role : pass) {
          if (role.core == c) fresh = role.fresh;
        }
        if (b.complete(i, c) != fresh)
          h.fail("interval %zu core %d: %s with STALL_LIMIT %u", i, c, fresh ? "stale" : "complete", limit);
      }
    }
    for (const Role& role : pass) {
      h.info("core %d: %d stall cycles in %d stalls per snapshot, %llu in all", role.core, role.total,
             role.pieces, static_cast<unsigned long long>(h.telemetry().stall_cycles(role.core)));
    }
  }
  b.report("stall limit");
}

// Every core answers at the last allowed cycle with stalls at the limit, and
// every snapshot still completes before the deadline
MVP_TEST(telem_worst_delays) {
  TelemetryBench b(h);
  if (!b.built()) return;
  Plants&        p       = h.plants();
  const int      n       = b.cores();
  const unsigned timeout = 63;
  // Drain from cycle 2 + timeout, 24 beats per core, the stalls on top
  const int      start  = static_cast<int>(timeout) + 2;
  const int      budget = static_cast<int>(kDeadline) - 1 - (start + 24 * n - 1);
  const unsigned limit  = static_cast<unsigned>(std::min(63, budget / n));
  b.write_telem(telem_cfg(timeout, limit, 2));
  for (auto& snap : p.snaps) {
    snap.mode         = SnapMode::kStalled;
    snap.first_delay  = static_cast<int>(timeout);
    snap.stall_total  = static_cast<int>(limit);
    snap.stall_pieces = 2;
  }
  const int expected_last = start + 24 * n - 1 + static_cast<int>(limit) * n;
  b.run_intervals(1);
  size_t first = b.records.size() + 1;
  for (int k = 0; k < 4; ++k) {
    b.run_intervals(1);
    b.read_status();
    h.info("interval %llu: last beat drained in cycle %d, expected %d",
           static_cast<unsigned long long>(b.records.back().interval), h.telemetry().last_beat_cycle(),
           expected_last);
    if (h.telemetry().last_beat_cycle() != expected_last)
      h.fail("last beat in cycle %d, expected %d", h.telemetry().last_beat_cycle(), expected_last);
  }
  for (size_t i = first; i < b.records.size(); ++i) {
    for (int c = 0; c < n; ++c) {
      if (!b.complete(i, c)) h.fail("interval %zu core %d stale with the worst allowed delays", i, c);
    }
  }
  h.info("FIRST_BEAT_TIMEOUT %u, STALL_LIMIT %u, %d cores", timeout, limit, n);
  b.report("worst delays");
}

// Every core at the last first-beat cycle with 63 stall cycles: the drain
// completes the cores it can reach by cycle 519 in its rotating order and
// abandons the rest at the deadline
MVP_TEST(telem_deadline) {
  TelemetryBench b(h);
  if (!b.built()) return;
  Plants&   p = h.plants();
  const int n = b.cores();
  b.write_telem(telem_cfg(63, 63, 2));
  for (auto& snap : p.snaps) {
    snap.mode         = SnapMode::kStalled;
    snap.first_delay  = 63;
    snap.stall_total  = 63;
    snap.stall_pieces = p.uniform(1, 4);
  }
  // 24 beats and 63 stalls a core from cycle 65, the last beat by 519
  const int fit = std::min(n, (519 - 65 + 1) / (24 + 63));
  b.run_intervals(1);
  size_t first = b.records.size() + 1;
  for (int k = 0; k < 4; ++k) {
    b.run_intervals(1);
    b.read_status();
  }
  for (size_t i = first; i < b.records.size(); ++i) {
    int order = static_cast<int>(b.records[i].interval % static_cast<uint64_t>(n));
    for (int j = 0; j < n; ++j) {
      int c = (order + j) % n;
      if (b.complete(i, c) != (j < fit))
        h.fail("interval %zu: core %d, place %d in the drain order, %s (%d fit)", i, c, j,
               b.complete(i, c) ? "complete" : "stale", fit);
    }
  }
  h.info("%d of %d cores drained before the deadline, last beat in cycle %d", fit, n,
         h.telemetry().last_beat_cycle());
  b.report("deadline");
}

// rst_ni in the middle of a drain while the wrappers keep presenting their
// beats; the framing realigns and the snapshot after it is whole
MVP_TEST(telem_reset_mid_snapshot) {
  TelemetryBench b(h);
  if (!b.built()) return;
  Plants&   p = h.plants();
  const int n = b.cores();
  for (int round = 0; round < 4; ++round) {
    b.run_intervals(1);
    // Into the drain until some core is part way through its snapshot
    int  focus = -1;
    bool found = h.wait_until(
        [&](Harness& hh) {
          for (int c = 0; c < n; ++c) {
            const SnapResponder& snap = hh.plants().snaps[c];
            if (snap.sending && snap.beat >= 5 + round && snap.beat <= 20) {
              focus = c;
              return true;
            }
          }
          return false;
        },
        2 * kInterval, "a core in mid-snapshot");
    if (!found) return;
    h.info("reset with core %d at beat %d", focus, p.snaps[focus].beat);
    b.reset(1 + round);
    b.run_intervals(3);
    b.read_status();
    for (int c = 0; c < n; ++c) {
      if (!b.complete(1, c) || !b.complete(2, c))
        h.fail("round %d core %d: stale in interval %d after the reset", round, c, b.complete(1, c) ? 2 : 1);
    }
    if (b.complete(0, focus))
      h.fail("round %d core %d: the rest of a frame cut by reset was taken as a snapshot", round, focus);
  }
  b.report("reset in mid-snapshot");
}

// A wrapper reset on its own after 10 beats never sends the rest; its core
// is stale for at most two intervals
MVP_TEST(telem_wrapper_reset) {
  TelemetryBench b(h);
  if (!b.built()) return;
  Plants&   p = h.plants();
  const int n = b.cores();
  for (int round = 0; round < 3; ++round) {
    const int core = (1 + 5 * round) % n;
    b.run_intervals(1);
    p.snaps[core].mode        = SnapMode::kSelfReset;
    p.snaps[core].reset_after = 10;
    p.snaps[core].reset_once  = true;
    int resets = p.snaps[core].resets;
    h.wait_until([&](Harness& hh) { return hh.plants().snaps[core].resets > resets; }, 3 * kInterval,
                 "the wrapper reset");
    size_t reset_record = b.records.size();
    b.run_intervals(4);
    b.read_status();
    int stale = 0;
    for (size_t i = reset_record; i < reset_record + 2; ++i) stale += b.complete(i, core) ? 0 : 1;
    h.info("core %d: stale in %d of the two intervals from its reset", core, stale);
    for (size_t i = reset_record + 2; i < b.records.size(); ++i) {
      if (!b.complete(i, core)) h.fail("core %d stale in interval %zu, more than two after its reset", core, i - reset_record);
    }
    for (size_t i = reset_record; i < b.records.size(); ++i) {
      for (int c = 0; c < n; ++c) {
        if (c != core && !b.complete(i, c)) h.fail("core %d stale in interval %zu while core %d recovered", c, i, core);
      }
    }
  }
  b.report("wrapper reset");
}

// A first beat late in every interval: stale every time, and its answers
// are never used for a later interval
MVP_TEST(telem_late_every_interval) {
  TelemetryBench b(h);
  if (!b.built()) return;
  Plants&        p       = h.plants();
  const int      n       = b.cores();
  const unsigned timeout = 20 + static_cast<unsigned>(p.uniform(0, 20));
  b.write_telem(telem_cfg(timeout, 8, 2));
  const int core = n / 2;
  b.run_intervals(1);
  size_t first = b.records.size() + 1;
  for (int k = 0; k < 8; ++k) {
    p.snaps[core].mode       = SnapMode::kLate;
    p.snaps[core].late_delay = static_cast<int>(timeout) + 1 + p.uniform(0, 480);
    b.run_intervals(1);
    b.read_status();
  }
  for (size_t i = first; i < b.records.size(); ++i) {
    if (b.complete(i, core)) h.fail("interval %zu: late core %d used", i, core);
    for (int c = 0; c < n; ++c) {
      if (c != core && !b.complete(i, c)) h.fail("interval %zu: core %d stale next to a late core", i, c);
    }
  }
  uint32_t snap = h.read(MVP_CORE_REG(core, MVP_SNAP_STATUS)).data;
  h.info("late core SNAP_STATUS 0x%08x, %llu beats discarded", snap,
         static_cast<unsigned long long>(h.telemetry().discarded_beats(core)));
  b.report("late every interval");
}

// Counts saturate at 0xFFFF at full activity and are drained as they are
MVP_TEST(telem_saturated) {
  TelemetryBench b(h);
  if (!b.built()) return;
  Plants&   p = h.plants();
  const int n = b.cores();
  p.set_activity_all(1.0);
  for (int c = 0; c < n; ++c) {
    for (auto& rate : p.snaps[c].rate) rate = 150.0;
    if (c % 2) p.snaps[c].mode = SnapMode::kSaturated;
  }
  b.run_intervals(2);
  size_t first = b.records.size();
  b.run_intervals(3);
  for (size_t i = first; i < b.records.size(); ++i) {
    for (int c = 0; c < n; ++c) {
      if (!b.complete(i, c)) {
        h.fail("interval %zu core %d stale at full activity", i, c);
        continue;
      }
      for (int e = 0; e < kEvents; ++e) {
        if (b.records[i].counts[c][e] != 0xFFFF) {
          h.fail("interval %zu core %d event %d: 0x%04x at full activity", i, c, e, b.records[i].counts[c][e]);
          break;
        }
      }
    }
  }
  b.read_status();
  b.report("saturated counts");
}

// Frames with the last marker on a wrong beat or missing
MVP_TEST(telem_misframed) {
  TelemetryBench b(h);
  if (!b.built()) return;
  Plants&   p = h.plants();
  const int n = b.cores();
  const Misframe kinds[] = {Misframe::kEarlyLast, Misframe::kShort, Misframe::kNoLast, Misframe::kLong};
  for (Misframe kind : kinds) {
    const int core = p.uniform(0, n - 1);
    b.run_intervals(1);
    p.snaps[core].mode          = SnapMode::kMisframed;
    p.snaps[core].misframe      = kind;
    p.snaps[core].misframe_beat = kind == Misframe::kLong ? p.uniform(25, 30) : p.uniform(1, 23);
    size_t first = b.records.size() + 1;
    b.run_intervals(3);
    for (size_t i = first; i < b.records.size(); ++i) {
      if (b.complete(i, core)) h.fail("misframe %d: core %d complete in interval %zu", static_cast<int>(kind), core, i);
    }
    p.snaps[core].mode = SnapMode::kPrompt;
    b.run_intervals(3);
    if (!b.complete(b.records.size() - 1, core))
      h.fail("misframe %d: core %d still stale two intervals after its frames were mended", static_cast<int>(kind), core);
    b.read_status();
  }
  b.report("misframed");
}

// A wrapper that goes quiet after its first beat is taken, for less or more
// than STALL_LIMIT and once past the next request, one that comes back
// within the limit, and one that takes a presented first beat back. Taken
// back until the drain has gone, the snapshot has started and its stalls
// count, so it is abandoned and only its own core is stale. The stale flags
// come from the model, and a stale core's held activity sum must be that of
// its last complete snapshot.
MVP_TEST(telem_first_beat_then_idle) {
  TelemetryBench b(h);
  if (!b.built()) return;
  Plants&          p   = h.plants();
  std::mt19937_64& rng = h.rng();
  const int        n   = b.cores();
  // Roles that find no core of their own in a small build go to core 0.
  // With two cores its snapshot then comes back within the limit after a
  // first beat taken back before the drain.
  const int        quiet     = 1;
  const int        back      = n >= 3 ? 2 : 0;
  const int        withdrawn = n >= 4 ? 3 : 0;
  const unsigned   limit     = 6 + static_cast<unsigned>(p.uniform(0, 8));
  const unsigned   split     = limit / 3;
  constexpr int    kLongHold      = 300;
  constexpr int    kLongHoldPlace = 8;
  if (n < 4)
    h.info("%d cores: core %d stalls at the limit and core %d withdraws its first beat", n, back, withdrawn);
  set_prompt_all(h);
  b.write_telem(telem_cfg(0x30, limit, 2));
  h.write(MVP_PERIOD, 0);

  // Wrapper behaviour, chosen per snapshot when its first beat is due
  bool                    roles     = false;
  int                     long_gap  = 0;   // next snapshot of `quiet` only
  int                     take_back = 10;  // back before the drain starts
  int                     long_take_back = 0;  // next snapshot of `withdrawn` only
  bool                    quiet_set = false, withdraw_done = false;
  int                     quiet_gap = 0;
  std::map<uint64_t, int> quiet_gaps;      // by interval of the first beat
  std::map<uint64_t, int> take_backs;
  h.add_checker([&](Harness& hh) {
    if (hh.in_reset() || !roles) return;
    const uint64_t interval = hh.cycles_since_reset() / kInterval;
    SnapResponder& a        = p.snaps[quiet];
    if (a.sending && a.beat == 0) {
      if (!quiet_set) {
        quiet_set = true;
        if (long_gap > 0) {
          quiet_gap = long_gap;
          long_gap  = 0;
        } else {
          quiet_gap = rng() % 2 ? static_cast<int>(limit + 1 + rng() % 150) : static_cast<int>(rng() % (limit + 1));
        }
        quiet_gaps[interval] = quiet_gap;
      }
      a.gaps[1] = quiet_gap;
    } else {
      quiet_set = false;
    }

    SnapResponder& r = p.snaps[back];
    if (r.sending && r.beat == 0) {
      r.gaps[1] = static_cast<int>(limit - split);
      r.gaps[9] = static_cast<int>(split);
    }

    // A presented beat withdrawn in a cycle that did not take it
    SnapResponder& w = p.snaps[withdrawn];
    if (w.sending && w.beat == 0 && w.valid && !withdraw_done && !hh.last_ports().snap_ready[withdrawn]) {
      // The long hold only where the drain reaches the core well before it
      const int place = (withdrawn - static_cast<int>(interval % static_cast<uint64_t>(n)) + n) % n;
      const bool long_hold = long_take_back > 0 && place <= kLongHoldPlace;
      int hold = long_hold ? long_take_back : take_back;
      if (long_hold) long_take_back = 0;
      w.valid        = false;
      w.count        = 0;
      w.wait         = hold;
      withdraw_done  = true;
      take_backs[interval] = hold;
    }
    if (!w.sending || w.beat > 0) withdraw_done = false;
  });

  // Held activity sums: the last complete snapshot of each core, weights one
  std::vector<uint64_t> held(n, 0);
  size_t                folded  = 0;
  bool                  tracked = false;
  uint64_t              sums_compared = 0, sums_reused = 0;
  auto check_sums = [&]() {
    for (; folded < b.records.size(); ++folded) {
      const SnapInterval& record = b.records[folded];
      for (int c = 0; c < n; ++c) {
        if (!record.complete[c]) continue;
        uint64_t sum = 0;
        for (uint16_t count : record.counts[c]) sum += count;
        held[c] = sum;
      }
    }
    if (!tracked) return;
    const SnapInterval& last = b.records.back();
    while (b.interval() <= last.interval) h.step();
    if (b.interval() != last.interval + 1) {
      h.fail("test placement: activity sums read in interval %llu, results of interval %llu",
             static_cast<unsigned long long>(b.interval()), static_cast<unsigned long long>(last.interval));
      return;
    }
    for (int c = 0; c < n; ++c) {
      uint64_t low  = h.read(MVP_CORE_REG(c, MVP_ACT_SUM_LO)).data;
      uint64_t high = h.read(MVP_CORE_REG(c, MVP_ACT_SUM_HI)).data & MVP_ACT_SUM_HI_MASK;
      uint64_t got  = low | (high << 32);
      ++sums_compared;
      sums_reused += last.complete[c] ? 0 : 1;
      if (got != held[c])
        h.fail("interval %llu core %d (%s): ACT_SUM 0x%09llx, expected 0x%09llx", static_cast<unsigned long long>(last.interval),
               c, last.complete[c] ? "complete" : "stale, last complete sum held", static_cast<unsigned long long>(got),
               static_cast<unsigned long long>(held[c]));
    }
  };
  // Activity moves every interval, so a held sum differs from a fresh one
  auto run = [&](int intervals) {
    for (int k = 0; k < intervals; ++k) {
      for (auto& core : p.cores) core.activity = p.uniform_real(0.1, 1.0);
      b.run_intervals(1);
      b.read_status();
      check_sums();
    }
  };

  // Warm-up with every wrapper prompt, so every held sum is known
  run(3);
  for (int c = 0; c < n; ++c) {
    if (!b.complete(b.records.size() - 1, c)) h.fail("core %d stale in the warm-up", c);
  }
  tracked = true;
  roles   = true;

  // Quiet gaps at random on both sides of the limit, every drain order
  size_t first = b.records.size() + 1;
  run(n + 2);
  size_t end = b.records.size();
  int stale_quiet = 0, complete_quiet = 0;
  for (size_t i = first; i < end; ++i) {
    uint64_t interval = b.records[i].interval;
    auto     gap      = quiet_gaps.find(interval);
    if (gap != quiet_gaps.end() && gap->second > static_cast<int>(limit) && b.complete(i, quiet))
      h.fail("interval %llu: core %d complete after %d cycles without valid, STALL_LIMIT %u",
             static_cast<unsigned long long>(interval), quiet, gap->second, limit);
    (b.complete(i, quiet) ? complete_quiet : stale_quiet) += 1;
    for (int c = 0; c < n; ++c) {
      if (c != quiet && !b.complete(i, c))
        h.fail("interval %llu: core %d stale (%s)", static_cast<unsigned long long>(interval), c,
               c == back         ? "stalls exactly at the limit"
               : c == withdrawn ? "first beat presented again before the drain started"
                                : "prompt");
    }
  }
  if (stale_quiet == 0 || complete_quiet == 0)
    h.fail("core %d: %d stale and %d complete intervals, both cases needed", quiet, stale_quiet, complete_quiet);

  // Quiet across the next request: the rest of the frame is discarded and
  // the waiting snapshot starts too late for its own interval
  b.run_intervals(1);
  long_gap = 700;
  size_t long_first = b.records.size();
  run(4);
  uint64_t long_interval = 0;
  for (const auto& [interval, gap] : quiet_gaps) {
    if (gap == 700) long_interval = interval;
  }
  for (size_t i = long_first; i < b.records.size(); ++i) {
    uint64_t interval = b.records[i].interval;
    if ((interval == long_interval || interval == long_interval + 1) && b.complete(i, quiet))
      h.fail("interval %llu: core %d complete with its frame of interval %llu idle for 700 cycles",
             static_cast<unsigned long long>(interval), quiet, static_cast<unsigned long long>(long_interval));
  }

  // A first beat held back 300 cycles at a place that the drain reaches by
  // cycle 20 + 24 x kLongHoldPlace plus the quiet core's stalls: its stalls
  // abandon it, and every other core but the quiet one completes
  long_take_back = kLongHold;
  size_t hold_first = b.records.size();
  run(n + 2);
  uint64_t hold_interval = 0;
  bool     hold_seen     = false;
  for (const auto& [interval, hold] : take_backs) {
    if (hold == kLongHold && interval >= b.records[hold_first].interval) {
      hold_interval = interval;
      hold_seen     = true;
    }
  }
  for (size_t i = hold_first; i < b.records.size() && hold_seen; ++i) {
    uint64_t interval = b.records[i].interval;
    if (interval != hold_interval) continue;
    int order = static_cast<int>(interval % static_cast<uint64_t>(n));
    int place = (withdrawn - order + n) % n;
    h.info("interval %llu: first beat of core %d held back %d cycles at place %d of the drain order, core %s",
           static_cast<unsigned long long>(interval), withdrawn, kLongHold, place,
           b.complete(i, withdrawn) ? "complete" : "stale");
    if (b.complete(i, withdrawn))
      h.fail("interval %llu: core %d complete with its first beat withdrawn for %d cycles, STALL_LIMIT %u",
             static_cast<unsigned long long>(interval), withdrawn, kLongHold, limit);
    for (int c = 0; c < n; ++c) {
      if (c != withdrawn && c != quiet && !b.complete(i, c))
        h.fail("interval %llu: core %d stale behind the withdrawn first beat of core %d",
               static_cast<unsigned long long>(interval), c, withdrawn);
    }
  }
  if (!hold_seen) h.fail("the %d-cycle hold of core %d never happened", kLongHold, withdrawn);
  if (long_interval == 0) h.fail("the 700-cycle gap of core %d never happened", quiet);

  h.info("STALL_LIMIT %u: core %d stale in %d and complete in %d intervals, %llu stall cycles in all; %llu activity "
         "sums compared, %llu of them held over a stale interval",
         limit, quiet, stale_quiet, complete_quiet,
         static_cast<unsigned long long>(h.telemetry().stall_cycles(quiet)),
         static_cast<unsigned long long>(sums_compared), static_cast<unsigned long long>(sums_reused));
  b.report("first beat then idle");
}

// A wrapper first in the drain order presents its first beat, withdraws it
// untaken and presents it again STALL_LIMIT, STALL_LIMIT + 1 or 300 cycles
// after the drain reaches it in cycle 20. Only the last two make their core
// stale, and every other core is fresh in the same interval.
MVP_TEST(telem_withdrawn_first) {
  TelemetryBench b(h);
  if (!b.built()) return;
  Plants&   p = h.plants();
  const int n = b.cores();
  constexpr int      kDrainStart = static_cast<int>(TelemetryModel::kDrainStart);
  constexpr unsigned kTimeout    = 0x30;
  set_prompt_all(h);

  // Withdrawal of the armed core's first beat in the armed interval
  int      armed          = -1;
  uint64_t armed_interval = 0;
  int      back_cycle     = 0;  // cycle of the interval the beat comes back
  int      withdrawn_in   = -1;
  h.add_checker([&](Harness& hh) {
    if (hh.in_reset() || armed < 0 || withdrawn_in >= 0) return;
    const PortCycle& ports = hh.last_ports();
    if (ports.cycle / kInterval != armed_interval) return;
    SnapResponder& snap = p.snaps[armed];
    if (!(snap.sending && snap.beat == 0 && snap.valid && !ports.snap_ready[armed])) return;
    withdrawn_in = static_cast<int>(ports.cycle % kInterval);
    snap.valid   = false;
    snap.count   = 0;
    snap.wait    = back_cycle - withdrawn_in - 1;
  });

  int rounds = 0, stale_rounds = 0;
  for (int round = 0; round < 6; ++round) {
    const unsigned limit = 2 + static_cast<unsigned>(p.uniform(0, 14));
    const int      over  = round % 3;  // 0 at the limit, 1 one past it, 2 far past it
    const int      stalls = over == 0 ? static_cast<int>(limit) : over == 1 ? static_cast<int>(limit) + 1 : 300;
    const bool     stale  = over != 0;

    // The next interval starts its drain order at the armed core
    b.write_telem(telem_cfg(kTimeout, limit, 2));
    armed_interval = b.interval() + 1;
    armed          = static_cast<int>(armed_interval % static_cast<uint64_t>(n));
    back_cycle     = kDrainStart + stalls;
    withdrawn_in   = -1;
    b.run_intervals(1);
    const size_t record = b.records.size() - 1;
    if (b.records[record].interval != armed_interval || withdrawn_in < 0) {
      h.fail("round %d: core %d did not withdraw its first beat in interval %llu", round, armed,
             static_cast<unsigned long long>(armed_interval));
      armed = -1;
      continue;
    }
    ++rounds;
    stale_rounds += stale ? 1 : 0;

    // Stale flags by hand, then through the registers
    for (int c = 0; c < n; ++c) {
      bool want = !(c == armed && stale);
      if (b.complete(record, c) != want)
        h.fail("round %d interval %llu core %d: %s, expected %s (core %d withdrew in cycle %d, back in cycle %d, "
               "STALL_LIMIT %u)",
               round, static_cast<unsigned long long>(armed_interval), c, b.complete(record, c) ? "complete" : "stale",
               want ? "complete" : "stale", armed, withdrawn_in, back_cycle, limit);
    }
    for (int c = 0; c < n; ++c) {
      uint32_t snap      = h.read(MVP_CORE_REG(c, MVP_SNAP_STATUS)).data;
      bool     got_stale = snap & MVP_SNAP_STATUS_STALE_MASK;
      bool     want      = c == armed && stale;
      if (got_stale != want)
        h.fail("round %d interval %llu core %d: SNAP_STATUS 0x%08x, STALE expected %d (core %d first in the order, "
               "%d stall cycles, STALL_LIMIT %u)",
               round, static_cast<unsigned long long>(armed_interval), c, snap, want, armed, stalls, limit);
    }
    b.read_status();
    h.write(MVP_STATUS, kStaleBit);
    armed = -1;

    // Prompt again: every core fresh in the next interval
    b.run_intervals(1);
    for (int c = 0; c < n; ++c) {
      if (!b.complete(b.records.size() - 1, c)) h.fail("round %d: core %d stale in the interval after", round, c);
    }
  }
  h.info("%d rounds with the first beat withdrawn by the first core in the order, %d of them past STALL_LIMIT",
         rounds, stale_rounds);
  if (rounds != 6) h.fail("%d of 6 rounds ran", rounds);
  b.report("withdrawn first beat");
}

// TELEM_CFG written in cycle 0, in the first-beat window, in the drain and
// in the last cycle of the interval before. The snapshot fields of cycle 0
// hold for the whole interval, and the filter shift applies to codes from
// the cycle after the write. A slow core and a stalled core sit between the
// two settings, so each interval shows which one it ran under, and one core
// gets a code every cycle that swings by 40 degrees.
MVP_TEST(telem_cfg_timing) {
  TelemetryBench b(h);
  if (!b.built()) return;
  Plants&   p = h.plants();
  const int n = b.cores();
  set_prompt_all(h);

  // Two settings: the strict one times out the slow core and abandons the
  // stalled one, the loose one takes both
  const unsigned strict_timeout = 10 + static_cast<unsigned>(p.uniform(0, 15));
  const unsigned loose_timeout  = strict_timeout + 8 + static_cast<unsigned>(p.uniform(0, 20));
  const unsigned strict_limit   = 2 + static_cast<unsigned>(p.uniform(0, 6));
  const unsigned loose_limit    = strict_limit + 3 + static_cast<unsigned>(p.uniform(0, 8));
  const int      slow           = n > 2 ? 1 : 0;  // apart from the stalled core
  const int      stalled        = n - 1;
  p.snaps[slow].mode            = SnapMode::kSlow;
  p.snaps[slow].slow_delay      = static_cast<int>(strict_timeout) + 1 + p.uniform(0, static_cast<int>(loose_timeout - strict_timeout) - 1);
  p.snaps[stalled].mode         = SnapMode::kStalled;
  p.snaps[stalled].stall_total  = static_cast<int>(strict_limit) + 1 + p.uniform(0, static_cast<int>(loose_limit - strict_limit) - 1);
  p.snaps[stalled].stall_pieces = 2;

  // Thermal codes every cycle on one core, swinging each cycle
  for (auto& thermal : p.thermals) thermal.enabled = false;
  const int      hot_core = n / 2;
  ThermalSensor& sensor   = p.thermals[hot_core];
  sensor.enabled = true;
  sensor.forced  = true;
  sensor.period  = 1;
  h.add_checker([&](Harness& hh) { sensor.forced_celsius = hh.cycle() % 2 ? 30.0 : 70.0; });

  uint64_t landed = UINT64_MAX;
  h.add_apb_observer([&](Harness&, const ApbTransfer& t) {
    if (t.write && (t.addr & 0xFFFu) == MVP_TELEM_CFG) landed = t.cycle;
  });

  // Start loose
  bool loose = true;
  b.write_telem(telem_cfg(loose_timeout, loose_limit, 1));
  b.run_intervals(2);

  int placed = 0;
  for (int round = 0; round < 12; ++round) {
    // Write cycle: 0, first-beat window, drain, or the last cycle before
    const int kind = round % 4;
    uint64_t  k    = kind == 0   ? 0
                     : kind == 1 ? static_cast<uint64_t>(p.uniform(2, static_cast<int>(strict_timeout)))
                     : kind == 2 ? static_cast<uint64_t>(p.uniform(30, 500))
                                 : kInterval - 1;
    const bool     next_loose = !loose;
    const unsigned shift      = static_cast<unsigned>(p.uniform(0, 7));
    const uint32_t value = next_loose ? telem_cfg(loose_timeout, loose_limit, shift)
                                      : telem_cfg(strict_timeout, strict_limit, shift);

    // Setup in the cycle before, so the access completes in cycle k
    b.step_to_phase(k == 0 ? kInterval - 1 : k - 1);
    const uint64_t interval = (b.now() + 1) / kInterval;
    h.apb_begin(true, MVP_TELEM_CFG, value);
    while (h.apb_busy()) h.step();
    if (landed != interval * kInterval + k) {
      h.fail("round %d: TELEM_CFG write completed in cycle %llu, planned %llu", round,
             static_cast<unsigned long long>(landed), static_cast<unsigned long long>(interval * kInterval + k));
      continue;
    }
    ++placed;

    // Filter shift from the next code on: TEMP_STATUS read right after
    for (int r = 0; r < 3; ++r) h.read(MVP_CORE_REG(hot_core, MVP_TEMP_STATUS));

    // The interval of the write keeps the old setting and the next one runs
    // under the new. The record of an interval whose cycle 574 took the
    // write closed before it, so it is not among those checked.
    size_t first = b.records.size();
    while (b.records.empty() || b.records.back().interval < interval + 1) b.run_intervals(1);
    for (size_t i = first; i < b.records.size(); ++i) {
      uint64_t rec = b.records[i].interval;
      if (rec < interval) continue;
      const bool run_loose = rec == interval ? loose : next_loose;
      const char* where    = kind == 0 ? "cycle 0" : kind == 1 ? "first-beat window" : kind == 2 ? "drain" : "cycle 574 before";
      if (b.complete(i, slow) != run_loose || b.complete(i, stalled) != run_loose)
        h.fail("round %d interval %llu (write in the %s, cycle %llu): slow core %s, stalled core %s, expected both %s",
               round, static_cast<unsigned long long>(rec), where, static_cast<unsigned long long>(k),
               b.complete(i, slow) ? "complete" : "stale", b.complete(i, stalled) ? "complete" : "stale",
               run_loose ? "complete" : "stale");
      for (int c = 0; c < n; ++c) {
        if (c != slow && c != stalled && !b.complete(i, c))
          h.fail("round %d interval %llu: prompt core %d stale", round, static_cast<unsigned long long>(rec), c);
      }
    }
    b.read_status();
    loose = next_loose;
  }
  h.info("timeouts %u and %u, stall limits %u and %u, slow core %d first beat at cycle %d, stalled core %d with %d "
         "stalls: %d of 12 writes placed",
         strict_timeout, loose_timeout, strict_limit, loose_limit, slow, p.snaps[slow].slow_delay + 1, stalled,
         p.snaps[stalled].stall_total, placed);
  if (placed != 12) h.fail("%d of 12 TELEM_CFG writes landed in their planned cycle", placed);
  b.report("TELEM_CFG timing");
}

// A silent core for 258 intervals and an invalid thermal code in each of 300
// cycles: STALE_COUNT and INVALID_COUNT stop at 255
MVP_TEST(telem_counters_saturate) {
  TelemetryBench b(h);
  if (!b.built()) return;
  Plants&        p      = h.plants();
  const int      n      = b.cores();
  const int      mute   = n - 1;
  const int      noisy  = 0;
  constexpr int  kSaturated = 255;
  ThermalSensor& sensor = p.thermals[noisy];
  p.snaps[mute].mode    = SnapMode::kSilent;

  // Invalid codes back to back
  const int sent_before = sensor.invalid_sent;
  const int period      = sensor.period;
  sensor.period         = 1;
  sensor.invalid_rate   = 1.0;
  h.step(300);
  sensor.invalid_rate = 0.0;
  sensor.period       = period;
  const int sent      = sensor.invalid_sent - sent_before;
  h.step(4);
  uint32_t temp    = h.read(MVP_CORE_REG(noisy, MVP_TEMP_STATUS)).data;
  uint32_t invalid = MVP_FIELD_GET(temp, MVP_TEMP_STATUS_INVALID_COUNT);
  h.info("core %d: %d invalid codes sent, INVALID_COUNT %u", noisy, sent, invalid);
  if (sent <= kSaturated) h.fail("only %d invalid codes sent, too few to saturate", sent);
  if (invalid != static_cast<uint32_t>(std::min(sent, kSaturated)))
    h.fail("core %d: INVALID_COUNT %u after %d invalid codes, expected %d", noisy, invalid, sent,
           std::min(sent, kSaturated));

  // Stale intervals of the silent core around the saturation point
  auto stale_intervals = [&]() {
    int count = 0;
    for (const auto& record : b.records) count += record.complete[mute] ? 0 : 1;
    return count;
  };
  for (int checkpoint : {kSaturated - 1, kSaturated, kSaturated + 1, kSaturated + 3}) {
    for (int guard = 0; stale_intervals() < checkpoint && guard < 2 * kSaturated; ++guard) b.run_intervals(1);
    uint32_t snap  = h.read(MVP_CORE_REG(mute, MVP_SNAP_STATUS)).data;
    uint32_t count = MVP_FIELD_GET(snap, MVP_SNAP_STATUS_STALE_COUNT);
    uint32_t want  = static_cast<uint32_t>(std::min(stale_intervals(), kSaturated));
    if (count != want || !(snap & MVP_SNAP_STATUS_STALE_MASK))
      h.fail("core %d after %d stale intervals: SNAP_STATUS 0x%08x, expected STALE set and STALE_COUNT %u", mute,
             stale_intervals(), snap, want);
  }
  temp = h.read(MVP_CORE_REG(noisy, MVP_TEMP_STATUS)).data;
  if (MVP_FIELD_GET(temp, MVP_TEMP_STATUS_INVALID_COUNT) != static_cast<uint32_t>(kSaturated))
    h.fail("core %d: INVALID_COUNT %u at the end, expected it held at %d", noisy,
           MVP_FIELD_GET(temp, MVP_TEMP_STATUS_INVALID_COUNT), kSaturated);
  for (int c = 0; c < n; ++c) {
    if (c != mute && !b.complete(b.records.size() - 1, c)) h.fail("core %d stale next to the silent core", c);
  }
  b.read_status();
  b.report("counters saturate");
}

// ============================================================================
// Thermal tests
// ============================================================================

// Valid codes with bubbled, zero and out-of-range codes among them: the
// filter, the invalid count and MAX_TEMP through the registers
MVP_TEST(telem_thermal_invalid) {
  TelemetryBench b(h);
  if (!b.built()) return;
  Plants&   p = h.plants();
  const int n = b.cores();
  for (auto& thermal : p.thermals) thermal.enabled = false;
  h.step(8);
  b.write_telem(telem_cfg(0x30, 8, static_cast<unsigned>(p.uniform(0, 7))));
  h.step(8);
  std::vector<int> invalid_before(n);
  for (int c = 0; c < n; ++c) {
    ThermalSensor& thermal = p.thermals[c];
    thermal.enabled        = true;
    thermal.period         = p.uniform(5, 40);
    thermal.forced         = true;
    thermal.forced_celsius = p.uniform_real(20.0, 90.0);
    thermal.invalid_rate   = 0.3;
    invalid_before[c]      = thermal.invalid_sent;
  }
  for (int k = 0; k < 20; ++k) {
    for (auto& thermal : p.thermals)
      thermal.forced_celsius = std::clamp(thermal.forced_celsius + p.uniform_real(-8.0, 8.0), 10.0, 95.0);
    h.step(p.uniform(50, 300));
    b.read_status();
  }
  for (auto& thermal : p.thermals) thermal.enabled = false;
  h.step(8);
  for (int c = 0; c < n; ++c) {
    int sent = p.thermals[c].invalid_sent - invalid_before[c];
    if (static_cast<int>(h.telemetry().invalid_count(c)) != std::min(sent, 255))
      h.fail("core %d: model counted %u invalid codes, the sensor sent %d", c, h.telemetry().invalid_count(c), sent);
    uint32_t status = h.read(MVP_CORE_REG(c, MVP_TEMP_STATUS)).data;
    if (MVP_FIELD_GET(status, MVP_TEMP_STATUS_INVALID_COUNT) != static_cast<uint32_t>(std::min(sent, 255)))
      h.fail("core %d: TEMP_STATUS.INVALID_COUNT %u, invalid codes sent %d", c,
             MVP_FIELD_GET(status, MVP_TEMP_STATUS_INVALID_COUNT), sent);
  }
  b.report("thermal invalid codes");
}

// Hot trip and release through the hysteresis, then a critical trip with
// shutdown and level 7 on every core until reset
MVP_TEST(telem_thermal_trips) {
  TelemetryBench b(h);
  if (!b.built()) return;
  Plants&   p = h.plants();
  const int n = b.cores();
  wait_boot(h);
  for (auto& thermal : p.thermals) {
    thermal.enabled        = true;
    thermal.forced         = true;
    thermal.forced_celsius = 50.0;
    thermal.period         = 23;
  }
  const unsigned hot = 0x80, critical = 0x98, level = 3 + static_cast<unsigned>(p.uniform(0, 3));
  const unsigned hyst = 4;
  for (auto& thermal : p.thermals) thermal.enabled = false;
  h.step(8);
  b.write_thermal(thermal_cfg(hot, critical, level, hyst));
  b.write_telem(telem_cfg(0x30, 8, 1));
  h.step(8);
  for (auto& thermal : p.thermals) thermal.enabled = true;
  h.telemetry().set_check_throttle(true);

  // Hot on one core, then down into the hysteresis band and below it
  const int core = n - 1;
  const double hot_c = static_cast<double>(hot) - 40.0;
  const double steps[] = {hot_c + 3, hot_c - 2, hot_c - hyst - 3, hot_c + 1, hot_c - hyst};
  for (double celsius : steps) {
    p.thermals[core].forced_celsius = celsius;
    h.step(400);
    b.read_status();
    h.info("core %d at %.0f C: model T %u, hot %d, throttle_o %u", core, celsius, h.telemetry().temp(core),
           h.telemetry().hot(core), h.throttle(core));
  }
  if (!(h.read(MVP_STATUS).data & kHotBit)) h.fail("STATUS.HOT clear after a hot trip");

  // Cause and level of the thermal source, with every other source idle
  constexpr uint32_t kCauseThermal = 3;
  uint32_t expected = h.telemetry().hot(core)
                          ? MVP_FIELD_PUT(MVP_THROTTLE_STATUS_LEVEL, level) |
                                MVP_FIELD_PUT(MVP_THROTTLE_STATUS_CAUSE, kCauseThermal)
                          : 0u;
  uint32_t status = h.read(MVP_CORE_REG(core, MVP_THROTTLE_STATUS)).data;
  if (status != expected) h.fail("core %d THROTTLE_STATUS 0x%08x, expected 0x%08x", core, status, expected);
  h.write(MVP_STATUS, kHotBit);
  b.read_status();

  // Critical on another core: shutdown and level 7 everywhere
  const int other = 0;
  p.thermals[other].forced_celsius = static_cast<double>(critical) - 40.0 + 2.0;
  h.wait_until([](Harness& hh) { return hh.shutdown_req(); }, 2000, "shutdown_req_o");
  h.step(40);
  for (int c = 0; c < n; ++c) {
    if (h.throttle(c) != 7) h.fail("core %d throttle %u after a critical trip", c, h.throttle(c));
    uint32_t status = h.read(MVP_CORE_REG(c, MVP_THROTTLE_STATUS)).data;
    if (status != (MVP_FIELD_PUT(MVP_THROTTLE_STATUS_LEVEL, 7u) | MVP_FIELD_PUT(MVP_THROTTLE_STATUS_CAUSE, kCauseThermal)))
      h.fail("core %d THROTTLE_STATUS 0x%08x after a critical trip", c, status);
  }
  p.thermals[other].forced_celsius = 40.0;
  h.step(2000);
  if (!h.shutdown_req()) h.fail("shutdown_req_o fell before reset");
  if (!(h.read(MVP_STATUS).data & kCriticalBit)) h.fail("STATUS.CRITICAL clear after a critical trip");
  b.read_status();
  h.info("shutdown_req_o rose %d cycles after the critical code", h.telemetry().shutdown_latency());
  if (h.telemetry().shutdown_latency() != kShutdownLatency)
    h.fail("shutdown_req_o rose %d cycles after the critical code, expected %d", h.telemetry().shutdown_latency(),
           kShutdownLatency);

  // Reset clears the trips
  b.reset(3);
  h.telemetry().set_check_throttle(true);
  h.step(200);
  if (h.shutdown_req()) h.fail("shutdown_req_o high after reset");
  b.read_status();
  b.report("thermal trips");
}

// A code in every cycle on one core while THERMAL_CFG.HOT moves across its
// temperature. Each write lands between a code and the evaluation of its
// trip, which must use the HOT of the evaluation cycle.
MVP_TEST(telem_thermal_config_edge) {
  TelemetryBench b(h);
  if (!b.built()) return;
  Plants&   p = h.plants();
  const int n = b.cores();
  wait_boot(h);

  // One core at a steady code, every other sensor off
  const int      core    = p.uniform(0, n - 1);
  const unsigned celsius = static_cast<unsigned>(p.uniform(50, 90));
  const unsigned code    = ThermalSensor::code_of(celsius);
  const unsigned level   = 2 + static_cast<unsigned>(p.uniform(0, 4));
  for (auto& thermal : p.thermals) thermal.enabled = false;
  h.step(8);

  // Filter shift zero, so T follows the code exactly
  b.write_telem(telem_cfg(0x30, 8, 0));
  b.write_thermal(thermal_cfg(code + 1, 0xBE, level, 0));
  uint32_t throttle_cfg = h.read(MVP_THROTTLE_CFG).data & ~MVP_THROTTLE_CFG_DWELL_MASK;
  h.write(MVP_THROTTLE_CFG, throttle_cfg | MVP_FIELD_PUT(MVP_THROTTLE_CFG_DWELL, p.uniform(0, 6)));
  ThermalSensor& sensor = p.thermals[core];
  sensor.enabled        = true;
  sensor.forced         = true;
  sensor.forced_celsius = celsius;
  sensor.period         = 1;
  sensor.invalid_rate   = 0.0;
  h.step(8);
  h.telemetry().set_check_throttle(true);

  // HOT at the code sets the trip, one above clears it. STATUS.HOT is
  // cleared while the trip is off, so the reads right after a write see it
  // rise.
  int sets = 0;
  for (int round = 0; round < 24; ++round) {
    const bool trip = round % 2 == 0;
    b.write_thermal(thermal_cfg(trip ? code : code + 1, 0xBE, level, 0));
    h.step(p.uniform(0, 3));
    for (int k = 0; k < 3; ++k) {
      h.read(MVP_STATUS);
      h.read(MVP_CORE_REG(core, MVP_TEMP_STATUS));
    }
    h.step(p.uniform(20, 40));
    if (!trip) h.write(MVP_STATUS, kHotBit);
    if (trip && h.throttle(core) == level) ++sets;
    if (h.telemetry().hot(core) != trip)
      h.fail("round %d: model hot trip %d with HOT %s the code", round, h.telemetry().hot(core),
             trip ? "at" : "above");
  }
  h.info("core %d at code 0x%02x, HOT_THROTTLE %u: %d of 12 hot trips seen at throttle_o", core, code, level, sets);
  if (sets != 12) h.fail("throttle_o reached HOT_THROTTLE in %d of 12 hot trips", sets);
  sensor.enabled = false;
  b.read_status();
  b.report("thermal config edge");
}

// ============================================================================
// Reset and random mixes
// ============================================================================

// Reset on its own, reset in mid-traffic, and an APB access and a beat in
// the first cycle after reset
MVP_TEST(telem_reset_cases) {
  TelemetryBench b(h);
  if (!b.built()) return;
  Plants&   p = h.plants();
  const int n = b.cores();
  for (int round = 0; round < 6; ++round) {
    switch (round % 3) {
      case 0:
        // Quiet: after the drain, before the next request
        b.run_intervals(1);
        b.step_to_phase(540);
        break;
      case 1:
        // Traffic: drain in progress, thermal codes and APB reads
        b.run_intervals(1);
        b.step_to_phase(static_cast<uint64_t>(p.uniform(20, 300)));
        h.apb_begin(false, MVP_CORE_REG(p.uniform(0, n - 1), MVP_SNAP_STATUS), 0);
        h.step(1);
        break;
      default:
        // A core holding a beat that is not taken when rst_ni rises
        p.snaps[0].mode       = SnapMode::kSlow;
        p.snaps[0].slow_delay = 3;
        b.run_intervals(1);
        b.step_to_phase(10);
        break;
    }
    b.reset(p.uniform(1, 5));
    // Access with its setup in cycle 0
    h.apb_begin(false, MVP_CORE_REG(0, MVP_SNAP_STATUS), 0);
    while (h.apb_busy()) h.step();
    if (h.apb_last().slverr) h.fail("first read after reset returned PSLVERR");
    p.snaps[0].mode = SnapMode::kPrompt;
    b.run_intervals(3);
    b.read_status();
    for (int c = 0; c < n; ++c) {
      if (!b.complete(2, c)) h.fail("round %d core %d stale two intervals after reset", round, c);
    }
  }
  b.report("reset cases");
}

// Random modes per core on fixed seeds, with configuration changes between
// intervals and thermal codes running
MVP_TEST(telem_random_mix) {
  TelemetryBench b(h);
  if (!b.built()) return;
  Plants&   p = h.plants();
  const int n = b.cores();
  for (auto& thermal : p.thermals) thermal.invalid_rate = 0.05;
  const SnapMode modes[] = {SnapMode::kPrompt,    SnapMode::kSlow,      SnapMode::kSilent,
                            SnapMode::kStalled,   SnapMode::kSaturated, SnapMode::kSelfReset,
                            SnapMode::kLate,      SnapMode::kMisframed};
  for (int epoch = 0; epoch < 12; ++epoch) {
    unsigned timeout = static_cast<unsigned>(p.uniform(4, 63));
    unsigned limit   = static_cast<unsigned>(p.uniform(0, 20));
    b.write_telem(telem_cfg(timeout, limit, static_cast<unsigned>(p.uniform(0, 4))));
    for (int c = 0; c < n; ++c) {
      SnapResponder& snap = p.snaps[c];
      snap.mode           = p.uniform(0, 2) == 0 ? modes[p.uniform(0, 7)] : SnapMode::kPrompt;
      snap.slow_delay     = p.uniform(0, 70);
      snap.late_delay     = static_cast<int>(timeout) + p.uniform(1, 400);
      snap.first_delay    = p.uniform(0, 1) ? -1 : p.uniform(0, 64);
      snap.stall_total    = p.uniform(0, 24);
      snap.stall_pieces   = p.uniform(1, 4);
      snap.reset_after    = p.uniform(1, 23);
      snap.misframe       = static_cast<Misframe>(p.uniform(0, 3));
      snap.misframe_beat  = snap.misframe == Misframe::kLong ? p.uniform(25, 30) : p.uniform(1, 23);
      p.cores[c].activity = p.uniform_real(0.0, 1.0);
    }
    b.run_intervals(p.uniform(1, 3));
    b.read_status();
    if (p.uniform(0, 5) == 0) b.reset(p.uniform(1, 4));
  }
  uint64_t drained = 0, discarded = 0;
  for (int c = 0; c < n; ++c) {
    drained += h.telemetry().drained_beats(c);
    discarded += h.telemetry().discarded_beats(c);
  }
  h.info("%llu beats drained, %llu discarded", static_cast<unsigned long long>(drained),
         static_cast<unsigned long long>(discarded));
  b.report("random mix");
}

// ============================================================================
// The model on its own
// ============================================================================

// The snapshot model closed on the plants without the block, with ready
// taken from the model, against consequences the datasheet states: a silent
// core is stale, the worst allowed delays fit before the deadline, a wrapper
// reset costs two intervals at most, a late core is never used, and every
// complete snapshot carries its own interval's counts
MVP_TEST(telem_model_closed_loop) {
  for (int n : {4, 16}) {
    Plants         p(n, h.seed() + static_cast<uint64_t>(n));
    TelemetryModel model(n);
    model.set_fail([&h](const std::string& text) { h.fail("closed loop: %s", text.c_str()); });
    TelemetryConfig config;
    PlantView       view;
    PlantDrive      drive;
    view.ratio_req.assign(n, false);
    view.ratio.assign(n, 8);
    view.snap_req.assign(n, false);
    view.snap_ready.assign(n, false);
    std::map<uint64_t, std::vector<Counts>> latched;
    std::vector<SnapInterval>               records;
    model.add_interval_listener([&](const SnapInterval& record) { records.push_back(record); });

    auto run_cycle = [&]() {
      {
        uint64_t t = model.now();
        for (int c = 0; c < n; ++c) {
          view.snap_req[c]   = t % kInterval == 1;
          view.snap_ready[c] = model.ready_next(c);
        }
        p.tick(view, drive);
        PortCycle ports;
        ports.cycle      = t;
        ports.snap_req   = view.snap_req;
        ports.snap_ready = view.snap_ready;
        ports.snap_valid = drive.snap_valid;
        ports.snap_last  = drive.snap_last;
        ports.snap_count = drive.snap_count;
        ports.temp_code  = drive.temp_code;
        ports.temp_valid = drive.temp_valid;
        ports.throttle.assign(n, 0);
        if (t % kInterval == 1) {
          auto& row = latched[t / kInterval];
          for (int c = 0; c < n; ++c) row.push_back(p.snaps[c].latched);
        }
        model.cycle(ports, config);
      }
    };
    auto run = [&](int intervals) {
      size_t target = records.size() + static_cast<size_t>(intervals);
      while (records.size() < target) run_cycle();
    };
    auto audit = [&](size_t from) {
      for (size_t i = from; i < records.size(); ++i) {
        for (int c = 0; c < n; ++c) {
          if (records[i].complete[c] && records[i].counts[c] != latched[records[i].interval][c])
            h.fail("closed loop %d cores: interval %zu core %d drained other counts than it latched", n, i, c);
        }
      }
    };
    auto stale_in = [&](size_t from, int core) {
      int stale = 0;
      for (size_t i = from; i < records.size(); ++i) stale += records[i].complete[core] ? 0 : 1;
      return stale;
    };

    // Prompt: nothing stale, last beat at 24 cycles a core after the drain
    run(3);
    if (stale_in(1, 0) + stale_in(1, n - 1) != 0) h.fail("closed loop %d cores: prompt core stale", n);

    // Silent core
    p.snaps[1].mode = SnapMode::kSilent;
    size_t from     = records.size();
    run(3);
    if (stale_in(from + 1, 1) != 2) h.fail("closed loop %d cores: silent core not stale", n);
    for (int c = 0; c < n; ++c) {
      if (c != 1 && stale_in(from, c) != 0) h.fail("closed loop %d cores: core %d stale next to a silent one", n, c);
    }
    p.snaps[1].mode = SnapMode::kPrompt;
    run(2);

    // Worst allowed delays
    config.first_beat_timeout = 63;
    const int start           = 65;
    config.stall_limit        = static_cast<unsigned>(std::min(63, (519 - (start + 24 * n - 1)) / n));
    for (auto& snap : p.snaps) {
      snap.mode         = SnapMode::kStalled;
      snap.first_delay  = 63;
      snap.stall_total  = static_cast<int>(config.stall_limit);
      snap.stall_pieces = 3;
    }
    run(1);
    from = records.size();
    run(2);
    int expected = start + 24 * n - 1 + static_cast<int>(config.stall_limit) * n;
    if (model.last_beat_cycle() != expected)
      h.fail("closed loop %d cores: last beat in cycle %d, expected %d", n, model.last_beat_cycle(), expected);
    for (int c = 0; c < n; ++c) {
      if (stale_in(from, c)) h.fail("closed loop %d cores: core %d stale with the worst delays", n, c);
    }
    h.info("closed loop %d cores: worst delays end in cycle %d with STALL_LIMIT %u", n, model.last_beat_cycle(),
           config.stall_limit);
    for (auto& snap : p.snaps) {
      snap.mode        = SnapMode::kPrompt;
      snap.first_delay = -1;
    }
    config = TelemetryConfig();

    // Wrapper reset after 10 beats, then late and misframed cores
    p.snaps[2].mode        = SnapMode::kSelfReset;
    p.snaps[2].reset_after = 10;
    run(1);
    from = records.size();
    run(4);
    if (stale_in(from, 2) > 2 || stale_in(from + 2, 2) != 0)
      h.fail("closed loop %d cores: wrapper reset left core 2 stale %d times", n, stale_in(from, 2));
    p.snaps[3].mode       = SnapMode::kLate;
    p.snaps[3].late_delay = 60;
    p.snaps[0].mode          = SnapMode::kMisframed;
    p.snaps[0].misframe      = Misframe::kNoLast;
    run(1);
    from = records.size();
    run(3);
    if (stale_in(from, 3) != 3) h.fail("closed loop %d cores: late core used", n);
    if (stale_in(from, 0) != 3) h.fail("closed loop %d cores: frames without last used", n);
    p.snaps[0].mode = SnapMode::kPrompt;
    p.snaps[3].mode = SnapMode::kPrompt;
    run(1);
    from = records.size();
    run(3);
    if (stale_in(from + 1, 0) != 0) h.fail("closed loop %d cores: framing not recovered", n);

    // Reset of the block in mid-drain, the wrappers running on
    for (int round = 0; round < 3; ++round) {
      run(1);
      while (!(p.snaps[round].sending && p.snaps[round].beat >= 5 + round)) run_cycle();
      for (int c = 0; c < n; ++c) {
        view.snap_req[c]   = false;
        view.snap_ready[c] = false;
      }
      std::vector<bool> carried(n);
      for (int c = 0; c < n; ++c) carried[c] = p.snaps[c].sending;
      for (int i = 0; i < 3; ++i) p.tick(view, drive);
      model.reset();
      latched.clear();
      records.clear();
      run(3);
      for (int c = 0; c < n; ++c) {
        if (stale_in(1, c) != 0) h.fail("closed loop %d cores: core %d stale after interval 0 past a reset", n, c);
      }
      if (stale_in(0, round) != 1) h.fail("closed loop %d cores: cut frame of core %d used after reset", n, round);
      for (int c = 0; c < n; ++c) {
        if (carried[c]) records[0].complete[c] = false;
      }
      audit(0);
    }
    audit(0);
    h.info("closed loop %d cores: %zu intervals, %llu mismatches", n, records.size(),
           static_cast<unsigned long long>(model.mismatches()));
  }
}

// ============================================================================
// Wrapper reset of several cycles
// ============================================================================

// A core wrapper reset on its own, placed against interval k: the cycles it
// covers relative to the start of interval k, the core's place in the drain
// order of interval k - 1 and its behaviour there, its first-beat delay once
// the reset starts, and the intervals (relative to k) in which the
// snapshot rules make its core stale
struct WrapperReset {
  const char*      what;
  int64_t          from;
  int              cycles;
  int              place;
  SnapMode         before;
  int              slow_delay;
  int              first_delay;
  std::vector<int> stale;
};

void run_wrapper_resets(TelemetryBench& b, const std::vector<WrapperReset>& plans) {
  Harness&  h = b.h;
  Plants&   p = h.plants();
  const int n = b.cores();
  set_prompt_all(h);

  // The reset starts in a checker, so it covers the cycle driven next. The
  // checker outlives this function, so its state is shared.
  struct Scheduled {
    int64_t at          = -1;
    int     core        = 0;
    int     cycles      = 0;
    int     first_delay = -1;
    bool    cut         = false;  // the wrapper was sending when it was reset
  };
  auto scheduled = std::make_shared<Scheduled>();
  h.add_checker([scheduled](Harness& hh) {
    Scheduled& next = *scheduled;
    if (hh.in_reset() || next.at < 0 || static_cast<int64_t>(hh.cycles_since_reset()) != next.at) return;
    SnapResponder& snap = hh.plants().snaps[next.core];
    next.cut            = snap.sending;
    snap.hold_reset(next.cycles);
    snap.mode        = SnapMode::kPrompt;
    snap.first_delay = next.first_delay;
    next.at          = -1;
  });

  for (const WrapperReset& plan : plans) {
    b.run_intervals(1);
    const uint64_t k    = b.interval() + 2;
    const int      core = static_cast<int>((k - 1 + static_cast<uint64_t>(plan.place)) % static_cast<uint64_t>(n));
    SnapResponder& snap = p.snaps[core];
    snap.mode        = plan.before;
    snap.slow_delay  = plan.slow_delay;
    snap.first_delay = -1;
    *scheduled = {static_cast<int64_t>(k * kInterval) + plan.from, core, plan.cycles, plan.first_delay, false};
    while (b.records.empty() || b.records.back().interval < k + 2) b.run_intervals(1);
    b.read_status();
    if (scheduled->at >= 0) h.fail("%s: the wrapper reset was never applied", plan.what);

    std::string line;
    for (int rel = -1; rel <= 2; ++rel) {
      const SnapInterval* record = nullptr;
      for (const auto& r : b.records) {
        if (r.interval == k + static_cast<uint64_t>(static_cast<int64_t>(rel))) record = &r;
      }
      if (!record) {
        h.fail("%s: no record of interval k%+d", plan.what, rel);
        continue;
      }
      const bool want_stale = std::find(plan.stale.begin(), plan.stale.end(), rel) != plan.stale.end();
      for (int c = 0; c < n; ++c) {
        bool stale = !record->complete[c];
        bool want  = c == core && want_stale;
        if (stale != want)
          h.fail("%s: core %d %s in interval k%+d, expected %s (wrapper of core %d reset for %d cycles from "
                 "cycle %lld of interval k)",
                 plan.what, c, stale ? "stale" : "complete", rel, want ? "stale" : "complete", core, plan.cycles,
                 static_cast<long long>(plan.from));
      }
      line += record->complete[core] ? " fresh" : " stale";
    }
    h.info("%s: core %d reset for %d cycles from cycle %lld of interval k%s; intervals k-1 to k+2:%s", plan.what, core,
           plan.cycles, static_cast<long long>(plan.from), scheduled->cut ? ", cut in mid-frame" : "", line.c_str());
    snap.first_delay = -1;
  }
}

// A wrapper reset over cycle 1 of interval k, when snap_req_o is high, for
// one cycle, for six, and for 210 from interval k - 1, its core stale in
// interval k alone. Two more resets start in a frame the block is still
// taking, a late one and one in the drain. The cut frame closes with the
// answer to the request of interval k + 1, so their cores are stale in
// intervals k - 1 to k + 1. A reset in the drain that ends before cycle 1
// lets the answer of interval k close the cut frame, so only k - 1 and k
// are stale.
MVP_TEST(telem_wrapper_reset_request) {
  TelemetryBench b(h);
  if (!b.built()) return;

  // The drained frame is cut part way, with its core fourth in the drain
  // order, or last when there are fewer cores
  const int place = std::min(3, b.cores() - 1);
  const int early = 24 * (3 - place);
  if (early > 0) h.info("%d cores: drained frames cut at place %d, %d cycles earlier", b.cores(), place, early);
  const std::vector<WrapperReset> plans = {
      {"request cycle only", 1, 1, 1, SnapMode::kPrompt, 40, -1, {0}},
      {"cycles 572 to 2", -3, 6, 2, SnapMode::kPrompt, 40, -1, {0}},
      {"from cycle 375 before", -200, 210, 0, SnapMode::kPrompt, 40, -1, {0}},
      {"late frame cut", -3, 10, 1, SnapMode::kSlow, 555, -1, {-1, 0, 1}},
      {"drained frame cut", -475 - early, 480 + early, place, SnapMode::kPrompt, 40, -1, {-1, 0, 1}},
      {"drained frame cut, ends before the request", -475 - early, 50, place, SnapMode::kPrompt, 40, -1, {-1, 0}},
  };
  run_wrapper_resets(b, plans);
  b.report("wrapper reset over a request");
}

// A wrapper whose reset ends in cycle 0 presents its first beat in cycle 1,
// the first cycle after the reset. A wrapper idle before the reset has its
// snapshot taken whole. One cut in a late frame closes that frame with the
// beat instead, and only interval k is lost beyond the late one.
MVP_TEST(telem_beat_after_wrapper_reset) {
  TelemetryBench b(h);
  if (!b.built()) return;
  const std::vector<WrapperReset> plans = {
      {"idle wrapper", -3, 4, 2, SnapMode::kPrompt, 40, 0, {}},
      {"idle wrapper, one cycle", 0, 1, 0, SnapMode::kPrompt, 40, 0, {}},
      {"late frame cut", -3, 4, 1, SnapMode::kSlow, 555, 0, {-1, 0}},
  };
  run_wrapper_resets(b, plans);
  b.report("beat after a wrapper reset");
}

// ============================================================================
// Thermal code in the first cycle after reset
// ============================================================================
// One code with temp_valid_i in cycle 0 after rst_ni rises, valid, hot,
// critical or invalid, and TEMP_STATUS, STATUS and MAX_TEMP read from cycle
// 1 on. The reads are compared with the model, and the fields the thermal
// rules fix for that cycle also by hand.
MVP_TEST(telem_thermal_cycle0) {
  TelemetryBench b(h);
  if (!b.built()) return;
  Plants&   p    = h.plants();
  const int n    = b.cores();
  const int core = p.uniform(0, n - 1);
  const unsigned hot      = MVP_FIELD_GET(MVP_THERMAL_CFG_RESET, MVP_THERMAL_CFG_HOT);
  const unsigned critical = MVP_FIELD_GET(MVP_THERMAL_CFG_RESET, MVP_THERMAL_CFG_CRITICAL);
  const uint32_t temp_addr = MVP_CORE_REG(core, MVP_TEMP_STATUS);

  struct Case {
    const char* what;
    int         code;  // -1 invalid
    uint32_t    reg[2];
    uint64_t    at[2];  // first access cycles
  };
  const Case cases[] = {
      {"valid", 0x55, {temp_addr, MVP_MAX_TEMP}, {1, 4}},
      {"hot", static_cast<int>(hot) + 1, {temp_addr, MVP_STATUS}, {1, 4}},
      {"hot", static_cast<int>(hot) + 1, {temp_addr, MVP_STATUS}, {2, 5}},
      {"hot", static_cast<int>(hot) + 1, {MVP_STATUS, temp_addr}, {2, 5}},
      {"hot", static_cast<int>(hot) + 1, {MVP_STATUS, MVP_MAX_TEMP}, {3, 6}},
      {"critical", static_cast<int>(critical) + 2, {MVP_STATUS, temp_addr}, {2, 5}},
      {"critical", static_cast<int>(critical) + 2, {MVP_STATUS, temp_addr}, {3, 6}},
      {"invalid", -1, {temp_addr, MVP_STATUS}, {1, 4}},
      {"invalid", -1, {temp_addr, MVP_MAX_TEMP}, {2, 5}},
  };

  // The sensor of the core is on for cycle 0 only
  bool armed = false;
  h.add_checker([&](Harness& hh) {
    if (armed && !hh.in_reset() && hh.cycles_since_reset() >= 1) {
      p.thermals[core].enabled = false;
      armed                    = false;
    }
  });

  int hand_checked = 0;
  for (const Case& test : cases) {
    for (auto& thermal : p.thermals) thermal.enabled = false;
    h.telemetry().set_check_throttle(false);
    b.reset(p.uniform(1, 4));
    ThermalSensor& sensor = p.thermals[core];
    sensor.enabled        = true;
    sensor.period         = 1;
    sensor.phase          = 0;
    sensor.forced         = true;
    sensor.forced_celsius = static_cast<double>(std::max(test.code, 1)) - 40.0;
    sensor.invalid_rate   = test.code < 0 ? 1.0 : 0.0;
    armed                 = true;
    h.telemetry().set_check_throttle(true);

    for (int r = 0; r < 2; ++r) {
      while (b.now() + 1 < test.at[r]) h.step();
      if (b.now() + 1 != test.at[r]) h.fail("%s: read planned for cycle %llu placed late", test.what,
                                            static_cast<unsigned long long>(test.at[r]));
      h.apb_begin(false, test.reg[r], 0);
      while (h.apb_busy()) h.step();
      const uint32_t value = h.apb_last().data;
      const uint64_t t     = test.at[r];

      // Fields by hand, TEMP from cycle 1, HOT and CRITICAL of TEMP_STATUS
      // from cycle 2 and those of STATUS from cycle 3
      if (test.reg[r] == temp_addr) {
        uint32_t want = test.code < 0 ? MVP_FIELD_PUT(MVP_TEMP_STATUS_INVALID_COUNT, 1u)
                                      : MVP_FIELD_PUT(MVP_TEMP_STATUS_TEMP, static_cast<uint32_t>(test.code) * 16u);
        if (test.code >= static_cast<int>(hot) && t >= 2) want |= MVP_TEMP_STATUS_HOT_MASK;
        if (test.code >= static_cast<int>(critical) && t >= 2) want |= MVP_TEMP_STATUS_CRITICAL_MASK;
        if (value != want)
          h.fail("%s code in cycle 0: TEMP_STATUS 0x%08x in cycle %llu, expected 0x%08x", test.what, value,
                 static_cast<unsigned long long>(t), want);
        ++hand_checked;
      } else if (test.reg[r] == MVP_STATUS) {
        uint32_t want = 0;
        if (test.code >= static_cast<int>(hot) && test.code < static_cast<int>(critical) && t >= 3) want = kHotBit;
        if (test.code >= static_cast<int>(critical) && t >= 3) want = kCriticalBit | kHotBit;
        uint32_t thermal = value & (kHotBit | kCriticalBit);
        if (thermal != want)
          h.fail("%s code in cycle 0: STATUS thermal bits 0x%03x in cycle %llu, expected 0x%03x", test.what, thermal,
                 static_cast<unsigned long long>(t), want);
        ++hand_checked;
      }
    }
    h.step(8);
    if (test.code >= static_cast<int>(critical) && !h.shutdown_req())
      h.fail("%s code in cycle 0: shutdown_req_o low in cycle %llu", test.what,
             static_cast<unsigned long long>(b.now()));
    b.read_status();
    h.info("%s code 0x%02x in cycle 0 on core %d: model T %u, hot %d, critical %d, invalid %u", test.what,
           test.code < 0 ? 0 : test.code, core, h.telemetry().temp(core), h.telemetry().hot(core),
           h.telemetry().critical(core), h.telemetry().invalid_count(core));
  }
  h.telemetry().set_check_throttle(false);
  h.info("%d reads checked by hand", hand_checked);
  b.run_intervals(1);
  b.report("thermal code in cycle 0");
}

// ============================================================================
// First beats and stalls at their limits together
// ============================================================================
// Every core presents its first beat in cycle 1 + FIRST_BEAT_TIMEOUT, every
// other core stalls exactly STALL_LIMIT cycles, and one core stalls one
// cycle more. Only that core is stale, in every interval of the drain
// order's rotation.
MVP_TEST(telem_first_beat_and_stalls) {
  TelemetryBench b(h);
  if (!b.built()) return;
  Plants&        p       = h.plants();
  const int      n       = b.cores();
  const unsigned timeout = 63;
  const int      past    = p.uniform(0, n - 1);
  int            at_limit = 0;
  for (int c = 0; c < n; ++c) at_limit += (c % 2 == 1 && c != past) ? 1 : 0;

  // Drain from cycle 2 + timeout, 24 beats per core, the stalls on top
  const int      start  = static_cast<int>(timeout) + 2;
  const int      budget = static_cast<int>(kDeadline) - 1 - (start + 24 * n - 1);
  const unsigned limit  = static_cast<unsigned>(std::min(63, (budget - 1) / (at_limit + 1)));
  b.write_telem(telem_cfg(timeout, limit, 2));
  for (int c = 0; c < n; ++c) {
    SnapResponder& snap = p.snaps[c];
    snap.mode           = SnapMode::kStalled;
    snap.first_delay    = static_cast<int>(timeout);
    snap.stall_total    = c == past ? static_cast<int>(limit) + 1 : (c % 2 == 1 ? static_cast<int>(limit) : 0);
    snap.stall_pieces   = p.uniform(1, 3);
  }
  b.run_intervals(1);
  const size_t first = b.records.size() - 1;
  for (int k = 0; k < n + 1; ++k) {
    b.run_intervals(1);
    b.read_status();
  }
  for (size_t i = first; i < b.records.size(); ++i) {
    for (int c = 0; c < n; ++c) {
      if (b.complete(i, c) == (c == past))
        h.fail("interval %llu core %d: %s (first beat in cycle %u, %d stall cycles, STALL_LIMIT %u)",
               static_cast<unsigned long long>(b.records[i].interval), c, b.complete(i, c) ? "complete" : "stale",
               timeout + 1, p.snaps[c].stall_total, limit);
    }
  }
  h.info("FIRST_BEAT_TIMEOUT %u, STALL_LIMIT %u on %d cores, %u on core %d; last beat of the last interval in cycle %d",
         timeout, limit, at_limit, limit + 1, past, h.telemetry().last_beat_cycle());
  b.report("first beats and stalls at their limits");
}

}  // namespace
