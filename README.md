# Lorca

Lorca is a repository of receive DSP blocks for 800G-DR8 optical modules,
written in Verilog-2005. It holds three blocks, each usable alone with its
own top, ports, registers, datasheet and checks: the Lorca-EQ equalizer, the
Lorca-SD sequence detector and the Lorca-TIC calibration engine of the
time-interleaved ADC.

## Lorca-EQ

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

### Version 1.1

This is version 1.1 of both variants (`VERSION` minor 1), which follows
release 1.0. h1 of `lq_eq_dfe` has two fractional bits (an 11-bit field in 1/4
z LSB), the adaptation commits of `lq_eq_dfe` do not gate the FFE tap after
the main tap, the PRBS checker skips a word that left the port while `EN` was
0, and the rounded h1 offsets travel with the active set from the
coefficient unit to the DFE. The timing bias acts in full from part-way
through the FFE step of the sequencer, and before that only while it points
toward code 64, so that bring-up from the reset values locks on the two pulse
tests, whose lock point lies about 10 codes from the middle of the range. One
reset synchronizer releases the register file and the datapath on the same
edge, and every block is constrained to 3011 ps. Every figure below was measured
on this RTL. No known issue corrupts data or hangs the block.

### Features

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
  amplitude, that sets each variant's lock point. The sequencer holds back a
  bias that points away from code 64 until the equalizer has opened the eye.
- Monitor with per-level error power, a 64-bin histogram and a PRBS31
  checker with error counter.
- Bring-up sequencer (offset, timing, FFE, DFE, tracking) with restart after
  loss of signal, APB3 register port with zero wait states and interrupts.
  On the four channels of the channel document the block converges from the
  register reset values, and software writes only the main tap position and
  starts the sequencer. The reset `TIMING_BIAS` was chosen on those channels,
  and on another channel software writes the bias that suits it.

## Lorca-SD

Lorca-SD (`lq_sd`) is a maximum-likelihood 1+D sequence detector for one
200 Gb/s PAM4 lane at 106.25 GBd. It takes 320 eight-bit samples per clock at
332.03 MHz, equalized to the 1+D target, and returns 320 Gray-coded PAM4
symbols per clock. It is a block of its own with its own ports, registers,
datasheet and checks.

```
            +-----------+   +-----------+   +--------------+   +---------+
 in_data -->| lq_sd_    |-->| lq_sd_    |-->| lq_sd_decide |-->| lq_sd_  |--+--> dec_data
 2560 bits  | metric    |   | tree      |   | window fold, |   | out     |  |    640 bits
            | 16 per    |   | min-plus, |   | carry into   |   | precode |  |
            | lane      |   | 4 levels  |   | next word    |   | Gray    |  v
            +-----------+   +-----------+   +--------------+   +---------+ +-----------+
                 ^  | samples                      | decisions           | lq_sd_    |
      active set |  v                              v                     | monitor   |
            +------------------------------------------------+          | error     |
 hold ----->| lq_sd_adapt: errors, sign-error LMS, sets      |--------->| power,    |
            +------------------------------------------------+          | PRBS31    |
                 ^                                                       +-----------+
            +-----------------------------------------------------------------+
 APB3 <---->| lq_sd_regs                                                      |
            +-----------------------------------------------------------------+
```

### Features

- 320 lanes per clock, no stalls, latency 10 cycles from input port to
  decision port, 11 counting the cycle in which the last half-block of a word
  waits for the next word (limit 12).
- 4-state trellis with 16 reference levels, so 1+D, 1+aD and unequal level
  spacing are detected alike, and a 7-bit clipped squared-difference metric.
- Min-plus matrix products over half-blocks of 16 symbols, one tree level
  per stage, lowest-index ties, and windows of 64 symbols whose warm-up and
  tail are the neighbouring half-blocks; the last two half-blocks of a word
  carry into the next valid word.
- Sign-error LMS of the 16 references on 10 rotating lanes, every word in
  acquisition and every 64th word in tracking, 20-bit saturating
  accumulators, shadow and active sets with atomic commits on word
  boundaries, and a `hold` input that freezes adaptation.
- Optional decoder of a 1/(1+D) mod 4 transmit precoder, carried across
  words.
- Windowed error power over the adaptation lanes and a PRBS31 checker with
  lock and a 64-bit error count, read through snapshots.
- APB3 register port without wait states, `rst_n` and a soft datapath reset,
  each specified alone.

## Lorca-TIC

Lorca-TIC (`lq_tic`) is the background calibration engine of the receiver's
16-way time-interleaved ADC. It watches the same 160 seven-bit samples per
clock at 332.03 MHz that the equalizer takes, estimates the offset, gain and
sampling-time mismatch of every sub-ADC from live traffic, and drives the
PHY's offset, gain and skew trim codes. It adds nothing to the data path. It
is a block of its own with its own ports, registers, datasheet and checks.

```
             +--------------+   +-----------------+   +-------------+   +-------------+
 adc_data -->| lq_tic_stats |-->| lq_tic_estimate |-->| lq_tic_loop |-->| lq_tic_trim |--> trim_offset
 1120 bits   | sampled words|   | means, eO, eG,  |   | accumulators|   | code        |--> trim_gain
             | per-lane abs,|   | normalized skew |   | steps, rails|   | registers   |--> trim_skew
             | sum trees,   |   | error, one      |   | rate limit, |   +-------------+    3 x 112 bits
             | window sums, |   | sub-ADC a cycle |   | hysteresis  |          ^
             | snapshot     |   +-----------------+   +-------------+          | code writes
             +--------------+                                ^                 |
        sample |  ^ snapshot                                 | update          |
               v  |                                          |                 |
             +-----------------------------------------------------+   +---------------+
 hold ------>| lq_tic_seq: windows, decimation, settle count,      |<->| lq_tic_regs   |<--> APB3
             | phases OFFSET, GAIN, SKEW, TRACK, lock, interrupts  |   | registers     |--> irq
             +-----------------------------------------------------+   +---------------+
```

### Features

- Every valid word of 160 samples accepted, no stall, no effect on the
  stream.
- Per-sub-ADC window sums of x, abs(x), abs(x - x_prev) and full-scale
  samples over 2^WINDOW sampled words, with a snapshot that software reads.
- Offset, gain and gain-normalized skew errors, each target minus measured,
  with shifts and one pipelined multiplier stepped over the 16 sub-ADCs.
- Loop accumulators with power-of-two acquisition and tracking steps. The
  common part of the gain and skew updates is removed exactly, so no sub-ADC
  is pinned and the common gain and delay stay where the PHY put them.
- Rails, a rate limit per update (`MAX_STEP` for offset and gain, one code
  for skew) and a hysteresis of half a code in tracking.
- Bring-up sequencer (offset, gain, skew, tracking) from the register reset
  values, a settle count after every update, `hold`, low-signal windows,
  lock detection and interrupts, and manual control of any set of loops.
- In tracking the statistics sample one word in 64, and the engine's register
  toggles drop to 3.2 to 3.6 % of acquisition.
- APB3 register port without wait states, `rst_n` and a soft reset that keeps
  the codes and accumulators, each specified alone.

## Build and test

Verilator 5.052, slang, Verible, Yosys with SymbiYosys and a C++17 compiler
are needed. Synthesis is used for the elaboration check, and the team's tool
flow is described in [tools/README.rst](tools/README.rst).

```
make lint         # Verilator -Wall and slang: equalizer at 160 and 20 lanes,
                  # lq_sd at 320, 32 and 8 lanes, lq_tic at 160, 32 and 8,
                  # and the size checks of lq_sd and lq_tic
make test         # unit benches, models' self-checks and top-level tests of
                  # every block, reduced sizes
make test-full    # unit benches and top-level tests at the shipped sizes
make elab         # elaboration by synthesis: latches, loops, undriven nets
make formal       # proofs of every block
make mutants      # deliberate one-line RTL faults, each against its test
make coverage     # equalizer line and branch coverage and cover points
make sd_coverage  # lq_sd line and branch coverage and cover points
make tic_coverage # lq_tic line and branch coverage and cover points
make converge     # equalizer convergence target on the four channels, 160 lanes
make swing        # equalizer, 2 km with sub-ADC offsets and at reduced swing, 160 lanes
make curve        # equalizer SNR against symbols from cold, block and serial
make toggles      # equalizer register toggles of tracking against acquisition
make channels     # equalizer fixed-coefficient runs on the four channels
make sd_detect    # lq_sd detection targets, 320 lanes
make sd_detect32  # lq_sd detection targets, 32 lanes
make sd_noise_gen # lq_sd noise levels of the detection stimuli (generator)
make tic_theory   # lq_tic PHY model at codes 0 and at the best codes
make tic_acquire  # lq_tic acquisition targets, 160 lanes
make tic_acquire32 # lq_tic acquisition on both sines, 32 lanes
make tic_track    # lq_tic acquisition and tracking targets, 160 lanes
make tic_toggles  # lq_tic register toggles of tracking against acquisition
make tic_with_eq  # lq_tic and lq_eq_dfe on one ADC stream, 80 lanes
make synth        # synthesis for ASAP7: equalizer and lq_tic at 160 lanes,
                  # lq_sd at 320
make pnr          # layout of both equalizer variants at 20 lanes and lq_sd at 32,
                  # netlist checks (PNR_TOPS=lq_sd for lq_sd alone)
```

`make pnr` needs the OpenROAD flow scripts with the ASAP7 platform in
`$FLOW_HOME` and the team tools of [tools/README.rst](tools/README.rst).

Every build goes into `build/`. Each test program ends with a line
`N passed, N failed`. Continuous integration runs `.ci/run`, which calls
`make lint test elab formal mutants coverage sd_coverage tic_coverage
converge20 swing20 toggles20 sd_detect32 tic_acquire32` and sums the
results. A known failure, listed in the
datasheet's known issues, is printed as `KNOWN` and counted neither as passed
nor as failed. `make test` runs the equalizer at 20 lanes (the DFE unit
bench also at 8), lq_sd at 32, 8 and 40 lanes and lq_tic at 32 and 8 lanes.
`test-full`, `converge`, `swing`, `curve`, `toggles`, `sd_detect`, the
lq_tic targets but `tic_acquire32`, and `synth` run outside it at the
shipped sizes of 160 and 320 lanes (`tic_with_eq` at 80), and `pnr` runs outside it at 20 lanes
for both equalizer variants and at 32 lanes for lq_sd, the reduced sizes at
which the blocks are laid out whole.

`.ci/run` gives every target one job per core and runs the targets in
chains. From six cores on there are three: the tests, mutants and coverage in
the first, the proofs, lint, perf runs and elaboration in the second and the
detection runs in the third. Below six cores the detection runs join the
second chain. `make test` runs seed 1 of ffe20 and dfe20 on the coverage
builds, one test per process, and `make coverage` takes those runs, so no
test runs twice.

`.ci/run` from a fresh clone, with an empty `HOME`, took 63 min 25 s on two
cores (`taskset -c 0,1`), with `make test` at 26 minutes and `make mutants`
at 35, and 21 min 11 s on all eight cores of the development machine while
other jobs ran. Both runs ended with 1922 passed, 0 failed, and used about
1 h 57 min of CPU time. They were made before the timing bias assertions
were added to the bound checkers. With them, a run on eight cores took
24 min 1 s and ended with 1922 passed, 0 failed.

## Documents

The datasheets are in [doc/](doc/index.rst) for Lorca-EQ, in
[doc/sd/](doc/sd/index.rst) for Lorca-SD and in [doc/tic/](doc/tic/index.rst)
for Lorca-TIC: design, interface and register map, results, verification
plan, design review and known issues, and the channel model of the
equalizer. Software sees the blocks through `sw/lq_eq_regs.h`,
`sw/lq_sd_regs.h` and `sw/lq_tic_regs.h`.

## Results

### Lorca-EQ

The following figures were measured on the current RTL. Each row names the
make target that measured it and the lane count.

| Result                                               | Target                        | Value                                                                |
|------------------------------------------------------|-------------------------------|----------------------------------------------------------------------|
| Lint, both variants at 160 and 20 lanes              | `make lint`                   | clean (Verilator `-Wall`, slang as Verilog-2005)                     |
| Top-level tests, 20 lanes, seeds 1 and 2             | `make test`                   | 337 passed, 0 failed, model self-check included                      |
| Top-level tests, 160 lanes, seeds 1 and 2            | `make test-full`              | 257 passed, 0 failed, model self-check included                      |
| Top-level tests in the second simulator, 20 lanes    | `make test`                   | 83 and 85 passed, 0 failed                                           |
| FFE, DFE, adaptation and reset synchronizer unit testbenches | `make test`, `make test-full` | all pass at 20 lanes (DFE also at 8) and at 160 lanes |
| Bring-up on the two pulse tests, lock point about 10 codes from 64 | `make test`, `make test-full` | both pulses lock on both variants at 20 and 160 lanes, no rail (`lq_eq_ffe` code 75 to 76, `lq_eq_dfe` code 52 on the pre-cursor pulse) |
| Latency `lq_eq_ffe` with P-symbol tail (limit 10)    | `make test`                   | 6 cycles (5 per word on gapped streams)                              |
| Latency `lq_eq_dfe` with P-symbol tail (limit 16)    | `make test`                   | 9 cycles (8 per word on gapped streams)                              |
| Proofs at 8 and 20 lanes                             | `make formal`                 | 22 of 22 equalizer tasks pass (DFE prefix, commits, tags and h1 offsets, adaptation tokens and commits, sequencer bound, restart and timing bias, APB) |
| Elaboration: latches, loops, undriven nets           | `make elab`                   | none, both variants at 160 and 20 lanes                              |
| One-line RTL faults caught by their tests            | `make mutants`                | 33 of 36 killed, 2 waived as equivalent, M72 proved equivalent at LANES 2 and 8 (`make mut_equiv`) |
| Line and branch coverage of the RTL, 20 lanes        | `make coverage`               | `lq_eq_ffe` 99.9 % and 98.9 %, `lq_eq_dfe` 99.9 % and 99.0 % (limit 90 %), 41 of 41 cover points |
| Convergence from reset values within 2^21 symbols    | `make converge`               | 8 of 8 runs meet the target at 160 lanes, closest 2 km `lq_eq_ffe` 0.18 dB above the SNR limit with an SER ratio of 1.69 |
| Convergence from reset values, 20 lanes              | `make converge20`             | 8 of 8                                                               |
| 2 km with offsets and at 0, -6 and -10 dB swing      | `make swing`                  | 8 of 8 at 160 lanes, `lq_eq_dfe` at -10 dB 17.94 dB (limit 17.79), SER ratio 1.85 |
| -6 and -10 dB swing, 20 lanes                        | `make swing20`                | 4 of 4                                                               |
| Tracking toggles against acquisition (limit 60 %)    | `make toggles`                | 53.2 % to 54.0 % at 160 lanes, every channel and four gated taps     |
| Tracking toggles against acquisition, 20 lanes       | `make toggles20`              | 17.8 % to 18.3 %                                                     |
| Fixed-coefficient SNR loss against serial, 20 lanes  | `make channels`               | 8 of 8, 0.02 to 0.15 dB                                              |
| Synthesis at 160 lanes, ASAP7 slow corner, 3.011 ns  | `make synth`                  | `lq_eq_ffe` 432,576 cells, `lq_eq_dfe` 491,649 cells, clock met by 9 and 21 ps (estimate) |
| Layout at 20 lanes, WC and BC corners, 3.011 ns      | `make pnr`                    | both variants routed, 0 DRC, worst setup 170.0 ps, worst hold 9.3 ps |
| Routed netlists against the RTL, 20 lanes            | `make pnr`                    | proved in two steps with the rule against clock and clear pulses, cut at the reset synchronizer, which is proved alone |
| Synthesized netlist from X and in one test, 20 lanes | `make pnr`                    | pass, both variants                                                  |

The convergence runs, the curve of SNR against symbols, the toggle runs and
the layout are described with every figure in
[doc/results.rst](doc/results.rst), and the limitations in
[doc/known_issues.rst](doc/known_issues.rst). Timing at 160 lanes is the
synthesis estimate at the slow corner, because only the 20-lane size is laid
out. Rows that name 160 lanes, and `make converge`, `swing`, `curve`,
`toggles` and `synth`, come from the shipped size; `make pnr`, `coverage`,
`channels` and the targets ending in 20 run at 20 lanes.

### Lorca-SD

The following figures were measured on the current RTL. Each row names the
make target that measured it and the lane count.

| Result                                                | Target                      | Value                                                              |
|-------------------------------------------------------|-----------------------------|--------------------------------------------------------------------|
| Lint at 320, 32 and 8 lanes, and the size check       | `make lint`                 | clean (Verilator `-Wall`, slang as Verilog-2005), 5 illegal sizes refused |
| Top-level tests, 40, 32 and 8 lanes, seeds 1 and 2   | `make test`                 | 326 passed, 0 failed, every output and APB cycle against the model |
| Top-level tests, 320 lanes, seeds 1 and 2             | `make test-full`            | 10 passed, 0 failed                                                |
| Top-level tests in the second simulator, 8 and 32 lanes | `make test`               | 55 and 54 passed, 0 failed                                         |
| Model self-check, span tree bench, serial detector check | `make test`              | 632, 16 and 10 passed, 0 failed                                    |
| Latency with the tail cycle, 320 and 32 lanes (limit 12) | `make test`              | 11 cycles (10 port to port)                                        |
| Proofs at 8 lanes                                     | `make formal`               | 5 of 5 tasks pass (span products and tags unbounded; fold from matrices, from branch metrics and against the serial recursion bounded at reduced metric widths) |
| Elaboration: latches, loops, undriven nets            | `make elab`                 | none, 320 and 32 lanes                                             |
| One-line RTL faults caught by their tests             | `make mutants`              | rows M41 to M70: 28 killed, 2 waived as equivalent (M45, M58) |
| Line and branch coverage of the lq_sd RTL, 32 and 8 lanes | `make sd_coverage`      | 100 % and 100 % (limit 90 %), 29 of 29 cover points               |
| Detection, frozen and adaptive, 32 lanes              | `make sd_detect32`          | 12 of 12 runs meet the targets, ratios 0.995 to 1.242; 2 km has no operating point (4 known) |
| Detection, frozen and adaptive, 320 lanes             | `make sd_detect`            | 12 of 12 runs meet the targets, ratios 0.985 to 1.190; 2 km as at 32 lanes |
| Synthesis at 320 lanes, ASAP7 slow corner, 3.011 ns   | `make synth`                | 1,503,680 cells, 134,824 flip-flops, clock met by 65 ps (estimate) |
| Layout at 32 lanes, WC and BC corners, 3.011 ns       | `make pnr`                  | routed, 0 DRC, worst setup 462.2 ps, worst hold 9.5 ps             |
| Routed netlist against the RTL, 32 lanes              | `make pnr`                  | proved in two steps with the rule against clock and clear pulses, cut at the reset synchronizer, which is proved alone |
| Synthesized netlist from X and in one test, 32 lanes  | `make pnr`                  | pass (`stream_random`, seed 1)                                     |

This is version 1.0 of Lorca-SD (`VERSION` major 1, minor 0). The detection
runs, with every stimulus and precoding case, the proofs, the synthesis and
the layout are described in [doc/sd/results.rst](doc/sd/results.rst). The
2 km stimulus and the checks not run are listed in
[doc/sd/known_issues.rst](doc/sd/known_issues.rst). `make sd_detect` and
`make synth` ran at 320 lanes, and `make pnr PNR_TOPS=lq_sd`
at 32 lanes. Timing at 320 lanes is the synthesis estimate, because only the
32-lane size is laid out. The other rows name their lane count.

### Lorca-TIC

The following figures were measured on the current RTL. Each row names the
make target that measured it and the lane count.

| Result                                                | Target                      | Value                                                              |
|-------------------------------------------------------|-----------------------------|--------------------------------------------------------------------|
| Lint at 160, 32 and 8 lanes, and the size check       | `make lint`                 | clean (Verilator `-Wall`, slang as Verilog-2005), 5 illegal sizes refused |
| Top-level tests, 32 and 8 lanes, seeds 1 and 2        | `make test`                 | 32 passed, 0 failed per size and seed, every cycle against the model, with the bound checkers |
| Top-level tests, 160 lanes, seeds 1 and 2             | `make test-full`            | 32 passed, 0 failed per seed                                        |
| Top-level tests in the second simulator, 8 and 32 lanes | `make test`               | 32 and 32 passed, 0 failed                                          |
| Model self-check, statistics unit bench              | `make test`                 | 133 and 24 passed, 0 failed                                         |
| Proofs at 8 lanes and 4 sub-ADCs                      | `make formal`               | 4 of 4 tasks pass: window sums (bounded, 12 cycles), code steps (bounded, 4 cycles from a free state), accumulator sums (bounded, 9 cycles, 4 lanes, reset steps), settle count (unbounded) |
| Elaboration: latches, loops, undriven nets            | `make elab`                 | none, 160 and 32 lanes                                              |
| One-line RTL faults caught by their tests             | `make mutants`              | rows M74 to M103: 26 killed, 2 proved equivalent from reset (M81, M82), 2 waived (M75, M88) |
| Line and branch coverage of the lq_tic RTL, 32 and 8 lanes | `make tic_coverage`    | 100 % and 100 % (limit 90 %), 32 of 32 cover points                 |
| Acquisition from codes 0 in 2^26 samples, 4 stimuli x 4 seeds | `make tic_acquire`  | 16 of 16 meet the targets at 160 lanes: sines -0.16 to +0.02 dB SNDR (limit -0.5), channels -0.03 to -0.07 dB equalized SNR (limit -0.2) against the best codes |
| A further 2^26 samples in TRACK                       | `make tic_track`            | 32 of 32 checks at 160 lanes, worst -0.27 dB (sine at 0.41 fs)      |
| Acquisition on both sines, 32 lanes                   | `make tic_acquire32`        | 2 of 2, -0.01 and -0.33 dB                                          |
| Tracking toggles against acquisition (limit 5 %)      | `make tic_toggles`          | 3.24 % to 3.55 % at 160 lanes, seed 1 of every stimulus             |
| Engine and `lq_eq_dfe` on one stream, 2 km            | `make tic_with_eq`          | 80 lanes: 6 of 6 checks, equalizer SNR 18.31 dB (limit 18.22) and SER 2.02e-4 (limit 2.05e-4) |
| Synthesis at 160 lanes, ASAP7 slow corner, 3.011 ns   | `make synth`                | 59,705 cells, 11,235 flip-flops, clock met by 21 ps (estimate)      |

The PHY model, the stimuli, the best codes and every run are described in
[doc/tic/results.rst](doc/tic/results.rst). The layout that has not been
made and the limitations are listed in
[doc/tic/known_issues.rst](doc/tic/known_issues.rst).
