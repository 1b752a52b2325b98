// ============================================================================
// ref_alloc_rail.h : allocation model with per-core rails
// ============================================================================
#pragma once

#include <array>
#include <cstdint>
#include <functional>
#include <vector>

// Values a run samples in its first cycle
struct RailInputs {
  static constexpr int kRatios = 64;

  // Held set
  std::vector<uint64_t> act_sum;  // S_i
  std::vector<uint32_t> theta;    // Theta_i
  unsigned              rail_floor = 0;

  // CORE_REQ per core
  std::vector<unsigned> request;
  std::vector<unsigned> floor;
  std::vector<unsigned> weight;

  // Active V/F group
  std::array<unsigned, kRatios> code{};
  unsigned guard     = 4;
  unsigned vmax      = 240;
  unsigned ratio_min = 8;
  unsigned headroom  = 8;

  uint32_t power_scale = 0x100;
  int32_t  coef_v      = 0;  // b, H table only
  unsigned v0          = 180;

  int  cores() const { return static_cast<int>(act_sum.size()); }
  void resize(int cores);
};

struct RailResult {
  uint32_t              min_feasible   = 0;
  std::vector<unsigned> ratio;
  uint64_t              current        = 0;  // J after the final check
  uint32_t              granted_sum    = 0;  // G
  bool                  floor_conflict = false;
  unsigned              rail           = 0;  // c*
  unsigned              floor_code     = 0;  // c_f
  unsigned              low_code       = 0;  // c_lo
  unsigned              trials         = 0;
  bool                  stepped_down   = false;

  // Cases the bench counts
  bool     base_rule       = false;  // the published fit kept a ratio at or below beta_i costing above t_i
  bool     trial_differs   = false;  // a trial answer differs from "some r_i at or above p"
  bool     step_falling    = false;  // the final check ended on a core whose cost falls below its old ratio
  bool     step_differs    = false;  // and there the bit search missed the highest ratio within a - X
  bool     freed_limited   = false;  // the limit of A2 changed an amount that a second split shares
  bool     freed_unlimited = false;  // and A2 left unlimited changes a ratio or a trial answer
  bool     freed_wrapped   = false;  // and A2 wrapped at 20 bits changes a ratio or a trial answer
  uint64_t freed_peak      = 0;      // highest A2 of the run before its limit
};

class RailModel {
 public:
  using Evaluator = std::function<uint32_t(uint16_t arg)>;
  using Table     = std::array<uint32_t, RailInputs::kRatios>;
  static constexpr uint32_t kPowerMax = (1u << 20) - 1;

  RailModel(Evaluator exp2, Evaluator recip);

  // H table from the inputs of the run that builds it
  Table build_table(const RailInputs& in) const;

  uint32_t   min_feasible(const RailInputs& in, const Table& table) const;
  RailResult run(const RailInputs& in, const Table& table, uint32_t budget) const;

  // Arithmetic of the rules, for the directed cases
  static unsigned volt(const RailInputs& in, unsigned ratio);  // V(r)
  static unsigned need(const RailInputs& in, unsigned ratio);  // n(r)
  static int      highest_legal(const RailInputs& in, unsigned code);   // R(x), -1 when none
  static unsigned lowest_needing(const RailInputs& in, unsigned code);  // rho(x)
  static unsigned rmax(const RailInputs& in);
  static unsigned request_of(const RailInputs& in, int core);  // q_i
  static unsigned floor_of(const RailInputs& in, int core);    // f_i
  static unsigned low_code(const RailInputs& in);  // c_lo
  static uint32_t cost(const RailInputs& in, const Table& table, int core, unsigned ratio);  // I(r, i)
  uint64_t        budget_current(uint32_t budget, unsigned code) const;                      // Bc(c)
  uint64_t        share(uint64_t amount, unsigned weight, uint64_t weight_sum) const;
  static uint32_t watts_up(unsigned code, uint64_t current);  // min(2^20-1, ceil(c x J / 200))

  // Bit search of the fit. A base of 0 leaves the test x <= beta out.
  static unsigned fit(const RailInputs& in, const Table& table, int core, unsigned cap, unsigned base,
                      uint64_t target, bool* base_rule = nullptr);

 private:
  struct Allocation {
    std::vector<unsigned> ratio;
    std::vector<uint64_t> target;  // t_i at the end of the allocation
    std::vector<bool>     capped;
    bool                  fits      = false;
    bool                  base_rule = false;

    // A2 before its limit, and the targets and ratios that it and its 20-bit
    // wrap give
    uint64_t                             freed_sum     = 0;
    bool                                 freed_limited = false;
    std::array<std::vector<uint64_t>, 2> other_target;
    std::array<std::vector<unsigned>, 2> other_ratio;
  };
  Allocation allocate(const RailInputs& in, const Table& table, uint32_t budget, unsigned code,
                      const std::vector<unsigned>& base, const std::vector<unsigned>& cap) const;

  Evaluator exp2_;
  Evaluator recip_;
};
