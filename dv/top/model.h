// Double-precision receiver model
#pragma once

#include <algorithm>
#include <cmath>
#include <vector>

#include "air.h"
#include "fft.h"

struct ModelConfig {
  int window = 32;
  double threshold = 0.5;
  int hold = 8;
  int dc_shift = 8;
  double sp_threshold = 0.35;  // normalized correlation magnitude
  double lts_threshold = 0.35;
  double edge_fraction = 0.5;
  int history_depth = 16;
  int timing_advance = 4;
  int confirm_periods = 4;
  int search_timeout = 4096;
  int power_window = 32;
  int smooth_taps = 0;  // 0 none, 1 three tones, 2 five tones
  double carrier_kp = 0.0, carrier_ki = 0.0;
  double timing_kp = 0.0, timing_ki = 0.0;
  double w3_center = 1.0, w3_side = 0.0;
  double w5_center = 1.0, w5_inner = 0.0, w5_outer = 0.0;
};

struct ModelPacket {
  bool found = false;
  int trigger = -1;
  int unconfirmed = 0;  // triggers skipped before this packet
  int last_sp_peak = -1;
  int lts_peak = -1;
  int edge = -1;
  int window_start = -1;
  double coarse = 0.0;  // turns per sample
  double fine = 0.0;
  double noise = 0.0;  // per derotated sample, LSB^2
  int end = 0;          // last sample used
  double power_low = 0.0;
  double power_high = 0.0;
  std::vector<std::vector<cplx>> tones;
  std::vector<std::vector<double>> reliability;
};

inline double turns(const cplx& value) { return std::arg(value) / (2.0 * M_PI); }

inline cplx rotation(double turn) { return cplx(std::cos(2.0 * M_PI * turn), std::sin(2.0 * M_PI * turn)); }

// Normalized magnitude of a tap correlation ending at sample end
inline double tap_correlation(const std::vector<cplx>& signal, int end, const std::vector<Tap>& taps,
                              double* magnitude = nullptr) {
  const int count = int(taps.size());
  if (end - count + 1 < 0 || end >= int(signal.size())) return 0.0;
  cplx sum = 0.0;
  double energy = 0.0, tap_energy = 0.0;
  for (int i = 0; i < count; ++i) {
    const cplx& sample = signal[end - count + 1 + i];
    const cplx tap(taps[i].re, taps[i].im);
    sum += sample * std::conj(tap);
    energy += std::norm(sample);
    tap_energy += std::norm(tap);
  }
  if (magnitude) *magnitude = std::abs(sum);
  return energy > 0.0 ? std::abs(sum) / std::sqrt(energy * tap_energy) : 0.0;
}

// Find and receive the next packet at or after sample from
inline ModelPacket model_receive(const std::vector<cplx>& input, int from, int symbols, const AirInterface& air,
                                 const ModelConfig& config) {
  ModelPacket packet;
  const int n = air.n;
  const int lag = air.lag;
  const int length = int(input.size());

  // Remove DC as the detector does
  std::vector<cplx> r(length, 0.0);
  cplx dc = 0.0;
  for (int i = 0; i < length; ++i) {
    r[i] = input[i] - dc;
    dc += r[i] / double(1 << config.dc_shift);
  }

  // Detect on the delayed autocorrelation from a starting sample
  auto detect = [&](int origin, double* coarse) {
    int held = 0;
    cplx p_sum = 0.0;
    double r_sum = 0.0;
    for (int i = origin + lag; i < length; ++i) {
      p_sum += r[i] * std::conj(r[i - lag]);
      r_sum += (std::norm(r[i]) + std::norm(r[i - lag])) / 2.0;
      if (i - config.window >= origin + lag) {
        const int old = i - config.window;
        p_sum -= r[old] * std::conj(r[old - lag]);
        r_sum -= (std::norm(r[old]) + std::norm(r[old - lag])) / 2.0;
      }
      if (i < origin + lag + config.window) continue;
      held = std::norm(p_sum) >= config.threshold * r_sum * r_sum ? held + 1 : 0;
      if (held >= config.hold) {
        *coarse = turns(p_sum) / double(lag);
        return i;
      }
    }
    return -1;
  };
  auto derotate = [&](double freq, int origin) {
    std::vector<cplx> out(length, 0.0);
    for (int i = origin; i < length; ++i) out[i] = r[i] * rotation(-freq * double(i - origin));
    return out;
  };

  // Lag-L repetition of the period ending at a sample, means removed so that a DC tail does not repeat
  auto periodic = [&](int end) {
    cplx mean = 0.0, delayed_mean = 0.0;
    for (int i = end - lag + 1; i <= end; ++i) {
      mean += r[i] / double(lag);
      delayed_mean += r[i - lag] / double(lag);
    }
    cplx sum = 0.0;
    double energy = 0.0, delayed = 0.0;
    for (int i = end - lag + 1; i <= end; ++i) {
      sum += (r[i] - mean) * std::conj(r[i - lag] - delayed_mean);
      energy += std::norm(r[i] - mean);
      delayed += std::norm(r[i - lag] - delayed_mean);
    }
    return std::abs(sum) / std::max(std::sqrt(energy * delayed), 1e-30);
  };

  // Confirm by the first short-preamble peak, skipping triggers that find none
  std::vector<cplx> d;
  int last_peak = -1;
  int search = from;
  while (last_peak < 0) {
    double first_coarse = 0.0;
    packet.trigger = detect(search, &first_coarse);
    if (packet.trigger < 0) return packet;
    d = derotate(first_coarse, packet.trigger);
    const int confirm_end = packet.trigger + config.confirm_periods * lag;
    for (int i = packet.trigger + 1; i <= confirm_end && i < length && last_peak < 0; ++i) {
      const double value = tap_correlation(d, i, air.sp_taps);
      if (value < config.sp_threshold || periodic(i) < 0.5) continue;
      bool is_peak = true;
      for (int j = i - lag / 2; j <= i + lag / 2 && is_peak; ++j)
        if (j != i && tap_correlation(d, j, air.sp_taps) > value) is_peak = false;
      if (is_peak) last_peak = i;
    }
    if (last_peak < 0) {
      ++packet.unconfirmed;
      search = confirm_end;
    }
  }
  auto sp_metric = [&](int i) { return tap_correlation(d, i, air.sp_taps); };

  // Follow the peaks one period apart while the last period still repeats the one before
  for (;;) {
    int best = last_peak + lag;
    for (int j = last_peak + lag - 2; j <= last_peak + lag + 2 && j < length; ++j)
      if (sp_metric(j) > sp_metric(best)) best = j;
    if (best >= length || periodic(best) < 0.5) break;
    last_peak = best;
  }
  packet.last_sp_peak = last_peak;

  // Coarse frequency from the correlation accumulated since the trigger
  cplx accumulated = 0.0;
  for (int i = packet.trigger + 1; i <= last_peak; ++i) accumulated += r[i] * std::conj(r[i - lag]);
  packet.coarse = turns(accumulated) / double(lag);
  d = derotate(packet.coarse, packet.trigger);

  // Long-training peak and leading edge
  const int taps = int(air.lts_taps.size());
  int peak = -1;
  double peak_value = 0.0;
  const int search_end = last_peak + std::min(config.search_timeout, air.guard + taps + air.cp);
  for (int i = last_peak + 1; i <= search_end && i < length; ++i) {
    double magnitude = 0.0;
    if (tap_correlation(d, i, air.lts_taps, &magnitude) >= config.lts_threshold && magnitude > peak_value) {
      peak = i;
      peak_value = magnitude;
    }
  }
  if (peak < 0) return packet;
  packet.lts_peak = peak;
  packet.edge = peak;
  for (int i = peak - config.history_depth; i < peak; ++i) {
    double magnitude = 0.0;
    tap_correlation(d, i, air.lts_taps, &magnitude);
    if (magnitude >= config.edge_fraction * peak_value) {
      packet.edge = i;
      break;
    }
  }
  const int s = packet.edge - (taps - 1) - config.timing_advance;
  packet.window_start = s;
  if (s + 2 * n + symbols * air.symbol_length() >= length) return packet;

  // Range of window powers between the trigger and the window decision
  packet.power_low = 1e300;
  for (int first = packet.trigger; first + config.power_window <= s + n; ++first) {
    double sum = 0.0;
    for (int i = first; i < first + config.power_window; ++i) sum += std::norm(r[i]);
    packet.power_low = std::min(packet.power_low, sum / config.power_window);
    packet.power_high = std::max(packet.power_high, sum / config.power_window);
  }

  // Fine frequency and noise from the training pair
  cplx c = 0.0;
  double p1 = 0.0, p2 = 0.0;
  for (int k = 0; k < n; ++k) {
    c += d[s + n + k] * std::conj(d[s + k]);
    p1 += std::norm(d[s + k]);
    p2 += std::norm(d[s + n + k]);
  }
  packet.fine = turns(c) / double(n);
  packet.noise = (p1 + p2 - 2.0 * std::abs(c)) / (2.0 * n);

  // Channel estimate from LTS2
  std::vector<cplx> y(d.begin() + s + n, d.begin() + s + 2 * n);
  fft_in_place(y);
  std::vector<cplx> raw(n, 0.0);
  for (int bin = 0; bin < n; ++bin)
    if (air.train[bin]) raw[bin] = y[bin] * std::conj(unit_value(air.train_value[bin]));
  auto is_train = [&](int tone) { return tone >= -n / 2 && tone < n / 2 && air.train[tone_to_bin(tone, n)]; };
  std::vector<cplx> h(n, 0.0);
  for (int bin = 0; bin < n; ++bin) {
    if (!air.train[bin]) continue;
    const int tone = bin_to_tone(bin, n);
    auto at = [&](int offset) { return raw[tone_to_bin(tone + offset, n)]; };
    const bool three = config.smooth_taps >= 1 && is_train(tone - 1) && is_train(tone + 1);
    const bool five = config.smooth_taps >= 2 && three && is_train(tone - 2) && is_train(tone + 2);
    if (five)
      h[bin] = config.w5_center * at(0) + config.w5_inner * (at(-1) + at(1)) + config.w5_outer * (at(-2) + at(2));
    else if (three)
      h[bin] = config.w3_center * at(0) + config.w3_side * (at(-1) + at(1));
    else
      h[bin] = at(0);
  }
  const double sigma2 = double(n) * packet.noise;

  // Data symbols with pilot tracking and both loops
  const int pilots = int(air.pilot_bins.size());
  const int half = pilots / 2;
  std::vector<int> pilot_tone(pilots);
  for (int i = 0; i < pilots; ++i) pilot_tone[i] = bin_to_tone(air.pilot_bins[i], n);
  double half_distance = 0.0;
  for (int i = 0; i < half; ++i) half_distance += double(pilot_tone[pilots - half + i] - pilot_tone[i]) / half;
  double drift = 0.0, rate = 0.0, track_freq = 0.0, track_phase = 0.0;
  std::vector<int> adjust(symbols + 2, 0);
  std::vector<double> freq_update(symbols + 2, 0.0), phase_update(symbols + 2, 0.0);
  int shift = 0, previous_start = 0;
  for (int m = 0; m < symbols; ++m) {
    if (m >= 2) shift += adjust[m - 2];
    const int w = s + 2 * n + m * air.symbol_length() + air.cp + shift;

    // Loop updates of symbol m-2 take effect at the start of window m
    if (m >= 1) track_phase += track_freq * double(w - previous_start);
    if (m >= 2) {
      track_freq = freq_update[m - 2];
      track_phase += phase_update[m - 2];
    }
    previous_start = w;
    std::vector<cplx> sym(n);
    for (int k = 0; k < n; ++k)
      sym[k] = d[w + k] * rotation(-packet.fine * double(w + k - (s + 2 * n)) - track_phase - track_freq * k);
    fft_in_place(sym);

    // First pass: slope residual from the half sums after the predicted drift
    std::vector<cplx> pilot(pilots);
    cplx lower = 0.0, upper = 0.0;
    for (int i = 0; i < pilots; ++i) {
      const int bin = air.pilot_bins[i];
      pilot[i] = sym[bin] * std::conj(h[bin]) * std::conj(unit_value(air.pilot_value[bin]));
      const cplx rotated = pilot[i] * rotation(drift * pilot_tone[i] / n);
      if (i < half) lower += rotated;
      if (i >= pilots - half) upper += rotated;
    }
    double residual = 0.0;
    if (half > 0 && half_distance > 0.0) {
      double turn = turns(upper) - turns(lower);
      turn -= std::floor(turn + 0.5);
      residual = turn / half_distance;
    }
    const double theta1 = -drift / n + residual;

    // Second pass: common phase after the slope
    cplx common = 0.0;
    for (int i = 0; i < pilots; ++i) common += pilot[i] * rotation(-theta1 * pilot_tone[i]);
    const double theta0 = turns(common);

    // Timing and carrier loops, applied two windows later
    const double error = -residual * n;
    rate += config.timing_ki * error;
    drift += rate + config.timing_kp * error - (m >= 1 ? adjust[m - 1] : 0);
    const double forecast = drift + rate;
    adjust[m] = forecast > 0.5 ? 1 : (forecast < -0.5 ? -1 : 0);
    freq_update[m] = (m >= 1 ? freq_update[m - 1] : 0.0) + config.carrier_ki * theta0 / n;
    phase_update[m] = config.carrier_kp * theta0;

    // Equalize the data tones
    std::vector<cplx> out;
    std::vector<double> rel;
    for (int bin : air.data_bins) {
      const int tone = bin_to_tone(bin, n);
      const double power = std::norm(h[bin]);
      out.push_back(sym[bin] * std::conj(h[bin]) / (power + sigma2) * rotation(-(theta0 + theta1 * tone)));
      rel.push_back(power / sigma2);
    }
    packet.tones.push_back(out);
    packet.reliability.push_back(rel);
  }
  packet.end = s + 2 * n + symbols * air.symbol_length() + shift;
  packet.found = true;
  return packet;
}

// Post-equalization SNR in dB of received against sent tones
inline double snr_db(const std::vector<std::vector<cplx>>& got, const std::vector<std::vector<cplx>>& sent) {
  double signal = 0.0, error = 0.0;
  for (size_t m = 0; m < got.size() && m < sent.size(); ++m)
    for (size_t i = 0; i < got[m].size() && i < sent[m].size(); ++i) {
      signal += std::norm(sent[m][i]);
      error += std::norm(got[m][i] - sent[m][i]);
    }
  return 10.0 * std::log10(signal / std::max(error, 1e-30));
}
