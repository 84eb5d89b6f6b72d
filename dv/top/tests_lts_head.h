// LTS heads that are periodic at the detector's lag

// Long training symbol whose head the detector finds periodic
// The greedy search flips one training value at a time from a fixed seed. It first makes the lag-L metric of the
// clean head (detector window ending 63 to 87 samples into LTS1) reach the target while the guard's own windows stay
// below 0.05. It then adds a partial copy of the head 200 samples into LTS1, whose |c|^2 against the LTS taps is 0.7
// of the main lobe's, and holds the copies of the head one period before and after it below 0.4. The copy gives a
// later span whose single result exceeds any span kept in the guard or on sidelobes while staying below the main
// lobe, and the short-preamble taps are kept from crossing on the guard and head.
struct LtsHeadDesign {
  double head_low = 0.0;   // lowest clean metric over the head results
  double guard_high = 0.0; // highest clean metric of the guard's own windows
  double copy = 0.0;       // |c|^2 of the copy 200 samples on, against the main lobe's
  double before = 0.0;     // |c|^2 one period before the head, against the main lobe's
  double after = 0.0;      // |c|^2 one period after it
};

constexpr int LtsHeadCopyAt = 200;

LtsHeadDesign lts_head_design(AirInterface& air, int window, uint64_t seed) {
  const int n = air.n, lag = air.lag, taps = 64;
  std::mt19937_64 rng(seed);
  std::uniform_int_distribution<int> quarter(0, 3);
  std::vector<int> values(n, 0);
  std::vector<cplx> spectrum(n, 0.0);
  for (int bin : air.used_bins) {
    values[bin] = quarter(rng);
    spectrum[bin] = unit_value(values[bin]);
  }
  std::vector<cplx> x = ifft(spectrum);
  auto at = [&](const std::vector<cplx>& y, int i) { return y[((i % n) + n) % n]; };

  // Clean lag-L metric of the result at position d, whose detector window ends d + 63 samples into LTS1
  auto metric = [&](const std::vector<cplx>& y, int d) {
    cplx sum = 0.0;
    double energy = 0.0;
    for (int i = d + taps - window; i < d + taps; ++i) {
      sum += at(y, i) * std::conj(at(y, i - lag));
      energy += (std::norm(at(y, i)) + std::norm(at(y, i - lag))) / 2.0;
    }
    return std::norm(sum) / (energy * energy);
  };
  auto head_low = [&](const std::vector<cplx>& y) {
    double low = 1e9;
    for (int d = -4; d <= 24; d += 2) low = std::min(low, metric(y, d));
    return low;
  };
  auto guard_high = [&](const std::vector<cplx>& y) {
    double high = 0.0;
    for (int d = -taps - taps + 1 + window; d <= -40; d += 4) high = std::max(high, metric(y, d));
    return high;
  };
  auto raw = [&](const std::vector<cplx>& y, int shift) {
    cplx sum = 0.0;
    for (int i = 0; i < taps; ++i) sum += at(y, shift + i) * std::conj(y[i]);
    return std::norm(sum);
  };

  // Score of a candidate waveform, the copy and the short-preamble limit only in the second phase
  int phase = 1;
  auto score = [&](const std::vector<cplx>& y) {
    double value = std::min(head_low(y), 0.65) - 2.0 * std::max(0.0, guard_high(y) - 0.05);
    double tail = 0.0;
    for (int d = 54; d <= 94; d += 4) tail = std::max(tail, metric(y, d));
    value -= 2.0 * std::max(0.0, tail - 0.1);
    if (phase == 1) return value;
    const double main = raw(y, 0);
    value += std::min(0.7, raw(y, LtsHeadCopyAt) / main);
    value -= 2.0 * std::max(0.0, raw(y, -lag) / main - 0.4);
    value -= 2.0 * std::max(0.0, raw(y, lag) / main - 0.4);
    std::vector<double> rho2(250, 0.0);
    double worst = 0.0;
    for (int e = -33; e < 170; ++e) {
      cplx sum = 0.0;
      double energy = 0.0, tap_energy = 0.0;
      for (int i = 0; i < lag; ++i) {
        const cplx tap(air.sp_taps[i].re, air.sp_taps[i].im);
        sum += at(y, e - lag + 1 + i) * std::conj(tap);
        energy += std::norm(at(y, e - lag + 1 + i));
        tap_energy += std::norm(tap);
      }
      rho2[e + 40] = std::norm(sum) / (energy * tap_energy);
      if (e >= -30) worst = std::max(worst, (rho2[e + 40] + rho2[e + 39] + rho2[e + 38] + rho2[e + 37]) / 4.0);
    }
    return value - 6.0 * std::max(0.0, worst - 0.035);
  };

  // Flip training values while the score rises, 25 sweeps at most per phase
  std::vector<int> order(air.used_bins);
  double best = score(x);
  for (phase = 1; phase <= 2; ++phase) {
    best = score(x);
    for (int sweep = 0; sweep < 25; ++sweep) {
      std::shuffle(order.begin(), order.end(), rng);
      bool moved = false;
      for (int bin : order) {
        for (int code = 0; code < 4; ++code) {
          if (code == values[bin]) continue;
          const cplx delta = unit_value(code) - unit_value(values[bin]);
          std::vector<cplx> y = x;
          for (int t = 0; t < n; ++t) y[t] += delta * std::polar(1.0, 2.0 * M_PI * double(bin) * t / n);
          const double value = score(y);
          if (value > best + 1e-9) {
            best = value;
            x = y;
            values[bin] = code;
            moved = true;
          }
        }
      }
      if (!moved) break;
    }
  }

  // Load the values and quantize the head taps as the air interface does
  for (int bin : air.used_bins) air.train_value[bin] = values[bin];
  std::vector<cplx> loaded(n, 0.0);
  for (int bin : air.used_bins) loaded[bin] = unit_value(values[bin]);
  air.lts = unit_rms_time(loaded);
  air.lts_taps = quantize_taps(air.lts, air.lts_tap_count);
  LtsHeadDesign out;
  out.head_low = head_low(x);
  out.guard_high = guard_high(x);
  out.copy = raw(x, LtsHeadCopyAt) / raw(x, 0);
  out.before = raw(x, -lag) / raw(x, 0);
  out.after = raw(x, lag) / raw(x, 0);
  return out;
}

// Exponential taps of RMS spread 2 on delays 0 to 6, redrawn until the first path is the dominant one, at least
// 1.5 times the magnitude of every other
std::vector<std::vector<cplx>> lts_head_paths(int packets, uint64_t seed) {
  std::mt19937_64 rng(seed);
  const double decay = exponential_decay(2.0, 6);
  std::vector<std::vector<cplx>> paths;
  while (int(paths.size()) < packets) {
    const std::vector<cplx> taps = multipath_taps(decay, 6, rng);
    double later = 0.0;
    for (size_t i = 1; i < taps.size(); ++i) later = std::max(later, std::abs(taps[i]));
    if (std::abs(taps[0]) >= 1.5 * later) paths.push_back(taps);
  }
  return paths;
}

// Largest rho^2 of the short-preamble taps on the clean preamble more than two samples off a multiple of L, and on
// the windows that lie in the guard and the first L samples of LTS1
double lts_head_sp_sidelobe(const AirInterface& air, const TxPacket& packet) {
  const int count = air.sp_tap_count, lag = air.lag;
  double worst = 0.0;
  for (int e = count - 1; e < packet.lts1_start + lag; ++e) {
    const int first = e - count + 1;
    const bool preamble = e < air.sp_length();
    const int off = ((first % lag) + lag) % lag;
    if (preamble && (off <= 2 || off >= lag - 2)) continue;
    if (!preamble && first < air.sp_length()) continue;
    cplx sum = 0.0;
    double energy = 0.0, tap_energy = 0.0;
    for (int i = 0; i < count; ++i) {
      const cplx tap(air.sp_taps[i].re, air.sp_taps[i].im);
      sum += packet.wave[first + i] * std::conj(tap);
      energy += std::norm(packet.wave[first + i]);
      tap_energy += std::norm(tap);
    }
    worst = std::max(worst, std::norm(sum) / (energy * tap_energy));
  }
  return worst;
}

// Detector flags over the head and guard results of every packet, from the planned stream at the front end's
// initial gain. Counts the packets whose head results are periodic on at least 12 of 16 and whose guard is not.
int lts_head_flags(Bench& bench, int r, const ModelConfig& config) {
  RxAgent& a = bench.rx[r];
  std::vector<cplx> samples;
  FrontEnd front_end;
  for (const cplx& value : a.received.samples) {
    const uint32_t word = front_end.sample(value);
    samples.push_back(cplx(int16_t(word & 0xFFFF), int16_t(word >> 16)));
  }
  const double ratio = 1.0 + a.channel.sample_ppm * 1e-6;
  int reached = 0;
  for (size_t j = 0; j < a.starts.size(); ++j) {
    if (a.lengths[j] <= a.header_symbols) continue;
    const int first = int(std::ceil(a.starts[j] + a.packets[j].lts1_start / ratio));
    const int origin = std::max(0, int(a.starts[j]) - 1000);
    std::vector<char> flags(samples.size(), 0);
    model_period_flags(samples, origin, first - 64, first + 63 + 32, a.air.lag, config, flags);
    int head = 0, guard = 0;
    for (int p = first; p < first + 16; ++p) head += (flags[p + 63] & ModelFlagPeriodic) != 0;
    for (int k = first - 16; k < first; ++k) guard += (flags[k] & ModelFlagPeriodic) != 0;
    std::printf("rx%d packet %zu: %d of the 16 LTS1 head results from the first path on and %d of the 16 guard "
                "results before LTS1 have periodic detector flags\n",
                r, j, head, guard);
    reached += head >= 12 && guard == 0;
  }
  return reached;
}

// Every packet with END must have its first data window within D' + TIMING_ADVANCE + 1 samples before the first
// path and not after it. A packet without END must be matched by an abort record.
void lts_head_check_windows(Bench& bench, int r, const FtDispersive& fine, double edge_fraction) {
  RxAgent& a = bench.rx[r];
  const std::vector<int> owner = ft_match(bench, r);
  const double ratio = 1.0 + a.channel.sample_ppm * 1e-6;
  const int reach = (1 << fine.lts_span) - 1 + fine.history_depth + fine.timing_advance + 1;
  int without = 0, aborts = a.scoreboard.extra_records;
  for (size_t k = 0; k < a.scoreboard.results.size() && k < a.lengths.size(); ++k)
    aborts += !a.scoreboard.results[k].record.end && a.lengths[k] > a.header_symbols;
  for (size_t j = 0; j < a.starts.size(); ++j) {
    if (a.lengths[j] <= a.header_symbols) continue;
    const std::string where = "rx" + std::to_string(r) + " packet " + std::to_string(j);
    if (owner[j] < 0) {
      std::printf("%s: no end record\n", where.c_str());
      ++without;
      continue;
    }
    const WindowRange range = window_range(a.received.burst_taps.at(j), edge_fraction, a.air.cp);
    const double symbol = ft_arrival(a, j, a.packets[j].data_start + a.air.cp);
    const double window = ft_record_window(a.scoreboard.results[owner[j]].record) - symbol;
    const double earliest = (range.first_path - reach) / ratio, latest = range.edge_path / ratio;
    std::printf("%s: END with the first data window %+.2f samples from the first path's symbol start, allowed "
                "%+.2f to %+.2f\n",
                where.c_str(), window, earliest, latest);
    if (window < earliest || window > latest) {
      char text[200];
      std::snprintf(text, sizeof text, "%s ends with END on a first data window %+.2f samples from the first path, "
                    "allowed %+.2f to %+.2f", where.c_str(), window, earliest, latest);
      bench.fail(text);
    }
  }
  if (without > aborts)
    bench.fail("rx" + std::to_string(r) + " " + std::to_string(without) + " packets without END and only " +
               std::to_string(aborts) + " abort records");
}

// Packets through dominant-path channels at N = 512, CP 64, L = 32, an LTS whose head is periodic at the lag, with
// the settings for dispersive channels (TRACK) or without TRACK. With candidate set, each packet follows an older
// packet of header symbols only that is never answered, so that it is taken from a preemption candidate of that
// packet's header wait. Every packet must end with END on a window in the range that the window-placement rule
// gives, or with an abort record.
int run_lts_head(uint64_t seed, const std::string& name, bool track, bool candidate) {
  constexpr int Lag = 32, Guard = 64, Packets = 3;
  Bench bench(seed);
  bench.watchdog = 2500000;
  const double carriers[NumRx] = {-36600.0, 15000.0, 30000.0, -4000.0};

  // Air interface with the designed LTS, shared by every receiver
  AirInterface air = chain_air(512, 64, Guard, Lag, 14, "", 0, 77);
  FtDispersive fine = ft_dispersive(air.cp, Guard, 64, Lag);
  const int det_window = std::min({64, 2 * Lag, Guard + 64});
  if (!track) {
    fine.track = false;
    fine.sp_span = 0;
    fine.sp_threshold = 0x4000;
  }
  const LtsHeadDesign design = lts_head_design(air, det_window, 5);
  std::printf("LTS design: clean lag-%d metric at least %.2f over the head results, at most %.2f in the guard; |c|^2 "
              "of the copy %d samples on %.2f, one period before and after the head %.2f and %.2f of the main lobe\n",
              Lag, design.head_low, design.guard_high, LtsHeadCopyAt, design.copy,
              design.before, design.after);
  if (design.head_low < 0.45 || design.guard_high > 0.1 || design.copy < 0.6 || design.before > 0.45 ||
      design.after > 0.45) {
    bench.fail("the LTS search missed its targets");
    return finish(bench, name);
  }

  // Configuration rules that depend on the training field
  const int reach = (1 << fine.lts_span) - 1 + fine.history_depth;
  const int sp_span = 1 << fine.sp_span;
  const bool rules = 64 + 16 + reach + fine.timing_advance < air.n - 16 &&
                     (track || 5 * Lag / 4 + reach + fine.timing_advance + 5 <= air.n + Guard + Lag - Lag) &&
                     Guard >= 11 + reach + fine.timing_advance + Lag + sp_span - 1 - Lag - 1 &&
                     reach + fine.timing_advance <= air.cp - 1 && det_window <= std::min(2 * Lag, Guard + 64);
  const double sidelobe = lts_head_sp_sidelobe(air, make_packet(air, 1, 1));
  std::printf("FT_SPAN 0x%03x, DET_CFG.WINDOW %d, D' %d, short-preamble sidelobe rho^2 %.3f against SP_THRESHOLD "
              "%.3f\n",
              fine.lts_span | fine.sp_span << 4 | int(fine.track) << 8, det_window, reach, sidelobe,
              fine.sp_threshold / 65536.0);
  if (!rules || (fine.sp_span == 0 && sidelobe >= fine.sp_threshold / 65536.0)) {
    bench.fail("the configuration breaks a rule of the interface specification");
    return finish(bench, name);
  }

  // Streams, with an unanswered packet of header symbols before each packet when taken from a candidate
  std::vector<ChainRegisters> regs(NumRx);
  for (int r = 0; r < NumRx; ++r) {
    regs[r].fine = fine;
    regs[r].det_window = det_window;
    std::vector<int> lengths;
    std::vector<std::vector<cplx>> paths;
    const std::vector<std::vector<cplx>> drawn = lts_head_paths(2 * Packets, seed * 29 + r);
    for (int j = 0; j < Packets; ++j) {
      if (candidate) {
        lengths.push_back(HeaderSymbols);
        paths.push_back(drawn[2 * j + 1]);
      }
      lengths.push_back(3);
      paths.push_back(drawn[2 * j]);
    }
    chain_prepare(bench, r,
                  {.n = 512, .cp = 64, .smooth = 2, .carrier_hz = carriers[r], .snr_db = 22.0,
                   .ready_probability = 0.8, .stall_max = 6, .lengths = lengths, .lead_in = 600.0 + 7.7 * r,
                   .gap = 700, .loop_gain = 64},
                  air, paths, seed);
    RxAgent& a = bench.rx[r];
    a.scoreboard.max_extra_records = 1000;
    if (candidate) {
      // Move each packet to 40 samples after the older one ends and render the stream again
      std::vector<Burst> bursts;
      for (size_t j = 1; j < a.starts.size(); j += 2)
        a.starts[j] = a.starts[j - 1] + double(a.packets[j - 1].wave.size()) + 40.0 + 0.137 * j;
      for (size_t j = 0; j < a.packets.size(); ++j) bursts.push_back({&a.packets[j].wave, a.starts[j], &paths[j]});
      render_and_arm(bench, r, bursts, int(a.received.samples.size()), seed);
      for (size_t j = 0; j < a.lengths.size(); ++j)
        if (a.lengths[j] == HeaderSymbols) a.scoreboard.expected[j].cause = MGO_CAUSE_HEADER_TIMEOUT;
      a.scoreboard.on_header_done = [&bench, &a](int pkt) {
        const size_t index = a.scoreboard.results.size();
        if (index < a.lengths.size() && a.lengths[index] != HeaderSymbols)
          a.replies.push_back({bench.cycle + uint64_t(a.decoder_delay), pkt, a.lengths[index]});
      };
    }
  }
  auto config_of = [&](const RxAgent& a) { return chain_model_config(a, regs[a.index]); };

  // The detector must find the head periodic and the guard not on at least three quarters of the packets, or the
  // case is not reached
  int reached = 0;
  for (int r = 0; r < NumRx; ++r) reached += lts_head_flags(bench, r, config_of(bench.rx[r]));
  std::printf("%d of %d packets with a periodic head and an aperiodic guard\n", reached, NumRx * Packets);
  if (ft_model_only(bench, config_of)) return finish(bench, name);
  if (4 * reached < 3 * NumRx * Packets) {
    bench.fail("too few LTS1 heads are periodic to the detector, so the case is not reached");
    return finish(bench, name);
  }

  // Candidate answers seen on each receiver
  int confirmed[NumRx] = {};
  if (candidate)
    fcov::coverage().listener = [&confirmed](int rx, int kind, int value, int) {
      if (kind == fcov::EvCandidate && value == 1 && rx >= 0 && rx < NumRx) ++confirmed[rx];
    };
  bench.reset(10);
  for (int i = 0; i < 16; ++i) bench.tick();
  const bool up = chain_bring_up(bench, {0, 1, 2, 3}, regs);
  const bool ran = up && ft_run_to_end(bench);
  fcov::coverage().listener = nullptr;
  if (!ran) {
    if (up) ft_trace_all(bench, config_of);
    return finish(bench, name);
  }
  std::printf("[%10llu] every stream ended\n", (unsigned long long)bench.cycle);

  // Windows against the placement rule, then SNR against the model where both receive
  for (int r = 0; r < NumRx; ++r) lts_head_check_windows(bench, r, fine, EdgeFraction / 256.0);
  for (int r = 0; r < NumRx; ++r) {
    chain_score(bench, r, config_of(bench.rx[r]), false);
    chain_check_extra(bench, r, 1000, {MGO_CAUSE_NOT_CONFIRMED, MGO_CAUSE_NO_LTS});
    if (candidate) {
      std::printf("rx%d: %d candidates confirmed for %d packets\n", r, confirmed[r], Packets);
      if (confirmed[r] < Packets)
        bench.fail("rx" + std::to_string(r) + " took " + std::to_string(confirmed[r]) + " of " +
                   std::to_string(Packets) + " packets from a candidate, case not reached");
    }
  }
  if (!bench.rx[0].scoreboard.error.empty()) std::printf("%s\n", bench.rx[0].scoreboard.error.c_str());
  check_counters(bench);
  return finish(bench, name);
}

int test_lts_head(uint64_t seed) { return run_lts_head(seed, "lts_head_periodic_512", true, false); }
int test_lts_head_notrack(uint64_t seed) { return run_lts_head(seed, "lts_head_periodic_512_notrack", false, false); }
int test_lts_head_candidate(uint64_t seed) {
  return run_lts_head(seed, "lts_head_periodic_512_candidate", true, true);
}
