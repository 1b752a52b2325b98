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
