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
                        ├──> derotator ──> fine timing ──window, coarse refresh, fine frequency
                        └─────────────────────> (raw samples for the coarse refresh)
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
  and a coarse frequency at the trigger from an iterative CORDIC.
- Ingress with DC removal, windowed power, saturation count, AGC gain steps within a span after the trigger, and a
  gain restore after each packet and before a soft reset.
- Derotator with coarse, fine and tracking terms and a pipelined CORDIC of two micro-rotations per stage.
- Fine timing on a 12-bit line whose scale is fixed 16 samples after the trigger, two time-shared correlator
  arrays with thresholds normalized by the correlated energy, a leading-edge search, a coarse frequency refreshed at
  every short-preamble peak from the lag-L autocorrelation of the raw input at full precision (a 64 × 64 SRAM
  line), and the fine frequency from the LTS pair.
- Memory-based FFT of 128 to 1,024 points with one pipelined radix-2 butterfly, two buffers of two single-port
  banks each, conflict-free addressing and block floating point.
- Channel estimator at two cycles per bin with frequency smoothing and noise variance, an estimate store of
  conj(H), MMSE gain and reliability, pilot tracking with one shared CORDIC, multiplier and loop adder and
  second-order carrier and timing loops that slip or insert samples, and one-tap MMSE equalization at one tone per
  cycle with a table phasor.
- Egress with credit-based issue and a closing record of six beats (end or abort, with cause, measurements and the
  start of the first data window) for every detection. Packets are numbered, so an abort cancels only its own
  packet's work, and a trigger is taken while an older packet only waits for its header result.

The interface is specified in [doc/interface.rst](doc/interface.rst), the registers in
[doc/registers.rst](doc/registers.rst) and the C header [sw/mgo_ofdmrx_regs.h](sw/mgo_ofdmrx_regs.h). The design
and its algorithms are in [doc/architecture.rst](doc/architecture.rst) and the unit documents in `doc/units/`, the
review table in [doc/design_review.rst](doc/design_review.rst) and the test plan in
[doc/verification.rst](doc/verification.rst).

## Build and test

```
make lint elab test mutants
```

This is the command CI runs (`.ci/run`, which also checks and installs its tools). `make test-<name>` runs one test
directory of `dv/unit/`, `dv/top` or `dv/top_macros`. Tools: Verilator 5.052, slang, Yosys with `read_slang`,
Python 3 with NumPy.

| Target | What it does |
|---|---|
| `lint` | Verilator `-Wall` and slang on the common blocks and the whole design, with and without the checkers |
| `elab` | Yosys on the whole design: no latch outside the clock gate, no loop, no undriven or multiply driven net |
| `test` | Unit tests, top-level tests (also on the SG13G2 macro models) and the short sweep subset, on fixed seeds with assertions on, in parallel |
| `mutants` | The mutant table's one-line RTL faults, each applied to a copy of the repository and run against its named test |
| `formal` | SymbiYosys proofs of buffer ownership, the abort bound and egress ordering, outside CI |
| `perf` | The full sweep of loss, detection and false alarms on the quad, outside CI, printing one table |
| `synth` | Yosys and OpenSTA on the quad at 80 MHz, slow corner, outside CI (`SYNTH_TOP=mgo_rx_core` for one receiver) |
| `listen-domains` | Regenerates the listen-power flop table from the netlist of `make synth` |

## Layout

| Folder | Content |
|---|---|
| `rtl/` | Design, file lists `mgo_ofdmrx.f`, `mgo_common.f`, `mgo_chk.f`, checkers in `rtl/chk/`, table generators in `rtl/gen/` |
| `dv/unit/` | Unit testbenches |
| `dv/top/` | C++ top-level harness, channel generator, reference model, scoreboard and the corner, fine-timing and sweep runs |
| `dv/top_macros/`, `dv/sram/` | Top-level runs on the project's own SG13G2 SRAM macro models |
| `dv/mutants/` | Mutant draw, table and runner |
| `doc/` | Specification, architecture, unit, review and verification documents |
| `sw/` | C register header |
| `syn/` | Elaboration, synthesis, timing and formal scripts |

## Measured results

Figures measured by the targets named, on the committed RTL unless a row says otherwise. Targets are the
customer's.

| Quantity | Target | Measured | Target, run |
|---|---|---|---|
| Post-equalization SNR against the double-precision model, AWGN 20 dB, N = 128 to 1,024, four receivers at once | within 0.5 dB | 0.00 dB worst | `make test-top`, `e2e_quad` |
| Same, two exponential multipath profiles (CP = 32) | within 0.5 dB | 0.00 dB worst | `make test-top`, `multipath_quad` |
| Same, 200 symbols at ±40 ppm with a slip or insert in mid-packet, N = 1,024, per symbol | within 0.5 dB | 0.01 dB worst symbol | `make test-top`, `drift_slip_1024` |
| Same, full sweep: 0 to 30 dB, AWGN and both profiles up to CP/4, every N and CP from 8 to N/4, ±36.6 kHz with ±40 ppm, DC offset, 24 packets per point | within 0.5 dB | 960 of 1,266 loss points pass; worst 4.12 dB (AWGN), 14.3 and 15.8 dB (CP/4 spread) | `make perf` |
| Detection at 3 dB SNR, AWGN, window judged by the record's window start | at least 99% | 200 of 200 (`detect_3db`); sweep, 1,024 packets per point: 97.17% (lower bound 96.16%) at N = 128, CP = 16, 99.80 to 99.90% at the other three points | `make test-top`, `make perf` |
| False alarms on noise, four receivers, levels across the QUANT_SHIFT octave | at most 1 per 10^6 samples | 0 in 14,336,000 | `make perf` |
| Last input sample of a 1,024-point data symbol to its last tone, 128 pilots | at most 8,000 cycles | 6,542 | `make test-top`, `latency_1024` |
| Flop bits enabled in listen, quad, 10^6 noise samples per receiver, flop counts from the netlist | at most 5%, no SRAM enabled | 1.72%, no SRAM enabled | `make test-listen_power` |
| RMS fine-frequency error at 10 dB, AWGN, 200 packets per N, as a multiple of the variance bound 1/(4π²N³ρ) | at most 2 | 1.08, 1.19, 0.93, 1.11 at N = 128 to 1,024 | `make test-top`, `fine_freq_128` to `fine_freq_1024` |
| Coarse frequency error at ±36.6 kHz, L = 128 | | 34 Hz worst | `make test-top`, `coarse_edge` |
| FFT cycles per transform, N = 128, 256, 512, 1,024 | 5,120 butterflies plus drains at 1,024 | 505, 1,089, 2,377, 5,201 | `make test-fft` |
| FFT output against NumPy after the exponent | within the stated bound | 0.55 of the bound worst | `make test-fft` |
| Slope phase error at the band edge, N = 1,024, 128 pilots, 10 dB | | 0.042 rad (neighbour differences: 0.43 rad) | `make test-pilot`, `pilot_accuracy` |
| Abort cause to listen | 64 cycles | 9 cycles worst, proved | `make formal` |
| Mutants killed by their named test, two draws (fine timing, pilot tracking, the equalizer and the channel estimator in the second) | all, at most two waived | 38 of 39 killed, 1 waived | `make mutants` |
| Setup slack at 12.5 ns, slow corner, before layout, quad | no negative slack, 1.9 ns per unit | 2.10 ns worst unit (fine timing), 1.10 ns at the ports | `make synth` |

`make formal` proves at N = 128, with abc pdr and no depth limit, that no FFT buffer is written while a reader owns
it and that every abort returns to listen within the bound. The egress property (nothing lost, duplicated or
reordered, tones behind older records, one record per packet) is proved for every depth by induction with the tone
FIFO reduced to 8 entries. Every formal property also runs as a concurrent assertion in `make test`.

Cells, flops and worst setup slack per unit from `make synth` on the quad (RTL of `4e13d57`, slow corner,
12.5 ns, before layout, no wire load beyond the Liberty default):

| Unit | Cells | Flops | Macros | Worst setup slack (ns) |
|---|---|---|---|---|
| `u_cfg` | 13,650 | 3,351 | 1 | 4.82 |
| `u_seq` | 6,491 | 988 | 0 | 3.54 |
| `u_ingress` | 7,331 | 520 | 0 | 5.95 |
| `u_detect` | 19,674 | 2,692 | 0 | 4.11 |
| `u_derot` | 15,177 | 1,105 | 0 | 6.04 |
| `u_finetime` | 129,680 | 7,338 | 1 | 2.10 |
| `u_fft` | 17,857 | 1,257 | 4 | 2.94 |
| `u_chanest` | 11,801 | 1,203 | 0 | 4.84 |
| `u_store` | 3 | 0 | 1 | 10.13 |
| `u_pilot` | 16,395 | 1,036 | 0 | 4.37 |
| `u_eq` | 36,574 | 1,958 | 0 | 3.20 |
| `u_egress` | 12,534 | 3,201 | 0 | 5.31 |
| One receiver | 287,232 | 24,651 | 7 | 2.10 |
| Quad | 1,148,979 | 98,606 | 28 | 1.10 (ports) |

## Known issues

Each line is a failing test, an unmet or unmeasured target, or a weakness found by a probe or by reasoning.

- Top-level runs in `dv/known_fail.txt` fail, each with its reason there: `perf_detect_128` (197 of 200 windows
  placed at N = 128, CP = 16, 3 dB), `perf_loss_256_cp64_cp4_30db` (9 of 24 packets scored with an RMS spread
  of 16 samples, 15 missed by the model itself) and `perf_loss_128_cp32_cp8_0db` (a detection closed with OVERRUN,
  see below).
- Fine timing is 129,680 cells in `make synth` against its budget of 40,000, after two designs (247,000 cells
  before this one). 69,000 of them are buffers that the mapping adds in the Liberty's largest wire-load class;
  mapped per submodule it is 79,505 cells, and about 60,000 without buffers. Getting to 40,000 needs a structural
  change, such as one correlator array, or the edge history and line in SRAM.
- One receiver is 287,232 cells against an aim of 150,000; fine timing holds 129,680 of them and the equalizer
  36,574.
- Timing is met before layout with ideal clocks and no wires: 2.10 ns worst unit slack and 1.10 ns on the port
  paths, which carry a 30% outside budget each way. Hold (−0.73 ns with ideal clocks) was not analysed, and no
  layout was run.
- `make perf` on the committed RTL: 310 of 1,296 points fail. 202 multipath points score fewer than 20 packets,
  because the model and the block both miss packets with an RMS delay spread of 16 samples or more, 40 points
  close a packet with OVERRUN in acquisition, one with INPUT_STALL, 63 exceed the 0.5 dB loss limit (worst
  4.12 dB in AWGN at N = 256, 30 dB, where the error sits on the tone nearest the negative of the carrier offset),
  and the four detection points at N = 128, CP = 16 miss 99%.
- The ingress DC filter starts each packet from the detector's DC estimate at the trigger, which already holds part
  of the preamble, and with the new reset value AGC_CFG.DC_SHIFT = 12 that error lasts the whole packet. It costs
  the double-precision model itself up to 3.19 dB against ideal DC removal, and the reset value alone does not meet
  the loss target over the carrier range (4.7 dB at N = 256, ±36.6 kHz in a private sweep). The target needs a DC
  estimate taken before the trigger.
- Detection at N = 128, CP = 16, 3 dB is 97.17% in the sweep. The misplaced windows land where the model puts
  them: 19.5 samples early, because the sweep's HISTORY_DEPTH + TIMING_ADVANCE of 20 exceeds that CP (against the
  window-placement rule of the interface specification), or one symbol late on LTS2 when a false short-preamble
  crossing on the period after the preamble moves the LTS eligibility window.
- At 0 dB on the exponential profile at N = 128, fine timing (RTL and model alike) often keeps a long-training
  result inside the short preamble, because the later short-preamble peaks fall outside the ±2-sample period
  slack. When such a window starts before circular capture began, the FFT closes the detection with OVERRUN,
  which the scoreboard does not count as a detection without a packet.
- `multipath_cp4_0db`: at 0 dB with an RMS spread of 8 samples the model and the block both miss 2 of 12 packets
  and place 4 windows 500 to 780 samples early. With a spread of 32 samples (CP = 128) at 20 dB the model misses
  packets at N = 512 and 1,024, so the `multipath_cp4_*` runs use CP = 32, and a quarter of a larger CP is not
  covered by a passing run.
- With L = 32, SP_TAPS = 32 and the reset SP_THRESHOLD (ρ² = 0.125), noise crossings on the period extend the
  peak chain into the training field and clear the LTS search; `lag_32_128` programs 0x4000.
- A later path 10 dB above the first needs EDGE_FRACTION below 81; at 128 the window starts after the first path.
  `leading_edge_*` program 51.
- The preemption candidate shares the correlator arrays, so it is not evaluated on the current packet's period,
  from 2 samples before it to L/8 + 2 after. A false alarm that confirms on a later preamble at a large frequency
  error therefore ends in NO_LTS, and the packet is received on a new trigger.
- A level rise of more than 21 dB after fine timing's scale point clips its 12-bit samples. With the input clipped
  throughout (40,000 LSB rms, AGC off) the block is 0.88 to 0.93 dB below the model and its noise estimate 1.1 to
  1.4 dB low (probe, three seeds).
- The coarse sum's overflow shift and the single-peak fallback are not exercised by any run, and no top-level run
  uses the minimum guard of the configuration rule.
- The reference model leaves out the 12-bit reduction, preemption candidates and the capture-start rule of the FFT.
- A packet that waits for its header result is closed with HEADER_TIMEOUT once a newer packet has captured its
  LTS2, even with HDR_TIMEOUT time left, so a header-only packet whose decoder is slower than the next preamble and
  LTS is lost. With HDR_TIMEOUT nonzero, a waiting packet whose newer packet fails before its LTS2 waits for its
  timer (up to 3.3 ms at the reset value), and later records and COMMIT_PENDING wait behind it. Only one packet can
  wait at a time. The FFT transforms a waiting packet's windows beyond the header before the equalizer drops them.
- A preemption candidate still pending when the front packet reaches track is dropped, and that packet is lost.
- The egress proof runs with an 8-entry tone FIFO; at 32 entries the induction did not finish within 25 minutes.
  The FFT proof covers buffer ownership, not transform data.
- Coverage is not built.
- Mutant M33 (reset value of a correlator array's product flag) is waived as invisible at the correlator outputs.
  This was argued by reading the RTL; the eqy run reported it equivalent but also passed a check it should not
  have, so it is not counted as a proof.
- The equalizer clips a component of the gained value beyond ±16 before the phase rotation, so for |Z| above 16 the
  output can differ from ideal saturation.
- The SRAM macro models do not model setup, hold or pulse widths. `sg13g2_lgcp_1` has no scan-enable pin, so the
  gate drives GATE = en | test_en.
