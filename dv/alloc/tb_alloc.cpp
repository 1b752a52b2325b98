// ============================================================================
// tb_alloc.cpp : budget allocator testbench against the control model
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
#include <optional>
#include <random>
#include <string>
#include <type_traits>
#include <vector>

#include "Vtb_alloc_top.h"
#include "func_eval_model.h"
#include "ref_control.h"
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
constexpr uint32_t kPowerMax    = (1u << 20) - 1;
constexpr int      kLeakBurst   = 17;   // leakage-unit requests per interval
constexpr int      kMaxRequests = 21;   // allocator requests per run
constexpr int      kDetail      = 6;    // failures printed in full per case
constexpr int      kSeqChecks   = 4;    // sequencer assertion conditions on seq_checks_o

// Packed layouts of the mvp_pkg types on the ports
constexpr int kHeldCoreBase  = 108;  // core[0] above rail floor, rail, max_temp, averages, package
constexpr int kHeldCoreW     = 120;
constexpr int kHeldRatioLsb  = 0;    // within core_result_t
constexpr int kHeldStaleLsb  = 6;
constexpr int kHeldThetaLsb  = 7;
constexpr int kHeldCurLsb    = 27;
constexpr int kHeldLeakLsb   = 47;
constexpr int kHeldDynLsb    = 67;
constexpr int kHeldSumLsb    = 87;
constexpr int kHeldFloorLsb  = 0;
constexpr int kHeldRailLsb   = 8;
constexpr int kCfgW         = 20;   // alloc_cfg_t: request, floor, weight
constexpr int kVfCodesLsb   = 22;   // vf_group_t: codes, guard, vmax, ratio_min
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

template <typename T, typename std::enable_if<std::is_integral<T>::value, int>::type = 0>
void set_bits(T& value, int lsb, int width, uint64_t field) {
  uint64_t mask = low_mask(width) << lsb;
  value = static_cast<T>((static_cast<uint64_t>(value) & ~mask) | ((field << lsb) & mask));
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

// ============================================================================
// Evaluator results as the design returns them
// ============================================================================
struct EvalTable {
  std::array<std::vector<uint32_t>, 2> value;
  bool                                 complete = false;
  uint32_t                             model_differs = 0;
};

// ============================================================================
// One run: the inputs presented at its start and the budget it is given
// ============================================================================
struct RunPlan {
  AllocInputs in;
  // Budget from the model's MF; empty for a run that is abandoned
  std::function<uint32_t(uint32_t min_feasible)> budget;
  int      budget_delay = 8;      // cycles from MF to the budget
  uint64_t period       = 4 * kInterval;
  bool     perturb      = false;  // other values on the inputs after the start
  uint64_t abandon_at   = 0;      // next start this many cycles after the start
  bool     abandon_at_post = false;  // or earlier, in the cycle after a request is posted
};

struct RunOutcome {
  bool                  mf_seen   = false;
  uint32_t              mf        = 0;
  int                   mf_count  = 0;
  uint64_t              mf_cycle  = 0;
  uint64_t              budget_cycle = 0;
  uint32_t              budget    = 0;
  bool                  published = false;
  int                   publish_count = 0;
  uint64_t              publish_cycle = 0;
  std::vector<unsigned> target;
  std::vector<unsigned> ratio_reg;
  uint32_t              granted   = 0;
  bool                  conflict_at_publish = false;
  bool                  conflict_after      = false;
  int                   requests  = 0;
  AllocResult           expected;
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
    table_.value[0].assign(1u << 16, 0);
    table_.value[1].assign(1u << 16, 0);
    model_.reset(new AllocModel([this](uint16_t arg) { return evaluator(0, arg); },
                                [this](uint16_t arg) { return evaluator(1, arg); }));
  }

  ~Bench() { top_->final(); }

  std::mt19937_64&  rng() { return rng_; }
  const AllocModel& model() const { return *model_; }
  uint64_t          seed() const { return seed_; }
  int               failures() const { return failures_; }
  uint64_t          runs() const { return runs_; }
  uint64_t          cycle() const { return cycle_; }
  uint64_t          carried() const { return carried_; }
  const std::array<uint64_t, kSeqChecks>& seq_checks() const { return seq_checks_; }

  int uniform(int low, int high) { return std::uniform_int_distribution<int>(low, high)(rng_); }
  uint64_t uniform64(uint64_t low, uint64_t high) {
    return std::uniform_int_distribution<uint64_t>(low, high)(rng_);
  }
  bool chance(double p) { return std::bernoulli_distribution(p)(rng_); }

  uint32_t evaluator(int function, uint16_t arg) const {
    if (table_.complete) return table_.value[function][arg];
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
    printf("FAIL [%s] N=%d seed=%" PRIu64 " run=%" PRIu64 " cycle=%" PRIu64 ": %s\n", case_name_.c_str(),
           kCores, seed_, case_runs_, cycle_, text);
  }

  void begin_case(const char* name) {
    case_name_     = name;
    case_failures_ = 0;
    case_runs_     = 0;
    tally_.fill(0);
  }

  void end_case() {
    printf("CASE %-22s N=%-2d seed=%-4" PRIu64 " %5" PRIu64 " runs  %s", case_name_.c_str(), kCores, seed_,
           case_runs_, case_failures_ == 0 ? "pass\n" : "");
    if (case_failures_ != 0) printf("FAIL (%d failures)\n", case_failures_);
    printf("INFO %s: floor conflict %d, final check stepped down %d, budget below MF %d, chosen code at "
           "c_lo %d, at VMAX %d, between %d\n",
           case_name_.c_str(), tally_[0], tally_[1], tally_[2], tally_[3], tally_[4], tally_[5]);
  }

  // --------------------------------------------------------------------------
  // Clock and reset
  // --------------------------------------------------------------------------
  void reset() {
    top_->rst_ni  = 0;
    top_->start_i = 0;
    top_->budget_valid_i = 0;
    top_->leak_req_valid_i = 0;
    for (int k = 0; k < 4; ++k) edge();
    top_->rst_ni = 1;
    for (int k = 0; k < 4; ++k) edge();
  }

  // Drives the leakage client, evaluates the cycle and applies the edge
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

  // --------------------------------------------------------------------------
  // Evaluator sweep: every argument of both functions through the leakage client
  // --------------------------------------------------------------------------
  void sweep_evaluator() {
    begin_case("evaluator_sweep");
    sweeping_ = true;
    sweep_sent_ = 0;
    sweep_got_  = 0;
    while (sweep_got_ < 2u * 65536u) {
      edge();
      if (cycle_ > 400000) {
        fail("evaluator sweep stalled at %u of %u results", sweep_got_, 2u * 65536u);
        break;
      }
    }
    sweeping_ = false;
    top_->leak_req_valid_i = 0;

    uint32_t unfaithful = 0;
    for (int f = 0; f < 2; ++f) {
      for (uint32_t arg = 0; arg < 65536u; ++arg) {
        auto     function = static_cast<FuncEvalModel::Function>(f);
        uint32_t value    = table_.value[f][arg];
        uint32_t low      = FuncEvalModel::exact_floor(function, static_cast<uint16_t>(arg));
        uint32_t high     = FuncEvalModel::exact_ceil(function, static_cast<uint16_t>(arg));
        if (value != low && value != high && unfaithful++ < 4)
          fail("%s(0x%04x) = 0x%05x, not 0x%05x or 0x%05x", f == 0 ? "2^x" : "1/x", arg, value, low, high);
        if (value != reference_.eval(function, static_cast<uint16_t>(arg))) ++table_.model_differs;
      }
    }
    table_.complete = true;
    case_runs_      = 1;
    printf("INFO evaluator: %u results, %u not faithful, %u differ from func_eval_model\n", 2u * 65536u,
           unfaithful, table_.model_differs);
    end_case();
  }

  // --------------------------------------------------------------------------
  // One run
  // --------------------------------------------------------------------------
  RunOutcome run(const RunPlan& plan) {
    ++runs_;
    ++case_runs_;
    RunOutcome out;
    out.expected.min_feasible = model_->min_feasible(plan.in);

    // Inputs presented from the start cycle
    present(plan.in);
    top_->start_i = 1;
    uint64_t start_cycle = cycle_;
    edge();
    top_->start_i = 0;
    uint64_t first = cycle_;  // first cycle of the run
    if (top_->alloc_req_valid_o) ++carried_;

    uint64_t end         = start_cycle + (plan.abandon_at != 0 ? plan.abandon_at : plan.period);
    bool     perturbed   = false;
    uint64_t budget_at   = 0;
    uint32_t budget      = 0;
    bool     budget_sent = false;
    int      after_publish = -1;
    active_  = &out;
    while (cycle_ < end) {
      if (plan.perturb && !perturbed && cycle_ >= first + 3) {
        present_noise(plan.in);
        perturbed = true;
      }

      // Budget pulse
      top_->budget_valid_i = 0;
      if (out.mf_seen && !budget_sent && plan.budget && budget_at == 0) {
        budget    = plan.budget(out.expected.min_feasible);
        budget_at = out.mf_cycle + static_cast<uint64_t>(std::max(1, plan.budget_delay));
      }
      if (budget_at != 0 && !budget_sent && cycle_ == budget_at) {
        top_->budget_i       = budget;
        top_->budget_valid_i = 1;
        budget_sent          = true;
        out.budget           = budget;
        out.budget_cycle     = cycle_;
      }

      bool request_before = top_->alloc_req_valid_o;
      edge();

      // Next start in the cycle after a post, with the leakage client free to
      // refuse the request in that cycle
      if (plan.abandon_at_post && !request_before && top_->alloc_req_valid_o && leak_left_ > 0 && !leak_sent_) {
        leak_force_ = true;
        break;
      }

      if (out.published && after_publish < 0) {
        after_publish = 0;
      } else if (after_publish == 0) {
        // Registers one cycle after the publication
        out.ratio_reg.assign(kCores, 0);
        for (int i = 0; i < kCores; ++i) out.ratio_reg[i] = get_bits(top_->alloc_ratio_o, 6 * i, 6);
        out.granted        = static_cast<uint32_t>(top_->granted_sum_o);
        out.conflict_after = top_->floor_conflict_o;
        after_publish      = 1;
      }
    }
    top_->budget_valid_i = 0;
    active_ = nullptr;

    if (plan.abandon_at != 0) {
      if (out.published) fail("abandoned run published a target set at cycle %" PRIu64, out.publish_cycle);
      return out;
    }
    out.expected = model_->run(plan.in, out.budget);
    check(plan, out, first);
    return out;
  }

  // Prints a run's inputs after a failure
  void dump(const AllocInputs& in, uint32_t budget) {
    if (case_failures_ > kDetail) return;
    printf("  inputs: v_h=%u guard=%u vmax=%u ratio_min=%u power_scale=0x%x coef_v=%d budget=0x%05x\n",
           in.held_vcode, in.guard, in.vmax, in.ratio_min, in.power_scale, in.coef_v, budget);
    for (int i = 0; i < in.cores(); ++i)
      printf("  core %2d: S=0x%09" PRIx64 " L=0x%05x req=%u floor=%u weight=%u\n", i, in.act_sum[i], in.leak[i],
             in.request[i], in.floor[i], in.weight[i]);
    printf("  codes:");
    for (int r = 0; r < kRatios; ++r) printf(" %u", in.code[r]);
    printf("\n");
  }

 private:
  // --------------------------------------------------------------------------
  // Inputs
  // --------------------------------------------------------------------------
  void present(const AllocInputs& in) {
    for (int w = 0; w < (kHeldCoreBase + kHeldCoreW * kMaxCores + 31) / 32; ++w) top_->held_i[w] = 0;
    for (int i = 0; i < kCores; ++i) {
      int base = kHeldCoreBase + kHeldCoreW * i;
      set_bits(top_->held_i, base + kHeldSumLsb, 33, in.act_sum[i]);
      set_bits(top_->held_i, base + kHeldLeakLsb, 20, in.leak[i]);
      set_bits(top_->held_i, base + kHeldDynLsb, 20, static_cast<uint64_t>(uniform(0, kPowerMax)));
      set_bits(top_->held_i, base + kHeldStaleLsb, 1, static_cast<uint64_t>(uniform(0, 1)));
      set_bits(top_->held_i, base + kHeldRatioLsb, 6, static_cast<uint64_t>(uniform(0, 63)));
      set_bits(top_->held_i, base + kHeldCurLsb, 20, static_cast<uint64_t>(uniform(0, kPowerMax)));
      set_bits(top_->held_i, base + kHeldThetaLsb, 20, static_cast<uint64_t>(uniform(0, kPowerMax)));
    }
    set_bits(top_->held_i, kHeldFloorLsb, 8, static_cast<uint64_t>(uniform(0, 255)));
    // Package values the allocator does not read
    set_bits(top_->held_i, 16, 12, static_cast<uint64_t>(uniform(0, 0xFFF)));
    set_bits(top_->held_i, 28, 40, uniform64(0, low_mask(40)));
    set_bits(top_->held_i, 68, 40, uniform64(0, low_mask(40)));
    set_bits(top_->held_i, kHeldRailLsb, 8, in.held_vcode);
    present_config(in);
  }

  void present_config(const AllocInputs& in) {
    set_cfg_bits(in);
    for (int r = 0; r < kRatios; ++r) set_bits(top_->vf_active_i, kVfCodesLsb + 8 * r, 8, in.code[r]);
    set_bits(top_->vf_active_i, kVfGuardLsb, 8, in.guard);
    set_bits(top_->vf_active_i, kVfVmaxLsb, 8, in.vmax);
    set_bits(top_->vf_active_i, 0, 6, in.ratio_min);
    top_->power_scale_i = in.power_scale;
    top_->coef_v_i      = static_cast<uint16_t>(in.coef_v);
  }

  void set_cfg_bits(const AllocInputs& in) {
    for (int i = 0; i < kCores; ++i) {
      uint64_t word = (static_cast<uint64_t>(in.request[i]) << 14) | (static_cast<uint64_t>(in.floor[i]) << 8) |
                      in.weight[i];
      set_bits(top_->alloc_cfg_i, kCfgW * i, kCfgW, word);
    }
  }

  // Values written after the start belong to the next run
  void present_noise(const AllocInputs& in) {
    AllocInputs other = in;
    for (int i = 0; i < kCores; ++i) {
      other.request[i] = uniform(0, 63);
      other.floor[i]   = uniform(0, 63);
      other.weight[i]  = uniform(0, 255);
    }
    for (int r = 0; r < kRatios; ++r) other.code[r] = std::min(255, static_cast<int>(in.code[r]) + uniform(0, 9));
    other.guard       = uniform(0, 20);
    other.vmax        = uniform(0, 255);
    other.ratio_min   = uniform(0, 63);
    other.power_scale = uniform(0, 0xFFFF);
    other.coef_v      = uniform(-32768, 32767);
    present_config(other);
  }

  // --------------------------------------------------------------------------
  // Leakage client: at most 17 requests in each interval and never two in a
  // row, as the leakage unit sends them
  // --------------------------------------------------------------------------
  void drive_leak() {
    if (sweeping_) {
      if (sweep_sent_ < 2u * 65536u) {
        uint32_t function = sweep_sent_ & 1u;
        uint32_t arg      = sweep_sent_ >> 1;
        top_->leak_req_valid_i = 1;
        top_->leak_req_i = static_cast<uint32_t>((function << (16 + kReqTagW)) | (arg << kReqTagW) |
                                                 (sweep_sent_ & 0xFu));
        sweep_args_[sweep_sent_ & 0xFu] = sweep_sent_;
        ++sweep_sent_;
        leak_sent_ = true;
      } else {
        top_->leak_req_valid_i = 0;
        leak_sent_             = false;
      }
      return;
    }
    uint64_t phase = cycle_ % kInterval;
    if (phase == 0) {
      leak_left_  = chance(0.8) ? kLeakBurst : uniform(0, kLeakBurst);
      leak_start_ = static_cast<uint64_t>(uniform(0, static_cast<int>(kInterval) - 60));
      leak_gaps_  = chance(0.5);
    }
    bool send = leak_left_ > 0 && !leak_sent_ &&
                (leak_force_ || (phase >= leak_start_ && (!leak_gaps_ || chance(0.5))));
    top_->leak_req_valid_i = send ? 1 : 0;
    top_->leak_req_i       = static_cast<uint32_t>(uniform(0, (1 << 21) - 1));
    if (send) --leak_left_;
    leak_sent_  = send;
    leak_force_ = false;
  }

  // --------------------------------------------------------------------------
  // Outputs of the cycle, sampled before its edge
  // --------------------------------------------------------------------------
  void observe() {
    // Outputs are defined only once a rising edge has passed in reset
    if (cycle_ == 0) return;
    for (int k = 0; k < kSeqChecks; ++k)
      if ((top_->seq_checks_o >> k) & 1u) ++seq_checks_[k];
    if (top_->rsp_valid_o && sweeping_) {
      uint32_t rsp    = static_cast<uint32_t>(top_->rsp_o);
      uint32_t client = (rsp >> (kRspResultW + kReqTagW)) & 1u;
      uint32_t tag    = (rsp >> kRspResultW) & 0xFu;
      uint32_t index  = sweep_args_[tag];
      if (client == 0) {
        table_.value[index & 1u][index >> 1] = rsp & low_mask(kRspResultW);
        ++sweep_got_;
      }
    }
    if (active_ == nullptr) {
      if (top_->target_valid_o) fail("target set published with no run in progress");
      return;
    }
    RunOutcome& out = *active_;
    if (top_->alloc_req_valid_o && top_->alloc_req_ready_o) ++out.requests;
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
  // Checks of one run
  // --------------------------------------------------------------------------
  void check(const RunPlan& plan, const RunOutcome& out, uint64_t first) {
    const AllocResult& want = out.expected;
    const AllocInputs& in   = plan.in;
    int before = case_failures_;
    unsigned low = AllocModel::need(in, in.ratio_min);
    tally_[0] += want.floor_conflict ? 1 : 0;
    tally_[1] += want.stepped_down ? 1 : 0;
    tally_[2] += out.budget < want.min_feasible ? 1 : 0;
    tally_[want.rail == low ? 3 : want.rail == in.vmax ? 4 : 5]++;

    // Minimum feasible budget and its timing
    if (!out.mf_seen) {
      fail("no minimum feasible budget handed over");
    } else {
      if (out.mf != want.min_feasible) fail("MF 0x%05x, model 0x%05x", out.mf, want.min_feasible);
      if (out.mf_count != 1) fail("MF handed over %d times", out.mf_count);
      uint64_t latest = first + 2 * kCores + 50;
      if (out.mf_cycle > latest)
        fail("MF at start + %" PRIu64 ", latest start + %d", out.mf_cycle - first, 2 * kCores + 50);
    }

    // Target set and its timing
    if (!out.published) {
      fail("no target set published within %" PRIu64 " cycles", plan.period);
    } else {
      if (out.publish_count != 1) fail("target set published %d times", out.publish_count);
      uint64_t latest = out.budget_cycle + 53 * kCores + 400;
      if (out.publish_cycle > latest)
        fail("published at budget + %" PRIu64 ", latest budget + %d", out.publish_cycle - out.budget_cycle,
             53 * kCores + 400);
      if (out.requests > kMaxRequests) fail("%d evaluator requests in one run, at most %d", out.requests, kMaxRequests);
      compare_ratios("target_o", out.target, want.ratio);
      if (!out.ratio_reg.empty()) compare_ratios("alloc_ratio_o", out.ratio_reg, want.ratio);
      if (out.granted != want.granted_sum)
        fail("granted_sum_o 0x%05x, model 0x%05x (budget 0x%05x, rail %u)", out.granted, want.granted_sum,
             out.budget, want.rail);
      if (out.conflict_at_publish != want.floor_conflict && out.conflict_after != want.floor_conflict)
        fail("floor_conflict_o %d at publication, model %d", out.conflict_at_publish, want.floor_conflict);

      // Granted sum at or below the budget, unless leakage alone is above it
      bool all_zero = std::all_of(out.target.begin(), out.target.end(), [](unsigned r) { return r == 0; });
      if (out.granted > out.budget && !(want.granted > out.budget && all_zero))
        fail("granted sum 0x%05x above budget 0x%05x", out.granted, out.budget);

      // Each granted ratio is costed at a code that covers it
      if (in.coef_v >= 0) {
        unsigned code = 0;
        for (int i = 0; i < kCores; ++i) code = std::max(code, AllocModel::need(in, out.target[i]));
        uint64_t at_need = model_->leakage_at(in, code);
        for (int i = 0; i < kCores; ++i)
          at_need += AllocModel::dynamic_power(in.act_sum[i], code, out.target[i], in.power_scale);
        if (AllocModel::sat20(at_need) > out.granted)
          fail("ratios cost 0x%05" PRIx64 " at their own code %u, above the granted sum 0x%05x", at_need, code,
               out.granted);
      }
    }
    if (case_failures_ != before) dump(in, out.budget);
  }

  void compare_ratios(const char* what, const std::vector<unsigned>& got, const std::vector<unsigned>& want) {
    if (got == want) return;
    std::string text;
    for (int i = 0; i < kCores; ++i) {
      char item[32];
      snprintf(item, sizeof(item), got[i] == want[i] ? " %u" : " %u(%u)", got[i], want[i]);
      text += item;
    }
    fail("%s differs from the model, got(model):%s", what, text.c_str());
  }

  uint64_t                          seed_;
  std::mt19937_64                   rng_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vtb_alloc_top>    top_;
  std::unique_ptr<AllocModel>       model_;
  FuncEvalModel                     reference_;
  EvalTable                         table_;
  RunOutcome*                       active_ = nullptr;
  uint64_t                          cycle_  = 0;
  uint64_t                          runs_   = 0;
  int                               failures_ = 0;
  std::string                       case_name_;
  int                               case_failures_ = 0;
  uint64_t                          case_runs_     = 0;
  std::array<int, 6>                tally_{};

  // Leakage client
  bool                      sweeping_   = false;
  uint32_t                  sweep_sent_ = 0;
  uint32_t                  sweep_got_  = 0;
  std::array<uint32_t, 16>  sweep_args_{};
  int                       leak_left_  = 0;
  uint64_t                  leak_start_ = 0;
  bool                      leak_gaps_  = false;
  bool                      leak_sent_  = false;
  bool                      leak_force_ = false;
  uint64_t                  carried_    = 0;  // runs begun with a request of the run before waiting
  std::array<uint64_t, kSeqChecks> seq_checks_{};  // cycles in each condition of seq_checks_o
};

// ============================================================================
// Stimulus helpers
// ============================================================================
// Ramp table: code(r) = base + step x r, capped at 255
void ramp_table(AllocInputs& in, unsigned base, unsigned step) {
  for (int r = 0; r < kRatios; ++r) in.code[r] = std::min(255u, base + step * static_cast<unsigned>(r));
}

AllocInputs plain_inputs() {
  AllocInputs in = AllocInputs::reset_values(kCores);
  in.held_vcode  = 120;
  return in;
}

// Budget that buys ratio r on every core at its own code, with spare steps
uint32_t budget_for(const AllocModel& model, const AllocInputs& in, unsigned ratio, uint32_t spare) {
  unsigned code = AllocModel::need(in, ratio);
  uint64_t cost = model.leakage_at(in, code);
  for (int i = 0; i < in.cores(); ++i) cost += AllocModel::dynamic_power(in.act_sum[i], code, ratio, in.power_scale);
  return AllocModel::sat20(cost + spare);
}

uint64_t log_uniform(Bench& b, int max_bits) {
  int bits = b.uniform(0, max_bits);
  return bits == 0 ? 0 : b.uniform64(0, low_mask(bits));
}

AllocInputs random_inputs(Bench& b) {
  AllocInputs in = plain_inputs();

  // Non-decreasing table with flat runs and jumps, legal at RATIO_MIN
  for (;;) {
    unsigned code = b.uniform(20, 170);
    for (int r = 0; r < kRatios; ++r) {
      int pick = b.uniform(0, 99);
      if (r > 0) code += pick < 30 ? 0 : pick < 85 ? b.uniform(1, 3) : b.uniform(4, 12);
      in.code[r] = std::min(255u, code);
    }
    in.guard     = b.chance(0.1) ? 0 : b.uniform(0, 12);
    in.ratio_min = b.chance(0.2) ? 0 : b.uniform(0, 24);
    unsigned low = AllocModel::need(in, in.ratio_min);
    if (low > 240) continue;
    int pick = b.uniform(0, 9);
    in.vmax  = pick == 0 ? low : pick == 1 ? 240 : b.uniform(low, 240);
    break;
  }

  // Cores
  bool equal_weights = b.chance(0.2);
  unsigned shared    = b.uniform(0, 255);
  for (int i = 0; i < kCores; ++i) {
    in.act_sum[i] = b.chance(0.05) ? (1ull << 33) - 1 : b.chance(0.2) ? log_uniform(b, 33)
                                                                       : b.uniform64(0x4000, 0x100000);
    in.leak[i]    = static_cast<uint32_t>(b.chance(0.05) ? kPowerMax : b.chance(0.2) ? log_uniform(b, 20)
                                                                                     : b.uniform(0, 0x800));
    in.request[i] = b.chance(0.3) ? 63 : b.uniform(0, 63);
    in.floor[i]   = b.chance(0.3) ? 0 : b.uniform(0, 63);
    in.weight[i]  = equal_weights ? shared : b.chance(0.1) ? 0 : b.uniform(0, 255);
  }
  in.held_vcode  = b.chance(0.5) ? b.uniform(in.code[0], std::min(255u, in.vmax + 10)) : b.uniform(0, 255);
  int pick       = b.uniform(0, 9);
  in.coef_v      = pick < 3 ? 0 : pick < 7 ? b.uniform(0, 4000) : pick < 9 ? b.uniform(-4000, -1)
                                                                             : b.uniform(-32768, 32767);
  in.power_scale = b.chance(0.7) ? b.uniform(0x40, 0x200) : b.uniform(0, 0xFFFF);
  return in;
}

// Budget picked around the costs of the run
uint32_t random_budget(Bench& b, const AllocInputs& in, uint32_t min_feasible) {
  uint32_t top = budget_for(b.model(), in, AllocModel::rmax(in), 0);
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

// ============================================================================
// Directed cases
// ============================================================================
// (a) two heavy-and-light cores with floors of 5 over a sweep of tight budgets
void case_floors_five(Bench& b) {
  b.begin_case("a_floors_five");
  AllocInputs in = plain_inputs();
  in.ratio_min   = 2;
  in.guard       = 4;
  for (int r = 0; r < kRatios; ++r) in.code[r] = std::min(255, 90 + 3 * r + (r >= 6 ? 12 : 0) + (r >= 12 ? 20 : 0));
  in.vmax       = 240;
  in.held_vcode = 120;
  in.coef_v     = 1200;
  for (int i = 0; i < kCores; ++i) {
    in.request[i] = 63;
    in.floor[i]   = 5;
    in.weight[i]  = i == 0 ? 99 : 1;
    in.act_sum[i] = i == 0 ? 0x200000ull : 0x10000ull;
    in.leak[i]    = 0x300;
  }
  uint32_t low  = budget_for(b.model(), in, 5, 0);
  uint32_t high = budget_for(b.model(), in, 20, 0);
  for (int k = 0; k <= 40; ++k) {
    uint32_t budget = low + static_cast<uint32_t>((static_cast<uint64_t>(high - low) * k) / 40);
    RunPlan  plan;
    plan.in     = in;
    plan.budget = [budget](uint32_t) { return budget; };
    b.run(plan);
  }
  b.end_case();
}

// (b) weight sum 3, whose 1/x value rounds up, splitting the largest amount
void case_weight_three(Bench& b) {
  b.begin_case("b_weight_three");
  uint32_t recip = b.evaluator(1, 0x8000);
  printf("INFO 1/x at 1.5 is 0x%05x (exact 0x%05x.aa)\n", recip, 0xAAAA);
  if (recip != 0xAAAB) printf("INFO the evaluator rounds 1/1.5 down, so the case does not reach the round-up\n");

  // Shares of 2^20 - 1 from the model arithmetic
  uint64_t sum = 0;
  for (unsigned w : {1u, 2u}) sum += b.model().share(kPowerMax, w, 3);
  if (sum > kPowerMax) b.fail("model shares of 0x%05x sum to 0x%05" PRIx64, kPowerMax, sum);

  AllocInputs in = plain_inputs();
  ramp_table(in, 100, 2);
  in.ratio_min = 0;
  in.guard     = 4;
  for (int i = 0; i < kCores; ++i) {
    in.request[i] = 63;
    in.floor[i]   = 0;
    in.weight[i]  = i == 0 ? 1 : i == 1 ? 2 : 0;
    in.act_sum[i] = i < 2 ? 0xC00000ull : 0;
    in.leak[i]    = 0;
  }
  if (kCores >= 3) {
    in.weight[0] = in.weight[1] = in.weight[2] = 1;
    in.act_sum[2] = 0xC00000ull;
  }
  for (uint32_t budget : {kPowerMax, kPowerMax - 1, kPowerMax - 2, kPowerMax - 3, 0xC0000u, 0x80001u}) {
    RunPlan plan;
    plan.in     = in;
    plan.budget = [budget](uint32_t) { return budget; };
    b.run(plan);
  }
  b.end_case();
}

// (d) equal cores with budget for ratio 30 stay at 30 over successive periods
void case_two_pass(Bench& b) {
  b.begin_case("d_two_pass_drift");
  AllocInputs in = plain_inputs();
  ramp_table(in, 100, 2);
  for (int i = 0; i < kCores; ++i) {
    in.request[i] = 63;
    in.floor[i]   = 8;
    in.weight[i]  = 1;
    in.act_sum[i] = 0x40000ull;
    in.leak[i]    = 0x180;
  }
  in.held_vcode = AllocModel::need(in, 30);
  uint32_t base = budget_for(b.model(), in, 30, 0);
  uint32_t budget = AllocModel::sat20(base + (base >> 14) + 2 * kCores + 2);
  in.held_vcode = 120;
  for (int period = 0; period < 8; ++period) {
    RunPlan plan;
    plan.in     = in;
    plan.budget = [budget](uint32_t) { return budget; };
    RunOutcome out = b.run(plan);
    if (period >= 1 && out.published) {
      for (int i = 0; i < kCores; ++i) {
        if (out.target[i] != 30) {
          b.fail("period %d core %d at ratio %u, budget 0x%05x buys 30", period, i, out.target[i], budget);
          break;
        }
      }
    }
    // The next held set is taken at the rail the sequencer settles on
    unsigned rail = 0;
    for (unsigned r : out.target) rail = std::max(rail, AllocModel::need(in, std::max(r, in.ratio_min)));
    in.held_vcode = rail;
  }
  b.end_case();
}

// (e) ratios 20 to 30 share the top code, and a budget for 25 buys 25
void case_top_code(Bench& b) {
  b.begin_case("e_top_code");
  AllocInputs in = plain_inputs();
  in.guard = 4;
  for (int r = 0; r < kRatios; ++r) in.code[r] = r < 20 ? 100 + 2 * r : r <= 30 ? 150 : std::min(255, 150 + 3 * (r - 30));
  in.vmax      = 154;
  in.ratio_min = 8;
  for (int i = 0; i < kCores; ++i) {
    in.request[i] = 63;
    in.floor[i]   = 8;
    in.weight[i]  = 1;
    in.act_sum[i] = 0x40000ull;
    in.leak[i]    = 0x100;
  }
  in.held_vcode = 154;
  for (uint32_t spare : {0u, 1u, 2u * kCores + 8u}) {
    uint32_t base   = budget_for(b.model(), in, 25, 0);
    uint32_t budget = AllocModel::sat20(base + (base >> 14) + 2 * kCores + spare);
    RunPlan  plan;
    plan.in     = in;
    plan.budget = [budget](uint32_t) { return budget; };
    RunOutcome out = b.run(plan);
    for (int i = 0; out.published && i < kCores; ++i) {
      if (out.target[i] != 25) {
        b.fail("core %d at ratio %u, budget 0x%05x buys 25 at the top code", i, out.target[i], budget);
        break;
      }
    }
  }
  b.end_case();
}

// (f) leakage doubling per 100 mV: the chosen point fits with its own leakage
// and the rail settles
void case_steep_leakage(Bench& b) {
  b.begin_case("f_steep_leakage");
  constexpr int32_t  kCoefV = 3277;  // 2^(1/20) per code, 16 fraction bits
  constexpr unsigned kV0    = 180;
  AllocInputs in = plain_inputs();
  ramp_table(in, 100, 2);
  in.coef_v = kCoefV;
  std::vector<uint32_t> l0(kCores);
  for (int i = 0; i < kCores; ++i) {
    in.request[i] = 63;
    in.floor[i]   = 8;
    in.weight[i]  = 1 + (i % 3);
    in.act_sum[i] = 0x30000ull + 0x2000ull * i;
    l0[i]         = 0x200 + 0x20 * i;
  }
  // Leakage of the interval path at rail v with T = T0
  auto leak_at = [&](int core, unsigned vcode) {
    int64_t  exponent = static_cast<int64_t>(kCoefV) * (static_cast<int64_t>(vcode) - kV0);
    int64_t  whole    = exponent >= 0 ? exponent >> 16 : -((-exponent + 65535) >> 16);
    uint32_t e        = b.evaluator(0, static_cast<uint16_t>(exponent - whole * 65536));
    uint64_t product  = static_cast<uint64_t>(l0[core]) * e;
    int64_t  shift    = whole - 16;
    uint64_t value    = shift >= 0 ? (shift > 30 ? kPowerMax : product << shift) : (-shift >= 64 ? 0 : product >> -shift);
    return AllocModel::sat20(value);
  };

  for (int setting = 0; setting < 3; ++setting) {
    unsigned rail   = 120;
    uint32_t budget = 0;
    std::vector<unsigned> rails;
    for (int period = 0; period < 10; ++period) {
      in.held_vcode = rail;
      for (int i = 0; i < kCores; ++i) in.leak[i] = leak_at(i, rail);
      if (period == 0) {
        AllocInputs at = in;
        at.held_vcode  = AllocModel::need(in, 24 + 6 * setting);
        for (int i = 0; i < kCores; ++i) at.leak[i] = leak_at(i, at.held_vcode);
        budget = budget_for(b.model(), at, 24 + 6 * setting, 37);
      }
      RunPlan plan;
      plan.in     = in;
      plan.budget = [budget](uint32_t) { return budget; };
      RunOutcome out = b.run(plan);
      if (!out.published) break;

      // Dynamic cost and leakage at the rail the ratios need
      unsigned next = 0;
      for (unsigned r : out.target) next = std::max(next, AllocModel::need(in, std::max(r, in.ratio_min)));
      uint64_t own = 0, slack = 2 * kCores + 2;
      for (int i = 0; i < kCores; ++i) {
        uint32_t leak = leak_at(i, next);
        own += leak + AllocModel::dynamic_power(in.act_sum[i], next, std::max(out.target[i], in.ratio_min),
                                                in.power_scale);
        slack += leak >> 15;
      }
      if (own > static_cast<uint64_t>(budget) + slack)
        b.fail("setting %d period %d: ratios at rail %u cost 0x%05" PRIx64 " with their own leakage, budget 0x%05x",
               setting, period, next, own, budget);
      rails.push_back(next);
      rail = next;
    }
    // No swing once settled
    for (size_t k = 4; k < rails.size(); ++k) {
      if (rails[k] != rails[k - 1]) {
        std::string text;
        for (unsigned r : rails) text += " " + std::to_string(r);
        b.fail("setting %d: rail moves after settling:%s", setting, text.c_str());
        break;
      }
    }
  }
  b.end_case();
}

// (g) a budget below the cost of the floors
void case_floor_conflict(Bench& b) {
  b.begin_case("g_floor_conflict");
  AllocInputs in = plain_inputs();
  ramp_table(in, 100, 2);
  for (int i = 0; i < kCores; ++i) {
    in.request[i] = 40;
    in.floor[i]   = 20 + (i % 5);
    in.weight[i]  = 1 + i;
    in.act_sum[i] = 0x40000ull;
    in.leak[i]    = 0x100;
  }
  uint32_t floors = 0;
  {
    unsigned top  = *std::max_element(in.floor.begin(), in.floor.end());
    unsigned code = AllocModel::need(in, top);
    uint64_t cost = b.model().leakage_at(in, code);
    for (int i = 0; i < kCores; ++i) cost += AllocModel::dynamic_power(in.act_sum[i], code, in.floor[i], in.power_scale);
    floors = AllocModel::sat20(cost);
  }
  for (uint32_t budget : {floors - 1, floors, floors + 1, floors / 2, b.model().min_feasible(in)}) {
    RunPlan plan;
    plan.in     = in;
    plan.budget = [budget](uint32_t) { return budget; };
    RunOutcome out = b.run(plan);
    bool expected = budget < floors;
    if (out.published && out.expected.floor_conflict != expected)
      b.fail("model floor conflict %d for budget 0x%05x and floors 0x%05x", out.expected.floor_conflict, budget,
             floors);
  }
  b.end_case();
}

// Budget from the capping model, clamped with the MF of the same run
void case_capping_source(Bench& b) {
  b.begin_case("c_capping_source");
  CapModel   cap;
  LimitGroup limits;
  limits.budget_max  = 0x0C000;
  limits.short_limit = 0x08000;
  limits.short_gain  = 0x1F000400u;
  cap.reset();
  for (int period = 0; period < 30; ++period) {
    AllocInputs in = random_inputs(b);
    CapInputs   held;
    held.short_avg = static_cast<uint32_t>(b.uniform(0x06000, 0x0A000));
    held.long_avg  = static_cast<uint32_t>(b.uniform(0x06000, 0x0A000));
    held.max_temp  = static_cast<uint32_t>(b.uniform(60, 100) * 16);
    CapModel* model = &cap;
    RunPlan   plan;
    plan.in     = in;
    plan.budget = [model, held, limits](uint32_t min_feasible) { return model->run(held, limits, min_feasible).budget; };
    b.run(plan);
  }
  b.end_case();
}

// A run cut off by the next start publishes nothing, and the next run is whole.
// In the second half the next start comes in the cycle after a post and the
// leakage client refuses the request then, so the new run begins with the old
// request waiting.
void case_abandon(Bench& b) {
  b.begin_case("abandon");
  constexpr int kAtPost = 16;
  uint64_t      carried = 0;
  for (int k = 0; k < 12 + kAtPost; ++k) {
    bool    at_post = k >= 12;
    RunPlan first;
    first.in              = random_inputs(b);
    first.abandon_at      = at_post ? 4 * kInterval : static_cast<uint64_t>(b.uniform(3, 120));
    first.abandon_at_post = at_post;
    b.run(first);
    RunPlan second;
    second.in     = random_inputs(b);
    AllocInputs copy = second.in;
    second.budget = [&b, copy](uint32_t mf) { return random_budget(b, copy, mf); };
    // A random tail moves the next start off the interval phase of this one
    if (at_post) second.period += static_cast<uint64_t>(b.uniform(0, kInterval - 1));
    uint64_t before = b.carried();
    b.run(second);
    if (at_post) carried += b.carried() - before;
  }
  printf("INFO abandon: %" PRIu64 " of %d runs started at a post began with that request waiting\n", carried, kAtPost);
  if (carried == 0) b.fail("no run began with a request of the abandoned run waiting");
  b.end_case();
}

void case_random(Bench& b, int runs) {
  b.begin_case("random");
  for (int k = 0; k < runs; ++k) {
    RunPlan plan;
    plan.in           = random_inputs(b);
    AllocInputs copy  = plan.in;
    plan.budget       = [&b, copy](uint32_t mf) { return random_budget(b, copy, mf); };
    plan.budget_delay = b.chance(0.3) ? 8 : b.uniform(1, 300);
    plan.period       = static_cast<uint64_t>(b.uniform(3, 8)) * kInterval;
    plan.perturb      = b.chance(0.5);
    b.run(plan);
  }
  b.end_case();
}

// Each timing assertion of the sequencer must have met its condition, or the
// run shows nothing about it
void check_seq_conditions(Bench& b) {
  static const char* const kNames[kSeqChecks] = {"prep phase ends", "base cycles after the minimum context",
                                                 "pool reciprocal posts", "last step turns ended"};
  const auto& count = b.seq_checks();
  printf("INFO sequencer assertions: %s %" PRIu64 ", %s %" PRIu64 ", %s %" PRIu64 ", %s %" PRIu64 "\n", kNames[0],
         count[0], kNames[1], count[1], kNames[2], count[2], kNames[3], count[3]);
  b.begin_case("sequencer_conditions");
  for (int k = 0; k < kSeqChecks; ++k)
    if (count[k] == 0) b.fail("no %s, so its assertion was never tried", kNames[k]);
}

}  // namespace

// ============================================================================
// Main
// ============================================================================
int main(int argc, char** argv) {
  uint64_t seed = 1;
  int      runs = 600;
  for (int i = 1; i < argc; ++i) {
    if (!strncmp(argv[i], "+seed=", 6)) seed = strtoull(argv[i] + 6, nullptr, 0);
    if (!strncmp(argv[i], "+runs=", 6)) runs = atoi(argv[i] + 6);
  }

  Bench bench(seed, argc, argv);
  try {
    bench.reset();
    bench.sweep_evaluator();
    case_floors_five(bench);
    case_weight_three(bench);
    case_capping_source(bench);
    case_two_pass(bench);
    case_top_code(bench);
    case_steep_leakage(bench);
    case_floor_conflict(bench);
    case_abandon(bench);
    case_random(bench, runs);
    check_seq_conditions(bench);
  } catch (const std::exception& error) {
    printf("FAIL N=%d seed=%" PRIu64 ": stopped: %s\n", kCores, seed, error.what());
    bench.fail("stopped: %s", error.what());
  }
  printf("SUMMARY test-alloc N=%d seed=%" PRIu64 ": %" PRIu64 " runs, %" PRIu64 " cycles, %d failures\n", kCores,
         seed, bench.runs(), bench.cycle(), bench.failures());
  return bench.failures() == 0 ? 0 : 1;
}
