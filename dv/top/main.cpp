// Quad receiver top-level tests

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <string>

#include "harness.h"
#include "model.h"
#include "reset_probe.h"

namespace {

constexpr double TurnScale = 4294967296.0;

// Host settings shared by the register writes and the model
constexpr int DetWindow = 64;
constexpr int DetHold = 16;
constexpr int DetThreshold = 0x4000;
constexpr int DetRearm = 0x1000;
constexpr int DetDcShift = 6;
constexpr int ConfirmPeriods = 4;
constexpr int EdgeFraction = 128;
constexpr int SpThreshold = 0x2000, LtsThreshold = 0x2000;  // squared normalized correlation, UQ0.16
constexpr int HistoryDepth = 16;
constexpr int TimingAdvance = 4;
constexpr int SearchTimeout = 1024;
constexpr int PowerWindowLog2 = 5;
constexpr int AgcTarget = 132, AgcHysteresis = 6;  // 0.5 dB units
constexpr int AgcStepLimit = 3;
constexpr int AgcSettle = 32, AgcSpan = 256;
constexpr int W3Center = 64, W3Side = 32;
constexpr int W5Center = 48, W5Inner = 32, W5Outer = 8;
constexpr int HeaderSymbols = 2;
constexpr int MaxLength = 1024;

// Value of +name=value, or "" when absent
std::string plusarg(const std::string& name) {
  for (int i = 1; i < Bench::argc; ++i) {
    const std::string text = Bench::argv[i];
    if (text.rfind("+" + name + "=", 0) == 0) return text.substr(name.size() + 2);
  }
  return "";
}

bool has_plusarg(const std::string& name) {
  for (int i = 1; i < Bench::argc; ++i)
    if (Bench::argv[i] == "+" + name) return true;
  return false;
}

// Per-receiver test setup
struct RxPlan {
  int n = 128;
  int cp = 32;
  int smooth = 0;
  double carrier_hz = 0.0;
  double snr_db = 20.0;
  double ready_probability = 1.0;
  int stall_max = 1;
  int decoder_delay = 40;
  std::vector<int> lengths;
  double lead_in = 600.0;
  int gap = 400;
  bool drift = true;
  int profile = 0;
  double delay_spread = 0.0;
  cplx dc = 0.0;
  int loop_gain = 0;  // every PILOT_LOOP field
  double amplitude = 2000.0;
  bool agc = false;
  int header_symbols = HeaderSymbols;
};

ModelConfig model_config(const RxAgent& agent) {
  ModelConfig config;
  config.window = DetWindow;
  config.threshold = DetThreshold / 65536.0;
  config.hold = DetHold;
  config.dc_shift = DetDcShift;
  config.quant_shift = agent.quant_shift;
  config.rearm = DetRearm / 65536.0;
  config.agc_settle = AgcSettle;

  // Take a step that returns the sum to zero as the restore, which the AGC asks for when the front end closes
  int sum = 0;
  for (const RxAgent::GainStep& step : agent.gain_steps) {
    config.gain_steps.push_back({int(step.sample), step.step});
    config.unsettled.push_back({int(step.request), int(step.handshake) + AgcSettle - 1});
    sum += step.step;
    config.detector_steps.push_back(model_detector_step(agent.accept_cycle, step.request_cycle, step.handshake_cycle,
                                                        AgcSettle, sum == 0, step.step));
  }
  config.edge_fraction = EdgeFraction / 256.0;
  config.sp_threshold = std::sqrt(SpThreshold / 65536.0);
  config.lts_threshold = std::sqrt(LtsThreshold / 65536.0);
  config.history_depth = HistoryDepth;
  config.timing_advance = TimingAdvance;
  config.confirm_periods = ConfirmPeriods;
  config.search_timeout = SearchTimeout;
  config.power_window = 1 << PowerWindowLog2;
  config.smooth_taps = agent.smooth;
  config.w3_center = W3Center / 128.0;
  config.w3_side = W3Side / 128.0;
  config.w5_center = W5Center / 128.0;
  config.w5_inner = W5Inner / 128.0;
  config.w5_outer = W5Outer / 128.0;
  config.carrier_kp = config.timing_kp = agent.loop_gain / 256.0;
  config.carrier_ki = config.timing_ki = agent.loop_gain / 2048.0;
  return config;
}

// Copy a plan's receiver and channel settings into an agent
void apply_plan(RxAgent& a, const RxPlan& plan) {
  a.header_symbols = plan.header_symbols;
  a.smooth = plan.smooth;
  a.loop_gain = plan.loop_gain;
  a.agc = plan.agc;
  a.decoder_delay = plan.decoder_delay;
  a.ready_probability = plan.ready_probability;
  a.stall_max = plan.stall_max;
  a.channel = ChannelConfig();
  a.channel.snr_db = plan.snr_db;
  a.channel.carrier_hz = plan.carrier_hz;
  a.channel.sample_ppm = plan.drift ? plan.carrier_hz / 915.0e6 * 1.0e6 : 0.0;
  a.channel.profile = plan.profile;
  a.channel.delay_spread = plan.delay_spread;
  a.channel.max_delay = plan.cp - 8;
  a.channel.dc = plan.dc;
  a.channel.amplitude = plan.amplitude;
}

// Render a receiver's stream of bursts and arm its scoreboard for its planned lengths
// Returns the noise per part, after putting the listen noise floor at 1 to 2 LSB behind the detector's quantizer.
double render_and_arm(Bench& bench, int r, const std::vector<Burst>& bursts, int length, uint64_t seed) {
  RxAgent& a = bench.rx[r];
  a.received = render_stream(bursts, length, a.channel, seed * 31 + r);
  const double noise_per_part = std::sqrt(a.received.noise_variance / 2.0);
  a.quant_shift = std::clamp(int(std::floor(std::log2(noise_per_part))), 0, 15);

  Scoreboard& sb = a.scoreboard;
  sb.air = &a.air;
  sb.header_symbols = a.header_symbols;
  sb.expected.clear();
  for (int planned : a.lengths) sb.expected.push_back({planned, 0});
  sb.on_header_done = [&bench, &a](int pkt) {
    const size_t index = a.scoreboard.results.size();
    a.replies.push_back({bench.cycle + uint64_t(a.decoder_delay), pkt, a.lengths.at(index)});
  };
  return noise_per_part;
}

// Build the air interface, packets and received stream of one receiver
void prepare(Bench& bench, int r, const RxPlan& plan, uint64_t seed) {
  RxAgent& a = bench.rx[r];
  a.active = true;
  a.air = make_air_interface(plan.n, plan.cp, plan.n / 4, seed * 7 + r);
  apply_plan(a, plan);
  a.lengths = plan.lengths;
  a.packets.clear();
  a.starts.clear();
  double at = plan.lead_in;
  for (size_t j = 0; j < plan.lengths.size(); ++j) {
    a.packets.push_back(make_packet(a.air, plan.lengths[j], seed * 1000 + r * 100 + j));
    a.starts.push_back(at);
    at += double(a.packets.back().wave.size()) + plan.gap;
  }
  std::vector<Burst> bursts;
  for (size_t j = 0; j < a.packets.size(); ++j) bursts.push_back({&a.packets[j].wave, a.starts[j]});
  const double noise_per_part = render_and_arm(bench, r, bursts, int(at) + 200, seed);
  std::printf("rx%d: N %d, CP %d, %zu data tones, %zu pilots", r, plan.n, plan.cp, a.air.data_bins.size(),
              a.air.pilot_bins.size());
  if (plan.lengths.empty()) {
    std::printf(", noise only at %.0f LSB rms per part", noise_per_part);
  } else {
    std::printf(", carrier %+.0f Hz, sampling %+.1f ppm, level %.0f LSB rms, %.1f dB", plan.carrier_hz,
                a.channel.sample_ppm, plan.amplitude, plan.snr_db);
    if (plan.agc) std::printf(" with AGC");
    if (plan.profile)
      std::printf(", %zu-tap exponential profile (rms %.1f samples)", a.received.taps.size(), plan.delay_spread);
    if (plan.loop_gain) std::printf(", loop gains %d", plan.loop_gain);
    const bool uniform =
        std::count(plan.lengths.begin(), plan.lengths.end(), plan.lengths[0]) == int(plan.lengths.size());
    if (uniform && plan.lengths.size() > 4) {
      std::printf(", %zu packets of %d symbols", plan.lengths.size(), plan.lengths[0]);
    } else {
      std::printf(", packets of");
      for (int length : plan.lengths) std::printf(" %d", length);
      std::printf(" symbols");
    }
  }
  if (plan.dc != 0.0) std::printf(", DC %+.0f%+.0fj", plan.dc.real(), plan.dc.imag());
  std::printf(", QUANT_SHIFT %d, %zu samples\n", a.quant_shift, a.received.samples.size());

  // Check that the model receives every planned packet at the front end's initial gain
  std::vector<cplx> samples;
  FrontEnd front_end;
  for (const cplx& value : a.received.samples) {
    const uint32_t word = front_end.sample(value);
    samples.push_back(cplx(int16_t(word & 0xFFFF), int16_t(word >> 16)));
  }
  int from = 0;
  for (size_t j = 0; j < plan.lengths.size(); ++j) {
    const ModelPacket model = model_receive(samples, from, plan.lengths[j], a.air, model_config(a));
    if (!model.found) {
      bench.fail("rx" + std::to_string(r) + " packet " + std::to_string(j) +
                 ": the model finds no packet in the planned stream");
      return;
    }
    from = model.end;
    std::printf("rx%d packet %zu planned at sample %.2f, model window %+.2f samples from LTS1, model SNR %.2f dB\n", r,
                j, a.starts[j], model.window_start - (a.starts[j] + a.packets[j].lts1_start),
                snr_db(model.tones, a.packets[j].data));
  }
}

// Poll STATUS until the masked bits match
bool wait_status(Bench& bench, int r, uint32_t mask, uint32_t value, const char* what) {
  uint32_t status = 0;
  for (int attempt = 0; attempt < 2000; ++attempt) {
    bench.read(r, MGO_STATUS, [&status](uint32_t data) { status = data; });
    if (!bench.run_until([&] { return bench.apb_idle(); }, what)) return false;
    if ((status & mask) == value) return true;
    for (int i = 0; i < 8; ++i) bench.tick();
  }
  char text[16];
  std::snprintf(text, sizeof text, "0x%02x", status);
  bench.fail(std::string("rx") + std::to_string(r) + " STATUS never reached " + what +
             " in 2,000 reads 8 cycles apart (last " + text + ")");
  return false;
}

// Program registers and tables like a host
void configure(Bench& bench, int r) {
  const AirInterface& air = bench.rx[r].air;
  bench.write(r, MGO_FFT_CFG,
              MGO_FIELD_SET(MGO_FFT_CFG_SIZE, air.log2n - 7) | MGO_FIELD_SET(MGO_FFT_CFG_CP_LEN, air.cp));
  bench.write(r, MGO_DET_CFG,
              MGO_FIELD_SET(MGO_DET_CFG_LAG, air.lag) | MGO_FIELD_SET(MGO_DET_CFG_WINDOW, DetWindow) |
                  MGO_FIELD_SET(MGO_DET_CFG_HOLD_COUNT, DetHold) | MGO_FIELD_SET(MGO_DET_CFG_DC_SHIFT, DetDcShift) |
                  MGO_FIELD_SET(MGO_DET_CFG_QUANT_SHIFT, bench.rx[r].quant_shift));
  bench.write(r, MGO_DET_THRESH,
              MGO_FIELD_SET(MGO_DET_THRESH_THRESHOLD, DetThreshold) |
                  MGO_FIELD_SET(MGO_DET_THRESH_REARM_THRESHOLD, DetRearm));
  // Keep the fields not named at their reset value, which has DC_GAIN set, as for a DC ahead of the gain
  const uint32_t agc_named = MGO_AGC_CFG_ENABLE_MASK | MGO_AGC_CFG_WINDOW_LOG2_MASK | MGO_AGC_CFG_TARGET_LEVEL_MASK |
                             MGO_AGC_CFG_HYSTERESIS_MASK | MGO_AGC_CFG_STEP_LIMIT_MASK;
  bench.write(r, MGO_AGC_CFG,
              (MGO_AGC_CFG_RESET & ~agc_named) | MGO_FIELD_SET(MGO_AGC_CFG_ENABLE, bench.rx[r].agc) |
                  MGO_FIELD_SET(MGO_AGC_CFG_WINDOW_LOG2, PowerWindowLog2) |
                  MGO_FIELD_SET(MGO_AGC_CFG_TARGET_LEVEL, AgcTarget) |
                  MGO_FIELD_SET(MGO_AGC_CFG_HYSTERESIS, AgcHysteresis) |
                  MGO_FIELD_SET(MGO_AGC_CFG_STEP_LIMIT, AgcStepLimit));
  bench.write(r, MGO_AGC_TIME,
              MGO_FIELD_SET(MGO_AGC_TIME_SETTLE, AgcSettle) | MGO_FIELD_SET(MGO_AGC_TIME_SPAN, AgcSpan));
  bench.write(r, MGO_FT_CFG,
              MGO_FIELD_SET(MGO_FT_CFG_SP_TAPS, air.sp_tap_count) |
                  MGO_FIELD_SET(MGO_FT_CFG_LTS_TAPS, air.lts_tap_count) |
                  MGO_FIELD_SET(MGO_FT_CFG_CONFIRM_PERIODS, ConfirmPeriods) |
                  MGO_FIELD_SET(MGO_FT_CFG_EDGE_FRACTION, EdgeFraction));
  bench.write(r, MGO_FT_THRESH,
              MGO_FIELD_SET(MGO_FT_THRESH_SP_THRESHOLD, SpThreshold) |
                  MGO_FIELD_SET(MGO_FT_THRESH_LTS_THRESHOLD, LtsThreshold));
  bench.write(r, MGO_FT_TIMING,
              MGO_FIELD_SET(MGO_FT_TIMING_HISTORY_DEPTH, HistoryDepth) |
                  MGO_FIELD_SET(MGO_FT_TIMING_TIMING_ADVANCE, TimingAdvance) |
                  MGO_FIELD_SET(MGO_FT_TIMING_SEARCH_TIMEOUT, SearchTimeout));
  bench.write(r, MGO_CE_CFG,
              MGO_FIELD_SET(MGO_CE_CFG_SMOOTH_TAPS, bench.rx[r].smooth) |
                  MGO_FIELD_SET(MGO_CE_CFG_W3_CENTER, W3Center) | MGO_FIELD_SET(MGO_CE_CFG_W3_SIDE, W3Side));
  bench.write(r, MGO_CE_WEIGHTS,
              MGO_FIELD_SET(MGO_CE_WEIGHTS_W5_CENTER, W5Center) | MGO_FIELD_SET(MGO_CE_WEIGHTS_W5_INNER, W5Inner) |
                  MGO_FIELD_SET(MGO_CE_WEIGHTS_W5_OUTER, W5Outer));
  bench.write(r, MGO_PILOT_CFG, MGO_FIELD_SET(MGO_PILOT_CFG_NUM_PILOTS, air.pilot_bins.size()));
  const uint32_t gain = bench.rx[r].loop_gain;
  bench.write(r, MGO_PILOT_LOOP,
              MGO_FIELD_SET(MGO_PILOT_LOOP_CARRIER_KP, gain) | MGO_FIELD_SET(MGO_PILOT_LOOP_CARRIER_KI, gain) |
                  MGO_FIELD_SET(MGO_PILOT_LOOP_TIMING_KP, gain) | MGO_FIELD_SET(MGO_PILOT_LOOP_TIMING_KI, gain));
  bench.write(r, MGO_HDR_CFG,
              MGO_FIELD_SET(MGO_HDR_CFG_HEADER_SYMBOLS, bench.rx[r].header_symbols) |
                  MGO_FIELD_SET(MGO_HDR_CFG_MAX_LENGTH, MaxLength));
  bench.write(r, MGO_IRQ_MASK, MGO_IRQ_ALL_MASK);

  // Load and read back the tables
  auto tap_word = [](const Tap& tap) { return uint32_t(tap.re & 0xF) | uint32_t(tap.im & 0xF) << 4; };
  for (int i = 0; i < 64; ++i) {
    const uint32_t sp = i < air.sp_tap_count ? tap_word(air.sp_taps[i]) : 0;
    const uint32_t lts = i < air.lts_tap_count ? tap_word(air.lts_taps[i]) : 0;
    bench.write(r, MGO_SP_TAP(i), sp);
    bench.write(r, MGO_LTS_TAP(i), lts);
    bench.check(r, MGO_SP_TAP(i), sp);
    bench.check(r, MGO_LTS_TAP(i), lts);
  }
  for (size_t i = 0; i < air.pilot_bins.size(); ++i) {
    bench.write(r, MGO_PILOT(i), air.pilot_bins[i]);
    bench.check(r, MGO_PILOT(i), air.pilot_bins[i]);
  }
  for (int bin = 0; bin < air.n; ++bin) {
    bench.write(r, MGO_TONE(bin), air.tone_entry(bin));
    bench.check(r, MGO_TONE(bin), air.tone_entry(bin));
  }
  bench.write(r, MGO_CTRL, MGO_CTRL_COMMIT_MASK);
}

// Arm the first-data-window check of a multipath receiver with the EDGE_FRACTION queued for it
void arm_window_check(Bench& bench, int r) {
  RxAgent& a = bench.rx[r];
  uint32_t ft_cfg = MGO_FT_CFG_RESET;
  for (const ApbOp& op : bench.apb_queue)
    if (op.write && op.addr == uint32_t(r) * MGO_RX_STRIDE + MGO_FT_CFG) ft_cfg = op.data;
  const double edge_fraction = MGO_FIELD_GET(ft_cfg, MGO_FT_CFG_EDGE_FRACTION) / 256.0;
  const double ratio = 1.0 + a.channel.sample_ppm * 1e-6;
  a.scoreboard.window_limits.clear();
  bool multipath = false;
  for (size_t j = 0; j < a.packets.size(); ++j) {
    const std::vector<cplx>& taps = j < a.received.burst_taps.size() ? a.received.burst_taps[j] : a.received.taps;
    if (std::count_if(taps.begin(), taps.end(), [](const cplx& tap) { return std::abs(tap) > 0.0; }) > 1)
      multipath = true;
    const WindowRange range = window_range(taps, edge_fraction, a.air.cp);
    const double symbol = a.starts[j] + double(a.packets[j].data_start + a.air.cp) / ratio;
    a.scoreboard.window_limits.push_back(
        {a.starts[j], symbol, symbol + range.earliest / ratio, symbol + range.latest / ratio});
  }
  if (!multipath) a.scoreboard.window_limits.clear();
}

// Configure every listed receiver, apply its register overrides, then enable it and start its stream.
// An override either queues writes of its own followed by a commit, or edits the configuration writes queued.
bool bring_up(Bench& bench, const std::vector<int>& receivers, const std::function<void(int)>& overrides = {},
              const std::string& note = "") {
  for (int r : receivers) {
    configure(bench, r);
    if (overrides) overrides(r);
    arm_window_check(bench, r);
  }
  if (!bench.run_until([&] { return bench.apb_idle(); }, "configuration writes")) return false;
  for (int r : receivers)
    if (!wait_status(bench, r, MGO_STATUS_COMMIT_PENDING_MASK, 0, "commit applied")) return false;
  for (int r : receivers) {
    bench.write(r, MGO_CTRL, MGO_CTRL_ENABLE_MASK);
    bench.check(r, MGO_STATUS, MGO_STATE_LISTEN, MGO_STATUS_STATE_MASK);
  }
  if (!bench.run_until([&] { return bench.apb_idle(); }, "enable")) return false;
  std::printf("[%10llu] configured and enabled receivers", (unsigned long long)bench.cycle);
  for (int r : receivers) std::printf(" %d", r);
  std::printf("%s\n", note.c_str());
  for (int r : receivers) bench.start_stream(r);
  return true;
}

// Run until every packet has closed, or fail once the output has been silent too long after the input
bool run_traffic(Bench& bench, uint64_t silence = 100000) {
  return bench.run_until(
      [&] {
        bool done = true;
        for (const RxAgent& a : bench.rx) {
          if (!a.active || (a.input_done() && a.scoreboard.done())) continue;
          done = false;
          if (a.input_done() && bench.cycle > std::max(a.input_end_cycle, a.last_beat_cycle) + silence) {
            bench.fail("rx" + std::to_string(a.index) + " output silent for " + std::to_string(silence) +
                       " cycles after the input ended, " + std::to_string(a.scoreboard.results.size()) + " of " +
                       std::to_string(a.scoreboard.expected.size()) + " packets closed, " +
                       std::to_string(a.scoreboard.extra_records) + " detections without a packet");
            return true;
          }
        }
        return done;
      },
      "every closing record");
}

// Write sent, block and model tones of a packet when +dump is given
void dump_tones(const RxAgent& a, size_t j, const PacketResult& got, const ModelPacket& model) {
  if (!has_plusarg("dump")) return;
  const std::string name = "tones_rx" + std::to_string(a.index) + "_packet" + std::to_string(j) + ".csv";
  FILE* file = std::fopen(name.c_str(), "w");
  if (!file) return;
  std::fprintf(file, "symbol,bin,sent_re,sent_im,block_re,block_im,model_re,model_im,block_rel,model_rel\n");
  for (size_t m = 0; m < got.tones.size() && m < model.tones.size(); ++m)
    for (size_t i = 0; i < got.tones[m].size(); ++i)
      std::fprintf(file, "%zu,%d,%.4f,%.4f,%.6f,%.6f,%.6f,%.6f,%.4f,%.4f\n", m, a.air.data_bins[i],
                   a.packets[j].data[m][i].real(), a.packets[j].data[m][i].imag(), got.tones[m][i].real(),
                   got.tones[m][i].imag(), model.tones[m][i].real(), model.tones[m][i].imag(),
                   got.reliability[m][i] / 64.0, model.reliability[m][i]);
  std::fclose(file);
  std::printf("wrote %s\n", name.c_str());
}

// Compare one packet's numerics with the model, searching from a stream position
// Returns the model's end of packet, or -1 when the model found none.
int check_packet(Bench& bench, int r, size_t j, int from, double margin_db) {
  RxAgent& a = bench.rx[r];
  const ModelConfig config = model_config(a);
  const PacketResult& got = a.scoreboard.results[j];
  const std::string where = "rx" + std::to_string(r) + " packet " + std::to_string(j) + ": ";
  const ModelPacket model = model_receive(a.fed, from, a.lengths[j], a.air, config);
  if (!model.found) {
    bench.fail(where + "model found no packet");
    return -1;
  }

  // Post-equalization SNR against the sent symbols
  const double model_snr = snr_db(model.tones, a.packets[j].data);
  const double rtl_snr = snr_db(got.tones, a.packets[j].data);
  dump_tones(a, j, got, model);

  // Measurements against the channel and the model
  const double truth = a.channel.carrier_hz / SampleRate;
  const double rtl_freq = (double(got.record.coarse) + double(got.record.fine)) / TurnScale;
  const double model_freq = model.coarse + model.fine;
  const double noise_db = 10.0 * std::log10(std::max(1.0, double(got.record.noise)) / model.noise);
  double rtl_rel = 0.0, model_rel = 0.0;
  for (size_t m = 0; m < got.reliability.size() && m < model.reliability.size(); ++m)
    for (size_t i = 0; i < got.reliability[m].size(); ++i) {
      rtl_rel += got.reliability[m][i] / 64.0;
      model_rel += std::min(model.reliability[m][i], 65535.0 / 64.0);
    }
  const double rel_db = 10.0 * std::log10(std::max(rtl_rel, 1e-9) / model_rel);

  std::printf("rx%d packet %zu: SNR RTL %.2f dB, model %.2f dB (loss %+.2f dB), frequency RTL %+.1f Hz, model %+.1f "
              "Hz, true %+.1f Hz, noise RTL %u, model %.0f LSB^2, reliability %+.2f dB from model, power %u in "
              "[%.0f, %.0f]\n",
              r, j, rtl_snr, model_snr, model_snr - rtl_snr, rtl_freq * SampleRate, model_freq * SampleRate,
              truth * SampleRate, got.record.noise, model.noise, rel_db, got.record.power, model.power_low,
              model.power_high);
  if (rtl_snr < model_snr - margin_db)
    bench.fail(where + "post-equalization SNR " + std::to_string(rtl_snr) + " dB is more than " +
               std::to_string(margin_db) + " dB below the model's " + std::to_string(model_snr) + " dB");
  if (std::abs(rtl_freq - truth) > 0.02 / double(a.air.n))
    bench.fail(where + "frequency estimate off by " + std::to_string((rtl_freq - truth) * SampleRate) + " Hz");
  if (std::abs(noise_db) > 1.0)
    bench.fail(where + "noise variance " + std::to_string(noise_db) + " dB from the model");
  if (std::abs(rel_db) > 1.0) bench.fail(where + "mean reliability " + std::to_string(rel_db) + " dB from the model");
  if (got.record.power < 0.9 * model.power_low || got.record.power > 1.1 * model.power_high)
    bench.fail(where + "power " + std::to_string(got.record.power) +
               " outside every window mean before the decision");
  return model.end;
}

// Compare numerics with the model and the channel's truth
void check_numerics(Bench& bench, int r, double margin_db) {
  int from = 0;
  for (size_t j = 0; j < bench.rx[r].scoreboard.results.size() && bench.error.empty(); ++j) {
    from = check_packet(bench, r, j, from, margin_db);
    if (from < 0) return;
  }
}

// Counters and interrupts after the traffic, against the records seen
void check_counters(Bench& bench) {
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
  for (int r = 0; r < NumRx && bench.error.empty(); ++r) {
    const RxAgent& a = bench.rx[r];
    if (!a.active) continue;
    const uint32_t packets = uint32_t(std::count_if(a.scoreboard.results.begin(), a.scoreboard.results.end(),
                                                    [](const PacketResult& p) { return p.record.end; }));
    const uint32_t others =
        uint32_t(a.scoreboard.extra_records) + uint32_t(a.scoreboard.results.size()) - packets;
    const bool irq = get_bits(bench.top->irq, r, 1);
    std::printf("rx%d: COUNT_PKT %u, COUNT_ABORT %u, IRQ_STATUS 0x%02x, after clearing 0x%02x, irq %d\n", r, ends[r],
                aborts[r], status[r], cleared[r], irq);
    const std::string where = "rx" + std::to_string(r) + " ";
    if (ends[r] != packets)
      bench.fail(where + "COUNT_PKT " + std::to_string(ends[r]) + ", " + std::to_string(packets) + " end records seen");
    if (aborts[r] != others)
      bench.fail(where + "COUNT_ABORT " + std::to_string(aborts[r]) + ", " + std::to_string(others) +
                 " abort records seen");
    if (packets && !(status[r] & MGO_IRQ_PACKET_END_MASK)) bench.fail(where + "IRQ_STATUS.PACKET_END not set");
    if (cleared[r] != 0 || irq) bench.fail(where + "interrupt still pending after clearing IRQ_STATUS");
  }
}

// Count detections that closed without a packet, at most one false alarm per receiver
void check_extra(Bench& bench) {
  for (const RxAgent& a : bench.rx) {
    if (!a.active) continue;
    std::printf("rx%d: %zu packets, %d detections without a packet\n", a.index, a.scoreboard.results.size(),
                a.scoreboard.extra_records);
    if (a.scoreboard.extra_records > 1)
      bench.fail("rx" + std::to_string(a.index) + " closed " + std::to_string(a.scoreboard.extra_records) +
                 " detections without a packet in " + std::to_string(a.fed.size()) + " samples");
  }
}

int finish(Bench& bench, const std::string& name) {
  for (const RxAgent& a : bench.rx) {
    const Scoreboard& sb = a.scoreboard;
    if (sb.window_limits.empty()) continue;
    std::printf("rx%d: %d first data windows checked against the channel taps, %zu outside\n", a.index,
                sb.windows_checked, sb.window_errors.size());
    if (!sb.window_errors.empty()) bench.fail(sb.window_errors.front());
  }
  if (bench.error.empty()) {
    std::printf("PASS %s\n", name.c_str());
    return 0;
  }
  std::printf("FAIL %s: %s\n", name.c_str(), bench.error.c_str());
  return 1;
}

// Run four receivers to their last record and check them all
// Run four prepared receivers to their closing records, with an optional change to the agents before reset
int run_quad(Bench& bench, const RxPlan (&plans)[NumRx], uint64_t seed, const char* name,
             const std::function<void(Bench&)>& setup = nullptr) {
  for (int r = 0; r < NumRx; ++r) prepare(bench, r, plans[r], seed);
  if (setup) setup(bench);
  bench.reset(10);
  for (int i = 0; i < 16; ++i) bench.tick();
  if (bring_up(bench, {0, 1, 2, 3}) && run_traffic(bench)) {
    std::printf("[%10llu] all closing records received\n", (unsigned long long)bench.cycle);
    for (int r = 0; r < NumRx; ++r) check_numerics(bench, r, 0.5);
    check_extra(bench);
    check_counters(bench);
  }
  return finish(bench, name);
}

// All four receivers at once, one FFT size each
int test_e2e_quad(uint64_t seed) {
  Bench bench(seed);
  bench.watchdog = 1500000;
  const RxPlan plans[NumRx] = {
      {.n = 128, .cp = 32, .smooth = 0, .carrier_hz = 36000.0, .ready_probability = 0.7, .stall_max = 8,
       .decoder_delay = 40, .lengths = {6, 8, 10, 7}, .lead_in = 600.37},
      {.n = 256, .cp = 64, .smooth = 1, .carrier_hz = -25000.0, .ready_probability = 0.8, .stall_max = 30,
       .decoder_delay = 200, .lengths = {8, 6, 9}, .lead_in = 653.81, .loop_gain = 64},
      {.n = 512, .cp = 64, .smooth = 2, .carrier_hz = 12500.0, .ready_probability = 0.6, .stall_max = 4,
       .decoder_delay = 15, .lengths = {7, 10}, .lead_in = 711.52},
      {.n = 1024, .cp = 256, .smooth = 1, .carrier_hz = -36000.0, .ready_probability = 0.75, .stall_max = 20,
       .decoder_delay = 100, .lengths = {8, 6}, .lead_in = 777.05, .loop_gain = 64},
  };
  return run_quad(bench, plans, seed, "e2e_quad");
}

// Both exponential profiles on the four receivers
int test_multipath_quad(uint64_t seed) {
  Bench bench(seed);
  bench.watchdog = 1500000;
  const RxPlan plans[NumRx] = {
      {.n = 128, .cp = 32, .smooth = 0, .carrier_hz = -30000.0, .snr_db = 25.0, .ready_probability = 0.8,
       .stall_max = 4, .lengths = {8, 8, 8}, .lead_in = 512.6, .profile = 2, .delay_spread = 8.0},
      {.n = 256, .cp = 32, .smooth = 1, .carrier_hz = 20000.0, .snr_db = 12.0, .ready_probability = 0.9,
       .stall_max = 8, .lengths = {8, 8}, .lead_in = 580.2, .profile = 1, .delay_spread = 4.0},
      {.n = 512, .cp = 32, .smooth = 0, .carrier_hz = 33000.0, .snr_db = 18.0, .ready_probability = 0.7,
       .stall_max = 6, .lengths = {8, 6}, .lead_in = 633.9, .profile = 2, .delay_spread = 8.0},
      {.n = 1024, .cp = 32, .smooth = 1, .carrier_hz = -8000.0, .snr_db = 30.0, .ready_probability = 0.8,
       .stall_max = 10, .lengths = {6, 6}, .lead_in = 701.3, .profile = 1, .delay_spread = 4.0},
  };
  return run_quad(bench, plans, seed, "multipath_quad");
}

// Detection rate with a correctly placed window at 3 dB
int test_detect_3db(uint64_t seed) {
  Bench bench(seed);
  bench.watchdog = 1200000;
  constexpr int Packets = 50;
  for (int r = 0; r < NumRx; ++r) {
    prepare(bench, r,
            {.n = 128, .cp = 32, .carrier_hz = 36000.0 - 24000.0 * r, .snr_db = 3.0, .ready_probability = 0.9,
             .stall_max = 4, .decoder_delay = 20, .lengths = std::vector<int>(Packets, 1),
             .lead_in = 500.0 + 17.3 * r, .header_symbols = 1},
            seed);
    bench.rx[r].scoreboard.max_extra_records = 2;
  }
  bench.reset(10);
  for (int i = 0; i < 16; ++i) bench.tick();
  if (!bring_up(bench, {0, 1, 2, 3})) return finish(bench, "detect_3db");
  bench.run_until(
      [&] {
        for (const RxAgent& a : bench.rx)
          if (!a.input_done() || bench.cycle < std::max(a.input_end_cycle, a.last_beat_cycle) + 20000) return false;
        return true;
      },
      "the end of every stream");

  // Match every closed packet to the sent packet whose stream position it was decided at
  int detected = 0, total = 0;
  for (int r = 0; r < NumRx && bench.error.empty(); ++r) {
    RxAgent& a = bench.rx[r];
    const ModelConfig config = model_config(a);
    std::vector<int> owner(Packets, -1);
    for (size_t k = 0; k < a.scoreboard.results.size(); ++k) {
      const PacketResult& got = a.scoreboard.results[k];
      const size_t position =
          std::upper_bound(a.accept_cycle.begin(), a.accept_cycle.end(), got.header_cycle) - a.accept_cycle.begin();
      int j = Packets - 1;
      while (j > 0 && a.starts[j] > double(position)) --j;
      if (owner[j] >= 0) bench.fail("rx" + std::to_string(r) + " sent packet " + std::to_string(j) + " closed twice");
      owner[j] = int(k);
    }
    int found = 0, placed = 0;
    for (int j = 0; j < Packets; ++j) {
      ++total;
      if (owner[j] < 0) continue;
      ++found;
      const PacketResult& got = a.scoreboard.results[owner[j]];
      const ModelPacket model = model_receive(a.fed, std::max(0, int(a.starts[j]) - 200), 1, a.air, config);
      const double rtl_snr = snr_db(got.tones, a.packets[j].data);
      const double model_snr = model.found ? snr_db(model.tones, a.packets[j].data) : -99.0;
      if (rtl_snr >= model_snr - 3.0) {
        ++placed;
      } else {
        std::printf("rx%d packet %d: SNR %.2f dB against the model's %.2f dB, window taken as misplaced\n", r, j,
                    rtl_snr, model_snr);
      }
    }
    std::printf("rx%d: %d of %d packets closed, %d with a correctly placed window, %d detections without a packet\n", r,
                found, Packets, placed, a.scoreboard.extra_records);
    detected += placed;
  }
  if (bench.error.empty()) {
    const double rate = double(detected) / total;
    std::printf("detection at 3 dB: %d of %d packets (%.1f %%), target at least 99 %%\n", detected, total,
                100.0 * rate);
    if (rate < 0.99)
      bench.fail("detected " + std::to_string(detected) + " of " + std::to_string(total) + " packets at 3 dB");
  }
  return finish(bench, "detect_3db");
}

// Reconfigure one receiver to another FFT size while the others receive
int test_mode_change(uint64_t seed) {
  Bench bench(seed);
  bench.watchdog = 1500000;
  prepare(bench, 0,
          {.n = 256, .cp = 64, .smooth = 1, .carrier_hz = 21000.0, .ready_probability = 0.8, .stall_max = 8,
           .lengths = {8, 8, 8, 8}, .lead_in = 640.3},
          seed);
  prepare(bench, 1,
          {.n = 128, .cp = 32, .carrier_hz = -17000.0, .ready_probability = 0.7, .stall_max = 4, .lengths = {6},
           .lead_in = 520.8},
          seed);
  prepare(bench, 2,
          {.n = 1024, .cp = 128, .smooth = 2, .carrier_hz = 5000.0, .ready_probability = 0.9, .stall_max = 16,
           .lengths = {7, 7}, .lead_in = 700.6, .loop_gain = 64},
          seed);
  bench.reset(10);
  for (int i = 0; i < 16; ++i) bench.tick();
  if (!bring_up(bench, {0, 1, 2})) return finish(bench, "mode_change");

  // First mode of rx1
  RxAgent& changed = bench.rx[1];
  if (!bench.run_until([&] { return changed.input_done() && changed.scoreboard.done(); }, "rx1 first packet"))
    return finish(bench, "mode_change");
  check_numerics(bench, 1, 0.5);

  // Disable, reload for N = 512 and enable again while rx0 and rx2 receive
  std::printf("[%10llu] rx1 disabled for a mode change\n", (unsigned long long)bench.cycle);
  bench.write(1, MGO_CTRL, 0);
  if (!wait_status(bench, 1, MGO_STATUS_TABLE_OPEN_MASK, MGO_STATUS_TABLE_OPEN_MASK, "table open")) {
    return finish(bench, "mode_change");
  }
  changed.restart();
  prepare(bench, 1,
          {.n = 512, .cp = 64, .smooth = 2, .carrier_hz = 30000.0, .ready_probability = 0.6, .stall_max = 8,
           .lengths = {6, 9}, .lead_in = 611.1, .loop_gain = 64},
          seed + 1);
  if (bring_up(bench, {1}) && run_traffic(bench)) {
    std::printf("[%10llu] all closing records received\n", (unsigned long long)bench.cycle);
    for (int r = 0; r < 3; ++r) check_numerics(bench, r, 0.5);
    check_extra(bench);
  }
  return finish(bench, "mode_change");
}

// AGC from low, high and clipped levels, with the saturation count
int test_agc_levels(uint64_t seed) {
  Bench bench(seed);
  bench.watchdog = 1200000;
  const double levels[NumRx] = {400.0, 16000.0, 2000.0, 700.0};
  const int sizes[NumRx] = {256, 128, 512, 1024};
  for (int r = 0; r < NumRx; ++r)
    prepare(bench, r,
            {.n = sizes[r], .cp = sizes[r] / 8, .smooth = 1, .carrier_hz = 9000.0 * (r - 1.5), .ready_probability = 0.8,
             .stall_max = 6, .lengths = {6, 7}, .lead_in = 580.0 + 41.3 * r, .amplitude = levels[r], .agc = true},
            seed);
  bench.reset(10);
  for (int i = 0; i < 16; ++i) bench.tick();
  if (!bring_up(bench, {0, 1, 2, 3}) || !run_traffic(bench)) return finish(bench, "agc_levels");
  std::printf("[%10llu] all closing records received\n", (unsigned long long)bench.cycle);

  // Saturation count against the samples fed
  std::vector<uint32_t> saturated(NumRx, 0);
  for (int r = 0; r < NumRx; ++r)
    bench.read(r, MGO_COUNT_SAT, [&saturated, r](uint32_t value) { saturated[r] = value; });
  bench.run_until([&] { return bench.apb_idle(); }, "saturation counters");
  for (int r = 0; r < NumRx && bench.error.empty(); ++r) {
    RxAgent& a = bench.rx[r];
    uint32_t clipped = 0;
    for (const cplx& v : a.fed)
      if (std::abs(v.real()) >= 32767.0 || std::abs(v.imag()) >= 32767.0) ++clipped;
    std::printf("rx%d: COUNT_SAT %u, %u clipped samples fed, front-end gain %+d dB at the end\n", r, saturated[r],
                clipped, a.front_end.gain_db);
    if (saturated[r] != clipped)
      bench.fail("rx" + std::to_string(r) + " COUNT_SAT " + std::to_string(saturated[r]) + ", " +
                 std::to_string(clipped) + " clipped samples were fed");
    if (a.front_end.gain_db != 0)
      bench.fail("rx" + std::to_string(r) + " gain not restored after the last packet (" +
                 std::to_string(a.front_end.gain_db) + " dB)");
  }

  // Steps within the span of each packet and level at the training field
  for (int r = 0; r < NumRx && bench.error.empty(); ++r) {
    RxAgent& a = bench.rx[r];
    const ModelConfig config = model_config(a);
    int from = 0;
    for (size_t j = 0; j < a.lengths.size() && bench.error.empty(); ++j) {
      const ModelPacket model = model_receive(a.fed, from, a.lengths[j], a.air, config);
      if (!model.found) {
        bench.fail("rx" + std::to_string(r) + " packet " + std::to_string(j) + ": model found no packet");
        break;
      }
      from = model.end;
      int steps = 0, sum = 0;
      for (const RxAgent::GainStep& step : a.gain_steps) {
        if (step.sample < size_t(a.starts[j]) || step.sample > size_t(model.end) + 64) continue;
        sum += step.step;
        const bool late =
            step.sample > size_t(model.trigger + AgcSpan + 64) || step.sample >= size_t(model.window_start);
        if (late && step.sample < size_t(model.window_start + a.air.n)) {
          bench.fail("rx" + std::to_string(r) + " packet " + std::to_string(j) + ": gain step after sample " +
                     std::to_string(step.sample) + ", trigger near " + std::to_string(model.trigger) +
                     ", training from " + std::to_string(model.window_start));
        }
        if (step.sample <= size_t(model.window_start)) ++steps;
      }
      double power = 0.0;
      for (int i = model.window_start; i < model.window_start + 2 * a.air.n; ++i) power += std::norm(a.fed[i]);
      const double level = 10.0 * std::log10(power / (2 * a.air.n));
      const double target = AgcTarget / 2.0, window = AgcHysteresis / 2.0;
      std::printf("rx%d packet %zu: %d gain steps before training, sum over the packet %+d dB, training level %.1f "
                  "dB, target %.1f +- %.1f dB\n",
                  r, j, steps, sum, level, target, window);
      if (steps > AgcStepLimit) bench.fail("rx" + std::to_string(r) + " more gain steps than STEP_LIMIT");
      if (sum != 0) bench.fail("rx" + std::to_string(r) + " packet " + std::to_string(j) + ": gain not restored");
      if (std::abs(level - target) > window + 1.0)
        bench.fail("rx" + std::to_string(r) + " packet " + std::to_string(j) + ": training level " +
                   std::to_string(level) + " dB outside the AGC window");
    }
    check_numerics(bench, r, 0.5);
  }
  check_extra(bench);
  check_counters(bench);
  return finish(bench, "agc_levels");
}

// Long packets whose sampling drift forces a window slip
int test_drift_slip(uint64_t seed) {
  Bench bench(seed);
  bench.watchdog = 800000;
  prepare(bench, 0,
          {.n = 128, .cp = 16, .smooth = 1, .carrier_hz = 36600.0, .ready_probability = 0.8, .stall_max = 6,
           .lengths = {150}, .lead_in = 611.2, .loop_gain = 64},
          seed);
  prepare(bench, 1,
          {.n = 256, .cp = 16, .smooth = 1, .carrier_hz = -36600.0, .ready_probability = 0.9, .stall_max = 6,
           .lengths = {80}, .lead_in = 598.7, .loop_gain = 64},
          seed);
  bench.reset(10);
  for (int i = 0; i < 16; ++i) bench.tick();
  if (bring_up(bench, {0, 1}) && run_traffic(bench)) {
    std::printf("[%10llu] all closing records received\n", (unsigned long long)bench.cycle);
    for (int r = 0; r < 2; ++r) check_numerics(bench, r, 0.5);
    check_extra(bench);
    check_counters(bench);
  }
  return finish(bench, "drift_slip");
}

// Noise and DC only, no detection expected
int test_noise_only(uint64_t seed, int samples) {
  Bench bench(seed);
  bench.watchdog = uint64_t(samples) * SamplePeriod + 200000;
  for (RxAgent& a : bench.rx) a.scoreboard.max_extra_records = NumRx * samples / 1000000;
  const cplx dc[NumRx] = {0.0, cplx(600.0, -350.0), 0.0, cplx(-90.0, 40.0)};
  const double noise_per_part[NumRx] = {1024.0, 141.0, 500.0, 1024.0};
  for (int r = 0; r < NumRx; ++r) {
    const double amplitude = noise_per_part[r] * std::sqrt(2.0);
    prepare(bench, r,
            {.n = 128 << r, .cp = 32, .snr_db = 0.0, .lengths = {}, .lead_in = double(samples) - 200.0, .dc = dc[r],
             .amplitude = amplitude},
            seed);
  }
  bench.reset(10);
  for (int i = 0; i < 16; ++i) bench.tick();
  if (bring_up(bench, {0, 1, 2, 3}) && run_traffic(bench)) {
    std::vector<uint32_t> triggers(NumRx, 0);
    for (int r = 0; r < NumRx; ++r)
      bench.read(r, MGO_COUNT_TRIGGER, [&triggers, r](uint32_t value) { triggers[r] = value; });
    bench.run_until([&] { return bench.apb_idle(); }, "trigger counters");
    uint32_t total = 0;
    for (int r = 0; r < NumRx; ++r) {
      std::printf("rx%d: %u triggers and %d closing records in %zu noise samples\n", r, triggers[r],
                  bench.rx[r].scoreboard.extra_records, bench.rx[r].fed.size());
      total += std::max(triggers[r], uint32_t(bench.rx[r].scoreboard.extra_records));
    }
    std::printf("false alarms: %u in %d samples, target at most %d\n", total, NumRx * samples,
                NumRx * samples / 1000000);
    if (total > uint32_t(NumRx * samples / 1000000))
      bench.fail(std::to_string(total) + " false alarms in " + std::to_string(NumRx * samples) + " noise samples");
  }
  return finish(bench, "noise_only");
}

// Latency at 1,024 points with the output always ready
int test_latency_1024(uint64_t seed) {
  Bench bench(seed);
  bench.watchdog = 600000;
  prepare(bench, 3,
          {.n = 1024, .cp = 256, .smooth = 1, .carrier_hz = 20000.0, .decoder_delay = 8, .lengths = {8},
           .lead_in = 700.0, .drift = false},
          seed);
  bench.reset(10);
  for (int i = 0; i < 16; ++i) bench.tick();
  if (bring_up(bench, {3}) && run_traffic(bench)) {
    RxAgent& a = bench.rx[3];
    const PacketResult& got = a.scoreboard.results.at(0);
    const TxPacket& packet = a.packets[0];
    const ModelPacket model = model_receive(a.fed, 0, 8, a.air, model_config(a));
    if (!model.found) bench.fail("model found no packet");

    // Take the later of the sent symbol's last sample and the model window's last sample
    uint64_t worst = 0;
    for (size_t m = 0; m < got.symbol_end_cycle.size() && bench.error.empty(); ++m) {
      const double sent_end = a.starts[0] + packet.data_start + double((m + 1) * a.air.symbol_length() - 1);
      const size_t symbol_end = size_t(std::ceil(sent_end));
      const size_t window_end = size_t(model.window_start + 2 * a.air.n + int(m) * a.air.symbol_length() + a.air.cp +
                                       a.air.n - 1);
      if (std::max(symbol_end, window_end) >= a.accept_cycle.size()) {
        bench.fail("input sample " + std::to_string(std::max(symbol_end, window_end)) + " never accepted");
        break;
      }
      const uint64_t last_tone = got.symbol_end_cycle[m];
      const uint64_t from_symbol = last_tone - a.accept_cycle[symbol_end];
      const uint64_t from_window = last_tone - a.accept_cycle[window_end];
      std::printf("symbol %zu: last tone at cycle %llu, %llu cycles after the symbol's last sample (%zu), %llu after "
                  "the window's last sample (%zu)\n",
                  m, (unsigned long long)last_tone, (unsigned long long)from_symbol, symbol_end,
                  (unsigned long long)from_window, window_end);
      worst = std::max({worst, from_symbol, from_window});
    }
    std::printf("latency at 1024 points: %llu cycles worst case, limit 8000\n", (unsigned long long)worst);
    if (worst > 8000) bench.fail("latency " + std::to_string(worst) + " cycles exceeds 8000");
    check_numerics(bench, 3, 0.5);
    check_counters(bench);
  }
  return finish(bench, "latency_1024");
}

// Access in the first cycle after reset, and reset under traffic
int test_reset_first_cycle(uint64_t seed) {
  Bench bench(seed);
  bench.watchdog = 900000;
  const uint32_t marker = 0x5A3C5200;

  // Offer a sample during reset and an APB write in the first cycle after it
  bench.rx[1].fifo.push_back(0x12345678u);
  bench.reset(12);
  std::printf("[%10llu] reset released, APB write and sample offered in the first cycle\n",
              (unsigned long long)bench.cycle);
  bench.write(2, MGO_DET_THRESH, marker);
  bench.check(2, MGO_DET_THRESH, marker);
  bench.check(1, MGO_FFT_CFG, MGO_FFT_CFG_RESET);
  bench.check(1, MGO_DET_CFG, MGO_DET_CFG_RESET);
  bench.check(1, MGO_STATUS, MGO_STATE_DISABLED | MGO_STATUS_TABLE_OPEN_MASK);
  bench.run_until([&] { return bench.apb_idle(); }, "first APB accesses");
  for (int i = 0; i < 32 && bench.error.empty(); ++i) {
    bench.tick();
    if (bench.rx[1].fifo.size() != 1) bench.fail("rx1 accepted a sample while disabled");
  }
  bench.rx[1].fifo.clear();

  // Traffic on two receivers, then reset in the middle of a packet
  const RxPlan second{.n = 256, .cp = 64, .smooth = 1, .carrier_hz = -9000.0, .ready_probability = 0.7,
                      .stall_max = 8, .lengths = {8, 8}, .lead_in = 650.5};
  prepare(bench, 0, {.n = 128, .cp = 32, .carrier_hz = 15000.0, .ready_probability = 0.5, .stall_max = 16,
                     .lengths = {8, 8, 8}, .lead_in = 600.37}, seed);
  prepare(bench, 1, second, seed + 1);
  if (bring_up(bench, {0, 1})) {
    bench.run_until(
        [&] {
          const RxAgent& a = bench.rx[0];
          return a.scoreboard.results.size() >= 1 && double(a.next_sample) > a.starts[1] + 2500.0;
        },
        "middle of the second packet");
  }
  if (bench.error.empty()) {
    std::printf("[%10llu] rst_n asserted under traffic\n", (unsigned long long)bench.cycle);
    for (RxAgent& a : bench.rx) a.restart();
    bench.rx[0].fifo.push_back(0x7FFF8000u);
    bench.reset(5);
    if (bench.rx[0].fifo.size() != 1) bench.fail("rx0 accepted a sample during rst_n");
    for (RxAgent& a : bench.rx) {
      a.active = false;
      a.fifo.clear();
    }
    std::printf("[%10llu] reset released, checking reset values\n", (unsigned long long)bench.cycle);
    bench.check(0, MGO_FFT_CFG, MGO_FFT_CFG_RESET);
    bench.check(0, MGO_COUNT_PKT, 0);
    bench.check(1, MGO_COUNT_TRIGGER, 0);
    bench.check(0, MGO_STATUS, MGO_STATE_DISABLED | MGO_STATUS_TABLE_OPEN_MASK);
    bench.run_until([&] { return bench.apb_idle(); }, "reads after reset");

    // Clean restart
    prepare(bench, 0, {.n = 128, .cp = 32, .carrier_hz = -21000.0, .ready_probability = 0.8, .stall_max = 4,
                       .lengths = {7, 9}, .lead_in = 500.0}, seed + 2);
    prepare(bench, 1, second, seed + 3);
    if (bring_up(bench, {0, 1}) && run_traffic(bench)) {
      check_numerics(bench, 0, 0.5);
      check_numerics(bench, 1, 0.5);
      bench.check(0, MGO_COUNT_PKT, 2);
      bench.check(1, MGO_COUNT_PKT, 2);
      bench.run_until([&] { return bench.apb_idle(); }, "counter reads");
    }
  }
  return finish(bench, "reset_first_cycle");
}

// Add a periodic burst of period L with no short preamble, at its own carrier offset
// Edge tones sit in the bins that the short preamble leaves empty, so no tap correlation can confirm the burst.
void add_interferer(RxAgent& a, double start, int length, double carrier_hz, double amplitude, uint64_t seed,
                    bool edge_tones = false) {
  std::mt19937_64 rng(seed);
  std::normal_distribution<double> normal(0.0, std::sqrt(0.5));
  std::vector<cplx> period(a.air.lag);
  if (edge_tones) {
    std::vector<cplx> spectrum(a.air.lag, 0.0);
    for (int tone : {-32, -31, -30})
      spectrum[tone_to_bin(tone, a.air.lag)] = std::polar(1.0, 2.0 * M_PI * double(rng() % 360) / 360.0);
    period = ifft(spectrum);
  } else {
    for (cplx& v : period) v = cplx(normal(rng), normal(rng));
  }
  double energy = 0.0;
  for (const cplx& v : period) energy += std::norm(v);
  std::vector<cplx> wave(length);
  for (int i = 0; i < length; ++i) wave[i] = period[i % a.air.lag] / std::sqrt(energy / a.air.lag);
  ChannelConfig config;
  config.snr_db = 300.0;
  config.carrier_hz = carrier_hz;
  config.amplitude = amplitude;
  const Received burst = render_stream({{&wave, start}}, int(a.received.samples.size()), config, seed + 1);
  for (size_t n = 0; n < burst.samples.size(); ++n) a.received.samples[n] += burst.samples[n];
  std::printf("rx%d: periodic burst of %d samples (%s) at sample %.1f, carrier %+.0f Hz, level %.0f LSB rms\n",
              a.index, length, edge_tones ? "edge tones" : "random period", start, carrier_hz, amplitude);
}

// Print how the model closes a detection of a burst without a packet that starts after sample from
// Returns true when the model skips the trigger for want of a short-preamble peak.
bool model_skips_burst(const RxAgent& a, int from) {
  const ModelPacket model = model_receive(a.fed, from, 1, a.air, model_config(a));
  std::printf("rx%d model from sample %d: trigger at %d, %d skipped, short-preamble peak at %d, long-training peak "
              "%d\n",
              a.index, from, model.trigger, model.unconfirmed, model.last_sp_peak, model.lts_peak);
  return model.unconfirmed > 0;
}

// Check that every detection without a packet closed with one of the allowed causes
void check_extra_causes(Bench& bench, int r, int count, std::initializer_list<int> allowed) {
  const Scoreboard& sb = bench.rx[r].scoreboard;
  if (sb.extra_records != count) {
    bench.fail("rx" + std::to_string(r) + " closed " + std::to_string(sb.extra_records) +
               " detections without a packet, expected " + std::to_string(count));
    return;
  }
  for (int cause : sb.extra_causes)
    if (std::find(allowed.begin(), allowed.end(), cause) == allowed.end())
      bench.fail("rx" + std::to_string(r) + " detection without a packet closed with cause " + std::to_string(cause));
}

// Soft reset of one receiver in mid-packet with its output stalled
int test_soft_reset_traffic(uint64_t seed) {
  Bench bench(seed);
  bench.watchdog = 1500000;
  const RxPlan plans[NumRx] = {
      {.n = 128, .cp = 32, .carrier_hz = 21000.0, .ready_probability = 0.7, .stall_max = 8, .lengths = {8, 8, 8},
       .lead_in = 600.37},
      {.n = 256, .cp = 64, .smooth = 1, .carrier_hz = -15000.0, .ready_probability = 0.8, .stall_max = 6,
       .lengths = {12, 8}, .lead_in = 640.2, .gap = 2500},
      {.n = 512, .cp = 64, .smooth = 2, .carrier_hz = 12500.0, .ready_probability = 0.6, .stall_max = 4,
       .lengths = {7, 9}, .lead_in = 711.5},
      {.n = 1024, .cp = 128, .smooth = 1, .carrier_hz = -30000.0, .ready_probability = 0.75, .stall_max = 20,
       .lengths = {6}, .lead_in = 777.1},
  };
  for (int r = 0; r < NumRx; ++r) prepare(bench, r, plans[r], seed);
  RxAgent& target = bench.rx[1];
  target.scoreboard.expected[0].cause = MGO_CAUSE_HOST_ABORT;
  bench.reset(10);
  for (int i = 0; i < 16; ++i) bench.tick();
  if (!bring_up(bench, {0, 1, 2, 3})) return finish(bench, "soft_reset_traffic");

  // Stall rx1 in its first packet
  if (!bench.run_until([&] { return target.scoreboard.open_symbols() >= 4; }, "rx1 symbol 4"))
    return finish(bench, "soft_reset_traffic");
  target.stall_left = 3000;
  target.streaming = false;
  target.scoreboard.renumber_after_close = true;
  std::printf("[%10llu] rx1 output held, CTRL.SOFT_RESET written after %d symbols\n", (unsigned long long)bench.cycle,
              target.scoreboard.open_symbols());
  uint64_t written = 0;
  ApbOp op;
  op.write = true;
  op.addr = MGO_RX_STRIDE + MGO_CTRL;
  op.data = MGO_CTRL_ENABLE_MASK | MGO_CTRL_SOFT_RESET_MASK;
  op.done = [&](uint32_t) { written = bench.cycle; };
  bench.apb_queue.push_back(op);
  if (!bench.run_until([&] { return written != 0; }, "soft reset write")) return finish(bench, "soft_reset_traffic");

  // Poll back to back until the soft reset ends, with rx1's tready watched every cycle
  uint64_t tready_high = 0, seen_active = 0, ended = 0;
  uint32_t status = 0;
  while (bench.error.empty() && !ended) {
    if (bench.cycle > written + 20000) {
      bench.fail("rx1 soft reset still active 20,000 cycles after the write");
      break;
    }
    if (bench.apb_idle()) {
      bench.read(1, MGO_STATUS, [&](uint32_t value) {
        status = value;
        if (value & MGO_STATUS_SOFT_RESET_MASK) {
          seen_active = bench.cycle;
          if ((value & MGO_STATUS_STATE_MASK) != MGO_STATE_SOFT_RESET)
            bench.fail("rx1 STATUS.STATE " + std::to_string(value & MGO_STATUS_STATE_MASK) + " during soft reset");
          if (tready_high)
            bench.fail("rx1 s_axis_tready high at cycle " + std::to_string(tready_high) + " during soft reset");
        } else {
          ended = bench.cycle;
        }
      });
      bench.check(1, MGO_CTRL, MGO_CTRL_ENABLE_MASK, MGO_CTRL_ENABLE_MASK);
    }
    bench.tick();
    if (!ended && !tready_high && get_bits(bench.top->s_axis_tready, 1, 1)) tready_high = bench.cycle;
  }
  if (!bench.error.empty()) return finish(bench, "soft_reset_traffic");
  if (!seen_active) bench.fail("STATUS.SOFT_RESET never read as set");
  const uint32_t state_after = status & MGO_STATUS_STATE_MASK;
  std::printf("[%10llu] rx1 soft reset over (last seen active at cycle %llu, %llu cycles after the write), STATE %u\n",
              (unsigned long long)ended, (unsigned long long)seen_active,
              (unsigned long long)(seen_active - written), status & MGO_STATUS_STATE_MASK);

  // Accesses in the cycles right after the end, then resume the stream
  bench.check(1, MGO_STATUS, MGO_STATE_LISTEN, MGO_STATUS_STATE_MASK | MGO_STATUS_SOFT_RESET_MASK);
  bench.check(1, MGO_DET_THRESH,
              MGO_FIELD_SET(MGO_DET_THRESH_THRESHOLD, DetThreshold) |
                  MGO_FIELD_SET(MGO_DET_THRESH_REARM_THRESHOLD, DetRearm));
  if (!bench.run_until([&] { return bench.apb_idle(); }, "reads after the soft reset"))
    return finish(bench, "soft_reset_traffic");
  const int resume = int(target.fed.size());
  bench.start_stream(1);

  if (run_traffic(bench)) {
    std::printf("[%10llu] all closing records received\n", (unsigned long long)bench.cycle);
    const PacketResult& aborted = target.scoreboard.results.at(0);
    std::printf("rx1: aborted packet closed after %u symbols, %u tones\n", aborted.record.symbols,
                aborted.record.tones);
    for (int r : {0, 2, 3}) check_numerics(bench, r, 0.5);
    check_packet(bench, 1, 1, resume, 0.5);
    check_extra(bench);
    check_counters(bench);

    // An enabled receiver leaves the soft reset for LISTEN
    if (state_after != MGO_STATE_LISTEN)
      bench.fail("rx1 STATUS.STATE " + std::to_string(state_after) +
                 " in the first read after the soft reset, expected LISTEN");
  }
  return finish(bench, "soft_reset_traffic");
}

// How the decoder answers one packet's header
struct ReplyPlan {
  int length = -1;  // the packet's own length when negative
  bool ok = true;
  int other_number = 0;  // offset of a foreign packet number, zero for none
  bool real_after = true;
};

void plan_replies(Bench& bench, int r, const std::vector<ReplyPlan>& plans) {
  RxAgent& a = bench.rx[r];
  a.scoreboard.on_header_done = [&bench, &a, plans](int pkt) {
    const size_t index = a.scoreboard.results.size();
    const ReplyPlan& plan = plans.at(index);
    const int length = plan.length < 0 ? a.lengths.at(index) : plan.length;
    uint64_t at = bench.cycle + uint64_t(a.decoder_delay);
    if (plan.other_number) {
      a.replies.push_back({at, (pkt + plan.other_number) & 3, length, true});
      at += 150;
    }
    if (!plan.other_number || plan.real_after) a.replies.push_back({at, pkt, length, plan.ok});
  };
}

// Host abort, header error, bad lengths, foreign header results and a header-only packet
int test_host_abort_and_header(uint64_t seed) {
  Bench bench(seed);
  bench.watchdog = 1500000;
  const int h = HeaderSymbols;
  prepare(bench, 0,
          {.n = 128, .cp = 32, .carrier_hz = 18000.0, .ready_probability = 0.7, .stall_max = 8, .lengths = {10, h, 6},
           .lead_in = 600.37},
          seed);
  prepare(bench, 1,
          {.n = 256, .cp = 64, .smooth = 1, .carrier_hz = -22000.0, .ready_probability = 0.8, .stall_max = 6,
           .lengths = {8, 8, 8, 6}, .lead_in = 640.2},
          seed);
  prepare(bench, 2,
          {.n = 512, .cp = 64, .smooth = 2, .carrier_hz = 9000.0, .ready_probability = 0.8, .stall_max = 6,
           .lengths = {10, 7}, .lead_in = 711.5, .gap = 1500},
          seed);
  prepare(bench, 3,
          {.n = 1024, .cp = 128, .smooth = 1, .carrier_hz = -31000.0, .ready_probability = 0.75, .stall_max = 12,
           .lengths = {h, 6, h}, .lead_in = 777.1},
          seed);
  bench.rx[0].scoreboard.expected[0].cause = MGO_CAUSE_HOST_ABORT;
  bench.rx[1].scoreboard.expected = {
      {h, MGO_CAUSE_HEADER_ERROR}, {h, MGO_CAUSE_BAD_LENGTH}, {h, MGO_CAUSE_BAD_LENGTH}, {6, MGO_CAUSE_END}};
  bench.rx[2].scoreboard.expected = {{h, MGO_CAUSE_HEADER_TIMEOUT}, {7, MGO_CAUSE_END}};
  plan_replies(bench, 1, {{.ok = false}, {.length = MaxLength + 1}, {.length = h - 1}, {}});
  plan_replies(bench, 2, {{.other_number = 1, .real_after = false}, {.other_number = 2}});
  bench.reset(10);
  for (int i = 0; i < 16; ++i) bench.tick();
  if (!bring_up(bench, {0, 1, 2, 3})) return finish(bench, "host_abort_and_header");

  // Host abort of rx0's first packet
  RxAgent& host = bench.rx[0];
  if (!bench.run_until([&] { return host.scoreboard.open_symbols() >= 4; }, "rx0 symbol 4"))
    return finish(bench, "host_abort_and_header");
  std::printf("[%10llu] rx0 CTRL.ABORT written after %d symbols\n", (unsigned long long)bench.cycle,
              host.scoreboard.open_symbols());
  bench.write(0, MGO_CTRL, MGO_CTRL_ENABLE_MASK | MGO_CTRL_ABORT_MASK);

  if (run_traffic(bench)) {
    std::printf("[%10llu] all closing records received\n", (unsigned long long)bench.cycle);
    for (int r = 0; r < NumRx && bench.error.empty(); ++r) {
      const RxAgent& a = bench.rx[r];
      for (size_t j = 0; j < a.scoreboard.results.size(); ++j)
        if (a.scoreboard.results[j].record.end) check_packet(bench, r, j, std::max(0, int(a.starts[j]) - 200), 0.5);
    }
    check_extra(bench);
    check_counters(bench);
  }
  return finish(bench, "host_abort_and_header");
}

// False detection on a periodic burst, then a real packet during acquisition
int test_false_alarm_then_packet(uint64_t seed) {
  Bench bench(seed);
  bench.watchdog = 1500000;
  const int gaps[NumRx] = {20, 60, 120, 200};
  for (int r = 0; r < NumRx; ++r) {
    const int n = 128 << r;
    prepare(bench, r,
            {.n = n, .cp = std::min(n / 4, 128), .smooth = r & 1, .carrier_hz = 36600.0, .ready_probability = 0.8,
             .stall_max = 8, .lengths = {8, 6}, .lead_in = 1500.0 + 13.7 * r},
            seed);
    RxAgent& a = bench.rx[r];
    const int length = a.air.lag + DetWindow + 2 * DetHold;
    add_interferer(a, a.starts[0] - gaps[r] - length, length, -70000.0, 6000.0, seed * 13 + r);
  }
  bench.reset(10);
  for (int i = 0; i < 16; ++i) bench.tick();
  if (bring_up(bench, {0, 1, 2, 3}) && run_traffic(bench)) {
    std::printf("[%10llu] all closing records received\n", (unsigned long long)bench.cycle);
    for (int r = 0; r < NumRx; ++r) {
      model_skips_burst(bench.rx[r], 0);
      check_extra_causes(bench, r, 1, {MGO_CAUSE_NOT_CONFIRMED, MGO_CAUSE_NO_LTS, MGO_CAUSE_PREEMPTED});
      check_numerics(bench, r, 0.5);
    }
    check_counters(bench);
  }
  return finish(bench, "false_alarm_then_packet");
}

// Strong packet that steps the gain down, then a weak packet at 3 dB
int test_weak_after_strong(uint64_t seed) {
  Bench bench(seed);
  bench.watchdog = 1500000;
  const double weak = 200.0, strong = 16000.0;
  for (int r = 0; r < 2; ++r) {
    prepare(bench, r,
            {.n = 128 << r, .cp = 32, .smooth = 1, .carrier_hz = 25000.0 - 40000.0 * r, .snr_db = 3.0,
             .ready_probability = 0.8, .stall_max = 6, .lengths = {6, 6}, .lead_in = 600.0 + 37.1 * r, .gap = 3000,
             .amplitude = weak, .agc = true},
            seed);

    // Re-render the first packet strong and without noise of its own
    RxAgent& a = bench.rx[r];
    ChannelConfig loud = a.channel;
    loud.snr_db = 300.0;
    loud.amplitude = strong;
    ChannelConfig quiet = a.channel;
    const int length = int(a.received.samples.size());
    const Received first = render_stream({{&a.packets[0].wave, a.starts[0]}}, length, loud, seed * 31 + r);
    const Received second = render_stream({{&a.packets[1].wave, a.starts[1]}}, length, quiet, seed * 37 + r);
    for (int n = 0; n < length; ++n) a.received.samples[n] = first.samples[n] + second.samples[n];
    a.received.noise_variance = second.noise_variance;
    a.quant_shift = std::clamp(int(std::floor(std::log2(std::sqrt(second.noise_variance / 2.0)))), 0, 15);
    std::printf("rx%d: first packet re-rendered at %.0f LSB rms, second at %.0f LSB rms and 3 dB\n", r, strong, weak);
  }
  bench.reset(10);
  for (int i = 0; i < 16; ++i) bench.tick();
  if (bring_up(bench, {0, 1}) && run_traffic(bench)) {
    std::printf("[%10llu] all closing records received\n", (unsigned long long)bench.cycle);
    for (int r = 0; r < 2 && bench.error.empty(); ++r) {
      RxAgent& a = bench.rx[r];
      std::printf("rx%d: %zu gain steps, front-end gain %+d dB at the end\n", r, a.gain_steps.size(),
                  a.front_end.gain_db);
      if (a.front_end.gain_db != 0)
        bench.fail("rx" + std::to_string(r) + " gain not restored after the last packet (" +
                   std::to_string(a.front_end.gain_db) + " dB)");
      if (a.gain_steps.empty() || a.gain_steps[0].step >= 0)
        bench.fail("rx" + std::to_string(r) + " strong packet did not step the gain down");
      check_packet(bench, r, 0, 0, 0.5);

      // Weak packet placed like the model's within the 3 dB of the detection test
      const ModelPacket model = model_receive(a.fed, std::max(0, int(a.starts[1]) - 200), 6, a.air, model_config(a));
      const double rtl_snr = snr_db(a.scoreboard.results.at(1).tones, a.packets[1].data);
      const double model_snr = model.found ? snr_db(model.tones, a.packets[1].data) : -99.0;
      std::printf("rx%d weak packet: SNR RTL %.2f dB, model %.2f dB\n", r, rtl_snr, model_snr);
      if (!model.found) bench.fail("rx" + std::to_string(r) + " weak packet: model found no packet");
      if (rtl_snr < model_snr - 3.0)
        bench.fail("rx" + std::to_string(r) + " weak packet SNR " + std::to_string(rtl_snr) +
                   " dB, more than 3 dB below the model's " + std::to_string(model_snr) + " dB");
    }
    check_extra(bench);
    check_counters(bench);
  }
  return finish(bench, "weak_after_strong");
}

#include "tests_corner.h"
#include "tests_ft.h"
#include "tests_gls.h"
#include "tests_perf.h"
#include "tests_agc.h"
#include "tests_scale.h"
#include "tests_listen.h"
#include "tests_acq.h"
#include "tests_cov.h"
#include "tests_scan.h"
#include "tests_dc.h"
#include "tests_output.h"
#include "tests_abort.h"
#include "tests_chain.h"
#include "tests_dispersive.h"
#include "tests_lts_head.h"

}  // namespace

int main(int argc, char** argv) {
  Bench::argc = argc;
  Bench::argv = argv;
  const std::string test = plusarg("test").empty() ? "e2e_quad" : plusarg("test");
  const uint64_t seed = plusarg("seed").empty() ? 1 : std::stoull(plusarg("seed"));
  std::printf("test %s, seed %llu\n", test.c_str(), (unsigned long long)seed);
  if (test == "e2e_quad") return test_e2e_quad(seed);
  if (test == "multipath_quad") return test_multipath_quad(seed);
  if (test == "drift_slip") return test_drift_slip(seed);
  if (test == "agc_levels") return test_agc_levels(seed);
  if (test == "agc_held_wait") return test_agc_held_wait(seed);
  if (test == "mode_change") return test_mode_change(seed);
  if (test == "detect_3db") return test_detect_3db(seed);
  if (test == "noise_only") return test_noise_only(seed, 250000);
  if (test == "latency_1024") return test_latency_1024(seed);
  if (test == "reset_first_cycle") return test_reset_first_cycle(seed);
  if (test == "soft_reset_traffic") return test_soft_reset_traffic(seed);
  if (test == "host_abort_and_header") return test_host_abort_and_header(seed);
  if (test == "false_alarm_then_packet") return test_false_alarm_then_packet(seed);
  if (test == "weak_after_strong") return test_weak_after_strong(seed);
  if (test == "abort_while_older_finishes") return test_abort_while_older_finishes(seed);
  if (test == "coarse_edge") return test_coarse_edge(seed);
  if (test == "drift_slip_1024") return test_drift_slip_1024(seed);
  if (test == "mode_change_isolation") return test_mode_change_isolation(seed);
  if (test == "abort_records") return test_abort_records(seed);
  if (test == "abort_records_stalled") return test_abort_records_stalled(seed);
  if (test == "saturation") return test_saturation(seed);
  if (test == "full_scale") return test_full_scale(seed);
  if (test == "full_scale_clip_24") return test_full_scale_clip_24(seed);
  if (test == "soft_reset_isolation") return test_soft_reset_isolation(seed);
  if (test == "rst_n_mid_packet") return test_rst_n_mid_packet(seed);
  if (test == "scan_reset") return test_scan_reset(seed);
  if (test == "output_rate") return test_output_rate(seed);
  if (test == "output_stall") return test_output_stall(seed);
  if (test == "false_alarm_128") return test_false_alarm_size(seed, 128);
  if (test == "false_alarm_256") return test_false_alarm_size(seed, 256);
  if (test == "false_alarm_512") return test_false_alarm_size(seed, 512);
  if (test == "false_alarm_1024") return test_false_alarm_size(seed, 1024);
  if (test == "window_position") return test_window_position(seed);
  if (test == "leading_edge_128") return test_leading_edge(seed, 128);
  if (test == "leading_edge_1024") return test_leading_edge(seed, 1024);
  if (test == "leading_edge_span_128") return test_leading_edge(seed, 128, true);
  if (test == "leading_edge_span_1024") return test_leading_edge(seed, 1024, true);
  if (test == "fine_freq_128") return test_fine_freq(seed, 128);
  if (test == "fine_freq_256") return test_fine_freq(seed, 256);
  if (test == "fine_freq_512") return test_fine_freq(seed, 512);
  if (test == "fine_freq_1024") return test_fine_freq(seed, 1024);
  if (test == "multipath_cp4_0db") return test_multipath_spread(seed, 0.0);
  if (test == "multipath_cp4_20db") return test_multipath_spread(seed, 20.0);
  if (test == "lag_32_128") return test_lag_range(seed);
  if (test == "late_header_lost") return test_late_header_lost(seed);
  if (test == "late_header_end") return test_late_header_end(seed);
  if (test == "late_header_preempted") return test_late_header_preempted(seed);
  if (test == "late_header_overrun") return test_late_header_overrun(seed);
  if (test == "header_race") return test_header_race(seed);
  if (test == "coarse_overflow") return test_coarse_overflow(seed);
  if (test == "coarse_single_peak") return test_coarse_single_peak(seed);
  if (test == "guard_minimum") return test_guard_minimum(seed);
  if (test == "cp_minimum") return test_cp_minimum(seed);
  if (test == "abort_places") return test_abort_places(seed);
  if (test == "perf_loss") return test_perf_loss(seed);
  if (test == "perf_detect") return test_perf_detect(seed);
  if (test == "perf_false_alarm") return test_perf_false_alarm(seed);
  if (test == "dc_tone_256") return test_dc_tone(seed, 256);
  if (test == "dc_tone_1024") return test_dc_tone(seed, 1024);
  if (test == "dc_step_listen") return test_dc_step_listen(seed);
  if (test == "dc_first_packet_soft_reset") return test_dc_first_packet_soft_reset(seed);
  if (test == "eq_saturation") return test_eq_saturation(seed);
  if (test == "gls_packet") return test_gls_packet(seed);
  if (test == "acq_cp4_1024_0db") return test_acq_spread(seed, 1024, 256, 0.0, 3, 4);
  if (test == "acq_cp4_1024_20db") return test_acq_spread(seed, 1024, 256, 20.0, 3, 4);
  if (test == "acq_cp4_256_30db") return test_acq_spread(seed, 256, 64, 30.0, 6, 6);
  if (test == "acq_overrun_128_0db") return test_acq_overrun(seed);
  if (test == "acq_false_crossing_128") return test_acq_false_crossing(seed);
  if (test == "abort_sweep") return test_abort_sweep(seed);
  if (test == "span_noise_tail_512") return test_chain_noise_tail(seed);
  if (test == "span_bpsk_period_256") return test_chain_bpsk_period(seed);
  if (test == "lts_span_kept_peak_512") return test_chain_kept_lts(seed);
  if (test == "lts_span_late_replace_512") return test_chain_late_replace(seed);
  if (test == "lts_span_row128") return test_lts_span_row128(seed);
  if (test == "coarse_sp_taps_above_lag") return test_chain_taps_above_period(seed);
  if (test == "coarse_guard_segments_16") return test_chain_guard_products(seed);
  if (test == "coarse_second_preamble") return test_chain_second_preamble(seed);
  if (test == "agc_step_in_preamble") return test_chain_agc_step(seed);
  if (test == "track_lag_128") return test_chain_lag_128(seed);
  if (test == "agc_dc_step_track") return test_chain_dc_step(seed);
  if (test == "span_rms8_256") return test_span_rms8_256(seed);
  if (test == "span_rms16_512") return test_span_rms16_512(seed);
  if (test == "span_no_lts_bound") return test_span_no_lts_bound(seed);
  if (test == "lts_span_late_replace_sizes") return test_lts_span_late_replace_sizes(seed);
  if (test == "lts_head_periodic_512") return test_lts_head(seed);
  if (test == "lts_head_periodic_512_notrack") return test_lts_head_notrack(seed);
  if (test == "lts_head_periodic_512_candidate") return test_lts_head_candidate(seed);
  std::printf("FAIL %s: unknown test\n", test.c_str());
  return 1;
}
