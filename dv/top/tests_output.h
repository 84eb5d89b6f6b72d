// Output rate and stall limits of the tone output

// One packet of 24 data symbols per receiver at N = 128 to 1,024 and the shortest CP, with the sink at the
// lowest ready rate or the longest stall that the interface specification gives, and no other stall
int run_output_limits(uint64_t seed, bool stalls, const char* name) {
  Bench bench(seed);
  bench.watchdog = 4000000;
  constexpr int Sizes[NumRx] = {128, 256, 512, 1024};
  constexpr int RatePercent[NumRx] = {14, 19, 24, 29};
  constexpr int StallCycles[NumRx] = {300, 500, 900, 1400};
  RxPlan plans[NumRx];
  for (int r = 0; r < NumRx; ++r)
    plans[r] = RxPlan{.n = Sizes[r], .cp = 8, .carrier_hz = 7000.0 * r - 9000.0, .snr_db = 25.0,
                      .decoder_delay = 40, .lengths = {24}, .lead_in = 600.37 + 3.1 * r};

  // Set the sink pattern: an even rate, or one stall per period that drifts across the symbols
  auto sink = [&](Bench& b) {
    for (int r = 0; r < NumRx; ++r) {
      RxAgent& a = b.rx[r];
      if (stalls) {
        a.stall_length = StallCycles[r];
        a.stall_period = 3 * (Sizes[r] + 8) * 8 + 13 * (r + 1);
        std::printf("rx%d: N %d, CP 8, sink stalled %d of every %d cycles\n", r, Sizes[r], a.stall_length,
                    a.stall_period);
      } else {
        a.ready_num = RatePercent[r];
        a.ready_den = 100;
        std::printf("rx%d: N %d, CP 8, sink ready %d%% of the cycles, evenly spread\n", r, Sizes[r],
                    RatePercent[r]);
      }
    }
  };
  return run_quad(bench, plans, seed, name, sink);
}

int test_output_rate(uint64_t seed) { return run_output_limits(seed, false, "output_rate"); }

int test_output_stall(uint64_t seed) { return run_output_limits(seed, true, "output_stall"); }
