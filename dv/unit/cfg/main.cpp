// Configuration unit test

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_cfg.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

#include "../../../sw/mgo_ofdmrx_regs.h"

namespace {

constexpr uint64_t kWatchdogCycles = 400000;
constexpr int kSoftHoldCycles = 16;

struct Reg {
  const char *name;
  uint32_t offset;
  uint32_t reset;
  uint32_t writable;
  bool shadow;
};

// Writable masks are the union of the documented field masks
const std::vector<Reg> kConfigRegs = {
    {"FFT_CFG", MGO_FFT_CFG, MGO_FFT_CFG_RESET, MGO_FFT_CFG_SIZE_MASK | MGO_FFT_CFG_CP_LEN_MASK, true},
    {"DET_CFG", MGO_DET_CFG, MGO_DET_CFG_RESET,
     MGO_DET_CFG_LAG_MASK | MGO_DET_CFG_WINDOW_MASK | MGO_DET_CFG_HOLD_COUNT_MASK |
         MGO_DET_CFG_DC_SHIFT_MASK | MGO_DET_CFG_QUANT_SHIFT_MASK,
     true},
    {"DET_THRESH", MGO_DET_THRESH, MGO_DET_THRESH_RESET,
     MGO_DET_THRESH_THRESHOLD_MASK | MGO_DET_THRESH_REARM_THRESHOLD_MASK, true},
    {"AGC_CFG", MGO_AGC_CFG, MGO_AGC_CFG_RESET,
     MGO_AGC_CFG_ENABLE_MASK | MGO_AGC_CFG_DC_GAIN_MASK | MGO_AGC_CFG_WINDOW_LOG2_MASK |
         MGO_AGC_CFG_TARGET_LEVEL_MASK | MGO_AGC_CFG_HYSTERESIS_MASK | MGO_AGC_CFG_STEP_LIMIT_MASK,
     true},
    {"AGC_TIME", MGO_AGC_TIME, MGO_AGC_TIME_RESET, MGO_AGC_TIME_SETTLE_MASK | MGO_AGC_TIME_SPAN_MASK,
     true},
    {"FT_CFG", MGO_FT_CFG, MGO_FT_CFG_RESET,
     MGO_FT_CFG_SP_TAPS_MASK | MGO_FT_CFG_LTS_TAPS_MASK | MGO_FT_CFG_CONFIRM_PERIODS_MASK |
         MGO_FT_CFG_EDGE_FRACTION_MASK,
     true},
    {"FT_THRESH", MGO_FT_THRESH, MGO_FT_THRESH_RESET,
     MGO_FT_THRESH_SP_THRESHOLD_MASK | MGO_FT_THRESH_LTS_THRESHOLD_MASK, true},
    {"FT_TIMING", MGO_FT_TIMING, MGO_FT_TIMING_RESET,
     MGO_FT_TIMING_HISTORY_DEPTH_MASK | MGO_FT_TIMING_TIMING_ADVANCE_MASK |
         MGO_FT_TIMING_SEARCH_TIMEOUT_MASK,
     true},
    {"CE_CFG", MGO_CE_CFG, MGO_CE_CFG_RESET,
     MGO_CE_CFG_SMOOTH_TAPS_MASK | MGO_CE_CFG_W3_CENTER_MASK | MGO_CE_CFG_W3_SIDE_MASK, true},
    {"PILOT_CFG", MGO_PILOT_CFG, MGO_PILOT_CFG_RESET, MGO_PILOT_CFG_NUM_PILOTS_MASK, true},
    {"HDR_CFG", MGO_HDR_CFG, MGO_HDR_CFG_RESET,
     MGO_HDR_CFG_HEADER_SYMBOLS_MASK | MGO_HDR_CFG_MAX_LENGTH_MASK, true},
    {"HDR_TIMEOUT", MGO_HDR_TIMEOUT, MGO_HDR_TIMEOUT_RESET, MGO_HDR_TIMEOUT_TIMEOUT_MASK, true},
    {"STALL_TIMEOUT", MGO_STALL_TIMEOUT, MGO_STALL_TIMEOUT_RESET, MGO_STALL_TIMEOUT_TIMEOUT_MASK, true},
    {"CE_WEIGHTS", MGO_CE_WEIGHTS, MGO_CE_WEIGHTS_RESET,
     MGO_CE_WEIGHTS_W5_CENTER_MASK | MGO_CE_WEIGHTS_W5_INNER_MASK | MGO_CE_WEIGHTS_W5_OUTER_MASK, true},
    {"PILOT_LOOP", MGO_PILOT_LOOP, MGO_PILOT_LOOP_RESET,
     MGO_PILOT_LOOP_CARRIER_KP_MASK | MGO_PILOT_LOOP_CARRIER_KI_MASK | MGO_PILOT_LOOP_TIMING_KP_MASK |
         MGO_PILOT_LOOP_TIMING_KI_MASK,
     true},
    {"FT_SPAN", MGO_FT_SPAN, MGO_FT_SPAN_RESET,
     MGO_FT_SPAN_LTS_SPAN_MASK | MGO_FT_SPAN_SP_SPAN_MASK | MGO_FT_SPAN_TRACK_MASK, true},
};

// Read-only registers
const std::vector<Reg> kReadOnlyRegs = {
    {"STATUS", MGO_STATUS, MGO_STATUS_RESET, 0, false},
    {"MEAS_COARSE", MGO_MEAS_COARSE, 0, 0, false},
    {"MEAS_FINE", MGO_MEAS_FINE, 0, 0, false},
    {"MEAS_POWER", MGO_MEAS_POWER, 0, 0, false},
    {"MEAS_NOISE", MGO_MEAS_NOISE, 0, 0, false},
    {"MEAS_CLOSE", MGO_MEAS_CLOSE, 0, 0, false},
    {"COUNT_PKT", MGO_COUNT_PKT, 0, 0, false},
    {"COUNT_ABORT", MGO_COUNT_ABORT, 0, 0, false},
    {"COUNT_SAT", MGO_COUNT_SAT, 0, 0, false},
    {"COUNT_TRIGGER", MGO_COUNT_TRIGGER, 0, 0, false},
    {"MEAS_TONES", MGO_MEAS_TONES, 0, 0, false},
    {"ID", MGO_ID, MGO_ID_RESET, 0, false},
};

const std::vector<uint32_t> kUnmapped = {0x050, 0x054, 0x07C, 0x0A8, 0x0F8, 0x100, 0x1FC, 0x600, 0x800, 0xFFC};

struct Resp {
  uint32_t data;
  bool error;
  int waits;
};

class Bench {
 public:
  explicit Bench(VerilatedContext *context) : top_(new Vtb_cfg{context}), rng_(20261220) {
    // Start high so that the reset sees a falling edge, as at power-up
    top_->clk = 0;
    top_->rst_n = 1;
    top_->psel = 0;
    top_->penable = 0;
    top_->pwrite = 0;
    top_->paddr = 0;
    top_->pwdata = 0;
    top_->pstrb = 0;
    top_->pprot = 0;
    top_->be_cfg_tone_rd_en = 0;
    top_->be_cfg_tone_rd_bin = 0;
    top_->seq_state = MGO_STATE_DISABLED;
    top_->seq_cfg_commit_ok = 1;
    top_->seq_cfg_soft_ready = 0;
    top_->seq_cfg_trigger = 0;
    top_->ing_cfg_saturated = 0;
    top_->egr_cfg_record_valid = 0;
    top_->eval();
    top_->rst_n = 0;
    top_->eval();
  }

  ~Bench() {
    top_->final();
#if VM_COVERAGE
    top_->contextp()->coveragep()->write();
#endif
  }

  Vtb_cfg *top() { return top_.get(); }
  uint64_t cycle() const { return cycle_; }
  int errors() const { return errors_; }

  // Evaluate the low phase, then the rising edge
  void settle() {
    top_->clk = 0;
    top_->eval();
  }

  // Outputs are sampled in the low phase, just before the edge
  void edge() {
    soft_model();
    pulses();
    top_->clk = 1;
    top_->eval();
    ++cycle_;
    if (cycle_ > kWatchdogCycles) {
      std::printf("FAIL cfg: watchdog after %llu cycles\n", static_cast<unsigned long long>(cycle_));
      std::exit(1);
    }
  }

  void tick(int count = 1) {
    for (int i = 0; i < count; ++i) {
      settle();
      edge();
    }
  }

  void check(bool ok, const std::string &what) {
    if (!ok) {
      ++errors_;
      if (errors_ <= 20) {
        std::printf("  error at cycle %llu: %s\n", static_cast<unsigned long long>(cycle_), what.c_str());
      }
    }
  }

  // One APB transfer, optionally raising commit_ok in its first access cycle
  Resp apb(bool write, uint32_t addr, uint32_t wdata = 0, uint8_t strb = 0xF, int raise_commit = 0) {
    top_->psel = 1;
    top_->penable = 0;
    top_->pwrite = write;
    top_->paddr = addr;
    top_->pwdata = wdata;
    top_->pstrb = write ? strb : 0;
    top_->pprot = rng_() & 7;
    tick();
    top_->penable = 1;
    if (raise_commit) {
      top_->seq_cfg_commit_ok = 1;
    }
    Resp resp{0, false, 0};
    for (;;) {
      settle();
      if (top_->pready) {
        resp.data = top_->prdata;
        resp.error = top_->pslverr;
        edge();
        break;
      }
      edge();
      ++resp.waits;
      if (resp.waits > 8) {
        check(false, "pready never rose");
        break;
      }
    }
    top_->psel = 0;
    top_->penable = 0;
    top_->pwrite = 0;
    return resp;
  }

  uint32_t read(uint32_t addr) { return apb(false, addr).data; }
  void write(uint32_t addr, uint32_t data, uint8_t strb = 0xF) { apb(true, addr, data, strb); }

  uint32_t random() { return static_cast<uint32_t>(rng_()); }

  // Soft reset handshake as the sequencer performs it
  void soft_model() {
    if (top_->cfg_seq_soft_req && !soft_seen_) {
      soft_seen_ = true;
      soft_delay_ = 5;
    }
    if (soft_seen_ && soft_delay_ > 0 && --soft_delay_ == 0) {
      top_->seq_cfg_soft_ready = 1;
    }
    if (top_->cfg_x_soft_reset) {
      top_->seq_cfg_soft_ready = 0;
      soft_seen_ = false;
      ++soft_hold_;
    }
  }

  void pulses() {
    if (top_->cfg_x_commit) {
      ++commits_;
    }
    if (top_->cfg_seq_host_abort) {
      ++host_aborts_;
    }
  }

  int soft_hold_ = 0;
  int commits_ = 0;
  int host_aborts_ = 0;

 private:
  std::unique_ptr<Vtb_cfg> top_;
  std::mt19937 rng_;
  uint64_t cycle_ = 0;
  int errors_ = 0;
  bool soft_seen_ = false;
  int soft_delay_ = 0;
};

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof(text), "0x%08x", value);
  return text;
}

uint32_t active_word(Bench &bench, int index) { return bench.top()->active_word[index]; }

int config_index(uint32_t offset) { return static_cast<int>((offset - MGO_FFT_CFG) / 4); }

uint32_t field_bits(const uint32_t *words, int lsb, int width) {
  uint32_t value = 0;
  for (int bit = 0; bit < width; ++bit) {
    int position = lsb + bit;
    value |= ((words[position / 32] >> (position % 32)) & 1u) << bit;
  }
  return value;
}

// First access right after reset and reset values
void test_reset(Bench &bench) {
  std::printf("reset: first-cycle access and reset values\n");
  bench.tick(3);

  // A write that reaches its access phase inside reset waits for the release
  Vtb_cfg *top = bench.top();
  top->psel = 1;
  top->pwrite = 1;
  top->paddr = MGO_PILOT_CFG;
  top->pwdata = 0x21;
  top->pstrb = 0xF;
  bench.tick();
  top->penable = 1;
  for (int i = 0; i < 2; ++i) {
    bench.settle();
    bench.check(!top->pready, "pready high during reset");
    bench.edge();
  }
  top->rst_n = 1;
  int waits = 0;
  for (;;) {
    bench.settle();
    if (top->pready) {
      bench.check(!top->pslverr, "write across reset release failed");
      bench.edge();
      break;
    }
    bench.edge();
    bench.check(++waits < 4, "write across reset release never completed");
  }
  top->psel = 0;
  top->penable = 0;
  top->pwrite = 0;
  bench.check(bench.read(MGO_PILOT_CFG) == 0x21, "write across reset release lost");
  bench.write(MGO_PILOT_CFG, MGO_PILOT_CFG_RESET);

  // First access right after a reset pulse
  top->rst_n = 0;
  bench.tick(2);
  top->rst_n = 1;
  Resp first = bench.apb(false, MGO_FFT_CFG);
  bench.check(!first.error && first.data == MGO_FFT_CFG_RESET,
              "first access after reset read " + hex(first.data));
  for (const Reg &reg : kConfigRegs) {
    uint32_t value = bench.read(reg.offset);
    bench.check(value == reg.reset, std::string(reg.name) + " reset " + hex(value) + " expected " + hex(reg.reset));
    bench.check(active_word(bench, config_index(reg.offset)) == reg.reset,
                std::string(reg.name) + " active reset value");
  }
  for (const Reg &reg : kReadOnlyRegs) {
    uint32_t value = bench.read(reg.offset);
    bench.check(value == reg.reset, std::string(reg.name) + " reset " + hex(value));
  }
  bench.check(bench.read(MGO_CTRL) == MGO_CTRL_RESET, "CTRL reset");
  bench.check(bench.read(MGO_IRQ_STATUS) == MGO_IRQ_STATUS_RESET, "IRQ_STATUS reset");
  bench.check(bench.read(MGO_IRQ_MASK) == MGO_IRQ_MASK_RESET, "IRQ_MASK reset");
  for (int i = 0; i < 4; ++i) {
    bench.check(bench.read(MGO_SP_TAP(i * 17)) == 0, "SP tap reset");
    bench.check(bench.read(MGO_PILOT(i * 31)) == 0, "pilot reset");
  }
}

// Probe every word of the window and record what the design answers. The register document
// check (check.py) compares this record with the document and the C header.
void probe_map(Bench &bench) {
  std::printf("map: probing every word of the receiver window\n");
  constexpr uint32_t kWindowBytes = 0x2000;
  constexpr uint32_t kPageBytes = 0x100;
  constexpr int kCommandCycles = 64;
  std::vector<Resp> reset_reads;

  // Read every word before any write, for the reset values
  for (uint32_t offset = 0; offset < kWindowBytes; offset += 4) {
    reset_reads.push_back(bench.apb(false, offset));
  }

  // Write ones, then zeros, then restore, giving commands time to finish on the first page
  FILE *out = std::fopen("register_map.txt", "w");
  if (out == nullptr) {
    bench.check(false, "cannot write register_map.txt");
    return;
  }
  std::fprintf(out, "# offset read_error write_error reset before ones zeros\n");
  for (uint32_t offset = 0; offset < kWindowBytes; offset += 4) {
    const int settle = offset < kPageBytes ? kCommandCycles : 0;
    const Resp before = bench.apb(false, offset);
    const Resp write = bench.apb(true, offset, 0xFFFFFFFFu);
    bench.tick(settle);
    const Resp ones = bench.apb(false, offset);
    bench.apb(true, offset, 0);
    bench.tick(settle);
    const Resp zeros = bench.apb(false, offset);
    bench.apb(true, offset, before.data);
    bench.tick(settle);
    const Resp &reset = reset_reads[offset / 4];
    std::fprintf(out, "0x%04x %d %d 0x%08x 0x%08x 0x%08x 0x%08x\n", offset, reset.error ? 1 : 0, write.error ? 1 : 0,
                 reset.data, before.data, ones.data, zeros.data);
  }
  std::fclose(out);
  bench.write(MGO_IRQ_STATUS, MGO_IRQ_ALL_MASK);
  bench.check(bench.read(MGO_IRQ_STATUS) == 0, "IRQ_STATUS not clear after the map probe");
}

// Access types, byte strobes and address timing
void test_access(Bench &bench) {
  std::printf("access: RW masks, strobes, read-only, unmapped, wait states\n");
  for (const Reg &reg : kConfigRegs) {
    Resp ones = bench.apb(true, reg.offset, 0xFFFFFFFFu);
    bench.check(!ones.error && ones.waits == 0, std::string(reg.name) + " write response");
    uint32_t value = bench.read(reg.offset);
    bench.check(value == reg.writable, std::string(reg.name) + " all ones read " + hex(value));
    bench.write(reg.offset, 0);
    bench.check(bench.read(reg.offset) == 0, std::string(reg.name) + " zero");
    for (int lane = 0; lane < 4; ++lane) {
      uint32_t pattern = bench.random();
      uint32_t before = bench.random() & reg.writable;
      bench.write(reg.offset, before);
      bench.write(reg.offset, pattern, static_cast<uint8_t>(1u << lane));
      uint32_t lane_mask = 0xFFu << (8 * lane);
      uint32_t expected = (before & ~lane_mask) | (pattern & lane_mask & reg.writable);
      bench.check(bench.read(reg.offset) == expected, std::string(reg.name) + " strobe lane " + std::to_string(lane));
    }
    bench.write(reg.offset, reg.reset);
  }
  for (const Reg &reg : kReadOnlyRegs) {
    uint32_t before = bench.read(reg.offset);
    Resp resp = bench.apb(true, reg.offset, 0xFFFFFFFFu);
    bench.check(!resp.error, std::string(reg.name) + " write to read-only reports an error");
    bench.check(bench.read(reg.offset) == before, std::string(reg.name) + " changed by a write");
  }
  for (uint32_t offset : kUnmapped) {
    Resp wr = bench.apb(true, offset, 0xFFFFFFFFu);
    Resp rd = bench.apb(false, offset);
    bench.check(wr.error && rd.error && rd.data == 0 && wr.waits == 0 && rd.waits == 0,
                "unmapped " + hex(offset) + " response");
  }
  for (const Reg &reg : kConfigRegs) {
    bench.check(bench.read(reg.offset) == reg.reset, std::string(reg.name) + " disturbed by unmapped writes");
  }
  // Low address bits are ignored
  bench.write(MGO_PILOT_CFG | 2u, 0x5A);
  bench.check(bench.read(MGO_PILOT_CFG | 1u) == 0x5A, "paddr bits 1:0 not ignored");
  bench.write(MGO_PILOT_CFG, MGO_PILOT_CFG_RESET);
  Resp tone = bench.apb(false, MGO_TONE(3));
  Resp tap = bench.apb(false, MGO_SP_TAP(3));
  bench.check(tone.waits == 1 && tap.waits == 0, "table wait states");
}

// Tables while open, and refused while not
void test_tables(Bench &bench) {
  std::printf("tables: load and read back through APB and the unit ports\n");
  std::vector<uint32_t> sp(MGO_SP_TAPS_COUNT), lts(MGO_LTS_TAPS_COUNT), pilots(MGO_PILOTS_COUNT),
      tones(MGO_TONES_COUNT);
  for (uint32_t i = 0; i < MGO_SP_TAPS_COUNT; ++i) {
    sp[i] = bench.random() & (MGO_TAP_RE_MASK | MGO_TAP_IM_MASK);
    bench.write(MGO_SP_TAP(i), sp[i] | 0xFFFFFF00u);
    lts[i] = bench.random() & (MGO_TAP_RE_MASK | MGO_TAP_IM_MASK);
    bench.write(MGO_LTS_TAP(i), lts[i]);
  }
  for (uint32_t i = 0; i < MGO_PILOTS_COUNT; ++i) {
    pilots[i] = bench.random() & MGO_PILOT_BIN_MASK;
    bench.write(MGO_PILOT(i), pilots[i] | 0xFFFFFC00u);
  }
  const uint32_t tone_mask =
      MGO_TONE_KIND_MASK | MGO_TONE_TRAIN_MASK | MGO_TONE_TRAIN_VALUE_MASK | MGO_TONE_PILOT_VALUE_MASK;
  for (uint32_t k = 0; k < MGO_TONES_COUNT; ++k) {
    tones[k] = bench.random() & tone_mask;
    Resp resp = bench.apb(true, MGO_TONE(k), tones[k] | 0x80u);
    bench.check(!resp.error && resp.waits == 1, "tone write response");
  }
  // Pilot high byte alone
  bench.write(MGO_PILOT(5), 0x00000300u, 0x2);
  pilots[5] = (pilots[5] & 0xFFu) | 0x300u;

  for (uint32_t i = 0; i < MGO_SP_TAPS_COUNT; ++i) {
    bench.check(bench.read(MGO_SP_TAP(i)) == sp[i], "SP tap readback " + std::to_string(i));
    bench.check(bench.read(MGO_LTS_TAP(i)) == lts[i], "LTS tap readback " + std::to_string(i));
    bench.check(field_bits(&bench.top()->sp_taps[0], 8 * i, 8) == sp[i], "SP tap port " + std::to_string(i));
    bench.check(field_bits(&bench.top()->lts_taps[0], 8 * i, 8) == lts[i], "LTS tap port " + std::to_string(i));
  }
  for (uint32_t i = 0; i < MGO_PILOTS_COUNT; ++i) {
    bench.check(bench.read(MGO_PILOT(i)) == pilots[i], "pilot readback " + std::to_string(i));
    bench.check(field_bits(&bench.top()->pilots[0], 10 * i, 10) == pilots[i], "pilot port " + std::to_string(i));
  }
  for (uint32_t k = 0; k < MGO_TONES_COUNT; ++k) {
    Resp resp = bench.apb(false, MGO_TONE(k));
    bench.check(!resp.error && resp.data == tones[k], "tone readback " + std::to_string(k));
  }

  // Back-end read port, latency one
  int port_errors = 0;
  for (uint32_t k = 0; k < MGO_TONES_COUNT; ++k) {
    bench.top()->be_cfg_tone_rd_en = 1;
    bench.top()->be_cfg_tone_rd_bin = k;
    bench.tick();
    bench.top()->be_cfg_tone_rd_en = 0;
    bench.settle();
    if (bench.top()->tone_rd_data != tones[k]) {
      ++port_errors;
    }
  }
  bench.check(port_errors == 0, "back-end tone reads wrong: " + std::to_string(port_errors));

  // Refused while not disabled or while the back end is busy
  std::printf("tables: refused outside disabled with an idle back end\n");
  const uint32_t states[] = {MGO_STATE_LISTEN, MGO_STATE_ACQUIRE, MGO_STATE_TRACK, MGO_STATE_DISABLED};
  for (uint32_t state : states) {
    bench.top()->seq_state = state;
    bench.top()->seq_cfg_commit_ok = (state == MGO_STATE_DISABLED) ? 0 : 1;
    bench.check((bench.read(MGO_STATUS) & MGO_STATUS_TABLE_OPEN_MASK) == 0, "TABLE_OPEN while closed");
    Resp wsp = bench.apb(true, MGO_SP_TAP(1), ~sp[1] & 0xFFu);
    Resp wpl = bench.apb(true, MGO_PILOT(2), ~pilots[2] & 0x3FFu);
    Resp wto = bench.apb(true, MGO_TONE(7), ~tones[7] & tone_mask);
    Resp rsp = bench.apb(false, MGO_SP_TAP(1));
    Resp rto = bench.apb(false, MGO_TONE(7));
    bench.check(wsp.error && wpl.error && wto.error && rsp.error && rto.error, "refused table access without PSLVERR");
    bench.check(rsp.data == 0 && rto.data == 0, "refused table read returned data");
    bench.check(wto.waits == 1 && rto.waits == 1 && wsp.waits == 0, "refused access timing");
  }
  bench.top()->seq_state = MGO_STATE_DISABLED;
  bench.top()->seq_cfg_commit_ok = 1;
  bench.check(bench.read(MGO_SP_TAP(1)) == sp[1] && bench.read(MGO_PILOT(2)) == pilots[2] &&
                  bench.read(MGO_TONE(7)) == tones[7],
              "refused table write had an effect");
}

// Commit timing and the write-during-copy rule
void test_commit(Bench &bench) {
  std::printf("commit: waits for commit_ok, copies once, write in the copy cycle\n");
  bench.top()->seq_state = MGO_STATE_TRACK;
  bench.top()->seq_cfg_commit_ok = 0;
  bench.write(MGO_IRQ_STATUS, MGO_IRQ_ALL_MASK);
  uint32_t det = MGO_FIELD_SET(MGO_DET_CFG_LAG, 32) | MGO_FIELD_SET(MGO_DET_CFG_WINDOW, 48);
  bench.write(MGO_DET_CFG, det);
  bench.check(active_word(bench, config_index(MGO_DET_CFG)) == MGO_DET_CFG_RESET, "shadow write changed active");
  int commits = bench.commits_;
  bench.write(MGO_CTRL, MGO_CTRL_COMMIT_MASK);
  bench.tick(50);
  bench.check(bench.commits_ == commits, "commit applied while not allowed");
  bench.check((bench.read(MGO_STATUS) & MGO_STATUS_COMMIT_PENDING_MASK) != 0, "COMMIT_PENDING not set");
  bench.check(active_word(bench, config_index(MGO_DET_CFG)) == MGO_DET_CFG_RESET, "active changed before commit");
  // A second request merges
  bench.write(MGO_CTRL, MGO_CTRL_COMMIT_MASK);
  bench.top()->seq_state = MGO_STATE_LISTEN;
  bench.top()->seq_cfg_commit_ok = 1;
  bench.settle();
  bench.check(bench.top()->cfg_x_commit, "commit not in the first allowed cycle");
  bench.edge();
  bench.check(bench.commits_ == commits + 1, "commit count");
  bench.check(active_word(bench, config_index(MGO_DET_CFG)) == det, "active not updated by commit");
  bench.tick(5);
  bench.check(bench.commits_ == commits + 1, "merged request copied twice");
  uint32_t status = bench.read(MGO_STATUS);
  bench.check((status & MGO_STATUS_COMMIT_PENDING_MASK) == 0, "COMMIT_PENDING stuck");
  bench.check((bench.read(MGO_IRQ_STATUS) & MGO_IRQ_COMMIT_DONE_MASK) != 0, "COMMIT_DONE not set");

  // Shadow write in the copy cycle lands in the shadow only
  bench.top()->seq_cfg_commit_ok = 0;
  uint32_t first = MGO_FIELD_SET(MGO_HDR_CFG_HEADER_SYMBOLS, 3) | MGO_FIELD_SET(MGO_HDR_CFG_MAX_LENGTH, 200);
  uint32_t second = MGO_FIELD_SET(MGO_HDR_CFG_HEADER_SYMBOLS, 5) | MGO_FIELD_SET(MGO_HDR_CFG_MAX_LENGTH, 300);
  bench.write(MGO_HDR_CFG, first);
  bench.write(MGO_CTRL, MGO_CTRL_COMMIT_MASK);
  bench.tick(3);
  commits = bench.commits_;
  bench.apb(true, MGO_HDR_CFG, second, 0xF, 1);
  bench.check(bench.commits_ == commits + 1, "copy did not happen in the write cycle");
  bench.check(active_word(bench, config_index(MGO_HDR_CFG)) == first, "active did not take the old shadow");
  bench.check(bench.read(MGO_HDR_CFG) == second, "shadow lost the write in the copy cycle");

  // Every field reaches the active configuration
  for (const Reg &reg : kConfigRegs) {
    bench.write(reg.offset, bench.random());
  }
  bench.write(MGO_CTRL, MGO_CTRL_COMMIT_MASK);
  bench.tick(2);
  for (const Reg &reg : kConfigRegs) {
    uint32_t shadow = bench.read(reg.offset);
    bench.check(active_word(bench, config_index(reg.offset)) == shadow,
                std::string(reg.name) + " active field mapping " + hex(active_word(bench, config_index(reg.offset))) +
                    " shadow " + hex(shadow));
  }
  for (const Reg &reg : kConfigRegs) {
    bench.write(reg.offset, reg.reset);
  }
  bench.write(MGO_CTRL, MGO_CTRL_COMMIT_MASK);
  bench.tick(2);
  bench.top()->seq_state = MGO_STATE_DISABLED;
}

struct Record {
  uint32_t pkt, cause, coarse, fine, power, noise, symbols, tones;
};

void send_record(Bench &bench, const Record &record, bool clear_irq_same_cycle = false) {
  Vtb_cfg *top = bench.top();
  top->record_pkt = record.pkt;
  top->record_cause = record.cause;
  top->record_coarse = record.coarse;
  top->record_fine = record.fine;
  top->record_power = record.power;
  top->record_noise = record.noise;
  top->egr_cfg_symbols = record.symbols;
  top->egr_cfg_tones = record.tones;
  if (clear_irq_same_cycle) {
    // Access phase of the clearing write coincides with the event
    top->psel = 1;
    top->penable = 0;
    top->pwrite = 1;
    top->paddr = MGO_IRQ_STATUS;
    top->pwdata = MGO_IRQ_ALL_MASK;
    top->pstrb = 0xF;
    bench.tick();
    top->penable = 1;
    top->egr_cfg_record_valid = 1;
    bench.tick();
    top->psel = 0;
    top->penable = 0;
    top->pwrite = 0;
  } else {
    top->egr_cfg_record_valid = 1;
    bench.tick();
  }
  top->egr_cfg_record_valid = 0;
}

// Interrupts, measurements and counters
void test_status(Bench &bench) {
  std::printf("status: interrupts, measurement registers and counters\n");
  bench.write(MGO_IRQ_STATUS, MGO_IRQ_ALL_MASK);
  bench.write(MGO_IRQ_MASK, 0);
  struct Case {
    uint32_t cause;
    uint32_t bits;
  };
  const Case cases[] = {
      {MGO_CAUSE_END, MGO_IRQ_PACKET_END_MASK},
      {MGO_CAUSE_HEADER_ERROR, MGO_IRQ_PACKET_ABORT_MASK | MGO_IRQ_HEADER_ERROR_MASK},
      {MGO_CAUSE_OVERRUN, MGO_IRQ_PACKET_ABORT_MASK | MGO_IRQ_OVERRUN_MASK},
      {MGO_CAUSE_NO_LTS, MGO_IRQ_PACKET_ABORT_MASK},
      {MGO_CAUSE_HOST_ABORT, MGO_IRQ_PACKET_ABORT_MASK},
  };
  uint32_t ends = 0, aborts = 0;
  for (const Case &c : cases) {
    Record record{bench.random() & 3u, c.cause, bench.random(), bench.random(), bench.random(),
                  bench.random(), bench.random() & 0xFFFFu, bench.random()};
    send_record(bench, record);
    (c.cause == MGO_CAUSE_END ? ends : aborts)++;
    bench.check(bench.read(MGO_IRQ_STATUS) == c.bits, "IRQ_STATUS for cause " + std::to_string(c.cause));
    bench.check(!bench.top()->irq, "irq with a zero mask");
    bench.write(MGO_IRQ_MASK, c.bits);
    bench.tick();
    bench.check(bench.top()->irq, "irq not raised by its mask");
    bench.write(MGO_IRQ_MASK, MGO_IRQ_ALL_MASK & ~c.bits);
    bench.tick();
    bench.check(!bench.top()->irq, "irq raised by a masked bit");
    bench.write(MGO_IRQ_STATUS, c.bits, 0x2);
    bench.check(bench.read(MGO_IRQ_STATUS) == c.bits, "W1C acted without its byte strobe");
    bench.write(MGO_IRQ_STATUS, c.bits);
    bench.check(bench.read(MGO_IRQ_STATUS) == 0, "W1C did not clear");
    bench.write(MGO_IRQ_MASK, 0);
    bench.check(bench.read(MGO_MEAS_COARSE) == record.coarse, "MEAS_COARSE");
    bench.check(bench.read(MGO_MEAS_FINE) == record.fine, "MEAS_FINE");
    bench.check(bench.read(MGO_MEAS_POWER) == record.power, "MEAS_POWER");
    bench.check(bench.read(MGO_MEAS_NOISE) == record.noise, "MEAS_NOISE");
    bench.check(bench.read(MGO_MEAS_TONES) == record.tones, "MEAS_TONES");
    uint32_t close = bench.read(MGO_MEAS_CLOSE);
    bench.check(MGO_FIELD_GET(close, MGO_MEAS_CLOSE_CAUSE) == record.cause &&
                    MGO_FIELD_GET(close, MGO_MEAS_CLOSE_PACKET) == record.pkt &&
                    MGO_FIELD_GET(close, MGO_MEAS_CLOSE_SYMBOLS) == record.symbols,
                "MEAS_CLOSE " + hex(close));
  }
  // Event in the cycle of the clearing write
  Record record{1, MGO_CAUSE_END, 1, 2, 3, 4, 5, 6};
  send_record(bench, record, true);
  ++ends;
  bench.check(bench.read(MGO_IRQ_STATUS) == MGO_IRQ_PACKET_END_MASK, "event lost to a clearing write");
  bench.write(MGO_IRQ_STATUS, MGO_IRQ_ALL_MASK);

  // Counters
  int saturated = 37, triggers = 11;
  for (int i = 0; i < saturated; ++i) {
    bench.top()->ing_cfg_saturated = 1;
    bench.tick();
    bench.top()->ing_cfg_saturated = 0;
    bench.tick(i % 3);
  }
  for (int i = 0; i < triggers; ++i) {
    bench.top()->seq_cfg_trigger = 1;
    bench.tick();
    bench.top()->seq_cfg_trigger = 0;
    bench.tick(2);
  }
  bench.check(bench.read(MGO_COUNT_SAT) == static_cast<uint32_t>(saturated), "COUNT_SAT");
  bench.check(bench.read(MGO_COUNT_TRIGGER) == static_cast<uint32_t>(triggers), "COUNT_TRIGGER");
  bench.check(bench.read(MGO_COUNT_PKT) == ends, "COUNT_PKT");
  bench.check(bench.read(MGO_COUNT_ABORT) == aborts, "COUNT_ABORT");

  // Every register of the first page reads the same with paddr bits 1:0 set
  std::printf("status: paddr bits 1:0 ignored on every register\n");
  for (uint32_t offset = 0; offset < 0x100; offset += 4) {
    const Resp aligned = bench.apb(false, offset);
    for (uint32_t low = 1; low < 4; ++low) {
      const Resp other = bench.apb(false, offset | low);
      bench.check(other.error == aligned.error && other.data == aligned.data,
                  "read at " + hex(offset | low) + " differs from " + hex(offset));
    }
  }
}

// Register gate, opened by configuration writes and commits only
void test_gate(Bench &bench) {
  std::printf("gate: reads leave the register gate closed\n");
  bench.top()->seq_state = MGO_STATE_LISTEN;
  bench.top()->seq_cfg_commit_ok = 0;
  bench.tick(2);
  uint32_t edges = bench.top()->reg_gate_edges;
  for (const auto &reg : kConfigRegs) {
    bench.read(reg.offset);
  }
  for (const auto &reg : kReadOnlyRegs) {
    bench.read(reg.offset);
  }
  bench.read(MGO_SP_TAP(3));
  bench.read(MGO_PILOT(5));
  bench.tick(2);
  bench.check(bench.top()->reg_gate_edges == edges,
              "register gate opened " + std::to_string(bench.top()->reg_gate_edges - edges) + " times by reads");
  bench.write(MGO_DET_THRESH, bench.read(MGO_DET_THRESH));
  bench.tick(2);
  bench.check(bench.top()->reg_gate_edges != edges, "register gate closed for a configuration write");
  bench.top()->seq_state = MGO_STATE_DISABLED;
  bench.top()->seq_cfg_commit_ok = 1;
}

// Control commands and soft reset
void test_control(Bench &bench) {
  std::printf("control: enable, host abort, soft reset and the first access after it\n");
  bench.write(MGO_CTRL, MGO_CTRL_ENABLE_MASK);
  bench.check(bench.top()->cfg_seq_enable, "enable not driven");
  bench.check(bench.read(MGO_CTRL) == MGO_CTRL_ENABLE_MASK, "CTRL readback");
  int aborts = bench.host_aborts_;
  bench.write(MGO_CTRL, MGO_CTRL_ENABLE_MASK | MGO_CTRL_ABORT_MASK);
  bench.tick(2);
  bench.check(bench.host_aborts_ == aborts + 1, "host abort pulse count");
  bench.check(bench.read(MGO_CTRL) == MGO_CTRL_ENABLE_MASK, "W1S bits read back");

  // Soft reset keeps registers and tables
  uint32_t det_thresh = 0x12345678u;
  bench.top()->seq_state = MGO_STATE_DISABLED;
  bench.top()->seq_cfg_commit_ok = 1;
  bench.write(MGO_DET_THRESH, det_thresh);
  bench.write(MGO_LTS_TAP(9), 0x5Au);
  bench.top()->seq_state = MGO_STATE_LISTEN;
  int holds = bench.soft_hold_;
  bench.write(MGO_CTRL, MGO_CTRL_ENABLE_MASK | MGO_CTRL_SOFT_RESET_MASK);
  uint32_t status = bench.read(MGO_STATUS);
  bench.check((status & MGO_STATUS_SOFT_RESET_MASK) &&
                  MGO_FIELD_GET(status, MGO_STATUS_STATE) == MGO_STATE_SOFT_RESET,
              "STATUS during soft reset " + hex(status));
  bench.check(bench.top()->cfg_seq_soft_req, "soft request not held until ready");
  // A second request during the sequence is ignored
  bench.write(MGO_CTRL, MGO_CTRL_ENABLE_MASK | MGO_CTRL_SOFT_RESET_MASK);
  int guard = 0;
  while (!bench.top()->cfg_x_soft_reset && guard++ < 100) {
    bench.tick();
  }
  while ((bench.read(MGO_STATUS) & MGO_STATUS_SOFT_RESET_MASK) && guard++ < 200) {
  }
  bench.check(bench.soft_hold_ - holds == kSoftHoldCycles,
              "soft reset held " + std::to_string(bench.soft_hold_ - holds) + " cycles");
  // First access after the soft reset ends
  Resp first = bench.apb(false, MGO_DET_THRESH);
  bench.check(!first.error && first.data == det_thresh, "first access after soft reset");
  bench.check(bench.read(MGO_CTRL) == MGO_CTRL_ENABLE_MASK, "enable lost in soft reset");
  bench.top()->seq_state = MGO_STATE_DISABLED;
  bench.check(bench.read(MGO_LTS_TAP(9)) == 0x5Au, "table lost in soft reset");
  bench.tick(20);
  bench.check(bench.soft_hold_ - holds == kSoftHoldCycles, "second soft reset request was not ignored");
  bench.check(!bench.top()->cfg_seq_soft_req, "soft request still high");
}

}  // namespace

int main(int argc, char **argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->randReset(2);
  Bench bench(context.get());
  test_reset(bench);
  probe_map(bench);
  test_access(bench);
  test_tables(bench);
  test_commit(bench);
  test_status(bench);
  test_gate(bench);
  test_control(bench);
  std::printf("%llu cycles, %d errors\n", static_cast<unsigned long long>(bench.cycle()), bench.errors());
  if (bench.errors() != 0) {
    std::printf("FAIL cfg: %d checks failed\n", bench.errors());
    return 1;
  }
  std::printf("PASS cfg\n");
  return 0;
}
