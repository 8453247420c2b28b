============
Known issues
============

This list holds every feature not built yet, every test that still fails, every target not yet
measured and every weakness we know of. Work may land with entries here, but a release has all its
features and no known data corruption or hang.

Features not built
==================

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason and state
   * - Event-freshness monitors
     - Not built. EN_FRESH only sets the BUILD bit, faults 16 to 23 are tied low and the
       freshness event inputs are unused. The register window for the channels exists.
   * - Latent-fault self-test
     - Not built. The injection ports of the detector and the cross-check exist and are tied
       off in the top level, and faults 14 and 15 are tied low.

Checks not run
==============

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - State
   * - Line and branch coverage
     - ``make coverage`` (not in CI) measured 95.4% of the RTL's lines and 92.4% of its
       branches over the 22 top-level tests, with the bound checkers of rtl/chk/ excluded
       because they are testbench code (82.8% and 90.9% with them). The unit tests are not part
       of that run. Only 216 of 377 cover bins were hit (57.3%). Many of the missed bins are cross
       cells that cannot occur, and the rest are listed by the target.
   * - Formal proofs
     - Not written. The invariants are checked by bound assertions in simulation only.
   * - Synthesis, layout and equivalence
     - ``make synth`` exists and was run once on the default build during development, but the
       timing of the full design has not been closed and no layout or equivalence run exists.
       Several paths are known to exceed one 32-bit add per clk_sys cycle (see below).
   * - Gate-level simulation
     - The synthesized netlist has not been simulated.
   * - Second simulator
     - Every top-level test runs in the second simulator in CI (``make sim-alt``). Of the tests
       added with the constrained-random classes only top_commit_rules and top_rollback were run
       there by hand (both pass), and the minimal-build copies of the core tests were not. The
       unit tests run in Verilator only.

Targets not yet measured
========================

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Target
     - State
   * - At most one false fault per 1,000 random commits under traffic
     - top_commit_random runs 40 random commits under traffic in CI. It counts every logged
       fault that the detector model does not predict as false, whatever its source, because
       the commits inject nothing else. The 1,000-commit run (``make
       top_commit_random_long``) was started once in this release and was stopped by its
       former wall-clock limit of one hour on a loaded machine, after about a quarter of its
       commits, so no figure was recorded. Its log held only failures of the bound against
       crystal time, which the specification has since replaced by a bound against the
       trusted source. The limit is now three hours.
   * - Failover at random onsets over many seeds
     - ``make top-failover-seeds`` runs 16 seeds by default. It was run on 8 of them (301 to
       308), and 7 of those 8 drew a slow clk_sys, because the solver favours one sign.
   * - 90% line and branch coverage
     - Measured once by hand with ``make coverage`` (see Checks not run), not in CI.

Failing tests
=============

These tests fail and are listed in dv/known_fail.mk, so they run and are reported without
failing CI.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Cause
   * - servo_hold_fast
     - Holdover restores the integrator from 65 slots back, which is slot 35 of a loop that
       started at -30 ppm and is still settling there. The holdover rate is 1.075 ppm from the
       primary's rate before the fault, against the test's own limit of 1 ppm. Restoring the
       whole trim gave -0.819 ppm in the same test. A restore point that late in the settling
       is outside the servo phase target, which starts after 64 windows.

Mutants
=======

Row m026 of the mutant table is waived as equivalent: it changes the expression of a lint sink
(``unused_inputs``) that drives nothing, so no output or state can differ. No proof tool was run
on it. Every other row must be killed by its test in ``make mutants``.

Weaknesses found by reasoning or by probes
==========================================

These behaviours are known and are not covered by a failing test.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Area
     - Weakness
   * - Timing at 360 MHz
     - Not closed. The monotonic guard's 96-bit compare into the output hold multiplexer, the
       interpolator's 96-bit load equality and the operand multiplexer of the offset decay are
       longer than one 32-bit add per cycle. The secondary's final stage does three 96-bit adds in
       one clk_ref cycle, which is inside the 20 ns budget by estimate only.
   * - Lost clk_sys after a clk_ref stall
     - When clk_ref restarts after a stall, one activity sample can match the previous one by
       chance (one in 16), so fault 0 pulses for one clk_ref cycle. The primary reload is not
       requested for such a single sample, but the fault is logged.
   * - clk_sys restart
     - clk_sys cannot see its own stall until it observes the first tick after the restart.
       tb_time holds its stale value with tb_valid high for up to 16 clk_sys cycles (12 measured
       in ``make test-top_sys_stall``).
   * - clk_ref-only reset
     - The output holds while clk_ref is away, and the secondary is reseeded from that held
       value, so the timebase loses the time clk_ref was in reset (about 500 ns in
       ``make test-failover_refreset``).
   * - Output against crystal time
     - The specification bounds the output within XC_BAND + 100 ns of crystal time while a
       trusted source drives it. With clk_sys at a steady in-tolerance offset nothing steers the
       primary to the crystal (the servo steers the secondary onto the primary), so the gap
       grows without limit: 1,093 ns after 21 ms at the offsets of
       ``make top_commit_random_long``, which fails on it. The bound needs a specification
       decision (against the trusted source, or a rate bound against the crystal).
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
     - The clk_ref reset returns the acknowledge toggle to zero. If the outstanding request had
       toggled from one to zero, that looks like an answer. In simulation clk_sys always sees the
       reset first and ends the access with PSLVERR, but with metastability the access could end
       OKAY with a reset value.
   * - Access violations
     - SYS_FAULT bit 11 is a sticky level, so a second access violation before software clears
       it is not confirmed or logged again.
   * - Servo history depth
     - A first over-threshold slot older than the 84-entry history is clipped to the oldest
       entry, so such a restore keeps part of the excess trim.
   * - Lockstep copies in synthesis
     - The copies and comparators are separate instances so that synthesis can keep them, but no
       synthesis run has shown them in the netlist yet, and nothing yet stops the tool from
       storing a copy's state in true polarity.
   * - Lockstep coverage of the log storage
     - The fault log storage has no copy, as the specification allows. A flipped log entry is
       not detected, and neither is a fault in the fault_in synchronizers or in the merge of
       the fault levels, which feed both cores alike.
   * - Minimal build
     - The freshness configuration words are stored and read back in the minimal build, where the
       registers of an absent unit should read zero.
   * - Detector statistics
     - The false-alarm figure counts one fast and one slow evaluation per slot, so its windows
       overlap. The 99% figure rests on 200 injections in CI. ``make detector-stats`` (2,000
       injections) is outside CI and was run once, with 2,000 of 2,000 flagged in time.
   * - Seeds of the older top-level tests
     - The simulator seeds the random streams of processes and objects from its own option
       (``+verilator+seed+1`` in every run), not from ``+seed``. The tests of the constrained-random
       classes reseed their process from ``+seed`` first. The older top-level tests do not, so
       their ``+seed`` changes only the oscillator jitter and the APB gaps, and the draws of
       ``$urandom`` are the same on every seed.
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
   * - Bound against crystal time
     - top_commit_rules and top_random_mix switch the bound of the output against crystal time
       off, because edge sets, steps and slews move the output on purpose. Monotonicity, the
       switch discontinuity, the reactions and the scoreboard stay on.
   * - Servo at the top level
     - top_servo_phase reads the error of every slot from XC_OFFSET at position 4 and checks
       that a second read agrees, so an update taken on a later pair would show as a trim
       mismatch. With jitter on both clocks the trim wanders by about 20 ppm around the
       offset (from 40 to 72 ppm at a 50 ppm offset), for which the specification gives no
       figure.
