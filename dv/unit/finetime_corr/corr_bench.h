// Fine-timing correlator bench parts
#pragma once

#include <algorithm>
#include <array>
#include <cmath>
#include <complex>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vmgo_finetime_corr.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace corr_bench {

constexpr int NumTaps = 64;
constexpr int LineLength = 64;
constexpr int ScaleSamples = 16;
constexpr int ResultLatency = 20;
constexpr int64_t ReducedLimit = 2047;

struct Tap {
  int re = 0;
  int im = 0;
};
using TapTable = std::array<Tap, NumTaps>;

struct Part {
  int64_t re = 0;
  int64_t im = 0;
};

// Result outputs that every bench compares
struct Result {
  uint32_t index = 0;
  bool line = false;
  bool sp_valid = false, lts_valid = false, cand_valid = false;
  uint64_t sp_power = 0, lts_power = 0;
  uint64_t sp_limit = 0;
  int64_t sp_level = 0;
  bool sp_above = false, sp_strong = false;
  bool lts_above = false, lts_strong = false;
  bool cand_above = false;

  bool operator==(const Result&) const = default;
};

inline Result read_result(const Vmgo_finetime_corr& top) {
  Result r;
  r.index = top.res_index;
  r.line = top.res_line;
  r.sp_valid = top.sp_valid;
  r.lts_valid = top.lts_valid;
  r.cand_valid = top.cand_valid;
  r.sp_power = top.sp_power;
  r.sp_limit = top.sp_limit;
  r.sp_level = int64_t(uint64_t(top.sp_level) << 46) >> 46;
  r.lts_power = top.lts_power;
  r.sp_above = top.sp_above;
  r.sp_strong = top.sp_strong;
  r.lts_above = top.lts_above;
  r.lts_strong = top.lts_strong;
  r.cand_above = top.cand_above;
  return r;
}

// Highest set bit, -1 for zero
inline int top_bit(uint64_t value) {
  int top = -1;
  for (int bit = 63; bit >= 0; --bit)
    if (value >> bit & 1) {
      top = bit;
      break;
    }
  return top;
}

// Monotonic code of a magnitude: the value below 2^10, else 1024 per octave above 2^10 plus 10 mantissa bits
inline int64_t code(uint64_t value) {
  if (value < 1024) return int64_t(value);
  const int top = top_bit(value);
  return 1024 * int64_t(top - 9) + int64_t((value >> (top - 10)) & 1023);
}

// Tap count in whole groups of 8
inline int tap_count(int field) { return 8 * std::min(8, std::max(1, field / 8)); }

inline uint64_t tap_energy(const TapTable& taps, int count) {
  uint64_t energy = 0;
  for (int i = 0; i < count; ++i) energy += uint64_t(taps[i].re * taps[i].re + taps[i].im * taps[i].im);
  return energy;
}

// Bit-exact scaling, delay line and correlation sums as specified
class Line {
 public:
  void start(int sp_field, int lts_field) {
    strobes_ = 0;
    scale_energy_ = 0;
    shift_ = 0;
    half_ = false;
    fill_ = 0;
    sp_count_ = tap_count(sp_field);
    lts_count_ = tap_count(lts_field);
  }

  // Take one sample and return false while it is a scale sample, which fixes the shift and stays out of the line.
  // A loud packet (s0 >= 2) is derotated at half scale from here on, so its line shift is s0 - 1.
  bool push(int x_re, int x_im) {
    if (strobes_ < ScaleSamples) {
      scale_energy_ += uint64_t(int64_t(x_re) * x_re + int64_t(x_im) * x_im);
      if (++strobes_ == ScaleSamples) {
        const int first_shift = scale_energy_ < (1ull << 18) ? 0 : std::max(0, (top_bit(scale_energy_) - 18) / 2);
        half_ = first_shift >= 2;
        shift_ = first_shift - (half_ ? 1 : 0);
      }
      return false;
    }

    // Reduce and shift into the line
    for (int j = 0; j < LineLength - 1; ++j) line_[j] = line_[j + 1];
    line_[LineLength - 1] = {reduce(x_re), reduce(x_im)};
    fill_ = std::min(fill_ + 1, LineLength);
    return true;
  }

  int shift() const { return shift_; }
  bool half() const { return half_; }
  bool scaled() const { return strobes_ == ScaleSamples; }
  int fill() const { return fill_; }
  int sp_count() const { return sp_count_; }
  int lts_count() const { return lts_count_; }

  // Sum of |v|^2 over the positions that meet the taps and hold line samples of this packet
  uint64_t window_energy(int count) const {
    uint64_t energy = 0;
    for (int j = LineLength - std::min(fill_, count); j < LineLength; ++j)
      energy += uint64_t(line_[j].re * line_[j].re + line_[j].im * line_[j].im);
    return energy;
  }

  Part correlate(const TapTable& taps, int count) const {
    Part c;
    for (int i = 0; i < count; ++i) {
      const Part& v = line_[LineLength - count + i];
      c.re += v.re * taps[i].re + v.im * taps[i].im;
      c.im += v.im * taps[i].re - v.re * taps[i].im;
    }
    return c;
  }

  static uint64_t power(const Part& c) { return uint64_t(c.re * c.re) + uint64_t(c.im * c.im); }

  // T = floor(TE * P / 2^16)
  static uint64_t limit(uint64_t product, uint64_t energy) {
    return uint64_t(((unsigned __int128)product * energy) >> 16);
  }

 private:
  int strobes_ = 0;
  uint64_t scale_energy_ = 0;
  int shift_ = 0;
  bool half_ = false;
  int fill_ = 0;
  int sp_count_ = 64, lts_count_ = 64;
  std::array<Part, LineLength> line_{};

  int64_t reduce(int x) const {
    const int64_t rounded = shift_ == 0 ? int64_t(x) : (int64_t(x) + (int64_t(1) << (shift_ - 1))) >> shift_;
    return std::clamp<int64_t>(rounded, -ReducedLimit, ReducedLimit);
  }
};

// Packed tap table of 64 tap_t entries, imaginary part in the upper nibble
template <std::size_t Words>
void set_taps(VlWide<Words>& port, const TapTable& taps) {
  for (std::size_t w = 0; w < Words; ++w) port[w] = 0;
  for (int i = 0; i < NumTaps; ++i) {
    const uint32_t byte = uint32_t(taps[i].re & 0xF) | uint32_t(taps[i].im & 0xF) << 4;
    port[(8 * i) / 32] |= byte << ((8 * i) % 32);
  }
}

// Periodic complex signal of unit rms with random tones of a period-point grid
inline std::vector<std::complex<double>> periodic_wave(int period, std::mt19937_64& rng) {
  std::uniform_real_distribution<double> phase(0.0, 2.0 * M_PI);
  std::vector<std::complex<double>> wave(period, 0.0);
  const int tones = period * 7 / 16;
  for (int t = -tones; t <= tones; ++t) {
    if (t == 0) continue;
    const double p = phase(rng);
    for (int k = 0; k < period; ++k) wave[k] += std::polar(1.0, p + 2.0 * M_PI * t * k / period);
  }
  double energy = 0.0;
  for (const auto& v : wave) energy += std::norm(v);
  for (auto& v : wave) v /= std::sqrt(energy / period);
  return wave;
}

// Taps from the first 64 samples of a wave, repeated when the wave is shorter, scaled to the 4-bit range
inline TapTable quantize(const std::vector<std::complex<double>>& wave) {
  auto at = [&](int i) { return wave[size_t(i) % wave.size()]; };
  double peak = 0.0;
  for (int i = 0; i < NumTaps; ++i) peak = std::max({peak, std::abs(at(i).real()), std::abs(at(i).imag())});
  TapTable taps;
  for (int i = 0; i < NumTaps; ++i) {
    taps[i].re = std::clamp(int(std::lround(at(i).real() * 7.0 / peak)), -8, 7);
    taps[i].im = std::clamp(int(std::lround(at(i).imag() * 7.0 / peak)), -8, 7);
  }
  return taps;
}

// Clock, reset, watchdog and result check around the correlator
template <typename R>
class Harness {
 public:
  Harness(VerilatedContext* context, const char* name, uint64_t watchdog_cycles, std::string (*describe)(const R&))
      : top_(new Vmgo_finetime_corr{context}), name_(name), watchdog_cycles_(watchdog_cycles), describe_(describe) {}

  virtual ~Harness() {
    top_->final();
#if VM_COVERAGE
    top_->contextp()->coveragep()->write();
#endif
  }

  int errors = 0;
  uint64_t compared = 0;

  void check(bool ok, const std::string& what) {
    if (ok) return;
    if (++errors <= 20) std::printf("  error at cycle %llu: %s\n", (unsigned long long)cycle_, what.c_str());
  }

  // Drive the inputs for the next edge, then compare what the edge produced
  void tick() {
    if (!tested_.empty() && tested_.front().cycle == cycle_) {
      top_->sp_tested = tested_.front().sp;
      top_->lts_tested = tested_.front().lts;
      tested_.pop_front();
    }
    top_->clk = 0;
    top_->eval();
    observe();
    top_->clk = 1;
    top_->eval();
    if (++cycle_ > watchdog_cycles_) {
      std::printf("FAIL %s: watchdog after %llu cycles\n", name_, (unsigned long long)cycle_);
      std::exit(1);
    }
    top_->start = 0;
    top_->sample_valid = 0;
    top_->cand_load = 0;
  }

  void idle(int cycles) {
    for (int i = 0; i < cycles; ++i) tick();
  }

 protected:
  std::unique_ptr<Vmgo_finetime_corr> top_;
  uint64_t cycle_ = 0;

  // Outputs as they stand in this cycle
  virtual R seen() const = 0;

  // Count an expected result once it has been compared
  virtual void accept(const R& want) = 0;

  // Quiet inputs and four cycles of reset, called from the bench constructor once seen and accept can run
  void reset() {
    top_->clk = 0;
    top_->rst_n = 1;
    top_->start = 0;
    top_->sample_valid = 0;
    top_->sample = 0;
    top_->a_cand = 0;
    top_->b_cand = 0;
    top_->cand_load = 0;
    top_->cand_energy = 0;
    top_->sp_tested = 1;
    top_->lts_tested = 1;
    top_->eval();
    top_->rst_n = 0;
    top_->eval();
    for (int i = 0; i < 4; ++i) tick();
    top_->rst_n = 1;
    tick();
  }

  // Drop the results in flight at a start
  void restart() {
    pending_.clear();
    held_ = false;
  }

  // Set the test masks of the result of a sample driven in this cycle, a few cycles before its output stage
  void schedule_tested(bool sp, bool lts) { tested_.push_back({cycle_ + ResultLatency - 4, sp, lts}); }

  // Drive one sample strobe and expect its result after the latency
  void drive_sample(uint32_t index, int re, int im, bool a_cand, bool b_cand, const R& want) {
    top_->sample_valid = 1;
    top_->sample = uint64_t(index & 0xFFFFF) << 32 | uint64_t(uint16_t(int16_t(im))) << 16 | uint16_t(int16_t(re));
    top_->a_cand = a_cand;
    top_->b_cand = b_cand;
    pending_.push_back({cycle_ + ResultLatency, want});
  }

 private:
  struct Expected {
    uint64_t cycle;
    R result;
  };

  const char* name_;
  uint64_t watchdog_cycles_;
  std::string (*describe_)(const R&);
  std::deque<Expected> pending_;
  struct Tested {
    uint64_t cycle;
    bool sp, lts;
  };
  std::deque<Tested> tested_;
  bool held_ = false;
  R last_{};

  // Compare the outputs before the edge with the reference
  void observe() {
    const R now = seen();
    if (!top_->res_valid) {
      if (!pending_.empty() && pending_.front().cycle == cycle_)
        check(false, "no result for sample " + std::to_string(pending_.front().result.index) + ", expected " +
                         std::to_string(ResultLatency) + " cycles after its strobe");
      if (held_) check(now == last_, "outputs changed between results: " + describe_(now));
      return;
    }
    if (pending_.empty() || pending_.front().cycle != cycle_) {
      check(false, "result without a sample " + std::to_string(ResultLatency) + " cycles before: " + describe_(now));
      return;
    }
    const R want = pending_.front().result;
    pending_.pop_front();
    ++compared;
    check(now == want, "result mismatch\n    seen     " + describe_(now) + "\n    expected " + describe_(want));
    accept(want);
    held_ = true;
    last_ = now;
  }
};

}  // namespace corr_bench
