// ============================================================================
// ref_alloc_rail.cpp : allocation model with per-core rails
// ============================================================================
#include "ref_alloc_rail.h"

#include <algorithm>

namespace {

int bit_length(uint64_t value) {
  int length = 0;
  for (; value != 0; value >>= 1) ++length;
  return length;
}

int floor_log2(uint64_t value) { return value == 0 ? 0 : bit_length(value) - 1; }

// Shift right rounding toward minus infinity
int64_t floor_shift(int64_t value, int shift) {
  if (value >= 0) return value >> shift;
  return -((-value + (int64_t{1} << shift) - 1) >> shift);
}

// floor(value x 2^shift), saturated at limit
uint64_t scale_pow2(unsigned __int128 value, int64_t shift, uint64_t limit) {
  if (value == 0) return 0;
  if (shift >= 0) {
    if (shift >= 64) return limit;
    unsigned __int128 wide = value << shift;
    if ((wide >> shift) != value || wide > limit) return limit;
    return static_cast<uint64_t>(wide);
  }
  if (-shift >= 128) return 0;
  unsigned __int128 narrow = value >> -shift;
  return narrow > limit ? limit : static_cast<uint64_t>(narrow);
}

uint16_t mantissa(uint64_t value) {
  int e = floor_log2(value);
  return static_cast<uint16_t>(((value << 16) >> e) & 0xFFFFu);
}

}  // namespace

void RailInputs::resize(int cores) {
  act_sum.resize(cores, 0);
  theta.resize(cores, 0);
  request.resize(cores, 8);
  floor.resize(cores, 8);
  weight.resize(cores, 1);
}

RailModel::RailModel(Evaluator exp2, Evaluator recip) : exp2_(std::move(exp2)), recip_(std::move(recip)) {}

// ============================================================================
// Table and limits
// ============================================================================
unsigned RailModel::volt(const RailInputs& in, unsigned ratio) { return in.code[ratio] + in.guard; }

unsigned RailModel::need(const RailInputs& in, unsigned ratio) { return volt(in, ratio) + in.headroom; }

int RailModel::highest_legal(const RailInputs& in, unsigned code) {
  int count = 0;
  for (unsigned r = 0; r < RailInputs::kRatios; ++r) count += need(in, r) <= code ? 1 : 0;
  return count - 1;
}

unsigned RailModel::lowest_needing(const RailInputs& in, unsigned code) {
  if (code == 0) return 0;
  return static_cast<unsigned>(highest_legal(in, code - 1) + 1);
}

unsigned RailModel::rmax(const RailInputs& in) { return static_cast<unsigned>(highest_legal(in, in.vmax)); }

unsigned RailModel::request_of(const RailInputs& in, int core) {
  return std::min(std::max(in.request[core], in.ratio_min), rmax(in));
}

unsigned RailModel::floor_of(const RailInputs& in, int core) {
  return std::min(std::max(in.floor[core], in.ratio_min), request_of(in, core));
}

unsigned RailModel::low_code(const RailInputs& in) {
  return std::max(in.rail_floor, std::min(255u, need(in, in.ratio_min)));
}

RailModel::Table RailModel::build_table(const RailInputs& in) const {
  Table table{};
  for (unsigned r = 0; r < RailInputs::kRatios; ++r) {
    int64_t  v        = volt(in, r);
    int64_t  x        = static_cast<int64_t>(in.coef_v) * (v - static_cast<int64_t>(in.v0));
    int64_t  whole    = floor_shift(x, 16);
    uint16_t fraction = static_cast<uint16_t>(x - whole * 65536);
    uint64_t e_val    = exp2_(fraction);
    int      e        = floor_log2(static_cast<uint64_t>(v));
    uint64_t q_val    = recip_(mantissa(static_cast<uint64_t>(v)));
    uint64_t h        = scale_pow2(static_cast<unsigned __int128>(e_val) * q_val * 200, whole - 20 - e, 65535);
    table[r]          = static_cast<uint32_t>(h);
  }
  return table;
}

uint32_t RailModel::cost(const RailInputs& in, const Table& table, int core, unsigned ratio) {
  if (ratio == 0) return 0;
  uint64_t sum     = in.act_sum[core];
  int      k       = std::max(0, bit_length(sum) - 16);
  uint64_t s16     = sum >> k;
  uint64_t theta   = in.theta[core];
  int      j       = std::max(0, bit_length(theta) - 16);
  uint64_t t16     = theta >> j;
  uint64_t gd      = std::min<uint64_t>(65535, (static_cast<uint64_t>(in.power_scale) * volt(in, ratio) * ratio) >> 8);
  uint64_t dynamic = ((static_cast<unsigned __int128>(s16) * gd * 25) << k) >> 23;
  uint64_t leakage = ((t16 * table[ratio]) << j) >> 12;
  return static_cast<uint32_t>(std::min<uint64_t>(kPowerMax, dynamic + leakage));
}

uint64_t RailModel::budget_current(uint32_t budget, unsigned code) const {
  int      e     = floor_log2(code);
  uint64_t q_val = recip_(mantissa(code));
  return (static_cast<uint64_t>(budget) * 200 * (q_val - 1)) >> (16 + e);
}

uint64_t RailModel::share(uint64_t amount, unsigned weight, uint64_t weight_sum) const {
  if (weight_sum == 0) return 0;
  int               top      = bit_length(weight_sum) - 1;
  uint16_t          m        = static_cast<uint16_t>(((weight_sum << 16) >> top) & 0xFFFFu);
  uint64_t          recip    = recip_(m);
  unsigned __int128 product  = static_cast<unsigned __int128>(amount) * weight * (recip - 1);
  return static_cast<uint64_t>(product >> (16 + top));
}

uint32_t RailModel::watts_up(unsigned code, uint64_t current) {
  uint64_t watts = (static_cast<uint64_t>(code) * current + 199) / 200;
  return static_cast<uint32_t>(std::min<uint64_t>(kPowerMax, watts));
}

// ============================================================================
// Allocation
// ============================================================================
unsigned RailModel::fit(const RailInputs& in, const Table& table, int core, unsigned cap, unsigned base,
                        uint64_t target, bool* base_rule) {
  unsigned ratio = 0;
  for (int k = 5; k >= 0; --k) {
    unsigned candidate = ratio + (1u << k);
    if (candidate > cap) continue;
    bool within = cost(in, table, core, candidate) <= target;
    if (!within && candidate > base) continue;
    if (!within && base_rule != nullptr) *base_rule = true;
    ratio = candidate;
  }
  return ratio;
}

uint32_t RailModel::min_feasible(const RailInputs& in, const Table& table) const {
  uint64_t total = 0;
  for (int i = 0; i < in.cores(); ++i) total += cost(in, table, i, in.ratio_min);
  return watts_up(low_code(in), total);
}

RailModel::Allocation RailModel::allocate(const RailInputs& in, const Table& table, uint32_t budget, unsigned code,
                                          const std::vector<unsigned>& base, const std::vector<unsigned>& cap) const {
  const int n = in.cores();
  std::vector<uint64_t> target(n);
  uint64_t              base_sum = 0;
  for (int i = 0; i < n; ++i) {
    target[i] = cost(in, table, i, std::min(base[i], cap[i]));
    base_sum += target[i];
  }
  Allocation result;
  result.fits          = static_cast<uint64_t>(code) * base_sum <= 200ull * budget;
  uint64_t current     = budget_current(budget, code);
  uint64_t first       = current > base_sum ? std::min<uint64_t>(kPowerMax, current - base_sum) : 0;

  uint64_t weight_all = 0;
  for (int i = 0; i < n; ++i) weight_all += in.weight[i];
  for (int i = 0; i < n; ++i) target[i] += share(first, in.weight[i], weight_all);

  std::vector<bool> capped(n, false);
  uint64_t          freed       = 0;
  uint64_t          weight_open = 0;
  for (int i = 0; i < n; ++i) {
    uint64_t top = cost(in, table, i, cap[i]);
    if (top <= target[i]) {
      capped[i] = true;
      freed += target[i] - top;
    } else {
      weight_open += in.weight[i];
    }
  }
  result.freed_sum     = freed;
  result.freed_limited = freed > kPowerMax && weight_open != 0;
  if (result.freed_limited) {
    const std::array<uint64_t, 2> other{freed, freed & kPowerMax};
    for (int k = 0; k < 2; ++k) {
      result.other_target[k] = target;
      result.other_ratio[k].assign(cap.begin(), cap.end());
      for (int i = 0; i < n; ++i) {
        if (capped[i]) continue;
        result.other_target[k][i] += share(other[k], in.weight[i], weight_open);
        result.other_ratio[k][i] = fit(in, table, i, cap[i], std::min(base[i], cap[i]), result.other_target[k][i]);
      }
    }
  }
  freed = std::min<uint64_t>(freed, kPowerMax);

  result.ratio.assign(n, 0);
  for (int i = 0; i < n; ++i) {
    if (capped[i]) {
      result.ratio[i] = cap[i];
      continue;
    }
    target[i] += share(freed, in.weight[i], weight_open);
    result.ratio[i] = fit(in, table, i, cap[i], std::min(base[i], cap[i]), target[i], &result.base_rule);
  }
  result.target = target;
  result.capped = capped;
  return result;
}

RailResult RailModel::run(const RailInputs& in, const Table& table, uint32_t budget) const {
  const int  n = in.cores();
  RailResult result;
  result.min_feasible = min_feasible(in, table);
  result.low_code     = low_code(in);

  std::vector<unsigned> request(n), floor(n);
  unsigned              top_floor = 0;
  const unsigned        top       = rmax(in);
  for (int i = 0; i < n; ++i) {
    request[i] = request_of(in, i);
    floor[i]   = floor_of(in, i);
    top_floor  = std::max(top_floor, floor[i]);
  }

  // Floors at the code they need, in watts
  unsigned floor_code = std::max(result.low_code, std::min(255u, need(in, top_floor)));
  uint64_t floor_sum  = 0;
  for (int i = 0; i < n; ++i) floor_sum += cost(in, table, i, floor[i]);
  std::vector<unsigned> base = floor;
  if (static_cast<uint64_t>(floor_code) * floor_sum > 200ull * budget) {
    result.floor_conflict = true;
    base.assign(n, in.ratio_min);
  }
  result.floor_code = floor_code;

  // Search over ratios
  int  low    = highest_legal(in, result.low_code);
  int  high   = static_cast<int>(top);
  bool raised = false;
  while (low < high) {
    int        middle = low + ((high - low + 1) >> 1);
    unsigned   code   = need(in, static_cast<unsigned>(middle));
    Allocation trial  = allocate(in, table, budget, code, base, request);
    ++result.trials;
    unsigned threshold = lowest_needing(in, code);

    // A core reaches the trial's ratio when it is capped, when the ratio is
    // at or below its base, or when it can afford the ratio at its target
    auto answer_at = [&](const std::vector<uint64_t>& targets) {
      bool yes = false;
      for (int i = 0; i < n && trial.fits; ++i) {
        bool rule = trial.capped[i] || threshold <= std::min(base[i], request[i]);
        yes       = yes || (threshold <= request[i] && (rule || cost(in, table, i, threshold) <= targets[i]));
      }
      return yes;
    };
    bool answer  = answer_at(trial.target);
    bool reached = false;
    for (int i = 0; i < n && trial.fits; ++i) reached = reached || trial.ratio[i] >= threshold;
    result.trial_differs = result.trial_differs || answer != reached;

    // Answers of the trial with A2 unlimited or wrapped
    result.freed_peak = std::max(result.freed_peak, trial.freed_sum);
    if (trial.fits && trial.freed_limited) {
      result.freed_limited = true;
      result.freed_unlimited |= answer_at(trial.other_target[0]) != answer;
      result.freed_wrapped |= answer_at(trial.other_target[1]) != answer;
    }
    if (answer) {
      low    = middle;
      raised = true;
    } else {
      high = middle - 1;
    }
  }
  unsigned rail = raised ? need(in, static_cast<unsigned>(low)) : result.low_code;
  result.rail   = rail;

  // Allocation at the chosen code
  std::vector<unsigned> cap(n);
  int                   legal = highest_legal(in, rail);
  for (int i = 0; i < n; ++i) cap[i] = static_cast<unsigned>(std::min<int>(static_cast<int>(request[i]), legal));
  Allocation chosen = allocate(in, table, budget, rail, base, cap);
  result.ratio      = chosen.ratio;
  result.base_rule  = chosen.base_rule;
  result.freed_peak = std::max(result.freed_peak, chosen.freed_sum);
  if (chosen.freed_limited) {
    result.freed_limited = true;
    result.freed_unlimited |= chosen.other_ratio[0] != chosen.ratio;
    result.freed_wrapped |= chosen.other_ratio[1] != chosen.ratio;
  }

  // Final check in watts, steps in current
  uint64_t current = 0;
  for (int i = 0; i < n; ++i) current += cost(in, table, i, result.ratio[i]);
  if (static_cast<uint64_t>(rail) * current > 200ull * budget) {
    int64_t excess = static_cast<int64_t>(current) - static_cast<int64_t>(budget_current(budget, rail));
    for (int j = n - 1; j >= 0 && excess > 0; --j) {
      int64_t present = cost(in, table, j, result.ratio[j]);
      result.stepped_down = true;
      if (present < excess) {
        result.ratio[j] = 0;
        excess -= present;
        current -= static_cast<uint64_t>(present);
        continue;
      }
      unsigned old    = result.ratio[j];
      uint64_t limit  = static_cast<uint64_t>(present - excess);
      unsigned ratio  = fit(in, table, j, old, 0, limit);
      int64_t stepped = cost(in, table, j, ratio);

      // Cost shape below the old ratio, for the bench's counts
      unsigned highest = old;
      while (highest > 0 && cost(in, table, j, highest) > limit) --highest;
      for (unsigned r = 2; r <= old; ++r)
        result.step_falling = result.step_falling || cost(in, table, j, r) < cost(in, table, j, r - 1);
      result.step_differs = highest != ratio;

      result.ratio[j] = ratio;
      excess -= present - stepped;
      current -= static_cast<uint64_t>(present - stepped);
      break;
    }
  }
  result.current     = current;
  result.granted_sum = watts_up(rail, current);
  return result;
}
