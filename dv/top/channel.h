// Seeded channel generator
#pragma once

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <random>
#include <vector>

#include "fft.h"

struct ChannelConfig {
  double snr_db = 20.0;
  double carrier_hz = 0.0;
  double sample_ppm = 0.0;
  double amplitude = 2000.0;
  int profile = 0;  // 0 AWGN, otherwise exponential multipath
  double delay_spread = 0.0;
  int max_delay = 0;
  cplx dc = 0.0;
};

constexpr double SampleRate = 10.0e6;

// Exponential power-delay profile with random complex taps, unit energy
inline std::vector<cplx> multipath_taps(double rms_spread, int max_delay, std::mt19937_64& rng) {
  std::normal_distribution<double> normal(0.0, std::sqrt(0.5));
  const int count = std::min(max_delay, int(std::ceil(rms_spread * 5.0))) + 1;
  std::vector<cplx> taps(count);
  double energy = 0.0;
  for (int i = 0; i < count; ++i) {
    const double power = rms_spread > 0.0 ? std::exp(-double(i) / rms_spread) : (i == 0 ? 1.0 : 0.0);
    taps[i] = cplx(normal(rng), normal(rng)) * std::sqrt(power);
    energy += std::norm(taps[i]);
  }
  for (cplx& tap : taps) tap /= std::sqrt(energy);
  return taps;
}

// Windowed-sinc value of a unit-rate signal at fractional time t
inline cplx interpolate(const std::vector<cplx>& wave, double t) {
  constexpr int HalfSpan = 24;
  const int centre = int(std::floor(t));
  cplx sum = 0.0;
  for (int k = centre - HalfSpan + 1; k <= centre + HalfSpan; ++k) {
    if (k < 0 || k >= int(wave.size())) continue;
    const double x = t - double(k);
    const double sinc = std::abs(x) < 1e-12 ? 1.0 : std::sin(M_PI * x) / (M_PI * x);
    const double window = 0.42 + 0.5 * std::cos(M_PI * x / HalfSpan) + 0.08 * std::cos(2.0 * M_PI * x / HalfSpan);
    sum += wave[k] * sinc * window;
  }
  return sum;
}

// Received stream for a transmitted unit-rms waveform placed at a fractional start
struct Received {
  std::vector<cplx> samples;  // before the front end, in LSB
  double noise_variance = 0.0;
  std::vector<cplx> taps;
};

// Render a sequence of bursts into one stream of the given length
struct Burst {
  const std::vector<cplx>* wave;
  double start;                             // received-sample time of transmitted sample 0
  const std::vector<cplx>* taps = nullptr;  // the stream's multipath taps when null
};

inline Received render_stream(const std::vector<Burst>& bursts, int length, const ChannelConfig& config,
                              uint64_t seed) {
  std::mt19937_64 rng(seed);
  Received rx;
  rx.samples.assign(length, 0.0);
  rx.taps = config.profile == 0 ? std::vector<cplx>{1.0} : multipath_taps(config.delay_spread, config.max_delay, rng);

  // Place each burst through the multipath taps at the drifted sampling instants
  const double ratio = 1.0 + config.sample_ppm * 1e-6;
  for (const Burst& burst : bursts) {
    const std::vector<cplx>& taps = burst.taps ? *burst.taps : rx.taps;
    std::vector<cplx> faded(burst.wave->size() + taps.size(), 0.0);
    for (size_t i = 0; i < burst.wave->size(); ++i)
      for (size_t t = 0; t < taps.size(); ++t) faded[i + t] += (*burst.wave)[i] * taps[t];
    const int first = std::max(0, int(std::floor(burst.start)) - 30);
    const int last = std::min(length, int(std::ceil(burst.start + double(faded.size()) / ratio)) + 30);
    for (int n = first; n < last; ++n) {
      const double t = (double(n) - burst.start) * ratio;
      if (t < -30.0 || t > double(faded.size()) + 30.0) continue;
      rx.samples[n] += interpolate(faded, t) * config.amplitude;
    }
  }

  // Carrier offset, DC and noise
  rx.noise_variance = config.amplitude * config.amplitude * std::pow(10.0, -config.snr_db / 10.0);
  std::normal_distribution<double> normal(0.0, std::sqrt(rx.noise_variance / 2.0));
  const double step = 2.0 * M_PI * config.carrier_hz / SampleRate;
  for (int n = 0; n < length; ++n) {
    const double phase = std::fmod(step * double(n), 2.0 * M_PI);
    rx.samples[n] = rx.samples[n] * cplx(std::cos(phase), std::sin(phase)) + config.dc + cplx(normal(rng), normal(rng));
  }
  return rx;
}

// RF front end: gain in dB, rounding and clipping to 16 bits
struct FrontEnd {
  int gain_db = 0;
  int saturated = 0;

  void step(int db) { gain_db += db; }

  uint32_t sample(const cplx& value) {
    const double gain = std::pow(10.0, double(gain_db) / 20.0);
    auto quantize = [&](double v) {
      long q = std::lround(v * gain);
      if (q > 32767 || q < -32768) ++saturated;
      return uint32_t(uint16_t(int16_t(std::clamp(q, -32768L, 32767L))));
    };
    return quantize(value.real()) | (quantize(value.imag()) << 16);
  }
};
