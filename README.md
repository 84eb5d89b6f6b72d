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
  quiet input, so that each packet's DC estimate is taken from noise before the packet.
- Ingress that removes the packet's DC estimate, held through the packet and scaled by the accepted gain steps,
  with windowed power, saturation count, AGC gain steps within a span after the trigger, and a gain restore after
  each packet and before a soft reset.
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
  cycle with a table phasor, saturated once after the phase correction.
- Egress with credit-based issue and a closing record of six beats (end or abort, with cause, measurements and the
  start of the first data window) for every detection. Packets are numbered, so an abort cancels only its own
  packet's work, and a trigger is taken while an older packet only waits for its header result.
- A read-only ID register with the block identifier and its version.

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
| Same, full sweep: 0 to 30 dB, AWGN and both profiles up to CP/4, every N and CP from 8 to N/4, ±36.6 kHz with ±40 ppm, DC offset, 24 packets per point | within 0.5 dB | RTL of `db723e9`, before the packet DC estimate: 960 of 1,266 loss points pass; worst 4.12 dB (AWGN, DC), 14.3 and 15.8 dB (CP/4 spread). Not rerun in full on the current RTL | `make perf` |
| Same, DC points of the sweep (DC 400 − 240j, every N, CP and SNR, ±36.6 kHz), packet DC estimate | within 0.5 dB | RTL of `189852a`: 131 of 132 pass, worst 0.01 dB against the model and 0.02 dB against ideal DC removal; `dc_512_30db_+36600` 1.65 dB (see known issues) | `make perf` (its DC points, `dv/perf.py --only dc_`) |
| Same, DC of 1,600 − 960j moved onto a data tone by the carrier, 30 dB, N = 256 and 1,024 | within 0.5 dB | −0.001 and 0.001 dB; 0.007 dB against ideal DC removal | `make test-top`, `dc_tone_256`, `dc_tone_1024` |
| Detection at 3 dB SNR, AWGN, window judged by the record's window start, D + TIMING_ADVANCE one sample inside the CP | at least 99% | 200 of 200 (`detect_3db`); sweep at CP = N/8 and N/4, 1,024 packets per size and CP: 99.12% (lower bound 98.47%) at N = 128, CP = 16, 99.80% (99.55%) at N = 256, 100% (99.85%) at N = 512; measured on the RTL before the packet DC estimate; N = 128, CP = 32 and N = 1,024 not rerun | `make test-top`, `make perf` (its detection points, `dv/perf.py --only detect_`) |
| False alarms on noise, four receivers, levels across the QUANT_SHIFT octave | at most 1 per 10^6 samples | 0 in 14,336,000 (RTL of `db723e9`) | `make perf` |
| Last input sample of a 1,024-point data symbol to its last tone, 128 pilots | at most 8,000 cycles | 6,542 | `make test-top`, `latency_1024` |
| Flop bits enabled in listen, quad, 10^6 noise samples per receiver, flop counts from the netlist | at most 5%, no SRAM enabled | 1.747%, no SRAM enabled | `make test-listen_power` |
| Equalized tones beyond the output range, saturated after the phase correction | as the model | every railed part at the model's rail, in-range parts within 0.05 dB | `make test-top`, `eq_saturation` |
| RMS fine-frequency error at 10 dB, AWGN, 200 packets per N, as a multiple of the variance bound 1/(4π²N³ρ) | at most 2 | 1.10, 1.19, 0.91, 1.14 at N = 128 to 1,024 | `make test-top`, `fine_freq_128` to `fine_freq_1024` |
| Coarse frequency error at ±36.6 kHz, L = 128 | | 34 Hz worst | `make test-top`, `coarse_edge` |
| FFT cycles per transform, N = 128, 256, 512, 1,024 | 5,120 butterflies plus drains at 1,024 | 505, 1,089, 2,377, 5,201 | `make test-fft` |
| FFT output against NumPy after the exponent | within the stated bound | 0.55 of the bound worst | `make test-fft` |
| Slope phase error at the band edge, N = 1,024, 128 pilots, 10 dB | | 0.042 rad (neighbour differences: 0.43 rad) | `make test-pilot`, `pilot_accuracy` |
| Abort cause to listen | 64 cycles | 9 cycles worst, proved | `make formal` |
| Mutants killed by their named test, three draws, at least four rows per unit of the receiver | all, at most two waived | 66 of 67 killed, 1 waived (M33) | `make mutants` |
| Setup slack at 12.5 ns, slow corner, before layout, quad, RTL of `189852a` | no negative slack, 1.9 ns per unit | 1.86 ns worst unit (fine timing, below the unit margin), 1.06 ns at the ports | `make synth` |
| Line and branch coverage per unit of `rtl/`, checkers left out, RTL before the packet DC estimate | at least 90% each | lines 96.3 to 100%; branches 96.2 to 100%, detector 89.3% | `make coverage` |
| Functional bins at the top level | every bin hit or listed | 48 of 54 hit, 6 listed in the verification plan | `make coverage` |

`make formal` proves at N = 128, with abc pdr and no depth limit, that no FFT buffer is written while a reader owns
it and that every abort returns to listen within the bound. The egress property (nothing lost, duplicated or
reordered, tones behind older records, one record per packet) is proved for every depth by induction at the shipped
32-entry tone FIFO, with the induction step split into five tasks, and `make formal-faults` shows that the proof
fails on three deliberate test bugs. Every formal property also runs as a concurrent assertion in `make test`.

Cells, flops and worst setup slack per unit from `make synth` on the quad (RTL of `189852a`, slow corner,
12.5 ns, before layout, no wire load beyond the Liberty default), and cells from the layout flow's own synthesis
(`make pnr PNR_STAGE=synth`, RTL of `8bd7680`, buffers in brackets; the flow removes most of them in placement):

| Unit | Cells | Flops | Macros | Worst setup slack (ns) | Flow synthesis cells |
|---|---|---|---|---|---|
| `u_cfg` | 13,620 | 3,345 | 1 | 4.74 | 12,341 (1,445) |
| `u_seq` | 6,529 | 988 | 0 | 3.80 | 6,680 (840) |
| `u_ingress` | 10,494 | 423 | 0 | 2.90 | 9,467 (1,336) |
| `u_detect` | 20,554 | 2,824 | 0 | 4.03 | 28,341 (8,518) |
| `u_derot` | 15,177 | 1,105 | 0 | 6.04 | 19,127 (2,696) |
| `u_finetime` | 130,066 | 7,338 | 1 | 1.86 | 147,715 (78,225) |
| `u_fft` | 17,808 | 1,257 | 4 | 2.97 | 27,405 (7,727) |
| `u_chanest` | 11,777 | 1,203 | 0 | 4.81 | 15,888 (2,186) |
| `u_store` | 3 | 0 | 1 | 10.27 | |
| `u_pilot` | 16,514 | 1,036 | 0 | 4.33 | 20,774 (3,013) |
| `u_eq` | 38,298 | 1,980 | 0 | 3.38 | 72,173 (37,906) |
| `u_egress` | 12,534 | 3,201 | 0 | 5.31 | 10,115 (1,435) |
| One receiver | 293,439 | 24,702 | 7 | 1.86 | |
| Quad | 1,173,807 | 98,810 | 28 | 1.06 (ports) | |

Layout with `make pnr` (stock OpenROAD flow, IHP SG13G2, 12.5 ns, setup at the slow corner, hold at the fast
corner with a 0.2 ns margin, unit by unit from one config and SDC, RTL of `8bd7680`). The synthesis document,
section Layout, lists the units not laid out and why:

| Unit | Stage reached | Cells | Utilization | Setup (ns) | Hold (ns) | DRC, antenna |
|---|---|---|---|---|---|---|
| `mgo_seq` | Routed, finished | 7,323 | 43.2% | 3.22 | 0.18 (below the margin) | 0, 0 |
| `mgo_eq` | Global route | 40,430 | 22.2% | 1.42 | 0.21 | not routed |
| `mgo_fft` with its four macros | Clock tree | 23,869 | 38.4% | 1.73 | 0.20 | not routed |

## Known issues

Each line is a failing test, an unmet or unmeasured target, or a weakness found by a probe or by reasoning.

- Top-level runs in `dv/known_fail.txt` fail, each with its reason there: `perf_loss_256_cp64_cp4_30db`,
  `perf_loss_128_cp32_cp8_0db`, `acq_cp4_1024_0db`, `acq_cp4_1024_20db`, `acq_cp4_256_30db`,
  `acq_overrun_128_0db` and `acq_false_crossing_128` (fine timing on dispersive channels and the false
  short-preamble crossing, below) and `multipath_cp4_0db` (its first data window fails the check against the
  channel taps).
- Fine timing takes the LTS peak from one correlation result, which carries one path. On an exponential profile
  with an RMS spread of 16 samples or more the strongest path holds too little of the channel energy, so the model
  and the block both miss packets (202 sweep points in the last full `make perf`), and at N = 1,024, CP = 256
  nearly every packet is lost. At 0 dB on that profile at N = 128 the later short-preamble peaks fall outside the
  ±2-sample period slack, an LTS result is kept inside the short preamble, and the detection closes with OVERRUN.
- At 3 dB a false short-preamble crossing on the period after the preamble can move the LTS eligibility window,
  and the first data window then lands one symbol late on LTS2 (`acq_false_crossing_128`).
- Fine timing is 130,066 cells in `make synth` against its budget of 40,000, about 69,000 of them buffers of the
  mapping's wire-load class, and 147,715 in the layout flow's synthesis. Its worst setup slack, 1.86 ns, is below
  the 1.9 ns unit margin.
- One receiver is 293,439 cells against an aim of 150,000. The flow's synthesis is larger for most units because
  abc adds buffers (equalizer 72,173 cells).
- Layout (`make pnr`, unit by unit): only the sequencer has run the whole flow. It is routed with no DRC or antenna
  violation and 3.22 ns setup slack, but its hold slack at the fast corner is 0.18 ns against the 0.2 ns margin, so
  `make pnr` fails on it. The equalizer reached global route (1.42 ns setup, 0.21 ns hold) and the FFT reached clock
  tree synthesis (1.73 ns, 0.20 ns). The receiver's CTS run and the other units, fine timing among them, were not
  run for lack of machine time, so paths between units are not timed after placement. The flow's memory limit is
  8,192 bits because it counts constant tables as memories (the FFT twiddle table is 512 × 16); every writable
  array above 4,096 bits is a macro.
- Gate-level check: see the verification plan, section Gate-level check, for the last `make gls` result. The
  egress tone FIFO, the flop RAMs behind the RAM wrapper and the fine-frequency unit's old raw sample have no
  reset, because each is written before it is read. The reset now reaches about 22,500 flops per receiver, and
  the synthesis figures above predate it.
- `make perf` was not rerun in full on the current RTL. Its figures above are from `db723e9`; since then only its
  DC and detection points were run.
- Sweep point `dc_512_30db_+36600` is 1.65 dB below the model (3.58 dB below ideal DC removal). Right after enable
  the detector can trigger on its own DC blocker settling from zero towards a 400 LSB offset, and packets 400
  samples apart then never leave a trusted DC block, so each packet falls back to the blocker's estimate, which
  holds its preamble. The model follows that fallback only approximately.
- A packet within 512 + L + W + K + 1 samples of reset or enable (twice the block with a DC of 8·2^QUANT_SHIFT or
  more) may get the detector blocker's estimate, about 90 LSB of preamble at 2,000 LSB rms.
- With AGC_CFG.DC_GAIN set, the held DC follows the requested gain step. A front end whose real step differs by
  δ dB leaves |c|·|10^(δ/20) − 1| of DC (1.0 dB of loss at 466 LSB, 30 dB, δ = 0.5 dB), and a DC that enters
  partly before and partly after the gain stage cannot be followed.
- At 30 dB the detector can trigger again 100 to 150 samples after loud data ends, from the residue in its DC
  blocker (4 to 7 detections without a packet per 24 packets in the sweep's 30 dB runs). Each ends in
  NOT_CONFIRMED.
- The window-placement rule counts whole samples, so HISTORY_DEPTH + TIMING_ADVANCE must stay one sample inside
  the CP. In the sweep's 256-packet detection runs at 3 dB, `detect_128_cp16_1` places 249 and `detect_256_cp32_0`
  253, while their sizes reach 99% in total.
- The interface specification gives no minimum output rate. At N = 512, CP = 8 a sink ready about a third of the
  time makes a window find no free FFT buffer (OVERRUN).
- `make coverage`: the detector's branch coverage is 89.3% (100 of 112), below 90%. Arms that end in a `return`
  inside a function are not counted by Verilator 5.052. Six functional bins are empty and listed in the
  verification plan (PREEMPTED and OVERRUN in ACQUIRE, and HEADER_ERROR, BAD_LENGTH and HOST_ABORT while a packet
  waits). The figures are from the RTL before the packet DC estimate.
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
- The reference model leaves out the 12-bit reduction, preemption candidates and the capture-start rule of the FFT.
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
- The SRAM macro models do not model setup, hold or pulse widths. `sg13g2_lgcp_1` has no scan-enable pin, so the
  gate drives GATE = en | test_en.
