// ============================================================================
// harness.h : Verilator harness around mvp_pcu
// ============================================================================
#pragma once

#include <cstdint>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "mvp_pcu_regs.h"

#ifndef MVP_CORE_RAIL_EN
#define MVP_CORE_RAIL_EN 1
#endif

class Vmvp_pcu;
class TelemetryModel;
class VerilatedContext;
class RefModel;
class ThrottleChecker;
struct Plants;

struct ApbResult {
  uint32_t data   = 0;
  bool     slverr = false;
  int      cycles = 0;  // cycles from setup to completion, setup included
  bool     aborted = false;  // cut off by reset() before completion
};

// One completed APB access, as passed to observers
struct ApbTransfer {
  bool      write = false;
  uint32_t  addr  = 0;
  uint32_t  data  = 0;  // write data, or read data
  uint8_t   strb  = 0xF;
  ApbResult result;
  uint64_t  cycle = 0;  // completing cycle, counted as cycles_since_reset()
};

// Snapshot, thermal and throttle ports of one cycle: the outputs shown in
// the cycle and the inputs driven in it
struct PortCycle {
  uint64_t              cycle    = 0;  // cycles since reset
  bool                  in_reset = false;
  std::vector<bool>     snap_req;
  std::vector<bool>     snap_ready;
  std::vector<bool>     snap_valid;
  std::vector<bool>     snap_last;
  std::vector<uint16_t> snap_count;
  std::vector<uint8_t>  temp_code;
  std::vector<bool>     temp_valid;
  std::vector<unsigned> throttle;
  bool                  shutdown_req = false;
};

// Build configuration seen by the harness, from the compile-time defines
struct BuildConfig {
  int  num_cores;
  bool current_limit_en;
  bool residency_en;
  bool core_rail_en;
};

// ----------------------------------------------------------------------------
// Per-core rail registers and codes
// ----------------------------------------------------------------------------
namespace rails {
constexpr uint32_t kVregTimeout      = 0x044;
constexpr uint32_t kVregFault        = 0x048;
constexpr uint32_t kVregStatus       = 0x54;  // per-core block
constexpr uint32_t kCoreCurrent      = 0x58;  // per-core block
constexpr unsigned kStCoreFault      = 11;
constexpr uint32_t kIdCoreRailEn     = 1u << 10;
constexpr unsigned kHeadroomShift    = 24;
constexpr uint32_t kHeadroomMask     = 0xFFu << kHeadroomShift;
constexpr unsigned kHeadroomReset    = 8;
constexpr unsigned kBootCoreVcode    = 120;
constexpr unsigned kBootRailVcode    = 128;
constexpr unsigned kResyncCoreVcode  = 232;
constexpr uint32_t kVregStatusReset  = 0x00787878u;
constexpr uint32_t kVregTimeoutReset = 0x2000u;
constexpr uint32_t kRailStatusReset  = 0x00808080u;

// VREG_STATUS fields
constexpr unsigned kAckShift      = 0;
constexpr unsigned kReqShift      = 8;
constexpr unsigned kTargetShift   = 16;
constexpr uint32_t kPendingBit    = 1u << 24;
constexpr uint32_t kTimedOutBit   = 1u << 25;
inline unsigned ack_code(uint32_t status) { return (status >> kAckShift) & 0xFFu; }
inline unsigned req_code(uint32_t status) { return (status >> kReqShift) & 0xFFu; }
inline unsigned target_code(uint32_t status) { return (status >> kTargetShift) & 0xFFu; }
}  // namespace rails

// Thrown when a test must stop (failure limit, watchdog)
struct HarnessAbort {
  std::string reason;
};

class Harness {
 public:
  // Builds the model from random initial state with the given seed and
  // applies a power-on reset of four cycles with the plants running, so a
  // test starts at cycle 0 after reset
  Harness(const std::string& test_name, uint64_t seed);
  ~Harness();

  Vmvp_pcu&          dut();
  Plants&            plants();
  const BuildConfig& build() const;
  uint64_t           seed() const;
  uint64_t           cycle() const;  // rising edges since construction
  const std::string& name() const;
  std::mt19937_64&   rng();          // stimulus generator of the test

  // ---------------------------------------------------------------------------
  // Clocking
  // ---------------------------------------------------------------------------
  // One cycle: plants drive the inputs from the outputs seen so far, then one
  // rising edge, then every checker runs. Plants keep running in reset.
  void step(int cycles = 1);
  // Holds rst_ni low for the given number of cycles, plants left running.
  // An access in flight is aborted: psel and penable are low from the first
  // reset cycle, no observer sees it, and apb_last() reports it as aborted.
  void reset(int cycles);
  // As reset(), but an access in flight keeps its psel, penable, address and
  // data through the reset and completes afterwards
  void reset_holding_apb(int cycles);
  // Cycles since rst_ni last rose (0 in the first cycle after reset). Between
  // steps and in checkers this is the cycle whose outputs are visible, which
  // is also the cycle the next step() drives.
  uint64_t cycles_since_reset() const;
  bool     in_reset() const;
  // Steps until cond holds (checked after each edge); fails and returns false
  // after max_cycles
  bool wait_until(const std::function<bool(Harness&)>& cond, uint64_t max_cycles,
                  const char* what);

  // ---------------------------------------------------------------------------
  // APB4 master
  // ---------------------------------------------------------------------------
  // Setup cycle, then access cycles until PREADY; returns at completion.
  // pstrb is driven as given on writes and as zero on reads; pprot carries
  // a random value in every cycle; address and data are random while idle.
  ApbResult write(uint32_t addr, uint32_t data, uint8_t strb = 0xF);
  ApbResult read(uint32_t addr);
  // Starts a setup phase in the current cycle and returns without stepping,
  // for tests that need an access aligned with some other event
  void apb_begin(bool write, uint32_t addr, uint32_t data, uint8_t strb = 0xF);
  bool apb_busy() const;
  // Completion of the access begun with apb_begin, valid once !apb_busy()
  ApbResult apb_last() const;
  // Called at every completed access, before the checkers of that edge
  void add_apb_observer(std::function<void(Harness&, const ApbTransfer&)> observer);

  // ---------------------------------------------------------------------------
  // Per-core port access (packed arrays of the top level)
  // ---------------------------------------------------------------------------
  bool     stretch(int core) const;
  unsigned throttle(int core) const;
  unsigned ratio(int core) const;
  bool     ratio_req(int core) const;
  unsigned rail_vcode() const;
  bool     rail_req() const;
  unsigned core_vcode(int core) const;
  bool     core_vreq(int core) const;
  bool     irq() const;
  bool     shutdown_req() const;
  bool     snap_req(int core) const;
  bool     snap_ready(int core) const;
  // Inputs as driven in the cycle that ended at the last edge
  uint64_t droop_code(int core) const;
  bool     ratio_ack(int core) const;
  bool     rail_ack() const;
  bool     core_vack(int core) const;
  // Builds without per-core rails: core_vack_i carries random bits, which
  // the block must ignore
  void set_core_vack_noise(bool on);

  // ---------------------------------------------------------------------------
  // Model and tracked state
  // ---------------------------------------------------------------------------
  // Reference model fed with every completed APB access and reset with the
  // block; the invariant checker takes the V/F groups from it. Tests query it
  // and leave its registers to the harness.
  RefModel& model();
  // The resynchronization after the last reset has completed, as seen at the
  // handshake ports (two rail handshakes at the reset VMAX, two ratio
  // handshakes per core, then two rail handshakes at the boot code)
  bool boot_done() const;
  uint64_t fv_core_cycles() const;
  // Core-cycles checked on the headroom part (core code plus HEADROOM under
  // the rail), with per-core rails
  uint64_t headroom_core_cycles() const;
  // Violations counted so far, both parts and the port view
  uint64_t fv_violations() const;
  // Acknowledged state as seen at the handshake ports
  unsigned port_ack_rail() const;
  unsigned port_ack_core(int core) const;
  unsigned port_ack_ratio(int core) const;
  // Cycle model of the snapshot and thermal inputs, fed every cycle and
  // reset with the block; its port checks run in every test once the
  // telemetry input answers
  TelemetryModel& telemetry();
  // Called after every rising edge with the ports of the cycle that ended,
  // before the APB observers and the checkers
  void add_cycle_observer(std::function<void(Harness&, const PortCycle&)> observer);
  const PortCycle& last_ports() const;
  // Droop outputs and throttle arbiter, checked in every test from cycle 0
  ThrottleChecker& throttle_checker();

  // ---------------------------------------------------------------------------
  // Checking
  // ---------------------------------------------------------------------------
  // Called after every rising edge, in the order added
  void add_checker(std::function<void(Harness&)> checker);
  // Records a failure; the test fails at the end and stops after 20 failures
  void fail(const char* fmt, ...);
  int  failures() const;
  // Prints a line prefixed with the test name
  void info(const char* fmt, ...);
  // Cycle watchdog: a run past this many cycles fails (one million unless set)
  void set_watchdog(uint64_t max_cycles);
  // Prints a summary line, returns the process exit code
  int finish();

 private:
  struct Impl;
  std::unique_ptr<Impl> impl_;
};

// A test is a function registered by name in a table of its own file
using TestFn = std::function<void(Harness&)>;
struct TestEntry {
  const char* name;
  TestFn      fn;
};
// Each test file defines a table and registers it with this macro's helper
std::vector<TestEntry>& test_registry();
// Run once after every selected test has run, before the runner's summary
std::vector<std::function<void()>>& summary_hooks();
struct TestRegistrar {
  TestRegistrar(const char* name, TestFn fn) { test_registry().push_back({name, std::move(fn)}); }
};
#define MVP_TEST(name)                                         \
  static void test_##name(Harness& h);                         \
  static TestRegistrar registrar_##name(#name, test_##name);   \
  static void test_##name(Harness& h)
