// Acquisition runs on dispersive channels and directed fine-timing cases

// Registers of an acquisition run on top of the common settings: the detector threshold and edge fraction, and the
// fine-timing configuration for dispersive channels at the run's CP
struct AcqRegisters {
  FtRegisters ft;
  FtDispersive fine;
};

// Registers of a run at N and CP, each field replaced by a plusarg of its name when one is given
// (+lts_threshold=0x1000 +lts_span=3)
AcqRegisters acq_registers(int n, int cp) {
  AcqRegisters regs;
  regs.fine = ft_dispersive_args(ft_dispersive(cp, n / 4, model_tap_count(std::min(64, n / 4))));
  regs.ft.det_threshold = int(perf_arg("det_threshold", regs.ft.det_threshold));
  regs.ft.edge_fraction = int(perf_arg("edge_fraction", regs.ft.edge_fraction));
  regs.ft.sp_threshold = regs.fine.sp_threshold;
  regs.ft.lts_threshold = regs.fine.lts_threshold;
  return regs;
}

ModelConfig acq_model_config(const RxAgent& a, const AcqRegisters& regs) {
  ModelConfig config = ft_model_config(a, regs.ft);
  ft_dispersive_model(config, regs.fine);
  return config;
}

// Configure the listed receivers with the run's registers in place of the common ones
bool acq_bring_up(Bench& bench, const std::vector<int>& receivers, const AcqRegisters& regs) {
  char note[240];
  std::snprintf(note, sizeof note, " with DET_THRESH.THRESHOLD 0x%04x, EDGE_FRACTION %d, %s", regs.ft.det_threshold,
                regs.ft.edge_fraction, ft_dispersive_text(regs.fine).c_str());
  return bring_up(
      bench, receivers,
      [&](int r) {
        const uint32_t base = uint32_t(r) * MGO_RX_STRIDE;
        for (ApbOp& op : bench.apb_queue) {
          if (!op.write) continue;
          if (op.addr == base + MGO_DET_THRESH)
            op.data = (op.data & ~MGO_DET_THRESH_THRESHOLD_MASK) |
                      MGO_FIELD_SET(MGO_DET_THRESH_THRESHOLD, regs.ft.det_threshold);
          if (op.addr == base + MGO_FT_CFG)
            op.data = (op.data & ~MGO_FT_CFG_EDGE_FRACTION_MASK) |
                      MGO_FIELD_SET(MGO_FT_CFG_EDGE_FRACTION, regs.ft.edge_fraction);
        }
        ft_dispersive_writes(bench, r, regs.fine);
      },
      note);
}

// Score every planned packet of a receiver: the model and the block must both receive it, the model's first data
// window must lie where the channel taps allow, and the block must be within 0.5 dB of the model.
// Returns the number of packets that are not scored.
int acq_score(Bench& bench, int r, const ModelConfig& config) {
  RxAgent& a = bench.rx[r];
  const std::vector<int> owner = ft_match(bench, r);
  const std::vector<Scoreboard::WindowLimit>& limits = a.scoreboard.window_limits;
  int unscored = 0;
  std::vector<FtPacket> scored;
  for (size_t j = 0; j < a.starts.size(); ++j) {
    bool receives = false;
    const ModelPacket model = ft_model_packet(a, j, a.fed, config, &receives);
    ft_trace_model(a, j, model, config.edge_fraction);
    bool placed = receives;
    if (receives && j < limits.size()) {
      const double window = double(model.data_start);
      placed = window >= limits[j].earliest && window <= limits[j].latest;
      if (!placed)
        std::printf("rx%d packet %zu: model first data window %+.2f samples from the first path's symbol start, "
                    "outside %+.2f to %+.2f\n",
                    r, j, window - limits[j].symbol_start, limits[j].earliest - limits[j].symbol_start,
                    limits[j].latest - limits[j].symbol_start);
    }
    if (owner[j] < 0 || !placed) {
      std::printf("rx%d packet %zu: %s by the block, %s by the model\n", r, j,
                  owner[j] < 0 ? "no end record" : "received", !receives ? "missed" : placed ? "received" : "misplaced");
      ++unscored;
      continue;
    }
    const int last_delay = j < a.received.burst_taps.size() ? int(a.received.burst_taps[j].size()) - 1 : 0;
    scored.push_back(
        ft_check_packet(bench, r, size_t(owner[j]), j, std::max(0, int(a.starts[j]) - 200), config, last_delay, false));
  }
  ft_window_spread("rx" + std::to_string(r) + " N " + std::to_string(a.air.n), scored);
  return unscored;
}

// Exponential multipath with an RMS delay spread of exactly CP/4, every packet through its own draw of the profile
int test_acq_spread(uint64_t seed, int n, int cp, double snr_db, int packets, int length) {
  const std::string name = "acq_cp4_" + std::to_string(n) + "_" + std::to_string(int(snr_db)) + "db";
  Bench bench(seed);
  const double decay = exponential_decay(cp / 4.0, cp);
  const double carriers[NumRx] = {36600.0, -36600.0, 20000.0, -9000.0};
  const AcqRegisters regs = acq_registers(n, cp);
  int missed = 0;
  size_t samples = 0;
  for (int r = 0; r < NumRx; ++r) {
    std::mt19937_64 rng(seed * 59 + r);
    FtStream stream;
    for (int j = 0; j < packets; ++j) {
      stream.paths.push_back(multipath_taps(decay, cp, rng));
      stream.shifts.push_back(0.23 * j + 0.11 * r);
    }
    std::printf("rx%d: every packet through its own %zu-tap exponential profile, decay %.2f samples, RMS delay "
                "spread %.2f samples\n",
                r, stream.paths[0].size(), decay, exponential_rms(decay, cp));
    missed += ft_prepare(bench, r,
                         {.n = n, .cp = cp, .smooth = r % 3, .carrier_hz = carriers[r], .snr_db = snr_db,
                          .ready_probability = 0.8, .stall_max = 6, .lengths = std::vector<int>(packets, length),
                          .lead_in = 600.0 + 17.3 * r, .loop_gain = 64},
                         seed, regs.ft, stream, [&](ModelConfig& config) { ft_dispersive_model(config, regs.fine); });
    samples = std::max(samples, bench.rx[r].received.samples.size());

    // Let failed detections of a packet close without ending the run, so that every packet is scored
    bench.rx[r].scoreboard.max_extra_records = 1000000;
  }
  bench.watchdog = uint64_t(samples) * SamplePeriod + 400000;
  if (ft_model_only(bench, [&](const RxAgent& a) { return acq_model_config(a, regs); })) return finish(bench, name);
  bench.reset(10);
  for (int i = 0; i < 16; ++i) bench.tick();
  if (!acq_bring_up(bench, {0, 1, 2, 3}, regs)) return finish(bench, name);
  if (!ft_run_to_end(bench)) {
    ft_trace_all(bench, [&](const RxAgent& a) { return acq_model_config(a, regs); });
    return finish(bench, name);
  }
  std::printf("[%10llu] every stream ended\n", (unsigned long long)bench.cycle);

  int unscored = 0;
  for (int r = 0; r < NumRx; ++r) {
    unscored += acq_score(bench, r, acq_model_config(bench.rx[r], regs));
    std::printf("rx%d: %d detections without a packet\n", r, bench.rx[r].scoreboard.extra_records);
  }
  std::printf("%s: %d planned packets, %d missed by the model in the planned stream, %d not scored\n", name.c_str(),
              NumRx * packets, missed, unscored);
  if (unscored) bench.fail(std::to_string(unscored) + " of " + std::to_string(NumRx * packets) + " packets not scored");
  return finish(bench, name);
}

// One receiver's stream of a sweep point, rebuilt as the sweep builds it
struct AcqSweepStream {
  int n = 128;
  int cp = 32;
  int profile = 0;  // 0 AWGN, 1 RMS delay spread CP/8, 2 CP/4
  double snr_db = 20.0;
  std::vector<double> carriers;  // per packet, Hz
  double ppm = 0.0;              // NaN to follow each packet's carrier
  int packets = 6;
  int length = 6;
  int header_symbols = HeaderSymbols;
  int gap = 400;
};

// Rebuild receiver r's stream of a sweep point and keep only packet keep, from 300 samples before its start
// The samples kept are those of the sweep, so the block and the model see the packet exactly as in the sweep.
void acq_sweep_packet(Bench& bench, int r, const AcqSweepStream& plan, uint64_t seed, int keep) {
  RxAgent& a = bench.rx[r];
  a.active = true;
  a.air = make_air_interface(plan.n, plan.cp, plan.n / 4, seed * 7 + r);
  a.header_symbols = plan.header_symbols;
  a.smooth = r % 3;
  a.loop_gain = 64;
  a.decoder_delay = 30 + 17 * r;
  a.ready_probability = 0.8;
  a.stall_max = 6;
  a.channel = ChannelConfig();
  a.channel.snr_db = plan.snr_db;
  a.channel.carrier_hz = plan.carriers.at(0);
  a.channel.sample_ppm = std::isnan(plan.ppm) ? plan.carriers.at(0) / 915.0e6 * 1.0e6 : plan.ppm;
  a.channel.profile = plan.profile;
  a.channel.max_delay = plan.cp;
  if (plan.profile) a.channel.delay_spread = exponential_decay(plan.cp / (plan.profile == 1 ? 8.0 : 4.0), plan.cp);

  // Build the whole stream
  std::mt19937_64 rng(seed * 977 + r);
  std::uniform_real_distribution<double> fraction(0.0, 1.0);
  std::vector<TxPacket> packets;
  std::vector<double> starts;
  double at = 600.0 + 17.0 * r + fraction(rng);
  for (int j = 0; j < plan.packets; ++j) {
    packets.push_back(make_packet(a.air, plan.length, seed * 1000 + r * 100 + j));
    starts.push_back(at);
    at += double(packets.back().wave.size()) + plan.gap + fraction(rng);
  }
  Received whole = render_stream({}, int(at) + 200, a.channel, seed * 31 + r);
  for (int j = 0; j < plan.packets; ++j) {
    const double carrier = plan.carriers.at(j % plan.carriers.size());
    const double ppm = std::isnan(plan.ppm) ? carrier / 915.0e6 * 1.0e6 : plan.ppm;
    add_packet(whole.samples, packets[j].wave, starts[j], a.channel, whole.taps, carrier, ppm, seed * 53 + r * 7 + j);
  }

  // Keep the one packet with its own carrier and sampling offset
  const int begin = int(std::floor(starts[keep])) - 300;
  const int end = std::min(int(whole.samples.size()), int(starts[keep]) + int(packets[keep].wave.size()) + 300);
  a.channel.carrier_hz = plan.carriers.at(keep % plan.carriers.size());
  a.channel.sample_ppm = std::isnan(plan.ppm) ? a.channel.carrier_hz / 915.0e6 * 1.0e6 : plan.ppm;
  a.received = whole;
  a.received.samples.assign(whole.samples.begin() + begin, whole.samples.begin() + end);
  a.received.burst_taps.clear();
  a.packets = {packets[keep]};
  a.starts = {starts[keep] - begin};
  a.lengths = {plan.length};
  const double noise_per_part = std::sqrt(a.received.noise_variance / 2.0);
  a.quant_shift = std::clamp(int(std::floor(std::log2(noise_per_part))), 0, 15);

  Scoreboard& sb = a.scoreboard;
  sb.air = &a.air;
  sb.header_symbols = a.header_symbols;
  sb.expected = {{plan.length, 0}};
  sb.on_header_done = [&bench, &a](int pkt) {
    a.replies.push_back({bench.cycle + uint64_t(a.decoder_delay), pkt, a.lengths.at(0)});
  };
  std::printf("rx%d: N %d, CP %d, %.1f dB, %s, sweep packet %d of %d (carrier %+.0f Hz, sampling %+.1f ppm), samples "
              "%d to %d of the sweep stream, QUANT_SHIFT %d\n",
              r, plan.n, plan.cp, plan.snr_db, plan.profile ? "exponential profile" : "AWGN", keep, plan.packets,
              a.channel.carrier_hz, a.channel.sample_ppm, begin, end, a.quant_shift);
}

// Largest squared normalized correlation of the received samples, derotated with the true carrier, against a tap
// table, over the results whose newest sample lies from first to last
struct AcqCrossing {
  double rho2 = 0.0;
  int newest = -1;
};

AcqCrossing acq_largest_correlation(const RxAgent& a, const std::vector<Tap>& taps, int count, int first, int last) {
  AcqCrossing out;
  const double step = a.channel.carrier_hz / SampleRate;
  std::vector<cplx> derotated(a.fed.size(), 0.0);
  for (int k = std::max(0, first - count); k <= last && k < int(a.fed.size()); ++k)
    derotated[k] = a.fed[k] * rotation(-step * k);
  for (int k = std::max(first, count); k <= last && k < int(a.fed.size()); ++k) {
    const ModelCorrelation c = model_correlate(derotated, k, taps, count);
    const double rho2 = c.power / std::max(c.tap_energy * c.sample_energy, 1e-30);
    if (rho2 > out.rho2) out = {rho2, k};
  }
  return out;
}

// Print the model's peaks and window of the kept packet
void acq_print_model(const RxAgent& a, const ModelConfig& config) {
  ft_trace_model(a, 0, model_receive(a.fed, 0, a.lengths[0], a.air, config), config.edge_fraction);
}

// Close the kept packet of a sweep slice: an end record, its first data window where the taps allow and its SNR
// within 0.5 dB of the model's
void acq_check_slice(Bench& bench, int r, const AcqRegisters& regs) {
  RxAgent& a = bench.rx[r];
  const ModelConfig config = acq_model_config(a, regs);
  acq_print_model(a, config);
  if (!bench.error.empty()) return;
  const std::vector<int> owner = ft_match(bench, r);
  if (owner[0] < 0) {
    bench.fail("rx" + std::to_string(r) + " packet 0: no end record");
    return;
  }

  // Check the window on every channel, also where the scoreboard's multipath check is not armed
  const double ratio = 1.0 + a.channel.sample_ppm * 1e-6;
  const std::vector<cplx>& taps = a.received.taps;
  const WindowRange range = window_range(taps, regs.ft.edge_fraction / 256.0, a.air.cp);
  const double symbol = a.starts[0] + double(a.packets[0].data_start + a.air.cp) / ratio;
  const double window = double(a.scoreboard.results[owner[0]].record.window_start) - symbol;
  std::printf("rx%d packet 0: first data window %+.2f samples from the first path's symbol start, allowed from %+.2f "
              "to %+.2f\n",
              r, window, range.earliest / ratio, range.latest / ratio);
  if (window < range.earliest / ratio || window > range.latest / ratio)
    bench.fail("rx" + std::to_string(r) + " packet 0: first data window " + std::to_string(window) +
               " samples from the first path's symbol start, outside the range the taps allow");
  const int last_delay = int(taps.size()) - 1;
  ft_check_packet(bench, r, size_t(owner[0]), 0, 0, config, last_delay, false);
}

// Packet 24 of rx2 in perf_detect_128: the short-preamble correlation crosses SP_THRESHOLD again one period after
// the preamble has ended, and the window must still be placed on LTS1
int test_acq_false_crossing(uint64_t seed) {
  constexpr int Rx = 2, Keep = 24;
  Bench bench(seed);
  bench.watchdog = 400000;
  AcqSweepStream plan;
  plan.n = 128;
  plan.cp = 16;
  plan.snr_db = 3.0;
  plan.packets = 50;
  plan.length = 1;
  plan.header_symbols = 1;
  plan.ppm = std::nan("");
  std::mt19937_64 rng(seed * 101 + Rx);
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  for (int j = 0; j < plan.packets; ++j) plan.carriers.push_back(36600.0 * (2.0 * (j + unit(rng)) / plan.packets - 1.0));
  std::shuffle(plan.carriers.begin(), plan.carriers.end(), rng);
  acq_sweep_packet(bench, Rx, plan, seed, Keep);

  const AcqRegisters regs = acq_registers(plan.n, plan.cp);
  if (ft_model_only(bench, [&](const RxAgent& a) { return acq_model_config(a, regs); }))
    return finish(bench, "acq_false_crossing_128");
  bench.reset(10);
  for (int i = 0; i < 16; ++i) bench.tick();
  if (!acq_bring_up(bench, {Rx}, regs)) return finish(bench, "acq_false_crossing_128");
  if (ft_run_to_end(bench)) std::printf("[%10llu] stream ended\n", (unsigned long long)bench.cycle);

  // The stimulus must hold the crossing one period after the last period of the preamble
  RxAgent& a = bench.rx[Rx];
  const double ratio = 1.0 + a.channel.sample_ppm * 1e-6;
  const int preamble_end = int(std::lround(a.starts[0] + a.air.sp_length() / ratio));
  const AcqCrossing crossing = acq_largest_correlation(a, a.air.sp_taps, model_tap_count(a.air.sp_tap_count),
                                                       preamble_end + a.air.lag - 3, preamble_end + a.air.lag + 3);
  std::printf("rx%d: short-preamble correlation after the preamble, rho^2 %.3f at %+d samples from its end, "
              "reset SP_THRESHOLD %.3f\n",
              Rx, crossing.rho2, crossing.newest - preamble_end, SpThreshold / 65536.0);
  if (crossing.rho2 < SpThreshold / 65536.0)
    bench.fail("the stimulus no longer holds a short-preamble crossing one period after the preamble");
  acq_check_slice(bench, Rx, regs);
  return finish(bench, "acq_false_crossing_128");
}

// Packet 2 of rx1 in perf_loss_128_cp32_cp8_0db: at 0 dB on the exponential profile the LTS correlation crosses
// the reset LTS_THRESHOLD inside the short preamble, and the packet must still end with its window on LTS1
int test_acq_overrun(uint64_t seed) {
  constexpr int Rx = 1, Keep = 2;
  Bench bench(seed);
  bench.watchdog = 400000;
  AcqSweepStream plan;
  plan.n = 128;
  plan.cp = 32;
  plan.profile = 1;
  plan.snr_db = 0.0;
  plan.carriers = {-36600.0};
  plan.ppm = -40.0;
  acq_sweep_packet(bench, Rx, plan, seed, Keep);
  const AcqRegisters regs = acq_registers(plan.n, plan.cp);
  if (ft_model_only(bench, [&](const RxAgent& a) { return acq_model_config(a, regs); }))
    return finish(bench, "acq_overrun_128_0db");
  bench.reset(10);
  for (int i = 0; i < 16; ++i) bench.tick();
  if (!acq_bring_up(bench, {Rx}, regs)) return finish(bench, "acq_overrun_128_0db");
  if (ft_run_to_end(bench)) std::printf("[%10llu] stream ended\n", (unsigned long long)bench.cycle);

  // The stimulus must hold an LTS crossing inside the short preamble
  RxAgent& a = bench.rx[Rx];
  const double ratio = 1.0 + a.channel.sample_ppm * 1e-6;
  const int lts_count = model_tap_count(a.air.lts_tap_count);
  const int first = int(std::ceil(a.starts[0])) + lts_count;
  const int last = int(std::floor(a.starts[0] + a.air.sp_length() / ratio));
  const AcqCrossing crossing = acq_largest_correlation(a, a.air.lts_taps, lts_count, first, last);
  std::printf("rx%d: largest LTS correlation inside the short preamble rho^2 %.3f at %+.0f samples from its end, "
              "reset LTS_THRESHOLD %.3f\n",
              Rx, crossing.rho2, crossing.newest - (a.starts[0] + a.air.sp_length() / ratio), LtsThreshold / 65536.0);
  if (crossing.rho2 < LtsThreshold / 65536.0)
    bench.fail("the stimulus no longer holds an LTS crossing inside the short preamble");
  acq_check_slice(bench, Rx, regs);
  return finish(bench, "acq_overrun_128_0db");
}
