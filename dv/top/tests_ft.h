// Fine-timing top-level runs

// Fine-timing registers for dispersive channels at one CP, as the interface specification gives them
// Below a CP of 32 the reset values with the window-placement D and TIMING_ADVANCE, and TRACK. From 32 on a span of
// W results, the largest power of two up to CP/4 and 32, with D and TIMING_ADVANCE from the deadline, guard and
// placement rules. At 16 short-preamble taps the noise floor of one result lies above 0x0C00, so the short-preamble
// threshold is raised there.
struct FtDispersive {
  int sp_threshold = SpThreshold;
  int lts_threshold = LtsThreshold;
  int history_depth = HistoryDepth;
  int timing_advance = TimingAdvance;
  int lts_span = 0;
  int sp_span = 0;
  bool track = true;
};

FtDispersive ft_dispersive(int cp, int guard, int lts_count, int sp_count = 64) {
  FtDispersive regs;
  if (cp < 32) {
    regs.timing_advance = std::min(TimingAdvance, cp / 2);
    regs.history_depth = std::clamp(cp - regs.timing_advance - 1, 1, HistoryDepth);
    return regs;
  }
  int span = 1;
  while (span * 2 <= std::min(cp / 4, 32)) span *= 2;
  while ((1 << regs.lts_span) < span) ++regs.lts_span;
  regs.sp_span = 2;
  regs.sp_threshold = sp_count <= 16 ? 0x3000 : 0x0C00;
  regs.lts_threshold = int(std::lround(65536.0 * (1.0 + 3.5 / std::sqrt(double(span))) / lts_count));
  regs.history_depth = std::max(0, std::min({cp - span - 4, 64 - span, guard - span - 16}));
  const int reach = span - 1 + regs.history_depth;
  regs.timing_advance = std::max(4, std::min({63, cp - reach - 1, guard - reach - 13}));
  return regs;
}

FtDispersive ft_dispersive(const AirInterface& air) {
  return ft_dispersive(air.cp, air.guard, model_tap_count(air.lts_tap_count),
                       model_tap_count(air.sp_tap_count));
}

// Replace fields of a configuration by the plusargs of their names (+lts_span=3 +track=0 +advance=8)
FtDispersive ft_dispersive_args(FtDispersive regs) {
  auto arg = [](const std::string& name, int value) {
    const std::string text = plusarg(name);
    return text.empty() ? value : int(std::stod(text));
  };
  regs.sp_threshold = arg("sp_threshold", regs.sp_threshold);
  regs.lts_threshold = arg("lts_threshold", regs.lts_threshold);
  regs.history_depth = arg("depth", regs.history_depth);
  regs.timing_advance = arg("advance", regs.timing_advance);
  regs.lts_span = arg("lts_span", regs.lts_span);
  regs.sp_span = arg("sp_span", regs.sp_span);
  regs.track = arg("track", regs.track) != 0;
  return regs;
}

// Model settings of a dispersive configuration
void ft_dispersive_model(ModelConfig& config, const FtDispersive& regs) {
  config.sp_threshold = std::sqrt(regs.sp_threshold / 65536.0);
  config.lts_threshold = std::sqrt(regs.lts_threshold / 65536.0);
  config.history_depth = regs.history_depth;
  config.timing_advance = regs.timing_advance;
  config.lts_span = regs.lts_span;
  config.sp_span = regs.sp_span;
  config.track = regs.track;
}

// Edit the queued configuration writes of receiver r to a dispersive configuration, then write FT_SPAN, read it
// back and commit again
void ft_dispersive_writes(Bench& bench, int r, const FtDispersive& regs) {
  const uint32_t base = uint32_t(r) * MGO_RX_STRIDE;
  for (ApbOp& op : bench.apb_queue) {
    if (!op.write) continue;
    if (op.addr == base + MGO_FT_THRESH)
      op.data = MGO_FIELD_SET(MGO_FT_THRESH_SP_THRESHOLD, regs.sp_threshold) |
                MGO_FIELD_SET(MGO_FT_THRESH_LTS_THRESHOLD, regs.lts_threshold);
    if (op.addr == base + MGO_FT_TIMING)
      op.data = (op.data & MGO_FT_TIMING_SEARCH_TIMEOUT_MASK) |
                MGO_FIELD_SET(MGO_FT_TIMING_HISTORY_DEPTH, regs.history_depth) |
                MGO_FIELD_SET(MGO_FT_TIMING_TIMING_ADVANCE, regs.timing_advance);
  }
  const uint32_t span = MGO_FIELD_SET(MGO_FT_SPAN_LTS_SPAN, regs.lts_span) |
                        MGO_FIELD_SET(MGO_FT_SPAN_SP_SPAN, regs.sp_span) | MGO_FIELD_SET(MGO_FT_SPAN_TRACK, regs.track);
  bench.write(r, MGO_FT_SPAN, span);
  bench.check(r, MGO_FT_SPAN, span);
  bench.write(r, MGO_CTRL, MGO_CTRL_COMMIT_MASK);
}

// Text of a dispersive configuration for the run log
std::string ft_dispersive_text(const FtDispersive& regs) {
  char text[160];
  std::snprintf(text, sizeof text,
                "SP_THRESHOLD 0x%04x, LTS_THRESHOLD 0x%04x, HISTORY_DEPTH %d, TIMING_ADVANCE %d, LTS_SPAN %d, "
                "SP_SPAN %d, TRACK %d",
                regs.sp_threshold, regs.lts_threshold, regs.history_depth, regs.timing_advance, regs.lts_span,
                regs.sp_span, int(regs.track));
  return text;
}

// Detector and fine-timing registers of a run, on top of the common settings
struct FtRegisters {
  int det_threshold = DetThreshold;
  int sp_threshold = SpThreshold;
  int lts_threshold = LtsThreshold;
  int edge_fraction = EdgeFraction;
};

ModelConfig ft_model_config(const RxAgent& a, const FtRegisters& regs) {
  ModelConfig config = model_config(a);
  config.threshold = regs.det_threshold / 65536.0;
  config.sp_threshold = std::sqrt(regs.sp_threshold / 65536.0);
  config.lts_threshold = std::sqrt(regs.lts_threshold / 65536.0);
  config.edge_fraction = regs.edge_fraction / 256.0;
  return config;
}

// Configure the listed receivers with the run's registers, and a dispersive configuration when one is given, then
// enable them and start their streams
bool ft_bring_up(Bench& bench, const std::vector<int>& receivers, const FtRegisters& regs,
                 const FtDispersive* fine = nullptr) {
  char note[320];
  std::snprintf(note, sizeof note,
                " with DET_THRESH.THRESHOLD 0x%04x, SP_THRESHOLD 0x%04x, LTS_THRESHOLD 0x%04x, EDGE_FRACTION %d%s%s",
                regs.det_threshold, regs.sp_threshold, regs.lts_threshold, regs.edge_fraction, fine ? ", then " : "",
                fine ? ft_dispersive_text(*fine).c_str() : "");
  return bring_up(
      bench, receivers,
      [&](int r) {
        const AirInterface& air = bench.rx[r].air;
        bench.write(r, MGO_DET_THRESH,
                    MGO_FIELD_SET(MGO_DET_THRESH_THRESHOLD, regs.det_threshold) |
                        MGO_FIELD_SET(MGO_DET_THRESH_REARM_THRESHOLD, DetRearm));
        bench.write(r, MGO_FT_CFG,
                    MGO_FIELD_SET(MGO_FT_CFG_SP_TAPS, air.sp_tap_count) |
                        MGO_FIELD_SET(MGO_FT_CFG_LTS_TAPS, air.lts_tap_count) |
                        MGO_FIELD_SET(MGO_FT_CFG_CONFIRM_PERIODS, ConfirmPeriods) |
                        MGO_FIELD_SET(MGO_FT_CFG_EDGE_FRACTION, regs.edge_fraction));
        bench.write(r, MGO_FT_THRESH,
                    MGO_FIELD_SET(MGO_FT_THRESH_SP_THRESHOLD, regs.sp_threshold) |
                        MGO_FIELD_SET(MGO_FT_THRESH_LTS_THRESHOLD, regs.lts_threshold));
        bench.write(r, MGO_CTRL, MGO_CTRL_COMMIT_MASK);
        if (fine) ft_dispersive_writes(bench, r, *fine);
      },
      note);
}

// Input sample at which transmitted sample i of packet j arrives through the first path
double ft_arrival(const RxAgent& a, size_t j, double i) {
  return a.starts[j] + i / (1.0 + a.channel.sample_ppm * 1e-6);
}

// First data window of a closing record, in input samples accepted since the receiver was enabled
double ft_record_window(const Record& record) { return double(record.window_start); }

// Per-packet additions to a receiver's plan
struct FtStream {
  std::vector<double> shifts;            // start offset of each packet in samples
  std::vector<std::vector<cplx>> paths;  // multipath taps of each packet, the plan's profile when empty
  int lag = 64;                          // short-preamble period L
};

// The model receives packet j when it places a window after a trigger between 200 samples before the packet's start
// and its LTS1
ModelPacket ft_model_packet(const RxAgent& a, size_t j, const std::vector<cplx>& samples, const ModelConfig& config,
                            bool* receives) {
  const int from = std::max(0, int(a.starts[j]) - 200);
  ModelPacket model = model_receive(samples, from, a.lengths[j], a.air, config);
  *receives = model.found && model.trigger < ft_arrival(a, j, a.packets[j].lts1_start);
  return model;
}

// Print how the model acquired packet j: the trigger and the short-preamble peaks from the end of the short
// preamble, the kept LTS result, its edge and the LTS1 window from the first path's LTS1, and the first data window
// against the range that the packet's taps allow. Returns whether that window lies in the range.
bool ft_trace_model(const RxAgent& a, size_t j, const ModelPacket& model, double edge_fraction) {
  const double ratio = 1.0 + a.channel.sample_ppm * 1e-6;
  const double preamble_end = a.starts[j] + a.air.sp_length() / ratio;
  const double lts1 = a.starts[j] + a.packets[j].lts1_start / ratio;
  std::printf("rx%d packet %zu model: ", a.index, j);
  for (const ModelAttempt& attempt : model.attempts)
    if (attempt.trigger < lts1 + a.air.n)
      std::printf("trigger %+.1f %s at %+.1f (largest short-preamble rho^2 %.3f), ", attempt.trigger - preamble_end,
                  attempt.confirmed ? "without an LTS peak" : "not confirmed", attempt.ended - preamble_end,
                  attempt.sp_best_rho2);
  if (model.trigger < 0) {
    std::printf("no further trigger\n");
    return false;
  }
  std::printf("trigger %+.1f, coarse %+.0f Hz at the trigger and %+.0f Hz refreshed, largest short-preamble rho^2 "
              "%.3f, peaks (level)",
              model.trigger - preamble_end, model.detector_coarse * SampleRate, model.coarse * SampleRate,
              model.sp_best_rho2);
  for (size_t i = 0; i < model.sp_peaks.size(); ++i)
    std::printf(" %+.1f (%.0f)", model.sp_peaks[i] - preamble_end, model.sp_levels[i]);
  std::printf(" from the preamble end");
  if (!model.sp_refused.empty()) {
    std::printf(", crossings refused (p off the period, l level, c chain closed or detector flags, h LTS result held "
                "after the preamble, q quiet)");
    for (size_t i = 0; i < model.sp_refused.size() && i < 24; ++i)
      std::printf(" %+.1f%c", model.sp_refused[i].first - preamble_end, model.sp_refused[i].second);
    if (model.sp_refused.size() > 24) std::printf(" and %zu more", model.sp_refused.size() - 24);
  }
  std::printf("; ");
  if (!model.coarse_restarts.empty()) {
    std::printf("coarse sum restarted at");
    for (int peak : model.coarse_restarts) std::printf(" %+.1f", peak - preamble_end);
    std::printf("; ");
  }
  if (!model.coarse_aside.empty()) {
    std::printf("coarse segment set aside at");
    for (int peak : model.coarse_aside) std::printf(" %+.1f", peak - preamble_end);
    std::printf("; ");
  }
  if (!model.coarse_kept.empty()) {
    std::printf("coarse segment departed on clipped samples and added at");
    for (int peak : model.coarse_kept) std::printf(" %+.1f", peak - preamble_end);
    std::printf("; ");
  }
  if (model.chain_closed >= 0)
    std::printf("chain closed at %+.1f %s; ", model.chain_closed - preamble_end,
                model.chain_on_run ? "on the aperiodic run" : "at SEARCH_TIMEOUT");
  if (!model.lts_periodic.empty())
    std::printf("%zu LTS results above the threshold refused on periodic flags, from %+d to %+d; ",
                model.lts_periodic.size(), int(std::lround(model.lts_periodic.front() - lts1)),
                int(std::lround(model.lts_periodic.back() - lts1)));
  for (const std::pair<int, int>& replaced : model.lts_replaced)
    std::printf("kept LTS result %+.1f replaced by %+.1f; ", replaced.first - lts1, replaced.second - lts1);
  if (model.window_start < 0) {
    std::printf("no window\n");
    return false;
  }
  const std::vector<cplx>& taps = j < a.received.burst_taps.size() ? a.received.burst_taps[j] : a.received.taps;
  const WindowRange range = window_range(taps, edge_fraction, a.air.cp);
  const double symbol = a.starts[j] + double(a.packets[j].data_start + a.air.cp) / ratio;
  const double window = double(model.window_start + 2 * a.air.n + a.air.cp) - symbol;
  const bool inside = window >= range.earliest / ratio && window <= range.latest / ratio;
  std::printf("LTS result kept at %+.1f (rho^2 %.3f), edge %+.1f, LTS1 window %+.1f from the first path's LTS1, "
              "first data window %+.2f, allowed %+.2f to %+.2f (edge path %d of %zu taps)%s\n",
              model.lts_peak - lts1, model.lts_rho2, model.edge - lts1, model.window_start - lts1, window,
              range.earliest / ratio, range.latest / ratio, range.edge_path, taps.size(),
              inside ? "" : ", outside");
  return inside;
}

// Print the model's acquisition of every planned packet of the active receivers, over the samples fed so far
void ft_trace_all(const Bench& bench, const std::function<ModelConfig(const RxAgent&)>& config_of) {
  for (const RxAgent& a : bench.rx) {
    if (!a.active) continue;
    const ModelConfig config = config_of(a);
    for (size_t j = 0; j < a.starts.size(); ++j) {
      bool receives = false;
      ft_trace_model(a, j, ft_model_packet(a, j, a.fed, config, &receives), config.edge_fraction);
    }
  }
}

// With +model_only, print the model's acquisition of every planned packet of the stream as the front end passes it
// at its initial gain, and fail the run without running the block
bool ft_model_only(Bench& bench, const std::function<ModelConfig(const RxAgent&)>& config_of) {
  if (!has_plusarg("model_only")) return false;
  int placed = 0, planned = 0;
  for (RxAgent& a : bench.rx) {
    if (!a.active) continue;
    FrontEnd front_end;
    a.fed.clear();
    for (const cplx& value : a.received.samples) {
      const uint32_t word = front_end.sample(value);
      a.fed.push_back(cplx(int16_t(word & 0xFFFF), int16_t(word >> 16)));
    }
    const ModelConfig config = config_of(a);
    for (size_t j = 0; j < a.starts.size(); ++j) {
      bool receives = false;
      const ModelPacket model = ft_model_packet(a, j, a.fed, config, &receives);
      placed += ft_trace_model(a, j, model, config.edge_fraction) && receives;
      ++planned;
    }
  }
  std::printf("model only: %d of %d planned packets placed in the range that their taps allow\n", placed, planned);
  bench.fail("model only, the block was not run");
  return true;
}

// Set up one receiver like prepare(), with per-packet offsets and paths
// The model with the run's registers must receive every packet, searching from 200 samples before its start.
// Returns the number of planned packets that the model misses.
int ft_prepare(Bench& bench, int r, const RxPlan& plan, uint64_t seed, const FtRegisters& regs,
               const FtStream& stream, const std::function<void(ModelConfig&)>& adjust = {}) {
  RxAgent& a = bench.rx[r];
  a.active = true;
  a.air = make_air_interface(plan.n, plan.cp, plan.n / 4, seed * 7 + r, stream.lag);
  apply_plan(a, plan);
  a.lengths = plan.lengths;

  // Packets at their own offsets and through their own paths
  a.packets.clear();
  a.starts.clear();
  double at = plan.lead_in;
  std::vector<Burst> bursts;
  for (size_t j = 0; j < plan.lengths.size(); ++j) {
    a.packets.push_back(make_packet(a.air, plan.lengths[j], seed * 1000 + r * 100 + j));
    a.starts.push_back(at + (j < stream.shifts.size() ? stream.shifts[j] : 0.0));
    at += double(a.packets.back().wave.size()) + plan.gap;
  }
  for (size_t j = 0; j < a.packets.size(); ++j)
    bursts.push_back({&a.packets[j].wave, a.starts[j], j < stream.paths.size() ? &stream.paths[j] : nullptr});
  render_and_arm(bench, r, bursts, int(at) + 200, seed);
  std::printf("rx%d: N %d, CP %d, L %d, SP_TAPS %d, carrier %+.0f Hz, sampling %+.1f ppm, %.1f dB, %s, %zu packets "
              "of %d symbols, QUANT_SHIFT %d, %zu samples\n",
              r, plan.n, plan.cp, a.air.lag, a.air.sp_tap_count, plan.carrier_hz, a.channel.sample_ppm, plan.snr_db,
              !stream.paths.empty() ? "paths per packet"
              : plan.profile        ? "exponential profile"
                                    : "AWGN",
              plan.lengths.size(), plan.lengths.empty() ? 0 : plan.lengths[0], a.quant_shift,
              a.received.samples.size());
  if (plan.profile && stream.paths.empty())
    std::printf("rx%d: %zu-tap exponential profile, rms delay spread %.1f samples\n", r, a.received.taps.size(),
                plan.delay_spread);

  // Check the plan against the model at the front end's initial gain
  std::vector<cplx> samples;
  FrontEnd front_end;
  for (const cplx& value : a.received.samples) {
    const uint32_t word = front_end.sample(value);
    samples.push_back(cplx(int16_t(word & 0xFFFF), int16_t(word >> 16)));
  }
  int missed = 0;
  ModelConfig config = ft_model_config(a, regs);
  if (adjust) adjust(config);
  for (size_t j = 0; j < plan.lengths.size(); ++j) {
    bool receives = false;
    const ModelPacket model = ft_model_packet(a, j, samples, config, &receives);
    const double symbol_start = ft_arrival(a, j, a.packets[j].data_start + a.air.cp);
    if (!receives) {
      std::printf("rx%d packet %zu planned at sample %.2f: the model misses it\n", r, j, a.starts[j]);
      ++missed;
      continue;
    }
    std::printf("rx%d packet %zu planned at sample %.2f, model first data window %+.2f samples from the first path's "
                "symbol start, model SNR %.2f dB\n",
                r, j, a.starts[j], model.data_start - symbol_start, snr_db(model.tones, a.packets[j].data));
  }
  return missed;
}

// Run until every stream has ended and the output has been quiet
bool ft_run_to_end(Bench& bench) {
  return bench.run_until(
      [&] {
        for (const RxAgent& a : bench.rx)
          if (a.active &&
              (!a.input_done() || bench.cycle < std::max(a.input_end_cycle, a.last_beat_cycle) + 20000))
            return false;
        return true;
      },
      "the end of every stream");
}

// Match end records to sent packets, -1 for a sent packet without one
// An end record belongs to the last sent packet that starts before its first data window.
std::vector<int> ft_match(Bench& bench, int r) {
  RxAgent& a = bench.rx[r];
  std::vector<int> owner(a.starts.size(), -1);
  for (size_t k = 0; k < a.scoreboard.results.size(); ++k) {
    const Record& record = a.scoreboard.results[k].record;
    if (!record.end) continue;
    int j = int(a.starts.size()) - 1;
    while (j > 0 && a.starts[j] > ft_record_window(record)) --j;
    if (owner[j] >= 0) bench.fail("rx" + std::to_string(r) + " sent packet " + std::to_string(j) + " closed twice");
    owner[j] = int(k);
  }
  return owner;
}

// Comparison of one received packet with the model and the channel's timing
struct FtPacket {
  bool valid = false;
  ModelPacket model;
  double loss_db = 0.0;
  double rtl_window = 0.0;    // first data window against the first path's symbol start
  double model_window = 0.0;  // the same for the model
  double isi_free = 0.0;      // earliest start free of intersymbol interference, same reference
};

// Check closed packet k, sent as packet j, against the model searching from sample from and against the timing
// With strict set, the frequency must be within 0.02 fs/N of the true offset and the window in the ISI-free part of
// the cyclic prefix. Otherwise the frequency is checked against the model's and the timing is only printed.
FtPacket ft_check_packet(Bench& bench, int r, size_t k, size_t j, int from, const ModelConfig& config,
                         int last_delay, bool strict) {
  FtPacket out;
  RxAgent& a = bench.rx[r];
  const PacketResult& got = a.scoreboard.results.at(k);
  const std::string where = "rx" + std::to_string(r) + " packet " + std::to_string(j) + ": ";
  out.model = model_receive(a.fed, from, a.lengths[j], a.air, config);
  const ModelPacket& model = out.model;
  if (!model.found) {
    bench.fail(where + "model found no packet");
    return out;
  }
  out.valid = true;

  // SNR, frequency and noise against the model and the channel
  const double model_snr = snr_db(model.tones, a.packets[j].data);
  const double rtl_snr = snr_db(got.tones, a.packets[j].data);
  out.loss_db = model_snr - rtl_snr;
  const double truth = a.channel.carrier_hz / SampleRate;
  const double freq_error = (double(got.record.coarse) + double(got.record.fine)) / TurnScale - truth;
  const double model_error = model.coarse + model.fine - truth;
  const double noise_db = 10.0 * std::log10(std::max(1.0, double(got.record.noise)) / model.noise);

  // First data window against the first path
  const double symbol_start = ft_arrival(a, j, a.packets[j].data_start + a.air.cp);
  out.rtl_window = ft_record_window(got.record) - symbol_start;
  out.model_window = model.data_start - symbol_start;
  out.isi_free = -a.air.cp + last_delay;
  std::printf("rx%d packet %zu: SNR RTL %.2f dB, model %.2f dB (loss %+.2f dB), frequency error RTL %+.1f Hz, model "
              "%+.1f Hz, noise %+.2f dB from the model, first data window RTL %+.2f, model %+.2f samples from the "
              "first path's symbol start (ISI-free from %+.0f to 0)\n",
              r, j, rtl_snr, model_snr, out.loss_db, freq_error * SampleRate, model_error * SampleRate, noise_db,
              out.rtl_window, out.model_window, out.isi_free);
  if (out.loss_db > 0.5)
    bench.fail(where + "post-equalization SNR " + std::to_string(rtl_snr) +
               " dB is more than 0.5 dB below the model's " + std::to_string(model_snr) + " dB");
  if (std::abs(freq_error - (strict ? 0.0 : model_error)) > 0.02 / double(a.air.n))
    bench.fail(where + "frequency estimate off by " + std::to_string(freq_error * SampleRate) + " Hz, the model's by " +
               std::to_string(model_error * SampleRate) + " Hz");
  if (std::abs(noise_db) > 1.0) bench.fail(where + "noise variance " + std::to_string(noise_db) + " dB from the model");
  if (strict && (out.rtl_window < out.isi_free || out.rtl_window > 0.0))
    bench.fail(where + "first data window starts " + std::to_string(out.rtl_window) +
               " samples from the first path's symbol start, outside the ISI-free part of the cyclic prefix");
  return out;
}

// Check every closed packet of a receiver in order, each model search starting at the previous model packet's end
std::vector<FtPacket> ft_check_all(Bench& bench, int r, const ModelConfig& config,
                                   const std::vector<int>& last_delays, bool strict) {
  std::vector<FtPacket> out;
  int from = 0;
  const RxAgent& a = bench.rx[r];
  for (size_t j = 0; j < a.scoreboard.results.size(); ++j) {
    out.push_back(ft_check_packet(bench, r, j, j, from, config, last_delays.at(j), strict));
    if (!out.back().valid) break;
    from = out.back().model.end;
  }
  return out;
}

// Print the spread of RTL against model window starts, and the losses
void ft_window_spread(const std::string& label, const std::vector<FtPacket>& packets) {
  std::vector<int> differences;
  double worst_loss = -1e9, sum_loss = 0.0;
  for (const FtPacket& p : packets) {
    if (!p.valid) continue;
    differences.push_back(int(std::lround(p.rtl_window - p.model_window)));
    worst_loss = std::max(worst_loss, p.loss_db);
    sum_loss += p.loss_db;
  }
  if (differences.empty()) return;
  std::sort(differences.begin(), differences.end());
  std::printf("%s: %zu packets, RTL minus model window start (count):", label.c_str(), differences.size());
  for (size_t i = 0; i < differences.size();) {
    size_t k = i;
    while (k < differences.size() && differences[k] == differences[i]) ++k;
    std::printf(" %+d (%zu)", differences[i], k - i);
    i = k;
  }
  std::printf("; loss mean %+.2f dB, worst %+.2f dB\n", sum_loss / double(differences.size()), worst_loss);
}

// Allow at most one detection without a packet, closed as not confirmed, without an LTS peak or preempted
void ft_check_false_alarm(Bench& bench, int r) {
  const Scoreboard& sb = bench.rx[r].scoreboard;
  std::printf("rx%d: %d detections without a packet", r, sb.extra_records);
  for (int cause : sb.extra_causes) std::printf(", cause %d", cause);
  std::printf(sb.extra_records ? "\n" : " (the burst's detection took the packet)\n");
  if (sb.extra_records > 1)
    bench.fail("rx" + std::to_string(r) + " closed " + std::to_string(sb.extra_records) +
               " detections without a packet, at most 1 expected");
  for (int cause : sb.extra_causes)
    if (cause != MGO_CAUSE_NOT_CONFIRMED && cause != MGO_CAUSE_NO_LTS && cause != MGO_CAUSE_PREEMPTED)
      bench.fail("rx" + std::to_string(r) + " detection without a packet closed with cause " + std::to_string(cause));
}

// False detection on a periodic burst, then a real packet during acquisition, at one FFT size
int test_false_alarm_size(uint64_t seed, int n) {
  const std::string name = "false_alarm_" + std::to_string(n);
  Bench bench(seed);
  bench.watchdog = 1500000;
  const int gaps[NumRx] = {20, 60, 120, 200};
  const double carriers[NumRx] = {36600.0, -36600.0, 25000.0, -12000.0};
  for (int r = 0; r < NumRx; ++r) {
    prepare(bench, r,
            {.n = n, .cp = std::min(n / 4, 128), .smooth = r & 1, .carrier_hz = carriers[r], .ready_probability = 0.8,
             .stall_max = 8, .lengths = {4, 3}, .lead_in = 1500.0 + 13.7 * r},
            seed + uint64_t(r));
    RxAgent& a = bench.rx[r];
    const int length = a.air.lag + DetWindow + 2 * DetHold;
    add_interferer(a, a.starts[0] - gaps[r] - length, length, -70000.0, 6000.0, seed * 13 + r);
    std::printf("rx%d: burst ends %d samples before the packet\n", r, gaps[r]);
  }
  bench.reset(10);
  for (int i = 0; i < 16; ++i) bench.tick();
  if (bring_up(bench, {0, 1, 2, 3}) && run_traffic(bench)) {
    std::printf("[%10llu] all closing records received\n", (unsigned long long)bench.cycle);
    for (int r = 0; r < NumRx; ++r) {
      ft_check_false_alarm(bench, r);
      ft_check_all(bench, r, model_config(bench.rx[r]), {0, 0}, true);
    }
    check_counters(bench);
  }
  return finish(bench, name);
}

// First data window against the true timing, AWGN, short cyclic prefixes and fractional offsets
int test_window_position(uint64_t seed) {
  constexpr int Packets = 6;
  Bench bench(seed);
  bench.watchdog = 1500000;
  const int cps[NumRx] = {8, 16, 24, 40};
  const double carriers[NumRx] = {-36600.0, 30000.0, -8000.0, 36600.0};
  int missed = 0;
  for (int r = 0; r < NumRx; ++r) {
    FtStream stream;
    for (int j = 0; j < Packets; ++j) stream.shifts.push_back(0.173 * j + 0.061 * r);
    missed += ft_prepare(bench, r,
                         {.n = 128 << r, .cp = cps[r], .smooth = 1, .carrier_hz = carriers[r], .ready_probability = 0.8,
                          .stall_max = 8, .lengths = std::vector<int>(Packets, 2), .lead_in = 600.0, .gap = 311},
                         seed, FtRegisters(), stream);
  }
  if (missed) bench.fail("the model misses " + std::to_string(missed) + " planned packets");
  bench.reset(10);
  for (int i = 0; i < 16; ++i) bench.tick();
  if (bench.error.empty() && bring_up(bench, {0, 1, 2, 3}) && run_traffic(bench)) {
    std::printf("[%10llu] all closing records received\n", (unsigned long long)bench.cycle);
    for (int r = 0; r < NumRx; ++r) {
      const std::vector<FtPacket> packets =
          ft_check_all(bench, r, model_config(bench.rx[r]), std::vector<int>(Packets, 0), true);
      ft_window_spread("rx" + std::to_string(r) + " N " + std::to_string(128 << r), packets);
    }
    check_extra(bench);
    check_counters(bench);
  }
  return finish(bench, "window_position");
}

// Paths of a leading-edge channel: delay in samples and power in dB against the first path
struct FtPath {
  int delay;
  double db;
};

// Two and three paths with a later path up to 10 dB stronger than the first, at one FFT size
// With dispersive set, fine timing runs in the configuration for dispersive channels at the run's CP, and the first
// data windows are checked against the range that the taps allow instead of the ISI-free part of the CP.
int test_leading_edge(uint64_t seed, int n, bool dispersive = false) {
  const std::string name = std::string(dispersive ? "leading_edge_span_" : "leading_edge_") + std::to_string(n);
  const int cp = n == 128 ? 32 : 64;
  const FtDispersive fine = ft_dispersive_args(ft_dispersive(cp, n / 4, model_tap_count(std::min(64, n / 4))));
  auto config_of = [&](const RxAgent& a, const FtRegisters& regs) {
    ModelConfig config = ft_model_config(a, regs);
    if (dispersive) ft_dispersive_model(config, fine);
    return config;
  };
  Bench bench(seed);
  bench.watchdog = 1500000;
  const std::vector<std::vector<FtPath>> sets = {
      {{0, 0.0}, {3, 3.0}},  {{0, 0.0}, {6, 6.0}},  {{0, 0.0}, {9, 10.0}},  {{0, 0.0}, {14, 10.0}},
      {{0, 0.0}, {2, 10.0}}, {{0, 0.0}, {11, 6.0}}, {{0, 0.0}, {5, 8.0}},   {{0, 0.0}, {12, 3.0}},
      {{0, 0.0}, {4, 3.0}, {10, 10.0}},  {{0, 0.0}, {7, 10.0}, {12, 6.0}}, {{0, 0.0}, {2, 6.0}, {15, 10.0}},
      {{0, 0.0}, {5, -3.0}, {11, 10.0}}, {{0, 0.0}, {3, 10.0}, {6, 10.0}}, {{0, 0.0}, {8, 0.0}, {13, 10.0}},
      {{0, 0.0}, {1, 5.0}, {9, 8.0}},    {{0, 0.0}, {6, -6.0}, {14, 10.0}}};
  const int per_rx = int(sets.size()) / NumRx;
  const double carriers[NumRx] = {21000.0, -33000.0, 9000.0, -15000.0};
  FtRegisters regs;
  regs.edge_fraction = 51;  // 0.2, below the 0.32 of a first path 10 dB under the strongest
  std::vector<std::vector<int>> last_delays(NumRx);
  int missed = 0;
  for (int r = 0; r < NumRx; ++r) {
    // Paths of every packet with random phases, unit energy
    std::mt19937_64 rng(seed * 17 + r);
    std::uniform_real_distribution<double> phase(0.0, 1.0);
    FtStream stream;
    for (int j = 0; j < per_rx; ++j) {
      const std::vector<FtPath>& set = sets[r * per_rx + j];
      std::vector<cplx> taps(set.back().delay + 1, 0.0);
      double energy = 0.0;
      for (const FtPath& path : set) {
        taps[path.delay] = std::polar(std::pow(10.0, path.db / 20.0), 2.0 * M_PI * phase(rng));
        energy += std::norm(taps[path.delay]);
      }
      for (cplx& tap : taps) tap /= std::sqrt(energy);
      stream.paths.push_back(taps);
      stream.shifts.push_back(0.29 * j);
      last_delays[r].push_back(set.back().delay);
      std::printf("rx%d packet %d: paths", r, j);
      for (const FtPath& path : set) std::printf(" at %d samples %+.0f dB", path.delay, path.db);
      std::printf("\n");
    }
    missed += ft_prepare(bench, r,
                         {.n = n, .cp = cp, .smooth = 1, .carrier_hz = carriers[r], .ready_probability = 0.8,
                          .stall_max = 8, .lengths = std::vector<int>(per_rx, 3), .lead_in = 600.0 + 0.31 * r,
                          .drift = false},
                         seed, regs, stream, [&](ModelConfig& config) {
                           if (dispersive) ft_dispersive_model(config, fine);
                         });
  }
  if (ft_model_only(bench, [&](const RxAgent& a) { return config_of(a, regs); })) return finish(bench, name);
  if (missed) bench.fail("the model misses " + std::to_string(missed) + " planned packets");
  bench.reset(10);
  for (int i = 0; i < 16; ++i) bench.tick();
  if (bench.error.empty() && ft_bring_up(bench, {0, 1, 2, 3}, regs, dispersive ? &fine : nullptr) &&
      run_traffic(bench)) {
    std::printf("[%10llu] all closing records received\n", (unsigned long long)bench.cycle);
    std::vector<FtPacket> all;
    for (int r = 0; r < NumRx; ++r) {
      const std::vector<FtPacket> packets =
          ft_check_all(bench, r, config_of(bench.rx[r], regs), last_delays[r], !dispersive);
      all.insert(all.end(), packets.begin(), packets.end());
    }
    ft_window_spread(name, all);
    check_extra(bench);
    check_counters(bench);
  }
  return finish(bench, name);
}

// Fine frequency error at 10 dB in AWGN against the lower bound, 200 packets at one FFT size
int test_fine_freq(uint64_t seed, int n) {
  const std::string name = "fine_freq_" + std::to_string(n);
  constexpr int Packets = 50;
  constexpr double SnrDb = 10.0;
  Bench bench(seed);
  bench.watchdog = 4000000;
  bench.progress_step = 500000;
  const double carriers[NumRx] = {36600.0, -24400.0, 12200.0, -36600.0};
  int missed = 0;
  for (int r = 0; r < NumRx; ++r) {
    FtStream stream;
    for (int j = 0; j < Packets; ++j) stream.shifts.push_back(0.37 * j);
    missed += ft_prepare(bench, r,
                         {.n = n, .cp = n / 8, .carrier_hz = carriers[r], .snr_db = SnrDb, .ready_probability = 0.9,
                          .stall_max = 4, .decoder_delay = 20, .lengths = std::vector<int>(Packets, 1),
                          .lead_in = 500.0 + 17.3 * r, .gap = 300, .header_symbols = 1},
                         seed, FtRegisters(), stream);
    bench.rx[r].scoreboard.max_extra_records = Packets;
  }
  bench.reset(10);
  for (int i = 0; i < 16; ++i) bench.tick();
  if (!bring_up(bench, {0, 1, 2, 3}) || !ft_run_to_end(bench)) return finish(bench, name);

  // Errors in turns per sample against the true offset
  double coarse_sum = 0.0, fine_sum = 0.0, total_sum = 0.0, model_sum = 0.0;
  int count = 0, model_count = 0, closed = 0;
  for (int r = 0; r < NumRx; ++r) {
    RxAgent& a = bench.rx[r];
    const std::vector<int> owner = ft_match(bench, r);
    const ModelConfig config = model_config(a);
    const double truth = a.channel.carrier_hz / SampleRate;
    for (int j = 0; j < Packets; ++j) {
      if (owner[j] < 0) {
        std::printf("rx%d packet %d: not received\n", r, j);
        continue;
      }
      ++closed;
      const FtPacket checked =
          ft_check_packet(bench, r, owner[j], j, std::max(0, int(a.starts[j]) - 200), config, 0, true);
      if (!checked.valid) continue;
      const Record& record = a.scoreboard.results[owner[j]].record;
      const double coarse = double(record.coarse) / TurnScale;
      const double fine = double(record.fine) / TurnScale;
      coarse_sum += (coarse - truth) * (coarse - truth);
      fine_sum += (fine - (truth - coarse)) * (fine - (truth - coarse));
      total_sum += (coarse + fine - truth) * (coarse + fine - truth);
      ++count;
      const ModelPacket& model = checked.model;
      model_sum += (model.coarse + model.fine - truth) * (model.coarse + model.fine - truth);
      ++model_count;
    }
  }
  if (count > 0 && model_count > 0) {
    const double rho = std::pow(10.0, SnrDb / 10.0);
    const double bound = 1.0 / (4.0 * M_PI * M_PI * std::pow(double(n), 3) * rho);
    auto hz = [](double variance) { return std::sqrt(variance) * SampleRate; };
    std::printf("fine frequency at N = %d, %.0f dB: %d of %d packets received, %d compared; RMS error of coarse %.1f "
                "Hz, fine against true minus coarse %.2f Hz, coarse plus fine %.2f Hz, model %.2f Hz; lower bound "
                "%.2f Hz RMS, twice the bound %.2f Hz RMS; mean square error %.2f times the bound (fine), %.2f "
                "(total), %.2f (model)\n",
                n, SnrDb, closed, NumRx * Packets, count, hz(coarse_sum / count), hz(fine_sum / count),
                hz(total_sum / count), hz(model_sum / model_count), hz(bound), hz(2.0 * bound),
                fine_sum / count / bound, total_sum / count / bound, model_sum / model_count / bound);
    if (fine_sum / count > 2.0 * bound || total_sum / count > 2.0 * bound)
      bench.fail("fine frequency mean square error " + std::to_string(total_sum / count / bound) +
                 " times the lower bound, above twice the bound");
  }
  if (closed < NumRx * Packets)
    bench.fail(std::to_string(closed) + " of " + std::to_string(NumRx * Packets) + " packets received");
  if (missed) bench.fail("the model misses " + std::to_string(missed) + " planned packets");
  check_extra(bench);
  return finish(bench, name);
}

// Exponential multipath with an RMS delay spread of CP/4 at every FFT size
int test_multipath_spread(uint64_t seed, double snr_db) {
  const std::string name = "multipath_cp4_" + std::to_string(int(snr_db)) + "db";
  constexpr int Cp = 32;
  constexpr int Packets = 3;
  Bench bench(seed);
  bench.watchdog = 2500000;
  FtRegisters regs;
  if (snr_db < 3.0) regs.det_threshold = 0x2000;  // 0.125, below the metric of 0.25 of a clean preamble at 0 dB
  const double carriers[NumRx] = {-30000.0, 20000.0, 33000.0, -8000.0};
  int missed = 0;
  for (int r = 0; r < NumRx; ++r) {
    missed += ft_prepare(bench, r,
                         {.n = 128 << r, .cp = Cp, .smooth = 1, .carrier_hz = carriers[r], .snr_db = snr_db,
                          .ready_probability = 0.8, .stall_max = 6, .lengths = std::vector<int>(Packets, 4),
                          .lead_in = 512.6 + 23.1 * r, .profile = 2, .delay_spread = Cp / 4.0},
                         seed, regs, FtStream());
    bench.rx[r].scoreboard.max_extra_records = 2 * Packets;
  }
  if (ft_model_only(bench, [&](const RxAgent& a) { return ft_model_config(a, regs); })) return finish(bench, name);
  bench.reset(10);
  for (int i = 0; i < 16; ++i) bench.tick();
  if (!ft_bring_up(bench, {0, 1, 2, 3}, regs)) return finish(bench, name);
  if (!ft_run_to_end(bench)) {
    ft_trace_all(bench, [&](const RxAgent& a) { return ft_model_config(a, regs); });
    return finish(bench, name);
  }
  int lost = 0;
  for (int r = 0; r < NumRx; ++r) {
    RxAgent& a = bench.rx[r];
    const std::vector<int> owner = ft_match(bench, r);
    const ModelConfig config = ft_model_config(a, regs);
    const int last_delay = int(a.received.taps.size()) - 1;
    std::vector<FtPacket> packets;
    for (int j = 0; j < Packets; ++j) {
      const bool received = owner[j] >= 0;
      bool model_receives = false;
      ft_trace_model(a, size_t(j), ft_model_packet(a, size_t(j), a.fed, config, &model_receives),
                     config.edge_fraction);
      if (!received || !model_receives) {
        std::printf("rx%d packet %d: %s by the RTL, %s by the model\n", r, j, received ? "received" : "not received",
                    model_receives ? "received" : "not received");
        if (!received && model_receives) ++lost;
        continue;
      }
      packets.push_back(
          ft_check_packet(bench, r, owner[j], j, std::max(0, int(a.starts[j]) - 200), config, last_delay, false));
    }
    ft_window_spread("rx" + std::to_string(r) + " N " + std::to_string(a.air.n), packets);
  }
  // The false-alarm limit applies to the common detector threshold only
  for (const RxAgent& a : bench.rx) {
    std::printf("rx%d: %d detections without a packet\n", a.index, a.scoreboard.extra_records);
    if (regs.det_threshold == DetThreshold && a.scoreboard.extra_records > 1)
      bench.fail("rx" + std::to_string(a.index) + " closed " + std::to_string(a.scoreboard.extra_records) +
                 " detections without a packet");
  }
  std::printf("%d planned packets missed by the model, %d packets received by the model lost by the RTL\n", missed,
              lost);
  if (lost) bench.fail(std::to_string(lost) + " packets received by the model are lost by the RTL");
  return finish(bench, name);
}

// Short-preamble periods of 32 and 128 samples
int test_lag_range(uint64_t seed) {
  constexpr int Packets = 3;
  Bench bench(seed);
  bench.watchdog = 1500000;
  const int sizes[NumRx] = {256, 512, 1024, 1024};
  const int lags[NumRx] = {32, 128, 128, 32};
  const double carriers[NumRx] = {36600.0, 25000.0, -20000.0, -36600.0};
  FtRegisters regs;
  regs.sp_threshold = 0x4000;  // 0.25, eight times the noise level of 1/32 with 32 taps
  int missed = 0;
  for (int r = 0; r < NumRx; ++r) {
    FtStream stream;
    stream.lag = lags[r];
    for (int j = 0; j < Packets; ++j) stream.shifts.push_back(0.21 * j);
    missed += ft_prepare(bench, r,
                         {.n = sizes[r], .cp = sizes[r] / 8, .smooth = 1, .carrier_hz = carriers[r],
                          .ready_probability = 0.8, .stall_max = 8, .lengths = std::vector<int>(Packets, 3),
                          .lead_in = 640.0 + 0.4 * r},
                         seed, regs, stream);
  }
  if (missed) bench.fail("the model misses " + std::to_string(missed) + " planned packets");
  bench.reset(10);
  for (int i = 0; i < 16; ++i) bench.tick();
  if (bench.error.empty() && ft_bring_up(bench, {0, 1, 2, 3}, regs) && run_traffic(bench)) {
    std::printf("[%10llu] all closing records received\n", (unsigned long long)bench.cycle);
    for (int r = 0; r < NumRx; ++r) {
      const std::vector<FtPacket> packets =
          ft_check_all(bench, r, ft_model_config(bench.rx[r], regs), std::vector<int>(Packets, 0), true);
      ft_window_spread("rx" + std::to_string(r) + " L " + std::to_string(lags[r]), packets);
    }
    check_extra(bench);
    check_counters(bench);
  }
  return finish(bench, "lag_32_128");
}
