============
Known issues
============

This list holds every feature not built yet, every test that still fails, every target not yet
measured and every weakness we know of. Work may land with entries here, but a release has all its
features and no known data corruption or hang.

Features not built
==================

Every unit of the specification is built, the three optional units included.

Known failing tests
===================

These tests are listed in dv/known_fail.mk. They run and report, but do not fail CI.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - servo_hold_fast
     - Holdover restores the integrator from 65 slots back, which is slot 35 of a loop that
       started at -30 ppm and is still settling there. The holdover rate is 1.075 ppm from the
       primary's rate before the fault, against the test's own limit of 1 ppm. Restoring the
       whole trim gave -0.819 ppm in the same test. A restore point that late in the settling
       is outside the servo phase target, which starts after 64 windows.
   * - top_servo_model
     - Passes its first 24 slots, then from slot 25 on reads an XC_OFFSET whose error the
       servo model saturates to -2^31 (slots 25, 31 and 36), after which the model's trim
       leaves the design's. It passed on its own branch before the self-test, the ref-window
       crossing and the registered APB response were merged, so a read of XC_OFFSET_LO and
       _HI taken across a pair update, or an offset the register should not show, are the
       suspects. The cause is open. top_servo_phase measures the same targets and passes.

Checks not run
==============

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - State
   * - Layout and equivalence
     - No layout (``make pnr`` does not exist) and no equivalence check of a netlist against
       the RTL has been run, so the timing figures rest on the synthesis estimate alone.
   * - Gate-level simulation
     - The synthesized netlist has not been simulated.
   * - Formal proofs at reduced widths
     - The three proofs of ``make formal`` are bounded (depths 16 to 40) and run at the
       design's own widths. The one-hot select, the active set changing only whole and the
       reaction bound at the top level are checked in simulation only.
   * - Second simulator
     - The unit tests run in Verilator only. The top-level tests run in both simulators in CI.
       Only seven of them also run from a random two-state start of the design in the second
       simulator (``random_start.<test>`` in ``make sim-alt``), and only with one start state
       each, drawn from the test's seed.

Targets not yet measured
========================

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Target
     - State
   * - Timing at 360 MHz after layout
     - See Weaknesses. The synthesis estimate meets the 10% margin that the review asked for,
       but only by the margin held back in the constraints.

Mutants
=======

Row m026 of the mutant table is waived as equivalent: it changes the expression of a lint sink
(``unused_inputs``) that drives nothing, so no output or state can differ. No proof tool was run
on it. Row m016 left the table because its line is gone. Every other row must be killed by its
test in ``make mutants``.

Weaknesses found by reasoning or by probes
==========================================

These behaviours are known and are not covered by a failing test.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Area
     - Weakness
   * - Timing at 360 MHz
     - Met by the synthesis estimate only. ``make synth`` leaves 280 ps (10.1%, default build)
       and 305 ps (11.0%, minimal build) of the 2,778 ps period by its layout estimate, with 10%
       of the period held back as uncertainty. Timed with ideal clocks before buffering, the
       default build misses the period by 73 ps and the minimal build leaves 134 ps (4.8%). The
       failing path runs from the registered APB write (strobe and word index) through the word
       merge into the slew-step products of the shadow set. Splitting that product over two
       cycles would delay the zero-step validation that a commit right after a SLEW_RATE or
       PRI_INC write relies on, so the commit would need one more wait. The monotonic guard, the
       interpolator's load equality and the offset decay were not pipelined. The freshness
       lanes and the lockstep comparators were not timed on their own. The secondary's final
       stage leaves more than 8 ns of its 20 ns.
   * - Constant register bits
     - ``make synth`` lists every register bit of the source that has no flip-flop in
       removed_by_register.txt (1,647 bits in the default build and 784 in the minimal build). A review of the first synthesis run by register name
       and width, without a proof, found them expected (tied-low faults, zero upper bits of
       widened fields, unread bits, bits equal to another bit), except three registers left
       unexplained: bank_bundle_q of the tick bridge (4 bits), bank_num_q (1 bit) and one bit of
       the failover controller's state. No bit of a register pair, compare or integrity level
       is among them.
   * - Lost clk_sys after a clk_ref stall
     - When clk_ref restarts after a stall, one activity sample can match the previous one by
       chance (one in 16), so fault 0 pulses for one clk_ref cycle. The primary reload is not
       requested for such a single sample, but the fault is logged.
   * - clk_sys restart
     - tb_valid falls within three clk_sys cycles of a restart only after a stall that clk_ref
       has declared (4 clk_ref cycles or longer). After a shorter stall tb_time can hold its
       stale value with tb_valid high until clk_sys observes a skipped tick, up to 16 cycles,
       and the output is then behind by less than the stall. No test covers a stall shorter
       than 120 ns. When fault 0 pulses after a clk_ref stall, tb_valid also drops for about
       8 clk_sys cycles.
   * - clk_ref-only reset
     - The output holds while clk_ref is away, and the secondary is reseeded from that held
       value, so the timebase loses the time clk_ref was in reset (about 500 ns in
       ``make test-failover_refreset``).
   * - Monotonic guard
     - The guard is inactive while tb_valid is low. tb_time never decreases in any test, but the
       guard does not enforce it across an invalid interval.
   * - Short resets
     - A rst_sys_n pulse shorter than three clk_ref cycles may not be seen in clk_ref, which then
       keeps the old committed set while clk_sys returns to the reset set. The specification
       requires the longer pulse.
   * - Crossing metastability
     - Simulation has no metastability. A torn tick bundle is possible in theory when clk_sys
       stops with a count change inside its synchronizer and restarts with a ref edge on the
       capture edge.
   * - Ref-window access across a clk_ref reset
     - If clk_sys does not see a clk_ref reset (a pulse shorter than the specification allows),
       the request stays live and clk_ref serves it again after its reset, so a write in flight
       can take effect after the reset. regs_refwin_reset shows this with clk_sys held blind
       to the reset.
   * - Sys-side fault events
     - A clk_sys event of fault 10 while the clk_ref integrity level is high is not confirmed,
       because the two share one input. An event in flight when clk_ref resets is sent again
       unless its acknowledge got back first, so it can be confirmed once before and once after
       the reset. Events of one fault closer than the round trip merge as the specification
       states. No test places an event in the very cycle in which a waiting event is sent, and
       a planted fault that drops such an event was not caught by bridges_events.
   * - Loads deferred in a clk_sys stall
     - While clk_sys has not taken an announced load, clk_ref defers the next LKG update,
       rollback or commit load, and the grace period stays open. No test covers a rollback
       requested in those extra slots.
   * - Output time model at the top level
     - The model follows the output exactly only on the primary. It takes the output value after
       every primary load, so a wrong load value is not caught there (the timer and failover unit
       tests check it). On the secondary the interpolator, the servo's trim per slot, the holdover
       restore and the base correction are not modelled at the top level, and only the rate bound,
       the legal controller moves, the lockout length and the never-decreasing output are checked.
       A slew that is running when the output returns to the primary is followed only until it
       ends, without its remaining amount. Rollbacks are not modelled, so tests that may roll back
       mask the active and LKG reads as before. The covergroup of the time model (cg_time_model)
       has not been through ``make coverage``.
   * - Servo history depth
     - A first over-threshold slot older than the 84-entry history is clipped to the oldest
       entry, so such a restore keeps part of the excess trim.
   * - Lockstep copies in synthesis
     - ``make synth`` keeps 51 of the 53 state bits of the failover controller's copy and 241 of
       the 305 of the fault core's copy in the default build, and checks that each comparator
       reads them. Of the rest, 64 bits of the fault core copy are constant (tied-low faults, as
       in the main core) and 2 bits of the controller copy equal another bit. The synthesis keeps
       the polarity of every register, so the copies store their state inverted as written. No
       equivalence check of the netlist has been run.
   * - Lockstep coverage of the log storage
     - The fault log storage has no copy, as the specification allows. A flipped log entry is
       not detected, and neither is a fault in the fault_in synchronizers or in the merge of
       the fault levels, which feed both cores alike.
   * - Self-test reach
     - A round checks the over and calm answers of the three detector compares and the band
       compare of the cross-check. The window arithmetic, the histories, the N-of-M counts, the
       fault level registers and the threshold registers themselves are not checked, because the
       injected values follow those same thresholds. The below injection checks only that the
       value is not over, so a calm answer stuck at false goes unflagged (the selftest test shows
       it). That fault keeps a detector fault from clearing, which errs on the safe side.
   * - Freshness tests
     - The channel model does not place the alarm to the cycle. The 5 to 8 cycle bound after an
       event and the 4 to 7 cycle bound after a late limit are checked only as far as a register
       read after 40 ns and 60 ns sees them, and the overrun cause and events faster than the
       port rule are not tested. top_fresh_timebase places the step's suspension from the jump
       of tb_time and does not check its 64-cycle length. The registers are compared at
       checkpoints, so an alarm that rises and ends between two of them is seen only in the count
       of fault log entries, and a channel with an open judgement drops out of that count (the
       tests print which). A passing event seen just before its late limit allows one extra
       entry, because the specification does not say whether the late check runs while the
       event waits for its judgement.
   * - Step suspension of the freshness monitors
   * - Failover at random onsets
     - top_failover_onset draws the kind of the deviation and its sign with plain random
       numbers, so 16 seeds need not split evenly. Seeds 301 to 316 gave 5 onsets of 0.5% to 3%
       and 11 of 300 to 1,000 ppm, 9 with clk_sys fast and 7 slow. The latency is counted from
       the clk_sys cycle that first sees irq, which rises at the confirming clk_ref edge.
       Counted from the edge that the detector model predicts instead, the switch came 20 or
       21 cycles later in 13 seeds, within one cycle of the irq count. In seed
       308 (about 490 ppm fast) the model predicted a confirmation one slot before the design
       made it, and in seeds 301 and 303 (2.4% and 3% fast) it predicted none before the
       switch. The test does not check the confirmation time against the model.
   * - Coverage
     - ``make coverage`` meets 90% of lines and branches overall (see the verification
       plan), but these files stay below it: wtb_cfg_sets (70.0% of
       branches), wtb_servo (85.7% of branches), wtb_lost_ref (78.9% of lines), wtb_detector
       (87.2% of lines) and wtb_op_ctrl (88.5% of lines). 255 of 441 cover bins are hit. The misses are
       mostly crosses: cg_transfer (APB kind by address class, response and wait states),
       cg_fault (fault numbers and reactions), cg_clock (clock events by failover state) and
       cg_op. cg_time_model hits 1 of its 64 bins, because the time model that feeds its new
       bins was not merged into the run, and neither were the new rollback bins. The tests that
       force signals inside the design and the known failing top_servo_model are not counted.
       No exclusion is made besides the bound checkers of rtl/chk/.
   * - Detector statistics
     - The false-alarm figure counts one fast and one slow evaluation per slot, so its windows
       overlap. The 99% figure rests on 200 injections in CI. ``make detector-stats`` (2,000
       injections) is outside CI and was run once, with 2,000 of 2,000 flagged in time.
   * - Seeds of the unit tests
     - The top-level testbenches reseed their process from ``+seed``. The unit testbenches of
       the register unit, the fault unit, the freshness monitors, the self-test, the lockstep
       copies and the lost-clock check still call ``$urandom(seed)``, which Verilator ignores
       once other processes draw too, so their draws may be the same on every seed. This was
       not checked for each of them.
   * - Constrained-random distributions
     - The constraint solver does not spread ``dist`` weights evenly. The tests therefore draw
       the kind of a configuration set, the rule it breaks and the cause of a sensitive set with
       plain random numbers, and leave the fields to the solver. Within an edge set the ends of
       each range are drawn through ``dist`` and come up less often than its weights say.
   * - Rollback causes
     - top_rollback makes sets too tight through the band and the slow check only. The fast
       and phase checks, the missing-pair check and servo saturation are not drawn as causes.
       The model does not predict rollbacks, so the test itself puts the LKG set into the
       model's active set when it reads CS_ROLLED_BACK.
   * - Servo at the top level
     - top_servo_phase reads the error of every slot from XC_OFFSET at position 4 and checks
       that a second read agrees, so an update taken on a later pair would show as a trim
       mismatch. With jitter on both clocks the trim wanders by about 20 ppm around the
       offset (from 40 to 72 ppm at a 50 ppm offset), for which the specification gives no
       figure.
