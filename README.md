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

## Measured results

Figures are filled in only where a make target measured them.

| target | requirement | measured | make target |
|---|---|---|---|

## Known issues

