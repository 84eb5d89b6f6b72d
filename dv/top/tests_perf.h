// Performance sweep runs

constexpr double PerfCarrierLimit = 36600.0;
constexpr double PerfLossLimit = 0.5;
constexpr int PerfMinPackets = 20;

// Listen time before the first packet
// The detector's blocker settles on the first sample whatever the DC offset, so the first block of the packet DC
// estimate is not loud and the first trusted block ends 512 + L + W + K + 1 samples after enable.
constexpr double PerfLeadIn = 1500.0;

double perf_arg(const std::string& name, double fallback) {
  const std::string text = plusarg(name);
  return text.empty() ? fallback : std::stod(text);
}

// One receiver's stream in a sweep point
struct PerfStream {
  int n = 128;
  int cp = 32;
  int lag = 64;  // short-preamble period L
  int profile = 0;  // 0 AWGN, 1 RMS delay spread CP/8, 2 CP/4
  double snr_db = 20.0;
  std::vector<double> carriers;  // per packet, Hz
  double ppm = 0.0;              // sampling offset, NaN to follow each packet's carrier
  cplx dc = 0.0;
  int packets = 6;
  int length = 6;
  int header_symbols = HeaderSymbols;
  int smooth = 0;
  int gap = 400;
};

// Build the packets and stream of one receiver, each packet with its own carrier
void perf_prepare(Bench& bench, int r, const PerfStream& plan, uint64_t seed) {
  RxAgent& a = bench.rx[r];
  a.active = true;
  a.air = make_air_interface(plan.n, plan.cp, plan.n / 4, seed * 7 + r, plan.lag);
  a.header_symbols = plan.header_symbols;
  a.smooth = plan.smooth;
  a.loop_gain = 64;
  a.agc = false;
  a.decoder_delay = 30 + 17 * r;
  a.ready_probability = 0.8;
  a.stall_max = 6;
  a.lengths.assign(plan.packets, plan.length);
  a.channel = ChannelConfig();
  a.channel.snr_db = plan.snr_db;
  a.channel.carrier_hz = plan.carriers.at(0);
  a.channel.sample_ppm = std::isnan(plan.ppm) ? plan.carriers.at(0) / 915.0e6 * 1.0e6 : plan.ppm;
  a.channel.profile = plan.profile;
  a.channel.max_delay = plan.cp;
  if (plan.profile) a.channel.delay_spread = exponential_decay(plan.cp / (plan.profile == 1 ? 8.0 : 4.0), plan.cp);
  a.channel.dc = plan.dc;

  // Place the packets at fractional starts
  std::mt19937_64 rng(seed * 977 + r);
  std::uniform_real_distribution<double> fraction(0.0, 1.0);
  a.packets.clear();
  a.starts.clear();
  double at = PerfLeadIn + 17.0 * r + fraction(rng);
  for (int j = 0; j < plan.packets; ++j) {
    a.packets.push_back(make_packet(a.air, plan.length, seed * 1000 + r * 100 + j));
    a.starts.push_back(at);
    at += double(a.packets.back().wave.size()) + plan.gap + fraction(rng);
  }

  // Noise, DC and the channel taps first, then every packet through the same taps
  // The noise runs on for two symbols after the last gap, so that a late window of the last packet still closes
  // with the input running instead of waiting for STALL_TIMEOUT.
  a.received = render_stream({}, int(at) + 2 * (plan.n + plan.cp) + 200, a.channel, seed * 31 + r);
  for (int j = 0; j < plan.packets; ++j) {
    const double carrier = plan.carriers.at(j % plan.carriers.size());
    const double ppm = std::isnan(plan.ppm) ? carrier / 915.0e6 * 1.0e6 : plan.ppm;
    add_packet(a.received.samples, a.packets[j].wave, a.starts[j], a.channel, a.received.taps, carrier, ppm,
                    seed * 53 + r * 7 + j);
  }
  const double noise_per_part = std::sqrt(a.received.noise_variance / 2.0);
  a.quant_shift = std::clamp(int(std::floor(std::log2(noise_per_part))), 0, 15);

  Scoreboard& sb = a.scoreboard;
  sb.air = &a.air;
  sb.header_symbols = a.header_symbols;
  sb.verbose = has_plusarg("verbose");
  sb.max_extra_records = 1000000;
  sb.expected.assign(plan.packets, {plan.length, 0});
  sb.on_header_done = [&bench, &a](int pkt) {
    a.replies.push_back({bench.cycle + uint64_t(a.decoder_delay), pkt, a.lengths.at(0)});
  };
  std::printf("rx%d: N %d, CP %d, L %d, smoothing %d, %.1f dB, ", r, plan.n, plan.cp, plan.lag, plan.smooth,
              plan.snr_db);
  if (plan.profile)
    std::printf("%zu-tap exponential profile (decay %.2f samples, RMS delay spread %.2f samples after the cut), ",
                a.received.taps.size(), a.channel.delay_spread,
                exponential_rms(a.channel.delay_spread, a.channel.max_delay));
  else
    std::printf("AWGN, ");
  if (plan.carriers.size() == 1)
    std::printf("carrier %+.0f Hz, sampling %+.1f ppm, ", plan.carriers[0], a.channel.sample_ppm);
  else
    std::printf("carriers spread over +-%.0f Hz, sampling offset of each carrier, ", PerfCarrierLimit);
  if (plan.dc != 0.0) std::printf("DC %+.0f%+.0fj, ", plan.dc.real(), plan.dc.imag());
  std::printf("%d packets of %d symbols, QUANT_SHIFT %d, %zu samples\n", plan.packets, plan.length, a.quant_shift,
              a.received.samples.size());
}

// Fine-timing registers of a sweep receiver: the configuration for dispersive channels at its CP, which the
// plusargs of the fields can replace
FtDispersive perf_registers(const AirInterface& air) { return ft_dispersive_args(ft_dispersive(air)); }

// DET_CFG.WINDOW of a sweep receiver, the common value unless +det_window gives one
int perf_det_window() { return int(perf_arg("det_window", DetWindow)); }

// Model settings of a sweep receiver
ModelConfig perf_model_config(const RxAgent& a) {
  ModelConfig config = model_config(a);
  config.window = perf_det_window();
  ft_dispersive_model(config, perf_registers(a.air));
  return config;
}

// Configure like bring_up() with the fine-timing registers of each CP, after checking that AGC_CFG leaves reset as
// specified
bool perf_bring_up(Bench& bench, const std::vector<int>& receivers) {
  for (int r : receivers) bench.check(r, MGO_AGC_CFG, MGO_AGC_CFG_RESET);
  std::string note = " with DET_CFG.WINDOW " + std::to_string(perf_det_window()) + ",";
  for (int r : receivers) note += " rx" + std::to_string(r) + " " + ft_dispersive_text(perf_registers(bench.rx[r].air));
  return bring_up(
      bench, receivers,
      [&](int r) {
        const uint32_t base = uint32_t(r) * MGO_RX_STRIDE;
        for (ApbOp& op : bench.apb_queue)
          if (op.write && op.addr == base + MGO_DET_CFG)
            op.data = (op.data & ~MGO_DET_CFG_WINDOW_MASK) | MGO_FIELD_SET(MGO_DET_CFG_WINDOW, perf_det_window());
        ft_dispersive_writes(bench, r, perf_registers(bench.rx[r].air));
      },
      note);
}

// Run until every stream has ended and the output has been quiet for 20,000 cycles
bool perf_run_to_end(Bench& bench) {
  return bench.run_until(
      [&] {
        for (const RxAgent& a : bench.rx)
          if (a.active && (!a.input_done() || bench.cycle < std::max(a.input_end_cycle, a.last_beat_cycle) + 20000))
            return false;
        return true;
      },
      "the end of every stream");
}

// Sent packet of each end record, matched on the record's first data window
// A record belongs to the last sent packet that starts before that window. Returns -1 for a sent packet without one.
std::vector<int> perf_match(Bench& bench, int r) {
  RxAgent& a = bench.rx[r];
  std::vector<int> owner(a.starts.size(), -1);
  for (size_t k = 0; k < a.scoreboard.results.size(); ++k) {
    const Record& record = a.scoreboard.results[k].record;
    if (!record.end) continue;
    int j = int(a.starts.size()) - 1;
    while (j > 0 && a.starts[j] > double(record.window_start)) --j;
    if (owner[j] >= 0) bench.fail("rx" + std::to_string(r) + " sent packet " + std::to_string(j) + " closed twice");
    owner[j] = int(k);
  }
  return owner;
}

// First data window of the sent packet, through the first path, in input samples
double perf_symbol_start(const RxAgent& a, size_t j, double ppm) {
  return a.starts[j] + double(a.packets[j].data_start + a.air.cp) / (1.0 + ppm * 1e-6);
}

// Signal and error energies of the tones of one packet
struct PerfEnergy {
  double signal = 0.0;
  double error = 0.0;
};

PerfEnergy perf_energy(const std::vector<std::vector<cplx>>& got, const std::vector<std::vector<cplx>>& sent) {
  PerfEnergy out;
  for (size_t m = 0; m < got.size() && m < sent.size(); ++m)
    for (size_t i = 0; i < got[m].size() && i < sent[m].size(); ++i) {
      out.signal += std::norm(sent[m][i]);
      out.error += std::norm(got[m][i] - sent[m][i]);
    }
  return out;
}

// Error energy on one data tone of a packet
PerfEnergy perf_tone_energy(const std::vector<std::vector<cplx>>& got, const std::vector<std::vector<cplx>>& sent,
                            size_t index) {
  PerfEnergy out;
  for (size_t m = 0; m < got.size() && m < sent.size(); ++m) {
    if (index >= got[m].size() || index >= sent[m].size()) continue;
    out.signal += std::norm(sent[m][index]);
    out.error += std::norm(got[m][index] - sent[m][index]);
  }
  return out;
}

// Scores of every sent packet that both the block and the model receive
struct PerfScore {
  int scored = 0;
  int rtl_missed = 0;
  int model_missed = 0;
  int extra = 0;
  double rtl_snr = -99.0;
  double model_snr = -99.0;
  double ideal_snr = -99.0;
  double worst_packet = 0.0;
  PerfEnergy tone_rtl, tone_model, tone_ideal;  // on the data tone named, if any
};

// Score every sent packet against the model with the block's DC handling, and against an ideal DC removal
// A nonzero tone (signed index of a data tone) also sums the error energies on that tone.
PerfScore perf_score(Bench& bench, const PerfStream& plan, int tone = 0) {
  PerfScore score;
  PerfEnergy rtl_sum, model_sum, ideal_sum;
  double worst_packet = -1e9;
  for (int r = 0; r < NumRx && bench.error.empty(); ++r) {
    RxAgent& a = bench.rx[r];
    ModelConfig ideal_config = perf_model_config(a);
    ideal_config.packet_dc = false;
    std::vector<cplx> clean(a.fed);
    for (cplx& v : clean) v -= plan.dc;
    const std::vector<int> owner = perf_match(bench, r);
    const auto data_bin = std::find(a.air.data_bins.begin(), a.air.data_bins.end(), tone_to_bin(tone, a.air.n));
    const size_t tone_index = tone && data_bin != a.air.data_bins.end() ? size_t(data_bin - a.air.data_bins.begin())
                                                                        : a.air.data_bins.size();
    score.extra += a.scoreboard.extra_records;
    for (size_t j = 0; j < a.starts.size(); ++j) {
      const int from = std::max(0, int(a.starts[j]) - 200);
      const ModelPacket ideal = model_receive(clean, from, plan.length, a.air, ideal_config);
      const ModelPacket model = model_receive(a.fed, from, plan.length, a.air, perf_model_config(a));
      const bool model_ok = model.found && model.window_start < int(a.starts[j] + a.packets[j].data_start);
      ft_trace_model(a, j, model, perf_model_config(a).edge_fraction);
      if (!model_ok) ++score.model_missed;
      if (owner[j] < 0) {
        ++score.rtl_missed;
        std::printf("rx%d packet %zu: no end record%s\n", r, j, model_ok ? ", the model receives it" : "");
        continue;
      }
      if (!model_ok) {
        std::printf("rx%d packet %zu: the model finds no packet, not scored\n", r, j);
        continue;
      }
      const PacketResult& got = a.scoreboard.results[owner[j]];
      dump_tones(a, j, got, model);
      const PerfEnergy rtl = perf_energy(got.tones, a.packets[j].data);
      const PerfEnergy ref = perf_energy(model.tones, a.packets[j].data);
      const PerfEnergy best = ideal.found ? perf_energy(ideal.tones, a.packets[j].data) : ref;
      const double loss = 10.0 * std::log10(rtl.error / std::max(ref.error, 1e-30));
      const double window = double(got.record.window_start) - perf_symbol_start(a, j, a.channel.sample_ppm);
      const double model_window =
          double(model.window_start + 2 * a.air.n + a.air.cp) - perf_symbol_start(a, j, a.channel.sample_ppm);
      const double frequency = (double(got.record.coarse) + double(got.record.fine)) / TurnScale * SampleRate;
      std::printf("rx%d packet %zu: SNR RTL %.2f dB, model %.2f dB (loss %+.2f dB), with ideal DC removal %.2f dB, "
                  "first data window RTL %+.2f, model %+.2f samples from the first path, frequency RTL %+.1f Hz, "
                  "model %+.1f Hz, noise RTL %u, model %.0f LSB^2\n",
                  r, j, 10.0 * std::log10(rtl.signal / rtl.error), 10.0 * std::log10(ref.signal / ref.error), loss,
                  10.0 * std::log10(best.signal / best.error), window, model_window, frequency,
                  (model.coarse + model.fine) * SampleRate, got.record.noise, model.noise);
      if (tone_index < a.air.data_bins.size()) {
        const PerfEnergy on_rtl = perf_tone_energy(got.tones, a.packets[j].data, tone_index);
        const PerfEnergy on_model = perf_tone_energy(model.tones, a.packets[j].data, tone_index);
        const PerfEnergy on_ideal =
            perf_tone_energy(ideal.found ? ideal.tones : model.tones, a.packets[j].data, tone_index);
        std::printf("rx%d packet %zu: tone %+d SNR RTL %.2f dB, model %.2f dB, with ideal DC removal %.2f dB\n", r, j,
                    tone, 10.0 * std::log10(on_rtl.signal / on_rtl.error),
                    10.0 * std::log10(on_model.signal / on_model.error),
                    10.0 * std::log10(on_ideal.signal / on_ideal.error));
        score.tone_rtl.signal += on_rtl.signal;
        score.tone_rtl.error += on_rtl.error;
        score.tone_model.signal += on_model.signal;
        score.tone_model.error += on_model.error;
        score.tone_ideal.signal += on_ideal.signal;
        score.tone_ideal.error += on_ideal.error;
      }
      worst_packet = std::max(worst_packet, loss);
      rtl_sum.signal += rtl.signal;
      rtl_sum.error += rtl.error;
      model_sum.signal += ref.signal;
      model_sum.error += ref.error;
      ideal_sum.signal += best.signal;
      ideal_sum.error += best.error;
      ++score.scored;
    }
  }
  if (score.scored) {
    score.rtl_snr = 10.0 * std::log10(rtl_sum.signal / rtl_sum.error);
    score.model_snr = 10.0 * std::log10(model_sum.signal / model_sum.error);
    score.ideal_snr = 10.0 * std::log10(ideal_sum.signal / ideal_sum.error);
    score.worst_packet = worst_packet;
  }
  return score;
}

// Implementation loss at one point, four receivers with the same settings
// Loss is taken on the mean error energy over every packet that both the block and the model receive.
int test_perf_loss(uint64_t seed) {
  Bench bench(seed);
  PerfStream plan;
  plan.n = int(perf_arg("n", 128));
  plan.cp = int(perf_arg("cp", plan.n / 4));
  plan.profile = int(perf_arg("profile", 0));
  plan.snr_db = perf_arg("snr", 20.0);
  plan.carriers = {perf_arg("carrier", 0.0)};
  plan.ppm = perf_arg("ppm", 0.0);
  plan.dc = cplx(perf_arg("dc", 0.0), -0.6 * perf_arg("dc", 0.0));
  const int total = int(perf_arg("packets", 24));
  plan.packets = (total + NumRx - 1) / NumRx;
  plan.length = int(perf_arg("length", 6));
  const int symbol_samples = 3 * plan.n + plan.length * (plan.n + plan.cp) + 1500;
  bench.watchdog = uint64_t(plan.packets) * symbol_samples * SamplePeriod * 2 + 400000;
  for (int r = 0; r < NumRx; ++r) {
    plan.smooth = r % 3;
    perf_prepare(bench, r, plan, seed);
  }
  if (ft_model_only(bench, perf_model_config)) return finish(bench, "perf_loss");
  bench.reset(10);
  for (int i = 0; i < 16; ++i) bench.tick();
  if (!perf_bring_up(bench, {0, 1, 2, 3})) return finish(bench, "perf_loss");
  if (!perf_run_to_end(bench)) {
    ft_trace_all(bench, perf_model_config);
    return finish(bench, "perf_loss");
  }
  std::printf("[%10llu] every stream ended\n", (unsigned long long)bench.cycle);

  const PerfScore score = perf_score(bench, plan);
  if (!bench.error.empty()) return finish(bench, "perf_loss");
  const int scored = score.scored, rtl_missed = score.rtl_missed, model_missed = score.model_missed;
  const double rtl_snr = score.rtl_snr, model_snr = score.model_snr, loss = model_snr - rtl_snr;
  std::printf("perf loss: n %d cp %d profile %d snr %.1f carrier %.0f ppm %.1f dc %.0f packets %d scored %d "
              "rtl_missed %d model_missed %d extra %d rtl_snr %.3f model_snr %.3f loss %.3f worst_packet %.3f "
              "ideal_loss %.3f\n",
              plan.n, plan.cp, plan.profile, plan.snr_db, plan.carriers[0], plan.ppm, std::abs(plan.dc),
              plan.packets * NumRx, scored, rtl_missed, model_missed, score.extra, rtl_snr, model_snr, loss,
              score.worst_packet, score.ideal_snr - rtl_snr);
  if (scored < PerfMinPackets)
    bench.fail(std::to_string(scored) + " packets scored, at least " + std::to_string(PerfMinPackets) + " needed (" +
               std::to_string(rtl_missed) + " without an end record, " + std::to_string(model_missed) +
               " missed by the model)");
  else if (loss > PerfLossLimit)
    bench.fail("post-equalization SNR " + std::to_string(rtl_snr) + " dB over " + std::to_string(scored) +
               " packets, more than 0.5 dB below the model's " + std::to_string(model_snr) + " dB");
  else if (plan.dc != 0.0 && score.ideal_snr - rtl_snr > PerfLossLimit)
    bench.fail("post-equalization SNR " + std::to_string(rtl_snr) + " dB over " + std::to_string(scored) +
               " packets, more than 0.5 dB below the model with an ideal DC removal (" +
               std::to_string(score.ideal_snr) + " dB)");
  return finish(bench, "perf_loss");
}

// One-sided 95% lower confidence bound of a success rate (Clopper-Pearson)
double perf_lower_bound(int successes, int trials) {
  if (successes <= 0) return 0.0;
  auto tail = [&](double p) {
    double sum = 0.0;
    for (int k = successes; k <= trials; ++k)
      sum += std::exp(std::lgamma(trials + 1.0) - std::lgamma(k + 1.0) - std::lgamma(trials - k + 1.0) +
                      k * std::log(p) + (trials - k) * std::log1p(-p));
    return sum;
  };
  double low = 0.0, high = 1.0;
  for (int i = 0; i < 60; ++i) {
    const double mid = 0.5 * (low + high);
    (tail(mid) < 0.05 ? low : high) = mid;
  }
  return low;
}

// Detection with a correctly placed window at 3 dB in AWGN, carriers spread over the range
// Placement is judged from the record's window start against the first path's data symbol start.
int test_perf_detect(uint64_t seed) {
  Bench bench(seed);
  PerfStream plan;
  plan.n = int(perf_arg("n", 128));
  plan.cp = int(perf_arg("cp", plan.n / 8));
  plan.lag = int(perf_arg("lag", 64));
  plan.snr_db = perf_arg("snr", 3.0);
  plan.packets = int(perf_arg("packets", 200)) / NumRx;
  plan.length = 1;
  plan.header_symbols = 1;
  plan.ppm = std::nan("");
  bench.watchdog = uint64_t(plan.packets) * (4 * plan.n + 3000) * SamplePeriod + 400000;
  std::vector<double> carriers[NumRx];
  for (int r = 0; r < NumRx; ++r) {
    std::mt19937_64 rng(seed * 101 + r);
    std::uniform_real_distribution<double> unit(0.0, 1.0);
    plan.carriers.clear();
    for (int j = 0; j < plan.packets; ++j)
      plan.carriers.push_back(PerfCarrierLimit * (2.0 * (j + unit(rng)) / plan.packets - 1.0));
    std::shuffle(plan.carriers.begin(), plan.carriers.end(), rng);
    plan.smooth = r % 3;
    perf_prepare(bench, r, plan, seed);
    carriers[r] = plan.carriers;
  }
  if (ft_model_only(bench, perf_model_config)) return finish(bench, "perf_detect");
  bench.reset(10);
  for (int i = 0; i < 16; ++i) bench.tick();
  if (!perf_bring_up(bench, {0, 1, 2, 3}) || !perf_run_to_end(bench)) return finish(bench, "perf_detect");
  std::printf("[%10llu] every stream ended\n", (unsigned long long)bench.cycle);

  int placed = 0, total = 0, closed = 0, extra = 0;
  for (int r = 0; r < NumRx && bench.error.empty(); ++r) {
    RxAgent& a = bench.rx[r];
    const std::vector<int> owner = perf_match(bench, r);
    int rx_placed = 0, rx_closed = 0;
    for (size_t j = 0; j < a.starts.size(); ++j) {
      ++total;
      if (owner[j] < 0) {
        std::printf("rx%d packet %zu: no end record\n", r, j);
        continue;
      }
      ++rx_closed;
      const Record& record = a.scoreboard.results[owner[j]].record;
      const double ppm = carriers[r][j] / 915.0e6 * 1.0e6;
      const double window = double(record.window_start) - perf_symbol_start(a, j, ppm);
      if (window <= 0.0 && window >= -double(a.air.cp)) {
        ++rx_placed;
      } else {
        const ModelPacket model =
            model_receive(a.fed, std::max(0, int(a.starts[j]) - 200), 1, a.air, perf_model_config(a));
        const double model_window =
            model.found ? double(model.window_start + 2 * a.air.n + a.air.cp) - perf_symbol_start(a, j, ppm) : 0.0;
        std::printf("rx%d packet %zu: first data window %+.2f samples from the symbol start, outside [-%d, 0] (model "
                    "%+.2f)\n",
                    r, j, window, a.air.cp, model_window);
      }
    }
    std::printf("rx%d: %zu packets sent, %d closed, %d with a correctly placed window, %d detections without a "
                "packet\n",
                r, a.starts.size(), rx_closed, rx_placed, a.scoreboard.extra_records);
    placed += rx_placed;
    closed += rx_closed;
    extra += a.scoreboard.extra_records;
  }
  if (!bench.error.empty()) return finish(bench, "perf_detect");
  const double rate = double(placed) / total;
  const double bound = perf_lower_bound(placed, total);
  const FtDispersive timing = perf_registers(bench.rx[0].air);
  std::printf("perf detect: n %d cp %d lag %d det_window %d depth %d advance %d lts_span %d sp_span %d track %d "
              "snr %.1f packets %d closed %d placed %d extra %d rate %.4f lower95 %.4f\n",
              plan.n, plan.cp, plan.lag, perf_det_window(), timing.history_depth, timing.timing_advance,
              timing.lts_span, timing.sp_span, int(timing.track), plan.snr_db, total, closed, placed, extra, rate,
              bound);
  if (rate < 0.99)
    bench.fail(std::to_string(placed) + " of " + std::to_string(total) +
               " packets detected with a correctly placed window, below 99 %");
  return finish(bench, "perf_detect");
}

// False alarms on noise at four levels across the input range of one QUANT_SHIFT setting
int test_perf_false_alarm(uint64_t seed) {
  Bench bench(seed);
  const int samples = int(perf_arg("samples", 250000));
  const int shift = int(perf_arg("qs", 9));
  bench.watchdog = uint64_t(samples) * SamplePeriod + 400000;
  bench.progress_step = 1000000;
  double level[NumRx];
  for (int r = 0; r < NumRx; ++r) {
    level[r] = std::ldexp(std::pow(2.0, r / 3.0), shift);
    prepare(bench, r, {.n = 128 << r, .cp = 32, .snr_db = 0.0, .lengths = {}, .lead_in = double(samples) - 200.0,
                       .amplitude = level[r] * std::sqrt(2.0)},
            seed);
    bench.rx[r].quant_shift = shift;
    bench.rx[r].scoreboard.max_extra_records = 1000000;
    bench.rx[r].scoreboard.verbose = false;
  }
  bench.reset(10);
  for (int i = 0; i < 16; ++i) bench.tick();
  if (!perf_bring_up(bench, {0, 1, 2, 3}) || !perf_run_to_end(bench)) return finish(bench, "perf_false_alarm");
  std::vector<uint32_t> triggers(NumRx, 0);
  for (int r = 0; r < NumRx; ++r)
    bench.read(r, MGO_COUNT_TRIGGER, [&triggers, r](uint32_t value) { triggers[r] = value; });
  bench.run_until([&] { return bench.apb_idle(); }, "trigger counters");
  uint64_t alarms = 0, fed = 0;
  for (int r = 0; r < NumRx; ++r) {
    const uint32_t count = std::max(triggers[r], uint32_t(bench.rx[r].scoreboard.extra_records));
    std::printf("rx%d: %.1f LSB rms per part, QUANT_SHIFT %d, %u triggers and %d closing records in %zu samples\n", r,
                level[r], shift, triggers[r], bench.rx[r].scoreboard.extra_records, bench.rx[r].fed.size());
    alarms += count;
    fed += bench.rx[r].fed.size();
  }
  std::printf("perf false_alarm: qs %d samples %llu alarms %llu\n", shift, (unsigned long long)fed,
              (unsigned long long)alarms);
  if (alarms * 1000000ull > std::max<uint64_t>(fed, 1000000ull))
    bench.fail(std::to_string(alarms) + " false alarms in " + std::to_string(fed) +
               " noise samples, more than one per 10^6");
  return finish(bench, "perf_false_alarm");
}
