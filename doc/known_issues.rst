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
   * - Latent-fault self-test
     - Not built. The injection ports of the detector and the cross-check exist and are tied
       off in the top level, and faults 14 and 15 are tied low.
   * - Lockstep copies
     - Not built. The failover controller and the fault core are separate modules, and the fault
       core has its inverted-state parameter, but no second copy or comparator exists. Faults 24
       and 25 are tied low.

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
     - The 22 top-level tests run in the second simulator in CI (``make sim-alt``). The unit
       tests run in Verilator only.

Targets not yet measured
========================

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Target
     - State
   * - At most one false fault per 1,000 random commits under traffic
     - top_commit_random runs 40 random commits under traffic in CI and counts no false fault.
       The 1,000-commit run (``make top_commit_random_long``, about 15 minutes, outside CI)
       counted no false fault in 1,000 commits, but the run fails its bound of the output
       against crystal time (see below). The test predicts only detector and fault_in
       confirmations, so a false fault of another source would not be counted as such.
   * - Every invalid commit rolled back within one grace period
     - Checked at unit level by regs_rollback and regs_grace. The planned top-level test
       (top_rollback) is not written.
   * - Servo phase and trim at the top level
     - Measured at unit level only (servo_lock, servo_gains). top_holdover checks the holdover
       rate against the crystal within 100 ppm, and sees the trim wander by about 20 ppm at
       nominal clocks, which the specification gives no figure for.
   * - Freshness alarm bound at the top level
     - The bound of 5 to 8 clk_sys cycles from an event (4 to 7 from a late deadline) is
       checked on every alarm rise in the unit tests (dv/unit/fresh). No top-level test of the
       freshness monitors is part of this release yet, and the unit was not synthesized on its
       own, so its timing at 360 MHz rests on its structure. Every stage holds at most one 32-bit
       subtract or compare, and the longest path is the loosened FRESH_MAX of a channel (a
       32-bit compare and a 2:1 multiplexer) through the 4:1 visit multiplexer of its lane.
   * - 90% line and branch coverage
     - Measured once by hand with ``make coverage`` (see Checks not run), not in CI.

Mutants
=======

Row m026 of the mutant table is waived as equivalent: it changes the expression of a lint sink
(``unused_inputs``) that drives nothing, so no output or state can differ. No proof tool was run
on it. Row m031 is waived as equivalent too: it changes the reset value of a stage-3 data register
of a freshness checker lane, which is never written back because the write-back is gated by the
stage-3 valid bit, low in the first cycle after reset. No proof tool was run on it either. These
two rows use up the two waivers the table allows. Every other row must be killed by its test in
``make mutants``.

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
   * - Servo holdover
     - The restored trim carries the proportional term of the slot it was taken from, so noise
       on that one pair stays in the holdover rate (about 17 ppm per 1.4 ns of pair error). A
       first over-threshold slot older than the 84-entry history is clipped to the oldest entry.
   * - Short freshness alarms
     - A freshness alarm can last only until the next good event, about 8 clk_sys cycles (22 ns)
       at the port rule. Faults 16 to 23 still reach clk_ref through the two-stage level
       synchronizer of the sys-side faults, which can miss a level shorter than two clk_ref
       cycles, so such an alarm may be neither confirmed nor logged until the sys-side fault event
       crossing replaces that path. FRESH_STATUS and FRESH_LAST show it in clk_sys.
   * - Step suspension of the freshness monitors
     - The channels suspend the time for 64 clk_sys cycles from the apply tick of a step. This
       assumes the step reaches tb_time within that time on either source, which holds by
       inspection of the primary and the interpolator paths but is checked at unit level only,
       where the testbench applies the jump inside the window.
   * - Detector statistics
     - The false-alarm figure counts one fast and one slow evaluation per slot, so its windows
       overlap. The 99% figure rests on 200 injections in CI; ``make detector-stats`` (about ten
       minutes, 2,000 injections) is outside CI and was not run.
