// Fine-timing span sums and tests of the correlator

#include <utility>

#include "../finetime_corr/corr_bench.h"

namespace {

using namespace corr_bench;

constexpr uint64_t WatchdogCycles = 4000000;

// Value that a code stands for, which keeps the 11 leading bits
uint64_t trunc(uint64_t value) {
  if (value < 1024) return value;
  const int shift = top_bit(value) - 10;
  return (value >> shift) << shift;
}

// Settings of one packet
struct Settings {
  int sp_field = 64;
  int lts_field = 64;
  uint32_t sp_threshold = 0x2000;
  uint32_t lts_threshold = 0x2000;
  uint32_t cand_threshold = 0x2000;
  int sp_span_log2 = 0;
  int lts_span_log2 = 0;
  TapTable sp{};
  TapTable lts{};
};

// Result with the span sums and tests
struct SpanResult : Result {
  uint64_t sp_code = 0;
  uint64_t sp_span_sum = 0, lts_span_sum = 0;
  bool sp_test_above = false, lts_test_above = false;
  int64_t sp_test_level = 0;
  uint64_t lts_test_value = 0;

  bool operator==(const SpanResult&) const = default;
};

std::string describe(const SpanResult& r) {
  char text[480];
  std::snprintf(text, sizeof text,
                "index %u line %d valid %d%d%d sp power %llu limit %llu level %lld code %llu above %d strong %d "
                "span sum %llu test above %d level %lld; lts power %llu above %d strong %d span sum %llu test above "
                "%d value %llu; cand above %d",
                r.index, r.line, r.sp_valid, r.lts_valid, r.cand_valid, (unsigned long long)r.sp_power,
                (unsigned long long)r.sp_limit, (long long)r.sp_level, (unsigned long long)r.sp_code, r.sp_above,
                r.sp_strong, (unsigned long long)r.sp_span_sum, r.sp_test_above, (long long)r.sp_test_level,
                (unsigned long long)r.lts_power, r.lts_above, r.lts_strong, (unsigned long long)r.lts_span_sum,
                r.lts_test_above, (unsigned long long)r.lts_test_value, r.cand_above);
  return text;
}

// Integer arithmetic of the correlator as the unit document specifies it
class Reference {
 public:
  void start(const Settings& settings) {
    settings_ = settings;
    line_.start(settings.sp_field, settings.lts_field);
    sp_terms_.clear();
    lts_terms_.clear();
    sp_product_ = uint64_t(settings.sp_threshold) * tap_energy(settings.sp, line_.sp_count());
    lts_product_ = uint64_t(settings.lts_threshold) * tap_energy(settings.lts, line_.lts_count());
    cand_product_ = uint64_t(settings.cand_threshold) * cand_energy_;
  }

  void load_candidate(const TapTable& taps, uint32_t energy) {
    cand_ = taps;
    cand_energy_ = energy;
    cand_product_ = uint64_t(settings_.cand_threshold) * cand_energy_;
  }

  // Result of one sample with its span sums, the terms of results that do not exist counting as zero
  SpanResult push(uint32_t index, int x_re, int x_im, bool a_cand, bool b_cand) {
    SpanResult out = correlate_sample(index, x_re, x_im, a_cand, b_cand);
    const uint64_t sp_term = out.sp_valid ? trunc(out.sp_power) : 0;
    const uint64_t lts_term = out.lts_valid ? trunc(out.lts_power) : 0;
    out.sp_span_sum = sp_base() + sp_term;
    out.lts_span_sum = lts_base() + lts_term;
    const uint64_t sp_span_limit = out.sp_limit << settings_.sp_span_log2;
    const uint64_t lts_span_limit = lts_limit_ << settings_.lts_span_log2;
    const bool sp_span = settings_.sp_span_log2 > 0, lts_span = settings_.lts_span_log2 > 0;

    // Tests in use: the span test, or the single result at a span of one
    out.sp_test_above = sp_span ? out.sp_valid && out.sp_span_sum > 0 && out.sp_span_sum >= sp_span_limit
                                : out.sp_above;
    out.lts_test_above = lts_span ? out.lts_valid && out.lts_span_sum > 0 && out.lts_span_sum >= lts_span_limit
                                  : out.lts_above;
    if (out.sp_valid) out.sp_test_level = sp_span ? code(out.sp_span_sum) - code(sp_span_limit) : out.sp_level;
    out.lts_test_value = lts_span ? out.lts_span_sum : out.lts_power;
    sp_terms_.push_back(sp_term);
    lts_terms_.push_back(lts_term);
    return out;
  }

  // Sums of the terms of the last W - 1 results, which the span unit hands to the next result
  uint64_t sp_base() const { return recent(sp_terms_, (1 << settings_.sp_span_log2) - 1); }
  uint64_t lts_base() const { return recent(lts_terms_, (1 << settings_.lts_span_log2) - 1); }

  SpanResult correlate_sample(uint32_t index, int x_re, int x_im, bool a_cand, bool b_cand) {
    SpanResult out;
    out.index = index;
    lts_limit_ = 0;

    if (!line_.push(x_re, x_im)) return out;
    out.line = true;

    // Results of both arrays
    const int sp_count = line_.sp_count(), lts_count = line_.lts_count();
    const uint64_t sp_energy = line_.window_energy(sp_count);
    const uint64_t lts_energy = line_.window_energy(lts_count);
    out.sp_valid = !a_cand && line_.fill() >= sp_count;
    out.lts_valid = !b_cand && line_.fill() >= lts_count;
    out.cand_valid = (a_cand || b_cand) && line_.fill() >= sp_count;
    if (out.sp_valid) {
      out.sp_power = Line::power(line_.correlate(settings_.sp, sp_count));
      out.sp_limit = Line::limit(sp_product_, sp_energy);
      out.sp_level = code(out.sp_power) - code(out.sp_limit);
      out.sp_code = uint64_t(code(out.sp_power));
      out.sp_above = out.sp_power > 0 && out.sp_power >= out.sp_limit;
      out.sp_strong = out.sp_power > 0 && out.sp_power >= 2 * out.sp_limit;
    }
    if (out.lts_valid) {
      out.lts_power = Line::power(line_.correlate(settings_.lts, lts_count));
      lts_limit_ = Line::limit(lts_product_, lts_energy);
      out.lts_above = out.lts_power > 0 && out.lts_power >= lts_limit_;
      out.lts_strong = out.lts_power > 0 && out.lts_power >= 2 * lts_limit_;
    }
    if (out.cand_valid) {
      const uint64_t value = Line::power(line_.correlate(cand_, sp_count));
      out.cand_above = value > 0 && value >= Line::limit(cand_product_, sp_energy);
    }
    return out;
  }

  int shift() const { return line_.shift(); }
  bool half() const { return line_.scaled() && line_.half(); }
  int sp_count() const { return line_.sp_count(); }
  int lts_count() const { return line_.lts_count(); }

 private:
  Settings settings_;
  Line line_;
  TapTable cand_{};
  uint64_t cand_energy_ = 0;
  uint64_t sp_product_ = 0, lts_product_ = 0, cand_product_ = 0;
  uint64_t lts_limit_ = 0;
  std::vector<uint64_t> sp_terms_, lts_terms_;

  static uint64_t recent(const std::vector<uint64_t>& terms, int count) {
    uint64_t sum = 0;
    for (int j = 0; j < count && j < int(terms.size()); ++j) sum += terms[terms.size() - 1 - j];
    return sum;
  }
};

class Bench : public Harness<SpanResult> {
 public:
  explicit Bench(VerilatedContext* context)
      : Harness(context, "finetime_metric", WatchdogCycles, describe), rng_(20261221) {
    reset();
  }

  uint64_t sp_results = 0, lts_results = 0, cand_results = 0, cand_above = 0;
  uint64_t wide_sp = 0, wide_lts = 0;  // results at or above 2^10, where the truncation acts
  uint64_t sp_span_above = 0, lts_span_above = 0;

  void start(const Settings& settings) {
    top_->sp_count = settings.sp_field;
    top_->lts_count = settings.lts_field;
    top_->sp_threshold = settings.sp_threshold;
    top_->lts_threshold = settings.lts_threshold;
    top_->cand_threshold = settings.cand_threshold;
    top_->sp_span_log2 = settings.sp_span_log2;
    top_->lts_span_log2 = settings.lts_span_log2;
    sp_span_on_ = settings.sp_span_log2 > 0;
    lts_span_on_ = settings.lts_span_log2 > 0;
    top_->sp_span_base = 0;
    top_->lts_span_base = 0;
    set_taps(top_->sp_taps, settings.sp);
    set_taps(top_->lts_taps, settings.lts);
    top_->start = 1;
    reference_.start(settings);
    restart();
    bases_.clear();
    tick();
    idle(2);
  }

  void load_candidate(const TapTable& taps) {
    const uint32_t energy = uint32_t(tap_energy(taps, reference_.sp_count()));
    set_taps(top_->cand_taps, taps);
    top_->cand_energy = energy;
    top_->cand_load = 1;
    reference_.load_candidate(taps, energy);
    tick();
    for (int waited = 0; !top_->cand_ready && waited < 200; ++waited) tick();
    check(top_->cand_ready, "cand_ready not high 200 cycles after cand_load");
  }

  // An untested result keeps its values and sums, and only its test flags are low
  void sample(uint32_t index, int re, int im, bool a_cand, bool b_cand, int gap, bool sp_tested = true,
              bool lts_tested = true) {
    SpanResult want = reference_.push(index, re, im, a_cand, b_cand);
    want.sp_test_above = want.sp_test_above && sp_tested;
    want.lts_test_above = want.lts_test_above && lts_tested;
    want.cand_above = want.cand_above && sp_tested;
    schedule_tested(sp_tested, lts_tested);
    drive_sample(index, re, im, a_cand, b_cand, want);
    bases_.push_back({reference_.sp_base(), reference_.lts_base()});
    tick();
    idle(gap - 1);
  }

  int shift() const { return reference_.shift(); }
  bool half() const { return reference_.half(); }
  int sp_count() const { return reference_.sp_count(); }
  int lts_count() const { return reference_.lts_count(); }
  std::mt19937_64& rng() { return rng_; }

 private:
  std::mt19937_64 rng_;
  Reference reference_;
  std::deque<std::pair<uint64_t, uint64_t>> bases_;  // bases for the result after each sample's own
  bool sp_span_on_ = false, lts_span_on_ = false;

  SpanResult seen() const override {
    SpanResult r;
    static_cast<Result&>(r) = read_result(*top_);
    r.sp_code = top_->sp_code;
    r.sp_span_sum = top_->sp_span_sum;
    r.lts_span_sum = top_->lts_span_sum;
    r.sp_test_above = top_->sp_test_above;
    r.lts_test_above = top_->lts_test_above;
    r.sp_test_level = int64_t(uint64_t(top_->sp_test_level) << 46) >> 46;
    r.lts_test_value = top_->lts_test_value;
    return r;
  }

  void accept(const SpanResult& want) override {
    // Hand over the bases of the next result once this one is out
    if (!bases_.empty()) {
      top_->sp_span_base = bases_.front().first;
      top_->lts_span_base = bases_.front().second;
      bases_.pop_front();
    }
    sp_results += want.sp_valid;
    lts_results += want.lts_valid;
    cand_results += want.cand_valid;
    cand_above += want.cand_above;
    wide_sp += want.sp_valid && want.sp_power >= 1024;
    wide_lts += want.lts_valid && want.lts_power >= 1024;
    sp_span_above += want.sp_test_above && sp_span_on_;
    lts_span_above += want.lts_test_above && lts_span_on_;
  }
};

// Quantize 64 samples of a periodic waveform to 4-bit taps, full scale on the largest part

// Candidate threshold of a short-preamble span: SP_THRESHOLD times W_sp, limited to 16 bits
uint32_t span_threshold(uint32_t threshold, int sp_span) { return std::min(65535u, threshold << sp_span); }

// Single samples of chosen value between zeros, so that |c|^2 = |x|^2 |t|^2 walks across octave edges
void run_edges(Bench& bench) {
  Settings settings;
  settings.sp_field = 8;
  settings.lts_field = 8;
  settings.sp_threshold = 0x0C00;
  settings.lts_threshold = 0x0001;
  settings.cand_threshold = span_threshold(0x0C00, 2);
  settings.sp_span_log2 = 2;
  settings.lts_span_log2 = 3;
  for (Tap& tap : settings.sp) tap = {1, 0};
  for (Tap& tap : settings.lts) tap = {1, -1};
  bench.start(settings);

  // Scale samples of zero keep the shift at 0
  uint32_t index = 0;
  for (int i = 0; i < ScaleSamples; ++i) bench.sample(index++, 0, 0, false, false, 8);
  const std::vector<std::pair<int, int>> values = {
      {0, 0},     {1, 0},       {31, 8},     {32, 0},     {31, 9},     {45, 0},      {45, 5},      {64, 0},
      {63, 9},    {90, 7},      {181, 0},    {181, 1},    {255, 32},   {256, 0},     {362, 1},     {511, 511},
      {1023, 1},  {1024, 0},    {1448, 1448}, {2047, 0},  {2047, 2047}, {-2048, 0},  {-1, -1},     {-1500, 700},
      {1234, -5}, {-777, 1777}, {3, 4},      {12, 1021},  {700, -1900}, {2047, -2047}};
  for (const auto& value : values) {
    bench.sample(index++, value.first, value.second, false, false, 8);
    for (int k = 0; k < 7; ++k) bench.sample(index++, 0, 0, false, false, 8 + k % 3);
  }
  std::mt19937_64& rng = bench.rng();
  std::uniform_int_distribution<int> part(-2048, 2047);
  std::uniform_int_distribution<int> bits(0, 11);
  for (int i = 0; i < 1500; ++i) {
    const int scale = 1 << bits(rng);
    bench.sample(index++, part(rng) % scale, part(rng) % scale, false, false, 8 + i % 5);
  }
  bench.idle(ResultLatency + 2);
  std::printf("packet octave_edges: %zu single values and 1,500 random samples of 1 to 12 bits, shift %d\n",
              values.size(), bench.shift());
}

// One packet: noise, a preamble, two training symbols after a gain step, then noise, with candidates
struct PacketPlan {
  const char* name;
  int sp_field, lts_field;
  uint32_t sp_threshold, lts_threshold;
  int sp_span;   // SP_SPAN, which also sets the candidate threshold
  int lts_span;  // log2 of the LTS span
  int period;
  double level;
  double step_db;
  int periods;
  bool candidate;
  bool masked;  // random short-preamble and LTS test masks
};

void run_packet(Bench& bench, const PacketPlan& plan, uint32_t first_index) {
  std::mt19937_64& rng = bench.rng();
  const std::vector<std::complex<double>> preamble = periodic_wave(plan.period, rng);
  const std::vector<std::complex<double>> training = periodic_wave(256, rng);
  Settings settings;
  settings.sp_field = plan.sp_field;
  settings.lts_field = plan.lts_field;
  settings.sp_threshold = plan.sp_threshold;
  settings.lts_threshold = plan.lts_threshold;
  settings.cand_threshold = span_threshold(plan.sp_threshold, plan.sp_span);
  settings.sp_span_log2 = plan.sp_span;
  settings.lts_span_log2 = plan.lts_span;
  settings.sp = quantize(preamble);
  settings.lts = quantize(training);
  bench.start(settings);
  const uint64_t sp_before = bench.sp_span_above, lts_before = bench.lts_span_above;

  std::normal_distribution<double> normal(0.0, 1.0);
  std::uniform_int_distribution<int> gap(8, 12);
  std::uniform_real_distribution<double> uniform(0.0, 1.0);
  std::vector<std::complex<double>> wave(40, 0.0);
  for (int p = 0; p < plan.periods; ++p) wave.insert(wave.end(), preamble.begin(), preamble.end());
  const size_t step_at = wave.size();
  for (int copy = 0; copy < 2; ++copy) wave.insert(wave.end(), training.begin(), training.end());
  for (int i = 0; i < 100; ++i) wave.push_back(0.0);
  const double noise = plan.level / 8.0;
  const double step = std::pow(10.0, plan.step_db / 20.0);
  bool loaded = false;
  for (size_t i = 0; i < wave.size(); ++i) {
    const double gain = i >= step_at ? step : 1.0;

    // The derotator halves every sample after the scale samples of a loud packet
    const double scale = bench.half() ? 0.5 : 1.0;
    const std::complex<double> value =
        scale * gain * (wave[i] * plan.level + std::complex<double>(normal(rng), normal(rng)) * noise);
    auto part = [](double v) { return int(std::clamp(std::lround(v), -32768L, 32767L)); };
    if (plan.candidate && !loaded && i == step_at / 3) {
      bench.load_candidate(settings.sp);
      loaded = true;
    }
    bool a_cand = false, b_cand = false;
    if (loaded && uniform(rng) < 0.5) (uniform(rng) < 0.5 ? a_cand : b_cand) = true;
    bool sp_tested = true, lts_tested = true;
    if (plan.masked) {
      sp_tested = uniform(rng) < 0.7;
      lts_tested = uniform(rng) < 0.7;
    }
    bench.sample((first_index + uint32_t(i)) & 0xFFFFF, part(value.real()), part(value.imag()), a_cand, b_cand,
                 gap(rng), sp_tested, lts_tested);
  }
  bench.idle(ResultLatency + 2);
  std::printf("packet %s: L %d, level %.0f, shift %d, M_sp %d, M_lts %d, W_sp %d, W %d, candidate threshold 0x%04x, "
              "span results above: %llu short preamble, %llu LTS\n",
              plan.name, plan.period, plan.level, bench.shift(), bench.sp_count(), bench.lts_count(), 1 << plan.sp_span,
              1 << plan.lts_span, span_threshold(plan.sp_threshold, plan.sp_span),
              (unsigned long long)(bench.sp_span_above - sp_before),
              (unsigned long long)(bench.lts_span_above - lts_before));
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->randReset(2);
  Bench bench(context.get());

  // Octave edges of the truncation and code, then packets at the span settings of the dispersive configuration
  // The bench forms the bases that the span unit would hand over, so every sum, test and level is compared.
  run_edges(bench);
  const std::vector<PacketPlan> plans = {
      {"span_cp32", 64, 32, 0x0C00, 0x11E6, 2, 3, 64, 2000.0, -6.0, 10, true, false},
      {"span_cp256", 64, 64, 0x0C00, 0x05C0, 2, 6, 64, 9000.0, 0.0, 8, true, false},
      {"span_clipped", 64, 64, 0x0C00, 0x0780, 2, 4, 64, 30000.0, -20.0, 6, true, false},
      {"span_threshold_limit", 64, 64, 0x7000, 0x08F3, 3, 5, 64, 600.0, 12.0, 6, true, false},
      {"span_short_taps", 16, 8, 0x0C00, 0x067A, 1, 1, 32, 150.0, 20.0, 12, true, false},
      {"span_single", 64, 64, 0x2000, 0x2000, 0, 0, 128, 6.0, 0.0, 5, false, false},
      {"span_masked", 64, 32, 0x0C00, 0x11E6, 2, 3, 64, 2000.0, -6.0, 10, true, true},
      {"single_masked", 32, 32, 0x2000, 0x2000, 0, 0, 32, 2000.0, 0.0, 12, true, true},
  };
  uint32_t index = 0xFFE00;
  for (const PacketPlan& plan : plans) {
    run_packet(bench, plan, index);
    index = (index + 4000) & 0xFFFFF;
  }

  std::printf("%llu results compared: %llu short-preamble (%llu at or above 2^10, %llu spans above), %llu LTS "
              "(%llu at or above 2^10, %llu spans above), %llu candidate (%llu above)\n",
              (unsigned long long)bench.compared, (unsigned long long)bench.sp_results,
              (unsigned long long)bench.wide_sp, (unsigned long long)bench.sp_span_above,
              (unsigned long long)bench.lts_results, (unsigned long long)bench.wide_lts,
              (unsigned long long)bench.lts_span_above, (unsigned long long)bench.cand_results,
              (unsigned long long)bench.cand_above);
  if (bench.errors != 0) {
    std::printf("FAIL finetime_metric: %d checks failed\n", bench.errors);
    return 1;
  }
  if (bench.compared == 0 || bench.wide_sp == 0 || bench.wide_lts == 0 || bench.cand_above == 0 ||
      bench.sp_span_above == 0 || bench.lts_span_above == 0) {
    std::printf("FAIL finetime_metric: the stimulus did not reach every test\n");
    return 1;
  }
  std::printf("PASS finetime_metric\n");
  return 0;
}
