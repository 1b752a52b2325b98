// ============================================================================
// ref_model.h : transaction-level reference model of mvp_pcu
// ============================================================================
#pragma once

#include <array>
#include <cstdint>
#include <functional>
#include <memory>
#include <optional>
#include <vector>

struct BuildConfig;
class TelemetryModel;

// Expected outcome of one APB access
struct ApbExpect {
  std::optional<uint32_t> data;  // empty where the value is live hardware state
  uint32_t                mask = 0xFFFFFFFFu;  // bits of data that are predicted
  bool                    slverr = false;
};

// Prediction of a result register read in a cycle, empty to fall back on
// the rule for units not yet built
using ResultReader = std::function<std::optional<ApbExpect>(uint32_t addr, uint64_t cycle)>;

class RefModel {
 public:
  static constexpr int      kMaxCores       = 16;
  static constexpr int      kRatios         = 64;
  static constexpr int      kEvents         = 24;
  static constexpr int      kLimitWords     = 12;
  static constexpr int      kVfWords        = 16;
  static constexpr uint64_t kIntervalCycles = 575;
  static constexpr int      kDroopLatency   = 3;
  static constexpr unsigned kBootRatio      = 8;
  static constexpr unsigned kBootVcode      = 120;

  // Shadow group commit bits
  static constexpr unsigned kGroupVf      = 1u << 0;
  static constexpr unsigned kGroupWeights = 1u << 1;
  static constexpr unsigned kGroupLimits  = 1u << 2;

  // STATUS bits
  enum StatusBit : unsigned {
    kStVfTableErr   = 0,
    kStRegFault     = 1,
    kStClkFault     = 2,
    kStDroop        = 3,
    kStSensor       = 4,
    kStHot          = 5,
    kStCritical     = 6,
    kStStale        = 7,
    kStFloorConflict = 8,
    kStCurrent      = 9,
    kStCap          = 10,
    kStCoreFault    = 11,
  };
#if defined(MVP_CORE_RAIL_EN) && MVP_CORE_RAIL_EN
  static constexpr uint32_t kStatusMask = 0xFFFu;
#else
  static constexpr uint32_t kStatusMask = 0x7FFu;
#endif

  explicit RefModel(const BuildConfig& build);
  ~RefModel();
  RefModel(const RefModel&)            = delete;
  RefModel& operator=(const RefModel&) = delete;

  // Reset of the whole block; the model then stands at cycle 0 of interval 0
  void reset();

  // ---------------------------------------------------------------------------
  // Time
  // ---------------------------------------------------------------------------
  // Moves the model to a cycle (counted from 0, the first cycle after reset).
  // Every control-period boundary before that cycle is applied. A boundary
  // at exactly that cycle is applied when the model moves past it, so an
  // access made at the boundary cycle sees the state before the copy, and a
  // commit written in it waits for the next boundary. Accesses passed to
  // write() and read() take place at the current cycle (the access cycle of
  // a write, the first access cycle of a read). Tests that never call
  // advance_to() drive boundary() by hand instead.
  void     advance_to(uint64_t cycle);
  uint64_t now() const;
  // Timebase as it would run with PERIOD as now
  unsigned period_index(uint64_t cycle) const;
  bool     is_boundary(uint64_t cycle) const;
  uint64_t next_boundary(uint64_t cycle) const;  // first boundary at or after

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  // Applies an APB access to the model and returns what the design must show.
  ApbExpect write(uint32_t addr, uint32_t data, uint8_t strb = 0xF);
  ApbExpect read(uint32_t addr);

  // A control-period boundary has passed (untimed use): the weights and the
  // limit group are adopted when committed, and a pending V/F group becomes
  // due for adoption by the sequencer
  void boundary();
  // The sequencer adopted the pending V/F group (seen as COMMIT.VF clearing)
  void vf_adopted();
  // A V/F commit has passed a boundary, so its adoption time belongs to the
  // sequencer and COMMIT.VF and the active V/F group are not predicted
  bool vf_adoption_due() const;
  // A status bit was set by hardware (fault, trip) as observed at a port
  void status_set(unsigned bit);
  // As above, with the first cycle in which a read shows the bit set
  void status_set(unsigned bit, uint64_t from);
  // STATUS bits that the test keeps track of through status_set(); the
  // regulator and clock faults are live state unless named here
  void track_status(uint32_t bits);
  // STATUS bits whose set cycle the datasheet bounds but does not fix. They
  // are taken from the STATUS reads passed to status_read(), as sticky bits
  // between W1C writes.
  void learn_status(uint32_t bits);
  void status_read(uint64_t cycle, uint32_t value);

  // Fault cycles of a request that rose in a cycle and is never acknowledged,
  // under DVFS_TIMEOUT as the model holds it, which must not be written
  // during the wait. Empty when the timeout is disabled, and for the clock
  // also when CLK_TIMEOUT is 128 or more, because TIMED_OUT is then only
  // bounded.
  std::optional<uint64_t> reg_timeout_reached(uint64_t rise) const;
  std::optional<uint64_t> reg_fault_from(uint64_t rise) const;  // first cycle STATUS shows it
  std::optional<uint64_t> timed_out_from(uint64_t rise) const;  // first cycle DVFS_STATUS shows it
  std::optional<uint64_t> clk_fault_from(uint64_t rise) const;  // first cycle STATUS shows it

  uint32_t status() const;        // STATUS bits as modelled
  uint32_t status_known() const;  // STATUS bits predicted now
  uint32_t irq_en() const;
  // Expected irq_o level, empty when an enabled bit is not predicted. The
  // form with a cycle gives any cycle up to now from what is known so far.
  std::optional<bool> irq() const;
  std::optional<bool> irq_at(uint64_t cycle) const;
  bool     locked() const;
  bool     auto_mode() const;
  unsigned pending() const;
  unsigned period_m1() const;
  uint32_t reset_value(uint32_t addr) const;
  bool     mapped(uint32_t addr) const;
  bool     writable(uint32_t addr) const;  // RW, W1S, W1C or WO
  bool     removed(uint32_t addr) const;   // feature left out by a build option
  uint32_t dwell() const;
  // Value of a plain RW register (PERIOD, IRQ_EN, the timeouts and the
  // configuration registers) as the model holds it
  uint32_t plain_reg(uint32_t offset) const;

  // ---------------------------------------------------------------------------
  // Units modelled elsewhere
  // ---------------------------------------------------------------------------
  // TEMP_STATUS, SNAP_STATUS, MAX_TEMP and STATUS.HOT, CRITICAL and STALE
  // come from the telemetry model; without one they are not predicted
  void attach_telemetry(const TelemetryModel* telemetry);
  // The interval path's result registers (global 0x080 to INTERVAL_STATUS
  // except MAX_TEMP, per-core ACT_SUM_LO to ALLOC_STATUS) come from the
  // reader where it gives a value
  void set_result_reader(ResultReader reader);

  // ---------------------------------------------------------------------------
  // DVFS outcome, from the active V/F group and the targets
  // ---------------------------------------------------------------------------
  unsigned target(int core) const;  // clamped target ratio (RATIO_MIN in automatic mode)
  unsigned rail_target() const;     // rail target code, the largest core code target plus HEADROOM
  unsigned rmax() const;            // highest ratio legal at VMAX less HEADROOM
  bool     legal(unsigned ratio, unsigned vcode) const;  // CODE[r] + GUARD <= v
  unsigned table_code(unsigned ratio) const;             // active table
  unsigned guard() const;
  unsigned vmax() const;
  unsigned ratio_min() const;
  bool     vf_pending() const;
  // Shadow V/F group, as a commit would adopt it
  unsigned shadow_code(unsigned ratio) const;
  unsigned shadow_guard() const;
  unsigned shadow_vmax() const;
  unsigned shadow_ratio_min() const;
  // HEADROOM of the active and the shadow group, zero without per-core rails
  unsigned headroom() const;
  unsigned shadow_headroom() const;
  // Highest ratio at or below ack whose need under both the active and the
  // shadow group fits under the lower VMAX (table adoption), zero when none
  unsigned adoption_cap(unsigned ack_ratio) const;
  // Largest CODE[r] + GUARD of the two groups
  unsigned adoption_need(unsigned ratio) const;
  // Register values once the sequencer has settled on the present targets
  uint32_t dvfs_status_settled(int core) const;
  uint32_t rail_status_settled() const;
  // Checks a V/F group on its own
  static bool vf_group_ok(const std::array<uint8_t, kRatios>& codes, unsigned guard,
                          unsigned vmax, unsigned ratio_min);
  // Checks a V/F group as a commit would, against the active group too
  bool vf_commit_ok(const std::array<uint8_t, kRatios>& codes, unsigned guard, unsigned vmax,
                    unsigned ratio_min, unsigned headroom = 0) const;

  // ---------------------------------------------------------------------------
  // Handshake timeouts
  // ---------------------------------------------------------------------------
  // A DVFS_TIMEOUT field written in an access cycle; it applies from the cycle after
  struct TimeoutWrite {
    uint64_t cycle;
    unsigned value;
  };
  // Cycles in which a request times out, earliest and latest. The request
  // rose in cycle rise with the field at initial, the writes are in cycle
  // order, and no acknowledge comes. An acknowledge first seen in the timeout
  // cycle is in time. TIMED_OUT reads set from the cycle after it, and
  // STATUS.REG_FAULT and STATUS.CLK_FAULT from the second cycle after it.
  struct TimeoutWindow {
    uint64_t earliest;
    uint64_t latest;
  };
  // Rail request under REG_TIMEOUT: exact, empty when no timeout by horizon
  static std::optional<TimeoutWindow> reg_timeout(uint64_t rise, unsigned initial,
                                                  const std::vector<TimeoutWrite>& writes,
                                                  uint64_t horizon);
  // Ratio request under CLK_TIMEOUT, over every phase of the shared tick.
  // Exact when P is 1 throughout. Empty when some phase does not time out by
  // horizon.
  static std::optional<TimeoutWindow> clk_timeout(uint64_t rise, unsigned initial,
                                                  const std::vector<TimeoutWrite>& writes,
                                                  uint64_t horizon);
  // Tick length P of a CLK_TIMEOUT value
  static unsigned clk_tick(unsigned clk_timeout);

  // ---------------------------------------------------------------------------
  // Droop path, per sample
  // ---------------------------------------------------------------------------
  struct DroopOut {
    bool     stretch;
    unsigned droop_level;  // droop throttle request
    bool     l1;
    bool     l2;
  };
  // Feeds one sensor sample of one core, the value at the port in the given
  // cycle, and returns the droop state after it, which the outputs show
  // three cycles later. Samples of a core must come in cycle order; a core
  // fed every cycle since reset also gets its counters, flags and status
  // predicted. The form without a cycle takes the model's current cycle.
  DroopOut droop_sample(int core, const std::array<uint64_t, 1>& code63, uint64_t cycle);
  DroopOut droop_sample(int core, const std::array<uint64_t, 1>& code63);
  // Records behind the droop registers; a checker that needs only the trip
  // state turns them off in cycle 0 to keep long runs small
  void set_droop_records(bool on);

  // Sensor code helpers
  static uint64_t bubble_correct(uint64_t raw);
  static unsigned ones(uint64_t corrected);
  // Calibrated code of a raw sample under the core's latest DROOP_CAL
  unsigned calibrated_code(int core, uint64_t raw) const;

  // Model state, opaque outside the model
  struct State;

 private:
  std::unique_ptr<State> state_;
};

// ============================================================================
// Throttle arbiter rules
// ============================================================================
// Requests at one core's arbiter in one cycle
struct ThrottleRequests {
  bool     droop_active = false;  // either droop level's state is set
  unsigned droop        = 0;
  unsigned current      = 0;
  unsigned thermal      = 0;
  unsigned cap          = 0;
};

struct ThrottleArbiter {
  // THROTTLE_STATUS.CAUSE codes
  enum Cause : unsigned { kNone = 0, kDroop = 1, kCurrent = 2, kThermal = 3, kCap = 4 };

  // Highest level requested
  static unsigned target(const ThrottleRequests& requests);
  // CAUSE of the outputs in the cycle after these requests
  static unsigned cause(const ThrottleRequests& requests);
  // Level on throttle_o in the next cycle, from the level on it now, the
  // cycles it has been on it (this one included), the target now and DWELL
  static unsigned next_level(unsigned applied, uint64_t held, unsigned target, unsigned dwell);
};
