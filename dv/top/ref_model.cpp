// ============================================================================
// ref_model.cpp : transaction-level reference model of mvp_pcu
// ============================================================================
#include "ref_model.h"

#include <algorithm>
#include <cassert>
#include <deque>

#include "harness.h"

namespace {

// ============================================================================
// Register map
// ============================================================================

// Global offsets
constexpr uint32_t kRegId           = 0x000;
constexpr uint32_t kRegCtrl         = 0x004;
constexpr uint32_t kRegCommit       = 0x008;
constexpr uint32_t kRegPeriod       = 0x00C;
constexpr uint32_t kRegStatus       = 0x010;
constexpr uint32_t kRegIrqEn        = 0x014;
constexpr uint32_t kRegCounterClear = 0x018;
constexpr uint32_t kRegTime         = 0x01C;
constexpr uint32_t kRegRailStatus   = 0x024;
constexpr uint32_t kRegThrottleCfg  = 0x028;
constexpr uint32_t kRegPkgPower     = 0x080;
constexpr uint32_t kRegPkgCurrent   = 0x084;
constexpr uint32_t kRegMaxTemp      = 0x0A8;
constexpr uint32_t kRegLimitShadow  = 0x100;
constexpr uint32_t kRegLimitActive  = 0x140;
constexpr uint32_t kRegVfShadow     = 0x200;
constexpr uint32_t kRegVfCfgShadow  = 0x240;
constexpr uint32_t kRegVfActive     = 0x280;
constexpr uint32_t kRegVfCfgActive  = 0x2C0;
constexpr uint32_t kRegWeightShadow = 0x300;
constexpr uint32_t kRegWeightActive = 0x380;
constexpr uint32_t kRegCoreBase     = 0x800;
constexpr uint32_t kCoreStride      = 0x080;

// Per-core offsets
constexpr uint32_t kCoreDroopCfg       = 0x00;
constexpr uint32_t kCoreDroopCal       = 0x04;
constexpr uint32_t kCoreReq            = 0x08;
constexpr uint32_t kCoreSensorStatus   = 0x10;
constexpr uint32_t kCoreSensorFlags    = 0x14;
constexpr uint32_t kCoreDvfsStatus     = 0x18;
constexpr uint32_t kCoreThrottleStatus = 0x1C;
constexpr uint32_t kCoreDroopCount1    = 0x20;
constexpr uint32_t kCoreDroopCount2    = 0x24;
constexpr uint32_t kCoreResDroop       = 0x28;
constexpr uint32_t kCoreResCurrent     = 0x2C;
constexpr uint32_t kCoreResThermal     = 0x30;
constexpr uint32_t kCoreResCap         = 0x34;
constexpr uint32_t kCoreLastRo         = 0x50;

// Plain global RW registers: offset, field mask, reset value
struct PlainReg {
  uint32_t offset;
  uint32_t mask;
  uint32_t reset;
};
constexpr PlainReg kPlainRegs[] = {
    {0x00C, 0x000000FFu, 0x00000007u},  // PERIOD
    {0x014, 0x000007FFu, 0x00000000u},  // IRQ_EN
    {0x020, 0xFFFFFFFFu, 0x04002000u},  // DVFS_TIMEOUT
    {0x028, 0x000000FFu, 0x00000010u},  // THROTTLE_CFG
    {0x02C, 0x00073F3Fu, 0x00020830u},  // TELEM_CFG
    {0x030, 0x0007FFFFu, 0x00049B8Cu},  // THERMAL_CFG
    {0x034, 0x000FFFFFu, 0x00000200u},  // LEAK_L0
    {0x038, 0xFFFFFFFFu, 0x00000000u},  // LEAK_COEF
    {0x03C, 0x0000FFFFu, 0x0000B441u},  // LEAK_REF
    {0x040, 0xFFFF1F1Fu, 0x01000E08u},  // WINDOW_CFG
};

// Limit group words
constexpr uint32_t kLimitMask[RefModel::kLimitWords] = {
    0x000FFFFFu, 0x000FFFFFu, 0x000000FFu, 0x000FFFFFu, 0x000FFFFFu, 0x000FFFFFu,
    0xFFFFFFFFu, 0xFFFFFFFFu, 0xFFFFFFFFu, 0x000FFFFFu, 0x000FFFFFu, 0x000000FFu,
};
constexpr uint32_t kLimitReset[RefModel::kLimitWords] = {
    0x0000C800u, 0x0000AF00u, 0x00000087u, 0x00019000u, 0x00000A00u, 0x00019000u,
    0x001F0000u, 0x001F0000u, 0x01000000u, 0x00000100u, 0x00000100u, 0x00000002u,
};
// PEAK_CURRENT and CURRENT_HYST belong to the current-limit option
constexpr bool kLimitCurrentWord[RefModel::kLimitWords] = {
    false, false, false, true, true, false, false, false, false, false, false, false,
};

constexpr uint32_t kWeightMask    = 0x00000FFFu;
constexpr uint32_t kWeightReset   = 0x00000001u;
constexpr uint32_t kDroopCfgMask  = 0xC73F3F3Fu;
constexpr uint32_t kDroopCalMask  = 0x00FF073Fu;
constexpr uint32_t kCoreReqMask   = 0x00FF3F3Fu;
constexpr uint32_t kCoreReqReset  = 0x00010808u;
constexpr uint32_t kSensorStatusReset = 0x00003F00u;
constexpr uint32_t kDvfsStatusReset   = 0x00080808u;
constexpr uint32_t kRailStatusReset   = 0x00787878u;

constexpr unsigned kVfResetBase  = 100;
constexpr unsigned kVfResetStep  = 2;
constexpr unsigned kGuardReset   = 4;
constexpr unsigned kVmaxReset    = 240;
constexpr unsigned kRatioMinReset = 8;

// Bits of STATUS that units not yet built would set; they stay zero
constexpr uint32_t kStatusUnbuilt = (1u << RefModel::kStHot) | (1u << RefModel::kStCritical) |
                                    (1u << RefModel::kStStale) |
                                    (1u << RefModel::kStFloorConflict) |
                                    (1u << RefModel::kStCurrent) | (1u << RefModel::kStCap);

// Cycles from a sample to the first read that shows it
constexpr int64_t kFlagDelay    = 2;  // SENSOR_FLAGS, STATUS.SENSOR
constexpr int64_t kOnsetDelay   = 3;  // DROOP_COUNT1/2, STATUS.DROOP
constexpr int64_t kCauseDelay   = 4;  // RES_* (the cause of cycle n+3 counts in that cycle)
constexpr int64_t kCodeDelay    = 3;  // SENSOR_STATUS.CODE
// Cycles after reset whose CODE values WINMIN leaves out
constexpr int64_t kCodeSkipped  = 3;
// The update latency of WINMIN after a window ends is not given, so reads
// this close after a window start are not predicted
constexpr int64_t kWindowSlack  = 10;
// Latency of irq_o behind STATUS, not given either
constexpr int64_t kIrqSlack     = 4;
// Samples that may stand behind L1_TRIP and L2_TRIP
constexpr int64_t kTripWindow   = 8;

enum class Access { Unmapped, Ro, Rw, W1c, W1s, Wo };

enum class Kind {
  Unmapped,
  Id,
  Ctrl,
  Commit,
  Status,
  CounterClear,
  Time,
  Plain,
  RailStatus,
  ZeroRo,
  LimitShadow,
  LimitActive,
  VfShadow,
  VfCfgShadow,
  VfActive,
  VfCfgActive,
  WeightShadow,
  WeightActive,
  DroopCfg,
  DroopCal,
  CoreReq,
  SensorStatus,
  SensorFlags,
  DvfsStatus,
  ThrottleStatus,
  DroopCount1,
  DroopCount2,
  Residency,
  CoreZeroRo,
};

struct Decoded {
  Kind     kind    = Kind::Unmapped;
  Access   access  = Access::Unmapped;
  int      index   = 0;  // word in an array, plain register slot or residency source
  int      core    = -1;
  bool     removed = false;  // feature left out by a build option
};

// ============================================================================
// Piecewise-constant record of a per-sample value
// ============================================================================
class Timeline {
 public:
  bool     empty() const { return start_.empty(); }
  uint64_t end() const { return end_; }  // first cycle not recorded

  // Cycles are pushed one by one and in order
  void push(uint64_t cycle, uint32_t value) {
    if (!start_.empty() && value_.back() == value) {
      end_ = cycle + 1;
      return;
    }
    uint64_t ones = 0;
    if (!start_.empty()) {
      ones = ones_before_.back() + ((value_.back() & 1u) ? end_ - start_.back() : 0);
    }
    start_.push_back(cycle);
    value_.push_back(value);
    ones_before_.push_back(ones);
    end_ = cycle + 1;
  }

  // Value at a recorded cycle
  uint32_t at(uint64_t cycle) const { return value_[find(cycle)]; }

  // Samples in [first, last] whose bit 0 is set
  uint64_t count_ones(int64_t first, int64_t last) const {
    if (start_.empty()) return 0;
    first = std::max<int64_t>(first, static_cast<int64_t>(start_.front()));
    last  = std::min<int64_t>(last, static_cast<int64_t>(end_) - 1);
    if (last < first) return 0;
    return ones_upto(static_cast<uint64_t>(last) + 1) - ones_upto(static_cast<uint64_t>(first));
  }
  bool any_ones(int64_t first, int64_t last) const { return count_ones(first, last) > 0; }

  // Smallest value over [first, last], clipped to the record
  uint32_t min_value(int64_t first, int64_t last) const {
    first    = std::max<int64_t>(first, static_cast<int64_t>(start_.front()));
    last     = std::min<int64_t>(last, static_cast<int64_t>(end_) - 1);
    size_t i = find(static_cast<uint64_t>(first));
    uint32_t result = value_[i];
    for (; i < start_.size() && static_cast<int64_t>(start_[i]) <= last; ++i) {
      result = std::min(result, value_[i]);
    }
    return result;
  }

  // Whether the value stayed constant over [first, last]
  bool constant(int64_t first, int64_t last) const {
    if (start_.empty()) return false;
    if (first < static_cast<int64_t>(start_.front())) return false;
    if (last >= static_cast<int64_t>(end_)) return false;
    return find(static_cast<uint64_t>(first)) == find(static_cast<uint64_t>(last));
  }

 private:
  size_t find(uint64_t cycle) const {
    auto it = std::upper_bound(start_.begin(), start_.end(), cycle);
    return static_cast<size_t>(it - start_.begin()) - 1;
  }
  // Ones over cycles below c
  uint64_t ones_upto(uint64_t c) const {
    if (start_.empty() || c <= start_.front()) return 0;
    size_t i = find(std::min(c, end_) - 1);
    return ones_before_[i] + ((value_[i] & 1u) ? std::min(c, end_) - start_[i] : 0);
  }

  std::vector<uint64_t> start_;
  std::vector<uint32_t> value_;
  std::vector<uint64_t> ones_before_;
  uint64_t              end_ = 0;
};

// Last software event at or before a cycle, -1 when none
int64_t last_at_or_before(const std::vector<int64_t>& events, int64_t cycle) {
  for (auto it = events.rbegin(); it != events.rend(); ++it) {
    if (*it <= cycle) return *it;
  }
  return -1;
}

// Sticky bit in read cycle t. Sample n sets it at the end of cycle
// n + delay - 1; a W1C in that same cycle loses to the set.
bool sticky_bit(const Timeline& events, const std::vector<int64_t>& clears, int64_t t,
                int64_t delay) {
  int64_t clear = last_at_or_before(clears, t - 1);
  int64_t first = clear >= 0 ? clear - (delay - 1) : 0;
  return events.any_ones(first, t - delay);
}

// Counter in read cycle t. Sample n counts at the end of cycle
// n + delay - 1; COUNTER_CLEAR written in cycle w clears in cycle w + 1, in
// which a count still lands.
uint64_t counter_value(const Timeline& events, const std::vector<int64_t>& clears, int64_t t,
                       int64_t delay) {
  int64_t clear = last_at_or_before(clears, t - 2);
  int64_t first = clear >= 0 ? clear + 1 - (delay - 1) : 0;
  return events.count_ones(first, t - delay);
}

// ============================================================================
// Droop configuration as the detector sees it
// ============================================================================
struct DroopCfg {
  unsigned level1   = 0;
  unsigned level2   = 0;
  unsigned hyst     = 0;
  unsigned throttle = 0;
  bool     l1_en    = false;
  bool     l2_en    = false;
  int      offset   = 0;
  unsigned window   = 0;
  unsigned release  = 0;
};

DroopCfg droop_cfg_from(uint32_t cfg, uint32_t cal) {
  DroopCfg c;
  c.level1   = cfg & 0x3Fu;
  c.level2   = (cfg >> 8) & 0x3Fu;
  c.hyst     = (cfg >> 16) & 0x3Fu;
  c.throttle = (cfg >> 24) & 0x7u;
  c.l1_en    = (cfg >> 30) & 1u;
  c.l2_en    = (cfg >> 31) & 1u;
  int off    = static_cast<int>(cal & 0x3Fu);
  c.offset   = off >= 32 ? off - 64 : off;
  c.window   = (cal >> 8) & 0x7u;
  c.release  = (cal >> 16) & 0xFFu;
  return c;
}

unsigned saturate_code(int value) { return static_cast<unsigned>(std::clamp(value, 0, 63)); }

}  // namespace

// ============================================================================
// Model state
// ============================================================================
struct RefModel::State {
  struct VfGroup {
    std::array<uint8_t, kRatios> code{};
    unsigned guard     = kGuardReset;
    unsigned vmax      = kVmaxReset;
    unsigned ratio_min = kRatioMinReset;
  };

  struct Core {
    uint32_t droop_cfg = 0;
    uint32_t droop_cal = 0;
    uint32_t core_req  = kCoreReqReset;
    bool     ever_enabled = false;  // a level enable was written since reset

    // Detector
    std::deque<std::pair<uint64_t, DroopCfg>> cfg_queue;  // effective sample cycle
    DroopCfg cfg;
    bool     trip[2]    = {false, false};
    unsigned release[2] = {0, 0};
    int64_t  last_fed   = -1;
    bool     tracking   = true;  // every sample since reset was fed

    // Records over sample cycles
    Timeline out;      // bit 0 active, bits 3:1 level, bit 4 l1, bit 5 l2
    Timeline onset1;   // bit 0 set at a level-one onset
    Timeline onset2;
    Timeline onset;    // either level
    Timeline tripped;  // bit 0 set when the sample trips an enabled level
    Timeline all_ones;
    Timeline all_zeros;
    Timeline shown;    // SENSOR_STATUS.CODE per cycle, from cycle 3 on

    // Side path: ones counts of the last samples and DROOP_CAL as a register
    std::deque<unsigned>                       recent_ones;
    std::vector<std::pair<uint64_t, uint32_t>> cal_history;  // value from a cycle on

    std::vector<int64_t> flag_clears[2];  // W1C of ALL_ONES, ALL_ZEROS
  };

  BuildConfig build;
  uint64_t    now = 0;

  // Timebase
  std::vector<uint8_t> period_index_history;  // settled intervals
  unsigned             period_m1 = 7;

  // Global registers
  bool     lock      = false;
  bool     auto_mode = false;
  unsigned pending   = 0;
  unsigned pending_at_boundary = 0;  // commits seen at the start of a boundary cycle
  bool     boundary_open = false;    // now is a boundary not yet applied
  bool     vf_due    = false;
  uint32_t status    = 0;
  uint32_t status_tracked = 0;  // hardware bits the test reports
  std::vector<int64_t> status_clears[11];
  uint32_t plain[sizeof(kPlainRegs) / sizeof(kPlainRegs[0])];
  std::vector<int64_t> droop_count_clears;
  std::vector<int64_t> residency_clears;

  // Shadow groups
  uint32_t                          limit_shadow[kLimitWords];
  uint32_t                          limit_active[kLimitWords];
  VfGroup                           vf_shadow;
  VfGroup                           vf_active;
  std::array<uint32_t, kEvents>     weight_shadow;
  std::array<uint32_t, kEvents>     weight_active;

  std::array<Core, kMaxCores> cores;

  explicit State(const BuildConfig& b) : build(b) {}
};

namespace {

RefModel::State::VfGroup vf_reset_group() {
  RefModel::State::VfGroup g;
  for (int r = 0; r < RefModel::kRatios; ++r) {
    g.code[r] = static_cast<uint8_t>(kVfResetBase + kVfResetStep * r);
  }
  return g;
}

uint32_t vf_word(const RefModel::State::VfGroup& g, int word) {
  uint32_t v = 0;
  for (int k = 0; k < 4; ++k) v |= static_cast<uint32_t>(g.code[4 * word + k]) << (8 * k);
  return v;
}

uint32_t vf_cfg_word(const RefModel::State::VfGroup& g) {
  return (g.guard & 0xFFu) | ((g.vmax & 0xFFu) << 8) | ((g.ratio_min & 0x3Fu) << 16);
}

int plain_slot(uint32_t offset) {
  for (size_t i = 0; i < sizeof(kPlainRegs) / sizeof(kPlainRegs[0]); ++i) {
    if (kPlainRegs[i].offset == offset) return static_cast<int>(i);
  }
  return -1;
}

Decoded decode(uint32_t addr, const BuildConfig& build) {
  Decoded d;
  addr &= 0xFFFu;
  if (addr & 3u) return d;  // no register sits at an unaligned byte address

  if (addr >= kRegCoreBase) {
    int      core   = static_cast<int>((addr - kRegCoreBase) / kCoreStride);
    uint32_t offset = (addr - kRegCoreBase) % kCoreStride;
    if (core >= build.num_cores) return d;
    d.core = core;
    switch (offset) {
      case kCoreDroopCfg: d.kind = Kind::DroopCfg; d.access = Access::Rw; return d;
      case kCoreDroopCal: d.kind = Kind::DroopCal; d.access = Access::Rw; return d;
      case kCoreReq: d.kind = Kind::CoreReq; d.access = Access::Rw; return d;
      case kCoreSensorStatus: d.kind = Kind::SensorStatus; d.access = Access::Ro; return d;
      case kCoreSensorFlags: d.kind = Kind::SensorFlags; d.access = Access::W1c; return d;
      case kCoreDvfsStatus: d.kind = Kind::DvfsStatus; d.access = Access::Ro; return d;
      case kCoreThrottleStatus: d.kind = Kind::ThrottleStatus; d.access = Access::Ro; return d;
      case kCoreDroopCount1: d.kind = Kind::DroopCount1; d.access = Access::Ro; return d;
      case kCoreDroopCount2: d.kind = Kind::DroopCount2; d.access = Access::Ro; return d;
      case kCoreResDroop:
      case kCoreResCurrent:
      case kCoreResThermal:
      case kCoreResCap:
        d.kind    = Kind::Residency;
        d.access  = Access::Ro;
        d.index   = static_cast<int>((offset - kCoreResDroop) / 4);
        d.removed = !build.residency_en || (offset == kCoreResCurrent && !build.current_limit_en);
        return d;
      default:
        if (offset >= 0x38 && offset <= kCoreLastRo) {
          d.kind   = Kind::CoreZeroRo;
          d.access = Access::Ro;
        }
        return d;
    }
  }

  if (addr >= kRegLimitShadow && addr < kRegLimitShadow + 4 * RefModel::kLimitWords) {
    d.kind    = Kind::LimitShadow;
    d.access  = Access::Rw;
    d.index   = static_cast<int>((addr - kRegLimitShadow) / 4);
    d.removed = kLimitCurrentWord[d.index] && !build.current_limit_en;
    return d;
  }
  if (addr >= kRegLimitActive && addr < kRegLimitActive + 4 * RefModel::kLimitWords) {
    d.kind    = Kind::LimitActive;
    d.access  = Access::Ro;
    d.index   = static_cast<int>((addr - kRegLimitActive) / 4);
    d.removed = kLimitCurrentWord[d.index] && !build.current_limit_en;
    return d;
  }
  if (addr >= kRegVfShadow && addr < kRegVfShadow + 4 * RefModel::kVfWords) {
    d.kind   = Kind::VfShadow;
    d.access = Access::Rw;
    d.index  = static_cast<int>((addr - kRegVfShadow) / 4);
    return d;
  }
  if (addr == kRegVfCfgShadow) {
    d.kind   = Kind::VfCfgShadow;
    d.access = Access::Rw;
    return d;
  }
  if (addr >= kRegVfActive && addr < kRegVfActive + 4 * RefModel::kVfWords) {
    d.kind   = Kind::VfActive;
    d.access = Access::Ro;
    d.index  = static_cast<int>((addr - kRegVfActive) / 4);
    return d;
  }
  if (addr == kRegVfCfgActive) {
    d.kind   = Kind::VfCfgActive;
    d.access = Access::Ro;
    return d;
  }
  if (addr >= kRegWeightShadow && addr < kRegWeightShadow + 4 * RefModel::kEvents) {
    d.kind   = Kind::WeightShadow;
    d.access = Access::Rw;
    d.index  = static_cast<int>((addr - kRegWeightShadow) / 4);
    return d;
  }
  if (addr >= kRegWeightActive && addr < kRegWeightActive + 4 * RefModel::kEvents) {
    d.kind   = Kind::WeightActive;
    d.access = Access::Ro;
    d.index  = static_cast<int>((addr - kRegWeightActive) / 4);
    return d;
  }
  if (addr >= kRegPkgPower && addr <= kRegMaxTemp) {
    d.kind    = Kind::ZeroRo;
    d.access  = Access::Ro;
    d.removed = addr == kRegPkgCurrent && !build.current_limit_en;
    return d;
  }

  switch (addr) {
    case kRegId: d.kind = Kind::Id; d.access = Access::Ro; return d;
    case kRegCtrl: d.kind = Kind::Ctrl; d.access = Access::Rw; return d;
    case kRegCommit: d.kind = Kind::Commit; d.access = Access::W1s; return d;
    case kRegStatus: d.kind = Kind::Status; d.access = Access::W1c; return d;
    case kRegCounterClear: d.kind = Kind::CounterClear; d.access = Access::Wo; return d;
    case kRegTime: d.kind = Kind::Time; d.access = Access::Ro; return d;
    case kRegRailStatus: d.kind = Kind::RailStatus; d.access = Access::Ro; return d;
    default: break;
  }
  int slot = plain_slot(addr);
  if (slot >= 0) {
    d.kind   = Kind::Plain;
    d.access = Access::Rw;
    d.index  = slot;
  }
  return d;
}

}  // namespace

// ============================================================================
// Construction and reset
// ============================================================================
RefModel::RefModel(const BuildConfig& build) : state_(std::make_unique<State>(build)) { reset(); }

RefModel::~RefModel() = default;

void RefModel::reset() {
  State& s = *state_;
  BuildConfig build = s.build;
  s = State(build);

  s.now = 0;
  s.period_index_history.assign(1, 0);
  s.period_m1 = 7;
  for (size_t i = 0; i < sizeof(kPlainRegs) / sizeof(kPlainRegs[0]); ++i) {
    s.plain[i] = kPlainRegs[i].reset;
  }
  for (int w = 0; w < kLimitWords; ++w) {
    s.limit_shadow[w] = kLimitReset[w];
    s.limit_active[w] = kLimitReset[w];
  }
  s.vf_shadow = vf_reset_group();
  s.vf_active = vf_reset_group();
  s.weight_shadow.fill(kWeightReset);
  s.weight_active.fill(kWeightReset);
  // Cycle 0 is a boundary with nothing pending
  s.boundary_open       = true;
  s.pending_at_boundary = 0;
}

// ============================================================================
// Timebase
// ============================================================================
namespace {

// Period index of interval k, from the settled history and PERIOD_M1 as now
unsigned period_index_of(const RefModel::State& s, uint64_t interval) {
  const auto& hist = s.period_index_history;
  if (interval < hist.size()) return hist[interval];
  unsigned index = hist.back();
  for (uint64_t k = hist.size(); k <= interval; ++k) {
    index = index >= s.period_m1 ? 0 : index + 1;
  }
  return index;
}

// Fixes the period index of every interval that starts at or before cycle
void settle_timebase(RefModel::State& s, uint64_t cycle) {
  uint64_t last = cycle / RefModel::kIntervalCycles;
  auto&    hist = s.period_index_history;
  while (hist.size() <= last) {
    unsigned index = hist.back();
    hist.push_back(static_cast<uint8_t>(index >= s.period_m1 ? 0 : index + 1));
  }
}

}  // namespace

uint64_t RefModel::now() const { return state_->now; }

unsigned RefModel::period_index(uint64_t cycle) const {
  return period_index_of(*state_, cycle / kIntervalCycles);
}

bool RefModel::is_boundary(uint64_t cycle) const {
  return cycle % kIntervalCycles == 0 && period_index(cycle) == 0;
}

uint64_t RefModel::next_boundary(uint64_t cycle) const {
  uint64_t interval = (cycle + kIntervalCycles - 1) / kIntervalCycles;
  while (period_index_of(*state_, interval) != 0) ++interval;
  return interval * kIntervalCycles;
}

void RefModel::advance_to(uint64_t cycle) {
  State& s = *state_;
  assert(cycle >= s.now);
  while (s.now < cycle) {
    if (s.boundary_open) {
      // Only commits that were pending when the boundary cycle began count
      unsigned keep = s.pending & ~s.pending_at_boundary;
      s.pending     = s.pending_at_boundary;
      boundary();
      s.pending |= keep;
      s.boundary_open = false;
    }
    uint64_t next = next_boundary(s.now + 1);
    uint64_t step = std::min(cycle, next);
    settle_timebase(s, step);
    s.now = step;
    if (s.now == next) {
      s.boundary_open       = true;
      s.pending_at_boundary = s.pending;
    }
  }
}

// ============================================================================
// Shadow groups
// ============================================================================
void RefModel::boundary() {
  State& s = *state_;
  if (s.pending & kGroupWeights) {
    s.weight_active = s.weight_shadow;
    s.pending &= ~kGroupWeights;
  }
  if (s.pending & kGroupLimits) {
    std::copy(std::begin(s.limit_shadow), std::end(s.limit_shadow), std::begin(s.limit_active));
    s.pending &= ~kGroupLimits;
  }
  if (s.pending & kGroupVf) s.vf_due = true;
}

void RefModel::vf_adopted() {
  State& s = *state_;
  s.vf_active = s.vf_shadow;
  s.pending &= ~kGroupVf;
  s.pending_at_boundary &= ~kGroupVf;
  s.vf_due = false;
}

bool RefModel::vf_adoption_due() const { return state_->vf_due; }

bool RefModel::vf_group_ok(const std::array<uint8_t, kRatios>& codes, unsigned guard, unsigned vmax,
                           unsigned ratio_min) {
  for (int r = 0; r + 1 < kRatios; ++r) {
    if (codes[r + 1] < codes[r]) return false;
  }
  if (vmax > kVmaxReset) return false;
  return static_cast<unsigned>(codes[ratio_min & 0x3Fu]) + guard <= vmax;
}

// ============================================================================
// Status and interrupt
// ============================================================================
void RefModel::status_set(unsigned bit) { state_->status |= (1u << bit) & kStatusMask; }

void RefModel::track_status(uint32_t bits) { state_->status_tracked |= bits & kStatusMask; }

namespace {

bool droop_never_enabled(const RefModel::State& s) {
  for (int c = 0; c < s.build.num_cores; ++c) {
    if (s.cores[c].ever_enabled) return false;
  }
  return true;
}

// Whether every core's samples up to a cycle are on record
bool droop_fed_everywhere(const RefModel::State& s, int64_t last_sample) {
  for (int c = 0; c < s.build.num_cores; ++c) {
    const auto& core = s.cores[c];
    if (!core.tracking) return false;
    if (last_sample >= 0 && static_cast<int64_t>(core.out.end()) <= last_sample) return false;
  }
  return true;
}

// STATUS.DROOP and STATUS.SENSOR in read cycle t from the fed samples of every
// core. "A level tripped" reads either as a level's state becoming set or as
// any sample tripping an enabled level; the bit is left unpredicted where the
// two readings differ.
std::optional<bool> status_from_samples(const RefModel::State& s, unsigned bit, int64_t t) {
  const auto& clears = s.status_clears[bit];
  if (bit == RefModel::kStDroop) {
    if (!droop_fed_everywhere(s, t - kOnsetDelay)) return std::nullopt;
    bool onset = false, tripped = false;
    for (int c = 0; c < s.build.num_cores; ++c) {
      onset |= sticky_bit(s.cores[c].onset, clears, t, kOnsetDelay);
      tripped |= sticky_bit(s.cores[c].tripped, clears, t, kOnsetDelay);
    }
    if (onset != tripped) return std::nullopt;
    return onset;
  }
  if (!droop_fed_everywhere(s, t - kFlagDelay)) return std::nullopt;
  bool value = false;
  for (int c = 0; c < s.build.num_cores; ++c) {
    value |= sticky_bit(s.cores[c].all_ones, clears, t, kFlagDelay);
    value |= sticky_bit(s.cores[c].all_zeros, clears, t, kFlagDelay);
  }
  return value;
}

// STATUS in read cycle t and the bits of it that are predicted
std::pair<uint32_t, uint32_t> status_at(const RefModel::State& s, int64_t t) {
  uint32_t value = s.status;
  uint32_t known = (1u << RefModel::kStVfTableErr) | kStatusUnbuilt | s.status_tracked;
  for (unsigned bit : {RefModel::kStDroop, RefModel::kStSensor}) {
    if (s.status_tracked & (1u << bit)) continue;
    if (bit == RefModel::kStDroop && droop_never_enabled(s)) {
      known |= 1u << bit;
      continue;
    }
    auto b = status_from_samples(s, bit, t);
    if (!b) continue;
    known |= 1u << bit;
    if (*b) value |= 1u << bit;
  }
  return {value & known, known};
}

}  // namespace

uint32_t RefModel::status() const {
  return status_at(*state_, static_cast<int64_t>(state_->now)).first;
}

uint32_t RefModel::status_known() const {
  return status_at(*state_, static_cast<int64_t>(state_->now)).second;
}

uint32_t RefModel::irq_en() const { return state_->plain[plain_slot(kRegIrqEn)]; }

std::optional<bool> RefModel::irq() const {
  const State& s       = *state_;
  uint32_t     enabled = irq_en();
  int64_t      now     = static_cast<int64_t>(s.now);
  auto         present = status_at(s, now);
  if (enabled & ~present.second) return std::nullopt;
  // irq_o follows STATUS after a register stage or so, so enabled bits that
  // moved in the last cycles leave it unpredicted
  for (int64_t t = std::max<int64_t>(0, now - kIrqSlack); t < now; ++t) {
    auto earlier = status_at(s, t);
    if (enabled & ~earlier.second) return std::nullopt;
    if ((earlier.first ^ present.first) & enabled) return std::nullopt;
  }
  return (present.first & enabled) != 0;
}

bool     RefModel::locked() const { return state_->lock; }
bool     RefModel::auto_mode() const { return state_->auto_mode; }
unsigned RefModel::pending() const { return state_->pending; }
unsigned RefModel::period_m1() const { return state_->period_m1; }
uint32_t RefModel::dwell() const { return state_->plain[plain_slot(kRegThrottleCfg)]; }

// ============================================================================
// Register access
// ============================================================================
namespace {

bool shadow_blocked(const RefModel::State& s, const Decoded& d) {
  switch (d.kind) {
    case Kind::LimitShadow: return s.pending & RefModel::kGroupLimits;
    case Kind::VfShadow:
    case Kind::VfCfgShadow: return s.pending & RefModel::kGroupVf;
    case Kind::WeightShadow: return s.pending & RefModel::kGroupWeights;
    default: return false;
  }
}

uint32_t id_value(const BuildConfig& b) {
  return (0x4D56u << 16) | (1u << 12) | (b.residency_en ? 1u << 9 : 0u) |
         (b.current_limit_en ? 1u << 8 : 0u) | (static_cast<uint32_t>(b.num_cores) & 0x1Fu);
}

}  // namespace

bool RefModel::mapped(uint32_t addr) const {
  return decode(addr, state_->build).access != Access::Unmapped;
}

bool RefModel::writable(uint32_t addr) const {
  Access a = decode(addr, state_->build).access;
  return a != Access::Unmapped && a != Access::Ro;
}

bool RefModel::removed(uint32_t addr) const { return decode(addr, state_->build).removed; }

uint32_t RefModel::reset_value(uint32_t addr) const {
  const BuildConfig& b = state_->build;
  Decoded            d = decode(addr, b);
  if (d.removed) return 0;
  switch (d.kind) {
    case Kind::Id: return id_value(b);
    case Kind::Plain: return kPlainRegs[d.index].reset;
    case Kind::RailStatus: return kRailStatusReset;
    case Kind::LimitShadow:
    case Kind::LimitActive: return kLimitReset[d.index];
    case Kind::VfShadow:
    case Kind::VfActive: return vf_word(vf_reset_group(), d.index);
    case Kind::VfCfgShadow:
    case Kind::VfCfgActive: return vf_cfg_word(vf_reset_group());
    case Kind::WeightShadow:
    case Kind::WeightActive: return kWeightReset;
    case Kind::CoreReq: return kCoreReqReset;
    case Kind::SensorStatus: return kSensorStatusReset;
    case Kind::DvfsStatus: return kDvfsStatusReset;
    default: return 0;
  }
}

ApbExpect RefModel::write(uint32_t addr, uint32_t data, uint8_t strb) {
  State&    s = *state_;
  Decoded   d = decode(addr, s.build);
  ApbExpect e;

  // A register of a removed feature takes any full-word write without error,
  // whatever its access type, lock or pending state
  if (d.removed && strb == 0xF) return e;

  // Errors, in which case nothing changes
  bool lockable = d.access == Access::Rw || d.kind == Kind::Commit;
  if (d.access == Access::Unmapped || d.access == Access::Ro || strb != 0xF ||
      (s.lock && lockable) || shadow_blocked(s, d)) {
    e.slverr = true;
    return e;
  }

  switch (d.kind) {
    case Kind::Ctrl:
      s.lock      = s.lock || (data & 1u);
      s.auto_mode = (data >> 1) & 1u;
      break;

    case Kind::Commit: {
      unsigned bits = data & 7u;
      if ((bits & kGroupVf) && !(s.pending & kGroupVf)) {
        if (vf_group_ok(s.vf_shadow.code, s.vf_shadow.guard, s.vf_shadow.vmax,
                        s.vf_shadow.ratio_min)) {
          s.pending |= kGroupVf;
        } else {
          s.status |= 1u << kStVfTableErr;
        }
      }
      s.pending |= bits & (kGroupWeights | kGroupLimits);
      break;
    }

    case Kind::Status:
      for (unsigned bit = 0; bit < 11; ++bit) {
        if (data & (1u << bit)) s.status_clears[bit].push_back(static_cast<int64_t>(s.now));
      }
      s.status &= ~(data & kStatusMask);
      break;

    case Kind::CounterClear:
      if (data & 1u) s.droop_count_clears.push_back(static_cast<int64_t>(s.now));
      if ((data & 2u) && s.build.residency_en) s.residency_clears.push_back(static_cast<int64_t>(s.now));
      break;

    case Kind::Plain:
      if (kPlainRegs[d.index].offset == kRegPeriod) {
        // The interval that starts after this cycle was decided with the old value
        settle_timebase(s, s.now + 1);
        s.period_m1 = data & 0xFFu;
      }
      s.plain[d.index] = data & kPlainRegs[d.index].mask;
      // IRQ_EN.CURRENT goes with the current limit
      if (kPlainRegs[d.index].offset == kRegIrqEn && !s.build.current_limit_en) {
        s.plain[d.index] &= ~(1u << kStCurrent);
      }
      break;

    case Kind::LimitShadow: s.limit_shadow[d.index] = data & kLimitMask[d.index]; break;

    case Kind::VfShadow:
      for (int k = 0; k < 4; ++k) {
        s.vf_shadow.code[4 * d.index + k] = static_cast<uint8_t>(data >> (8 * k));
      }
      break;

    case Kind::VfCfgShadow:
      s.vf_shadow.guard     = data & 0xFFu;
      s.vf_shadow.vmax      = (data >> 8) & 0xFFu;
      s.vf_shadow.ratio_min = (data >> 16) & 0x3Fu;
      break;

    case Kind::WeightShadow: s.weight_shadow[d.index] = data & kWeightMask; break;

    case Kind::DroopCfg:
    case Kind::DroopCal: {
      auto& core = s.cores[d.core];
      if (d.kind == Kind::DroopCfg) {
        core.droop_cfg = data & kDroopCfgMask;
        if (core.droop_cfg & 0xC0000000u) core.ever_enabled = true;
      } else {
        core.droop_cal = data & kDroopCalMask;
        core.cal_history.emplace_back(s.now + 1, core.droop_cal);
      }
      core.cfg_queue.emplace_back(s.now + 2, droop_cfg_from(core.droop_cfg, core.droop_cal));
      break;
    }

    case Kind::CoreReq: s.cores[d.core].core_req = data & kCoreReqMask; break;

    case Kind::SensorFlags: {
      auto& core = s.cores[d.core];
      for (int bit = 0; bit < 2; ++bit) {
        if (data & (1u << bit)) core.flag_clears[bit].push_back(static_cast<int64_t>(s.now));
      }
      break;
    }

    default: break;
  }
  return e;
}

namespace {

ApbExpect known(uint32_t value, uint32_t mask = 0xFFFFFFFFu) {
  ApbExpect e;
  e.data = value & mask;
  e.mask = mask;
  return e;
}

ApbExpect live() {
  ApbExpect e;
  e.mask = 0;
  return e;
}

}  // namespace

namespace {

// DROOP_CAL as a register in a cycle (a write changes it at the end of its
// access cycle)
uint32_t cal_at(const RefModel::State::Core& core, int64_t cycle) {
  const auto& history = core.cal_history;
  auto        it      = std::upper_bound(
      history.begin(), history.end(), cycle,
      [](int64_t c, const std::pair<uint64_t, uint32_t>& entry) { return c < static_cast<int64_t>(entry.first); });
  if (it == history.begin()) return 0;
  return std::prev(it)->second;
}

int offset_of(uint32_t cal) {
  int off = static_cast<int>(cal & 0x3Fu);
  return off >= 32 ? off - 64 : off;
}

// Whether interval k starts a window, with WINDOW as read at its first cycle
bool window_start(const RefModel::State::Core& core, int64_t interval) {
  if (interval == 0) return true;
  const int64_t cycle  = interval * static_cast<int64_t>(RefModel::kIntervalCycles);
  const int64_t length = int64_t{1} << ((cal_at(core, cycle) >> 8) & 7u);
  return interval % length == 0;
}

// SENSOR_STATUS.WINMIN in read cycle t: the minimum of the CODE values shown
// over the last complete window
std::optional<uint32_t> window_minimum(const RefModel::State::Core& core, int64_t t) {
  const int64_t interval = static_cast<int64_t>(RefModel::kIntervalCycles);
  int64_t       last     = t / interval;
  while (last > 0 && !window_start(core, last)) --last;
  if (last == 0) return 0x3Fu;
  if (t < last * interval + kWindowSlack) return std::nullopt;
  int64_t first = last - 1;
  while (first > 0 && !window_start(core, first)) --first;
  if (!core.tracking || core.shown.empty()) return std::nullopt;
  if (static_cast<int64_t>(core.shown.end()) < last * interval) return std::nullopt;
  return core.shown.min_value(first * interval, last * interval - 1);
}

}  // namespace

ApbExpect RefModel::read(uint32_t addr) {
  State&  s    = *state_;
  Decoded d    = decode(addr, s.build);
  int64_t read = static_cast<int64_t>(s.now);

  if (d.access == Access::Unmapped) {
    ApbExpect e = known(0);
    e.slverr    = true;
    return e;
  }
  if (d.removed) return known(0);

  switch (d.kind) {
    case Kind::Id: return known(id_value(s.build));
    case Kind::Ctrl: return known((s.lock ? 1u : 0u) | (s.auto_mode ? 2u : 0u));
    case Kind::Commit: {
      uint32_t mask = 0xFFFFFFFFu;
      // The sequencer picks the adoption cycle once a boundary has passed
      if (s.vf_due) mask &= ~kGroupVf;
      return known(s.pending, mask);
    }
    case Kind::Status: {
      uint32_t mask = ~kStatusMask | status_known();
      return known(status(), mask);
    }
    case Kind::CounterClear: return known(0);
    case Kind::Time: {
      uint32_t interval = static_cast<uint32_t>(s.now / kIntervalCycles) & 0xFFFFu;
      return known((interval << 16) | period_index(s.now));
    }
    case Kind::Plain: return known(s.plain[d.index]);
    case Kind::RailStatus: return live();
    case Kind::ZeroRo: return known(0);
    case Kind::LimitShadow: return known(s.limit_shadow[d.index]);
    case Kind::LimitActive: return known(s.limit_active[d.index]);
    case Kind::VfShadow: return known(vf_word(s.vf_shadow, d.index));
    case Kind::VfCfgShadow: return known(vf_cfg_word(s.vf_shadow));
    case Kind::VfActive: return s.vf_due ? live() : known(vf_word(s.vf_active, d.index));
    case Kind::VfCfgActive: return s.vf_due ? live() : known(vf_cfg_word(s.vf_active));
    case Kind::WeightShadow: return known(s.weight_shadow[d.index]);
    case Kind::WeightActive: return known(s.weight_active[d.index]);
    case Kind::DroopCfg: return known(s.cores[d.core].droop_cfg);
    case Kind::DroopCal: return known(s.cores[d.core].droop_cal);
    case Kind::CoreReq: return known(s.cores[d.core].core_req);
    case Kind::DvfsStatus: return live();
    case Kind::CoreZeroRo: return known(0);
    default: break;
  }

  // Registers fed by the droop path
  const auto& core = s.cores[d.core];
  const int64_t lat = kDroopLatency;
  bool quiet = !core.ever_enabled;  // no level was ever enabled
  bool fed = core.tracking && !core.out.empty() && core.out.end() > static_cast<uint64_t>(read);

  switch (d.kind) {
    case Kind::SensorStatus: {
      uint32_t value = 0;
      uint32_t mask  = 0xFFFC0000u | 0x0000C0C0u;
      if (quiet) mask |= 3u << 16;
      if (fed && core.out.constant(read - kTripWindow, read)) {
        uint32_t out = core.out.at(static_cast<uint64_t>(read));
        value |= ((out >> 4) & 1u) << 16 | ((out >> 5) & 1u) << 17;
        mask |= 3u << 16;
      }
      if (fed && read >= kCodeSkipped && core.shown.end() > static_cast<uint64_t>(read)) {
        value |= core.shown.at(static_cast<uint64_t>(read)) & 0x3Fu;
        mask |= 0x3Fu;
      }
      auto winmin = window_minimum(core, read);
      if (winmin) {
        value |= *winmin << 8;
        mask |= 0x3Fu << 8;
      }
      return known(value, mask);
    }

    case Kind::SensorFlags: {
      if (!fed) return known(0, ~3u);
      uint32_t value = 0;
      if (sticky_bit(core.all_ones, core.flag_clears[0], read, kFlagDelay)) value |= 1u;
      if (sticky_bit(core.all_zeros, core.flag_clears[1], read, kFlagDelay)) value |= 2u;
      return known(value);
    }

    case Kind::ThrottleStatus: {
      // Only the droop source is built; the status is predicted once the
      // droop request has been steady for longer than the dwell
      if (quiet) return known(0);
      if (!fed) return live();
      int64_t steady = static_cast<int64_t>(dwell()) + 16;
      int64_t last   = read - lat;
      if (last < 0 || !core.out.constant(last - steady, last)) return live();
      uint32_t out    = core.out.at(static_cast<uint64_t>(last));
      bool     active = out & 1u;
      uint32_t level  = (out >> 1) & 7u;
      return known(level | (active ? 1u << 4 : 0u) | (active ? 1u << 8 : 0u));
    }

    case Kind::DroopCount1:
    case Kind::DroopCount2: {
      if (quiet) return known(0);
      if (!fed) return live();
      const Timeline& onsets = d.kind == Kind::DroopCount1 ? core.onset1 : core.onset2;
      return known(static_cast<uint32_t>(
          counter_value(onsets, s.droop_count_clears, read, kOnsetDelay)));
    }

    case Kind::Residency: {
      // Droop is the only source built, so only RES_DROOP counts
      if (d.index != 0) return known(0);
      if (quiet) return known(0);
      if (!fed) return live();
      // Bit 0 of the output record is the droop state, which is the cause
      return known(static_cast<uint32_t>(
          counter_value(core.out, s.residency_clears, read, kCauseDelay)));
    }

    default: break;
  }
  return live();
}

// ============================================================================
// DVFS outcome
// ============================================================================
unsigned RefModel::table_code(unsigned ratio) const { return state_->vf_active.code[ratio & 0x3Fu]; }
unsigned RefModel::guard() const { return state_->vf_active.guard; }
unsigned RefModel::vmax() const { return state_->vf_active.vmax; }
unsigned RefModel::ratio_min() const { return state_->vf_active.ratio_min; }
bool     RefModel::vf_pending() const { return state_->pending & kGroupVf; }
unsigned RefModel::shadow_code(unsigned ratio) const { return state_->vf_shadow.code[ratio & 0x3Fu]; }
unsigned RefModel::shadow_guard() const { return state_->vf_shadow.guard; }
unsigned RefModel::shadow_vmax() const { return state_->vf_shadow.vmax; }
unsigned RefModel::shadow_ratio_min() const { return state_->vf_shadow.ratio_min; }

bool RefModel::legal(unsigned ratio, unsigned vcode) const {
  return table_code(ratio) + guard() <= vcode;
}

unsigned RefModel::rmax() const {
  for (int r = kRatios - 1; r >= 0; --r) {
    if (table_code(static_cast<unsigned>(r)) + guard() <= vmax()) return static_cast<unsigned>(r);
  }
  return 0;
}

unsigned RefModel::target(int core) const {
  // Without an allocator the automatic target set holds the boot ratio
  constexpr unsigned kBootRatio = 8;
  unsigned request = state_->auto_mode ? kBootRatio : state_->cores[core].core_req & 0x3Fu;
  return std::min(std::max(request, ratio_min()), rmax());
}

unsigned RefModel::rail_target() const {
  unsigned code = 0;
  for (int c = 0; c < state_->build.num_cores; ++c) {
    code = std::max(code, table_code(target(c)) + guard());
  }
  return code;
}

unsigned RefModel::adoption_need(unsigned ratio) const {
  const State& s = *state_;
  unsigned     r = ratio & 0x3Fu;
  return std::max<unsigned>(s.vf_active.code[r] + s.vf_active.guard,
                            s.vf_shadow.code[r] + s.vf_shadow.guard);
}

unsigned RefModel::adoption_cap(unsigned ack_ratio) const {
  const State& s    = *state_;
  unsigned     vcap = std::min(s.vf_active.vmax, s.vf_shadow.vmax);
  for (int r = static_cast<int>(ack_ratio & 0x3Fu); r >= 0; --r) {
    if (adoption_need(static_cast<unsigned>(r)) <= vcap) return static_cast<unsigned>(r);
  }
  return 0;
}

uint32_t RefModel::dvfs_status_settled(int core) const {
  uint32_t t = target(core);
  return t | (t << 8) | (t << 16);
}

uint32_t RefModel::rail_status_settled() const {
  uint32_t v = rail_target();
  return v | (v << 8) | (v << 16) | (1u << 25);
}

// ============================================================================
// Droop path
// ============================================================================
uint64_t RefModel::bubble_correct(uint64_t raw) {
  constexpr uint64_t kBits = (1ull << 63) - 1;
  raw &= kBits;
  uint64_t below = ((raw << 1) | 1ull) & kBits;  // neighbour under bit 0 is one
  uint64_t above = raw >> 1;                     // neighbour over bit 62 is zero
  return ((raw & below) | (raw & above) | (below & above)) & kBits;
}

unsigned RefModel::ones(uint64_t corrected) {
  return static_cast<unsigned>(__builtin_popcountll(corrected));
}

unsigned RefModel::calibrated_code(int core, uint64_t raw) const {
  DroopCfg cfg = droop_cfg_from(state_->cores[core].droop_cfg, state_->cores[core].droop_cal);
  return saturate_code(static_cast<int>(ones(bubble_correct(raw))) + cfg.offset);
}

RefModel::DroopOut RefModel::droop_sample(int core, const std::array<uint64_t, 1>& code63) {
  return droop_sample(core, code63, state_->now);
}

RefModel::DroopOut RefModel::droop_sample(int core_index, const std::array<uint64_t, 1>& code63,
                                          uint64_t cycle) {
  State& s    = *state_;
  auto&  core = s.cores[core_index];

  // Configuration written two cycles before this sample or earlier
  while (!core.cfg_queue.empty() && core.cfg_queue.front().first <= cycle) {
    core.cfg = core.cfg_queue.front().second;
    core.cfg_queue.pop_front();
  }
  const DroopCfg& cfg = core.cfg;

  uint64_t raw       = code63[0] & ((1ull << 63) - 1);
  uint64_t corrected = bubble_correct(raw);
  unsigned n         = ones(corrected);

  // Trip and release per level
  const unsigned levels[2]  = {cfg.level1, cfg.level2};
  const bool     enabled[2] = {cfg.l1_en, cfg.l2_en};
  bool           onset[2]   = {false, false};
  bool           tripped    = false;
  for (int l = 0; l < 2; ++l) {
    int  p        = std::min(static_cast<int>(levels[l]) - cfg.offset - 1, 62);
    int  q        = std::min(p + static_cast<int>(cfg.hyst), 62);
    bool trips    = p >= 0 && !((corrected >> p) & 1ull);
    bool at_point = q < 0 || ((corrected >> q) & 1ull);
    bool was      = core.trip[l];
    if (!enabled[l]) {
      core.trip[l]    = false;
      core.release[l] = 0;
    } else if (trips) {
      tripped         = true;
      core.trip[l]    = true;
      core.release[l] = 0;
    } else if (core.trip[l]) {
      if (at_point) {
        // RELEASE can drop below a count in progress, which then ends here
        if (++core.release[l] >= cfg.release + 1) {
          core.trip[l]    = false;
          core.release[l] = 0;
        }
      } else {
        core.release[l] = 0;
      }
    }
    onset[l] = core.trip[l] && !was;
  }

  DroopOut out;
  out.l1          = core.trip[0];
  out.l2          = core.trip[1];
  out.stretch     = out.l1 || out.l2;
  out.droop_level = out.l2 ? cfg.throttle : 0;

  // Records for the counters, flags and status
  if (core.last_fed >= 0 && static_cast<uint64_t>(core.last_fed) + 1 != cycle) core.tracking = false;
  if (core.last_fed < 0 && cycle != 0) core.tracking = false;
  core.last_fed = static_cast<int64_t>(cycle);
  if (core.tracking) {
    uint32_t packed = (out.stretch ? 1u : 0u) | (out.droop_level << 1) | (out.l1 ? 1u << 4 : 0u) |
                      (out.l2 ? 1u << 5 : 0u);
    core.out.push(cycle, packed);
    core.onset1.push(cycle, onset[0] ? 1u : 0u);
    core.onset2.push(cycle, onset[1] ? 1u : 0u);
    core.onset.push(cycle, (onset[0] || onset[1]) ? 1u : 0u);
    core.tripped.push(cycle, tripped ? 1u : 0u);
    core.all_ones.push(cycle, raw == ((1ull << 63) - 1) ? 1u : 0u);
    core.all_zeros.push(cycle, raw == 0 ? 1u : 0u);

    // CODE of the next cycle: the sample two cycles back with OFFSET as the
    // register holds it now
    core.recent_ones.push_back(n);
    if (core.recent_ones.size() > static_cast<size_t>(kCodeDelay)) core.recent_ones.pop_front();
    if (cycle + 1 >= static_cast<uint64_t>(kCodeSkipped)) {
      int offset = offset_of(cal_at(core, static_cast<int64_t>(cycle)));
      core.shown.push(cycle + 1,
                      saturate_code(static_cast<int>(core.recent_ones.front()) + offset));
    }
  }
  return out;
}

// ============================================================================
// Interval and control paths
// ============================================================================
// Snapshots, the estimator, leakage and current, the window averages, the
// energy counter, the capping controller and the allocator are not built
// yet. Until they are, their RO registers read zero and their status bits
// stay clear, which the register section above predicts. Their per-interval
// and per-control-period models belong here when the units land.
