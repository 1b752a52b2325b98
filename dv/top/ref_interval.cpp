// ============================================================================
// ref_interval.cpp : interval power path reference model
// ============================================================================
#include "ref_interval.h"

#include <algorithm>

namespace {

// Shift right rounding toward minus infinity
int64_t floor_shift(int64_t value, int shift) {
  if (value >= 0) return value >> shift;
  int64_t magnitude = -value;
  return -((magnitude + (int64_t{1} << shift) - 1) >> shift);
}

int bit_length(uint64_t value) {
  int length = 0;
  while (value != 0) {
    ++length;
    value >>= 1;
  }
  return length;
}

}  // namespace

// ============================================================================
// Configuration
// ============================================================================
IntervalConfig IntervalConfig::reset_values() {
  IntervalConfig config;
  config.weights.fill(1);
  return config;
}

bool IntervalConfig::operator==(const IntervalConfig& other) const {
  return weights == other.weights && power_scale == other.power_scale &&
         short_shift == other.short_shift && long_shift == other.long_shift && l0 == other.l0 &&
         coef_t == other.coef_t && coef_v == other.coef_v && t0 == other.t0 && v0 == other.v0 &&
         peak_current == other.peak_current && current_hyst == other.current_hyst;
}

// ============================================================================
// Model
// ============================================================================
RefInterval::RefInterval(int num_cores, bool current_limit_en, bool core_rail_en)
    : num_cores_(num_cores), current_limit_en_(current_limit_en), core_rail_en_(core_rail_en) {
  reset();
}

void RefInterval::reset() {
  last_sum_.assign(num_cores_, 0);
  short_acc_   = 0;
  long_acc_    = 0;
  energy_      = 0;
  throttle_on_ = false;
  intervals_   = 0;
  last_        = HeldSet{};
  last_.cores.assign(num_cores_, CoreEstimate{});
  held_ = last_;
}

// ----------------------------------------------------------------------------
// Arithmetic steps
// ----------------------------------------------------------------------------
uint32_t RefInterval::dynamic_power(uint64_t act_sum, unsigned vcode, unsigned ratio,
                                    uint32_t power_scale) {
  uint64_t square = static_cast<uint64_t>(vcode) * vcode;
  uint64_t scaled = std::min<uint64_t>(65535, (static_cast<uint64_t>(power_scale) * (square >> 4)) >> 8);
  uint64_t factor = std::min<uint64_t>(4095, (scaled * ratio) >> 6);
  int      shift  = std::max(0, bit_length(act_sum) - 16);
  uint64_t top    = act_sum >> shift;
  return sat20(((top * factor) << shift) >> 16);
}

int64_t RefInterval::exponent(unsigned temp, unsigned vcode, const IntervalConfig& config) {
  int64_t delta_t = static_cast<int64_t>(temp) - static_cast<int64_t>(config.t0) * 16;
  int64_t delta_v = static_cast<int64_t>(vcode) - static_cast<int64_t>(config.v0);
  return floor_shift(config.coef_t * delta_t + (config.coef_v * delta_v) * 16, 4);
}

uint32_t RefInterval::leakage(uint32_t l0, uint32_t exp2, int64_t exponent) {
  int64_t  whole   = floor_shift(exponent, 16);
  uint64_t product = static_cast<uint64_t>(l0) * exp2;
  if (product == 0) return 0;
  if (whole >= 0) {
    if (whole > 40) return kPowerMax;
    unsigned __int128 wide = static_cast<unsigned __int128>(product) << whole;
    wide >>= 16;
    return wide > kPowerMax ? kPowerMax : static_cast<uint32_t>(wide);
  }
  int64_t shift = 16 - whole;
  if (shift >= 64) return 0;
  return sat20(product >> shift);
}

int64_t RefInterval::temp_exponent(unsigned temp, const IntervalConfig& config) {
  int64_t delta_t = static_cast<int64_t>(temp) - static_cast<int64_t>(config.t0) * 16;
  return floor_shift(config.coef_t * delta_t, 4);
}

uint32_t RefInterval::exp2_scaled(uint32_t l0, int64_t exponent) const {
  int64_t  whole    = floor_shift(exponent, 16);
  uint16_t fraction = static_cast<uint16_t>(exponent - whole * 65536);
  return leakage(l0, evaluator_.eval(FuncEvalModel::kExp2, fraction), exponent);
}

uint32_t RefInterval::current_at(uint64_t power, unsigned vcode) const {
  if (vcode == 0) return kPowerMax;
  int      top      = bit_length(vcode) - 1;
  uint32_t mantissa = static_cast<uint32_t>((static_cast<uint64_t>(vcode) << 16) >> top) - 65536u;
  uint16_t arg      = static_cast<uint16_t>(mantissa);
  uint32_t recip    = evaluator_.eval(FuncEvalModel::kRecip, arg);
  unsigned __int128 product = static_cast<unsigned __int128>(power) * recip * 200u;
  unsigned __int128 value   = product >> (16 + top);
  return value > kPowerMax ? kPowerMax : static_cast<uint32_t>(value);
}

uint32_t RefInterval::rail_power(uint64_t current, unsigned vcode) {
  uint64_t volts = (4096u * static_cast<uint64_t>(vcode)) / 25u;  // 15 fraction bits
  return sat20((current * volts) >> 15);
}

uint32_t RefInterval::current(uint32_t pkg_power, unsigned vcode) const {
  if (!current_limit_en_) return 0;
  return current_at(pkg_power, vcode);
}

bool RefInterval::throttle_after(uint32_t current, const IntervalConfig& config) const {
  if (!current_limit_en_) return false;
  uint32_t release = config.peak_current > config.current_hyst ? config.peak_current - config.current_hyst : 0;
  if (current > config.peak_current) return true;
  if (current < release) return false;
  return throttle_on_;
}

// ----------------------------------------------------------------------------
// One interval
// ----------------------------------------------------------------------------
IntervalEstimate RefInterval::estimate(const IntervalSample& sample, const IntervalConfig& config) const {
  IntervalEstimate result;
  result.vcode = sample.vcode;
  result.cores.resize(num_cores_);

  for (int c = 0; c < num_cores_; ++c) {
    CoreEstimate& core = result.cores[c];
    core.stale = !sample.complete[c];
    core.ratio = sample.ratio[c];
    core.vcode = core_rail_en_ ? sample.core_vcode[c] : sample.vcode;

    // Activity sum and dynamic power
    if (core.stale) {
      core.act_sum = last_sum_[c];
    } else {
      uint64_t sum = 0;
      for (int e = 0; e < IntervalConfig::kEvents; ++e)
        sum += static_cast<uint64_t>(sample.counts[c][e]) * config.weights[e];
      core.act_sum = sum;
    }
    core.dyn = dynamic_power(core.act_sum, core.vcode, core.ratio, config.power_scale);

    // Leakage
    core.exponent = exponent(sample.temp[c], core.vcode, config);
    core.leak     = exp2_scaled(config.l0, core.exponent);

    // Core current and temperature factor
    if (core_rail_en_) {
      core.current     = current_at(sat20(static_cast<uint64_t>(core.dyn) + core.leak), core.vcode);
      core.temp_factor = exp2_scaled(config.l0, temp_exponent(sample.temp[c], config));
      result.current_sum += core.current;
    }

    result.dyn_sum += core.dyn;
    result.leak_sum += core.leak;
  }

  // Package power: the sum of the cores on a shared rail, the rail voltage
  // times the package current with per-core rails
  if (core_rail_en_) {
    result.current   = sat20(result.current_sum);
    result.pkg_power = rail_power(result.current, sample.vcode);
  } else {
    result.pkg_power = sat20(result.dyn_sum + result.leak_sum);
    result.current   = current(result.pkg_power, sample.vcode);
  }
  return result;
}

void RefInterval::commit(const IntervalEstimate& estimate, uint32_t pkg_power, uint32_t current,
                         const IntervalConfig& config) {
  for (int c = 0; c < num_cores_; ++c) {
    if (!estimate.cores[c].stale) last_sum_[c] = estimate.cores[c].act_sum;
  }

  // Window averages and energy
  int64_t  target      = static_cast<int64_t>(pkg_power) << kAvgFrac;
  unsigned short_shift = std::min(kShiftMax, config.short_shift);
  unsigned long_shift  = std::min(kShiftMax, config.long_shift);
  short_acc_ += floor_shift(target - short_acc_, static_cast<int>(short_shift));
  long_acc_ += floor_shift(target - long_acc_, static_cast<int>(long_shift));
  energy_ += pkg_power;

  throttle_on_ = throttle_after(current, config);
  ++intervals_;

  last_.cores     = estimate.cores;
  last_.pkg_power = pkg_power;
  last_.current   = current;
  last_.short_avg = short_avg();
  last_.long_avg  = long_avg();
  last_.vcode     = estimate.vcode;
}

void RefInterval::boundary(unsigned rail_floor) {
  held_            = last_;
  held_.rail_floor = rail_floor;
}
