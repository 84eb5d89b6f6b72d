// Settings for dispersive channels

// DET_CFG.WINDOW at its reset value, or from +det_window
int chain_det_window() { return plusarg("det_window").empty() ? DetWindow : std::stoi(plusarg("det_window")); }

// Exponential channels of one RMS spread with the settings that the interface specification gives for dispersive
// channels, 16 packets per receiver each followed by noise only
int run_span_rms(uint64_t seed, const std::string& name, int n, double rms, int last_delay) {
  constexpr int Packets = 16, Lag = 32, Periods = 14, Cp = 64, Guard = 64, Gap = 2500;
  Bench bench(seed);
  const double carriers[NumRx] = {36600.0, -36600.0, 21000.0, -9000.0};
  std::vector<ChainRegisters> regs(NumRx);
  size_t samples = 0;
  for (int r = 0; r < NumRx; ++r) {
    const AirInterface air = chain_air(n, Cp, Guard, Lag, Periods, "", 0, seed * 7 + r);
    regs[r].fine = ft_dispersive(air);
    regs[r].det_window = chain_det_window();
    chain_prepare(bench, r,
                  {.n = n, .cp = Cp, .smooth = 1, .carrier_hz = carriers[r], .snr_db = 22.0,
                   .ready_probability = 0.8, .stall_max = 6, .lengths = std::vector<int>(Packets, 3),
                   .lead_in = 600.0 + 13.1 * r, .gap = Gap, .loop_gain = 64},
                  air, chain_paths(rms, last_delay, Packets, seed * 29 + r), seed);
    bench.rx[r].scoreboard.max_extra_records = 1000;
    samples = std::max(samples, bench.rx[r].received.samples.size());
  }
  std::printf("RMS delay spread %.0f samples, taps 0 to %d, DET_CFG.WINDOW %d, %s\n", rms, last_delay,
              regs[0].det_window, ft_dispersive_text(regs[0].fine).c_str());
  bench.watchdog = uint64_t(samples) * SamplePeriod + 400000;
  return chain_run_tail(bench, name, regs, NumRx * Packets);
}

int test_span_rms8_256(uint64_t seed) { return run_span_rms(seed, "span_rms8_256", 256, 8.0, 32); }
int test_span_rms16_512(uint64_t seed) { return run_span_rms(seed, "span_rms16_512", 512, 16.0, 64); }

// Print every failed check of a run that goes on after it, and keep the first as the run's error
void span_fail(Bench& bench, const std::string& text) {
  std::printf("check failed: %s\n", text.c_str());
  bench.fail(text);
}

// Closing record as the output carried it: cause and the cycle of its cause beat
struct SpanRecord {
  int cause;
  bool end;
  uint64_t cycle;
};

std::vector<SpanRecord> span_records(const RxAgent& a) {
  std::vector<SpanRecord> records;
  for (const Beat& beat : a.output_log) {
    const Tuser user = Tuser::decode(beat.user);
    if ((user.end_record || user.abort_record) && user.bin == 1)
      records.push_back({int(beat.data >> 32 & 0xF), user.end_record != 0, beat.cycle});
  }
  return records;
}

// Short preambles without long training at N = 128 to 1,024, with the settings for dispersive channels and a gain
// step inside every preamble of rx1. A detection that the model closes with NO_LTS must close so, not before the
// preamble ends, and the receiver must read LISTEN from 64 cycles after the bound of the NO_LTS rule until the next
// preamble. A detection that the model takes with a long-training result on noise must end after its header, or
// close with NO_LTS where the span codes can leave that result below LTS_THRESHOLD.
int test_span_no_lts_bound(uint64_t seed) {
  const std::string name = "span_no_lts_bound";
  constexpr int Bursts = 8, Lag = 32, Periods = 14, Gap = 7000, Poll = 4;
  constexpr int ListenDelay = 8;        // 64 cycles from the abort cause to LISTEN
  constexpr int OutputLatency = 8000;   // cycles from the last sample of a symbol to its last tone
  constexpr double Level = 6300.0;      // 16 dB above the AGC target of rx1
  constexpr double SpanTermError = 1.0 / 1024.0;  // a span term keeps the 11 leading bits of |c|^2
  Bench bench(seed);
  const int sizes[NumRx] = {128, 256, 512, 1024};
  const double carriers[NumRx] = {-36600.0, 25000.0, 36600.0, -12000.0};
  std::vector<ChainRegisters> regs(NumRx);
  std::vector<uint64_t> header_results[NumRx];  // cycle of every header result, for the model's header waits
  size_t samples = 0;
  for (int r = 0; r < NumRx; ++r) {
    RxAgent& a = bench.rx[r];
    const int n = sizes[r];
    const bool agc = r == 1;
    a.active = true;
    a.air = chain_air(n, n / 4, n / 4, Lag, Periods, "", 0, seed * 7 + r);
    regs[r].fine = ft_dispersive(a.air);
    regs[r].det_window = chain_det_window();
    if (agc) regs[r].agc_target = 124;
    apply_plan(a, {.n = n, .cp = n / 4, .smooth = 1, .carrier_hz = carriers[r], .snr_db = 22.0,
                   .ready_probability = 0.8, .stall_max = 6, .amplitude = agc ? Level : 2000.0, .agc = agc});

    // Cut each packet after its short preamble
    // A detection taken on noise is answered with L = H.
    a.lengths.assign(Bursts, a.header_symbols);
    a.packets.clear();
    a.starts.clear();
    double at = 600.0 + 9.7 * r;
    for (int j = 0; j < Bursts; ++j) {
      TxPacket packet = make_packet(a.air, 1, seed * 1000 + r * 100 + j);
      packet.wave.resize(a.air.sp_length());
      a.packets.push_back(packet);
      a.starts.push_back(at + 0.173 * j);
      at += double(a.air.sp_length()) + Gap;
    }
    std::vector<Burst> bursts;
    for (int j = 0; j < Bursts; ++j) bursts.push_back({&a.packets[j].wave, a.starts[j]});
    render_and_arm(bench, r, bursts, int(at), seed);
    const auto decoder = a.scoreboard.on_header_done;
    a.scoreboard.on_header_done = [&bench, &a, decoder, &results = header_results[r]](int pkt) {
      decoder(pkt);
      results.push_back(bench.cycle + uint64_t(a.decoder_delay));
    };
    a.scoreboard.max_extra_records = 1000;
    samples = std::max(samples, a.received.samples.size());
    std::printf("rx%d: N %d, CP %d, guard %d, L %d, %d periods without long training, LTS_TAPS %d, carrier %+.0f Hz, "
                "%.1f dB, %s, %s, %d preambles %d samples apart, QUANT_SHIFT %d\n",
                r, n, a.air.cp, a.air.guard, Lag, Periods, model_tap_count(a.air.lts_tap_count), carriers[r], 22.0,
                agc ? "AGC 16 dB above its target" : "no AGC", ft_dispersive_text(regs[r].fine).c_str(), Bursts,
                a.air.sp_length() + Gap, a.quant_shift);
  }
  bench.watchdog = uint64_t(samples) * SamplePeriod + 400000;
  bench.reset(10);
  for (int i = 0; i < 16; ++i) bench.tick();
  if (!chain_bring_up(bench, {0, 1, 2, 3}, regs)) return finish(bench, name);

  // Score the preambles fed so far also when a record check stopped the run, and report both
  std::vector<ChainPoll> polls[NumRx];
  const bool ended = chain_run_polled(bench, polls, Poll);
  const std::string stopped = bench.error;
  bench.error.clear();
  if (ended) std::printf("[%10llu] every stream ended\n", (unsigned long long)bench.cycle);
  int noise_peaks = 0, closed_no_lts = 0, undecided_count = 0;
  double least_margin = 1e9, earliest = 1e9, latest = -1e9;  // record against bound, block against model
  for (int r = 0; r < NumRx; ++r) {
    RxAgent& a = bench.rx[r];
    const std::string rx = "rx" + std::to_string(r);
    ModelConfig config = chain_model_config(a, regs[r]);
    const double ratio = 1.0 + a.channel.sample_ppm * 1e-6;
    const int n = a.air.n;
    const int search_timeout = config.search_timeout;
    const int range = a.air.lag + n - 8 + model_tap_count(a.air.lts_tap_count) - a.air.sp_tap_count;
    const int sp_reach = a.air.sp_tap_count + (1 << regs[r].fine.sp_span) - 1;
    const std::vector<SpanRecord> records = span_records(a);
    for (int j = 0; j < Bursts; ++j) {
      const std::string where = rx + " preamble " + std::to_string(j) + ": ";
      const double preamble_end = a.starts[j] + a.air.sp_length() / ratio;
      const double next = std::min(j + 1 < Bursts ? a.starts[j + 1] : 1e18, double(a.fed.size()));
      if (next <= preamble_end) break;

      // Expected closing from the model on the samples up to the next preamble
      const int limit = std::min(int(a.fed.size()), int(next) - 100);
      const std::vector<cplx> head(a.fed.begin(), a.fed.begin() + limit);
      const int from = std::max(0, int(a.starts[j]) - 200);
      ModelPacket model = model_receive(head, from, a.header_symbols, a.air, config);
      auto closes_no_lts = [](const ModelPacket& m) {
        return !m.found && m.attempts.size() == 1 && m.attempts[0].confirmed;
      };
      auto takes = [](const ModelPacket& m) { return m.found && m.attempts.empty() && m.window_start >= 0; };
      if (!closes_no_lts(model) && !takes(model)) {
        std::printf("%smodel: %s, %zu detections closed\n", where.c_str(), model.found ? "window" : "no window",
                    model.attempts.size());
        span_fail(bench, where + "the model neither closes one detection with NO_LTS nor takes one window");
        continue;
      }

      // The block's records of this preamble
      int found = 0, cause = -1;
      bool end = false;
      double closed = -1.0;
      for (const SpanRecord& record : records) {
        const double sample = double(samples_before(a, record.cycle));
        if (sample < a.starts[j] || sample >= next) continue;
        if (++found == 1) {
          cause = record.cause;
          end = record.end;
          closed = sample;
        }
      }

      // Accept NO_LTS where the span codes can hold the model's LTS result below LTS_THRESHOLD
      // The block's span sum can lie up to 2^-10 below the exact one, so where the model closes NO_LTS with rho^2
      // raised by that much, either closing is right and the NO_LTS is checked against that model. Only the floor
      // of T acts the other way, by less than 1/T, so a block that takes a result the model refuses still fails.
      if (found == 1 && takes(model) && cause == MGO_CAUSE_NO_LTS) {
        ModelConfig raised = config;
        raised.lts_threshold *= std::sqrt(1.0 / (1.0 - SpanTermError));
        const ModelPacket other = model_receive(head, from, a.header_symbols, a.air, raised);
        if (closes_no_lts(other)) {
          std::printf("%smodel keeps a long-training result at rho^2 %.6f, within the span code error of "
                      "LTS_THRESHOLD %.6f, and closes NO_LTS with rho^2 %.6f: NO_LTS is taken and checked\n",
                      where.c_str(), model.lts_rho2, regs[r].fine.lts_threshold / 65536.0,
                      raised.lts_threshold * raised.lts_threshold);
          model = other;
          ++undecided_count;
        }
      }
      const bool no_lts = closes_no_lts(model);
      const bool taken = takes(model);
      const int confirmed = model.sp_peaks.front();

      // Keep the front end open through the header symbols and the wait for their result, as the block does, so that
      // the packet DC of the next preamble comes from the same quiet block
      for (const uint64_t cycle : header_results[r]) {
        const int result = int(samples_before(a, cycle));
        if (!taken || result < a.starts[j] || result >= next) continue;
        config.header_waits.push_back(
            {model.window_start + 2 * n + a.header_symbols * a.air.symbol_length(), result - 1});
        break;
      }

      // Bound of the NO_LTS rule from the model's confirming peak, or 2L + 2 after the last correlation that a gain
      // step can hide
      int bound = confirmed + search_timeout - 1 + std::min(search_timeout, range);
      int hidden = -1, stepped = 0;
      for (const RxAgent::GainStep& step : a.gain_steps)
        if (double(step.request) >= a.starts[j] && double(step.request) < preamble_end) {
          hidden = std::max(hidden, int(step.handshake) + AgcSettle - 1 + sp_reach - 1);
          ++stepped;
        }
      if (r == 1 && !stepped) span_fail(bench, where + "no gain step inside the short preamble");
      if (hidden >= 0) bound = std::max(bound, hidden + 2 * a.air.lag + 2);

      // A long-training peak on noise makes a packet of the header symbols alone, which the decoder ends with
      // L = H. The receiver then listens once the last header tone is out, the decoder has answered and the end
      // has taken its 64 cycles. The output latency of N = 1,024 bounds the smaller sizes too.
      int listen_from = bound + ListenDelay;
      if (taken) {
        ++noise_peaks;
        const int header_end = model.data_start + (a.header_symbols - 1) * a.air.symbol_length() + n;
        listen_from = header_end + (OutputLatency + a.decoder_delay) / SamplePeriod + ListenDelay;
        std::printf("%smodel takes a long-training result on noise: trigger %+d, %zu short-preamble peaks to %+d, "
                    "LTS result kept at %+d with rho^2 %.6f against LTS_THRESHOLD %.6f, first data window %+d from "
                    "the preamble end\n",
                    where.c_str(), int(model.trigger - preamble_end), model.sp_peaks.size(),
                    int(model.last_sp_peak - preamble_end), int(model.lts_peak - preamble_end), model.lts_rho2,
                    regs[r].fine.lts_threshold / 65536.0, int(model.data_start - preamble_end));
      } else {
        ++closed_no_lts;
        std::printf("%smodel: trigger %+d, confirming peak %+d, NO_LTS %+d, NO_LTS bound %+d, last hidden "
                    "correlation %s\n",
                    where.c_str(), int(model.attempts[0].trigger - preamble_end), int(confirmed - preamble_end),
                    int(model.attempts[0].ended - preamble_end), int(bound - preamble_end),
                    hidden >= 0 ? std::to_string(int(hidden - preamble_end)).c_str() : "none");
        if (model.attempts[0].ended > bound) span_fail(bench, where + "the model closes after the NO_LTS bound");
      }

      std::printf("%sblock: %d records, the first %s cause %d at %+.0f samples from the preamble end\n",
                  where.c_str(), found, end ? "end" : "abort", cause, closed - preamble_end);
      if (found != 1) {
        span_fail(bench, where + std::to_string(found) + " closing records, one expected");
        continue;
      }
      const bool agrees = taken ? end && cause == MGO_CAUSE_END : cause == MGO_CAUSE_NO_LTS;
      if (!agrees) {
        // Find how far LTS_THRESHOLD must move for the model to close as the block did
        bool flipped = false;
        for (double factor : {1.001, 1.01, 1.02, 1.05, 1.1, 1.2}) {
          ModelConfig moved = config;
          moved.lts_threshold *= std::sqrt(taken ? factor : 1.0 / factor);
          const ModelPacket other = model_receive(head, from, a.header_symbols, a.air, moved);
          if (other.found == taken) continue;
          std::printf("%sthe model closes as the block does with LTS_THRESHOLD %s by a factor of %.3f\n", where.c_str(),
                      taken ? "raised" : "lowered", factor);
          flipped = true;
          break;
        }
        if (!flipped)
          std::printf("%sthe model does not close as the block does within a factor of 1.2\n", where.c_str());
      }
      if (taken && !agrees)
        span_fail(bench, where + "closed with cause " + std::to_string(cause) +
                             " where the model takes a long-training result on noise");
      if (no_lts && !agrees)
        span_fail(bench, where + "closed with cause " + std::to_string(cause) + ", NO_LTS expected");
      if (closed < preamble_end) span_fail(bench, where + "closed before the short preamble ended");
      if (no_lts && cause == MGO_CAUSE_NO_LTS) {
        least_margin = std::min(least_margin, bound - closed);
        earliest = std::min(earliest, closed - model.attempts[0].ended);
        latest = std::max(latest, closed - model.attempts[0].ended);
      }

      // LISTEN from the bound on
      int checked = 0, busy = 0;
      double first_busy = -1.0;
      for (const ChainPoll& poll : polls[r]) {
        const double sample = double(poll.sample);
        if (sample < listen_from || sample >= next) continue;
        ++checked;
        if (poll.state == MGO_STATE_LISTEN) continue;
        if (++busy == 1) first_busy = sample;
      }
      std::printf("%sSTATUS.STATE read %d times from %+d to %+.0f, %d of them not LISTEN\n", where.c_str(), checked,
                  int(listen_from - preamble_end), next - preamble_end, busy);
      if (checked == 0) span_fail(bench, where + "STATUS never read after the bound");
      if (busy)
        span_fail(bench, where + "not in LISTEN " + std::to_string(int(first_busy - listen_from)) +
                             " samples after " + (taken ? "the header" : "the NO_LTS bound"));
    }
    if (a.front_end.gain_db != 0)
      span_fail(bench,
                rx + " gain not restored after the last preamble (" + std::to_string(a.front_end.gain_db) + " dB)");
  }
  std::printf("%s: %d preambles closed with NO_LTS by the model, %d taken with a long-training result on noise, "
              "%d of the NO_LTS closings within the span code error of LTS_THRESHOLD\n",
              name.c_str(), closed_no_lts, noise_peaks, undecided_count);
  if (least_margin < 1e9)
    std::printf("%s: NO_LTS records at least %.0f samples before their bound, %+.0f to %+.0f samples from the model's "
                "NO_LTS\n",
                name.c_str(), least_margin, earliest, latest);
  if (!stopped.empty()) {
    bench.error = bench.error.empty() ? stopped : bench.error + ", and the run stopped on " + stopped;
    return finish(bench, name);
  }
  check_counters(bench);
  return finish(bench, name);
}

// LTS spans at N = 256, 1,024 and 128 with the settings for dispersive channels, L = M_sp = 32 and M_lts = 64, on
// exponential channels of RMS spread W/8 whose taps lie inside the span. Every packet must end with its first data
// window between D' + TIMING_ADVANCE + 1 samples before the first tap and the first tap that reaches EDGE_FRACTION
// of the strongest one, or with an abort record. The tones of every end record are scored against the model, and
// a receiver may close at most one detection without a packet per planned packet.
int test_lts_span_late_replace_sizes(uint64_t seed) {
  const std::string name = "lts_span_late_replace_sizes";
  constexpr int Packets = 12, Lag = 32, Periods = 14, LtsTaps = 64, Gap = 500;
  Bench bench(seed);
  const int sizes[NumRx] = {256, 1024, 128, 1024};
  const double carriers[NumRx] = {-36600.0, 15000.0, 30000.0, -24000.0};
  std::vector<ChainRegisters> regs(NumRx);
  size_t samples = 0;
  for (int r = 0; r < NumRx; ++r) {
    const int n = sizes[r];
    AirInterface air = chain_air(n, n / 4, n / 4, Lag, Periods, "", 0, seed * 7 + r);
    air.lts_tap_count = LtsTaps;
    air.lts_taps = quantize_taps(air.lts, LtsTaps);
    regs[r].fine = ft_dispersive(air);
    regs[r].det_window = std::min({64, 2 * Lag, air.guard + LtsTaps});

    // Raise SP_THRESHOLD at N = 128, CP = G = 32 with L = 32 for spreads within CP/8
    if (n == 128) regs[r].fine.sp_threshold = 0x1800;

    // Draw an RMS spread of W/8 with taps up to 3W/8
    const int span = 1 << regs[r].fine.lts_span;
    chain_prepare(bench, r,
                  {.n = n, .cp = n / 4, .smooth = 2, .carrier_hz = carriers[r], .snr_db = 22.0,
                   .ready_probability = 0.8, .stall_max = 6, .lengths = std::vector<int>(Packets, 3),
                   .lead_in = 600.0 + 7.7 * r, .gap = Gap, .loop_gain = 64},
                  air, chain_paths(span / 8.0, 3 * span / 8, Packets, seed * 23 + r), seed);
    bench.rx[r].scoreboard.max_extra_records = 1000;
    samples = std::max(samples, bench.rx[r].received.samples.size());
    std::printf("rx%d: LTS_TAPS %d, W %d, RMS delay spread %.0f samples, taps 0 to %d, DET_CFG.WINDOW %d, %s\n", r,
                LtsTaps, span, span / 8.0, 3 * span / 8, regs[r].det_window,
                ft_dispersive_text(regs[r].fine).c_str());
  }
  bench.watchdog = uint64_t(samples) * SamplePeriod + 400000;
  auto config_of = [&](const RxAgent& a) { return chain_model_config(a, regs[a.index]); };
  if (ft_model_only(bench, config_of)) return finish(bench, name);
  bench.reset(10);
  for (int i = 0; i < 16; ++i) bench.tick();
  if (!chain_bring_up(bench, {0, 1, 2, 3}, regs)) return finish(bench, name);
  if (!ft_run_to_end(bench)) {
    ft_trace_all(bench, config_of);
    return finish(bench, name);
  }
  std::printf("[%10llu] every stream ended\n", (unsigned long long)bench.cycle);

  int ended = 0, aborted = 0, late = 0, early = 0;
  ChainScore total;
  for (int r = 0; r < NumRx; ++r) {
    RxAgent& a = bench.rx[r];
    const ModelConfig config = config_of(a);
    const FtDispersive& fine = regs[r].fine;
    const int reach = std::min(63, (1 << fine.lts_span) - 1 + fine.history_depth) + fine.timing_advance;
    const double ratio = 1.0 + a.channel.sample_ppm * 1e-6;
    const std::vector<int> owner = ft_match(bench, r);
    const std::vector<SpanRecord> records = span_records(a);

    // Check each packet's closing: an end record in the range, or an abort record before the next packet
    for (size_t j = 0; j < a.starts.size(); ++j) {
      const std::string where = "rx" + std::to_string(r) + " packet " + std::to_string(j);
      const double symbol = a.starts[j] + double(a.packets[j].data_start + a.air.cp) / ratio;
      const WindowRange range = window_range(a.received.burst_taps.at(j), config.edge_fraction, a.air.cp);
      const double earliest = range.first_path / ratio - double(reach + 1);
      const double latest = range.edge_path / ratio;
      if (owner[j] >= 0) {
        ++ended;
        const double window = ft_record_window(a.scoreboard.results[owner[j]].record) - symbol;
        const bool after = window > latest, before = window < earliest;
        std::printf("%s: end record, first data window %+.2f samples from the first path's symbol start, allowed "
                    "%+.2f to %+.2f (D' + TIMING_ADVANCE %d, edge path %d)%s\n",
                    where.c_str(), window, earliest, latest, reach, range.edge_path,
                    after ? ", after the first path" : before ? ", too early" : "");
        late += after;
        early += before;
        if (after || before)
          span_fail(bench, where + " ends with its first data window " + std::to_string(window) +
                               " samples from the first path's symbol start, allowed " + std::to_string(earliest) +
                               " to " + std::to_string(latest));
        continue;
      }
      const double next = j + 1 < a.starts.size() ? a.starts[j + 1] : 1e18;
      int cause = -1;
      for (const SpanRecord& record : records) {
        const double sample = double(samples_before(a, record.cycle));
        if (!record.end && sample >= a.starts[j] && sample < next) {
          cause = record.cause;
          break;
        }
      }
      if (cause < 0) {
        span_fail(bench, where + " closed with neither an end record nor an abort record");
        continue;
      }
      ++aborted;
      std::printf("%s: abort record, cause %d\n", where.c_str(), cause);
    }

    // Score the tones of the end records against the model
    const ChainScore score = chain_score(bench, r, config, false);
    total.lost += score.lost;
    total.missed += score.missed;
    total.attempts += score.attempts;
    chain_check_extra(bench, r, Packets, {MGO_CAUSE_NOT_CONFIRMED, MGO_CAUSE_NO_LTS, MGO_CAUSE_PREEMPTED});
  }
  std::printf("%s: %d planned packets, %d end records (%d after the first path, %d too early), %d abort records; "
              "%d packets closed by the block without an end record where the model places a window, %d missed or "
              "misplaced by the model\n",
              name.c_str(), NumRx * Packets, ended, late, early, aborted, total.lost, total.missed);
  check_counters(bench);
  return finish(bench, name);
}
