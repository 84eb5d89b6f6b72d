# Martingale-OFDMRX

Martingale-OFDMRX is a quad OFDM inner receiver in SystemVerilog for a sub-GHz gateway SoC on IHP SG13G2
(130 nm SiGe) with one 80 MHz clock. Each of its four receivers detects packets while only a small always-on
detector is clocked, synchronizes in time and frequency, estimates the channel, tracks carrier and sampling drift,
and equalizes 128 to 1,024 tones at up to 10 MS/s. The air interface (short preamble, long training symbol, tone
map and pilots) is loaded by the host at run time.

```
                    APB4                                         mgo_ofdmrx
   ───────────────────┬──────────────────────────────────────────────────────────────────────────
                      │   per receiver (mgo_rx_core) x 4
                      v
                  ┌────────┐  commit, tables, status, irq
                  │  cfg   │───────────────────────────────────────────────────────┐
                  └────────┘                                                       │
   s_axis ──> ingress ──┬──> detector ──trigger, coarse──> sequencer <── header result
     gain step <──┘     │                                    │   (listen, acquire, train, track, abort)
                        └──> derotator ──> fine timing ──window, fine frequency
                                 │
                                 └──> FFT capture ──> buffers A/B ──> radix-2 engine (block floating point)
                                                                          │
                              estimate store <── channel estimator (LTS2) │
                                      │                                   v
                                      └──────────────> equalizer <──> pilot tracking ──> derotator, capture
                                                          │
                                                        egress ──> m_axis (tones, closing records)
```

## Features

- Four independent receivers behind one APB4 slave, each with its own input, output, gain-step, header-result
  and interrupt ports, and its own registers, shadow copies and tables.
- Always-on delayed-autocorrelation detector at reduced precision with its own DC blocker, clock-gated delay line
  and a coarse frequency refreshed at every short-preamble peak.
- Ingress with DC removal, windowed power, saturation count, AGC gain steps within a span after the trigger, and a
  gain restore after each packet.
- Derotator with coarse, fine and tracking terms, applied at window boundaries.
- Fine timing with short-preamble and long-training correlators, leading-edge search and fine frequency from the
  LTS pair.
- Memory-based FFT of 128 to 1,024 points with one pipelined radix-2 butterfly, two buffers of two single-port
  banks each, conflict-free addressing and block floating point.
- Channel estimator with frequency smoothing and noise variance, an estimate store of conj(H), MMSE gain and
  reliability, pilot tracking with a least-squares style slope estimate and second-order carrier and timing loops
  that slip or insert samples, and one-tap MMSE equalization.
- Egress with credit-based issue and a closing record (end or abort, with cause and measurements) for every
  detection. Packets are numbered, so an abort cancels only its own packet's work.

The interface is specified in [doc/interface.rst](doc/interface.rst), the registers in
[doc/registers.rst](doc/registers.rst) and the C header [sw/mgo_ofdmrx_regs.h](sw/mgo_ofdmrx_regs.h). The design
and its algorithms are in [doc/architecture.rst](doc/architecture.rst), the review table in
[doc/design_review.rst](doc/design_review.rst) and the test plan in [doc/verification.rst](doc/verification.rst).

## Build and test

```
make lint elab test
```

This is the command CI runs (`.ci/run`, which also checks and installs its tools). `make test-<name>` runs one test
directory of `dv/unit/` or `dv/top`. Tools: Verilator 5.052, slang, Yosys with `read_slang`, Python 3 with NumPy.

| Target | What it does |
|---|---|
| `lint` | Verilator `-Wall` and slang on the common blocks and the whole design, with and without the checkers |
| `elab` | Yosys on the whole design: no latch outside the clock gate, no loop, no undriven or multiply driven net |
| `test` | Unit tests and top-level tests on fixed seeds with assertions on, in parallel |
| `formal` | SymbiYosys proofs of buffer ownership, the abort bound and egress ordering, outside CI |
| `synth` | Yosys and OpenSTA on one receiver at 80 MHz, slow corner, outside CI |

## Layout

| Folder | Content |
|---|---|
| `rtl/` | Design, file lists `mgo_ofdmrx.f`, `mgo_common.f`, `mgo_chk.f`, checkers in `rtl/chk/`, table generators in `rtl/gen/` |
| `dv/unit/` | Unit testbenches |
| `dv/top/` | C++ top-level harness, channel generator, reference model and scoreboard |
| `doc/` | Specification, architecture, review and verification documents |
| `sw/` | C register header |
| `syn/` | Elaboration script |

## Measured results

Figures measured by the targets named, on the committed RTL. Targets are the customer's.

| Quantity | Target | Measured | Target, run |
|---|---|---|---|
| Post-equalization SNR against the double-precision model, AWGN 20 dB, N = 128 to 1,024, four receivers at once | within 0.5 dB | 0.01 dB worst | `make test-top`, `e2e_quad` |
| Same, two exponential multipath profiles (CP = 32) | within 0.5 dB | 0.00 dB worst | `make test-top`, `multipath_quad` |
| Same, ±40 ppm sampling offset, packets of 80 and 150 symbols with slips | within 0.5 dB | 0.01 dB worst | `make test-top`, `drift_slip` |
| Detection at 3 dB SNR, AWGN, window correctly placed | at least 99% | 100% (200 of 200) | `make test-top`, `detect_3db` |
| False alarms on noise | at most 1 per 10^6 samples | 0 in 10^6 | `make test-top`, `noise_only` |
| Last input sample of a 1,024-point data symbol to its last tone, 128 pilots | at most 8,000 cycles | 6,568 | `make test-top`, `latency_1024` |
| Flop bits enabled in listen over 10^6 noise samples, one receiver | at most 5%, no SRAM enabled | 0.92%, no SRAM enabled | `make test-listen_power` |
| FFT cycles per transform, N = 128, 256, 512, 1,024 | 5,120 butterflies plus drains at 1,024 | 505, 1,089, 2,377, 5,201 | `make test-fft` |
| FFT output against NumPy after the exponent | within the stated bound | 0.55 of the bound worst | `make test-fft` |
| Slope phase error at the band edge, N = 1,024, 128 pilots, 10 dB | | 0.042 rad (neighbour differences: 0.43 rad) | `make test-pilot`, `pilot_accuracy` |
| Abort cause to listen | 64 cycles | 9 cycles worst, proved | `make formal` |

`make formal` proves at N = 128, with abc pdr and no depth limit, that no FFT buffer is written while a reader owns
it and that every abort returns to listen within the bound. The egress property (nothing lost, duplicated or
reordered, one record per packet) is proved only to a depth of 12 cycles.

## Known issues

Each line is a failing test, an unmet or unmeasured target, or a weakness found by a probe or by reasoning.

- Top-level runs in `dv/known_fail.txt` fail, each with its reason there. `host_abort_and_header`: after a
  header-only packet at N = 1,024 the receiver stays in TRACK (see the header-only drain below), takes the next
  packet's trigger 897 samples into its preamble, and that packet's coarse error of 736 Hz costs 2.2 dB.
  `false_alarm_then_packet`: at N = 128 a false detection that ends 20 samples before a real packet takes the packet
  as its own, 78 kHz off (the required corner case holds at N = 256, 512 and 1,024). `abort_while_older_finishes`:
  the burst's detection stays in ACQUIRE and ends with NO_LTS instead of NOT_CONFIRMED, so the case is not reached.
- LTS1 and LTS2 are captured with the coarse correction only. The 4-bit detector correlator leaves a coarse error of
  a few hundred Hz at 20 dB (more after a late take), which distorts the channel estimate and can cost 1 to 2.2 dB at
  N = 1,024.
- When a false alarm ends fewer than W samples before a packet, the detector cannot re-arm, and the coarse estimate,
  accumulated from the take, is dominated by the interferer (the cause of the `false_alarm_then_packet` failure).
- A probe with `multipath_quad` at seed 44 (not in the suite) loses 0.79 dB on one packet: the window lands 8 samples
  earlier than the model's with a 25-tap channel and CP = 32.
- The checkers of the channel estimator, derotator, detector, fine timing, ingress, pilot tracking, FIFO and
  handshakes use multi-cycle properties on gated clocks, which Verilator can fire falsely after a reset during
  traffic. Those of the FFT, equalizer and egress were rewritten for this.
- Implementation loss is measured at 20 and 25 dB only. The range 0 to 30 dB, multipath with an RMS delay spread of a
  quarter of the CP at every FFT size, and ±40 ppm carrier offset with multipath are not covered. With a spread of 16
  samples (N = 512, CP = 128) the 64-tap, 4-bit long-training correlator peak falls below random peaks in the guard
  in the reference model, so the window can land early.
- The fine-offset error has not been compared with twice the theoretical lower bound at 10 dB.
- Timing at 80 MHz on SG13G2 is not met. Before layout, `make synth` on one receiver gives −54 ns setup slack, all in
  fine timing, from control nets with up to 1,854 loads that synthesis leaves unbuffered (valid and slot decodes of the
  correlators). Every other unit meets 12.5 ns before layout, pilot tracking with only 0.3 ns. That run read the RTL of
  13:42, and fine timing changed after it. No layout was run, and the quad was not synthesized.
- Fine timing is about 247,000 cells (2.5 mm²) of the receiver's 527,000 in that synthesis, far more than its job
  needs. Its correlator delay lines and their read multiplexers must be restructured to keep the block's size.
- Coverage and mutant targets are not built.
- The egress formal proof is bounded to 12 cycles, and the FFT proof covers buffer ownership, not transform data.
- The ingress DC filter sits before the derotator. With DC_SHIFT = 6 it removes tones near the negative of the
  carrier offset, about 4 dB of loss at N = 256, CP = 16 and −36.6 kHz in the model. Use DC_SHIFT of 10 or more.
- Fine timing uses FT_CFG.SP_TAPS as the short-preamble period, so L = 128 (more than 64 taps) is not supported.
- Fine-timing thresholds use the last power measurement, which is the previous packet's until the first power
  window of a packet ends.
- If the LTS1 correlation peak is missed, the LTS2 peak is taken and the window lands one symbol late.
- A preemption candidate still pending when the front packet reaches track is dropped, and that packet is lost.
- A header result that arrives after every needed window was captured keeps the receiver in track for up to
  1,282 samples, during which triggers are not taken.
- A soft reset or `rst_n` in the middle of a packet loses the AGC step total, so the RF gain is not restored.
- The detector's false-alarm rate depends on THRESHOLD against WINDOW (W = 32 with T = 0.25 gave one false trigger in
  180,000 noise samples in a unit run), and DET_CFG.QUANT_SHIFT must suit the listen noise level.
- The equalizer clips a component beyond ±32 before the phase rotation, so such values differ from ideal saturation.
- The SRAM macro path (`MGO_IHP_MACROS`) has been elaborated but not simulated. `sg13g2_lgcp_1` has no scan-enable
  pin, so the gate drives GATE = en | test_en.
- In Verilator a property attempt started from the random initial state survives a reset on a gated clock, so the
  top-level harness holds `test_en` high during reset to let the checkers see it.
