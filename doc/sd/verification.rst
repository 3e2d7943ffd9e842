=========================
 Lorca-SD verification
=========================

1. Models
=========

Two models check the RTL. The transaction-level model (``dv/sd/model``) is a
bit-exact, cycle-based C++ model of ``lq_sd`` at its ports, written from the
`Interface <interface.rst>`__ alone. It follows the bracketing and tie order
of section 3, so it matches the RTL in every case, ties included, and it
models the resets, the APB port, the reference sets and adaptation, the
monitor and the PRBS31 checker cycle by cycle. Its detection core decides one
word from its samples, set and carry, and is used alone by the detection
runs. ``make sd_model_test`` checks the model against small independent
computations: hand-worked min-plus products, exhaustive search over every
path of BLOCK 4 windows, noiseless 1+D streams at 32 to 320 lanes, the tie
case of the design review (case SD2), register resets and ``pslverr`` cases,
commit, hold and tracking timing, saturation and the monitor windows.

The serial detector (``dv/sd/detect``) is a double-precision Viterbi
detector with the squared-difference metric, the same reference levels and
full-length traceback. It keeps every survivor of a run and traces back once
from the best final state, with ties at the lowest index. ``make
sd_serial_check`` checks it on noiseless input, on three tie cases and
against exhaustive search.

2. Stimuli
==========

The detection runs use three stimuli, each with and without a 1/(1+D) mod 4
precoder at the transmitter. Data symbols come from the team's PRBS31 source,
and symbol errors are counted on the data after the decode, for the block and
the serial detector alike.

=========  ====================================================================
Stimulus   Samples
=========  ====================================================================
ideal      16 x (A[a(n)] + A[a(n-1)]) plus white Gaussian noise, rounded and
           clipped to 8 bits
eye80      the same with PAM4 levels -3, -0.857, 0.857 and 3, so the inner eye
           is 80 % of the outer ones
500m, 2km  the optical channel model at 106.25 GBd on its 500 m and 2 km
           settings, thermal noise added at the receiver, equalized to the
           1+D target by a 15-tap double-precision FFE (least squares on a
           noise-free run) and rounded to 8 bits
=========  ====================================================================

``make sd_noise_gen`` finds, for each stimulus and precoding case, the noise
at which the serial detector reaches a symbol error rate of 1e-4 over 2^22
symbols, by bisection on a fixed seed, and writes
``dv/tests/cases/sd_noise_levels.txt``. The true conditional mean of every
transition is analytic for the first two stimuli and measured on each run for
the optical one. The serial detector uses the means, and the block's frozen
runs use them rounded to 8 bits.

3. Top-level tests
==================

The harness (``dv/sd/tb``) drives the verilated top and the model with the
same pins in every cycle and compares ``dec_valid``, ``dec_data``,
``prdata``, ``pready`` and ``pslverr`` in every cycle. It starts from random
initial state, with assertions on, a cycle watchdog, ``rst_n`` changed
between clock edges and both blocking and split APB transfers. ``make
sd_tb_test``, part of ``make test``, runs every test on seeds 1 and 2 at 32
lanes (sd32), at 8 lanes with BLOCK 4 (sd8) and at 40 lanes with BLOCK 8 and
10 adaptation lanes (sd40, a two-level tree and an adaptation sum with unused
leaves). ``make test-full`` runs the tests that need the shipped size at 320
lanes (sd320) on both seeds, outside the per-landing checks. The tests are
listed in the following table.

============================  =================================================
Test                          Stimulus and check
============================  =================================================
``stream_random``             1+D PAM4 with noise and random bytes, random gaps
``stream_hold_toggle``        ``hold`` toggled under adaptation
``corner_full_scale``         +127 and -128 on every lane
``precode_switch``            ``PRECODE`` switched between valid words
``sd1_back_to_back``          continuous stream, block 0 against the carry
``sd1_gapped``                gaps around every word, the tail waiting
``sd1_carry_change``          a decision chain that changes in the carried
                              half-block h(-1)
``sd2_all_equal``             every sample equal, every window tied
``sd2_tie_rich``              few distinct sample values, many ties
``sd3_commit_consecutive``    ``COMMIT_INTVL`` 1 in acquisition, commits on
                              consecutive words, sets read back
``sd4_latency``               latency and lane alignment on a clean line
``sd5_adapt_lanes``           every rotation in turn, error power per rotation
                              and the final shadow set
``adapt_hold_commit``         adaptation and software commits in the cycle
                              ``hold`` rises, and with ``hold`` high
``adapt_shadow_refusal``      shadow writes and commits refused while busy,
                              pending or in the datapath reset, and the
                              16-cycle drain
``adapt_tracking``            tracking mode, every 64th word
``adapt_intvl_zero``          ``COMMIT_INTVL`` 0 with updates
``adapt_saturation``          ``STEP_ACQ`` 11 into both accumulator rails
``monitor_err_power``         windows, snapshot and high-word copy, a window
                              above 2^32
``monitor_windows_wrap``      ``ERR_WINDOWS`` wrapping after 2^16 windows
``monitor_prbs``              precoded PRBS31 with inverted bits, lock, count,
                              clear and ``EN``
``regs_reset_values``         every register after ``rst_n``
``regs_read_write``           every writable field
``regs_pslverr``              every ``pslverr`` rule
``regs_random``               random accesses under traffic
``reset_rst_n_traffic``       ``rst_n`` under traffic with non-zero
                              accumulators, access in the first cycle after
``reset_rst_n_in_dp_reset``   ``rst_n`` while the datapath reset is active
``reset_dp_traffic``          ``CTRL.DP_RESET`` under traffic, access in the
                              first cycle after
``reset_dp_short``            datapath resets of 0 to 2 cycles between writes
============================  =================================================

Several tests also check values worked out from the specification alone:
register resets, the ``pslverr`` rules, the drain of ``BUSY``, the latency
and lane alignment on a clean line, the decided chain in the carried
half-block, the error power of each rotation and a PRBS31 reference checker in
which each inverted bit counts three times. ``make test-alt`` runs the sd8 and
sd32 tests in the second simulator.

A further 28 tests (``probe_*``, in ``lq_sd_tests_probe.cpp``) were written
from this document set and the ports of the top alone, without the RTL. They
place register writes and reads cycle by cycle around the point where each
takes effect (``PRECODE``, ``ADAPT``, ``COMMIT_INTVL``, ``ERR_WINDOW``,
commits and reads), run both resets against words in flight and accesses at
their edges, drive metrics near the top of their widths, sweep the PRBS lock
threshold and ``PRBS_CTRL.EN`` around words in flight, and mix every kind of
control at random under traffic (``probe_storm``). Their expected values come
from the model and from the interface text.

4. Unit benches and proofs
==========================

The span tree has a bench of its own (``make sd_tree_unit``) that compares
every half-block matrix, metrics and survivors, with an independent C++
min-plus reference in the specified bracketing, at LANES 32 with BLOCK 32 and
at LANES 8 with BLOCK 4, on random, tie-rich, all-equal and full-scale
metrics with valid gaps.

The reset synchronizer ``lq_reset_sync``, shared with the other Lorca blocks,
has a bench of its own (``make reset_unit``, part of ``make test``). It makes
every subset of the synchronizer's flip-flops take the release of the pin
reset one edge late and checks that ``rst_n`` and ``soft_rst_n`` still rise on
the same edge. It also checks that the pin reset asserts both outputs at
once, the timing of software reset pulses, and a random run of both resets
against a reference of that timing.

``make sd_formal`` runs the proofs with SymbiYosys at LANES 8, BLOCK 4. The
tasks are listed in the following table.

===============  =============================================================
Task             Property
===============  =============================================================
``tree``         every half-block matrix equals the bracketed product of its
                 step matrices, ties included, for free branch metrics
                 (k-induction, depth 4, unbounded)
``tag``          valid and tag pass unchanged through tree and decision
                 (k-induction, depth 8, unbounded)
``fold``         the decision unit alone, from free half-block matrices and
                 survivors: the decided path, completed by its best warm-up
                 and tail, costs no more than any free state sequence through
                 the window matrices, and its survivors are those of the
                 chosen entries (bounded, 8 cycles: reset, a first word on the
                 cleared carry and a second word on a real carry, with and
                 without a gap)
``fold_path``    tree and decision from free branch metrics: the decided
                 symbols, with their best warm-up and tail, cost no more than
                 any free path of the window (bounded, 7 cycles)
``fold_serial``  tree and decision from free branch metrics: the decided cost
                 equals the least window cost of a serial add-compare-select
                 recursion, and where one path reaches it the decisions equal
                 the recursion's traceback (bounded, 11 cycles, on the word in
                 C1 in cycle 6, which is the first word after reset or
                 follows one from cycle 1)
===============  =============================================================

Free inputs of a bounded check are universally quantified, so the fold tasks
show that the decided path has the least window cost for every input, and
since it is a path of the window that cost is reached. Where exactly one path
reaches the least cost, the decided path is that path, and a serial
recursion with full traceback returns it too, so the decisions agree (design
review, case SD2). The ``fold`` task holds each matrix metric to 2 bits and
the ``fold_path`` and ``fold_serial`` tasks each branch metric to 1 bit,
because the solver stalls on wider comparisons of sums. Wider values are
covered by the fold checker in simulation.

The recursion of ``fold_serial`` keeps the forward and backward metrics of
every position of the window and traces back from the least end metric,
taking the lowest predecessor on ties. It flags one least-cost path when
every position has exactly one state through which the least cost is
reached. The decided cost is the forward metric into the first decided
state, plus the decided steps and the backward metric out of the last one.
Asserted as one equality of two networks of minimums, the claim is not
proved in practical time by yices, bitwuzla, boolector, btormc or abc pdr,
so the harness asserts bounds that each follow a single path, one group per
cycle, and the solver keeps each proved group as a fact. The groups are
listed in the following table.

=====  =====================================================================
Cycle  Bounds on the checked word
=====  =====================================================================
6      the least cost is not above the decided cost
7      the traceback costs the least cost, and no decided state has a least
       cost through it above the decided cost
8      the least cost through the traced states never falls from one
       position to the next and ends at the least cost
9      the decided cost is not above the traceback cost
10     the claims, on the held values
=====  =====================================================================

With branch metrics of 2 bits the group of cycle 6 is not proved in
practical time either.

The bound checkers run in both simulators in every top-level test.
``lq_sd_datapath_sva`` checks valid and tag through the stages and that the
carry loads only on valid words, with the right value. ``lq_sd_fold_sva``
recomputes each block's window with a serial recursion over the half-block
matrices and checks the decided cost and, where the least cost is reached by
one path, the decisions. ``lq_sd_adapt_sva`` checks the set tags, commit and
pending rules, shadow write refusals and accumulator bounds, and
``lq_sd_apb_sva`` the APB handshake, ``pready`` during reset, the error
rules and the datapath reset timing.

5. Mutants
==========

Rows M41 to M70 of ``dv/mutants/mutants.tsv`` are deliberate one-line faults
drawn by ``make mutants_draw_sd`` over the lq_sd units, 16 in control logic.
``make mutants`` applies each to a copy of the RTL and runs its test: the
span tree bench for the tree and product rows, the size check of ``make
lint`` and the top-level tests for the top's row, and the sd8, sd32 and sd40
top-level tests for the others. The top-level tests run one configuration at
a time in that order, on seed 1, and the first failing configuration kills
the mutant, so a survivor has passed all three. The last run of ``make
mutants`` killed 28 rows. M45 and M58 survive and are waived as equivalent in
``dv/mutants/waivers.tsv``: a cleared warm-up of all ones shifts every state
by the same amount, and the default of the CONFIG read value is overwritten
in every bit.

6. Coverage
===========

``make sd_coverage`` measures line and branch coverage of the lq_sd RTL and
counts the cover points of ``rtl/sva/lq_sd_cover_sva.sv``, each against the
test named in ``dv/sd/coverage/cover_tests.tsv``.

7. Detection runs
=================

``make sd_detect`` (320 lanes, outside the per-landing checks) and ``make
sd_detect32`` (32 lanes, in them) run every stimulus and precoding case at
the noise of ``sd_noise_levels.txt`` over 2^20 + 2^22 symbols. A frozen run
writes the rounded true means to the shadow set, commits them with
adaptation stopped and counts errors over the last 2^22 symbols. An adaptive
run starts from the reset references with adaptation on. Both are compared
with the serial detector on the same samples and window. A case whose serial
error rate is not within a factor of two of 1e-4 has no operating point, and
its lines are marked as such.

8. Netlist checks
=================

``make pnr`` checks the netlists of the block at LANES 32, BLOCK 32 and
ADAPT_LANES 8, as listed in the following table. Every step that cannot run
counts as failed, and the target ends with ``N passed, N failed``.

=========================  ==============================================================
Check                      Pass criterion
=========================  ==============================================================
Layout                     every net routed, no router DRC violation, no negative setup
                           or hold slack at the WC and BC corners
                           (``syn/pnr/pnr_check.py`` on the flow's reports)
Reset synchronizer         equivalence tool, ``lq_reset_sync`` against its RTL,
                           register by register
RTL to synthesized         equivalence tool, the synthesized netlist can replace the
                           RTL reference from a reset of eight clocks (registers
                           free, RTL registers without reset in whatever power-up
                           state serves), guided by the synthesis stages, both cut
                           at ``u_reset_sync``
Synthesized to routed      equivalence tool, register by register
Reset from X               ``syn/lq_sd_gate_reset_tb.v`` on the synthesized netlist in
                           the second simulator, every flop unknown at the start,
                           ``dec_valid``, ``pready``, ``pslverr`` and ``prdata`` (idle
                           bus) known for 64 cycles after the release
Netlist test               ``stream_random`` of the top-level harness (``sd32``) on the
                           synthesized netlist in the second simulator, against the
                           model, seed 1
=========================  ==============================================================

Every equivalence step runs with the tool's rule against pulses on clock
and clear nets. The first step takes the synchronizer outputs as inputs free
of pulses, as the equalizer's flow does, because the tool finds no partner
of its own for a synchronizer output that drives clears when registers are
free (`Known issues <known_issues.rst>`__, section 1). The netlist test runs
without the bound checkers, which name RTL signals.
