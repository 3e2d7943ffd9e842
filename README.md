# Lorca-EQ

Lorca-EQ is a parallel PAM4 receive equalizer for one 53.125 GBd IM/DD optical
lane. It takes 160 seven-bit ADC samples per clock at 332.03 MHz and returns
160 Gray-coded PAM4 symbols per clock. Two variants are built from one
Verilog-2005 source: `lq_eq_ffe` (15-tap FFE and slicer, for 500 m) and
`lq_eq_dfe` (FFE and one-tap look-ahead DFE, for 2 km). The block adapts
itself from a cold start and then drops to a low-activity tracking mode.

```
             +------------+   +--------+   +---------------+   +--------+
 adc_data -->| lq_ingress |-->| lq_ffe |-->| lq_slicer  or |-->| lq_out |--+--> dec_data
 1120 bits   | trim, LOS  |   | 15 taps|   | lq_dfe        |   | Gray   |  |    320 bits
             +------------+   +--------+   +---------------+   +--------+  |
                  |     ^         ^ |             | y_hat, levels          v
                  |     |  window | |             v                 +------------+
                  |     |         | +------> +-----------+          | lq_monitor |
                  |     |         |          | lq_adapt  |--levels->| SNR, hist, |
                  |     |    +---------+     | LMS, ring |          | PRBS31     |
                  |     |    | lq_coef |<----| commits   |          +------------+
                  |     |    | sets    |     +-----------+                |
                  |     |    +---------+           | samples, decisions   |
                  |     |                          v                      |
                  |     |                    +-----------+                |
                  |     |                    | lq_timing |--> phase_code  |
                  |     |                    +-----------+                |
                  v     |                          ^                      v
             +-----------------------------------------------------------------+
   APB3 <--->|  lq_regs, lq_regs_adapt, lq_regs_mon   |   lq_seq bring-up     |--> irq
             +-----------------------------------------------------------------+
```

## Release 1.0

This is release 1.0 of both variants. For it, `.ci/run` (lint, test, elab,
formal, mutants, coverage, converge20, swing20 and toggles20) passed on the
release RTL, and `make converge`, `swing`, `curve`, `toggles` and `synth` at
160 lanes and `make pnr` at 20 lanes were run on it, with the results below.
One measured target is missed and listed: `lq_eq_dfe` on the 2 km channel at
10 dB below the nominal swing reaches 17.40 dB against a limit of 17.79 dB
(`make swing`). No known issue corrupts data or hangs the block.

## Features

- 160 lanes per clock, no stalls, fixed latency of 5 cycles (`lq_eq_ffe`)
  and 8 cycles (`lq_eq_dfe`) from ADC port to decision port.
- Polyphase 15-tap FFE with 9-bit coefficients, main tap at position 1 to 4,
  Booth carry-save trees fed by registered per-group copies of the recoded
  set, and a 10-bit output.
- Look-ahead DFE with a parallel-prefix composition of selection maps and a
  carry into the next word (`lq_eq_dfe`).
- Per-sub-ADC offset trim for 16 interleaved sub-ADCs with a mean-based
  calibration engine (3/4 LSB dead band) that also measures the signal
  amplitude, saturation counter and loss-of-signal detection.
- Sign-error LMS adaptation of the FFE taps, h1, three thresholds and four
  levels on ten rotating lanes, every word in acquisition and every 64th
  word in tracking, with 22-bit saturating accumulators, atomic commits and
  tap gating with periodic release. Levels and thresholds are seeded from the
  measured amplitude, so bring-up needs no knowledge of the swing.
- Mueller-Muller timing recovery on the trimmed samples with a second-order
  loop, a step-limited 7-bit phase code and a detector bias, scaled by the
  amplitude, that sets each variant's lock point.
- Monitor with per-level error power, a 64-bin histogram and a PRBS31
  checker with error counter.
- Bring-up sequencer (offset, timing, FFE, DFE, tracking) with restart after
  loss of signal, APB3 register port with zero wait states and interrupts.
  The block converges from the register reset values; software writes only
  the main tap position and starts the sequencer.

## Build and test

Verilator 5.052, slang, Verible, Yosys with SymbiYosys and a C++17 compiler
are needed. Synthesis is used for the elaboration check, and the team's tool
flow is described in [tools/README.rst](tools/README.rst).

```
make lint      # Verilator -Wall and slang, both variants, 160 and 20 lanes
make test      # unit testbenches and top-level tests against the model
make elab      # elaboration by synthesis: latches, loops, undriven nets
make formal    # proofs: DFE prefix, commits and tags, adaptation tokens, sequencer, APB
make mutants   # deliberate one-line RTL faults, each against its test
make coverage  # line and branch coverage of the RTL by the top-level tests
make converge  # convergence target on the four channels, 160 lanes
make swing     # 2 km with sub-ADC offsets and at reduced swing, 160 lanes
make curve     # SNR against symbols from cold, block and serial equalizer
make toggles   # register toggles of tracking against acquisition
make channels  # fixed-coefficient runs on the four channels
make synth     # synthesis of both variants for ASAP7, 160 lanes
make pnr       # layout of both variants at 20 lanes, netlist checks
```

`make pnr` needs the OpenROAD flow scripts with the ASAP7 platform in
`$FLOW_HOME` and the team tools of [tools/README.rst](tools/README.rst).

Every build goes into `build/`. Each test program ends with a line
`N passed, N failed`. Continuous integration runs `.ci/run`, which calls
`make lint test elab formal mutants coverage converge20 swing20 toggles20`
and sums the results. `converge`, `swing`, `curve`, `toggles` and `synth`
run outside it at the shipped size of 160 lanes, and `pnr` runs outside it
at 20 lanes, the reduced size at which both variants are laid out whole.

## Documents

The datasheet is in [doc/](doc/index.rst): design, interface and register
map, channel model, measured results, verification plan, design review and
known issues.

## Results

The following figures were measured on the current RTL. Each row names the
make target that measured it and the lane count.

| Result                                                | Target                      | Value                                                              |
|-------------------------------------------------------|-----------------------------|--------------------------------------------------------------------|
| Lint, both variants at 160 and 20 lanes               | `make lint`                 | clean (Verilator `-Wall`, slang as Verilog-2005)                   |
| Top-level tests, 160 and 20 lanes, seeds 1 and 2      | `make test`                 | 561 passed, 0 failed, model self-check included                    |
| Top-level tests in the second simulator, 20 lanes     | `make test`                 | 79 and 81 passed, 0 failed                                         |
| FFE, DFE and adaptation unit testbenches              | `make test`                 | all pass at 160 and 20 lanes (DFE also at 8)                       |
| Latency `lq_eq_ffe` with P-symbol tail (limit 10)     | `make test`                 | 6 cycles (5 per word on gapped streams)                            |
| Latency `lq_eq_dfe` with P-symbol tail (limit 16)     | `make test`                 | 9 cycles (8 per word on gapped streams)                            |
| Proofs at 8 and 20 lanes                              | `make formal`               | 19 of 19 tasks pass (DFE prefix, commits and tags, adaptation tokens and commits, sequencer bound and restart, APB) |
| Elaboration: latches, loops, undriven nets            | `make elab`                 | none, both variants at 160 and 20 lanes                            |
| One-line RTL faults caught by their tests             | `make mutants`              | 33 of 35 killed, 2 waived as equivalent                            |
| Line and branch coverage of the RTL, 20 lanes         | `make coverage`             | `lq_eq_ffe` 99.9 % and 98.9 %, `lq_eq_dfe` 99.9 % and 99.0 % (limit 90 %), 41 of 41 cover points |
| Convergence from reset values within 2^21 symbols     | `make converge`             | 8 of 8 runs meet the target at 160 lanes                           |
| Convergence from reset values, 20 lanes               | `make converge20`           | 8 of 8                                                             |
| 2 km with offsets and at 0, -6 and -10 dB swing       | `make swing`                | 7 of 8 at 160 lanes, `lq_eq_dfe` misses at -10 dB                  |
| -6 and -10 dB swing, 20 lanes                         | `make swing20`              | 4 of 4                                                             |
| Tracking toggles against acquisition (limit 60 %)     | `make toggles`              | 53.2 % to 54.0 % at 160 lanes, every channel and four gated taps   |
| Tracking toggles against acquisition, 20 lanes        | `make toggles20`            | 17.8 % to 18.3 %                                                   |
| Fixed-coefficient SNR loss against serial, 20 lanes   | `make channels`             | 0.02 to 0.15 dB                                                    |
| Synthesis at 160 lanes, ASAP7 slow corner, 3.012 ns   | `make synth`                | `lq_eq_ffe` 433,245 cells, `lq_eq_dfe` 491,766 cells, clock met by 35 and 33 ps (estimate) |
| Layout at 20 lanes, WC and BC corners, 3.012 ns       | `make pnr`                  | both variants routed, 0 DRC, worst setup 111.5 ps, worst hold 11.6 ps |
| Routed netlists against the RTL, 20 lanes             | `make pnr`                  | proved in two steps, both variants (RTL to synthesized one way from reset, synthesized to routed register by register) |
| Synthesized netlist from X and in one test, 20 lanes  | `make pnr`                  | pass, both variants                                                |

The convergence runs, the curve of SNR against symbols, the toggle runs and
the layout are described with every figure in
[doc/results.rst](doc/results.rst). The reduced-swing miss is listed in
[doc/known_issues.rst](doc/known_issues.rst). Timing at 160 lanes is the
synthesis estimate at the slow corner, because only the 20-lane size is laid
out. Rows that name 160 lanes, and `make converge`, `swing`, `curve`,
`toggles` and `synth`, come from the shipped size; `make pnr`, `coverage`,
`channels` and the targets ending in 20 run at 20 lanes.
