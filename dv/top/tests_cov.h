// Runs for points that other runs do not reach

// Coarse estimates seen on one receiver, each with the input samples accepted before it
struct CoarseLog {
  std::vector<std::pair<int64_t, uint32_t>> detector;  // (samples, frequency word)
  std::vector<int64_t> refreshes;                       // samples
};

void watch_coarse(CoarseLog (&logs)[NumRx]) {
  fcov::coverage().listener = [&logs](int rx, int kind, int a, int b) {
    if (kind == fcov::EvDetectorCoarse) logs[rx].detector.push_back({int64_t(uint32_t(b)), uint32_t(a)});
    if (kind == fcov::EvRefresh) logs[rx].refreshes.push_back(int64_t(uint32_t(b)));
  };
}

// Shape of the short preamble and the guard of a run's packets
struct PreambleShape {
  int guard = 0;             // samples before LTS1, N/4 when zero
  int periods = 16;          // short-preamble periods before the cut
  int cut = 0;               // samples taken off the start of the preamble
  double preamble_gain = 1;  // amplitude of the preamble against the rest of the packet
  bool chirp = false;        // a constant-envelope period instead of the air interface's
};

// Period of unit magnitude, exp(j*pi*n^2/L), whose periodic autocorrelation is zero off its peak for even L
std::vector<cplx> chirp_period(int lag) {
  std::vector<cplx> period(lag);
  for (int n = 0; n < lag; ++n) period[n] = std::polar(1.0, M_PI * double(n) * double(n) / double(lag));
  return period;
}

// Set up one receiver like prepare(), with its own preamble and guard
// Returns the model's reading of every packet, empty when the model misses one.
std::vector<ModelPacket> cov_prepare(Bench& bench, int r, const RxPlan& plan, const PreambleShape& shape,
                                     uint64_t seed) {
  RxAgent& a = bench.rx[r];
  a.active = true;
  a.air = make_air_interface(plan.n, plan.cp, shape.guard ? shape.guard : plan.n / 4, seed * 7 + r);
  a.air.periods = shape.periods;
  if (shape.chirp) {
    a.air.sp_period = chirp_period(a.air.lag);
    a.air.sp_taps = quantize_taps(a.air.sp_period, a.air.sp_tap_count);
  }
  apply_plan(a, plan);
  a.lengths = plan.lengths;

  // Shorten and scale the preamble of every packet
  a.packets.clear();
  a.starts.clear();
  double at = plan.lead_in;
  std::vector<Burst> bursts;
  for (size_t j = 0; j < plan.lengths.size(); ++j) {
    TxPacket packet = make_packet(a.air, plan.lengths[j], seed * 1000 + r * 100 + j);
    packet.wave.erase(packet.wave.begin(), packet.wave.begin() + shape.cut);
    packet.lts1_start -= shape.cut;
    packet.data_start -= shape.cut;
    for (int i = 0; i < a.air.sp_length() - shape.cut; ++i) packet.wave[i] *= shape.preamble_gain;
    a.packets.push_back(packet);
    a.starts.push_back(at);
    at += double(packet.wave.size()) + plan.gap;
  }
  for (size_t j = 0; j < a.packets.size(); ++j) bursts.push_back({&a.packets[j].wave, a.starts[j]});
  render_and_arm(bench, r, bursts, int(at) + 200, seed);

  // Read every planned packet with the model at the front end's initial gain
  std::vector<cplx> samples;
  FrontEnd front_end;
  for (const cplx& value : a.received.samples) {
    const uint32_t word = front_end.sample(value);
    samples.push_back(cplx(int16_t(word & 0xFFFF), int16_t(word >> 16)));
  }
  std::vector<ModelPacket> models;
  int from = 0;
  for (size_t j = 0; j < plan.lengths.size(); ++j) {
    ModelPacket model = model_receive(samples, from, plan.lengths[j], a.air, model_config(a));
    if (!model.found || model.trigger > a.starts[j] + a.packets[j].lts1_start) return {};
    from = model.end;
    models.push_back(model);
  }
  return models;
}

void print_shape(int r, const RxPlan& plan, const AirInterface& air, const PreambleShape& shape,
                 const std::vector<ModelPacket>& models) {
  std::printf("rx%d: N %d, CP %d, guard %d, preamble %d samples at %.0f LSB rms, carrier %+.0f Hz, %.1f dB, %zu "
              "packets\n",
              r, plan.n, plan.cp, air.guard, air.sp_length() - shape.cut, plan.amplitude * shape.preamble_gain,
              plan.carrier_hz, plan.snr_db, plan.lengths.size());
  for (size_t j = 0; j < models.size(); ++j)
    std::printf("rx%d packet %zu: model trigger %d, %zu short-preamble peaks or refreshing ticks, detector %+.1f Hz, "
                "coarse %+.1f Hz\n",
                r, j, models[j].trigger, models[j].sp_peaks.size(), models[j].detector_coarse * SampleRate,
                models[j].coarse * SampleRate);
}

// Preamble loud and long enough for the coarse sum to pass its overflow point, 2^46 in one part. A
// constant-envelope period at 32,000 LSB stays below clipping, so the products are the largest that an
// unclipped input gives. With +random_period the air interface's period is clipped in both parts instead
// (coarse_clipped), and +below drops the requirement on the sum.
int test_coarse_overflow(uint64_t seed) {
  Bench bench(seed);
  bench.watchdog = 3000000;
  const RxPlan plan{.n = 256, .cp = 64, .smooth = 1, .carrier_hz = 1500.0, .snr_db = 25.0, .lengths = {4}};
  PreambleShape shape{.periods = 1400, .preamble_gain = 16.0, .chirp = true};
  if (!plusarg("periods").empty()) shape.periods = std::stoi(plusarg("periods"));
  if (!plusarg("gain").empty()) shape.preamble_gain = std::stod(plusarg("gain"));
  if (has_plusarg("random_period")) shape.chirp = false;
  const std::string name = shape.chirp ? "coarse_overflow" : "coarse_clipped";
  const std::vector<ModelPacket> models = cov_prepare(bench, 0, plan, shape, seed);
  if (models.empty()) {
    bench.fail("the model misses the planned packet");
    return finish(bench, name);
  }
  print_shape(0, plan, bench.rx[0].air, shape, models);

  // Sum the lag-L products between the model's first and last short-preamble point
  const RxAgent& a = bench.rx[0];
  const ModelPacket& model = models[0];
  std::vector<cplx> fed;
  FrontEnd front_end;
  for (const cplx& value : a.received.samples) {
    const uint32_t word = front_end.sample(value);
    fed.push_back(cplx(int16_t(word & 0xFFFF), int16_t(word >> 16)));
  }
  cplx sum = 0.0;
  for (int k = model.sp_peaks.front() + 1; k <= model.sp_peaks.back(); ++k) sum += fed[k] * std::conj(fed[k - a.air.lag]);
  const double largest = std::max(std::abs(sum.real()), std::abs(sum.imag()));
  std::printf("rx0: lag-%d products from sample %d to %d sum to %.3g + %.3gj, largest part 2^%.2f\n", a.air.lag,
              model.sp_peaks.front() + 1, model.sp_peaks.back(), sum.real(), sum.imag(), std::log2(largest));
  if (largest < 1.2 * std::pow(2.0, 46) && !has_plusarg("below"))
    bench.fail("the preamble does not carry the coarse sum past 1.2 * 2^46");

  bench.reset(10);
  for (int i = 0; i < 16; ++i) bench.tick();
  if (bench.error.empty() && bring_up(bench, {0}) && run_traffic(bench)) {
    std::printf("[%10llu] closing record received\n", (unsigned long long)bench.cycle);
    check_numerics(bench, 0, 0.5);

    // Coarse word against the model's estimate over the same products
    const PacketResult& got = a.scoreboard.results.at(0);
    const double bound = 16384.0 / a.air.lag + 1100.0;
    const double difference = double(got.record.coarse) - model.coarse * TurnScale;
    std::printf("rx0: coarse word %d, model %.1f, difference %.1f words, bound %.0f\n", got.record.coarse,
                model.coarse * TurnScale, difference, bound);
    if (std::abs(difference) > bound)
      bench.fail("coarse word " + std::to_string(difference) + " words from the model's, bound " +
                 std::to_string(bound));
    check_counters(bench);
  }
  return finish(bench, name);
}

// A preamble so short that fine timing sees at most one short-preamble point, so the detector's estimate stays
int test_coarse_single_peak(uint64_t seed) {
  Bench bench(seed);
  bench.watchdog = 1500000;
  CoarseLog logs[NumRx];
  watch_coarse(logs);
  const RxPlan plan{.n = 256, .cp = 64, .smooth = 1, .carrier_hz = 3100.0, .snr_db = 25.0, .lengths = {4, 4}};

  // Shorten the preamble 8 samples at a time until the model keeps the detector's estimate for every packet
  PreambleShape shape{.periods = 8};
  std::vector<ModelPacket> models;
  for (; shape.cut <= 8 * 64 - 128; shape.cut += 8) {
    models = cov_prepare(bench, 0, plan, shape, seed);
    const bool single = !models.empty() && std::all_of(models.begin(), models.end(), [](const ModelPacket& m) {
      return m.sp_peaks.size() == 1;
    });
    if (single) break;
  }
  if (shape.cut > 8 * 64 - 128) {
    bench.fail("no preamble length leaves the model one short-preamble point and its packets");
    return finish(bench, "coarse_single_peak");
  }
  print_shape(0, plan, bench.rx[0].air, shape, models);

  bench.reset(10);
  for (int i = 0; i < 16; ++i) bench.tick();
  if (bring_up(bench, {0}) && run_traffic(bench)) {
    std::printf("[%10llu] closing records received\n", (unsigned long long)bench.cycle);
    check_numerics(bench, 0, 0.5);

    // Every record carries the detector's estimate at its trigger, and fine timing made no refresh
    const RxAgent& a = bench.rx[0];
    std::printf("rx0: %zu detector estimates, %zu fine-timing refreshes\n", logs[0].detector.size(),
                logs[0].refreshes.size());
    if (!logs[0].refreshes.empty())
      bench.fail("fine timing refreshed the coarse frequency after " + std::to_string(logs[0].refreshes.front()) +
                 " samples");
    for (size_t j = 0; j < a.scoreboard.results.size(); ++j) {
      const Record& record = a.scoreboard.results[j].record;
      uint32_t detector = 0;
      bool seen = false;
      for (const auto& [samples, word] : logs[0].detector)
        if (samples <= int64_t(record.window_start)) {
          detector = word;
          seen = true;
        }
      std::printf("rx0 packet %zu: coarse word %d, detector estimate %d, model detector %.1f words\n", j,
                  record.coarse, int32_t(detector), models[j].detector_coarse * TurnScale);
      if (!seen || uint32_t(record.coarse) != detector)
        bench.fail("rx0 packet " + std::to_string(j) + " coarse word is not the detector's estimate at its trigger");
    }
    check_counters(bench);
  }
  return finish(bench, "coarse_single_peak");
}

// Smallest guard that the fine-timing guard rule allows, G >= 11 + D + TIMING_ADVANCE + M_sp - L - 1
int minimum_guard(const AirInterface& air) {
  return std::max(8, 11 + HistoryDepth + TimingAdvance + air.sp_tap_count - air.lag - 1);
}

// Every FFT size with the smallest guard of the configuration rule
int test_guard_minimum(uint64_t seed) {
  Bench bench(seed);
  bench.watchdog = 1500000;
  CoarseLog logs[NumRx];
  watch_coarse(logs);
  const double carriers[NumRx] = {36600.0, -30000.0, 21000.0, -36600.0};
  for (int r = 0; r < NumRx; ++r) {
    const int n = 128 << r;
    const RxPlan plan{.n = n, .cp = n / 8, .smooth = 1, .carrier_hz = carriers[r], .ready_probability = 0.8,
                      .stall_max = 8, .lengths = {3, 3}, .lead_in = 700.0 + 17.3 * r};
    const PreambleShape shape{.guard = minimum_guard(make_air_interface(n, n / 8, n / 4, seed * 7 + r))};
    const std::vector<ModelPacket> models = cov_prepare(bench, r, plan, shape, seed);
    if (models.empty()) bench.fail("rx" + std::to_string(r) + ": the model misses a planned packet");
    print_shape(r, plan, bench.rx[r].air, shape, models);
  }
  if (!bench.error.empty()) return finish(bench, "guard_minimum");

  bench.reset(10);
  for (int i = 0; i < 16; ++i) bench.tick();
  if (bring_up(bench, {0, 1, 2, 3}) && run_traffic(bench)) {
    std::printf("[%10llu] all closing records received\n", (unsigned long long)bench.cycle);
    for (int r = 0; r < NumRx; ++r) {
      check_numerics(bench, r, 0.5);

      // The last refresh of each packet comes before its LTS1 window
      const RxAgent& a = bench.rx[r];
      int64_t previous = 0;
      for (size_t j = 0; j < a.scoreboard.results.size(); ++j) {
        const Record& record = a.scoreboard.results[j].record;
        const int64_t lts1 = int64_t(record.window_start) - 2 * a.air.n - a.air.cp;
        int64_t last = -1;
        for (int64_t samples : logs[r].refreshes)
          if (samples > previous && samples <= lts1 + a.air.n) last = samples;
        std::printf("rx%d packet %zu: LTS1 window at sample %lld, last refresh after %lld samples (margin %lld)\n", r,
                    j, (long long)lts1, (long long)last, (long long)(lts1 - last));
        if (last > lts1)
          bench.fail("rx" + std::to_string(r) + " packet " + std::to_string(j) +
                     ": a coarse refresh came after the LTS1 window had started");
        previous = lts1 + a.air.n;
      }
    }
    check_counters(bench);
  }
  return finish(bench, "guard_minimum");
}

// The shortest cyclic prefix at every FFT size, with output stalls. A symbol then lasts only N + 8 samples, so
// the sink must take a tone in most cycles: at N = 512 a sink that is ready in a third of the cycles lets the
// next window find no free FFT buffer (OVERRUN).
int test_cp_minimum(uint64_t seed) {
  Bench bench(seed);
  bench.watchdog = 1500000;
  const RxPlan plans[NumRx] = {
      {.n = 128, .cp = 8, .smooth = 1, .carrier_hz = 20000.0, .ready_probability = 0.8, .stall_max = 8,
       .lengths = {3, 4}, .lead_in = 600.29},
      {.n = 256, .cp = 8, .smooth = 2, .carrier_hz = -11000.0, .ready_probability = 0.9, .stall_max = 4,
       .lengths = {4, 3}, .lead_in = 650.71},
      {.n = 512, .cp = 8, .smooth = 0, .carrier_hz = 7000.0, .ready_probability = 0.9, .stall_max = 4,
       .lengths = {3, 3}, .lead_in = 700.46},
      {.n = 1024, .cp = 8, .smooth = 1, .carrier_hz = -33000.0, .ready_probability = 0.9, .stall_max = 4,
       .lengths = {3, 2}, .lead_in = 750.13, .loop_gain = 64},
  };
  return run_quad(bench, plans, seed, "cp_minimum");
}

// Closing records that the probes report, with the place of each packet
struct CloseSeen {
  int rx;
  int cause;
  int place;
  uint64_t cycle;
};

void watch_closes(std::vector<CloseSeen>& closes, const Bench& bench) {
  fcov::coverage().listener = [&closes, &bench](int rx, int kind, int a, int b) {
    if (kind == fcov::EvClose && a != 0) closes.push_back({rx, a, b >> 16, bench.cycle});
  };
}

// Fail unless a receiver closed a packet with a cause at a place
void require_close(Bench& bench, const std::vector<CloseSeen>& closes, int r, int cause, int place) {
  for (const CloseSeen& close : closes)
    if (close.rx == r && close.cause == cause && close.place == place) {
      std::printf("rx%d: cause %d closed a packet in %s at cycle %llu\n", r, cause, fcov::place_name(place),
                  (unsigned long long)close.cycle);
      return;
    }
  bench.fail("rx" + std::to_string(r) + " no packet closed with cause " + std::to_string(cause) + " in " +
             fcov::place_name(place) + ", case not reached");
}

// A packet that waits behind the front for its header result, closed by a result with hdr_ok low, by a length
// above MAX_LENGTH or by a host abort. The newer packet B is moved so that it triggers in the capture of A's
// window 3, after A's header windows. With the host abort, B is aborted in ACQUIRE with A, and a third packet
// must end normally.
enum class WaitingClose { Error, Length, Host };

int run_waiting_close(uint64_t seed, WaitingClose kind, const char* name) {
  Bench bench(seed);
  bench.watchdog = 1500000;
  std::vector<CloseSeen> closes;
  watch_closes(closes, bench);
  const RxPlan plan{.n = 128, .cp = 32, .carrier_hz = -18000.0, .ready_probability = 0.8, .stall_max = 6,
                    .lead_in = 610.2};
  const int h = HeaderSymbols, n = plan.n;
  const int cause = kind == WaitingClose::Error    ? MGO_CAUSE_HEADER_ERROR
                    : kind == WaitingClose::Length ? MGO_CAUSE_BAD_LENGTH
                                                   : MGO_CAUSE_HOST_ABORT;
  RxAgent& a = bench.rx[0];
  std::vector<Event> e = {{.length = h, .cause = cause, .answer = {Answer::None}}, {.length = 4, .gap = 200.0}};
  if (kind == WaitingClose::Host) {
    e[1].cause = MGO_CAUSE_HOST_ABORT;
    e[1].trained = false;
    e.push_back({.length = 5, .gap = 600.0});
  }
  prepare_events(bench, 0, plan, e, seed);
  if (!bench.error.empty()) return finish(bench, name);
  aim_at_window3(bench, plan, e, seed, true);
  if (!bench.error.empty()) return finish(bench, name);

  int first_id = -1;
  uint64_t header_done = 0;
  watch_first_header(bench, first_id, header_done);

  bench.reset(10);
  for (int i = 0; i < 16; ++i) bench.tick();
  Corner corner(bench);
  if (!bring_up(bench, {0})) return finish(bench, name);

  // Once B has been taken, answer A or abort both, while B is still in its short preamble
  size_t taken = 0;
  corner.watch(0, [&](uint32_t value) {
    if (!header_done) return false;
    const uint32_t state = value & MGO_STATUS_STATE_MASK;
    if (state != MGO_STATE_ACQUIRE) return false;
    taken = a.accept_cycle.size();
    std::printf("[%10llu] rx0 ACQUIRE after A's header, B taken after %zu samples\n", (unsigned long long)bench.cycle,
                taken);
    if (kind == WaitingClose::Error) a.replies.push_back({bench.cycle + 16, first_id, h + 3, false});
    if (kind == WaitingClose::Length) a.replies.push_back({bench.cycle + 16, first_id, MaxLength + 1, true});
    return true;
  });
  if (kind == WaitingClose::Host)
    corner.at("rx0 CTRL.ABORT while A waits and B is in its short preamble",
              [&] { return taken && double(a.accept_cycle.size()) >= e[1].sp_end - 100; },
              [&] { bench.write(0, MGO_CTRL, MGO_CTRL_ENABLE_MASK | MGO_CTRL_ABORT_MASK); });
  const bool done = corner.traffic();
  fcov::coverage().listener = nullptr;
  if (!done) return finish(bench, name);
  std::printf("[%10llu] all closing records received\n", (unsigned long long)bench.cycle);
  for (Action& action : corner.actions)
    if (!action.done) bench.fail("step never reached: " + action.what);
  if (!taken) bench.fail("rx0 no take seen after A's header, case not reached");

  // A closed behind the front with its cause, B in ACQUIRE with the host abort
  require_close(bench, closes, 0, cause, fcov::PlaceWaiting);
  if (kind == WaitingClose::Host) require_close(bench, closes, 0, MGO_CAUSE_HOST_ABORT, fcov::StateAcquire);

  // Every record against the model
  const std::vector<SeenRecord> records = seen_records(a);
  if (records.size() != e.size()) {
    bench.fail("rx0 " + std::to_string(records.size()) + " records for " + std::to_string(e.size()) + " packets");
    return finish(bench, name);
  }
  const ModelPacket model = check_packet_numerics(bench, 0, 0, e[0].packet, std::max(0, int(e[0].start) - 150),
                                                  plan.carrier_hz, 0.5, false)
                                .model;
  check_record_a(bench, records[0], model, plan, cause);
  if (kind == WaitingClose::Host) {
    RecordExpect aborted{.cause = MGO_CAUSE_HOST_ABORT, .n = n, .carrier_hz = plan.carrier_hz};
    window_power_range(a.fed, e[1].trigger, int(samples_before(a, records[1].cycle)), aborted.power_low,
                       aborted.power_high);
    check_record(bench, 0, records[1], aborted, "B");
  }
  check_events(bench, 0, e);
  check_extra(bench);
  check_record_counters(bench);
  return finish(bench, name);
}

// A new trigger confirmed while the front packet is still in ACQUIRE. Packet A is cut after its short preamble,
// so its search for a long-training peak runs on until SEARCH_TIMEOUT, and packet B follows after a gap that lets
// the detector re-arm. B is taken as a candidate and confirmed by its own short-preamble peak long before A's
// search ends, so A closes with PREEMPTED in ACQUIRE and B must end normally.
int run_preempted_acquire(uint64_t seed, const char* name) {
  Bench bench(seed);
  bench.watchdog = 1500000;
  std::vector<CloseSeen> closes;
  watch_closes(closes, bench);
  const RxPlan plan{.n = 1024, .cp = 128, .smooth = 1, .carrier_hz = -24000.0, .ready_probability = 0.8,
                    .stall_max = 8, .lead_in = 640.7};
  RxAgent& a = bench.rx[0];
  std::vector<Event> e = {
      {.kind = Event::Truncated, .length = 4, .cut = DetLag * 16, .cause = MGO_CAUSE_PREEMPTED, .trained = false},
      {.length = 4, .gap = 350.0},
  };
  prepare_events(bench, 0, plan, e, seed);
  if (!bench.error.empty()) return finish(bench, name);
  std::printf("rx0: A's short preamble ends at %d, B starts at %.1f, trigger estimates %d and %d, NO_LTS at the "
              "latest %d samples after A's last peak\n",
              e[0].sp_end, e[1].start, e[0].trigger, e[1].trigger, SearchTimeout);

  bench.reset(10);
  for (int i = 0; i < 16; ++i) bench.tick();
  Corner corner(bench);
  if (!bring_up(bench, {0})) return finish(bench, name);
  const bool done = corner.traffic();
  fcov::coverage().listener = nullptr;
  if (!done) return finish(bench, name);
  std::printf("[%10llu] all closing records received\n", (unsigned long long)bench.cycle);
  require_close(bench, closes, 0, MGO_CAUSE_PREEMPTED, fcov::StateAcquire);

  const std::vector<SeenRecord> records = seen_records(a);
  if (records.size() != e.size()) {
    bench.fail("rx0 " + std::to_string(records.size()) + " records for " + std::to_string(e.size()) + " packets");
    return finish(bench, name);
  }
  const int closed = int(samples_before(a, records[0].cycle));
  std::printf("rx0: A's record after %d samples, %d after its short preamble\n", closed, closed - e[0].sp_end);
  RecordExpect want{.cause = MGO_CAUSE_PREEMPTED, .n = plan.n, .carrier_hz = plan.carrier_hz};
  window_power_range(a.fed, e[0].trigger, closed, want.power_low, want.power_high);
  check_record(bench, 0, records[0], want, "A");
  check_events(bench, 0, e);
  check_extra(bench);
  check_record_counters(bench);
  return finish(bench, name);
}

// A packet that trains while the previous packet's symbols hold the FFT buffers behind a stopped sink. On each
// receiver packet B follows packet A, and the sink stops before A's last tones leave. On receiver 0 it stops
// before A's second-to-last symbol is read, so both buffers stay with A and B's circular capture has no buffer
// when its LTS1 window is decided. On receiver 1 it stops before A's last symbol is read, so B captures LTS1 into
// the free buffer and its LTS2 window finds none. B must close with OVERRUN in TRAIN, STATUS must leave the
// packet states within the abort bound while the sink is still stopped, the records must leave in packet order
// once the sink runs again, and packet C must end within 0.5 dB of the model.
int run_overrun_train(uint64_t seed, const char* name) {
  Bench bench(seed);
  bench.watchdog = 1500000;
  std::vector<CloseSeen> closes;
  watch_closes(closes, bench);
  constexpr int Receivers = 2;
  constexpr int FirstLength = 6;
  constexpr int AbortBound = 64;
  constexpr int ReadLatency = 2;       // APB cycles of the STATUS read that sees the state
  constexpr int PipelineSamples = 8;   // samples that the ingress, derotator and capture pipelines can hold
  constexpr int DecisionLead = 6;      // the LTS1 window is released at the result of sample s + N - 6
  constexpr uint64_t HeldAfterClose = 2000;
  const RxPlan plans[Receivers] = {
      {.n = 128, .cp = 32, .carrier_hz = 17000.0, .ready_probability = 0.8, .stall_max = 6, .lead_in = 610.4},
      {.n = 128, .cp = 32, .smooth = 1, .carrier_hz = -23000.0, .ready_probability = 0.8, .stall_max = 6,
       .lead_in = 655.1},
  };
  const int n = plans[0].n;
  std::vector<Event> ev[Receivers];
  for (int r = 0; r < Receivers; ++r) {
    ev[r] = {{.length = FirstLength},
             {.length = 4, .gap = 200.0, .cause = MGO_CAUSE_OVERRUN, .trained = false},
             {.length = 5}};
    prepare_events(bench, r, plans[r], ev[r], seed);
  }
  if (!bench.error.empty()) return finish(bench, name);

  bench.reset(10);
  for (int i = 0; i < 16; ++i) bench.tick();
  Corner corner(bench);
  RxAgent* rx = bench.rx;

  // A's measurements are overwritten by B's record, which is queued right behind it, so only B's and C's are
  // read, each once its record has left
  corner.watch_records = false;
  size_t scanned[Receivers] = {}, records_out[Receivers] = {};
  auto count_records = [&](int r) {
    for (; scanned[r] < rx[r].output_log.size(); ++scanned[r])
      if (rx[r].output_log[scanned[r]].last) ++records_out[r];
    return records_out[r];
  };
  for (int r = 0; r < Receivers; ++r)
    for (int index = 1; index < 3; ++index)
      corner.at("rx" + std::to_string(r) + " record " + std::to_string(index) + " out",
                [&, r, index] { return count_records(r) >= size_t(index + 1); },
                [&, r, index] {
                  corner.record_watch.records[r] = index + 1;
                  corner.queue_record_reads(r, index);
                });

  // Stop each sink once A has delivered all but its last two symbols (rx0) or its last one (rx1)
  uint64_t held_from[Receivers] = {}, released[Receivers] = {};
  for (int r = 0; r < Receivers; ++r) {
    const int delivered = FirstLength - 2 + r;
    corner.at("rx" + std::to_string(r) + " sink stopped after " + std::to_string(delivered) + " of A's symbols",
              [&, r, delivered] {
                return rx[r].scoreboard.results.empty() && rx[r].scoreboard.open_symbols() >= delivered;
              },
              [&, r] {
                rx[r].stall_left = 1000000;
                held_from[r] = bench.cycle;
              });
  }

  // Read STATUS from B's close on, and run the sink again some time after it
  const CloseSeen none{-1, 0, 0, 0};
  CloseSeen overrun[Receivers] = {none, none};
  int64_t back[Receivers] = {-1, -1};
  uint32_t held_close[Receivers] = {~0u, ~0u}, held_irq[Receivers] = {~0u, ~0u};
  uint32_t back_state[Receivers] = {};
  for (int r = 0; r < Receivers; ++r) {
    corner.at("rx" + std::to_string(r) + " B closed with OVERRUN",
              [&, r] {
                for (const CloseSeen& close : closes)
                  if (close.rx == r && close.cause == MGO_CAUSE_OVERRUN) {
                    overrun[r] = close;
                    return true;
                  }
                return false;
              },
              [&, r] {
                corner.watch(r, [&, r](uint32_t status) {
                  const uint32_t state = status & MGO_STATUS_STATE_MASK;
                  if (is_packet_state(status) || state == MGO_STATE_ABORT) return false;
                  back[r] = int64_t(bench.cycle) - int64_t(overrun[r].cycle);
                  back_state[r] = state;
                  return true;
                });
              });
    corner.at("rx" + std::to_string(r) + " B's record still held",
              [&, r] { return overrun[r].rx == r && bench.cycle >= overrun[r].cycle + HeldAfterClose / 2; },
              [&, r] {
                bench.read(r, MGO_MEAS_CLOSE, [&, r](uint32_t value) { held_close[r] = value; });
                bench.read(r, MGO_IRQ_STATUS, [&, r](uint32_t value) { held_irq[r] = value; });
              });
    corner.at("rx" + std::to_string(r) + " sink runs again",
              [&, r] { return overrun[r].rx == r && bench.cycle >= overrun[r].cycle + HeldAfterClose; },
              [&, r] {
                rx[r].stall_left = 0;
                released[r] = bench.cycle;
              });
  }

  if (!bring_up(bench, {0, 1})) return finish(bench, name);
  const bool done = corner.traffic();
  fcov::coverage().listener = nullptr;
  if (!done) return finish(bench, name);
  std::printf("[%10llu] all closing records received\n", (unsigned long long)bench.cycle);
  for (Action& action : corner.actions)
    if (!action.done) bench.fail("step never reached: " + action.what);
  if (!bench.error.empty()) return finish(bench, name);

  for (int r = 0; r < Receivers && bench.error.empty(); ++r) {
    RxAgent& a = rx[r];
    const std::string where = "rx" + std::to_string(r) + " ";
    require_close(bench, closes, r, MGO_CAUSE_OVERRUN, MGO_STATE_TRAIN);
    for (const CloseSeen& close : closes)
      if (close.rx == r && close.cause == MGO_CAUSE_OVERRUN && close.place != MGO_STATE_TRAIN)
        bench.fail(where + "OVERRUN close in " + fcov::place_name(close.place));

    // Cause between the LTS1 decision, which waits for the result of sample s + N - 6, and the first LTS2 sample
    // s + N once it has passed the ingress, derotator and capture pipelines
    const ModelPacket model = model_receive(a.fed, std::max(0, int(ev[r][1].start) - 150), ev[r][1].length, a.air,
                                            model_config(a));
    if (!model.found) {
      bench.fail(where + "the model finds no packet B");
      break;
    }
    const int lts1 = model.window_start;
    const int closed = int(samples_before(a, overrun[r].cycle));
    const int earliest = lts1 + n - DecisionLead - WindowTolerance;
    const int latest = lts1 + n + WindowTolerance + PipelineSamples;
    const int64_t from_lts2 = int64_t(overrun[r].cycle) - int64_t(a.accept_cycle.at(lts1 + n));
    std::printf("%sB: model LTS1 window at sample %d, OVERRUN close after %d samples (expected %d to %d), %lld "
                "cycles after sample s + N was accepted\n",
                where.c_str(), lts1, closed, earliest, latest, (long long)from_lts2);
    if (closed < earliest || closed > latest)
      bench.fail(where + "OVERRUN close after " + std::to_string(closed) + " samples, outside " +
                 std::to_string(earliest) + " to " + std::to_string(latest));

    // Back in LISTEN within the abort bound, with the sink still stopped
    std::printf("%sSTATUS.STATE %u read %lld cycles after the close, bound %d plus %d for the read, sink stopped "
                "from cycle %llu to %llu\n",
                where.c_str(), back_state[r], (long long)back[r], AbortBound, ReadLatency,
                (unsigned long long)held_from[r], (unsigned long long)released[r]);
    if (back_state[r] != MGO_STATE_LISTEN) bench.fail(where + "STATE " + std::to_string(back_state[r]) + " after B");
    if (back[r] < 0 || back[r] > AbortBound + ReadLatency)
      bench.fail(where + "back in LISTEN " + std::to_string(back[r]) + " cycles after the close");

    // Nothing queued before the sink runs again, so the registers keep their reset value
    std::printf("%sMEAS_CLOSE 0x%08x and IRQ_STATUS 0x%02x while B's record waits behind A's tones\n", where.c_str(),
                held_close[r], held_irq[r]);
    if (held_close[r] != 0 || (held_irq[r] & (MGO_IRQ_PACKET_ABORT_MASK | MGO_IRQ_OVERRUN_MASK)) != 0)
      bench.fail(where + "B's record events or measurements seen before its record was queued");

    // A's end record, then B's abort record with no tone, then C's end record
    const std::vector<SeenRecord> records = seen_records(a);
    if (records.size() != ev[r].size()) {
      bench.fail(where + std::to_string(records.size()) + " records for " + std::to_string(ev[r].size()) +
                 " packets");
      break;
    }
    std::printf("%sA's end record at cycle %llu, B's abort record at %llu, C's end record at %llu\n", where.c_str(),
                (unsigned long long)records[0].cycle, (unsigned long long)records[1].cycle,
                (unsigned long long)records[2].cycle);
    if (!records[0].end || records[1].end || !records[2].end) bench.fail(where + "records out of packet order");
    if (records[0].cycle <= overrun[r].cycle)
      bench.fail(where + "A's record left before B's close, case not reached");
    if (records[1].cycle < released[r]) bench.fail(where + "B's record left while the sink was stopped");
    if (records[1].tones_seen != 0 || records[1].tones != 0) bench.fail(where + "tones of B before its record");
    RecordExpect want{.cause = MGO_CAUSE_OVERRUN, .n = n, .carrier_hz = plans[r].carrier_hz};
    window_power_range(a.fed, ev[r][1].trigger, closed, want.power_low, want.power_high);
    check_record(bench, r, records[1], want, "B");
    check_events(bench, r, ev[r]);
  }
  std::printf("measurement registers and IRQ_STATUS checked after %d records\n", corner.record_watch.checked);
  if (bench.error.empty() && corner.record_watch.checked != 2 * Receivers)
    bench.fail("measurement registers read after " + std::to_string(corner.record_watch.checked) + " of " +
               std::to_string(2 * Receivers) + " records");
  check_extra(bench);
  check_record_counters(bench);
  return finish(bench, name);
}

// Header result of a waiting packet between a newer packet's trigger and the confirmation of that trigger.
// Receiver 0 (N = 128, CP = 32, L = 64, H = 2) carries A with only its header symbols and B, whose short preamble
// keeps only its last periods, moved so that it triggers in the capture of A's window 3. A is answered with
// L_pkt = H (A ends with END) or with a length above H (A closes with PREEMPTED), in the cycle after COUNT_TRIGGER
// shows B's trigger or a number of samples later. B must end normally in both.
int run_header_race(uint64_t seed, bool above, int periods, int delay, const std::string& name) {
  Bench bench(seed);
  bench.watchdog = 1500000;
  const RxPlan plan{.n = 128, .cp = 32, .carrier_hz = -18000.0, .ready_probability = 0.8, .stall_max = 6,
                    .lead_in = 610.2};
  const int h = HeaderSymbols, n = plan.n, symbol = plan.n + plan.cp, full = 16;
  const int announced = above ? h + 3 : h;
  if (periods < 1 || periods > full) {
    bench.fail("periods " + std::to_string(periods) + " outside 1 to " + std::to_string(full));
    return finish(bench, name);
  }
  RxAgent& a = bench.rx[0];
  std::vector<Event> e = {{.length = h, .cause = above ? MGO_CAUSE_PREEMPTED : MGO_CAUSE_END,
                           .answer = {Answer::None}},
                          {.length = 4, .skip = (full - periods) * DetLag, .gap = 200.0}};
  prepare_events(bench, 0, plan, e, seed);
  if (!bench.error.empty()) return finish(bench, name);
  const ModelPacket first = aim_at_window3(bench, plan, e, seed, false);
  if (!bench.error.empty()) return finish(bench, name);
  std::printf("rx0: B keeps %d of %d short-preamble periods, from sample %.0f, triggers near %d (window 3 of A from "
              "%d to %d); its first full short-preamble correlation ends at %.0f\n",
              periods, full, e[1].start + e[1].skip, e[1].trigger, first.data_start + 3 * symbol,
              first.data_start + 3 * symbol + n - 1, e[1].start + e[1].skip + a.air.sp_tap_count - 1);

  // A may output the symbols after its header while it goes on with a length above H
  a.scoreboard.expected[0].length = announced;

  // Probe events with their cycles
  struct Seen {
    int kind, a;
    uint64_t cycle;
  };
  std::vector<Seen> seen;
  fcov::coverage().listener = [&seen, &bench](int rx, int kind, int value, int) {
    if (rx == 0 && (kind == fcov::EvState || kind == fcov::EvCandidate || kind == fcov::EvHeader))
      seen.push_back({kind, value, bench.cycle});
  };

  int first_id = -1;
  uint64_t header_done = 0;
  watch_first_header(bench, first_id, header_done);

  bench.reset(10);
  for (int i = 0; i < 16; ++i) bench.tick();
  Corner corner(bench);
  if (!bring_up(bench, {0})) {
    fcov::coverage().listener = nullptr;
    return finish(bench, name);
  }

  // Poll COUNT_TRIGGER from A's header on, and answer A the given number of samples after it shows B's trigger
  bool reading = false, counted = false;
  uint32_t base = 0, triggers = 0;
  uint64_t answered = 0;
  size_t answered_sample = 0, trigger_sample = 0;
  corner.at(
      "rx0 COUNT_TRIGGER shows B's trigger, A answered " + std::to_string(delay) + " samples later",
      [&] {
        if (trigger_sample) return a.accept_cycle.size() >= trigger_sample + size_t(delay);
        if (!header_done) return false;
        if (!reading && bench.apb_idle()) {
          reading = true;
          bench.read(0, MGO_COUNT_TRIGGER, [&](uint32_t value) {
            reading = false;
            if (!counted) base = value;
            counted = true;
            triggers = value;
          });
        }
        if (counted && triggers > base) trigger_sample = a.accept_cycle.size();
        return trigger_sample != 0 && delay == 0;
      },
      [&] {
        answered = bench.cycle;
        answered_sample = a.accept_cycle.size();
        a.replies.push_back({bench.cycle + 1, first_id, announced, true});
        std::printf("[%10llu] rx0 A answered with length %d after %zu samples, COUNT_TRIGGER %u\n",
                    (unsigned long long)bench.cycle, announced, answered_sample, triggers);
      });
  const bool done = corner.traffic();
  fcov::coverage().listener = nullptr;
  for (const Seen& s : seen)
    if (s.cycle >= header_done)
      std::printf("[%10llu] rx0 %s %d\n", (unsigned long long)s.cycle,
                  s.kind == fcov::EvState       ? "state"
                  : s.kind == fcov::EvCandidate ? "candidate answer (1 confirm, 0 fail)"
                                                : "header result kind (0 early, 1 late, 2 waiting, 3 discarded)",
                  s.a);
  if (!done) return finish(bench, name);
  std::printf("[%10llu] all closing records received\n", (unsigned long long)bench.cycle);
  for (Action& action : corner.actions)
    if (!action.done) bench.fail("step never reached: " + action.what);

  // A's result accepted after B's trigger and before any confirmation of B's candidate
  uint64_t accepted = 0;
  for (const Seen& s : seen)
    if (s.kind == fcov::EvHeader && answered && s.cycle > answered) {
      accepted = s.cycle;
      if (s.a == 3) bench.fail("rx0 A's result discarded");
      break;
    }
  if (!accepted) bench.fail("rx0 A's result never seen by the sequencer, case not reached");
  for (const Seen& s : seen)
    if (s.kind == fcov::EvCandidate && s.a == 1 && s.cycle > header_done && s.cycle <= accepted)
      bench.fail("rx0 B's candidate confirmed before A's result, case not reached");
  std::printf("rx0: A's header out at cycle %llu, B's trigger seen after %zu samples, A answered at %llu, result "
              "taken at %llu\n",
              (unsigned long long)header_done, trigger_sample, (unsigned long long)answered,
              (unsigned long long)accepted);

  // A against the model, B against the model and its taps
  const std::vector<SeenRecord> records = seen_records(a);
  if (records.size() != e.size()) {
    bench.fail("rx0 " + std::to_string(records.size()) + " records for " + std::to_string(e.size()) + " packets");
    return finish(bench, name);
  }
  // A is sent with its header symbols only, so symbols it outputs after them are left out
  std::vector<int> beyond;
  for (int m = h; m < announced; ++m) beyond.push_back(m);
  const ModelPacket model = check_packet_numerics(bench, 0, 0, e[0].packet, std::max(0, int(e[0].start) - 150),
                                                  plan.carrier_hz, 0.5, false, beyond)
                                .model;
  check_record_a(bench, records[0], model, plan, e[0].cause);
  check_events(bench, 0, e);
  check_extra(bench);
  check_record_counters(bench);
  return finish(bench, name);
}

int test_header_race(uint64_t seed) {
  const std::string periods = plusarg("periods"), delay = plusarg("answer_after");
  const bool above = has_plusarg("above");
  const int count = periods.empty() ? 16 : std::stoi(periods);
  const int samples = delay.empty() ? 0 : std::stoi(delay);
  return run_header_race(seed, above, count, samples,
                         std::string("header_race_") + (above ? "preempted_" : "end_") + std::to_string(count) +
                             (delay.empty() ? "" : "_after_" + delay));
}

// Abort causes in TRAIN and in the back end, an early header result and a soft reset while listening
// Receiver 0 is aborted by the host in TRAIN, receiver 1 loses its input in TRAIN, receiver 2 is aborted by the
// host while its first packet's last symbols wait behind a stalled sink, and receiver 3 gets every header result as
// soon as the first tone of the packet leaves. Every second packet must end normally.
int test_abort_places(uint64_t seed) {
  // Directed closes in places that the run itself does not reach, selected by plusargs
  const std::string waiting = plusarg("waiting");
  if (waiting == "error") return run_waiting_close(seed, WaitingClose::Error, "waiting_header_error");
  if (waiting == "length") return run_waiting_close(seed, WaitingClose::Length, "waiting_bad_length");
  if (waiting == "host") return run_waiting_close(seed, WaitingClose::Host, "waiting_host_abort");
  if (has_plusarg("preempt_acquire")) return run_preempted_acquire(seed, "preempted_acquire");
  if (has_plusarg("overrun_train")) return run_overrun_train(seed, "overrun_train");

  Bench bench(seed);
  bench.watchdog = 2000000;
  const RxPlan plans[NumRx] = {
      {.n = 256, .cp = 32, .smooth = 1, .carrier_hz = 12000.0, .lengths = {4, 4}, .lead_in = 600.3},
      {.n = 128, .cp = 16, .smooth = 0, .carrier_hz = -21000.0, .lengths = {4, 4}, .lead_in = 640.6, .gap = 1200},
      {.n = 512, .cp = 64, .smooth = 2, .carrier_hz = 5000.0, .lengths = {4, 4}, .lead_in = 680.2, .gap = 2000},
      {.n = 256, .cp = 64, .smooth = 1, .carrier_hz = -30000.0, .lengths = {4, 4}, .lead_in = 720.9},
  };
  for (int r = 0; r < NumRx; ++r) prepare(bench, r, plans[r], seed);
  const int causes[NumRx] = {MGO_CAUSE_HOST_ABORT, MGO_CAUSE_INPUT_STALL, MGO_CAUSE_HOST_ABORT, MGO_CAUSE_END};
  for (int r = 0; r < NumRx; ++r) bench.rx[r].scoreboard.expected[0].cause = causes[r];
  if (!bench.error.empty()) return finish(bench, "abort_places");

  // Answer receiver 3 from its first tone on, never after its header
  RxAgent& early = bench.rx[3];
  early.scoreboard.on_header_done = nullptr;

  // Follow the receiver states through the probes
  int state[NumRx] = {};
  int previous[NumRx] = {};
  fcov::coverage().listener = [&state](int rx, int kind, int a, int) {
    if (kind == fcov::EvState) state[rx] = a;
  };

  bench.reset(10);
  for (int i = 0; i < 16; ++i) bench.tick();
  if (!bring_up(bench, {0, 1, 2, 3})) return finish(bench, "abort_places");

  // Soft reset receiver 3 while it listens, before its first packet
  bench.write(3, MGO_CTRL, MGO_CTRL_ENABLE_MASK | MGO_CTRL_SOFT_RESET_MASK);

  bool aborted_train = false, stalled_train = false, aborted_back = false;
  uint64_t resume_input = 0, release_sink = 0;
  size_t answered = 0, beats_seen = 0;
  const bool done = bench.run_until(
      [&] {
        // Host abort in TRAIN
        if (!aborted_train && state[0] == MGO_STATE_TRAIN) {
          aborted_train = true;
          bench.write(0, MGO_CTRL, MGO_CTRL_ENABLE_MASK | MGO_CTRL_ABORT_MASK);
          std::printf("[%10llu] rx0 in TRAIN, host abort\n", (unsigned long long)bench.cycle);
        }

        // Input stall in TRAIN, resumed after the stall timeout
        if (!stalled_train && state[1] == MGO_STATE_TRAIN) {
          stalled_train = true;
          bench.rx[1].streaming = false;
          resume_input = bench.cycle + 6000;
          std::printf("[%10llu] rx1 in TRAIN, input stopped\n", (unsigned long long)bench.cycle);
        }
        if (resume_input && bench.cycle >= resume_input) {
          resume_input = 0;
          bench.start_stream(1);
        }

        // Host abort of a packet that left the front, behind a stalled sink
        if (!aborted_back && previous[2] == MGO_STATE_TRACK && state[2] == MGO_STATE_LISTEN) {
          aborted_back = true;
          bench.rx[2].stall_left = 1000000;
          bench.write(2, MGO_CTRL, MGO_CTRL_ENABLE_MASK | MGO_CTRL_ABORT_MASK);
          release_sink = bench.cycle + 3000;
          std::printf("[%10llu] rx2 left TRACK, sink stopped, host abort\n", (unsigned long long)bench.cycle);
        }
        if (release_sink && bench.cycle >= release_sink) {
          release_sink = 0;
          bench.rx[2].stall_left = 0;
        }
        for (int r = 0; r < NumRx; ++r) previous[r] = state[r];

        // Early header results
        for (; beats_seen < early.output_log.size(); ++beats_seen) {
          const Tuser user = Tuser::decode(early.output_log[beats_seen].user);
          if (user.first_symbol && user.first_tone && answered < early.lengths.size()) {
            early.replies.push_back({bench.cycle + 5, user.pkt, early.lengths[answered++]});
            std::printf("[%10llu] rx3 first tone of packet %d, header result in 5 cycles\n",
                        (unsigned long long)bench.cycle, user.pkt);
          }
        }

        for (const RxAgent& a : bench.rx)
          if (!a.input_done() || !a.scoreboard.done()) return false;
        return true;
      },
      "every closing record");
  fcov::coverage().listener = nullptr;
  if (!done) return finish(bench, "abort_places");
  std::printf("[%10llu] all closing records received\n", (unsigned long long)bench.cycle);
  if (!aborted_train || !stalled_train || !aborted_back)
    bench.fail("a receiver never reached the state of its abort");

  // Numerics of the packets that ended, each searched by the model from its own start
  for (int r = 0; r < NumRx && bench.error.empty(); ++r) {
    const RxAgent& a = bench.rx[r];
    for (size_t j = 0; j < a.scoreboard.results.size(); ++j)
      if (a.scoreboard.results[j].record.end)
        check_packet(bench, r, j, std::max(0, int(a.starts[j]) - 200), 0.5);
  }
  check_counters(bench);
  return finish(bench, "abort_places");
}
