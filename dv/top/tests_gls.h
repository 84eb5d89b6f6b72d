// Stimulus run for the gate-level check
// Included by main.cpp inside its namespace.

// One short packet on receiver 0 at N = 128, with output stalls, pilot loops and a header result.
// make gls records this receiver's ports on every cycle and plays them into the netlist.
int test_gls_packet(uint64_t seed) {
  Bench bench(seed);
  bench.watchdog = 300000;
  prepare(bench, 0,
          {.n = 128, .cp = 32, .smooth = 1, .carrier_hz = 21000.0, .ready_probability = 0.7, .stall_max = 6,
           .decoder_delay = 30, .lengths = {2}, .lead_in = 300.6, .gap = 100, .loop_gain = 64},
          seed);
  bench.reset(10);
  for (int i = 0; i < 16; ++i) bench.tick();
  if (bring_up(bench, {0}) && run_traffic(bench)) {
    std::printf("[%10llu] closing record received\n", (unsigned long long)bench.cycle);
    check_numerics(bench, 0, 0.5);
    check_extra(bench);
    check_counters(bench);
  }
  for (int i = 0; i < 16; ++i) bench.tick();
  return finish(bench, "gls_packet");
}
