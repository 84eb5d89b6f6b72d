// Runs on changes while the receivers listen

// DC step while the receivers listen, then a packet, N = 256, L = W = 32, DC_SHIFT 6
// The step is 16 and -12 times 2^QUANT_SHIFT. After it the blocker may cause up to two detections, one on the
// decaying offset and one on the reload, then the receiver must stay quiet, renew its packet DC estimate and
// receive the packet at its own carrier.
int test_dc_step_listen(uint64_t seed) {
  constexpr int Lag = 32, Window = 32, StepAt = 3000, PacketAt = 15000, Length = 4;
  constexpr int FollowSamples = 2048, MaxFollowDetections = 2;
  const int shifts[NumRx] = {5, 7, 5, 7};
  const double noise_after_shift[NumRx] = {1.2, 1.5, 1.9, 1.1};
  const double carriers[NumRx] = {30000.0, -25000.0, 15000.0, -36000.0};
  Bench bench(seed);
  bench.watchdog = uint64_t(PacketAt + 8000) * SamplePeriod + 400000;
  cplx before[NumRx], after[NumRx];
  FtThresholds thresholds[NumRx];
  for (int r = 0; r < NumRx; ++r) {
    RxAgent& a = bench.rx[r];
    const double unit = std::ldexp(1.0, shifts[r]);
    const double noise = noise_after_shift[r] * unit;
    const RxPlan plan{.n = 256, .cp = 32, .carrier_hz = carriers[r], .snr_db = 20.0, .ready_probability = 0.8,
                      .stall_max = 6, .lengths = {Length}, .lead_in = PacketAt + 0.37 * r,
                      .dc = cplx(5.0 * unit, -3.0 * unit), .amplitude = noise * std::sqrt(2.0) * 10.0};
    a.active = true;
    a.air = make_air_interface(plan.n, plan.cp, plan.n / 4, seed * 7 + r, Lag);
    thresholds[r] = ft_thresholds(a.air);
    apply_plan(a, plan);
    a.lengths = plan.lengths;
    a.packets = {make_packet(a.air, Length, seed * 1000 + r * 100)};
    a.starts = {plan.lead_in};
    const int length = int(plan.lead_in) + int(a.packets[0].wave.size()) + 3000;
    render_and_arm(bench, r, {{&a.packets[0].wave, a.starts[0]}}, length, seed);
    a.scoreboard.max_extra_records = 1000000;

    // Step the DC offset
    before[r] = plan.dc;
    after[r] = plan.dc + cplx(16.0 * unit, -12.0 * unit);
    for (int i = StepAt; i < length; ++i) a.received.samples[i] += after[r] - before[r];
    std::printf("rx%d: N %d, L %d, W %d, QUANT_SHIFT %d, noise %.0f LSB rms per part (%.1f LSB after the shift), DC "
                "%+.0f%+.0fj stepping to %+.0f%+.0fj at sample %d, packet of %d symbols at sample %.2f, carrier %+.0f "
                "Hz, %.0f dB, %zu samples\n",
                r, plan.n, Lag, Window, a.quant_shift, noise, noise / unit, before[r].real(), before[r].imag(),
                after[r].real(), after[r].imag(), StepAt, Length, a.starts[0], carriers[r], plan.snr_db,
                a.received.samples.size());
    if (a.quant_shift != shifts[r]) bench.fail("rx" + std::to_string(r) + " noise does not give its QUANT_SHIFT");
  }
  if (!bench.error.empty()) return finish(bench, "dc_step_listen");
  bench.reset(10);
  for (int i = 0; i < 16; ++i) bench.tick();
  const bool up = bring_up_with(bench, {0, 1, 2, 3}, [&](int r) {
    bench.write(r, MGO_DET_CFG,
                MGO_FIELD_SET(MGO_DET_CFG_LAG, Lag) | MGO_FIELD_SET(MGO_DET_CFG_WINDOW, Window) |
                    MGO_FIELD_SET(MGO_DET_CFG_HOLD_COUNT, DetHold) | MGO_FIELD_SET(MGO_DET_CFG_DC_SHIFT, DetDcShift) |
                    MGO_FIELD_SET(MGO_DET_CFG_QUANT_SHIFT, bench.rx[r].quant_shift));
    ft_threshold_writes(bench, r, thresholds[r]);
  });
  if (!up || !perf_run_to_end(bench)) return finish(bench, "dc_step_listen");
  std::printf("[%10llu] every stream ended\n", (unsigned long long)bench.cycle);

  for (int r = 0; r < NumRx; ++r) {
    RxAgent& a = bench.rx[r];
    const std::string where = "rx" + std::to_string(r) + " ";

    // Detections without a packet, by the input sample at their record
    int early = 0, following = 0, late = 0;
    for (const SeenRecord& rec : seen_records(a)) {
      if (rec.end || rec.tones_seen) continue;
      const int sample = int(samples_before(a, rec.cycle));
      if (sample >= int(a.starts[0]) && rec.cause != int(MGO_CAUSE_NOT_CONFIRMED)) continue;
      (sample < StepAt ? early : sample < StepAt + FollowSamples ? following : late) += 1;
      std::printf("rx%d: detection without a packet, cause %d, record at sample %d (%+d from the step)\n", r, rec.cause,
                  sample, sample - StepAt);
    }
    std::printf("rx%d: detections without a packet: %d before the step, %d within %d samples after it, %d later\n", r,
                early, following, FollowSamples, late);
    if (early)
      bench.fail(where + std::to_string(early) + " detections on noise before the DC step");
    else if (following > MaxFollowDetections)
      bench.fail(where + std::to_string(following) + " detections while the blocker follows the DC step, at most " +
                 std::to_string(MaxFollowDetections));
    else if (late)
      bench.fail(where + std::to_string(late) + " detections more than " + std::to_string(FollowSamples) +
                 " samples after the DC step");

    // The packet against the model, and against the model with the true DC removed
    const int ends = int(std::count_if(a.scoreboard.results.begin(), a.scoreboard.results.end(),
                                       [](const PacketResult& p) { return p.record.end; }));
    if (ends != 1) {
      bench.fail(where + std::to_string(ends) + " end records for the packet after the DC step");
      continue;
    }
    ModelConfig config = with_thresholds(model_config(a), thresholds[r]);
    config.window = Window;
    const int from = int(a.starts[0]) - 200;
    const ModelPacket model = model_receive(a.fed, from, Length, a.air, config);
    std::vector<cplx> clean(a.fed);
    for (size_t i = 0; i < clean.size(); ++i) clean[i] -= int(i) < StepAt ? before[r] : after[r];
    ModelConfig ideal_config = config;
    ideal_config.packet_dc = false;
    const ModelPacket ideal = model_receive(clean, from, Length, a.air, ideal_config);
    const ModelPacket from_start = model_receive(a.fed, 0, Length, a.air, config);
    std::printf("rx%d: the model takes %zu detections without a packet, at", r, from_start.attempts.size());
    for (const ModelAttempt& attempt : from_start.attempts) std::printf(" %+d", attempt.trigger - StepAt);
    std::printf(" samples from the step\n");
    const Record& record = a.scoreboard.results[0].record;
    const double rtl_snr = snr_db(a.scoreboard.results[0].tones, a.packets[0].data);
    const double model_snr = model.found ? snr_db(model.tones, a.packets[0].data) : -99.0;
    const double ideal_snr = ideal.found ? snr_db(ideal.tones, a.packets[0].data) : -99.0;
    const double frequency = (double(record.coarse) + double(record.fine)) / TurnScale * SampleRate;
    std::printf("rx%d packet 0: SNR RTL %.2f dB, model %.2f dB, model with the true DC removed %.2f dB, frequency RTL "
                "%+.1f Hz (coarse %+.1f Hz), true %+.1f Hz\n",
                r, rtl_snr, model_snr, ideal_snr, frequency, record.coarse * HzPerWord, carriers[r]);
    if (!model.found || !ideal.found)
      bench.fail(where + "the model finds no packet after the DC step");
    else if (std::abs(frequency - carriers[r]) > 0.02 * SampleRate / a.air.n)
      bench.fail(where + "packet frequency " + std::to_string(frequency) + " Hz, sent at " +
                 std::to_string(carriers[r]) + " Hz");
    else if (rtl_snr < model_snr - 0.5)
      bench.fail(where + "packet SNR " + std::to_string(rtl_snr) + " dB, more than 0.5 dB below the model's " +
                 std::to_string(model_snr) + " dB");
    else if (rtl_snr < ideal_snr - 0.5)
      bench.fail(where + "packet SNR " + std::to_string(rtl_snr) + " dB, more than 0.5 dB below the model with the "
                 "true DC removed (" + std::to_string(ideal_snr) + " dB)");
  }
  return finish(bench, "dc_step_listen");
}
