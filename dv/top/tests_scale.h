// Packets near the input's full scale

// Packets whose samples, signal and noise, are scaled before the front end rounds and clips them to 16 bits,
// against the model on the same samples. AGC off, listen noise 90 LSB rms per part (QUANT_SHIFT 6), L = M_sp = 32,
// 14 periods, CP = N/8, two packets of two symbols at 24 dB per receiver. The factors put the packets at about
// 12,000 to 48,000 LSB rms, from no clipped part up to a large share of parts at the rails.
int test_full_scale(uint64_t seed) {
  constexpr int Lag = 32, Periods = 14, Packets = 2, Length = 2;
  constexpr double NoisePerPart = 90.0, Snr = 24.0, LossLimit = 0.5;
  const int sizes[NumRx] = {128, 128, 256, 256};
  const double factors[NumRx] = {6.0, 10.0, 14.0, 24.0};
  const double carriers[NumRx] = {21000.0, -17000.0, 9000.0, -31000.0};
  const double amplitude = NoisePerPart * std::sqrt(2.0) * std::pow(10.0, Snr / 20.0);
  Bench bench(seed);
  bench.watchdog = 1500000;
  FtThresholds thresholds[NumRx];
  for (int r = 0; r < NumRx; ++r) {
    RxAgent& a = bench.rx[r];
    const RxPlan plan{.n = sizes[r], .cp = sizes[r] / 8, .carrier_hz = carriers[r], .snr_db = Snr,
                      .ready_probability = 0.8, .stall_max = 6, .lengths = std::vector<int>(Packets, Length),
                      .lead_in = 1500.0 + 0.29 * r, .gap = 800, .amplitude = amplitude};
    a.active = true;
    a.air = make_air_interface(plan.n, plan.cp, plan.n / 4, seed * 7 + r, Lag);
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
      for (int i = first; i < last; ++i) a.received.samples[i] *= factors[r];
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
    std::printf("rx%d: N %d, CP %d, L %d, %d periods, carrier %+.0f Hz, packets at %.0f dB scaled by %.0f to %.0f LSB "
                "rms, %d of %d packet samples with a part at a rail, QUANT_SHIFT %d, FT_THRESH 0x%04x and 0x%04x\n",
                r, plan.n, plan.cp, Lag, Periods, carriers[r], Snr, factors[r], std::sqrt(power / scaled), railed,
                scaled, a.quant_shift, thresholds[r].sp, thresholds[r].lts);
  }
  bench.reset(10);
  for (int i = 0; i < 16; ++i) bench.tick();
  const bool up = bring_up_with(bench, {0, 1, 2, 3}, [&](int r) { ft_threshold_writes(bench, r, thresholds[r]); });
  if (!up || !perf_run_to_end(bench)) return finish(bench, "full_scale");
  std::printf("[%10llu] every stream ended\n", (unsigned long long)bench.cycle);

  // Every packet against the model on the same 16-bit samples
  double worst = -99.0;
  for (int r = 0; r < NumRx; ++r) {
    RxAgent& a = bench.rx[r];
    const std::vector<int> owner = perf_match(bench, r);
    std::printf("rx%d: %d detections without a packet\n", r, a.scoreboard.extra_records);
    for (int j = 0; j < Packets; ++j) {
      const ModelPacket model =
          model_receive(a.fed, std::max(0, int(a.starts[j]) - 200), Length, a.air,
                        with_thresholds(model_config(a), thresholds[r]));
      const std::string where = "rx" + std::to_string(r) + " packet " + std::to_string(j) + ": ";
      if (!model.found) {
        bench.fail(where + "the model finds no packet");
        continue;
      }
      if (owner[j] < 0) {
        std::printf("rx%d packet %d (x%.0f): no end record, the model receives it at %.2f dB (%zu detections skipped "
                    "before it)\n",
                    r, j, factors[r], snr_db(model.tones, a.packets[j].data), model.attempts.size());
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
                  r, j, factors[r], model.attempts.size(), rtl_snr, model_snr, loss);
      for (int m = 0; m < Length; ++m) {
        const double symbol_loss = snr_db({model.tones[m]}, {a.packets[j].data[m]}) -
                                   snr_db({got.tones[m]}, {a.packets[j].data[m]});
        worst = std::max(worst, symbol_loss);
        std::printf(" %+.2f", symbol_loss);
      }
      std::printf(" dB\n");
      if (loss > LossLimit)
        bench.fail("rx" + std::to_string(r) + " packet " + std::to_string(j) + " at x" +
                   std::to_string(int(factors[r])) + ": SNR " + std::to_string(rtl_snr) +
                   " dB, more than 0.5 dB below the model's " + std::to_string(model_snr) + " dB");
    }
  }
  std::printf("full scale: worst loss against the model %+.2f dB, target at most %.1f dB\n", worst, LossLimit);

  // Allow one detection without a packet per packet, as on the fall from a loud packet back to noise
  for (const RxAgent& a : bench.rx)
    if (a.scoreboard.extra_records > Packets)
      bench.fail("rx" + std::to_string(a.index) + " closed " + std::to_string(a.scoreboard.extra_records) +
                 " detections without a packet");
  return finish(bench, "full_scale");
}
