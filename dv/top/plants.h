// ============================================================================
// plants.h : regulator, clock, core, rail and sensor models
// ============================================================================
#pragma once

#include <array>
#include <cstdint>
#include <functional>
#include <random>
#include <string>
#include <vector>

// ----------------------------------------------------------------------------
// Handshake plants
// ----------------------------------------------------------------------------

// Acknowledge behaviour of a regulator or clock generator
enum class AckMode {
  kNormal,  // acknowledge after the programmed delay
  kNever,   // hold the acknowledge low until the mode changes
  kLate,    // acknowledge after late_delay extra cycles
};

// Answer to a request that is up when a reset of the plant's own ends
enum class ResetAnswer {
  kRetake,  // taken as a new request
  kIgnore,  // not taken until it has fallen, so it stays lost
  kAtOnce,  // acknowledged at its code in the first cycle after the reset
};

// Voltage regulator. The present code is the real rail and slews toward the
// latched request by slew_codes every slew_cycles cycles.
struct Regulator {
  // Configuration
  int     slew_codes      = 1;
  int     slew_cycles     = 2;
  int     ack_delay_min   = 1;  // cycles from the end of the slew to the ack
  int     ack_delay_max   = 3;
  int     fall_delay_min  = 0;  // cycles from the request falling to the ack
  int     fall_delay_max  = 2;
  int     late_delay      = 4000;
  AckMode mode            = AckMode::kNormal;

  // State
  unsigned present  = 120;
  unsigned target   = 120;
  bool     busy     = false;  // a latched request is being served
  bool     ack      = false;
  int      slew_count = 0;
  int      wait       = 0;
  int      handshakes = 0;

  // Real rail code: the lower of the present code and any requested code
  unsigned real_code(bool req, unsigned code) const;
  void     tick(bool req, unsigned code, std::mt19937_64& rng);
  bool     idle() const { return !busy && !ack; }

  // Reset on its own over the next `cycles` cycles: the acknowledge is low,
  // a request in them is not seen and the one being served is lost. The rail
  // goes back to the last acknowledged code and holds there.
  ResetAnswer reset_answer = ResetAnswer::kRetake;
  unsigned    acked        = 120;    // code of the last acknowledge
  int         reset_left   = 0;
  bool        released     = false;  // first cycle after a reset is next
  bool        lost         = false;  // a request up at the end of a reset, not taken
  int         resets       = 0;
  void        hold_reset(int cycles);
  bool        in_reset() const { return reset_left > 0; }

 private:
  bool reset_tick(bool req);

 public:
  // Highest code the output can be at: the present code, the latched code
  // and any requested code
  unsigned high_code(bool req, unsigned code) const;
};

// Integrated regulator of one core, fed from the rail. Its output is the
// lower of its own code and the real rail less the dropout.
struct CoreRegulator : Regulator {
  unsigned dropout = 4;  // codes

  unsigned output(unsigned rail_code) const {
    unsigned ceiling = rail_code > dropout ? rail_code - dropout : 0;
    return present < ceiling ? present : ceiling;
  }
};

// Clock generator of one core. The present ratio changes when the
// acknowledge rises.
struct ClockGen {
  int     latency_min    = 2;
  int     latency_max    = 8;
  int     fall_delay_min = 0;
  int     fall_delay_max = 2;
  int     late_delay     = 4000;
  AckMode mode           = AckMode::kNormal;

  unsigned present    = 8;
  unsigned target     = 8;
  bool     busy       = false;
  bool     ack        = false;
  int      wait       = 0;
  int      handshakes = 0;

  // Real ratio: the higher of the present ratio and any requested ratio,
  // because a decrease may take effect anywhere up to the acknowledge
  unsigned real_ratio(bool req, unsigned ratio) const;
  void     tick(bool req, unsigned ratio, std::mt19937_64& rng);
  bool     idle() const { return !busy && !ack; }

  // Reset on its own, as for the regulator. The present ratio is the last
  // acknowledged one and holds.
  ResetAnswer reset_answer = ResetAnswer::kRetake;
  int         reset_left   = 0;
  bool        released     = false;
  bool        lost         = false;
  int         resets       = 0;
  void        hold_reset(int cycles);
  bool        in_reset() const { return reset_left > 0; }

 private:
  bool reset_tick(bool req);
};

// ----------------------------------------------------------------------------
// Core power and temperature
// ----------------------------------------------------------------------------

// P = c_eff * activity * V^2 * f + leakage(T, V), in watts. The thermal node
// is one RC to ambient, integrated once per cycle.
struct CorePower {
  double c_eff      = 5.2e-9;  // farads switched per cycle at full activity
  double leak_ref   = 0.8;     // watts at t_ref and v_ref
  double leak_t     = 0.02;    // exponent per degree C
  double leak_v     = 3.0;     // exponent per volt
  double t_ref      = 25.0;
  double v_ref      = 0.9;
  double r_th       = 2.0;     // degrees C per watt
  double tau_th     = 575.0 * 200.0;  // cycles
  double t_ambient  = 40.0;

  double activity    = 0.3;    // 0 to 1
  double temperature = 45.0;   // degrees C
  double power       = 0.0;    // watts, last cycle
  double current     = 0.0;    // amperes, last cycle

  void tick(double volts, double hertz);
};

// ----------------------------------------------------------------------------
// Rail droop and sensors
// ----------------------------------------------------------------------------

// Rail deviation y (mV) is a damped second-order response to the part of the
// total core current that the regulator has not yet followed:
//   y'' + 2 zeta w y' + w^2 y = -w^2 r_pdn (i - i_follow),
// with i_follow a first-order lag of i with time constant tau_reg. A current
// step therefore gives a ringing first droop that recovers to zero. Each core
// also sees its own current step through r_local with a first-order recovery.
struct RailDroop {
  double zeta      = 0.25;
  double period    = 14.0;   // cycles per ring period
  double r_pdn     = 0.55;   // mV per A
  double tau_reg   = 150.0;  // cycles
  double r_local   = 0.6;    // mV per A, own core
  double tau_local = 40.0;   // cycles
  int    substeps  = 8;

  double y        = 0.0;  // mV
  double dy       = 0.0;  // mV per cycle
  double i_follow = 0.0;
  std::vector<double> local_follow;
  std::vector<double> local_mv;
  bool   primed   = false;

  void   tick(const std::vector<double>& core_current);
  double core_mv(int core, double rail_mv) const;
};

// Sensor fault on demand
enum class SensorFault {
  kNone,
  kBubble,     // isolated bit flips near the edge, at bubble_rate
  kAllOnes,
  kAllZeros,
  kForce,      // clean thermometer of force_count
  kRaw,        // raw_code as given
  kRandom,     // any 63-bit pattern, every cycle
};

// Delay-line sensor: the ones count follows the local voltage against a
// reference that tracks the regulated rail with lag tau_track, so
//   count = base + (v_local - v_track) / lsb_mv + cal_error (+ noise).
struct DroopSensor {
  double   base        = 48.0;
  double   lsb_mv      = 2.5;
  double   tau_track   = 16.0;
  int      cal_error   = 0;
  double   noise       = 0.0;  // probability of a +-1 count
  double   bubble_rate = 0.0;
  SensorFault fault    = SensorFault::kNone;
  int      force_count = 48;
  uint64_t raw_code    = 0;

  double   v_track    = -1.0;
  int      count      = 48;     // clean count of the last cycle
  uint64_t code       = 0;      // raw code of the last cycle

  void tick(double v_local_mv, double v_rail_mv, std::mt19937_64& rng);
};

uint64_t thermometer(int count);

// ----------------------------------------------------------------------------
// Snapshot responder and thermal sensor
// ----------------------------------------------------------------------------

enum class SnapMode {
  kPrompt,     // first beat 1 to 3 cycles after the request
  kSlow,       // first beat slow_delay cycles after the request
  kSilent,     // never answers
  kStalled,    // stall_total cycles of valid low between beats, in stall_pieces stalls
  kSaturated,  // prompt, every count 0xFFFF
  kSelfReset,  // forgets its snapshots after reset_after beats, answers later requests
  kLate,       // first beat late_delay cycles after the request, every time
  kMisframed,  // prompt, with the framing fault in misframe
};

enum class Misframe {
  kEarlyLast,  // last also on beat misframe_beat, the rest still sent
  kShort,      // misframe_beat beats, last on the final one
  kNoLast,     // 24 beats, none marked last
  kLong,       // misframe_beat beats (more than 24), last on the final one
};

// Core wrapper: counts events every cycle, latches and restarts the counts
// at a request, and answers with 24 beats in event order. A request that
// comes while a snapshot is in progress is latched as the one waiting, and a
// further request re-latches it.
struct SnapResponder {
  static constexpr int      kBeats  = 24;
  static constexpr uint16_t kFiller = 0x5A5A;  // beats past the 24th
  SnapMode mode          = SnapMode::kPrompt;
  int      slow_delay    = 40;
  int      late_delay    = 200;
  int      first_delay   = -1;  // set: first-beat delay of the other modes
  int      stall_total   = 20;
  int      stall_pieces  = 1;
  int      reset_after   = 10;
  bool     reset_once    = true;  // back to prompt answers after the reset
  Misframe misframe      = Misframe::kEarlyLast;
  int      misframe_beat = 12;
  std::array<double, kBeats> rate{};  // events per cycle at full activity

  // Counters and the latched snapshots
  std::array<double, kBeats>   events{};
  std::array<uint16_t, kBeats> latched{};  // counts of the last request
  std::array<uint16_t, kBeats> counts{};   // snapshot being sent
  std::array<uint16_t, kBeats> waiting_counts{};
  bool             waiting    = false;
  bool             sending    = false;
  int              wait       = 0;  // cycles before the next beat is presented
  int              beat       = 0;  // index of the beat presented or next
  int              frame_len  = kBeats;
  std::vector<int> gaps;            // stall cycles before each beat

  // Port state
  bool     valid      = false;
  uint16_t count      = 0;
  bool     last       = false;
  bool     ready_prev = false;

  // Totals
  int snapshots = 0;  // frames sent to the end
  int requests  = 0;
  int resets    = 0;
  int beats_taken = 0;

  void tick(bool req, bool ready, double activity, std::mt19937_64& rng);

  // Reset of the wrapper on its own over the next `cycles` cycles: valid is
  // low, a request in them is not seen, and the counts, the snapshot being
  // sent and the one waiting are lost. Counting restarts after it.
  int  reset_left = 0;
  void hold_reset(int cycles);
  bool in_reset() const { return reset_left > 0; }

 private:
  void start(const std::array<uint16_t, kBeats>& snapshot, int delay, std::mt19937_64& rng);
  bool marks_last(int index) const;
  bool reset_tick(bool ready);
};

// Thermal sensor: a code with a valid strobe every period cycles, from the
// core temperature or a set one, with invalid codes injected on demand
enum class BadCode {
  kZero,     // 0x00
  kAbove,    // 0xBF to 0xFF
  kBitFlip,  // a valid code with one bit flipped out of the valid range
};

struct ThermalSensor {
  int     period       = 97;
  int     phase        = 0;
  bool    enabled      = true;
  bool    forced       = false;  // forced_celsius instead of the core
  double  forced_celsius = 60.0;
  double  invalid_rate = 0.0;    // share of strobes carrying an invalid code
  uint8_t code         = 85;
  bool    valid        = false;
  int     invalid_sent = 0;
  int     valid_sent   = 0;

  static uint8_t code_of(double celsius);
  static uint8_t bad_code(uint8_t good, BadCode kind, std::mt19937_64& rng);
  void           tick(double celsius, uint64_t cycle, std::mt19937_64& rng);
};

// ----------------------------------------------------------------------------
// All plants of one tile
// ----------------------------------------------------------------------------

// Block outputs that the plants react to, as seen at the start of a cycle
struct PlantView {
  bool                  in_reset = false;
  bool                  rail_req = false;
  unsigned              rail_vcode = 0;
  std::vector<bool>     ratio_req;
  std::vector<unsigned> ratio;
  std::vector<bool>     snap_req;
  std::vector<bool>     snap_ready;
  std::vector<bool>     core_vreq;   // read only with per-core rails
  std::vector<unsigned> core_vcode;
};

// Block inputs the plants drive for the cycle
struct PlantDrive {
  bool                  rail_ack = false;
  std::vector<bool>     ratio_ack;
  std::vector<bool>     core_vack;
  std::vector<uint64_t> droop_code;
  std::vector<uint8_t>  temp_code;
  std::vector<bool>     temp_valid;
  std::vector<bool>     snap_valid;
  std::vector<uint16_t> snap_count;
  std::vector<bool>     snap_last;
};

struct Plants {
  Plants(int num_cores, uint64_t seed);

  int                        num_cores;
  std::mt19937_64            rng;
  uint64_t                   cycle = 0;
  Regulator                  regulator;
  std::vector<ClockGen>      clocks;
  std::vector<CorePower>     cores;
  RailDroop                  rail;
  std::vector<DroopSensor>   sensors;
  std::vector<SnapResponder> snaps;
  std::vector<ThermalSensor> thermals;

  // Per-core rails: one regulator per core, and power, droop and sensors on
  // the core's own voltage. Off until enabled, so that the shared-rail builds
  // draw the same random numbers as before.
  bool                       core_rails = false;
  std::vector<CoreRegulator> core_regs;
  void enable_core_rails(unsigned boot_rail, unsigned boot_core);

  // One cycle: every plant advances from the outputs in view and sets the
  // inputs for this cycle
  void tick(const PlantView& view, PlantDrive& drive);

  // Real operating point from the plant state and the requests in view
  unsigned real_rail(const PlantView& view) const;
  unsigned real_ratio(const PlantView& view, int core) const;
  double   rail_mv() const { return regulator.present * 5.0; }
  // Real core codes: the lower for the frequency part of the invariant, the
  // higher for the headroom part
  unsigned real_core_low(const PlantView& view, int core) const;
  unsigned real_core_high(const PlantView& view, int core) const;
  // Voltage code the core runs at
  unsigned core_code(int core) const;
  void     randomize_core_regs(int slew_cycles_max, int ack_max);

  // Helpers for tests
  void set_ack_delays(int reg_slew_cycles, int reg_ack_max, int clk_latency_max);
  void set_activity_all(double activity);
  void set_fault_all(SensorFault fault);
  void set_snap_mode_all(SnapMode mode);
  int  uniform(int lo, int hi);  // inclusive
  double uniform_real(double lo, double hi);
};
