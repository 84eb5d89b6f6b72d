// Top-level harness
#pragma once

#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vmgo_ofdmrx.h"
#include "air.h"
#include "channel.h"
#include "coverage.h"
#include "scoreboard.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

extern "C" {
#include "../../sw/mgo_ofdmrx_regs.h"
}

constexpr int NumRx = 4;
constexpr int SamplePeriod = 8;

// Bit access on Verilator scalars and wide words
template <class T>
uint64_t get_bits(const T& value, int lsb, int width) {
  return (uint64_t(value) >> lsb) & ((width == 64) ? ~0ull : ((1ull << width) - 1));
}
template <std::size_t Words>
uint64_t get_bits(const VlWide<Words>& value, int lsb, int width) {
  uint64_t out = 0;
  for (int i = 0; i < width; ++i) {
    const int bit = lsb + i;
    out |= uint64_t(value[bit / 32] >> (bit % 32) & 1u) << i;
  }
  return out;
}
template <class T>
void set_bits(T& value, int lsb, int width, uint64_t field) {
  const uint64_t mask = ((1ull << width) - 1) << lsb;
  value = T((uint64_t(value) & ~mask) | ((field << lsb) & mask));
}
template <std::size_t Words>
void set_bits(VlWide<Words>& value, int lsb, int width, uint64_t field) {
  for (int i = 0; i < width; ++i) {
    const int bit = lsb + i;
    const uint32_t mask = 1u << (bit % 32);
    value[bit / 32] = (field >> i & 1) ? (value[bit / 32] | mask) : (value[bit / 32] & ~mask);
  }
}

// APB transfer
struct ApbOp {
  bool write = false;
  uint32_t addr = 0;
  uint32_t data = 0;
  uint32_t strb = 0xF;
  bool expect_error = false;
  bool check_data = false;
  uint32_t expect_data = 0;
  uint32_t expect_mask = 0xFFFFFFFF;
  std::function<void(uint32_t)> done;
};

// One receiver's sources, sinks and checks
struct RxAgent {
  int index = 0;
  bool active = false;
  AirInterface air;
  int header_symbols = 2;
  int smooth = 0;
  int loop_gain = 0;
  bool agc = false;
  int quant_shift = 9;
  int decoder_delay = 40;
  double ready_probability = 1.0;
  int stall_max = 1;
  int ready_num = 0, ready_den = 0;         // evenly spread ready rate ready_num/ready_den, when ready_den > 0
  int stall_length = 0, stall_period = 0;  // one stall of stall_length cycles every stall_period cycles
  ChannelConfig channel;
  std::vector<TxPacket> packets;
  std::vector<int> lengths;
  std::vector<double> starts;
  Received received;

  // Input side
  bool streaming = false;
  size_t next_sample = 0;
  uint64_t next_push = 0;
  std::deque<uint32_t> fifo;
  size_t fifo_max = 16;
  std::vector<cplx> fed;
  std::vector<uint64_t> accept_cycle;
  FrontEnd front_end;

  // Output side
  Scoreboard scoreboard;
  bool ready = true;
  int stall_left = 0;
  bool held = false;
  Beat held_beat{};
  struct GainStep {
    int step;
    size_t sample;     // samples accepted before the step
    size_t request;    // samples accepted before the cycle in which gain_valid rose
    size_t handshake;  // samples accepted before the cycle of the handshake
    uint64_t request_cycle;    // cycle in which gain_valid rose
    uint64_t handshake_cycle;
  };
  std::vector<GainStep> gain_steps;
  bool gain_requested = false;
  size_t gain_request = 0;
  uint64_t gain_request_cycle = 0;
  struct HeaderReply {
    uint64_t cycle;
    int pkt;
    int length;
    bool ok = true;
  };
  std::deque<HeaderReply> replies;

  uint64_t input_end_cycle = 0;
  uint64_t last_beat_cycle = 0;
  std::vector<Beat> output_log;  // every beat transferred, kept across restarts

  bool input_done() const { return next_sample >= received.samples.size() && fifo.empty(); }

  // Forget the traffic of a previous stream
  void restart() {
    streaming = false;
    next_sample = 0;
    fifo.clear();
    fed.clear();
    accept_cycle.clear();
    front_end = FrontEnd();
    replies.clear();
    gain_steps.clear();
    gain_requested = false;
    held = false;
    const int limit = scoreboard.max_extra_records;
    scoreboard = Scoreboard();
    scoreboard.rx = index;
    scoreboard.max_extra_records = limit;
  }
};

class Bench {
 public:
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vmgo_ofdmrx> top;
  uint64_t cycle = 0;
  uint64_t watchdog = 0;
  std::string error;
  std::mt19937_64 rng;
  RxAgent rx[NumRx];
  std::deque<ApbOp> apb_queue;
  bool in_reset = false;
  uint64_t progress_step = 100000;

  // Command line, for the +verilator+ options of every context
  static inline int argc = 0;
  static inline char** argv = nullptr;

  static constexpr uint64_t ResetSyncCycles = 2;

  explicit Bench(uint64_t seed) : rng(seed) {
    context = std::make_unique<VerilatedContext>();
    context->commandArgs(argc, argv);
    context->fatalOnError(false);

    // Hold assertions off until the first reset has been applied to the random initial state
    context->assertOn(false);
    top = std::make_unique<Vmgo_ofdmrx>(context.get());
    for (int r = 0; r < NumRx; ++r) {
      rx[r].index = r;
      rx[r].scoreboard.rx = r;
    }
    top->clk = 0;
    top->rst_n = 1;
    top->test_en = 0;
    top->psel = 0;
    top->penable = 0;
    top->pwrite = 0;
    top->paddr = 0;
    top->pwdata = 0;
    top->pstrb = 0;
    top->pprot = 0;
    top->s_axis_tvalid = 0;
    top->m_axis_tready = 0;
    top->gain_ready = 0;
    top->hdr_valid = 0;
    top->hdr_ok = 0;
    top->hdr_length = 0;
    top->hdr_packet = 0;
    top->eval();
  }

  // Write the functional bins, and line coverage with one file per bench of the run
  ~Bench() {
    fcov::coverage().write("functional_coverage.txt");
#if VM_COVERAGE
    static int benches = 0;
    context->coveragep()->write(benches++ == 0 ? "coverage.dat" : "coverage_" + std::to_string(benches) + ".dat");
#endif
  }

  void fail(const std::string& text) {
    if (error.empty()) error = text;
  }

  // Queue APB accesses
  void write(int r, uint32_t offset, uint32_t data, bool expect_error = false) {
    ApbOp op;
    op.write = true;
    op.addr = uint32_t(r) * MGO_RX_STRIDE + offset;
    op.data = data;
    op.expect_error = expect_error;
    apb_queue.push_back(op);
  }
  void read(int r, uint32_t offset, std::function<void(uint32_t)> done) {
    ApbOp op;
    op.addr = uint32_t(r) * MGO_RX_STRIDE + offset;
    op.done = std::move(done);
    apb_queue.push_back(op);
  }
  void check(int r, uint32_t offset, uint32_t expect, uint32_t mask = 0xFFFFFFFF) {
    ApbOp op;
    op.addr = uint32_t(r) * MGO_RX_STRIDE + offset;
    op.check_data = true;
    op.expect_data = expect;
    op.expect_mask = mask;
    apb_queue.push_back(op);
  }

  // Drive reset for a number of cycles, in functional mode with test_en low
  void reset(int cycles) {
    fcov::coverage().reset_asserted();
    top->rst_n = 0;
    top->test_en = 0;
    in_reset = true;
    top->eval();
    context->timeInc(1);
    for (int i = 0; i < cycles + 2; ++i) tick();
    context->assertOn(true);
    in_reset = false;
    top->rst_n = 1;
    release_cycle = cycle;
  }

  // Advance until done() holds, the watchdog fires or a check fails
  bool run_until(const std::function<bool()>& done, const char* what) {
    while (error.empty()) {
      if (done()) return error.empty();
      if (cycle >= watchdog) {
        fail(std::string("watchdog at cycle ") + std::to_string(cycle) + " waiting for " + what);
        break;
      }
      tick();
    }
    return false;
  }

  bool apb_idle() const { return apb_queue.empty() && apb_phase == 0; }

  void start_stream(int r) {
    rx[r].streaming = true;
    rx[r].next_push = cycle + 1;
  }

  // One clock cycle
  // Assertion messages carry the time, two units per cycle
  void tick() {
    drive();
    top->clk = 0;
    top->eval();
    observe();
    context->timeInc(1);
    top->clk = 1;
    top->eval();
    context->timeInc(1);
    ++cycle;
    if (context->gotError()) fail("assertion failed at cycle " + std::to_string(cycle) + ", see the message above");
    if (context->gotFinish()) fail("$finish at cycle " + std::to_string(cycle));
    if (cycle % progress_step == 0) progress();
  }

  void progress() {
    std::printf("[%10llu] progress:", (unsigned long long)cycle);
    for (int r = 0; r < NumRx; ++r)
      if (rx[r].active)
        std::printf(" rx%d %zu/%zu samples %zu/%zu packets;", r, rx[r].next_sample, rx[r].received.samples.size(),
                    rx[r].scoreboard.results.size(), rx[r].scoreboard.expected.size());
    std::printf("\n");
    std::fflush(stdout);
  }

 private:
  int apb_phase = 0;  // 0 idle, 1 setup, 2 access
  int apb_waits = 0;
  uint64_t apb_setup_cycle = 0;
  uint64_t release_cycle = 0;

  void drive() {
    // APB
    if (apb_phase == 0 && !apb_queue.empty()) {
      apb_phase = 1;
      apb_setup_cycle = cycle;
    }
    else if (apb_phase == 1) apb_phase = 2;
    if (apb_phase) {
      const ApbOp& op = apb_queue.front();
      top->psel = 1;
      top->penable = apb_phase == 2;
      top->pwrite = op.write;
      top->paddr = op.addr;
      top->pwdata = op.write ? op.data : 0;
      top->pstrb = op.write ? op.strb : 0;
    } else {
      top->psel = 0;
      top->penable = 0;
    }

    for (int r = 0; r < NumRx; ++r) {
      RxAgent& a = rx[r];

      // Source samples at 10 MS/s into the front-end FIFO
      if (a.streaming && a.next_sample < a.received.samples.size() && cycle >= a.next_push) {
        a.fifo.push_back(a.front_end.sample(a.received.samples[a.next_sample]));
        const uint32_t word = a.fifo.back();
        a.fed.push_back(cplx(int16_t(word & 0xFFFF), int16_t(word >> 16)));
        ++a.next_sample;
        a.next_push += SamplePeriod;
        if (a.fifo.size() > a.fifo_max)
          fail("rx" + std::to_string(r) + " source FIFO overflow at sample " + std::to_string(a.next_sample));
      }
      set_bits(top->s_axis_tvalid, r, 1, !a.fifo.empty());
      set_bits(top->s_axis_tdata, 32 * r, 32, a.fifo.empty() ? 0 : a.fifo.front());

      // Output stalls
      if (a.ready_den > 0) {
        a.ready = (cycle * uint64_t(a.ready_num)) % uint64_t(a.ready_den) < uint64_t(a.ready_num);
      } else if (a.stall_period > 0) {
        a.ready = cycle % uint64_t(a.stall_period) >= uint64_t(a.stall_length);
      } else if (a.stall_left > 0) {
        --a.stall_left;
        a.ready = false;
      } else if (a.ready_probability < 1.0 && std::uniform_real_distribution<double>(0, 1)(rng) > a.ready_probability) {
        a.stall_left = std::uniform_int_distribution<int>(0, a.stall_max - 1)(rng);
        a.ready = false;
      } else {
        a.ready = true;
      }
      set_bits(top->m_axis_tready, r, 1, a.ready);
      set_bits(top->gain_ready, r, 1, (rng() & 3) != 0);

      // Header decoder replies
      const bool reply = !a.replies.empty() && cycle >= a.replies.front().cycle;
      set_bits(top->hdr_valid, r, 1, reply);
      set_bits(top->hdr_ok, r, 1, reply && a.replies.front().ok);
      set_bits(top->hdr_length, 16 * r, 16, reply ? a.replies.front().length : 0);
      set_bits(top->hdr_packet, 2 * r, 2, reply ? a.replies.front().pkt : 0);
      if (reply) a.replies.pop_front();
    }
  }

  // Sample handshakes just before the rising edge
  void observe() {
    if (apb_phase == 2) {
      if (top->pready) {
        ApbOp op = apb_queue.front();
        apb_queue.pop_front();
        apb_phase = 0;
        const uint32_t offset = op.addr & 0x1FFF;
        // An access that starts while the block's reset synchronizer releases waits for it
        const int base_waits = offset >= MGO_TONES ? 1 : 0;
        const uint64_t since_release = apb_setup_cycle - release_cycle;
        const int sync_waits = since_release < ResetSyncCycles ? int(ResetSyncCycles - since_release) : 0;
        const int expect_waits = std::max(base_waits, sync_waits);
        if (apb_waits != expect_waits)
          fail("APB access to 0x" + hex(op.addr) + " took " + std::to_string(apb_waits) + " wait states, expected " +
               std::to_string(expect_waits));
        apb_waits = 0;
        if (bool(top->pslverr) != op.expect_error)
          fail("APB " + std::string(op.write ? "write" : "read") + " to 0x" + hex(op.addr) + " PSLVERR " +
               std::to_string(top->pslverr));
        if (op.check_data && ((top->prdata ^ op.expect_data) & op.expect_mask))
          fail("APB read of 0x" + hex(op.addr) + " returned 0x" + hex(top->prdata) + ", expected 0x" +
               hex(op.expect_data));
        if (op.done) op.done(top->prdata);
      } else if (++apb_waits > 16) {
        fail("APB access to 0x" + hex(apb_queue.front().addr) + " not completed within 16 cycles");
      }
    }

    for (int r = 0; r < NumRx; ++r) {
      RxAgent& a = rx[r];
      const bool tready = get_bits(top->s_axis_tready, r, 1);
      const bool out_valid = get_bits(top->m_axis_tvalid, r, 1);
      const bool gain_valid = get_bits(top->gain_valid, r, 1);

      // Reset behaviour of the ports
      if (in_reset && (tready || out_valid || gain_valid)) {
        fail("rx" + std::to_string(r) + " tready/tvalid/gain_valid high during reset");
      }

      // Input transfer
      if (tready && !a.fifo.empty()) {
        a.fifo.pop_front();
        a.accept_cycle.push_back(cycle);
        if (a.input_done()) a.input_end_cycle = cycle;
      }

      // Gain step request and transfer
      const size_t before = a.accept_cycle.size() - (!a.accept_cycle.empty() && a.accept_cycle.back() == cycle);
      if (gain_valid && !a.gain_requested) {
        a.gain_requested = true;
        a.gain_request = before;
        a.gain_request_cycle = cycle;
      }
      if (gain_valid && get_bits(top->gain_ready, r, 1)) {
        const int step = int(int8_t(uint8_t(get_bits(top->gain_step, 6 * r, 6) << 2)) >> 2);
        a.front_end.step(step);
        fcov::coverage().gain_step(step);
        a.gain_steps.push_back({step, a.accept_cycle.size(), a.gain_request, before, a.gain_request_cycle, cycle});
        a.gain_requested = false;
        std::printf("[%10llu] rx%d gain step %+d dB after %zu samples, front-end gain %+d dB\n",
                    (unsigned long long)cycle, r, step, a.accept_cycle.size(), a.front_end.gain_db);
      }

      // Output stability and transfer
      Beat beat{get_bits(top->m_axis_tdata, 48 * r, 48), uint32_t(get_bits(top->m_axis_tuser, 18 * r, 18)),
                bool(get_bits(top->m_axis_tlast, r, 1)), cycle};
      if (a.held && !in_reset) {
        if (!out_valid)
          fail("rx" + std::to_string(r) + " tvalid withdrawn without a transfer at cycle " + std::to_string(cycle));
        else if (beat.data != a.held_beat.data || beat.user != a.held_beat.user || beat.last != a.held_beat.last)
          fail("rx" + std::to_string(r) + " output changed while stalled at cycle " + std::to_string(cycle));
      }
      a.held = out_valid && !a.ready;
      if (a.held && !in_reset) fcov::coverage().output_stall(beat.user >> 14 & 3);
      a.held_beat = beat;
      if (out_valid && a.ready && !in_reset) {
        if (!a.active) {
          fail("rx" + std::to_string(r) + " output beat from an idle receiver");
        } else {
          a.last_beat_cycle = cycle;
          a.output_log.push_back(beat);
          a.scoreboard.accept(beat);
          if (!a.scoreboard.error.empty()) fail(a.scoreboard.error);
        }
      }
    }
  }

  static std::string hex(uint32_t value) {
    char text[16];
    std::snprintf(text, sizeof text, "%x", value);
    return text;
  }
};
