// Test air interface
#pragma once

#include <algorithm>
#include <cstdint>
#include <random>
#include <vector>

#include "fft.h"

enum ToneKind { KindNull = 0, KindData = 1, KindPilot = 2 };

// Unit values coded as in the tone table: +1, +j, -1, -j
inline cplx unit_value(int code) {
  static const cplx values[4] = {{1, 0}, {0, 1}, {-1, 0}, {0, -1}};
  return values[code & 3];
}

struct Tap {
  int re;
  int im;
};

inline int bin_to_tone(int bin, int n) { return bin < n / 2 ? bin : bin - n; }
inline int tone_to_bin(int tone, int n) { return tone >= 0 ? tone : tone + n; }

struct AirInterface {
  int n = 0;
  int log2n = 0;
  int cp = 0;
  int guard = 0;
  int lag = 64;
  int periods = 16;
  int used_half = 0;
  int sp_tap_count = 64;
  int lts_tap_count = 64;

  std::vector<int> kind;
  std::vector<int> train;
  std::vector<int> train_value;
  std::vector<int> pilot_value;
  std::vector<int> pilot_bins;
  std::vector<int> data_bins;
  std::vector<int> used_bins;

  std::vector<cplx> sp_period;
  std::vector<cplx> lts;
  std::vector<Tap> sp_taps;
  std::vector<Tap> lts_taps;

  int tone_entry(int bin) const {
    return (pilot_value[bin] << 5) | (train_value[bin] << 3) | (train[bin] << 2) | kind[bin];
  }
  int sp_length() const { return lag * periods; }
  int training_length() const { return guard + 2 * n; }
  int symbol_length() const { return n + cp; }
};

// Quantize a waveform to the 4-bit tap format, full scale on the largest component
inline std::vector<Tap> quantize_taps(const std::vector<cplx>& wave, int count) {
  double peak = 0.0;
  for (int i = 0; i < count; ++i)
    peak = std::max({peak, std::abs(wave[i].real()), std::abs(wave[i].imag())});
  std::vector<Tap> taps(count);
  for (int i = 0; i < count; ++i) {
    auto q = [&](double v) { return std::clamp(int(std::lround(v * 7.0 / peak)), -8, 7); };
    taps[i] = {q(wave[i].real()), q(wave[i].imag())};
  }
  return taps;
}

// Scale a spectrum to unit rms in time
inline std::vector<cplx> unit_rms_time(const std::vector<cplx>& spectrum) {
  std::vector<cplx> wave = ifft(spectrum);
  double power = 0.0;
  for (const cplx& v : wave) power += std::norm(v);
  const double scale = 1.0 / std::sqrt(power / double(wave.size()));
  for (cplx& v : wave) v *= scale;
  return wave;
}

// Build the air interface for one FFT size
inline AirInterface make_air_interface(int n, int cp, int guard, uint64_t seed, int preamble_period = 64) {
  AirInterface air;
  air.n = n;
  air.lag = preamble_period;
  air.cp = cp;
  air.guard = guard;
  while ((1 << air.log2n) < n) ++air.log2n;
  air.used_half = (n * 2) / 5;
  air.sp_tap_count = std::min(64, air.lag);
  air.lts_tap_count = std::min(64, n / 4);
  std::mt19937_64 rng(seed);
  std::uniform_int_distribution<int> quarter(0, 3);

  // Tone map: nulls at DC and band edges, comb pilots every 8th tone
  air.kind.assign(n, KindNull);
  air.train.assign(n, 0);
  air.train_value.assign(n, 0);
  air.pilot_value.assign(n, 0);
  for (int tone = -n / 2; tone < n / 2; ++tone) {
    const int bin = tone_to_bin(tone, n);
    if (tone == 0 || std::abs(tone) > air.used_half) continue;
    const bool pilot = ((tone % 8) + 8) % 8 == 4;
    air.kind[bin] = pilot ? KindPilot : KindData;
    air.train[bin] = 1;
    if (pilot) air.pilot_value[bin] = quarter(rng);
  }
  for (int tone = -n / 2; tone < n / 2; ++tone) {
    const int bin = tone_to_bin(tone, n);
    if (air.kind[bin] == KindPilot) air.pilot_bins.push_back(bin);
    if (air.kind[bin] == KindData) air.data_bins.push_back(bin);
    if (air.kind[bin] != KindNull) air.used_bins.push_back(bin);
  }

  // Short preamble period from random unit tones of a lag-point transform
  std::vector<cplx> sp_spectrum(air.lag, 0.0);
  for (int tone = -air.lag / 2 + 4; tone < air.lag / 2 - 3; ++tone) {
    if (tone != 0) sp_spectrum[tone_to_bin(tone, air.lag)] = unit_value(quarter(rng));
  }
  air.sp_period = unit_rms_time(sp_spectrum);

  // Long training symbol with the lowest head sidelobes of 40 draws
  double best = 1e300;
  std::vector<int> best_values;
  for (int draw = 0; draw < 40; ++draw) {
    std::vector<cplx> spectrum(n, 0.0);
    std::vector<int> values(n, 0);
    for (int bin : air.used_bins) {
      values[bin] = quarter(rng);
      spectrum[bin] = unit_value(values[bin]);
    }
    const std::vector<cplx> wave = unit_rms_time(spectrum);
    const std::vector<Tap> taps = quantize_taps(wave, air.lts_tap_count);
    double peak = 0.0, sidelobe = 0.0;
    for (int lag = -air.guard; lag <= air.guard; ++lag) {
      cplx sum = 0.0;
      for (int i = 0; i < air.lts_tap_count; ++i)
        sum += wave[(i + lag + n) % n] * std::conj(cplx(taps[i].re, taps[i].im));
      if (lag == 0) peak = std::abs(sum);
      else sidelobe = std::max(sidelobe, std::abs(sum));
    }
    if (sidelobe / peak < best) {
      best = sidelobe / peak;
      best_values = values;
    }
  }
  for (int bin : air.used_bins) air.train_value[bin] = best_values[bin];
  std::vector<cplx> lts_spectrum(n, 0.0);
  for (int bin : air.used_bins) lts_spectrum[bin] = unit_value(air.train_value[bin]);
  air.lts = unit_rms_time(lts_spectrum);

  air.sp_taps = quantize_taps(air.sp_period, air.sp_tap_count);
  air.lts_taps = quantize_taps(air.lts, air.lts_tap_count);
  return air;
}

// One transmitted packet at unit rms
struct TxPacket {
  std::vector<cplx> wave;
  std::vector<std::vector<cplx>> data;  // per symbol, per data bin in output order
  int lts1_start = 0;
  int data_start = 0;
};

inline TxPacket make_packet(const AirInterface& air, int symbols, uint64_t seed) {
  std::mt19937_64 rng(seed);
  std::uniform_int_distribution<int> bit(0, 1);
  TxPacket packet;
  const double qpsk = std::sqrt(0.5);
  const double scale = 1.0 / std::sqrt(double(air.used_bins.size()));

  // Short preamble
  for (int period = 0; period < air.periods; ++period)
    packet.wave.insert(packet.wave.end(), air.sp_period.begin(), air.sp_period.end());

  // Guard and two long training symbols
  for (int i = air.n - air.guard; i < air.n; ++i) packet.wave.push_back(air.lts[i]);
  packet.lts1_start = int(packet.wave.size());
  for (int copy = 0; copy < 2; ++copy)
    for (int i = 0; i < air.n; ++i) packet.wave.push_back(air.lts[i]);
  packet.data_start = int(packet.wave.size());

  // Data symbols
  for (int symbol = 0; symbol < symbols; ++symbol) {
    std::vector<cplx> spectrum(air.n, 0.0);
    std::vector<cplx> sent;
    for (int bin : air.data_bins) {
      const cplx value(bit(rng) ? qpsk : -qpsk, bit(rng) ? qpsk : -qpsk);
      spectrum[bin] = value;
      sent.push_back(value);
    }
    for (int bin : air.pilot_bins) spectrum[bin] = unit_value(air.pilot_value[bin]);
    std::vector<cplx> wave = ifft(spectrum);
    for (cplx& v : wave) v *= scale;
    for (int i = air.n - air.cp; i < air.n; ++i) packet.wave.push_back(wave[i]);
    packet.wave.insert(packet.wave.end(), wave.begin(), wave.end());
    packet.data.push_back(sent);
  }
  return packet;
}
