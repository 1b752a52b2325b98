// ============================================================================
// harness.cpp : Verilator harness, APB master and always-on checks
// ============================================================================
#include "harness.h"

#include <algorithm>
#include <array>
#include <cstdarg>
#include <cstdio>
#include <type_traits>

#include "Vmvp_pcu.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif
#include "plants.h"
#include "ref_model.h"
#include "snap_model.h"
#include "throttle_check.h"
#include "verilated.h"

#ifndef MVP_NUM_CORES
#define MVP_NUM_CORES 16
#endif
#ifndef MVP_CURRENT_LIMIT_EN
#define MVP_CURRENT_LIMIT_EN 1
#endif
#ifndef MVP_RESIDENCY_EN
#define MVP_RESIDENCY_EN 1
#endif

namespace {

// ----------------------------------------------------------------------------
// Packed-array access
// ----------------------------------------------------------------------------
// A port's C++ type depends on its total width (CData up to VlWide), so every
// per-core field goes through these.

uint64_t low_mask(int width) { return width >= 64 ? ~0ull : ((1ull << width) - 1); }

template <typename T, typename std::enable_if<std::is_integral<T>::value, int>::type = 0>
uint64_t get_bits(const T& value, int lsb, int width) {
  return (static_cast<uint64_t>(value) >> lsb) & low_mask(width);
}

template <std::size_t N>
uint64_t get_bits(const VlWide<N>& value, int lsb, int width) {
  uint64_t result = 0;
  int      got    = 0;
  while (got < width) {
    int      bit    = lsb + got;
    int      offset = bit % 32;
    int      take   = std::min(32 - offset, width - got);
    uint64_t chunk  = (static_cast<uint64_t>(value[bit / 32]) >> offset) & low_mask(take);
    result |= chunk << got;
    got += take;
  }
  return result;
}

template <typename T, typename std::enable_if<std::is_integral<T>::value, int>::type = 0>
void set_bits(T& value, int lsb, int width, uint64_t field) {
  uint64_t mask = low_mask(width) << lsb;
  uint64_t v    = static_cast<uint64_t>(value);
  v             = (v & ~mask) | ((field << lsb) & mask);
  value         = static_cast<T>(v);
}

template <std::size_t N>
void set_bits(VlWide<N>& value, int lsb, int width, uint64_t field) {
  int done = 0;
  while (done < width) {
    int      bit    = lsb + done;
    int      offset = bit % 32;
    int      take   = std::min(32 - offset, width - done);
    uint32_t mask   = static_cast<uint32_t>(low_mask(take) << offset);
    uint32_t chunk  = static_cast<uint32_t>(((field >> done) & low_mask(take)) << offset);
    value[bit / 32] = (value[bit / 32] & ~mask) | chunk;
    done += take;
  }
}

constexpr int      kSensorW     = 63;
constexpr int      kTempW       = 8;
constexpr int      kCountW      = 16;
constexpr int      kThrottleW   = 3;
constexpr int      kRatioW      = 6;
constexpr int      kVcodeW      = 8;
constexpr int      kFailLimit   = 20;
constexpr int      kApbTimeout  = 64;
constexpr unsigned kBootRatio   = 8;
constexpr unsigned kBootVcode   = 120;
constexpr unsigned kResyncVcode = 240;  // reset VMAX
constexpr uint64_t kTelemetryDetail = 10;  // telemetry mismatches reported one by one

// Handshake monitor of one request/acknowledge pair
struct HandshakeMonitor {
  bool     req_prev  = false;
  bool     ack_prev  = false;
  unsigned code_prev = 0;
  bool     both_prev = false;
  bool     valid     = false;  // previous cycle was out of reset
};

// Per-core rails add the core code steps around the ratios
enum class BootPhase { kRailSafe, kCoreSafe, kRatios, kCoreBoot, kRailBoot, kDone };

// Register fields the telemetry model works under
TelemetryConfig telemetry_config(const RefModel& m) {
  TelemetryConfig config;
  uint32_t        telem    = m.plain_reg(MVP_TELEM_CFG);
  uint32_t        thermal  = m.plain_reg(MVP_THERMAL_CFG);
  uint32_t        throttle = m.plain_reg(MVP_THROTTLE_CFG);
  config.first_beat_timeout = MVP_FIELD_GET(telem, MVP_TELEM_CFG_FIRST_BEAT_TIMEOUT);
  config.stall_limit        = MVP_FIELD_GET(telem, MVP_TELEM_CFG_STALL_LIMIT);
  config.filter_shift       = MVP_FIELD_GET(telem, MVP_TELEM_CFG_TEMP_FILTER_SHIFT);
  config.hot                = MVP_FIELD_GET(thermal, MVP_THERMAL_CFG_HOT);
  config.critical           = MVP_FIELD_GET(thermal, MVP_THERMAL_CFG_CRITICAL);
  config.hot_throttle       = MVP_FIELD_GET(thermal, MVP_THERMAL_CFG_HOT_THROTTLE);
  config.hot_hyst           = MVP_FIELD_GET(thermal, MVP_THERMAL_CFG_HOT_HYST);
  config.dwell = MVP_FIELD_GET(throttle, MVP_THROTTLE_CFG_DWELL);
  return config;
}

}  // namespace

// ============================================================================
// Implementation state
// ============================================================================
struct Harness::Impl {
  std::string                       name;
  uint64_t                          seed = 0;
  BuildConfig                       build{};
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vmvp_pcu>         dut;
  std::unique_ptr<Plants>           plants;
  std::unique_ptr<RefModel>         model;
  std::unique_ptr<TelemetryModel>   telemetry;
  std::unique_ptr<ThrottleChecker>  throttle_checker;
  std::mt19937_64                   rng;

  uint64_t cycle         = 0;
  uint64_t reset_release = 0;
  bool     rst_low       = true;
  uint64_t watchdog      = 1'000'000;
  int      failures      = 0;

  std::vector<std::function<void(Harness&)>>                     checkers;
  std::vector<std::function<void(Harness&, const ApbTransfer&)>> observers;
  std::vector<std::function<void(Harness&, const PortCycle&)>>   cycle_observers;
  PortCycle                                                      ports;
  uint64_t                                                       telemetry_failures = 0;

  // APB master
  enum class ApbState { kIdle, kSetup, kAccess };
  ApbState    apb_state = ApbState::kIdle;
  ApbTransfer apb_cur;
  ApbResult   apb_last;
  uint32_t    apb_idle_data = 0;  // pwdata held through a read
  uint8_t     apb_prot      = 0;

  // Inputs of the cycle that ended at the last edge
  PlantDrive drive;

  // Handshake protocol and boot tracking
  HandshakeMonitor              rail_mon;
  std::vector<HandshakeMonitor> ratio_mon;
  std::vector<HandshakeMonitor> core_mon;
  BootPhase                     boot_phase = BootPhase::kRailSafe;
  std::vector<int>              ratio_boot_count;
  std::vector<int>              core_boot_count;
  bool                          vack_noise = false;
  std::mt19937_64               vack_rng{0x6a09e667ull};
  int                           rail_boot_count = 0;
  bool                          shutdown_seen   = false;

  // Frequency and voltage invariant
  std::array<unsigned, 64> active_codes{};
  unsigned                 active_guard = 4;
  std::array<unsigned, 64> floor_codes{};  // pointwise minimum in the resync window
  bool                     resync_window = false;
  bool                     vf_window     = false;
  bool                     vf_switched   = false;
  std::array<unsigned, 64> shadow_codes{};
  unsigned                 shadow_guard = 4;
  uint64_t                 fv_cycles    = 0;
  uint64_t                 fv_guard_cycles = 0;
  uint64_t                 fv_violations   = 0;
  bool                     fv_in_violation = false;

  // Headroom part and the port view, with per-core rails
  unsigned active_headroom = 0;
  unsigned shadow_headroom = 0;
  unsigned floor_headroom  = 0;
  uint64_t hr_cycles       = 0;
  uint64_t hr_violations   = 0;
  uint64_t port_violations = 0;
  bool     port_in_violation = false;
  unsigned              ack_rail = 0;
  std::vector<unsigned> ack_core;
  std::vector<unsigned> ack_ratio;
};

// ============================================================================
// Construction
// ============================================================================
Harness::Harness(const std::string& test_name, uint64_t seed) : impl_(new Impl) {
  Impl& s  = *impl_;
  s.name   = test_name;
  s.seed   = seed;
  s.build  = BuildConfig{MVP_NUM_CORES, MVP_CURRENT_LIMIT_EN != 0, MVP_RESIDENCY_EN != 0,
                        MVP_CORE_RAIL_EN != 0};
  s.rng.seed(seed * 0x9E3779B97F4A7C15ull + 1);

  s.context.reset(new VerilatedContext);
  s.context->randReset(2);
  s.context->randSeed(static_cast<int>((seed ^ (seed >> 31)) & 0x7FFFFFFF));
  s.context->assertOn(true);
  s.context->fatalOnError(false);
  s.context->errorLimit(1000);
  s.context->debug(0);
  s.dut.reset(new Vmvp_pcu{s.context.get(), "top"});

  s.plants.reset(new Plants(s.build.num_cores, seed ^ 0x5bd1e995ull));
  if (s.build.core_rail_en) s.plants->enable_core_rails(rails::kBootRailVcode, rails::kBootCoreVcode);
  s.model.reset(new RefModel(s.build));
  s.model->reset();
  s.telemetry.reset(new TelemetryModel(s.build.num_cores));
  s.telemetry->set_fail([this](const std::string& text) {
    Impl& state = *impl_;
    if (++state.telemetry_failures <= kTelemetryDetail) fail("telemetry: %s", text.c_str());
  });
  s.model->attach_telemetry(s.telemetry.get());

  int n = s.build.num_cores;
  s.ratio_mon.assign(n, HandshakeMonitor{});
  s.ratio_boot_count.assign(n, 0);
  s.core_mon.assign(n, HandshakeMonitor{});
  s.core_boot_count.assign(n, 0);
  s.ack_core.assign(n, rails::kBootCoreVcode);
  s.ack_ratio.assign(n, kBootRatio);
  s.ack_rail = s.build.core_rail_en ? rails::kBootRailVcode : kBootVcode;
  s.drive.ratio_ack.assign(n, false);
  s.drive.core_vack.assign(n, false);
  s.drive.droop_code.assign(n, 0);
  for (unsigned r = 0; r < 64; ++r) s.active_codes[r] = s.model->table_code(r);
  s.active_guard    = s.model->guard();
  s.active_headroom = s.model->headroom();
  s.floor_headroom  = s.active_headroom;

  // Power-on from random state; rst_ni falls after the first evaluation so
  // that the asynchronous reset sees an edge
  Vmvp_pcu& d     = *s.dut;
  d.clk_i         = 0;
  d.rst_ni        = 1;
  d.apb_psel_i    = 0;
  d.apb_penable_i = 0;
  d.eval();
  s.context->timeInc(1);
  reset(4);
  s.throttle_checker.reset(new ThrottleChecker(*this));
}

Harness::~Harness() {
  if (!impl_ || !impl_->dut) return;
  impl_->dut->final();
#if VM_COVERAGE
  // Every test has its own context, so its coverage is written before the
  // context goes
  impl_->context->coveragep()->write(("coverage-" + impl_->name + ".dat").c_str());
#endif
}

Vmvp_pcu&          Harness::dut() { return *impl_->dut; }
Plants&            Harness::plants() { return *impl_->plants; }
const BuildConfig& Harness::build() const { return impl_->build; }
uint64_t           Harness::seed() const { return impl_->seed; }
uint64_t           Harness::cycle() const { return impl_->cycle; }
const std::string& Harness::name() const { return impl_->name; }
std::mt19937_64&   Harness::rng() { return impl_->rng; }
RefModel&          Harness::model() { return *impl_->model; }
TelemetryModel&    Harness::telemetry() { return *impl_->telemetry; }
ThrottleChecker&   Harness::throttle_checker() { return *impl_->throttle_checker; }
const PortCycle&   Harness::last_ports() const { return impl_->ports; }
bool               Harness::boot_done() const { return impl_->boot_phase == BootPhase::kDone; }
uint64_t           Harness::fv_core_cycles() const { return impl_->fv_cycles; }
uint64_t           Harness::headroom_core_cycles() const { return impl_->hr_cycles; }
uint64_t           Harness::fv_violations() const {
  return impl_->fv_violations + impl_->hr_violations + impl_->port_violations;
}
unsigned Harness::port_ack_rail() const { return impl_->ack_rail; }
unsigned Harness::port_ack_core(int core) const { return impl_->ack_core[core]; }
unsigned Harness::port_ack_ratio(int core) const { return impl_->ack_ratio[core]; }
void     Harness::set_core_vack_noise(bool on) { impl_->vack_noise = on; }
bool               Harness::in_reset() const { return impl_->rst_low; }

uint64_t Harness::cycles_since_reset() const {
  return impl_->rst_low ? 0 : impl_->cycle - impl_->reset_release;
}

// ============================================================================
// Port access
// ============================================================================
bool Harness::stretch(int core) const { return get_bits(impl_->dut->stretch_o, core, 1); }
unsigned Harness::throttle(int core) const {
  return static_cast<unsigned>(get_bits(impl_->dut->throttle_o, core * kThrottleW, kThrottleW));
}
unsigned Harness::ratio(int core) const {
  return static_cast<unsigned>(get_bits(impl_->dut->ratio_o, core * kRatioW, kRatioW));
}
bool Harness::ratio_req(int core) const { return get_bits(impl_->dut->ratio_req_o, core, 1); }
unsigned Harness::rail_vcode() const { return impl_->dut->rail_vcode_o; }
bool Harness::rail_req() const { return impl_->dut->rail_req_o; }
unsigned Harness::core_vcode(int core) const {
  return static_cast<unsigned>(get_bits(impl_->dut->core_vcode_o, core * kVcodeW, kVcodeW));
}
bool Harness::core_vreq(int core) const { return get_bits(impl_->dut->core_vreq_o, core, 1); }
bool Harness::core_vack(int core) const { return impl_->drive.core_vack[core]; }
bool Harness::irq() const { return impl_->dut->irq_o; }
bool Harness::shutdown_req() const { return impl_->dut->shutdown_req_o; }
bool Harness::snap_req(int core) const { return get_bits(impl_->dut->snap_req_o, core, 1); }
bool Harness::snap_ready(int core) const { return get_bits(impl_->dut->snap_ready_o, core, 1); }
uint64_t Harness::droop_code(int core) const { return impl_->drive.droop_code[core]; }
bool Harness::ratio_ack(int core) const { return impl_->drive.ratio_ack[core]; }
bool Harness::rail_ack() const { return impl_->drive.rail_ack; }

// ============================================================================
// Messages
// ============================================================================
void Harness::fail(const char* fmt, ...) {
  Impl& s = *impl_;
  char  text[1024];
  va_list args;
  va_start(args, fmt);
  vsnprintf(text, sizeof(text), fmt, args);
  va_end(args);
  ++s.failures;
  printf("[%s] cycle %llu (after reset %llu): FAIL %s\n", s.name.c_str(),
         static_cast<unsigned long long>(s.cycle),
         static_cast<unsigned long long>(cycles_since_reset()), text);
  fflush(stdout);
  if (s.failures >= kFailLimit) throw HarnessAbort{"failure limit reached"};
}

void Harness::info(const char* fmt, ...) {
  char text[1024];
  va_list args;
  va_start(args, fmt);
  vsnprintf(text, sizeof(text), fmt, args);
  va_end(args);
  printf("[%s] %s\n", impl_->name.c_str(), text);
  fflush(stdout);
}

int  Harness::failures() const { return impl_->failures; }
void Harness::set_watchdog(uint64_t max_cycles) { impl_->watchdog = max_cycles; }
void Harness::add_checker(std::function<void(Harness&)> checker) {
  impl_->checkers.push_back(std::move(checker));
}
void Harness::add_apb_observer(std::function<void(Harness&, const ApbTransfer&)> observer) {
  impl_->observers.push_back(std::move(observer));
}
void Harness::add_cycle_observer(std::function<void(Harness&, const PortCycle&)> observer) {
  impl_->cycle_observers.push_back(std::move(observer));
}

namespace {

struct FvTotals {
  uint64_t cycles       = 0;
  uint64_t guard_cycles = 0;
  uint64_t violations   = 0;
  uint64_t hr_cycles     = 0;
  uint64_t hr_violations = 0;
  uint64_t port_violations = 0;
  bool     core_rail     = false;
};

FvTotals& fv_totals() {
  static FvTotals totals;
  static bool     hooked = false;
  if (!hooked) {
    hooked = true;
    summary_hooks().push_back([] {
      if (totals.violations == 0) {
        printf("fv invariant held over %llu core-cycles (all tests), guard band over %llu\n",
               static_cast<unsigned long long>(totals.cycles),
               static_cast<unsigned long long>(totals.guard_cycles));
      } else {
        printf("fv invariant violated in %llu of %llu core-cycles (all tests)\n",
               static_cast<unsigned long long>(totals.violations),
               static_cast<unsigned long long>(totals.cycles));
      }
      if (!totals.core_rail) return;
      if (totals.hr_violations == 0 && totals.port_violations == 0) {
        printf("headroom invariant held over %llu core-cycles (all tests)\n",
               static_cast<unsigned long long>(totals.hr_cycles));
      } else {
        printf("headroom invariant violated in %llu of %llu core-cycles (all tests), port view in %llu\n",
               static_cast<unsigned long long>(totals.hr_violations),
               static_cast<unsigned long long>(totals.hr_cycles),
               static_cast<unsigned long long>(totals.port_violations));
      }
    });
  }
  return totals;
}

}  // namespace

int Harness::finish() {
  Impl&     s      = *impl_;
  try {
    s.throttle_checker->finish();
  } catch (const HarnessAbort&) {
    // The failure limit was already reached, so the summary below still runs
  }
  FvTotals& totals = fv_totals();
  totals.cycles += s.fv_cycles;
  totals.guard_cycles += s.fv_guard_cycles;
  totals.violations += s.fv_violations;
  totals.hr_cycles += s.hr_cycles;
  totals.hr_violations += s.hr_violations;
  totals.port_violations += s.port_violations;
  totals.core_rail = totals.core_rail || s.build.core_rail_en;
  if (s.fv_violations == 0) {
    info("fv invariant held over %llu core-cycles, guard band over %llu",
         static_cast<unsigned long long>(s.fv_cycles),
         static_cast<unsigned long long>(s.fv_guard_cycles));
  } else {
    info("fv invariant violated in %llu of %llu core-cycles",
         static_cast<unsigned long long>(s.fv_violations),
         static_cast<unsigned long long>(s.fv_cycles));
  }
  if (s.build.core_rail_en) {
    info("headroom invariant %s over %llu core-cycles, %llu violated, port view %llu violated",
         s.hr_violations + s.port_violations == 0 ? "held" : "broken",
         static_cast<unsigned long long>(s.hr_cycles),
         static_cast<unsigned long long>(s.hr_violations),
         static_cast<unsigned long long>(s.port_violations));
  }
  TelemetryModel& telemetry = *s.telemetry;
  if (s.telemetry_failures > kTelemetryDetail)
    fail("telemetry: %llu port and register mismatches in all",
         static_cast<unsigned long long>(s.telemetry_failures));
  if (telemetry.decided()) {
    info("telemetry input %s, %llu intervals closed", telemetry.built() ? "answering" : "not built",
         static_cast<unsigned long long>(telemetry.intervals()));
  }
  bool pass = s.failures == 0;
  printf("TEST %-28s %s  seed %llu  cycles %llu  failures %d\n", s.name.c_str(),
         pass ? "PASS" : "FAIL", static_cast<unsigned long long>(s.seed),
         static_cast<unsigned long long>(s.cycle), s.failures);
  fflush(stdout);
  return pass ? 0 : 1;
}

// ============================================================================
// Clocking
// ============================================================================
void Harness::reset(int cycles) {
  Impl& s = *impl_;
  if (s.apb_state != Impl::ApbState::kIdle) {
    s.apb_cur.result.aborted = true;
    s.apb_last               = s.apb_cur.result;
    s.apb_state              = Impl::ApbState::kIdle;
    s.dut->apb_psel_i        = 0;
    s.dut->apb_penable_i     = 0;
  }
  reset_holding_apb(cycles);
}

void Harness::reset_holding_apb(int cycles) {
  Impl& s   = *impl_;
  s.rst_low = true;
  s.dut->rst_ni = 0;
  s.dut->eval();
  s.context->timeInc(1);
  s.model->reset();
  s.telemetry->reset();
  for (unsigned r = 0; r < 64; ++r) {
    unsigned pre = s.active_codes[r];
    if (s.vf_window) pre = std::min(pre, s.shadow_codes[r]);
    s.active_codes[r] = s.model->table_code(r);
    s.floor_codes[r]  = std::min(pre, s.active_codes[r]);
  }
  s.active_guard  = s.model->guard();
  {
    unsigned pre = s.active_headroom;
    if (s.vf_window) pre = std::min(pre, s.shadow_headroom);
    s.active_headroom = s.model->headroom();
    s.floor_headroom  = std::min(pre, s.active_headroom);
  }
  s.vf_window     = false;
  s.vf_switched   = false;
  s.resync_window = true;
  s.boot_phase    = BootPhase::kRailSafe;
  std::fill(s.ratio_boot_count.begin(), s.ratio_boot_count.end(), 0);
  std::fill(s.core_boot_count.begin(), s.core_boot_count.end(), 0);
  s.rail_boot_count = 0;
  s.shutdown_seen   = false;
  step(cycles);
  s.rst_low       = false;
  s.reset_release = s.cycle;
}

void Harness::step(int cycles) {
  Impl&     s = *impl_;
  Vmvp_pcu& d = *s.dut;
  const int n = s.build.num_cores;

  for (int i = 0; i < cycles; ++i) {
    if (s.cycle >= s.watchdog) {
      fail("watchdog: run passed %llu cycles", static_cast<unsigned long long>(s.watchdog));
      throw HarnessAbort{"watchdog"};
    }

    // Plants react to the outputs of this cycle
    PlantView view;
    view.in_reset   = s.rst_low;
    view.rail_req   = d.rail_req_o;
    view.rail_vcode = d.rail_vcode_o;
    view.ratio_req.resize(n);
    view.ratio.resize(n);
    view.snap_req.resize(n);
    view.snap_ready.resize(n);
    for (int c = 0; c < n; ++c) {
      view.ratio_req[c]  = ratio_req(c);
      view.ratio[c]      = ratio(c);
      view.snap_req[c]   = snap_req(c);
      view.snap_ready[c] = snap_ready(c);
    }
    if (s.build.core_rail_en) {
      view.core_vreq.resize(n);
      view.core_vcode.resize(n);
      for (int c = 0; c < n; ++c) {
        view.core_vreq[c]  = core_vreq(c);
        view.core_vcode[c] = core_vcode(c);
      }
    }
    s.plants->tick(view, s.drive);
    if (s.vack_noise && !s.build.core_rail_en) {
      for (int c = 0; c < n; ++c) s.drive.core_vack[c] = (s.vack_rng() & 1) != 0;
    }

    PortCycle& ports   = s.ports;
    ports.cycle        = cycles_since_reset();
    ports.in_reset     = s.rst_low;
    ports.snap_req     = view.snap_req;
    ports.snap_ready   = view.snap_ready;
    ports.snap_valid   = s.drive.snap_valid;
    ports.snap_last    = s.drive.snap_last;
    ports.snap_count   = s.drive.snap_count;
    ports.temp_code    = s.drive.temp_code;
    ports.temp_valid   = s.drive.temp_valid;
    ports.shutdown_req = d.shutdown_req_o;
    ports.throttle.resize(n);
    for (int c = 0; c < n; ++c) ports.throttle[c] = throttle(c);

    d.rail_ack_i = s.drive.rail_ack;
    for (int c = 0; c < n; ++c) {
      set_bits(d.ratio_ack_i, c, 1, s.drive.ratio_ack[c]);
      set_bits(d.droop_code_i, c * kSensorW, kSensorW, s.drive.droop_code[c]);
      set_bits(d.temp_code_i, c * kTempW, kTempW, s.drive.temp_code[c]);
      set_bits(d.temp_valid_i, c, 1, s.drive.temp_valid[c]);
      set_bits(d.snap_valid_i, c, 1, s.drive.snap_valid[c]);
      set_bits(d.snap_count_i, c * kCountW, kCountW, s.drive.snap_count[c]);
      set_bits(d.snap_last_i, c, 1, s.drive.snap_last[c]);
      set_bits(d.core_vack_i, c, 1, s.drive.core_vack[c]);
    }

    // APB master; idle cycles carry random address and data
    switch (s.apb_state) {
      case Impl::ApbState::kIdle:
        d.apb_psel_i    = 0;
        d.apb_penable_i = 0;
        d.apb_pwrite_i  = s.rng() & 1;
        d.apb_paddr_i   = s.rng() & 0xFFF;
        d.apb_pwdata_i  = static_cast<uint32_t>(s.rng());
        d.apb_pstrb_i   = s.rng() & 0xF;
        break;
      case Impl::ApbState::kSetup:
      case Impl::ApbState::kAccess:
        // Every signal holds from the setup cycle to completion
        d.apb_psel_i    = 1;
        d.apb_penable_i = s.apb_state == Impl::ApbState::kAccess;
        d.apb_pwrite_i  = s.apb_cur.write;
        d.apb_paddr_i   = s.apb_cur.addr & 0xFFF;
        d.apb_pwdata_i  = s.apb_cur.write ? s.apb_cur.data : s.apb_idle_data;
        d.apb_pstrb_i   = s.apb_cur.write ? s.apb_cur.strb : 0;
        d.apb_pprot_i   = s.apb_prot;
        break;
    }
    if (s.apb_state == Impl::ApbState::kIdle) d.apb_pprot_i = s.rng() & 7;

    // Low phase: combinational outputs settle on this cycle's inputs
    d.rst_ni = s.rst_low ? 0 : 1;
    d.clk_i  = 0;
    d.eval();
    s.context->timeInc(1);
    bool     complete = s.apb_state == Impl::ApbState::kAccess && d.apb_pready_o;
    uint32_t prdata   = d.apb_prdata_o;
    bool     pslverr  = d.apb_pslverr_o;
    if (s.rst_low && d.apb_pready_o) fail("apb_pready_o high in reset");

    // Handshake state of this cycle, sampled at the edge
    bool                  rail_req_now  = d.rail_req_o;
    unsigned              rail_code_now = d.rail_vcode_o;
    std::vector<bool>     ratio_req_now(n);
    std::vector<unsigned> ratio_now(n);
    std::vector<bool>     core_req_now(n);
    std::vector<unsigned> core_code_now(n);
    for (int c = 0; c < n; ++c) {
      ratio_req_now[c] = ratio_req(c);
      ratio_now[c]     = ratio(c);
      core_req_now[c]  = core_vreq(c);
      core_code_now[c] = core_vcode(c);
    }
    bool was_in_reset = s.rst_low;

    // Rising edge
    d.clk_i = 1;
    d.eval();
    s.context->timeInc(1);
    ++s.cycle;

    if (s.context->gotError() || s.context->gotFinish() || s.context->errorCount() != 0) {
      s.context->gotError(false);
      s.context->gotFinish(false);
      s.context->errorCount(0);
      fail("RTL assertion or $error fired (message above)");
    }

    // Telemetry model and cycle observers see the cycle that ended
    if (!was_in_reset) s.telemetry->cycle(s.ports, telemetry_config(*s.model));
    for (auto& observer : s.cycle_observers) observer(*this, s.ports);

    // APB completion and observers
    if (s.apb_state == Impl::ApbState::kSetup) {
      s.apb_state = Impl::ApbState::kAccess;
      ++s.apb_cur.result.cycles;
    } else if (s.apb_state == Impl::ApbState::kAccess) {
      ++s.apb_cur.result.cycles;
      if (complete) {
        s.apb_cur.result.slverr = pslverr;
        s.apb_cur.result.data   = s.apb_cur.write ? 0 : prdata;
        if (!s.apb_cur.write) s.apb_cur.data = prdata;
        s.apb_cur.cycle = cycles_since_reset() == 0 ? 0 : cycles_since_reset() - 1;
        s.apb_last      = s.apb_cur.result;
        s.apb_state     = Impl::ApbState::kIdle;
        ApbTransfer done = s.apb_cur;

        // Harness model follows every access
        RefModel& m = *s.model;
        if (!s.rst_low) {
          if (done.write) {
            m.advance_to(std::max<uint64_t>(m.now(), done.cycle));
            bool was_pending = m.vf_pending();
            m.write(done.addr, done.data, done.strb);
            if (!was_pending && m.vf_pending()) {
              // Commit taken: the shadow group is frozen until adoption
              for (unsigned r = 0; r < 64; ++r) s.shadow_codes[r] = m.shadow_code(r);
              s.shadow_guard    = m.shadow_guard();
              s.shadow_headroom = m.shadow_headroom();
              s.vf_window    = true;
              s.vf_switched  = false;
            }
          } else {
            m.advance_to(std::max<uint64_t>(m.now(), done.cycle == 0 ? 0 : done.cycle - 1));
            m.read(done.addr);
            if ((done.addr & 0xFFF) == MVP_COMMIT && !done.result.slverr &&
                !(done.data & MVP_COMMIT_VF_MASK) &&
                m.vf_pending() && m.vf_adoption_due()) {
              m.vf_adopted();
            }
          }
          if (s.vf_window && !m.vf_pending()) {
            for (unsigned r = 0; r < 64; ++r) s.active_codes[r] = m.table_code(r);
            s.active_guard    = m.guard();
            s.active_headroom = m.headroom();
            s.vf_window       = false;
          }
        }
        for (auto& observer : s.observers) observer(*this, done);
      } else if (s.apb_cur.result.cycles > kApbTimeout && !s.rst_low) {
        fail("APB access to 0x%03x not completed in %d cycles", s.apb_cur.addr, kApbTimeout);
        s.apb_state = Impl::ApbState::kIdle;
        throw HarnessAbort{"APB timeout"};
      }
    }

    // ------------------------------------------------------------------------
    // Always-on checks
    // ------------------------------------------------------------------------
    // Reset values
    const bool core_rail = s.build.core_rail_en;
    const unsigned boot_rail = core_rail ? rails::kBootRailVcode : kBootVcode;
    if (s.rst_low) {
      bool bad = d.apb_pready_o || d.rail_req_o || d.irq_o || d.shutdown_req_o ||
                 d.rail_vcode_o != boot_rail;
      for (int c = 0; c < n && !bad; ++c) {
        bad = snap_ready(c) || snap_req(c) || ratio_req(c) || stretch(c) || throttle(c) != 0 ||
              ratio(c) != kBootRatio || core_vreq(c) ||
              core_vcode(c) != (core_rail ? rails::kBootCoreVcode : 0u);
      }
      if (bad) fail("outputs not at their reset values while rst_ni is low");
    }

    // Core regulator ports held at zero without per-core rails
    if (!core_rail) {
      for (int c = 0; c < n; ++c) {
        if (core_vreq(c) || core_vcode(c) != 0) {
          fail("core %d: core_vreq_o %d, core_vcode_o %u without per-core rails", c, core_vreq(c),
               core_vcode(c));
          break;
        }
      }
    }

    // Shutdown request holds until reset
    if (!s.rst_low) {
      if (s.shutdown_seen && !d.shutdown_req_o) fail("shutdown_req_o fell before reset");
      s.shutdown_seen = s.shutdown_seen || d.shutdown_req_o;
    }

    // Four-phase handshakes: code held until the acknowledge, never withdrawn,
    // no new request while the acknowledge is high
    auto check_handshake = [&](HandshakeMonitor& mon, bool req, unsigned code, bool ack,
                               bool req_next, unsigned code_next, const char* what, int core) {
      if (!was_in_reset && !s.rst_low && mon.valid) {
        if (req && !ack && !req_next) fail("%s %d: request withdrawn before its acknowledge", what, core);
        if (req && !ack && req_next && code_next != code)
          fail("%s %d: code changed from %u to %u before the acknowledge", what, core, code, code_next);
        if (!req && req_next && ack)
          fail("%s %d: request raised while the acknowledge is high", what, core);
      }
      mon.valid = !was_in_reset;
    };
    check_handshake(s.rail_mon, rail_req_now, rail_code_now, s.drive.rail_ack, d.rail_req_o,
                    d.rail_vcode_o, "rail", 0);
    for (int c = 0; c < n; ++c) {
      check_handshake(s.ratio_mon[c], ratio_req_now[c], ratio_now[c], s.drive.ratio_ack[c],
                      ratio_req(c), ratio(c), "ratio of core", c);
      if (core_rail) {
        check_handshake(s.core_mon[c], core_req_now[c], core_code_now[c], s.drive.core_vack[c],
                        core_vreq(c), core_vcode(c), "core regulator of core", c);
      }
    }

    // Acknowledged state at the ports, taken in the first cycle with the
    // request and its acknowledge both high
    std::vector<bool> ratio_both(n), core_both(n);
    bool              rail_both = rail_req_now && s.drive.rail_ack;
    for (int c = 0; c < n; ++c) {
      ratio_both[c] = ratio_req_now[c] && s.drive.ratio_ack[c];
      core_both[c]  = core_rail && core_req_now[c] && s.drive.core_vack[c];
    }
    std::vector<bool> ratio_rose(n), core_rose(n);
    for (int c = 0; c < n; ++c) {
      ratio_rose[c] = ratio_req_now[c] && !s.ratio_mon[c].req_prev;
      core_rose[c]  = core_req_now[c] && !s.core_mon[c].req_prev;
    }
    bool rail_rose = rail_req_now && !s.rail_mon.req_prev;

    // Rules for rises at the ports: no rise while a lower request on the
    // level below is outstanding, and the new value fits the acknowledged
    // level below
    bool port_checks = core_rail && !was_in_reset && s.boot_phase == BootPhase::kDone;
    if (port_checks) {
      for (int c = 0; c < n; ++c) {
        if (core_rose[c] && core_code_now[c] > s.ack_core[c]) {
          if (rail_req_now && rail_code_now < s.ack_rail)
            fail("core %d: core code raised to %u while the rail request at %u is below the "
                 "acknowledged %u", c, core_code_now[c], rail_code_now, s.ack_rail);
          unsigned room = s.vf_window ? std::min(s.active_headroom, s.shadow_headroom) : s.active_headroom;
          if (core_code_now[c] + room > s.ack_rail)
            fail("core %d: core code raised to %u with HEADROOM %u over the acknowledged rail %u", c,
                 core_code_now[c], room, s.ack_rail);
        }
        if (ratio_rose[c] && ratio_now[c] > s.ack_ratio[c]) {
          if (core_req_now[c] && core_code_now[c] < s.ack_core[c])
            fail("core %d: ratio raised to %u while the core code request at %u is below the "
                 "acknowledged %u", c, ratio_now[c], core_code_now[c], s.ack_core[c]);
          unsigned need = s.active_codes[ratio_now[c] & 63] + s.active_guard;
          if (s.vf_window) need = std::min(need, s.shadow_codes[ratio_now[c] & 63] + s.shadow_guard);
          if (need > s.ack_core[c])
            fail("core %d: ratio raised to %u (code %u) over the acknowledged core code %u", c,
                 ratio_now[c], need, s.ack_core[c]);
        }
      }
    }

    // Resynchronization after reset, from the handshakes at the ports: the
    // rail at the reset VMAX, with per-core rails every core code at the
    // reset VMAX less the reset HEADROOM, then the boot ratio on every core,
    // with per-core rails the boot core code, then the boot rail code, each
    // step as two handshakes
    if (!was_in_reset && s.boot_phase != BootPhase::kDone) {
      // Ratios moved before the rail was made safe: reported once, then the
      // ratio step is tracked as it comes so the later checks keep running
      if (s.boot_phase == BootPhase::kRailSafe || s.boot_phase == BootPhase::kCoreSafe) {
        for (int c = 0; c < n; ++c) {
          if (ratio_rose[c] && s.boot_phase != BootPhase::kRatios) {
            fail("core %d: ratio requested before the %s was made safe in resynchronization", c,
                 s.boot_phase == BootPhase::kRailSafe ? "rail" : "core code");
            s.boot_phase      = BootPhase::kRatios;
            s.rail_boot_count = 0;
          }
        }
      }
      bool ratio_step = s.boot_phase == BootPhase::kRatios;
      bool core_step  = s.boot_phase == BootPhase::kCoreSafe || s.boot_phase == BootPhase::kCoreBoot;
      bool rail_step  = s.boot_phase == BootPhase::kRailSafe || s.boot_phase == BootPhase::kRailBoot;
      for (int c = 0; c < n; ++c) {
        if (ratio_rose[c] && !ratio_step)
          fail("core %d: ratio requested outside the boot-ratio step of resynchronization", c);
        if (ratio_both[c] && !s.ratio_mon[c].both_prev && ratio_step) {
          if (s.ratio_boot_count[c] >= 2) fail("core %d: extra ratio handshake during resynchronization", c);
          if (ratio_now[c] != kBootRatio)
            fail("core %d: resynchronization ratio %u, expected %u", c, ratio_now[c], kBootRatio);
          ++s.ratio_boot_count[c];
        }
        if (!core_rail) continue;
        if (core_rose[c] && !core_step)
          fail("core %d: core code requested outside the core code steps of resynchronization", c);
        if (core_both[c] && !s.core_mon[c].both_prev && core_step) {
          unsigned expected = s.boot_phase == BootPhase::kCoreSafe ? rails::kResyncCoreVcode
                                                                   : rails::kBootCoreVcode;
          if (s.core_boot_count[c] >= 2)
            fail("core %d: extra core code handshake during resynchronization", c);
          if (core_code_now[c] != expected)
            fail("core %d: resynchronization core code %u, expected %u", c, core_code_now[c], expected);
          ++s.core_boot_count[c];
        }
      }
      if (rail_rose && !rail_step) fail("rail requested outside the rail steps of resynchronization");
      if (rail_both && !s.rail_mon.both_prev && rail_step) {
        unsigned expected = s.boot_phase == BootPhase::kRailSafe ? kResyncVcode : boot_rail;
        if (rail_code_now != expected)
          fail("resynchronization rail code %u, expected %u", rail_code_now, expected);
        if (++s.rail_boot_count == 2) {
          s.rail_boot_count = 0;
          if (s.boot_phase == BootPhase::kRailSafe) {
            s.boot_phase = core_rail ? BootPhase::kCoreSafe : BootPhase::kRatios;
          } else {
            s.boot_phase    = BootPhase::kDone;
            s.resync_window = false;
          }
        }
      }
      auto all_twice = [](std::vector<int>& counts) {
        bool done = std::all_of(counts.begin(), counts.end(), [](int count) { return count >= 2; });
        if (done) std::fill(counts.begin(), counts.end(), 0);
        return done;
      };
      if (s.boot_phase == BootPhase::kCoreSafe && all_twice(s.core_boot_count)) {
        s.boot_phase = BootPhase::kRatios;
      } else if (ratio_step && all_twice(s.ratio_boot_count)) {
        s.boot_phase = core_rail ? BootPhase::kCoreBoot : BootPhase::kRailBoot;
      } else if (s.boot_phase == BootPhase::kCoreBoot && all_twice(s.core_boot_count)) {
        s.boot_phase = BootPhase::kRailBoot;
      }
    }

    // Port view follows the acknowledges
    if (!was_in_reset) {
      if (rail_both && !s.rail_mon.both_prev) s.ack_rail = rail_code_now;
      for (int c = 0; c < n; ++c) {
        if (ratio_both[c] && !s.ratio_mon[c].both_prev) s.ack_ratio[c] = ratio_now[c];
        if (core_both[c] && !s.core_mon[c].both_prev) s.ack_core[c] = core_code_now[c];
      }
    }
    for (int c = 0; c < n; ++c) {
      s.ratio_mon[c].both_prev = ratio_both[c];
      s.ratio_mon[c].req_prev  = ratio_req_now[c];
      s.core_mon[c].both_prev  = core_both[c];
      s.core_mon[c].req_prev   = core_req_now[c];
    }
    s.rail_mon.both_prev = rail_both;
    s.rail_mon.req_prev  = rail_req_now;

    // Both parts of the invariant on the real operating point: each core's
    // frequency under its own voltage (the rail without per-core rails), and
    // with per-core rails each core's highest code plus HEADROOM under the
    // rail. Until the switch of an adoption is seen either group may hold.
    {
      PlantView now;
      now.rail_req   = d.rail_req_o;
      now.rail_vcode = d.rail_vcode_o;
      now.ratio_req.resize(n);
      now.ratio.resize(n);
      now.core_vreq.resize(n);
      now.core_vcode.resize(n);
      for (int c = 0; c < n; ++c) {
        now.ratio_req[c]  = ratio_req(c);
        now.ratio[c]      = ratio(c);
        now.core_vreq[c]  = core_vreq(c);
        now.core_vcode[c] = core_vcode(c);
      }
      unsigned rail        = s.plants->real_rail(now);
      bool     check_guard = s.boot_phase == BootPhase::kDone;
      std::vector<unsigned> volts(n), high(n), real_ratio(n);
      for (int c = 0; c < n; ++c) {
        real_ratio[c] = s.plants->real_ratio(now, c);
        volts[c]      = core_rail ? s.plants->real_core_low(now, c) : rail;
        high[c]       = core_rail ? s.plants->real_core_high(now, c) : 0;
      }
      auto freq_ok = [&](const std::array<unsigned, 64>& codes, unsigned guard) {
        for (int c = 0; c < n; ++c) {
          if (codes[real_ratio[c]] + guard > volts[c]) return false;
        }
        return true;
      };
      auto room_ok = [&](unsigned headroom) {
        for (int c = 0; c < n; ++c) {
          if (high[c] + headroom > rail) return false;
        }
        return true;
      };
      const std::array<unsigned, 64>& req_codes = s.resync_window ? s.floor_codes : s.active_codes;
      unsigned act_room = s.resync_window ? s.floor_headroom : s.active_headroom;
      bool ok_req   = freq_ok(req_codes, 0);
      bool ok_guard = !check_guard || freq_ok(s.active_codes, s.active_guard);
      bool ok_room  = !core_rail || room_ok(act_room);
      if (s.vf_window) {
        // Either group may be active until the switch is seen
        bool new_req   = freq_ok(s.shadow_codes, 0);
        bool new_guard = !check_guard || freq_ok(s.shadow_codes, s.shadow_guard);
        bool new_room  = !core_rail || room_ok(s.shadow_headroom);
        bool old_all   = ok_req && ok_guard && ok_room;
        bool new_all   = new_req && new_guard && new_room;
        if (!old_all && new_all) s.vf_switched = true;
        if (s.vf_switched) {
          ok_req   = new_req;
          ok_guard = new_guard;
          ok_room  = new_room;
        } else {
          ok_req   = ok_req || new_req;
          ok_guard = ok_guard || new_guard;
          ok_room  = ok_room || new_room;
        }
      }
      s.fv_cycles += n;
      if (check_guard) s.fv_guard_cycles += n;
      if (core_rail) s.hr_cycles += n;
      bool ok_freq = ok_req && ok_guard;
      if (!ok_freq) s.fv_violations += n;
      if (!ok_room) s.hr_violations += n;
      bool ok = ok_freq && ok_room;
      if (!ok && !s.fv_in_violation) {
        std::string detail;
        for (int c = 0; c < n; ++c) {
          unsigned r = real_ratio[c];
          char     part[96];
          if (core_rail) {
            snprintf(part, sizeof(part), " c%d:r%u/code%u/v%u-%u", c, r, ok_req ? s.active_codes[r] : req_codes[r],
                     volts[c], high[c]);
          } else {
            snprintf(part, sizeof(part), " c%d:r%u/code%u", c, r, ok_req ? s.active_codes[r] : req_codes[r]);
          }
          detail += part;
        }
        if (!ok_freq) {
          fail("fv invariant: real rail %u (%s), guard %u:%s", rail,
               ok_req ? "guard band violated"
                      : (s.resync_window ? "code above the voltage, lower of the tables before and after reset"
                                         : "table code above the voltage"),
               s.active_guard, detail.c_str());
        } else {
          fail("headroom invariant: real rail %u below a core code plus HEADROOM %u:%s", rail, act_room,
               detail.c_str());
        }
      }
      s.fv_in_violation = !ok;
    }

    // Both parts on the acknowledged and requested codes at the ports, which
    // is the sequencer's own view of the operating point
    if (port_checks) {
      unsigned rail_low = s.ack_rail;
      if (d.rail_req_o) rail_low = std::min(rail_low, static_cast<unsigned>(d.rail_vcode_o));
      auto group_ok = [&](const std::array<unsigned, 64>& codes, unsigned guard, unsigned headroom,
                          std::string* why) {
        for (int c = 0; c < n; ++c) {
          unsigned f = s.ack_ratio[c];
          if (ratio_req(c)) f = std::max(f, ratio(c));
          unsigned low = s.ack_core[c], top = s.ack_core[c];
          if (core_vreq(c)) {
            low = std::min(low, core_vcode(c));
            top = std::max(top, core_vcode(c));
          }
          if (codes[f & 63] + guard > low || top + headroom > rail_low) {
            if (why) {
              char text[160];
              snprintf(text, sizeof(text), "core %d ratio %u needs %u, core codes %u to %u, HEADROOM %u, rail %u",
                       c, f, codes[f & 63] + guard, low, top, headroom, rail_low);
              *why = text;
            }
            return false;
          }
        }
        return true;
      };
      bool ok = group_ok(s.active_codes, s.active_guard, s.active_headroom, nullptr) ||
                (s.vf_window && group_ok(s.shadow_codes, s.shadow_guard, s.shadow_headroom, nullptr));
      if (!ok) {
        ++s.port_violations;
        if (!s.port_in_violation) {
          std::string why;
          group_ok(s.active_codes, s.active_guard, s.active_headroom, &why);
          fail("port view: acknowledged and requested codes break the invariant, %s", why.c_str());
        }
      }
      s.port_in_violation = !ok;
    }

    for (auto& checker : s.checkers) checker(*this);
  }
}

bool Harness::wait_until(const std::function<bool(Harness&)>& cond, uint64_t max_cycles,
                         const char* what) {
  for (uint64_t i = 0; i < max_cycles; ++i) {
    if (cond(*this)) return true;
    step();
  }
  if (cond(*this)) return true;
  fail("timed out after %llu cycles waiting for %s", static_cast<unsigned long long>(max_cycles),
       what);
  return false;
}

// ============================================================================
// APB master
// ============================================================================
void Harness::apb_begin(bool write, uint32_t addr, uint32_t data, uint8_t strb) {
  Impl& s = *impl_;
  if (s.apb_state != Impl::ApbState::kIdle) {
    fail("apb_begin while an access is in progress");
    return;
  }
  s.apb_cur         = ApbTransfer{};
  s.apb_cur.write   = write;
  s.apb_cur.addr    = addr & 0xFFF;
  s.apb_cur.data    = data;
  s.apb_cur.strb    = strb & 0xF;
  s.apb_cur.result  = ApbResult{};
  s.apb_state       = Impl::ApbState::kSetup;
  s.apb_idle_data   = static_cast<uint32_t>(s.rng());
  s.apb_prot        = s.rng() & 7;
}

bool      Harness::apb_busy() const { return impl_->apb_state != Impl::ApbState::kIdle; }
ApbResult Harness::apb_last() const { return impl_->apb_last; }

ApbResult Harness::write(uint32_t addr, uint32_t data, uint8_t strb) {
  apb_begin(true, addr, data, strb);
  while (apb_busy()) step();
  return apb_last();
}

ApbResult Harness::read(uint32_t addr) {
  apb_begin(false, addr, 0, 0);
  while (apb_busy()) step();
  return apb_last();
}

// ============================================================================
// Test registry
// ============================================================================
std::vector<TestEntry>& test_registry() {
  static std::vector<TestEntry> registry;
  return registry;
}

std::vector<std::function<void()>>& summary_hooks() {
  static std::vector<std::function<void()>> hooks;
  return hooks;
}
