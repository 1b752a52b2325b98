// ============================================================================
// func_eval_model.h : table and interpolation model of the evaluator
// ============================================================================
#pragma once

#include <array>
#include <cstdint>
#include <vector>

// Widths of one evaluator function
struct FuncEvalShape {
  int      segment_bits;     // N
  int      guard_bits;       // intercept bits below the result LSB
  int      slope_fraction;   // slope fraction bits
  bool     descending;       // interpolated from the last argument down
  uint32_t rounding;         // offset plus half an LSB, 2^-25 units
  uint32_t intercept_offset; // in guard-grid units
};

// Faithfulness figures of one function over every argument
struct FuncEvalCheck {
  uint32_t checked      = 0;
  uint32_t not_faithful = 0;
  uint32_t next_nearest = 0;
  double   max_error    = 0.0;  // ulp of the result
  uint32_t first_bad    = 0;    // argument of the first unfaithful result
};

class FuncEvalModel {
 public:
  enum Function { kExp2 = 0, kRecip = 1 };
  static constexpr int      kArgBits    = 16;
  static constexpr int      kTreeFrac   = 25;  // tree LSB is 2^-25
  static constexpr uint32_t kArgCount   = 1u << kArgBits;
  static constexpr uint32_t kExp2Min    = 0x10000;
  static constexpr uint32_t kExp2Max    = 0x1FFFF;
  static constexpr uint32_t kRecipMin   = 0x8000;
  static constexpr uint32_t kRecipMax   = 0x10000;

  FuncEvalModel();

  // Result of the modelled datapath, 17 bits in 1.16
  uint32_t eval(Function function, uint16_t arg) const;

  // The two multiples of 2^-16 that bracket the exact value, equal when
  // the value is representable
  static uint32_t exact_floor(Function function, uint16_t arg);
  static uint32_t exact_ceil(Function function, uint16_t arg);
  static double   exact(Function function, uint16_t arg);  // in result LSBs

  // Every argument of one function against double precision
  FuncEvalCheck check(Function function) const;

  static const FuncEvalShape& shape(Function function);

 private:
  struct Entry {
    uint32_t intercept;  // stored offset from the function constant
    uint32_t slope;
  };
  void build(Function function);

  std::array<std::vector<Entry>, 2> tables_;
};
