// ============================================================================
// ref_interval.h : interval power path reference model
// ============================================================================
#pragma once

#include <array>
#include <cstdint>
#include <vector>

#include "func_eval_model.h"

// ----------------------------------------------------------------------------
// Inputs of one interval
// ----------------------------------------------------------------------------
// Registers the interval path works under
struct IntervalConfig {
  static constexpr int kEvents = 24;
  std::array<uint32_t, kEvents> weights{};  // active event weights
  uint32_t power_scale  = 0x100;
  unsigned short_shift  = 0x08;
  unsigned long_shift   = 0x0E;
  uint32_t l0           = 0x200;
  int32_t  coef_t       = 0;  // signed, 16 fraction bits per degree
  int32_t  coef_v       = 0;  // signed, 16 fraction bits per code
  unsigned t0           = 0x41;
  unsigned v0           = 0xB4;
  uint32_t peak_current = 0x19000;
  uint32_t current_hyst = 0x00A00;

  static IntervalConfig reset_values();
  bool operator==(const IntervalConfig& other) const;
  bool operator!=(const IntervalConfig& other) const { return !(*this == other); }
};

// Operating point of cycle 0 and the drained snapshots of the interval
struct IntervalSample {
  unsigned                                  vcode = 120;
  std::vector<unsigned>                     core_vcode;  // acknowledged core codes, per-core rails only
  std::vector<unsigned>                     ratio;
  std::vector<unsigned>                     temp;  // filtered, 8.4
  std::vector<bool>                         complete;
  std::vector<std::array<uint16_t, 24>>     counts;
};

// ----------------------------------------------------------------------------
// Results
// ----------------------------------------------------------------------------
struct CoreEstimate {
  uint64_t act_sum    = 0;
  uint32_t dyn        = 0;
  uint32_t leak       = 0;
  bool     stale      = false;
  unsigned ratio      = 0;
  int64_t  exponent   = 0;  // X, 16 fraction bits
  unsigned vcode       = 0;  // voltage code the core ran at
  uint32_t current     = 0;  // I_k, per-core rails only
  uint32_t temp_factor = 0;  // L0 x 2^(a(T - T0)), per-core rails only
};

struct IntervalEstimate {
  std::vector<CoreEstimate> cores;
  unsigned                  vcode     = 0;
  uint64_t                  dyn_sum   = 0;
  uint64_t                  leak_sum  = 0;
  uint64_t                  current_sum = 0;  // sum of I_k, per-core rails only
  uint32_t                  pkg_power = 0;
  uint32_t                  current   = 0;
};

// Results held at a control-period boundary
struct HeldSet {
  std::vector<CoreEstimate> cores;
  uint32_t                  pkg_power = 0;
  uint32_t                  current   = 0;
  uint32_t                  short_avg = 0;
  uint32_t                  long_avg  = 0;
  unsigned                  vcode     = 0;
  unsigned                  rail_floor = 0;  // sequencer's rail floor at the boundary
};

// ============================================================================
// Model
// ============================================================================
class RefInterval {
 public:
  static constexpr uint32_t kPowerMax   = (1u << 20) - 1;
  static constexpr int      kAvgFrac    = 20;
  static constexpr unsigned kShiftMax   = 20;

  RefInterval(int num_cores, bool current_limit_en, bool core_rail_en = false);

  // Block reset: sums, averages, energy, throttle and held set cleared
  void reset();

  // Results of one interval from its sample, without changing the model
  IntervalEstimate estimate(const IntervalSample& sample, const IntervalConfig& config) const;

  // Package current of a package power at a rail code
  uint32_t current(uint32_t pkg_power, unsigned vcode) const;
  // Current drawn by a power at a voltage code, I = P x 1/V
  uint32_t current_at(uint64_t power, unsigned vcode) const;
  // Package power of a package current at the rail code, P = V x I
  static uint32_t rail_power(uint64_t current, unsigned vcode);
  // Throttle state after an interval with this current, from the state now
  bool throttle_after(uint32_t current, const IntervalConfig& config) const;

  // Closes an interval with its package power and current
  void commit(const IntervalEstimate& estimate, uint32_t pkg_power, uint32_t current,
              const IntervalConfig& config);
  // Copies the last closed interval into the held set, with the rail floor
  // the sequencer reports in the boundary cycle
  void boundary(unsigned rail_floor = 0);

  // State
  uint64_t       last_sum(int core) const { return last_sum_[core]; }
  uint32_t       short_avg() const { return static_cast<uint32_t>(short_acc_ >> kAvgFrac); }
  uint32_t       long_avg() const { return static_cast<uint32_t>(long_acc_ >> kAvgFrac); }
  uint64_t       energy() const { return energy_; }
  bool           throttle_on() const { return throttle_on_; }
  uint32_t       pkg_power() const { return last_.pkg_power; }
  uint32_t       pkg_current() const { return last_.current; }
  const HeldSet& held() const { return held_; }
  uint64_t       intervals() const { return intervals_; }
  const FuncEvalModel& evaluator() const { return evaluator_; }
  bool           core_rail_en() const { return core_rail_en_; }

  // Arithmetic steps, exposed for the tests that aim at their edges
  static uint32_t dynamic_power(uint64_t act_sum, unsigned vcode, unsigned ratio, uint32_t power_scale);
  static int64_t  exponent(unsigned temp, unsigned vcode, const IntervalConfig& config);
  static uint32_t leakage(uint32_t l0, uint32_t exp2, int64_t exponent);
  static int64_t  temp_exponent(unsigned temp, const IntervalConfig& config);
  uint32_t        exp2_scaled(uint32_t l0, int64_t exponent) const;  // L0 x 2^(X / 2^16)
  static uint32_t sat20(uint64_t value) { return value > kPowerMax ? kPowerMax : static_cast<uint32_t>(value); }

 private:
  int                   num_cores_;
  bool                  current_limit_en_;
  bool                  core_rail_en_;
  FuncEvalModel         evaluator_;
  std::vector<uint64_t> last_sum_;
  int64_t               short_acc_   = 0;
  int64_t               long_acc_    = 0;
  uint64_t              energy_      = 0;
  bool                  throttle_on_ = false;
  uint64_t              intervals_   = 0;
  HeldSet               last_;  // results of the last closed interval
  HeldSet               held_;
};
