// Output scoreboard of one receiver
#pragma once

#include <cstdint>
#include <cstdio>
#include <functional>
#include <string>
#include <vector>

#include "air.h"
#include "fft.h"

// tuser fields
struct Tuser {
  int bin, first_tone, last_tone, header, first_symbol, end_record, abort_record, pkt;
  static Tuser decode(uint32_t value) {
    return {int(value & 0x3FF),        int(value >> 10 & 1), int(value >> 11 & 1), int(value >> 12 & 1),
            int(value >> 13 & 1),      int(value >> 14 & 1), int(value >> 15 & 1), int(value >> 16 & 3)};
  }
};

struct Beat {
  uint64_t data;
  uint32_t user;
  bool last;
  uint64_t cycle;
};

// Closing record as seen on the output
struct Record {
  uint32_t tones = 0;
  uint32_t symbols = 0;
  int32_t coarse = 0;
  int cause = -1;
  int32_t fine = 0;
  uint32_t power = 0;
  uint32_t noise = 0;
  uint32_t window_start = 0;  // input samples from enable to data window 0
  bool end = false;
  int pkt = 0;
};

// What a packet is expected to produce
struct Expectation {
  int length = 0;
  int cause = 0;  // closing cause
};

struct PacketResult {
  int pkt = -1;
  Record record;
  std::vector<std::vector<cplx>> tones;
  std::vector<std::vector<int>> reliability;
  std::vector<uint64_t> symbol_end_cycle;
  uint64_t header_cycle = 0;
};

class Scoreboard {
 public:
  int rx = 0;
  const AirInterface* air = nullptr;
  int header_symbols = 1;
  std::vector<Expectation> expected;
  std::vector<PacketResult> results;
  std::string error;
  std::function<void(int pkt)> on_header_done;  // called when the last header tone leaves
  bool verbose = true;
  int extra_records = 0;
  int max_extra_records = 1;
  std::vector<int> extra_causes;
  bool renumber_after_close = false;  // packet numbering may restart after the next closing record

  // Allowed first data windows of each sent packet on a multipath channel, in input samples
  struct WindowLimit {
    double packet_start;
    double symbol_start;  // first path's data symbol 0
    double earliest;
    double latest;
  };
  std::vector<WindowLimit> window_limits;
  int windows_checked = 0;
  std::vector<std::string> window_errors;  // reported when the run finishes, so that every window is seen

  static constexpr int RecordBeats = 6;

  int open_symbols() const { return open ? symbol : 0; }

  void reset_position() {
    symbol = 0;
    tone = 0;
    beat = 0;
    in_record = false;
  }

  void fail(const std::string& text) {
    if (error.empty()) error = "rx" + std::to_string(rx) + " packet " + std::to_string(results.size()) + ": " + text;
  }

  bool done() const { return results.size() >= expected.size() && !open; }

  void accept(const Beat& beat_in) {
    const Tuser user = Tuser::decode(beat_in.user);
    const bool beyond = results.size() >= expected.size();
    const Expectation want = beyond ? Expectation{0, -1} : expected[results.size()];
    if (!open) {
      open = true;
      current = PacketResult();
      current.pkt = user.pkt;
      if (last_pkt >= 0 && user.pkt != ((last_pkt + 1) & 3))
        fail("packet number " + std::to_string(user.pkt) + " after " + std::to_string(last_pkt));
      reset_position();
    }
    if (user.pkt != current.pkt) fail("packet number changed within a packet");
    const bool record_beat = user.end_record || user.abort_record;
    const int tones_per_symbol = int(air->data_bins.size());

    // Tone beat
    if (!record_beat) {
      if (in_record) return fail("tone beat inside a closing record");
      if (beyond) return fail("tone after the last expected packet (tuser " + hex(beat_in.user) + ")");
      if (symbol >= want.length) return fail("tone beyond the expected " + std::to_string(want.length) + " symbols");
      const int bin = air->data_bins[tone];
      const std::string where = "symbol " + std::to_string(symbol) + " tone " + std::to_string(tone) + ": ";
      if (user.bin != bin) return fail(where + "bin " + std::to_string(user.bin) + ", expected " + std::to_string(bin));
      if (user.first_tone != (tone == 0)) return fail(where + "FIRST_TONE " + std::to_string(user.first_tone));
      if (user.last_tone != (tone == tones_per_symbol - 1))
        return fail(where + "LAST_TONE " + std::to_string(user.last_tone));
      if (user.header != (symbol < header_symbols)) return fail(where + "HEADER " + std::to_string(user.header));
      if (user.first_symbol != (symbol == 0)) return fail(where + "FIRST_SYMBOL " + std::to_string(user.first_symbol));
      if (beat_in.last) return fail(where + "tlast on a tone");
      if (tone == 0) {
        current.tones.emplace_back();
        current.reliability.emplace_back();
      }
      const int16_t re = int16_t(beat_in.data & 0xFFFF);
      const int16_t im = int16_t(beat_in.data >> 16 & 0xFFFF);
      current.tones.back().push_back(cplx(re, im) / 4096.0);
      current.reliability.back().push_back(int(beat_in.data >> 32 & 0xFFFF));
      if (++tone == tones_per_symbol) {
        current.symbol_end_cycle.push_back(beat_in.cycle);
        tone = 0;
        ++symbol;
        if (symbol == header_symbols) {
          current.header_cycle = beat_in.cycle;
          if (on_header_done) on_header_done(current.pkt);
        }
      }
      return;
    }

    // Record beat
    if (!in_record) {
      in_record = true;
      if (tone != 0 && user.end_record)
        return fail("end record after a partial symbol (" + std::to_string(tone) + " tones)");
    }
    const std::string where = "record beat " + std::to_string(beat) + ": ";
    if (user.bin != beat) return fail(where + "BIN " + std::to_string(user.bin));
    if (user.end_record == user.abort_record)
      return fail(where + "END_RECORD and ABORT_RECORD both " + std::to_string(user.end_record));
    if (user.first_tone || user.last_tone || user.header || user.first_symbol)
      return fail(where + "tone flags set (tuser " + hex(beat_in.user) + ")");
    if (beat_in.last != (beat == RecordBeats - 1)) return fail(where + "tlast " + std::to_string(beat_in.last));
    Record& rec = current.record;
    rec.end = user.end_record;
    rec.pkt = user.pkt;
    const uint32_t low = uint32_t(beat_in.data);
    const uint32_t high = uint32_t(beat_in.data >> 32 & 0xFFFF);
    switch (beat) {
      case 0:
        rec.tones = low;
        rec.symbols = high;
        break;
      case 1:
        rec.coarse = int32_t(low);
        rec.cause = int(high & 0xF);
        if (high >> 4) fail(where + "bits 47:36 not zero");
        break;
      case 2:
        rec.fine = int32_t(low);
        break;
      case 3:
        rec.power = low;
        break;
      case 4:
        rec.noise = low;
        break;
      default:
        rec.window_start = low;
        break;
    }
    if (beat >= 2 && high != 0) fail(where + "bits 47:32 not zero");
    if (++beat < RecordBeats) return;

    // Closing record complete
    open = false;
    last_pkt = current.pkt;
    if (renumber_after_close) {
      last_pkt = -1;
      renumber_after_close = false;
    }

    // A detection that never reached training is a false alarm, not the expected packet
    if (want.cause <= 0 && !rec.end && symbol == 0 && tone == 0 && rec.tones == 0 && rec.symbols == 0 &&
        (rec.cause == 1 || rec.cause == 2 || rec.cause == 3)) {
      extra_causes.push_back(rec.cause);
      if (++extra_records > max_extra_records)
        fail("detection " + std::to_string(extra_records) + " without a packet (id " + std::to_string(rec.pkt) +
             ", cause " + std::to_string(rec.cause) + "), at most " + std::to_string(max_extra_records) + " allowed");
      if (verbose)
        std::printf("[%10llu] rx%d detection without a packet (id %d): abort record cause %d, coarse %.0f Hz\n",
                    (unsigned long long)beat_in.cycle, rx, rec.pkt, rec.cause, rec.coarse * 10.0e6 / 4294967296.0);
      return;
    }
    check_window(rec);
    if (beyond)
      return fail("closing record with cause " + std::to_string(rec.cause) + " after the last expected packet");
    if (rec.cause != want.cause)
      fail("cause " + std::to_string(rec.cause) + ", expected " + std::to_string(want.cause));
    if (rec.end != (want.cause == 0))
      fail("END_RECORD " + std::to_string(rec.end) + " for cause " + std::to_string(rec.cause));
    if (want.cause == 0) {
      if (symbol != want.length)
        fail("end record after " + std::to_string(symbol) + " symbols, expected " + std::to_string(want.length));
      if (rec.symbols != uint32_t(want.length))
        fail("record counts " + std::to_string(rec.symbols) + " symbols, expected " + std::to_string(want.length));
    }
    const uint64_t tones_seen = uint64_t(symbol) * tones_per_symbol + tone;
    if (rec.tones != tones_seen)
      fail("record counts " + std::to_string(rec.tones) + " tones, " + std::to_string(tones_seen) + " were output");
    if (rec.symbols != uint32_t(symbol))
      fail("record counts " + std::to_string(rec.symbols) + " symbols, " + std::to_string(symbol) + " were output");
    if (verbose)
      std::printf("[%10llu] rx%d packet %zu (id %d): %s record cause %d, %u symbols, %u tones, coarse %.0f Hz, "
                  "fine %.0f Hz, power %u, noise %u\n",
                  (unsigned long long)beat_in.cycle, rx, results.size(), rec.pkt, rec.end ? "end" : "abort", rec.cause,
                  rec.symbols, rec.tones, rec.coarse * 10.0e6 / 4294967296.0, rec.fine * 10.0e6 / 4294967296.0,
                  rec.power, rec.noise);
    results.push_back(current);
  }

  // Check a record's first data window against the packet that starts last before it
  void check_window(const Record& rec) {
    if (window_limits.empty() || rec.window_start == 0) return;
    const double start = double(rec.window_start);
    size_t j = window_limits.size() - 1;
    while (j > 0 && window_limits[j].packet_start > start) --j;
    const WindowLimit& limit = window_limits[j];
    ++windows_checked;
    char text[256];
    std::snprintf(text, sizeof text,
                  "first data window of sent packet %zu at %+.2f samples from the first path's symbol start, "
                  "allowed from %+.2f to %+.2f by the channel taps",
                  j, start - limit.symbol_start, limit.earliest - limit.symbol_start,
                  limit.latest - limit.symbol_start);
    const bool outside = start < limit.earliest || start > limit.latest;
    if (verbose || outside) std::printf("rx%d %s%s\n", rx, text, outside ? ", outside" : "");
    if (outside) window_errors.push_back("rx" + std::to_string(rx) + " " + text);
  }

 private:
  bool open = false;
  bool in_record = false;
  int last_pkt = -1;
  int symbol = 0;
  int tone = 0;
  int beat = 0;
  PacketResult current;

  static std::string hex(uint32_t value) {
    char text[16];
    std::snprintf(text, sizeof text, "0x%05x", value);
    return text;
  }
};
