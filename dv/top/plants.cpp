// ============================================================================
// plants.cpp : regulator, clock, core, rail and sensor models
// ============================================================================
#include "plants.h"

#include <algorithm>
#include <cmath>

namespace {

constexpr uint64_t kSensorMask = (1ull << 63) - 1;
constexpr int      kInterval   = 575;

int draw(std::mt19937_64& rng, int lo, int hi) {
  if (hi <= lo) return lo;
  return lo + static_cast<int>(rng() % static_cast<uint64_t>(hi - lo + 1));
}

double draw_real(std::mt19937_64& rng, double lo, double hi) {
  return lo + (hi - lo) * (static_cast<double>(rng() >> 11) / 9007199254740992.0);
}

}  // namespace

uint64_t thermometer(int count) {
  if (count <= 0) return 0;
  if (count >= 63) return kSensorMask;
  return (1ull << count) - 1;
}

// ============================================================================
// Regulator
// ============================================================================
unsigned Regulator::real_code(bool req, unsigned code) const {
  unsigned real = present;
  if (busy) real = std::min(real, target);
  if (req) real = std::min(real, code);
  return real;
}

unsigned Regulator::high_code(bool req, unsigned code) const {
  unsigned high = present;
  if (busy) high = std::max(high, target);
  if (req) high = std::max(high, code);
  return high;
}

void Regulator::hold_reset(int cycles) {
  reset_left = std::max(reset_left, cycles);
  ++resets;
}

bool Regulator::reset_tick(bool req) {
  if (reset_left <= 0) return false;
  --reset_left;
  busy       = false;
  ack        = false;
  wait       = -1;
  slew_count = 0;
  present    = acked;
  target     = acked;
  lost       = req;
  released   = reset_left == 0;
  return true;
}

void Regulator::tick(bool req, unsigned code, std::mt19937_64& rng) {
  if (reset_tick(req)) return;
  const bool first = released;
  released         = false;
  if (!req) lost = false;

  // Lost request answered as the reset ends
  if (first && lost && reset_answer == ResetAnswer::kAtOnce) {
    present = code;
    target  = code;
    acked   = code;
    ack     = true;
    lost    = false;
    ++handshakes;
    return;
  }

  // Slew toward the latched code
  if (busy && present != target) {
    if (++slew_count >= slew_cycles) {
      slew_count = 0;
      int step   = std::max(1, slew_codes);
      if (present < target) {
        present = std::min<unsigned>(target, present + step);
      } else {
        present = present > target + step ? present - step : target;
      }
    }
  }

  if (!busy && !ack) {
    // A request is taken only when idle, so a request raised while an older
    // one is still served waits behind it
    if (req && !(lost && reset_answer == ResetAnswer::kIgnore)) {
      target     = code;
      busy       = true;
      slew_count = 0;
      wait       = -1;
      lost       = false;
    }
  } else if (busy) {
    if (present == target && mode != AckMode::kNever) {
      if (wait < 0) wait = mode == AckMode::kLate ? late_delay : draw(rng, ack_delay_min, ack_delay_max);
      if (wait == 0) {
        ack   = true;
        busy  = false;
        wait  = -1;
        acked = target;
        ++handshakes;
      } else {
        --wait;
      }
    }
  } else if (!req) {
    if (wait < 0) wait = draw(rng, fall_delay_min, fall_delay_max);
    if (wait == 0) {
      ack  = false;
      wait = -1;
    } else {
      --wait;
    }
  }
}

// ============================================================================
// Clock generator
// ============================================================================
unsigned ClockGen::real_ratio(bool req, unsigned ratio) const {
  unsigned real = present;
  if (busy) real = std::max(real, target);
  if (req) real = std::max(real, ratio);
  return real;
}

void ClockGen::hold_reset(int cycles) {
  reset_left = std::max(reset_left, cycles);
  ++resets;
}

bool ClockGen::reset_tick(bool req) {
  if (reset_left <= 0) return false;
  --reset_left;
  busy     = false;
  ack      = false;
  wait     = -1;
  target   = present;
  lost     = req;
  released = reset_left == 0;
  return true;
}

void ClockGen::tick(bool req, unsigned ratio, std::mt19937_64& rng) {
  if (reset_tick(req)) return;
  const bool first = released;
  released         = false;
  if (!req) lost = false;

  // Lost request answered as the reset ends
  if (first && lost && reset_answer == ResetAnswer::kAtOnce) {
    present = ratio;
    target  = ratio;
    ack     = true;
    lost    = false;
    ++handshakes;
    return;
  }

  if (!busy && !ack) {
    if (req && !(lost && reset_answer == ResetAnswer::kIgnore)) {
      target = ratio;
      busy   = true;
      wait   = -1;
      lost   = false;
    }
  } else if (busy) {
    if (mode != AckMode::kNever) {
      if (wait < 0) wait = mode == AckMode::kLate ? late_delay : draw(rng, latency_min, latency_max);
      if (wait == 0) {
        present = target;
        ack     = true;
        busy    = false;
        wait    = -1;
        ++handshakes;
      } else {
        --wait;
      }
    }
  } else if (!req) {
    if (wait < 0) wait = draw(rng, fall_delay_min, fall_delay_max);
    if (wait == 0) {
      ack  = false;
      wait = -1;
    } else {
      --wait;
    }
  }
}

// ============================================================================
// Core power and temperature
// ============================================================================
void CorePower::tick(double volts, double hertz) {
  double v       = std::max(volts, 0.05);
  double dynamic = c_eff * activity * v * v * hertz;
  double leakage = leak_ref * std::exp(leak_t * (temperature - t_ref) + leak_v * (v - v_ref));
  power          = dynamic + leakage;
  current        = power / v;
  temperature += (t_ambient + r_th * power - temperature) / tau_th;
}

// ============================================================================
// Rail droop
// ============================================================================
void RailDroop::tick(const std::vector<double>& core_current) {
  size_t n     = core_current.size();
  double total = 0.0;
  for (double current : core_current) total += current;
  if (!primed) {
    i_follow = total;
    local_follow = core_current;
    local_mv.assign(n, 0.0);
    primed = true;
  }

  // Semi-implicit Euler over substeps of one cycle
  double w  = 2.0 * M_PI / period;
  double dt = 1.0 / substeps;
  double u  = r_pdn * (total - i_follow);
  for (int k = 0; k < substeps; ++k) {
    double acc = -2.0 * zeta * w * dy - w * w * (y + u);
    dy += acc * dt;
    y += dy * dt;
  }
  i_follow += (total - i_follow) / tau_reg;

  for (size_t c = 0; c < n; ++c) {
    local_mv[c] = -r_local * (core_current[c] - local_follow[c]);
    local_follow[c] += (core_current[c] - local_follow[c]) / tau_local;
  }
}

double RailDroop::core_mv(int core, double rail_mv) const {
  double local = core < static_cast<int>(local_mv.size()) ? local_mv[core] : 0.0;
  return rail_mv + y + local;
}

// ============================================================================
// Droop sensor
// ============================================================================
void DroopSensor::tick(double v_local_mv, double v_rail_mv, std::mt19937_64& rng) {
  if (v_track < 0.0) v_track = v_rail_mv;
  v_track += (v_rail_mv - v_track) / tau_track;

  double value = base + (v_local_mv - v_track) / lsb_mv + cal_error;
  if (noise > 0.0 && draw_real(rng, 0.0, 1.0) < noise) value += (rng() & 1) ? 1.0 : -1.0;
  count = std::clamp(static_cast<int>(std::lround(value)), 0, 63);

  switch (fault) {
    case SensorFault::kNone:
      code = thermometer(count);
      break;
    case SensorFault::kBubble: {
      code = thermometer(count);
      if (draw_real(rng, 0.0, 1.0) < bubble_rate) {
        // Isolated flips on either side of the edge, sometimes a pair
        int  flips = (rng() % 8 == 0) ? 2 : 1;
        bool below = (rng() & 1) != 0;
        int  pos;
        if (below && count >= 3) {
          pos = draw(rng, std::max(0, count - 5), count - 2);
        } else if (count <= 60) {
          pos = draw(rng, count + 1, std::min(62, count + 5));
        } else {
          pos = draw(rng, 0, 62);
        }
        for (int k = 0; k < flips && pos + k <= 62; ++k) code ^= 1ull << (pos + k);
      }
      break;
    }
    case SensorFault::kAllOnes:
      code = kSensorMask;
      break;
    case SensorFault::kAllZeros:
      code = 0;
      break;
    case SensorFault::kForce:
      code = thermometer(force_count);
      break;
    case SensorFault::kRaw:
      code = raw_code & kSensorMask;
      break;
    case SensorFault::kRandom:
      code = rng() & kSensorMask;
      break;
  }
}

// ============================================================================
// Snapshot responder
// ============================================================================
bool SnapResponder::marks_last(int index) const {
  if (mode != SnapMode::kMisframed) return index == kBeats - 1;
  switch (misframe) {
    case Misframe::kEarlyLast: return index == misframe_beat - 1 || index == kBeats - 1;
    case Misframe::kNoLast: return false;
    default: return index == frame_len - 1;
  }
}

void SnapResponder::start(const std::array<uint16_t, kBeats>& snapshot, int delay,
                          std::mt19937_64& rng) {
  counts  = snapshot;
  sending = true;
  beat    = 0;
  wait    = delay;
  frame_len = kBeats;
  if (mode == SnapMode::kMisframed && (misframe == Misframe::kShort || misframe == Misframe::kLong))
    frame_len = std::max(1, misframe_beat);
  gaps.assign(static_cast<size_t>(std::max(frame_len, kBeats)), 0);
  if (mode == SnapMode::kStalled) {
    // Stalls fall between beats, after the first one
    int pieces = std::max(1, stall_pieces);
    int left   = stall_total;
    for (int i = 0; i < pieces && left > 0; ++i) {
      int share = i == pieces - 1 ? left : draw(rng, 1, std::max(1, left - (pieces - 1 - i)));
      gaps[draw(rng, 1, kBeats - 1)] += share;
      left -= share;
    }
  }
}

void SnapResponder::hold_reset(int cycles) {
  reset_left = std::max(reset_left, cycles);
  ++resets;
}

bool SnapResponder::reset_tick(bool ready) {
  if (reset_left <= 0) return false;
  if (valid && ready_prev) ++beats_taken;  // taken at the edge into the reset
  --reset_left;
  sending = false;
  waiting = false;
  valid   = false;
  beat    = 0;
  wait    = 0;
  count   = 0;
  last    = false;
  events.fill(0.0);
  ready_prev = ready;
  return true;
}

void SnapResponder::tick(bool req, bool ready, double activity, std::mt19937_64& rng) {
  if (reset_tick(ready)) return;

  // Beat handshake at the last edge
  if (valid && ready_prev) {
    valid = false;
    ++beats_taken;
    bool end = beat + 1 >= frame_len;
    if (mode == SnapMode::kSelfReset && beat + 1 == reset_after) {
      // Reset on its own: the rest of the snapshot and the waiting one are lost
      sending = false;
      waiting = false;
      ++resets;
      if (reset_once) mode = SnapMode::kPrompt;
    } else if (end) {
      sending = false;
      ++snapshots;
      if (waiting) {
        waiting = false;
        start(waiting_counts, 0, rng);
      }
    } else {
      ++beat;
      wait = gaps[beat];
    }
  }

  // Event counters, latched and restarted at a request
  for (int e = 0; e < kBeats; ++e) events[e] += activity * rate[e];
  if (req) {
    ++requests;
    for (int e = 0; e < kBeats; ++e) {
      latched[e] = mode == SnapMode::kSaturated
                       ? 0xFFFF
                       : static_cast<uint16_t>(std::min(65535.0, std::floor(events[e])));
      events[e] = 0.0;
    }
    if (sending) {
      waiting        = true;
      waiting_counts = latched;
    } else if (mode != SnapMode::kSilent) {
      int delay = first_delay >= 0 ? first_delay : draw(rng, 1, 3);
      if (mode == SnapMode::kSlow) delay = slow_delay;
      if (mode == SnapMode::kLate) delay = late_delay;
      start(latched, delay, rng);
    }
  }

  // Present the next beat
  if (sending && !valid) {
    if (wait > 0) {
      --wait;
    } else {
      valid = true;
      count = beat < kBeats ? counts[beat] : kFiller;
      last  = marks_last(beat);
    }
  }
  if (!valid) {
    count = 0;
    last  = false;
  }
  ready_prev = ready;
}

// ============================================================================
// Thermal sensor
// ============================================================================
uint8_t ThermalSensor::code_of(double celsius) {
  return static_cast<uint8_t>(std::clamp(std::lround(celsius + 40.0), 1l, 0xBEl));
}

uint8_t ThermalSensor::bad_code(uint8_t good, BadCode kind, std::mt19937_64& rng) {
  switch (kind) {
    case BadCode::kZero: return 0;
    case BadCode::kAbove: return static_cast<uint8_t>(draw(rng, 0xBF, 0xFF));
    case BadCode::kBitFlip: {
      std::vector<uint8_t> out;
      for (int bit = 0; bit < 8; ++bit) {
        uint8_t flipped = good ^ static_cast<uint8_t>(1u << bit);
        if (flipped == 0 || flipped > 0xBE) out.push_back(flipped);
      }
      if (out.empty()) return 0;
      return out[rng() % out.size()];
    }
  }
  return 0;
}

void ThermalSensor::tick(double celsius, uint64_t cycle, std::mt19937_64& rng) {
  valid = enabled && ((cycle + phase) % static_cast<uint64_t>(period)) == 0;
  if (!valid) return;
  uint8_t good = code_of(forced ? forced_celsius : celsius);
  if (invalid_rate > 0.0 && draw_real(rng, 0.0, 1.0) < invalid_rate) {
    code = bad_code(good, static_cast<BadCode>(rng() % 3), rng);
    ++invalid_sent;
  } else {
    code = good;
    ++valid_sent;
  }
}

// ============================================================================
// Tile
// ============================================================================
Plants::Plants(int cores_in, uint64_t seed)
    : num_cores(cores_in),
      rng(seed),
      clocks(cores_in),
      cores(cores_in),
      sensors(cores_in),
      snaps(cores_in),
      thermals(cores_in) {
  // The rail impedance scales with the tile, so a small tile droops alike
  rail.r_pdn *= 16.0 / std::max(1, num_cores);
  for (int c = 0; c < num_cores; ++c) {
    sensors[c].cal_error = draw(rng, -2, 2);
    cores[c].c_eff *= draw_real(rng, 0.85, 1.15);
    for (auto& rate : snaps[c].rate) rate = draw_real(rng, 0.05, 1.0);
    thermals[c].period = 97 + c;
    thermals[c].phase  = draw(rng, 0, 96);
  }
}

int    Plants::uniform(int lo, int hi) { return draw(rng, lo, hi); }
double Plants::uniform_real(double lo, double hi) { return draw_real(rng, lo, hi); }

unsigned Plants::real_rail(const PlantView& view) const {
  return regulator.real_code(view.rail_req, view.rail_vcode);
}

unsigned Plants::real_ratio(const PlantView& view, int core) const {
  return clocks[core].real_ratio(view.ratio_req[core], view.ratio[core]);
}

unsigned Plants::real_core_low(const PlantView& view, int core) const {
  return core_regs[core].real_code(view.core_vreq[core], view.core_vcode[core]);
}

unsigned Plants::real_core_high(const PlantView& view, int core) const {
  return core_regs[core].high_code(view.core_vreq[core], view.core_vcode[core]);
}

unsigned Plants::core_code(int core) const {
  return core_rails ? core_regs[core].output(regulator.present) : regulator.present;
}

void Plants::enable_core_rails(unsigned boot_rail, unsigned boot_core) {
  core_rails = true;
  regulator.present = boot_rail;
  regulator.target  = boot_rail;
  regulator.acked   = boot_rail;
  core_regs.assign(num_cores, CoreRegulator{});
  for (auto& reg : core_regs) {
    reg.present = boot_core;
    reg.target  = boot_core;
    reg.acked   = boot_core;
  }
  randomize_core_regs(3, 6);
}

// Integrated regulators settle faster than the board regulator
void Plants::randomize_core_regs(int slew_cycles_max, int ack_max) {
  for (auto& reg : core_regs) {
    reg.slew_codes     = draw(rng, 1, 4);
    reg.slew_cycles    = draw(rng, 1, std::max(1, slew_cycles_max));
    reg.ack_delay_min  = draw(rng, 0, 2);
    reg.ack_delay_max  = reg.ack_delay_min + draw(rng, 0, std::max(0, ack_max));
    reg.fall_delay_min = 0;
    reg.fall_delay_max = draw(rng, 0, 3);
    reg.dropout        = static_cast<unsigned>(draw(rng, 2, 5));
  }
}

void Plants::set_ack_delays(int reg_slew_cycles, int reg_ack_max, int clk_latency_max) {
  regulator.slew_cycles   = std::max(1, reg_slew_cycles);
  regulator.ack_delay_max = std::max(regulator.ack_delay_min, reg_ack_max);
  for (auto& clock : clocks) clock.latency_max = std::max(clock.latency_min, clk_latency_max);
}

void Plants::set_activity_all(double activity) {
  for (auto& core : cores) core.activity = activity;
}

void Plants::set_fault_all(SensorFault fault) {
  for (auto& sensor : sensors) sensor.fault = fault;
}

void Plants::set_snap_mode_all(SnapMode mode) {
  for (auto& snap : snaps) snap.mode = mode;
}

void Plants::tick(const PlantView& view, PlantDrive& drive) {
  ++cycle;
  const int n = num_cores;

  // Handshakes
  regulator.tick(view.rail_req, view.rail_vcode, rng);
  for (int c = 0; c < n; ++c) clocks[c].tick(view.ratio_req[c], view.ratio[c], rng);

  if (core_rails) {
    for (int c = 0; c < n; ++c) {
      bool     req  = c < static_cast<int>(view.core_vreq.size()) && view.core_vreq[c];
      unsigned code = c < static_cast<int>(view.core_vcode.size()) ? view.core_vcode[c] : 0;
      core_regs[c].tick(req, code, rng);
    }
  }

  // Power from the real operating point, then the rail and the sensors. With
  // per-core rails each core runs at its regulator's output, and the rail's
  // droop reaches the core through it.
  std::vector<double> current(n);
  for (int c = 0; c < n; ++c) {
    cores[c].tick(core_code(c) * 0.005, clocks[c].present * 100e6);
    current[c] = cores[c].current;
  }
  rail.tick(current);
  for (int c = 0; c < n; ++c) {
    double supply = core_code(c) * 5.0;
    sensors[c].tick(this->rail.core_mv(c, supply), supply, rng);
  }

  // Thermal codes and snapshots
  for (int c = 0; c < n; ++c) {
    thermals[c].tick(cores[c].temperature, cycle, rng);
    snaps[c].tick(view.snap_req[c] && !view.in_reset, view.snap_ready[c], cores[c].activity, rng);
  }

  drive.rail_ack = regulator.ack;
  drive.ratio_ack.resize(n);
  drive.core_vack.assign(n, false);
  if (core_rails) {
    for (int c = 0; c < n; ++c) drive.core_vack[c] = core_regs[c].ack;
  }
  drive.droop_code.resize(n);
  drive.temp_code.resize(n);
  drive.temp_valid.resize(n);
  drive.snap_valid.resize(n);
  drive.snap_count.resize(n);
  drive.snap_last.resize(n);
  for (int c = 0; c < n; ++c) {
    drive.ratio_ack[c]  = clocks[c].ack;
    drive.droop_code[c] = sensors[c].code;
    drive.temp_code[c]  = thermals[c].code;
    drive.temp_valid[c] = thermals[c].valid;
    drive.snap_valid[c] = snaps[c].valid;
    drive.snap_count[c] = snaps[c].valid ? snaps[c].count : 0;
    drive.snap_last[c]  = snaps[c].valid && snaps[c].last;
  }
}
