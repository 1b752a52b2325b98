// ============================================================================
// tb_alloc_rail.cpp : allocator testbench with per-core rails
// ============================================================================
#include <algorithm>
#include <array>
#include <cinttypes>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <memory>
#include <random>
#include <stdexcept>
#include <string>
#include <type_traits>
#include <vector>

#include "Vtb_alloc_top.h"
#include "func_eval_model.h"
#include "ref_alloc_rail.h"
#include "verilated.h"

#ifndef MVP_NUM_CORES
#define MVP_NUM_CORES 16
#endif

namespace {

// ============================================================================
// Constants
// ============================================================================
constexpr int      kCores       = MVP_NUM_CORES;
constexpr int      kMaxCores    = 16;
constexpr int      kRatios      = 64;
constexpr uint64_t kInterval    = 575;
constexpr uint64_t kPeriodLimit = 3 * kInterval;  // a run publishes within three intervals
constexpr uint32_t kPowerMax    = (1u << 20) - 1;
constexpr int      kLeakBurst   = 3 * kCores;  // leakage-unit requests per interval with per-core rails
constexpr int      kDetail      = 6;    // failures printed in full per case
constexpr int      kBudgetDelay = 8;    // capping controller, MF to budget
constexpr int      kRunRequests   = 17;   // evaluator requests of a run without a table build
constexpr int      kTableRequests = 128;  // and of a table build

// Cycles of the interface datasheet for N cores: MF in exactly one cycle of
// every run, and the latest publication for at most L leakage-unit requests
// in an interval
uint64_t mf_cycle() { return 7 * kCores + 166; }                              // after the start
uint64_t publish_latest(int burst) { return 42 * kCores + 380 + 3 * burst; }  // after the budget

// Packed layouts of the mvp_pkg types on the ports
constexpr int kHeldCoreBase = 108;  // core[0] above rail floor, rail, max_temp, averages, package
constexpr int kHeldCoreW    = 120;
constexpr int kHeldRatioLsb = 0;    // within core_result_t
constexpr int kHeldStaleLsb = 6;
constexpr int kHeldThetaLsb = 7;
constexpr int kHeldCurLsb   = 27;
constexpr int kHeldLeakLsb  = 47;
constexpr int kHeldDynLsb   = 67;
constexpr int kHeldSumLsb   = 87;
constexpr int kHeldFloorLsb = 0;
constexpr int kHeldRailLsb  = 8;
constexpr int kCfgW         = 20;   // alloc_cfg_t: request, floor, weight
constexpr int kVfHeadLsb    = 534;  // vf_group_t: headroom, codes, guard, vmax, ratio_min
constexpr int kVfCodesLsb   = 22;
constexpr int kVfGuardLsb   = 14;
constexpr int kVfVmaxLsb    = 6;
constexpr int kReqTagW      = 4;    // eval_req_t: func, arg, tag
constexpr int kRspResultW   = 17;   // eval_rsp_t: client, tag, result

// ============================================================================
// Packed-port access
// ============================================================================
uint64_t low_mask(int width) { return width >= 64 ? ~0ull : ((1ull << width) - 1); }

template <typename T, typename std::enable_if<std::is_integral<T>::value, int>::type = 0>
uint64_t get_bits(const T& value, int lsb, int width) {
  return (static_cast<uint64_t>(value) >> lsb) & low_mask(width);
}

template <std::size_t N>
uint64_t get_bits(const VlWide<N>& value, int lsb, int width) {
  uint64_t result = 0;
  for (int got = 0; got < width;) {
    int bit    = lsb + got;
    int offset = bit % 32;
    int take   = std::min(32 - offset, width - got);
    result |= ((static_cast<uint64_t>(value[bit / 32]) >> offset) & low_mask(take)) << got;
    got += take;
  }
  return result;
}

template <std::size_t N>
void set_bits(VlWide<N>& value, int lsb, int width, uint64_t field) {
  for (int done = 0; done < width;) {
    int      bit    = lsb + done;
    int      offset = bit % 32;
    int      take   = std::min(32 - offset, width - done);
    uint32_t mask   = static_cast<uint32_t>(low_mask(take) << offset);
    uint32_t chunk  = static_cast<uint32_t>(((field >> done) & low_mask(take)) << offset);
    value[bit / 32] = (value[bit / 32] & ~mask) | chunk;
    done += take;
  }
}

template <typename T, typename std::enable_if<std::is_integral<T>::value, int>::type = 0>
void set_bits(T& value, int lsb, int width, uint64_t field) {
  uint64_t mask = low_mask(width) << lsb;
  value = static_cast<T>((static_cast<uint64_t>(value) & ~mask) | ((field << lsb) & mask));
}

// ============================================================================
// One run
// ============================================================================
struct RunPlan {
  RailInputs in;
  std::function<uint32_t(uint32_t min_feasible)> budget;  // empty for an abandoned run
  int      budget_delay = kBudgetDelay;
  uint64_t period       = 4 * kInterval;
  uint64_t abandon_at   = 0;      // next start this many cycles after the start
  bool     change_table = false;  // table_changed_i some cycles before the start
  bool     change_at_start = false;  // or in the start cycle itself
};

struct RunOutcome {
  bool                  mf_seen = false;
  uint32_t              mf      = 0;
  int                   mf_count = 0;
  uint64_t              mf_cycle = 0;
  bool                  mf_done  = false;  // MF computed, ahead of its cycle
  uint64_t              mf_done_cycle = 0;
  uint32_t              budget   = 0;
  bool                  published = false;
  int                   publish_count = 0;
  uint64_t              publish_cycle = 0;
  uint64_t              length = 0;  // start to publication
  uint64_t              start_cycle  = 0;
  int                   requests     = 0;
  uint64_t              budget_cycle = 0;
  bool                  built  = false;
  std::vector<unsigned> target;
  std::vector<unsigned> ratio_reg;
  uint32_t              granted = 0;
  bool                  conflict_at_publish = false;
  bool                  conflict_after      = false;
  RailResult            expected;
};

// ============================================================================
// Bench
// ============================================================================
class Bench {
 public:
  Bench(uint64_t seed, int argc, char** argv) : seed_(seed), rng_(seed) {
    context_.reset(new VerilatedContext);
    context_->commandArgs(argc, argv);
    context_->randReset(2);
    context_->randSeed(static_cast<int>(seed & 0x7FFFFFFF));
    top_.reset(new Vtb_alloc_top(context_.get()));
    table_value_[0].assign(1u << 16, 0);
    table_value_[1].assign(1u << 16, 0);
    model_.reset(new RailModel([this](uint16_t arg) { return evaluator(0, arg); },
                               [this](uint16_t arg) { return evaluator(1, arg); }));
  }

  ~Bench() { top_->final(); }

  const RailModel& model() const { return *model_; }
  const RailModel::Table& table() const { return table_; }
  int      failures() const { return failures_; }
  uint64_t runs() const { return runs_; }
  uint64_t cycle() const { return cycle_; }
  uint64_t worst_length() const { return worst_length_; }
  uint64_t worst_tail() const { return worst_tail_; }
  bool     worst_built() const { return worst_built_; }
  uint64_t worst_delay() const { return worst_delay_; }
  uint64_t worst_mf_built() const { return worst_mf_built_; }
  uint64_t worst_mf_kept() const { return worst_mf_kept_; }

  int  uniform(int low, int high) { return std::uniform_int_distribution<int>(low, high)(rng_); }
  uint64_t uniform64(uint64_t low, uint64_t high) { return std::uniform_int_distribution<uint64_t>(low, high)(rng_); }
  bool chance(double p) { return std::bernoulli_distribution(p)(rng_); }
  void set_leak_load(int burst, bool packed, bool edges = false) {
    leak_burst_ = burst;
    leak_packed_ = packed;
    leak_edges_  = edges;
  }
  int  leak_burst() const { return leak_burst_; }

  uint32_t evaluator(int function, uint16_t arg) const {
    if (table_complete_) return table_value_[function][arg];
    return reference_.eval(static_cast<FuncEvalModel::Function>(function), arg);
  }

  // --------------------------------------------------------------------------
  // Reporting
  // --------------------------------------------------------------------------
  void fail(const char* fmt, ...) {
    ++failures_;
    ++case_failures_;
    if (case_failures_ > kDetail) return;
    char    text[2048];
    va_list args;
    va_start(args, fmt);
    vsnprintf(text, sizeof(text), fmt, args);
    va_end(args);
    printf("FAIL [%s] N=%d seed=%" PRIu64 " run=%" PRIu64 " cycle=%" PRIu64 ": %s\n", case_name_.c_str(), kCores,
           seed_, case_runs_, cycle_, text);
  }

  void begin_case(const char* name) {
    case_name_     = name;
    case_failures_ = 0;
    case_runs_     = 0;
    tally_.fill(0);
    case_worst_ = 0;
  }

  void end_case() {
    printf("CASE %-22s N=%-2d seed=%-4" PRIu64 " %5" PRIu64 " runs  %s", case_name_.c_str(), kCores, seed_,
           case_runs_, case_failures_ == 0 ? "pass\n" : "");
    if (case_failures_ != 0) printf("FAIL (%d failures)\n", case_failures_);
    printf("INFO %s: floor conflict %d, final check stepped down %d, budget below MF %d, rail at c_lo %d, "
           "above %d, table builds %d, longest run %" PRIu64 " cycles\n",
           case_name_.c_str(), tally_[0], tally_[1], tally_[2], tally_[3], tally_[4], tally_[5], case_worst_);
  }

  // --------------------------------------------------------------------------
  // Clock and reset
  // --------------------------------------------------------------------------
  void reset() {
    top_->rst_ni           = 0;
    top_->start_i          = 0;
    top_->budget_valid_i   = 0;
    top_->leak_req_valid_i = 0;
    top_->table_changed_i  = 0;
    for (int k = 0; k < 4; ++k) edge();
    top_->rst_ni = 1;
    for (int k = 0; k < 4; ++k) edge();
    table_dirty_ = true;
    building_    = false;
  }

  void edge() {
    drive_leak();
    top_->clk_i = 0;
    top_->eval();
    observe();
    top_->clk_i = 1;
    top_->eval();
    ++cycle_;
    if (context_->gotFinish()) {
      fail("simulation stopped by an assertion or $finish");
      throw std::runtime_error("simulation stopped");
    }
  }

  // Pulses table_changed_i for one cycle
  void pulse_change() {
    top_->table_changed_i = 1;
    edge();
    top_->table_changed_i = 0;
    table_dirty_          = true;
  }

  // --------------------------------------------------------------------------
  // Evaluator sweep, every argument of both functions through the leakage client
  // --------------------------------------------------------------------------
  void sweep_evaluator() {
    begin_case("evaluator_sweep");
    sweeping_   = true;
    sweep_sent_ = 0;
    sweep_got_  = 0;
    while (sweep_got_ < 2u * 65536u) {
      edge();
      if (cycle_ > 400000) {
        fail("evaluator sweep stalled at %u of %u results", sweep_got_, 2u * 65536u);
        break;
      }
    }
    sweeping_              = false;
    top_->leak_req_valid_i = 0;
    uint32_t unfaithful    = 0;
    for (int f = 0; f < 2; ++f) {
      for (uint32_t arg = 0; arg < 65536u; ++arg) {
        auto     function = static_cast<FuncEvalModel::Function>(f);
        uint32_t value    = table_value_[f][arg];
        uint32_t low      = FuncEvalModel::exact_floor(function, static_cast<uint16_t>(arg));
        uint32_t high     = FuncEvalModel::exact_ceil(function, static_cast<uint16_t>(arg));
        if (value != low && value != high && unfaithful++ < 4)
          fail("%s(0x%04x) = 0x%05x, not 0x%05x or 0x%05x", f == 0 ? "2^x" : "1/x", arg, value, low, high);
      }
    }
    table_complete_ = true;
    case_runs_      = 1;
    end_case();
  }

  // --------------------------------------------------------------------------
  // One run
  // --------------------------------------------------------------------------
  RunOutcome run(const RunPlan& plan) {
    ++runs_;
    ++case_runs_;
    RunOutcome out;

    if (plan.change_table) {
      pulse_change();
      edge();
    }

    // Table of the run: built when dirty or left half built
    bool builds = table_dirty_ || building_;
    if (builds) {
      pending_  = model_->build_table(plan.in);
      building_ = true;
      ++tally_[5];
    }
    table_dirty_ = plan.change_at_start;
    out.built    = builds;

    present(plan.in);
    top_->start_i         = 1;
    top_->table_changed_i = plan.change_at_start ? 1 : 0;
    uint64_t start_cycle  = cycle_;
    edge();
    top_->start_i         = 0;
    top_->table_changed_i = 0;

    uint64_t end         = start_cycle + (plan.abandon_at != 0 ? plan.abandon_at : plan.period);
    uint64_t budget_at   = 0;
    uint32_t budget      = 0;
    bool     budget_sent = false;
    int      after       = -1;
    active_              = &out;
    while (cycle_ < end) {
      top_->budget_valid_i = 0;
      if (out.mf_seen && !budget_sent && plan.budget && budget_at == 0) {
        budget    = plan.budget(out.mf);
        budget_at = out.mf_cycle + static_cast<uint64_t>(std::max(1, plan.budget_delay));
      }
      if (budget_at != 0 && !budget_sent && cycle_ == budget_at) {
        top_->budget_i       = budget;
        top_->budget_valid_i = 1;
        budget_sent          = true;
        out.budget           = budget;
        out.budget_cycle     = cycle_;
      }
      bool busy_before = top_->htab_busy_o;
      edge();
      if (building_ && busy_before && !top_->htab_busy_o) {
        building_ = false;
        table_    = pending_;
        check_table();
      }
      if (out.published && after < 0) {
        after = 0;
      } else if (after == 0) {
        out.ratio_reg.assign(kCores, 0);
        for (int i = 0; i < kCores; ++i) out.ratio_reg[i] = get_bits(top_->alloc_ratio_o, 6 * i, 6);
        out.granted        = static_cast<uint32_t>(top_->granted_sum_o);
        out.conflict_after = top_->floor_conflict_o;
        after              = 1;
      }
    }
    top_->budget_valid_i = 0;
    active_              = nullptr;

    if (plan.abandon_at != 0) {
      if (out.published) fail("abandoned run published a target set");
      return out;
    }
    if (building_) fail("table build not finished within the run");
    out.expected = model_->run(plan.in, table_, out.budget);
    shapes_[0] += out.expected.base_rule ? 1 : 0;
    shapes_[1] += out.expected.trial_differs ? 1 : 0;
    shapes_[2] += out.expected.step_falling ? 1 : 0;
    shapes_[3] += out.expected.step_differs ? 1 : 0;
    shapes_[4] += out.expected.freed_limited ? 1 : 0;
    shapes_[5] += out.expected.freed_unlimited ? 1 : 0;
    shapes_[6] += out.expected.freed_wrapped ? 1 : 0;
    shapes_[7] += out.expected.freed_peak > 2 * uint64_t{kPowerMax} + 1 ? 1 : 0;
    freed_peak_ = std::max(freed_peak_, out.expected.freed_peak);
    out.length      = out.publish_cycle - start_cycle;
    out.start_cycle = start_cycle;
    check(plan, out);
    return out;
  }

  // Runs of the seed on the cost shapes that only a falling cost gives. The
  // base rule, the trial rule and the limit of A2 must all have been reached.
  void report_shapes() {
    begin_case("cost_shapes");
    case_runs_ = runs_;
    printf("INFO cost_shapes: base rule kept a fit %d, trial answer unlike the ratio rule %d, final check ended on a "
           "falling cost %d (bit search below the highest ratio within a - X %d), A2 limited %d (a ratio or an answer "
           "changed by A2 unlimited %d, by A2 wrapped at 20 bits %d, A2 above 2^21 - 1 before the limit %d, highest "
           "0x%06" PRIx64 ")\n",
           shapes_[0], shapes_[1], shapes_[2], shapes_[3], shapes_[4], shapes_[5], shapes_[6], shapes_[7], freed_peak_);
    if (shapes_[0] == 0) fail("no run in which the base rule kept a published fit");
    if (shapes_[1] == 0) fail("no run in which a trial answer differed from the ratio rule");
    if (shapes_[4] == 0) fail("no run in which the limit of A2 changed a shared amount");
    if (shapes_[5] == 0) fail("no run in which an unlimited A2 changed a ratio or a trial answer");
    if (shapes_[6] == 0) fail("no run in which a wrapped A2 changed a ratio or a trial answer");
    printf("CASE %-22s N=%-2d seed=%-4" PRIu64 " %5" PRIu64 " runs  %s", case_name_.c_str(), kCores, seed_,
           case_runs_, case_failures_ == 0 ? "pass\n" : "");
    if (case_failures_ != 0) printf("FAIL (%d failures)\n", case_failures_);
  }

  void dump(const RailInputs& in, uint32_t budget) {
    if (case_failures_ > kDetail) return;
    printf("  inputs: floor_rail=%u guard=%u headroom=%u vmax=%u ratio_min=%u scale=0x%x b=%d v0=%u budget=0x%05x\n",
           in.rail_floor, in.guard, in.headroom, in.vmax, in.ratio_min, in.power_scale, in.coef_v, in.v0, budget);
    for (int i = 0; i < in.cores(); ++i)
      printf("  core %2d: S=0x%09" PRIx64 " theta=0x%05x req=%u floor=%u weight=%u\n", i, in.act_sum[i], in.theta[i],
             in.request[i], in.floor[i], in.weight[i]);
    printf("  codes:");
    for (int r = 0; r < kRatios; ++r) printf(" %u", in.code[r]);
    printf("\n");
  }

 private:
  // --------------------------------------------------------------------------
  // Inputs
  // --------------------------------------------------------------------------
  void present(const RailInputs& in) {
    for (int w = 0; w < (kHeldCoreBase + kHeldCoreW * kMaxCores + 31) / 32; ++w) top_->held_i[w] = 0;
    for (int i = 0; i < kCores; ++i) {
      int base = kHeldCoreBase + kHeldCoreW * i;
      set_bits(top_->held_i, base + kHeldSumLsb, 33, in.act_sum[i]);
      set_bits(top_->held_i, base + kHeldThetaLsb, 20, in.theta[i]);
      set_bits(top_->held_i, base + kHeldLeakLsb, 20, static_cast<uint64_t>(uniform(0, kPowerMax)));
      set_bits(top_->held_i, base + kHeldDynLsb, 20, static_cast<uint64_t>(uniform(0, kPowerMax)));
      set_bits(top_->held_i, base + kHeldCurLsb, 20, static_cast<uint64_t>(uniform(0, kPowerMax)));
      set_bits(top_->held_i, base + kHeldStaleLsb, 1, static_cast<uint64_t>(uniform(0, 1)));
      set_bits(top_->held_i, base + kHeldRatioLsb, 6, static_cast<uint64_t>(uniform(0, 63)));
    }
    set_bits(top_->held_i, kHeldRailLsb, 8, static_cast<uint64_t>(uniform(0, 255)));
    set_bits(top_->held_i, kHeldFloorLsb, 8, in.rail_floor);
    for (int i = 0; i < kCores; ++i) {
      uint64_t word = (static_cast<uint64_t>(in.request[i]) << 14) | (static_cast<uint64_t>(in.floor[i]) << 8) |
                      in.weight[i];
      set_bits(top_->alloc_cfg_i, kCfgW * i, kCfgW, word);
    }
    for (int r = 0; r < kRatios; ++r) set_bits(top_->vf_active_i, kVfCodesLsb + 8 * r, 8, in.code[r]);
    set_bits(top_->vf_active_i, kVfHeadLsb, 8, in.headroom);
    set_bits(top_->vf_active_i, kVfGuardLsb, 8, in.guard);
    set_bits(top_->vf_active_i, kVfVmaxLsb, 8, in.vmax);
    set_bits(top_->vf_active_i, 0, 6, in.ratio_min);
    top_->power_scale_i = in.power_scale;
    top_->coef_v_i      = static_cast<uint16_t>(in.coef_v);
    top_->v0_i          = in.v0;
  }

  // --------------------------------------------------------------------------
  // Leakage client: a burst of requests each interval, packed back to back or
  // spread
  // --------------------------------------------------------------------------
  void drive_leak() {
    if (sweeping_) {
      if (sweep_sent_ < 2u * 65536u) {
        uint32_t function      = sweep_sent_ & 1u;
        uint32_t arg           = sweep_sent_ >> 1;
        top_->leak_req_valid_i = 1;
        top_->leak_req_i = static_cast<uint32_t>((function << (16 + kReqTagW)) | (arg << kReqTagW) | (sweep_sent_ & 0xFu));
        sweep_args_[sweep_sent_ & 0xFu] = sweep_sent_;
        ++sweep_sent_;
      } else {
        top_->leak_req_valid_i = 0;
      }
      return;
    }
    uint64_t phase = cycle_ % kInterval;
    if (phase == 0) {
      leak_left_  = leak_burst_;
      leak_start_ = static_cast<uint64_t>(uniform(0, std::max(0, static_cast<int>(kInterval) - 2 * leak_burst_ - 2)));
      // Bursts at the end of an even interval and the start of the next
      if (leak_edges_) leak_start_ = (cycle_ / kInterval) % 2 == 0 ? kInterval - leak_burst_ : 0;
    }
    bool send = leak_left_ > 0 && phase >= leak_start_ && (leak_packed_ || leak_edges_ || chance(0.5));
    top_->leak_req_valid_i = send ? 1 : 0;
    top_->leak_req_i       = static_cast<uint32_t>(uniform(0, (1 << 21) - 1));
    if (send) --leak_left_;
  }

  // --------------------------------------------------------------------------
  // Outputs of the cycle, sampled before its edge
  // --------------------------------------------------------------------------
  void observe() {
    if (cycle_ == 0) return;
    if (top_->rsp_valid_o && sweeping_) {
      uint32_t rsp    = static_cast<uint32_t>(top_->rsp_o);
      uint32_t client = (rsp >> (kRspResultW + kReqTagW)) & 1u;
      uint32_t tag    = (rsp >> kRspResultW) & 0xFu;
      uint32_t index  = sweep_args_[tag];
      if (client == 0) {
        table_value_[index & 1u][index >> 1] = rsp & low_mask(kRspResultW);
        ++sweep_got_;
      }
    }
    if (active_ == nullptr) {
      if (top_->target_valid_o) fail("target set published with no run in progress");
      return;
    }
    RunOutcome& out = *active_;
    if (top_->alloc_req_valid_o && top_->alloc_req_ready_o) ++out.requests;
    if (top_->mf_done_o && !out.mf_done) {
      out.mf_done       = true;
      out.mf_done_cycle = cycle_;
    }
    if (top_->min_feasible_valid_o) {
      ++out.mf_count;
      if (!out.mf_seen) {
        out.mf_seen  = true;
        out.mf       = top_->min_feasible_o;
        out.mf_cycle = cycle_;
      }
    }
    if (top_->target_valid_o) {
      ++out.publish_count;
      if (!out.published) {
        out.published     = true;
        out.publish_cycle = cycle_;
        out.target.assign(kCores, 0);
        for (int i = 0; i < kCores; ++i) out.target[i] = get_bits(top_->target_o, 6 * i, 6);
        out.conflict_at_publish = top_->floor_conflict_o;
      }
    }
  }

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------
  void check_table() {
    for (int r = 0; r < kRatios; ++r) {
      uint32_t got = static_cast<uint32_t>(get_bits(top_->htab_o, 16 * r, 16));
      if (got != table_[r]) {
        fail("H[%d] = 0x%04x, model 0x%04x", r, got, table_[r]);
        break;
      }
    }
  }

  void compare_ratios(const char* what, const std::vector<unsigned>& got, const std::vector<unsigned>& want) {
    if (got == want) return;
    std::string text;
    for (int i = 0; i < kCores; ++i) text += " " + std::to_string(got[i]) + "(" + std::to_string(want[i]) + ")";
    fail("%s differs from the model, got(model):%s", what, text.c_str());
  }

  void check(const RunPlan& plan, RunOutcome& out) {
    const RailResult& want   = out.expected;
    int               before = case_failures_;
    tally_[0] += want.floor_conflict ? 1 : 0;
    tally_[1] += want.stepped_down ? 1 : 0;
    tally_[2] += out.budget < want.min_feasible ? 1 : 0;
    tally_[want.rail == want.low_code ? 3 : 4]++;

    if (!out.mf_seen) {
      fail("no minimum feasible budget handed over");
    } else {
      if (out.mf != want.min_feasible) fail("MF 0x%05x, model 0x%05x", out.mf, want.min_feasible);
      if (out.mf_count != 1) fail("MF handed over %d times", out.mf_count);
      if (out.mf_cycle - out.start_cycle != mf_cycle())
        fail("MF at start + %" PRIu64 ", not start + %" PRIu64, out.mf_cycle - out.start_cycle, mf_cycle());
      if (!out.mf_done || out.mf_done_cycle >= out.mf_cycle) fail("MF not computed before its cycle");
    }
    if (!out.published) {
      fail("no target set published within %" PRIu64 " cycles", plan.period);
    } else {
      if (out.publish_count != 1) fail("target set published %d times", out.publish_count);
      if (out.publish_cycle - out.budget_cycle > publish_latest(leak_burst_))
        fail("published at budget + %" PRIu64 ", latest budget + %" PRIu64, out.publish_cycle - out.budget_cycle,
             publish_latest(leak_burst_));
      int most = kRunRequests + (out.built ? kTableRequests : 0);
      if (out.requests > most) fail("%d evaluator requests in one run, at most %d", out.requests, most);
      compare_ratios("target_o", out.target, want.ratio);
      if (!out.ratio_reg.empty()) compare_ratios("alloc_ratio_o", out.ratio_reg, want.ratio);
      if (out.granted != want.granted_sum)
        fail("granted_sum_o 0x%05x, model 0x%05x (budget 0x%05x, rail %u)", out.granted, want.granted_sum, out.budget,
             want.rail);
      if (out.conflict_at_publish != want.floor_conflict && out.conflict_after != want.floor_conflict)
        fail("floor_conflict_o %d, model %d", out.conflict_at_publish, want.floor_conflict);
      if (out.granted > out.budget) fail("granted sum 0x%05x above budget 0x%05x", out.granted, out.budget);

      // The granted sum in watts from the published ratios at the chosen rail
      uint64_t current = 0;
      for (int i = 0; i < kCores; ++i) current += RailModel::cost(plan.in, table_, i, out.target[i]);
      if (RailModel::watts_up(want.rail, current) != out.granted)
        fail("granted sum 0x%05x is not the watts of the published ratios at rail %u", out.granted, want.rail);

      // Every published ratio is legal at the chosen rail, and the rail is
      // never below the rail floor
      for (int i = 0; i < kCores; ++i) {
        if (out.target[i] != 0 && RailModel::need(plan.in, out.target[i]) > want.rail)
          fail("core %d at ratio %u needs rail %u above %u", i, out.target[i], RailModel::need(plan.in, out.target[i]),
               want.rail);
      }
      if (want.rail < plan.in.rail_floor) fail("rail %u below the rail floor %u", want.rail, plan.in.rail_floor);

      // No core below its base when the floors hold or the budget covers MF
      const bool conflict = out.conflict_at_publish || out.conflict_after;
      if (!conflict || (out.budget >= out.mf && out.mf < RailModel::kPowerMax)) {
        for (int i = 0; i < kCores; ++i) {
          unsigned base = conflict ? plan.in.ratio_min : RailModel::floor_of(plan.in, i);
          if (out.target[i] < base)
            fail("core %d at ratio %u below its base %u (floor conflict %d, budget 0x%05x, MF 0x%05x)", i,
                 out.target[i], base, conflict, out.budget, out.mf);
        }
      }
      if (want.trials > 6) fail("%u search trials, at most six", want.trials);
      if (plan.period >= kPeriodLimit && out.length > kPeriodLimit)
        fail("published %" PRIu64 " cycles after the start, beyond three intervals", out.length);
      if (out.length > worst_length_) {
        worst_built_ = out.built;
        worst_delay_ = out.budget_cycle - out.mf_cycle;
      }
      worst_length_ = std::max(worst_length_, out.length);
      worst_tail_   = std::max(worst_tail_, out.publish_cycle - out.budget_cycle);
      uint64_t computed = out.mf_done_cycle - out.start_cycle;
      if (out.built) worst_mf_built_ = std::max(worst_mf_built_, computed);
      else worst_mf_kept_ = std::max(worst_mf_kept_, computed);
      case_worst_   = std::max(case_worst_, out.length);
    }
    if (case_failures_ != before) dump(plan.in, out.budget);
  }

  uint64_t                           seed_;
  std::mt19937_64                    rng_;
  std::unique_ptr<VerilatedContext>  context_;
  std::unique_ptr<Vtb_alloc_top>     top_;
  std::unique_ptr<RailModel>         model_;
  FuncEvalModel                      reference_;
  std::array<std::vector<uint32_t>, 2> table_value_;
  bool                               table_complete_ = false;
  RailModel::Table                   table_{};
  RailModel::Table                   pending_{};
  bool                               table_dirty_ = true;
  bool                               building_    = false;

  uint64_t    cycle_         = 0;
  uint64_t    runs_          = 0;
  int         failures_      = 0;
  int         case_failures_ = 0;
  uint64_t    case_runs_     = 0;
  std::string case_name_;
  std::array<int, 6> tally_{};
  std::array<int, 8> shapes_{};
  uint64_t    freed_peak_   = 0;
  uint64_t    worst_length_ = 0;
  uint64_t    worst_tail_   = 0;
  bool        worst_built_  = false;
  uint64_t    worst_delay_  = 0;
  uint64_t    worst_mf_built_ = 0;
  uint64_t    worst_mf_kept_  = 0;
  uint64_t    case_worst_   = 0;
  RunOutcome* active_       = nullptr;

  bool     sweeping_   = false;
  uint32_t sweep_sent_ = 0;
  uint32_t sweep_got_  = 0;
  std::array<uint32_t, 16> sweep_args_{};
  int      leak_burst_  = kLeakBurst;
  bool     leak_packed_ = false;
  bool     leak_edges_  = false;
  int      leak_left_   = 0;
  uint64_t leak_start_  = 0;
};

// ============================================================================
// Inputs
// ============================================================================
RailInputs plain_inputs() {
  RailInputs in;
  in.resize(kCores);
  for (int r = 0; r < kRatios; ++r) in.code[r] = 100 + 2 * r;
  in.guard      = 4;
  in.headroom   = 8;
  in.vmax       = 240;
  in.ratio_min  = 8;
  in.rail_floor = 0;
  return in;
}

void ramp_table(RailInputs& in, unsigned base, unsigned step) {
  for (int r = 0; r < kRatios; ++r) in.code[r] = std::min(255u, base + step * static_cast<unsigned>(r));
}

// A V/F group the commit check accepts: n(RATIO_MIN) <= VMAX
RailInputs random_inputs(Bench& b, bool falling = false) {
  RailInputs in = plain_inputs();
  unsigned   base = static_cast<unsigned>(b.uniform(60, 140));
  unsigned   code = base;
  for (int r = 0; r < kRatios; ++r) {
    code       = std::min(255u, code + static_cast<unsigned>(b.chance(0.3) ? 0 : b.uniform(0, 4)));
    in.code[r] = code;
  }
  in.guard     = static_cast<unsigned>(b.uniform(0, 10));
  in.headroom  = b.chance(0.15) ? 0 : b.chance(0.15) ? static_cast<unsigned>(b.uniform(20, 60))
                                                     : static_cast<unsigned>(b.uniform(2, 12));
  in.ratio_min = static_cast<unsigned>(b.uniform(0, 20));
  unsigned low = RailModel::need(in, in.ratio_min);
  if (low > 255) {
    in.headroom = 0;
    low         = RailModel::need(in, in.ratio_min);
  }
  in.vmax       = static_cast<unsigned>(b.uniform(std::min(255u, low), 255));
  in.rail_floor = b.chance(0.6) ? 0 : static_cast<unsigned>(b.uniform(low, std::min(255u, low + 60)));

  // Some runs are led by leakage, so that a falling H gives costs that fall
  // over a part of the ratio range
  bool leaky = falling || b.chance(0.3);
  for (int i = 0; i < kCores; ++i) {
    in.request[i] = static_cast<unsigned>(b.uniform(0, 63));
    in.floor[i]   = b.chance(0.6) ? 0 : static_cast<unsigned>(b.uniform(0, 30));
    in.weight[i]  = b.chance(0.1) ? 0 : static_cast<unsigned>(b.uniform(1, 255));
    // Most sums keep the package within the power format at every ratio
    int shape     = b.uniform(0, 99);
    in.act_sum[i] = shape < 5 ? 0 : shape < 97 ? b.uniform64(0x1000, 0x1000000 / kCores)
                                               : b.uniform64(0, (1ull << 33) - 1);
    in.theta[i]   = b.chance(0.1) ? 0 : b.chance(0.02) ? static_cast<uint32_t>(b.uniform(0, kPowerMax))
                                                      : static_cast<uint32_t>(b.uniform(0x10, 0x8000 / kCores));
    if (leaky && b.chance(0.9)) {
      in.act_sum[i] = b.uniform64(0x100, 0x40000 / kCores);
      in.theta[i]   = static_cast<uint32_t>(b.uniform(0x100, 0x8000 / kCores));
    }
  }

  // Leakage current falls with the code for b at zero, below about
  // 2^16 / (V ln 2) (0x038D at V = 104) and negative. A falling run takes
  // one of those three bands.
  int pick = b.uniform(0, 19);
  if (falling) pick = std::array<int, 3>{0, 4, 13}[b.uniform(0, 2)];
  in.coef_v = pick < 4    ? 0
              : pick < 8  ? b.uniform(1, 0x038C)
              : pick < 13 ? b.uniform(0x038D, 4000)
              : pick < 17 ? b.uniform(-4000, -1)
                          : b.uniform(-32768, 32767);
  in.v0       = static_cast<unsigned>(b.uniform(100, 220));
  in.power_scale = b.chance(0.7) ? static_cast<uint32_t>(b.uniform(0x40, 0x200)) : static_cast<uint32_t>(b.uniform(0, 0xFFFF));
  return in;
}

// Budget in watts for every core at a ratio, at the rail that ratio needs
uint32_t budget_for(const RailModel::Table& table, const RailInputs& in, unsigned ratio) {
  uint64_t total = 0;
  for (int i = 0; i < kCores; ++i) total += RailModel::cost(in, table, i, ratio);
  unsigned rail = std::max(RailModel::low_code(in), RailModel::need(in, ratio));
  return RailModel::watts_up(rail, total);
}

uint32_t budget_for(const Bench& b, const RailInputs& in, unsigned ratio) { return budget_for(b.table(), in, ratio); }

// Highest of those budgets over the legal ratios, which is the one at RMAX
// unless the cost falls somewhere
uint32_t budget_top(const RailModel::Table& table, const RailInputs& in) {
  uint32_t top = 0;
  for (unsigned r = in.ratio_min; r <= RailModel::rmax(in) && r < kRatios; ++r)
    top = std::max(top, budget_for(table, in, r));
  return top;
}

uint32_t random_budget(Bench& b, const RailInputs& in, uint32_t min_feasible) {
  uint32_t top = budget_top(b.table(), in);
  switch (b.uniform(0, 9)) {
    case 0: return static_cast<uint32_t>(b.uniform(0, kPowerMax));
    case 1: return min_feasible;
    case 2: return min_feasible == 0 ? 0 : min_feasible - static_cast<uint32_t>(b.uniform(1, std::min<int>(min_feasible, 64)));
    case 3: return top;
    case 4: return kPowerMax;
    default: {
      uint32_t low = std::min(min_feasible, top);
      return static_cast<uint32_t>(b.uniform(low, std::max(low, top)));
    }
  }
}

RunPlan random_plan(Bench& b) {
  RunPlan plan;
  plan.in          = random_inputs(b);
  RailInputs copy  = plan.in;
  plan.budget      = [&b, copy](uint32_t mf) { return random_budget(b, copy, mf); };
  plan.budget_delay = b.chance(0.5) ? kBudgetDelay : b.uniform(1, 200);
  plan.period      = 4 * kInterval;
  plan.change_table = b.chance(0.3);
  plan.change_at_start = b.chance(0.05);
  return plan;
}

// ============================================================================
// Cases
// ============================================================================
void case_random(Bench& b, int runs) {
  b.begin_case("random");
  for (int k = 0; k < runs; ++k) b.run(random_plan(b));
  b.end_case();
}

// Runs inputs picked with the model, building the table the pick was made
// with
void run_pick(Bench& b, const RailInputs& in, uint32_t budget, const RailResult& want) {
  RunPlan plan;
  plan.in           = in;
  plan.change_table = true;
  plan.budget       = [budget](uint32_t) { return budget; };
  RunOutcome out    = b.run(plan);
  if (out.published && out.expected.ratio != want.ratio) b.fail("run differs from the model's pick");
}

// Runs led by leakage with a falling H, picked with the model: a trial
// answer unlike the ratio rule, a published fit kept by the base rule, and
// a final check whose bit search stops below the highest ratio within a - X
void case_falling_cost(Bench& b) {
  b.begin_case("falling_cost");
  constexpr int      kWanted = 6;
  std::array<int, 3> found{};
  int                tried = 0;
  for (; tried < 4000 && (found[0] < kWanted || found[1] < kWanted || found[2] < kWanted); ++tried) {
    RailInputs       in    = random_inputs(b, true);
    RailModel::Table table = b.model().build_table(in);
    uint32_t         mf    = b.model().min_feasible(in, table);
    uint32_t         top   = budget_top(table, in);
    for (int k = 0; k < 8; ++k) {
      uint32_t   budget = static_cast<uint32_t>(b.uniform(std::min(mf, top) / 2, std::max(mf, top)));
      RailResult want   = b.model().run(in, table, budget);
      int        kind   = want.trial_differs ? 0 : want.base_rule ? 1 : want.step_differs ? 2 : -1;
      if (kind < 0 || found[kind] >= kWanted) continue;

      run_pick(b, in, budget, want);
      ++found[kind];
      break;
    }
  }
  printf("INFO falling_cost: %d inputs tried, trial rule %d, base rule %d, final check search %d\n", tried, found[0],
         found[1], found[2]);
  b.end_case();
}

// Inputs for the limit of A2. A steep negative b saturates the leakage of a
// few cores below V0 and removes it above, so each of them, capped high,
// frees about its base cost. The other cores are led by dynamic current,
// which rises with the ratio, and share what is freed. Some of them are
// light and saturate at high ratios, because with one uncapped core only a
// target within about 2^4 of 2^20 - 1 tells a limited A2 from a larger one.
RailInputs freed_inputs(Bench& b) {
  RailInputs in   = plain_inputs();
  unsigned   code = static_cast<unsigned>(b.uniform(5, 70));
  for (int r = 0; r < kRatios; ++r) {
    code       = std::min(255u, code + static_cast<unsigned>(b.chance(0.2) ? 0 : b.uniform(1, 5)));
    in.code[r] = code;
  }
  in.guard       = static_cast<unsigned>(b.uniform(0, 10));
  in.headroom    = static_cast<unsigned>(b.uniform(0, 12));
  in.ratio_min   = b.chance(0.5) ? 0 : static_cast<unsigned>(b.uniform(1, 6));
  unsigned low   = std::min(255u, RailModel::need(in, in.ratio_min));
  in.vmax        = b.chance(0.8) ? 255 : static_cast<unsigned>(b.uniform(low, 255));
  in.rail_floor  = b.chance(0.8) ? 0 : static_cast<unsigned>(b.uniform(low, std::min(255u, low + 60)));
  in.coef_v      = b.uniform(-32768, -6000);
  in.v0          = std::min(255u, RailModel::volt(in, static_cast<unsigned>(b.uniform(8, 40))));
  in.power_scale = static_cast<uint32_t>(b.uniform(0x40, 0x200));

  // Leakage-led cores at random places, at least one and never all
  int most   = std::max(1, kCores - 1);
  int wanted = b.chance(0.2) ? b.uniform(1, most) : b.uniform(1, std::min(most, 4));
  int placed = 0;
  for (int i = 0; i < kCores; ++i) {
    bool leaky    = b.uniform(0, kCores - 1 - i) < wanted - placed;
    placed       += leaky ? 1 : 0;
    in.request[i] = static_cast<unsigned>(b.uniform(40, 63));
    in.weight[i]  = static_cast<unsigned>(b.uniform(1, 255));
    if (leaky) {
      in.floor[i]   = static_cast<unsigned>(b.uniform(1, 8));
      in.theta[i]   = static_cast<uint32_t>(b.uniform(0x4000, kPowerMax));
      in.act_sum[i] = b.uniform64(0x100, 0x4000);
    } else if (b.chance(0.8)) {
      in.floor[i]   = 0;
      in.weight[i]  = static_cast<unsigned>(b.uniform(1, 16));
      in.theta[i]   = static_cast<uint32_t>(b.uniform(0x10, 0x400));
      in.act_sum[i] = b.uniform64(0x1000000, (1ull << 33) - 1);
    } else {
      in.floor[i]   = b.chance(0.7) ? 0 : static_cast<unsigned>(b.uniform(0, static_cast<int>(in.ratio_min) + 4));
      in.theta[i]   = static_cast<uint32_t>(b.uniform(0x10, 0x400));
      in.act_sum[i] = b.uniform64(0x10000, 0x1000000 / kCores);
    }
  }
  return in;
}

// Budget a little above the floors' cost at the code of a random ratio, so
// that a trial there fits with a small A1
uint32_t budget_over_floors(Bench& b, const RailModel::Table& table, const RailInputs& in) {
  unsigned top   = RailModel::rmax(in);
  unsigned ratio = static_cast<unsigned>(b.uniform(std::min(top, in.ratio_min), top));
  unsigned code  = std::max(RailModel::low_code(in), RailModel::need(in, ratio));
  uint64_t total = static_cast<uint64_t>(b.uniform(0, 4000));
  for (int i = 0; i < kCores; ++i) total += RailModel::cost(in, table, i, RailModel::floor_of(in, i));
  return static_cast<uint32_t>(std::min<uint64_t>(kPowerMax, code * total / 200 + 1));
}

// Runs whose capped cores free more than 2^20 - 1, picked with the model:
// an A2 left unlimited changes a ratio or a trial answer, or an A2 wrapped
// at 20 bits does, with four or more cores also beyond 2^21 - 1
void case_freed_limit(Bench& b) {
  b.begin_case("freed_limit");
  constexpr uint64_t       kWide = 2 * uint64_t{kPowerMax} + 1;
  const std::array<int, 3> wanted{4, kCores > 2 ? 2 : 0, kCores > 2 ? 2 : 4};
  std::array<int, 3>       found{};
  uint64_t                 peak  = 0;
  int                      tried = 0;
  auto short_of = [&] {
    for (int k = 0; k < 3; ++k)
      if (found[k] < wanted[k]) return true;
    return false;
  };
  for (; tried < 4000 && short_of(); ++tried) {
    RailInputs       in    = freed_inputs(b);
    RailModel::Table table = b.model().build_table(in);
    uint32_t         mf    = b.model().min_feasible(in, table);
    for (int k = 0; k < 8; ++k) {
      uint32_t budget = k == 0 ? kPowerMax
                        : k == 1 ? mf
                        : k < 6  ? budget_over_floors(b, table, in)
                                 : static_cast<uint32_t>(b.uniform(0, kPowerMax));
      RailResult want = b.model().run(in, table, budget);
      int        kind = want.freed_unlimited ? 0 : !want.freed_wrapped ? -1 : want.freed_peak > kWide ? 1 : 2;
      if (kind < 0 || found[kind] >= wanted[kind]) continue;

      run_pick(b, in, budget, want);
      peak = std::max(peak, want.freed_peak);
      ++found[kind];
      break;
    }
  }
  printf("INFO freed_limit: %d inputs tried, A2 unlimited changes the run %d, A2 wrapped %d above 2^21 - 1 before "
         "the limit and %d below, highest 0x%06" PRIx64 "\n",
         tried, found[0], found[1], found[2], peak);
  if (short_of()) b.fail("inputs for every kind of pick not found");
  b.end_case();
}

// H with b = 0, b negative and b steep, each built once and compared entry by entry
void case_table(Bench& b) {
  b.begin_case("h_table");
  for (int32_t coef : {0, -3277, -32768, 3277, 32767}) {
    RunPlan plan;
    plan.in         = plain_inputs();
    plan.in.coef_v  = coef;
    plan.in.v0      = 180;
    for (int i = 0; i < kCores; ++i) {
      plan.in.request[i] = 63;
      plan.in.act_sum[i] = 0x40000;
      plan.in.theta[i]   = 0x300;
    }
    RailInputs copy   = plan.in;
    plan.change_table = true;
    plan.budget       = [&b, copy](uint32_t) { return budget_for(b, copy, 30); };
    b.run(plan);
    const auto& table = b.table();
    printf("INFO h_table b=%d: H(0)=0x%04x H(31)=0x%04x H(63)=0x%04x\n", coef, table[0], table[31], table[63]);
  }
  // No change pulse: the table stays as built although b changed
  RunPlan plan;
  plan.in        = plain_inputs();
  plan.in.coef_v = 1000;
  for (int i = 0; i < kCores; ++i) plan.in.act_sum[i] = 0x40000;
  RailInputs copy = plan.in;
  plan.budget     = [&b, copy](uint32_t) { return budget_for(b, copy, 20); };
  RunOutcome out  = b.run(plan);
  if (out.built) b.fail("table rebuilt without a change");
  b.end_case();
}

// HEADROOM zero and large
void case_headroom(Bench& b) {
  b.begin_case("headroom");
  for (unsigned headroom : {0u, 1u, 30u, 80u}) {
    for (int k = 0; k < 8; ++k) {
      RunPlan plan    = random_plan(b);
      plan.in.headroom = headroom;
      plan.in.rail_floor = 0;
      if (RailModel::need(plan.in, plan.in.ratio_min) > 255) plan.in.ratio_min = 0;
      plan.in.vmax     = std::max(plan.in.vmax, std::min(255u, RailModel::need(plan.in, plan.in.ratio_min)));
      RailInputs copy = plan.in;
      plan.budget     = [&b, copy](uint32_t mf) { return random_budget(b, copy, mf); };
      b.run(plan);
    }
  }
  b.end_case();
}

// Budgets below the minimum feasible budget, and floors above the budget
void case_low_budget(Bench& b) {
  b.begin_case("below_mf_and_floors");
  for (int k = 0; k < 12; ++k) {
    RunPlan plan = random_plan(b);
    for (int i = 0; i < kCores; ++i) plan.in.floor[i] = static_cast<unsigned>(b.uniform(20, 40));
    int kind = k % 3;
    plan.budget = [kind](uint32_t mf) {
      if (kind == 0) return mf / 2;
      if (kind == 1) return mf == 0 ? 0u : mf - 1;
      return mf;
    };
    RunOutcome out = b.run(plan);

    // Below MF the floors conflict when they cost at least what MF prices,
    // which a cost that falls with the ratio need not give
    uint64_t floors = 0;
    uint64_t lowest = 0;
    for (int i = 0; i < kCores; ++i) {
      floors += RailModel::cost(plan.in, b.table(), i, RailModel::floor_of(plan.in, i));
      lowest += RailModel::cost(plan.in, b.table(), i, plan.in.ratio_min);
    }
    bool priced = static_cast<uint64_t>(out.expected.floor_code) * floors >=
                  static_cast<uint64_t>(out.expected.low_code) * lowest;
    if (out.published && kind < 2 && priced && out.expected.min_feasible > 0 && !out.expected.floor_conflict &&
        RailModel::need(plan.in, plan.in.ratio_min) < 256)
      b.fail("budget below MF without a floor conflict");
  }
  b.end_case();
}

// MF just above a power step at rail code 126: the budget equal to MF holds
// every core at RATIO_MIN without a conflict, and the granted sum is at or
// below it
void case_round_up(Bench& b) {
  b.begin_case("p6_round_up");
  int found = 0;
  for (int k = 0; k < 400 && found < 6; ++k) {
    bool first = k == 0;
    RailInputs in = plain_inputs();
    ramp_table(in, 90, 2);
    in.guard      = 4;
    in.headroom   = 8;
    in.ratio_min  = 8;  // n(8) = 90 + 16 + 12 = 118
    in.rail_floor = 126;
    in.coef_v     = 0;
    for (int i = 0; i < kCores; ++i) {
      in.request[i] = 63;
      in.floor[i]   = 0;
      in.weight[i]  = 1;
      in.act_sum[i] = b.uniform64(0x200000, 0x2000000);
      in.theta[i]   = static_cast<uint32_t>(b.uniform(0x100, 0x1000));
    }
    // The first run builds the table of this group
    if (first) {
      RunPlan warm;
      warm.in           = in;
      warm.change_table = true;
      warm.budget       = [](uint32_t mf) { return mf; };
      b.run(warm);
    }
    // Keep inputs whose MF, rounded up, still gives a current budget below
    // the cores' current at RATIO_MIN, so only the test in watts passes
    uint64_t total = 0;
    for (int i = 0; i < kCores; ++i) total += RailModel::cost(in, b.table(), i, in.ratio_min);
    uint32_t mf = RailModel::watts_up(126, total);
    if ((126 * total) % 200 == 0 || b.model().budget_current(mf, 126) >= total) continue;
    ++found;
    RunPlan plan;
    plan.in     = in;
    plan.budget = [](uint32_t mf) { return mf; };
    RunOutcome out = b.run(plan);
    if (!out.published) continue;
    if (out.expected.floor_conflict) b.fail("budget at MF gives a floor conflict");
    for (int i = 0; i < kCores; ++i) {
      if (out.target[i] < in.ratio_min) {
        b.fail("core %d below RATIO_MIN at a budget of MF", i);
        break;
      }
    }
    if (out.mf != mf || out.budget != mf) b.fail("MF 0x%05x, expected 0x%05x", out.mf, mf);
  }
  if (found == 0) b.fail("no input found whose MF lies just above a power step");
  b.end_case();
}

// A faulted core holds the rail floor at 232: the search starts there, MF is
// taken there, and the budget is never exceeded
void case_rail_floor(Bench& b) {
  b.begin_case("p4_rail_floor");
  for (int k = 0; k < 10; ++k) {
    RailInputs in = plain_inputs();
    ramp_table(in, 100, 2);
    in.rail_floor = 232;
    in.vmax       = 240;
    for (int i = 0; i < kCores; ++i) {
      in.request[i] = 63;
      in.floor[i]   = 8;
      in.weight[i]  = 1;
      in.act_sum[i] = b.uniform64(0x10000, 0x200000);
      in.theta[i]   = static_cast<uint32_t>(b.uniform(0x100, 0x800));
    }
    RunPlan plan;
    plan.in           = in;
    plan.change_table = k == 0;
    uint32_t budget   = budget_for(b, in, static_cast<unsigned>(b.uniform(10, 40)));
    plan.budget      = [budget](uint32_t mf) { return std::max(budget, mf); };
    RunOutcome out   = b.run(plan);
    if (out.published && out.expected.rail < 232) b.fail("rail %u below the floor 232", out.expected.rail);
    if (out.published && out.expected.low_code != 232) b.fail("search starts at %u, not 232", out.expected.low_code);
  }
  b.end_case();
}

// Worst run: a table build, a fixed budget delay, the heaviest leakage load
// and every search trial, against three intervals
void case_worst_run(Bench& b) {
  b.begin_case("p3_worst_run");
  int burst = b.leak_burst();
  b.set_leak_load(burst, true);
  for (int k = 0; k < 40; ++k) {
    RunPlan plan      = random_plan(b);
    plan.change_table = true;
    plan.budget_delay = kBudgetDelay;
    plan.period       = kPeriodLimit;
    for (int i = 0; i < kCores; ++i) plan.in.weight[i] = static_cast<unsigned>(b.uniform(1, 255));
    b.run(plan);
  }
  b.set_leak_load(burst, false);
  b.end_case();
}

// MF in its fixed cycle with the leakage requests of two intervals back to
// back, placed anywhere in the run up to MF, with and without a table build
void case_mf_leak_edges(Bench& b) {
  b.begin_case("mf_leak_edges");
  int burst = b.leak_burst();
  b.set_leak_load(burst, false, true);
  for (int k = 0; k < 24; ++k) {
    uint64_t lead  = static_cast<uint64_t>(b.uniform(0, 7 * kCores + 166));
    uint64_t block = kInterval - static_cast<uint64_t>(burst);
    uint64_t at    = block > lead ? block - lead : 0;
    while ((b.cycle() / kInterval) % 2 != 0 || b.cycle() % kInterval != at) b.edge();
    RunPlan plan      = random_plan(b);
    plan.change_table = false;
    if (k % 3 != 2) b.pulse_change();
    plan.budget_delay = kBudgetDelay;
    plan.period       = kPeriodLimit;
    b.run(plan);
  }
  b.set_leak_load(burst, false);
  b.end_case();
}

// A run cut off by the next start publishes nothing, also during its build
void case_abandon(Bench& b) {
  b.begin_case("abandon");
  for (int k = 0; k < 16; ++k) {
    RunPlan first      = random_plan(b);
    first.budget       = nullptr;
    first.abandon_at   = static_cast<uint64_t>(k < 8 ? b.uniform(3, 150) : b.uniform(150, 900));
    first.change_table = k % 2 == 0;
    b.run(first);
    b.run(random_plan(b));
  }
  b.end_case();
}

}  // namespace

// ============================================================================
// Main
// ============================================================================
int main(int argc, char** argv) {
  uint64_t seed  = 1;
  int      runs  = 600;
  int      burst = kLeakBurst;
  for (int i = 1; i < argc; ++i) {
    if (!strncmp(argv[i], "+seed=", 6)) seed = strtoull(argv[i] + 6, nullptr, 0);
    if (!strncmp(argv[i], "+runs=", 6)) runs = atoi(argv[i] + 6);
    if (!strncmp(argv[i], "+leak_burst=", 12)) burst = atoi(argv[i] + 12);
  }

  Bench bench(seed, argc, argv);
  bench.set_leak_load(burst, false);
  try {
    bench.reset();
    bench.sweep_evaluator();
    case_table(bench);
    case_headroom(bench);
    case_low_budget(bench);
    case_round_up(bench);
    case_rail_floor(bench);
    case_abandon(bench);
    case_mf_leak_edges(bench);
    case_worst_run(bench);
    case_falling_cost(bench);
    case_freed_limit(bench);
    case_random(bench, runs);
    bench.report_shapes();
  } catch (const std::exception& error) {
    printf("FAIL N=%d seed=%" PRIu64 ": stopped: %s\n", kCores, seed, error.what());
    bench.fail("stopped: %s", error.what());
  }
  printf("INFO worst run: %" PRIu64 " cycles from the start to the publication (limit %" PRIu64
         "), %s table build, budget %" PRIu64 " cycles after MF\n",
         bench.worst_length(), kPeriodLimit, bench.worst_built() ? "with a" : "without a", bench.worst_delay());
  printf("INFO MF handed over at start + %" PRIu64 ", computed by start + %" PRIu64 " with a table build and start + %"
         PRIu64 " without; latest publication: budget + %" PRIu64 "\n",
         mf_cycle(), bench.worst_mf_built(), bench.worst_mf_kept(), bench.worst_tail());
  printf("SUMMARY test-alloc-rail N=%d seed=%" PRIu64 ": %" PRIu64 " runs, %" PRIu64 " cycles, %d failures\n", kCores,
         seed, bench.runs(), bench.cycle(), bench.failures());
  return bench.failures() == 0 ? 0 : 1;
}
