// DC offset runs

constexpr double DcLargeOffset = 1600.0;

// Large DC offset with the carrier that moves it onto a data tone, N/8 CP, 30 dB, eight packets
// The derotator moves the input's DC to minus the carrier offset, onto tone -k for a carrier of k tone spacings.
// Below N = 512 one spacing exceeds the carrier range, so the carrier is the range's edge and the DC sits
// nearest tone -1.
int test_dc_tone(uint64_t seed, int n) {
  Bench bench(seed);
  const double spacing = SampleRate / n;
  const int tone = -std::max(1, int(std::floor(PerfCarrierLimit / spacing)));
  PerfStream plan;
  plan.n = n;
  plan.cp = n / 8;
  plan.snr_db = 30.0;
  plan.carriers = {std::min(PerfCarrierLimit, -tone * spacing)};
  plan.ppm = plan.carriers[0] / 915.0e6 * 1.0e6;
  plan.dc = cplx(DcLargeOffset, -0.6 * DcLargeOffset);
  plan.packets = 2;
  plan.length = 6;
  bench.watchdog = uint64_t(plan.packets) * (3 * n + plan.length * (n + plan.cp) + 1500) * SamplePeriod * 2 + 400000;
  for (int r = 0; r < NumRx; ++r) {
    plan.smooth = r % 3;
    perf_prepare(bench, r, plan, seed);
    if (bench.rx[r].air.kind[tone_to_bin(tone, n)] != KindData)
      bench.fail("tone " + std::to_string(tone) + " is not a data tone");
  }
  std::printf("DC %.0f%+.0fj LSB against %.0f LSB rms of signal, carrier %+.1f Hz, DC moved to %+.2f tone spacings, "
              "nearest data tone %+d\n",
              plan.dc.real(), plan.dc.imag(), bench.rx[0].channel.amplitude, plan.carriers[0],
              -plan.carriers[0] / spacing, tone);
  if (!bench.error.empty()) return finish(bench, "dc_tone");
  bench.reset(10);
  for (int i = 0; i < 16; ++i) bench.tick();
  if (!perf_bring_up(bench, {0, 1, 2, 3}) || !perf_run_to_end(bench)) return finish(bench, "dc_tone");
  std::printf("[%10llu] every stream ended\n", (unsigned long long)bench.cycle);

  // Score against the model, and the model against an ideal DC removal
  const PerfScore score = perf_score(bench, plan, tone);
  if (!bench.error.empty()) return finish(bench, "dc_tone");
  const int sent = plan.packets * NumRx;
  const double loss = score.model_snr - score.rtl_snr;
  const double dc_cost = score.ideal_snr - score.model_snr;
  auto snr = [](const PerfEnergy& e) { return 10.0 * std::log10(e.signal / std::max(e.error, 1e-30)); };
  std::printf("dc tone: n %d carrier %.1f tone %+d packets %d scored %d rtl_snr %.3f model_snr %.3f ideal_snr %.3f "
              "loss %.3f dc_cost %.3f tone_rtl_snr %.2f tone_model_snr %.2f tone_ideal_snr %.2f\n",
              n, plan.carriers[0], tone, sent, score.scored, score.rtl_snr, score.model_snr, score.ideal_snr, loss,
              dc_cost, snr(score.tone_rtl), snr(score.tone_model), snr(score.tone_ideal));
  if (score.scored < sent)
    bench.fail(std::to_string(score.scored) + " of " + std::to_string(sent) + " packets scored (" +
               std::to_string(score.rtl_missed) + " without an end record, " + std::to_string(score.model_missed) +
               " missed by the model)");
  else if (loss > PerfLossLimit)
    bench.fail("post-equalization SNR " + std::to_string(score.rtl_snr) + " dB, more than 0.5 dB below the model's " +
               std::to_string(score.model_snr) + " dB");
  else if (score.ideal_snr - score.rtl_snr > PerfLossLimit)
    bench.fail("post-equalization SNR " + std::to_string(score.rtl_snr) +
               " dB, more than 0.5 dB below the model with an ideal DC removal (" + std::to_string(score.ideal_snr) +
               " dB)");
  return finish(bench, "dc_tone");
}

// Parts of the loud data values, one large part at most so that |Z| stays below 32
constexpr double EqSmallPart = 0.25, EqLargePart = 1.2;

// Packet whose data symbols, pilots included, are scaled by gain and turned against the training field
// The pilots carry the turn to the common phase, so the equalizer rotates it back and outputs gain times X.
TxPacket eq_loud_packet(const AirInterface& air, int symbols, double gain, double turn, uint64_t seed) {
  TxPacket packet = make_packet(air, 0, seed);
  std::mt19937_64 rng(seed * 13 + 5);
  std::uniform_int_distribution<int> draw(0, 11);
  const cplx factor = std::polar(gain / std::sqrt(double(air.used_bins.size())), 2.0 * M_PI * turn);
  for (int symbol = 0; symbol < symbols; ++symbol) {
    std::vector<cplx> spectrum(air.n, 0.0);
    std::vector<cplx> sent;
    for (int bin : air.data_bins) {
      const int value = draw(rng);
      const double re = (value & 1 ? 1.0 : -1.0) * (value % 3 == 1 ? EqLargePart : EqSmallPart);
      const double im = (value & 2 ? 1.0 : -1.0) * (value % 3 == 2 ? EqLargePart : EqSmallPart);
      spectrum[bin] = cplx(re, im);
      sent.push_back(gain * cplx(re, im));
    }
    for (int bin : air.pilot_bins) spectrum[bin] = unit_value(air.pilot_value[bin]);
    std::vector<cplx> wave = ifft(spectrum);
    for (cplx& v : wave) v *= factor;
    for (int i = air.n - air.cp; i < air.n; ++i) packet.wave.push_back(wave[i]);
    packet.wave.insert(packet.wave.end(), wave.begin(), wave.end());
    packet.data.push_back(sent);
  }
  return packet;
}

// Equalizer output saturation with data 26 dB above the training field, one N per receiver, 30 dB
// Each part of Z is rounded and saturated once, after the phase correction. A part whose model value is inside
// the output range must match the model, and a part beyond it must sit at the rail.
int test_eq_saturation(uint64_t seed) {
  constexpr double Gain = 20.0;
  constexpr int Packets = 2, Symbols = 4;
  const double turns_of[NumRx] = {0.11, 0.37, -0.23, -0.46};
  Bench bench(seed);
  bench.watchdog = 2000000;
  for (int r = 0; r < NumRx; ++r) {
    RxAgent& a = bench.rx[r];
    const RxPlan plan{.n = 128 << r, .cp = 16 << r, .smooth = r % 3, .carrier_hz = 12000.0 - 7000.0 * r,
                      .snr_db = 30.0, .ready_probability = 0.8, .stall_max = 6,
                      .lengths = std::vector<int>(Packets, Symbols), .amplitude = 250.0};
    a.active = true;
    a.air = make_air_interface(plan.n, plan.cp, plan.n / 4, seed * 7 + r);
    apply_plan(a, plan);
    a.lengths = plan.lengths;
    a.packets.clear();
    a.starts.clear();
    std::vector<Burst> bursts;
    double at = plan.lead_in + 13.0 * r;
    for (int j = 0; j < Packets; ++j) {
      a.packets.push_back(eq_loud_packet(a.air, Symbols, Gain, turns_of[r], seed * 1000 + r * 100 + j));
      a.starts.push_back(at);
      at += double(a.packets.back().wave.size()) + plan.gap;
    }
    for (int j = 0; j < Packets; ++j) bursts.push_back({&a.packets[j].wave, a.starts[j]});
    a.received = render_stream(bursts, int(at) + 200, a.channel, seed * 31 + r);
    a.quant_shift = std::clamp(int(std::floor(std::log2(std::sqrt(a.received.noise_variance / 2.0)))), 0, 15);
    Scoreboard& sb = a.scoreboard;
    sb.air = &a.air;
    sb.header_symbols = a.header_symbols;
    sb.expected.assign(Packets, {Symbols, 0});

    // Allow a detection on the fall from the loud data back to noise after each packet
    sb.max_extra_records = Packets;
    sb.on_header_done = [&bench, &a](int pkt) {
      a.replies.push_back({bench.cycle + uint64_t(a.decoder_delay), pkt, a.lengths.at(0)});
    };
    std::printf("rx%d: N %d, CP %d, training at %.0f LSB rms and %.0f dB, data symbols %.0f times louder and turned by "
                "%+.2f turns, carrier %+.0f Hz, %d packets of %d symbols\n",
                r, plan.n, plan.cp, plan.amplitude, plan.snr_db, Gain, turns_of[r], plan.carrier_hz, Packets, Symbols);
  }
  bench.reset(10);
  for (int i = 0; i < 16; ++i) bench.tick();
  if (!bring_up(bench, {0, 1, 2, 3}) || !run_traffic(bench)) return finish(bench, "eq_saturation");
  std::printf("[%10llu] all closing records received\n", (unsigned long long)bench.cycle);

  // Compare every part with the model, split at the output range
  const double rail = 32767.0 / 4096.0;
  int saturated = 0, inside = 0, wrong_rail = 0;
  PerfEnergy rtl_inside, model_inside;
  for (int r = 0; r < NumRx && bench.error.empty(); ++r) {
    RxAgent& a = bench.rx[r];
    for (int j = 0; j < Packets; ++j) {
      const ModelPacket model =
          model_receive(a.fed, std::max(0, int(a.starts[j]) - 200), Symbols, a.air, model_config(a));
      if (!model.found) {
        bench.fail("rx" + std::to_string(r) + " packet " + std::to_string(j) + ": the model finds no packet");
        break;
      }
      const PacketResult& got = a.scoreboard.results.at(j);
      dump_tones(a, j, got, model);
      double largest = 0.0;
      for (int m = 0; m < Symbols; ++m)
        for (size_t i = 0; i < a.air.data_bins.size(); ++i) {
          const cplx block = got.tones[m][i], expect = model.tones[m][i], sent = a.packets[j].data[m][i];
          largest = std::max(largest, std::abs(sent));
          const double parts[3][2] = {{block.real(), block.imag()}, {expect.real(), expect.imag()},
                                      {sent.real(), sent.imag()}};
          for (int p = 0; p < 2; ++p) {
            if (std::abs(parts[1][p]) >= rail) {
              ++saturated;
              if (std::abs(parts[0][p]) < rail - 1.0 / 4096.0 || parts[0][p] * parts[1][p] < 0.0) {
                if (wrong_rail++ < 8)
                  std::printf("rx%d packet %d symbol %d tone %zu: part %d is %+.4f, model %+.4f at the rail\n", r, j,
                              m, i, p, parts[0][p], parts[1][p]);
              }
              continue;
            }
            ++inside;
            rtl_inside.signal += parts[2][p] * parts[2][p];
            rtl_inside.error += (parts[0][p] - parts[2][p]) * (parts[0][p] - parts[2][p]);
            model_inside.signal += parts[2][p] * parts[2][p];
            model_inside.error += (parts[1][p] - parts[2][p]) * (parts[1][p] - parts[2][p]);
          }
        }
      std::printf("rx%d packet %d: largest |gain X| %.2f, SNR of all tones RTL %.2f dB, model %.2f dB\n", r, j,
                  largest, snr_db(got.tones, a.packets[j].data), snr_db(model.tones, a.packets[j].data));
    }
  }
  if (!bench.error.empty()) return finish(bench, "eq_saturation");
  const double loss = 10.0 * std::log10(rtl_inside.error / std::max(model_inside.error, 1e-30));
  std::printf("eq saturation: %d parts at the rail in the model, %d of them not at the same rail in the block, %d "
              "parts inside the range, SNR RTL %.2f dB, model %.2f dB (loss %+.2f dB)\n",
              saturated, wrong_rail, inside, 10.0 * std::log10(rtl_inside.signal / rtl_inside.error),
              10.0 * std::log10(model_inside.signal / model_inside.error), loss);
  if (saturated == 0 || inside == 0)
    bench.fail("the stimulus left no part at the rail or none inside the range");
  else if (wrong_rail)
    bench.fail(std::to_string(wrong_rail) + " parts saturated in the model but not at the same rail in the block");
  else if (loss > PerfLossLimit)
    bench.fail("parts inside the output range more than 0.5 dB below the model");
  return finish(bench, "eq_saturation");
}

// Packets taken before the first trusted DC block, each after a soft reset, with the blocker's estimate handed over
// N = 128 and 256, CP = N/8, guard 32, L = M_sp = 32, 14 periods, DET_CFG.WINDOW 32, AGC off, noise 90 LSB rms per
// part and no DC. The period has 20 of its 32 chips at +1, so the preamble carries DC. Every round soft resets
// each receiver with ENABLE set, starts its stream when the reset ends, and sends one packet of H = 2 symbols 150
// to 270 samples later, followed by 3,000 samples of noise. Each packet must close with its end record, and
// nothing else may close.
int test_dc_first_packet_soft_reset(uint64_t seed) {
  constexpr int Lag = 32, Window = 32, Periods = 14, Guard = 32, Ones = 20, Rounds = 3, Length = 2, Tail = 3000;
  constexpr int QuantShift = 6, LatestReply = 40;
  constexpr double NoisePerPart = 90.0, Snr = 24.0, CarrierLimit = 0.003;
  const int sizes[NumRx] = {128, 256, 128, 256};
  const double amplitude = NoisePerPart * std::sqrt(2.0) * std::pow(10.0, Snr / 20.0);
  Bench bench(seed);
  bench.watchdog = 800000;
  std::mt19937_64 rng(seed * 13 + 7);
  FtThresholds thresholds[NumRx];

  // Give every receiver a short-preamble period with a DC component
  for (int r = 0; r < NumRx; ++r) {
    RxAgent& a = bench.rx[r];
    a.active = true;
    a.air = make_air_interface(sizes[r], sizes[r] / 8, Guard, seed * 7 + r, Lag);
    a.air.periods = Periods;
    std::vector<double> chips(Lag, -1.0);
    std::fill(chips.begin(), chips.begin() + Ones, 1.0);
    std::shuffle(chips.begin(), chips.end(), rng);
    a.air.sp_period.assign(chips.begin(), chips.end());
    a.air.sp_taps = quantize_taps(a.air.sp_period, a.air.sp_tap_count);
    thresholds[r] = ft_thresholds(a.air);
    a.quant_shift = QuantShift;
    a.scoreboard.air = &a.air;
    std::printf("rx%d: N %d, CP %d, guard %d, L %d, %d periods, chips", r, a.air.n, a.air.cp, Guard, Lag, Periods);
    for (double chip : chips) std::printf("%c", chip > 0.0 ? '+' : '-');
    std::printf(", FT_THRESH 0x%04x and 0x%04x\n", thresholds[r].sp, thresholds[r].lts);
  }
  bench.reset(10);
  for (int i = 0; i < 16; ++i) bench.tick();
  const bool up = bring_up_with(bench, {0, 1, 2, 3}, [&](int r) {
    bench.write(r, MGO_DET_CFG,
                MGO_FIELD_SET(MGO_DET_CFG_LAG, Lag) | MGO_FIELD_SET(MGO_DET_CFG_WINDOW, Window) |
                    MGO_FIELD_SET(MGO_DET_CFG_HOLD_COUNT, DetHold) | MGO_FIELD_SET(MGO_DET_CFG_DC_SHIFT, DetDcShift) |
                    MGO_FIELD_SET(MGO_DET_CFG_QUANT_SHIFT, QuantShift));
    ft_threshold_writes(bench, r, thresholds[r]);
  });
  if (!up) return finish(bench, "dc_first_packet_soft_reset");

  int packets = 0, ended = 0, extra = 0;
  size_t records_before[NumRx] = {};
  for (int round = 0; round < Rounds && bench.error.empty(); ++round) {
    // Plan one packet per receiver and check that the model receives it
    for (int r = 0; r < NumRx; ++r) {
      RxAgent& a = bench.rx[r];
      const double start = std::uniform_real_distribution<double>(150.0, 270.0)(rng);
      const double carrier = std::uniform_real_distribution<double>(-CarrierLimit, CarrierLimit)(rng) * SampleRate;
      const RxPlan plan{.n = a.air.n, .cp = a.air.cp, .carrier_hz = carrier, .snr_db = Snr,
                        .ready_probability = 0.8, .stall_max = 6,
                        .decoder_delay = std::uniform_int_distribution<int>(1, LatestReply)(rng),
                        .lengths = {Length}, .lead_in = start, .amplitude = amplitude};
      a.restart();
      apply_plan(a, plan);
      a.lengths = plan.lengths;
      a.packets = {make_packet(a.air, Length, seed * 1000 + round * 100 + r)};
      a.starts = {start};
      const int length = int(start) + int(a.packets[0].wave.size()) + Tail;
      render_and_arm(bench, r, {{&a.packets[0].wave, start}}, length, seed * 5 + round);
      a.scoreboard.max_extra_records = 1000000;
      records_before[r] = seen_records(a).size();
      if (a.quant_shift != QuantShift) bench.fail("rx" + std::to_string(r) + " noise does not give QUANT_SHIFT 6");
      ModelConfig config = with_thresholds(model_config(a), thresholds[r]);
      config.window = Window;
      const std::vector<cplx> samples = front_end_samples(a.received.samples);
      const ModelPacket model = model_receive(samples, 0, Length, a.air, config);

      // Count the model's detections on the noise after the packet, with no header wait given to it
      const ModelPacket tail = model.found ? model_receive(samples, model.end + 1, Length, a.air, config) : model;
      std::printf("round %d rx%d: packet of %d symbols at sample %.2f to %.0f, carrier %+.0f Hz (%+.5f turns per "
                  "sample), %.0f dB, header result %d cycles after its last tone, %d samples; model trigger %d, SNR "
                  "%.2f dB, %zu detections after the packet\n",
                  round, r, Length, start, start + a.packets[0].wave.size(), carrier, carrier / SampleRate, Snr,
                  a.decoder_delay, length, model.trigger, model.found ? snr_db(model.tones, a.packets[0].data) : -99.0,
                  tail.attempts.size() + (tail.found ? 1 : 0));
      if (!model.found)
        bench.fail("round " + std::to_string(round) + " rx" + std::to_string(r) + ": the model finds no packet (" +
                   std::to_string(model.unconfirmed) + " detections not confirmed, " + std::to_string(model.no_lts) +
                   " without an LTS peak)");
    }
    if (!bench.error.empty()) break;

    // Soft reset each receiver and start its stream as the reset ends
    for (int r = 0; r < NumRx && bench.error.empty(); ++r) {
      if (!soft_reset(bench, r, MGO_CTRL_ENABLE_MASK)) break;
      bench.start_stream(r);
      std::printf("[%10llu] round %d rx%d: soft reset over, stream started\n", (unsigned long long)bench.cycle, round,
                  r);
    }
    if (!bench.error.empty()) break;
    perf_run_to_end(bench);

    // Check that each packet closed with its end record and nothing else closed, also after a failed check
    for (int r = 0; r < NumRx; ++r) {
      const RxAgent& a = bench.rx[r];
      const std::vector<SeenRecord> records = seen_records(a);
      const double packet_end = a.starts[0] + double(a.packets[0].wave.size());
      ++packets;
      for (size_t k = records_before[r]; k < records.size(); ++k) {
        const SeenRecord& rec = records[k];
        const int sample = int(samples_before(a, rec.cycle));
        if (rec.end && rec.symbols == uint32_t(Length) && rec.window > a.starts[0] && rec.window < packet_end) {
          ++ended;
          std::printf("round %d rx%d: end record, %u symbols, coarse %+.0f Hz, first data window at sample %u\n",
                      round, r, rec.symbols, rec.coarse * HzPerWord, rec.window);
          continue;
        }
        ++extra;
        std::printf("round %d rx%d: %s record cause %d at input sample %d, %+.0f samples from the packet's last "
                    "sample, %u tones\n",
                    round, r, rec.end ? "end" : "abort", rec.cause, sample, sample - packet_end, rec.tones_seen);
      }
    }
  }
  std::printf("dc first packet: %d packets, %d end records, %d other records\n", packets, ended, extra);
  if (packets != Rounds * NumRx)
    bench.fail(std::to_string(packets) + " of " + std::to_string(Rounds * NumRx) + " packets sent");
  if (ended != packets)
    bench.fail(std::to_string(packets - ended) + " of " + std::to_string(packets) +
               " packets without their end record");
  if (extra)
    bench.fail(std::to_string(extra) + " records besides the end records of " + std::to_string(packets) + " packets");
  return finish(bench, "dc_first_packet_soft_reset");
}
