// ============================================================================
// tests_droop.cpp : droop latency, release and sensor-code tests
// ============================================================================
#include <algorithm>
#include <array>
#include <climits>
#include <cstdio>
#include <deque>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "Vmvp_pcu.h"
#include "harness.h"
#include "plants.h"
#include "ref_model.h"
#include "throttle_check.h"

namespace {

// ----------------------------------------------------------------------------
// Register map
// ----------------------------------------------------------------------------
constexpr uint32_t kRegStatus       = MVP_STATUS;
constexpr uint32_t kRegCounterClear = MVP_COUNTER_CLEAR;
constexpr uint32_t kRegRailStatus   = MVP_RAIL_STATUS;
constexpr uint32_t kRegThrottleCfg  = MVP_THROTTLE_CFG;
constexpr uint32_t kCoreBase        = MVP_CORE_BASE;
constexpr uint32_t kCoreStride      = MVP_CORE_STRIDE;
constexpr uint32_t kDroopCfg        = MVP_DROOP_CFG;
constexpr uint32_t kDroopCal        = MVP_DROOP_CAL;
constexpr uint32_t kCoreReq         = MVP_CORE_REQ;
constexpr uint32_t kSensorStatus    = MVP_SENSOR_STATUS;
constexpr uint32_t kSensorFlags     = MVP_SENSOR_FLAGS;
constexpr uint32_t kThrottleStatus  = MVP_THROTTLE_STATUS;
constexpr uint32_t kDroopCount1     = MVP_DROOP_COUNT1;
constexpr uint32_t kDroopCount2     = MVP_DROOP_COUNT2;
constexpr unsigned kStatusDroop     = MVP_ST_DROOP;
constexpr unsigned kStatusSensor    = MVP_ST_SENSOR;

uint32_t core_reg(int core, uint32_t offset) { return MVP_CORE_REG(core, offset); }

uint32_t droop_cfg(unsigned level1, unsigned level2, unsigned hyst, unsigned throttle, bool l1_en,
                   bool l2_en) {
  return MVP_FIELD_PUT(MVP_DROOP_CFG_LEVEL1, level1) | MVP_FIELD_PUT(MVP_DROOP_CFG_LEVEL2, level2) |
         MVP_FIELD_PUT(MVP_DROOP_CFG_HYST, hyst) | MVP_FIELD_PUT(MVP_DROOP_CFG_THROTTLE, throttle) |
         MVP_FIELD_PUT(MVP_DROOP_CFG_L1_EN, l1_en ? 1u : 0u) |
         MVP_FIELD_PUT(MVP_DROOP_CFG_L2_EN, l2_en ? 1u : 0u);
}

uint32_t droop_cal(int offset, unsigned window, unsigned release) {
  return MVP_FIELD_PUT(MVP_DROOP_CAL_OFFSET, static_cast<uint32_t>(offset)) |
         MVP_FIELD_PUT(MVP_DROOP_CAL_WINDOW, window) | MVP_FIELD_PUT(MVP_DROOP_CAL_RELEASE, release);
}

uint32_t core_req(unsigned ratio, unsigned floor, unsigned weight) {
  return MVP_FIELD_PUT(MVP_CORE_REQ_RATIO, ratio) | MVP_FIELD_PUT(MVP_CORE_REQ_FLOOR, floor) |
         MVP_FIELD_PUT(MVP_CORE_REQ_WEIGHT, weight);
}

// ============================================================================
// Droop checker of the droop tests
// ============================================================================
// The harness checks stretch_o and throttle_o in every test. The droop tests
// also compare every APB access with the droop model, and they read STATUS
// at their end, which shows the current and cap sources idle throughout, so
// every cycle of throttle_o is compared exactly.
class DroopChecker {
 public:
  explicit DroopChecker(Harness& h) : h_(h), checker_(h.throttle_checker()) { checker_.check_registers(); }

  const DroopFigures& stats() const { return checker_.droop(); }
  uint64_t            onsets1(int core) const { return checker_.onsets1(core); }
  uint64_t            onsets2(int core) const { return checker_.onsets2(core); }

  // Prints the figures and fails a run that measured fewer trips than needed
  // (the figure given is for 16 cores and scales with the core count)
  void report(uint64_t min_trips_16) {
    checker_.settle();
    const DroopFigures&    d = checker_.droop();
    const ThrottleFigures& f = checker_.throttle();
    uint64_t min_trips = std::max<uint64_t>(1, min_trips_16 * h_.build().num_cores / 16);
    if (d.trips > 0) {
      h_.info("droop latency min %d max %d over %llu trips", d.min, d.max,
              static_cast<unsigned long long>(d.trips));
    } else {
      h_.info("droop latency: no trip measured");
    }
    h_.info("level onsets %llu, masked by an active response %llu, during handshakes %llu, "
            "near droop register writes %llu, output mismatches %llu",
            static_cast<unsigned long long>(d.onsets), static_cast<unsigned long long>(d.masked),
            static_cast<unsigned long long>(d.busy_trips), static_cast<unsigned long long>(d.apb_trips),
            static_cast<unsigned long long>(checker_.mismatches()));
    if (d.trips < min_trips)
      h_.fail("only %llu trips measured, the test needs %llu", static_cast<unsigned long long>(d.trips),
              static_cast<unsigned long long>(min_trips));
    if (f.bounded > 0)
      h_.fail("throttle_o compared only against the droop bound in %llu core-cycles, the current or cap "
              "source not shown idle", static_cast<unsigned long long>(f.bounded));
    LatencyTotals& totals = run_totals();
    totals.trips += d.trips;
    totals.min = std::min(totals.min, d.min);
    totals.max = std::max(totals.max, d.max);
  }

 private:
  struct LatencyTotals {
    uint64_t trips = 0;
    int      min   = INT_MAX;
    int      max   = 0;
  };

  static LatencyTotals& run_totals() {
    static LatencyTotals totals;
    static bool          hooked = false;
    if (!hooked) {
      hooked = true;
      summary_hooks().push_back([] {
        if (totals.trips == 0) return;
        printf("droop latency min %d max %d over %llu trips (all droop tests)\n", totals.min, totals.max,
               static_cast<unsigned long long>(totals.trips));
      });
    }
    return totals;
  }

  Harness&         h_;
  ThrottleChecker& checker_;
};

// ============================================================================
// Stimulus
// ============================================================================

// Random activity steps on groups of cores, which the rail turns into droops
struct ActivitySteps {
  int      gap_min = 30;
  int      gap_max = 400;
  uint64_t next    = 0;

  void tick(Harness& h) {
    if (h.cycle() < next) return;
    Plants& p = h.plants();
    next      = h.cycle() + p.uniform(gap_min, gap_max);
    int  n    = p.num_cores;
    int  k    = p.uniform(1, n);
    bool high = p.uniform(0, 1) == 1;
    for (int i = 0; i < k; ++i) {
      int c = p.uniform(0, n - 1);
      p.cores[c].activity = high ? p.uniform_real(0.75, 1.0) : p.uniform_real(0.02, 0.2);
    }
  }
};

// Background APB accesses issued without blocking the cycle loop
struct ApbQueue {
  struct Access {
    bool     write;
    uint32_t addr;
    uint32_t data;
  };
  std::deque<Access> queue;

  void push_write(uint32_t addr, uint32_t data) { queue.push_back({true, addr, data}); }
  void push_read(uint32_t addr) { queue.push_back({false, addr, 0}); }
  void tick(Harness& h) {
    if (!h.apb_busy() && !queue.empty()) {
      Access access = queue.front();
      queue.pop_front();
      h.apb_begin(access.write, access.addr, access.data);
    }
  }
  void drain(Harness& h) {
    while (!queue.empty() || h.apb_busy()) {
      tick(h);
      h.step();
    }
  }
};

// All cores to the given ratio, waiting until every clock generator has it
void set_all_ratios(Harness& h, unsigned ratio) {
  int n = h.build().num_cores;
  for (int c = 0; c < n; ++c) h.write(core_reg(c, kCoreReq), core_req(ratio, 8, 1));
  h.wait_until(
      [&](Harness& hh) {
        for (int c = 0; c < n; ++c) {
          if (hh.plants().clocks[c].present != hh.model().target(c)) return false;
        }
        return !hh.rail_req() && hh.plants().regulator.idle();
      },
      20000, "cores at their ratio");
}

bool wait_boot(Harness& h) {
  return h.wait_until([](Harness& hh) { return hh.boot_done(); }, 20000, "resynchronization");
}

// Reads STATUS in the middle of an interval, where neither the current nor
// the cap source can change, so a read with CURRENT and CAP clear shows both
// idle from reset up to the cycles that follow
void show_sources_idle(Harness& h) {
  constexpr uint64_t kInterval = RefModel::kIntervalCycles;
  while ((h.cycles_since_reset() + 1) % kInterval < 100 || (h.cycles_since_reset() + 1) % kInterval > 500) h.step();
  h.read(kRegStatus);
}

// Average raw count per core over a quiet stretch
std::vector<double> measure_counts(Harness& h, int cycles) {
  int                 n = h.build().num_cores;
  std::vector<double> sum(n, 0.0);
  for (int i = 0; i < cycles; ++i) {
    h.step();
    for (int c = 0; c < n; ++c) sum[c] += h.plants().sensors[c].count;
  }
  for (auto& value : sum) value /= cycles;
  return sum;
}

// Random droop settings around a core's quiet count
struct DroopSetting {
  uint32_t cfg;
  uint32_t cal;
};

DroopSetting random_setting(Plants& p, double quiet_count) {
  int      offset  = p.uniform(-3, 3);
  int      level1  = std::clamp(static_cast<int>(quiet_count) + offset - p.uniform(3, 12), 1, 63);
  int      level2  = std::clamp(level1 - p.uniform(2, 10), 0, 63);
  unsigned hyst    = p.uniform(0, 6);
  unsigned release = p.uniform(0, 5) == 0 ? p.uniform(0, 200) : p.uniform(0, 30);
  unsigned thr     = p.uniform(1, 7);
  return {droop_cfg(level1, level2, hyst, thr, true, p.uniform(0, 5) != 0),
          droop_cal(offset, p.uniform(0, 7), release)};
}

void program_all(Harness& h, const std::vector<double>& quiet) {
  for (int c = 0; c < h.build().num_cores; ++c) {
    DroopSetting setting = random_setting(h.plants(), quiet[c]);
    h.write(core_reg(c, kDroopCal), setting.cal);
    h.write(core_reg(c, kDroopCfg), setting.cfg);
  }
}

// Disables every level, waits for the pipeline and checks the trip counters
// against the onsets the checker saw
void quiesce_and_check_counts(Harness& h, DroopChecker& checker) {
  int n = h.build().num_cores;
  for (int c = 0; c < n; ++c) {
    uint32_t cfg = h.read(core_reg(c, kDroopCfg)).data;
    h.write(core_reg(c, kDroopCfg), cfg & ~(MVP_DROOP_CFG_L1_EN_MASK | MVP_DROOP_CFG_L2_EN_MASK));
  }
  h.step(40);
  bool any = false;
  for (int c = 0; c < n; ++c) {
    uint32_t count1 = h.read(core_reg(c, kDroopCount1)).data;
    uint32_t count2 = h.read(core_reg(c, kDroopCount2)).data;
    if (count1 != checker.onsets1(c) || count2 != checker.onsets2(c))
      h.fail("core %d: DROOP_COUNT1/2 %u/%u, onsets seen %llu/%llu", c, count1, count2,
             static_cast<unsigned long long>(checker.onsets1(c)),
             static_cast<unsigned long long>(checker.onsets2(c)));
    any = any || checker.onsets1(c) + checker.onsets2(c) > 0;
    h.read(core_reg(c, kThrottleStatus));
    h.read(core_reg(c, kSensorFlags));
  }
  uint32_t status = h.read(kRegStatus).data;
  if (any && !(status & kStatusDroop)) h.fail("STATUS.DROOP clear after trips");
  show_sources_idle(h);
}

// Brings the cores to a working point with enough current for droops
std::vector<double> prepare(Harness& h, unsigned ratio, double activity) {
  wait_boot(h);
  h.plants().set_activity_all(activity);
  set_all_ratios(h, ratio);
  h.step(1500);  // the rail's regulator lag settles
  return measure_counts(h, 300);
}

// ============================================================================
// Tests
// ============================================================================

// Droops from current steps on the rail, random levels, hysteresis, release
// times and dwell, with sensor noise
MVP_TEST(droop_rail) {
  DroopChecker checker(h);
  Plants&      p = h.plants();
  for (auto& sensor : p.sensors) sensor.noise = 0.05;
  h.write(kRegThrottleCfg, p.uniform(0, 24));
  std::vector<double> quiet = prepare(h, 34, 0.5);
  program_all(h, quiet);

  ActivitySteps steps;
  for (int round = 0; round < 8; ++round) {
    for (int i = 0; i < 8000; ++i) {
      steps.tick(h);
      h.step();
    }
    program_all(h, quiet);
  }
  quiesce_and_check_counts(h, checker);
  checker.report(600);
}

// Trips while the sequencer moves ratios and the rail
MVP_TEST(droop_dvfs) {
  DroopChecker checker(h);
  Plants&      p = h.plants();
  for (auto& sensor : p.sensors) sensor.noise = 0.03;
  p.set_ack_delays(6, 20, 40);
  for (auto& clock : p.clocks) clock.latency_min = 20;
  h.write(kRegThrottleCfg, p.uniform(0, 16));
  std::vector<double> quiet = prepare(h, 30, 0.5);
  program_all(h, quiet);

  ActivitySteps steps;
  ApbQueue      apb;
  int           n          = h.build().num_cores;
  uint64_t      next_write = 0;
  for (int i = 0; i < 60000; ++i) {
    if (h.cycle() >= next_write && apb.queue.empty()) {
      next_write = h.cycle() + p.uniform(50, 300);
      int writes = p.uniform(1, 4);
      for (int k = 0; k < writes; ++k)
        apb.push_write(core_reg(p.uniform(0, n - 1), kCoreReq),
                       core_req(p.uniform(20, 44), p.uniform(0, 63), p.uniform(0, 255)));
    }
    steps.tick(h);
    apb.tick(h);
    h.step();
  }
  apb.drain(h);
  quiesce_and_check_counts(h, checker);
  checker.report(600);
  if (checker.stats().busy_trips < 150 * static_cast<uint64_t>(n) / 16)
    h.fail("only %llu trips during handshakes",
           static_cast<unsigned long long>(checker.stats().busy_trips));
}

// Back-to-back writes to DROOP_CFG and DROOP_CAL of the tripping core and of
// other cores while droops come and go
MVP_TEST(droop_apb) {
  DroopChecker checker(h);
  Plants&      p = h.plants();
  for (auto& sensor : p.sensors) sensor.noise = 0.05;
  h.write(kRegThrottleCfg, p.uniform(0, 12));
  std::vector<double> quiet = prepare(h, 34, 0.5);
  program_all(h, quiet);

  ActivitySteps steps;
  steps.gap_min = 20;
  steps.gap_max = 150;
  ApbQueue apb;
  int      n     = h.build().num_cores;
  int      focus = 0;
  for (int i = 0; i < 60000; ++i) {
    if (apb.queue.empty()) {
      // Mostly the core that is tripping, sometimes another one
      for (int c = 0; c < n; ++c) {
        if (h.stretch(c)) focus = c;
      }
      int          core    = p.uniform(0, 3) == 0 ? p.uniform(0, n - 1) : focus;
      DroopSetting setting = random_setting(p, quiet[core]);
      switch (p.uniform(0, 5)) {
        case 0:
          apb.push_write(core_reg(core, kDroopCal), setting.cal);
          break;
        case 1:
          apb.push_write(core_reg(core, kDroopCfg),
                         setting.cfg & ~(p.uniform(0, 1) ? MVP_DROOP_CFG_L1_EN_MASK : 0u));
          break;
        case 2:
          apb.push_read(core_reg(core, kSensorStatus));
          break;
        default:
          apb.push_write(core_reg(core, kDroopCfg), setting.cfg);
          apb.push_write(core_reg(core, kDroopCal), setting.cal);
          break;
      }
    }
    steps.tick(h);
    apb.tick(h);
    h.step();
  }
  apb.drain(h);
  quiesce_and_check_counts(h, checker);
  checker.report(1000);
  if (checker.stats().apb_trips < 500 * static_cast<uint64_t>(h.build().num_cores) / 16)
    h.fail("only %llu trips near droop register writes",
           static_cast<unsigned long long>(checker.stats().apb_trips));
}

// Bubbled, all-ones, all-zeros and arbitrary codes against levels that
// include the saturated positions
MVP_TEST(droop_codes) {
  DroopChecker checker(h);
  Plants&      p = h.plants();
  int          n = h.build().num_cores;
  h.write(kRegThrottleCfg, p.uniform(0, 8));
  std::vector<double> quiet = prepare(h, 30, 0.5);

  std::vector<bool> saw_ones(n, false);
  std::vector<bool> saw_zeros(n, false);
  for (int round = 0; round < 20; ++round) {
    for (int c = 0; c < n; ++c) {
      DroopSetting setting = random_setting(p, quiet[c]);
      if (p.uniform(0, 3) == 0) {
        // Extreme levels and offsets: positions at and past the ends
        unsigned level1 = p.uniform(0, 1) ? 63 : p.uniform(0, 2);
        unsigned level2 = p.uniform(0, 63);
        setting.cfg     = droop_cfg(level1, level2, p.uniform(0, 63), p.uniform(0, 7), true, true);
        setting.cal     = droop_cal(p.uniform(-32, 31), 0, p.uniform(0, 8));
      }
      h.write(core_reg(c, kDroopCal), setting.cal);
      h.write(core_reg(c, kDroopCfg), setting.cfg);
    }
    for (int i = 0; i < 1500; ++i) {
      if (i % 50 == 0) {
        for (int c = 0; c < n; ++c) {
          DroopSensor& sensor = p.sensors[c];
          switch (p.uniform(0, 7)) {
            case 0:
              sensor.fault = SensorFault::kAllOnes;
              saw_ones[c]  = true;
              break;
            case 1:
              sensor.fault = SensorFault::kAllZeros;
              saw_zeros[c] = true;
              break;
            case 2:
              sensor.fault = SensorFault::kRandom;
              break;
            case 3:
            case 4:
              sensor.fault       = SensorFault::kBubble;
              sensor.bubble_rate = 0.3;
              break;
            default:
              sensor.fault = SensorFault::kNone;
              break;
          }
        }
        for (int c = 0; c < n; ++c) p.cores[c].activity = p.uniform_real(0.02, 1.0);
      }
      h.step();
    }
  }
  p.set_fault_all(SensorFault::kNone);
  h.step(10);

  // Sticky flags, independent of the model
  for (int c = 0; c < n; ++c) {
    uint32_t flags = h.read(core_reg(c, kSensorFlags)).data;
    if (saw_ones[c] && !(flags & MVP_SENSOR_FLAGS_ALL_ONES)) h.fail("core %d: SENSOR_FLAGS.ALL_ONES clear", c);
    if (saw_zeros[c] && !(flags & MVP_SENSOR_FLAGS_ALL_ZEROS)) h.fail("core %d: SENSOR_FLAGS.ALL_ZEROS clear", c);
    h.write(core_reg(c, kSensorFlags), MVP_SENSOR_FLAGS_ALL_ONES | MVP_SENSOR_FLAGS_ALL_ZEROS);
    flags = h.read(core_reg(c, kSensorFlags)).data;
    if (flags & (MVP_SENSOR_FLAGS_ALL_ONES | MVP_SENSOR_FLAGS_ALL_ZEROS)) h.fail("core %d: SENSOR_FLAGS 0x%x after clearing", c, flags);
  }
  uint32_t status = h.read(kRegStatus).data;
  if (!(status & kStatusSensor)) h.fail("STATUS.SENSOR clear after all-ones and all-zeros codes");
  quiesce_and_check_counts(h, checker);
  checker.report(800);
}

// Directed release and dwell, expected cycles worked out from the release
// and dwell rules by hand
MVP_TEST(droop_release) {
  DroopChecker checker(h);
  Plants&      p = h.plants();
  wait_boot(h);
  const int core  = h.build().num_cores - 1;
  const int other = 0;
  for (auto& sensor : p.sensors) {
    sensor.fault       = SensorFault::kForce;
    sensor.force_count = 50;
  }
  // Level one 30, level two 20, hysteresis 4, throttle 5, release 5, dwell 10
  h.write(kRegThrottleCfg, 10);
  h.write(core_reg(core, kDroopCal), droop_cal(0, 0, 5));
  h.write(core_reg(core, kDroopCfg), droop_cfg(30, 20, 4, 5, true, true));
  h.write(core_reg(other, kDroopCal), droop_cal(-2, 0, 0));
  h.write(core_reg(other, kDroopCfg), droop_cfg(30, 20, 0, 3, true, true));
  h.step(10);

  // Sample schedule, relative to t0: count for the focus core
  struct Span {
    int from;
    int to;
    int count;
  };
  const std::vector<Span> schedule = {
      {0, 9, 40},   {10, 10, 29}, {11, 19, 33}, {20, 24, 34}, {25, 25, 33}, {26, 31, 34},
      {32, 39, 34}, {40, 40, 19}, {41, 59, 25}, {60, 79, 40},
  };
  // Other core, offset -2 and release 0: trips below 32 raw, at the release
  // point from 32 raw
  const std::vector<Span> schedule_other = {
      {0, 4, 40}, {5, 5, 31}, {6, 6, 32}, {7, 7, 31}, {8, 9, 40}, {10, 79, 40},
  };
  std::vector<int> stretch(90, 0);
  std::vector<int> throttle(90, 0);
  std::vector<int> stretch_other(90, 0);
  const uint64_t   t0 = h.cycles_since_reset();
  for (int t = 0; t < 83; ++t) {
    for (const auto& span : schedule)
      if (t >= span.from && t <= span.to) p.sensors[core].force_count = span.count;
    for (const auto& span : schedule_other)
      if (t >= span.from && t <= span.to) p.sensors[other].force_count = span.count;
    if (t >= 80) p.sensors[core].force_count = 40;
    h.step();
    // Outputs of cycle t0 + t + 1
    int k = t + 1;
    if (k < 90) {
      stretch[k]       = h.stretch(core);
      throttle[k]      = h.throttle(core);
      stretch_other[k] = h.stretch(other);
    }
  }
  (void)t0;

  // Level one: trips on the sample at 10 and clears with the sixth
  // consecutive sample at the release point (26 to 31); level two: trips at
  // 40, at the release point from 41, clears at 46; level one again from 40
  // until six samples of 40 at 60 to 65
  auto expect_stretch = [](int k) {
    return (k >= 13 && k <= 33) || (k >= 43 && k <= 67);
  };
  // Throttle 5 from 43; the request drops from 49 but the level has to stay
  // for eleven cycles (43 to 53), so it falls at 54
  auto expect_throttle = [](int k) { return (k >= 43 && k <= 53) ? 5 : 0; };
  // Other core: trips at 5 and 7, releases at 6 and at 8 (release 0)
  auto expect_other = [](int k) { return k == 8 || k == 10; };
  for (int k = 1; k < 84; ++k) {
    if (stretch[k] != expect_stretch(k))
      h.fail("release test: core %d stretch %d at t0+%d, expected %d", core, stretch[k], k,
             expect_stretch(k));
    if (throttle[k] != expect_throttle(k))
      h.fail("release test: core %d throttle %d at t0+%d, expected %d", core, throttle[k], k,
             expect_throttle(k));
    if (stretch_other[k] != expect_other(k))
      h.fail("release test: core %d stretch %d at t0+%d, expected %d", other, stretch_other[k], k,
             expect_other(k));
  }

  // Dwell 0: the level falls as soon as the request does
  h.write(kRegThrottleCfg, 0);
  h.write(core_reg(core, kDroopCal), droop_cal(0, 0, 0));
  h.step(5);
  p.sensors[core].force_count = 19;
  h.step();
  p.sensors[core].force_count = 40;
  std::vector<int> thr(8, 0);
  for (int k = 1; k < 8; ++k) {
    thr[k] = h.throttle(core);
    h.step();
  }
  // Sample at s trips, the next one releases both levels: one cycle of level 5
  int on = 0;
  for (int k = 1; k < 8; ++k) on += thr[k] == 5;
  if (on != 1) h.fail("dwell 0: throttle level 5 held %d cycles, expected 1", on);

  p.set_fault_all(SensorFault::kNone);
  quiesce_and_check_counts(h, checker);
  checker.report(5);
}

// Reset in the middle of trips, and a droop register write whose setup is the
// first cycle after reset
MVP_TEST(droop_reset) {
  DroopChecker checker(h);
  Plants&      p = h.plants();
  int          n = h.build().num_cores;
  for (auto& sensor : p.sensors) sensor.noise = 0.05;
  std::vector<double> quiet = prepare(h, 30, 0.5);

  ActivitySteps steps;
  for (int round = 0; round < 6; ++round) {
    program_all(h, quiet);
    for (int i = 0; i < 2000 + p.uniform(0, 400); ++i) {
      steps.tick(h);
      h.step();
    }
    show_sources_idle(h);
    h.reset(p.uniform(1, 6));

    // First access after reset: level one of core 0 at 63 trips on any code
    // below all ones
    p.sensors[0].fault       = SensorFault::kForce;
    p.sensors[0].force_count = p.uniform(0, 62);
    h.apb_begin(true, core_reg(0, kDroopCfg), droop_cfg(63, 0, 0, 0, true, false));
    while (h.apb_busy()) h.step();
    if (h.apb_last().slverr) h.fail("first write after reset returned PSLVERR");
    h.step(8);
    if (!h.stretch(0)) h.fail("level 63 written in the first cycle after reset did not trip");
    h.write(core_reg(0, kDroopCfg), 0);
    p.sensors[0].fault = SensorFault::kNone;
    wait_boot(h);
    for (int c = 0; c < n; ++c) h.write(core_reg(c, kCoreReq), core_req(30, 8, 1));
    h.step(2000);
    quiet = measure_counts(h, 200);
  }
  quiesce_and_check_counts(h, checker);
  checker.report(150);
}

// A trip in the middle of a frequency transition of the same core, for rises
// and falls, and during a rail transition
MVP_TEST(dvfs_trip_mid_transition) {
  DroopChecker checker(h);
  Plants&      p = h.plants();
  int          n = h.build().num_cores;
  wait_boot(h);
  p.set_ack_delays(8, 10, 60);
  for (auto& clock : p.clocks) clock.latency_min = 30;
  for (auto& sensor : p.sensors) {
    sensor.fault       = SensorFault::kForce;
    sensor.force_count = 45;
  }
  h.write(kRegThrottleCfg, 4);
  for (int c = 0; c < n; ++c) {
    h.write(core_reg(c, kDroopCal), droop_cal(0, 0, 3));
    h.write(core_reg(c, kDroopCfg), droop_cfg(36, 30, 2, 4, true, true));
  }

  int mid_ratio = 0;
  int mid_rail  = 0;
  for (int round = 0; round < 80; ++round) {
    int      core  = p.uniform(0, n - 1);
    unsigned ratio = h.model().target(core) > 20 ? p.uniform(8, 15) : p.uniform(30, 50);
    h.write(core_reg(core, kCoreReq), core_req(ratio, 8, 1));
    // Wait for a request of this core or of the rail to be outstanding
    bool hit = false;
    for (int i = 0; i < 3000 && !hit; ++i) {
      h.step();
      if (h.ratio_req(core) || h.rail_req()) hit = true;
    }
    if (!hit) continue;
    bool ratio_busy = h.ratio_req(core);
    h.step(p.uniform(0, 5));
    p.sensors[core].force_count = p.uniform(0, 1) ? 33 : 25;
    h.step(p.uniform(1, 4));
    bool still = h.ratio_req(core) || h.rail_req() || p.clocks[core].busy || p.regulator.busy;
    p.sensors[core].force_count = 45;
    if (still) ratio_busy ? ++mid_ratio : ++mid_rail;
    h.wait_until([&](Harness& hh) { return !hh.ratio_req(core) && !hh.rail_req(); }, 5000,
                 "transition end");
    h.step(30);
  }
  h.info("trips forced inside %d ratio and %d rail transitions", mid_ratio, mid_rail);
  if (mid_ratio + mid_rail < 40) h.fail("too few trips inside transitions");
  p.set_fault_all(SensorFault::kNone);
  quiesce_and_check_counts(h, checker);
  checker.report(40 * 16 / n);
}

#if MVP_CORE_RAIL_EN
// A trip in each phase of a three-level transition of the tripping core:
// rail, core code and ratio going up, ratio, core code and rail going down.
// The checker measures every trip at 3 cycles.
MVP_TEST(rail_trip_each_phase) {
  DroopChecker checker(h);
  Plants&      p = h.plants();
  int          n = h.build().num_cores;
  wait_boot(h);
  p.set_ack_delays(8, 10, 60);
  for (auto& clock : p.clocks) clock.latency_min = 30;
  p.randomize_core_regs(10, 20);
  for (auto& sensor : p.sensors) {
    sensor.fault       = SensorFault::kForce;
    sensor.force_count = 45;
  }
  h.write(kRegThrottleCfg, 4);
  for (int c = 0; c < n; ++c) {
    h.write(core_reg(c, kDroopCal), droop_cal(0, 0, 3));
    h.write(core_reg(c, kDroopCfg), droop_cfg(36, 30, 2, 4, true, true));
  }

  // Phase in progress for the tripping core, from the requests at the ports
  // against the acknowledged codes
  enum Phase { kRailUp, kCoreUp, kRatioUp, kRatioDown, kCoreDown, kRailDown, kPhases };
  const char* names[kPhases] = {"rail up", "core code up", "ratio up", "ratio down", "core code down", "rail down"};
  auto in_phase = [](Harness& hh, int phase, int core) {
    switch (phase) {
      case kRailUp: return hh.rail_req() && hh.rail_vcode() > hh.port_ack_rail();
      case kCoreUp: return hh.core_vreq(core) && hh.core_vcode(core) > hh.port_ack_core(core);
      case kRatioUp: return hh.ratio_req(core) && hh.ratio(core) > hh.port_ack_ratio(core);
      case kRatioDown: return hh.ratio_req(core) && hh.ratio(core) < hh.port_ack_ratio(core);
      case kCoreDown: return hh.core_vreq(core) && hh.core_vcode(core) < hh.port_ack_core(core);
      default: return hh.rail_req() && hh.rail_vcode() < hh.port_ack_rail();
    }
  };
  auto idle = [n](Harness& hh) {
    if (hh.rail_req() || !hh.plants().regulator.idle()) return false;
    for (int c = 0; c < n; ++c) {
      if (hh.ratio_req(c) || hh.core_vreq(c) || !hh.plants().clocks[c].idle() || !hh.plants().core_regs[c].idle())
        return false;
    }
    return true;
  };

  const int order[kPhases] = {kRailUp, kRatioDown, kCoreUp, kCoreDown, kRatioUp, kRailDown};
  int       hits[kPhases]  = {};
  for (int round = 0; round < 36; ++round) {
    int  phase = order[round % kPhases];
    bool up    = phase <= kRatioUp;
    int  core  = p.uniform(0, n - 1);
    for (int c = 0; c < n; ++c) {
      unsigned ratio = c == core ? (up ? 55 : 10) : (up ? p.uniform(30, 50) : p.uniform(8, 20));
      h.write(core_reg(c, kCoreReq), core_req(ratio, 8, 1));
    }
    if (!h.wait_until([&](Harness& hh) { return in_phase(hh, phase, core); }, 6000, names[phase])) continue;
    h.step(p.uniform(0, 3));
    p.sensors[core].force_count = p.uniform(0, 1) ? 33 : 25;
    bool inside = in_phase(h, phase, core);
    h.step(p.uniform(1, 4));
    p.sensors[core].force_count = 45;
    if (inside) ++hits[phase];
    h.wait_until(idle, 20000, "transition end");
    h.step(30);
  }
  std::string line;
  for (int k = 0; k < kPhases; ++k) {
    line += std::string(k ? ", " : "") + names[k] + " " + std::to_string(hits[k]);
    if (hits[k] < 3) h.fail("only %d trips forced during %s", hits[k], names[k]);
  }
  h.info("trips forced inside transitions: %s", line.c_str());
  p.set_fault_all(SensorFault::kNone);
  quiesce_and_check_counts(h, checker);
  checker.report(18 * 16 / n);
}
#endif

// ============================================================================
// Throttle merge
// ============================================================================
// Droop trips, hot trips, the cap throttle and, in the default build, the
// peak-current throttle overlap on every core while the harness's checker
// compares throttle_o in every cycle and CAUSE at every THROTTLE_STATUS read
// with the merged target. CAP_STATUS is read once an interval, after the
// current update and the run window, and gives the checker both package
// sources. Every ten intervals the limit group changes between one that
// holds the budget at MF with SHORT_LIMIT at zero, so every run raises the
// cap level, and one that leaves the budget at BUDGET_MAX, so every run
// lowers it, with PEAK_CURRENT at zero or at the top of its range.
MVP_TEST(throttle_merge) {
  constexpr uint64_t kInterval       = RefModel::kIntervalCycles;
  constexpr int      kStages         = 8;
  constexpr uint64_t kStageIntervals = 10;
  constexpr uint64_t kCommitPhase    = 100;
  constexpr uint64_t kCapRead        = 566;
  constexpr unsigned kCurrentLevel   = 3;
  constexpr unsigned kHotLevel       = 5;
  constexpr int      kQuietCount     = 44;
  constexpr int      kLevelOneCount  = 34;
  constexpr int      kLevelTwoCount  = 28;
  constexpr double   kHotCelsius     = 106.0;
  constexpr double   kCoolCelsius    = 60.0;
  Plants&            p       = h.plants();
  const int          n       = h.build().num_cores;
  const bool         current = h.build().current_limit_en;
  ThrottleChecker&   checker = h.throttle_checker();

  struct Stage {
    bool cap_up;
    bool current_on;
  };
  const Stage kPattern[4] = {{true, true}, {false, false}, {true, false}, {false, true}};
  auto limit_words = [&](const Stage& stage) {
    std::array<uint32_t, MVP_LIMIT_WORDS> words = {
        MVP_LIM_SHORT_LIMIT_RESET,  MVP_LIM_LONG_LIMIT_RESET,  MVP_LIM_THERMAL_LIMIT_RESET,
        MVP_LIM_PEAK_CURRENT_RESET, MVP_LIM_CURRENT_HYST_RESET, MVP_LIM_BUDGET_MAX_RESET,
        MVP_LIM_SHORT_GAIN_RESET,   MVP_LIM_LONG_GAIN_RESET,   MVP_LIM_THERMAL_GAIN_RESET,
        MVP_LIM_SHORT_MARGIN_RESET, MVP_LIM_LONG_MARGIN_RESET, MVP_LIM_THERMAL_MARGIN_RESET};
    // The thermal limit stays above every forced temperature, so the thermal
    // loop never pulls the budget below BUDGET_MAX
    words[MVP_LIM_THERMAL_LIMIT] = 0xBE;
    words[MVP_LIM_CURRENT_HYST]  = 0;
    words[MVP_LIM_PEAK_CURRENT]  = stage.current_on ? 0 : MVP_LIM_POWER_MASK;
    if (stage.cap_up) {
      words[MVP_LIM_SHORT_LIMIT] = 0;
      words[MVP_LIM_BUDGET_MAX]  = 0;
    } else {
      words[MVP_LIM_SHORT_LIMIT] = MVP_LIM_POWER_MASK;
      words[MVP_LIM_LONG_LIMIT]  = MVP_LIM_POWER_MASK;
    }
    return words;
  };

  // Set-up writes
  std::deque<std::pair<uint32_t, uint32_t>> writes;
  unsigned dwell = p.uniform(8, 30);
  auto throttle_cfg = [&](unsigned value) {
    return MVP_FIELD_PUT(MVP_THROTTLE_CFG_DWELL, value) | MVP_FIELD_PUT(MVP_THROTTLE_CFG_CURRENT_LEVEL, kCurrentLevel);
  };
  writes.push_back({MVP_PERIOD, 0});
  writes.push_back({kRegThrottleCfg, throttle_cfg(dwell)});
  writes.push_back({MVP_THERMAL_CFG, (MVP_THERMAL_CFG_RESET & ~MVP_THERMAL_CFG_HOT_THROTTLE_MASK) |
                                         MVP_FIELD_PUT(MVP_THERMAL_CFG_HOT_THROTTLE, kHotLevel)});
  std::vector<unsigned> droop_level(n);
  for (int c = 0; c < n; ++c) {
    droop_level[c] = p.uniform(1, 7);
    writes.push_back({core_reg(c, kDroopCal), droop_cal(0, 0, p.uniform(0, 12))});
    writes.push_back({core_reg(c, kDroopCfg), droop_cfg(36, 32, 2, droop_level[c], true, true)});
    writes.push_back({core_reg(c, kCoreReq), core_req(24, 8, 1)});
  }

  // Sensors forced, thermal codes every 13 cycles so a hot trip follows a
  // step within a few hundred cycles
  std::vector<int> burst(n, 0), quiet(n, 0), burst_count(n, kQuietCount), thermal_wait(n, 0);
  for (int c = 0; c < n; ++c) {
    p.sensors[c].fault       = SensorFault::kForce;
    p.sensors[c].force_count = kQuietCount;
    p.thermals[c].period     = 13;
    p.thermals[c].forced     = true;
    p.thermals[c].forced_celsius = c % 2 ? kHotCelsius : kCoolCelsius;
    quiet[c]        = p.uniform(10, 400);
    thermal_wait[c] = p.uniform(1500, 6000);
  }

  // CAP_STATUS against the cap throttle rule: up by one in a run with the
  // budget at MF and the held SHORT_AVG above SHORT_LIMIT, down by one in a
  // run with the budget above MF
  std::map<uint64_t, Stage>    adopted;      // by adopting boundary
  std::map<uint64_t, uint32_t> short_avg;    // by interval, value from cycle 561
  std::map<uint64_t, unsigned> cap_level;    // by interval, read after its run
  int                          plan = -1;    // level after the last run, from the first read
  uint64_t                     planned_to = 0;
  int                          plan_checks = 0;
  h.add_apb_observer([&](Harness& hh, const ApbTransfer& t) {
    if (hh.in_reset() || t.result.slverr) return;
    uint32_t addr = t.addr & 0xFFFu;
    if (t.write && addr == MVP_COMMIT && (t.data & MVP_COMMIT_LIMITS_MASK)) {
      uint64_t boundary = (t.cycle / kInterval + 1) * kInterval;
      adopted[boundary] = kPattern[adopted.size() % 4];
    }
    if (t.write) return;
    uint64_t read     = t.cycle - 1;
    uint64_t interval = read / kInterval;
    if (addr == MVP_SHORT_AVG) short_avg[interval] = t.data & MVP_POWER_MASK;
    if (addr != MVP_CAP_STATUS) return;
    unsigned level = MVP_FIELD_GET(t.data, MVP_CAP_STATUS_CAP_LEVEL);
    cap_level[interval] = level;
    if (adopted.empty() || interval * kInterval < adopted.begin()->first) {
      plan       = static_cast<int>(level);
      planned_to = interval;
      return;
    }
    for (uint64_t k = planned_to + 1; k <= interval && plan >= 0; ++k) {
      Stage stage = adopted.begin()->second;
      for (const auto& [boundary, mode] : adopted) {
        if (boundary <= k * kInterval) stage = mode;
      }
      auto held = short_avg.find(k - 1);
      if (held == short_avg.end()) {
        plan = -1;
        break;
      }
      if (stage.cap_up) {
        if (held->second > 0) plan = std::min(7, plan + 1);
      } else {
        plan = std::max(0, plan - 1);
      }
    }
    planned_to = interval;
    if (plan < 0) return;
    ++plan_checks;
    if (level != static_cast<unsigned>(plan))
      hh.fail("CAP_STATUS.CAP_LEVEL %u after the run of interval %llu, %d by the cap throttle rule", level,
              static_cast<unsigned long long>(interval), plan);
  });

  // Cycle loop: CAP_STATUS and SHORT_AVG once an interval, the set-up and
  // limit writes, and THROTTLE_STATUS of a random core in the other cycles
  const uint64_t last_interval = 1 + kStages * kStageIntervals + 2;
  uint64_t       cap_read      = UINT64_MAX;
  uint64_t       avg_read      = UINT64_MAX;
  int            stage         = 0;
  for (;;) {
    uint64_t now      = h.cycles_since_reset();
    uint64_t interval = now / kInterval;
    uint64_t phase    = now % kInterval;
    if (interval > last_interval) break;

    if (phase == kCommitPhase && stage < kStages && interval == 1 + stage * kStageIntervals) {
      auto words = limit_words(kPattern[stage % 4]);
      for (unsigned w = 0; w < MVP_LIMIT_WORDS; ++w) writes.push_back({MVP_LIMIT_SHADOW(w), words[w]});
      writes.push_back({MVP_COMMIT, MVP_COMMIT_LIMITS_MASK});
      if (stage == kStages / 2) {
        dwell = p.uniform(0, 30);
        writes.push_back({kRegThrottleCfg, throttle_cfg(dwell)});
      }
      ++stage;
    }

    if (!h.apb_busy()) {
      if (phase >= kCapRead && cap_read != interval) {
        h.apb_begin(false, MVP_CAP_STATUS, 0);
        cap_read = interval;
      } else if (phase >= kCapRead && avg_read != interval) {
        h.apb_begin(false, MVP_SHORT_AVG, 0);
        avg_read = interval;
      } else if (!writes.empty() && phase + 4 < kCapRead) {
        h.apb_begin(true, writes.front().first, writes.front().second);
        writes.pop_front();
      } else if (p.uniform(0, 1)) {
        h.apb_begin(false, core_reg(p.uniform(0, n - 1), kThrottleStatus), 0);
      }
    }

    // Droop bursts of one or two levels, hot and cool steps
    for (int c = 0; c < n; ++c) {
      if (burst[c] > 0) {
        --burst[c];
      } else if (quiet[c] > 0) {
        --quiet[c];
        burst_count[c] = kQuietCount;
      } else {
        burst[c]       = p.uniform(1, 30);
        quiet[c]       = p.uniform(10, 400);
        burst_count[c] = p.uniform(0, 2) ? kLevelTwoCount : kLevelOneCount;
      }
      p.sensors[c].force_count = burst_count[c];
      if (--thermal_wait[c] <= 0) {
        thermal_wait[c] = p.uniform(1500, 6000);
        ThermalSensor& sensor = p.thermals[c];
        sensor.forced_celsius = sensor.forced_celsius == kHotCelsius ? kCoolCelsius : kHotCelsius;
      }
    }
    h.step();
  }
  while (h.apb_busy()) h.step();
  checker.settle();

  // Figures
  const ThrottleFigures& f = checker.throttle();
  const auto&            cause = f.cause_cycles;
  h.info("throttle merge: DWELL %u at the end, exact in %llu core-cycles (bounded %llu), two sources or more in "
         "%llu, three in %llu, four in %llu; expected cause none/droop/current/thermal/cap in %llu/%llu/%llu/%llu/%llu; "
         "dwell holds %llu, falls %llu",
         dwell, static_cast<unsigned long long>(f.exact), static_cast<unsigned long long>(f.bounded),
         static_cast<unsigned long long>(f.overlap2), static_cast<unsigned long long>(f.overlap3),
         static_cast<unsigned long long>(f.overlap4), static_cast<unsigned long long>(cause[0]),
         static_cast<unsigned long long>(cause[1]), static_cast<unsigned long long>(cause[2]),
         static_cast<unsigned long long>(cause[3]), static_cast<unsigned long long>(cause[4]),
         static_cast<unsigned long long>(f.held_back), static_cast<unsigned long long>(f.falls));
  h.info("throttle merge: %llu THROTTLE_STATUS reads, cause predicted in %llu; %llu cap level changes, each in "
         "its exact cycle, at boundary + %d to + %d; %d CAP_LEVEL reads against the cap throttle rule",
         static_cast<unsigned long long>(f.reads), static_cast<unsigned long long>(f.causes_predicted),
         static_cast<unsigned long long>(f.cap_changes), f.cap_changes ? f.change_first : 0,
         f.cap_changes ? f.change_last : 0,
         plan_checks);

  // The run must have reached what it is for
  const uint64_t scale = static_cast<uint64_t>(n);
  if (f.bounded != 0)
    h.fail("throttle_o compared only against the droop bound in %llu core-cycles",
           static_cast<unsigned long long>(f.bounded));
  if (f.cap_changes < 6 * static_cast<uint64_t>(kStages))
    h.fail("%llu cap level changes placed, the limit stages make %d", static_cast<unsigned long long>(f.cap_changes),
           7 * kStages);
  if (plan_checks < kStages * static_cast<int>(kStageIntervals))
    h.fail("%d CAP_LEVEL reads checked against the cap throttle rule", plan_checks);
  for (unsigned k = 1; k <= 4; ++k) {
    if (k == ThrottleArbiter::kCurrent && !current) {
      if (cause[k] != 0) h.fail("current expected as the cause without the current limit");
      continue;
    }
    if (cause[k] < 500 * scale) h.fail("cause %u expected in only %llu core-cycles", k, static_cast<unsigned long long>(cause[k]));
  }
  if (f.overlap3 < 200 * scale) h.fail("three sources together in only %llu core-cycles", static_cast<unsigned long long>(f.overlap3));
  if (current && f.overlap4 < 100 * scale)
    h.fail("four sources together in only %llu core-cycles", static_cast<unsigned long long>(f.overlap4));
  if (f.held_back < 20 * scale || f.falls < 20 * scale)
    h.fail("dwell holds %llu and falls %llu, too few", static_cast<unsigned long long>(f.held_back),
           static_cast<unsigned long long>(f.falls));
  if (f.causes_predicted < 2000) h.fail("CAUSE predicted at only %llu reads", static_cast<unsigned long long>(f.causes_predicted));
}

}  // namespace
