// Gain steps held across packets

// Fine-timing thresholds above the largest squared correlation of the taps away from their own peaks
// SP_THRESHOLD must exceed that of the short-preamble taps more than two samples off the period and over the guard
// and the first L samples of LTS1, and LTS_THRESHOLD that of the LTS taps over the guard and LTS1 away from its
// start. Both keep a margin of 30 % over the noiseless packet and never go below the harness's value.
struct FtThresholds {
  uint32_t sp = SpThreshold;
  uint32_t lts = LtsThreshold;
};

FtThresholds ft_thresholds(const AirInterface& air) {
  const TxPacket packet = make_packet(air, 0, 1);
  const int sp_count = model_tap_count(air.sp_tap_count), lts_count = model_tap_count(air.lts_tap_count);
  const int guard_start = air.sp_length(), lts1 = guard_start + air.guard;
  auto rho2 = [&](const std::vector<Tap>& taps, int count, int newest) {
    const ModelCorrelation c = model_correlate(packet.wave, newest, taps, count);
    return c.power / std::max(c.tap_energy * c.sample_energy, 1e-30);
  };
  double sp = 0.0, lts = 0.0;
  for (int k = sp_count - 1; k < lts1 + air.lag; ++k) {
    const int phase = ((k - sp_count + 1) % air.lag + air.lag) % air.lag;
    if (k < guard_start && (phase <= 2 || phase >= air.lag - 2)) continue;
    sp = std::max(sp, rho2(air.sp_taps, sp_count, k));
  }
  for (int start = guard_start; start + lts_count <= lts1 + air.n; ++start)
    if (start != lts1) lts = std::max(lts, rho2(air.lts_taps, lts_count, start + lts_count - 1));
  FtThresholds out;
  out.sp = std::clamp<uint32_t>(uint32_t(std::ceil(1.3 * sp * 65536.0)), out.sp, 0xFFFF);
  out.lts = std::clamp<uint32_t>(uint32_t(std::ceil(1.3 * lts * 65536.0)), out.lts, 0xFFFF);
  return out;
}

// Queue FT_THRESH and take the thresholds into a model configuration
void ft_threshold_writes(Bench& bench, int r, const FtThresholds& thresholds) {
  bench.write(r, MGO_FT_THRESH,
              MGO_FIELD_SET(MGO_FT_THRESH_SP_THRESHOLD, thresholds.sp) |
                  MGO_FIELD_SET(MGO_FT_THRESH_LTS_THRESHOLD, thresholds.lts));
}

ModelConfig with_thresholds(ModelConfig config, const FtThresholds& thresholds) {
  config.sp_threshold = std::sqrt(thresholds.sp / 65536.0);
  config.lts_threshold = std::sqrt(thresholds.lts / 65536.0);
  return config;
}

// Packet pairs in which a loud packet A steps the gain down and waits for its header result while packet B, at
// the same level, arrives behind it. N = 128, CP 16, L = M_sp = 32, H = 1, QUANT_SHIFT 5.
// A's result (L_pkt = H) comes 1,500 cycles after its header tones, so B is taken while A waits and starts with
// A's step held. B is then at the AGC target and must get no step, no trigger may be taken on the noise between
// them, and the restore after B returns the gain of both.
int test_agc_held_wait(uint64_t seed) {
  constexpr int Lag = 32, Pairs = 8, LengthA = 1, LengthB = 3, ResultDelayA = 1500, ResultDelayB = 40;
  constexpr double NoisePerPart = 45.0, AboveTarget = 10.0, PairGap = 2500.0;
  constexpr uint32_t AgcConfig = 0x03068451;
  const double level = std::pow(10.0, (AgcTarget / 2.0 + AboveTarget) / 20.0);
  const double snr = 20.0 * std::log10(level / (NoisePerPart * std::sqrt(2.0)));
  Bench bench(seed);
  std::vector<double> gap_b[NumRx];
  std::vector<uint64_t> result_cycle[NumRx];
  FtThresholds thresholds[NumRx];
  int total_samples = 0;
  for (int r = 0; r < NumRx; ++r) {
    RxAgent& a = bench.rx[r];
    const RxPlan plan{.n = 128, .cp = 16, .carrier_hz = 20000.0 - 13000.0 * r, .snr_db = snr, .ready_probability = 1.0,
                      .amplitude = level, .agc = true, .header_symbols = 1};
    a.active = true;
    a.air = make_air_interface(plan.n, plan.cp, plan.n / 4, seed * 7 + r, Lag);
    thresholds[r] = ft_thresholds(a.air);
    apply_plan(a, plan);
    a.lengths.clear();
    a.packets.clear();
    a.starts.clear();

    // Pairs with B 4 to 60 samples after the end of A, plus up to 128
    std::mt19937_64 rng(seed * 977 + r);
    std::uniform_real_distribution<double> extra(0.0, 128.0);
    double at = 1500.0 + 0.31 * r;
    for (int k = 0; k < Pairs; ++k) {
      const int pair = r * Pairs + k;
      a.packets.push_back(make_packet(a.air, LengthA, seed * 1000 + r * 100 + 2 * k));
      a.starts.push_back(at);
      a.lengths.push_back(LengthA);
      at += double(a.packets.back().wave.size());
      const double gap = 4.0 + 56.0 * pair / (NumRx * Pairs - 1) + extra(rng);
      gap_b[r].push_back(gap);
      at += gap;
      a.packets.push_back(make_packet(a.air, LengthB, seed * 1000 + r * 100 + 2 * k + 1));
      a.starts.push_back(at);
      a.lengths.push_back(LengthB);
      at += double(a.packets.back().wave.size()) + PairGap;
    }
    std::vector<Burst> bursts;
    for (size_t j = 0; j < a.packets.size(); ++j) bursts.push_back({&a.packets[j].wave, a.starts[j]});
    render_and_arm(bench, r, bursts, int(at), seed);
    total_samples = std::max(total_samples, int(at));
    a.scoreboard.max_extra_records = 1000000;
    a.scoreboard.on_header_done = [&bench, &a, &results = result_cycle[r]](int pkt) {
      const size_t index = a.scoreboard.results.size();
      const int delay = index % 2 ? ResultDelayB : ResultDelayA;
      a.replies.push_back({bench.cycle + uint64_t(delay), pkt, a.lengths.at(index)});
      results.resize(std::max(results.size(), index + 1));
      results[index] = bench.cycle + uint64_t(delay);
    };
    std::printf("rx%d: N %d, CP %d, L %d, %d pairs of packets of %d and %d symbols at %.0f LSB rms (%.1f dB above the "
                "AGC target, %.1f dB SNR), noise %.0f LSB rms per part, QUANT_SHIFT %d, FT_THRESH 0x%04x and 0x%04x, B after A "
                "by",
                r, plan.n, plan.cp, Lag, Pairs, LengthA, LengthB, level, AboveTarget, snr, NoisePerPart, a.quant_shift,
                thresholds[r].sp, thresholds[r].lts);
    for (double gap : gap_b[r]) std::printf(" %.1f", gap);
    std::printf(" samples\n");
    if (a.quant_shift != 5) bench.fail("rx" + std::to_string(r) + " noise does not give QUANT_SHIFT 5");
  }
  if (!bench.error.empty()) return finish(bench, "agc_held_wait");
  bench.watchdog = uint64_t(total_samples) * SamplePeriod + 400000;
  bench.reset(10);
  for (int i = 0; i < 16; ++i) bench.tick();
  const bool up = bring_up_with(bench, {0, 1, 2, 3}, [&](int r) {
    bench.write(r, MGO_AGC_CFG, AgcConfig);
    ft_threshold_writes(bench, r, thresholds[r]);
  });
  if (!up || !perf_run_to_end(bench)) return finish(bench, "agc_held_wait");
  std::printf("[%10llu] every stream ended\n", (unsigned long long)bench.cycle);

  for (int r = 0; r < NumRx; ++r) {
    RxAgent& a = bench.rx[r];
    const std::string where = "rx" + std::to_string(r) + " ";

    // Detections without a packet
    for (const SeenRecord& rec : seen_records(a))
      if (!rec.end && !rec.tones_seen)
        std::printf("rx%d: detection without a packet, cause %d, record at sample %zu\n", r, rec.cause,
                    samples_before(a, rec.cycle));
    if (a.scoreboard.extra_records)
      bench.fail(where + std::to_string(a.scoreboard.extra_records) + " detections without a packet");
    if (a.scoreboard.results.size() != a.packets.size()) {
      bench.fail(where + std::to_string(a.scoreboard.results.size()) + " of " + std::to_string(a.packets.size()) +
                 " packets closed");
      continue;
    }

    // Gain steps of each pair. A gets its own step within its preamble, and no step follows on the noise while A
    // waits. B is taken while A waits when its preamble fills the detector window, L + W + K samples after its
    // start, before A's result. It then gets no step, and one restore returns the gain of both. A B taken after the
    // result starts from A's restore with steps of its own. A pair within a few samples of that boundary has its
    // steps listed, not judged.
    constexpr int Margin = 16;
    const double preamble = double(a.air.sp_length() + a.air.guard);
    int waiting_pairs = 0;
    for (int k = 0; k < Pairs; ++k) {
      const size_t ja = 2 * k, jb = 2 * k + 1;
      const double start_a = a.starts[ja], start_b = a.starts[jb];
      const double next = ja + 2 < a.starts.size() ? a.starts[ja + 2] : 1e18;
      const int result = ja < result_cycle[r].size() ? int(samples_before(a, result_cycle[r][ja])) : -1;
      const int trigger_b = int(start_b) + Lag + DetWindow + DetHold;
      const bool waiting = result >= 0 && trigger_b + Margin < result;
      const bool after = result >= 0 && trigger_b - Margin > result;
      waiting_pairs += waiting;
      int steps_a = 0, sum_a = 0, steps_noise = 0, steps_b = 0, sum = 0;
      std::string listed;
      for (const RxAgent::GainStep& step : a.gain_steps) {
        const double at = double(step.sample);
        if (at < start_a || at >= next) continue;
        listed += " " + std::to_string(step.step) + " dB at " + std::to_string(int(at - start_a));
        sum += step.step;
        if (at < start_a + preamble) {
          ++steps_a;
          sum_a += step.step;
        } else if (at < std::min(start_b, double(result))) {
          ++steps_noise;
        } else if (at >= start_b && at < start_b + preamble) {
          ++steps_b;
        }
      }
      std::printf("rx%d pair %d: B %.1f samples after A, its preamble in the detector window at %+d, A's result at %+d, "
                  "B taken %s; "
                  "gain steps (samples from A's start):%s\n",
                  r, k, gap_b[r][k], trigger_b - int(start_a), result - int(start_a),
                  waiting ? "while A waits" : after ? "after A's result" : "near A's result, steps not judged",
                  listed.empty() ? " none" : listed.c_str());
      const std::string pair = where + "pair " + std::to_string(k) + ": ";
      if (steps_a == 0) bench.fail(pair + "no gain step for A, 10 dB above the target");
      if (steps_noise) bench.fail(pair + std::to_string(steps_noise) + " gain steps on the noise while A waits");
      if (waiting && steps_b) bench.fail(pair + std::to_string(steps_b) + " gain steps for B, at the target under A's step");
      if (sum != 0) bench.fail(pair + "gain steps sum to " + std::to_string(sum) + " dB");
    }
    std::printf("rx%d: B taken while A waits in %d of %d pairs\n", r, waiting_pairs, Pairs);
    if (2 * waiting_pairs < Pairs) bench.fail(where + "B is taken while A waits in fewer than half of the pairs");

    // Both packets of every pair against the model on the same samples, with A's header waits from its last
    // window to its result
    ModelConfig config = with_thresholds(model_config(a), thresholds[r]);
    for (int k = 0; k < Pairs; ++k) {
      const size_t ja = 2 * k;
      const ModelPacket model_a = model_receive(a.fed, std::max(0, int(a.starts[ja]) - 200), LengthA, a.air, config);
      if (!model_a.found || ja >= result_cycle[r].size()) continue;
      const int first = model_a.window_start + 2 * a.air.n + LengthA * a.air.symbol_length();
      config.header_waits.push_back({first, int(samples_before(a, result_cycle[r][ja])) - 1});
    }
    for (size_t j = 0; j < a.packets.size(); ++j) {
      const ModelPacket model =
          model_receive(a.fed, std::max(0, int(a.starts[j]) - 200), a.lengths[j], a.air, config);
      const double rtl_snr = snr_db(a.scoreboard.results[j].tones, a.packets[j].data);
      const double model_snr = model.found ? snr_db(model.tones, a.packets[j].data) : -99.0;
      std::printf("rx%d pair %zu %c: model trigger %+d samples from the packet, SNR RTL %.2f dB, model %.2f dB (loss "
                  "%+.2f dB)\n",
                  r, j / 2, j % 2 ? 'B' : 'A', model.trigger - int(a.starts[j]), rtl_snr, model_snr,
                  model_snr - rtl_snr);
      if (!model.found)
        bench.fail(where + "packet " + std::to_string(j) + ": the model finds no packet");
      else if (rtl_snr < model_snr - 0.5)
        bench.fail(where + "packet " + std::to_string(j) + ": SNR " + std::to_string(rtl_snr) +
                   " dB, more than 0.5 dB below the model's " + std::to_string(model_snr) + " dB");
    }
  }
  check_counters(bench);
  return finish(bench, "agc_held_wait");
}
