// Resets in scan mode
// Included by main.cpp inside its namespace.

// Falling edges of every receiver reset so far
std::map<std::string, int> reset_falls() {
  std::map<std::string, int> falls;
  for (const auto& [name, net] : resets::nets()) falls[name] = net.falls;
  return falls;
}

// Fail unless all eight receiver resets are at the given level
void check_reset_levels(Bench& bench, int level, const std::string& when) {
  if (resets::nets().size() != 2 * NumRx) {
    bench.fail(std::to_string(resets::nets().size()) + " receiver resets reported by the probes, expected " +
               std::to_string(2 * NumRx));
    return;
  }
  for (const auto& [name, net] : resets::nets())
    if (net.level != level) bench.fail(name + " reset " + (level ? "asserted " : "not asserted ") + when);
}

// Fail unless each reset fell as often as expected since the snapshot
void check_reset_falls(Bench& bench, const std::map<std::string, int>& before,
                       const std::map<std::string, int>& expected, const std::string& when) {
  for (const auto& [name, falls] : reset_falls()) {
    const int seen = falls - (before.count(name) ? before.at(name) : 0);
    const int want = expected.count(name) ? expected.at(name) : 0;
    std::printf("  %-9s %d falls %s, expected %d\n", name.c_str(), seen, when.c_str(), want);
    if (seen != want)
      bench.fail(name + " reset fell " + std::to_string(seen) + " times " + when + ", expected " +
                 std::to_string(want));
  }
}

// Write CTRL.SOFT_RESET and wait until STATUS.SOFT_RESET clears
bool soft_reset(Bench& bench, int r, uint32_t ctrl) {
  bench.write(r, MGO_CTRL, ctrl | MGO_CTRL_SOFT_RESET_MASK);
  bench.check(r, MGO_STATUS, MGO_STATUS_SOFT_RESET_MASK, MGO_STATUS_SOFT_RESET_MASK);
  if (!bench.run_until([&] { return bench.apb_idle(); }, "soft reset write")) return false;
  return wait_status(bench, r, MGO_STATUS_SOFT_RESET_MASK, 0, "the end of the soft reset");
}

// Soft resets with test_en high reach no flop, and rst_n resets every receiver at once
int test_scan_reset(uint64_t seed) {
  Bench bench(seed);
  bench.watchdog = 200000;
  bench.reset(10);
  for (int i = 0; i < 16; ++i) bench.tick();
  check_reset_levels(bench, 1, "after rst_n");
  if (!bench.error.empty()) return finish(bench, "scan_reset");

  // Show that the probes see a soft reset in functional mode
  auto before = reset_falls();
  std::printf("[%10llu] functional mode: soft reset of rx0\n", (unsigned long long)bench.cycle);
  if (!soft_reset(bench, 0, 0)) return finish(bench, "scan_reset");
  check_reset_falls(bench, before, {{"rx0 core", 1}}, "in functional mode");
  check_reset_levels(bench, 1, "after the soft reset");
  if (!bench.error.empty()) return finish(bench, "scan_reset");

  // Enable every receiver in scan mode, then soft reset each with rst_n high
  before = reset_falls();
  bench.top->test_en = 1;
  std::printf("[%10llu] scan mode: test_en high, rst_n high, soft reset of every receiver\n",
              (unsigned long long)bench.cycle);
  for (int r = 0; r < NumRx; ++r) {
    bench.write(r, MGO_CTRL, MGO_CTRL_ENABLE_MASK);
    bench.check(r, MGO_STATUS, MGO_STATE_LISTEN, MGO_STATUS_STATE_MASK);
  }
  if (!bench.run_until([&] { return bench.apb_idle(); }, "enable")) return finish(bench, "scan_reset");
  for (int r = 0; r < NumRx; ++r)
    if (!soft_reset(bench, r, MGO_CTRL_ENABLE_MASK)) return finish(bench, "scan_reset");
  check_reset_falls(bench, before, {}, "from soft resets in scan mode");
  check_reset_levels(bench, 1, "by soft resets in scan mode");
  if (!bench.error.empty()) return finish(bench, "scan_reset");

  // Check that the sequencers stay in SOFT_RESET, because no reset has reached them
  for (int r = 0; r < NumRx; ++r)
    bench.check(r, MGO_STATUS, MGO_STATE_SOFT_RESET, MGO_STATUS_STATE_MASK | MGO_STATUS_SOFT_RESET_MASK);
  if (!bench.run_until([&] { return bench.apb_idle(); }, "status reads")) return finish(bench, "scan_reset");

  // Pulse rst_n in scan mode, which every receiver reset follows without a synchronizer
  std::printf("[%10llu] scan mode: rst_n pulsed for 4 cycles\n", (unsigned long long)bench.cycle);
  bench.top->rst_n = 0;
  bench.in_reset = true;
  bench.top->eval();
  check_reset_levels(bench, 0, "at once with rst_n low in scan mode");
  for (int i = 0; i < 4; ++i) bench.tick();
  bench.top->rst_n = 1;
  bench.in_reset = false;
  bench.top->eval();
  check_reset_levels(bench, 1, "with rst_n high in scan mode");
  if (!bench.error.empty()) return finish(bench, "scan_reset");
  for (int i = 0; i < 16; ++i) bench.tick();
  for (int r = 0; r < NumRx; ++r) {
    bench.check(r, MGO_CTRL, MGO_CTRL_RESET);
    bench.check(r, MGO_STATUS, MGO_STATE_DISABLED, MGO_STATUS_STATE_MASK | MGO_STATUS_SOFT_RESET_MASK);
  }
  if (!bench.run_until([&] { return bench.apb_idle(); }, "reads after rst_n")) return finish(bench, "scan_reset");

  // Leave scan mode through rst_n
  bench.reset(4);
  for (int i = 0; i < 8; ++i) bench.tick();
  check_reset_levels(bench, 1, "after leaving scan mode");
  std::printf("[%10llu] functional mode again\n", (unsigned long long)bench.cycle);
  return finish(bench, "scan_reset");
}
