# Haramosh-OFDMRX

Haramosh-OFDMRX is a four-antenna OFDM burst receiver baseband in
synthesizable SystemVerilog. It sits between the ADC sample streams and an
FEC decoder, acquires the carrier offset over half the signal bandwidth from
an inverse-repeat training block, estimates the channel, combines the
antennas by maximal ratio and emits 6-bit LLRs for BPSK to 256-QAM. Everything
runs on one 96 MHz clock, and the reference technology is IHP SG13G2.

```
 antenna AXI-S --> hm_ingress --samples--+--> hm_detect --candidate--> hm_ctrl (APB4, irq,
   (x4)             |  DC, AGC, join     |                              configuration slots,
                    v                    +--> hm_acq --result--> hm_fine   burst sequencer)
                 agc_gain                      | capture ring,       |
                                               | hypothesis engine   | frequency word
                                               | input ring          v
        hm_fft frame scheduler --requests--> input ring --beats--> hm_nco --> hm_fft (R2^2 SDF)
                                                                                  | bins
                           hm_chest <--------------------------------------------+
                              | channel, noise                                    |
                              v                                                   v
                  hm_track <--pilots-- hm_eq (MRC, MMSE, symbol buffer) <---------+
                              --corrections-->  | records
                                                v
                                             hm_demap --> LLR AXI-S --> decoder
```

## Features

| feature | state |
|---|---|
| Two builds from one source: large (4 antennas, N up to 2048) and small (2 antennas, N up to 512) | in RTL |
| AXI4-Stream antenna inputs with skid buffers, DC removal, clip and stall handling, AGC code with a step limit | in RTL |
| Delay-correlator detection with plateau logic and false-alarm abort | in RTL |
| Acquisition over half the bandwidth on a 0.5-subcarrier grid, joint timing | in RTL |
| Maximum-likelihood fine offset with CORDIC and energy-weighted combining | in RTL |
| Phase-continuous 32-bit derotator, frequency updates landing on the data symbol they name | in RTL |
| Frame scheduler with prefix removal at the read and a one-sample window shift for sampling-clock drift, radix-2^2 SDF FFT with block floating point | in RTL |
| Channel estimate with CES rotation removal, smoothing and per-antenna noise variance | in RTL |
| Maximal-ratio combining, Newton reciprocal, common-phase and sampling-offset ramp correction | in RTL |
| Residual-offset loop over M = 2 to 8 symbols, limited pilot-pair estimate as branch check, pilot phase slope with line-fit tracking | in RTL |
| Max-log Gray LLRs, BPSK to 256-QAM, record output with tuser header | in RTL |
| APB4 registers, validated atomic commit, four configuration slots, per-antenna power and clip counters, interrupt | in RTL |
| Replay store (hm_replay): fit, live-pass writer, replay reader, timeout | in RTL as a unit, not yet in hm_top |
| Block processing: replay frames in the scheduler and the hm_top wiring of hm_replay | not built |

## Using it

The top level is `hm_top` in `rtl/top/hm_top.sv`. The file lists
`rtl/hm_large.f` and `rtl/hm_small.f` select the build. The ports, the
register map and the record format are in `doc/interface.rst`, and the
algorithms and fixed-point formats are in `doc/spec/`. Software uses the
register header `sw/include/hm_regs.h`.

| command | what it does |
|---|---|
| `make deps` | installs the pinned Python packages (cocotb 2.1.0, cocotbext-axi 0.1.28, cocotbext-apb 1.1.0, NumPy, pytest) |
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make elab` | Yosys reads both builds and fails on a latch, a loop or a driver fault |
| `make test` | unit and top-level cocotb tests on Verilator |
| `make test-full` | target measurements at their full burst counts (several hours) |
| `make mutants` | runs the deliberate test bugs of `dv/mutants/mutants.csv` |
| `make synth`, `make pnr` | synthesis and layout in the OpenROAD flow, outside CI |

The test command that CI runs is `bash .ci/run`, which installs what it
needs and then runs `make lint`, `make elab`, `make test` and `make mutants`.
On a clean clone with 8 cores it took 22 minutes. `make test` took 13
minutes: 172 tests passed, 25 full-count tests were skipped because they
run in `make test-full`, and the 14 expected failures listed under Known
issues failed as expected. All 34 mutant rows passed: 30 killed, M10 and M31
proved equivalent by eqy, and M01 and M09 waived with their reasons in
`dv/mutants/mutants.csv`.

## Measured results

Every figure below comes from a test on fixed seeds, run by the make target
named beside it. The test plan (`doc/testplan.rst`) has the per-test detail.

| target | requirement | measured | make target |
|---|---|---|---|
| 1. acquisition, missing lock | at most 1% of 200 bursts (N = 512, 10 dB AWGN, offsets over the full range) | 0 of 200 | `make test-full` |
| 1. acquisition, timing | within two samples in 99% | 200 of 200, every error 0 | `make test-full` |
| 1. acquisition, fast run | same conditions, 24 bursts | 0 missing, 24 of 24 within two samples | `make test` |
| 2. fine offset at 20 dB | MSE within 2 dB of the Cramer-Rao bound | +0.04 dB (95% interval 0.49 dB, 600 bursts) | `make test-full` |
| 2. fine offset, fast run | same, 24 bursts | +0.54 dB (95% interval 2.46 dB) | `make test` |
| 3. tracking EVM, N = 512 | within 0.5 dB of the float64 model (2% residual, -30 dB phase noise, four-tap channel, 64-QAM, 60 symbols, successive mode) | -0.03 dB (RTL -26.24 dB, float64 -26.21 dB) | `make test` |
| 3. tracking EVM, N = 128 and 2048 | same | -0.05 dB and +0.10 dB | `make test-full` |
| 3. tracking EVM, block mode | same | not measured, block processing is not wired | none |
| 4. reconfiguration, 300 bursts | no mixed set, no symbol lost or duplicated | 896 records, none lost or duplicated, no mixed set | `make test-full` |
| 4. reconfiguration, latency | last LLR within 2(N + CP)R + 600 clocks | missed by one symbol of 896: 1,737 clocks against 1,712 (N = 128, CP = 11, first data symbol) | `make test-full` |
| 4. reconfiguration, fast run | same, 8 bursts | 21 records, none lost, worst latency 1,119 against 1,776 | `make test` |
| acquisition deadline, N = 512, CP = 64, full load | 2N + 20 CP + 470 = 2,774 clocks | 1,926 clocks | `make test` |
| worst data latency, same burst | 2T + 600 = 5,208 clocks | 4,531 clocks | `make test` |
| steady-state latency | 2T + 600 = 5,208 clocks (plan: 5N + 130 = 2,690) | 2,682 clocks on the last symbol | `make test` |

The full-count runs of targets 1 and 2 were made before this release folded
the acquisition twiddle tables, which the acquisition unit tests show to be
bit-exact, and were not repeated. The 16-geometry FFT-size sweep ran before
the offset loop was in the design, and four of its geometries were run again
after it.

Design-review cases measured at the top level:

| case | requirement | measured | make target |
|---|---|---|---|
| R1, full load, N = 2048, CP = 128, W = 16, S = 30 | every data symbol within 18,008 clocks | worst 17,255 clocks (first data symbol) | `make test-full` |
| R2, 2048 to 128 at the stated minimum gap | latency bound held | all eight symbols miss, the first by 261 clocks (known issue) | `make test` |
| R2, shorter gap | records correct, only later | 24 records correct and once, worst 6,048 clocks | `make test` |
| R3, preemption after a symbol boundary at N = 2048 | new CES1 by its deadline, abort record names the last valid symbol | CES1 at 6,710 clocks against 7,126, abort names symbol 1 | `make test` |
| R8, combined SNR at 2% residual, N = 128, 30 dB | within 0.5 dB of ideal MRC | +0.32 dB | `make test` |
| R9, M = 2, 60 symbols | one update every M symbols | 30 updates for 30 periods, each at d + 3, settled as the float64 model | `make test` |
| R10, two pilot pairs at the minimum span, 25 dB | band-edge ramp loss within 0.2 dB | 0.65 dB (known issue) | `make test` |
| S3, N = 128, 1,023 symbols at 320 ppm | window follows the drift | 44 shifts, window within one sample, records bit-exact | `make test` |
| S3, N = 2048, CP = 128, 1,023 symbols at 20 ppm | window follows the drift | 44 shifts, window within 0.98 sample, records bit-exact | `make test-full` |
| S5, block traffic at N = 128 with a commit to N = 256 | the new set activates within the Control section's bound | 7,544 clocks against 16,704, no burst stored because replay is not wired | `make test` |
| every FFT size, both builds, CP = N/16 and N/4 | records bit-exact with the model | 16 geometries bit-exact | `make test-full` |

Synthesis in IHP SG13G2 at 96 MHz (10.416 ns), one unit at a time, after
rebuffering and before layout, from `make -C syn synth-units`. Hold slack is
before hold repair, which the layout flow does.

| unit | cells | area (mm2, with macros) | worst setup slack, slow corner | worst hold slack, fast corner |
|---|---|---|---|---|
| hm_acq | 1,625,619 | 26.07 | timing run not finished | timing run not finished |
| hm_chest | 252,228 | 8.97 | +0.68 ns | -0.57 ns |
| hm_eq | 216,697 | 5.32 | +1.12 ns | -0.44 ns |
| hm_track | 172,714 | 1.96 | +1.00 ns | +0.06 ns |
| hm_fft | 144,440 | 3.98 | +0.11 ns | -0.31 ns |
| hm_fine | 99,489 | 1.32 | +1.90 ns | +0.06 ns |
| hm_detect | 88,800 | 3.41 | +1.27 ns | -0.57 ns |
| hm_demap | 40,192 | 0.47 | +2.67 ns | +0.06 ns |
| hm_ingress | 39,419 | 0.80 | -1.20 ns (input `active_slot_i` to the AGC gain) | +0.06 ns |
| hm_ctrl | 37,312 | 0.51 | +0.41 ns | +0.06 ns |
| hm_nco | 17,900 | 0.24 | +1.20 ns | +0.06 ns |
| hm_replay (not in hm_top) | not recorded | 5.09 | +1.83 ns | -0.50 ns |

The whole design (`make synth`) did not finish: the second run passed
Yosys's optimization loop and was still mapping modules when the work
stopped, so there is no whole-design figure.

Unit-level figures, all from `make test`:

| figure | measured |
|---|---|
| detector coarse start inside the hypothesis window, N = 512, 10 dB, W = 8 to 16 | 1,000 of 1,000 bursts |
| fine offset MSE against the bound, N = 256, 4 antennas, 20 dB, 300 trials | 0.03 dB below the bound |
| FFT against NumPy, lowest SQNR (Gaussian input, N = 2048) | 58.8 dB, bound 55 dB |
| symbol-buffer credits at N = 2048, CP = 128, full load | one frame every 6,049 clocks, symbol period 8,704 |
| noise variance with a 0.157 rad rotation between CES1 and CES2 | every antenna within 0.25 dB |

## Known issues

Features not yet built:

- Block processing at the top level. hm_replay is built and tested as a
  unit (store, fit, writer, reader, timeout), and hm_ctrl takes a store
  fit at admission, but hm_top does not instantiate hm_replay and the frame
  scheduler issues no replay frames. hm_ctrl's free-store input is tied to
  0, so every block-mode burst runs in successive mode with the fallback
  flag. The top-level replay tests (exact fill, one over, R4, R5, live
  burst and preemption during a replay, the replay timeout and target 3 in
  block mode) fail for that reason and are marked as expected failures.
- Coverage, formal proofs and layout sign-off are not run.

Missed targets and failing tests (each marked as an expected failure):

- Target 4 latency: one first data symbol of 896 (N = 128, CP = 11, full
  load) leaves 25 clocks over the bound in the 300-burst run. The cause is
  not found. The first-symbol backlog budget of the Latency section may not
  cover the fixed wait for the channel estimate at N = 128.
- R2: after a 2048-point burst, a 128-point burst at the stated minimum gap
  misses the latency bound on every symbol, the first by 261 clocks. Its
  records are correct.
- R10: with two pilot pairs at the minimum span and 25 dB, the tracked
  slope costs 0.65 dB of band-edge EVM against the 0.2 dB of the review.
  The float64 model of the same slope filter loses as much, so the slope
  filter itself must change. Two attempts did not reach 0.2 dB while still
  following 20 ppm of drift.
- After a mid-burst antenna drop, the last record of the burst carries
  antenna drop 0 (test_antenna_drop).
- Timing: the whole design (`make synth`) did not finish synthesis, and
  hm_acq's timing run did not finish. In unit synthesis hm_ingress misses
  96 MHz by 1.20 ns on an input path (`active_slot_i` to the AGC gain),
  which depends on the input delay that the unit's constraints assume.

Open faults and weaknesses:

- hm_acq is 1.6 million cells and 26 mm2 in unit synthesis, because its
  eight-channel hypothesis engine holds about 300 multipliers. Synthesis of
  the whole design takes over two hours.
- hm_track_cordic and hm_track_recip are time-shared copies of the
  arithmetic of hm_cordic and hm_recip, so a change to either must be made
  in both.
- A frame past a preemption cut that the input ring has already started is
  read in full, so the new burst's CES1 can wait up to N n_act clocks at
  some cut phases.
- A burst overlapped by a new burst in its last symbols is delivered uncut
  when its last record leaves before the new burst locks, so its last
  records can hold samples of the new training block. The interface
  document states this.
- At most eight bursts can be open (admitted and not yet closed). A lock
  beyond that is dropped as a missing lock, which happens only while the
  LLR output is held off for several bursts. If hm_eq ever failed to close
  a burst, the count would stay up until `rst_n`.
- hm_fine flags a residual beyond half a subcarrier as in range when it
  folds back, so such a missing lock is not detected.
- Some bursts miss lock in the four-tap channel at 30 dB with the default
  lock threshold. The Acquisition section gives a lower threshold for a
  dispersive channel, which was not measured over a population of bursts.
  The tracking tests leave such bursts out.
- During a stall timeout at full load the healthy antennas' samples queue
  in their lanes until the stalled antenna rejoins, which adds up to 64 R
  clocks of latency. A second antenna stalling before the rejoin holds off
  the healthy sources.
- The slow DC loop (time constant 65,536 samples) takes milliseconds to
  follow a DC step, and a large DC offset after reset can raise false
  alarms until it settles.
- The detector memories are 2,048-deep two-port arrays, deeper than the
  largest two-port SRAM macro, so synthesis banks them.
- The common-phase phasor works at the pilot centre, while hm_eq pivots
  the sampling-offset ramp at DC, so a pilot map centred off DC leaves a
  small phase error. The Pilot tracker section asks for pilots placed
  symmetrically about DC.
- The four-tap channel of the testbench uses path gains of 0, -5, -9 and
  -12 dB, because the gains of the reference letter's Section IV are
  illegible in the available copy.
