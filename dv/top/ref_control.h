// ============================================================================
// ref_control.h : allocation and capping reference model
// ============================================================================
#pragma once

#include <array>
#include <cstdint>
#include <functional>
#include <vector>

// ============================================================================
// Allocator
// ============================================================================
// Values a run samples in its first cycle
struct AllocInputs {
  static constexpr int kRatios = 64;

  // Held set
  std::vector<uint64_t> act_sum;  // S_i
  std::vector<uint32_t> leak;     // L_i
  unsigned              held_vcode = 0;

  // CORE_REQ per core
  std::vector<unsigned> request;
  std::vector<unsigned> floor;
  std::vector<unsigned> weight;

  // Active V/F group
  std::array<unsigned, kRatios> code{};
  unsigned guard     = 4;
  unsigned vmax      = 240;
  unsigned ratio_min = 8;

  uint32_t power_scale = 0x100;
  int32_t  coef_v      = 0;

  // Per-core rails: held temperature factors, HEADROOM, LEAK_REF.V0 and
  // the held rail floor
  bool                  core_rail = false;
  std::vector<uint32_t> temp_factor;  // Theta_i
  unsigned              headroom   = 8;
  unsigned              v0         = 0xB4;
  unsigned              rail_floor = 0;

  int  cores() const { return static_cast<int>(act_sum.size()); }
  void resize(int cores);
  // Reset V/F group, CORE_REQ reset values, empty held set
  static AllocInputs reset_values(int cores);
};

struct AllocResult {
  uint32_t              min_feasible  = 0;
  uint32_t              budget        = 0;
  std::vector<unsigned> ratio;
  uint64_t              granted       = 0;  // G, unsaturated
  uint32_t              granted_sum   = 0;  // sat20(G)
  bool                  floor_conflict = false;
  unsigned              rail          = 0;  // c*
  unsigned              floor_code    = 0;  // c_f
  unsigned              trials        = 0;
  bool                  final_fits    = false;  // allocation at c* before the final check
  bool                  stepped_down  = false;  // the final check changed a ratio
  // Per-core rails
  uint64_t              current_budget  = 0;  // Bc(c*)
  uint64_t              granted_current = 0;  // J after the final check
  // Per-core rails, rules that decided the run, and where the linear
  // searches of release 1.0 would have decided otherwise
  unsigned              base_over_target     = 0;  // cores whose fit at c* took a base ratio above t_i
  unsigned              trials_by_rule       = 0;  // trials answered yes with no core passing the cost test
  unsigned              freed_clamped        = 0;  // allocations with A2 limited to 2^20 - 1
  unsigned              fit_below_linear     = 0;  // cores whose fit at c* is below the linear fit
  unsigned              trials_unlike_linear = 0;  // trials answered otherwise on linear-fit ratios
};

// H(r), leakage current per watt of temperature factor at V(r), 12
// fraction bits, which need not rise with r
using HTable = std::array<uint64_t, 64>;

class AllocModel {
 public:
  // Evaluator results, 17 bits in 1.16, by function argument
  using Evaluator = std::function<uint32_t(uint16_t arg)>;
  static constexpr uint32_t kPowerMax = (1u << 20) - 1;

  AllocModel(Evaluator exp2, Evaluator recip);

  uint32_t    min_feasible(const AllocInputs& in) const;
  AllocResult run(const AllocInputs& in, uint32_t budget) const;

  struct Allocation {
    std::vector<unsigned> ratio;
    std::vector<uint64_t> target;  // t_i at the end (per-core rails)
    std::vector<bool>     capped;  // per-core rails
    bool                  fits = false;
    unsigned              base_over_target = 0;  // per-core rails
    bool                  freed_clamped    = false;
    unsigned              fit_below_linear = 0;
  };

  // Arithmetic of the allocation rules, for the tests that aim at edges
  static uint32_t dynamic_power(uint64_t act_sum, unsigned vcode, unsigned ratio, uint32_t power_scale);
  uint32_t        leakage_at(const AllocInputs& in, unsigned vcode) const;  // Lr(c)
  uint64_t        share(uint64_t amount, unsigned weight, uint64_t weight_sum) const;
  static unsigned need(const AllocInputs& in, unsigned ratio);
  static int      highest_legal(const AllocInputs& in, unsigned vcode);  // R(x), -1 when none
  static unsigned lowest_needing(const AllocInputs& in, unsigned vcode);  // rho(x)
  static unsigned rmax(const AllocInputs& in);
  static unsigned clamped_request(const AllocInputs& in, int core);  // q_i
  static unsigned clamped_floor(const AllocInputs& in, int core);    // f_i
  static uint32_t sat20(uint64_t value) { return value > kPowerMax ? kPowerMax : static_cast<uint32_t>(value); }

  // Per-core rails
  HTable          h_table(const AllocInputs& in) const;
  uint64_t        core_current(const AllocInputs& in, const HTable& table, int core, unsigned ratio) const;  // I(r, i)
  uint64_t        current_budget(uint32_t budget, unsigned vcode) const;  // Bc(c)
  static bool     fits_watts(uint64_t current, unsigned vcode, uint32_t budget);  // c x J <= 200 x B
  static uint32_t watts_up(uint64_t current, unsigned vcode);  // ceil(c x J / 200), saturated
  static unsigned rail_need(const AllocInputs& in, unsigned ratio);  // n(r)
  static int      highest_legal_rail(const AllocInputs& in, unsigned rail);  // R(x), -1 when none
  static unsigned lowest_needing_rail(const AllocInputs& in, unsigned rail);  // rho(x)
  static unsigned lowest_rail(const AllocInputs& in);  // c_lo

 private:
  uint32_t    min_feasible_rails(const AllocInputs& in, const HTable& table) const;
  AllocResult run_rails(const AllocInputs& in, uint32_t budget) const;
  Allocation  allocate_rails(const AllocInputs& in, const HTable& table, uint32_t budget, unsigned rail,
                             const std::vector<unsigned>& base, const std::vector<unsigned>& cap) const;
  // Fit by bit search, no base test at base 0. Sets over_target when the
  // base test took a ratio whose cost is above the target.
  unsigned    fit_rails(const AllocInputs& in, const HTable& table, int core, unsigned cap, unsigned base,
                        uint64_t target, bool* over_target = nullptr) const;
  // Highest ratio at or below cap with I <= target, the fit of release 1.0,
  // for the counters alone
  unsigned    linear_fit(const AllocInputs& in, const HTable& table, int core, unsigned cap, uint64_t target) const;

  Allocation allocate(const AllocInputs& in, uint32_t budget, unsigned vcode,
                      const std::vector<unsigned>& base, const std::vector<unsigned>& cap) const;

  Evaluator exp2_;
  Evaluator recip_;
};

// ============================================================================
// Capping controller
// ============================================================================
// Active limit group, field values
struct LimitGroup {
  uint32_t short_limit    = 0x0C800;
  uint32_t long_limit     = 0x0AF00;
  uint32_t thermal_limit  = 0x87;
  uint32_t budget_max     = 0x19000;
  uint32_t short_gain     = 0x1F000000u;
  uint32_t long_gain      = 0x1F000000u;
  uint32_t thermal_gain   = 0x40008000u;
  uint32_t short_margin   = 0x00100;
  uint32_t long_margin    = 0x00100;
  uint32_t thermal_margin = 0x02;

  // From the twelve limit words in register order
  static LimitGroup from_words(const std::array<uint32_t, 12>& words);
};

// Held values the controller reads
struct CapInputs {
  uint32_t short_avg = 0;
  uint32_t long_avg  = 0;
  uint32_t max_temp  = 0;  // 8.4
};

struct CapResult {
  uint32_t budget        = 0;
  unsigned limiting_loop = 0;  // 0 none, 1 short, 2 long, 3 thermal
  unsigned cap_level     = 0;
  bool     cap_rise      = false;
  std::array<int64_t, 3> output{};  // U per loop
};

class CapModel {
 public:
  static constexpr int kLoops = 3;

  void      reset();
  CapResult run(const CapInputs& held, const LimitGroup& limits, uint32_t min_feasible);

  unsigned cap_level() const { return level_; }
  int64_t  trim(int loop) const { return trim_[loop]; }

 private:
  std::array<int64_t, kLoops> trim_{};
  unsigned                    level_ = 0;
};

// ============================================================================
// Control path of one period
// ============================================================================
struct ControlResult {
  CapResult   cap;
  AllocResult alloc;
};

// MF, then the budget from the controller, then the allocation
ControlResult control_period(const AllocModel& alloc, CapModel& cap, const AllocInputs& in,
                             const CapInputs& held, const LimitGroup& limits);
