// Short-preamble chain, coarse sum and gain-step runs

// Registers of a chain run on top of the common settings
struct ChainRegisters {
  FtDispersive fine;  // FT_THRESH, FT_TIMING and FT_SPAN fields
  int det_window = DetWindow;
  int dc_shift = DetDcShift;
  int confirm_periods = ConfirmPeriods;
  int agc_target = AgcTarget;
};

// Fine-timing fields from register words as the host writes them
FtDispersive chain_fine(uint32_t span, uint32_t thresh, int depth, int advance) {
  FtDispersive fine;
  fine.lts_span = int(MGO_FIELD_GET(span, MGO_FT_SPAN_LTS_SPAN));
  fine.sp_span = int(MGO_FIELD_GET(span, MGO_FT_SPAN_SP_SPAN));
  fine.track = MGO_FIELD_GET(span, MGO_FT_SPAN_TRACK) != 0;
  fine.sp_threshold = int(MGO_FIELD_GET(thresh, MGO_FT_THRESH_SP_THRESHOLD));
  fine.lts_threshold = int(MGO_FIELD_GET(thresh, MGO_FT_THRESH_LTS_THRESHOLD));
  fine.history_depth = depth;
  fine.timing_advance = advance;
  return fine;
}

ModelConfig chain_model_config(const RxAgent& a, const ChainRegisters& regs) {
  ModelConfig config = model_config(a);
  config.window = regs.det_window;
  config.dc_shift = regs.dc_shift;
  config.confirm_periods = regs.confirm_periods;
  ft_dispersive_model(config, regs.fine);
  return config;
}

// Configure the listed receivers with their own registers in place of the common ones
bool chain_bring_up(Bench& bench, const std::vector<int>& receivers, const std::vector<ChainRegisters>& regs) {
  char note[240];
  std::snprintf(note, sizeof note, " with DET_CFG.WINDOW %d, DC_SHIFT %d, CONFIRM_PERIODS %d, %s",
                regs[receivers[0]].det_window, regs[receivers[0]].dc_shift, regs[receivers[0]].confirm_periods,
                ft_dispersive_text(regs[receivers[0]].fine).c_str());
  return bring_up(
      bench, receivers,
      [&](int r) {
        const ChainRegisters& set = regs[r];
        const uint32_t base = uint32_t(r) * MGO_RX_STRIDE;
        for (ApbOp& op : bench.apb_queue) {
          if (!op.write) continue;
          if (op.addr == base + MGO_DET_CFG)
            op.data = (op.data & ~(MGO_DET_CFG_WINDOW_MASK | MGO_DET_CFG_DC_SHIFT_MASK)) |
                      MGO_FIELD_SET(MGO_DET_CFG_WINDOW, set.det_window) |
                      MGO_FIELD_SET(MGO_DET_CFG_DC_SHIFT, set.dc_shift);
          if (op.addr == base + MGO_FT_CFG)
            op.data = (op.data & ~MGO_FT_CFG_CONFIRM_PERIODS_MASK) |
                      MGO_FIELD_SET(MGO_FT_CFG_CONFIRM_PERIODS, set.confirm_periods);
          if (op.addr == base + MGO_AGC_CFG)
            op.data = (op.data & ~MGO_AGC_CFG_TARGET_LEVEL_MASK) |
                      MGO_FIELD_SET(MGO_AGC_CFG_TARGET_LEVEL, set.agc_target);
        }
        ft_dispersive_writes(bench, r, set.fine);
      },
      note);
}

// Air interface with its own period, period count and guard, and a BPSK period from a chip string when one is
// given. Taps past one period repeat it.
AirInterface chain_air(int n, int cp, int guard, int lag, int periods, const std::string& chips, int sp_taps,
                       uint64_t seed) {
  AirInterface air = make_air_interface(n, cp, guard, seed, lag);
  air.periods = periods;
  if (!chips.empty()) {
    air.sp_period.clear();
    for (char chip : chips) air.sp_period.push_back(chip == '1' ? 1.0 : -1.0);
  }
  air.sp_tap_count = sp_taps ? sp_taps : std::min(64, lag);
  std::vector<cplx> wave;
  for (int i = 0; i < air.sp_tap_count; ++i) wave.push_back(air.sp_period[i % lag]);
  air.sp_taps = quantize_taps(wave, air.sp_tap_count);
  return air;
}

// Set up one receiver with a given air interface, each packet through its own taps when paths are given
void chain_prepare(Bench& bench, int r, const RxPlan& plan, const AirInterface& air,
                   const std::vector<std::vector<cplx>>& paths, uint64_t seed, double stagger = 0.137) {
  RxAgent& a = bench.rx[r];
  a.active = true;
  a.air = air;
  apply_plan(a, plan);
  a.lengths = plan.lengths;
  a.packets.clear();
  a.starts.clear();
  double at = plan.lead_in;
  for (size_t j = 0; j < plan.lengths.size(); ++j) {
    a.packets.push_back(make_packet(a.air, plan.lengths[j], seed * 1000 + r * 100 + j));
    a.starts.push_back(at + stagger * j);
    at += double(a.packets.back().wave.size()) + plan.gap;
  }
  std::vector<Burst> bursts;
  for (size_t j = 0; j < a.packets.size(); ++j)
    bursts.push_back({&a.packets[j].wave, a.starts[j], j < paths.size() ? &paths[j] : nullptr});
  render_and_arm(bench, r, bursts, int(at) + 200, seed);
  std::printf("rx%d: N %d, CP %d, guard %d, L %d, %d periods, SP_TAPS %d, carrier %+.0f Hz, sampling %+.1f ppm, "
              "level %.0f LSB rms, %.1f dB, %s, %zu packets of %d symbols %d samples apart, QUANT_SHIFT %d, %zu "
              "samples\n",
              r, air.n, air.cp, air.guard, air.lag, air.periods, air.sp_tap_count, plan.carrier_hz,
              a.channel.sample_ppm, plan.amplitude, plan.snr_db, paths.empty() ? "AWGN" : "taps per packet",
              plan.lengths.size(), plan.lengths.empty() ? 0 : plan.lengths[0], plan.gap, a.quant_shift,
              a.received.samples.size());
  for (size_t j = 0; j < paths.size() && j < a.packets.size(); ++j) {
    std::printf("rx%d packet %zu: %zu taps, magnitudes", r, j, paths[j].size());
    for (const cplx& tap : paths[j]) std::printf(" %.2f", std::abs(tap));
    std::printf("\n");
  }
}

// Exponential taps of an RMS delay spread cut at a last delay, one draw per packet
std::vector<std::vector<cplx>> chain_paths(double rms, int last_delay, int packets, uint64_t seed) {
  std::mt19937_64 rng(seed);
  const double decay = exponential_decay(rms, last_delay);
  std::vector<std::vector<cplx>> paths;
  for (int j = 0; j < packets; ++j) paths.push_back(multipath_taps(decay, last_delay, rng));
  return paths;
}

// Score every planned packet against the model searching from 200 samples before it: the block must end every
// packet that the model receives with its window where the taps allow, and is compared with the model (strict:
// window in the ISI-free CP and frequency against the true offset).
struct ChainScore {
  int lost = 0;      // received and placed by the model, not by the block
  int missed = 0;    // not received or not placed by the model
  int attempts = 0;  // detections that the model skips before its packets
};

ChainScore chain_score(Bench& bench, int r, const ModelConfig& config, bool strict) {
  RxAgent& a = bench.rx[r];
  const std::vector<int> owner = ft_match(bench, r);
  ChainScore score;
  std::vector<FtPacket> scored;
  for (size_t j = 0; j < a.starts.size(); ++j) {
    bool receives = false;
    const ModelPacket model = ft_model_packet(a, j, a.fed, config, &receives);
    const bool placed = ft_trace_model(a, j, model, config.edge_fraction) && receives;
    score.attempts += int(model.attempts.size());
    if (!placed) ++score.missed;
    if (owner[j] < 0 || !placed) {
      const char* block = owner[j] < 0 ? "no end record" : "received";
      std::printf("rx%d packet %zu: %s by the block, %s by the model\n", r, j, block,
                  !receives ? "missed" : placed ? "received" : "misplaced");
      if (placed) ++score.lost;
      continue;
    }
    const int last_delay = j < a.received.burst_taps.size() ? int(a.received.burst_taps[j].size()) - 1 : 0;
    scored.push_back(ft_check_packet(bench, r, size_t(owner[j]), j, std::max(0, int(a.starts[j]) - 200), config,
                                     last_delay, strict));
  }
  ft_window_spread("rx" + std::to_string(r) + " N " + std::to_string(a.air.n), scored);
  return score;
}

// Fail on the first window that the scoreboard found outside the range of the taps
void chain_check_windows(Bench& bench) {
  for (const RxAgent& a : bench.rx)
    if (!a.scoreboard.window_errors.empty()) bench.fail(a.scoreboard.window_errors.front());
}

// Fail on packets lost by the block, and with every_packet also on packets that the model misses
void chain_check_lost(Bench& bench, const std::string& name, const ChainScore& total, int planned, bool every_packet) {
  std::printf("%s: %d planned packets, %d lost by the block where the model receives them, %d missed or misplaced "
              "by the model, %d detections skipped by the model\n",
              name.c_str(), planned, total.lost, total.missed, total.attempts);
  if (total.lost)
    bench.fail(std::to_string(total.lost) + " of " + std::to_string(planned) +
               " packets that the model receives are lost or misplaced by the block");
  if (every_packet && total.missed)
    bench.fail(std::to_string(total.missed) + " of " + std::to_string(planned) +
               " packets missed or misplaced by the model");
}

// Print the detections without a packet and fail on more than allowed or on a cause outside the listed ones
void chain_check_extra(Bench& bench, int r, int allowed, const std::vector<int>& causes) {
  const Scoreboard& sb = bench.rx[r].scoreboard;
  std::printf("rx%d: %d detections without a packet", r, sb.extra_records);
  for (int cause : sb.extra_causes) std::printf(", cause %d", cause);
  std::printf("\n");
  if (sb.extra_records > allowed)
    bench.fail("rx" + std::to_string(r) + " closed " + std::to_string(sb.extra_records) +
               " detections without a packet, at most " + std::to_string(allowed) + " expected");
  for (int cause : sb.extra_causes)
    if (std::find(causes.begin(), causes.end(), cause) == causes.end())
      bench.fail("rx" + std::to_string(r) + " detection without a packet closed with cause " + std::to_string(cause));
}

// STATUS.STATE read while a run goes on
struct ChainPoll {
  size_t sample;  // samples accepted when the read completed
  uint32_t state;
};

// Run until every stream has ended and the output has been quiet, reading STATUS of every active receiver every
// few samples
bool chain_run_polled(Bench& bench, std::vector<ChainPoll> (&polls)[NumRx], int every) {
  uint64_t next = bench.cycle;
  return bench.run_until(
      [&] {
        if (bench.apb_idle() && bench.cycle >= next) {
          for (int r = 0; r < NumRx; ++r) {
            if (!bench.rx[r].active) continue;
            bench.read(r, MGO_STATUS, [&bench, &polls, r](uint32_t value) {
              polls[r].push_back({bench.rx[r].accept_cycle.size(), uint32_t(MGO_FIELD_GET(value, MGO_STATUS_STATE))});
            });
          }
          next = bench.cycle + uint64_t(every) * SamplePeriod;
        }
        for (const RxAgent& a : bench.rx)
          if (a.active && (!a.input_done() || bench.cycle < std::max(a.input_end_cycle, a.last_beat_cycle) + 20000))
            return false;
        return true;
      },
      "the end of every stream");
}

// Require LISTEN from one symbol after the end of each received packet, and for a packet without an end record
// from the NO_LTS bound after the first path's preamble end, until 100 samples before the next packet
// The bound is SEARCH_TIMEOUT plus the LTS range L + N - 8 of the NO_LTS rule, the LTS taps, the channel taps,
// the short-preamble span and 8 samples (64 cycles) for the return to LISTEN.
void chain_check_listen(Bench& bench, int r, const std::vector<ChainPoll>& polls, int sp_span) {
  RxAgent& a = bench.rx[r];
  const std::vector<int> owner = ft_match(bench, r);
  const double ratio = 1.0 + a.channel.sample_ppm * 1e-6;
  const int n = a.air.n;
  for (size_t j = 0; j < a.starts.size(); ++j) {
    const int taps = j < a.received.burst_taps.size() ? int(a.received.burst_taps[j].size()) : 1;
    const double preamble_end = a.starts[j] + a.air.sp_length() / ratio;
    const double packet_end = a.starts[j] + double(a.packets[j].wave.size() + taps) / ratio;
    const int bound = SearchTimeout + a.air.lag + n - 8 + model_tap_count(a.air.lts_tap_count) + taps +
                      (1 << sp_span) + 8;
    const double from = owner[j] >= 0 ? packet_end + n : preamble_end + bound;
    const double until = j + 1 < a.starts.size() ? a.starts[j + 1] - 100.0 : double(a.received.samples.size());
    int checked = 0, busy = 0;
    double last_busy = -1.0;
    uint32_t busy_state = 0;
    for (const ChainPoll& poll : polls) {
      if (double(poll.sample) < from || double(poll.sample) >= until) continue;
      ++checked;
      if (poll.state == MGO_STATE_LISTEN) continue;
      ++busy;
      last_busy = double(poll.sample);
      busy_state = poll.state;
    }
    std::printf("rx%d packet %zu: %s, STATUS.STATE read %d times from %+.0f to %+.0f samples after the preamble end "
                "(bound %d), %d of them not LISTEN",
                r, j, owner[j] >= 0 ? "end record" : "no end record", checked, from - preamble_end,
                until - preamble_end, bound, busy);
    if (busy) std::printf(", the last at %+.0f in state %u", last_busy - preamble_end, busy_state);
    std::printf("\n");
    if (checked == 0) bench.fail("rx" + std::to_string(r) + " packet " + std::to_string(j) + ": STATUS never read");
    if (busy)
      bench.fail("rx" + std::to_string(r) + " packet " + std::to_string(j) + ": STATUS.STATE " +
                 std::to_string(busy_state) + " " + std::to_string(int(last_busy - preamble_end)) +
                 " samples after the preamble end, LISTEN expected from " +
                 std::to_string(int(from - preamble_end)));
  }
}

// With +model_only, print the model's acquisition of every planned packet and fail the run without the block
// Receivers with the AGC get the steps that its gain control would take, previewed from the model's trigger on:
// windows of 2^WINDOW_LOG2 input samples with the channel's DC removed at the current gain, a step request after a
// window whose level misses the target by more than the hysteresis, the new gain and the settle time from the next
// sample, and the restore after the model's last packet sample. The preview places steps to within a few samples
// of the ingress, so it serves the model's outlook only and never a check of the block.
// Score AGC runs whose stimulus must hold a falling gain step of at least limit_db inside every short preamble:
// no packet lost, no extra record, the gain restored after the last packet and the counters as sent
void chain_check_stepped(Bench& bench, const std::string& name, int planned, int limit_db,
                         const std::function<ModelConfig(const RxAgent&)>& config_of) {
  ChainScore total;
  int unstepped = 0;
  for (int r = 0; r < NumRx; ++r) {
    RxAgent& a = bench.rx[r];

    // Find the largest falling step inside each short preamble
    const double ratio = 1.0 + a.channel.sample_ppm * 1e-6;
    for (size_t j = 0; j < a.starts.size(); ++j) {
      const double preamble_end = a.starts[j] + a.air.sp_length() / ratio;
      int step = 0;
      double at = 0.0;
      for (const RxAgent::GainStep& g : a.gain_steps)
        if (double(g.sample) >= a.starts[j] && double(g.sample) < preamble_end && g.step < step) {
          step = g.step;
          at = double(g.sample) - a.starts[j];
        }
      std::printf("rx%d packet %zu: largest falling step inside the short preamble %+d dB, %.0f samples into the "
                  "packet\n",
                  r, j, step, at);
      if (step > limit_db) ++unstepped;
    }
    const ChainScore score = chain_score(bench, r, config_of(a), true);
    total.lost += score.lost;
    total.missed += score.missed;
    total.attempts += score.attempts;
    if (a.front_end.gain_db != 0)
      bench.fail("rx" + std::to_string(r) + " gain not restored after the last packet (" +
                 std::to_string(a.front_end.gain_db) + " dB)");
  }
  const std::string missing = " packets without a step of " + std::to_string(limit_db) +
                              " dB or more inside the short preamble";
  std::printf("%s: %d%s\n", name.c_str(), unstepped, missing.c_str());
  if (unstepped) bench.fail(std::to_string(unstepped) + missing);
  chain_check_lost(bench, name, total, planned, true);
  for (int r = 0; r < NumRx; ++r) chain_check_extra(bench, r, 0, {});
  check_counters(bench);
}

bool chain_model_only(Bench& bench, const std::function<ModelConfig(const RxAgent&)>& config_of,
                      const std::vector<ChainRegisters>& regs) {
  if (!has_plusarg("model_only")) return false;
  int placed = 0, planned = 0;
  for (RxAgent& a : bench.rx) {
    if (!a.active) continue;
    std::vector<std::pair<int, int>> steps, unsettled;
    std::vector<ModelDetectorStep> detector_steps;

    // Accept a sample every 8 cycles, and request and accept each step in the cycle in which its first sample is
    // strobed
    std::vector<uint64_t> accept_cycles(a.received.samples.size());
    for (size_t i = 0; i < accept_cycles.size(); ++i) accept_cycles[i] = uint64_t(i + 1) * SamplePeriod;
    auto detector_step = [&](int first, int step, bool restore) {
      const uint64_t request = accept_cycles[std::clamp(first, 0, int(accept_cycles.size()) - 1)] + 1;
      detector_steps.push_back(model_detector_step(accept_cycles, request, request, AgcSettle, restore, step));
    };
    auto feed = [&] {
      FrontEnd front_end;
      size_t next = 0;
      a.fed.clear();
      for (size_t i = 0; i < a.received.samples.size(); ++i) {
        while (next < steps.size() && steps[next].first == int(i)) front_end.step(steps[next++].second);
        const uint32_t word = front_end.sample(a.received.samples[i]);
        a.fed.push_back(cplx(int16_t(word & 0xFFFF), int16_t(word >> 16)));
      }
    };
    auto config_now = [&] {
      ModelConfig config = config_of(a);
      config.gain_steps = steps;
      config.unsettled = unsettled;
      config.detector_steps = detector_steps;
      return config;
    };
    feed();
    for (size_t j = 0; j < a.starts.size(); ++j) {
      bool receives = false;
      ModelPacket model = ft_model_packet(a, j, a.fed, config_now(), &receives);

      // Preview the level steps after the trigger, then the restore after the packet
      if (a.agc && model.trigger >= 0) {
        const int window = 1 << PowerWindowLog2;
        const int start = model.trigger + 1 + ModelTakeDelay;
        int sum = 0, accepted = 0;
        for (int first = start + 1; accepted < AgcStepLimit && first + window - start <= AgcSpan;) {
          const int last = first + window - 1;
          if (last >= int(a.fed.size())) break;
          const cplx dc = a.channel.dc * std::pow(10.0, sum / 20.0);
          double power = 0.0;
          for (int i = first; i <= last; ++i) power += std::norm(a.fed[i] - dc);
          const double error = 20.0 * std::log10(std::max(power / window, 1.0)) - regs[a.index].agc_target;
          int step = -int(std::floor(error / 2.0 + 0.5));
          step = std::clamp(std::clamp(step, -31, 31), -31 - sum, 31 - sum);
          if (std::abs(error) <= AgcHysteresis || step == 0) {
            first = last + 1;
            continue;
          }
          steps.push_back({last + 1, step});
          unsettled.push_back({last + 1, last + AgcSettle});
          detector_step(last + 1, step, false);
          std::printf("rx%d packet %zu preview: gain step %+d dB from sample %d, %d samples after the trigger\n",
                      a.index, j, step, last + 1, last + 1 - model.trigger);
          sum += step;
          ++accepted;
          first = last + 1 + AgcSettle;
          feed();
        }
        if (accepted) model = ft_model_packet(a, j, a.fed, config_now(), &receives);
        const int close = model.found ? model.end : model.ended;
        if (sum && close > 0) {
          steps.push_back({close + 1, -sum});
          unsettled.push_back({close + 1, close + AgcSettle});
          detector_step(close + 1, -sum, true);
          feed();
        }
      }
      placed += ft_trace_model(a, j, model, config_now().edge_fraction) && receives;
      ++planned;
    }
  }
  std::printf("model only: %d of %d planned packets placed in the range that their taps allow\n", placed, planned);
  bench.fail("model only, the block was not run");
  return true;
}

// Run a stream of packets with noise after each, then score it: every packet is received where the model receives
// it, and the receiver listens again within the NO_LTS bound
int chain_run_tail(Bench& bench, const std::string& name, const std::vector<ChainRegisters>& regs, int planned) {
  auto config_of = [&](const RxAgent& a) { return chain_model_config(a, regs[a.index]); };
  if (ft_model_only(bench, config_of)) return finish(bench, name);
  bench.reset(10);
  for (int i = 0; i < 16; ++i) bench.tick();
  if (!chain_bring_up(bench, {0, 1, 2, 3}, regs)) return finish(bench, name);

  // Report a run cut short by a record check with the time each receiver stayed out of LISTEN, which is usually
  // why the record came late
  std::vector<ChainPoll> polls[NumRx];
  if (!chain_run_polled(bench, polls, 64)) {
    ft_trace_all(bench, config_of);
    const std::string stopped = bench.error;
    bench.error.clear();
    for (int r = 0; r < NumRx; ++r) chain_check_listen(bench, r, polls[r], regs[r].fine.sp_span);
    bench.error = bench.error.empty() ? stopped : bench.error + ", and the run stopped on " + stopped;
    return finish(bench, name);
  }
  std::printf("[%10llu] every stream ended\n", (unsigned long long)bench.cycle);

  // Return to LISTEN, then the packets against the model
  // A packet that the model misses may close with one record without a packet, within the NO_LTS bound.
  for (int r = 0; r < NumRx; ++r) chain_check_listen(bench, r, polls[r], regs[r].fine.sp_span);
  chain_check_windows(bench);
  ChainScore total;
  for (int r = 0; r < NumRx; ++r) {
    const ChainScore score = chain_score(bench, r, config_of(bench.rx[r]), false);
    total.lost += score.lost;
    total.missed += score.missed;
    total.attempts += score.attempts;
    chain_check_extra(bench, r, score.attempts + score.missed, {MGO_CAUSE_NOT_CONFIRMED, MGO_CAUSE_NO_LTS});
  }
  chain_check_lost(bench, name, total, planned, false);
  check_counters(bench);
  return finish(bench, name);
}

// Spans and TRACK on an exponential channel, each packet followed by noise only
int test_chain_noise_tail(uint64_t seed) {
  const std::string name = "span_noise_tail_512";
  constexpr int Packets = 3, Lag = 32, Gap = 6000;
  Bench bench(seed);
  const double carriers[NumRx] = {36600.0, -21000.0, 9000.0, -33000.0};
  std::vector<ChainRegisters> regs(NumRx);
  size_t samples = 0;
  for (int r = 0; r < NumRx; ++r) {
    regs[r].fine = chain_fine(0x124, 0x07800C00, 32, 4);
    regs[r].det_window = 32;
    const AirInterface air = chain_air(512, 64, 64, Lag, 14, "", 0, seed * 7 + r);
    chain_prepare(bench, r,
                  {.n = 512, .cp = 64, .smooth = 1, .carrier_hz = carriers[r], .snr_db = 22.0,
                   .ready_probability = 0.8, .stall_max = 6, .lengths = std::vector<int>(Packets, 3),
                   .lead_in = 600.0 + 13.1 * r, .gap = Gap, .loop_gain = 64},
                  air, chain_paths(4.0, 12, Packets, seed * 19 + r), seed);
    bench.rx[r].scoreboard.max_extra_records = 1000;
    samples = std::max(samples, bench.rx[r].received.samples.size());
  }
  bench.watchdog = uint64_t(samples) * SamplePeriod + 400000;
  return chain_run_tail(bench, name, regs, NumRx * Packets);
}

// Spans and TRACK on AWGN with a BPSK short-preamble period: every packet ends with its window in the CP
int test_chain_bpsk_period(uint64_t seed) {
  const std::string name = "span_bpsk_period_256";
  constexpr int Packets = 4;
  Bench bench(seed);
  bench.watchdog = 1500000;
  const double carriers[NumRx] = {24000.0, -36600.0, 5000.0, 36600.0};
  std::vector<ChainRegisters> regs(NumRx);
  for (int r = 0; r < NumRx; ++r) {
    regs[r].fine = chain_fine(0x124, 0x07800C00, 32, 4);
    regs[r].det_window = 32;
    const AirInterface air = chain_air(256, 64, 64, 32, 14, "10101111011101001100000011110010", 0, seed * 7 + r);
    chain_prepare(bench, r,
                  {.n = 256, .cp = 64, .smooth = 1, .carrier_hz = carriers[r], .snr_db = 24.0,
                   .ready_probability = 0.8, .stall_max = 6, .lengths = std::vector<int>(Packets, 3),
                   .lead_in = 600.0 + 11.3 * r, .gap = 700},
                  air, {}, seed);
    bench.rx[r].scoreboard.max_extra_records = 1000;
  }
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
  ChainScore total;
  for (int r = 0; r < NumRx; ++r) {
    const ChainScore score = chain_score(bench, r, config_of(bench.rx[r]), true);
    total.lost += score.lost;
    total.missed += score.missed;
    total.attempts += score.attempts;
  }
  chain_check_lost(bench, name, total, NumRx * Packets, true);
  for (int r = 0; r < NumRx; ++r) chain_check_extra(bench, r, 0, {});
  check_counters(bench);
  return finish(bench, name);
}

// LTS span with TRACK and no short-preamble span on an exponential channel whose taps lie within the span, packets
// a given gap apart: every window lies where the taps allow
// Run the packets that the setup placed and check the windows, then the packets against the model, which may
// skip detections on these channels
int run_span_packets(Bench& bench, const std::string& name, int packets, std::vector<ChainRegisters>& regs) {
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
  chain_check_windows(bench);
  ChainScore total;
  for (int r = 0; r < NumRx; ++r) {
    const ChainScore score = chain_score(bench, r, config_of(bench.rx[r]), false);
    total.lost += score.lost;
    total.missed += score.missed;
    total.attempts += score.attempts;
    chain_check_extra(bench, r, score.attempts, {MGO_CAUSE_NOT_CONFIRMED, MGO_CAUSE_NO_LTS});
  }
  chain_check_lost(bench, name, total, NumRx * packets, false);
  check_counters(bench);
  return finish(bench, name);
}

// Settings of the kept-span runs: FT_SPAN, FT_THRESH, HISTORY_DEPTH, FFT size, CP and guard, period and periods
struct KeptSpanSetup {
  uint32_t span = 0x104;
  uint32_t thresh = 0x07804000;
  int depth = 32;
  int n = 512;
  int cp = 64;
  int guard = 64;
  int lag = 32;
  int periods = 14;
  int gap = 400;
};

// Three packets per receiver through exponential taps of RMS spread 2 on delays 0 to 6 at 22 dB, DET_CFG.WINDOW 32
int run_kept_lts(uint64_t seed, const std::string& name, const KeptSpanSetup& setup) {
  constexpr int Packets = 3;
  Bench bench(seed);
  bench.watchdog = 1500000;
  const double carriers[NumRx] = {-36600.0, 15000.0, 30000.0, -4000.0};
  std::vector<ChainRegisters> regs(NumRx);
  for (int r = 0; r < NumRx; ++r) {
    regs[r].fine = chain_fine(setup.span, setup.thresh, setup.depth, 4);
    regs[r].det_window = 32;
    const AirInterface air =
        chain_air(setup.n, setup.cp, setup.guard, setup.lag, setup.periods, "", 0, seed * 7 + r);
    chain_prepare(bench, r,
                  {.n = setup.n, .cp = setup.cp, .smooth = 2, .carrier_hz = carriers[r], .snr_db = 22.0,
                   .ready_probability = 0.8, .stall_max = 6, .lengths = std::vector<int>(Packets, 3),
                   .lead_in = 600.0 + 7.7 * r, .gap = setup.gap, .loop_gain = 64},
                  air, chain_paths(2.0, 6, Packets, seed * 23 + r), seed);
    bench.rx[r].scoreboard.max_extra_records = 1000;
  }
  return run_span_packets(bench, name, Packets, regs);
}

int test_chain_kept_lts(uint64_t seed) { return run_kept_lts(seed, "lts_span_kept_peak_512", {.gap = 500}); }

// The same packets 400 samples apart, where a span of LTS1 content after the first path can outgrow the kept span
// of the first paths and move the window onto it
int test_chain_late_replace(uint64_t seed) { return run_kept_lts(seed, "lts_span_late_replace_512", {}); }

// The dispersive row's N = 128 example (CP = G = 32, L = M_sp = 16, W = 8, DET_CFG.WINDOW 32) on the same channel
int test_lts_span_row128(uint64_t seed) {
  return run_kept_lts(seed, "lts_span_row128",
                      {.span = 0x123, .thresh = 0x11E63000, .depth = 8, .n = 128, .cp = 32, .guard = 32,
                       .lag = 16, .periods = 16});
}

// Angle of the lag-L products of the samples fed from first + 1 to last, in turns per sample
double chain_products_coarse(const RxAgent& a, int first, int last) {
  cplx sum = 0.0;
  for (int k = std::max(first + 1, a.air.lag); k <= last && k < int(a.fed.size()); ++k)
    sum += a.fed[k] * std::conj(a.fed[k - a.air.lag]);
  return turns(sum) / double(a.air.lag);
}

// Run the packets that the setup placed and check every coarse word against the preamble's own products, from the
// first peak to the last peak whose window lies in the preamble
int chain_own_products(Bench& bench, const std::string& name, int packets, std::vector<ChainRegisters>& regs) {
  auto config_of = [&](const RxAgent& a) { return chain_model_config(a, regs[a.index]); };
  if (ft_model_only(bench, config_of)) return finish(bench, name);
  bench.reset(10);
  for (int i = 0; i < 16; ++i) bench.tick();
  if (!chain_bring_up(bench, {0, 1, 2, 3}, regs)) return finish(bench, name);

  // Read STATUS every sample to bound the trigger of each packet
  std::vector<ChainPoll> polls[NumRx];
  if (!chain_run_polled(bench, polls, 1)) {
    ft_trace_all(bench, config_of);
    return finish(bench, name);
  }
  std::printf("[%10llu] every stream ended\n", (unsigned long long)bench.cycle);
  ChainScore total;
  int wrong = 0;
  for (int r = 0; r < NumRx; ++r) {
    RxAgent& a = bench.rx[r];
    const int lag = a.air.lag;
    const ModelConfig config = config_of(a);
    const ChainScore score = chain_score(bench, r, config, true);
    total.lost += score.lost;
    total.missed += score.missed;
    total.attempts += score.attempts;

    // Coarse word against the preamble's own products from the first peak to a last peak inside the preamble,
    // which may lie up to Q = (M_sp + W_sp - 2)/L + 1 periods before its end. The first peak is the first crossing
    // after the block's own trigger, 16 scale samples and M_sp - 1 line samples after the first sample after it.
    // The trigger came before the first STATUS read in ACQUIRE, so the first peak may be any period of the model's
    // chain from one period into the preamble up to the first period past that bound. Each reference allows a first
    // peak within the on-period tolerance and a last peak up to two samples early, and the limit adds the coarse
    // refresh's stated precision of 2^14/L + 1,100 words to that spread. Packets start on whole samples, so that
    // no sample mixes preamble and guard.
    const std::vector<int> owner = ft_match(bench, r);
    const double truth = a.channel.carrier_hz / SampleRate;
    const int line_length = (model_tap_count(a.air.sp_tap_count) + (1 << regs[r].fine.sp_span) - 2) / lag + 1;
    for (size_t j = 0; j < a.starts.size(); ++j) {
      if (owner[j] < 0) continue;
      bool receives = false;
      const ModelPacket model = ft_model_packet(a, j, a.fed, config, &receives);
      if (model.sp_peaks.empty()) continue;
      const double coarse = double(a.scoreboard.results[owner[j]].record.coarse) / TurnScale;
      const double preamble_end = a.starts[j] + a.air.sp_length();
      const int preamble_first = int(std::lround(a.starts[j]));
      const int preamble_last = preamble_first + a.air.sp_length() - 1;
      const std::string where = "rx" + std::to_string(r) + " packet " + std::to_string(j);

      // Latest first peak from the first read in ACQUIRE
      int acquire = -1;
      for (const ChainPoll& poll : polls[r])
        if (double(poll.sample) >= a.starts[j] - 200.0 && poll.state == MGO_STATE_ACQUIRE) {
          acquire = int(poll.sample);
          break;
        }
      if (acquire < 0 || acquire > preamble_last) {
        ++wrong;
        bench.fail(where + ": STATUS never read ACQUIRE in the short preamble");
        continue;
      }
      const int crossing_bound = acquire + ModelScaleSamples + model_tap_count(a.air.sp_tap_count) - 1;
      int latest = model.sp_peaks[0];
      while (latest < crossing_bound) latest += lag;
      int first = model.sp_peaks[0];
      while (first - lag >= preamble_first + lag) first -= lag;
      double best_error = 1.0, best_limit = 0.0, best_reference = 0.0;
      int best_first = 0, best_last = 0;
      for (; first <= latest && first + lag <= preamble_last; first += lag) {
        for (int held = 0; held <= line_length; ++held) {
          const int last = first + lag * ((preamble_last - first) / lag - held);
          if (last <= first) continue;
          const double reference = chain_products_coarse(a, first, last);
          double spread = 0.0;
          for (int early = -2; early <= 2; ++early)
            for (int late = -2; late <= 0; ++late)
              spread = std::max(spread, std::abs(chain_products_coarse(a, first + early, last + late) - reference));
          const double limit = spread + (16384.0 / lag + 1100.0) / TurnScale;
          if (std::abs(coarse - reference) * best_limit < best_error * limit) {
            best_error = std::abs(coarse - reference);
            best_limit = limit;
            best_reference = reference;
            best_first = first;
            best_last = last;
          }
        }
      }
      std::printf("%s: STATUS in ACQUIRE from %+.0f, model trigger %+.0f, first peak at most %+.0f from the "
                  "preamble end\n",
                  where.c_str(), acquire - preamble_end, model.trigger - preamble_end, latest - preamble_end);
      std::printf("%s: coarse %+.3e turns per sample from the truth, the preamble's own products %+.3e (first peak "
                  "%+.0f, %+d periods from the model's, last %+.0f from the preamble end), the model %+.3e; block "
                  "minus preamble %+.3e, limit %.3e\n",
                  where.c_str(), coarse - truth, best_reference - truth, best_first - preamble_end,
                  (best_first - model.sp_peaks[0]) / lag, best_last - preamble_end, model.coarse - truth,
                  coarse - best_reference, best_limit);
      if (best_error > best_limit) {
        ++wrong;
        bench.fail(where + ": coarse word " + std::to_string((coarse - best_reference) * SampleRate) +
                   " Hz from the estimate over the preamble's own periods");
      }
    }
  }
  std::printf("%s: %d coarse words off the estimate over the preamble's own periods\n", name.c_str(), wrong);
  chain_check_lost(bench, name, total, NumRx * packets, true);
  for (int r = 0; r < NumRx; ++r) chain_check_extra(bench, r, 0, {});
  check_counters(bench);
  return finish(bench, name);
}


// Short-preamble taps over more than one period: the coarse word must come from the preamble's own products,
// from the first peak to the last peak whose window lies in the preamble
int test_chain_taps_above_period(uint64_t seed) {
  const std::string name = "coarse_sp_taps_above_lag";
  constexpr int Packets = 3, Lag = 16;
  Bench bench(seed);
  bench.watchdog = 1500000;
  const double carriers[NumRx] = {0.002 * SampleRate, -0.002 * SampleRate, 0.0129 * SampleRate, -0.002 * SampleRate};
  const int taps[NumRx] = {32, 32, 32, 48};
  std::vector<ChainRegisters> regs(NumRx);
  for (int r = 0; r < NumRx; ++r) {
    regs[r].fine = chain_fine(0, 0, HistoryDepth, TimingAdvance);
    regs[r].fine.sp_threshold = int(std::lround(65536.0 * 8.0 / taps[r]));
    regs[r].fine.lts_threshold = LtsThreshold;
    regs[r].confirm_periods = 5;
    const AirInterface air = chain_air(256, 32, 64, Lag, 25, "0100111101010100", taps[r], seed * 7 + r);
    chain_prepare(bench, r,
                  {.n = 256, .cp = 32, .smooth = 1, .carrier_hz = carriers[r], .snr_db = 26.0,
                   .ready_probability = 0.8, .stall_max = 6, .lengths = std::vector<int>(Packets, 3),
                   .lead_in = 600.0 + 9.0 * r, .gap = 500, .drift = false},
                  air, {}, seed, 0.0);
    bench.rx[r].scoreboard.max_extra_records = 1000;
  }
  return chain_own_products(bench, name, Packets, regs);
}

// L = M_sp = 16 with the settings for dispersive channels at 30 dB on AWGN, where the chain takes crossings on the
// guard after the preamble: no segment of guard samples may reach the coarse word
int test_chain_guard_products(uint64_t seed) {
  const std::string name = "coarse_guard_segments_16";
  constexpr int Packets = 8, Lag = 16;
  Bench bench(seed);
  bench.watchdog = 3000000;
  const double carriers[NumRx] = {0.002 * SampleRate, -0.003 * SampleRate, 0.0037 * SampleRate, -0.0011 * SampleRate};
  std::vector<ChainRegisters> regs(NumRx);
  for (int r = 0; r < NumRx; ++r) {
    const AirInterface air = chain_air(256, 32, 64, Lag, 28, "", 16, seed * 7 + r);
    regs[r].fine = ft_dispersive(air);

    // Keep SP_THRESHOLD at 0x0C00, below the noise mean of one result at L = 16, so that the chain takes
    // crossings on the guard, and the detector window at the 2L that tracking allows
    regs[r].fine.sp_threshold = 0x0C00;
    regs[r].det_window = 2 * Lag;
    chain_prepare(bench, r,
                  {.n = 256, .cp = 32, .smooth = 1, .carrier_hz = carriers[r], .snr_db = 30.0,
                   .ready_probability = 0.8, .stall_max = 6, .lengths = std::vector<int>(Packets, 3),
                   .lead_in = 600.0 + 9.0 * r, .gap = 500, .drift = false},
                  air, {}, seed, 0.0);
    bench.rx[r].scoreboard.max_extra_records = 1000;
    std::printf("rx%d: %s\n", r, ft_dispersive_text(regs[r].fine).c_str());
  }
  return chain_own_products(bench, name, Packets, regs);
}

// A packet cut 40 samples before its preamble ends, followed 6 samples later, near its period, by a full packet
// at another carrier: the full packet must end with its own frequency
int test_chain_second_preamble(uint64_t seed) {
  const std::string name = "coarse_second_preamble";
  Bench bench(seed);
  bench.watchdog = 1500000;
  const int sizes[NumRx] = {512, 512, 1024, 1024};
  const double carriers[NumRx] = {0.008 * SampleRate, -0.008 * SampleRate, 0.004 * SampleRate, -0.011 * SampleRate};
  std::vector<ChainRegisters> regs(NumRx);
  std::vector<double> cut_starts(NumRx);
  for (int r = 0; r < NumRx; ++r) {
    RxAgent& a = bench.rx[r];
    regs[r].fine = chain_fine(0, MGO_FIELD_SET(MGO_FT_THRESH_SP_THRESHOLD, SpThreshold) |
                                     MGO_FIELD_SET(MGO_FT_THRESH_LTS_THRESHOLD, LtsThreshold),
                              HistoryDepth, TimingAdvance);
    const int n = sizes[r];
    const RxPlan plan{.n = n, .cp = n / 8, .smooth = 1, .carrier_hz = carriers[r], .snr_db = 24.0,
                      .ready_probability = 0.8, .stall_max = 6, .lengths = {4}, .drift = false};
    a.active = true;
    a.air = chain_air(n, n / 8, n / 4, 32, 14, "", 0, seed * 7 + r);
    apply_plan(a, plan);
    a.lengths = plan.lengths;

    // Cut packet at a quarter of the offset with the opposite sign, then the full packet
    TxPacket cut = make_packet(a.air, 1, seed * 1000 + r * 100 + 50);
    cut.wave.resize(a.air.sp_length() - 40);
    cut_starts[r] = 700.0 + 5.3 * r;
    a.packets = {make_packet(a.air, plan.lengths[0], seed * 1000 + r * 100)};
    a.starts = {cut_starts[r] + double(cut.wave.size()) + 6.0};
    const int length = int(a.starts[0]) + int(a.packets[0].wave.size()) + 3000;
    render_and_arm(bench, r, {}, length, seed);
    a.received.burst_taps.clear();
    const std::vector<cplx> path{1.0};
    add_packet(a.received.samples, cut.wave, cut_starts[r], a.channel, path, -carriers[r] / 4.0, 0.0,
               seed * 53 + r * 7);
    add_packet(a.received.samples, a.packets[0].wave, a.starts[0], a.channel, path, carriers[r], 0.0,
               seed * 53 + r * 7 + 1);
    a.scoreboard.max_extra_records = 1000;
    std::printf("rx%d: N %d, CP %d, L %d, preamble of %d samples cut at %zu from %.2f at %+.0f Hz, full packet of "
                "%d symbols from %.2f at %+.0f Hz (%+.4f turns per sample), %.1f dB, QUANT_SHIFT %d\n",
                r, n, n / 8, a.air.lag, a.air.sp_length(), cut.wave.size(), cut_starts[r], -carriers[r] / 4.0,
                plan.lengths[0], a.starts[0], carriers[r], carriers[r] / SampleRate, plan.snr_db, a.quant_shift);
  }
  auto config_of = [&](const RxAgent& a) { return chain_model_config(a, regs[a.index]); };
  if (has_plusarg("model_only")) {
    for (int r = 0; r < NumRx; ++r) {
      RxAgent& a = bench.rx[r];
      a.fed = front_end_samples(a.received.samples);
      const ModelPacket model =
          model_receive(a.fed, std::max(0, int(cut_starts[r]) - 200), a.lengths[0], a.air, config_of(a));
      ft_trace_model(a, 0, model, config_of(a).edge_fraction);
      std::printf("rx%d model: coarse %+.1f Hz, fine %+.1f Hz, total error %+.1f Hz, SNR %.2f dB\n", r,
                  model.coarse * SampleRate, model.fine * SampleRate,
                  (model.coarse + model.fine) * SampleRate - carriers[r],
                  model.found ? snr_db(model.tones, a.packets[0].data) : -99.0);
    }
    bench.fail("model only, the block was not run");
    return finish(bench, name);
  }
  bench.reset(10);
  for (int i = 0; i < 16; ++i) bench.tick();
  if (!chain_bring_up(bench, {0, 1, 2, 3}, regs)) return finish(bench, name);
  if (!ft_run_to_end(bench)) return finish(bench, name);
  std::printf("[%10llu] every stream ended\n", (unsigned long long)bench.cycle);

  // The full packet against the model searching from before the cut packet, and against its own offset
  int lost = 0;
  for (int r = 0; r < NumRx; ++r) {
    RxAgent& a = bench.rx[r];
    const std::vector<int> owner = ft_match(bench, r);
    const ModelPacket model =
        model_receive(a.fed, std::max(0, int(cut_starts[r]) - 200), a.lengths[0], a.air, config_of(a));
    ft_trace_model(a, 0, model, config_of(a).edge_fraction);
    chain_check_extra(bench, r, 1, {MGO_CAUSE_NOT_CONFIRMED, MGO_CAUSE_NO_LTS, MGO_CAUSE_PREEMPTED});
    if (owner[0] < 0) {
      std::printf("rx%d: no end record for the full packet\n", r);
      ++lost;
      continue;
    }
    const Record& record = a.scoreboard.results[owner[0]].record;
    std::printf("rx%d: coarse %+.1f Hz, fine %+.1f Hz, total error %+.1f Hz; model coarse %+.1f Hz, fine %+.1f Hz\n",
                r, record.coarse * HzPerWord, record.fine * HzPerWord,
                (double(record.coarse) + double(record.fine)) * HzPerWord - carriers[r], model.coarse * SampleRate,
                model.fine * SampleRate);
    ft_check_packet(bench, r, size_t(owner[0]), 0, std::max(0, int(cut_starts[r]) - 200), config_of(a), 0, true);
  }
  if (lost) bench.fail(std::to_string(lost) + " of " + std::to_string(NumRx) + " full packets without an end record");
  check_counters(bench);
  return finish(bench, name);
}

// AGC steps of -14 to -27 dB inside the short preamble, one size per receiver: every packet ends with its window
// in the CP and no detection without a packet
int test_chain_agc_step(uint64_t seed) {
  const std::string name = "agc_step_in_preamble";
  constexpr int Packets = 4, Lag = 32, Periods = 12;
  constexpr double Level = 6300.0;  // 16 dB above a target of 60 dB
  Bench bench(seed);
  bench.watchdog = 1500000;
  const double carriers[NumRx] = {36600.0, -25000.0, 12000.0, -36600.0};

  // Targets in 0.5 dB units below the packet level of about 152, for steps of -14, -18, -22 and -27 dB
  const int targets[NumRx] = {124, 116, 108, 98};
  std::vector<ChainRegisters> regs(NumRx);
  for (int r = 0; r < NumRx; ++r) {
    regs[r].fine = chain_fine(0, MGO_FIELD_SET(MGO_FT_THRESH_SP_THRESHOLD, 0x4000) |
                                     MGO_FIELD_SET(MGO_FT_THRESH_LTS_THRESHOLD, LtsThreshold),
                              16 - TimingAdvance - 1, TimingAdvance);
    regs[r].agc_target = targets[r];
    const AirInterface air = chain_air(128, 16, 32, Lag, Periods, "01101111101010111010000011011111", 0, seed * 7 + r);
    chain_prepare(bench, r,
                  {.n = 128, .cp = 16, .smooth = 1, .carrier_hz = carriers[r], .snr_db = 30.0,
                   .ready_probability = 0.8, .stall_max = 6, .lengths = std::vector<int>(Packets, 3),
                   .lead_in = 700.0 + 9.1 * r, .gap = 600, .amplitude = Level, .agc = true},
                  air, {}, seed);
    bench.rx[r].scoreboard.max_extra_records = 1000;
    std::printf("rx%d: AGC_CFG.TARGET_LEVEL %d\n", r, targets[r]);
  }
  auto config_of = [&](const RxAgent& a) { return chain_model_config(a, regs[a.index]); };
  if (chain_model_only(bench, config_of, regs)) return finish(bench, name);
  bench.reset(10);
  for (int i = 0; i < 16; ++i) bench.tick();
  if (!chain_bring_up(bench, {0, 1, 2, 3}, regs)) return finish(bench, name);
  if (!ft_run_to_end(bench)) {
    ft_trace_all(bench, config_of);
    return finish(bench, name);
  }
  std::printf("[%10llu] every stream ended\n", (unsigned long long)bench.cycle);
  chain_check_stepped(bench, name, NumRx * Packets, -14, config_of);
  return finish(bench, name);
}

// N = L = 128 with TRACK at 30 dB and the largest detector window that the LTS guard and taps allow, where LTS2
// and the end of LTS1 are periodic at lag L: a window of 128 with a guard of 64 and 64 LTS taps on rx0 and rx1, and
// of 64 with a guard of 32 and 32 taps on rx2 and rx3. Every packet ends with its window in the CP and no detection
// without a packet. +snr sets another SNR, +length the data symbols per packet, and +decoder_delay holds every
// header result for that many cycles after the header's last tone, which lengthens the header wait.
int test_chain_lag_128(uint64_t seed) {
  const std::string snr_text = plusarg("snr"), delay_text = plusarg("decoder_delay"), length_text = plusarg("length");
  const double snr = snr_text.empty() ? 30.0 : std::stod(snr_text);
  const int decoder_delay = delay_text.empty() ? RxPlan{}.decoder_delay : std::stoi(delay_text);
  const int length = length_text.empty() ? 3 : std::stoi(length_text);
  std::string name = "track_lag_128";
  if (!snr_text.empty()) name += "_" + snr_text + "db";
  if (!delay_text.empty()) name += "_delay_" + delay_text;
  constexpr int Packets = 4, Lag = 128, Periods = 8;
  Bench bench(seed);
  bench.watchdog = 2000000;
  const double carriers[NumRx] = {36600.0, -36600.0, 17000.0, -5000.0};
  const int cps[NumRx] = {32, 16, 32, 16};
  const int guards[NumRx] = {64, 64, 32, 32};
  std::vector<ChainRegisters> regs(NumRx);
  for (int r = 0; r < NumRx; ++r) {
    AirInterface air = chain_air(128, cps[r], guards[r], Lag, Periods, "", 0, seed * 7 + r);
    air.lts_tap_count = guards[r];
    air.lts_taps = quantize_taps(air.lts, air.lts_tap_count);
    regs[r].fine = ft_dispersive(air);
    regs[r].det_window = guards[r] + air.lts_tap_count;
    chain_prepare(bench, r,
                  {.n = 128, .cp = cps[r], .smooth = 1, .carrier_hz = carriers[r], .snr_db = snr,
                   .ready_probability = 0.8, .stall_max = 6, .decoder_delay = decoder_delay,
                   .lengths = std::vector<int>(Packets, length), .lead_in = 700.0 + 11.3 * r, .gap = 600},
                  air, {}, seed);
    bench.rx[r].scoreboard.max_extra_records = 1000;
    std::printf("rx%d: LTS_TAPS %d, DET_CFG.WINDOW %d, %s\n", r, air.lts_tap_count, regs[r].det_window,
                ft_dispersive_text(regs[r].fine).c_str());
  }
  auto config_of = [&](const RxAgent& a) { return chain_model_config(a, regs[a.index]); };
  if (chain_model_only(bench, config_of, regs)) return finish(bench, name);

  // Count candidate answers in TRACK, and in LISTEN after the packet has ended, from the sequencer probe
  constexpr int StateListen = 1;
  int state[NumRx] = {}, track_answers[NumRx] = {}, listen_answers[NumRx] = {}, confirms[NumRx] = {};
  fcov::coverage().listener = [&](int rx, int kind, int value, int) {
    if (rx < 0 || rx >= NumRx) return;
    if (kind == fcov::EvState) state[rx] = value;
    if (kind != fcov::EvCandidate || (state[rx] != fcov::StateTrack && state[rx] != StateListen)) return;
    ++(state[rx] == fcov::StateTrack ? track_answers : listen_answers)[rx];
    confirms[rx] += value;
  };

  // Note the sample count at each header's last tone
  std::vector<size_t> header_out[NumRx];
  for (int r = 0; r < NumRx; ++r) {
    RxAgent& a = bench.rx[r];
    const auto decoder = a.scoreboard.on_header_done;
    a.scoreboard.on_header_done = [&a, &out = header_out[r], decoder](int pkt) {
      decoder(pkt);
      out.push_back(a.accept_cycle.size());
    };
  }
  bench.reset(10);
  for (int i = 0; i < 16; ++i) bench.tick();
  if (!chain_bring_up(bench, {0, 1, 2, 3}, regs)) return finish(bench, name);
  const bool ended = ft_run_to_end(bench);
  fcov::coverage().listener = nullptr;
  if (!ended) {
    ft_trace_all(bench, config_of);
    return finish(bench, name);
  }
  std::printf("[%10llu] every stream ended\n", (unsigned long long)bench.cycle);

  // Print each header wait's end against the prefixes of the symbols after the header
  for (int r = 0; r < NumRx; ++r) {
    const RxAgent& a = bench.rx[r];
    for (size_t j = 0; j < header_out[r].size() && j < a.starts.size(); ++j) {
      const double data = a.starts[j] + double(a.packets[j].data_start);
      const double result = double(header_out[r][j]) + double(decoder_delay) / SamplePeriod;
      std::printf("rx%d header %zu: result near sample %+.0f from the start of data symbol %d, whose prefix is "
                  "%d samples long; symbols are %d samples\n",
                  r, j, result - data - HeaderSymbols * a.air.symbol_length(), HeaderSymbols, a.air.cp,
                  a.air.symbol_length());
    }
  }
  ChainScore total;
  for (int r = 0; r < NumRx; ++r) {
    const ChainScore score = chain_score(bench, r, config_of(bench.rx[r]), true);
    total.lost += score.lost;
    total.missed += score.missed;
    total.attempts += score.attempts;
  }
  chain_check_lost(bench, name, total, NumRx * Packets, true);
  for (int r = 0; r < NumRx; ++r) chain_check_extra(bench, r, 0, {});

  // Every candidate answered in TRACK or LISTEN was taken in a header wait
  int answered = 0;
  for (int r = 0; r < NumRx; ++r) {
    std::printf("rx%d: candidates answered in TRACK %d, in LISTEN %d, confirmed %d\n", r, track_answers[r],
                listen_answers[r], confirms[r]);
    answered += track_answers[r] + listen_answers[r];
  }
  if (answered == 0) bench.fail("no header-wait candidate answered, so the case was not reached");
  check_counters(bench);
  return finish(bench, name);
}

// A DC of 1,000 + 1,000j ahead of the gain, DC_GAIN set and the detector's DC_SHIFT at 10, with a -16 dB AGC step
// inside the short preamble and TRACK: the detector's blocker keeps most of the DC from before the step, and
// every packet must still end with its window in the CP and no detection without a packet
int test_chain_dc_step(uint64_t seed) {
  const std::string name = "agc_dc_step_track";
  constexpr int Packets = 4, Lag = 32, Periods = 12;
  constexpr double Level = 6300.0;  // 16 dB above the target of 120
  Bench bench(seed);
  bench.watchdog = 1500000;
  const double carriers[NumRx] = {36600.0, -25000.0, 12000.0, -36600.0};
  std::vector<ChainRegisters> regs(NumRx);
  for (int r = 0; r < NumRx; ++r) {
    regs[r].fine = chain_fine(MGO_FIELD_SET(MGO_FT_SPAN_TRACK, 1),
                              MGO_FIELD_SET(MGO_FT_THRESH_SP_THRESHOLD, 0x4000) |
                                  MGO_FIELD_SET(MGO_FT_THRESH_LTS_THRESHOLD, LtsThreshold),
                              16 - TimingAdvance - 1, TimingAdvance);
    regs[r].agc_target = 120;
    regs[r].dc_shift = 10;
    const AirInterface air = chain_air(128, 16, 32, Lag, Periods, "01101111101010111010000011011111", 0, seed * 7 + r);
    chain_prepare(bench, r,
                  {.n = 128, .cp = 16, .smooth = 1, .carrier_hz = carriers[r], .snr_db = 30.0,
                   .ready_probability = 0.8, .stall_max = 6, .lengths = std::vector<int>(Packets, 3),
                   .lead_in = 1500.0 + 9.1 * r, .gap = 1500, .dc = cplx(1000.0, 1000.0), .amplitude = Level,
                   .agc = true},
                  air, {}, seed);
    bench.rx[r].scoreboard.max_extra_records = 1000;
  }
  auto config_of = [&](const RxAgent& a) {
    ModelConfig config = chain_model_config(a, regs[a.index]);
    config.dc_gain = true;
    return config;
  };
  if (chain_model_only(bench, config_of, regs)) return finish(bench, name);
  bench.reset(10);
  for (int i = 0; i < 16; ++i) bench.tick();

  // AGC_CFG.DC_GAIN is part of the reset value that configure() keeps, and is read back to be sure
  if (!chain_bring_up(bench, {0, 1, 2, 3}, regs)) return finish(bench, name);
  for (int r = 0; r < NumRx; ++r)
    bench.read(r, MGO_AGC_CFG, [&bench, r](uint32_t value) {
      if (!(value & MGO_AGC_CFG_DC_GAIN_MASK)) bench.fail("rx" + std::to_string(r) + " AGC_CFG.DC_GAIN clear");
    });
  if (!ft_run_to_end(bench)) {
    ft_trace_all(bench, config_of);
    return finish(bench, name);
  }
  std::printf("[%10llu] every stream ended\n", (unsigned long long)bench.cycle);
  chain_check_stepped(bench, name, NumRx * Packets, -16, config_of);
  return finish(bench, name);
}
