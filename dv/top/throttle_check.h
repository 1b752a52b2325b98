// ============================================================================
// throttle_check.h : droop outputs and throttle arbiter checker
// ============================================================================
#pragma once

#include <array>
#include <climits>
#include <cstdint>
#include <memory>

class Harness;

// Droop trips of one run
struct DroopFigures {
  uint64_t trips      = 0;  // trips seen as a rise of stretch_o
  uint64_t onsets     = 0;  // level onsets, per level
  uint64_t masked     = 0;  // onsets whose response was already on the outputs
  uint64_t busy_trips = 0;  // trips while a handshake was outstanding
  uint64_t apb_trips  = 0;  // trips within three cycles of a droop register write
  int      min        = INT_MAX;
  int      max        = 0;
};

// Throttle arbiter checks of one run, in core-cycles unless named
struct ThrottleFigures {
  uint64_t exact      = 0;  // throttle_o compared with one merged target
  uint64_t bounded    = 0;  // a package source unknown: droop bound and dwell only
  uint64_t overlap2   = 0;  // exact, with two or more sources requesting a level
  uint64_t overlap3   = 0;
  uint64_t overlap4   = 0;
  uint64_t held_back  = 0;  // a lower target waiting for the dwell
  uint64_t falls      = 0;  // a lower target applied after the dwell
  uint64_t reads      = 0;  // THROTTLE_STATUS reads
  uint64_t causes_predicted = 0;  // of them, with one cause predicted
  std::array<uint64_t, 5> cause_cycles{};  // exact cycles by expected cause
  uint64_t cap_changes  = 0;        // cap level changes compared in their exact cycle
  uint64_t cap_open     = 0;        // capping runs with the level before or after unknown
  int      change_first = INT_MAX;  // earliest and latest change, cycles after the boundary
  int      change_last  = 0;
  uint64_t current_updates   = 0;  // current throttle updates, set by finish()
  uint64_t current_predicted = 0;  // of them, predicted by the interval model
  uint64_t cap_runs          = 0;  // capping runs, set by finish()
  uint64_t cap_predicted     = 0;  // of them, with the cap level predicted
};

// Cycles from a control-period boundary b to the start t of its capping run
// in this build, with every CORE_REQ.WEIGHT zero in cycle b + 1 or not
uint64_t cap_run_delay(int cores, bool every_weight_zero);

class ThrottleChecker {
 public:
  explicit ThrottleChecker(Harness& h);
  ~ThrottleChecker();

  // Compares every APB access with the droop model as well, with the records
  // behind the droop registers kept; must be called in cycle 0
  void check_registers();

  // Evaluates every cycle still waiting for a package source, treating what
  // is neither predicted nor read by now as unknown
  void settle();
  // Settles and prints the figures of the run; the harness calls it at the end
  void finish();

  const DroopFigures&    droop() const;
  const ThrottleFigures& throttle() const;
  uint64_t               onsets1(int core) const;
  uint64_t               onsets2(int core) const;
  uint64_t               mismatches() const;

 private:
  struct Impl;
  std::unique_ptr<Impl> impl_;
};
