// ============================================================================
// ref_control.cpp : allocation and capping reference model
// ============================================================================
#include "ref_control.h"

#include <algorithm>

namespace {

// Shift right rounding toward minus infinity
int64_t floor_shift(int64_t value, int shift) {
  if (value >= 0) return value >> shift;
  int64_t magnitude = -value;
  return -((magnitude + (int64_t{1} << shift) - 1) >> shift);
}

int64_t clamp64(int64_t value, int64_t low, int64_t high) { return std::max(low, std::min(value, high)); }

int bit_length(uint64_t value) {
  int length = 0;
  for (; value != 0; value >>= 1) ++length;
  return length;
}

}  // namespace

// ============================================================================
// Inputs
// ============================================================================
void AllocInputs::resize(int cores) {
  act_sum.resize(cores, 0);
  leak.resize(cores, 0);
  request.resize(cores, 8);
  floor.resize(cores, 8);
  weight.resize(cores, 1);
  temp_factor.resize(cores, 0);
}

AllocInputs AllocInputs::reset_values(int cores) {
  AllocInputs in;
  in.resize(cores);
  for (int r = 0; r < kRatios; ++r) in.code[r] = 100 + 2 * r;
  in.held_vcode = 0;
  return in;
}

// ============================================================================
// Allocator arithmetic
// ============================================================================
AllocModel::AllocModel(Evaluator exp2, Evaluator recip) : exp2_(std::move(exp2)), recip_(std::move(recip)) {}

uint32_t AllocModel::dynamic_power(uint64_t act_sum, unsigned vcode, unsigned ratio, uint32_t power_scale) {
  uint64_t square = static_cast<uint64_t>(vcode) * vcode;
  uint64_t scaled = std::min<uint64_t>(65535, (static_cast<uint64_t>(power_scale) * (square >> 4)) >> 8);
  uint64_t factor = std::min<uint64_t>(4095, (scaled * ratio) >> 6);
  int      shift  = std::max(0, bit_length(act_sum) - 16);
  uint64_t top    = act_sum >> shift;
  return sat20(((top * factor) << shift) >> 16);
}

uint32_t AllocModel::leakage_at(const AllocInputs& in, unsigned vcode) const {
  uint64_t total = 0;
  for (uint32_t value : in.leak) total += value;
  int64_t  exponent = static_cast<int64_t>(in.coef_v) * (static_cast<int64_t>(vcode) - in.held_vcode);
  int64_t  whole    = floor_shift(exponent, 16);
  uint16_t fraction = static_cast<uint16_t>(exponent - whole * 65536);
  uint64_t product  = total * exp2_(fraction);
  if (product == 0) return 0;

  // Lambda x E x 2^n / 2^16
  int64_t shift = whole - 16;
  if (shift >= 0) {
    if (shift > 40) return kPowerMax;
    unsigned __int128 wide = static_cast<unsigned __int128>(product) << shift;
    return wide > kPowerMax ? kPowerMax : static_cast<uint32_t>(wide);
  }
  if (-shift >= 64) return 0;
  return sat20(product >> -shift);
}

uint64_t AllocModel::share(uint64_t amount, unsigned weight, uint64_t weight_sum) const {
  if (weight_sum == 0) return 0;
  int      top      = bit_length(weight_sum) - 1;
  uint16_t mantissa = static_cast<uint16_t>(((weight_sum << 16) >> top) & 0xFFFFu);
  uint64_t recip    = recip_(mantissa);
  unsigned __int128 product = static_cast<unsigned __int128>(amount) * weight * (recip - 1);
  return static_cast<uint64_t>(product >> (16 + top));
}

unsigned AllocModel::need(const AllocInputs& in, unsigned ratio) { return in.code[ratio] + in.guard; }

int AllocModel::highest_legal(const AllocInputs& in, unsigned vcode) {
  int count = 0;
  for (unsigned r = 0; r < AllocInputs::kRatios; ++r) count += need(in, r) <= vcode ? 1 : 0;
  return count - 1;
}

unsigned AllocModel::lowest_needing(const AllocInputs& in, unsigned vcode) {
  if (vcode == 0) return 0;
  return static_cast<unsigned>(highest_legal(in, vcode - 1) + 1);
}

unsigned AllocModel::rmax(const AllocInputs& in) { return static_cast<unsigned>(std::max(0, highest_legal(in, in.vmax))); }

unsigned AllocModel::clamped_request(const AllocInputs& in, int core) {
  return std::min(std::max(in.request[core], in.ratio_min), rmax(in));
}

unsigned AllocModel::clamped_floor(const AllocInputs& in, int core) {
  return std::min(std::max(in.floor[core], in.ratio_min), clamped_request(in, core));
}

// ============================================================================
// Allocator steps
// ============================================================================
uint32_t AllocModel::min_feasible(const AllocInputs& in) const {
  if (in.core_rail) return min_feasible_rails(in, h_table(in));
  unsigned low  = need(in, in.ratio_min);
  uint64_t cost = leakage_at(in, low);
  for (int i = 0; i < in.cores(); ++i) cost += dynamic_power(in.act_sum[i], low, in.ratio_min, in.power_scale);
  return sat20(cost);
}

AllocModel::Allocation AllocModel::allocate(const AllocInputs& in, uint32_t budget, unsigned vcode,
                                            const std::vector<unsigned>& base,
                                            const std::vector<unsigned>& cap) const {
  const int n = in.cores();
  auto cost = [&](int i, unsigned ratio) -> uint64_t {
    return dynamic_power(in.act_sum[i], vcode, ratio, in.power_scale);
  };

  // Base and dynamic budget
  std::vector<uint64_t> target(n);
  int64_t               spare = static_cast<int64_t>(budget) - leakage_at(in, vcode);
  for (int i = 0; i < n; ++i) {
    target[i] = cost(i, std::min(base[i], cap[i]));
    spare -= static_cast<int64_t>(target[i]);
  }
  Allocation result;
  result.fits = spare >= 0;
  uint64_t first = result.fits ? static_cast<uint64_t>(spare) : 0;

  // First split over every core
  uint64_t weight_all = 0;
  for (int i = 0; i < n; ++i) weight_all += in.weight[i];
  for (int i = 0; i < n; ++i) target[i] += share(first, in.weight[i], weight_all);

  // Caps
  std::vector<bool> capped(n, false);
  uint64_t          freed       = 0;
  uint64_t          weight_open = 0;
  for (int i = 0; i < n; ++i) {
    uint64_t top = cost(i, cap[i]);
    if (top <= target[i]) {
      capped[i] = true;
      freed += target[i] - top;
    } else {
      weight_open += in.weight[i];
    }
  }

  // Second split and fit
  result.ratio.assign(n, 0);
  for (int i = 0; i < n; ++i) {
    if (capped[i]) {
      result.ratio[i] = cap[i];
      continue;
    }
    target[i] += share(freed, in.weight[i], weight_open);
    unsigned ratio = cap[i];
    while (ratio > 0 && cost(i, ratio) > target[i]) --ratio;
    result.ratio[i] = ratio;
  }
  return result;
}

AllocResult AllocModel::run(const AllocInputs& in, uint32_t budget) const {
  if (in.core_rail) return run_rails(in, budget);
  const int   n = in.cores();
  AllocResult result;
  result.min_feasible = min_feasible(in);
  result.budget       = budget;

  // Clamped requests and floors
  std::vector<unsigned> request(n), floor(n);
  unsigned              top_floor = 0;
  for (int i = 0; i < n; ++i) {
    request[i] = clamped_request(in, i);
    floor[i]   = clamped_floor(in, i);
    top_floor  = std::max(top_floor, floor[i]);
  }

  // Floor test at the code the floors need
  unsigned floor_code = need(in, top_floor);
  uint64_t floor_cost = leakage_at(in, floor_code);
  for (int i = 0; i < n; ++i) floor_cost += dynamic_power(in.act_sum[i], floor_code, floor[i], in.power_scale);
  std::vector<unsigned> base = floor;
  if (floor_cost > budget) {
    result.floor_conflict = true;
    base.assign(n, in.ratio_min);
  }
  result.floor_code = floor_code;

  // Rail code search
  unsigned low  = need(in, in.ratio_min);
  unsigned high = in.vmax;
  while (low < high) {
    unsigned   middle = low + ((high - low + 1) >> 1);
    Allocation trial  = allocate(in, budget, middle, base, request);
    ++result.trials;
    unsigned threshold = lowest_needing(in, middle);
    bool     answer    = false;
    if (trial.fits) {
      for (int i = 0; i < n; ++i) answer = answer || trial.ratio[i] >= threshold;
    }
    if (answer) {
      low = middle;
    } else {
      high = middle - 1;
    }
  }
  unsigned rail = low;
  result.rail   = rail;

  // Allocation at the chosen code
  std::vector<unsigned> cap(n);
  int                   legal = highest_legal(in, rail);
  for (int i = 0; i < n; ++i) cap[i] = std::min<int>(request[i], legal);
  Allocation chosen  = allocate(in, budget, rail, base, cap);
  result.final_fits  = chosen.fits;
  result.ratio       = chosen.ratio;

  // Final check
  uint64_t granted = leakage_at(in, rail);
  for (int i = 0; i < n; ++i) granted += dynamic_power(in.act_sum[i], rail, result.ratio[i], in.power_scale);
  if (granted > budget) {
    int64_t excess = static_cast<int64_t>(granted - budget);
    for (int j = n - 1; j >= 0 && excess > 0; --j) {
      int64_t present = dynamic_power(in.act_sum[j], rail, result.ratio[j], in.power_scale);
      result.stepped_down = true;
      if (present < excess) {
        result.ratio[j] = 0;
        excess -= present;
        continue;
      }
      unsigned ratio = result.ratio[j];
      while (ratio > 0 && static_cast<int64_t>(dynamic_power(in.act_sum[j], rail, ratio, in.power_scale)) >
                              present - excess) {
        --ratio;
      }
      int64_t stepped = dynamic_power(in.act_sum[j], rail, ratio, in.power_scale);
      result.ratio[j] = ratio;
      excess -= present - stepped;
      break;
    }
    granted = static_cast<uint64_t>(static_cast<int64_t>(budget) + excess);
  }
  result.granted     = granted;
  result.granted_sum = sat20(granted);
  return result;
}

// ============================================================================
// Allocator with per-core rails
// ============================================================================
// Costs are currents in the current format. A core at ratio r runs at its
// own code V(r) = CODE[r] + GUARD, which needs the rail at n(r) = V(r) +
// HEADROOM.
namespace {

// Argument and exponent of the evaluator's 1/x for a code, e = 0 for code 0
struct Normalized {
  uint16_t mantissa = 0;
  int      exponent = 0;
};
Normalized normalize(uint64_t code) {
  Normalized result;
  if (code == 0) return result;
  result.exponent = bit_length(code) - 1;
  result.mantissa = static_cast<uint16_t>(((code << 16) >> result.exponent) & 0xFFFFu);
  return result;
}

uint64_t min_u64(unsigned __int128 value, uint64_t limit) {
  return value > limit ? limit : static_cast<uint64_t>(value);
}

}  // namespace

unsigned AllocModel::rail_need(const AllocInputs& in, unsigned ratio) { return need(in, ratio) + in.headroom; }

int AllocModel::highest_legal_rail(const AllocInputs& in, unsigned rail) {
  int count = 0;
  for (unsigned r = 0; r < AllocInputs::kRatios; ++r) count += rail_need(in, r) <= rail ? 1 : 0;
  return count - 1;
}

unsigned AllocModel::lowest_needing_rail(const AllocInputs& in, unsigned rail) {
  if (rail == 0) return 0;
  return static_cast<unsigned>(highest_legal_rail(in, rail - 1) + 1);
}

unsigned AllocModel::lowest_rail(const AllocInputs& in) {
  return std::max(in.rail_floor, rail_need(in, in.ratio_min));
}

HTable AllocModel::h_table(const AllocInputs& in) const {
  HTable table{};
  for (unsigned r = 0; r < AllocInputs::kRatios; ++r) {
    unsigned   code     = need(in, r);
    int64_t    exponent = static_cast<int64_t>(in.coef_v) * (static_cast<int64_t>(code) - in.v0);
    int64_t    whole    = floor_shift(exponent, 16);
    uint16_t   fraction = static_cast<uint16_t>(exponent - whole * 65536);
    Normalized norm     = normalize(code);

    // E x Q x 200 x 2^s / 2^(20 + e), saturated at 16 bits
    unsigned __int128 product = static_cast<unsigned __int128>(exp2_(fraction)) * recip_(norm.mantissa) * 200u;
    int64_t           shift   = whole - 20 - norm.exponent;
    uint64_t          value   = 0;
    if (product != 0) {
      if (shift >= 0) {
        value = shift >= 32 ? 65535 : min_u64(product << shift, 65535);
      } else {
        value = -shift >= 100 ? 0 : min_u64(product >> -shift, 65535);
      }
    }
    table[r] = value;
  }
  return table;
}

uint64_t AllocModel::core_current(const AllocInputs& in, const HTable& table, int core, unsigned ratio) const {
  if (ratio == 0) return 0;
  uint64_t sum       = in.act_sum[core];
  int      sum_shift = std::max(0, bit_length(sum) - 16);
  uint64_t sum_top   = sum >> sum_shift;
  uint64_t theta       = in.temp_factor[core];
  int      theta_shift = std::max(0, bit_length(theta) - 16);
  uint64_t theta_top   = theta >> theta_shift;

  uint64_t          gain    = std::min<uint64_t>(65535, (static_cast<uint64_t>(in.power_scale) * need(in, ratio) * ratio) >> 8);
  unsigned __int128 dynamic = (static_cast<unsigned __int128>(sum_top) * gain * 25u << sum_shift) >> 23;
  unsigned __int128 leak    = (static_cast<unsigned __int128>(theta_top) * table[ratio] << theta_shift) >> 12;
  return min_u64(dynamic + leak, kPowerMax);
}

uint64_t AllocModel::current_budget(uint32_t budget, unsigned vcode) const {
  Normalized        norm    = normalize(vcode);
  uint64_t          recip   = recip_(norm.mantissa);
  unsigned __int128 product = static_cast<unsigned __int128>(budget) * 200u * (recip - 1);
  return static_cast<uint64_t>(product >> (16 + norm.exponent));
}

bool AllocModel::fits_watts(uint64_t current, unsigned vcode, uint32_t budget) {
  return static_cast<unsigned __int128>(current) * vcode <= static_cast<unsigned __int128>(budget) * 200u;
}

uint32_t AllocModel::watts_up(uint64_t current, unsigned vcode) {
  unsigned __int128 product = static_cast<unsigned __int128>(current) * vcode;
  return static_cast<uint32_t>(min_u64((product + 199) / 200, kPowerMax));
}

uint32_t AllocModel::min_feasible_rails(const AllocInputs& in, const HTable& table) const {
  uint64_t total = 0;
  for (int i = 0; i < in.cores(); ++i) total += core_current(in, table, i, in.ratio_min);
  return watts_up(total, lowest_rail(in));
}

AllocModel::Allocation AllocModel::allocate_rails(const AllocInputs& in, const HTable& table, uint32_t budget,
                                                  unsigned rail, const std::vector<unsigned>& base,
                                                  const std::vector<unsigned>& cap) const {
  const int n    = in.cores();
  auto      cost = [&](int i, unsigned ratio) { return core_current(in, table, i, ratio); };

  // Base and the current left to split
  std::vector<uint64_t> target(n);
  uint64_t              base_sum = 0;
  for (int i = 0; i < n; ++i) {
    target[i] = cost(i, std::min(base[i], cap[i]));
    base_sum += target[i];
  }
  Allocation result;
  result.fits         = fits_watts(base_sum, rail, budget);
  uint64_t budget_now = current_budget(budget, rail);
  uint64_t first      = budget_now > base_sum ? std::min<uint64_t>(budget_now - base_sum, kPowerMax) : 0;

  // First split
  uint64_t weight_all = 0;
  for (int i = 0; i < n; ++i) weight_all += in.weight[i];
  for (int i = 0; i < n; ++i) target[i] += share(first, in.weight[i], weight_all);

  // Caps
  std::vector<bool> capped(n, false);
  uint64_t          freed       = 0;
  uint64_t          weight_open = 0;
  for (int i = 0; i < n; ++i) {
    uint64_t top = cost(i, cap[i]);
    if (top <= target[i]) {
      capped[i] = true;
      freed += target[i] - top;
    } else {
      weight_open += in.weight[i];
    }
  }
  result.freed_clamped = freed > kPowerMax;
  freed                = std::min<uint64_t>(freed, kPowerMax);

  // Second split and fit
  result.ratio.assign(n, 0);
  for (int i = 0; i < n; ++i) {
    if (capped[i]) {
      result.ratio[i] = cap[i];
      continue;
    }
    target[i] += share(freed, in.weight[i], weight_open);
    bool over       = false;
    result.ratio[i] = fit_rails(in, table, i, cap[i], std::min(base[i], cap[i]), target[i], &over);
    result.base_over_target += over ? 1 : 0;
    result.fit_below_linear += result.ratio[i] < linear_fit(in, table, i, cap[i], target[i]) ? 1 : 0;
  }
  result.target = target;
  result.capped = capped;
  return result;
}

unsigned AllocModel::fit_rails(const AllocInputs& in, const HTable& table, int core, unsigned cap, unsigned base,
                               uint64_t target, bool* over_target) const {
  unsigned ratio = 0;
  for (int k = 5; k >= 0; --k) {
    unsigned next = ratio + (1u << k);
    if (next > cap) continue;
    bool within = core_current(in, table, core, next) <= target;
    if (next <= base || within) ratio = next;
    if (next <= base && !within && over_target) *over_target = true;
  }
  return ratio;
}

unsigned AllocModel::linear_fit(const AllocInputs& in, const HTable& table, int core, unsigned cap,
                                uint64_t target) const {
  unsigned ratio = cap;
  while (ratio > 0 && core_current(in, table, core, ratio) > target) --ratio;
  return ratio;
}

AllocResult AllocModel::run_rails(const AllocInputs& in, uint32_t budget) const {
  const int    n     = in.cores();
  const HTable table = h_table(in);
  AllocResult  result;
  result.min_feasible = min_feasible_rails(in, table);
  result.budget       = budget;
  auto cost = [&](int i, unsigned ratio) { return core_current(in, table, i, ratio); };

  // Limits of the run
  const unsigned low  = lowest_rail(in);
  const unsigned rmax = static_cast<unsigned>(std::max(0, highest_legal_rail(in, in.vmax)));
  std::vector<unsigned> request(n), floor(n);
  unsigned              top_floor = 0;
  for (int i = 0; i < n; ++i) {
    request[i] = std::min(std::max(in.request[i], in.ratio_min), rmax);
    floor[i]   = std::min(std::max(in.floor[i], in.ratio_min), request[i]);
    top_floor  = std::max(top_floor, floor[i]);
  }

  // Floor test in watts at the rail the floors need
  unsigned floor_code = std::max(low, rail_need(in, top_floor));
  uint64_t floor_cost = 0;
  for (int i = 0; i < n; ++i) floor_cost += cost(i, floor[i]);
  std::vector<unsigned> base = floor;
  if (!fits_watts(floor_cost, floor_code, budget)) {
    result.floor_conflict = true;
    base.assign(n, in.ratio_min);
  }
  result.floor_code = floor_code;

  // Search over ratios, so every code tried is some n(r)
  int lo_start = std::max(0, highest_legal_rail(in, low));
  int lo       = lo_start;
  int hi       = static_cast<int>(rmax);
  while (lo < hi) {
    int        middle = lo + ((hi - lo + 1) >> 1);
    unsigned   code   = rail_need(in, static_cast<unsigned>(middle));
    Allocation trial  = allocate_rails(in, table, budget, code, base, request);
    ++result.trials;
    unsigned threshold = lowest_needing_rail(in, code);
    bool     answer    = false;
    bool     by_cost   = false;
    bool     linear    = false;
    if (trial.fits) {
      for (int i = 0; i < n; ++i) {
        bool within  = cost(i, threshold) <= trial.target[i];
        bool reached = trial.capped[i] || threshold <= std::min(base[i], request[i]) || within;
        answer  = answer || (threshold <= request[i] && reached);
        by_cost = by_cost || (threshold <= request[i] && within);
        unsigned top = trial.capped[i] ? request[i] : linear_fit(in, table, i, request[i], trial.target[i]);
        linear       = linear || top >= threshold;
      }
    }
    result.trials_by_rule += answer && !by_cost ? 1 : 0;
    result.trials_unlike_linear += answer != linear ? 1 : 0;
    result.freed_clamped += trial.freed_clamped ? 1 : 0;
    if (answer) {
      lo = middle;
    } else {
      hi = middle - 1;
    }
  }
  unsigned rail = lo == lo_start ? low : rail_need(in, static_cast<unsigned>(lo));
  result.rail   = rail;

  // Allocation at the chosen code
  std::vector<unsigned> cap(n);
  int                   legal = std::max(0, highest_legal_rail(in, rail));
  for (int i = 0; i < n; ++i) cap[i] = std::min<int>(request[i], legal);
  Allocation chosen       = allocate_rails(in, table, budget, rail, base, cap);
  result.current_budget   = current_budget(budget, rail);
  result.final_fits       = chosen.fits;
  result.ratio            = chosen.ratio;
  result.base_over_target = chosen.base_over_target;
  result.fit_below_linear = chosen.fit_below_linear;
  result.freed_clamped += chosen.freed_clamped ? 1 : 0;

  // Final check: the excess over the current budget, cores stepped down
  // from the last
  uint64_t granted = 0;
  for (int i = 0; i < n; ++i) granted += cost(i, result.ratio[i]);
  if (!fits_watts(granted, rail, budget)) {
    int64_t excess = static_cast<int64_t>(granted) - static_cast<int64_t>(result.current_budget);
    for (int j = n - 1; j >= 0 && excess > 0; --j) {
      int64_t present = static_cast<int64_t>(cost(j, result.ratio[j]));
      result.stepped_down = true;
      if (present < excess) {
        result.ratio[j] = 0;
        excess -= present;
        continue;
      }
      unsigned ratio  = fit_rails(in, table, j, result.ratio[j], 0, static_cast<uint64_t>(present - excess));
      result.ratio[j] = ratio;
      excess -= present - static_cast<int64_t>(cost(j, ratio));
      break;
    }
    granted = 0;
    for (int i = 0; i < n; ++i) granted += cost(i, result.ratio[i]);
  }
  result.granted_current = granted;
  result.granted_sum     = watts_up(granted, rail);
  result.granted         = result.granted_sum;
  return result;
}

// ============================================================================
// Capping controller
// ============================================================================
LimitGroup LimitGroup::from_words(const std::array<uint32_t, 12>& words) {
  LimitGroup group;
  group.short_limit    = words[0] & 0xFFFFFu;
  group.long_limit     = words[1] & 0xFFFFFu;
  group.thermal_limit  = words[2] & 0xFFu;
  group.budget_max     = words[5] & 0xFFFFFu;
  group.short_gain     = words[6];
  group.long_gain      = words[7];
  group.thermal_gain   = words[8];
  group.short_margin   = words[9] & 0xFFFFFu;
  group.long_margin    = words[10] & 0xFFFFFu;
  group.thermal_margin = words[11] & 0xFFu;
  return group;
}

void CapModel::reset() {
  trim_.fill(0);
  level_ = 0;
}

CapResult CapModel::run(const CapInputs& held, const LimitGroup& limits, uint32_t min_feasible) {
  struct Loop {
    int64_t  measured;
    int64_t  setpoint;
    int64_t  feed;
    uint32_t gain;
    int      shift;
  };
  const std::array<Loop, kLoops> loops = {{
      {held.short_avg, static_cast<int64_t>(limits.short_limit) - limits.short_margin, limits.short_limit,
       limits.short_gain, 8},
      {held.long_avg, static_cast<int64_t>(limits.long_limit) - limits.long_margin, limits.long_limit,
       limits.long_gain, 8},
      {held.max_temp, (static_cast<int64_t>(limits.thermal_limit) - limits.thermal_margin) * 16,
       limits.budget_max, limits.thermal_gain, 4},
  }};

  // Loop outputs
  CapResult               result;
  std::array<int64_t, 3>  error{};
  for (int k = 0; k < kLoops; ++k) {
    const Loop& loop = loops[k];
    int64_t     kp   = loop.gain >> 16;
    error[k]         = clamp64(loop.setpoint - loop.measured, -32768, 32767);
    int64_t proportional = floor_shift(kp * error[k], loop.shift);
    result.output[k]     = loop.feed + proportional + floor_shift(trim_[k], 8);
  }

  // Budget and limiting loop, ties to the first loop
  int minimum = 0;
  for (int k = 1; k < kLoops; ++k) {
    if (result.output[k] < result.output[minimum]) minimum = k;
  }
  int64_t lowest  = result.output[minimum];
  int64_t clipped = std::min<int64_t>(limits.budget_max, lowest);
  int64_t budget  = std::max<int64_t>(min_feasible, clipped);
  result.budget        = static_cast<uint32_t>(budget);
  result.limiting_loop = lowest > limits.budget_max ? 0u : static_cast<unsigned>(minimum + 1);

  // Cap throttle
  bool at_minimum = budget == min_feasible;
  if (at_minimum && held.short_avg > limits.short_limit && level_ < 7) {
    ++level_;
    result.cap_rise = true;
  } else if (!at_minimum && level_ > 0) {
    --level_;
  }
  result.cap_level = level_;

  // Trims
  int64_t bound = static_cast<int64_t>(limits.budget_max) * 256;
  for (int k = 0; k < kLoops; ++k) {
    int64_t ki   = loops[k].gain & 0xFFFFu;
    int64_t step = floor_shift(ki * error[k], loops[k].shift);
    int64_t cut  = clamp64(step - (result.output[k] - budget) * 256, std::min<int64_t>(0, step),
                           std::max<int64_t>(0, step));
    trim_[k] = clamp64(trim_[k] + cut, -bound, bound);
  }
  return result;
}

// ============================================================================
// Control path of one period
// ============================================================================
ControlResult control_period(const AllocModel& alloc, CapModel& cap, const AllocInputs& in,
                             const CapInputs& held, const LimitGroup& limits) {
  ControlResult result;
  uint32_t      min_feasible = alloc.min_feasible(in);
  result.cap                 = cap.run(held, limits, min_feasible);
  result.alloc               = alloc.run(in, result.cap.budget);
  return result;
}
