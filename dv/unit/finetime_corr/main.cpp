// Fine-timing correlator unit test

#include "corr_bench.h"

namespace {

using namespace corr_bench;

constexpr uint64_t WatchdogCycles = 2000000;

// Correlator settings of one packet
struct Settings {
  int sp_field = 64;
  int lts_field = 64;
  uint32_t sp_threshold = 0x2000;
  uint32_t lts_threshold = 0x2000;
  TapTable sp{};
  TapTable lts{};
};

std::string describe(const Result& r) {
  char text[256];
  std::snprintf(text, sizeof text,
                "index %u line %d valid sp/lts/cand %d%d%d sp_power %llu limit %llu level %lld above %d strong %d "
                "lts_power %llu above %d strong %d cand_above %d",
                r.index, r.line, r.sp_valid, r.lts_valid, r.cand_valid, (unsigned long long)r.sp_power,
                (unsigned long long)r.sp_limit, (long long)r.sp_level, r.sp_above, r.sp_strong,
                (unsigned long long)r.lts_power, r.lts_above, r.lts_strong, r.cand_above);
  return text;
}

// Threshold tests of the correlator as specified
class Reference {
 public:
  void start(const Settings& settings) {
    settings_ = settings;
    line_.start(settings.sp_field, settings.lts_field);
    sp_product_ = uint64_t(settings.sp_threshold) * tap_energy(settings.sp, line_.sp_count());
    lts_product_ = uint64_t(settings.lts_threshold) * tap_energy(settings.lts, line_.lts_count());
    cand_product_ = uint64_t(settings.sp_threshold) * cand_energy_;
  }

  void load_candidate(const TapTable& taps, uint32_t energy) {
    cand_ = taps;
    cand_energy_ = energy;
    cand_product_ = uint64_t(settings_.sp_threshold) * cand_energy_;
  }

  int shift() const { return line_.shift(); }
  bool half() const { return line_.half(); }
  bool scaled() const { return line_.scaled(); }
  int sp_count() const { return line_.sp_count(); }
  int lts_count() const { return line_.lts_count(); }

  Result push(uint32_t index, int x_re, int x_im, bool a_cand, bool b_cand) {
    Result out;
    out.index = index;
    if (!line_.push(x_re, x_im)) return out;
    out.line = true;

    // Array A: short preamble or candidate, array B: LTS or candidate
    const int sp_count = line_.sp_count(), lts_count = line_.lts_count();
    const uint64_t sp_energy = line_.window_energy(sp_count);
    const uint64_t lts_energy = line_.window_energy(lts_count);
    const bool sp_full = line_.fill() >= sp_count;
    const bool lts_full = line_.fill() >= lts_count;
    out.sp_valid = !a_cand && sp_full;
    out.lts_valid = !b_cand && lts_full;
    out.cand_valid = (a_cand || b_cand) && sp_full;
    if (out.sp_valid) {
      out.sp_power = Line::power(line_.correlate(settings_.sp, sp_count));
      out.sp_limit = Line::limit(sp_product_, sp_energy);
      out.sp_level = code(out.sp_power) - code(out.sp_limit);
      test(out.sp_power, sp_product_, sp_energy, out.sp_above, out.sp_strong);
    }
    if (out.lts_valid) {
      out.lts_power = Line::power(line_.correlate(settings_.lts, lts_count));
      test(out.lts_power, lts_product_, lts_energy, out.lts_above, out.lts_strong);
    }
    if (out.cand_valid) {
      bool strong = false;
      test(Line::power(line_.correlate(cand_, sp_count)), cand_product_, sp_energy, out.cand_above, strong);
    }
    return out;
  }

 private:
  Settings settings_;
  Line line_;
  TapTable cand_{};
  uint64_t cand_energy_ = 0;
  uint64_t sp_product_ = 0, lts_product_ = 0, cand_product_ = 0;

  static void test(uint64_t value, uint64_t product, uint64_t energy, bool& above, bool& strong) {
    const uint64_t threshold = Line::limit(product, energy);
    above = value > 0 && value >= threshold;
    strong = value > 0 && value >= 2 * threshold;
  }
};

// Quantize the first 64 samples of a waveform to 4-bit taps, full scale on the largest part

TapTable random_taps(std::mt19937_64& rng) {
  std::uniform_int_distribution<int> part(-8, 7);
  TapTable taps;
  for (Tap& tap : taps) tap = {part(rng), part(rng)};
  return taps;
}

// One packet of stimulus
struct PacketPlan {
  const char* name;
  int sp_field, lts_field;
  uint32_t sp_threshold, lts_threshold;
  int period;          // short-preamble period L
  double level;        // rms per part of the preamble, LSB
  double step_db;      // gain change after the preamble
  int periods;         // short-preamble periods
  int noise_lead;      // noise samples before the preamble
  bool random_taps;    // taps not matched to the preamble
  bool candidate;      // load candidate taps and use both arrays for candidates
};

class Bench : public Harness<Result> {
 public:
  explicit Bench(VerilatedContext* context)
      : Harness(context, "finetime_corr", WatchdogCycles, describe), rng_(20261220) {
    reset();
  }

  uint64_t sp_above = 0, sp_strong = 0, lts_above = 0, lts_strong = 0, cand_above = 0, cand_results = 0;
  uint64_t clipped = 0;
  uint64_t half_samples = 0;

  // Start a packet, dropping whatever is in flight
  void start(const Settings& settings) {
    top_->sp_count = settings.sp_field;
    top_->lts_count = settings.lts_field;
    top_->sp_threshold = settings.sp_threshold;
    top_->cand_threshold = settings.sp_threshold;
    top_->lts_threshold = settings.lts_threshold;
    set_taps(top_->sp_taps, settings.sp);
    set_taps(top_->lts_taps, settings.lts);
    top_->start = 1;
    reference_.start(settings);
    restart();
    tick();
  }

  void load_candidate(const TapTable& taps) {
    const uint32_t energy = uint32_t(tap_energy(taps, reference_.sp_count()));
    set_taps(top_->cand_taps, taps);
    top_->cand_energy = energy;
    top_->cand_load = 1;
    reference_.load_candidate(taps, energy);
    tick();
    check(!top_->cand_ready, "cand_ready high in the cycle after cand_load");
    int waited = 0;
    while (!top_->cand_ready && waited < 200) {
      tick();
      ++waited;
    }
    check(top_->cand_ready, "cand_ready not high 200 cycles after cand_load");
    cand_ready_cycles_ = std::max(cand_ready_cycles_, waited + 1);
  }

  // One sample strobe followed by a random gap. The packet's scale flag must be in place at every line sample.
  void sample(uint32_t index, int re, int im, bool a_cand, bool b_cand, int gap) {
    const bool want_half = reference_.scaled() && reference_.half();
    check(bool(top_->half_scale) == want_half, "half_scale " + std::to_string(top_->half_scale) + " at sample " +
                                                   std::to_string(index) + ", expected " + std::to_string(want_half));
    if (want_half) ++half_samples;
    drive_sample(index, re, im, a_cand, b_cand, reference_.push(index, re, im, a_cand, b_cand));
    tick();
    idle(gap - 1);
  }

  int shift() const { return reference_.shift(); }
  bool half() const { return reference_.scaled() && reference_.half(); }
  int sp_count() const { return reference_.sp_count(); }
  int lts_count() const { return reference_.lts_count(); }
  int cand_ready_cycles() const { return cand_ready_cycles_; }
  std::mt19937_64& rng() { return rng_; }

 private:
  std::mt19937_64 rng_;
  Reference reference_;
  int cand_ready_cycles_ = 0;

  Result seen() const override { return read_result(*top_); }

  void accept(const Result& want) override {
    sp_above += want.sp_above;
    sp_strong += want.sp_strong;
    lts_above += want.lts_above;
    lts_strong += want.lts_strong;
    cand_above += want.cand_above;
    cand_results += want.cand_valid;
  }
};

// Run one packet of stimulus through the correlator and the reference
void run_packet(Bench& bench, const PacketPlan& plan, uint32_t first_index, bool restart_in_flight) {
  std::mt19937_64& rng = bench.rng();
  const std::vector<std::complex<double>> preamble = periodic_wave(plan.period, rng);
  const std::vector<std::complex<double>> training = periodic_wave(256, rng);
  Settings settings;
  settings.sp_field = plan.sp_field;
  settings.lts_field = plan.lts_field;
  settings.sp_threshold = plan.sp_threshold;
  settings.lts_threshold = plan.lts_threshold;
  settings.sp = plan.random_taps ? random_taps(rng) : quantize(preamble);
  settings.lts = plan.random_taps ? random_taps(rng) : quantize(training);

  // A start with a sample still in flight drops its result
  if (restart_in_flight) bench.sample(first_index - 1, 1000, -1000, false, false, 5);
  bench.start(settings);
  bench.idle(std::uniform_int_distribution<int>(1, 4)(rng));

  // Samples: noise, the preamble, the training symbol head after a gain step, then noise
  std::normal_distribution<double> normal(0.0, 1.0);
  std::uniform_int_distribution<int> gap(8, 12);
  std::uniform_real_distribution<double> uniform(0.0, 1.0);
  std::vector<std::complex<double>> wave;
  for (int i = 0; i < plan.noise_lead; ++i) wave.push_back(0.0);
  for (int p = 0; p < plan.periods; ++p) wave.insert(wave.end(), preamble.begin(), preamble.end());
  const size_t step_at = wave.size();
  for (int copy = 0; copy < 2; ++copy) wave.insert(wave.end(), training.begin(), training.end());
  for (int i = 0; i < 100; ++i) wave.push_back(0.0);
  const double noise = plan.level / 10.0;
  const double step = std::pow(10.0, plan.step_db / 20.0);
  bool candidate_loaded = false;
  for (size_t i = 0; i < wave.size(); ++i) {
    const double gain = i >= step_at ? step : 1.0;
    // The derotator halves every sample after the scale samples of a loud packet
    const double scale = bench.half() ? 0.5 : 1.0;
    const std::complex<double> value =
        scale * gain * (wave[i] * plan.level + std::complex<double>(normal(rng), normal(rng)) * noise);
    auto part = [&](double v) {
      const long q = std::lround(v);
      if (q > 32767 || q < -32768) ++bench.clipped;
      return int(std::clamp(q, -32768L, 32767L));
    };

    // Candidate taps arrive part way through the preamble, then both arrays take candidates
    if (plan.candidate && !candidate_loaded && i == step_at / 4) {
      bench.load_candidate(plan.random_taps ? random_taps(rng) : settings.sp);
      candidate_loaded = true;
    }
    bool a_cand = false, b_cand = false;
    if (candidate_loaded && uniform(rng) < 0.6) (uniform(rng) < 0.5 ? a_cand : b_cand) = true;
    bench.sample((first_index + uint32_t(i)) & 0xFFFFF, part(value.real()), part(value.imag()), a_cand, b_cand,
                 gap(rng));
  }
  bench.idle(ResultLatency + 2);
  std::printf("packet %s: L %d, level %.0f LSB rms, shift %d%s, M_sp %d, M_lts %d, %zu samples, step %+.0f dB%s%s\n",
              plan.name, plan.period, plan.level, bench.shift(), bench.half() ? " at half scale" : "",
              bench.sp_count(), bench.lts_count(), wave.size(),
              plan.step_db, plan.candidate ? ", candidates" : "",
              restart_in_flight ? ", start with a sample in flight" : "");
}

// Results exactly on the threshold and on twice the threshold
// With every tap 1 and 16 equal samples in the window, |c|^2 = E·P/4, so rho^2 = 0.25 gives T = |c|^2 and
// rho^2 = 0.125 gives 2T = |c|^2.
void run_boundary(Bench& bench) {
  Settings settings;
  settings.sp_field = 64;
  settings.lts_field = 64;
  settings.sp_threshold = 0x4000;
  settings.lts_threshold = 0x2000;
  for (Tap& tap : settings.sp) tap = {1, 0};
  for (Tap& tap : settings.lts) tap = {1, 0};
  bench.start(settings);
  bench.idle(1);
  const uint64_t above_before = bench.sp_above, strong_before = bench.lts_strong;
  for (int i = 0; i < 200; ++i) {
    const bool on = i >= 36 && i < 52;
    bench.sample(uint32_t(i), on ? 100 : 0, 0, false, false, 8);
  }
  bench.idle(ResultLatency + 2);
  const uint64_t above = bench.sp_above - above_before, strong = bench.lts_strong - strong_before;
  std::printf("packet boundary: %llu short-preamble results on the threshold, %llu LTS results on twice the "
              "threshold\n",
              (unsigned long long)above, (unsigned long long)strong);

  // Full windows that hold all 16 samples end with samples 79 to 99
  bench.check(above == 21 && strong == 21, "boundary packet: expected 21 results on the threshold of each kind");
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->randReset(2);
  Bench bench(context.get());

  // Packets of changing level, tap counts, thresholds and periods
  const std::vector<PacketPlan> plans = {
      {"quiet_then_loud", 64, 64, 0x2000, 0x2000, 64, 60.0, 40.0, 12, 40, false, false},
      {"loud_clipped", 64, 64, 0x2000, 0x2000, 64, 9000.0, 12.0, 12, 0, false, false},
      {"nominal_step_down", 64, 32, 0x4000, 0x1000, 64, 2000.0, -12.0, 10, 0, false, true},
      {"period_128", 64, 64, 0x2000, 0x2000, 128, 700.0, 6.0, 8, 0, false, true},
      {"odd_counts", 37, 57, 0x0800, 0x8000, 64, 300.0, 0.0, 10, 0, false, false},
      {"short_taps", 0, 9, 0xFFFF, 0x0001, 32, 5000.0, -20.0, 16, 10, false, true},
      {"random_taps", 127, 127, 0x2000, 0x2000, 64, 25000.0, 0.0, 6, 0, true, true},
      {"full_scale", 64, 64, 0x1000, 0x1000, 64, 14000.0, -27.0, 10, 0, false, true},
      {"saturated", 64, 48, 0x2000, 0x2000, 64, 60000.0, -30.0, 6, 0, false, false},
      {"mid_level", 24, 64, 0x3000, 0x2000, 128, 1100.0, 3.0, 8, 0, false, true},
      {"tiny", 16, 40, 0x2000, 0x4000, 128, 8.0, 30.0, 6, 30, false, false},
  };
  run_boundary(bench);
  uint32_t index = 0xFFF00;
  for (size_t p = 0; p < plans.size(); ++p) {
    run_packet(bench, plans[p], index, p % 3 == 1);
    index = (index + 3000) & 0xFFFFF;
  }

  std::printf("%llu results compared, %llu with a candidate; above/strong: short preamble %llu/%llu, LTS %llu/%llu, "
              "candidate above %llu; %llu clipped input parts; cand_ready at most %d cycles after cand_load\n",
              (unsigned long long)bench.compared, (unsigned long long)bench.cand_results,
              (unsigned long long)bench.sp_above, (unsigned long long)bench.sp_strong,
              (unsigned long long)bench.lts_above, (unsigned long long)bench.lts_strong,
              (unsigned long long)bench.cand_above, (unsigned long long)bench.clipped, bench.cand_ready_cycles());
  if (bench.errors != 0) {
    std::printf("FAIL finetime_corr: %d checks failed\n", bench.errors);
    return 1;
  }
  std::printf("%llu samples at half scale\n", (unsigned long long)bench.half_samples);
  if (bench.compared == 0 || bench.sp_above == 0 || bench.lts_above == 0 || bench.cand_above == 0 ||
      bench.half_samples == 0) {
    std::printf("FAIL finetime_corr: the stimulus did not reach every threshold test\n");
    return 1;
  }
  std::printf("PASS finetime_corr\n");
  return 0;
}
