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
  ingress's estimate through a gain step and while a packet waits for its header result when that estimate is a
  block mean, and is then reloaded with it after the packet, or with the mean of the quiet input since the last
  reload when the DC has changed, so that neither its start, loud data nor a DC change makes the detector trigger
  again and again.
- Ingress that removes the packet's DC estimate exactly at 17 bits, held through the packet and scaled by the
  accepted gain steps, with windowed power, saturation count, AGC gain steps within a span after the trigger,
  and a gain restore after each packet and before a soft reset.
- Derotator with coarse, fine and tracking terms and a pipelined CORDIC of two micro-rotations per stage. It
  delivers a packet at the input scale, or at half of it when fine timing finds the packet loud, so that no
  sample the input carries is clipped on its way to the 16-bit FFT buffers.
- Fine timing on a 12-bit line whose scale is fixed 16 samples after the trigger, two time-shared correlator
  arrays with thresholds normalized by the correlated energy, a leading-edge search, a coarse frequency refreshed at
  short-preamble peaks from the lag-L autocorrelation of the raw input at full precision (a 64 × 64 SRAM
  line), with the segments of the last peaks held back, segments of low lag-L coherence left out and a restart
  when a segment's angle departs from the sum by more than its coherence allows, on clipped input only when two
  successive segments depart and agree, and the fine frequency from the LTS pair. On dispersive channels FT_SPAN sums the correlation magnitudes
  of up to 8 short-preamble and 64 LTS results, so that the tests and the kept LTS peak see the energy of every
  path, and its preamble tracking keeps the short-preamble chain on the period when single peaks wander or a
  false crossing follows the preamble, and ends it where the detector finds the input no longer periodic. A
  preemption candidate confirms on two short-preamble hits one period apart. At reset the search is the
  single-result one.
- Memory-based FFT of 128 to 1,024 points with one pipelined radix-2 butterfly, two buffers of two single-port
  banks each, conflict-free addressing and block floating point.
- Channel estimator at two cycles per bin with frequency smoothing and noise variance, an estimate store of
  conj(H), MMSE gain and reliability, pilot tracking with one shared CORDIC, multiplier and loop adder and
  second-order carrier and timing loops that slip or insert samples, and one-tap MMSE equalization at one tone per
  cycle with a table phasor, saturated once after the phase correction.
- Egress with credit-based issue and a closing record of six beats (end or abort, with cause, measurements and the
  start of the first data window) for every detection. Packets are numbered, so an abort cancels only its own
  packet's work, and a trigger during an older packet's wait for its header result is taken as a preemption
  candidate, whose confirmation starts the newer packet. Its 32-tone FIFO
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
| `dv/mutants/` | Mutant draw, table, runner, eqy check and SymbiYosys miters of proved-equivalent rows |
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
| Same, full sweep: 0 to 30 dB, AWGN and both profiles up to CP/4, every N and CP from 8 to N/4, ±36.6 kHz with ±40 ppm, DC offset, 24 packets per point; a point's loss is the SNR of the data tones of all its scored packets taken together against the model's, not its worst packet | within 0.5 dB | RTL of `db723e9`, before the packet DC estimate: 960 of 1,266 loss points pass; worst 4.12 dB (AWGN, DC), 14.3 and 15.8 dB (CP/4 spread). Not rerun in full on the current RTL. A 55-point subset (CP/4 at N = 128, CP = 32 and N = 256, CP = 64, every SNR and carrier; N = 1,024, CP = 256 at 20 and 30 dB; N = 128, CP = 8 at 0 dB; detection at N = 128, CP = 16) with the dispersive configuration on the RTL with fine-timing spans: 22 of 55 pass, against 6 of 55 on the single-result search. On the RTL of `9bf2849` (chain end on the detector's flags): 29 of 55 pass. On the RTL of `9e7c20e`: again 29 of 55, the 4 detection points (1,022 of 1,024) and 25 of 51 loss points; of the others 11 fail on a window outside the range of the taps (up to 17.75 samples after the first path, or 354 before it at N = 1,024), 10 on fewer than 20 scored packets and 5 on an OVERRUN record (not traced), and no scored point is more than 0.14 dB below the model | `make perf` (subset: `dv/perf.py --only loss_128_cp32_p2,loss_256_cp64_p2,loss_1024_cp256_p2_20db,loss_1024_cp256_p2_30db,loss_128_cp8_p0_0db,detect_128_cp16`) |
| Same, DC points of the sweep (DC 400 − 240j, every N, CP and SNR, ±36.6 kHz), packet DC estimate, loss per point as in the full sweep | within 0.5 dB | RTL of `189852a`: 131 of 132 pass, worst 0.01 dB against the model and 0.02 dB against ideal DC removal; `dc_512_30db_+36600` then 1.65 dB. With the blocker's settle and loud step: the 11 points at N = 512, 30 dB pass within 0.002 dB of the model and 0.007 dB of ideal DC removal; the other DC points were not rerun. With the 17-bit DC removal and the detector's fresh reload (RTL before the chain end on the detector's flags), 130 of 132 pass: `dc_256_30db_-9150` (15.6 dB: one packet missed, one window 522 samples late) and `dc_512_30db_-18300` (2.95 dB, one window 876 samples late) fail, where the model is within 0.02 dB of ideal DC removal | `make perf` (its DC points, `dv/perf.py --only dc_`, and `--only dc_512_30db`) |
| Same, packets scaled 6, 10, 14 and 24 times before rounding to 16 bits (up to 1,815 railed samples), model on the same samples with the restart of its coarse sum turned off, so that it sums the documented window | within 0.5 dB | 0.00 dB worst | `make test-top`, `full_scale_input` |
| Same, every receiver at N = 256, guard 32, packets scaled 24 times (1,656 to 1,768 railed samples of 3,136), carriers 0.002 to 0.003 turns per sample, model with the restart of its coarse sum turned off, per packet and per symbol | within 0.5 dB | 0.16 dB worst packet, 0.18 dB worst symbol | `make test-top`, `full_scale_clip_24` |
| Same, DC of 1,600 − 960j moved onto a data tone by the carrier, 30 dB, N = 256 and 1,024 | within 0.5 dB | −0.001 and 0.001 dB; 0.007 dB against ideal DC removal | `make test-top`, `dc_tone_256`, `dc_tone_1024` |
| Detection at 3 dB SNR, AWGN, window judged by the record's window start, D + TIMING_ADVANCE one sample inside the CP | at least 99% | 200 of 200 (`detect_3db`). With the dispersive configuration of the interface specification on the current RTL, 1,024 packets per point: 1,024 at N = 128, CP = 32, L = 16 (lower bound 99.71%, `perf_detect_128_l16`) and 1,023 at L = 32 with SP_THRESHOLD 0x1800 (99.54%, `perf_detect_128_l32`); with 0x0C00 at L = 32 there 981 and 950 with DET_CFG.WINDOW 32 and 64, below the target (see Known issues). At L = 64, the sweep's detection points (CP = N/8 and N/4): 1,022 of 1,024 at N = 128, CP = 16 (99.80%, lower bound 99.39%) and 1,021 of 1,024 at N = 1,024, CP = 256 (99.71%, lower bound 99.24%, where a span of 64 placed 1,010) on the RTL before the header-wait candidate and the later-peak refusal; the model alone (`+model_only`) places at least 1,021 of 1,024 at every point. The other points were last run on the RTL before the packet DC estimate (99.12% to 100%) | `make test-top`, `make perf` (its detection points, `dv/perf.py --only detect_`) |
| False alarms on noise, four receivers, levels across the QUANT_SHIFT octave | at most 1 per 10^6 samples | 0 in 14,336,000 on the RTL of `36a6549` (one-sided 95% upper bound 0.209 per 10^6) | `make perf` (its false-alarm points, `dv/perf.py --only false_alarm`) |
| Last input sample of a 1,024-point data symbol to its last tone, 128 pilots | at most 8,000 cycles | 6,542 | `make test-top`, `latency_1024` |
| Flop bits enabled in listen, quad, 10^6 noise samples per receiver, flop counts from the netlist | at most 5%, no SRAM enabled | 1.609% of 108,130 bits (flop table from `make synth` of the quad), no SRAM enabled, the egress macros included | `make test-listen_power` |
| Equalized tones beyond the output range, saturated after the phase correction | as the model | every railed part at the model's rail, in-range parts within 0.05 dB | `make test-top`, `eq_saturation` |
| Mean square error of coarse plus fine frequency at 10 dB, AWGN, 200 packets per N, as a multiple of the variance bound 1/(4π²N³ρ) | at most 2 | 1.10, 1.19, 0.91, 1.14 at N = 128 to 1,024 | `make test-top`, `fine_freq_128` to `fine_freq_1024` |
| Coarse frequency error at ±36.6 kHz, L = 128 | | 94.5 Hz worst | `make test-top`, `coarse_edge` |
| FFT cycles per transform, N = 128, 256, 512, 1,024 | 5,120 butterflies plus drains at 1,024 | 505, 1,089, 2,377, 5,201 | `make test-fft` |
| FFT output against NumPy after the exponent | within the stated bound | 0.55 of the bound worst | `make test-fft` |
| Slope phase error at the band edge, N = 1,024, 128 pilots, 10 dB | | 0.042 rad (neighbour differences: 0.43 rad) | `make test-pilot`, `pilot_accuracy` |
| Abort cause to listen | 64 cycles | 9 cycles worst, proved | `make formal` |
| Mutants killed by their named test, five draws, at least four rows per unit of the receiver | all, at most two waived | met: 84 killed, M76, M80, M83 and M91 proved equivalent by eqy or a SymbiYosys miter on every run, M33 waived; M12, M65 and M69 left the table with their lines | `make mutants` |
| Setup slack at 12.5 ns, slow corner, before layout, quad | no negative slack, 1.9 ns per unit | met at 12.5 ns: 1.06 ns worst (output ports); fine timing 1.50 ns on the edge search's group maximum, short of the 1.9 ns per unit; every other unit 2.79 ns or more | `make synth` |
| Line and branch coverage per unit of `rtl/`, checkers left out, RTL of `9e7c20e` | at least 90% each | met in every unit: lines 96.8 to 100%, branches 96.2 to 100% | `make coverage` |
| Functional bins at the top level | every bin hit or listed | 53 of 55 hit (RTL of `9e7c20e`); OVERRUN in ACQUIRE cannot be reached and the bin for causes outside the specified places stays empty | `make coverage` |

`make formal` proves at N = 128, with abc pdr and no depth limit, that no FFT buffer is written while a reader owns
it and that every abort returns to listen within the bound. The egress property (nothing lost, duplicated or
reordered, tones behind older records, one record per packet) is proved for every depth by induction at the shipped
32-entry tone FIFO, with the induction step split into five tasks, and `make formal-faults` shows that the proof
fails on three deliberate test bugs. Every formal property also runs as a concurrent assertion in `make test`.

Cells, flops and worst setup slack per unit of one receiver from `make synth` of the quad (slow corner, 12.5 ns,
before layout, no wire load beyond the Liberty default; the quad holds 1,500,740 cells, 108,130 flops and 36
macros, worst slack 1.06 ns at the output ports), and cells from the layout flow's own synthesis
(`make pnr PNR_STAGE=synth`, RTL of `8bd7680`, buffers in brackets; the flow removes most of them in placement):

| Unit | Cells | Flops | Macros | Worst setup slack (ns) | Flow synthesis cells |
|---|---|---|---|---|---|
| `u_cfg` | 13,619 | 3,358 | 1 | 4.47 | 12,341 (1,445) |
| `u_seq` | 6,640 | 988 | 0 | 3.65 | 6,680 (840) |
| `u_ingress` | 10,909 | 436 | 0 | 3.03 | 9,467 (1,336) |
| `u_detect` | 29,626 | 2,927 | 0 | 3.11 | 28,341 (8,518) |
| `u_derot` | 16,118 | 1,129 | 0 | 5.34 | 19,127 (2,696) |
| `u_finetime` | 209,315 | 11,519 | 1 | 1.50 | 147,715 (78,225) before the spans |
| `u_fft` | 17,647 | 1,225 | 4 | 2.79 | 27,405 (7,727) |
| `u_chanest` | 11,805 | 1,208 | 0 | 4.87 | 15,888 (2,186) |
| `u_store` | 3 | 0 | 1 | 10.15 | |
| `u_pilot` | 15,748 | 1,036 | 0 | 4.37 | 20,774 (3,013) |
| `u_eq` | 37,842 | 1,966 | 0 | 3.59 | 72,173 (37,906) |
| `u_egress` | 5,833 | 1,238 | 2 | 4.41 | 10,115 (1,435) before the two-port macros |
| One receiver | 375,172 | 27,032 | 9 | 1.50 | |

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
  fails the check against the channel taps, with the reset registers), `span_noise_tail_512`, `span_rms16_512`,
  `coarse_second_preamble` (the preamble chain and coarse sum, below), `lts_span_late_replace_512_s1308` (the
  edge search on a dense channel, below), `lts_head_periodic_512` and `lts_span_row128_s1112` (an LTS1 head that is periodic at lag L, below), `header_race_end_4` and
  `header_race_preempted_4` (a packet taken from a header-wait candidate, below).
- At the full-scale levels some packets are lost with NO_LTS, block and model alike, mostly both packets of one
  receiver: `full_scale` (×6 to ×24) on 9 of seeds 1 to 200, at ×10, ×14 and ×24, and `full_scale_clip_24` (×24,
  N = 256, guard 32) on 22 of seeds 1 to 240 (seed scans, not `make` targets). The committed seeds receive every
  packet. On `full_scale` seed 30 the block's record of rx3 packet 0 (×24) is not matched to the packet, which the
  model receives at −3.5 dB. Not traced.
- The coarse sum sets a segment aside when its coherence is below half the sum's or five standard deviations and
  1/16 below it. A new preamble 15 dB or more weaker than the one in the sum is therefore set aside segment by
  segment and never restarts the sum, and its packet keeps the old frequency (side calculation with the reference
  model, N = 512, L = 32, 24 dB and a carrier step of 0.01 turns per sample: caught in 100 of 100 packets 10 dB
  weaker, 4 of 100 at 15 dB weaker and none at 20 and 24 dB weaker; with the half rule alone 97 to 100 of 100).
  A variant in which a segment that only the five-sigma rule sets aside still restarts the sum when it departs
  caught 96 to 100 of 100 in the same rows, but its design review found that at L = M_sp = 16 with the settings
  for dispersive channels a restart on a guard segment lets later guard segments refresh the coarse word before
  the window is decided (1 to 4 of 1,000 packets per row at N = 1,024 on exponential channels of RMS spread 4 to
  16 at 22 dB, up to 3.3·10⁻² turns per sample off), so it was not adopted.
- A segment that holds or follows a gain step accepted since the coarse sum's first product never restarts the
  sum, so a new preamble after such a step is set aside or blended. A new preamble whose carrier lies within
  max(7σ, 2π/256)/(2πL) of the sum's is blended: about 4.1·10⁻⁴ turns per sample at 24 dB and 2.1·10⁻³ at 10 dB
  (L = 32), and 0.014 at L = 16 and 3 dB.
- At low SNR, where the sum's coherence is near 0.5, segments of guard samples against the last period are still
  added now and then: at L = M_sp = 16 with the settings for dispersive channels, 62 of 1,988 packets at 10 dB
  and about 4% at 0 and 3 dB add a segment that is at least half guard (none at 20 and 30 dB), with coarse errors
  up to 3.1·10⁻⁴ turns per sample at 10 dB (side calculation, Fine timing document, section Limitations).
- With FT_SPAN.TRACK the preamble's later peaks must be kept at 0 dB, where its metric (S/(S+N))² ≈ 0.25 lies at
  the reset THRESHOLD 0x4000. With the earlier refusal of a peak whose own flags were aperiodic, the model placed
  71 of 72 packets at the three 0 dB points of N = 128, CP = 8 in the sweep subset and 119 of 216 at its nine
  0 dB points (99 with the still earlier rules of a noise floor and one missed period). The six 0 dB points on the
  CP/4 profile stayed out of reach, 3 to 13 of 24 packets each, where a point needs 20. These points were not
  rerun with the current refusal (no periodic flags within L and aperiodic flags within 2L of the peak).
- A kept LTS span is replaced only by a larger span that also holds a larger single result. On a channel without a
  dominant path a span kept on LTS sidelobes in the guard then stays where the LTS1 span used to replace it, and
  the window can start more than D' + TIMING_ADVANCE samples before the first path, before the part of the CP
  that is free of intersymbol interference. At N = 1,024, CP = 256 with the interface's settings on the CP/4
  profile at 10 dB (`perf_loss`, seed 7003, 24 packets) the reference model alone places 7 packets where it placed
  11 with the former rule, which took any larger span, and receiver 3 starts 4 of its 7 first data windows at
  −268.7 to −312.8 samples, where the taps allow −256 to 0. Over perf_loss points at CP = N/4 for N = 128 to 1,024
  on the CP/8 and CP/4 profiles from 0 to 20 dB (6,912 packets) the model places 5,376 packets against 5,369 with
  the former rule, with 889 windows late against 965, and loses up to 8 of 216 at single points (N = 1,024, CP/8,
  0 dB). These are model-only side calculations, not `make` targets, and were not run on the block.
- With TRACK, periodic detector flags refuse an LTS result only until a known aperiodic result follows the last
  short-preamble peak, and from then on a held LTS result refuses later peaks. Three weaknesses remain. A crossing
  on LTS1 content on the same result as the LTS1 head is taken as a later peak before any LTS result is held:
  `lts_span_row128_s1112` (the interface's N = 128 dispersive example, CP = G = 32, L = 16, W = 8,
  DET_CFG.WINDOW 32) ends receiver 2's second packet with END on a first data window 124.48 samples after the
  first path, block and model alike, after a kept span was replaced by one after the first path. So the rule that
  no kept span is replaced by one after the first path does not hold at that setting: a model-only side calculation (`+model_only`, not a
  `make` target) started 87 of 24,000 first data windows there more than 20 samples after the first path, 70 of
  them in LTS2 and 16 after such a replacement. Second, a head whose flags stay periodic from the preamble on is
  refused: `lts_head_periodic_512`, which loads an LTS whose head is lag-32 coherent by design, ends receiver 1's
  second packet at +158.19, block and model alike. Third, at 0 dB a single aperiodic flag inside the preamble
  makes LTS results on preamble content eligible, and a held one then refuses the true peaks: at N = 128, L = 16,
  DET_CFG.WINDOW 16 the model placed 291 of 320 packets against 295 before (303 of 320 with the window of 32 that
  the interface gives there). On the input of `lts_span_late_replace_512` (N = 512, W = 16, DET_CFG.WINDOW 32,
  22 dB) the same side calculation over 19,200 packets replaced no kept span by one after the first path and
  started no window more than 20 samples after it. `lts_span_late_replace_512_s1308` places receiver 1's first
  packet 0.33 samples after the first path, block and model alike, because the first path of that dense channel
  stays below EDGE_FRACTION.
- At 3 dB on AWGN, N = 1,024, CP = 256 with the span of 32 that the interface specification gives there, the block
  placed 1,024 of 1,024 packets (`perf_detect` with 256 packets at seeds 2294 to 2297, the seeds of the
  `detect_1024_cp256` points of `dv/perf.py`, run one by one, not `make perf`). With a span of 64 (LTS_THRESHOLD
  0x05C0, D = 0) it placed 512 of 512 at seeds 2294 and 2295. Over the 42 loss points of `dv/perf.py` at that CP the span of 32 cost 12 of 504
  packets on the CP/4 profile (RMS spread 64) and gained 17 of 504 on the CP/8 profile against a span of 64, and
  the model placed the 20 packets that a point needs at 10 of the 21 CP/8 points and 1 of the 21 CP/4 points with
  the span of 32, and at 8 and none with 64. Those loss figures come from the reference model alone with the
  former replacement rule and were not rerun.
- In `lts_span_late_replace_512` (N = 512, W = 16, LTS_THRESHOLD 0x0780, RMS spread 2 with taps 0 to 6, 22 dB,
  packets 400 samples apart) the former rule replaced the kept span of receiver 0's second packet at LTS1 + 13.8
  by a span of LTS1 sidelobes at LTS1 + 247.8 and ended the packet with END on a first data window 198.8 samples
  after the first path. The run and its second seed now pass. Before the change the same run on the RTL with
  seeds 1 to 300 failed other checks on 21 seeds, none of which was traced, and these were not rerun. Ten placed
  one first data window 0.19 to 1.05 samples after a first tap that reaches half the strongest tap, model alike,
  because the edge search takes a path 4 to 5 samples later (the limit of the edge search on dense channels, as in
  `span_noise_tail_512` below). Eight ended one packet with a post-equalization SNR 0.68 to 4.62 dB below the
  model's, six of them (seeds 12, 15, 175, 179, 217 and 295) with the model's window, frequency and noise field
  and two (seeds 2 and 285) with a window 24 samples earlier than the model's. Seed 12 fails the same way in
  `lts_span_kept_peak_512`. Three (seeds 67, 184 and 198) closed one more detection without a packet than the
  model skips.
- With the interface's CP = 256 setting (W = 32, D = 32, TIMING_ADVANCE 63) the three-path packet of the fine-timing
  unit case `span1024` takes a short-preamble crossing 191 samples after the preamble's end as a peak, because the
  unit bench gives no detector flags and the chain stays open until SEARCH_TIMEOUT. Its coarse refresh then lands
  9 samples inside the training pair, which the case refuses, so `finetime_span1024` keeps the span of 64. Not
  traced, and the same channel was not run at top level.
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
- At N = L the cyclic prefixes of the data are periodic at the detector's lag, and with W ≤ 2·CP the detector
  triggers on a large share of them (receiver 2 of `track_lag_128`: CP 32, DET_CFG.WINDOW 64). Each such trigger
  in a header wait is a preemption candidate, which ends the packet only if it confirms on two hits one period
  apart, and `track_lag_128` passes. A candidate on a prefix still holds the front end for up to
  CONFIRM_PERIODS × L results after its packet. In a side calculation on data (N = L = 128, CP 32, 30 dB, windows
  of 512 results, not a `make` target) two hits confirmed none of 18,740 candidates with M_sp = 64 and T_cand
  0x3000, but 10% with M_sp = 32, because a hit on a window that holds a prefix has its partner one period later.
  That is about 0.05 lost packets per packet at receiver 2's trigger rate with M_sp = 32 (estimate, not a run).
- A packet taken from a candidate of a header wait starts at its confirmation, up to 2L + 10 samples after the
  trigger's estimate, so its preamble must be that much longer than for a packet taken in LISTEN. A scratch
  variant of `late_header_end` (seed 56, receiver 0 at N = 128, L = 64, not committed) with the newer packet's
  preamble cut to 4 periods loses that packet whatever the time of the older packet's result: its candidate
  confirms 97 samples after the trigger, 58 samples before the preamble ends, and the packet closes
  NOT_CONFIRMED. The same sequencer with a confirmation on one hit, and the earlier RTL, which took the trigger
  at once, receive both packets. At 5 periods both packets are received with the result at any of 8 times from
  1,740 to 1,880 samples. The committed runs `header_race_end_4` and `header_race_preempted_4` (older packet
  answered with L = H or above while the newer packet's candidate searches, 4 periods of L = 64) fail this way
  and are listed in `dv/known_fail.txt`. Their 5- and 16-period versions pass.
- A false alarm in a header wait (noise or a prefix) that is still pending when a real packet arrives keeps that
  packet's trigger from being taken until the candidate answers, up to CONFIRM_PERIODS × L results. If the
  candidate fails on the real preamble, the packet starts up to that much later or is lost. Found by reasoning,
  not simulated.
- `coarse_second_preamble`: receiver 2 (N = 1,024, +0.004 turns per sample after −0.001) restarts the coarse sum
  on the new preamble and ends with its carrier (+39,973 Hz against +40,000 Hz), but its window lands in LTS2,
  block and model alike, because the chain takes crossings on the training field 255 to 349 samples after the
  preamble (non-TRACK level rule) and the kept LTS result is replaced by LTS2.
- `span_noise_tail_512`: one window 6.8 samples after the
  first path, where the taps allow 2, block and model alike, because the strongest LTS result holds two paths
  and the first path stays below the edge limit (a limit of the edge search, see the Fine timing document,
  section Limitations). A trigger on the LTS2 of receiver 0's first packet gives a preemption candidate with
  one rotated result above its threshold and no second hit one period later, so the candidate fails and the
  packet is received. The same run on seeds 1 to 40 (only seed 81 is listed), before triggers in a header wait
  were taken as candidates, passed 21 times, and eight runs stopped when a packet that waited for its header
  result was closed with PREEMPTED by a trigger taken during the wait. In that sweep no packet was lost to a
  candidate, 10 windows landed in LTS2, and 4 lay 0.4 to 49 samples after the edge path. Runs that stop early
  check fewer packets, so these counts are lower bounds. With the candidate, six of the eight seeds that stopped
  pass, and seeds 15 and 26 fail with receiver 0's first window in LTS2 (+509 and +508 samples). The other 32
  seeds were not rerun.
- `span_rms16_512` (RMS spread 16, taps 0 to 64, N = 512): 3 of 64 first data windows lie outside the range of
  the taps. Two of them (+1.56 and +107.52 samples) are placed the same way by the model, at the edge limit or
  after a kept LTS span was replaced by a later one with a larger sum and a larger single result. Receiver 2's
  packet 4 starts at +165.29 where the model's window is at −32.71. Traced on the RTL before the refusal of later
  peaks without periodic flags, which places it the same: the model triggers on samples that are not quantized,
  and its trigger comes 10 samples before the block's there (13 and 19 in receiver 2's packets 5 and 3, whose
  windows agree). The block's peaks therefore fall on another phase of the channel, and its last one lies 72.3
  samples after the preamble end. LTS spans are then eligible only from 24.3 samples after the first path's LTS1,
  so the kept span leaves out the paths of delay 0 to 9, and a span on LTS1 content 188 positions later, with a
  larger sum and a larger single result, replaces it. In a trace of the current block, the replay of
  `dv/top/ft_search_check.py` gives the block's window for that detection and for every other replacement in a
  detection whose peaks it matches. It gives other short-preamble peaks than the block in 4 of the 64 detections, because it does not
  apply the refusal of later peaks without a periodic detector result near them, so it no longer replays this run
  in full. No packet is lost where the model receives it.
- `span_no_lts_bound` with seeds 92 to 98 instead of its own (probes, not in the run list) fails on 6 of 7 seeds
  (all but 93). In 6 detections on noise after the short preamble (rx1 after its gain step, rx2 and rx3) the block
  and the model disagree whether an LTS span reaches LTS_THRESHOLD, and in a seventh (seed 92, rx3 preamble 5) both
  take a span on noise but the block keeps a later one, so it is still busy where the run expects LISTEN after the
  model's header. The block follows the Fine timing document: `dv/top/ft_corr_check.py` finds all 473,800 LTS
  results of the eight seeds equal to the document's arithmetic on the samples that entered the correlator, and in
  all 256 detections the largest span ratio S/(W T) of that arithmetic over the eligible range lies on the side of
  1 that the block chose (0.09% to 1.4% from it in the 6 detections). The model correlates the derotated samples at
  full precision, without the reduction to 12 bits with the packet's shift. On noise that reduction moves a span
  ratio by about 1.5 sqrt(1/12)/(sigma sqrt(W)) rms, sigma being the noise RMS per part of the reduced samples:
  0.3% to 1.6% at rx2 and rx3 (sigma 6.5 to 15) and 1.7% to 5.7% at rx1, where the gain step leaves sigma at 2 to
  6, and single span ratios lie up to 15.7% off. A model that applies the reduction to its own samples decides
  little better (it disagrees with the block in 4 of the 256 detections, 2 of them detections that the model
  decides as the block does), because its derotation differs in phase from the block's by 0.002 to 0.12 turns and
  so rounds differently. No double-precision model can decide spans within about four times that rms of
  LTS_THRESHOLD, while the run accepts only the 2^-10 of the span codes.
- `lts_span_late_replace_sizes` with seeds 104 to 131 instead of its own (probes, not in the run list) fails on 3 of
  28 seeds, and none of the three failures comes from a kept LTS span replaced by a later one. In the 1,392 packets
  of seeds 103 to 131 the model replaced kept spans only by spans whose newest result lies at most 2.6 samples
  (N = 256) and 31.8 samples (N = 1,024, W = 32) after the first path's LTS1, and never at N = 128. On the three
  failing seeds the largest span on LTS1 content after the kept one (sharing no position with it) reached 0.41 of
  the kept span's sum at N = 256 and 0.75 at N = 1,024, and none reached LTS_THRESHOLD at N = 128 (side calculation
  with the replay of `dv/top/ft_search_check.py`, not a `make` target). In all three failures the block's peaks and
  window equal that replay of the Fine timing document.
  - Seed 107, receiver 0 (N = 256), packet 2: the first data window starts 252.68 samples after the first path,
    in LTS2, block and model alike. The short-preamble chain takes crossings 29.7, 60.7 and 93.7 samples after
    the preamble end on guard and LTS1 content, with DET_CFG.WINDOW 64 (2L), so only spans that start 30.7
    samples or more after the first path's LTS1 are eligible, and the LTS2 span is kept.
  - Seed 118, receiver 0, packet 3: the window starts 0.55 samples after the first path (tap magnitudes 0.47,
    0.15, 0.22, 0.09, 0.14, 0.75 and 0.35), block and model alike. Path 0's largest single LTS result is 0.13 of
    the strongest one, which holds paths 5 and 6, against the edge limit of 0.25 (see the Fine timing document,
    section Limitations).
  - Seed 128, receiver 3 (N = 1,024), packet 7: the post-equalization SNR is 1.00 dB below the model's. A guard
    result 20 samples before the first path lies at 0.250 of the strongest single result, on the edge limit.
    The block takes it as the edge, where the double-precision model takes a result 5 samples before the first
    path, so the block's window starts 15 samples earlier (−83.14 against −68.14 samples, both in the range that
    the run allows).
- The fine-timing unit runs with seeds 1 to 8 instead of their own (probes, not in the run list; 15 cases of
  `dv/unit/finetime` per seed) fail in 17 case-seed pairs: windows late or missing and NO_LTS in `taps` (seeds 3,
  4, 8), `span128` (1, 2, 3, 6, 8), `span1024` (1, 2, 3, 7, 8), `coarse_taps` (6) and `candidate` (2), and in
  `coarse_second_two_path` (4, 7), where the new preamble's peaks stay below SP_THRESHOLD at the old frequency
  and no restart comes. The RTL before the coarse coherence test fails in the same pairs and in
  `coarse_second_two_path` on seeds 1, 2, 3 and 5 as well. Not traced.
- `coarse_sp_taps_above_lag` bounds the block's first short-preamble peak by the first STATUS read in ACQUIRE,
  which limits only how late the trigger came, because the interface gives no latency from a trigger to
  STATUS.STATE. Earlier first peaks are accepted from one period into the preamble on, so a coarse sum that began
  a few periods before the block's own first peak would still pass. Found by reasoning.
- With FT_SPAN at reset, fine timing takes the LTS peak from one correlation result, which carries one path, and
  a false short-preamble crossing after the preamble can move the LTS search by one period. With the
  configuration that the interface specification gives for dispersive channels (spans and preamble tracking) the
  sweep subset of `dv/perf.py` passes 29 of 55 points on the RTL of `9e7c20e`, as on that of `9bf2849` (22 with
  the earlier chain rules, 6 on the single-result search), and `acq_overrun_128_0db` and `acq_false_crossing_128` pass. Still out of reach: channels whose
  delay spread is several short-preamble periods long (N = 1,024, CP = 256, RMS spread 64: the short-preamble
  span stays near ρ² = 0.11, so packets are not confirmed, model alike), and at 0 dB on the CP/8 profile an LTS
  span inside the short preamble can be kept.
- With preamble tracking, a later short-preamble peak is refused unless one of the L results that end at it has
  periodic detector flags or none of the last 2L has aperiodic ones. Crossings on guard or LTS content are still
  taken up to about L + W/2 results plus the channel's memory after the preamble (W = DET_CFG.WINDOW, at most 2L
  with tracking), and where the training content's own lag-L metric reaches the trigger threshold. A side
  calculation with the reference model (settings for dispersive channels, L = 32, CP = G = 64, 22 dB, 500
  packets per row, not a `make` target) puts 3 of 500 windows in LTS2 at RMS spread 4, 8 and 16 (N = 512),
  against 11, 14 and 20 without the rule. At N = 128 with CP = G = 32 the short guard leaves less room: at 3 dB
  on AWGN, with SP_THRESHOLD 0x0C00 at every L, 11 of 500 windows miss the CP with L = 16 (window 32), and 7 and
  25 of 500 with L = 32 (windows 32 and 64), against 1 of 500 with L = 64. A DC residue at the detector's input
  of a third or more of the content's power switches the refusal off (found by reasoning).
- With the dispersive configuration and L = 32, detection at 3 dB on AWGN misses the target at N = 128, CP = 32:
  with SP_THRESHOLD 0x0C00 the RTL places 981 and 950 of 1,024 with DET_CFG.WINDOW 32 and 64 (`perf_detect
  +n=128 +cp=32 +lag=32 +det_window=32 +packets=1024 +seed=67`, not in the run list; 950 and 934 before the
  refusal of later peaks above). A span crossing of 0x0C00 (1.5 noise means at M_sp = 32) on guard or LTS1
  content on the period is still taken as a later peak there while the detector's flags allow it, and moves the
  LTS search onto LTS2 or past its bound. With SP_THRESHOLD 0x1800 the RTL places 1,022 of 1,024 with either
  window (same command with `+sp_threshold=6144`), but a side calculation with the reference model lost 20 to 90
  of 500 packets at an RMS spread of 8 samples with it, so the interface specification gives 0x1800 only for
  spreads up to 4 samples at N = 128. At N = 256 the model placed 1,015 to 1,021 of 1,024 with L = 32 before the
  refusal, whose lower bounds lie below 99%; not rerun.
- At L = 16 the dispersive configuration takes SP_THRESHOLD 0x3000 and, with tracking, DET_CFG.WINDOW 32. The RTL
  places 1,024 of 1,024 at N = 128, CP = 32 and 3 dB (`perf_detect_128_l16`, lower bound 99.71%). No false-alarm
  count was taken with a detector window below 64. The candidate figures at L = 16 in the Fine timing document
  (section Limitations) were taken with 0x0C00 and were not remeasured. `coarse_guard_segments_16` keeps 0x0C00 at
  L = 16 on purpose, so that the chain takes crossings on the guard.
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
- Fine timing misses its per-unit timing budget: `make synth` of the quad meets 12.5 ns with 1.06 ns at the output
  ports, but fine timing has 1.50 ns of setup slack against the 1.9 ns per unit, on the edge search's group
  maximum (`u_edge.leaf_on_q` through three levels of 16-bit compare and select of the span maxima to
  `u_edge.group_max_q`), with the sequencer's derotator start to the correlator array's `fetch_slot_q` next at
  1.51 ns. Every other unit has 2.79 ns or more. The figure moves with the mapping (0.37 ns for the same logic
  written differently), and splitting the span maximum tree into registered stages left the unit at 1.58 ns on
  another path (see the synthesis document, section Results).
- Fine timing is 209,315 cells and 11,519 flops in that run against its budget of 40,000, and about 148,000 in the
  layout flow's synthesis before the spans. One receiver is 375,172 cells against an aim of 150,000 (egress 5,833
  with its tone FIFO in two-port macros). The flow's synthesis is larger for most units because abc adds buffers
  (equalizer 72,173 cells).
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
  90 LSB of preamble at 2,000 LSB rms, and within 2^DC_SHIFT samples of reset 111 to 159 LSB rms. The blocker is
  then neither held nor reloaded for that packet, so the residue that the packet's data leaves in it decays in view
  of the metric, in a header wait and after the front end closes. In `detect_hold_own` 8 trigger events fall in
  the 19 header waits of 600 samples. At the top level each such trigger is a header-wait candidate, which holds
  the front end until it fails and is then dropped; no top-level run has a long header wait after such a packet. On the input of `dc_first_packet_soft_reset` (a preamble period that
  carries DC, packets 150 to 270 samples after a soft reset, no DC offset) no such packet is followed by a
  detection on seed 2. In a seed scan of seeds 1 to 20 (not a `make` target) one record other than the packets'
  end records appears, on seed 8, a NO_LTS detection inside the packet's own preamble that the model also makes,
  and seeds 5 and 7 stop before streaming because the model loses a planned packet.
  A probe of the same input with one fixed chip pattern and the packet 150 to 270 samples after the enable or a
  soft reset (seeds 1 to 4, 48 packets, not a `make` target) found one detection after a packet, which the model
  also makes, 82 samples after its end of the packet.
- After a packet taken with the blocker's estimate, a DC offset that enters ahead of the gain returns by
  |DC|·(1 − 10^(S/20)) at the restore of a held step S, and the blocker follows it only by its plain step in view
  of the metric. In a detector probe (the input of `detect_hold_own` with a DC of (310, −170) ahead of the −10 dB
  step, about 242 LSB at the restore, not a `make` target) 2 of the 3 takes of the blocker's estimate were followed
  by a take 79 and 81 samples after the front end closed, and the busy time of the first of them covered the next
  packet's preamble, which was missed. The design that held every packet's estimate missed a packet on the same
  input as well, after its fifth take of the blocker's estimate, which came outside the packets.
- Packets taken with the blocker's estimate fall short of the model: in the top-level probe of 48 packets above,
  11 are 0.51 to 1.67 dB below the model's SNR (for example 11.74 against 13.41 dB), against the target of
  0.5 dB. Every one of them triggers before sample 512 and is handed the blocker's estimate, and the model
  triggers on samples that are not quantized, so its take and estimate can differ from the block's. Not traced.
  `dc_first_packet_soft_reset` prints the model's SNR only.
- A packet taken from a header-wait candidate with the blocker's estimate, while the front packet, itself taken
  with the blocker's estimate, waits with a held gain step and AGC_CFG.DC_GAIN set, is handed the blocker's value
  at the held gain, and the ingress scales it by the step once more. Found by reasoning, not run.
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
- `make coverage` (RTL of `9e7c20e`) leaves 99 lines and 42 branches unreached. The Verification document sorts
  the unreached points by reason from an earlier measurement, and its line numbers are of that RTL; the current
  ones were not sorted again. Verilator 5.052 does not count arms that end in a `return` inside a function. The
  bin OVERRUN in ACQUIRE stays empty because an overrun comes at the earliest one cycle after the decision that
  moves the sequencer to TRAIN (read from the RTL, not proved).
- With L = 32, SP_TAPS = 32 and the reset SP_THRESHOLD (ρ² = 0.125), noise crossings on the period extend the
  peak chain into the training field and clear the LTS search; `lag_32_128` programs 0x4000.
- A later path 10 dB above the first needs EDGE_FRACTION below 81; at 128 the window starts after the first path.
  `leading_edge_*` program 51.
- The preemption candidate shares the correlator arrays, so it is not evaluated on the current packet's period,
  from 2 samples before it to L/8 + 2 after. A false alarm that confirms on a later preamble at a large frequency
  error therefore ends in NO_LTS, and the packet is received on a new trigger.
- A level rise of more than 21 dB after fine timing's scale point clips its 12-bit samples. A packet below
  362 LSB rms per part at that point is derotated at the input scale, so a rise of more than about 27 dB leaves
  less than 12 dB to the derotator's rail (found by reasoning, no run). With the input clipped throughout (packets
  scaled 24 times, about 34,000 LSB rms, 53 to 56% of the packet samples with a part at a rail, AGC off, N = 256,
  guard 32), the block is within 0.16 dB per packet and 0.18 dB per symbol of a model that sums the documented
  coarse window, over the 315 packets of `full_scale_clip_24` seeds 1 to 40 that the model receives (seed scan,
  not a `make` target). The clipping itself costs the model's SNR: 6.5 dB on average and −3.8 dB at worst in 197
  packets at 24 dB (side calculation with the reference model). No segment of these packets departs from the
  coarse sum in the block, so that scan does not exercise the keeping of clipped departing segments, which
  `finetime_coarse_clipped` covers.
- On clipped input a departing segment is kept, so a new preamble restarts the coarse sum one period later than
  without clipping, or two when its first kept segment holds the junction with the old preamble and the next does
  not agree with it (63 and 75 of 5,724 junction phases at 10 and 24 times the level, side calculation with the
  reference model). A new preamble that gives fewer than Q + 3 peaks after its first departing segment (Q + 4 in
  the second case) is therefore blended into the old coarse word. A departing segment after a clipped sum is kept
  even when the new preamble is not clipped, so that restart is one period later too.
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
- A preemption candidate still pending when the front packet reaches track is dropped, and that packet is lost
  while the front packet continues. The candidate's second peak one period after the first leaves more
  candidates pending there: for a real packet whose trigger falls uniformly over the front packet's TRAIN, the
  share confirmed in time falls from about 66% with one peak to 18% at N = 128, L = 64, and from 94.5% to 88% at
  N = 512, L = 32 (arithmetic on the state timing, not a `make` target).
- A preemption candidate is confirmed on two single short-preamble results one period apart. In a side
  calculation (not a `make` target, see the Fine timing document, section Limitations) candidates on a real
  preamble at N = 512, L = 32 and 22 dB confirmed in 163 and 112 of 200 packets at RMS spreads 8 and 16 (160 and
  102 with CONFIRM_PERIODS 3), and with SP_TAPS = L = 16 and the reset SP_THRESHOLD 54.6% of candidates on noise
  and 74.7% on training content or data still confirmed at 3 dB, each closing the packet being received.
- At N = L the LTS and the cyclic prefixes of the data repeat at lag L, so a preemption candidate on that
  content finds its second peak one period later, and the rule of two peaks does not keep it from closing the
  packet being received with PREEMPTED (found by reasoning, no run).
- The FFT proof covers buffer ownership, not transform data.
- Mutant M33 (reset value of a correlator array's product flag) is waived as invisible at the correlator outputs.
  This was argued by reading the RTL; the eqy run reported it equivalent but also passed a check it should not
  have, so it is not counted as a proof. No SymbiYosys miter of the correlator from reset has been built. The
  difference lasts until the first correlation, so its induction would need invariants over the whole
  correlator.
- Mutants M80 and M83 (candidate control) are proved equivalent by a SymbiYosys miter under assumptions on the
  unit's inputs. Results are assumed at least 8 cycles apart, which `mgo_finetime_chk` asserts in every
  simulation (`a_result_rate`) but no proof covers. The configuration
  rule CONFIRM_PERIODS ≥ 3 is assumed in every cycle, while the unit's confirmation count is zero from reset
  until the first start. That no candidate comes in that time was read in the sequencer, not proved.
- A block of the packet DC estimate with fewer than 8 loud samples is used, so short bursts between packets can
  bias the estimate (up to 79.7 LSB in the detector run `detect_loud_re`, reported there, not checked).
- The egress tone FIFO's two-port macros may stay enabled after the sequencer returns to LISTEN while the last
  packet's tones drain, so their listen check applies only while the egress is idle and no tone arrives. Their
  write-address pins miss fast-corner hold by 0.14 ns before the flow's repair (OpenSTA on the unit netlist);
  no egress layout has confirmed the repair.
- The SRAM macro models do not model setup, hold or pulse widths. `sg13g2_lgcp_1` has no scan-enable pin, so the
  gate drives GATE = en | test_en.
