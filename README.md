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
  and a coarse frequency at the trigger from an iterative CORDIC. It also keeps the means of 512-sample blocks of
  quiet input, so that each packet's DC estimate is taken from noise before the packet. The blocker starts as a
  running mean after reset, takes limited steps on loud input during a packet and its guard, is held at the
  ingress's estimate while a packet waits for its header result, and is reloaded with the packet's estimate
  afterwards, or with the mean of the quiet input since the last reload when the DC has changed, so that
  neither its start, loud data nor a DC change makes the detector trigger again and again.
- Ingress that removes the packet's DC estimate exactly at 17 bits, held through the packet and scaled by the
  accepted gain steps, with windowed power, saturation count, AGC gain steps within a span after the trigger,
  and a gain restore after each packet and before a soft reset.
- Derotator with coarse, fine and tracking terms and a pipelined CORDIC of two micro-rotations per stage. It
  delivers a packet at the input scale, or at half of it when fine timing finds the packet loud, so that no
  sample the input carries is clipped on its way to the 16-bit FFT buffers.
- Fine timing on a 12-bit line whose scale is fixed 16 samples after the trigger, two time-shared correlator
  arrays with thresholds normalized by the correlated energy, a leading-edge search, a coarse frequency refreshed at
  short-preamble peaks from the lag-L autocorrelation of the raw input at full precision (a 64 × 64 SRAM
  line), with the segments of the last peaks held back and a restart when a segment's angle departs from the sum,
  and the fine frequency from the LTS pair. On dispersive channels FT_SPAN sums the correlation magnitudes
  of up to 8 short-preamble and 64 LTS results, so that the tests and the kept LTS peak see the energy of every
  path, and its preamble tracking keeps the short-preamble chain on the period when single peaks wander or a
  false crossing follows the preamble. At reset the search is the single-result one.
- Memory-based FFT of 128 to 1,024 points with one pipelined radix-2 butterfly, two buffers of two single-port
  banks each, conflict-free addressing and block floating point.
- Channel estimator at two cycles per bin with frequency smoothing and noise variance, an estimate store of
  conj(H), MMSE gain and reliability, pilot tracking with one shared CORDIC, multiplier and loop adder and
  second-order carrier and timing loops that slip or insert samples, and one-tap MMSE equalization at one tone per
  cycle with a table phasor, saturated once after the phase correction.
- Egress with credit-based issue and a closing record of six beats (end or abort, with cause, measurements and the
  start of the first data window) for every detection. Packets are numbered, so an abort cancels only its own
  packet's work, and a trigger is taken while an older packet only waits for its header result. Its 32-tone FIFO
  sits in two SG13G2 two-port SRAM macros behind the two-port wrapper.
- A read-only ID register with the block identifier and its version.

The interface is specified in [doc/interface.rst](doc/interface.rst), the registers in
[doc/registers.rst](doc/registers.rst) and the C header [sw/mgo_ofdmrx_regs.h](sw/mgo_ofdmrx_regs.h). The design
and its algorithms are in [doc/architecture.rst](doc/architecture.rst) and the unit documents in `doc/units/`, the
review table in [doc/design_review.rst](doc/design_review.rst) and the test plan in
[doc/verification.rst](doc/verification.rst).

## Build and test

```
make -k -j$(nproc) lint elab test mutants
```

This is the command CI runs (`.ci/run`, which also checks and installs its tools; `MGO_CI_JOBS` sets the number of
jobs). Under `make -j` the four targets share one pool of jobs. Each test's runs start as soon as its own build is
done, the longest first in the order of `dv/run_times.txt`, and the mutant rows run beside them. On their own,
`make test` and `make mutants` take `MGO_TEST_JOBS` and `MGO_MUTANT_JOBS` jobs (every core by default). When ccache
is installed, object files are cached in `build/ccache`, so that a mutant recompiles only the files its fault
changes. `make test-<name>` runs one test directory of `dv/unit/`, `dv/top` or `dv/top_macros`. Tools: Verilator
5.052, slang, Yosys with `read_slang`, Python 3 with NumPy, ccache.

| Target | What it does |
|---|---|
| `lint` | Verilator `-Wall` and slang on the common blocks and the whole design, with and without the checkers |
| `elab` | Yosys on the whole design: no latch outside the clock gate, no loop, no undriven or multiply driven net, no asynchronous reset driven through logic outside the reset synchronizer |
| `test` | Unit tests, top-level tests (also on the SG13G2 macro models) and the short sweep subset, on fixed seeds with assertions on, in parallel |
| `mutants` | The mutant table's one-line RTL faults, each applied to a copy of the repository and run against its named test |
| `run-times` | Rewrites `dv/run_times.txt`, the build and run times that order `make test` and `make mutants`, from the last `make test` |
| `formal` | SymbiYosys proofs of buffer ownership, the abort bound and egress ordering, outside CI |
| `perf` | The full sweep of loss, detection and false alarms on the quad, outside CI, printing one table |
| `synth` | Yosys and OpenSTA on the quad at 80 MHz, slow corner, outside CI (`SYNTH_TOP=mgo_rx_core` for one receiver) |
| `listen-domains` | Regenerates the listen-power flop table from the netlist of `make synth` |
| `coverage` | Line and branch coverage (toggle on unit runs) of the runs of `make test`, per unit, and the functional bins of the top level, outside CI |
| `formal-faults` | Applies three deliberate test bugs to copies of the egress and requires its proofs to fail on each, outside CI |
| `pnr` | The stock OpenROAD flow on `mgo_rx_core` or one unit (`PNR_DESIGN`, `PNR_STAGE`), with one result table, outside CI |
| `gls` | Icarus on the flow's netlist of one receiver from unknown flops, one N = 128 packet compared with the RTL, outside CI |

## Layout

| Folder | Content |
|---|---|
| `rtl/` | Design, file lists `mgo_ofdmrx.f`, `mgo_common.f`, `mgo_chk.f`, checkers in `rtl/chk/`, table generators in `rtl/gen/` |
| `dv/unit/` | Unit testbenches |
| `dv/top/` | C++ top-level harness, channel generator, reference model, scoreboard and the corner, fine-timing and sweep runs |
| `dv/top_macros/`, `dv/sram/` | Top-level runs on the project's own SG13G2 SRAM macro models |
| `dv/mutants/` | Mutant draw, table and runner |
| `dv/gls/` | Gate-level check: port recorder, Icarus testbench and comparison |
| `doc/` | Specification, architecture, unit, review and verification documents |
| `sw/` | C register header |
| `syn/` | Elaboration, synthesis, timing, formal and layout scripts, the layout flow's configuration in `syn/flow/` |

## Measured results

Figures measured by the targets named, on the committed RTL unless a row says otherwise. Targets are the
customer's.

| Quantity | Target | Measured | Target, run |
|---|---|---|---|
| Post-equalization SNR against the double-precision model, AWGN 20 dB, N = 128 to 1,024, four receivers at once | within 0.5 dB | 0.00 dB worst | `make test-top`, `e2e_quad` |
| Same, two exponential multipath profiles (CP = 32) | within 0.5 dB | 0.00 dB worst | `make test-top`, `multipath_quad` |
| Same, 200 symbols at ±40 ppm with a slip or insert in mid-packet, N = 1,024, per symbol | within 0.5 dB | 0.00 dB worst symbol | `make test-top`, `drift_slip_1024` |
| Same, full sweep: 0 to 30 dB, AWGN and both profiles up to CP/4, every N and CP from 8 to N/4, ±36.6 kHz with ±40 ppm, DC offset, 24 packets per point; a point's loss is the SNR of the data tones of all its scored packets taken together against the model's, not its worst packet | within 0.5 dB | RTL of `db723e9`, before the packet DC estimate: 960 of 1,266 loss points pass; worst 4.12 dB (AWGN, DC), 14.3 and 15.8 dB (CP/4 spread). Not rerun in full on the current RTL. A 55-point subset (CP/4 at N = 128, CP = 32 and N = 256, CP = 64, every SNR and carrier; N = 1,024, CP = 256 at 20 and 30 dB; N = 128, CP = 8 at 0 dB; detection at N = 128, CP = 16) with the dispersive configuration on the RTL with fine-timing spans: 22 of 55 pass, against 6 of 55 on the single-result search. On the RTL of `9bf2849` (chain end on the detector's flags): 29 of 55 pass, the 4 detection points (1,022 of 1,024) and 25 of 51 loss points; the others fail on windows up to 17.75 samples after the first path, on fewer than 20 scored packets, or (five points) on an OVERRUN record, and no scored point is more than 0.01 dB below the model | `make perf` (subset: `dv/perf.py --only loss_128_cp32_p2,loss_256_cp64_p2,loss_1024_cp256_p2_20db,loss_1024_cp256_p2_30db,loss_128_cp8_p0_0db,detect_128_cp16`) |
| Same, DC points of the sweep (DC 400 − 240j, every N, CP and SNR, ±36.6 kHz), packet DC estimate, loss per point as in the full sweep | within 0.5 dB | RTL of `189852a`: 131 of 132 pass, worst 0.01 dB against the model and 0.02 dB against ideal DC removal; `dc_512_30db_+36600` then 1.65 dB. With the blocker's settle and loud step: the 11 points at N = 512, 30 dB pass within 0.002 dB of the model and 0.007 dB of ideal DC removal; the other DC points were not rerun. With the 17-bit DC removal and the detector's fresh reload (RTL before the chain end on the detector's flags), 130 of 132 pass: `dc_256_30db_-9150` (15.6 dB: one packet missed, one window 522 samples late) and `dc_512_30db_-18300` (2.95 dB, one window 876 samples late) fail, where the model is within 0.02 dB of ideal DC removal | `make perf` (its DC points, `dv/perf.py --only dc_`, and `--only dc_512_30db`) |
| Same, packets scaled 6, 10, 14 and 24 times before rounding to 16 bits (up to 1,815 railed samples), model on the same samples | within 0.5 dB | 0.00 dB worst | `make test-top`, `full_scale_input` |
| Same, DC of 1,600 − 960j moved onto a data tone by the carrier, 30 dB, N = 256 and 1,024 | within 0.5 dB | −0.001 and 0.001 dB; 0.007 dB against ideal DC removal | `make test-top`, `dc_tone_256`, `dc_tone_1024` |
| Detection at 3 dB SNR, AWGN, window judged by the record's window start, D + TIMING_ADVANCE one sample inside the CP | at least 99% | 200 of 200 (`detect_3db`); sweep at CP = N/8 and N/4, 1,024 packets per size and CP: 99.12% (lower bound 98.47%) at N = 128, CP = 16, 99.80% (99.55%) at N = 256, 100% (99.85%) at N = 512; measured on the RTL before the packet DC estimate; N = 128, CP = 32 and N = 1,024 not rerun. N = 128, CP = 16 on the current RTL: 1,022 of 1,024 (99.80%, lower bound 99.39%) with FT_SPAN.TRACK set as the interface specification gives it, 1,013 of 1,024 (98.93%, below the target) without. With the chain end on the detector's flags, the model alone (`+model_only`) places 1,022 of 1,024 at N = 128, CP = 16 and 1,010 of 1,024 (98.63%, below the target) at N = 1,024, CP = 256, where the RTL places the model's 249 and 253 of 256 at the points `detect_1024_cp256_0` and `_2` | `make test-top`, `make perf` (its detection points, `dv/perf.py --only detect_`) |
| False alarms on noise, four receivers, levels across the QUANT_SHIFT octave | at most 1 per 10^6 samples | 0 in 14,336,000 on the RTL of `36a6549` (one-sided 95% upper bound 0.209 per 10^6) | `make perf` (its false-alarm points, `dv/perf.py --only false_alarm`) |
| Last input sample of a 1,024-point data symbol to its last tone, 128 pilots | at most 8,000 cycles | 6,542 | `make test-top`, `latency_1024` |
| Flop bits enabled in listen, quad, 10^6 noise samples per receiver, flop counts from the netlist | at most 5%, no SRAM enabled | 1.706% of 101,974 bits (flop table from `make synth` of `35fd4cf`), no SRAM enabled, the egress macros included | `make test-listen_power` |
| Equalized tones beyond the output range, saturated after the phase correction | as the model | every railed part at the model's rail, in-range parts within 0.05 dB | `make test-top`, `eq_saturation` |
| Mean square error of coarse plus fine frequency at 10 dB, AWGN, 200 packets per N, as a multiple of the variance bound 1/(4π²N³ρ) | at most 2 | 1.10, 1.19, 0.91, 1.14 at N = 128 to 1,024 | `make test-top`, `fine_freq_128` to `fine_freq_1024` |
| Coarse frequency error at ±36.6 kHz, L = 128 | | 94.5 Hz worst | `make test-top`, `coarse_edge` |
| FFT cycles per transform, N = 128, 256, 512, 1,024 | 5,120 butterflies plus drains at 1,024 | 505, 1,089, 2,377, 5,201 | `make test-fft` |
| FFT output against NumPy after the exponent | within the stated bound | 0.55 of the bound worst | `make test-fft` |
| Slope phase error at the band edge, N = 1,024, 128 pilots, 10 dB | | 0.042 rad (neighbour differences: 0.43 rad) | `make test-pilot`, `pilot_accuracy` |
| Abort cause to listen | 64 cycles | 9 cycles worst, proved | `make formal` |
| Mutants killed by their named test, four draws, at least four rows per unit of the receiver | all, at most two waived | 70 of 71 killed, 1 waived (M33); M65 left the table with the flop FIFO's array | `make mutants` |
| Setup slack at 12.5 ns, slow corner, before layout, one receiver, RTL of `480fc9d` | no negative slack, 1.9 ns per unit | 1.59 ns in fine timing, every other unit 2.81 ns or more, 1.32 ns at the ports; the quad not rerun (−1.34 ns on the RTL of `091d8b8`) | `make synth SYNTH_TOP=mgo_rx_core` |
| Line and branch coverage per unit of `rtl/`, checkers left out, RTL before the packet DC estimate | at least 90% each | lines 96.3 to 100%; branches 96.2 to 100%, detector 89.3%. Detector on the RTL with the packet DC estimate: 98.5% lines, 98.1% branches. Not remeasured in full since | `make coverage`; detector: `make coverage COVERAGE_TESTS="detect top" COVERAGE_UNITS=detect` |
| Functional bins at the top level | every bin hit or listed | 52 of 54 hit (RTL before the fine-timing spans); OVERRUN in ACQUIRE cannot be reached and the bin for causes outside the specified places stays empty | `make coverage COVERAGE_TESTS="detect top" COVERAGE_UNITS=detect` |

`make formal` proves at N = 128, with abc pdr and no depth limit, that no FFT buffer is written while a reader owns
it and that every abort returns to listen within the bound. The egress property (nothing lost, duplicated or
reordered, tones behind older records, one record per packet) is proved for every depth by induction at the shipped
32-entry tone FIFO, with the induction step split into five tasks, and `make formal-faults` shows that the proof
fails on three deliberate test bugs. Every formal property also runs as a concurrent assertion in `make test`.

Cells, flops and worst setup slack per unit from `make synth SYNTH_TOP=mgo_rx_core` (one receiver, RTL of
`480fc9d`, slow corner, 12.5 ns, before layout, no wire load beyond the Liberty default), and cells from the
layout flow's own synthesis (`make pnr PNR_STAGE=synth`, RTL of `8bd7680`, buffers in brackets; the flow removes
most of them in placement). The quad was last synthesized on the RTL of `091d8b8` (1,266,075 cells, 95,090
flops, 36 macros, ports 1.10 ns) and not since:

| Unit | Cells | Flops | Macros | Worst setup slack (ns) | Flow synthesis cells |
|---|---|---|---|---|---|
| `u_cfg` | 13,619 | 3,358 | 1 | 4.98 | 12,341 (1,445) |
| `u_seq` | 6,511 | 988 | 0 | 3.44 | 6,680 (840) |
| `u_ingress` | 10,717 | 435 | 0 | 3.07 | 9,467 (1,336) |
| `u_detect` | 29,667 | 2,925 | 0 | 3.26 | 28,341 (8,518) |
| `u_derot` | 16,118 | 1,129 | 0 | 5.91 | 19,127 (2,696) |
| `u_finetime` | 182,062 | 9,982 | 1 | 1.59 | 147,715 (78,225) before the spans |
| `u_fft` | 17,722 | 1,225 | 4 | 2.81 | 27,405 (7,727) |
| `u_chanest` | 11,870 | 1,208 | 0 | 4.73 | 15,888 (2,186) |
| `u_store` | 3 | 0 | 1 | 10.12 | |
| `u_pilot` | 15,913 | 1,036 | 0 | 4.31 | 20,774 (3,013) |
| `u_eq` | 38,400 | 1,966 | 0 | 3.47 | 72,173 (37,906) |
| `u_egress` | 5,833 | 1,238 | 2 | 4.41 | 10,115 (1,435) before the two-port macros |
| One receiver | 348,502 | 25,492 | 9 | 1.59 (ports 1.32) | |

Layout with `make pnr` (stock OpenROAD flow, IHP SG13G2, 12.5 ns, setup at the slow corner, hold at the fast
corner with a 0.2 ns margin after a repair to 0.3 ns, unit by unit from one config and SDC). The sequencer,
equalizer, FFT, detector and receiver ran on the RTL of `2a58467`, the ingress, egress and channel estimator on
that of `36a6549`.
The synthesis document, section Layout, lists the units not laid out and why:

| Unit | Stage reached | Cells | Utilization | Setup (ns) | Hold (ns) | DRC, antenna |
|---|---|---|---|---|---|---|
| `mgo_seq` | Routed, finished, passes | 8,395 | 49.8% | 3.22 | 0.284 | 0, 0 |
| `mgo_eq` | Global route | 42,349 | 23.3% | 1.63 | 0.298 | not routed |
| `mgo_fft` with its four macros | Global route | 24,911 | 39.1% | 1.32 | 0.301 | not routed |
| `mgo_detect` | Global route | 27,356 | 42.1% | 0.51 | 0.300 | not routed |
| `mgo_ingress` | Routed, finished, passes | 13,976 | 37.9% | 3.61 | 0.408 | 0, 0 |
| `mgo_egress` with its two two-port macros | Routed, finished, passes | 6,251 | 46.2% | 2.64 | 0.283 | 0, 0 |
| `mgo_chanest` | Global route, detailed route stopped | 15,777 | 43.7% | 1.33 | 0.305 | not routed |
| `mgo_rx_core` | Global placement, stopped | 376,376 | 40.2% | not timed | not timed | not routed |

## Known issues

Each line is a failing test, an unmet or unmeasured target, or a weakness found by a probe or by reasoning.

- Runs in `dv/known_fail.txt` fail, each with its reason there: `perf_loss_256_cp64_cp4_30db`,
  `perf_loss_128_cp32_cp8_0db`, `acq_cp4_1024_0db`, `acq_cp4_1024_20db`, `acq_cp4_256_30db` and
  `leading_edge_span_128` (fine timing on dispersive channels, below), `multipath_cp4_0db` (its first data window
  fails the check against the channel taps, with the reset registers), `span_noise_tail_512`, `track_lag_128`,
  `coarse_second_preamble`, `coarse_sp_taps_above_lag` (the preamble chain and coarse sum, below) and the
  fine-timing unit run `finetime_coarse_second_two_path`.
- The coarse sum's restart test takes κ from the peak's level, which understates ρ² on dispersive channels and,
  through the code() terms of the level, by up to 11% near ρ² = 1. A second preamble that continues the chain
  on the current period is then blended into the sum when its angle lies inside the widened bound: up to about
  2.4·10⁻³ turns per sample at L = 32 and 24 dB in AWGN, and on the unit testbench's two-path channel a carrier
  step of 0.01 turns per sample (`finetime_coarse_second_two_path`, known failure, coarse term 2.2 bins off at
  N = 512). Segments of guard crossings at M_sp = L are now held back, but no unit run provokes such a crossing.
- More than Q short-preamble crossings on the guard after the last full peak would put a guard segment into the
  coarse sum, and the restart test would pass it when κ comes from the later, weaker crossing (found on
  `coarse_second_preamble` before the chain ended on the detector's flags; no run provokes it now).
- With FT_SPAN.TRACK a later short-preamble peak is refused where the detector's flags are known and
  aperiodic, so that the preamble's metric at 0 dB, (S/(S+N))² ≈ 0.25 against the reset THRESHOLD 0x4000,
  keeps its peaks. The model, which follows the specification, places 71 of 72 packets at the three 0 dB
  points of N = 128, CP = 8 in the sweep subset and 119 of 216 at its nine 0 dB points (99 with the earlier
  rules of a noise floor and one missed period). The six 0 dB points on the CP/4 profile stay out of reach, 3 to
  13 of 24 packets each, where a point needs 20.
- At 3 dB on AWGN the model places 8,174 of 8,192 packets over the 32 detection points of `dv/perf.py` (run
  with `+model_only` before the refusal was limited to aperiodic flags), at least 99.71% per size and CP except
  at N = 1,024, CP = 256: 1,010 of 1,024 (98.63%, below the target). Rerun with the current rule, N = 128,
  CP = 16 gives 1,022 of 1,024 and N = 1,024, CP = 256 again 1,010. There the LTS span of 64 lets a later span
  of noise or LTS content with a larger sum replace the kept LTS1 span, as the current rule allows until the
  window is released, and the window lands 200 to 700 samples late. With the earlier rule, which needed a single
  result 2.25 times the kept span's strongest, the model placed 512 of 512 at two of those four points, against
  502 now, and the RTL with the current span rule, before the refusal was limited to aperiodic flags, places the
  same 249 and 253 of 256 there (`dv/perf.py` points `detect_1024_cp256_0` and `_2`).
- With the blocker held through a gain step, a packet whose DC estimate is stale (the offset changed while the
  receiver listened, too recently for a new trusted block) leaves the same residue in the detector after the step
  as in the ingress, scaled by the step, where the blocker used to follow the new offset with its own time
  constant. Found by reasoning, not measured.
- No top-level run holds the blocker through a gain step with no sample strobed while the step is busy, which needs
  AGC_TIME.SETTLE = 0 and fewer than 10 MS/s or a gap in the input. The harness feeds one sample every 8 cycles and
  programs SETTLE 32. The top-level model takes a step that returns the sum of the steps to zero as a restore, and
  leaves out the hold of a restore with a sum of zero, which has no handshake to time it. It keeps a busy span open
  through a restore whose hold starts within 16 samples of the span's end. A restore further away stays quiet in the
  model, as where an earlier packet is followed with the length of the packet asked for (292 samples after the span
  in `agc_held_wait`, two symbols short) or where the RTL places a window late (42 to 61 samples in
  `agc_dc_step_track`).
- `track_lag_128`: at N = L = 128, CP = 32, a guard of 32 and DET_CFG.WINDOW 64, receiver 2 closes its first
  packet with PREEMPTED while it waits for its header result, after 2 of 3 symbols (RTL with the period flags),
  while the model, which has no header wait, places all 16 packets in the CP. At N = L the cyclic prefixes are
  periodic at the detector's lag, and with 2·CP = W they give a metric of about (CP/W)² = 0.25, at THRESHOLD, so
  the detector triggers on the packet's own data. A probe of the same run with every symbol a header symbol
  (not committed) ended all 16 packets at the model's windows, also with the window of 128, and receiver 2 then
  closed 4 detections without a packet (PREEMPTED, NO_LTS and NOT_CONFIRMED twice).
- `coarse_second_preamble`: a second preamble at +0.004 turns per sample after one at −0.001 (N = 1,024, L = 32,
  24 dB) is blended into the coarse sum, as the restart rule allows when κ comes from a peak level of about 1,860,
  and its window lands in LTS2, block and model alike. `coarse_sp_taps_above_lag`: one coarse word (L = 16,
  SP_TAPS 48) lies 4.7·10⁻⁶ turns per sample from the preamble's own products against a limit of 4.6·10⁻⁶,
  where the model is within 2.4·10⁻⁸, not traced. `span_noise_tail_512`: one window 6.8 samples after the
  first path, where the taps allow 2, block and model alike, and one packet that the model receives is lost
  because the block closes its detection with PREEMPTED for a second trigger that then ends in NO_LTS (not
  traced, the model has no candidates).
- With FT_SPAN at reset, fine timing takes the LTS peak from one correlation result, which carries one path, and
  a false short-preamble crossing after the preamble can move the LTS search by one period. With the
  configuration that the interface specification gives for dispersive channels (spans and preamble tracking) the
  sweep subset of `dv/perf.py` passes 29 of 55 points on the current RTL (22 with the earlier chain rules, 6 on
  the single-result search), and `acq_overrun_128_0db` and `acq_false_crossing_128` pass. Still out of reach: channels whose
  delay spread is several short-preamble periods long (N = 1,024, CP = 256, RMS spread 64: the short-preamble
  span stays near ρ² = 0.11, so packets are not confirmed, model alike), and at 0 dB on the CP/8 profile an LTS
  span inside the short preamble can be kept.
- With preamble tracking, the Fine timing document refuses a later short-preamble peak unless one of the L
  results that end at it has periodic detector flags or none of the last 2L has aperiodic ones. The reference
  model follows that rule; the RTL does not yet, so a crossing on guard or LTS content whose detector metric lies
  between the re-arm and trigger thresholds still extends the block's chain while it is open, and
  `span_rms8_256` and `span_rms16_512` fail on windows that the block places in LTS2 and the model in the CP. A
  side calculation with the reference model (settings of the issue's case 1, L = 32, 22 dB, 500 packets per
  row, not a `make` target) puts 3 of 500 windows in LTS2 at RMS spread 4, 8 and 16 (N = 512) with the rule,
  against 11, 14 and 20 without it. The rest come from crossings on LTS content whose own metric reaches the
  trigger threshold or from channel taps that keep the metric periodic up to the CP. At N = 128 (G = 32) with
  L = 16 and DET_CFG.WINDOW 64 about a third of packets at 3 dB still end in LTS2 or NO_LTS, and about 2% with a
  window of 32.
- With spans, a confirmation that comes late (inside LTS1) can put the window start before capture began, and the
  FFT then closes the packet with OVERRUN on valid input (nine of the 55 subset points with the earlier chain rules; on the current RTL five points stop on an
  OVERRUN record, not traced to this cause). The edge search of a span
  reaches only D' − W + 1 samples before the strongest path (8 at N = 128, CP = 32). `acq_cp4_256_30db` leaves 5 of
  24 packets unscored, not traced packet by packet.
- After a DC change the detector's fresh reload normally costs two false detections, but a change whose reload step
  triggers later than the reload window (min(2D, 512) quiet samples) reloads the stale block mean once more, so
  the count is bounded by the metric's geometry, not by proof. The halves check can store a fresh mean up to
  1·2^QUANT_SHIFT off per part when a packet's tail or preamble falls into one half, which at listen noise of
  1 LSB after the shift can cost one more false detection after a close pair of packets.
- The quantizer shift that follows a held gain keeps the noise at 1 to 4 LSB after the shift only while
  QUANT_SHIFT + ⌊S/6.02⌋ ≥ 0. Detection at 3 dB under a held gain is not measured (`perf_detect` holds no step).
- The quad was not synthesized on the current RTL. `make synth SYNTH_TOP=mgo_rx_core` (RTL of `480fc9d`) meets
  12.5 ns with 1.59 ns of setup slack in fine timing, whose LTS decisions are now registered, and 2.81 ns or more
  in every other unit, short of the 1.9 ns per unit that the timing budget asks for in fine timing. The last quad
  run (RTL of `091d8b8`) failed with −1.34 ns in fine timing.
- Fine timing is 182,062 cells in `make synth SYNTH_TOP=mgo_rx_core` against its budget of 40,000 (130,066 before
  the spans), and about 148,000 in the layout flow's synthesis before the spans.
- One receiver is 348,502 cells against an aim of 150,000 (egress 5,833 with its tone FIFO in two-port macros).
  The flow's synthesis is larger for most units because abc adds buffers (equalizer 72,173 cells).
- Layout (`make pnr`, unit by unit): the sequencer (RTL of `2a58467`), the ingress and the egress (RTL of
  `36a6549`) have run the whole flow, and they pass with no DRC or antenna violation. The egress needs 1,277 hold
  buffers for the 0.3 ns repair target, more than the resizer's default limit, and skips the repair on global
  routes, where OpenROAD stops with GRT-0183 (see the synthesis document, section Layout). The equalizer, FFT and
  detector (RTL of `2a58467`) and the channel estimator (RTL of `36a6549`) reach global route with setup and the
  hold margin met (detector setup 0.51 ns on global routes) but were not detail-routed for lack of machine time.
  Pilot tracking, derotator, configuration and fine timing were not run. The receiver's run stopped in global
  placement, which did not converge in 31 minutes (congestion about 1.10), so paths between units are not timed
  after placement. The flow's memory limit is 8,192 bits because it counts constant tables as memories (the FFT
  twiddle table is 512 × 16); every writable array above 4,096 bits is a macro.
- Gate-level check: `make gls` passes on the RTL of `2a58467` and of `73c2f3a`, which has the two-port tone FIFO
  and the DC blocker (every output known and equal to the RTL's on 19,254 cycles, see the verification plan,
  section Gate-level results). It was not completed on the RTL with the fine-timing spans before this README.
  The flop RAMs behind the RAM wrapper, the two-port RAM and its read register, and the fine-frequency unit's old
  raw sample have no reset, because each is written before it is read.
- `make perf` was not rerun in full on the current RTL. Its full figures above are from `db723e9`; since then
  its DC and detection points, the 11 DC points at N = 512 and 30 dB, a 55-point dispersive subset and the 14
  false-alarm points (on `36a6549`) were run.
- A packet within 512 + L + W + K + 1 samples of reset or enable may get the detector blocker's estimate, about
  90 LSB of preamble at 2,000 LSB rms, and within 2^DC_SHIFT samples of reset 111 to 159 LSB rms.
- The detector's blocker settles from the first sample after a reset only. It and its settle count are kept while
  the receiver is disabled, so a DC offset that moves by 8·2^QUANT_SHIFT or more while disabled is followed by
  the plain filter after the enable, and the detector can trigger on it. Set CTRL.SOFT_RESET after a retune.
- After a packet during which the DC offset itself changed, the blocker restarts from the old estimate
  (`detect_dc_step`: the metric reached 0.32 against T = 0.30 for single samples, without a trigger). Loud data of
  a packet that is refused or closed early moves the blocker at the full step once the 512-sample guard has
  ended, as before the step limit.
- With AGC_CFG.DC_GAIN set, the held DC follows the requested gain step. A front end whose real step differs by
  δ dB leaves |c|·|10^(δ/20) − 1| of DC (1.0 dB of loss at 466 LSB, 30 dB, δ = 0.5 dB), and a DC that enters
  partly before and partly after the gain stage cannot be followed.
- The window-placement rule counts whole samples, so HISTORY_DEPTH + TIMING_ADVANCE must stay one sample inside
  the CP. In the sweep's 256-packet detection runs at 3 dB, `detect_128_cp16_1` places 249 and `detect_256_cp32_0`
  253, while their sizes reach 99% in total.
- The output rate that avoids OVERRUN is given for the test air interface only (interface specification,
  section Output rate). It was measured at the figures given, not searched for the limit, and a sink below it
  ends a packet with OVERRUN (in a probe run at CP = 8 and N = 1,024, a sink ready 26% of the cycles did).
- `make coverage` was not run in full on the current RTL. The last full run is from the RTL before the packet DC
  estimate, where the detector's branches were 89.3%. On the RTL with the packet DC estimate and before the
  fine-timing spans, the detector reaches 98.5% of lines and 98.1% of branches (`make coverage
  COVERAGE_TESTS="detect top" COVERAGE_UNITS=detect`); Verilator 5.052 does not count arms that end in a
  `return` inside a function. The bin OVERRUN in ACQUIRE stays empty because an overrun comes at the earliest one
  cycle after the decision that moves the sequencer to TRAIN (read from the RTL, not proved).
- With L = 32, SP_TAPS = 32 and the reset SP_THRESHOLD (ρ² = 0.125), noise crossings on the period extend the
  peak chain into the training field and clear the LTS search; `lag_32_128` programs 0x4000.
- A later path 10 dB above the first needs EDGE_FRACTION below 81; at 128 the window starts after the first path.
  `leading_edge_*` program 51.
- The preemption candidate shares the correlator arrays, so it is not evaluated on the current packet's period,
  from 2 samples before it to L/8 + 2 after. A false alarm that confirms on a later preamble at a large frequency
  error therefore ends in NO_LTS, and the packet is received on a new trigger.
- A level rise of more than 21 dB after fine timing's scale point clips its 12-bit samples. A packet below
  362 LSB rms per part at that point is derotated at the input scale, so a rise of more than about 27 dB leaves
  less than 12 dB to the derotator's rail (found by reasoning, no run). With the input clipped throughout
  (40,000 LSB rms, AGC off) the block was 0.88 to 0.93 dB below the model and its noise estimate 1.1 to 1.4 dB
  low (probe, three seeds, on the RTL before the 17-bit DC removal and the per-packet scale; not rerun).
- While the FFT exponent is zero (input below about 400 LSB rms at N = 128), the equalizer's pilot values scale
  with the square of the input level, and their rounding sets the common phase. By a model of the pilot values,
  the least-squares estimate and the common phase (not measured on the RTL), N = 128 at 0 dB loses about 1.9 dB
  against the model with 4 LSB rms of noise per part and 0.05 dB with 8 LSB.
- The reference model leaves out the 12-bit reduction, preemption candidates, the header wait and the
  capture-start rule of the FFT, and takes the detector's trigger on samples that are not quantized.
- A packet that waits for its header result is closed with HEADER_TIMEOUT once a newer packet has captured its
  LTS2, even with HDR_TIMEOUT time left, so a header-only packet whose decoder is slower than the next preamble and
  LTS is lost. With HDR_TIMEOUT nonzero, a waiting packet whose newer packet fails before its LTS2 waits for its
  timer (up to 3.3 ms at the reset value), and later records and COMMIT_PENDING wait behind it. Only one packet can
  wait at a time. The FFT transforms a waiting packet's windows beyond the header before the equalizer drops them.
- A preemption candidate still pending when the front packet reaches track is dropped, and that packet is lost.
- The FFT proof covers buffer ownership, not transform data.
- Mutant M33 (reset value of a correlator array's product flag) is waived as invisible at the correlator outputs.
  This was argued by reading the RTL; the eqy run reported it equivalent but also passed a check it should not
  have, so it is not counted as a proof.
- A block of the packet DC estimate with fewer than 8 loud samples is used, so short bursts between packets can
  bias the estimate (up to 79.7 LSB in the detector run `detect_loud_re`, reported there, not checked).
- The egress tone FIFO's two-port macros may stay enabled after the sequencer returns to LISTEN while the last
  packet's tones drain, so their listen check applies only while the egress is idle and no tone arrives. Their
  write-address pins miss fast-corner hold by 0.14 ns before the flow's repair (OpenSTA on the unit netlist);
  no egress layout has confirmed the repair.
- The SRAM macro models do not model setup, hold or pulse widths. `sg13g2_lgcp_1` has no scan-enable pin, so the
  gate drives GATE = en | test_en.
