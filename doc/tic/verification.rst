========================
 Lorca-TIC verification
========================

1. Models and testbenches
=========================

Lorca-TIC is checked against a bit-exact transaction-level model in C++
(``dv/tic/model``), written from the `Interface <interface.rst>`__ without
the RTL bodies. It holds the window state, the statistics, the estimation and
loop arithmetic of section 5, the sequencer, both resets and the register
file, and it gives the trim buses, ``irq``, ``pready``, ``prdata`` and
``pslverr`` of every cycle. ``make tic_model_test`` checks its arithmetic
against 133 cases worked by hand from the interface.

The top-level harness (``dv/tic/tb``) drives ``lq_tic`` through Verilator
with assertions on, starts every run from random register contents, and
compares every output with the model in every cycle. It is built at three
sizes, given in the following table.

======  =====  =======  =================================================
Build   LANES  SUBADCS  Run by
======  =====  =======  =================================================
tic8    8      4        ``make test`` (seeds 1 and 2), second simulator
tic32   32     16       ``make test`` (seeds 1 and 2), second simulator
tic160  160    16       ``make test-full`` (seeds 1 and 2)
======  =====  =======  =================================================

The statistics unit has a testbench of its own (``make tic_stats_unit``),
which drives ``lq_tic_stats`` through its unit boundary and compares every
snapshot and ``stat_snap`` with a direct C++ sum of the window's samples, in
12 cases at 32 and 8 lanes (at 160 lanes under ``make test-full``). The
reset synchronizer ``lq_reset_sync``, shared with the other Lorca blocks, has
a testbench of its own as well (``make reset_unit``, part of ``make test``).
It makes every subset of the synchronizer's flip-flops take the release of the
pin reset one edge late and checks that ``rst_n`` and ``soft_rst_n`` still
rise on the same edge, and it checks assertion by the pin reset, the timing
of software reset pulses and a random run of both resets. The PHY model, the
theory check and the target runs are described in `Results
<results.rst>`__.

2. Tests
========

Each top-level test runs at both per-landing sizes on two seeds and compares
every cycle with the model. The tests are grouped in the following table.

==================  ===========================================================
Group               Tests
==================  ===========================================================
Registers           ``regs_reset_values``, ``regs_access_rules``
Sequencer           ``seq_bringup``, ``seq_phase_skip``, ``seq_manual_loops``,
                    ``seq_lock``, ``seq_lock_saturation``
Loop signs          ``sign_offset``, ``sign_gain``, ``sign_skew``: one
                    sub-ADC's offset, gain or delay moved alone, its code must
                    move the other way
Review cases        ``review_tic2``, ``review_tic3``
Corner cases        ``corner_full_scale``, ``corner_valid_gap``,
                    ``corner_hold_last_word``, ``corner_hold_after_last``,
                    ``corner_hold_estimate``, ``corner_low_signal``,
                    ``corner_rail_offset``, ``corner_rail_gain``,
                    ``corner_rail_skew``, ``corner_code_write``,
                    ``corner_window_write``, ``corner_w1c_set``,
                    ``corner_run_clear_update``, ``corner_soft_reset_update``,
                    ``corner_snapshot_timing``, ``corner_window_max``,
                    ``corner_decimate_max``
Resets and random   ``reset_soft_traffic`` and ``reset_hard_traffic`` (each
                    reset in mid-traffic with non-zero accumulators, and an
                    APB access in the first cycle after it ends),
                    ``random_long``
==================  ===========================================================

``make test`` gave 32 passed, 0 failed for each of tic8 and tic32 on seeds 1
and 2, and ``make test-full`` the same for tic160 on both seeds, with the
bound checkers of section 3. On the second simulator tic8 and tic32 passed 32
of 32 on seed 1 (``make test-alt``, part of ``make test``).

3. Proofs and bound checkers
============================

The invariants of the engine are written twice: as concurrent assertions in
bound checkers (``rtl/sva/lq_tic_*_sva.sv``), which run in every top-level
test in both simulators, and as SymbiYosys proofs (``make tic_formal``) on
harnesses in plain SystemVerilog. The claims and their sizes are given in the
following table.

.. list-table::
   :header-rows: 1
   :widths: 30 25 45

   * - Claim
     - Checker
     - Proof
   * - A snapshot holds the exact sums of its window's sampled words, with
       discards and valid gaps, and appears five cycles after the last word
     - ``lq_tic_stats_sva``
     - ``stats``: ``lq_tic_stats`` at 8 lanes and 4 sub-ADCs with free words
       and sampling, from reset, bounded to 12 cycles (windows of up to six
       words and their snapshot)
   * - A code moves only in the cycle after its code step or a code write,
       by at most ``MAX_STEP`` (offset, gain) or one code (skew), and never
       to -64
     - ``lq_tic_loop_sva``
     - ``loop_codes``: ``lq_tic_loop`` and ``lq_tic_trim`` at 8 lanes and 4
       sub-ADCs from a free state at the update decision, with free limited
       accumulators, slots and codes, bounded to 4 cycles
   * - An applied update keeps the sum of the gain accumulators and the sum
       of the skew accumulators unless one of them is at a rail
     - ``lq_tic_loop_sva``
     - ``loop_sums``: the same units at 4 lanes and 2 sub-ADCs over a whole
       error stream, wait and decision from free limited accumulators, with
       the steps at their reset values, bounded to 9 cycles
   * - No word is sampled outside COLLECT or before ``SETTLE`` words since
       the last code change, ``hold`` or stop, and the update is decided in
       ESTIMATE at its cycle
     - ``lq_tic_seq_sva``
     - ``settle``: ``lq_tic_seq`` at 8 lanes and 4 sub-ADCs with free
       inputs, unbounded by k-induction
   * - ``pready`` follows the synchronized reset, ``prdata`` and
       ``pslverr`` are 0 outside a completing access, and no code is
       written while ``RUN`` is 1
     - ``lq_tic_apb_sva``
     - none

Each proof was checked once against a deliberate fault on a copy of the RTL
(a full-scale flag missing, a common gain part off by one, a skew step of
two, a settle count one word short), and each failed on it. ``loop_sums`` does
not finish with free steps, whose shifts the solver cannot take apart in
practical time at 4 sub-ADCs, so the steps are held at their reset values
there, and free steps are checked by the bound checker in simulation only. The code
step checker compares with registered copies of the previous cycle, because
the same checks written with ``$past`` inside the per-sub-ADC generate scopes
failed on legal code steps in Verilator at 32 lanes.

4. Coverage
===========

``make tic_coverage`` builds ``lq_tic`` at 32 lanes with 16 sub-ADCs and at
8 lanes with 4 sub-ADCs with line and branch coverage and the cover
properties. It runs every top-level test alone on seed 1 and compares the
line and branch coverage of the ``rtl/lq_tic*.v`` files with 90 % for each
size and for the union of both. The shared leaves ``lq_reset_sync`` and
``lq_adapt_sum`` and the bound checkers are not part of the figures. A line
that cannot run is listed in ``dv/tic/coverage/exclusions.tsv`` with its
reason, and a listed line or branch arm that runs fails the check. The table
holds one line, the clip of the settle count at 255. The count leaves SETTLE
as soon as it reaches ``SETTLE``, which is at most 255 and cannot change while
``RUN`` is 1, so the clip never acts.

The cover points are the checkers of ``rtl/sva/lq_tic_cover_sva.sv``, bound
from ``rtl/sva/lq_tic_bind.sv``. Each is a single-cycle expression counted
from the first reset, and ``dv/tic/coverage/cover_tests.tsv`` names the test
that must reach it at both sizes. A point that is missed, or not reached by
its named test, fails the check. The points are listed in the following
table.

==============================  ===============================================  ============================
Point                           Condition                                        Test
==============================  ===============================================  ============================
``c_idle_to_settle``            window state IDLE to SETTLE                      ``seq_bringup``
``c_settle_to_collect``         SETTLE to COLLECT                                ``seq_bringup``
``c_collect_to_estimate``       COLLECT to ESTIMATE                              ``seq_bringup``
``c_estimate_to_settle``        ESTIMATE to SETTLE at the end of the timer       ``seq_bringup``
``c_settle_to_idle``            SETTLE to IDLE                                   ``seq_bringup``
``c_collect_to_idle``           COLLECT to IDLE                                  ``corner_code_write``
``c_estimate_to_idle``          ESTIMATE to IDLE                                 ``corner_run_clear_update``
``c_collect_to_settle_hold``    COLLECT to SETTLE by ``hold``                    ``corner_hold_last_word``
``c_estimate_to_settle_hold``   ESTIMATE to SETTLE by ``hold``                   ``corner_hold_estimate``
``c_phase_offset``              update applied in OFFSET                         ``seq_bringup``
``c_phase_gain``                update applied in GAIN                           ``seq_bringup``
``c_phase_skew``                update applied in SKEW                           ``seq_bringup``
``c_phase_track``               update applied in TRACK                          ``seq_bringup``
``c_phase_manual``              update applied in MANUAL                         ``seq_manual_loops``
``c_phase_skipped``             start in a phase after OFFSET                    ``seq_phase_skip``
``c_decimated_sample``          word sampled in a tracking window with
                                ``DECIMATE`` above 1                             ``corner_decimate_max``
``c_valid_gap_window``          word after a valid gap inside a window           ``corner_valid_gap``
``c_discard_hold``              window discarded by ``hold``                     ``corner_hold_last_word``
``c_discard_run``               window discarded by ``RUN`` at 0                 ``corner_code_write``
``c_cancel_hold``               update cancelled by ``hold``                     ``corner_hold_estimate``
``c_cancel_run``                update cancelled by ``RUN`` at 0                 ``corner_run_clear_update``
``c_low_signal_window``         low-signal window decided                        ``corner_low_signal``
``c_lock_rise``                 lock count reaching ``LOCK_WINDOWS``             ``seq_lock``
``c_rail_offset``               offset rail after an update                      ``corner_rail_offset``
``c_rail_gain``                 gain rail after an update                        ``corner_rail_gain``
``c_rail_skew``                 skew rail after an update                        ``corner_rail_skew``
``c_code_write_accepted``       code write accepted                              ``corner_code_write``
``c_code_write_refused``        code write refused with ``pslverr``              ``corner_code_write``
``c_w1c_meets_set``             W1C clear and hardware set of one bit            ``corner_w1c_set``
``c_full_scale_sample``         sampled word with a sample at -64 or +63         ``corner_full_scale``
``c_soft_reset_estimate``       soft reset written in ESTIMATE                   ``corner_soft_reset_update``
``c_soft_reset_code_step``      soft reset written in the cycle an update is
                                applied                                          ``corner_soft_reset_update``
==============================  ===============================================  ============================

No point covers a code write accepted in the cycle in which an update moves
the codes (`Interface <interface.rst>`__, section 10). Its access cycle would
have to follow the access cycle that clears ``RUN`` directly, and every APB
transfer has a setup cycle, so the two requests cannot meet at the port.

The figures of ``make tic_coverage`` are given in the following table. All
32 tests passed at both sizes in that run.

=============  ====================  ====================  ============
Size           Lines                 Branches              Cover points
=============  ====================  ====================  ============
tic32          100 % (601 of 601)    100 % (238 of 238)    32 of 32
tic8           100 % (601 of 601)    100 % (238 of 238)    32 of 32
both merged    100 % (601 of 601)    100 % (238 of 238)    32 of 32
=============  ====================  ====================  ============

5. Mutants
==========

Rows M74 to M103 of ``dv/mutants/mutants.tsv`` are deliberate one-line faults
drawn by ``make mutants_draw_tic`` (seed ``lorca-tic-1``) over the lq_tic
units, a control line and a datapath line from each unit in turn, 15 in
control logic. ``make mutants`` applies each to a copy of the RTL and runs its
test: the statistics unit bench for the lq_tic_stats rows, the refused sizes
of ``make lint-tic-sizes`` and then the top-level tests for the top's size check, and
the tic8 and tic32 top-level tests for the others. The top-level tests run
one size at a time in that order, on seed 1, and the first failing size kills
the fault, so a survivor has passed both. A failure of a bound checker counts
as a failure of its test.

A survivor is killed by a new test, proved equal to the unmutated design or
waived with its reason in ``dv/mutants/waivers.tsv``, at most two for the
block. The register-matched proof of ``make mut_equiv`` cannot show a fault in
a reset value, because such a fault changes the register's next-state
function. ``make mut_miter`` therefore proves a row of
``dv/mutants/miter.tsv`` on a miter of the unmutated and the mutated unit,
whose copies leave reset together and then share every input, with ``abc
pdr`` in SBY. The proof holds for every reachable state of the unit at the
sizes given in the table, and ``make mutants`` counts such a survivor as
passed only when its proof passes again.

``make mutants`` gave the results in the following table for the Lorca-TIC
rows.

=======================================  ======  ======  ===========  ==========
Catching test                            Faults  Killed  Proved       Waived
=======================================  ======  ======  ===========  ==========
Top-level tests, tic8 then tic32         25      22      1 (M82)      2 (M75,
                                                                      M88)
Statistics unit bench                    4       3       1 (M81)      0
Refused sizes, then top-level tests      1       1       0            0
All                                      30      26      2            2
=======================================  ======  ======  ===========  ==========

The two waived rows and the two proved rows change a reset value that is
never read. M75 and M88 give the held tracking flag and the held ``WINDOW`` of
``lq_tic_seq`` another reset value, and the first cycle of every window loads
both before they are read. M81 sets the last-word flag of the statistics
input stage at reset, which is read only together with its valid flag. M82
sets the first valid flag of the loop update at reset, which then passes
update registers that hold 0 to sums and slots that hold 0. ``make
mut_miter`` proves M81 and M82 equal from reset at LANES 2 and SUBADCS 2.
