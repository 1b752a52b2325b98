// ============================================================================
// func_eval_model.cpp : table and interpolation model of the evaluator
// ============================================================================
#include "func_eval_model.h"

#include <algorithm>
#include <cmath>

namespace {

// ============================================================================
// Widths
// ============================================================================
//                         N  guard slope descending rounding    offset
const FuncEvalShape kExp2Shape  = {7, 2, 9, false, 0x1FFFF00u, (1u << 18) - 4u};
const FuncEvalShape kRecipShape = {8, 1, 8, true,  0x1000100u, 1u << 16};

// Function value at an argument, as a real number
long double real_value(FuncEvalModel::Function function, long double x_arg) {
  if (function == FuncEvalModel::kExp2) return std::exp2(x_arg / 65536.0L);
  return 1.0L / (1.0L + x_arg / 65536.0L);
}

}  // namespace

// ============================================================================
// Tables
// ============================================================================
FuncEvalModel::FuncEvalModel() {
  build(kExp2);
  build(kRecip);
}

const FuncEvalShape& FuncEvalModel::shape(Function function) {
  return function == kExp2 ? kExp2Shape : kRecipShape;
}

void FuncEvalModel::build(Function function) {
  const FuncEvalShape& form     = shape(function);
  const int            low_bits = kArgBits - form.segment_bits;
  const uint32_t       span     = 1u << low_bits;
  const int            segments = 1 << form.segment_bits;
  std::vector<Entry>&  table    = tables_[function];
  table.assign(segments, Entry{0, 0});

  for (int k = 0; k < segments; ++k) {
    // Secant slope over the segment, rounded first
    long double start  = real_value(function, static_cast<long double>(k) * span);
    long double end    = real_value(function, static_cast<long double>(k + 1) * span);
    long double secant = std::fabs(end - start) * segments;
    long double scaled = std::nearbyint(secant * std::ldexp(1.0L, form.slope_fraction));
    uint32_t    slope  = static_cast<uint32_t>(scaled);

    // Centred intercept from the residual over every argument
    long double lowest  = 0.0L;
    long double highest = 0.0L;
    for (uint32_t low = 0; low < span; ++low) {
      uint32_t    multiplier = form.descending ? (span - 1 - low) : low;
      long double line = std::ldexp(static_cast<long double>(slope) * multiplier,
                                    -(form.slope_fraction + kArgBits));
      long double residual = real_value(function, static_cast<long double>(k) * span + low) - line;
      if (low == 0 || residual < lowest) lowest = residual;
      if (low == 0 || residual > highest) highest = residual;
    }
    int         grid      = kArgBits + form.guard_bits;
    long double middle    = (lowest + highest) / 2.0L;
    long double intercept = std::nearbyint(std::ldexp(middle, grid));
    table[k].intercept    = static_cast<uint32_t>(static_cast<int64_t>(intercept) - form.intercept_offset);
    table[k].slope        = slope;
  }
}

// ============================================================================
// Datapath
// ============================================================================
uint32_t FuncEvalModel::eval(Function function, uint16_t arg) const {
  const FuncEvalShape& form     = shape(function);
  const int            low_bits = kArgBits - form.segment_bits;
  const uint32_t       span     = 1u << low_bits;
  const Entry&         entry    = tables_[function][arg >> low_bits];
  uint32_t             low      = arg & (span - 1);
  uint32_t             multiplier = form.descending ? (~low & (span - 1)) : low;

  // Intercept, partial products and rounding constant on the 2^-25 grid
  uint64_t intercept = static_cast<uint64_t>(entry.intercept)
                       << (kTreeFrac - kArgBits - form.guard_bits);
  uint64_t product = static_cast<uint64_t>(entry.slope) * multiplier
                     << (kTreeFrac - kArgBits - form.slope_fraction);
  uint64_t sum = intercept + product + form.rounding;
  return static_cast<uint32_t>(sum >> (kTreeFrac - kArgBits));
}

// ============================================================================
// Exact values
// ============================================================================
double FuncEvalModel::exact(Function function, uint16_t arg) {
  return static_cast<double>(real_value(function, arg) * 65536.0L);
}

uint32_t FuncEvalModel::exact_floor(Function function, uint16_t arg) {
  if (function == kRecip) return static_cast<uint32_t>((1ull << 32) / (65536ull + arg));
  if (arg == 0) return 0x10000;
  return static_cast<uint32_t>(std::floor(real_value(function, arg) * 65536.0L));
}

uint32_t FuncEvalModel::exact_ceil(Function function, uint16_t arg) {
  if (function == kRecip) {
    uint64_t divisor = 65536ull + arg;
    return static_cast<uint32_t>(((1ull << 32) + divisor - 1) / divisor);
  }
  if (arg == 0) return 0x10000;
  return exact_floor(function, arg) + 1;
}

// ============================================================================
// Exhaustive check
// ============================================================================
FuncEvalCheck FuncEvalModel::check(Function function) const {
  FuncEvalCheck result;
  for (uint32_t arg = 0; arg < kArgCount; ++arg) {
    uint16_t a      = static_cast<uint16_t>(arg);
    uint32_t value  = eval(function, a);
    double   target = exact(function, a);
    double   error  = std::fabs(static_cast<double>(value) - target);
    bool faithful   = value == exact_floor(function, a) || value == exact_ceil(function, a);
    if (!faithful && result.not_faithful++ == 0) result.first_bad = arg;
    if (faithful && error > 0.5) ++result.next_nearest;
    result.max_error = std::max(result.max_error, error);
    ++result.checked;
  }
  return result;
}
