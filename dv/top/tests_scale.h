// Packets near the input's full scale

// Receivers of a full-scale run
struct FullScaleRun {
  const char* name;
  int sizes[NumRx];
  int guards[NumRx];
  double factors[NumRx];
  double carriers[NumRx];
  bool documented_window = false;  // score against the model whose coarse sum never restarts
};

// Packets whose samples, signal and noise, are scaled before the front end rounds and clips them to 16 bits,
// against the model on the same samples. AGC off, listen noise 90 LSB rms per part (QUANT_SHIFT 6), L = M_sp = 32,
// 14 periods, CP = N/8, two packets of two symbols at 24 dB per receiver.
// With documented_window the reference is the model with the restart of its coarse sum turned off, so that its
// coarse frequency is the angle of the lag-L products from the first peak to the last peak less Q, less the
// segments set aside. The model as it stands, which restarts as the block should, is printed beside it.
int run_full_scale(uint64_t seed, const FullScaleRun& run) {
  constexpr int Lag = 32, Periods = 14, Packets = 2, Length = 2;
  constexpr double NoisePerPart = 90.0, Snr = 24.0, LossLimit = 0.5;
  const double amplitude = NoisePerPart * std::sqrt(2.0) * std::pow(10.0, Snr / 20.0);
  Bench bench(seed);
  bench.watchdog = 1500000;
  FtThresholds thresholds[NumRx];
  for (int r = 0; r < NumRx; ++r) {
    RxAgent& a = bench.rx[r];
    const RxPlan plan{.n = run.sizes[r], .cp = run.sizes[r] / 8, .carrier_hz = run.carriers[r], .snr_db = Snr,
                      .ready_probability = 0.8, .stall_max = 6, .lengths = std::vector<int>(Packets, Length),
                      .lead_in = 1500.0 + 0.29 * r, .gap = 800, .amplitude = amplitude};
    a.active = true;
    a.air = make_air_interface(plan.n, plan.cp, run.guards[r], seed * 7 + r, Lag);
    a.air.periods = Periods;
    thresholds[r] = ft_thresholds(a.air);
    apply_plan(a, plan);
    a.lengths = plan.lengths;
    a.packets.clear();
    a.starts.clear();
    double at = plan.lead_in;
    std::vector<Burst> bursts;
    for (int j = 0; j < Packets; ++j) {
      a.packets.push_back(make_packet(a.air, Length, seed * 1000 + r * 100 + j));
      a.starts.push_back(at);
      at += double(a.packets.back().wave.size()) + plan.gap;
    }
    for (int j = 0; j < Packets; ++j) bursts.push_back({&a.packets[j].wave, a.starts[j]});
    render_and_arm(bench, r, bursts, int(at) + 200, seed);
    a.scoreboard.max_extra_records = 1000000;

    // Scale each packet with its noise, ahead of the front end's rounding and clipping
    for (int j = 0; j < Packets; ++j) {
      const int first = int(std::floor(a.starts[j]));
      const int last = std::min(int(a.received.samples.size()), int(std::ceil(a.starts[j])) +
                                                                   int(a.packets[j].wave.size()) + 1);
      for (int i = first; i < last; ++i) a.received.samples[i] *= run.factors[r];
    }

    // Count the parts that reach the rails
    FrontEnd front_end;
    int railed = 0, scaled = 0;
    double power = 0.0;
    for (int j = 0; j < Packets; ++j)
      for (int i = int(a.starts[j]); i < int(a.starts[j]) + int(a.packets[j].wave.size()); ++i) {
        const uint32_t word = front_end.sample(a.received.samples[i]);
        const int16_t re = int16_t(word & 0xFFFF), im = int16_t(word >> 16);
        railed += re == 32767 || re == -32768 || im == 32767 || im == -32768;
        power += double(re) * re + double(im) * im;
        ++scaled;
      }
    std::printf("rx%d: N %d, CP %d, guard %d, L %d, %d periods, carrier %+.0f Hz, packets at %.0f dB scaled by %.0f to "
                "%.0f LSB rms, %d of %d packet samples with a part at a rail, QUANT_SHIFT %d, FT_THRESH 0x%04x and "
                "0x%04x\n",
                r, plan.n, plan.cp, a.air.guard, Lag, Periods, run.carriers[r], Snr, run.factors[r],
                std::sqrt(power / scaled), railed, scaled, a.quant_shift, thresholds[r].sp, thresholds[r].lts);
  }
  bench.reset(10);
  for (int i = 0; i < 16; ++i) bench.tick();
  const bool up = bring_up_with(bench, {0, 1, 2, 3}, [&](int r) { ft_threshold_writes(bench, r, thresholds[r]); });
  if (!up || !perf_run_to_end(bench)) return finish(bench, run.name);
  std::printf("[%10llu] every stream ended\n", (unsigned long long)bench.cycle);

  // Every packet against the model on the same 16-bit samples
  double worst = -99.0;
  for (int r = 0; r < NumRx; ++r) {
    RxAgent& a = bench.rx[r];
    const std::vector<int> owner = perf_match(bench, r);
    std::printf("rx%d: %d detections without a packet\n", r, a.scoreboard.extra_records);
    for (int j = 0; j < Packets; ++j) {
      const int from = std::max(0, int(a.starts[j]) - 200);
      ModelConfig config = with_thresholds(model_config(a), thresholds[r]);
      const ModelPacket own = model_receive(a.fed, from, Length, a.air, config);
      config.coarse_restart = !run.documented_window;
      const ModelPacket model = run.documented_window ? model_receive(a.fed, from, Length, a.air, config) : own;
      const std::string where = "rx" + std::to_string(r) + " packet " + std::to_string(j) + ": ";
      if (!model.found) {
        std::printf("rx%d packet %d (x%.0f): the model finds no packet, the model with its restart %s, the block %s\n",
                    r, j, run.factors[r], own.found ? "receives it" : "finds none either",
                    owner[j] >= 0 ? "ends it" : "has no end record for it");
        bench.fail(where + "the model finds no packet");
        continue;
      }
      if (owner[j] < 0) {
        std::printf("rx%d packet %d (x%.0f): no end record, the model receives it at %.2f dB (%zu detections skipped "
                    "before it)\n",
                    r, j, run.factors[r], snr_db(model.tones, a.packets[j].data), model.attempts.size());
        bench.fail(where + "no end record, the model receives it");
        continue;
      }
      const PacketResult& got = a.scoreboard.results.at(owner[j]);
      dump_tones(a, j, got, model);
      const double rtl_snr = snr_db(got.tones, a.packets[j].data);
      const double model_snr = snr_db(model.tones, a.packets[j].data);
      const double loss = model_snr - rtl_snr;
      worst = std::max(worst, loss);
      std::printf("rx%d packet %d (x%.0f): model skips %zu detections before it, SNR RTL %.2f dB, model %.2f dB, loss "
                  "%+.2f dB; per symbol",
                  r, j, run.factors[r], model.attempts.size(), rtl_snr, model_snr, loss);
      for (int m = 0; m < Length; ++m) {
        const double symbol_loss = snr_db({model.tones[m]}, {a.packets[j].data[m]}) -
                                   snr_db({got.tones[m]}, {a.packets[j].data[m]});
        worst = std::max(worst, symbol_loss);
        std::printf(" %+.2f", symbol_loss);
      }
      std::printf(" dB\n");

      // Coarse words against the carrier, in turns per sample
      if (run.documented_window) {
        const double truth = run.carriers[r] / SampleRate;
        std::printf("rx%d packet %d: coarse error RTL %+.2e, documented window %+.2e over %zu peaks, model with its "
                    "restart %+.2e (%zu restarts, %zu set aside, SNR %.2f dB) turns per sample\n",
                    r, j, double(got.record.coarse) / TurnScale - truth, model.coarse - truth, model.sp_peaks.size(),
                    own.coarse - truth, own.coarse_restarts.size(), own.coarse_aside.size(),
                    own.found ? snr_db(own.tones, a.packets[j].data) : -99.0);
      }
      if (loss > LossLimit)
        bench.fail("rx" + std::to_string(r) + " packet " + std::to_string(j) + " at x" +
                   std::to_string(int(run.factors[r])) + ": SNR " + std::to_string(rtl_snr) +
                   " dB, more than 0.5 dB below the model's " + std::to_string(model_snr) + " dB");
    }
  }
  std::printf("%s: worst loss against the model %+.2f dB, target at most %.1f dB\n", run.name, worst, LossLimit);

  // Allow one detection without a packet per packet, as on the fall from a loud packet back to noise
  for (const RxAgent& a : bench.rx)
    if (a.scoreboard.extra_records > Packets)
      bench.fail("rx" + std::to_string(a.index) + " closed " + std::to_string(a.scoreboard.extra_records) +
                 " detections without a packet");
  return finish(bench, run.name);
}

// Factors 6, 10, 14 and 24 put the packets at about 12,000 to 48,000 LSB rms, from no clipped part up to a large
// share of parts at the rails. Guard N/4.
int test_full_scale(uint64_t seed) {
  return run_full_scale(seed, {.name = "full_scale",
                               .sizes = {128, 128, 256, 256},
                               .guards = {32, 32, 64, 64},
                               .factors = {6.0, 10.0, 14.0, 24.0},
                               .carriers = {21000.0, -17000.0, 9000.0, -31000.0}});
}

// Every receiver at N = 256, CP 32, guard 32 and factor 24, so that the input is clipped most of the time. The
// carriers are drawn from 0.002 to 0.003 turns per sample in magnitude, where the carrier turns the clipped samples
// furthest within a period.
int test_full_scale_clip_24(uint64_t seed) {
  std::mt19937_64 rng(seed * 17 + 5);
  std::uniform_real_distribution<double> carrier(0.002 * SampleRate, 0.003 * SampleRate);
  FullScaleRun run{.name = "full_scale_clip_24",
                   .sizes = {256, 256, 256, 256},
                   .guards = {32, 32, 32, 32},
                   .factors = {24.0, 24.0, 24.0, 24.0},
                   .carriers = {},
                   .documented_window = true};
  for (double& hz : run.carriers) {
    const double magnitude = carrier(rng);
    hz = std::round(rng() & 1 ? magnitude : -magnitude);
  }
  return run_full_scale(seed, run);
}
