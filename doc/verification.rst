=================
 Verification
=================

1. Approach
===========

The block is checked against a transaction-level model written from the
specification (`Interface <interface.rst>`__) by engineers who did not read
the RTL. Expected values come from that model or from an independent
computation in the test, never from the design. Where the model and the RTL
disagree, the specification decides which one is fixed. Every test program
runs on fixed seeds and ends with the line ``N passed, N failed``, and a check
that cannot run counts as failed.

The correctness of the datapath rests on three invariants, each checked by the
means given in the following table.

=============================================  =====================================
Invariant                                      Checked by
=============================================  =====================================
With adaptation frozen, every lane equals the  top-level test against a serial
serial convolution with the same coefficients  convolution written in the test, and
                                               the FFE unit testbench
The prefix DFE equals the serial decision      proof at 8 lanes, DFE unit testbench,
recursion                                      bound checker
No output word mixes two coefficient sets      tag assertions at every stage that
                                               reads a set field, commit tests
=============================================  =====================================

2. Models
=========

The transaction-level model (``dv/model``) is bit-exact. It holds the trims
with the interleave phase, the FFE with its history, the slicer or the serial
DFE recursion with its carry, the Gray map, the coefficient sets with cold
start, commit acceptance and gate evaluation, the register file with access
types and ``pslverr`` rules, the interrupts, the loss-of-signal windows, the
saturation count and both resets. Calibration is modelled cycle by cycle
with the word alignment of section 6.5 of the interface, including the dead
band, the amplitude sum and a run of zero words. The trims are therefore
predicted exactly while they move, and every word of a run is compared. A
``TRIMj`` read while calibration is busy is not compared, because the
specification gives the word from which a correction applies but not the
cycle in which the register shows it. A ``CAL_SHIFT`` write during a run
leaves the trims unknown until the next datapath reset, because whether the
running engine takes the new value is not specified. The bounds that the
calibration tests put on the trims against the injected offsets measure the
estimate, not the model.

Adaptation, timing recovery, the monitor and the sequencer are cycle models
of their units, owned by the top-level model and fed from its words. Each
takes the inputs of one cycle and gives the outputs of that cycle, so a unit
testbench can drive one alone. Adaptation commits go through the same
acceptance as software commits, and the datapath equalizes every later word
with the committed set. Where the specification leaves a cycle open, the
model marks the affected outputs as not compared instead of choosing one
reading. Adaptation and timing outputs become uncompared only when the trims
are unknown while a loop or the sequencer runs. The end of an OFFSET step
follows from the exact end of its calibration, so ``SEQ_LEN_OFFSET`` and
``CAL_WORDS`` can be set freely. A ``SAT_COUNT`` read is compared with the
range that the words in doubt around ``SAT_CLEAR`` allow. The PRBS checker
is exact, with ``PRBS_CTRL.EN`` taken in the output cycle of each word.

The serial equalizer (``dv/channel``) is a double-precision LMS equalizer that
follows equation (1) of Efinger and Speidel, "A Parallel Equalizer for
High-Speed Electronic Dispersion Compensation", section "Conventional Serial
Equalizer Architecture". It is the theory check for the channel runs and sets
the noise level of each channel. The channel model is described in
`Channel model <channel.rst>`__.

3. Harness
==========

The harness (``dv/tb/lq_harness.h``) drives the Verilated top. In every cycle
it calls an ADC source, which returns ``adc_valid`` and the samples, and an
output sink. The APB driver runs the setup and access phases and waits on
``pready`` while the stream keeps running, and it records the cycle of each
access phase, so a test can align a commit with the stream. Each top is built
with assertions enabled and the bound checkers of ``rtl/lq_sva.f``, for
``lq_eq_ffe`` and ``lq_eq_dfe`` at 160 and 20 lanes.

Every flop starts from a random value drawn from the seed of the run, so no
test depends on a value that reset does not set. Before cycle 0 the harness
holds ``rst_n`` low over one rising edge of ``clk``. Flops on the
synchronized resets may start with that reset already low and then see no
reset edge, and this clock edge loads them. Assertions are off for that edge
only, because they would sample the random power-up state. From cycle 0 on,
every cycle is compared with the model and every assertion is checked, and
no cycle is excused.

The bench (``dv/tb/lq_bench.cpp``) can take the ADC words from the channel
model instead of a synthetic signal. The PHY then samples every word at the
phase code that the block drove a set number of words earlier, from 0 to 8,
so the timing loop is closed through the channel. An offset can be added to
the applied code, which moves the best code of the channel, also beyond
either end of the code range. The bench counts the symbol errors of the
output lanes P and up against the transmitted symbols. The noise of each
channel and variant is the level of the noise levels file, at which the
serial equalizer reaches a symbol error ratio of 10^-4.

Each test runs in a process of its own, and the runner starts up to eight at
a time. Tests that need long runs at the channel's pace run at 20 lanes only.

4. Assertions
=============

The bound SystemVerilog checkers in ``rtl/sva`` are listed in the following
table. They are compiled into every top-level test build.

======================  ==================  ========================================
Checker                 Bound to            Checks
======================  ==================  ========================================
``lq_apb_sva``          ``lq_regs``         ``pready`` low exactly during reset,
                                            ``pslverr`` only in an access cycle,
                                            one-cycle strobes on accepted writes
``lq_stream_sva``       ``lq_core``         one output word per input word at the
                                            fixed latency, nothing during reset
``lq_tag_sva``          ``lq_ffe``,         set tag equals word tag, tag steps by
                        ``lq_slicer``,      0 or 1
                        ``lq_dfe``
``lq_coef_sva``         ``lq_coef``         active set changes only with a word,
                                            every accepted commit applied once,
                                            h1 offsets of the set's own h1
``lq_ingress_sva``      ``lq_ingress``      valid pipeline, ``los`` changes only with
                                            its interrupt, saturation count and
                                            calibration run control
``lq_dfe_sva``          ``lq_dfe``          decisions and carry against the serial
                                            recursion, as in the proof, and the
                                            offsets of every word's set against
                                            its h1
``lq_adapt_sva``        ``lq_adapt``        every ring slot read once or discarded,
                                            tracking cadence, pinned main tap,
                                            commit spacing, no commit while halted
``lq_timing_sva``       ``lq_timing``       code steps within ``PHASE_STEP``, no
                                            wrap, held while halted, sticky rails,
                                            detector bias while it acts
``lq_seq_sva``          ``lq_seq``          legal step changes, freeze only after
                                            ``los``, ``DONE`` bits only on completion,
                                            timing bias enable
``lq_monitor_sva``      ``lq_monitor``      lane returns with its word, window
                                            limits, copies only at a window end,
                                            independent PRBS count and lock
``lq_core_sva``         ``lq_core``         no commit request, code change or
                                            accepted shadow write against the run
                                            and halt controls
======================  ==================  ========================================

5. Unit testbenches and proofs
==============================

5.1 Unit testbenches
--------------------

The FFE, the DFE and adaptation have unit testbenches of their own, because
they are the hardest units. The adaptation testbench (``dv/unit/adapt``)
drives ``lq_adapt`` at its ports and compares every output cycle by cycle
with the adaptation part of the model, at 160 and 20 lanes in both
variants, with random controls, software writes and commit responses. Each compares the unit with an independent computation written
in the testbench, at 160 and 20 lanes (and 8 for the DFE), with random data,
valid gaps and reset under traffic. The FFE testbench adds full-scale samples
with extreme coefficients, so that both the sum and z saturate, random gate
patterns and a check that gated operands do not toggle. The DFE testbench adds
a decision flip in the last lane that changes the carry on every word.

The reset synchronizer ``lq_reset_sync``, which the three Lorca blocks share,
has a testbench of its own (``dv/unit/reset``, ``make reset_unit``). It finds
the flip-flops of the synchronizer through VPI and lets every subset of them
take the release of ``rst_n`` one edge late, with ``rst_n`` rising at three
points of the clock period and the software reset bit in three states. Both
outputs must rise on the same edge, the second after the release or one edge
later. It also checks the assertion of both outputs with ``rst_n`` at any
time, the software reset timing of section 4 of the interface, and a random
run of 200,000 cycles against a reference of those rules.

5.2 Proofs
----------

The proofs run with SymbiYosys under ``make formal``. Each harness drives the
units at their ports from free inputs, constrained only by the rules of the
specification, and compares them with a reference written in plain Verilog
in the harness. Every proof task is unbounded, by k-induction or by PDR, and
each has a cover task that reaches its main cases. No design logic is cut
by hand. Logic that no property reads, such as the adaptation datapath, is
removed by synthesis before the proof.

The DFE proof (``dv/formal/dfe``) shows at 8 lanes that the
decisions and the corrected samples of ``lq_dfe`` equal the serial decision
recursion carried across words, with each corrected sample formed as
floor(z - h1 x A) at the scale of h1 and shifted down. The inputs are
free: z values, adjusted thresholds and h1 change on every word, with
arbitrary valid gaps and reset. The h1 offsets of a word's set are assumed
to be ceil and floor of its h1 times 1 and 3, which the coefficient proof
shows for every set that ``lq_coef`` gives out.
It is an unbounded proof by k-induction of depth 6, run at 8 and at 20 lanes,
and a cover task of 16 cycles shows a carry of 3, a carry across a valid gap
and a carry after a reset under traffic.

The coefficient proof (``dv/formal/coef``) shows for ``lq_coef`` with free
inputs that every accepted commit is counted once, that an applied set equals
the shadow set evaluated at its acceptance by an independent gate evaluation
(which keeps tap P + 1 ungated in adaptation commits), that the active set
changes only on a load and then to the announced next set, that the tag is
the commit count modulo 4, and that every adjusted threshold is
T_j + ceil(h1 x A) and every h1 offset ceil or floor of h1 times 1 or 3 of
its own set. Both are checked at the scale of h1, as the whole z LSB at
or above (ceil) or at or below (floor) the exact value. It is an unbounded
proof by k-induction of
depth 4 with lemmas on the pending set, and a cover task of 12 cycles shows
an adaptation commit accepted in the cycle a pending one is applied and one
dropped while a commit is pending.

The adaptation proof (``dv/formal/adapt``) joins ``lq_adapt`` and ``lq_coef``
at 20 lanes in both variants. The run, freeze, hold, loss-of-signal and
cadence controls, the valid words and the software writes and commits are
free within the register rules. The harness selects update words by the
rules of section 7.1 of the interface, follows every token through the
halts and counts the tokens created, applied and dropped. Each update word
carries a serial number in the oldest sample of its first selected lane, so
the window read for a token must show the number of its own word. The
tokens task proves the following:

- every adaptation token is applied once, in cycle t + D + 2, unless a halt
  in one of the cycles t + 2 to t + D + 2 dropped it,
- ``UPDATE_COUNT`` equals the tokens created less those dropped and those in
  flight,
- every timing token reaches timing recovery under the same rule,
- every token reads the window of its own word and keeps its own mode.

The commits task adds that the shadow write follows the token that
completes ``COMMIT_INTVL``, that the request follows the write unless
adaptation is halted, and that ``lq_coef`` accepts the request unless
``los`` is 1 or a pending commit is not applied in that cycle. Both tasks
are proofs by k-induction, of depth 10 in ``lq_eq_ffe`` and 12 in
``lq_eq_dfe``, with lemmas on the word index, the rotation, the ring slot
and the interval counter. The cover task of 24 cycles reaches a token
applied after a dropped one, a request accepted as the pending commit is
applied, a request dropped behind a pending commit and a shadow write
stopped by a halt.

The commits task found that a ``COMMIT_INTVL`` written 0 while the interval
counter was not 0 left the count in place until the next applied token, so a
later non-zero interval ended early. The counter is now held at 0 in every
cycle with ``COMMIT_INTVL`` at 0, and the task passes.

The sequencer proof (``dv/formal/seq``) drives ``lq_seq`` with free controls
and a calibration model in which a run started in cycle c is busy from
c + 1 for one to three cycles (C = 3), and software starts are refused while
it is busy. The restart task proves that ``SEQ_STATE.FROZEN`` reads 1 from
the cycle after ``los`` while a step runs, that the first cycle with ``los``
at 0 enters OFFSET when the OFFSET ``DONE`` bit is 0 and TIMING otherwise,
and that a step neither ends nor starts calibration in a cycle with ``los``
at 1. It is a proof by k-induction of depth 8 in both variants.

The bound task holds ``SEQ_CTRL.EN`` at 1 and gives a valid word in every
cycle without loss of signal. Step lengths of 0 to 3 words are held during
the run, and software may start calibration only in IDLE. The task proves
by PDR that TRACK is entered at most B cycles after OFFSET, where B is the
larger of ``SEQ_LEN_OFFSET`` and 2C + 2 plus, for each later step, its
length or 1 if the length is 0. The term 2C + 2 covers a software run still
busy at the start and the run of the step itself. A cover shows a run that
has not reached TRACK after B - 1 cycles, so the bound is exact.

The bias tasks prove by PDR, in each variant, that the timing bias enable
of the sequencer is 1 in software mode, in DFE and in TRACK, 0 in IDLE,
OFFSET and TIMING, and in the FFE step equal to a reference word count of
the step compared with ``SEQ_LEN_FFE`` shifted right by 1 (``lq_eq_ffe``) or
3 (``lq_eq_dfe``). Step lengths up to 7 words (31 in ``lq_eq_dfe``) are held,
with any stream, loss of signal and restart. A cover task reaches the start
of the bias part-way through the longest FFE step.

The APB proof (``dv/formal/apb``) builds the reset synchronizer as in the
core and joins it with ``lq_regs``, ``lq_regs_adapt`` and
``lq_regs_mon`` at 20 lanes in both variants. An APB3 master holds every
access phase until ``pready``, and read data and datapath state are free.
The task proves the following:

- ``pready`` is 1 from the second rising edge after ``rst_n`` rises until
  ``rst_n`` falls, and 0 otherwise, so every access phase outside reset is
  the access cycle of its transfer,
- no strobe, bus write or ``pslverr`` occurs while the register file is in
  reset,
- ``STATUS.DP_RESET`` follows the ``CTRL.DP_RESET`` timing of section 4 of
  the interface,
- a write to ``TRIM*``, ``SHADOW_*``, ``PHASE_CODE`` or ``TIMING_STATUS``, or
  a ``CMD`` write with a command bit, is refused with ``pslverr`` and gives
  no strobe while the datapath is in reset,
- a ``CTRL`` write is never refused.

It is a proof by k-induction of depth 6, and its cover task of 12 cycles
reaches an access that waited through the reset, a ``PHASE_CODE`` write
refused in the soft reset and the write of 0 that ends it.

Every proved property is also a concurrent assertion in a bound checker,
so it is checked in the top-level tests on both simulators. The following
table gives where each property runs.

==================================  ==================  ===============================  =========  ================
Property                            SymbiYosys          Assertion                        Verilator  Second simulator
==================================  ==================  ===============================  =========  ================
DFE equals the serial recursion     ``dfe``             ``lq_dfe_sva``                   yes        yes
Commit count, applied set, tag      ``coef``            ``lq_coef_sva``                  yes        yes
Token applied once or dropped       ``adapt`` tokens    ``a_token_applied_once``,        yes        yes
                                                        ``a_token_balance``
Timing token under the same rule    ``adapt`` tokens    ``a_token_timing``               yes        yes
Token reads its own window, mode    ``adapt`` tokens    ``a_token_window``,              yes        yes
                                                        ``a_token_mode``
Shadow write and request when due   ``adapt`` commits   ``a_write_when_due``,            yes        yes
                                                        ``a_request_when_due``,
                                                        ``a_request_after_write``
Request accepted unless dropped     ``adapt`` commits   ``a_request_accepted``           yes        yes
Freeze and restart step             ``seq`` restart     ``a_frozen_by_los``,             yes        yes
                                                        ``a_restart_step``,
                                                        ``a_los_holds_step``
TRACK within the bound              ``seq`` bound       ``a_step_ends_when_due``,        yes        yes
                                                        ``a_step_ends_only_when_due``
Timing bias enable                  ``seq`` bias        ``a_bias_software``,             yes        yes
                                                        ``a_bias_steps``
``pready`` against ``rst_n``        ``apb``             ``a_ready_after_release``,       yes        yes
                                                        ``a_access_one_cycle``
Nothing accepted in reset           ``apb``             ``a_nothing_in_reset``           yes        yes
Soft reset timing                   ``apb``             ``a_soft_reset_timing``,         yes        yes
                                                        ``a_dp_reset_in_pin_reset``,
                                                        ``a_ctrl_register``
Datapath-owned writes refused       ``apb``             ``a_soft_reset_refusal``,        yes        yes
                                                        ``a_ctrl_accepted``
==================================  ==================  ===============================  =========  ================

The bound is checked in simulation step by step, because the tests do not
hold the conditions of the bound task. A step must end in the cycle in which
its word count, counted by the checker from the entry of the step, and its
calibration are complete, and in no other cycle. On a copy of the design, a
planted fault in each of ``lq_adapt``, ``lq_seq`` and ``lq_regs`` fired
``a_token_applied_once``, ``a_step_ends_when_due`` and
``a_soft_reset_refusal`` on both simulators.

6. Tests
========

The top-level tests (``dv/tb``) are listed in the following table. Each runs
on ``lq_eq_ffe`` and ``lq_eq_dfe`` at 160 and 20 lanes unless it applies to
one variant only, and each compares every output word with the model.

==========================  ========  ========================================================
Test                        Variant   Covers
==========================  ========  ========================================================
``register_reset_values``   both      reset value of every register, ``CONFIG`` per variant
                                      and lane count
``register_access``         both      read-back masks and sign extension, value rules,
                                      read-only registers, every word address against the
                                      map, h1 registers and ``SEQ_LEN_DFE`` in ``lq_eq_ffe``
``dp_reset_refusals``       both      datapath-owned writes and commands refused during the
                                      soft reset, register file still writable,
                                      ``STATUS.DP_RESET``
``irq_set_against_clear``   both      write one to clear before, in and after the event cycle,
                                      set wins, ``irq`` pin
``los_timing``              both      loss-of-signal windows and hysteresis, ``los`` in cycle
                                      t + 5, ``LOS_SET`` and ``LOS_CLEAR``
``calibration``             both      trims within 1 of injected offsets, ``CAL_BUSY``,
                                      ``CAL_DONE``, ``TRIM`` and ``CAL_START`` refused while
                                      busy
``hard_reset_traffic``      both      ``rst_n`` under traffic, an access waiting on
                                      ``pready``, an access in the first cycle after release
``soft_reset_traffic``      both      soft reset under traffic, accesses in the last reset
                                      cycle and the first cycle after
``random_init``             both      traffic from a random initial state on three seeds
``traffic_random``          both      random samples, trims, P, coefficient sets and valid
                                      gaps, bit-exact against the model
``main_pos_all``            both      P = 1 to 4 through the cold start
``full_scale_extreme``      both      full-scale codes on every tap with extreme coefficients,
                                      z at both rails
``valid_gaps_tail``         both      sparse valid words and single words far apart, the
                                      P-symbol tail
``commit_consecutive``      both      a commit on every word with random coefficients,
                                      thresholds and h1, tag assertions
``commit_pending_refusal``  both      shadow writes and commits refused while pending, the
                                      applied set
``commit_during_los``       both      software commits applied while ``los`` is 1
``commit_los_rising``       both      a software commit in the cycle ``los`` rises
``tap_gating``              both      gate evaluation at the threshold, main tap never gated,
                                      ``GATE_CLEAR``
``trim_full_scale``         both      trims at both rails, full-scale codes, ``SAT_COUNT``,
                                      ``SAT_CLEAR``, ``SAT`` interrupt
``dfe_carry_flip``          DFE       a decision flip in the last lane that changes the carry
``serial_invariant``        both      every lane against a serial convolution and slicer or
                                      recursion written in the test
``latency``                 both      latency on continuous and gapped streams with the
                                      P-symbol tail, printed
``extreme_thresholds``      both      unsorted thresholds and thresholds at the rails
``los_window_change``       both      ``LOS_WINDOW`` lowered below the running window count
``apb_random``              both      3,000 random accesses with soft resets during traffic
==========================  ========  ========================================================

The tests of adaptation, timing recovery, the monitor, the sequencer and
their registers are listed in the following table. Tests marked 20 run at 20
lanes only, and a name ending in ``*`` stands for one test on each channel
(``b2b``, ``500m``, ``2km`` and ``3km``), of which ``500m`` and ``3km`` run at
20 lanes only. Unless a test says otherwise, the link is a channel at its
noise level with the reset gains, and the lock bound is 8 codes around the
best phase of the noise levels file.

===================================  ========  ====================================================
Test                                 Variant   Covers
===================================  ========  ====================================================
``control_register_access``          both      read-back masks of the new registers, read-only and
                                               unmapped words, ``MON_WINDOW`` rule, ``CMD`` bits 4
                                               and 5, ``SEQ_LEN_DFE`` in ``lq_eq_ffe``
``control_dp_reset``                 both      datapath-state registers read 0 and ``PHASE_CODE``
                                               64 in the soft reset, ``PHASE_CODE``,
                                               ``TIMING_STATUS``, ``PRBS_CLEAR`` and ``SEQ_START``
                                               refused, cold levels
``control_run_refusals``             both      shadow writes and commits refused while adaptation
                                               runs or is frozen, ``GATE_CLEAR`` accepted,
                                               ``PHASE_CODE`` refused unless held, run bits from
                                               the sequencer, a ``CMD`` write with one refused
                                               command
``control_irq_set_against_clear``    both      ``LOS_SET``, ``CAL_DONE``, ``PHASE_RAIL``,
                                               ``SEQ_DONE`` and ``PRBS_ERR`` cleared in the cycle
                                               of the event and in the cycle after
``timing_status_set_against_clear``  both      ``RAIL_HIGH`` written 1 in the cycle the rail is
                                               reached again
``control_random_init``              both      every unit running after a one-cycle reset from a
                                               random initial state, three seeds
``control_apb_random``               both      random accesses to the new registers and commands
                                               with every unit running, soft resets
``adapt_cold_*``                     both      acquisition from cold at the best phase on each
                                               channel, levels, sets, ``UPDATE_COUNT``,
                                               ``COMMIT_COUNT``, symbol errors
``adapt_acq_to_track``               both      ``ACQ_DONE``, ``FREEZE``, update rate in tracking,
                                               gating in tracking only
``adapt_commit_every_update``        both      ``COMMIT_INTVL`` 1 with a large h1 step and random
                                               h1 and thresholds, a commit on every update word
``adapt_los_commit``                 both      ``los`` rising one cycle before, in and after the
                                               cycle of an adaptation commit request
``adapt_software_resume``            both      software set committed, adaptation resumed, next
                                               commit within the change of one interval (S2)
``adapt_gate_release``               20        gated taps released after a change from b2b to 3 km,
                                               a tap back above the threshold (S1)
``timing_lock_*``                    both      lock on each channel from cold with adaptation from
                                               cold, then from 4 codes either side of the best
                                               phase
``timing_phy_delay``                 20        PHY delay of 0 to 8 words, lock in every case
``timing_rail``                      both      both rails through a PHY offset, no wrap, sticky
                                               bits, ``PHASE_RAIL``, leaving the rail, with
                                               ``TIMING_BIAS`` 0
``timing_los_hold``                  both      code held through ``los`` and ``HOLD``, code write,
                                               integral cleared, with ``TIMING_BIAS`` 0
``timing_reset_traffic``             both      code 64 in and after the soft reset and ``rst_n``
``timing_track_long``                20        2^22 symbols of tracking with the FFE and h1
                                               adapting, code within the lock bound (R1, R2)
``monitor_prbs_count``               both      PRBS31 line errors counted three times, errors in
                                               the first and last lanes and across words, lock,
                                               burst, ``PRBS_CLEAR``, ``PRBS_ERR_HI``,
                                               ``PRBS_ERR``, disable
``monitor_prbs_gaps``                both      PRBS31 line errors on a gapped stream
``monitor_prbs_enable_gap``          both      ``PRBS_CTRL.EN`` at 0 for two cycles around words in
                                               flight, lock after the skipped word
``monitor_errpow_hist``              both      error power, counts, histogram and ``MON_COUNT`` per
                                               window, disable, shortened window
``seq_bringup_*``                    both      bring-up with the loop closed on each channel,
                                               twice, step lengths, ``DONE`` bits, ``SEQ_DONE``,
                                               lock and symbol errors in TRACK
``seq_auto_start``                   both      ``AUTO`` start at the cold start, ``EN`` to 0,
                                               ``SEQ_START`` refused, and accepted while running
``seq_los_each_step``                both      ``los`` in every step, ``FROZEN``, count held,
                                               restart at OFFSET or TIMING (R6)
``seq_soft_reset_track``             20        soft reset in TRACK with gating, bring-up from cold,
                                               no gating before TRACK (R5), on 500 m in
                                               ``lq_eq_ffe`` and 3 km in ``lq_eq_dfe``
``seq_resets_mid_traffic``           both      soft reset and ``rst_n`` alone with the loops
                                               running, access in the first cycle after each
``bringup_offsets_b2b``              both      bring-up from ``SEQ_START`` with sub-ADC offsets of
                                               -4 to +4 LSB and ``CAL_SHIFT`` 12, trims moving in
                                               OFFSET and in a second run in TRACK, every word and
                                               read against the model, trims within 2
``bringup_offsets_2km``              20        as ``bringup_offsets_b2b`` on the 2 km channel
``calibration_pam4_zero``            both      one block of 2^14 samples per sub-ADC at the reset
                                               ``CAL_SHIFT`` on full-swing channel traffic, every
                                               trim 0 on eight seeds
``calibration_pam4_offsets``         both      as ``calibration_pam4_zero`` with offsets of -4 to
                                               +4 LSB, every trim within 1 on four seeds
``los_write_window_end``             both      ``LOS_ON`` and ``LOS_OFF`` written with the last
                                               word of a window 4 cycles before to 1 cycle after
                                               the access, ``los`` and interrupts in every cycle
``cal_ampl_seed``                    both      ``CAL_AMPL`` against the stream, ``LEVELs`` seeded
                                               from the last value of the run, no seed with
                                               ``SEED`` 0, run_a 1 or 1,000 words, ``SHADOW_T0``
                                               written in the seed cycle
``timing_bias_lock``                 20        lock code with ``TIMING_BIAS`` -150 against 0 on
                                               b2b, and scaled by ``CAL_AMPL`` on 2 km, shift
                                               between B_e / 66 and B_e / 25 codes
``timing_bias_rail_hold``            both      a bias that puts the lock point beyond the low rail,
                                               ``RAIL_LOW``, ``PHASE_RAIL``, ``HOLD`` with a code
                                               write, return after the bias is cleared
``seq_h1_in_ffe``                    DFE       ``SHADOW_H1`` moving and ``UPDATE_COUNT`` rising in
                                               the FFE step
``timing_pulse_post``                both      bring-up from cold with ``MAIN_POS`` 2 on the pulse
                                               g(t) + 0.3 g(t - 1) in place of the channel, where
                                               g(t) = exp(-t^2 / 0.32) with t in UI, at 14 LSB per
                                               unit level with 1.2 LSB rms of noise, for 2^21
                                               symbols and at least 1,000 words of TRACK, code
                                               never at a rail, no rail bit or ``PHASE_RAIL`` at
                                               the end, final code within 4 of the Mueller-Muller
                                               zero, SER below 10^-3 in TRACK
``timing_pulse_pre``                 both      as ``timing_pulse_post`` on g(t) + 0.3 g(t + 1)
``timing_pulse_post_no_bias``        FFE       as ``timing_pulse_post`` with ``TIMING_BIAS``
                                               written 0 before the cold start
``timing_pulse_pre_no_bias``         DFE       as ``timing_pulse_pre`` with ``TIMING_BIAS``
                                               written 0 before the cold start
``commit_interval_zero``             20        ``COMMIT_INTVL`` written 3, then 0 and 2 after one
                                               token, with single words, first shadow write and
                                               request after the second later token, ``PENDING``
                                               from t + D + 5, ``COMMIT_COUNT``, shadow and active
                                               sets
``calibration_zero_words``           20        ``CAL_WORDS`` 0 under traffic after a run that
                                               moved the trims, ``CAL_DONE`` in c + 3, trims and
                                               ``CAL_AMPL`` kept, a ``STATUS`` read, ``CAL_START``,
                                               ``TRIM0`` write or ``CAL_DONE`` clear in c + 2, and
                                               an OFFSET step of length 0 that ends in s + 2
``gating_after_reset``               20        software commits with the reset ``GATE_CTRL.EN`` and
                                               ``GATE_THRESH``, ``ACTIVE_Ci`` and both flag
                                               registers, a gated tap written above the threshold
                                               held until ``GATE_CLEAR``, ``COMMIT`` with
                                               ``GATE_CLEAR``
``los_window_below_count``           both      ``LOS_WINDOW`` written k = 3, 17 and 40 words into
                                               a window of 64 on continuous traffic, with values
                                               of 1 to k + 2, ``los`` falling and rising, ``los``
                                               and the interrupts in every cycle
``dp_reset_shortest``                20        ``CTRL.DP_RESET`` written 1 and 0 in back-to-back
                                               transfers (access cycles c1 and c0) under traffic,
                                               the reset from c1 + 1 to the end of c0 + 2, words
                                               in flight dropped, cold start, ``SHADOW_C2`` in
                                               c0 + 2, ``ACTIVE_C2`` and ``ACTIVE_T2`` 0 in
                                               c0 + 3, every coefficient register read while the
                                               reset is held, and in every cycle ``dec_valid``,
                                               ``pready``, ``STATUS.DP_RESET`` and ``CTRL``
                                               against reset windows derived from the inputs
``dp_reset_repeated``                20        0 written over 0 and 1 over 1, a second 1 in c0 + 2
                                               and in c0 + 3 of a shortest pulse, release counted
                                               from the final 0, ``MAIN_POS`` and
                                               ``THRESH_INIT1`` written in the reset and every
                                               coefficient register read there
``hard_reset_in_dp_reset``           20        ``rst_n`` asserted while ``CTRL.DP_RESET`` is 1 and
                                               in the cycles after its 0, ``CTRL`` 0 after the
                                               release, both resets released on the second edge
                                               after ``rst_n`` rises, ``pready`` in every cycle,
                                               cold start
``hard_reset_one_cycle``             20        ``rst_n`` low for one clock under traffic, both
                                               resets asserted in that cycle and released together,
                                               an access waiting in the reset and a write whose
                                               access phase meets ``rst_n``
===================================  ========  ====================================================

The reset tests found that ``ACTIVE_*`` read the cold set during the
datapath reset and in the first cycle after it, where section 6.1 of the
interface specification asks for 0. The register file now reads both sets
through the cold flag of the coefficient unit, and the model compares every
coefficient-set read in the reset and in the first cycle after it.

The unit testbenches run the scenarios in the following table, each on a
fixed list of seeds.

================  ================================================================
Testbench         Scenarios
================  ================================================================
``dv/unit/ffe``   random, unity, extreme, gating, gaps, reset, mixed
``dv/unit/dfe``   realistic and arbitrary sets, carry cycling, last-lane flip, reset
================  ================================================================

7. Cover points
===============

The cover points are concurrent cover properties in
``rtl/sva/lq_cover_sva.sv``, with one checker for each unit that holds a
point, bound from ``rtl/sva/lq_bind.sv`` into every top-level test build.
A checker counts only from the first reset on, so the random initial state
never reaches a point. ``c_carry_flip`` exists in ``lq_eq_dfe`` only, so
``lq_eq_ffe`` holds 40 points and ``lq_eq_dfe`` 41.

``make coverage`` counts the hits of every point in the coverage data of each
test. It fails when a variant that holds a point does not reach it, and when
the test named for the point in ``dv/coverage/cover_tests.tsv`` does not
reach it in a variant that runs that test. Other tests may reach a point as
well. The cover properties and their tests are listed in the following
table.

=============================================  ==================================================  ==============================
Cover property                                 Case                                                Test
=============================================  ==================================================  ==============================
``lq_coef_cover.c_commit_next_word``           commit applied to the word on the port in the       ``commit_consecutive``
                                               access cycle
``lq_coef_cover.c_commit_consecutive_words``   commits applied to consecutive valid words          ``commit_consecutive``
``lq_coef_cover.c_tag_wrap``                   tag wraps from 3 to 0                               ``commit_consecutive``
``lq_regs_cover.c_shadow_refused_pending``     shadow write refused while a commit is pending      ``commit_pending_refusal``
``lq_coef_cover.c_commit_los_rise``            software commit in the cycle ``los`` rises          ``commit_los_rising``
``lq_coef_cover.c_commit_during_los``          software commit while ``los`` is 1                  ``commit_during_los``
``lq_coef_cover.c_gate_below``                 tap gated below ``GATE_THRESH``                     ``tap_gating``
``lq_coef_cover.c_gate_equal``                 tap at ``GATE_THRESH`` evaluated and not gated      ``tap_gating``
``lq_coef_cover.c_main_below``                 main tap below ``GATE_THRESH`` evaluated            ``tap_gating``
``lq_coef_cover.c_main_pos_1``                 a word equalized at P = 1                           ``main_pos_all``
``lq_coef_cover.c_main_pos_2``                 a word equalized at P = 2                           ``main_pos_all``
``lq_coef_cover.c_main_pos_3``                 a word equalized at P = 3                           ``main_pos_all``
``lq_coef_cover.c_main_pos_4``                 a word equalized at P = 4                           ``main_pos_all``
``lq_ffe_cover.c_full_scale_every_tap``        full-scale code on every tap of every lane          ``full_scale_extreme``
``lq_ffe_cover.c_z_low_rail``                  z saturated at -512                                 ``full_scale_extreme``
``lq_ffe_cover.c_z_high_rail``                 z saturated at +511                                 ``full_scale_extreme``
``lq_ingress_cover.c_trim_sat_high``           trimmed sample saturated at +63                     ``trim_full_scale``
``lq_ingress_cover.c_trim_sat_low``            trimmed sample saturated at -64                     ``trim_full_scale``
``lq_core_cover.c_gap_one_cycle``              valid gap of one cycle                              ``valid_gaps_tail``
``lq_core_cover.c_gap_over_latency``           valid gap longer than the latency                   ``valid_gaps_tail``
``lq_dfe_cover.c_carry_flip``                  last-lane decision flips between consecutive        ``dfe_carry_flip``
                                               words, changing the carry into the next word
``lq_regs_cover.c_irq_clear_at_set``           ``IRQ_STATUS`` bit cleared in the cycle of its set  ``irq_set_against_clear``
``lq_ingress_cover.c_los_rise``                ``los`` rises at a window end                       ``los_timing``
``lq_ingress_cover.c_los_fall``                ``los`` falls at a window end                       ``los_timing``
``lq_ingress_cover.c_sat_clear_in_flight``     ``SAT_CLEAR`` in the cycle a saturated word would   ``trim_full_scale``
                                               be counted
``lq_regs_cover.c_trim_refused_busy``          ``TRIM`` write refused while calibration runs       ``calibration``
``lq_regs_cover.c_cal_start_refused_busy``     ``CAL_START`` refused while calibration runs        ``calibration``
``lq_core_cover.c_access_wait_reset``          access waiting on ``pready`` during ``rst_n``        ``hard_reset_traffic``
``lq_core_cover.c_access_after_reset``         access in the first cycle of ``pready``             ``hard_reset_traffic``
``lq_regs_cover.c_access_after_soft_reset``    access in the first cycle after the soft reset      ``soft_reset_traffic``
``lq_regs_cover.c_dp_write_refused``           datapath-owned write refused in the soft reset      ``dp_reset_refusals``
``lq_adapt_cover.c_reset_adapted``             reset under traffic with adapted tap accumulators   ``seq_resets_mid_traffic``
``lq_adapt_cover.c_commit_every_update``       adaptation commits accepted for consecutive tokens  ``adapt_commit_every_update``
``lq_core_cover.c_adapt_commit_los_rise``      adaptation commit request in the cycle ``los``      ``adapt_los_commit``
                                               rises
``lq_core_cover.c_gate_release_return``        a released tap left ungated by the first gated      ``adapt_gate_release``
                                               commit after the release
``lq_timing_cover.c_phase_held_low``           phase code held at 0                                ``timing_rail``
``lq_timing_cover.c_phase_held_high``          phase code held at 127                              ``timing_rail``
``lq_prbs_cover.c_prbs_error_last_lane``       PRBS31 check failing in the last lane while locked  ``monitor_prbs_count``
``lq_seq_cover.c_restart_offset``              restart at OFFSET after ``los``                     ``seq_los_each_step``
``lq_seq_cover.c_restart_timing``              restart at TIMING after ``los``                     ``seq_los_each_step``
``lq_core_cover.c_soft_reset_track``           soft reset in TRACK                                 ``seq_soft_reset_track``
=============================================  ==================================================  ==============================

The PHY delay is a setting of the bench that the RTL cannot see, so it has
no cover property. ``timing_phy_delay`` runs every delay from 0 to 8 words
and checks the lock in each.

8. What is run
==============

``make test`` runs the unit testbenches, the channel model self-check and
every top-level test on every configuration it applies to. It also runs the
top-level tests at 20 lanes on the team's second simulator, as described in
``tools/README.rst``. ``make formal`` runs the five proofs. ``make
mutants`` applies each one-line RTL fault of the table in ``dv/mutants`` to a
copy of the design and runs the test named for it, which must fail.

The top-level tests run on two seeds for each configuration. The tests
marked 20 run at 20 lanes only, and most others run fewer words at 160 lanes,
where a cycle costs about eight times as much. The convergence, curve and
toggle measurements are separate make targets (`Results <results.rst>`__).

``make coverage`` builds both variants at 20 lanes with line and branch
coverage and the cover properties, runs every top-level test alone on one
seed, and compares the line and branch coverage of the RTL files with 90 %
for each variant and for the union of both. It counts the cover points of
section 7 in the same run. The bound checkers are not part of the code
figures. A line that cannot run is listed in ``dv/coverage/exclusions.tsv``
with its reason, for both variants or for one, and a listed line or branch
arm that runs fails the check. The table holds the constant functions, which
run only at elaboration, the low clip of the coefficient rounding, which the
added half never reaches, and the decodes of ``SHADOW_H1`` and
``SEQ_LEN_DFE``, which are constant in ``lq_eq_ffe``. Two directed tests in
``dv/tb/lq_tests_cover.cpp`` reach lines that the other tests miss.
``los_level_zero`` runs the loss-of-signal windows at ``LOS_LEVEL`` 0, and
``monitor_hist_saturation`` (20 lanes only) fills one histogram bin beyond
0xFFFF.

The figures of the last run of ``make coverage`` are given in the following
table.

=============  =====================  =====================  ============
Variant        Lines                  Branches               Cover points
=============  =====================  =====================  ============
``lq_eq_ffe``  99.9 % (1077 of 1078)  98.9 % (561 of 567)    40 of 40
``lq_eq_dfe``  99.9 % (1190 of 1191)  99.0 % (599 of 605)    41 of 41
both merged    99.9 % (1233 of 1234)  99.0 % (622 of 628)    41 of 41
=============  =====================  =====================  ============

The lines and branches left are the top values of ``SAT_COUNT``, of the
PRBS error count and of the gate period count (2^16 gated commits), and both
clips of the timing integral. No test runs long enough to reach them, and
they are not excluded.

The mutant table holds 36 one-line faults of the equalizer, 21 in control
logic and 15 in the datapath. Three draws with ``shuf`` added 43 rows, and
seven rows left the table because design changes removed their lines. A row gives the line it
was drawn on with its old and new text. The fault is applied to that line
while it holds the old text, and otherwise to the one line of the file that
does. A surviving fault is either killed by a new test or shown to be
equivalent, and at most two are waived with a reason in
``dv/mutants/waivers.tsv``. A survivor listed in ``dv/mutants/equiv.tsv`` is
proved equal to the unmutated unit by eqy, on a copy of the RTL with the
fault applied, at every lane count of its row (``make mut_equiv``). The
partitions of the proof are cut at the matched registers, so the proof holds
from every register state. ``make mutants`` runs that proof for such a
survivor and counts it as passed only when the proof passes. The following
table gives the result of the last run of each row, all on the current
RTL.

==========================================  ======  ======  ========  =================
Catching test                               Faults  Killed  Waived    Proved equivalent
==========================================  ======  ======  ========  =================
Top-level tests, both variants at 20 lanes  22      21      1 (M40)   0
Top-level tests, ``lq_eq_ffe`` at 20 lanes  2       2       0         0
FFE unit testbench                          3       3       0         0
DFE unit testbench                          7       6       0         1 (M72)
Adaptation unit testbench                   2       1       1 (M35)   0
All                                         36      33      2         1
==========================================  ======  ======  ========  =================

Both waived faults are equivalent. M35 changes the default value of the ring
read multiplexer, which a slot index of a word in flight never selects,
because the write slot counts modulo the number of slots. M40 changes the
step length in the default branch of the sequencer, which serves IDLE, TRACK
and step codes that the state never takes, and in none of them does a step
end. M72, drawn over the DFE after the h1 change, sets the default of the
adaptation and monitor pick to ones. Every select code is covered by the
pick's loops, so the default is always overwritten. It is not waived but
proved equivalent by ``make mut_equiv``, which shows ``lq_dfe`` with the fault
equal to ``lq_dfe`` without it at LANES 2, the smallest size that builds, and
at LANES 8, the size of the DFE proof. At LANES 8 the proof has 4,047
partitions and took 23 minutes with three jobs on a loaded machine. As a
check of the flow, the same target with row M73 (a select compare inverted)
fails at LANES 2 on the pick.

9. Netlist checks
=================

``make pnr`` checks the netlists of both variants at 20 lanes, as listed in
the following table. Every step that cannot run counts as failed, and the
target ends with ``N passed, N failed``.

=========================  ==============================================================
Check                      Pass criterion
=========================  ==============================================================
Layout                     every net routed, no router DRC violation, no negative setup
                           or hold slack at the WC and BC corners
                           (``syn/pnr/pnr_check.py`` on the flow's reports)
Reset synchronizer         equivalence tool, ``lq_reset_sync`` against its RTL,
                           register by register, with its rule against pulses on
                           clock and clear nets
RTL to synthesized         equivalence tool, the synthesized netlist can replace the
                           RTL reference from a reset of eight clocks (registers
                           free, RTL registers without reset in whatever power-up
                           state serves), guided by the synthesis stages, both cut
                           at the reset synchronizers, with the same rule
Synthesized to routed      equivalence tool, register by register, with its rule
                           against pulses on clock and clear nets
Reset from X               ``syn/lq_gate_reset_tb.v`` on the synthesized netlist in the
                           second simulator, every flop unknown at the start, control
                           outputs known for 64 cycles after the release
Netlist test               ``traffic_random`` of the top-level harness on the
                           synthesized netlist in the second simulator, against the model
=========================  ==============================================================

Every equivalence step runs with the tool's rule against pulses on clock
and clear nets. The tool finds no partner of its own for a reset
synchronizer output that drives clears when registers are free, so the
first step cuts both designs at the synchronizers and takes their outputs as
inputs free of pulses (`Known issues <known_issues.rst>`__, section 3).
