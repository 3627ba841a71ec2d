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
| AXI4-Stream antenna inputs with skid buffers, DC removal, AGC code with a step limit, and a join that never waits for a late antenna (zeros substituted, the antenna dropped from combining for the rest of its burst while the frame lanes stay fixed, the healthy sources never held off) | in RTL |
| Delay-correlator detection with plateau logic and false-alarm abort, a coarse start from the peak of the maximum-likelihood timing metric \|P\| - rho E/2 (CORDIC magnitude), and a candidate that waits for the apex of the correlation by the coherence of the entering pairs and a hold of max(16, N/16) vectors | in RTL |
| Acquisition over half the bandwidth on a 0.5-subcarrier grid, joint timing | in RTL |
| Maximum-likelihood fine offset with CORDIC and energy-weighted combining | in RTL |
| Check of the fine estimate by the coherence of adjacent channel-estimate bins, which cuts a burst whose offset folded by a subcarrier | in RTL |
| Phase-continuous 32-bit derotator, frequency updates landing on the data symbol they name | in RTL |
| Frame scheduler with prefix removal at the read and a one-sample window shift for sampling-clock drift, radix-2^2 SDF FFT with block floating point, a frame beyond a preemption cut stopped at the input ring and dropped in the transform, or cancelled at the transform output when the ring can no longer stop it | in RTL |
| Channel estimate with CES rotation removal, smoothing and per-antenna noise variance | in RTL |
| Maximal-ratio combining, Newton reciprocal, common-phase and sampling-offset ramp correction | in RTL |
| Residual-offset loop over M = 2 to 8 symbols, limited pilot-pair estimate as branch check, pilot phase slope with line-fit tracking, applied while it stands out from the noise | in RTL |
| Max-log Gray LLRs, BPSK to 256-QAM, record output with tuser header | in RTL |
| APB4 registers, validated atomic commit, four configuration slots, per-antenna power and clip counters, last-closed-burst registers, replay store status, interrupt | in RTL |
| Lock guard in the burst sequencer, on the detector peak metric of the candidates, so that the candidates of a burst's own CES and data symbols do not cut it or open a burst that was never sent | in RTL |
| Block processing: replay store with fit at admission, replay frames in free FFT slots with their own credit limit so live frames never wait for them, replay timeout | in RTL |

## Using it

The top level is `hm_top` in `rtl/top/hm_top.sv`. The file lists
`rtl/hm_large.f` and `rtl/hm_small.f` select the build, and
`rtl/hm_reduced.f` gives a smaller size of the units for layout only. The ports, the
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
| `make coverage` | line, branch and cover-point coverage of the RTL from the tests (collects with `make test HM_COVERAGE=1` first when the data is missing or stale) |
| `make formal` | SymbiYosys proofs of `dv/formal/` (`doc/formal.rst`) |
| `make mutants` | runs the deliberate test bugs of `dv/mutants/mutants.csv` |
| `make synth`, `make pnr` | synthesis and layout in the OpenROAD flow, outside CI (`syn/README.rst`) |

The test command that CI runs is `bash .ci/run`, which installs what it
needs (apt packages too) and then runs `make lint`, `make elab`, `make test`
with `HM_COVERAGE=1`, `make coverage` (report only, from the data of that
`make test`), `make formal` and `make mutants`.

A clean-clone run of `bash .ci/run` at dba61d5 (later commits change only
documents), with `JOBS=5` on six cores of an 8-core machine that another
CI run and a test run shared, passed in 27 minutes 20 seconds: lint 15 s,
elab 26 s, `make test` with coverage 21 minutes 34 seconds (336 passed, 35
skipped, 1 expected failure), `make coverage` 5 s (lines 98.1% and
branches 96.9% for the design, the lowest unit at 92.6% of branches, 124
of 125 cover points hit and the other one listed with its reason), `make
formal` 1 minute 3 seconds (all eight proofs passed) and `make mutants` 3
minutes 50 seconds (44 rows: 40 killed, M10 and M31 proved equivalent by
eqy, M01 and M09 waived with their reasons in `dv/mutants/mutants.csv`).
The line of M09 in hm_chest_smooth is gone after the ramp-free smoothing,
and the runner reports it so.

On two cores the whole CI run of the same code passed in 59 minutes 49
seconds (`JOBS=2 taskset -c 0,1 bash .ci/run` at dba61d5, `make test` 48
minutes 49 seconds, while the other six cores ran the run above and a
test run), inside the 120-minute limit.

## Measured results

Every figure below comes from a test on fixed seeds, run by the make target
named beside it. The test plan (`doc/testplan.rst`) has the per-test detail.

No figure bounds the LLR output against an ideal receiver; its accuracy is
given by the fixed-point bounds of the units and by target 3.

| target | requirement | measured | make target |
|---|---|---|---|
| 1. acquisition, missing lock | at most 1% of 200 bursts (N = 512, 10 dB AWGN, offsets over the full range) | 0 of 200 (measured again at fc84c59) | `make test-full` |
| 1. acquisition, timing | within two samples in 99% | 200 of 200, model coarse starts 0 on 190 bursts, +1 on 9 and -1 on 1, all inside the window, the first ten front-end results equal to the model (measured again at fc84c59) | `make test-full` |
| 1. acquisition, fast run | same conditions, 12 bursts | passes (0 missing, every burst within two samples); 24 bursts on the previous release | `make test` |
| 2. fine offset at 20 dB | MSE within 2 dB of the Cramer-Rao bound | +0.04 dB (MSE 7.491e-07 against 7.421e-07, 95% interval 0.49 dB, 600 bursts, all locked, the first ten front-end results equal to the model), again at fc84c59 | `make test-full` |
| 2. fine offset, fast run | same, 24 bursts | +0.54 dB (95% interval 2.46 dB) | `make test` |
| 3. tracking EVM, N = 512 | within 0.5 dB of the float64 model (2% residual, -30 dB phase noise, four-tap channel, 64-QAM, 60 symbols, successive mode) | -0.02 dB (RTL -26.35 dB, float64 -26.32 dB) | `make test` |
| 3. tracking EVM, N = 512, two bursts | within 0.5 dB of the float64 model (2% residual, -30 dB phase noise, four-tap channel, 64-QAM, 60 symbols, successive mode) | -0.01 dB (RTL -27.69 dB, float64 -27.68 dB), 120 records bit-exact, at fc84c59 | `make test-full` |
| 3. tracking EVM, N = 128 and 2048 | same | -0.06 dB and +0.01 dB at fc84c59 (RTL -26.38 and -27.56 dB, float64 -26.33 and -27.57 dB, 60 and 120 records bit-exact; at N = 128 one of two bursts counts, because the model misses lock on the other) | `make test-full` |
| 3. tracking EVM, block mode, N = 128, two antennas | same, block mode | -0.01 dB (RTL -19.14 dB, float64 -19.14 dB) | `make test` |
| 3. tracking EVM, block mode, N = 128 two antennas and N = 256 one antenna, two bursts each | same | +0.01 dB and -0.14 dB at fc84c59 (RTL -24.26 and -13.80 dB, float64 -24.27 and -13.66 dB, 120 records bit-exact each) | `make test-full` |
| 4. reconfiguration, 300 bursts | no mixed set, no symbol lost or duplicated, records equal to the model of their set | at fc84c59, three parts of 100 bursts on seeds 41, 42 and 43: 292, 301 and 280 records, none lost or duplicated, no mixed set, 289, 296 and 273 data records equal to the model of their chunk and set with every SNR code exact. The part on seed 41 fails the test's bit-error check (known issue): burst 89 (N = 2048, CP = 323, two antennas, 256-QAM) has 4 bit errors against a limit of 3.25 from the 1 error of the model started from a fresh DC state, although its records equal the model run on its chunk | `make test-full` (`HM_FULL=1`) |
| 4. reconfiguration, latency | last LLR within 2(N + CP)R + 600 clocks | worst 1,009 against 1,744 (seed 41), 1,013 against 1,712 (seed 42) and 2,567 against 2,808 (seed 43) at fc84c59 | `make test-full` |
| 4. reconfiguration, fast run | same, 8 bursts | passes: 23 records, 22 data records equal to the model with the SNR code exact | `make test` |
| acquisition limit, N = 512, CP = 64, full load | A_max = 3N + 20 CP - K + 233 = 2,665 clocks (Latency section) | CES1 request 1,810 clocks after the last training sample | `make test` (test_full_load_latency) |
| acquisition at the smallest prefix, N = 128, CP = 8, widest band, full load | A_max of the test's band, 675 clocks (Latency section) | CES1 request 644 clocks after the last training sample; worst data symbol 1,626 against 2(N + CP)R + 600 = 1,688 | `make test` (test_smallest_prefix_latency_128) |
| smallest prefix at N = 128, 256, 512, 1024 and 2048, four antennas, full load | A_max of the test's band, every data symbol within 2(N + CP)R + 600 | CES1 at 644, 1,033, 1,870, 3,539 and 6,872 clocks against 675, 1,107, 1,979, 3,707 and 7,163; worst symbol 1,626, 2,672, 4,832, 9,126 and 17,714 against 1,688, 2,776, 4,952, 9,304 and 18,008 (at fc84c59) | `make test-full` |
| worst data latency, same burst | 2T + 600 = 5,208 clocks | 4,342 clocks | `make test` (test_full_load_latency) |
| latency of a symbol on time | 2T + 600 = 5,208 clocks (Latency section: 4N + K + P + J = 2,662) | 2,662 clocks on the last symbol | `make test` (test_full_load_latency) |

Targets 1 to 4 at full count, the smallest-prefix latency at every size and
the 30-burst raised-threshold latency were measured again at fc84c59, the
RTL of this release with both acquisition repairs, node by node with
`HM_FULL=1` on three run slots of a shared machine. The other nodes of
`make test-full` were not run on this release. The CES1 requests at the
smallest prefix come within 4 clocks of those of the release before, and
leave 31, 74, 109, 168 and 291 clocks
of the test's A_max. The full-count figures marked "(rerun)" were
measured on an earlier release's RTL and not repeated on this one.

Design-review cases measured at the top level:

| case | requirement | measured | make target |
|---|---|---|---|
| R1, full load, N = 2048, CP = 128, W = 16, S = 30 | every data symbol within 18,008 clocks | worst 17,100 clocks (first data symbol), 30 records bit-exact (rerun) | `make test-full` |
| R2, 2048 to 128 (CP = 32) and to 512 at the Latency section's minimum gap | latency bound held | worst 1,731 against 1,880 and 4,879 against 4,952 (previous release) | `make test-full` |
| R2, 2048 to 128 with CP = 8 at the minimum gap, after 16 and after one old symbol | latency bound held | both cases pass (they missed by up to 39 clocks before the shorter acquisition path) | `make test` |
| R2, shorter gaps (2,224, 1,032, 1,000 and 0 clocks) | records correct, only later | every record correct and once; with no gap the burst is not received, as the Latency section states | `make test` (1,032 and 0), `make test-full` (2,224 and 1,000) |
| R3, preemption after a symbol boundary at N = 2048 | new CES1 by its deadline, abort record names the last valid symbol | CES1 at 6,662 clocks against A_max = 7,172, abort names symbol 1, worst latency 17,495 against 18,008 | `make test` |
| R8, combined SNR at 2% residual, N = 128, 30 dB | within 0.5 dB of ideal MRC | +0.32 dB | `make test` |
| R9, M = 2, 60 symbols | one update every M symbols | 30 updates for 30 periods, each at d + 3, settled as the float64 model | `make test` |
| R10, two pilot pairs at the minimum span, 25 dB | band-edge ramp loss within 0.2 dB | +0.00 dB, the slope gate closed in all 40 frames (0.65 dB before the gate; bit-exact model over 37 seeds: mean 0.006 dB, worst 0.084 dB) | `make test` |
| S3, N = 128, 1,023 symbols at 320 ppm | window follows the drift | 44 shifts, window within one sample, records bit-exact | `make test-full` (255 symbols in `make test`) |
| S3, N = 2048, CP = 128, 1,023 symbols at 20 ppm | window follows the drift | 44 shifts, window within 0.98 sample, records bit-exact (two releases ago; reruns on the previous release and on this one were stopped at 108 of 1,023 records after about 35 minutes, no check failed, because the whole run needs about five hours) | `make test-full` |
| R4, store exactly full, then a commit to another geometry | every symbol leaves, then the set activates | commit waited 17,886 clocks and applied in the clock the replay ended, 14 records bit-exact | `make test` |
| R5, replay at one antenna and N = 128 under output backpressure | no record overtakes, none lost | 100 records bit-exact and in order, 102 replay frames, output held 8,982 clocks | `make test` |
| R5, no, random and bursty backpressure | same | every record bit-exact, output held 0, 9,615 and 22,761 clocks | `make test-full` |
| S5, block traffic at N = 128 with a commit to N = 256 | the new set activates within the Control section's bound, which counts three symbol periods for each live burst admitted during a replay | 23,654 clocks against 39,640, three bursts stored before the commit | `make test` (test_s5_commit_under_block_traffic) |
| live burst during a replay | live burst within its latency bound, replay completes | worst symbol 905 clocks against 3,160, replay complete | `make test-full` (test_live_ahead_of_replay_128 in `make test`) |
| replay timeout | abort at the programmed count with cause, counter and interrupt | abort in the expected clock, cause 5, CNT_REPLAY_TIMEOUTS 1, abort record after the last taken symbol | `make test` |
| every FFT size, both builds, CP = N/16 and N/4 | records bit-exact with the model | 16 of 16 geometries bit-exact (rerun) | `make test-full` |
| antenna drop at N = 128, CP = 8, four antennas, full load (late antenna, two late, rejoin, clip during a stall, a burst preempting a clipped one) | every data symbol within 2(N + CP)R + 600 = 1,688, records equal to the model, healthy sources never held off | worst 1,610 clocks, and 1,628 in the preemption case (was 1,896 and 2,141) | `make test` |
| clip drop at a symbol boundary, N = 2048, CP = 128, four antennas, full load | every data symbol within 18,008 | passes (was 20,898 before the fixed frame lanes) | `make test-full` |
| antenna late or clipping inside a data symbol whose frame was already requested (in its middle, in its last two vectors and just after it), N = 128, CP = 8, four antennas, full load, successive and block mode | the record of that symbol flagged and combined over the healthy antennas, every record equal to the model, no bit error at 35 dB | every case passes; before the combining set at the frame's last sample the record was unflagged (header SNR 81 against the model's 113) | `make test` (test_drop_symbol) |
| same at N = 2048, CP = 128 | same | every case passes | `make test-full` |
| preemption of a fallback burst and of a stored live pass, the cut at a frame's start and in its last two vectors (four antennas at R = 8, since block mode at R = 4 breaks REPLAY_SLOT) | frame beyond the cut stopped, every data symbol of the new burst within 2(N + CP)R + 600 | new CES1 read 30 clocks after the cut (was 379, and 507 behind a fallback burst) | `make test` (test_drop_symbol) |
| successive burst at N = 128, CP = 8, full load, a new burst's lock in the last vector of a data frame while the output holds both other live credits | every data symbol of the new burst within 1,688 | frame cancelled at the transform output, new CES1 read 46 clocks after the cut, worst 1,626 (199 clocks and 1,779 on the RTL before the cancel) | `make test` (test_drop_symbol) |
| same at N = 2048, CP = 128 | within 18,008 | CES1 read 62 clocks after the cut, worst 17,154 (2,062 and 19,154 before the cancel) | `make test-full` (test_drop_symbol) |
| second cut of a burst whose abort record has entered hm_eq's readout (unit test, four timings) | one abort record and one burst end | passes; two abort records and two burst ends before the closing entry | `make test` (hm_eq unit) |
| second cut keeping fewer symbols after the burst's abort record was due and another burst's record was issued (unit test, two cases) | one abort record naming the new last valid symbol, no hang | passes; the abort record never left before the fix | `make test` (hm_eq unit) |
| second cut of a burst cut by the burst timeout, N = 128: records waiting at a held output, abort record in hm_eq's readout, abort record gone | CNT_ABORTS, CNT_DROPPED_SYMBOLS and LB_RESULT describe the records that leave | all three pass; with the abort record in the readout the second cut is ignored and not counted (LB_RESULT 12 symbols and cause 4, CNT_ABORTS 1, CNT_DROPPED_SYMBOLS 8; before the fix 10 symbols, cause 1, 2 and 10) | `make test` (test_recut_stats) |
| preemption after a replay abort, with the abort record waiting and in the readout | records equal to the model, counters as the records | passes: CNT_ABORTS 2, CNT_DROPPED_SYMBOLS 2, CNT_REPLAY_TIMEOUTS 1, LB_RESULT cause 1; in the readout case the preemption is ignored and LB_RESULT keeps 2 symbols and cause 5 | `make test` (test_recut_stats) |
| replayed CES1 of a burst cut with no valid symbol | no bank taken, no channel-estimator error | reached 705 clocks after the cut: no bank, no error, CNT_CHEST_ERRORS 0, the other bursts equal to the model | `make test` (test_recut_stats) |
| REPLAY_TIMEOUT below (n_act + 2)N + 256 of the active set | acts as that floor, 0 stays off | at N = 128 with every antenna (floor 1,024 with four, 768 with two) and N = 512 with one antenna (floor 1,792), the floor and one below act as the floor, 1 is raised and 0 stays off, on both builds | `make test` (hm_ctrl unit, test_replay_timeout_limit) |
| output taking one beat in two, live burst during a replay, N = 128, CP = 8 | every live symbol within its bound (the output's refused beats subtracted), replay complete, records bit-exact | four antennas at R = 8: 42 records, worst 691 against 2,776; two antennas at R = 4: 74 records, worst 716 against 1,688 | `make test` (test_holdoff) |
| LLR output held off longer than the input ring covers, block mode | no silent overwrite: an overrun closes its burst with CAUSE 2 | live case: two bursts cut with CAUSE 2, CNT_OVERFLOWS 2, every earlier record exact; replay case: no overrun, every record equal to the uncut model | `make test` (test_holdoff) |
| cuts with no valid symbol back to back while CES frames are in flight, then a normal burst | no bank held, next burst exact | N = 512: 8 cuts, 6 with the cut burst's CES frames in flight, CNT_CHEST_ERRORS 0, next burst exact; N = 2048 the same | `make test`, `make test-full` (test_cut_storm) |
| every detector register at its reset value, N = 128, CP = 8, four antennas, full load | every data symbol within 1,688 | worst 1,616 | `make test` (test_plateau) |
| PLATEAU commit rule at N = 128 | a set past the limit rejected with reason 19, the limit accepted and on time | 22 at 0x4000 and 26 at 0x2000 rejected, 21 and 25 applied, bursts at both limits within the bound | `make test` (test_plateau) |
| preemption after a burst-timeout cut | the lock cuts the burst again to the symbols before the new start | abort names symbol 9, LB_RESULT 10 symbols and cause 1, every record equal to the model | `make test` (test_recut) |
| antenna late inside the window of the last data symbol after later window shifts, N = 128, 255 symbols | last record flagged and equal to the model | passes, the last frame moved 8 samples | `make test` (test_recut) |
| training block cut by a new burst, N = 512 (det_plateau 16 and 32) and N = 128, CP = 8, four antennas at R = 4 (det_plateau 16, and 21 with the cut 3 samples after the first half of the second copy or 24 samples before its end), and the same burst sent again behind its own training block | the outcomes of the Acquisition section, new burst received whole, every data symbol within 2(N + CP)R + 600 | records, last-burst registers and burst counters equal to the model's; at N = 128 worst 1,628 (det_plateau 16), 1,632 and 1,636 (det_plateau 21) against 1,688; c_training_cut reached by the repeated burst | `make test` (test_training_cut_by_new_burst) |
| three bursts back to back, and seven, with the LLR output held from the start, both builds | every admitted burst closes once with its records or an abort record, no assertion, a later burst received whole | passes | `make test` (test_open_burst) |
| smoothing across DC and at the band edges, N = 128, spans 3, 5 and 7, 64-QAM and 256-QAM, flat channel at 45 dB | no bit error, SNR code within 3 dB of the stimulus | no bit error, SNR codes 50.9 to 53.1 dB at 45 dB and 42.2 to 43.4 dB at 36 dB (both about 52 and 43 dB by the stimulus) | `make test` (test_signal) |
| combining above 60 dB, N = 128, 256-QAM, four antennas and one, noise-free and 64 dB | no bit error | no bit error | `make test` (test_signal) |
| occupied bands H = 4 and 8 with two pairs | rejected with NARROW_BAND, old set kept | rejected, old set's burst received whole | `make test` (test_signal) |
| narrowest legal band H = 32 with two and four pairs, 10 bursts two symbols apart | every burst admitted once and received whole | 10 of 10 each | `make test` (test_signal) |
| narrow bands at N = 2048 (H = 32, 36, 44) and N = 1024 (H = 32), four antennas, 35 dB, bursts one symbol apart | every burst admitted once with its start within two samples, received whole | 3 of 3 in every case, start error 0, records equal to the model (before the repair: every burst of H = 32 and 44 and one of H = 36 missed lock, coarse starts 342 to 1,382 vectors early) | `make test` (N = 2048, H = 32), `make test-full` (test_burst_onset) |
| bursts 0 to 64 vectors after the previous one: N = 512, H = 50, one antenna, small build; N = 2048, H = 200; N = 1024, CP = 183, R = 5, H = 123, W = 8, each burst on the vector after the last one | same | 3 of 3 in every case, start error 0, records equal to the model (before: one or two bursts of three missed lock) | `make test` (N = 512), `make test-full` (test_burst_onset) |
| widest band at N = 2048, W = 8, four antennas, 35 dB | same | 3 of 3, start error 0, records equal to the model (before the peak on the timing metric: 2 of 3 missed lock, coarse start 4 vectors early) | `make test-full` (test_burst_onset) |
| N = 2048, CP = 512, H = 53, W = 16, four antennas, 30 dB, bursts one symbol apart | same | 2 of 2, start error 0, records equal to the model (before: both missed lock, coarse start 17 vectors late) | `make test` (test_burst_onset) |
| N = 1024, CP = 183, R = 5, H = 123, W = 8, one antenna, 35 dB, each burst on the vector after the last one, two trains of 14 | same | 28 of 28, start error 0, records equal to the model (before: 2 of 28 missed lock, coarse starts 5 and 6 vectors early) | `make test-full` (test_burst_onset) |
| stalls on the rising side in the detector alone: H = 32 at N = 2048 and 512, bursts 0 to 64 and 0 to N vectors apart, 10 and 35 dB, and a CW tone before a burst | every coarse start within 7 vectors, no candidate from the tone, candidates equal to the model | passes (before: coarse starts 171 to 679 vectors early) | `make test`, `make test-full` (hm_detect unit, test_detect_candidate_window, test_detect_tone_then_burst) |
| H = 32 at det_threshold and ACQ_LOCK 0x2000, N = 128, CP = 16, pairs within three bins of the edges, 25 to 60 dB, 60-burst trains two symbol periods apart, both builds | every burst admitted once and received whole | the bursts whose own CES2 or data symbols locked on the release before the repair (cut with none valid or after 4 symbols, or opening a burst that was never sent) are received once and whole, no abort, no cut | `make test` (one burst per build and one after a closed burst), `make test-full` (eight trains) (test_own_symbols) |
| lock guard in the sequencer | a lock in an uncut record's own symbols with less than half of the record's detector metric refused as a missing lock, whatever its acquisition metric, also after the record has closed; a lock at half the record's detector metric whatever its acquisition metric, one before 5N/2, one in the last N vectors of the last symbol, one after a cut, and one 4N after a closed record's end admitted | passes on both builds | `make test` (hm_ctrl unit, test_weak_lock_guard) |
| own symbols in the four-tap channel: small build, N = 512, CP = 64, H = 32, two and four pilot pairs, two antennas, det_threshold 0x2000, ACQ_LOCK 0x2000 and 0x1000, 15 and 20 dB, 20-burst trains two symbol periods apart; one burst on the large build with four antennas | every genuine burst admitted once at its start and received whole, no burst opened inside its span | passes; before the guard on the detector metric every case failed (bursts preempted to 0 to 3 symbols, or an own lock admitted after the close) | `make test` (one burst), `make test-full` (eight trains and the large-build burst) (test_own_symbols) |
| 20 ppm either way, pilot map centred off DC (N = 512 and 2048) and pairs at the band edges (N = 512, S = 90 and N = 2048, S = 24), 35 dB | no bit error | no bit error; N = 512 off DC with S = 24 in `make test`, the other cases in `make test-full` (run once on the repair before it was merged) | `make test`, `make test-full` (test_signal) |
| antenna-mask changes at N = 128 and 512, committed in noise, inside a burst and while the detector is armed | first vector with the new antennas where the Activation rules put it | 6 of 6 changes on the computed vector, 24 records equal to the model | `make test` (test_mask_activation) |
| raised threshold, N = 128, CP = 8, four antennas, full load, 10 dB, det_threshold 0x8FFF with det_plateau 13 (the PLATEAU rule's limit) | every data symbol within 1,688 | 3 bursts: CES1 643 against 684, worst 1,616 (before the lane head register, not rerun); 30 bursts at fc84c59: all locked, CES1 644 to 664 against 675, worst 1,646, 240 records equal to the model, no bit error in 48,960 bits | `make test`, `make test-full` (test_raised_threshold_latency) |
| replay timeout reached beside a live burst, N = 128, CP = 8, two antennas | replay cut with cause, counter and interrupt, live burst exact | abort in the clock the rule gives, cause 5, CNT_REPLAY_TIMEOUTS 1, live burst exact with worst 653 against 1,688 (before the lane head register) | `make test` (test_replay_timeout_beside_live) |
| rst_n during a replay and during a preemption, then an access and a burst in the first cycle after reset | first-cycle transfers taken, next burst exact | both pass, LB_START as the model's, worst 1,522 against 1,752 (before the lane head register) | `make test` (test_release) |

Synthesis in IHP SG13G2 at 96 MHz (10.416 ns), after rebuffering and before
layout, so without wire delay. Hold slack is before hold repair, which the
layout flow does, and only the units with SRAM macros have negative hold
slack. The large build was synthesized with `make synth` (the ABC area
script, see `syn/README.rst`) at 892e92a, on one core of a shared machine
(Yosys 107 minutes, 4.9 GB), and timed for setup and hold at both corners.
That commit comes before the drop records of hm_fft, the slope of the
first two frames in hm_track, two simulation-only checks of hm_ctrl and the
detector's candidate rule and the lock guard of this release, none of
which was synthesized as a whole.

The large build has 2,239,907 cells and 55.59 mm2, of which its 169 SRAM
macros take 29.64 mm2. The ramp-free smoothing takes hm_chest from 302,949
cells to 504,496 (9.74 to 11.79 mm2, against b76de7a). The worst setup slack
is +1.69 ns at the slow corner, register to register in hm_acq (the APB
read path, +1.54 ns before its decode register, now has +3.69 ns from input
to output), and +3.82 ns at the fast corner. The worst hold slack before
hold repair is -0.77 ns at the slow corner (total -2,939 ns) and -0.31 ns at
the fast corner (total -1,226 ns), both on the write registers of the
two-port macros.

| instance (`make synth`) | cells | area (mm2, with macros) | setup, slow | hold, slow | setup, fast | hold, fast |
|---|---|---|---|---|---|---|
| hm_top, whole design | 2,239,907 | 55.59 | +1.69 ns | -0.77 ns | +3.82 ns | -0.31 ns |
| u_acq | 790,899 | 18.74 | +1.69 ns | -0.73 ns | +7.00 ns | -0.30 ns |
| u_chest | 504,496 | 11.79 | +1.83 ns | -0.60 ns | +7.08 ns | -0.28 ns |
| u_eq | 213,238 | 7.29 | +2.26 ns | -0.40 ns | +7.23 ns | -0.18 ns |
| u_track | 194,887 | 2.35 | +5.35 ns | +0.24 ns | +8.12 ns | +0.07 ns |
| u_fft | 128,655 | 3.72 | +2.47 ns | -0.77 ns | +7.33 ns | -0.31 ns |
| u_fine | 112,683 | 1.36 | +5.09 ns | +0.24 ns | +8.05 ns | +0.07 ns |
| u_detect | 80,540 | 3.25 | +2.33 ns | -0.56 ns | +7.26 ns | -0.23 ns |
| u_replay | 55,591 | 5.13 | +1.85 ns | -0.50 ns | +7.08 ns | -0.20 ns |
| u_ctrl | 55,381 | 0.73 | +3.33 ns | +0.24 ns | +5.49 ns | +0.07 ns |
| u_demap | 46,320 | 0.51 | +5.27 ns | +0.24 ns | +6.55 ns | +0.07 ns |
| u_ingress | 29,556 | 0.40 | +2.44 ns | +0.24 ns | +6.70 ns | +0.07 ns |
| u_nco | 27,457 | 0.31 | +5.14 ns | +0.24 ns | +8.06 ns | +0.07 ns |

The small build (two antennas, N up to 512), made with `make synth
SYNTH_BUILD=small SYNTH_FILELIST=rtl/hm_small.f`, has 1,615,332 cells and
25.97 mm2, of which its 62 SRAM macros take 6.98 mm2. Its worst setup slack
at the slow corner is +1.94 ns, register to register (+1.98 ns from
`paddr` to `prdata`), and its worst hold slack at the fast corner is
-0.31 ns (total -513 ns) before hold repair. It was synthesized at 1e27215,
before the check of both corners, so its hold slack at the slow corner and
its setup slack at the fast corner were not timed.

| instance, small build (`make synth`) | cells | area (mm2, with macros) | worst setup slack, slow corner | worst hold slack, fast corner |
|---|---|---|---|---|
| u_acq | 615,618 | 9.49 | +2.37 ns | -0.30 ns |
| u_eq | 210,585 | 3.99 | +2.40 ns | -0.20 ns |
| u_track | 176,339 | 2.14 | +5.12 ns | +0.07 ns |
| u_chest | 175,067 | 2.83 | +2.95 ns | -0.29 ns |
| u_fft | 96,803 | 1.79 | +3.27 ns | -0.31 ns |
| u_fine | 93,379 | 1.16 | +5.11 ns | +0.07 ns |
| u_detect | 80,453 | 1.40 | +2.56 ns | -0.29 ns |
| u_ctrl | 52,513 | 0.69 | +2.60 ns | +0.07 ns |
| u_demap | 46,320 | 0.51 | +5.27 ns | +0.07 ns |
| u_nco | 27,560 | 0.31 | +5.11 ns | +0.07 ns |
| u_replay | 21,121 | 1.40 | +1.94 ns | -0.25 ns |
| u_ingress | 19,080 | 0.24 | +4.96 ns | +0.07 ns |

Each unit synthesized on its own with the flow's speed script (`make -C syn
synth-units`), which buffers more than the area script, so its cell counts
are not comparable with the table above. The cells and area of hm_chest
and hm_fft were measured again at 1e27215 without timing, and their slacks
are from the release before. The rows of hm_eq, hm_fine and hm_ingress are
from an earlier release's RTL, and hm_acq and hm_ctrl were not synthesized
on their own since then, apart from the hm_ctrl layout of this release.

| unit (`make -C syn synth-units`) | cells | area (mm2, with macros) | worst setup slack, slow corner | worst hold slack, fast corner |
|---|---|---|---|---|
| hm_acq | 958,311 (was 1,625,619) | 19.91 (was 26.07) | +1.54 ns | -0.73 ns |
| hm_chest | 377,542 (was 249,963) | 10.21 (was 8.96) | +0.99 ns, not timed again | -0.57 ns, not timed again |
| hm_eq | 220,553 (was 218,536) | 7.24 (was 6.27) | +1.52 ns | -0.40 ns |
| hm_track | 172,305 | 1.96 | +0.43 ns | +0.06 ns |
| hm_fft | 155,204 (was 147,507) | 3.89 (was 3.78) | +0.29 ns (input `cfg_slots_i`; register to register +1.69 ns), not timed again | -0.77 ns, not timed again |
| hm_fine | 103,348 | 1.33 | +2.63 ns | +0.06 ns |
| hm_detect | 87,895 (was 89,716) | 3.46 (was 3.45) | +2.19 ns | -0.23 ns (-0.57 ns at the slow corner) |
| hm_demap | 40,192 | 0.47 | +2.67 ns | +0.06 ns |
| hm_ingress | 17,363 | 0.33 | +1.03 ns | +0.06 ns |
| hm_ctrl | 39,898 | 0.54 | +0.22 ns | +0.06 ns |
| hm_nco | 17,900 | 0.24 | +1.20 ns | +0.06 ns |
| hm_replay | 39,242 | 5.09 | +1.83 ns | -0.50 ns |

The hm_acq cut shares each transform stage's twiddle multipliers between
lane pairs, uses three-multiplier complex products and turns the trivial
twiddles of the first stage into swaps, which takes the engine from about
400 multipliers to about 190 with every output bit-exact.

Gate-level checks (`make -C syn gls` and `make -C syn gls-smoke`, see
`syn/README.rst`) ran at 1e27215, before the counted
cuts and the shared blocks, with the unit netlists synthesized with the
settings of `make synth`. Every unit netlist of the large build, hm_acq
included (2 min 35 s and 7.1 GB in Icarus), and the whole netlist of the
small build (1,615,332 cells, 3 min 42 s and 14.8 GB in Icarus) were
started from X in Icarus and left reset with every control output known.
The smoke burst ran with a unit netlist in place of its RTL inside the
large build, and each run gave 8 records with every LLR equal to the model:

| netlist in the smoke burst (`make -C syn gls-smoke`) | cells | result |
|---|---|---|
| hm_detect | 80,416 | pass |
| hm_fft | 125,657 | pass |
| hm_track | 177,278 | pass |
| hm_eq | 212,266 | pass |
| hm_chest | 303,229 | pass |
| hm_ctrl | 52,960 | pass |
| hm_ingress | 29,484 | pass |
| hm_demap, hm_nco, hm_fine and hm_replay (RTL unchanged since 7e72b77, run there) | 46,204, 26,563, 111,300 and 55,566 | pass |

The smoke burst did not run on the hm_acq netlist, which needs about 16 GB
in Verilator and did not fit beside the layout runs, nor on the whole small
netlist (about 32 GB in Verilator, about three days in Icarus).

Layout runs unit by unit on the large build in the stock OpenROAD flow
(`make -C syn pnr PNR_TOP=<unit>`, `syn/README.rst`), at 96 MHz. Every net
must be routed with no router DRC violation and no negative setup or hold
slack at the slow and at the fast corner. Four units pass, on two cores
(hm_nco, hm_ingress, hm_demap, at b76de7a) and four cores (hm_ctrl, at
a61e29b, with this release's lock guard on the detector metric) of a
machine shared with test and synthesis runs. The size is the
die, and the area is that of the placed cells as the flow reports it,
without filler.

| unit (`make -C syn pnr`) | size (um) | cells | area (mm2) | setup, slow | hold, slow | setup, fast | hold, fast | nets routed | router DRC | result |
|---|---|---|---|---|---|---|---|---|---|---|
| hm_nco | 863 x 863 | 20,547 | 0.274 | +0.989 ns | +0.376 ns | +4.707 ns | +0.153 ns | 20,646 | 0 | pass, 46 min |
| hm_ingress | 973 x 973 | 24,152 | 0.436 | +0.730 ns | +0.519 ns | +3.259 ns | +0.178 ns | 24,205 | 0 | pass, 86 min |
| hm_demap | 1,118 x 1,118 | 34,077 | 0.406 | +0.863 ns | +0.381 ns | +5.211 ns | +0.138 ns | 34,072 | 0 | pass, 162 min |
| hm_ctrl | 1,641 x 1,641 | 51,353 | 0.783 | +0.256 ns | +0.473 ns | +2.527 ns | +0.174 ns | 51,314 | 0 | pass, 92 min |
| hm_replay | 3,080 x 3,080 | | | -0.39 ns after clock tree synthesis | | | hold repair out of buffers | | | fails, three attempts |

The earlier runs did not converge in detailed routing (3,747 violations on
hm_nco after two passes, 9,523 on hm_ingress after one), because the
platform's track script put Metal2 on a 0.42 um pitch that misses the pins
on the 0.48 um cell grid. `syn/make_tracks.tcl` lays the tracks on the cell
grid.

hm_ctrl takes the APB address into a register in the setup phase, which
removed the read path from `paddr_i` to `prdata_o` that missed setup by
0.072 ns in its first layout. Its worst setup path is now an input path
from `penable_i` into a statistics counter (+0.256 ns), and its worst
register-to-register path is in the validator (+0.71 ns).

hm_replay, the first unit with SRAM macros, has not passed in three
attempts. The first stopped in the power grid, which now covers every
macro. The second, at 55% utilization, left 371 global routing overflows in
the narrow channels between stacked macros. The third, at 52% with a 40 um
macro halo, stopped in clock tree synthesis when hold repair reached the
resizer's buffer limit: the clock tree reaches the flops about 2.7 ns after
the clock port at the slow corner, while the SDC lets inputs change 0.5 ns
after it, so about 10,000 input paths missed hold by up to 2.1 ns. Its
worst setup path runs from a macro's read port (7.43 ns clock to output at
the slow corner) through the RAM view's 16-way bank mux into the reader's
beat register, -0.39 ns after clock tree synthesis in the second attempt.
hm_fine, hm_track, hm_fft, hm_detect, hm_eq, hm_chest and hm_acq have not
been laid out.

Unit-level figures, all from `make test`:

| figure | measured |
|---|---|
| detector coarse start inside the hypothesis window, N = 512, 10 dB, W = 8 to 16 | 1,000 of 1,000 bursts |
| fine offset MSE against the bound, N = 256, 4 antennas, 20 dB, 300 trials | 0.03 dB below the bound |
| FFT against NumPy, lowest SQNR (Gaussian input, N = 2048) | 58.8 dB, bound 55 dB |
| symbol-buffer credits at N = 2048, CP = 128, full load | one frame every 6,049 clocks, symbol period 8,704 |
| noise variance with a 0.157 rad rotation between CES1 and CES2 | every antenna within 0.25 dB |

## Known issues

Missed targets: none. One test of `make test` is marked as an expected
failure:

- test_recut_stats[replay_abort_in_readout] no longer reaches its case. It
  needs records short enough that two replayed records and the abort record
  fit the 58 beats downstream of hm_eq's readout, and the narrowest band
  that the NARROW_BAND rule accepts (H = 32 with 16 pilot pairs) makes
  records of 33 beats. The test reports that the case was not reached. The
  preemption after a replay abort is still checked by
  test_recut_stats[preempt_after_replay_abort].

Full-count runs that fail:

- test_target4_reconfiguration on seed 41 (`make test-full`) fails its
  bit-error check on burst 89 (N = 2048, CP = 323, two antennas, 256-QAM):
  4 bit errors against a limit of 3.25 from the 1 error of the model
  started from a fresh DC state. Every record of that burst equals the
  bit-exact model run on its chunk with the DC state that the earlier
  bursts left, so the difference is that DC state, and the target itself
  (no mixed set, no symbol lost or duplicated, latency) is met. The same
  part fails the same way on the release before this one (57dcfcc, 4 bit
  errors against the fresh-DC model's 0), whose full-count target runs
  were not repeated.

Data the design delivers wrong, by its specification:

- A burst overlapped by a new burst in its last symbols is delivered uncut
  when its last record leaves before the new burst locks, so its last
  records can hold samples of the new training block. The interface
  document states this.

Checks not run or not complete:

- CI time: `make test` took 21 minutes 34 seconds of the 27-minute
  clean-clone CI run with `JOBS=5` (see Using it), against the aim of
  about ten minutes on eight cores. On two cores (`JOBS=2 taskset -c
  0,1`) the whole run passed in 59 minutes 49 seconds, `make test` taking
  48 minutes 49 seconds, inside the limit of 120.
- Of `make test-full`, only the nodes of targets 1 to 4, the
  smallest-prefix latency and the raised-threshold latency ran on this
  release (at fc84c59, measured-results table), and the full-mark nodes
  of test_own_symbols and test_burst_onset ran at 92923dc (25 passed),
  and those of the detector unit tests at 77d52d9. The other full-count
  nodes (the drift cases of test_signal, the replay and
  drop runs at N = 2048 and the rest) were not run on this release.
- S3 at N = 2048 over 1,023 symbols was not rerun to the end (stopped at
  108 records on the previous release and again on this one, because the
  run needs about five hours); the 255-symbol run at N = 128 in `make test`
  and the 1,023-symbol run at N = 128 in `make test-full`, which passed on
  this release with the slope gate (44 shifts, 1,023 records bit-exact),
  keep the case.
- Release flow: hm_nco, hm_ingress, hm_demap and hm_ctrl pass `make pnr`
  with setup and hold checked at both corners (`syn/README.rst`, Layout
  results). hm_ctrl was laid out again with the lock guard on the detector
  metric at a61e29b (setup +0.256 and +2.527 ns, hold +0.473 and +0.174 ns
  at the slow and fast corner, no DRC violation). No ECO or metal change
  was needed, so no such script is kept. hm_replay fails after three
  attempts (a read path of -0.39 ns through the RAM view's bank mux, and
  hold repair of its input paths out of buffers on a 3 mm die), and
  hm_fine, hm_track, hm_fft, hm_detect, hm_eq, hm_chest and hm_acq have
  not been laid out, at full or reduced size, although the RTL of
  hm_detect changed on this release and that of hm_chest, hm_eq, hm_track,
  hm_acq and hm_fft on the releases before. The unit synthesis of
  hm_detect with the CORDIC peak (`make -C syn synth-units UNITS=hm_detect`,
  at 77d52d9) gave +2.19 ns of setup slack at the slow corner, and hold
  slack of -0.57 and -0.23 ns at the slow and fast corner on its macro
  paths, before layout and its hold repair. So no release of the whole
  block has passed the release
  flow, and release 1.0 is not declared. The large build was synthesized
  and timed at both corners at 892e92a, before the repairs of this release
  and of the one before. The small build was last synthesized at 1e27215
  and timed for setup at the slow and hold at the fast corner only. The
  gate-level checks were not run again on this release's netlists, and the
  smoke burst has not run on the hm_acq netlist or on a whole netlist,
  because neither fits the memory of the machine in Verilator.
- The drop and cancel pulses of the credit proof are bound only by the count
  of live frames in transit, which the FFT section's rules imply. No cover
  trace shows a drop beside a cancel in one clock (a 30-minute cover run
  reached neither), so that this bound is not looser than needed is argued,
  not shown.
- A cut in a frame's last vector with every other live credit held cannot
  occur in a stored live pass, where no record holds a live credit (Data
  movement section, Latency), so preempt_stored_in_last_vector checks the
  cancel without that condition. The held-output preemption tests place
  their cut with measured release constants, so a change of acquisition
  timing is reported as a case not reached, not as a pass.
- The half-rate output tests (test_holdoff) never provoked the live credit
  wait behind a replay record, even on the RTL before the fifth slot, so
  the top-level check of that fault rests on a case that did not occur
  there. The unit test live_beside_replay of hm_eq does provoke it.
- Six cuts with no valid symbol inside one frame's flight cannot be driven
  at the ports, because each cut needs its own admitted burst behind a
  training block longer than a frame's flight. The storm test reaches one
  cut per flight, and the unit test cuts_beyond_memory of hm_chest covers
  six.

Open faults and weaknesses:

- A frame discarded in hm_eq that is queued behind a record waiting for
  the output keeps its credit until that record leaves. A data frame in
  its last vector at a preemption cut no longer does, because the
  transform cancels it at its output.
- hm_eq keeps a replaced cut entry due only when the entry it replaces was
  already due. An entry that was not yet due, whose records up to the new
  cut's last valid symbol had left before a record of another burst in
  the same context, would start not due. This is argued unreachable,
  because the frames of one context arrive in time order, and the
  assertion a_owed_satisfied would fail on it. The two-entry list of
  recently finished bursts in hm_eq is cleared only by a frame with the
  same id, so an id reused without any frame reaching hm_eq could have a
  cut wrongly ignored.
- The fall of burst activity follows no window shift of a frame requested
  after the symbol count of its burst has reached S. The Control unit
  section bounds these shifts by the input ring and the tracking loop (five
  need at least 977 ppm in the large build, while the FFT section's window
  bound allows up to 3,060 ppm at N = 128), and the assertion
  a_late_shift_bound checks the bound in simulation only. The ctrl proof
  cannot carry it, because the shifts arrive on its free frame requests (a
  bounded run fails at step 15 even with every request held within two
  samples), and a proof would need an assumption on the frame requests that
  restates the tracking loop's shift rate and the input ring's depth.
- hm_eq's symbol buffer has a fifth slot, so that live frames never wait
  for a slot that a replay record holds. It costs 6 more two-port macros in
  the large build (hm_eq alone 7.24 mm2 against 6.27 mm2, `make -C syn
  synth-units`) and 3 in the small one (from the RAM wrapper's macro table,
  not synthesized). Neither whole build was synthesized with it.
- A nonzero REPLAY_TIMEOUT below (n_act + 2)N + 256 of the active set acts
  as that floor (Replay section). The floor rests on one measured idle time
  of the reader while the replayed CES2 is estimated (532 clocks at N = 128
  with two antennas) and on the unit timings of the Replay section, not on a
  sweep over N.
- The activation bound of the Control section counts three symbol periods
  for each live burst admitted during a replay, because that burst's
  channel-estimation and first data frames hold the replay off. The
  allowance comes from the FFT section's step times and was measured only at
  N = 128, CP = 8 with two antennas (3.2 T between two replay takes), so it
  is not proved for every geometry.
- A training block cut by a new burst can lock on the junction of its
  copies (start N/2 early) or on its own centre. It is then admitted and
  cut by the new burst with none valid, as the interface document states.
  If the new burst misses lock, the cut block's records are built from the
  new burst's samples, as for any false lock. The lock bands come from
  model sweeps at N = 512 and N = 128 on one seed.
- Realignment of a late antenna is exact only when its stream is within
  one clock of the others. At R = 4 an antenna three clocks behind is joined
  again one sample off. The join's 4-clock skew allowance and its lane head
  register add 5 clocks to every latency from the ports.
- A change of the antenna mask to antennas that share none with the old
  mask drops the one or two instants that the old lanes still hold, so the
  time index falls behind the count of samples by as much (Ingress
  section).
- The coherence check lets some one-subcarrier folds pass in a narrow band
  with few antennas: 17% at 20 occupied bins per side with one antenna and
  8.7% with two, in the chest reference. A flat channel with very few
  occupied bins, or a fold of two subcarriers in a flat channel, comes
  close to the limit. A channel with strong taps further apart than the
  prefix can fail a good burst. A burst that locks on noise is expected to
  be cut with cause 6 (inferred, not run). A check failure that arrives
  after a preemption that kept some symbols is only counted, and those
  symbols leave with the wrong frequency.
- hm_chest frees a bank held by a cut burst at the next CES1 of its context,
  but still keeps four cuts with no valid symbol for the replay context.
  That this is enough is argued in the Channel estimator section and the
  cuts proof shows that a replayed CES1 is recognised as cut while its cut
  is among the last four cuts with none valid and no replayed CES1 of
  another burst has started since. That no more than four fall within a
  replayed frame's flight is checked only by the top-level form of
  a_replay_cut_remembered. test_recut_stats[replayed_ces1_after_cut] reaches
  a replayed CES1 of a marked burst at the top level.
- `m_llr_tuser` and `m_llr_tlast` come from the storage of hm_demap's
  output FIFO, which has no reset, so they are unknown until the first
  beat. Like `m_llr_tdata` they are defined only while `m_llr_tvalid` is
  high.
- hm_acq is still the largest unit, 19.91 mm2 of which 9.93 mm2 are its 64
  SRAM macros, and it was not timed on its own again after its peak search
  gained four wide multipliers (its unit netlist for the gate-level check,
  mapped with the settings of `make synth`, has 791,097 cells).
- hm_acq_twiddle and hm_fft_twiddle each fold the index around
  hm_twiddle_rom, over a half and a full circle with different latencies,
  and hm_chest_phasor and hm_track_phasor each keep their own rotation start
  vector and output saturation. The phasor's shared vector fit was checked
  by the unit and smoke tests only; a SAT miter of the old and new phasors
  did not close.
- The reduced layout build (`rtl/hm_reduced.f`: two antennas, N up to 128, a
  1,024-sample replay store and a 256-vector input ring) brings none of the
  seven units past 60,000 cells under that count (`syn/README.rst`, Reduced
  sizes). hm_chest and hm_detect grow at its size, because their 4,096-bit
  arrays fall under the RAM view's flop limit, and no build field shrinks
  hm_track or hm_eq, whose sizes come from the air interface and the credit
  rules. Verilator `-Wall` gives six width warnings on it in hm_chest and
  hm_fine, so it is elaborated (`make elab BUILDS="large small reduced"`)
  but not part of `make lint`, and its file list repeats that of the large
  build.
- With two pilot pairs at the minimum span, 25 dB and 20 ppm at N = 256,
  the slope gate opens a few symbols into a burst, so the band-edge EVM over
  40 symbols is about 0.9 dB worse than with the former filter that always
  applied the slope (-28.16 dB against -29.09 dB, bit-exact model, five
  seeds; no target covers this case). The gate assumes that the constant
  bias of the measured slope is at most about half of one frame's slope
  noise, which was measured on that pilot map only.
- The PLATEAU commit rule assumes 10 dB SNR on every antenna. Below that
  the acquisition budget is not guaranteed: by the formula of the Control
  unit section a 7 dB burst at N = 128, det_threshold 0x8FFF and
  det_plateau 13 comes about 58 clocks late against a margin of 39. Near
  the limit at high thresholds the plateau can end before it is long
  enough, and the burst counts as a false alarm (1 of 30 bursts at
  N = 128 and 0x8FFF in the detector model). At 10 dB, 0x8FFF and
  det_plateau 13, 30 bursts at N = 128, CP = 8 met the latency bound
  (worst 1,636 against 1,688, `make test-full`, test_release).
- In the model, 7 of 48 bursts in the four-tap channel at N = 128,
  CP = N/16 and 40 dB missed lock. No target covers this case. In the same
  channel at 30 dB the reset lock threshold (0x4000) misses lock on about
  17% of bursts, and the dispersive-channel threshold of the Acquisition
  section (0x2000) on 0.5% to 0.8% (model of the engine, 1,000 bursts per
  size). The unit test at 0x2000 finds 2 of 200 at N = 128 and at N = 256,
  exactly the 1% limit, and 6% to 10% of bursts report a start 5 to 7
  samples late.
- The model's release of the DC freeze at a coherence cut uses two
  latencies measured on the RTL (28 clocks from the fine estimate to the
  CES1 request and 11 from hm_chest's failure to the sequencer), and is not
  exact when other frames wait in the transform. The model's acquisition
  time (used for bursts that are not admitted) no longer follows the
  Latency section's formula (about 460 clocks against 382 at N = 128,
  W = 16).
- The target-4 test places each antenna-mask change at the first vector
  that hm_ingress emits with the new set, read from the design.
  test_mask_activation checks six changes against the Activation rules,
  but not a change to a mask with no joined antenna in common.
- Formal: the replay-region proof runs on a 1,024-sample store, because at
  4,096 samples it did not finish in 21 minutes. Symbol conservation is
  proved on the slot table of hm_eq only; abort-record contents, the
  readout and hm_demap are checked in simulation. The credit proof treats
  the path from the scheduler to hm_eq as lossless apart from the drop and
  cancel pulses (see the count rule above), and no cover trace reaches
  three live credits.
- Replay takes, cuts and aborts are read at hm_replay's ports in the
  replay tests, because no register shows them.
- A burst whose training block arrives while the detector refills after an
  activation that changes N or the antenna mask is not received. The
  Latency section states this.
- At most eight bursts can be open (admitted and not yet closed). A lock
  beyond that is dropped as a missing lock, which happens only while the
  LLR output is held off for several bursts. The frame scheduler and the
  drop table of hm_ctrl hold all eight. The drop records of hm_fft hold
  up to 12 bursts by an argument on the order of live frames, checked by
  a_record_bound in simulation only, and they assume that a burst id does
  not come round again (256 admissions) while its burst waits.
- The cut records of hm_fft_cancel are still indexed by burst id modulo 4.
  With five or more open bursts, a cut of the head burst and a cut or
  admission of the burst four ids later within one frame's flight can
  overwrite the head's record, so its frames beyond the cut that are
  already in the transform are not cancelled. hm_eq then discards them, and
  only the return of their credits is late. No test reaches this.
- The lock guard compares detector metrics. Its bound rests on model
  sweeps at N = 128 to 512, H = 32 to 48 with two and four pilot pairs at
  the band edges, one, two and four antennas, 10 to 60 dB, det_threshold
  0x2000 and ACQ_LOCK 0x2000, 0x1000 and 0, in AWGN and the four-tap
  channel (Control unit section, Validation). The largest ratio of an
  own-symbol lock's detector metric to its burst's was 0.34 against the
  bound of 0.5. Larger N, wider bands, other detection thresholds and SNRs
  below 10 dB were not swept.
- A burst that starts inside the CES or data symbols of the last admitted
  burst, 5N/2 or more after its start and before the last N vectors of its
  last symbol, with less than half of that burst's detector metric, is
  dropped as a missing lock, as the interface document states. With equal
  SNR this needs the new burst about 4 dB stronger (model check at N = 128,
  40 dB). A record that is itself a false lock has a detector metric near
  the detection threshold, but a weaker genuine burst is still kept out
  until the record is cut or 4N vectors after its end. No false-lock record
  appeared in the sweeps, so this rests on the argument of the Control unit
  section.
- The detector's hold of max(16, N/16) vectors delays the candidate by 64,
  192 and 448 clocks at N = 512, 1024 and 2048 (R = 4) against the former 16
  vectors. The acquisition budget still holds with the Latency section's
  formula, and the margins left are in the measured-results table.
- The detector's coarse start is noise-limited near 10 dB. In the
  detector model's candidate sweep (Detector section, Results) every
  coarse start at 20 dB and above, and without noise, lies within 3
  vectors of its burst, and at 10 dB within 7, so acq_window 16 receives
  every burst of the sweep. At 10 dB acq_window 8 misses up to 22 of 48
  bursts of a set: in the widest band at N = 2048, at H = 100 with
  CP = N/4, and at H = 36 and 200 with one or two antennas (errors of 4 to
  7 vectors). Below 8.5 dB per antenna the expected slope of the timing
  metric before the apex turns negative (rho = 0.875), and the coarse
  start was not swept there.
- A burst that starts on the vector after the last sample of the burst
  before it and locks a few samples early cuts that burst's last data
  symbol (one abort record, CAUSE 1), because a preemption keeps only the
  symbols that end before the new start. With the detector's peak on the
  timing metric, about 600 such bursts at 35 dB all locked on their start
  in the model, but a burst 4 dB above the noise at det_plateau 8 locked 3
  vectors early and cut the burst before it
  (test_model.py::test_lock_guard_admits_burst_after_record).
- A long coherent signal that is not a burst (a CW tone) raises no
  candidate while it lasts, but when the peak moved shortly before its end,
  one candidate is raised there and counts as a missing lock (13 of 30 seeds
  with a 4N tone in the detector model).
- Only the CES2 frame of a burst cut with none valid is stopped at the input
  ring and cancelled at the transform output. Its CES1 frame is read whole,
  because the scheduler's count of CES1 frames in flight falls only when
  one leaves the transform. In the training-block case the new burst locks
  after the old CES1 has been read (argued in the Acquisition section and
  seen in one run). Replayed CES frames of such a burst are not stopped, and
  the delay they can cause a live CES1 was not measured.
- The combining numerator Z of each antenna still saturates at 2^35, which
  a noise-free 256-QAM outer point reaches above about 68.6 dB per antenna
  (Equalizer section). The denominator D is exact.
- The decode registers of the APB port load in every cycle and have no
  reset, so a transfer takes the decode of the cycle before its access
  phase. This holds for every master that keeps the address from the setup
  phase to the end of the access, which the assertion a_decode_held checks
  in simulation.
- The cover point c_training_cut is reached by
  test_training_cut_by_new_burst[repeat] with one clock of margin at
  N = 128 and R = 4, so a faster acquisition would make that case fail its
  own check.
- The slow DC loop (time constant 65,536 samples) takes milliseconds to
  follow a DC step, and a large DC offset after reset can raise false
  alarms until it settles.
- The detector memories are 2,048-deep two-port arrays, deeper than the
  largest two-port SRAM macro, so synthesis banks them.
- Verilator 5.052 crashed twice with a segmentation fault while verilating
  on two threads, which fails the test whose build it was. The runner
  verilates on one thread (`--verilate-jobs 1`).
- The four-tap channel of the testbench uses path gains of 0, -5, -9 and
  -12 dB, because the gains of the reference letter's Section IV are
  illegible in the available copy.
