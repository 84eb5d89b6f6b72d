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

// RMS delay spread of the exponential profile with a decay constant, cut at max_delay
inline double exponential_rms(double decay, int max_delay) {
  const int count = std::min(max_delay, int(std::ceil(decay * 5.0))) + 1;
  double total = 0.0, first = 0.0, second = 0.0;
  for (int i = 0; i < count; ++i) {
    const double power = decay > 0.0 ? std::exp(-double(i) / decay) : (i == 0 ? 1.0 : 0.0);
    total += power;
    first += power * i;
    second += power * i * i;
  }
  return std::sqrt(std::max(0.0, second / total - (first / total) * (first / total)));
}

// Decay constant whose profile, cut at max_delay, has exactly the given RMS delay spread
inline double exponential_decay(double rms, int max_delay) {
  double low = 0.0, high = 64.0 * max_delay;
  for (int i = 0; i < 60; ++i) {
    const double mid = 0.5 * (low + high);
    (exponential_rms(mid, max_delay) < rms ? low : high) = mid;
  }
  return 0.5 * (low + high);
}

// First-data-window starts that a channel allows, in samples from the first path's data symbol start
// The window may start no later than the first path whose magnitude reaches edge_fraction of the strongest path's,
// and no earlier than the first path's cyclic prefix begins.
struct WindowRange {
  double earliest = 0.0;
  double latest = 0.0;
  int first_path = 0;  // delay of the first non-zero tap
  int edge_path = 0;   // delay of the first tap that reaches the edge fraction
};

inline WindowRange window_range(const std::vector<cplx>& taps, double edge_fraction, int cp) {
  double strongest = 0.0;
  for (const cplx& tap : taps) strongest = std::max(strongest, std::abs(tap));
  WindowRange range;
  range.first_path = -1;
  for (int i = 0; i < int(taps.size()); ++i) {
    if (range.first_path < 0 && std::abs(taps[i]) > 0.0) range.first_path = i;
    if (std::abs(taps[i]) >= edge_fraction * strongest) {
      range.edge_path = i;
      break;
    }
  }
  range.earliest = double(range.first_path - cp);
  range.latest = double(range.edge_path);
  return range;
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
  std::vector<std::vector<cplx>> burst_taps;  // taps of each rendered burst, in burst order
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
    rx.burst_taps.push_back(taps);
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

// Add one packet through its taps at its own carrier and sampling offset, without noise, into a stream
// The carrier phase runs from sample 0 of the stream.
inline void add_packet(std::vector<cplx>& stream, const std::vector<cplx>& wave, double start, const ChannelConfig& base,
                       const std::vector<cplx>& taps, double carrier_hz, double ppm, uint64_t seed) {
  const int offset = std::max(0, int(std::floor(start)) - 64);
  const int length = std::min(int(stream.size()) - offset, int(wave.size() + taps.size()) + 256);
  std::vector<cplx> faded(wave.size() + taps.size(), 0.0);
  for (size_t i = 0; i < wave.size(); ++i)
    for (size_t t = 0; t < taps.size(); ++t) faded[i + t] += wave[i] * taps[t];
  ChannelConfig config = base;
  config.snr_db = 400.0;
  config.carrier_hz = carrier_hz;
  config.sample_ppm = ppm;
  config.profile = 0;
  config.dc = 0.0;
  const Received burst = render_stream({{&faded, start - offset}}, length, config, seed);
  const cplx turn = std::polar(1.0, std::fmod(2.0 * M_PI * carrier_hz / SampleRate * offset, 2.0 * M_PI));
  for (int i = 0; i < length; ++i) stream[offset + i] += burst.samples[i] * turn;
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
