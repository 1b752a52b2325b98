// ============================================================================
// tests_counters.cpp : counter ends reached through testbench deposits
// ============================================================================
#include <algorithm>
#include <array>
#include <cinttypes>
#include <cstdint>
#include <cstdlib>
#include <functional>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "Vmvp_pcu.h"
#include "harness.h"
#include "plants.h"
#include "ref_model.h"
#include "verilated.h"
#include "verilated_syms.h"

namespace {

// ============================================================================
// Constants
// ============================================================================
constexpr uint64_t kInterval    = RefModel::kIntervalCycles;
constexpr uint64_t kBootTimeout = 20000;
constexpr uint32_t kCountMax    = 0xFFFFFFFFu;
constexpr uint32_t kPowerMax    = MVP_POWER_MASK;
constexpr uint64_t kUpdateCycle = 560;

constexpr int kQuietCount = 40;

// Throttle sources in the order of THROTTLE_STATUS.CAUSE (1 to 4)
enum Source : int { kDroop = 0, kCurrent = 1, kThermal = 2, kCap = 3 };
constexpr int         kSources                = 4;
constexpr uint32_t    kResidencyRegs[kSources] = {MVP_RES_DROOP, MVP_RES_CURRENT, MVP_RES_THERMAL, MVP_RES_CAP};
const char* const     kSourceNames[kSources]   = {"RES_DROOP", "RES_CURRENT", "RES_THERMAL", "RES_CAP"};
const char* const     kSourceLabels[kSources]  = {"droop", "current", "thermal", "cap"};

uint32_t core_addr(int core, uint32_t offset) { return MVP_CORE_REG(core, offset); }

uint32_t saturate(uint64_t value) { return static_cast<uint32_t>(std::min<uint64_t>(value, kCountMax)); }

// ============================================================================
// Counters in the Verilated model
// ============================================================================
// deposit.vlt marks the counters public_flat_rw, so Verilator lists each one
// in the scope table of its instance. A value written there between two
// edges is the register's value in the cycle that follows.
struct ModelVar {
  std::string      scope;
  VerilatedVar*    var = nullptr;
  std::vector<int> indices;  // generate indices in the scope name, outermost first
};

std::vector<ModelVar> find_vars(Harness& h, const char* name) {
  std::vector<ModelVar>        found;
  const VerilatedScopeNameMap* scopes = h.dut().contextp()->scopeNameMap();
  if (!scopes) return found;
  for (const auto& entry : *scopes) {
    VerilatedVarNameMap* vars = entry.second->varsp();
    if (!vars) continue;
    auto it = vars->find(name);
    if (it == vars->end()) continue;
    ModelVar item;
    item.scope = entry.first;
    item.var   = &it->second;
    for (size_t open = item.scope.find('['); open != std::string::npos; open = item.scope.find('[', open + 1))
      item.indices.push_back(std::atoi(item.scope.c_str() + open + 1));
    found.push_back(item);
  }
  return found;
}

bool var_usable(Harness& h, const ModelVar& item, uint32_t bits) {
  VerilatedVarType type = item.var->vltype();
  bool typed = (bits == 32 && type == VLVT_UINT32) || (bits == 64 && type == VLVT_UINT64);
  if (!typed || item.var->entBits() != bits || item.var->udims() != 0) {
    h.fail("deposit: %s in %s is %u bits of type %d, expected %u packed bits", item.var->name(),
           item.scope.c_str(), item.var->entBits(), static_cast<int>(type), bits);
    return false;
  }
  return true;
}

void var_write(const ModelVar& item, uint64_t value) {
  if (item.var->vltype() == VLVT_UINT32) {
    *static_cast<uint32_t*>(item.var->datap()) = static_cast<uint32_t>(value);
  } else {
    *static_cast<uint64_t*>(item.var->datap()) = value;
  }
}

// ============================================================================
// Bench: placed accesses and the common set-up
// ============================================================================
class Bench {
 public:
  explicit Bench(Harness& harness) : h(harness) {}

  Harness& h;

  int      cores() const { return h.build().num_cores; }
  uint64_t now() const { return h.cycles_since_reset(); }
  uint64_t phase() const { return now() % kInterval; }

  void step_to(uint64_t cycle) {
    if (now() > cycle) {
      h.fail("test placement: cycle %llu already passed (now %llu)", static_cast<unsigned long long>(cycle),
             static_cast<unsigned long long>(now()));
      return;
    }
    while (now() < cycle) h.step();
  }

  // Next cycle at the given phase of an interval, at least `margin` ahead
  uint64_t next_phase(uint64_t target, uint64_t margin = 2) {
    uint64_t cycle = now() - phase() + target;
    while (cycle < now() + margin) cycle += kInterval;
    return cycle;
  }

  // A read begun now; `first` is its first access cycle, whose value it returns
  ApbResult read(uint32_t addr, uint64_t& first) {
    first = now() + 1;
    return h.read(addr);
  }
  ApbResult read_at(uint64_t first, uint32_t addr) {
    step_to(first - 1);
    return h.read(addr);
  }
  // A write whose access cycle is `access`
  ApbResult write_at(uint64_t access, uint32_t addr, uint32_t data) {
    step_to(access - 1);
    return h.write(addr, data);
  }
  void write(uint32_t addr, uint32_t data) {
    ApbResult result = h.write(addr, data);
    if (result.slverr) h.fail("write 0x%03x data 0x%08x refused", addr, data);
  }

  bool wait_boot() {
    return h.wait_until([](Harness& hh) { return hh.boot_done(); }, kBootTimeout, "boot handshakes");
  }

  // PERIOD written away from an interval start, so the boundary it sets is clear
  void one_interval_periods() {
    step_to(next_phase(100));
    write(MVP_PERIOD, 0);
  }

  // Limit group written and committed; returns the adopting boundary, which
  // with PERIOD_M1 zero is the next interval start
  uint64_t commit_limits(const std::array<uint32_t, MVP_LIMIT_WORDS>& words) {
    step_to(next_phase(100));
    for (unsigned w = 0; w < MVP_LIMIT_WORDS; ++w) write(MVP_LIMIT_SHADOW(w), words[w]);
    write(MVP_COMMIT, MVP_COMMIT_LIMITS_MASK);
    return now() - phase() + kInterval;
  }
};

// Limit group at reset with the power limits, the peak current and the budget
// opened, so neither the capping loop nor the current throttle acts
std::array<uint32_t, MVP_LIMIT_WORDS> open_limits() {
  return {MVP_LIM_POWER_MASK,         MVP_LIM_POWER_MASK,         MVP_LIM_THERMAL_LIMIT_RESET,
          MVP_LIM_POWER_MASK,         0,                          MVP_LIM_POWER_MASK,
          MVP_LIM_SHORT_GAIN_RESET,   MVP_LIM_LONG_GAIN_RESET,    MVP_LIM_THERMAL_GAIN_RESET,
          MVP_LIM_SHORT_MARGIN_RESET, MVP_LIM_LONG_MARGIN_RESET,  MVP_LIM_THERMAL_MARGIN_RESET};
}

// Cores checked in each test: two with deposits and one counting from zero.
// A two-core build has no third core, so both of its cores take deposits
// and counting from zero is left to the reads after each clear.
struct CheckedCores {
  int first  = 0;
  int last   = 0;
  int plain  = -1;
  std::vector<int> all() const {
    if (plain < 0) return {first, last};
    return {first, last, plain};
  }
};

CheckedCores checked_cores(Harness& h) {
  const int    cores = h.build().num_cores;
  CheckedCores picked;
  picked.first = 0;
  picked.last  = cores - 1;
  if (cores >= 3) {
    picked.plain = 1;
  } else {
    h.info("%d cores: no core without a deposit, counting from zero is checked after the clears", cores);
  }
  return picked;
}

}  // namespace

// ============================================================================
// DROOP_COUNT1 and DROOP_COUNT2 past 2^32 - 1
// ============================================================================
// Level one at 35 and level two at 33 with no hysteresis and RELEASE 0, so
// the state of each level after a clean sample is exactly "count below the
// level". Each onset lands at the end of sample+2 and shows from sample+3.
namespace {

constexpr unsigned kLevel1 = 35;
constexpr unsigned kLevel2 = 33;

class DroopCounts {
 public:
  explicit DroopCounts(int cores) : state_(cores, {false, false}), onsets_(cores), history_(cores) {}

  // Feeds one sample of one core
  void sample(int core, uint64_t cycle, unsigned count) {
    std::array<bool, 2> trip = {count < kLevel1, count < kLevel2};
    for (int level = 0; level < 2; ++level) {
      if (trip[level] && !state_[core][level]) onsets_[core][level].push_back(cycle + 2);
      state_[core][level] = trip[level];
    }
    history_[core][cycle] = trip[0] || trip[1];
  }

  // stretch_o expected in a cycle, from the sample three cycles before
  int stretch(int core, uint64_t cycle) const {
    if (cycle < 3) return -1;
    auto it = history_[core].find(cycle - 3);
    return it == history_[core].end() ? -1 : it->second;
  }

  // Onsets counted in cycles from..through
  uint64_t counted(int core, int level, uint64_t from, uint64_t through) const {
    uint64_t total = 0;
    for (uint64_t x : onsets_[core][level]) total += x >= from && x <= through;
    return total;
  }
  uint64_t total(int core, int level) const { return onsets_[core][level].size(); }

 private:
  std::vector<std::array<bool, 2>>                   state_;
  std::vector<std::array<std::vector<uint64_t>, 2>>  onsets_;
  std::vector<std::map<uint64_t, bool>>              history_;
};

// Start of a counter's count: a value and the first cycle whose increment
// adds to it (the deposit's cycle, or the cycle after a clear's access)
struct CountBase {
  uint64_t value = 0;
  uint64_t from  = 0;
};

}  // namespace

MVP_TEST(counters_droop_saturate) {
  Bench              b(h);
  Plants&            p     = h.plants();
  const int          n     = b.cores();
  const CheckedCores cores = checked_cores(h);
  constexpr uint64_t kBurst = 400;
  h.set_watchdog(60000);

  // Sensor script: quiet outside the bursts, codes of 30, 34 and 40 at random
  // on the checked cores inside them
  DroopCounts          model(n);
  std::vector<bool>    scripted(n, false);
  uint64_t             burst_end = 0;
  std::mt19937_64&     rng       = h.rng();
  auto drive = [&](Harness& hh) {
    uint64_t sample = hh.cycles_since_reset();
    for (int c = 0; c < n; ++c) {
      int count = kQuietCount;
      if (scripted[c] && sample < burst_end) count = std::array<int, 3>{30, 34, 40}[rng() % 3];
      p.sensors[c].fault       = SensorFault::kForce;
      p.sensors[c].force_count = count;
    }
  };
  h.add_checker(drive);
  drive(h);

  // Samples into the model, stretch_o against it
  uint64_t stretch_checked = 0;
  h.add_checker([&](Harness& hh) {
    if (hh.in_reset() || hh.cycles_since_reset() == 0) return;
    uint64_t cycle = hh.cycles_since_reset();
    for (int c : cores.all()) {
      model.sample(c, cycle - 1, static_cast<unsigned>(__builtin_popcountll(hh.droop_code(c))));
      int expected = model.stretch(c, cycle);
      if (expected < 0) continue;
      ++stretch_checked;
      if (hh.stretch(c) != (expected != 0))
        hh.fail("core %d stretch_o %d in cycle %llu, expected %d", c, hh.stretch(c),
                static_cast<unsigned long long>(cycle), expected);
    }
  });

  if (!b.wait_boot()) return;
  const uint32_t config = MVP_FIELD_PUT(MVP_DROOP_CFG_LEVEL1, kLevel1) | MVP_FIELD_PUT(MVP_DROOP_CFG_LEVEL2, kLevel2) |
                          MVP_FIELD_PUT(MVP_DROOP_CFG_THROTTLE, 2u) | MVP_DROOP_CFG_L1_EN_MASK |
                          MVP_DROOP_CFG_L2_EN_MASK;
  for (int c : cores.all()) {
    b.write(core_addr(c, MVP_DROOP_CAL), 0);
    b.write(core_addr(c, MVP_DROOP_CFG), config);
  }
  h.step(20);

  // --------------------------------------------------------------------------
  // Deposits
  // --------------------------------------------------------------------------
  std::vector<ModelVar> vars = find_vars(h, "droop_count_q");
  std::vector<ModelVar*> by_core(n, nullptr);
  for (auto& item : vars) {
    if (!item.indices.empty() && item.indices.front() >= 0 && item.indices.front() < n)
      by_core[item.indices.front()] = &item;
  }
  if (vars.size() != static_cast<size_t>(n) ||
      std::find(by_core.begin(), by_core.end(), nullptr) != by_core.end()) {
    h.fail("deposit: %zu droop_count_q registers found for %d cores; deposit.vlt must be in the build",
           vars.size(), n);
    return;
  }
  for (int c : cores.all()) {
    if (!var_usable(h, *by_core[c], 64)) return;
  }

  // Headroom of each deposited counter below 2^32 - 1
  std::map<std::pair<int, int>, uint32_t> headroom = {
      {{cores.first, 0}, 24}, {{cores.first, 1}, 17}, {{cores.last, 0}, 13}, {{cores.last, 1}, 29}};
  std::map<std::pair<int, int>, CountBase> base;
  for (int c : cores.all()) {
    for (int level = 0; level < 2; ++level) base[{c, level}] = CountBase{};
  }
  const uint64_t deposit_cycle = b.now();
  for (int c : {cores.first, cores.last}) {
    uint64_t level1 = kCountMax - headroom[{c, 0}];
    uint64_t level2 = kCountMax - headroom[{c, 1}];
    var_write(*by_core[c], level2 << 32 | level1);
    base[{c, 0}] = CountBase{level1, deposit_cycle};
    base[{c, 1}] = CountBase{level2, deposit_cycle};
  }

  // Every read against the onsets since its base
  const uint32_t count_regs[2] = {MVP_DROOP_COUNT1, MVP_DROOP_COUNT2};
  uint64_t reads = 0, below_max = 0, at_max = 0;
  auto check = [&](int c, int level, const char* when) {
    uint64_t  first;
    ApbResult result = b.read(core_addr(c, count_regs[level]), first);
    const CountBase& from = base[{c, level}];
    uint32_t  expected = saturate(from.value + model.counted(c, level, from.from, first - 1));
    ++reads;
    if (from.value != 0) {
      below_max += result.data < kCountMax;
      at_max += result.data == kCountMax;
    }
    if (result.slverr || result.data != expected)
      h.fail("core %d DROOP_COUNT%d %s, read in cycle %llu: 0x%08x (pslverr %d), expected 0x%08x", c, level + 1,
             when, static_cast<unsigned long long>(first), result.data, result.slverr, expected);
    return result.data;
  };

  // Each deposit shows at once, and the core without one still counts from zero
  for (int c : cores.all()) {
    for (int level = 0; level < 2; ++level) check(c, level, "right after the deposit");
  }

  // --------------------------------------------------------------------------
  // Onsets through the end of the count
  // --------------------------------------------------------------------------
  std::fill(scripted.begin(), scripted.end(), false);
  for (int c : cores.all()) scripted[c] = true;
  burst_end = b.now() + 1 + kBurst;
  std::vector<std::pair<int, int>> order;
  for (int c : cores.all()) {
    for (int level = 0; level < 2; ++level) order.push_back({c, level});
  }
  auto check_in_turn = [&](size_t i, const char* when) {
    auto [c, level] = order[i % order.size()];
    check(c, level, when);
  };
  for (size_t i = 0; b.now() + 20 < burst_end; ++i) check_in_turn(i, "in the burst");
  b.step_to(burst_end + 8);
  for (auto [c, level] : order) check(c, level, "after the burst");
  for (int c : {cores.first, cores.last}) {
    for (int level = 0; level < 2; ++level) {
      int64_t past = static_cast<int64_t>(model.counted(c, level, deposit_cycle, b.now())) - headroom[{c, level}];
      h.info("core %d DROOP_COUNT%d: %lld onsets past 2^32 - 1", c, level + 1, static_cast<long long>(past));
      if (past < 10) h.fail("core %d DROOP_COUNT%d: only %lld onsets past the end", c, level + 1,
                            static_cast<long long>(past));
    }
  }

  // --------------------------------------------------------------------------
  // Clear from 2^32 - 1 in the middle of a burst
  // --------------------------------------------------------------------------
  burst_end = b.now() + 1 + 200;
  const uint64_t clear_access = b.now() + 60;
  for (size_t i = 0; b.now() + 3 < clear_access; ++i) check_in_turn(i, "before the clear");
  ApbResult clear = b.write_at(clear_access, MVP_COUNTER_CLEAR, MVP_COUNTER_CLEAR_DROOP_COUNTS);
  if (clear.slverr) h.fail("COUNTER_CLEAR refused");
  for (auto& entry : base) entry.second = CountBase{0, clear_access + 1};
  for (size_t i = 0; b.now() + 8 < burst_end; ++i) check_in_turn(i, "after the clear");
  b.step_to(burst_end + 8);
  for (auto [c, level] : order) check(c, level, "after the last burst");

  if (cores.plain >= 0) {
    h.info("%llu DROOP_COUNT reads, deposited counters read %llu times below and %llu times at 2^32 - 1; "
           "onsets of core %d %llu and %llu, stretch_o checked %llu times",
           static_cast<unsigned long long>(reads), static_cast<unsigned long long>(below_max),
           static_cast<unsigned long long>(at_max), cores.plain,
           static_cast<unsigned long long>(model.total(cores.plain, 0)),
           static_cast<unsigned long long>(model.total(cores.plain, 1)),
           static_cast<unsigned long long>(stretch_checked));
  } else {
    h.info("%llu DROOP_COUNT reads, deposited counters read %llu times below and %llu times at 2^32 - 1; "
           "stretch_o checked %llu times",
           static_cast<unsigned long long>(reads), static_cast<unsigned long long>(below_max),
           static_cast<unsigned long long>(at_max), static_cast<unsigned long long>(stretch_checked));
  }
  if (below_max < 8 || at_max < 8)
    h.fail("deposited counters read %llu times below and %llu times at 2^32 - 1, expected 8 of each",
           static_cast<unsigned long long>(below_max), static_cast<unsigned long long>(at_max));
}

// ============================================================================
// Residency counters past 2^32 - 1
// ============================================================================
// Each source in turn is made the only active one on the checked cores and
// held steady, so the counter of that source adds one in every cycle from
// the first cycle the source shows at the ports: stretch_o for droop, a
// non-zero throttle_o for the others. Droop is given level one alone, which
// throttles nothing.
MVP_TEST(counters_residency_saturate) {
  Bench              b(h);
  Plants&            p     = h.plants();
  const BuildConfig& build = h.build();
  const int          n     = b.cores();
  const CheckedCores cores = checked_cores(h);
  std::mt19937_64&   rng   = h.rng();
  h.set_watchdog(80000);
  auto present = [&](int source) { return build.residency_en && (source != kCurrent || build.current_limit_en); };

  // Sensor codes and temperatures of the checked cores
  std::vector<bool> droop_low(n, false);
  auto drive = [&](Harness&) {
    for (int c = 0; c < n; ++c) {
      p.sensors[c].fault       = SensorFault::kForce;
      p.sensors[c].force_count = droop_low[c] ? 30 : kQuietCount;
    }
  };
  h.add_checker(drive);
  drive(h);
  for (auto& sensor : p.thermals) {
    sensor.forced         = true;
    sensor.forced_celsius = 45.0;
  }

  // Source activity at the ports, per checked core: start is the first
  // cycle it shows while armed, and it must not drop while held
  int                   armed   = -1;
  bool                  holding = false;
  std::vector<int64_t>  start(n, -1);
  auto shows = [&](Harness& hh, int source, int c) {
    return source == kDroop ? hh.stretch(c) : hh.throttle(c) != 0;
  };
  h.add_checker([&](Harness& hh) {
    if (armed < 0 || hh.in_reset()) return;
    for (int c : cores.all()) {
      bool on = shows(hh, armed, c);
      if (start[c] < 0 && on) start[c] = static_cast<int64_t>(hh.cycles_since_reset());
      if (holding && start[c] >= 0 && !on)
        hh.fail("core %d: %s source dropped in cycle %llu", c, kSourceLabels[armed],
                static_cast<unsigned long long>(hh.cycles_since_reset()));
    }
  });

  // --------------------------------------------------------------------------
  // Set-up: quiet sources, one-interval periods, level one on the checked cores
  // --------------------------------------------------------------------------
  if (!b.wait_boot()) return;
  b.one_interval_periods();
  b.write(MVP_THERMAL_CFG, MVP_FIELD_PUT(MVP_THERMAL_CFG_HOT, 100u) | MVP_FIELD_PUT(MVP_THERMAL_CFG_CRITICAL, 0x9Bu) |
                               MVP_FIELD_PUT(MVP_THERMAL_CFG_HOT_THROTTLE, 3u) |
                               MVP_FIELD_PUT(MVP_THERMAL_CFG_HOT_HYST, 2u));
  for (int c : cores.all()) {
    b.write(core_addr(c, MVP_DROOP_CAL), 0);
    b.write(core_addr(c, MVP_DROOP_CFG), MVP_FIELD_PUT(MVP_DROOP_CFG_LEVEL1, 35u) | MVP_DROOP_CFG_L1_EN_MASK);
  }
  uint64_t adopt = b.commit_limits(open_limits());
  b.step_to(adopt + 2 * kInterval + 100);
  for (int c = 0; c < n; ++c) {
    if (h.throttle(c) != 0 || h.stretch(c))
      h.fail("test placement: core %d throttle_o %u stretch_o %d with every source quiet", c, h.throttle(c),
             h.stretch(c));
  }

  // Counters found in the model
  std::map<std::pair<int, int>, ModelVar*> counter;
  std::vector<ModelVar> vars = find_vars(h, "residency_q");
  for (auto& item : vars) {
    if (item.indices.size() >= 2) counter[{item.indices.front(), item.indices.back()}] = &item;
  }
  size_t expected_vars = 0;
  for (int source = 0; source < kSources; ++source) expected_vars += present(source) ? n : 0;
  if (vars.size() != expected_vars || counter.size() != expected_vars) {
    h.fail("deposit: %zu residency_q registers found, expected %zu; deposit.vlt must be in the build", vars.size(),
           expected_vars);
    return;
  }
  h.info("%zu residency counters in the model", vars.size());
  for (auto& entry : counter) {
    if (!var_usable(h, *entry.second, 32)) return;
  }

  // Expected value of a counter: a base, and while its source is armed one
  // more for every cycle from the later of the base's cycle and the start
  std::map<std::pair<int, int>, CountBase> base;
  auto expected_at = [&](int c, int source, uint64_t first) -> uint32_t {
    if (!present(source)) return 0;
    const CountBase& from = base[{c, source}];
    uint64_t value = from.value;
    if (armed == source && start[c] >= 0) {
      uint64_t begin = std::max<uint64_t>(from.from, static_cast<uint64_t>(start[c]));
      if (first > begin) value += first - begin;
    }
    return saturate(value);
  };
  uint64_t reads = 0, below_max = 0, at_max = 0;
  auto check = [&](int c, int source, const char* when) {
    uint64_t  first;
    ApbResult result   = b.read(core_addr(c, kResidencyRegs[source]), first);
    uint32_t  expected = expected_at(c, source, first);
    ++reads;
    if (c != cores.plain && present(source) && base[{c, source}].value != 0) {
      below_max += result.data < kCountMax;
      at_max += result.data == kCountMax;
    }
    if (result.slverr || result.data != expected)
      h.fail("core %d %s %s, read in cycle %llu: 0x%08x (pslverr %d), expected 0x%08x", c, kSourceNames[source], when,
             static_cast<unsigned long long>(first), result.data, result.slverr, expected);
    return result.data;
  };
  auto check_all = [&](const char* when) {
    for (int c : cores.all()) {
      for (int source = 0; source < kSources; ++source) check(c, source, when);
    }
  };

  // Every counter from zero
  b.step_to(b.next_phase(200));
  const uint64_t first_clear = b.now() + 1;
  b.write(MVP_COUNTER_CLEAR, MVP_COUNTER_CLEAR_RESIDENCY);
  for (int c : cores.all()) {
    for (int source = 0; source < kSources; ++source) base[{c, source}] = CountBase{0, first_clear + 1};
  }
  check_all("after the first clear");

  // --------------------------------------------------------------------------
  // One source through the end of the count
  // --------------------------------------------------------------------------
  // Headroom below 2^32 - 1 of the two deposited cores, far enough apart
  // that the reads around each end do not meet
  const std::map<int, uint32_t> headroom = {{cores.first, 300}, {cores.last, 417}};
  auto run_source = [&](int source, const std::function<void()>& enable, const std::function<void()>& disable,
                        uint64_t start_timeout, uint64_t quiet_timeout,
                        const std::function<void()>& while_counting) {
    const char* name = kSourceNames[source];

    // Deposits, read back before the source starts
    for (int c : {cores.first, cores.last}) {
      if (!present(source)) continue;
      uint32_t value = kCountMax - headroom.at(c);
      var_write(*counter[{c, source}], value);
      base[{c, source}] = CountBase{value, b.now()};
    }
    for (int c : cores.all()) check(c, source, "right after the deposit");

    // Source on, and its start at the ports
    std::fill(start.begin(), start.end(), -1);
    armed   = source;
    holding = true;
    enable();
    uint64_t limit = b.now() + start_timeout;
    while (b.now() < limit) {
      bool all = true;
      for (int c : cores.all()) all = all && start[c] >= 0;
      if (all) break;
      h.step();
    }
    for (int c : cores.all()) {
      if (start[c] < 0) {
        h.fail("%s: source not seen on core %d within %llu cycles", name, c,
               static_cast<unsigned long long>(start_timeout));
        armed   = -1;
        holding = false;
        return;
      }
    }

    // Reads every few cycles, back to back around each end
    uint64_t last_end = 0;
    std::vector<uint64_t> ends;
    for (int c : {cores.first, cores.last}) {
      uint64_t end = static_cast<uint64_t>(start[c]) + headroom.at(c);
      ends.push_back(end);
      last_end = std::max(last_end, end);
    }
    if (cores.plain >= 0) {
      h.info("%s: source seen from cycles %lld, %lld and %lld on cores %d, %d and %d", name,
             static_cast<long long>(start[cores.first]), static_cast<long long>(start[cores.last]),
             static_cast<long long>(start[cores.plain]), cores.first, cores.last, cores.plain);
    } else {
      h.info("%s: source seen from cycles %lld and %lld on cores %d and %d", name,
             static_cast<long long>(start[cores.first]), static_cast<long long>(start[cores.last]), cores.first,
             cores.last);
    }
    const uint64_t stop = last_end + 300;
    while (b.now() + 4 < stop) {
      std::vector<int> near;
      for (size_t i = 0; i < ends.size(); ++i) {
        if (b.now() + 10 >= ends[i] && b.now() <= ends[i] + 6) near.push_back(i == 0 ? cores.first : cores.last);
      }
      if (!near.empty()) {
        check(near[rng() % near.size()], source, "near the end");
        continue;
      }
      std::vector<int> all = cores.all();
      check(all[rng() % all.size()], source, "while counting");
      h.step(static_cast<int>(rng() % 12));
    }
    check_all("past the end");
    if (while_counting) while_counting();

    // Source off. The counters then hold a value between their count when
    // it was turned off and their count when it was last seen at the ports.
    std::map<int, uint32_t> lowest;
    for (int c : cores.all()) lowest[c] = expected_at(c, source, b.now());
    holding = false;
    disable();
    bool quiet = h.wait_until(
        [&](Harness& hh) {
          for (int c : cores.all()) {
            if (shows(hh, source, c)) return false;
          }
          return true;
        },
        quiet_timeout, "the source to end at the ports");
    std::map<int, uint32_t> highest;
    for (int c : cores.all()) highest[c] = expected_at(c, source, b.now() + 1);
    armed = -1;
    h.step(8);
    for (int c : cores.all()) {
      uint64_t  first;
      ApbResult held = b.read(core_addr(c, kResidencyRegs[source]), first);
      ++reads;
      if (held.slverr || held.data < lowest[c] || held.data > highest[c])
        h.fail("core %d %s after the source ended: 0x%08x (pslverr %d), expected 0x%08x to 0x%08x", c, name,
               held.data, held.slverr, lowest[c], highest[c]);
      base[{c, source}] = CountBase{held.data, 0};
    }
    if (!quiet) return;
    h.step(100);
    check_all("after the source ended");
  };

  // --------------------------------------------------------------------------
  // Droop, thermal, current and cap in turn
  // --------------------------------------------------------------------------
  run_source(
      kDroop, [&] { for (int c : cores.all()) droop_low[c] = true; },
      [&] { std::fill(droop_low.begin(), droop_low.end(), false); }, 40, 40, nullptr);

  run_source(
      kThermal, [&] { for (int c : cores.all()) p.thermals[c].forced_celsius = 70.0; },
      [&] { for (auto& sensor : p.thermals) sensor.forced_celsius = 45.0; }, 3000, 3000, nullptr);

  if (build.current_limit_en) {
    run_source(
        kCurrent,
        [&] {
          auto words = open_limits();
          words[MVP_LIM_PEAK_CURRENT] = 0;
          b.commit_limits(words);
        },
        [&] { b.commit_limits(open_limits()); }, 3 * kInterval, 4 * kInterval, nullptr);
  } else {
    check_all("in the build without the current limit");
  }

  uint32_t short_avg = h.read(MVP_SHORT_AVG).data & MVP_POWER_MASK;
  if (short_avg == 0) h.fail("test placement: SHORT_AVG is zero, so a SHORT_LIMIT of zero cannot raise the cap level");
  run_source(
      kCap,
      [&] {
        auto words = open_limits();
        words[MVP_LIM_SHORT_LIMIT] = 0;
        words[MVP_LIM_BUDGET_MAX]  = 0;
        b.commit_limits(words);
      },
      [&] { b.commit_limits(open_limits()); }, 4 * kInterval, 12 * kInterval,
      [&] {
        // Clear while the cap source counts on every checked core, with the
        // deposited counters at 2^32 - 1
        uint64_t access = b.now() + 2;
        if (b.write_at(access, MVP_COUNTER_CLEAR, MVP_COUNTER_CLEAR_RESIDENCY).slverr) h.fail("COUNTER_CLEAR refused");
        for (int c : cores.all()) {
          for (int source = 0; source < kSources; ++source) base[{c, source}] = CountBase{0, access + 1};
        }
        for (int round = 0; round < 4; ++round) check_all("after a clear from 2^32 - 1");
      });

  h.info("%llu RES reads, deposited counters read %llu times below and %llu times at 2^32 - 1",
         static_cast<unsigned long long>(reads), static_cast<unsigned long long>(below_max),
         static_cast<unsigned long long>(at_max));
  if (build.residency_en && (below_max < 12 || at_max < 12))
    h.fail("deposited counters read %llu times below and %llu times at 2^32 - 1, expected 12 of each",
           static_cast<unsigned long long>(below_max), static_cast<unsigned long long>(at_max));
}

// ============================================================================
// Energy counter: carries and the wrap at 2^64
// ============================================================================
// Leakage is driven to saturation on every core, so PKG_POWER is 2^20 - 1 in
// every interval. Each case deposits the counter at cycle 100 of an interval
// and reads ENERGY_LO and ENERGY_HI after the update of cycle 560.
MVP_TEST(counters_energy_wrap) {
  Bench b(h);
  h.set_watchdog(40 * kInterval);
  for (auto& sensor : h.plants().thermals) {
    sensor.forced         = true;
    sensor.forced_celsius = 50.0;
  }
  if (!b.wait_boot()) return;

  // With per-core rails PKG_POWER is the rail voltage times the package
  // current, so the rail is raised above 1 V first, where the saturated
  // current gives saturated power
  if (h.build().core_rail_en) {
    for (int c = 0; c < h.build().num_cores; ++c)
      b.write(MVP_CORE_REG(c, MVP_CORE_REQ), MVP_FIELD_PUT(MVP_CORE_REQ_RATIO, 63u) |
                                                 MVP_FIELD_PUT(MVP_CORE_REQ_FLOOR, 8u) |
                                                 MVP_FIELD_PUT(MVP_CORE_REQ_WEIGHT, 1u));
    h.wait_until([](Harness& hh) { return hh.plants().regulator.present >= 200 && !hh.rail_req(); }, 40000,
                 "the rail above 1 V");
  }
  b.write(MVP_LEAK_REF, MVP_FIELD_PUT(MVP_LEAK_REF_T0, 0x41u) | MVP_FIELD_PUT(MVP_LEAK_REF_V0, 0u));
  b.write(MVP_LEAK_COEF, MVP_FIELD_PUT(MVP_LEAK_COEF_COEF_T, 0u) | MVP_FIELD_PUT(MVP_LEAK_COEF_COEF_V, 0x7FFFu));
  b.step_to(b.now() - b.phase() + 2 * kInterval);

  std::vector<ModelVar> vars = find_vars(h, "energy_q");
  if (vars.size() != 1) {
    h.fail("deposit: %zu energy_q registers found, expected 1; deposit.vlt must be in the build", vars.size());
    return;
  }
  const ModelVar& energy = vars.front();
  if (!var_usable(h, energy, 64)) return;

  // The window monitor asserts that the counter holds between updates
  // (a_energy_hold), which a deposit breaks by design. Assertions are
  // therefore switched off for the one edge that samples the deposit.
  int masked_edges = 0;
  auto deposit = [&](uint64_t value) {
    var_write(energy, value);
    VerilatedContext* context = h.dut().contextp();
    context->assertOn(false);
    h.step();
    context->assertOn(true);
    ++masked_edges;
  };

  // A pair read whose ENERGY_LO has its first access cycle at `first`
  auto pair_at = [&](uint64_t first) {
    ApbResult low  = b.read_at(first, MVP_ENERGY_LO);
    ApbResult high = h.read(MVP_ENERGY_HI);
    if (low.slverr || high.slverr) h.fail("ENERGY read refused");
    return static_cast<uint64_t>(high.data) << 32 | low.data;
  };
  auto expect = [&](uint64_t got, uint64_t want, const char* what) {
    if (got != want) h.fail("%s: ENERGY 0x%016" PRIx64 ", expected 0x%016" PRIx64, what, got, want);
  };

  // --------------------------------------------------------------------------
  // ENERGY_HI returns the half captured by the last ENERGY_LO read
  // --------------------------------------------------------------------------
  const uint64_t captured = 0x0123456789ABCDEFull;
  const uint64_t later    = 0xFEDCBA9876543210ull;
  b.step_to(b.next_phase(100));
  deposit(captured);
  expect(pair_at(b.now() + 1), captured, "right after the deposit");
  uint32_t low = h.read(MVP_ENERGY_LO).data;
  deposit(later);
  uint32_t high_old   = h.read(MVP_ENERGY_HI).data;
  uint32_t high_again = h.read(MVP_ENERGY_HI).data;
  uint32_t low_new    = h.read(MVP_ENERGY_LO).data;
  uint32_t high_new   = h.read(MVP_ENERGY_HI).data;
  if (low != static_cast<uint32_t>(captured) || high_old != captured >> 32 || high_again != captured >> 32)
    h.fail("capture: ENERGY_LO 0x%08x then ENERGY_HI 0x%08x and 0x%08x across a deposit, expected 0x%08x and 0x%08x",
           low, high_old, high_again, static_cast<uint32_t>(captured), static_cast<uint32_t>(captured >> 32));
  if (low_new != static_cast<uint32_t>(later) || high_new != later >> 32)
    h.fail("capture: pair 0x%08x%08x after the next ENERGY_LO read, expected 0x%016" PRIx64, high_new, low_new,
           later);

  // --------------------------------------------------------------------------
  // Cases across the update
  // --------------------------------------------------------------------------
  struct Case {
    const char* name;
    uint64_t    deposit;
    uint64_t    race;  // first access cycle of an ENERGY_LO read near the update
  };
  const Case cases[] = {
      {"carry into ENERGY_HI", 0x00000005FFF80000ull, 559},
      {"carry into the top high half", 0xFFFFFFFEFFFFFFFFull, 560},
      {"wrap to zero", 0ull - kPowerMax, 561},
      {"wrap past zero", 0ull - 0x10ull, 560},
  };
  uint64_t last = 0;
  int      saturated = 0;
  for (const Case& item : cases) {
    b.step_to(b.next_phase(100));
    deposit(item.deposit);
    expect(pair_at(b.now() + 1), item.deposit, "right after the deposit");
    expect(pair_at(b.now() - b.phase() + 500), item.deposit, "before the update");

    // A pair read whose ENERGY_LO is just before or after the update, and
    // whose ENERGY_HI read follows it
    const uint64_t interval_start = b.now() - b.phase();
    uint64_t       race           = pair_at(interval_start + item.race);

    uint32_t power = b.read_at(std::max(b.now() + 1, interval_start + kUpdateCycle + 1), MVP_PKG_POWER).data &
                     MVP_POWER_MASK;
    uint64_t after = item.deposit + power;
    saturated += power == kPowerMax;
    expect(race, item.race <= kUpdateCycle ? item.deposit : after, item.name);
    last = pair_at(b.now() + 1);
    expect(last, after, item.name);
    h.info("%s: 0x%016" PRIx64 " + PKG_POWER 0x%05x = 0x%016" PRIx64, item.name, item.deposit, power, last);
  }
  if (saturated != static_cast<int>(sizeof(cases) / sizeof(cases[0])))
    h.fail("PKG_POWER at 2^20 - 1 in %d of %zu cases, so the wrap to zero was not exact", saturated,
           sizeof(cases) / sizeof(cases[0]));

  // The interval after the wrap adds from there
  b.step_to(b.next_phase(kUpdateCycle + 4));
  uint32_t power = h.read(MVP_PKG_POWER).data & MVP_POWER_MASK;
  expect(pair_at(b.now() + 1), last + power, "interval after the wrap");
  h.info("%d deposits, assertions off for the edge after each", masked_edges);
}
