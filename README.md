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
| AXI4-Stream antenna inputs with skid buffers, DC removal, clip and stall handling, AGC code | in RTL |
| Delay-correlator detection with plateau logic and false-alarm abort | in RTL |
| Acquisition over half the bandwidth on a 0.5-subcarrier grid, joint timing | in RTL |
| Maximum-likelihood fine offset with CORDIC and energy-weighted combining | in RTL |
| Phase-continuous 32-bit derotator | in RTL |
| Frame scheduler with prefix removal at the read, radix-2^2 SDF FFT with block floating point | in RTL |
| Channel estimate with CES rotation removal, smoothing and per-antenna noise variance | in RTL |
| Maximal-ratio combining, Newton reciprocal, common-phase correction | in RTL |
| Max-log Gray LLRs, BPSK to 256-QAM, record output with tuser header | in RTL |
| APB4 registers, validated atomic commit, four configuration slots, interrupt | in RTL |
| Residual-offset loop, pilot-pair estimate, sampling-offset slope | not built |
| Block processing and replay | not built |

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
| `make test-full` | target measurements at their full burst counts |
| `make mutants` | runs the deliberate test bugs of `dv/mutants/mutants.csv` |
| `make synth`, `make pnr` | synthesis and layout in the OpenROAD flow, outside CI |

The test command that CI runs is `bash .ci/run`, which installs what it
needs and then runs `make lint`, `make elab`, `make test` and `make mutants`.
On a clean clone with 8 cores it took 18 minutes: 136 tests passed in 11
minutes, and all 30 mutant rows passed (27 killed, one proved equivalent by
eqy, two waived with their reasons in `dv/mutants/mutants.csv`).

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
| 3. tracking EVM | within 0.5 dB of the float model | not measured, the residual-offset loop is not built | none |
| 4. reconfiguration | no mixed set, no lost symbol, latency bound | not measured as a target | none |
| acquisition deadline, N = 512, CP = 64, full load | 2N + 20 CP + 470 = 2,774 clocks | 1,926 clocks | `make test` |
| latency of data symbol 0 | 2T + 600 = 5,208 clocks | 4,487 clocks | `make test` |
| steady-state latency | 2T + 600 = 5,208 clocks (plan: 5N + 130 = 2,690) | 2,639 clocks | `make test` |

Synthesis in IHP SG13G2 at 96 MHz (10.416 ns), one unit at a time, after
rebuffering and before layout, from `make -C syn synth-units`:

| unit | cells | area (mm2, with macros) | worst setup slack, slow corner |
|---|---|---|---|
| hm_chest | 284,963 | 9.52 | -3.59 ns |
| hm_eq | 253,502 | 5.85 | +1.19 ns |
| hm_fft | 203,780 | 4.24 | -2.76 ns |
| hm_fine | 99,489 | 1.31 | +1.90 ns |
| hm_detect | 89,270 | 3.46 | -4.18 ns |
| hm_demap | 40,192 | 0.47 | +2.67 ns |
| hm_ingress | 39,456 | 0.80 | +2.28 ns |
| hm_track | 38,712 | 0.62 | +3.32 ns |
| hm_ctrl | 36,595 | 0.50 | +2.78 ns |
| hm_nco | 18,736 | 0.24 | +3.66 ns |

hm_acq did not finish synthesis, and the whole design (`make synth`) did not
leave Yosys's optimization loop, so neither has a figure.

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

- The residual-offset loop, the pilot-pair offset estimate and the
  sampling-offset slope in hm_track. The common phase error is corrected on
  every symbol, so successive-mode data is still decoded, but target 3 is
  not measured.
- Block processing and replay (hm_replay). Block-mode configurations are
  validated and then run in successive mode with the fallback flag set. The
  design-review cases on replay (a store exactly full, a replay blocking
  reconfiguration) have no test yet.
- Shifting the FFT window as sampling-clock drift accumulates. Every window
  starts four samples inside the prefix, which covers the allowed timing
  error and moderate drift only.
- Target 4 (reconfiguration over 300 bursts), the full-load 2048-point
  latency and preemption runs, and the gap rule after a burst with a larger
  FFT are not run at the top level. Only N = 512 is measured there.
- Coverage, formal proofs and layout sign-off are not run.

Open faults and weaknesses:

- A record for a symbol past the last valid one can leave whole before its
  burst is cut, because a burst is cut only when the burst that cuts in has
  locked. The abort record names the last valid symbol and the decoder must
  drop the later records (stated in `doc/interface.rst`).
- hm_fine flags a residual beyond half a subcarrier as in range when it
  folds back, so such a missing lock is not detected.
- During a stall timeout at full load the healthy antennas' samples queue in
  their lanes until the stalled antenna rejoins, which adds up to 64 R clocks
  of latency. A second antenna stalling before the rejoin holds off the
  healthy sources.
- The slow DC loop (time constant 65,536 samples) takes milliseconds to
  follow a DC step, and a large DC offset after reset can raise false alarms
  until it settles.
- The pending-cut table of hm_eq relies on hm_ctrl's limit of 15 bursts per
  configuration slot, which hm_ctrl asserts but does not enforce.
- The detector memories are 2,048-deep two-port arrays, deeper than the
  largest two-port SRAM macro, so synthesis banks them (about 2.3 mm2).
- Timing at 96 MHz is not met in three units. In hm_detect, hm_chest and
  hm_fft an SRAM macro's read data (5 to 7.4 ns clock-to-output at the slow
  corner) feeds arithmetic in the same cycle. The worst setup slack is
  -4.18 ns in hm_detect. The fix is a register on each such read word, which
  changes the units' stated latencies. Full-design synthesis, hm_acq's
  synthesis, layout to zero DRC violations and the gate-level run are not
  done.
- The four-tap channel of the testbench uses path gains of 0, -5, -9 and
  -12 dB, because the gains of the reference letter's Section IV are
  illegible in the available copy.
