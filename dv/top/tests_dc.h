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
