// Host abort swept across a packet's last symbol

// Outcome of one packet of the sweep, read from the beats that left
struct SweepOutcome {
  int offset = 0;            // write completion after the first tone of the last symbol, in cycles
  int64_t write_cycle = -1;
  int64_t first_tone = -1;   // cycle of the first tone of the last symbol
  int64_t last_data = -1;    // cycle of the last data tone in output order, when it left
  int tones = 0;
  int full_symbols = 0;      // symbols with every data tone
  int marked_symbols = 0;    // of them, with LAST_TONE on the last tone
  bool record = false;
  bool end = false;
  int cause = -1;
  uint32_t record_tones = 0;
  uint32_t record_symbols = 0;
  std::string problem;
};

// Read a receiver's tones and its first closing record that follows a tone
SweepOutcome sweep_outcome(const RxAgent& a, int length) {
  SweepOutcome out;
  const int per_symbol = int(a.air.data_bins.size());
  const int last_bin = a.air.data_bins.back();
  int in_symbol = 0;
  int beat_index = 0;
  for (const Beat& beat : a.output_log) {
    const Tuser user = Tuser::decode(beat.user);
    if (!user.end_record && !user.abort_record) {
      if (user.first_tone) in_symbol = 0;
      ++in_symbol;
      ++out.tones;
      if (user.first_tone && !user.first_symbol && out.full_symbols == length - 1) out.first_tone = int64_t(beat.cycle);
      if (user.bin == last_bin && out.full_symbols == length - 1) out.last_data = int64_t(beat.cycle);
      if (in_symbol == per_symbol) {
        ++out.full_symbols;
        if (user.last_tone) ++out.marked_symbols;
      }
      continue;
    }
    if (out.tones == 0) continue;
    if (beat_index == 0) {
      out.record = true;
      out.end = user.end_record;
      out.record_tones = uint32_t(beat.data);
      out.record_symbols = uint32_t(beat.data >> 32 & 0xFFFF);
    }
    if (beat_index == 1) out.cause = int(beat.data >> 32 & 0xF);
    if (beat.last) break;
    ++beat_index;
  }

  // Judge the packet by the rules of the closing records
  char text[200];
  if (!out.record) {
    out.problem = "no closing record";
  } else if (out.marked_symbols != out.full_symbols) {
    std::snprintf(text, sizeof text, "%d of %d symbols with all their tones carry LAST_TONE", out.marked_symbols,
                  out.full_symbols);
    out.problem = text;
  } else if (out.record_tones != uint32_t(out.tones) || out.record_symbols != uint32_t(out.full_symbols)) {
    std::snprintf(text, sizeof text, "record beat 0 counts %u tones and %u symbols, %d tones and %d symbols left",
                  out.record_tones, out.record_symbols, out.tones, out.full_symbols);
    out.problem = text;
  } else if (out.end != (out.full_symbols == length)) {
    std::snprintf(text, sizeof text, "%s record (cause %d) after %d of %d symbols", out.end ? "end" : "abort",
                  out.cause, out.full_symbols, length);
    out.problem = text;
  } else if (!out.end && out.cause != int(MGO_CAUSE_HOST_ABORT)) {
    std::snprintf(text, sizeof text, "abort record with cause %d", out.cause);
    out.problem = text;
  }
  return out;
}

// Sweep CTRL.ABORT cycle by cycle over the last tones of the last symbol, N = 128, H = 1, L_pkt = 2
// The test air interface ends its data tones at bin N/2 - 13, so the equalizer scans null bins after the last
// data tone. Four receivers take one offset each per round, and each round starts from reset. A failed check
// of the scoreboard ends only its receiver's packet, so that every offset of the round is reported.
int test_abort_sweep(uint64_t seed) {
  constexpr int Length = 2, First = 60, Last = 131;
  constexpr uint64_t Silence = 20000;
  std::vector<SweepOutcome> outcomes;
  std::string fatal;
  for (int round = 0; First + round * NumRx <= Last && fatal.empty(); ++round) {
    Bench bench(seed + round);
    bench.watchdog = 400000;
    bench.progress_step = 1000000;
    SweepOutcome points[NumRx];
    bool pushed[NumRx] = {};
    size_t scanned[NumRx] = {};
    for (int r = 0; r < NumRx; ++r) {
      points[r].offset = First + round * NumRx + r;

      // Stagger the receivers so that no two aborts meet on the APB
      prepare(bench, r,
              {.n = 128, .cp = 16, .carrier_hz = 12000.0 - 6000.0 * r, .snr_db = 24.0, .lengths = {Length},
               .lead_in = 600.3 + 300.0 * r, .header_symbols = 1},
              seed * 100 + round);
      bench.rx[r].scoreboard.verbose = false;
    }
    if (!bench.error.empty()) {
      fatal = bench.error;
      break;
    }
    if (round == 0) {
      const AirInterface& air = bench.rx[0].air;
      int trailing = 0;
      for (int bin = air.data_bins.back() + 1; bin < air.n / 2; ++bin) trailing += air.kind[bin] == KindNull;
      std::printf("N %d, %zu data tones, last data tone in output order bin %d, then %d null bins; CTRL.ABORT %d to "
                  "%d cycles after the first tone of symbol %d\n",
                  air.n, air.data_bins.size(), air.data_bins.back(), trailing, First, Last, Length - 1);
    }
    bench.reset(10);
    for (int i = 0; i < 16; ++i) bench.tick();
    if (!bring_up(bench, {0, 1, 2, 3})) {
      fatal = bench.error;
      break;
    }

    std::vector<std::string> errors;
    while (true) {
      // Keep scoreboard failures and go on, stop on anything else
      if (!bench.error.empty()) {
        bool from_scoreboard = false;
        for (const RxAgent& a : bench.rx) from_scoreboard |= bench.error == a.scoreboard.error;
        if (!from_scoreboard) {
          fatal = bench.error;
          break;
        }
        if (std::find(errors.begin(), errors.end(), bench.error) == errors.end()) errors.push_back(bench.error);
        bench.error.clear();
      }

      bool done = true;
      for (int r = 0; r < NumRx; ++r) {
        RxAgent& a = bench.rx[r];
        Scoreboard& sb = a.scoreboard;

        // Expect the end record once every symbol has left, an abort record after a partial packet
        const int symbols = sb.open_symbols();
        const size_t next = std::min(sb.results.size(), sb.expected.size() - 1);
        sb.expected[next].cause = symbols >= 1 && symbols < Length ? MGO_CAUSE_HOST_ABORT : MGO_CAUSE_END;

        // Find the first tone of the last symbol
        for (; scanned[r] < a.output_log.size(); ++scanned[r]) {
          const Beat& beat = a.output_log[scanned[r]];
          const Tuser user = Tuser::decode(beat.user);
          if (points[r].first_tone < 0 && user.first_tone && !user.first_symbol && !user.end_record &&
              !user.abort_record)
            points[r].first_tone = int64_t(beat.cycle);
        }

        // Queue the write so that its access completes at the offset
        if (points[r].first_tone >= 0 && !pushed[r] &&
            int64_t(bench.cycle) + 1 >= points[r].first_tone + points[r].offset) {
          pushed[r] = true;
          ApbOp op;
          op.write = true;
          op.addr = uint32_t(r) * MGO_RX_STRIDE + MGO_CTRL;
          op.data = MGO_CTRL_ENABLE_MASK | MGO_CTRL_ABORT_MASK;
          op.done = [&bench, &points, r](uint32_t) { points[r].write_cycle = int64_t(bench.cycle); };
          bench.apb_queue.push_back(op);
        }
        const bool closed = sb.done() || !sb.error.empty();
        if (!a.input_done() || !closed || bench.cycle < std::max(a.input_end_cycle, a.last_beat_cycle) + 2000)
          done = false;
        if (a.input_done() && !closed && bench.cycle > std::max(a.input_end_cycle, a.last_beat_cycle) + Silence)
          bench.fail("rx" + std::to_string(r) + " output silent for " + std::to_string(Silence) +
                     " cycles after the input ended, packet not closed");
      }
      if (done || !fatal.empty()) break;
      if (bench.cycle >= bench.watchdog) {
        fatal = "watchdog at cycle " + std::to_string(bench.cycle) + " in round " + std::to_string(round);
        break;
      }
      bench.tick();
    }
    if (!fatal.empty()) break;

    // One row per receiver
    for (int r = 0; r < NumRx; ++r) {
      SweepOutcome out = sweep_outcome(bench.rx[r], Length);
      out.offset = points[r].offset;
      out.write_cycle = points[r].write_cycle;
      if (out.write_cycle < 0) {
        out.problem = "CTRL.ABORT never written";
      } else if (out.write_cycle - points[r].first_tone != out.offset) {
        out.problem = "CTRL.ABORT completed " + std::to_string(out.write_cycle - points[r].first_tone) +
                      " cycles after the first tone, planned " + std::to_string(out.offset);
      }
      if (out.problem.empty())
        for (const std::string& error : errors)
          if (error.rfind("rx" + std::to_string(r) + " ", 0) == 0) out.problem = error;
      const std::string after_last =
          out.last_data < 0 ? "not left" : std::to_string(out.write_cycle - out.last_data) + " cycles";
      std::printf("abort sweep: offset %3d, write after the last data tone %9s, %3d tones, %d of %d full symbols "
                  "with LAST_TONE, %s record cause %d, beat 0 %u tones %u symbols: %s\n",
                  out.offset, after_last.c_str(), out.tones, out.marked_symbols, out.full_symbols,
                  out.end ? "end" : "abort", out.cause, out.record_tones, out.record_symbols,
                  out.problem.empty() ? "ok" : out.problem.c_str());
      std::fflush(stdout);
      outcomes.push_back(out);
    }
  }

  // Summary over every offset
  int ends = 0, aborts = 0;
  std::vector<int> failed;
  for (const SweepOutcome& out : outcomes) {
    (out.end ? ends : aborts) += 1;
    if (!out.problem.empty()) failed.push_back(out.offset);
  }
  std::printf("abort sweep: %zu offsets, %d end records, %d abort records, %zu failed\n", outcomes.size(), ends, aborts,
              failed.size());
  if (!fatal.empty()) {
    std::printf("FAIL abort_sweep: %s\n", fatal.c_str());
    return 1;
  }
  if (!failed.empty()) {
    std::string list;
    for (int offset : failed) list += (list.empty() ? "" : " ") + std::to_string(offset);
    const SweepOutcome& first = *std::find_if(outcomes.begin(), outcomes.end(),
                                              [](const SweepOutcome& out) { return !out.problem.empty(); });
    std::printf("FAIL abort_sweep: offsets %s; first at %d: %s\n", list.c_str(), first.offset, first.problem.c_str());
    return 1;
  }
  std::printf("PASS abort_sweep\n");
  return 0;
}
