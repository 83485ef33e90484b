// Fixed-point and floating-point arithmetic policies for the reference model
#pragma once
#include <cmath>
#include <cstdint>

namespace dvk {

inline int64_t floor_shift(int64_t x, int s) { return s >= 0 ? (x >> s) : (x << -s); }
inline int64_t clamp(int64_t x, int64_t low, int64_t high) { return x < low ? low : (x > high ? high : x); }
inline int64_t sat_signed(int64_t x, int w) { return clamp(x, -(int64_t(1) << (w - 1)), (int64_t(1) << (w - 1)) - 1); }
inline int64_t sat_unsigned(int64_t x, int w) { return clamp(x, 0, (int64_t(1) << w) - 1); }
inline int floor_log2(uint64_t x) { int e = -1; while (x) { x >>= 1; ++e; } return e; }

// Bit-exact: every shift floors, every rnd_sat rounds half up and saturates.
struct Fixed {
  using V = int64_t;
  static constexpr bool exact = true;
  static V asr(V x, int s) { return floor_shift(x, s); }
  static V rnd_sat(V x, int s, int w) { return sat_signed(floor_shift(x + (s > 0 ? (V(1) << (s - 1)) : 0), s), w); }
  static V sat(V x, int w) { return sat_signed(x, w); }
  static V usat(V x, int w) { return sat_unsigned(x, w); }
  static V lim(V x, V low, V high) { return clamp(x, low, high); }
  static V from(int64_t x) { return x; }
  static double real(V x) { return double(x); }
};

// Same algorithms without rounding: shifts scale exactly, saturation limits stay
// so that overload behaves alike in both builds.
struct Float {
  using V = double;
  static constexpr bool exact = false;
  static V asr(V x, int s) { return std::ldexp(x, -s); }
  static V rnd_sat(V x, int s, int w) { return sat(std::ldexp(x, -s), w); }
  static V sat(V x, int w) {
    double top = std::ldexp(1.0, w - 1);
    return x < -top ? -top : (x > top - 1 ? top - 1 : x);
  }
  static V usat(V x, int w) {
    double top = std::ldexp(1.0, w);
    return x < 0 ? 0 : (x > top - 1 ? top - 1 : x);
  }
  static V lim(V x, V low, V high) { return x < low ? low : (x > high ? high : x); }
  static V from(int64_t x) { return double(x); }
  static double real(V x) { return x; }
};

}  // namespace dvk
