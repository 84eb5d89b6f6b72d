// Corner-case top-level runs

// Beats per closing record, as the scoreboard counts them
template <class T>
constexpr int record_beats() {
  if constexpr (requires { T::RecordBeats; })
    return T::RecordBeats;
  else
    return 5;
}
constexpr int RecordLength = record_beats<Scoreboard>();
constexpr int ScaleSamples = 16;  // samples after the trigger that fix the correlator scale

// Window start carried by a closing record, or -1 when records have no such beat
template <class R>
int64_t record_window(const R& record) {
  if constexpr (requires { record.window_start; })
    return int64_t(record.window_start);
  else
    return -1;
}
constexpr int DetLag = 64;

// Closing record as seen on the output, beat by beat
struct SeenRecord {
  std::vector<Beat> beats;
  int pkt = 0;
  bool end = false;
  int cause = -1;
  uint32_t tones = 0;
  uint32_t symbols = 0;
  int32_t coarse = 0;
  int32_t fine = 0;
  uint32_t power = 0;
  uint32_t noise = 0;
  uint32_t window = 0;         // input sample count of data window 0, when the record carries it
  uint64_t cycle = 0;          // first beat
  uint32_t tones_seen = 0;     // tone beats of the packet before the record
  uint32_t symbols_seen = 0;   // of them, symbols with their last tone
};

std::vector<SeenRecord> seen_records(const RxAgent& a) {
  std::vector<SeenRecord> records;
  SeenRecord current;
  uint32_t tones = 0, symbols = 0;
  for (const Beat& beat : a.output_log) {
    const Tuser user = Tuser::decode(beat.user);
    if (!user.end_record && !user.abort_record) {
      ++tones;
      if (user.last_tone) ++symbols;
      continue;
    }
    if (current.beats.empty()) {
      current.cycle = beat.cycle;
      current.pkt = user.pkt;
      current.end = user.end_record;
      current.tones_seen = tones;
      current.symbols_seen = symbols;
    }
    current.beats.push_back(beat);
    const uint32_t low = uint32_t(beat.data);
    switch (current.beats.size()) {
      case 1:
        current.tones = low;
        current.symbols = uint32_t(beat.data >> 32 & 0xFFFF);
        break;
      case 2:
        current.coarse = int32_t(low);
        current.cause = int(beat.data >> 32 & 0xF);
        break;
      case 3:
        current.fine = int32_t(low);
        break;
      case 4:
        current.power = low;
        break;
      case 5:
        current.noise = low;
        break;
      case 6:
        current.window = low;
        break;
      default:
        break;
    }
    if (beat.last || int(current.beats.size()) == RecordLength) {
      records.push_back(current);
      current = SeenRecord();
      tones = 0;
      symbols = 0;
    }
  }
  return records;
}

// What a closing record must carry
struct RecordExpect {
  int cause = 0;
  int n = 128;
  double carrier_hz = 0.0;  // true offset of the detected signal
  bool fine = false;        // the packet reached the fine-frequency result
  double model_noise = 0.0;
  double power_low = 0.0;   // range of 32-sample means before the decision, zero to skip
  double power_high = 0.0;
  int64_t window = 0;       // input sample count of data window 0 from the model, zero when not reached
};

constexpr int WindowTolerance = 1;

constexpr double HzPerWord = SampleRate / TurnScale;

// Check every beat of a closing record against its expectation
void check_record(Bench& bench, int r, const SeenRecord& rec, const RecordExpect& want, const std::string& label) {
  const std::string where = "rx" + std::to_string(r) + " " + label + ": ";
  std::printf("rx%d %s: record of packet %d at cycle %llu, cause %d (expected %d)\n", r, label.c_str(), rec.pkt,
              (unsigned long long)rec.cycle, rec.cause, want.cause);
  if (int(rec.beats.size()) != RecordLength) {
    bench.fail(where + std::to_string(rec.beats.size()) + " record beats");
    return;
  }
  for (int k = 0; k < RecordLength; ++k) {
    const Beat& beat = rec.beats[k];
    const Tuser user = Tuser::decode(beat.user);
    std::printf("  beat %d: tdata 0x%012llx tuser 0x%05x tlast %d\n", k, (unsigned long long)beat.data, beat.user,
                beat.last);
    const std::string at = where + "beat " + std::to_string(k) + " ";
    if (user.bin != k) bench.fail(at + "BIN " + std::to_string(user.bin));
    if (user.end_record != (want.cause == 0) || user.abort_record != (want.cause != 0))
      bench.fail(at + "END_RECORD " + std::to_string(user.end_record) + " ABORT_RECORD " +
                 std::to_string(user.abort_record));
    if (user.first_tone || user.last_tone || user.header || user.first_symbol) bench.fail(at + "tone flags set");
    if (user.pkt != rec.pkt) bench.fail(at + "PACKET changed within the record");
    if (beat.last != (k == RecordLength - 1)) bench.fail(at + "tlast " + std::to_string(beat.last));
    if (k == 1 && (beat.data >> 36) != 0) bench.fail(at + "bits 47:36 not zero");
    if (k >= 2 && (beat.data >> 32) != 0) bench.fail(at + "bits 47:32 not zero");
  }
  if (RecordLength >= 6) {
    std::printf("  window start %u, model %lld\n", rec.window, (long long)want.window);
    if (want.window == 0 ? rec.window != 0 : std::abs(int64_t(rec.window) - want.window) > WindowTolerance)
      bench.fail(where + "window start " + std::to_string(rec.window) + ", model " + std::to_string(want.window));
  }

  // Counts, cause and measurements
  const double coarse_hz = rec.coarse * HzPerWord, fine_hz = rec.fine * HzPerWord;
  const double fine_limit = 0.02 * SampleRate / want.n, coarse_limit = 0.5 * SampleRate / want.n;
  std::printf("  tones %u (%u output), symbols %u (%u output), coarse %+.1f Hz, fine %+.1f Hz, true %+.1f Hz, "
              "power %u in [%.0f, %.0f], noise %u (model %.0f)\n",
              rec.tones, rec.tones_seen, rec.symbols, rec.symbols_seen, coarse_hz, fine_hz, want.carrier_hz,
              rec.power, want.power_low, want.power_high, rec.noise, want.model_noise);
  if (rec.cause != want.cause)
    bench.fail(where + "cause " + std::to_string(rec.cause) + ", expected " + std::to_string(want.cause));
  if (rec.tones != rec.tones_seen || rec.symbols != rec.symbols_seen)
    bench.fail(where + "record counts " + std::to_string(rec.tones) + " tones and " + std::to_string(rec.symbols) +
               " symbols, " + std::to_string(rec.tones_seen) + " and " + std::to_string(rec.symbols_seen) +
               " were output");
  if (want.fine) {
    if (std::abs(coarse_hz + fine_hz - want.carrier_hz) > fine_limit)
      bench.fail(where + "coarse plus fine " + std::to_string(coarse_hz + fine_hz) + " Hz, more than " +
                 std::to_string(fine_limit) + " Hz from the true offset");
    if (rec.fine == 0) bench.fail(where + "fine frequency zero after training");
    if (std::abs(10.0 * std::log10(std::max(1.0, double(rec.noise)) / want.model_noise)) > 1.0)
      bench.fail(where + "noise " + std::to_string(rec.noise) + " more than 1 dB from the model's " +
                 std::to_string(want.model_noise));
  } else {
    if (std::abs(coarse_hz - want.carrier_hz) > coarse_limit)
      bench.fail(where + "coarse " + std::to_string(coarse_hz) + " Hz, more than fs/(2N) from the true offset");
    if (rec.fine != 0 || rec.noise != 0) bench.fail(where + "fine frequency or noise not zero before training");
  }
  if (want.power_high > 0.0 && (rec.power < 0.9 * want.power_low || rec.power > 1.1 * want.power_high))
    bench.fail(where + "power " + std::to_string(rec.power) + " outside every window mean before the decision");
  if (want.power_high == 0.0 && rec.power == 0) bench.fail(where + "power zero");
}

// Range of 32-sample means of the DC-removed input between two samples
void window_power_range(const std::vector<cplx>& fed, int from, int to, double& low, double& high) {
  std::vector<cplx> y(fed.size());
  cplx dc = 0.0;
  for (size_t i = 0; i < fed.size(); ++i) {
    y[i] = fed[i] - dc;
    dc += y[i] / double(1 << DetDcShift);
  }
  low = 1e300;
  high = 0.0;
  for (int first = std::max(0, from); first + 32 <= std::min(to, int(fed.size())); ++first) {
    double sum = 0.0;
    for (int i = first; i < first + 32; ++i) sum += std::norm(y[i]);
    low = std::min(low, sum / 32.0);
    high = std::max(high, sum / 32.0);
  }
  if (high == 0.0) low = 0.0;
}

// First sample at which the detector equations trigger, with the sums started at from
int first_trigger(const std::vector<cplx>& x, int from, int lag) {
  std::vector<cplx> r(x.size());
  cplx dc = 0.0;
  for (size_t i = 0; i < x.size(); ++i) {
    r[i] = x[i] - dc;
    dc += r[i] / double(1 << DetDcShift);
  }
  const double threshold = DetThreshold / 65536.0;
  cplx p = 0.0;
  double e = 0.0;
  int held = 0;
  for (int i = from + lag; i < int(r.size()); ++i) {
    p += r[i] * std::conj(r[i - lag]);
    e += (std::norm(r[i]) + std::norm(r[i - lag])) / 2.0;
    if (i - DetWindow >= from + lag) {
      p -= r[i - DetWindow] * std::conj(r[i - DetWindow - lag]);
      e -= (std::norm(r[i - DetWindow]) + std::norm(r[i - DetWindow - lag])) / 2.0;
    }
    if (i < from + lag + DetWindow) continue;
    held = std::norm(p) >= threshold * e * e ? held + 1 : 0;
    if (held >= DetHold) return i;
  }
  return -1;
}

// Samples as the front end at 0 dB delivers them
std::vector<cplx> front_end_samples(const std::vector<cplx>& received) {
  std::vector<cplx> samples;
  FrontEnd front_end;
  for (const cplx& value : received) {
    const uint32_t word = front_end.sample(value);
    samples.push_back(cplx(int16_t(word & 0xFFFF), int16_t(word >> 16)));
  }
  return samples;
}

// Short preamble with its own period, from random unit tones of a lag-point grid
void set_short_preamble(AirInterface& air, int lag, int periods, uint64_t seed) {
  std::mt19937_64 rng(seed);
  std::uniform_int_distribution<int> quarter(0, 3);
  air.lag = lag;
  air.periods = periods;
  std::vector<cplx> spectrum(lag, 0.0);
  for (int tone = -lag / 2 + 4; tone < lag / 2 - 3; ++tone)
    if (tone != 0) spectrum[tone_to_bin(tone, lag)] = unit_value(quarter(rng));
  air.sp_period = unit_rms_time(spectrum);
  air.sp_taps = quantize_taps(air.sp_period, air.sp_tap_count);
}

// Numerics of one packet against the model, over the packet and per symbol
struct PacketNumerics {
  bool found = false;
  ModelPacket model;
  double rtl_snr = 0.0;
  double model_snr = 0.0;
  double worst_symbol_loss = -99.0;
  int worst_symbol = -1;
};

// A negative margin reports the SNR without comparing it.
PacketNumerics check_packet_numerics(Bench& bench, int r, size_t j, const TxPacket& packet, int from,
                                     double carrier_hz, double margin_db, bool per_symbol,
                                     const std::vector<int>& excluded = {}, const ModelConfig* config = nullptr,
                                     int count_base = 0) {
  RxAgent& a = bench.rx[r];
  PacketNumerics result;
  const PacketResult& got = a.scoreboard.results.at(j);
  const std::string where = "rx" + std::to_string(r) + " packet " + std::to_string(j) + ": ";
  const int symbols = int(got.tones.size());
  result.model = model_receive(a.fed, from, symbols, a.air, config ? *config : model_config(a));
  const ModelPacket& model = result.model;
  if (!model.found) {
    bench.fail(where + "model found no packet");
    return result;
  }
  result.found = true;

  // Whole packet, without excluded symbols
  std::vector<std::vector<cplx>> rtl_kept, model_kept, sent_kept;
  for (int m = 0; m < symbols; ++m) {
    if (std::find(excluded.begin(), excluded.end(), m) != excluded.end()) continue;
    rtl_kept.push_back(got.tones[m]);
    model_kept.push_back(model.tones[m]);
    sent_kept.push_back(packet.data[m]);
  }
  result.rtl_snr = snr_db(rtl_kept, sent_kept);
  result.model_snr = snr_db(model_kept, sent_kept);
  const double rtl_freq = (double(got.record.coarse) + double(got.record.fine)) * HzPerWord;
  const double model_freq = (model.coarse + model.fine) * SampleRate;
  const double noise_db = 10.0 * std::log10(std::max(1.0, double(got.record.noise)) / model.noise);
  double rtl_rel = 0.0, model_rel = 0.0;
  for (size_t m = 0; m < got.reliability.size() && m < model.reliability.size(); ++m)
    for (size_t i = 0; i < got.reliability[m].size(); ++i) {
      rtl_rel += got.reliability[m][i] / 64.0;
      model_rel += std::min(model.reliability[m][i], 65535.0 / 64.0);
    }
  const double rel_db = 10.0 * std::log10(std::max(rtl_rel, 1e-9) / model_rel);
  std::printf("rx%d packet %zu: %d symbols, SNR RTL %.2f dB, model %.2f dB (loss %+.2f dB), frequency RTL %+.1f Hz, "
              "model %+.1f Hz, true %+.1f Hz, noise RTL %u, model %.0f, reliability %+.2f dB, power %u in [%.0f, "
              "%.0f]\n",
              r, j, symbols, result.rtl_snr, result.model_snr, result.model_snr - result.rtl_snr, rtl_freq,
              model_freq, carrier_hz, got.record.noise, model.noise, rel_db, got.record.power, model.power_low,
              model.power_high);
  if (margin_db >= 0.0 && result.rtl_snr < result.model_snr - margin_db)
    bench.fail(where + "SNR " + std::to_string(result.rtl_snr) + " dB, more than " + std::to_string(margin_db) +
               " dB below the model's " + std::to_string(result.model_snr) + " dB");
  if (std::abs(rtl_freq - carrier_hz) > 0.02 * SampleRate / a.air.n)
    bench.fail(where + "frequency estimate off by " + std::to_string(rtl_freq - carrier_hz) + " Hz");
  if (std::abs(noise_db) > 1.0) bench.fail(where + "noise variance " + std::to_string(noise_db) + " dB from the model");
  if (std::abs(rel_db) > 1.0) bench.fail(where + "mean reliability " + std::to_string(rel_db) + " dB from the model");
  if (got.record.power < 0.9 * model.power_low || got.record.power > 1.1 * model.power_high)
    bench.fail(where + "power " + std::to_string(got.record.power) + " outside every window mean before the decision");

  // Data window 0 in input samples since the count restarted
  const int64_t window = record_window(got.record);
  if (window >= 0) {
    const int64_t expect = model.window_start + 2 * a.air.n + a.air.cp - count_base;
    std::printf("rx%d packet %zu: window start %lld, model %lld\n", r, j, (long long)window, (long long)expect);
    if (std::abs(window - expect) > WindowTolerance)
      bench.fail(where + "window start " + std::to_string(window) + ", model " + std::to_string(expect));
  }

  // Every symbol on its own
  if (per_symbol) {
    for (int m = 0; m < symbols; ++m) {
      if (std::find(excluded.begin(), excluded.end(), m) != excluded.end()) continue;
      const double rtl = snr_db({got.tones[m]}, {packet.data[m]});
      const double ref = snr_db({model.tones[m]}, {packet.data[m]});
      if (ref - rtl > result.worst_symbol_loss) {
        result.worst_symbol_loss = ref - rtl;
        result.worst_symbol = m;
      }
      if (rtl < ref - margin_db)
        bench.fail(where + "symbol " + std::to_string(m) + " SNR " + std::to_string(rtl) + " dB, more than " +
                   std::to_string(margin_db) + " dB below the model's " + std::to_string(ref) + " dB");
    }
    std::printf("rx%d packet %zu: worst symbol %d, loss %+.2f dB against the model\n", r, j, result.worst_symbol,
                result.worst_symbol_loss);
  }
  return result;
}

// Timed stimulus steps and status polls, run once per cycle
struct Action {
  std::string what;
  std::function<bool()> when;
  std::function<void()> act;
  bool done = false;
};

struct StatusWatch {
  int r = 0;
  std::function<bool(uint32_t status)> on_read;  // true when the watch is over
  bool active = true;
  bool pending = false;
};

// Measurement registers and interrupt status after every closing record
struct RecordWatch {
  size_t scanned[NumRx] = {};
  int records[NumRx] = {};
  int checked = 0;
  int skipped = 0;
};

struct Corner {
  Bench& bench;
  std::vector<Action> actions;
  std::vector<std::shared_ptr<StatusWatch>> watches;
  RecordWatch record_watch;
  bool watch_records = true;
  uint32_t stale_events[NumRx] = {};

  explicit Corner(Bench& b) : bench(b) {}

  void at(const std::string& what, std::function<bool()> when, std::function<void()> act) {
    actions.push_back({what, std::move(when), std::move(act)});
  }

  std::shared_ptr<StatusWatch> watch(int r, std::function<bool(uint32_t)> on_read) {
    auto w = std::make_shared<StatusWatch>();
    w->r = r;
    w->on_read = std::move(on_read);
    watches.push_back(w);
    return w;
  }

  void poll() {
    for (Action& action : actions) {
      if (!action.done && action.when()) {
        action.done = true;
        std::printf("[%10llu] %s\n", (unsigned long long)bench.cycle, action.what.c_str());
        action.act();
      }
    }
    for (auto& w : watches) {
      if (!w->active || w->pending || !bench.apb_idle()) continue;
      w->pending = true;
      bench.read(w->r, MGO_STATUS, [w](uint32_t value) {
        w->pending = false;
        if (w->on_read(value)) w->active = false;
      });
    }
    if (watch_records) poll_records();
  }

  void poll_records() {
    for (int r = 0; r < NumRx; ++r) {
      RxAgent& a = bench.rx[r];
      size_t& scanned = record_watch.scanned[r];
      while (scanned < a.output_log.size()) {
        const Beat& beat = a.output_log[scanned++];
        if (!(beat.user >> 14 & 3) || !beat.last) continue;
        const int index = record_watch.records[r]++;
        queue_record_reads(r, index);
      }
    }
  }

  // Record events of IRQ_STATUS that a record sets, apart from PACKET_END
  static uint32_t record_events(const SeenRecord& rec) {
    if (rec.end) return 0;
    uint32_t bits = MGO_IRQ_PACKET_ABORT_MASK;
    if (rec.cause == MGO_CAUSE_HEADER_ERROR) bits |= MGO_IRQ_HEADER_ERROR_MASK;
    if (rec.cause == MGO_CAUSE_OVERRUN) bits |= MGO_IRQ_OVERRUN_MASK;
    return bits;
  }

  // Read the measurement registers and interrupt status for the record just seen
  // A record that is followed by a newer one before the reads end is skipped, and its events are cleared with the
  // next checked record's.
  void queue_record_reads(int r, int index) {
    auto values = std::make_shared<std::vector<uint32_t>>();
    const uint32_t offsets[] = {MGO_MEAS_COARSE, MGO_MEAS_FINE, MGO_MEAS_POWER,
                                MGO_MEAS_NOISE,  MGO_MEAS_CLOSE, MGO_MEAS_TONES};
    for (uint32_t offset : offsets) bench.read(r, offset, [values](uint32_t value) { values->push_back(value); });
    bench.read(r, MGO_IRQ_STATUS, [this, r, index, values](uint32_t irq) {
      RxAgent& a = bench.rx[r];
      const std::vector<SeenRecord> records = seen_records(a);
      const SeenRecord& rec = records.at(index);
      if (record_watch.records[r] != index + 1) {
        ++record_watch.skipped;
        stale_events[r] |= record_events(rec);
        return;
      }
      const std::vector<uint32_t>& v = *values;
      const uint32_t close = uint32_t(rec.cause) | uint32_t(rec.pkt) << 4 | rec.symbols << 16;
      const uint32_t expect[] = {uint32_t(rec.coarse), uint32_t(rec.fine), rec.power, rec.noise, close, rec.tones};
      const char* names[] = {"MEAS_COARSE", "MEAS_FINE", "MEAS_POWER", "MEAS_NOISE", "MEAS_CLOSE", "MEAS_TONES"};
      for (int k = 0; k < 6; ++k)
        if (v[k] != expect[k]) {
          char text[160];
          std::snprintf(text, sizeof text, "rx%d record %d: %s 0x%08x, record carries 0x%08x", r, index, names[k],
                        v[k], expect[k]);
          bench.fail(text);
        }

      // Own events set, others clear unless left by a skipped record
      const uint32_t own = record_events(rec) | (rec.end ? MGO_IRQ_PACKET_END_MASK : 0);
      const uint32_t others = (MGO_IRQ_PACKET_ABORT_MASK | MGO_IRQ_HEADER_ERROR_MASK | MGO_IRQ_OVERRUN_MASK) &
                              ~own & ~stale_events[r];
      if ((irq & own) != own || (irq & others) != 0) {
        char text[160];
        std::snprintf(text, sizeof text, "rx%d record %d (cause %d): IRQ_STATUS 0x%02x", r, index, rec.cause, irq);
        bench.fail(text);
      }
      if (bool(get_bits(bench.top->irq, r, 1)) != ((irq & MGO_IRQ_ALL_MASK) != 0))
        bench.fail("rx" + std::to_string(r) + " irq does not follow IRQ_STATUS & IRQ_MASK");
      ++record_watch.checked;

      // Clear the record events next, before any other queued access
      ApbOp clear;
      clear.write = true;
      clear.addr = uint32_t(r) * MGO_RX_STRIDE + MGO_IRQ_STATUS;
      clear.data = record_events(rec) | stale_events[r];
      stale_events[r] = 0;
      if (clear.data) bench.apb_queue.push_front(clear);
    });
  }

  bool run(const std::function<bool()>& done, const char* what) {
    return bench.run_until(
        [&] {
          poll();
          return done();
        },
        what);
  }

  // Every closing record of every active receiver, with actions and watches served
  bool traffic(uint64_t silence = 100000) {
    return run(
        [&] {
          bool all = true;
          for (const RxAgent& a : bench.rx) {
            if (!a.active || (a.input_done() && a.scoreboard.done())) continue;
            all = false;
            if (a.input_done() && bench.cycle > std::max(a.input_end_cycle, a.last_beat_cycle) + silence) {
              bench.fail("rx" + std::to_string(a.index) + " output silent for " + std::to_string(silence) +
                         " cycles after the input ended, " + std::to_string(a.scoreboard.results.size()) + " of " +
                         std::to_string(a.scoreboard.expected.size()) + " packets closed");
              return true;
            }
          }
          return all && apb_settled();
        },
        "every closing record");
  }

  bool apb_settled() {
    if (!bench.apb_idle()) return false;
    for (auto& w : watches)
      if (w->active) return false;
    return true;
  }
};

// Counters and interrupts against every record on the output since a beat index per receiver
void check_record_counters(Bench& bench, const std::vector<size_t>& from = std::vector<size_t>(NumRx, 0)) {
  std::vector<uint32_t> ends(NumRx), aborts(NumRx), status(NumRx), cleared(NumRx);
  for (int r = 0; r < NumRx; ++r) {
    if (!bench.rx[r].active) continue;
    bench.read(r, MGO_COUNT_PKT, [&ends, r](uint32_t value) { ends[r] = value; });
    bench.read(r, MGO_COUNT_ABORT, [&aborts, r](uint32_t value) { aborts[r] = value; });
    bench.read(r, MGO_IRQ_STATUS, [&status, r](uint32_t value) { status[r] = value; });
    bench.write(r, MGO_IRQ_STATUS, MGO_IRQ_ALL_MASK);
    bench.read(r, MGO_IRQ_STATUS, [&cleared, r](uint32_t value) { cleared[r] = value; });
  }
  if (!bench.run_until([&] { return bench.apb_idle(); }, "counter reads")) return;
  for (int r = 0; r < NumRx; ++r) {
    const RxAgent& a = bench.rx[r];
    if (!a.active) continue;
    uint32_t end_records = 0, abort_records = 0;
    for (size_t i = from[r]; i < a.output_log.size(); ++i) {
      const Beat& beat = a.output_log[i];
      if (!beat.last) continue;
      if (beat.user >> 14 & 1) ++end_records;
      if (beat.user >> 15 & 1) ++abort_records;
    }
    const bool irq = get_bits(bench.top->irq, r, 1);
    std::printf("rx%d: COUNT_PKT %u and COUNT_ABORT %u against %u end and %u abort records, IRQ_STATUS 0x%02x, after "
                "clearing 0x%02x, irq %d\n",
                r, ends[r], aborts[r], end_records, abort_records, status[r], cleared[r], irq);
    const std::string where = "rx" + std::to_string(r) + " ";
    if (ends[r] != end_records || aborts[r] != abort_records) bench.fail(where + "record counters differ");
    if (end_records && !(status[r] & MGO_IRQ_PACKET_END_MASK)) bench.fail(where + "IRQ_STATUS.PACKET_END not set");
    if (cleared[r] != 0 || irq) bench.fail(where + "interrupt still pending after clearing IRQ_STATUS");
  }
}

// How the decoder answers a packet's header
struct Answer {
  enum Kind { Own, Length, Error, None, Foreign } kind = Own;
  int length = 0;
};

// One detection planned on a receiver's stream
struct Event {
  enum Kind { Packet, Truncated, Burst } kind = Packet;
  int length = 6;            // data symbols of the packet
  int cut = 0;               // samples sent of a truncated packet, or the length of a burst
  int skip = 0;              // samples of a packet's short preamble left out at its start
  double gap = 600.0;        // samples after the end of the previous event
  double carrier_hz = NAN;   // the receiver's offset when not a number
  int cause = 0;             // expected closing cause
  Answer answer;
  bool trained = true;       // reaches the fine frequency before it closes
  double start = 0.0;
  int trigger = -1;          // detector estimate on the planned samples
  int sp_end = 0;            // first sample after the short preamble
  TxPacket packet;
  std::vector<cplx> wave;

  double offset(const RxAgent& a) const { return std::isnan(carrier_hz) ? a.channel.carrier_hz : carrier_hz; }
};

// Periodic burst on the tones that the short preamble leaves empty, unit rms
std::vector<cplx> edge_burst(int lag, int length, uint64_t seed) {
  std::mt19937_64 rng(seed);
  std::vector<cplx> spectrum(lag, 0.0);
  for (int tone = -lag / 2; tone < -lag / 2 + 3; ++tone)
    spectrum[tone_to_bin(tone, lag)] = std::polar(1.0, 2.0 * M_PI * double(rng() % 360) / 360.0);
  const std::vector<cplx> period = unit_rms_time(spectrum);
  std::vector<cplx> wave(length);
  for (int i = 0; i < length; ++i) wave[i] = period[i % lag];
  return wave;
}

// Build the air interface, events and received stream of one receiver
void prepare_events(Bench& bench, int r, const RxPlan& plan, std::vector<Event>& events, uint64_t seed,
                    int lag = 64, int periods = 16) {
  RxAgent& a = bench.rx[r];
  a.active = true;
  a.air = make_air_interface(plan.n, plan.cp, plan.n / 4, seed * 7 + r);
  if (lag != a.air.lag) set_short_preamble(a.air, lag, periods, seed * 11 + r);
  apply_plan(a, plan);
  a.packets.clear();
  a.lengths.clear();
  a.starts.clear();

  // Place the events one after the other
  std::vector<Burst> base;
  double end = plan.lead_in;
  for (size_t j = 0; j < events.size(); ++j) {
    Event& e = events[j];
    e.start = j == 0 ? plan.lead_in : end + e.gap;
    e.packet = make_packet(a.air, std::max(e.length, 1), seed * 1000 + r * 100 + j);
    if (e.kind == Event::Packet) e.wave.assign(e.packet.wave.begin() + e.skip, e.packet.wave.end());
    if (e.kind == Event::Truncated) e.wave.assign(e.packet.wave.begin(), e.packet.wave.begin() + e.cut);
    if (e.kind == Event::Burst) e.wave = edge_burst(a.air.lag, e.cut, seed * 13 + r * 5 + j);
    e.sp_end = int(std::ceil(e.start)) + a.air.sp_length();
    end = e.start + double(e.skip + e.wave.size());
    if (std::isnan(e.carrier_hz)) base.push_back({&e.wave, e.start + e.skip});
    a.packets.push_back(e.packet);
    a.lengths.push_back(e.kind == Event::Packet ? e.length : 0);
    a.starts.push_back(e.start);
  }
  const int length = int(end) + plan.gap + 200;
  a.received = render_stream(base, length, a.channel, seed * 31 + r);

  // Events with an offset of their own carry no noise of their own
  for (size_t j = 0; j < events.size(); ++j) {
    const Event& e = events[j];
    if (std::isnan(e.carrier_hz)) continue;
    ChannelConfig config = a.channel;
    config.snr_db = 300.0;
    config.carrier_hz = e.carrier_hz;
    config.sample_ppm = plan.drift ? e.carrier_hz / 915.0e6 * 1.0e6 : 0.0;
    const Received extra = render_stream({{&e.wave, e.start + e.skip}}, length, config, seed * 37 + r * 7 + j);
    for (int n = 0; n < length; ++n) a.received.samples[n] += extra.samples[n];
  }
  const double noise_per_part = std::sqrt(a.received.noise_variance / 2.0);
  a.quant_shift = std::clamp(int(std::floor(std::log2(noise_per_part))), 0, 15);

  // Scoreboard and header decoder
  Scoreboard& sb = a.scoreboard;
  sb.air = &a.air;
  sb.header_symbols = a.header_symbols;
  sb.expected.clear();
  for (const Event& e : events)
    sb.expected.push_back({e.kind == Event::Packet ? e.length : (e.trained ? a.header_symbols : 0), e.cause});
  sb.on_header_done = [&bench, &a, list = &events](int pkt) {
    const size_t index = a.scoreboard.results.size();
    if (index >= list->size()) return;
    const Event& e = (*list)[index];
    const uint64_t at = bench.cycle + uint64_t(a.decoder_delay);
    if (e.answer.kind == Answer::Own) a.replies.push_back({at, pkt, e.length, true});
    if (e.answer.kind == Answer::Length) a.replies.push_back({at, pkt, e.answer.length, true});
    if (e.answer.kind == Answer::Error) a.replies.push_back({at, pkt, e.length, false});
    if (e.answer.kind == Answer::Foreign) a.replies.push_back({at, (pkt + 1) & 3, e.length, true});
  };

  std::printf("rx%d: N %d, CP %d, L %d, %zu data tones, %zu pilots, carrier %+.0f Hz, sampling %+.1f ppm, level %.0f "
              "LSB rms, %.1f dB%s, loop gains %d, QUANT_SHIFT %d, %zu samples\n",
              r, plan.n, plan.cp, a.air.lag, a.air.data_bins.size(), a.air.pilot_bins.size(), plan.carrier_hz,
              a.channel.sample_ppm, plan.amplitude, plan.snr_db, plan.agc ? " with AGC" : "", plan.loop_gain,
              a.quant_shift, a.received.samples.size());

  // Detector estimate of every trigger, and the model's view of every full packet
  const std::vector<cplx> planned = front_end_samples(a.received.samples);
  static const char* kinds[] = {"packet", "truncated packet", "periodic burst"};
  for (size_t j = 0; j < events.size(); ++j) {
    Event& e = events[j];
    e.trigger = first_trigger(planned, std::max(0, int(e.start) + e.skip - 150), a.air.lag);
    std::printf("rx%d event %zu: %s of %zu samples at %.2f, %+.0f Hz, trigger near %d, expected cause %d", r, j,
                kinds[e.kind], e.wave.size(), e.start, e.offset(a), e.trigger, e.cause);
    if (e.kind == Event::Packet) {
      const ModelPacket model =
          model_receive(planned, std::max(0, int(e.start) + e.skip - 150), e.length, a.air, model_config(a));
      if (!model.found) {
        std::printf("\n");
        bench.fail("rx" + std::to_string(r) + " event " + std::to_string(j) + ": the model finds no packet");
        return;
      }
      const double offset = model.window_start - (e.start + e.packet.lts1_start);
      std::printf(", model window %+.2f from LTS1, model SNR %.2f dB\n", offset, snr_db(model.tones, e.packet.data));
      if (std::abs(offset) > plan.cp)
        bench.fail("rx" + std::to_string(r) + " event " + std::to_string(j) +
                   ": the model places the planned packet's window outside the cyclic prefix");
      continue;
    }
    std::printf("\n");
  }
}

// Offsets at the edge of the coarse range and just inside its wrap, with the longest period
int test_coarse_edge(uint64_t seed) {
  Bench bench(seed);
  bench.watchdog = 2000000;
  constexpr int Lag = 128, Periods = 8;
  const double wrap = SampleRate / (2.0 * Lag);
  const double offsets[NumRx] = {36600.0, -36600.0, 0.97 * wrap, -0.97 * wrap};
  const RxPlan plans[NumRx] = {
      {.n = 1024, .cp = 128, .smooth = 1, .carrier_hz = offsets[0], .ready_probability = 0.8, .stall_max = 8,
       .lead_in = 700.3, .loop_gain = 64},
      {.n = 512, .cp = 64, .smooth = 2, .carrier_hz = offsets[1], .ready_probability = 0.7, .stall_max = 6,
       .lead_in = 650.8, .loop_gain = 64},
      {.n = 256, .cp = 64, .smooth = 1, .carrier_hz = offsets[2], .ready_probability = 0.9, .stall_max = 4,
       .lead_in = 611.6},
      {.n = 1024, .cp = 256, .carrier_hz = offsets[3], .ready_probability = 0.8, .stall_max = 12, .lead_in = 580.1,
       .loop_gain = 64},
  };
  std::vector<Event> events[NumRx];
  std::printf("short preamble of %d periods of L = %d, coarse range +-%.1f Hz\n", Periods, Lag, wrap);
  for (int r = 0; r < NumRx; ++r) {
    events[r] = {{.length = 8}, {.length = 6}, {.length = 7}};
    prepare_events(bench, r, plans[r], events[r], seed, Lag, Periods);
  }
  bench.reset(10);
  for (int i = 0; i < 16; ++i) bench.tick();
  Corner corner(bench);
  if (bring_up(bench, {0, 1, 2, 3}) && corner.traffic()) {
    std::printf("[%10llu] all closing records received\n", (unsigned long long)bench.cycle);
    for (int r = 0; r < NumRx; ++r) {
      RxAgent& a = bench.rx[r];
      for (size_t j = 0; j < events[r].size() && j < a.scoreboard.results.size(); ++j) {
        const Event& e = events[r][j];
        const Record& rec = a.scoreboard.results[j].record;
        const double coarse_error = rec.coarse * HzPerWord - e.offset(a);
        std::printf("rx%d packet %zu: coarse %+.1f Hz, error %+.1f Hz against fs/(2N) = %.1f Hz\n", r, j,
                    rec.coarse * HzPerWord, coarse_error, SampleRate / (2.0 * a.air.n));
        if (std::abs(coarse_error) > SampleRate / (2.0 * a.air.n))
          bench.fail("rx" + std::to_string(r) + " packet " + std::to_string(j) + ": coarse error " +
                     std::to_string(coarse_error) + " Hz beyond fs/(2N)");
        check_packet_numerics(bench, r, j, e.packet, std::max(0, int(e.start) - 150), e.offset(a), 0.5, false);
      }
    }
    check_extra(bench);
    check_record_counters(bench);
    std::printf("measurement registers and interrupt status checked after %d records\n", corner.record_watch.checked);
  }
  return finish(bench, "coarse_edge");
}

// Prepare ordinary packets of the listed lengths on one receiver
void prepare_packets(Bench& bench, int r, const RxPlan& plan, std::vector<Event>& events, uint64_t seed) {
  events.clear();
  for (int length : plan.lengths) events.push_back({.length = length, .gap = double(plan.gap)});
  prepare_events(bench, r, plan, events, seed);
}

// Check every end record of the listed receivers against the model
void check_events(Bench& bench, int r, const std::vector<Event>& events, bool per_symbol = false) {
  RxAgent& a = bench.rx[r];
  for (size_t j = 0; j < events.size() && j < a.scoreboard.results.size() && bench.error.empty(); ++j) {
    const Event& e = events[j];
    if (e.cause != MGO_CAUSE_END) continue;
    check_packet_numerics(bench, r, j, e.packet, std::max(0, int(e.start) + e.skip - 150), e.offset(a), 0.5,
                          per_symbol);
  }
}

// New detection aborted while the previous packet still drains at 1,024 points
int test_abort_while_older_finishes(uint64_t seed) {
  Bench bench(seed);
  bench.watchdog = 1000000;
  const RxPlan others[3] = {
      {.n = 128, .cp = 32, .carrier_hz = -21000.0, .ready_probability = 0.7, .stall_max = 8,
       .lengths = {8, 8, 8, 8}, .lead_in = 610.2},
      {.n = 256, .cp = 64, .smooth = 1, .carrier_hz = 14000.0, .ready_probability = 0.8, .stall_max = 6,
       .lengths = {8, 8, 8}, .lead_in = 655.9},
      {.n = 512, .cp = 64, .smooth = 2, .carrier_hz = -33000.0, .ready_probability = 0.6, .stall_max = 6,
       .lengths = {8, 8}, .lead_in = 690.4, .loop_gain = 64},
  };
  std::vector<Event> events[3];
  for (int r = 0; r < 3; ++r) prepare_packets(bench, r, others[r], events[r], seed);
  prepare(bench, 3,
          {.n = 1024, .cp = 256, .smooth = 1, .carrier_hz = 20000.0, .decoder_delay = 20, .lengths = {6},
           .lead_in = 700.0, .gap = 3000, .drift = false},
          seed);
  RxAgent& a = bench.rx[3];

  // Keep the burst on through the confirmation periods, and end it before a cleared detector could trigger again
  const int burst_length = DetLag + DetWindow + DetHold + ConfirmPeriods * DetLag + 48;
  const double packet_end = a.starts[0] + double(a.packets[0].wave.size());
  const double burst_start = packet_end + 16.0;
  add_interferer(a, burst_start, burst_length, -70000.0, 2000.0, seed * 13, true);
  a.scoreboard.expected.push_back({0, MGO_CAUSE_NOT_CONFIRMED});
  const std::vector<cplx> planned = front_end_samples(a.received.samples);
  const int trigger = first_trigger(planned, int(packet_end), a.air.lag);
  std::printf("rx3: burst from sample %.0f to %.0f, detector trigger near %d\n", burst_start,
              burst_start + burst_length, trigger);
  bench.reset(10);
  for (int i = 0; i < 16; ++i) bench.tick();
  Corner corner(bench);
  if (!bring_up(bench, {0, 1, 2, 3})) return finish(bench, "abort_while_older_finishes");

  // Stall the output from the burst on, and watch the state
  if (!corner.run([&] { return double(a.next_sample) >= burst_start; }, "periodic burst"))
    return finish(bench, "abort_while_older_finishes");
  a.stall_left = 6000;
  std::printf("[%10llu] periodic burst starts, rx3 output held for 6000 cycles with %d symbols out\n",
              (unsigned long long)bench.cycle, a.scoreboard.open_symbols());
  uint64_t acquire = 0, relisten = 0;
  size_t relisten_sample = 0;
  uint32_t last_state = MGO_STATE_TRACK;
  corner.watch(3, [&](uint32_t value) {
    const uint32_t state = value & MGO_STATUS_STATE_MASK;
    if (state != last_state)
      std::printf("[%10llu] rx3 STATUS.STATE %u after %zu samples\n", (unsigned long long)bench.cycle, state,
                  a.accept_cycle.size());
    last_state = state;
    if (state == MGO_STATE_ACQUIRE && !acquire) acquire = bench.cycle;
    if (state == MGO_STATE_LISTEN && acquire && !relisten) {
      relisten = bench.cycle;
      relisten_sample = a.accept_cycle.size();
    }
    return relisten != 0;
  });
  if (corner.traffic()) {
    const PacketResult& older = a.scoreboard.results.at(0);
    const std::vector<SeenRecord> records = seen_records(a);
    std::printf("rx3: ACQUIRE seen at cycle %llu, LISTEN again at %llu (sample %zu), older packet's last tone at "
                "%llu, its end record at %llu, abort record at %llu\n",
                (unsigned long long)acquire, (unsigned long long)relisten, relisten_sample,
                (unsigned long long)older.symbol_end_cycle.back(), (unsigned long long)records.at(0).cycle,
                (unsigned long long)records.at(1).cycle);
    if (!acquire || !relisten) bench.fail("rx3 new detection never seen in ACQUIRE and back in LISTEN");
    else if (older.symbol_end_cycle.back() <= relisten)
      bench.fail("older packet finished before the new detection was aborted, case not reached");
    if (records.size() != 2 || !records[0].end || records[1].end || records[1].cycle <= records[0].cycle)
      bench.fail("rx3 expected the end record, then one abort record");

    // The abort comes CONFIRM_PERIODS periods after the scale samples that follow the trigger
    const int closed = int(relisten_sample) - trigger;
    const int limit = ScaleSamples + ConfirmPeriods * a.air.lag;
    std::printf("rx3: detection closed %d samples after the trigger estimate, %d scale samples and CONFIRM_PERIODS "
                "periods %d\n",
                closed, ScaleSamples, limit);
    if (closed < limit - 24 || closed > limit + 40)
      bench.fail("rx3 NOT_CONFIRMED " + std::to_string(closed) + " samples after the trigger estimate");
    RecordExpect want{.cause = MGO_CAUSE_NOT_CONFIRMED, .n = 1024, .carrier_hz = -70000.0};
    window_power_range(a.fed, trigger, int(relisten_sample), want.power_low, want.power_high);
    if (records.size() == 2) check_record(bench, 3, records[1], want, "burst detection");
    if (!model_skips_burst(a, int(packet_end)))
      bench.fail("the model confirms the periodic burst, so it does not make a NOT_CONFIRMED detection");
    check_packet(bench, 3, 0, 0, 0.5);
    for (int r = 0; r < 3; ++r) check_events(bench, r, events[r]);
    check_extra(bench);
    check_record_counters(bench);
  }
  return finish(bench, "abort_while_older_finishes");
}

// Drift of +-40 ppm over 200 symbols at 1,024 points, so that windows move in mid-packet
int test_drift_slip_1024(uint64_t seed) {
  Bench bench(seed);
  bench.watchdog = 3000000;
  const RxPlan plans[NumRx] = {
      {.n = 1024, .cp = 128, .smooth = 1, .carrier_hz = 36600.0, .ready_probability = 0.8, .stall_max = 8,
       .lengths = {200}, .lead_in = 700.4, .loop_gain = 64},
      {.n = 1024, .cp = 128, .smooth = 2, .carrier_hz = -36600.0, .ready_probability = 0.9, .stall_max = 12,
       .lengths = {200}, .lead_in = 655.9, .loop_gain = 64},
      {.n = 128, .cp = 32, .carrier_hz = 20000.0, .ready_probability = 0.7, .stall_max = 6,
       .lengths = std::vector<int>(28, 40), .lead_in = 601.3},
      {.n = 256, .cp = 64, .smooth = 1, .carrier_hz = -15000.0, .ready_probability = 0.8, .stall_max = 6,
       .lengths = std::vector<int>(20, 30), .lead_in = 633.7, .loop_gain = 64},
  };
  std::vector<Event> events[NumRx];
  for (int r = 0; r < NumRx; ++r) prepare_packets(bench, r, plans[r], events[r], seed);
  bench.reset(10);
  for (int i = 0; i < 16; ++i) bench.tick();
  bench.progress_step = 500000;
  Corner corner(bench);
  if (bring_up(bench, {0, 1, 2, 3}) && corner.traffic()) {
    std::printf("[%10llu] all closing records received\n", (unsigned long long)bench.cycle);
    for (int r = 0; r < 2 && bench.error.empty(); ++r) {
      RxAgent& a = bench.rx[r];
      const Event& e = events[r][0];
      const PacketNumerics result =
          check_packet_numerics(bench, r, 0, e.packet, std::max(0, int(e.start) - 150), e.offset(a), 0.5, true);
      if (!result.found) break;

      // Net window movement of the model against the drift of the sampling clock
      const ModelPacket& model = result.model;
      const int nominal = model.window_start + 2 * a.air.n + 200 * a.air.symbol_length();
      const int moved = model.end - nominal;
      const double drift = -a.channel.sample_ppm * 1e-6 * 200 * a.air.symbol_length();
      std::printf("rx%d: at %+.1f ppm the last symbol arrives %+.2f samples from its nominal place, the model's "
                  "windows move by %+d samples net\n",
                  r, a.channel.sample_ppm, drift, moved);
      if (moved == 0 || (moved > 0) != (drift > 0) || std::abs(moved - drift) > 2.0)
        bench.fail("rx" + std::to_string(r) + " the model's windows do not follow the drift, so the case is not "
                   "reached");
    }
    for (int r = 2; r < NumRx; ++r) check_events(bench, r, events[r]);
    check_extra(bench);
    check_record_counters(bench);
  }
  return finish(bench, "drift_slip_1024");
}

// Everything that leaves the receivers which must not notice another receiver's activity
struct StreamLog {
  std::vector<Beat> beats[NumRx];
  std::vector<uint64_t> accepts[NumRx];
  std::vector<RxAgent::GainStep> steps[NumRx];
  bool valid = false;

  void take(const Bench& bench) {
    for (int r = 0; r < NumRx; ++r) {
      beats[r] = bench.rx[r].output_log;
      accepts[r] = bench.rx[r].accept_cycle;
      steps[r] = bench.rx[r].gain_steps;
    }
    valid = bench.error.empty();
  }
};

// Compare two runs bit for bit and cycle for cycle on the listed receivers
std::string compare_streams(const StreamLog& with, const StreamLog& without, const std::vector<int>& receivers) {
  for (int r : receivers) {
    const std::vector<Beat>& x = with.beats[r];
    const std::vector<Beat>& y = without.beats[r];
    for (size_t i = 0; i < std::max(x.size(), y.size()); ++i) {
      if (i >= x.size() || i >= y.size())
        return "rx" + std::to_string(r) + " output has " + std::to_string(x.size()) + " beats in one run and " +
               std::to_string(y.size()) + " in the other";
      if (x[i].data != y[i].data || x[i].user != y[i].user || x[i].last != y[i].last || x[i].cycle != y[i].cycle) {
        char text[240];
        std::snprintf(text, sizeof text,
                      "rx%d output beat %zu differs: 0x%012llx/0x%05x/%d at cycle %llu against 0x%012llx/0x%05x/%d at "
                      "cycle %llu",
                      r, i, (unsigned long long)x[i].data, x[i].user, x[i].last, (unsigned long long)x[i].cycle,
                      (unsigned long long)y[i].data, y[i].user, y[i].last, (unsigned long long)y[i].cycle);
        return text;
      }
    }
    if (with.accepts[r] != without.accepts[r]) return "rx" + std::to_string(r) + " input transfers differ";
    if (with.steps[r].size() != without.steps[r].size()) return "rx" + std::to_string(r) + " gain steps differ";
    std::printf("rx%d: %zu output beats and %zu input transfers identical in both runs, cycle for cycle\n", r,
                x.size(), with.accepts[r].size());
  }
  return "";
}

// Traffic on receivers 0 to 2 and a first mode on receiver 3, with or without a mode change on receiver 3
std::string run_mode_change(uint64_t seed, bool change, StreamLog& log) {
  Bench bench(seed);
  bench.watchdog = 1500000;
  const RxPlan plans[3] = {
      {.n = 256, .cp = 64, .smooth = 1, .carrier_hz = 21000.0, .ready_probability = 0.8, .stall_max = 8,
       .lengths = {8, 8, 8, 8}, .lead_in = 640.3},
      {.n = 512, .cp = 64, .smooth = 2, .carrier_hz = -12000.0, .ready_probability = 0.6, .stall_max = 8,
       .lengths = {8, 8, 8}, .lead_in = 702.9, .loop_gain = 64},
      {.n = 1024, .cp = 128, .smooth = 1, .carrier_hz = 5000.0, .ready_probability = 0.9, .stall_max = 16,
       .lengths = {7, 7}, .lead_in = 755.6, .loop_gain = 64},
  };
  std::vector<Event> events[NumRx];
  for (int r = 0; r < 3; ++r) prepare_packets(bench, r, plans[r], events[r], seed);
  const RxPlan first{.n = 128, .cp = 32, .carrier_hz = -17000.0, .ready_probability = 0.7, .stall_max = 4,
                     .lengths = {6}, .lead_in = 520.8};
  prepare_packets(bench, 3, first, events[3], seed);
  bench.reset(10);
  for (int i = 0; i < 16; ++i) bench.tick();
  Corner corner(bench);
  RxAgent& changed = bench.rx[3];
  std::vector<Event> second_events;
  ModelConfig second_configs[2];
  if (!bring_up(bench, {0, 1, 2, 3}) ||
      !corner.run([&] { return changed.input_done() && changed.scoreboard.done(); }, "rx3 first packet")) {
    log.take(bench);
    return bench.error;
  }
  check_events(bench, 3, events[3]);

  if (change) {
    // Disable, load another FFT size, CP, tone map, header length and thresholds, commit and enable
    std::printf("[%10llu] rx3 disabled for a mode change while receivers 0 to 2 receive (%d, %d and %d symbols of "
                "their open packets out)\n",
                (unsigned long long)bench.cycle, bench.rx[0].scoreboard.open_symbols(),
                bench.rx[1].scoreboard.open_symbols(), bench.rx[2].scoreboard.open_symbols());
    bench.write(3, MGO_CTRL, 0);
    if (!wait_status(bench, 3, MGO_STATUS_TABLE_OPEN_MASK, MGO_STATUS_TABLE_OPEN_MASK, "table open")) {
      log.take(bench);
      return bench.error;
    }
    changed.restart();
    const RxPlan second{.n = 512, .cp = 128, .smooth = 2, .carrier_hz = 28000.0, .ready_probability = 0.7,
                        .stall_max = 4, .lengths = {6, 9}, .lead_in = 611.1, .loop_gain = 64, .header_symbols = 3};
    prepare_packets(bench, 3, second, second_events, seed + 1);
    configure(bench, 3);
    constexpr uint32_t Threshold = 0x3000, Rearm = 0x0C00, SpRho2 = 0x1800, LtsRho2 = 0x2800;
    bench.write(3, MGO_DET_THRESH,
                MGO_FIELD_SET(MGO_DET_THRESH_THRESHOLD, Threshold) |
                    MGO_FIELD_SET(MGO_DET_THRESH_REARM_THRESHOLD, Rearm));
    bench.write(3, MGO_FT_THRESH,
                MGO_FIELD_SET(MGO_FT_THRESH_SP_THRESHOLD, SpRho2) | MGO_FIELD_SET(MGO_FT_THRESH_LTS_THRESHOLD, LtsRho2));
    bench.write(3, MGO_CTRL, MGO_CTRL_COMMIT_MASK);
    if (!bench.run_until([&] { return bench.apb_idle(); }, "rx3 configuration") ||
        !wait_status(bench, 3, MGO_STATUS_COMMIT_PENDING_MASK, 0, "commit applied")) {
      log.take(bench);
      return bench.error;
    }
    bench.write(3, MGO_CTRL, MGO_CTRL_ENABLE_MASK);
    bench.check(3, MGO_STATUS, MGO_STATE_LISTEN, MGO_STATUS_STATE_MASK);
    bench.run_until([&] { return bench.apb_idle(); }, "rx3 enable");
    bench.start_stream(3);
    std::printf("[%10llu] rx3 enabled at N = 512, CP = 128, H = 3, T = 0x%04x, SP and LTS rho^2 0x%04x and 0x%04x\n",
                (unsigned long long)bench.cycle, Threshold, SpRho2, LtsRho2);
    second_configs[0] = model_config(changed);
    second_configs[0].threshold = Threshold / 65536.0;
    second_configs[0].sp_threshold = std::sqrt(SpRho2 / 65536.0);
    second_configs[0].lts_threshold = std::sqrt(LtsRho2 / 65536.0);

    // Commit register changes while the first packet of the new mode is open
    bool pending_seen = false;
    uint64_t applied = 0;
    corner.at(
        "rx3 commits smoothing off and the default thresholds with a packet open",
        [&] { return changed.scoreboard.open_symbols() >= 1; },
        [&] {
          bench.write(3, MGO_CE_CFG,
                      MGO_FIELD_SET(MGO_CE_CFG_SMOOTH_TAPS, 0) | MGO_FIELD_SET(MGO_CE_CFG_W3_CENTER, W3Center) |
                          MGO_FIELD_SET(MGO_CE_CFG_W3_SIDE, W3Side));
          bench.write(3, MGO_DET_THRESH,
                      MGO_FIELD_SET(MGO_DET_THRESH_THRESHOLD, DetThreshold) |
                          MGO_FIELD_SET(MGO_DET_THRESH_REARM_THRESHOLD, DetRearm));
          bench.write(3, MGO_FT_THRESH,
                      MGO_FIELD_SET(MGO_FT_THRESH_SP_THRESHOLD, SpThreshold) |
                          MGO_FIELD_SET(MGO_FT_THRESH_LTS_THRESHOLD, LtsThreshold));
          bench.write(3, MGO_CTRL, MGO_CTRL_ENABLE_MASK | MGO_CTRL_COMMIT_MASK);
          corner.watch(3, [&](uint32_t status) {
            if (status & MGO_STATUS_COMMIT_PENDING_MASK) {
              pending_seen = true;
              return false;
            }
            applied = bench.cycle;
            return true;
          });
        });
    changed.smooth = 0;
    second_configs[1] = model_config(changed);
    changed.smooth = 2;
    if (!corner.traffic()) {
      log.take(bench);
      return bench.error;
    }
    const uint64_t last_tone =
        changed.scoreboard.results.empty() ? 0 : changed.scoreboard.results[0].symbol_end_cycle.back();
    std::printf("rx3: COMMIT_PENDING %s while the packet was open, commit applied by cycle %llu, the packet's last "
                "tone left at cycle %llu\n",
                pending_seen ? "seen" : "never seen", (unsigned long long)applied, (unsigned long long)last_tone);
    if (!pending_seen) bench.fail("rx3 STATUS.COMMIT_PENDING never read as set while a packet was open");
    // Tones of the last symbol may still wait at the output when the back end is idle, so the bound is the last
    // tone of the symbol before it
    const std::vector<uint64_t>& ends = changed.scoreboard.results.at(0).symbol_end_cycle;
    if (ends.size() < 2 || applied < ends[ends.size() - 2])
      bench.fail("rx3 commit applied while the open packet's symbols were still being equalized");
    for (size_t j = 0; j < second_events.size() && j < changed.scoreboard.results.size(); ++j) {
      const Event& e = second_events[j];
      check_packet_numerics(bench, 3, j, e.packet, std::max(0, int(e.start) - 150), e.offset(changed), 0.5, false,
                            {}, &second_configs[j]);
    }
    bench.check(3, MGO_IRQ_STATUS, MGO_IRQ_COMMIT_DONE_MASK, MGO_IRQ_COMMIT_DONE_MASK);
    bench.run_until([&] { return bench.apb_idle(); }, "COMMIT_DONE");
  } else if (!corner.traffic()) {
    log.take(bench);
    return bench.error;
  }
  std::printf("[%10llu] all closing records received\n", (unsigned long long)bench.cycle);
  for (int r = 0; r < 3; ++r) check_events(bench, r, events[r]);
  check_extra(bench);
  check_record_counters(bench);
  log.take(bench);
  return bench.error;
}

// Mode change on one receiver while three receive, compared with a run without it
int test_mode_change_isolation(uint64_t seed) {
  StreamLog with, without;
  std::printf("== run with the mode change on rx3\n");
  const std::string first = run_mode_change(seed, true, with);
  std::printf("== run without the mode change\n");
  const std::string second = run_mode_change(seed, false, without);
  std::string error = !first.empty() ? "run with the mode change: " + first
                                     : (!second.empty() ? "run without the mode change: " + second : "");
  if (error.empty()) error = compare_streams(with, without, {0, 1, 2});
  if (error.empty()) {
    std::printf("PASS mode_change_isolation\n");
    return 0;
  }
  std::printf("FAIL mode_change_isolation: %s\n", error.c_str());
  return 1;
}

// Configure, apply register overrides, commit and enable the listed receivers, then start their streams
bool bring_up_with(Bench& bench, const std::vector<int>& receivers, const std::function<void(int)>& overrides) {
  return bring_up(bench, receivers, [&](int r) {
    overrides(r);
    bench.write(r, MGO_CTRL, MGO_CTRL_COMMIT_MASK);
  });
}

// Input samples accepted before a cycle
size_t samples_before(const RxAgent& a, uint64_t cycle) {
  return size_t(std::lower_bound(a.accept_cycle.begin(), a.accept_cycle.end(), cycle) - a.accept_cycle.begin());
}

bool is_packet_state(uint32_t status) {
  const uint32_t state = status & MGO_STATUS_STATE_MASK;
  return state == MGO_STATE_ACQUIRE || state == MGO_STATE_TRAIN || state == MGO_STATE_TRACK;
}

// Every abort cause on four receivers, each record checked beat by beat, with the output ready or held
int run_abort_records(uint64_t seed, bool stalled, const char* name) {
  Bench bench(seed);
  bench.watchdog = 3000000;
  constexpr int Stall = 12000;
  constexpr int HeaderTimeout = 3000, StallTimeout = 2000, MaxLen = 12;

  // A long-training threshold of rho^2 = 0.25 on 64 taps keeps noise from passing as a long-training peak within
  // SEARCH_TIMEOUT, so that the preamble without training closes with NO_LTS
  constexpr int QuietLtsThreshold = 0x4000;
  const int h = HeaderSymbols;
  const double ready = stalled ? 0.9 : 0.8;
  const RxPlan plans[NumRx] = {
      {.n = 128, .cp = 32, .carrier_hz = 15000.0, .ready_probability = ready, .stall_max = 6, .lead_in = 600.3},
      {.n = 256, .cp = 64, .smooth = 1, .carrier_hz = -22000.0, .ready_probability = ready, .stall_max = 8,
       .lead_in = 640.2},
      {.n = 512, .cp = 64, .smooth = 2, .carrier_hz = 9000.0, .ready_probability = ready, .stall_max = 8,
       .lead_in = 711.5, .loop_gain = 64},
      {.n = 1024, .cp = 128, .smooth = 1, .carrier_hz = -30000.0, .ready_probability = ready, .stall_max = 12,
       .lead_in = 777.1, .loop_gain = 64},
  };
  const int burst_length = DetLag + DetWindow + DetHold + ConfirmPeriods * DetLag + 48;
  const int sp_length = DetLag * 16;
  std::vector<Event> ev[NumRx];
  ev[0] = {
      {.kind = Event::Burst, .cut = burst_length, .carrier_hz = -50000.0, .cause = MGO_CAUSE_NOT_CONFIRMED,
       .trained = false},
      {.length = 6, .cause = MGO_CAUSE_HOST_ABORT, .trained = false},
      {.length = 10, .cause = MGO_CAUSE_HOST_ABORT},
      {.length = 8, .cause = MGO_CAUSE_HOST_ABORT},
      {.length = 6},
  };
  ev[1] = {
      {.kind = Event::Truncated, .length = 6, .cut = sp_length, .cause = MGO_CAUSE_NO_LTS, .trained = false},
      {.length = 8, .gap = SearchTimeout + 1000.0, .cause = MGO_CAUSE_HEADER_ERROR, .answer = {Answer::Error}},
      {.length = 8, .cause = MGO_CAUSE_BAD_LENGTH, .answer = {Answer::Length, h - 1}},
      {.length = 8, .cause = MGO_CAUSE_BAD_LENGTH, .answer = {Answer::Length, 0}},
      {.length = 14, .cause = MGO_CAUSE_BAD_LENGTH, .answer = {Answer::Length, MaxLen + 1}},
      {.length = MaxLen},
  };
  ev[2] = {
      {.length = 8, .cause = MGO_CAUSE_HEADER_TIMEOUT, .answer = {Answer::None}},
      {.length = 8, .cause = MGO_CAUSE_HEADER_TIMEOUT, .answer = {Answer::Foreign}},
      {.length = 8, .cause = MGO_CAUSE_INPUT_STALL},
      {.length = 7},
  };
  const int lts_end = sp_length + 1024 / 4 + 1024;
  const int header_end = sp_length + 1024 / 4 + 2 * 1024 + h * (1024 + 128);
  ev[3] = {
      {.kind = Event::Truncated, .length = 6, .cut = lts_end, .cause = MGO_CAUSE_PREEMPTED, .trained = false},
      {.length = 6, .gap = 0.0, .carrier_hz = 12000.0},
      {.length = 10, .cause = MGO_CAUSE_OVERRUN},
      {.length = 6, .cause = MGO_CAUSE_INPUT_STALL, .trained = false},
      {.length = 6},

      // Packets that end after their header, each followed at once by another packet that is taken while the
      // first waits for its header result: a longer length preempts it, a length of H ends it
      {.kind = Event::Truncated, .length = 8, .cut = header_end, .cause = MGO_CAUSE_PREEMPTED},
      {.length = 6, .gap = 0.0},
      {.length = h, .cause = MGO_CAUSE_END},
      {.length = 5, .gap = 0.0},
  };
  for (int r = 0; r < NumRx; ++r) prepare_events(bench, r, plans[r], ev[r], seed);
  if (!bench.error.empty()) return finish(bench, name);
  ModelConfig configs[NumRx];
  for (int r = 0; r < NumRx; ++r) configs[r] = model_config(bench.rx[r]);
  configs[1].lts_threshold = std::sqrt(QuietLtsThreshold / 65536.0);
  bench.reset(10);
  for (int i = 0; i < 16; ++i) bench.tick();
  Corner corner(bench);
  RxAgent* rx = bench.rx;
  auto at_sample = [&](int r, double sample) { return [&, r, sample] { return double(rx[r].accept_cycle.size()) >= sample; }; };
  auto at_symbol = [&](int r, size_t j, int symbols) {
    return [&, r, j, symbols] { return rx[r].scoreboard.results.size() == j && rx[r].scoreboard.open_symbols() >= symbols; };
  };
  std::vector<std::pair<uint64_t, uint64_t>> holds[NumRx];
  auto hold_output = [&](int r, int cycles) {
    rx[r].stall_left = std::max(rx[r].stall_left, cycles);
    holds[r].push_back({bench.cycle, bench.cycle + cycles});
    std::printf("[%10llu] rx%d output held for %d cycles\n", (unsigned long long)bench.cycle, r, cycles);
  };
  std::vector<std::string> timing;  // timing results, printed at the end

  // Host abort or disable written, state back in LISTEN or DISABLED within the abort bound
  auto host_write = [&](int r, uint32_t data, const std::string& label, std::function<void()> after) {
    if (stalled) hold_output(r, Stall);
    ApbOp op;
    op.write = true;
    op.addr = uint32_t(r) * MGO_RX_STRIDE + MGO_CTRL;
    op.data = data;
    op.done = [&, r, label, after](uint32_t) {
      const uint64_t written = bench.cycle;
      corner.watch(r, [&, r, label, after, written](uint32_t status) {
        if (is_packet_state(status) || (status & MGO_STATUS_STATE_MASK) == MGO_STATE_ABORT) return false;
        const uint64_t delay = bench.cycle - written;
        timing.push_back("rx" + std::to_string(r) + " " + label + ": STATE " +
                         std::to_string(status & MGO_STATUS_STATE_MASK) + " " + std::to_string(delay) +
                         " cycles after the write, bound 64");
        if (delay > 64 + 2) bench.fail("rx" + std::to_string(r) + " " + label + ": back after " + std::to_string(delay) + " cycles");
        if (after) after();
        return true;
      });
    };
    bench.apb_queue.push_back(op);
  };

  // Source paused, abort expected STALL_TIMEOUT cycles after the last sample
  auto pause_input = [&](int r, int timeout, const std::string& label) {
    if (stalled) hold_output(r, Stall);
    rx[r].streaming = false;
    corner.watch(r, [&, r, timeout, label](uint32_t status) {
      if (is_packet_state(status) || (status & MGO_STATUS_STATE_MASK) == MGO_STATE_ABORT) return false;
      const uint64_t last = rx[r].accept_cycle.back();
      const int64_t delay = int64_t(bench.cycle) - int64_t(last);
      timing.push_back("rx" + std::to_string(r) + " " + label + ": LISTEN read " + std::to_string(delay) +
                       " cycles after the last sample, STALL_TIMEOUT " + std::to_string(timeout) + " plus bound 64");
      if (delay < timeout || delay > timeout + 64 + 4)
        bench.fail("rx" + std::to_string(r) + " " + label + ": INPUT_STALL seen " + std::to_string(delay) +
                   " cycles after the last sample");
      bench.start_stream(r);
      return true;
    });
  };

  // rx0: host abort in ACQUIRE and in TRACK, and CTRL.ENABLE cleared in TRACK
  corner.at("rx0 CTRL.ABORT in ACQUIRE", at_sample(0, ev[0][1].sp_end - 100),
            [&] { host_write(0, MGO_CTRL_ENABLE_MASK | MGO_CTRL_ABORT_MASK, "host abort in ACQUIRE", nullptr); });
  corner.at("rx0 CTRL.ABORT after 4 symbols", at_symbol(0, 2, 4),
            [&] { host_write(0, MGO_CTRL_ENABLE_MASK | MGO_CTRL_ABORT_MASK, "host abort in TRACK", nullptr); });
  int reenabled = 0;  // input sample count restarts when the receiver leaves DISABLED
  corner.at("rx0 CTRL.ENABLE cleared after 3 symbols", at_symbol(0, 3, 3), [&] {
    rx[0].streaming = false;
    host_write(0, 0, "disable in TRACK", [&] {
      reenabled = int(rx[0].accept_cycle.size());
      bench.write(0, MGO_CTRL, MGO_CTRL_ENABLE_MASK);
      bench.check(0, MGO_STATUS, MGO_STATE_LISTEN, MGO_STATUS_STATE_MASK);
      bench.start_stream(0);
    });
  });
  if (stalled) {
    corner.at("rx0 burst", at_sample(0, ev[0][0].trigger + 32), [&] { hold_output(0, Stall); });
  }

  // rx1 and rx2: output held once the header has left
  if (stalled) {
    corner.at("rx1 truncated packet", at_sample(1, ev[1][0].sp_end - 64), [&] { hold_output(1, Stall); });
    for (size_t j = 1; j < 5; ++j)
      corner.at("rx1 header out", at_symbol(1, j, h), [&] { hold_output(1, Stall); });
    for (size_t j = 0; j < 2; ++j)
      corner.at("rx2 header out", at_symbol(2, j, h), [&] { hold_output(2, Stall); });
  }

  // rx2: header timeout by the timer, then by the buffer rule, then an input stall in TRACK
  corner.at("rx2 HDR_TIMEOUT set to zero and committed", [&] { return rx[2].scoreboard.results.size() >= 1; }, [&] {
    bench.write(2, MGO_HDR_TIMEOUT, 0);
    bench.write(2, MGO_CTRL, MGO_CTRL_ENABLE_MASK | MGO_CTRL_COMMIT_MASK);
  });
  corner.at("rx2 source paused after 3 symbols", at_symbol(2, 2, 3),
            [&] { pause_input(2, StallTimeout, "input stall in TRACK"); });

  // rx3: preemption, overrun and an input stall in ACQUIRE
  if (stalled) {
    corner.at("rx3 second preamble", at_sample(3, ev[3][1].start), [&] { hold_output(3, Stall); });
    corner.at("rx3 header out of the packet that waits", at_symbol(3, 5, h), [&] { hold_output(3, Stall); });
  }
  corner.at("rx3 output held after the header", at_symbol(3, 2, h + 1),
            [&] { hold_output(3, stalled ? 60000 : 40000); });
  corner.at("rx3 source paused in ACQUIRE", at_sample(3, ev[3][3].sp_end - 100),
            [&] { pause_input(3, 4096, "input stall in ACQUIRE"); });

  const bool up = bring_up_with(bench, {0, 1, 2, 3}, [&](int r) {
    if (r == 1) {
      bench.write(1, MGO_HDR_CFG,
                  MGO_FIELD_SET(MGO_HDR_CFG_HEADER_SYMBOLS, h) | MGO_FIELD_SET(MGO_HDR_CFG_MAX_LENGTH, MaxLen));
      bench.write(1, MGO_FT_THRESH,
                  MGO_FIELD_SET(MGO_FT_THRESH_SP_THRESHOLD, SpThreshold) |
                      MGO_FIELD_SET(MGO_FT_THRESH_LTS_THRESHOLD, QuietLtsThreshold));
    }
    if (r == 2) {
      bench.write(2, MGO_HDR_TIMEOUT, HeaderTimeout);
      bench.write(2, MGO_STALL_TIMEOUT, StallTimeout);
    }
  });
  if (!up || !corner.traffic()) return finish(bench, name);
  std::printf("[%10llu] all closing records received\n", (unsigned long long)bench.cycle);
  for (const std::string& line : timing) std::printf("%s\n", line.c_str());
  for (Action& action : corner.actions)
    if (!action.done) bench.fail("step never reached: " + action.what);

  // Every record beat by beat, and the numerics of every packet that reached training
  for (int r = 0; r < NumRx && bench.error.empty(); ++r) {
    RxAgent& a = rx[r];
    const std::vector<SeenRecord> records = seen_records(a);
    if (records.size() != ev[r].size()) {
      bench.fail("rx" + std::to_string(r) + " " + std::to_string(records.size()) + " records for " +
                 std::to_string(ev[r].size()) + " detections");
      break;
    }
    for (size_t j = 0; j < ev[r].size(); ++j) {
      const Event& e = ev[r][j];
      const SeenRecord& rec = records[j];
      RecordExpect want{.cause = e.cause, .n = a.air.n, .carrier_hz = e.offset(a), .fine = e.trained};
      const int base = r == 0 && j > 3 ? reenabled : 0;
      int decided = int(samples_before(a, rec.cycle));
      if (e.trained) {
        const ModelPacket model = model_receive(a.fed, std::max(0, int(e.start) - 150), 0, a.air, configs[r]);
        want.model_noise = model.noise;
        want.window = model.window_start + 2 * a.air.n + a.air.cp - base;
        decided = model.window_start + a.air.n;
      }
      window_power_range(a.fed, e.trigger, decided, want.power_low, want.power_high);
      check_record(bench, r, rec, want, "event " + std::to_string(j));
      if (e.trained && !a.scoreboard.results.at(j).tones.empty() && bench.error.empty())
        check_packet_numerics(bench, r, j, e.packet, std::max(0, int(e.start) - 150), e.offset(a), 0.5, false, {},
                              &configs[r], base);

      // Abort records held by a stall leave once it ends, otherwise the time from the cause is checked
      if (stalled) {
        if (e.cause == MGO_CAUSE_END) continue;
        bool held = false;
        for (const auto& hold : holds[r])
          if (rec.cycle >= hold.second && rec.cycle <= hold.second + 400) held = true;
        std::printf("rx%d event %zu: abort record at cycle %llu %s\n", r, j, (unsigned long long)rec.cycle,
                    held ? "left within 400 cycles of the end of an output stall" : "was not held by a stall");
        if (!held) bench.fail("rx" + std::to_string(r) + " event " + std::to_string(j) + ": record not held by a stall");
        continue;
      }
      const int sample = int(samples_before(a, rec.cycle));
      if (e.cause == MGO_CAUSE_NOT_CONFIRMED) {
        const int closed = sample - e.trigger;
        const int limit = ScaleSamples + ConfirmPeriods * a.air.lag;
        std::printf("rx%d event %zu: NOT_CONFIRMED record %d samples after the trigger estimate, %d scale samples and "
                    "CONFIRM_PERIODS periods %d\n",
                    r, j, closed, ScaleSamples, limit);
        if (closed < limit - 24 || closed > limit + 40)
          bench.fail("rx" + std::to_string(r) + " NOT_CONFIRMED " + std::to_string(closed) + " samples after the trigger");
      }
      if (e.cause == MGO_CAUSE_NO_LTS) {
        // The search ends SEARCH_TIMEOUT results after the last peak, or once no LTS1 position is eligible
        const int limit = std::min(SearchTimeout, a.air.lag + a.air.n - 8 + a.air.lts_tap_count - a.air.sp_tap_count);
        const int closed = sample - e.sp_end;
        std::printf("rx%d event %zu: NO_LTS record %d samples after the short preamble, search limit %d results after "
                    "the last peak\n",
                    r, j, closed, limit);
        if (closed < limit - a.air.lag - 16 || closed > limit + 48)
          bench.fail("rx" + std::to_string(r) + " NO_LTS " + std::to_string(closed) + " samples after the preamble");
      }
      if (r == 2 && j == 0) {
        const int64_t delay = int64_t(rec.cycle) - int64_t(a.scoreboard.results[0].header_cycle);
        std::printf("rx2 event 0: HEADER_TIMEOUT record %lld cycles after the last header tone, HDR_TIMEOUT %d\n",
                    (long long)delay, HeaderTimeout);
        if (delay < HeaderTimeout - 200 || delay > HeaderTimeout + 200)
          bench.fail("rx2 HEADER_TIMEOUT " + std::to_string(delay) + " cycles after the header");
      }
    }
  }
  check_record_counters(bench);
  std::printf("measurement registers and IRQ_STATUS checked after %d records, %d skipped behind a newer record\n",
              corner.record_watch.checked, corner.record_watch.skipped);
  return finish(bench, name);
}

int test_abort_records(uint64_t seed) { return run_abort_records(seed, false, "abort_records"); }
int test_abort_records_stalled(uint64_t seed) { return run_abort_records(seed, true, "abort_records_stalled"); }

// AGC level in 0.5 dB units of a window power, from the leading one and a table as the ingress forms it
double agc_level(uint64_t power, bool whole) {
  if (power == 0) return 0.0;
  const int e = 63 - __builtin_clzll(power);
  const int m = e >= 5 ? int(power >> (e - 5) & 31) : int(power << (5 - e) & 31);
  const double table = std::round(64.0 * 20.0 * std::log10(1.0 + (m + 0.5) / 32.0));
  const double level = (385.0 * e + table) / 64.0;
  return whole ? std::floor(level) : level;
}

// Step the AGC requests for a window power with the accepted steps summing to sum, zero for none
int agc_step(uint64_t power, int sum, bool whole) {
  const double error = agc_level(power, whole) - AgcTarget;
  if (std::abs(error) <= AgcHysteresis) return 0;
  const int step = std::clamp(-int(std::floor(error / 2.0 + 0.5)), -31, 31);
  return std::clamp(step, -31 - sum, 31 - sum);
}

// DC-removed samples as the ingress forms them, 16 fraction bits per part
std::vector<cplx> ingress_samples(const std::vector<cplx>& fed, int shift) {
  std::vector<cplx> out(fed.size());
  int64_t d_re = 0, d_im = 0;
  auto part = [shift](int64_t x, int64_t& d) {
    const int64_t y = std::clamp<int64_t>(x - ((d + (1 << 15)) >> 16), -32768, 32767);
    d += ((x << 16) - d) >> shift;
    return double(y);
  };
  for (size_t i = 0; i < fed.size(); ++i) {
    const double re = part(int64_t(fed[i].real()), d_re);
    out[i] = cplx(re, part(int64_t(fed[i].imag()), d_im));
  }
  return out;
}

// Mean power of the 32 samples before a sample, rounded down
uint64_t window_power(const std::vector<cplx>& y, int end) {
  uint64_t sum = 0;
  for (int i = end - 32; i < end; ++i) sum += uint64_t(std::norm(y[i]));
  return sum / 32;
}

// Gain steps of one packet against the AGC rules
struct AgcCheck {
  int level_steps = 0;
  int sum = 0;
  int restore = 0;
  bool restored = false;
};

AgcCheck check_agc(Bench& bench, int r, int trigger, int span, int packet_end, int from, int to) {
  RxAgent& a = bench.rx[r];
  const std::string where = "rx" + std::to_string(r) + " ";
  const std::vector<cplx> y = ingress_samples(a.fed, DetDcShift);
  AgcCheck result;
  int previous = trigger;
  for (const RxAgent::GainStep& step : a.gain_steps) {
    const int at = int(step.sample);
    if (at < from || at >= to) continue;
    if (at > packet_end) {
      std::printf("%srestore step %+d dB after %d samples, %d after the packet's last window\n", where.c_str(),
                  step.step, at, at - packet_end);
      if (result.restored) bench.fail(where + "second restore step");
      result.restored = true;
      result.restore = step.step;
      continue;
    }

    // A level step comes from the window that ended just before it was accepted
    std::vector<int> allowed;
    for (int lag = 0; lag <= 3; ++lag)
      for (bool whole : {false, true}) allowed.push_back(agc_step(window_power(y, at - lag), result.sum, whole));
    const bool match = std::find(allowed.begin(), allowed.end(), step.step) != allowed.end();
    std::printf("%slevel step %+d dB after %d samples (%d after the trigger estimate), window level %.1f, rule gives "
                "%+d to %+d\n",
                where.c_str(), step.step, at, at - trigger, agc_level(window_power(y, at), false),
                *std::min_element(allowed.begin(), allowed.end()), *std::max_element(allowed.begin(), allowed.end()));
    if (!match) bench.fail(where + "gain step " + std::to_string(step.step) + " not given by the level rule");
    if (at - trigger > span + 16) bench.fail(where + "gain step after the span");
    if (result.level_steps > 0 && at - previous < AgcSettle + 32)
      bench.fail(where + "gain steps " + std::to_string(at - previous) + " samples apart, less than SETTLE plus a window");
    previous = at;
    ++result.level_steps;
    result.sum += step.step;
  }
  if (result.level_steps > AgcStepLimit) bench.fail(where + "more level steps than STEP_LIMIT");
  if (result.sum != 0 && (!result.restored || result.restore != -result.sum))
    bench.fail(where + "gain not restored by one step of " + std::to_string(-result.sum) + " dB");
  if (result.sum == 0 && result.restored) bench.fail(where + "restore step with nothing to restore");
  return result;
}

// Drive a stretch of the stream beyond full scale: raised by a factor, or with the signs of the samples
enum class Overload { Raised, Signs };

void saturate(RxAgent& a, int from, int length, Overload kind, double scale = 1e4) {
  for (int n = from; n < from + length && n < int(a.received.samples.size()); ++n) {
    const cplx v = a.received.samples[n];
    if (kind == Overload::Raised) a.received.samples[n] = v * scale;
    if (kind == Overload::Signs) a.received.samples[n] = cplx(v.real() < 0 ? -1e7 : 1e7, v.imag() < 0 ? -1e7 : 1e7);
  }
  static const char* names[] = {"raised by 80 dB", "at full scale with the signs of the signal"};
  std::printf("rx%d: samples %d to %d %s\n", a.index, from, from + length - 1, names[int(kind)]);
}

// Symbols of a packet that overlap a stretch of samples
std::vector<int> symbols_hit(const AirInterface& air, double packet_start, int length, int from, int to) {
  std::vector<int> hit;
  for (int m = 0; m < length; ++m) {
    const double first = packet_start + air.sp_length() + air.training_length() + m * air.symbol_length();
    if (first < to && first + air.symbol_length() > from) hit.push_back(m);
  }
  return hit;
}

// Long stretches at full scale in the preamble, in data and in listen
int test_saturation(uint64_t seed) {
  Bench bench(seed);
  bench.watchdog = 1500000;
  const RxPlan plans[NumRx] = {
      {.n = 256, .cp = 64, .smooth = 1, .carrier_hz = 19531.0, .ready_probability = 0.8, .stall_max = 6,
       .lead_in = 620.4, .amplitude = 63000.0, .agc = true},
      {.n = 512, .cp = 64, .smooth = 1, .carrier_hz = -21000.0, .ready_probability = 0.8, .stall_max = 6,
       .lead_in = 655.1, .amplitude = 32000.0, .agc = true},
      {.n = 1024, .cp = 128, .smooth = 1, .carrier_hz = 11000.0, .ready_probability = 0.8, .stall_max = 10,
       .lead_in = 701.7, .agc = true},
      {.n = 128, .cp = 32, .carrier_hz = -25000.0, .ready_probability = 0.8, .stall_max = 4, .lead_in = 600.9},
  };
  std::vector<Event> events[NumRx];
  events[0] = {{.length = 8}, {.length = 6}};
  events[1] = {{.length = 8}};
  events[2] = {{.length = 8}, {.length = 6}};
  events[3] = {{.length = 6}, {.length = 8}};
  for (int r = 0; r < NumRx; ++r) prepare_events(bench, r, plans[r], events[r], seed);
  if (!bench.error.empty()) return finish(bench, "saturation");
  std::printf("rx0 and rx1: packets 30 and 24 dB above the AGC target, clipped until the first gain step\n");

  // Stretches beyond full scale in data
  const AirInterface& air2 = bench.rx[2].air;
  const int data2 = int(events[2][0].start) + air2.sp_length() + air2.training_length() + 3 * air2.symbol_length();
  saturate(bench.rx[2], data2 + 200, 800, Overload::Signs);
  const AirInterface& air3 = bench.rx[3].air;
  const int data3 = int(events[3][1].start) + air3.sp_length() + air3.training_length() + 2 * air3.symbol_length();
  saturate(bench.rx[3], data3 + 40, 300, Overload::Raised);
  const std::vector<int> hit2 = symbols_hit(air2, events[2][0].start, 8, data2 + 200, data2 + 1000);
  const std::vector<int> hit3 = symbols_hit(air3, events[3][1].start, 8, data3 + 40, data3 + 340);

  bench.reset(10);
  for (int i = 0; i < 16; ++i) bench.tick();
  Corner corner(bench);
  if (!bring_up(bench, {0, 1, 2, 3}) || !corner.traffic()) return finish(bench, "saturation");
  std::printf("[%10llu] all closing records received\n", (unsigned long long)bench.cycle);

  // Saturation counts against the samples fed
  std::vector<uint32_t> counted(NumRx, 0);
  for (int r = 0; r < NumRx; ++r)
    bench.read(r, MGO_COUNT_SAT, [&counted, r](uint32_t value) { counted[r] = value; });
  bench.run_until([&] { return bench.apb_idle(); }, "saturation counters");
  for (int r = 0; r < NumRx; ++r) {
    const RxAgent& a = bench.rx[r];
    uint32_t fed = 0;
    for (const cplx& v : a.fed)
      if (v.real() == 32767.0 || v.real() == -32768.0 || v.imag() == 32767.0 || v.imag() == -32768.0) ++fed;
    std::printf("rx%d: COUNT_SAT %u, %u samples fed with a part at -32768 or 32767, front-end gain %+d dB at the end\n",
                r, counted[r], fed, a.front_end.gain_db);
    if (counted[r] != fed) bench.fail("rx" + std::to_string(r) + " COUNT_SAT differs from the saturated samples fed");
    if (a.front_end.gain_db != 0) bench.fail("rx" + std::to_string(r) + " gain not back at 0 dB");
  }

  // Gain steps of every packet against the AGC rules, and none with the AGC off
  for (int r : {0, 1, 2}) {
    RxAgent& a = bench.rx[r];
    const int span = AgcSpan;
    for (size_t j = 0; j < events[r].size(); ++j) {
      const Event& e = events[r][j];
      const ModelPacket model = model_receive(a.fed, std::max(0, int(e.start) - 150), e.length, a.air, model_config(a));
      const int to = j + 1 < events[r].size() ? int(events[r][j + 1].start) : int(a.fed.size());
      const int last_window = model.window_start + 2 * a.air.n + e.length * a.air.symbol_length();
      check_agc(bench, r, e.trigger, span, last_window, int(e.start), to);
    }
  }
  if (!bench.rx[3].gain_steps.empty()) bench.fail("rx3 gain step with the AGC disabled");

  // Numerics, with the symbols that hold saturated samples left out and checked for wrap-around
  for (int r = 0; r < NumRx; ++r) {
    RxAgent& a = bench.rx[r];
    for (size_t j = 0; j < events[r].size(); ++j) {
      const Event& e = events[r][j];
      const bool hit = (r == 2 && j == 0) || (r == 3 && j == 1);
      const std::vector<int>& excluded = r == 2 ? hit2 : hit3;
      const PacketNumerics numerics = check_packet_numerics(bench, r, j, e.packet, std::max(0, int(e.start) - 150),
                                                            e.offset(a), 0.5, true, hit ? excluded : std::vector<int>{});
      if (!hit || !numerics.found) continue;
      // A component that wrapped instead of saturating turns a large tone small or away from the model's
      int large = 0, railed = 0, wrapped = 0;
      for (int m : excluded) {
        const std::vector<cplx>& got = a.scoreboard.results[j].tones[m];
        const std::vector<cplx>& ref = numerics.model.tones[m];
        for (size_t i = 0; i < got.size(); ++i) {
          if (std::abs(ref[i]) < 12.0) continue;
          ++large;
          const double top = std::max(std::abs(got[i].real()), std::abs(got[i].imag()));
          if (top >= 7.99) ++railed;
          if (top < 4.0 || (got[i] * std::conj(ref[i])).real() <= 0.0) ++wrapped;
        }
      }
      std::printf("rx%d packet %zu: symbols", r, j);
      for (int m : excluded) std::printf(" %d", m);
      std::printf(" hold saturated samples, %d tones beyond 12 in the model, %d of them at the output rail, %d small or "
                  "turned away\n",
                  large, railed, wrapped);
      if (wrapped) bench.fail("rx" + std::to_string(r) + " output tones beyond range wrapped instead of saturating");
    }
  }
  check_extra(bench);
  check_record_counters(bench);
  return finish(bench, "saturation");
}

// Push the next sample of a receiver's stream into its source FIFO, so that it is offered until taken
void offer_one(RxAgent& a) {
  if (a.next_sample >= a.received.samples.size()) return;
  a.fifo.push_back(a.front_end.sample(a.received.samples[a.next_sample]));
  const uint32_t word = a.fifo.back();
  a.fed.push_back(cplx(int16_t(word & 0xFFFF), int16_t(word >> 16)));
  ++a.next_sample;
}

// Soft reset of one receiver in mid-packet, or the same traffic without it
std::string run_soft_reset(uint64_t seed, bool soft_reset, StreamLog& log) {
  Bench bench(seed);
  bench.watchdog = 1500000;
  const RxPlan plans[NumRx] = {
      {.n = 128, .cp = 32, .carrier_hz = 21000.0, .ready_probability = 0.7, .stall_max = 8, .lengths = {8, 8, 8},
       .lead_in = 600.37},
      {.n = 256, .cp = 64, .smooth = 1, .carrier_hz = -15000.0, .ready_probability = 0.8, .stall_max = 6,
       .lengths = {12, 8}, .lead_in = 640.2, .gap = 2500, .amplitude = 8000.0, .agc = true},
      {.n = 512, .cp = 64, .smooth = 2, .carrier_hz = 12500.0, .ready_probability = 0.6, .stall_max = 4,
       .lengths = {7, 9}, .lead_in = 711.5, .loop_gain = 64},
      {.n = 1024, .cp = 128, .smooth = 1, .carrier_hz = -30000.0, .ready_probability = 0.75, .stall_max = 20,
       .lengths = {6, 5}, .lead_in = 777.1, .loop_gain = 64},
  };
  std::vector<Event> events[NumRx];
  for (int r = 0; r < NumRx; ++r) prepare_packets(bench, r, plans[r], events[r], seed);
  RxAgent& target = bench.rx[1];
  if (soft_reset) {
    target.scoreboard.expected[0].cause = MGO_CAUSE_HOST_ABORT;
    target.scoreboard.renumber_after_close = true;
  }
  bench.reset(10);
  for (int i = 0; i < 16; ++i) bench.tick();
  Corner corner(bench);
  if (!bring_up(bench, {0, 1, 2, 3})) {
    log.take(bench);
    return bench.error;
  }
  int resume = 0, count_base = 0;
  size_t accepted_before = 0;
  if (soft_reset) {
    if (!corner.run([&] { return target.scoreboard.open_symbols() >= 4; }, "rx1 symbol 4")) {
      log.take(bench);
      return bench.error;
    }
    std::printf("[%10llu] rx1 CTRL.SOFT_RESET written after %d symbols, %zu gain steps so far, front-end gain %+d dB, "
                "receivers 0, 2 and 3 have %d, %d and %d symbols of their open packets out\n",
                (unsigned long long)bench.cycle, target.scoreboard.open_symbols(), target.gain_steps.size(),
                target.front_end.gain_db, bench.rx[0].scoreboard.open_symbols(), bench.rx[2].scoreboard.open_symbols(),
                bench.rx[3].scoreboard.open_symbols());
    const size_t steps_before = target.gain_steps.size();
    const int gain_before = target.front_end.gain_db;
    target.streaming = false;
    uint64_t written = 0;
    ApbOp op;
    op.write = true;
    op.addr = MGO_RX_STRIDE + MGO_CTRL;
    op.data = MGO_CTRL_ENABLE_MASK | MGO_CTRL_SOFT_RESET_MASK;
    op.done = [&](uint32_t) { written = bench.cycle; };
    bench.apb_queue.push_back(op);
    if (!corner.run([&] { return written != 0; }, "soft reset write")) {
      log.take(bench);
      return bench.error;
    }

    // Read STATUS back to back, so that an access is under way in the first cycle after the end, with one sample
    // offered throughout
    uint64_t tready_high = 0, last_active = 0, ended = 0;
    accepted_before = target.accept_cycle.size();
    uint32_t status = 0;
    bool offered = false;
    while (bench.error.empty() && !ended) {
      if (bench.cycle > written + 20000) {
        bench.fail("rx1 soft reset still active 20,000 cycles after the write");
        break;
      }
      if (!offered && !get_bits(bench.top->s_axis_tready, 1, 1)) {
        if (target.fifo.empty()) offer_one(target);
        offered = true;
      }
      if (bench.apb_idle())
        bench.read(1, MGO_STATUS, [&](uint32_t value) {
          status = value;
          if (value & MGO_STATUS_SOFT_RESET_MASK) {
            last_active = bench.cycle;
            if ((value & MGO_STATUS_STATE_MASK) != MGO_STATE_SOFT_RESET)
              bench.fail("rx1 STATUS.STATE " + std::to_string(value & MGO_STATUS_STATE_MASK) + " during soft reset");
            if (tready_high) bench.fail("rx1 s_axis_tready high during soft reset");
          } else {
            ended = bench.cycle;
          }
        });
      bench.tick();
      if (!tready_high && get_bits(bench.top->s_axis_tready, 1, 1)) tready_high = bench.cycle;
    }
    if (!bench.error.empty()) {
      log.take(bench);
      return bench.error;
    }
    for (int i = 0; i < 16 && target.accept_cycle.size() == accepted_before; ++i) bench.tick();
    const uint64_t taken = target.accept_cycle.size() > accepted_before ? target.accept_cycle[accepted_before] : 0;
    std::printf("[%10llu] rx1 soft reset over: SOFT_RESET last read set at cycle %llu (%llu after the write), first "
                "read clear at %llu with STATE %u, s_axis_tready high again at %llu, the offered sample taken at %llu\n",
                (unsigned long long)bench.cycle, (unsigned long long)last_active,
                (unsigned long long)(last_active - written), (unsigned long long)ended, status & MGO_STATUS_STATE_MASK,
                (unsigned long long)tready_high, (unsigned long long)taken);
    if (!last_active) bench.fail("rx1 STATUS.SOFT_RESET never read as set");
    if ((status & MGO_STATUS_STATE_MASK) != MGO_STATE_LISTEN) bench.fail("rx1 not in LISTEN after the soft reset");
    if (!offered || !taken || taken <= last_active || taken > ended + 2)
      bench.fail("rx1 offered sample not taken in the first cycles after the soft reset ended");

    // A write in the cycle after, then the gain: every step of the aborted packet undone
    bench.write(1, MGO_DET_THRESH,
                MGO_FIELD_SET(MGO_DET_THRESH_THRESHOLD, DetThreshold) |
                    MGO_FIELD_SET(MGO_DET_THRESH_REARM_THRESHOLD, DetRearm));
    bench.check(1, MGO_CTRL, MGO_CTRL_ENABLE_MASK, MGO_CTRL_ENABLE_MASK);
    if (!bench.run_until([&] { return bench.apb_idle(); }, "accesses after the soft reset")) {
      log.take(bench);
      return bench.error;
    }
    int net = 0;
    for (const RxAgent::GainStep& step : target.gain_steps) net += step.step;
    std::printf("rx1: %zu gain steps before the soft reset (front-end gain %+d dB), %zu after it, front-end gain now "
                "%+d dB\n",
                steps_before, gain_before, target.gain_steps.size() - steps_before, target.front_end.gain_db);
    if (gain_before == 0) bench.fail("rx1 no gain step before the soft reset, so the case is not reached");
    if (net != 0) bench.fail("rx1 gain steps net " + std::to_string(net) + " dB after a soft reset in mid-packet");
    resume = int(target.fed.size());
    count_base = int(accepted_before);
    bench.start_stream(1);
  }
  if (!corner.traffic()) {
    log.take(bench);
    return bench.error;
  }
  std::printf("[%10llu] all closing records received\n", (unsigned long long)bench.cycle);
  for (int r : {0, 2, 3}) check_events(bench, r, events[r]);
  if (soft_reset) {
    const PacketResult& aborted = target.scoreboard.results.at(0);
    std::printf("rx1: aborted packet closed after %u symbols, %u tones\n", aborted.record.symbols, aborted.record.tones);
    check_packet_numerics(bench, 1, 1, events[1][1].packet, resume, events[1][1].offset(target), 0.5, false, {},
                          nullptr, count_base);
    if (target.front_end.gain_db != 0) bench.fail("rx1 gain not back at 0 dB");
  } else {
    check_events(bench, 1, events[1]);
  }
  check_extra(bench);
  check_record_counters(bench);
  log.take(bench);
  return bench.error;
}

// Soft reset of one receiver while three receive, compared with a run without it
int test_soft_reset_isolation(uint64_t seed) {
  StreamLog with, without;
  std::printf("== run with the soft reset of rx1\n");
  const std::string first = run_soft_reset(seed, true, with);
  std::printf("== run without the soft reset\n");
  const std::string second = run_soft_reset(seed, false, without);
  std::string error = !first.empty() ? "run with the soft reset: " + first
                                     : (!second.empty() ? "run without the soft reset: " + second : "");
  if (error.empty()) error = compare_streams(with, without, {0, 2, 3});
  if (error.empty()) {
    std::printf("PASS soft_reset_isolation\n");
    return 0;
  }
  std::printf("FAIL soft_reset_isolation: %s\n", error.c_str());
  return 1;
}

// rst_n in the middle of a packet on one receiver while all four receive, then a fresh start
int test_rst_n_mid_packet(uint64_t seed) {
  Bench bench(seed);
  bench.watchdog = 1500000;
  const RxPlan plans[NumRx] = {
      {.n = 128, .cp = 32, .carrier_hz = 15000.0, .ready_probability = 0.6, .stall_max = 16, .lengths = {8, 8, 8},
       .lead_in = 600.37},
      {.n = 256, .cp = 64, .smooth = 1, .carrier_hz = -9000.0, .ready_probability = 0.7, .stall_max = 8,
       .lengths = {8, 8}, .lead_in = 650.5},
      {.n = 512, .cp = 64, .smooth = 2, .carrier_hz = 26000.0, .ready_probability = 0.8, .stall_max = 6,
       .lengths = {10, 6}, .lead_in = 702.2, .amplitude = 8000.0, .agc = true},
      {.n = 1024, .cp = 128, .smooth = 1, .carrier_hz = -20000.0, .ready_probability = 0.75, .stall_max = 12,
       .lengths = {6, 6}, .lead_in = 744.8, .loop_gain = 64},
  };
  std::vector<Event> events[NumRx];
  for (int r = 0; r < NumRx; ++r) prepare_packets(bench, r, plans[r], events[r], seed);
  bench.reset(10);
  for (int i = 0; i < 16; ++i) bench.tick();
  Corner corner(bench);
  RxAgent& target = bench.rx[2];
  if (!bring_up(bench, {0, 1, 2, 3}) ||
      !corner.run([&] { return target.scoreboard.open_symbols() >= 3; }, "rx2 symbol 3"))
    return finish(bench, "rst_n_mid_packet");

  // Packets closed so far must pass, then rst_n with a sample offered on every receiver
  std::printf("[%10llu] rst_n asserted with rx2 after 3 symbols of its first packet and gain steps", (unsigned long long)bench.cycle);
  for (const RxAgent::GainStep& step : target.gain_steps) std::printf(" %+d", step.step);
  std::printf(", the others with");
  for (int r : {0, 1, 3})
    std::printf(" %zu closed and %d symbols open%s", bench.rx[r].scoreboard.results.size(),
                bench.rx[r].scoreboard.open_symbols(), r == 3 ? "\n" : ",");
  for (int r = 0; r < NumRx; ++r) check_events(bench, r, events[r]);
  // The front ends return to their reference gain while rst_n is low, as the interface requires of them
  const int gain_before = target.front_end.gain_db;
  std::vector<size_t> log_from(NumRx);
  for (int r = 0; r < NumRx; ++r) {
    RxAgent& a = bench.rx[r];
    a.restart();
    a.fifo.push_back(0x7FFF8000u + uint32_t(r));
  }
  bench.reset(5);
  for (int r = 0; r < NumRx; ++r) log_from[r] = bench.rx[r].output_log.size();

  // First cycle after the release: an APB write and read that must wait for the synchronizer, samples offered
  std::printf("[%10llu] rst_n released, APB write and read and a sample on every input in the first cycle\n",
              (unsigned long long)bench.cycle);
  const uint32_t marker = 0x0A5C3000u;
  bench.write(0, MGO_DET_THRESH, marker);
  bench.check(0, MGO_DET_THRESH, marker);
  for (int r = 0; r < NumRx; ++r) {
    bench.check(r, MGO_FFT_CFG, MGO_FFT_CFG_RESET);
    bench.check(r, MGO_AGC_CFG, MGO_AGC_CFG_RESET);
    bench.check(r, MGO_CTRL, 0);
    bench.check(r, MGO_STATUS, MGO_STATE_DISABLED | MGO_STATUS_TABLE_OPEN_MASK);
    bench.check(r, MGO_COUNT_PKT, 0);
    bench.check(r, MGO_COUNT_ABORT, 0);
    bench.check(r, MGO_COUNT_TRIGGER, 0);
    bench.check(r, MGO_IRQ_STATUS, 0);
  }
  const uint64_t released = bench.cycle;
  bench.run_until([&] { return bench.apb_idle() && bench.cycle > released + 64; }, "reads after rst_n");
  for (int r = 0; r < NumRx; ++r) {
    if (bench.rx[r].fifo.size() != 1) bench.fail("rx" + std::to_string(r) + " accepted a sample while disabled");
    bench.rx[r].fifo.clear();
  }
  std::printf("rx2: front-end gain %+d dB before rst_n, back at its reference with rst_n, %zu steps requested during "
              "and after the reset\n",
              gain_before, target.gain_steps.size());
  if (gain_before == 0) bench.fail("rx2 no gain step before rst_n, so the case is not reached");
  if (!target.gain_steps.empty()) bench.fail("rx2 gain step requested around rst_n, where no restore is due");
  if (!bench.error.empty()) return finish(bench, "rst_n_mid_packet");

  // Fresh traffic on all four
  const RxPlan again[NumRx] = {
      {.n = 256, .cp = 32, .carrier_hz = -12000.0, .ready_probability = 0.8, .stall_max = 4, .lengths = {7, 9},
       .lead_in = 500.0},
      {.n = 128, .cp = 32, .carrier_hz = 30000.0, .ready_probability = 0.8, .stall_max = 6, .lengths = {6, 6},
       .lead_in = 560.3},
      {.n = 512, .cp = 64, .smooth = 2, .carrier_hz = 26000.0, .ready_probability = 0.8, .stall_max = 6,
       .lengths = {8}, .lead_in = 702.2, .amplitude = 8000.0, .agc = true},
      {.n = 1024, .cp = 256, .smooth = 1, .carrier_hz = -20000.0, .ready_probability = 0.75, .stall_max = 12,
       .lengths = {5}, .lead_in = 744.8, .loop_gain = 64},
  };
  std::vector<Event> fresh[NumRx];
  for (int r = 0; r < NumRx; ++r) prepare_packets(bench, r, again[r], fresh[r], seed + 5);
  const size_t steps_after_reset = target.gain_steps.size();
  if (!bring_up(bench, {0, 1, 2, 3}) || !corner.traffic()) return finish(bench, "rst_n_mid_packet");
  std::printf("[%10llu] all closing records received\n", (unsigned long long)bench.cycle);
  for (int r = 0; r < NumRx; ++r) check_events(bench, r, fresh[r]);
  int net = 0;
  for (size_t i = steps_after_reset; i < target.gain_steps.size(); ++i) net += target.gain_steps[i].step;
  std::printf("rx2: gain steps after rst_n net %+d dB, front-end gain %+d dB at the end\n", net, target.front_end.gain_db);
  if (net != 0 || target.front_end.gain_db != 0) bench.fail("rx2 gain steps after rst_n do not net to zero");
  if (target.gain_steps.size() == steps_after_reset) bench.fail("rx2 no gain step after rst_n, so the AGC was not exercised");
  check_extra(bench);
  check_record_counters(bench, log_from);
  return finish(bench, "rst_n_mid_packet");
}

// Header decoder that is slow or loses a result while a newer packet is taken in TRACK
// Receiver 0 (N = 128, CP = 32, H = 2) carries the case, the other three ordinary traffic.
enum class LateHeader { Lost, End, Preempted, Overrun };

// Move the second event so that its trigger falls in the middle of the first packet's data window 3 on receiver 0,
// and return the model's reception of the first packet
ModelPacket aim_at_window3(Bench& bench, const RxPlan& plan, std::vector<Event>& e, uint64_t seed, bool report) {
  RxAgent& a = bench.rx[0];
  const int n = plan.n, symbol = plan.n + plan.cp;
  const ModelPacket first = model_receive(front_end_samples(a.received.samples), std::max(0, int(e[0].start) - 150),
                                          e[0].length, a.air, model_config(a));
  const int aim = first.data_start + 3 * symbol + n / 2;
  e[1].gap += aim - e[1].trigger;
  if (report)
    std::printf("rx0: data window 0 of A at %d, window 3 from %d to %d, B moved to a gap of %.0f samples to trigger "
                "near %d\n",
                first.data_start, first.data_start + 3 * symbol, first.data_start + 3 * symbol + n - 1, e[1].gap, aim);
  prepare_events(bench, 0, plan, e, seed);
  return first;
}

// Note the first packet whose header leaves receiver 0 before any result, and its cycle
void watch_first_header(Bench& bench, int& first_id, uint64_t& header_done,
                        std::function<void(int)> then = nullptr) {
  RxAgent& a = bench.rx[0];
  const auto decoder = a.scoreboard.on_header_done;
  a.scoreboard.on_header_done = [&bench, &a, &first_id, &header_done, decoder, then](int pkt) {
    decoder(pkt);
    if (a.scoreboard.results.size() != 0 || first_id >= 0) return;
    first_id = pkt;
    header_done = bench.cycle;
    if (then) then(pkt);
  };
}

// Check the record of packet A on receiver 0 against the model's reception of it
void check_record_a(Bench& bench, const SeenRecord& record, const ModelPacket& model, const RxPlan& plan, int cause) {
  RecordExpect want{.cause = cause, .n = plan.n, .carrier_hz = plan.carrier_hz, .fine = true};
  want.model_noise = model.noise;
  want.power_low = model.power_low;
  want.power_high = model.power_high;
  want.window = model.window_start + 2 * plan.n + plan.cp;
  check_record(bench, 0, record, want, "A");
}

int run_late_header(uint64_t seed, LateHeader kind, const char* name) {
  Bench bench(seed);
  bench.watchdog = 1500000;
  const RxPlan others[3] = {
      {.n = 256, .cp = 64, .smooth = 1, .carrier_hz = 14000.0, .ready_probability = 0.8, .stall_max = 6,
       .lengths = {8, 6}, .lead_in = 655.9},
      {.n = 512, .cp = 64, .smooth = 2, .carrier_hz = -27000.0, .ready_probability = 0.7, .stall_max = 6,
       .lengths = {6, 5}, .lead_in = 690.4, .loop_gain = 64},
      {.n = 1024, .cp = 128, .smooth = 1, .carrier_hz = 23000.0, .ready_probability = 0.75, .stall_max = 12,
       .lengths = {5}, .lead_in = 744.8},
  };
  std::vector<Event> events[NumRx];
  for (int r = 1; r < NumRx; ++r) prepare_packets(bench, r, others[r - 1], events[r], seed);
  const RxPlan plan{.n = 128, .cp = 32, .carrier_hz = -18000.0, .ready_probability = 0.8, .stall_max = 6,
                    .lead_in = 610.2};
  const int h = HeaderSymbols, symbol = plan.n + plan.cp;
  const int announced = kind == LateHeader::Preempted ? 5 : h;
  RxAgent& a = bench.rx[0];
  std::vector<Event>& e = events[0];
  if (kind == LateHeader::Lost) {
    e = {{.length = h, .cause = MGO_CAUSE_HEADER_TIMEOUT, .answer = {Answer::None}},
         {.length = 4, .gap = 100.0},
         {.length = 6, .gap = 400.0}};
    prepare_events(bench, 0, plan, e, seed);
  } else if (kind == LateHeader::Overrun) {
    e = {{.length = h, .cause = MGO_CAUSE_HEADER_TIMEOUT, .answer = {Answer::None}}, {.length = 4, .gap = 400.0}};
    prepare_events(bench, 0, plan, e, seed);
  } else {
    // Move B so that its trigger falls in the capture of A's window 3, after the header windows
    e = {{.length = h, .cause = kind == LateHeader::End ? MGO_CAUSE_END : MGO_CAUSE_PREEMPTED,
          .answer = {Answer::None}},
         {.length = 4, .gap = 200.0}};
    prepare_events(bench, 0, plan, e, seed);
    aim_at_window3(bench, plan, e, seed, true);
  }
  if (!bench.error.empty()) return finish(bench, name);

  // A foreign result ahead of the lost one, two ids away so that it never names B
  int first_id = -1;
  uint64_t header_done = 0;
  watch_first_header(bench, first_id, header_done, [&](int pkt) {
    if (kind == LateHeader::Lost) a.replies.push_back({bench.cycle + uint64_t(a.decoder_delay), (pkt + 2) & 3, 4});
  });

  bench.reset(10);
  for (int i = 0; i < 16; ++i) bench.tick();
  Corner corner(bench);
  const bool zero_timeout = kind == LateHeader::Lost;
  if (!bring_up_with(bench, {0, 1, 2, 3}, [&](int r) {
        if (r == 0 && zero_timeout) bench.write(0, MGO_HDR_TIMEOUT, 0);
      }))
    return finish(bench, name);
  std::printf("[%10llu] rx0 HDR_TIMEOUT %s\n", (unsigned long long)bench.cycle, zero_timeout ? "0" : "at reset");

  // Commit while A waits, so that COMMIT_PENDING must clear once the receiver is idle again
  corner.at("rx0 header of A out, CTRL.COMMIT written", [&] { return header_done != 0; },
            [&] {
              bench.write(0, MGO_CTRL, MGO_CTRL_ENABLE_MASK | MGO_CTRL_COMMIT_MASK);
              bench.check(0, MGO_STATUS, MGO_STATUS_COMMIT_PENDING_MASK, MGO_STATUS_COMMIT_PENDING_MASK);
            });

  // Follow the state from A's header on, and answer A once B has been taken
  uint32_t last_state = MGO_STATE_LISTEN;
  size_t last_track = 0, taken = 0, answered = 0;
  bool listen_seen = false;
  corner.watch(0, [&](uint32_t value) {
    if (!header_done) return false;
    const uint32_t state = value & MGO_STATUS_STATE_MASK;
    const size_t samples = a.accept_cycle.size();
    if (state != last_state)
      std::printf("[%10llu] rx0 STATUS.STATE %u after %zu samples\n", (unsigned long long)bench.cycle, state, samples);
    last_state = state;
    if (state == MGO_STATE_TRACK && !taken) last_track = samples;
    if (state == MGO_STATE_LISTEN && !taken) listen_seen = true;
    if (state == MGO_STATE_ACQUIRE && !taken) {
      taken = samples;
      if (kind != LateHeader::Lost) {
        answered = samples;
        a.replies.push_back({bench.cycle + 16, first_id, announced, true});
        std::printf("[%10llu] rx0 A answered with length %d after %zu samples\n", (unsigned long long)bench.cycle,
                    announced, samples);
      }
    }
    return taken != 0;
  });
  if (!corner.traffic()) return finish(bench, name);
  std::printf("[%10llu] all closing records received\n", (unsigned long long)bench.cycle);

  // Order and timing of A's record against B's LTS2 window
  const std::vector<SeenRecord> records = seen_records(a);
  const std::vector<PacketResult>& results = a.scoreboard.results;
  if (results.size() < 2 || records.size() < 2) {
    bench.fail("rx0 fewer than two closing records");
    return finish(bench, name);
  }
  const int64_t window_b = int64_t(results[1].record.window_start);
  const int64_t lts2_last = window_b - plan.cp - 1;
  const int64_t window3 = int64_t(results[0].record.window_start) + 3 * symbol;
  std::printf("rx0: A id %d, STATE TRACK last read after %zu samples, ACQUIRE first read after %zu, A's window 3 "
              "from %lld, B's window 0 at %lld, its LTS2 window ends at %lld, A's record at cycle %llu with %u "
              "symbols\n",
              first_id, last_track, taken, (long long)window3, (long long)window_b, (long long)lts2_last,
              (unsigned long long)records[0].cycle, records[0].symbols);
  if (!taken) bench.fail("rx0 no take seen after A's header, case not reached");
  if (lts2_last < 0 || lts2_last >= int64_t(a.accept_cycle.size())) {
    bench.fail("rx0 B's LTS2 window outside the stream");
  } else if (kind == LateHeader::Lost) {
    const uint64_t captured = a.accept_cycle[size_t(lts2_last)];
    std::printf("rx0: A's record %lld cycles after the last sample of B's LTS2 window was accepted\n",
                (long long)(int64_t(records[0].cycle) - int64_t(captured)));
    if (records[0].cycle <= captured) bench.fail("rx0 A closed before B's LTS2 window was captured");
    if (results[1].symbol_end_cycle.empty() || records[0].cycle >= results[1].symbol_end_cycle[0])
      bench.fail("rx0 A's record not ahead of B's tones");
  } else if (kind == LateHeader::Overrun) {
    // Window 4 needs the buffer that holds symbol H, long before B triggers
    const uint64_t needed = a.accept_cycle.at(size_t(window3 + symbol));
    std::printf("rx0: A's record %lld cycles after the first sample of its window 4 was accepted\n",
                (long long)(int64_t(records[0].cycle) - int64_t(needed)));
    if (records[0].cycle <= needed) bench.fail("rx0 A closed before its window 4 had to start");
    if (taken && records[0].cycle >= a.accept_cycle.at(taken - 1))
      bench.fail("rx0 A's record after B was taken");
    if (!listen_seen) bench.fail("rx0 never in LISTEN between A's header and B's trigger");
  } else {
    if (int64_t(last_track) < window3)
      bench.fail("rx0 take seen before A's window 3 started (last TRACK read after " + std::to_string(last_track) +
                 " samples), case not reached");
    if (int64_t(answered) >= lts2_last) bench.fail("rx0 A answered after B's LTS2 window, case not reached");
  }

  // A's header symbols and record against the model
  const ModelPacket model =
      check_packet_numerics(bench, 0, 0, e[0].packet, std::max(0, int(e[0].start) - 150), plan.carrier_hz, 0.5,
                            false)
          .model;
  check_record_a(bench, records[0], model, plan, e[0].cause);
  for (int r = 0; r < NumRx; ++r) check_events(bench, r, events[r]);

  // The commit made while A waited is applied
  if (bench.error.empty() && wait_status(bench, 0, MGO_STATUS_COMMIT_PENDING_MASK, 0, "COMMIT_PENDING clear"))
    std::printf("[%10llu] rx0 COMMIT_PENDING clear\n", (unsigned long long)bench.cycle);
  check_extra(bench);
  check_record_counters(bench);
  return finish(bench, name);
}

int test_late_header_lost(uint64_t seed) { return run_late_header(seed, LateHeader::Lost, "late_header_lost"); }
int test_late_header_end(uint64_t seed) { return run_late_header(seed, LateHeader::End, "late_header_end"); }
int test_late_header_overrun(uint64_t seed) {
  return run_late_header(seed, LateHeader::Overrun, "late_header_overrun");
}
int test_late_header_preempted(uint64_t seed) {
  return run_late_header(seed, LateHeader::Preempted, "late_header_preempted");
}
