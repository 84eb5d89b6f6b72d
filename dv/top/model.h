// Double-precision receiver model
#pragma once

#include <algorithm>
#include <cmath>
#include <deque>
#include <vector>

#include "air.h"
#include "fft.h"

// Input samples of one accepted gain step for the detector: the first and last sample that hold the blocker at
// the removed DC, the first sample quantized with the new shift, and the step in dB
struct ModelDetectorStep {
  int first;
  int last;
  int shift_from;
  int step;
};

struct ModelConfig {
  int window = 32;
  double threshold = 0.5;
  int hold = 8;
  int dc_shift = 8;
  int quant_shift = 9;  // DET_CFG.QUANT_SHIFT, the quantizer's shift, whose 8-fold level makes a sample loud
  double rearm = 0.0625;  // DET_THRESH.REARM_THRESHOLD, the metric below which a sample is aperiodic
  bool packet_dc = true;  // remove the packet DC estimate, or leave the input as it is
  bool dc_gain = true;    // AGC_CFG.DC_GAIN, scale the estimate with the accepted gain steps
  std::vector<std::pair<int, int>> gain_steps;  // accepted gain steps: first sample at the new gain, dB
  std::vector<std::pair<int, int>> unsettled;   // first and last input sample from a step's request to its settle
  std::vector<ModelDetectorStep> detector_steps;  // the same steps as the detector's blocker sees them
  int agc_settle = 32;                          // AGC_TIME.SETTLE
  double sp_threshold = 0.35;  // normalized correlation magnitude, the square root of the register's rho^2
  double lts_threshold = 0.35;
  double edge_fraction = 0.5;
  int history_depth = 16;
  int timing_advance = 4;
  int lts_span = 0;    // FT_SPAN.LTS_SPAN, W = 2^min(6, LTS_SPAN) results in the LTS test
  int sp_span = 0;     // FT_SPAN.SP_SPAN, 2^SP_SPAN results in the short-preamble test
  bool track = false;  // FT_SPAN.TRACK
  bool coarse_restart = true;  // let a departing segment restart the coarse sum, or add it as one of the same packet
  int confirm_periods = 4;
  int search_timeout = 4096;
  int power_window = 32;
  int smooth_taps = 0;  // 0 none, 1 three tones, 2 five tones
  double carrier_kp = 0.0, carrier_ki = 0.0;
  double timing_kp = 0.0, timing_ki = 0.0;
  double w3_center = 1.0, w3_side = 0.0;
  double w5_center = 1.0, w5_inner = 0.0, w5_outer = 0.0;
  std::vector<std::pair<int, int>> header_waits;  // first and last input sample of each wait for a header result
};

// Fixed quantities of the fine-timing search
constexpr int ModelScaleSamples = 16;        // samples after the start that fix the scale and skip the line
constexpr int ModelPeakDelay = 16;           // H, results without a larger one that keep an LTS peak
constexpr double ModelReplaceRatio = 2.25;   // |c|^2 ratio by which a later LTS result replaces a kept peak
constexpr int ModelDeadlineMargin = 6;       // the window is decided with the result of sample s + N - 6
constexpr int ModelRefreshDelay = 11;        // R, first sample derotated with a coarse refresh after its peak

// Detection that ended without a window: trigger, the sample whose result ended it, and its largest
// short-preamble rho^2
struct ModelAttempt {
  int trigger;
  int ended;
  bool confirmed;
  double sp_best_rho2;
};

struct ModelPacket {
  bool found = false;
  int trigger = -1;
  int unconfirmed = 0;  // triggers skipped before this packet for want of a short-preamble peak
  int no_lts = 0;       // confirmed detections skipped for want of a long-training peak
  std::vector<ModelAttempt> attempts;  // the detections skipped
  int scale_point = -1;
  std::vector<int> sp_peaks;  // newest sample of every accepted short-preamble peak
  std::vector<double> sp_levels;  // their levels, code(S) - code(W T)
  std::vector<std::pair<int, char>> sp_refused;  // later crossings past the blanking not taken
  int last_sp_peak = -1;
  int lts_peak = -1;  // position (first sample) of the kept long-training result
  std::vector<std::pair<int, int>> lts_replaced;  // kept positions replaced later, and their replacements
  std::vector<int> coarse_restarts;  // peaks at which the coarse sum restarted
  std::vector<int> coarse_aside;     // peaks whose leaving segment was set aside
  std::vector<int> coarse_kept;      // peaks whose leaving segment departed on clipped samples and was added
  std::vector<int> lts_periodic;     // positions of LTS results above their threshold refused for periodic flags
  int chain_closed = -1;             // result that closed the chain of peaks with TRACK
  bool chain_on_run = false;         // closed on the detector's aperiodic run, not at SEARCH_TIMEOUT
  double lts_rho2 = 0.0;  // its squared normalized correlation
  double sp_best_rho2 = 0.0;  // largest short-preamble rho^2 of the last detection
  int edge = -1;      // position of the leading edge
  int window_start = -1;
  int data_start = -1;  // first data window
  int decided = -1;     // sample whose result decided the window
  int ended = -1;       // sample whose result ended the search
  double detector_coarse = 0.0;
  double coarse = 0.0;  // turns per sample
  double fine = 0.0;
  double noise = 0.0;  // per derotated sample, LSB^2
  int end = 0;         // last sample used
  double power_low = 0.0;
  double power_high = 0.0;
  std::vector<std::vector<cplx>> tones;
  std::vector<std::vector<double>> reliability;
};

inline double turns(const cplx& value) { return std::arg(value) / (2.0 * M_PI); }

inline cplx rotation(double turn) { return cplx(std::cos(2.0 * M_PI * turn), std::sin(2.0 * M_PI * turn)); }

// Tap count in whole groups of 8, from 8 to 64
inline int model_tap_count(int field) { return 8 * std::min(8, std::max(1, field / 8)); }

// Correlation of the count samples ending at sample newest with the first count taps, and their energies
struct ModelCorrelation {
  double power = 0.0;         // |c|^2
  double tap_energy = 0.0;    // sum of |t|^2 over the taps used
  double sample_energy = 0.0; // sum of |v|^2 over the samples correlated
};

inline ModelCorrelation model_correlate(const std::vector<cplx>& signal, int newest, const std::vector<Tap>& taps,
                                        int count) {
  ModelCorrelation out;
  cplx sum = 0.0;
  for (int i = 0; i < count; ++i) {
    const cplx value = signal[newest - count + 1 + i];
    const cplx tap(taps[i].re, taps[i].im);
    sum += value * std::conj(tap);
    out.tap_energy += std::norm(tap);
    out.sample_energy += std::norm(value);
  }
  out.power = std::norm(sum);
  return out;
}

// Above a normalized threshold rho^2: |c|^2 >= rho^2 * E * P and not zero
inline bool model_above(const ModelCorrelation& c, double rho2) {
  return c.power > 0.0 && c.power >= rho2 * c.tap_energy * c.sample_energy;
}

// Monotonic code of a magnitude, 1024 steps per octave above 1024 with a linear mantissa
inline double model_code(double value) {
  if (value < 1024.0) return value;
  const int octave = int(std::floor(std::log2(value)));
  return 1024.0 * (octave - 9) + (value / std::ldexp(1.0, octave - 10) - 1024.0);
}

// Outcome of one detection in fine timing
enum ModelOutcome { ModelWindow, ModelNotConfirmed, ModelNoLts, ModelStreamEnd };

// Detector period flags of one sample
constexpr char ModelFlagFull = 1, ModelFlagPeriodic = 2, ModelFlagAperiodic = 4;

// Detector sample after its quantizer: both parts shifted by the smallest shift from QUANT_SHIFT on at which they
// round into -7 to 7
inline cplx model_detector_sample(const cplx& y, int quant_shift) {
  const double re = std::round(y.real()), im = std::round(y.imag());
  auto fits = [](double v, int s) {
    if (s == 0) return v >= -7.0 && v <= 7.0;
    const double limit = 15.0 * std::ldexp(1.0, s - 1);
    return v >= -limit && v < limit;
  };
  int shift = quant_shift;
  while (!(fits(re, shift) && fits(im, shift))) ++shift;
  auto round_part = [&](double v) { return shift ? std::floor(std::ldexp(v, -shift) + 0.5) : v; };
  return cplx(round_part(re), round_part(im));
}

// Detector samples of a gain step, from the cycle in which each input sample was accepted, the cycle in which
// gain_valid rose, the handshake cycle H and AGC_TIME.SETTLE
// A sample is strobed one cycle after it is accepted. The hold starts with the first sample strobed from the request
// cycle on, one cycle earlier for a restore. It ends with the (SETTLE + 1)-th sample strobed from H + 1 on, or at
// SETTLE 0 with the first strobed from H + 2 on (H + 3 for a restore). The new shift starts with the sample strobed
// in H + 1. Samples past the end of the stream are counted as if they followed it.
inline ModelDetectorStep model_detector_step(const std::vector<uint64_t>& accepted, uint64_t request,
                                             uint64_t handshake, int settle, bool restore, int step) {
  auto strobed_from = [&](uint64_t cycle) {
    return int(std::lower_bound(accepted.begin(), accepted.end(), cycle == 0 ? 0 : cycle - 1) - accepted.begin());
  };
  ModelDetectorStep out;
  out.first = strobed_from(restore && request > 0 ? request - 1 : request);
  out.shift_from = strobed_from(handshake + 1);
  out.last = settle > 0 ? out.shift_from + settle : strobed_from(handshake + (restore ? 3 : 2));
  out.step = step;
  return out;
}

// Quantizer shift at sample i, QUANT_SHIFT + floor(S / 6.0206) for the sum S of the gain steps whose shift applies by
// then
inline int model_quant_shift(const ModelConfig& config, int i) {
  int sum = 0;
  for (const ModelDetectorStep& step : config.detector_steps)
    if (step.shift_from <= i) sum += step.step;
  return std::clamp(config.quant_shift + int(std::floor(sum / (20.0 * std::log10(2.0)))), 0, 15);
}

// Period flags of the detector's samples first to last, its sums cleared at sample origin
// The sums of quantized samples are whole numbers, so the tests below are exact.
inline void model_period_flags(const std::vector<cplx>& y, int origin, int first, int last, int lag,
                               const ModelConfig& config, std::vector<char>& flags) {
  const int period = std::clamp(lag, 16, 128);
  const int window = std::clamp(config.window, 1, 128);
  const int begin = std::max(origin, first - period - window);
  std::vector<cplx> q(last + 1, 0.0);
  for (int i = begin; i <= last; ++i) q[i] = model_detector_sample(y[i], model_quant_shift(config, i));
  cplx sum = 0.0;
  double energy = 0.0;
  for (int i = begin; i <= last; ++i) {
    const int count = i - origin;
    if (count >= period && i - period >= begin) {
      sum += q[i] * std::conj(q[i - period]);
      energy += std::norm(q[i]) + std::norm(q[i - period]);
    }
    if (count >= period + window && i - window - period >= begin) {
      const int old = i - window;
      sum -= q[old] * std::conj(q[old - period]);
      energy -= std::norm(q[old]) + std::norm(q[old - period]);
    }
    if (i < first || count < period + window - 1 || i - begin < period + window - 1) continue;
    const double metric = 4.0 * std::norm(sum);
    flags[i] = ModelFlagFull;
    if (energy != 0.0 && metric >= config.threshold * energy * energy) flags[i] |= ModelFlagPeriodic;
    if (energy == 0.0 || metric < config.rearm * energy * energy) flags[i] |= ModelFlagAperiodic;
  }
}

// Fine timing and coarse frequency of one detection whose first packet sample is first
// The derotated stream d is phase continuous, and each coarse refresh replaces its frequency R samples after the
// peak that made it.
// With TRACK, flags holds the detector's period flags of every sample, and results without them count as unknown.
// railed marks the input samples with a part at a rail of the 16-bit input.
inline ModelOutcome model_acquire(const std::vector<cplx>& r, int first, double detector_coarse,
                                  const AirInterface& air, const ModelConfig& config, ModelPacket& packet,
                                  std::vector<cplx>& d, const std::vector<char>* flags = nullptr,
                                  const std::vector<char>* railed = nullptr) {
  const int length = int(r.size());
  const int n = air.n;
  const int lag = air.lag;
  const int sp_count = model_tap_count(int(air.sp_taps.size()));
  const int lts_count = model_tap_count(int(air.lts_taps.size()));
  const double sp_rho2 = config.sp_threshold * config.sp_threshold;
  const double lts_rho2 = config.lts_threshold * config.lts_threshold;
  const double edge_rho2 = config.edge_fraction * config.edge_fraction;
  const int blanking = lag / 2;
  const int quiet = 5 * lag / 4;
  const int span = 1 << std::min(6, config.lts_span);
  const int sp_span = 1 << std::clamp(config.sp_span, 0, 3);

  d.assign(length, 0.0);
  packet.detector_coarse = detector_coarse;
  packet.coarse = detector_coarse;
  packet.sp_peaks.clear();
  packet.sp_levels.clear();
  packet.sp_refused.clear();
  packet.lts_replaced.clear();
  packet.coarse_restarts.clear();
  packet.coarse_aside.clear();
  packet.coarse_kept.clear();
  packet.lts_periodic.clear();
  packet.chain_closed = -1;
  packet.chain_on_run = false;
  packet.sp_best_rho2 = 0.0;
  const int line_first = first + ModelScaleSamples;
  packet.scale_point = line_first;

  double freq = detector_coarse, next_freq = detector_coarse, phase = 0.0;
  int refresh_at = -1;

  // Coarse sum: the open segment, closed segments waiting in a line of Q, and the packet sum, with product counts
  // and the energy of the products' samples
  // After a restart the next peak's segment is discarded as the first peak's is.
  // A product is clipped when a sample from k - L to k has a part at a rail.
  struct Segment {
    cplx sum = 0.0;
    double energy = 0.0;
    int products = 0;
    bool step = false;  // a product whose result a gain step holds back, or for A one in a segment since its first
    bool clipped = false;  // a clipped product, or for A one in a segment since its first
  };
  auto coherence = [](const Segment& s) { return s.energy > 0.0 ? std::min(1.0, std::abs(s.sum) / s.energy) : 0.0; };
  const int line_length = (sp_count + sp_span - 2) / lag + 1;
  Segment segment, accumulated, departed;
  std::deque<Segment> line;
  bool discard_next = false;
  int last_railed = -(1 << 30);

  // Tests that a gain step leaves out: results whose window or span holds an unsettled sample
  // An untested result is hidden while the busy stretch of its newest unsettled sample is younger than U samples.
  std::vector<int> stretch(length, -1);  // first sample of the busy stretch of each unsettled sample
  for (const std::pair<int, int>& range : config.unsettled)
    for (int i = std::max(0, range.first); i <= std::min(length - 1, range.second); ++i)
      stretch[i] = stretch[i] < 0 ? range.first : std::min(stretch[i], range.first);
  const int sp_reach = sp_count + sp_span - 1;
  const int lts_reach = lts_count + span - 1;
  const int hide_limit = config.agc_settle + sp_reach;
  const int hold = 2 * lag + 2;
  int last_unsettled = -(1 << 30), last_hidden = -(1 << 30), counted_results = 0;
  std::vector<double> lts_history(length, 0.0);
  std::vector<double> sp_results(length, 0.0), lts_results(length, 0.0);
  bool confirmed = false, decided = false;
  int e_first = -1, e_last = -1, strong_last = -1, strong_before = -1;
  double last_level = 0.0, max_level = 0.0;

  // Chain of peaks with TRACK: open from the confirmation until ceil(W/2) results with known flags in a row after it
  // are aperiodic or SEARCH_TIMEOUT results have passed since the confirmation
  // A later peak also needs a periodic result among its last L results or no aperiodic one among its last 2L, so
  // that crossings on guard and training content after the detector's fall are refused.
  // A known aperiodic result since the last accepted peak marks the end of the preamble. From then on periodic
  // flags no longer refuse an LTS result, and a held LTS result refuses later peaks, because LTS1 content through a
  // dispersive channel and the detector's quantizer can itself be lag-L coherent over W_det products.
  const int flag_reach = std::clamp(lag, 16, 128) + std::clamp(config.window, 1, 128) - 1;
  const int aperiodic_limit = (std::clamp(config.window, 1, 128) + 1) / 2;
  bool chain_open = false;
  int aperiodic_run = 0;
  bool aperiodic_seen = false;  // a known aperiodic result since the last accepted peak
  int last_periodic = -(1 << 30), last_aperiodic = -(1 << 30);
  struct Pending {
    bool valid = false;
    bool kept = false;
    int position = -1;
    double power = 0.0;
    double strongest = 0.0;  // largest single |c|^2 of the span
    double rho2 = 0.0;
    int age = 0;
    int start = 0;
  } pending;

  for (int k = first; k < length; ++k) {
    if (k == refresh_at) freq = next_freq;
    d[k] = r[k] * rotation(-phase);
    phase += freq;
    if (decided) continue;
    if (stretch[k] >= 0) last_unsettled = k;
    if (railed && k < int(railed->size()) && (*railed)[k]) last_railed = k;

    // Lag-L products of the raw stream into the current segment
    if (k - first >= lag) {
      segment.sum += r[k] * std::conj(r[k - lag]);
      segment.energy += (std::norm(r[k]) + std::norm(r[k - lag])) / 2.0;
      ++segment.products;
      if (k - last_unsettled < sp_reach) segment.step = true;
      if (k - last_railed <= lag) segment.clipped = true;
    }

    // Detector flags of the result, known when the detector's sums hold no unsettled sample. Every result from
    // the start counts for the newest periodic and aperiodic ones, scale samples included.
    const char flag = flags && k < int(flags->size()) ? (*flags)[k] : 0;
    const bool known = (flag & ModelFlagFull) && k - last_unsettled >= flag_reach;
    const bool periodic = known && (flag & ModelFlagPeriodic);
    const bool aperiodic = known && (flag & ModelFlagAperiodic);
    if (periodic) last_periodic = k;
    if (aperiodic) last_aperiodic = k;
    if (k < line_first) continue;

    // Results of sample k, counted from the first line sample, and the tests that no unsettled sample holds back
    const int fill = k - line_first + 1;
    const bool sp_tested = k - last_unsettled >= sp_reach;
    const bool lts_tested = k - last_unsettled >= lts_reach;
    const bool hidden = !sp_tested && last_unsettled - stretch[last_unsettled] + 1 < hide_limit;
    if (hidden) last_hidden = k;
    counted_results += !hidden;
    if (known) aperiodic_run = flag & ModelFlagAperiodic ? aperiodic_run + 1 : 0;
    ModelCorrelation sp, lts;
    if (fill >= sp_count) sp = model_correlate(d, k, air.sp_taps, sp_count);
    if (fill >= lts_count) {
      lts = model_correlate(d, k, air.lts_taps, lts_count);
      lts_history[k - lts_count + 1] = lts.power;
    }
    if (fill >= sp_count && sp.sample_energy > 0.0)
      packet.sp_best_rho2 = std::max(packet.sp_best_rho2, sp.power / (sp.tap_energy * sp.sample_energy));

    // Span sums over the last results, zero for results that do not exist
    sp_results[k] = sp.power;
    lts_results[k] = lts.power;
    double sp_sum = 0.0, lts_sum = 0.0;
    for (int j = 0; j < sp_span && k - j >= 0; ++j) sp_sum += sp_results[k - j];
    for (int j = 0; j < span && k - j >= 0; ++j) lts_sum += lts_results[k - j];
    const double sp_limit = sp_span * sp_rho2 * sp.tap_energy * sp.sample_energy;
    const bool sp_above = sp_tested && fill >= sp_count && sp_sum > 0.0 && sp_sum >= sp_limit;
    const bool lts_above = lts_tested && fill >= lts_count && lts_sum > 0.0 &&
                           lts_sum >= span * lts_rho2 * lts.tap_energy * lts.sample_energy;
    const double level = model_code(sp_sum) - model_code(sp_limit);

    // Confirmation by the first short-preamble result above its threshold
    if (!confirmed) {
      if (sp_above) {
        confirmed = true;
        e_first = k;
        e_last = k;
        strong_last = k;
        strong_before = k;
        last_level = level;
        max_level = level;
        chain_open = config.track;
        aperiodic_run = 0;
        aperiodic_seen = false;
        segment = Segment();
        packet.sp_peaks.push_back(k);
        packet.sp_levels.push_back(level);
        packet.last_sp_peak = k;
      } else if (counted_results >= config.confirm_periods * lag) {
        packet.ended = k;
        return ModelNotConfirmed;
      }
      continue;
    }

    // Close the chain on the detector's aperiodic run or at SEARCH_TIMEOUT
    if (chain_open && (aperiodic_run >= aperiodic_limit || k - e_first >= config.search_timeout)) {
      chain_open = false;
      packet.chain_closed = k;
      packet.chain_on_run = aperiodic_run >= aperiodic_limit;
    }

    // Later short-preamble peaks on the period, at least half the previous normalized magnitude
    // With TRACK a peak needs the open chain, flags that are not known to be aperiodic, and a level within 1.5
    // octaves of the largest accepted one, and quiet counts from results above near the period. A burst of such results
    // closer than L/2 counts quiet from the one before the burst.
    if (aperiodic) aperiodic_seen = true;
    const int since = k - e_last;
    const int phase_in_period = since % lag;
    const bool on_period = phase_in_period <= 2 || phase_in_period >= lag - 2;
    const bool level_held = config.track ? level >= max_level - 1536.0 : level >= last_level - 2048.0;
    const bool periodic_near = k - last_periodic < lag || k - last_aperiodic >= 2 * lag;
    const bool in_chain = !config.track || (chain_open && !aperiodic && periodic_near);
    const int quiet_count = k - strong_last >= blanking ? k - strong_last : k - strong_before;
    const bool quiet_now = config.track ? quiet_count >= quiet : since >= quiet;
    const bool held_after = config.track && pending.valid && aperiodic_seen;
    const bool peak = sp_above && since >= blanking && on_period && level_held && in_chain &&
                      !(pending.kept && quiet_now) && !held_after;
    if (sp_above && !peak && since >= blanking)
      packet.sp_refused.push_back(
          {k, !on_period ? 'p' : !level_held ? 'l' : !in_chain ? 'c' : held_after ? 'h' : 'q'});
    if (sp_above && (phase_in_period >= lag - 2 || phase_in_period <= lag / 8 + 2)) {
      if (k - strong_last >= blanking) strong_before = strong_last;
      strong_last = k;
    }
    if (peak) {
      // Close the segment and pass the one Q peaks older into the sum. A segment less coherent than the sum
      // (below half its kappa, or 5 standard deviations of a segment's kappa and 1/16 below it) is set aside, and
      // one whose angle departs from the sum's by more than max(7 sigma, 2 pi / 256) restarts the sum, unless a
      // gain step lies in it or in the sum's segments, in which case it is set aside.
      // Clipping bends the angle of a segment more than its coherence shows, so a departing segment that holds a
      // clipped product, or meets a sum that holds one, is added. It restarts the sum only when the segment before
      // it departed and was added that way, and the two agree within max(7 sigma, 2 pi / 256) of their own.
      const Segment closed = segment;
      segment = Segment();
      bool refresh = false;
      if (discard_next) {
        discard_next = false;
      } else {
        line.push_back(closed);
        if (int(line.size()) > line_length) {
          const Segment leaving = line.front();
          line.pop_front();
          bool restart = false, aside = false, kept = false;
          if (accumulated.products > 0) {
            const double departure = std::remainder(std::arg(leaving.sum) - std::arg(accumulated.sum), 2.0 * M_PI);
            const double kappa_s = coherence(leaving), kappa_a = coherence(accumulated);
            const int n_s = std::max(1, leaving.products);
            const double kappa_spread = 5.0 * std::sqrt(std::max(0.0, 1.0 - kappa_a * kappa_a) / (2.0 * n_s));
            aside = kappa_s < kappa_a / 2.0 ||
                    (kappa_s < kappa_a * 15.0 / 16.0 && kappa_s < kappa_a - kappa_spread);
            const double sigma =
                kappa_s > 0.0 ? std::sqrt(0.5 * ((1.0 / (kappa_s * kappa_s) - 1.0) / n_s +
                                                 (1.0 / (kappa_a * kappa_a) - 1.0) / accumulated.products))
                              : INFINITY;
            restart = !aside && config.coarse_restart &&
                      std::abs(departure) > std::max(7.0 * sigma, 2.0 * M_PI / 256.0);
            if (restart && (accumulated.step || leaving.step)) {
              restart = false;
              aside = true;
            } else if (restart && (accumulated.clipped || leaving.clipped)) {
              bool agree = false;
              if (departed.products > 0) {
                const double kappa_d = coherence(departed);
                const double between = std::remainder(std::arg(leaving.sum) - std::arg(departed.sum), 2.0 * M_PI);
                const double pair_sigma =
                    kappa_d > 0.0 ? std::sqrt(0.5 * ((1.0 / (kappa_s * kappa_s) - 1.0) / n_s +
                                                     (1.0 / (kappa_d * kappa_d) - 1.0) / departed.products))
                                  : INFINITY;
                agree = std::abs(between) <= std::max(7.0 * pair_sigma, 2.0 * M_PI / 256.0);
              }
              restart = agree;
              kept = !agree;
            }
          }
          departed = kept ? leaving : Segment();
          if (kept) packet.coarse_kept.push_back(k);
          if (aside) {
            packet.coarse_aside.push_back(k);
            accumulated.step = accumulated.step || leaving.step;
            accumulated.clipped = accumulated.clipped || leaving.clipped;
          } else if (restart) {
            accumulated = Segment();
            line.clear();
            discard_next = true;
            packet.coarse_restarts.push_back(k);
          } else {
            accumulated.sum += leaving.sum;
            accumulated.energy += leaving.energy;
            accumulated.products += leaving.products;
            accumulated.step = accumulated.step || leaving.step;
            accumulated.clipped = accumulated.clipped || leaving.clipped;
            refresh = true;
          }
        }
      }
      packet.sp_peaks.push_back(k);
      packet.sp_levels.push_back(level);
      packet.last_sp_peak = k;
      if (refresh) {
        next_freq = turns(accumulated.sum) / double(lag);
        refresh_at = k + ModelRefreshDelay;
        packet.coarse = next_freq;
      }
      e_last = k;
      aperiodic_seen = false;
      last_level = level;
      max_level = std::max(max_level, level);
      pending = Pending();
      continue;
    }

    // Largest eligible LTS result or span, kept once H results pass without a larger one
    // A span stands for the W positions that end at its own. Until the window is released, a kept span is replaced
    // by a larger span only if that span also holds a larger single result. A span of LTS1 sidelobes of the kept
    // paths can reach their sum, while its single results stay below the strongest kept path unless the channel
    // has no dominant path. A single result replaces a kept one at 2.25 times its |c|^2.
    // With TRACK, known periodic flags refuse a result only until a known aperiodic result follows the last peak.
    const int n_last = e_last - sp_count + 1;
    const int position = k - lts_count + 1;
    const bool eligible = fill >= lts_count && position - span + 1 - n_last >= lag &&
                          position - n_last < lag + n - 8 && k - last_hidden >= hold &&
                          !(config.track && periodic && !aperiodic_seen);
    const double metric = span > 1 ? lts_sum : lts.power;
    if (config.track && periodic && !aperiodic_seen && lts_above && !eligible &&
        position - span + 1 - n_last >= lag && position - n_last < lag + n - 8)
      packet.lts_periodic.push_back(position);
    bool fresh = false;
    if (eligible && lts_above) {
      double strongest = 0.0;
      for (int j = 0; j < span && position - j >= 0; ++j) strongest = std::max(strongest, lts_history[position - j]);
      const double ratio = pending.kept && span == 1 ? ModelReplaceRatio : 1.0;
      const bool stronger_path = !pending.kept || span == 1 || strongest > pending.strongest;
      if (!pending.valid || (metric > ratio * pending.power && stronger_path)) {
        if (pending.kept) packet.lts_replaced.push_back({pending.position, position});
        pending = Pending();
        pending.valid = true;
        pending.position = position;
        pending.power = metric;
        pending.strongest = strongest;
        pending.rho2 = metric / (span * lts.tap_energy * lts.sample_energy);
        fresh = true;
      }
    }
    if (pending.valid && !fresh && !pending.kept && ++pending.age >= ModelPeakDelay) {
      // Leading edge, the earliest of the D' positions before the peak that reaches the limit
      // A span takes its limit from its largest single result and searches W - 1 positions further back.
      pending.kept = true;
      const int depth = span > 1 ? std::min(63, span - 1 + config.history_depth) : config.history_depth;
      int offset = 0;
      for (int j = depth; j >= 1; --j)
        if (pending.position - j >= 0 && lts_history[pending.position - j] >= edge_rho2 * pending.strongest) {
          offset = j;
          break;
        }
      packet.lts_peak = pending.position;
      packet.lts_rho2 = pending.rho2;
      packet.edge = pending.position - offset;
      pending.start = pending.position - offset - config.timing_advance;
    }

    // Window released at its deadline once the preamble has gone quiet, or with TRACK at the deadline
    if (pending.kept && k >= pending.start + n - ModelDeadlineMargin && (config.track || since >= quiet)) {
      decided = true;
      packet.window_start = pending.start;
      packet.decided = k;
      packet.ended = k;
      continue;
    }
    // NO_LTS, held after a hidden result and with TRACK until the chain has closed
    if (!pending.valid && (since >= config.search_timeout || position - n_last >= lag + n - 8) &&
        k - last_hidden >= hold &&
        (!config.track || (packet.chain_closed >= 0 && k > packet.chain_closed))) {
      packet.ended = k;
      return ModelNoLts;
    }
  }
  packet.ended = length - 1;
  return decided ? ModelWindow : ModelStreamEnd;
}

// Round and saturate each part of an equalized tone to the output's signed Q3.12
inline cplx model_output_tone(const cplx& z) {
  auto part = [](double value) { return std::clamp(std::floor(value * 4096.0 + 0.5), -32768.0, 32767.0) / 4096.0; };
  return cplx(part(z.real()), part(z.imag()));
}

// Samples from the trigger to the take, the last ones the packet DC estimate can see
constexpr int ModelTakeDelay = 2;
constexpr int ModelDcBlock = 512;

// The model ends a packet's busy span at its own last sample, and the RTL requests the restore once the last window
// has been captured or the packet aborted. A step whose hold starts up to this many samples later is the restore.
constexpr int ModelRestoreReach = 16;

// Input samples of one detection during which the front end is open, first to last
// The take before the span hands dc to the ingress. When dc came from a block, the detector's blocker holds it in
// header waits and gain steps and reloads it after the span. The blocker's own estimate gets neither, because it
// holds part of the preamble.
struct ModelSpan {
  int first;
  int last;
  cplx dc = 0.0;
  bool reload = false;
};

// Shift of the blocker's running-mean start for settle count c, floor(log2(c))
inline int model_settle_shift(int settle) { return std::ilogb(double(settle)); }

// Fresh reload of the blocker after a DC change
// Every reload opens a window of min(2D, 512) quiet samples. While it is open, the mean of the first
// M = 2^floor(log2 L) quiet samples after the last busy sample is stored unless the sums of its two halves differ
// by 2^QUANT_SHIFT M or more in a part, and a take made while the window is open with that mean stored reloads it
// in place of the block mean. Every reload discards the fresh mean.
struct ModelFreshReload {
  int mean_length = 32;
  int window = ModelDcBlock;
  double halves_limit = 0.0;
  int quiet = 0;
  bool open = false;
  bool stored = false;
  bool use_fresh = false;
  bool in_span = false;
  cplx first_half = 0.0, second_half = 0.0;
  cplx fresh = 0.0;

  ModelFreshReload(int lag, const ModelConfig& config) {
    const int period = std::clamp(lag, 16, 128);
    mean_length = 1 << model_settle_shift(period);
    const int trust_age = period + std::clamp(config.window, 1, 128) + std::max(config.hold, 1) + 1;
    window = std::min(2 * trust_age, ModelDcBlock);
    halves_limit = std::ldexp(double(mean_length), config.quant_shift);
  }

  // Decide at the first busy sample of a span, which holds the take
  void busy() {
    if (!in_span) use_fresh = open && stored;
    in_span = true;
    quiet = 0;
  }

  // Count a quiet raw sample into the fresh mean and the window
  void quiet_sample(const cplx& x) {
    in_span = false;
    if (quiet == 0) first_half = second_half = 0.0;
    ++quiet;
    if (quiet <= mean_length / 2)
      first_half += x;
    else if (quiet <= mean_length)
      second_half += x;
    const cplx difference = first_half - second_half;
    const bool agree = std::abs(difference.real()) < halves_limit && std::abs(difference.imag()) < halves_limit;
    if (open && quiet == mean_length && agree) {
      const cplx sum = first_half + second_half;
      const double half = mean_length / 2;
      fresh = cplx(std::floor((sum.real() + half) / mean_length), std::floor((sum.imag() + half) / mean_length));
      stored = true;
    }
    if (open && quiet >= window) open = false;
  }

  // Value a reload loads in place of the block mean handed over at the take
  cplx reload(const cplx& block) {
    const cplx value = use_fresh ? fresh : block;
    open = true;
    stored = false;
    use_fresh = false;
    return value;
  }
};

// DC that the ingress removes at sample i for a packet estimate c, scaled by the accepted steps with DC_GAIN
inline cplx model_removed_dc(const ModelConfig& config, const cplx& c, int i) {
  if (!config.dc_gain) return c;
  int sum = 0;
  for (const std::pair<int, int>& step : config.gain_steps)
    if (step.first <= i) sum += step.second;
  if (sum == 0) return c;
  const double gain = std::round(65536.0 * std::pow(10.0, sum / 20.0));
  auto part = [gain](double v) { return std::clamp(std::floor((v * gain + 32768.0) / 65536.0), -32768.0, 32767.0); };
  return cplx(part(c.real()), part(c.imag()));
}

// Whether the front packet waits for its header result at sample i, which holds the blocker at the removed DC
inline bool model_in_header_wait(const ModelConfig& config, int i) {
  for (const std::pair<int, int>& wait : config.header_waits)
    if (i >= wait.first && i <= wait.second) return true;
  return false;
}

// Whether sample i is held through a gain step, where a busy sample holds the blocker at the removed DC
inline bool model_in_gain_step(const ModelConfig& config, int i) {
  for (const ModelDetectorStep& step : config.detector_steps)
    if (i >= step.first && i <= step.last) return true;
  return false;
}

// Packet DC estimate handed over at the take after a trigger on sample trigger
// Block means of quiet input become trusted once L + W + K + 1 quiet samples have followed them. Samples in a
// busy span restart the block and discard the next one, and a block with 8 loud samples is never used.
inline cplx model_packet_dc(const std::vector<cplx>& input, int trigger, const std::vector<ModelSpan>& busy, int lag,
                            const ModelConfig& config, bool* from_block = nullptr) {
  enum Snapshot { Empty, Young, Trusted, Rejected, Loud };
  const int trust_age =
      std::clamp(lag, 16, 128) + std::clamp(config.window, 1, 128) + std::max(config.hold, 1) + 1;
  const int64_t loud = int64_t(8) << config.quant_shift;
  Snapshot newest = Empty;
  bool older_valid = false, guard = false;
  cplx newest_value = 0.0, older_value = 0.0;
  int64_t sum_re = 0, sum_im = 0, blocker_re = 0, blocker_im = 0;
  int count = 0, louds = 0, age = 0;
  size_t span = 0;
  const int64_t loud_step = (int64_t(8) << (config.quant_shift + 16)) >> config.dc_shift;
  int settle = 1;
  bool settled = false, reload = false;
  cplx reload_value = 0.0;
  ModelFreshReload fresh(lag, config);
  const int last = std::min(trigger + ModelTakeDelay, int(input.size()) - 1);
  for (int i = 0; i <= last; ++i) {
    const int64_t x_re = std::llround(input[i].real()), x_im = std::llround(input[i].imag());

    // Find the busy span and the estimate its take hands back
    while (span < busy.size() && busy[span].last < i) ++span;
    const bool is_busy = span < busy.size() && busy[span].first <= i;
    if (is_busy) {
      reload = busy[span].reload;
      reload_value = busy[span].dc;
      fresh.busy();
    }

    // Blocker output before its update, for the loud test
    const int64_t y_re = x_re - ((blocker_re + (1 << 15)) >> 16), y_im = x_im - ((blocker_im + (1 << 15)) >> 16);

    // Update the blocker: reload, loud step or running mean
    const bool settled_now = settled || settle >= (1 << config.dc_shift);
    const int shift = settled_now ? config.dc_shift : model_settle_shift(settle);
    auto update = [&](int64_t x, int64_t y, int64_t& d) {
      if (settled_now && (is_busy || guard) && (y >= loud || y < -loud))
        d += y >= 0 ? loud_step : -loud_step;
      else
        d += ((x << 16) - d) >> shift;
    };
    if (is_busy && reload && (model_in_header_wait(config, i) || model_in_gain_step(config, i))) {
      const cplx held = model_removed_dc(config, reload_value, i);
      blocker_re = std::llround(held.real()) << 16;
      blocker_im = std::llround(held.imag()) << 16;
    } else if (!is_busy && reload) {
      const cplx value = fresh.reload(reload_value);
      blocker_re = std::llround(value.real()) << 16;
      blocker_im = std::llround(value.imag()) << 16;
      reload = false;
    } else {
      update(x_re, y_re, blocker_re);
      update(x_im, y_im, blocker_im);
    }
    if (settled_now)
      settled = true;
    else
      ++settle;

    // Busy samples restart the block and reject a young snapshot
    if (is_busy) {
      count = 0;
      guard = true;
      if (newest == Young) newest = Rejected;
      continue;
    }

    // Quiet sample into the fresh mean and the block, and the age of the newest snapshot
    fresh.quiet_sample(cplx(double(x_re), double(x_im)));
    sum_re = count ? sum_re + x_re : x_re;
    sum_im = count ? sum_im + x_im : x_im;
    if (count == 0) louds = 0;
    const bool is_loud = y_re >= loud || y_re < -loud || y_im >= loud || y_im < -loud;
    if (is_loud && louds < 8) ++louds;
    if (newest != Empty && ++age >= trust_age && newest == Young) newest = Trusted;
    count = (count + 1) % ModelDcBlock;
    if (count) continue;

    // Completed block, discarded after a busy sample, otherwise the newest snapshot
    if (guard) {
      guard = false;
      continue;
    }
    if (newest == Trusted) {
      older_value = newest_value;
      older_valid = true;
    }
    newest_value = cplx(double((sum_re + 256) >> 9), double((sum_im + 256) >> 9));
    newest = louds >= 8 ? Loud : Young;
    age = 0;
  }

  // Choice at the take
  if (from_block) *from_block = (newest != Empty && newest != Loud) || older_valid;
  if (newest == Trusted) return newest_value;
  if (older_valid) return older_value;
  if (newest == Young || newest == Rejected) return newest_value;
  auto blocker = [](int64_t d) { return double(std::clamp<int64_t>((d + (1 << 15)) >> 16, -32768, 32767)); };
  return cplx(blocker(blocker_re), blocker(blocker_im));
}

// Ingress output of a detection: the packet DC estimate removed from the trigger on
// With DC_GAIN the estimate follows the sum S of the gain steps since the gain of listen, which is the front end's
// gain when the stream starts at the gain of listen.
inline std::vector<cplx> model_packet_input(const std::vector<cplx>& input, int trigger,
                                            const std::vector<ModelSpan>& busy, int lag, const ModelConfig& config) {
  std::vector<cplx> out(input.size(), 0.0);
  const cplx dc = config.packet_dc ? model_packet_dc(input, trigger, busy, lag, config) : 0.0;
  auto scaled = [](double c, int sum) {
    const double gain = std::round(65536.0 * std::pow(10.0, sum / 20.0));
    return std::clamp(std::floor((c * gain + 32768.0) / 65536.0), -32768.0, 32767.0);
  };
  auto part = [](double value) { return std::clamp(value, -32768.0, 32767.0); };
  size_t step = 0;
  int sum = 0;
  cplx removed = dc;
  for (size_t i = std::max(trigger, 0); i < input.size(); ++i) {
    bool changed = false;
    while (step < config.gain_steps.size() && config.gain_steps[step].first <= int(i)) {
      sum += config.gain_steps[step++].second;
      changed = true;
    }
    if (changed && config.dc_gain) removed = cplx(scaled(dc.real(), sum), scaled(dc.imag(), sum));
    out[i] = cplx(part(input[i].real() - removed.real()), part(input[i].imag() - removed.imag()));
  }
  return out;
}

// Find and receive the next packet at or after sample from
inline ModelPacket model_receive(const std::vector<cplx>& input, int from, int symbols, const AirInterface& air,
                                 const ModelConfig& config) {
  ModelPacket packet;
  const int n = air.n;
  const int lag = air.lag;
  const int length = int(input.size());

  // Input samples with a part at a rail
  std::vector<char> railed(length, 0);
  auto at_rail = [](double part) { return part >= 32767.0 || part <= -32768.0; };
  for (int i = 0; i < length; ++i) railed[i] = at_rail(input[i].real()) || at_rail(input[i].imag());

  // Remove DC as the detector does, around the busy spans known so far
  std::vector<cplx> r(length, 0.0);
  auto remove_dc = [&](const std::vector<ModelSpan>& spans) {
    const double loud = std::ldexp(8.0, config.quant_shift);
    const double loud_step = std::ldexp(loud, -config.dc_shift);
    cplx dc = 0.0, reload_value = 0.0;
    bool reload = false;
    int guard_last = -1;
    size_t span = 0;
    ModelFreshReload fresh(lag, config);
    for (int i = 0; i < length; ++i) {
      r[i] = input[i] - dc;

      // Find the busy span, and the last sample of the guard after it
      while (span < spans.size() && spans[span].last < i) ++span;
      const bool is_busy = span < spans.size() && spans[span].first <= i;
      const bool guard = i <= guard_last;
      if (is_busy) {
        reload = spans[span].reload;
        reload_value = spans[span].dc;
        guard_last = spans[span].last + ModelDcBlock;
        fresh.busy();
      }

      // Hold in a header wait or a gain step, reload after a span, loud step in a span and its guard, running mean
      // from the first sample. Without a packet estimate the input is taken as free of DC, so zero is held.
      const bool holds = reload || !config.packet_dc;
      if (is_busy && holds && (model_in_header_wait(config, i) || model_in_gain_step(config, i))) {
        dc = model_removed_dc(config, reload_value, i);
        continue;
      }
      if (!is_busy && reload) {
        dc = fresh.reload(reload_value);
        fresh.quiet_sample(input[i]);
        reload = false;
        continue;
      }
      if (!is_busy) fresh.quiet_sample(input[i]);
      const bool settled = i + 1 >= (1 << config.dc_shift);
      const double weight = std::ldexp(1.0, -(settled ? config.dc_shift : model_settle_shift(i + 1)));
      auto update = [&](double y) {
        if (settled && (is_busy || guard) && (y >= loud || y < -loud)) return y >= 0.0 ? loud_step : -loud_step;
        return y * weight;
      };
      dc += cplx(update(r[i].real()), update(r[i].imag()));
    }
  };
  remove_dc({});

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

  // Period flags of a detection whose sums were cleared at origin, for TRACK
  // From the take on the samples are busy, so the blocker moves only by the loud step on loud parts, and holds the
  // DC that the ingress removes while a gain step is busy when that DC is a block mean. Flags past the longest
  // search are left unknown.
  std::vector<char> flags;
  std::vector<cplx> held;
  std::vector<ModelSpan> busy;
  auto period_flags = [&](int origin, int trigger) {
    flags.assign(length, 0);
    if (!config.track) return;
    const int take = std::min(trigger + ModelTakeDelay + 1, length - 1);
    const int last = std::min(length - 1, trigger + 4 * config.search_timeout + 4 * (lag + n) + 4096);
    held.assign(r.begin(), r.begin() + last + 1);
    const double loud = std::ldexp(8.0, config.quant_shift);
    const double loud_step = std::ldexp(loud, -config.dc_shift);
    bool from_block = false;
    const cplx taken = config.packet_dc ? model_packet_dc(input, trigger, busy, lag, config, &from_block) : 0.0;
    cplx dc = input[take] - r[take];
    for (int i = take; i <= last; ++i) {
      held[i] = input[i] - dc;
      if ((from_block || !config.packet_dc) && model_in_gain_step(config, i)) {
        dc = model_removed_dc(config, taken, i);
        continue;
      }
      const bool settled = i + 1 >= (1 << config.dc_shift);
      const double weight = std::ldexp(1.0, -(settled ? config.dc_shift : model_settle_shift(i + 1)));
      auto update = [&](double y) {
        if (settled && (y >= loud || y < -loud)) return y >= 0.0 ? loud_step : -loud_step;
        return y * weight;
      };
      dc += cplx(update(held[i].real()), update(held[i].imag()));
    }
    model_period_flags(held, origin, trigger, last, lag, config, flags);
  };

  // Follow the detections before from for their front-end spans, each packet taken with the same length
  std::vector<cplx> d, p;

  // Record the take before the newest busy span, and remove DC again with it
  // Keep the front end open through a header wait that starts in the newest span, up to the next take
  // Keep it open also through the busy samples of a gain step that starts in it or up to ModelRestoreReach samples
  // after it, which is where the restore falls
  auto open_span = [&](int first, int last) {
    if (!busy.empty() && busy.back().last >= first) busy.back().last = first - 1;
    for (int before = -1; before != last;) {
      before = last;
      for (const std::pair<int, int>& wait : config.header_waits)
        if (wait.first <= last + 1 && wait.second > last) last = wait.second;
      for (const ModelDetectorStep& step : config.detector_steps)
        if (step.first >= first && step.first <= last + ModelRestoreReach && step.last - 1 > last)
          last = step.last - 1;
    }
    busy.push_back({first, last});
  };
  auto follow = [&](int trigger) {
    bool from_block = false;
    const cplx taken = config.packet_dc ? model_packet_dc(input, trigger, busy, lag, config, &from_block) : 0.0;
    busy.back().dc = taken;
    busy.back().reload = from_block;
    remove_dc(busy);
  };
  for (int search = 0; config.packet_dc && search < from;) {
    ModelPacket earlier;
    double detector_coarse = 0.0;
    earlier.trigger = detect(search, &detector_coarse);
    if (earlier.trigger < 0 || earlier.trigger >= from) break;
    p = model_packet_input(input, earlier.trigger, busy, lag, config);
    period_flags(search, earlier.trigger);
    const ModelOutcome outcome =
        model_acquire(p, earlier.trigger + 1, detector_coarse, air, config, earlier, d, &flags, &railed);
    if (outcome == ModelStreamEnd) break;
    const int last = outcome == ModelWindow ? earlier.window_start + 2 * n + symbols * air.symbol_length() - 1
                                            : earlier.ended;
    open_span(earlier.trigger + ModelTakeDelay + 1, last);
    follow(earlier.trigger);
    search = last + 1;
  }

  // Take triggers until one ends in a placed window
  int search = from;
  for (;;) {
    double detector_coarse = 0.0;
    packet.trigger = detect(search, &detector_coarse);
    if (packet.trigger < 0) return packet;
    p = model_packet_input(input, packet.trigger, busy, lag, config);
    period_flags(search, packet.trigger);
    const ModelOutcome outcome =
        model_acquire(p, packet.trigger + 1, detector_coarse, air, config, packet, d, &flags, &railed);
    if (outcome == ModelWindow) break;
    if (outcome == ModelStreamEnd) return packet;
    if (outcome == ModelNotConfirmed) ++packet.unconfirmed;
    else ++packet.no_lts;
    packet.attempts.push_back({packet.trigger, packet.ended, outcome == ModelNoLts, packet.sp_best_rho2});
    open_span(packet.trigger + ModelTakeDelay + 1, packet.ended);
    follow(packet.trigger);
    search = packet.ended + 1;
  }
  const int s = packet.window_start;
  packet.data_start = s + 2 * n + air.cp;
  if (s + 2 * n + symbols * air.symbol_length() >= length) return packet;

  // Range of window powers between the trigger and the window decision
  packet.power_low = 1e300;
  for (int first = packet.trigger; first + config.power_window <= s + n; ++first) {
    double sum = 0.0;
    for (int i = first; i < first + config.power_window; ++i) sum += std::norm(p[i]);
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
      out.push_back(model_output_tone(sym[bin] * std::conj(h[bin]) / (power + sigma2) *
                                      rotation(-(theta0 + theta1 * tone))));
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
