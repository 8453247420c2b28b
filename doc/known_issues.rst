============
Known issues
============

This list holds every feature not built yet, every test that still fails, every target missed or
not yet measured and every weakness we know of. Work may land with entries here, but a release has all its
features and no known data corruption or hang.

Features not built
==================

Every unit of the specification is built, the three optional units and the network input
with the vote included. Synthesis, layout, equivalence and the gate-level runs of both builds
were run on this tree with clk_net (figures in README.md). The CI time on two cores was not
measured on it, see `Checks not run`_.

Known failing tests
===================

These tests are listed in dv/known_fail.mk. They run and report, but do not fail
CI.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - servo_hold_fast
     - The test asks for more than the specification promises. The 0.5% fault comes at slot 100 of
       a loop that started at -30 ppm, and the slow check makes holdover restore the integrator of
       slot 35, where the loop is still settling. The holdover rate is then 1.075 ppm from the
       primary's rate before the fault, against the test's own limit of 1 ppm. The servo target
       applies only after 64 windows, and ``make test-servo_hold_fast_settled`` (the same fault at
       slot 130) measures 0.033 ppm. We keep the restore rule. On a copy of the design whose slow
       check restored from the fast window's reach, ``make test-servo_hold_fast`` measured 0.001
       ppm but ``make test-servo_hold_ramp`` (0.5% reached over 10 slots) measured 49.7 ppm.
   * - top_sys_gap_pair
     - A suspected fault of the snapshot path or of the ref-window reads of XC_OFFSET, not
       analysed. The test runs the eight step cases of
       top_sys_gap_step whose clk_sys gap of three to five clk_ref edges (45 to 96 ns) starts a
       sys_reload reload of the primary. We take the first snapshot tick at least 8 ticks after the
       restart, which comes after the reload. Its pair should arrive within 16 plus 4 ticks of that
       tick, as the requirement of one pair every 16 reference ticks and the missing-pair rule of
       the cross-check allow, and XC_OFFSET read 12 ticks after that tick should show the reloaded
       primary within about 3 ns. In all eight cases no new pair arrives within the 20 ticks
       (``make test-top_sys_gap_pair``), and XC_OFFSET keeps the pair shown before the snapshot
       tick. In the reload cases of the four gap tests (``make test-top_sys_gap_step``,
       ``make test-top_sys_gap_slew`` and their minimal-build forms) the first new pair was read 50
       to 72 ticks after the restart, so the pairs of two or three snapshot ticks after a reload
       are missing. Where the pair shown before was taken after the restart but before the reload,
       XC_OFFSET keeps the primary as it was before the reload (-53.3 ns after a gap of 58 ns, or
       the step and the gap together where the primary had not yet taken the step), and fault 7 is
       often set, which a stall of this length can also raise by itself. The tests read
       XC_OFFSET through the ref window and did not look at the answer's error flag, so reads
       that end with PSLVERR in that time are not ruled out as the cause. The specification
       (Ticks, slots and snapshots, and Cross-check) has no rule that
       withholds pairs that long after a restart. top_sys_gap_step and top_sys_gap_slew wait
       instead for the first new pair, up to 64 ticks after the snapshot tick, and pass.

Checks not run
==============

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - State
   * - CI time on two cores
     - ``bash .ci/run`` was not run on two cores on this tree. On eight cores it took 51.7
       minutes and 227 minutes of processor time, which puts a two-core run at about 115
       minutes at the least on that machine, close to the limit of 120 minutes. The same
       machine ran the unchanged longest proof at less than half the speed of the machine of
       earlier runs (see the verification plan, section Continuous integration).
   * - Layout and equivalence
     - ``make pnr`` and ``make eq-pnr-<build>`` run outside CI, by hand, on builds laid out
       whole, and both builds of this release pass them (figures in README.md). The only rule
       check is the router's own: the flow has no sign-off DRC or LVS deck for ASAP7, and
       neither was run. The equivalence check names all three reset pins, so it covers runs
       that start with all three resets low and nothing before the first reset. It runs with free
       registers in the one-way mode, and with the pulse rule off, so it does not look for
       glitches on clocks and resets or check the crossings between the two clocks.
   * - Gate-level simulation
     - ``make gate-sim`` and ``make gate-x`` run two scenarios, the second with a reset of
       each domain alone in mid-traffic, on the synthesized and the routed netlist of both
       builds. The runs are zero-delay (no delays back-annotated from the layout), so they
       check function and reset behaviour, not timing. The testbench reads the BUILD register
       and fails on a netlist of the other build. It drives clk_net at 250 MHz with a running
       PTP time and enables the vote, and sees the network input only through NET_STATUS,
       VOTE_NET, FAULT_STATUS_LO and irq. It reaches qualify but not admitted, which takes 64
       slots, and checks no NR or PN value. After the clk_net reset it accepts one or two
       network losses, because a boundary sample missing after the release can raise fault 28
       again.
   * - Formal proofs at reduced widths
     - The units take their widths from the package, so every proof runs at the design's widths
       except commit_timeout (a 4-bit timeout) and cpl_reg (12 bits). Two tasks of ``make formal``
       are bounded: the read-back of a log entry through LOG_INDEX in fault_unit at depth 14,
       before the log wraps, and the integrity check of cfg_sets at depth 6. cfg_sets covers the
       default build only, because the minimal build stores no freshness words or SELFTEST_CTRL
       and its active set differs from the reset set there. No proof shows that the lockstep
       comparators catch a flipped bit. Only the lockstep unit tests and the force_lockstep tests
       check that. That the event crossing keeps one event in flight and sends merged events once
       is proved only until the first reset after power-up (event_bridge). Over any number of
       resets only the rule that no pulse is invented or repeated is proved (event_resets,
       event_resets_free). No proof bounds the crossing's delay or shows that an event is not
       lost. The ref-window proof (refwin_resets) runs with a 3-bit REF_TIMEOUT, with
       accesses to four offsets (REF_SCRATCH, LOG_RETIRE, XC_OFFSET_LO and an unmapped one) and
       with one free bit of write data and of clk_ref status, because the full words kept pdr from
       finishing in 25 minutes. Its free task, where either clock may stop, does not check that
       clk_ref serves a request with its own fields and that an OKAY read returns the answer
       clk_ref gave to it, because pdr had not decided these two after 22 minutes. The steady
       task proves them with clk_sys running at least as fast as clk_ref. The network sample
       proof (net_resets) carries one free bit of the seconds and one of the nanoseconds, with the
       other bits of the network time at zero, because with the full 78 bits pdr had not decided
       the data check after 30 minutes while it had proved every other rule.
   * - Coverage in CI
     - ``make ci`` builds the tests with coverage and runs ``make coverage`` after its test step.
       The optimized top-level builds find the file to leave unoptimized by the name of the
       task states_reach in the generated C++, so a renamed or a new task of that size would
       again hold the test step for more than 20 minutes of compiling. Bins that a run misses
       must be listed with their reason in dv/top/cov_known_missed.tsv, which holds one, and a
       missed bin not listed there fails the step. The two-core figure of CI (72.4 minutes, see
       Continuous integration in the verification plan) was taken with other jobs on the
       machine's other cores and on a tree before the testbench race fixes and the last five
       top-level tests, which add under a minute of processor time. The compiler cache that
       the mutant step relies on for its time is installed by ``.ci/run``. Without it the
       step takes about 20 more minutes of processor time.
   * - Second simulator
     - The unit tests run in Verilator only. In CI the second simulator runs the seven
       top-level runs with the proofs' assertions bound in and seven top-level tests from a
       random two-state start of the design (``random_start.<test>`` in ``make sim-alt``), each
       with one start state drawn from the test's seed. The other top-level tests run there only
       in ``make sim-alt-all``, outside CI. In the last whole run of all of them, on 8 cores,
       they took about 70 of the 75 minutes that the runs of that step added up to.
   * - clk_sys register integrity and primary time at the top level
     - No port can corrupt a stored register, so top_sys_fault_events and top_sys_fault_switch
       force the register unit's integrity line at the top for one clk_sys cycle. The force acts
       behind the register unit, so SYS_FAULT bit 2 is not set and not checked there, and the
       complement check itself runs only in regs_integrity. No port can move the primary's time
       alone either, so top_net_phase_fault forces the primary's low nanosecond register
       (u_primary.lo_q) to its own value with one clear bit set, from bit 9 up, in the second
       half of one clk_sys cycle and releases it before the next rising edge, so the register
       counts on from the forced value and the output jumps forward by 2^k ns once. The time
       model is told of the jump as of a step. The test has a build of its own with the force
       (PRIMARY_TIME_FORCE) and stays out of the coverage run.
   * - Detection at the top level
     - No top-level test measures the detection latency, the share of injected faults flagged or
       the false-alarm rate. These figures come from detector_targets (``make detector-targets``),
       which drives the detector with snapshots from two modelled oscillators.

   * - Network input and vote in proofs and timing reports
     - The vote and the network sample bridge have proofs (vote, net_resets), and the network
       checks have none. clk_net is timed at 4,000 ps (250 MHz), the fastest rate that the
       specification allows, at both corners, and the layout report gives the activity-code
       paths of clk_sys and clk_net against their bounds. The synthesis report of the minimal
       build has no clk_net figure, because no register of that build runs on it.
   * - Second simulator
     - Apart from the four scenarios that run the proofs' assertions (top_formal_sva_net,
       top_formal_sva_net_ref_reset, top_formal_sva_net_clock and top_formal_sva_net_reset), the
       top-level tests of the network input run in Verilator only. ``make sim-alt-all`` was not run on them.

Targets not yet measured
========================

Every target of the requirements has a figure from a make target, listed in the verification
plan. The targets of the vote were measured by ``make vote-stats`` and ``make vote-band-stats`` on
units that the fixes of design review rows RR-36 to RR-40 left unchanged, and by the network top-level
tests, which pass on this tree. The
longer commit run with the NET fields (``make top_commit_random_net_long``) passed on the tree
just before that fix (0 false faults in 1,000 commits) and was not run again. The runs outside
CI (``make detector-stats``, ``make top-failover-seeds``, ``make top_commit_random_long``,
``make top-holdover-rate`` and ``make detector-phase-low``) and ``make
test-servo_hold_fast_settled`` were last run on the release 1.0 tree, where every one of them
passed and each figure met its target. They were not run again after the changes of design
review rows N-1, N-2 and RR-29 to RR-40. The holdover rate has no target in the requirements.

Targets missed
==============

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Miss
   * - Blame of a band-first 300 ppm episode of clk_ref, at least 99% right
     - The band-first runs with the band model (Band-first episodes in the
       verification plan) miss the target in at least one clk_ref 300 ppm case at every band
       from 20 to 60 ns, at clk_net 100 and 125 MHz, and at 100 ns with clk_net at 125 MHz. Below a band of about 30 ns
       with the servo off the band rises 3 to 4 slots after the onset, before R and C of NR show
       the step. A slow step crosses the band edge by only 0.1 ns per pair, so the level often
       falls again before the next evaluation, and the episode is decided at the fall on an
       evaluation without evidence and blames the primary. ``make vote-band-stats
       VOTE_BAND_ARGS="+seed=8 +band_runs=100 +band_slow_ns=20"`` gives 88 of 100 at +300 ppm
       and 98 of 100 at -300 ppm with the servo off, 1,585 of 1,600 band-first episodes in all.
       With ``+net_mhz=100`` added it gives 80 and 88 of 100, 1,563 of 1,600. From 30 to 100 ns
       single cases still lose 1 to 3 episodes in 100, also at the defaults of the make target
       (40 ns, clk_ref +300 ppm with the servo on, 98 of 100). In most of these misses clk_net
       sits at the corner on the side of the step, so NR carries only 250 ppm and its P passes
       the leak by only about 1 ns per slot. R, C and P then stay within a few ns of their floors
       until P or S passes its limit, and the clk_net sample noise can hide the step.
       Every clk_sys and every 0.5% episode was blamed right. The rule of the vote was not
       changed for this.

Mutants
=======

Rows m047 to m054 are the share of the network bridge, the network checks and the vote, drawn by
the draw script, and each is killed by its test. Rows m028 and m037 name the lines where their
statements stand now, after lines were added above them. Row m005 (the reset value of loaded_q in the primary timer) names timers_pri_reset_load now. Since the first tick after a clk_sys reset no longer loads the primary, timers_pri_random no longer catches it (why that test passes with the first load missing was not analysed), and the new test, which checks the first load after a reset, kills it. Row m026 of the mutant table is waived as equivalent: it changes the expression of a lint sink
(``unused_inputs``) that drives nothing, so no output or state can differ. No proof tool was run
on it. Rows m016 and m018 left the table because their lines are gone. Row m046 takes the place
of m018 on the new line of the output stage that flags a changed slew step. Every other row must
be killed by its test in ``make mutants``.

Weaknesses found by reasoning or by probes
==========================================

These behaviours are known and are not covered by a failing test.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Area
     - Weakness
   * - Step rule at the top level
     - The secondary model keeps one reading for each apply tick a step may have, three ticks
       unless the step was written while clk_ref stood still. A design that misplaces the rule's
       bound by a tick is then found only for steps written in a clk_ref stall. A skip is seen
       only where the skipped snapshot would have dropped the step: in top_seed_step the stops at
       phases 9 and 10 give the same output whether the reseed waits or not, because the source
       of that snapshot already holds the step. top_ref_reset_step places steps around the first
       seed after a clk_ref reset, but no top-level test places a base correction near a seed or
       reseed (the unit tests timers_sec_step_reseed, timers_sec_step_seed and
       timers_sec_step_follow do), and the rebase of a distrusted secondary is not modelled at
       the top level. A step of zero is kept both as a step and as none,
       because the specification says it changes nothing. The output time model still places
       the seed after a clk_sys stall that ends in a clk_ref reset at tick 16, so where a step
       moves that seed to tick 32 its check there is only weaker.
   * - Step latency at the output
     - tb_time shows a step 16 to 17 clk_sys cycles after the edge of its apply tick A in
       top_ref_reset_step, and at four of five clk_sys phases of top_sys_gap_step the jump
       falls after the observation of tick A + 1. The specification says that the primary
       adds a step in the cycle that observes A and that its value when it observes A + 1
       holds it, and with the 9-cycle output pipeline that reads as about 12 cycles. The
       tests check only the second statement, so the first is loose and its exact cycle is
       unchecked. In top_sys_gap_slew the last slew step reaches the output one cycle fewer
       than the slew's step count after the cycle in which a step applied at the same tick
       does. The specification (a step in the cycle that observes A, a slew from the next)
       gives exactly the step count, and the test allows one cycle either way.
   * - Failover model after a load of sel_secondary
     - A variant of top_fo_predict with one commit of sel_secondary from the primary before its
       random events (a probe, not committed) failed once: the design moved from lockout to
       ready in clk_sys cycle 125,363 while the failover model was still in lockout. Whether
       the design or the model places that move wrongly was not analysed. The bin of that load
       is listed as missed in dv/top/cov_known_missed.tsv.
   * - Short band excursions of the reference
     - A band episode that ends before any network evaluation has seen the deviation is decided
       at its fall from the last evaluation, which holds too little of it, so the rule blames
       the primary. A clk_ref excursion shorter than a slot therefore raises fault 6 for one
       cycle and fails the output over onto the secondary that caused it (top_net_band_short
       shows this as the specification asks). The detector or the next band episode blames the
       reference later, and the controller then fails back at once.
   * - Cross-check pairs near a re-phase
     - The pair captured across a re-phase reaches clk_ref no earlier than the restart, so the
       restart alone leaves it out. No assertion guards that order, so a register added on the
       restart path would break it unseen. An over-band pair captured 3 to 7 ticks before a
       re-phase is judged before the restart arrives and returns the controller to holdover
       once more. The usual re-phase paths produce no such pair. Found by reasoning.
   * - clk_sys stall right after a restart
     - If clk_sys stops again between the second and the third edge after a restart, the stall
       pulse of the first stop comes only after the next restart. Found by reasoning, no test.
   * - Secondary after a reference blame
     - While the secondary is distrusted and the output is on the primary, it follows the
       output time at every pair. The first follow after a blame takes back all the drift that
       the secondary built up before the vote blamed it, so software reading SEC_TIME sees it
       step back once. A pair older than 251 ticks is never followed, and a follow is skipped
       for a pair less than three ticks after a step lands.
   * - Network model after a clk_sys reset
     - When the vote is enabled again after a clk_sys reset, the network model expects
       NET_STATUS to read admitted while the design still reads qualify (0x05 against 0x06 in
       73 reads, seen in a trial of top_net_v5_sys_reset with its calm reset first). Not
       analysed. top_net_v5_sys_reset therefore measures its calm reset last, and no test
       re-admits the network source after a clk_sys reset.
   * - Commit code coverage
     - The commit-code cover points have no bin for CS_BAD_REACT yet, so the coverage step does
       not show that top_commit_both_bad_failover reaches it.
   * - Network bridge
     - A clk_ref stall that lasts a multiple of 16 clk_net cycles can raise the lost flag of
       clk_net for one clk_ref cycle after the stall. The vote ignores a lost clk_net for two
       evaluations after the reload of such a stall, so no fault 28 follows from it, but the
       case has no test. The extra hold-off cycle after a clk_net reset matters only when a
       flip-flop goes metastable, which simulation does not model. A sample captured just
       before a clk_net reset can be presented up to one clk_ref cycle before the reset is
       seen in clk_ref.
   * - Reload after a second clk_sys stall
     - A single clk_sys stall reloads the primary at the first observed tick with sys_reload,
       which clk_ref writes only after it has seen the activity code move again. That tick is
       written after the restart and observed 2 to 3 cycles after its edge, unlike the first tick
       after the restart, so the load follows the rule of the primary timer. top_sys_stall_land
       checks the landing within 1.5 PRI_INC at random phases and stall lengths. An earlier probe
       that requested a reload at the first tick after each restart, without the failover
       controller, saw loads up to 300 ns behind, and neither they nor its loads a tick late come
       about with the controller in the loop. A second stall that ends while the ticks of the
       first episode still carry sys_reload is different. The first tick after its restart is
       stale, is skipped and carries sys_reload, so it reloads the primary, which lands behind by
       the time from that tick's edge to the restart, less lat. A probe with second stalls of 9 to
       148 ns that began up to 150 ns after a first restart saw this once in 24 rounds, about 10
       ns behind after a second gap of 40 ns, where no reload would have left the primary about 37
       ns behind. No test checks it, and the specification still asks for that load.
   * - Silence level of the tick bridge
     - The tick count and the silence level cross into clk_sys in synchronizers of their
       own, and each tick bank carries the level that clk_sys is to see beside its count.
       Where clk_ref toggles the level just as clk_sys restarts after a stall of about 8
       clk_ref cycles, metastability can make one of the two arrive a cycle after the
       other, and clk_sys then observes that tick a cycle late. Found by reasoning. The
       simulation has no metastability, so no test shows it.
   * - Failback from a distrusted secondary
     - The immediate failback waits until the primary is valid, its time is not stale and no
       holdover correction is due. After a skipped tick that can take up to about 8 ticks. The
       unit tests check the bound without skipped ticks only.
   * - clk_ref copy of the minimal build
     - wtb_cfg_ref of the minimal build drops the flip-flops of the NET words but still keeps
       those of the freshness and self-test fields, because it has no parameters for those
       units. They are constant and unread.
   * - Top-level model of the vote
     - The reference model predicts NR and PN from the PTP time at the clk_ref boundary edge,
       so its tolerance is two clk_net periods plus 3 ns (three times that for the phase
       values). It does not predict the rises of fault 28. top_net_random never deviates
       clk_sys or clk_ref, so blames are exercised only by the directed network tests and the
       statistics bench. The PTP model has no wander or jitter of its rate, only of the
       clk_net edges. A load in the same clk_ref cycle as a detector rise cannot be placed at
       the top level, because loads come at slot boundaries and detector levels rise at
       position 16, so top_net_commit_vote places the load at the boundary of the confirming
       evaluation and the same-cycle rule is tested at unit level (vote_load_cycle). The
       model has no cross-check, so it decides band episodes only in the tests that hand it
       the band level read from XC_STATUS at every pair (top_net_phase_fault,
       top_net_band_short and the top_net_band_first tests). The band level itself is
       therefore taken from the design there, and its timing is checked only through the
       tick of the decision. An episode decided at its rise and failed over is cleared by
       the re-phase before the read of its pair, and the tests then take it from the rise
       of fault 6 or 26, with the pair before the fault as its rise. For such an episode
       the tick check only places the fault within 16 ticks of a pair chosen from the fault
       itself, and only the blame is the model's own. This was the case for six of the eight
       episodes of ``make test-top_net_band_first_sys``.
   * - Timing at 360 MHz
     - The layouts of this tree meet timing at both corners with the 10% setup uncertainty of
       the constraints still applied (README.md). With ideal clocks ``make synth-default``
       leaves only 72 ps (2.6%) of the clk_sys period, because the freeze flag of the
       interpolator (value_plus_q) drives all 32 bits of plus_high_q and ideal clocks charge
       that fan-out before any buffer is placed. The layout estimate of synthesis keeps the 10%
       rule. Synthesis spends any slack it is given on area, so these figures move from run to
       run. The margin is thin: the estimate of the default build lands within a few tens of
       picoseconds of the 10% rule, and its latest path can move to the output stage
       (pri_time to pri_advance_q), where one run fell to 9.1%. The fast-corner delays of a few XOR, XNOR and half adder
       arcs, whose fast and slow library descriptions differ, were not examined.
   * - Constant register bits
     - ``make synth`` lists every register bit of the source that has no flip-flop in
       removed_by_register.txt. The list of the first synthesis run was checked by register name
       and width, without a proof. Every entry is of an expected kind: tied-low faults, zero upper
       bits of widened fields, unread bits and bits equal to another bit. For example, slot ticks
       are multiples of 1024 and never land in bank 1 of the tick bridge, so that bank's slot flag
       is constant (the bridge checker asserts it). The per-tick load flags of the bundle
       (cfg_load, lkg_load and lkg_update) are read by no clk_sys logic, which uses the load
       generation and kind, and are kept for the testbenches. The second select bit of the
       failover controller mirrors the first. No bit of a register pair, compare or integrity
       level is among them.
   * - Lost clk_sys at a clk_ref edge
     - The bound of four clk_ref edges for fault 0 assumes that the last clk_sys edge before a
       stop is not inside the sampling window of a clk_ref edge. If it is, the synchronizer can
       take the code before that edge, and fault 0 comes at the fifth edge. The same holds when
       that last edge also toggled the gap level of a clk_ref stall declared just as clk_ref
       restarted, because the toggle can then be taken one edge later than the code. We found
       this by reasoning. The simulation has no metastability, so no test shows it.
   * - clk_sys restart
     - tb_valid falls within three clk_sys cycles of a restart after every stall that
       spans two clk_ref edges or more, because clk_sys sees the missed edges in its own
       count of clk_ref cycles and the silence level of clk_ref. A stall that spans at most
       one clk_ref edge is not seen at all. With clk_ref running, only a stall that spans
       three clk_ref edges or more (two still samples of the activity code) is followed by a
       reload that wins the stall
       back. After a stall over two edges the primary, and with it the output, stays behind
       by the time that clk_sys lost (under 60 ns), and after a stall over one edge or none
       it does so with tb_valid high, so the lag of such stalls adds up. After a stall that
       ends while clk_ref is in reset,
       or before clk_sys has observed a tick after the reset, the primary is reloaded from
       the reseeded secondary, but that secondary was seeded from the lagging output, so
       the output stays behind by the whole stall (1 us in ``make
       test-failover_stall_reset`` for a 1 us stall). A clk_ref reset that begins and ends
       within the stall is never seen in clk_sys, so the stall counts as a skipped tick,
       tb_valid is low for eight ticks and the output stays behind by the stall as well.
       We keep this for the release because clk_sys cannot see its own stall and a clk_ref
       reset clears everything in clk_ref that measured it. The output never decreases.
       ``make test-failover_short_stall`` runs 92 stalls of 10 to 120 ns at four phases
       against clk_ref, with the lost clk_sys check of clk_ref modelled in the testbench.
       The 18 that spanned at most one clk_ref edge lost 8.6 to 33.6 ns and kept tb_valid
       high. The 16 over two edges lost 23.6 to 53.6 ns, with tb_valid low for 61 to 67
       cycles and no reload. The 58 over three edges or more (43.6 to 118.6 ns lost) were
       reloaded, with tb_valid low for 36 to 44 cycles, and the output was then within
       1.4 ns of the crystal, less its 9-cycle pipeline. Before the first reload, the first
       31 stalls had left the output 798 ns behind. The unit tests failover_skipped,
       failover_stall_reset and bridges_stall_reset cover stalls of 45 ns to 10 us. No
       top-level test covers a stall shorter than 120 ns with clk_ref running, so the tick
       bridge and the detector of the design have not run such stalls.
       At the top level, ``make test-top_sys_stall_ref_reset`` ends eight stalls of 100 ns to
       10 us inside a clk_ref reset. In each, tb_valid is low from the fourth clk_sys edge
       after the restart until the reload and the output then lags the crystal by the stall
       (10,000.3 ns in Verilator and 9,997.5 ns in the second simulator after the stall of
       10 us).
       When fault 0 pulses after a clk_ref stall, tb_valid also drops for about 8 clk_sys
       cycles.
   * - clk_ref-only reset
     - With the output on the secondary, the output holds while clk_ref is in reset and the
       secondary is reseeded from that held value, so the timebase loses the length of the reset
       (about 500 ns in ``make test-failover_refreset``). tb_valid is low throughout, and the
       output neither steps back nor jumps. We keep this, because clk_sys is then the distrusted
       clock and the only measure of the outage, and running the output on it would let a bad
       clk_sys move the time unchecked. On the primary nothing is lost. A lag of the reseeded
       secondary inside the committed band does not restart the lockout, because clk_ref reloads
       the active set at tick 1.
   * - Set reload after a clk_ref reset or stall
     - clk_ref reloads the clk_sys active set on the edge of tick 1 after its reset, and after a
       stall when the first snapshot with the ref_lost flag arrives, so the band of the reset
       set no longer judges pairs after a clk_ref reset (``make test-regs_ref_reload``,
       ``make test-detector_reload``). Two limits remain. The reload after a reset takes the
       active bus at the third clk_ref edge after rst_ref_n rises, while the commit timeout may
       write that bus until clk_sys has seen the pin rise, up to three clk_sys cycles later.
       With the crossing paths constrained to one clk_ref period, the bus has settled in time
       only while clk_sys runs above about 150 MHz. A copy torn there is not caught by the
       integrity check, because both of its halves take the same word, and it lasts until the
       pending commit loads at tick 1,024 (the timeout fires only with a commit pending). After
       a stall, a pair taken before the stall but read after it, and the evaluation of a slot
       that ended fewer than 12 ticks before the stall, are still judged with the set of before
       the stall, because clk_ref learns of its own stall only from the ref_lost snapshot.
   * - Short resets
     - A rst_sys_n pulse shorter than three clk_ref cycles may not be seen in clk_ref, which then
       keeps the old committed set while clk_sys returns to the reset set. The specification
       requires the longer pulse.
   * - clk_sys stopped at its reset
     - clk_ref reloads its copy of the active set in the first cycle in which it sees a clk_sys
       reset, and takes the clk_sys sets as they are then. A clk_sys that is stopped when its
       reset begins resets its sets only once it runs, so the copy takes the old set, and the
       reload at the next slot boundary corrects it only if clk_sys runs again before that
       boundary. No test stops clk_sys across its own reset. A reset after a committed SEC_INC
       that differs from the reset value now changes the secondary increment in mid-slot, and
       no test covers that either.
   * - Reseed after a clk_ref stall
     - The reseed waits for a snapshot whose source is valid and not stale and that the step
       rule does not skip, which can take up to about three snapshot intervals. Meanwhile the
       secondary lags by the clk_ref stall, and its pairs are left out of the cross-check.
       Nothing bounds the wait: software that writes a step landing within three ticks before
       every snapshot keeps a reseed, or a first seed, waiting for as long as it does so (found
       by reasoning, not probed). The step rule's margin of three ticks assumes that clk_sys
       observes a tick within three clk_ref cycles of its edge, which holds at the clock rates
       of the requirements but was not derived for other ratios. The failover model of the
       top-level testbench bounds the reseed after a stall at 24 ticks plus one snapshot
       interval for each snapshot that a step or a clk_sys stall may make it skip. No
       failover-model test judges a band excursion after a clk_sys stall that follows a clk_ref
       stall, because in top_seed_step every clk_sys stall reloads the primary.
   * - Primary load at a base correction
     - A re-phase or sys_reload load of the primary at the tick whose bundle presents
       hold_corr_valid takes sec_time of that tick, which does not hold the correction, while
       the secondary adds it from the next tick on. The primary then lags the secondary by the
       correction, which the cross-check sees as an offset. The specification prescribes this
       load. Found by reasoning, no test.
   * - Slew over a clk_sys stall
     - The primary's slew stands still while clk_sys is stopped, and the secondary slews on. After
       the reload that follows a stall of three or more clk_ref edges the primary holds the
       secondary's progress and still has its own remainder, so in all it absorbs more than the
       amount by the secondary's slew over the stall. A slew whose apply tick the stall skips
       starts late on the primary and does the same. The specification says so (Timebase
       operations). ``make top-slew-stall`` (outside CI, servo gains zero) reads XC_OFFSET after both
       timers ended the slew: -40.0 ns after a 40 us stall at SLEW_RATE 1048 against -40.0 ns
       expected from the secondary's slew over the stall, and within 2 ns of the expected value
       for every stall from 300 ns to 40 us at SLEW_RATE 1048 and 262. The servo then pulls the
       secondary onto the primary. The run itself fails, on the time model of the testbench,
       which does not follow a slew that runs on across a stall and its reload.
   * - clk_sys stop just after a clk_ref edge
     - A clk_sys stop that begins within about 2 ns after a clk_ref edge and spans only the next
       edge can miss the first edge as well, because that count had not reached the tick
       synchronizer when clk_sys stopped. clk_sys then sees a skipped tick and holds tb_valid low
       for about 50 cycles, where the specification (clk_sys stall) says that a stall over one
       edge is not seen. The specification gives no setup window for the count, so which edges a
       stall spans is loose by the synchronizer's latency. Seen in a placement of
       top_sys_gap_corr, which now keeps its clk_sys edges 3 ns away from clk_ref edges.
   * - Two corrections in one clk_sys stop
     - clk_sys learns of a holdover correction whose tick it skipped from the parity of
       the corrections in the bundle. Two corrections within one stop change the parity
       twice, so both are lost and the next load steps the output by their sum. Two
       corrections need two holdover entries, which come at least a slot (20.48 us) apart.
       Found by reasoning, no test.
   * - clk_ref reset inside a clk_sys stop
     - A clk_ref reset that begins and ends while clk_sys is stopped is never seen by
       clk_sys, which keeps its operation toggle. After an odd number of operations clk_ref
       takes that toggle as a new request after its reset and applies the last operation
       again, on the secondary alone (design review row RR-41). A step is then overwritten
       by the seed, but a slew runs on the secondary only and the band fault fails the
       output over. Found by reasoning, no test.
   * - Step before the first seed
     - A step written at power-on before the secondary is seeded is added by the primary
       before its first load, and the first seed, from a snapshot without a valid source,
       starts from zero. Neither timer then holds the step, while OP_STATUS says applied
       (design review row RR-42). Software must wait for tb_valid before it sets the time.
       Found by reasoning, no test.
   * - Operation sent just before a clk_sys reset
     - After a clk_sys reset an operation waits until clk_sys has observed a bundle with
       op_ack 0 at least 40 cycles after the reset. The wait assumes that clk_ref sees the
       toggle of the reset within that time. An operation accepted in the last cycles
       before the reset whose toggle clk_ref latches just before it stops, followed by a
       new operation while clk_ref is still stopped, could still meet a stale op_ack.
       Found by reasoning, no test.
   * - Move of a reference blame
     - A reference blame moves to the primary only on a confirmed PN check whose NR check of
       the same kind is clear. At 0.5% the move comes up to 7 slots and 16 clk_ref cycles after
       the clk_sys onset (143.7 us against 164 us), against about 5 slots for a fresh primary
       episode. A network source that is excluded or lost during a reference-blamed episode
       cannot move it, and it cannot qualify again while clk_sys deviates, because PN stays
       above its on-threshold. A double fault in which clk_ref and the network deviate together
       so that NR stays clear while PN is confirmed moves the blame wrongly and fails the output
       over onto the deviating secondary, which a vote of three cannot tell apart. When the servo
       enters holdover after a move, it restores the trim from before the reference episode,
       and its base correction counts trims that the follow of the distrusted secondary had
       already taken out of its phase. That could leave a phase error after the failover,
       without a step. The last two points were found by reasoning and have no test.
   * - Crossing metastability
     - Simulation has no metastability. A torn tick bundle is possible in theory when clk_sys
       stops with a count change inside its synchronizer and restarts with a ref edge on the
       capture edge.
   * - Ref-window writes that end without an answer
     - A write that ends with PSLVERR without an answer can still take effect once afterwards,
       because its request stays live and clk_ref serves it when it can. That happens after a
       timeout, as the specification states, after a clk_ref loss, and after a clk_ref reset that
       clk_sys sees only after it sent the write, which needs clk_sys to stall around the reset.
       SYS_FAULT bit 6 marks only the timeout. The refwin_resets proof allows these cases. It
       proves that no write takes effect after a clk_ref reset that came after the write was sent.
   * - Ref-window errors after a stall
     - An access that a stalled clk_sys sends while clk_ref is in reset, because it has not seen
       the reset, can end with PSLVERR and no effect. After a clk_sys reset with clk_sys stalled
       around it, clk_ref can miss the raise of the live bit, and the first access then ends with
       PSLVERR and no effect too. Neither case is run in a test.
   * - Sys-side fault events
     - A clk_sys event of fault 10 while the clk_ref integrity level is high is not confirmed,
       because the two share one input. An event in flight when clk_ref resets is sent again
       unless its acknowledge got back first, so it can be confirmed once before and once after
       the reset. Events of one fault closer than the round trip merge as the specification
       states.
   * - Output time model at the top level
     - On the secondary the model follows the interpolator and the offset only relative to the
       output at the switch, because the absolute secondary time is not visible at the ports. The
       switch cycle is checked against the old source's advance, and the offset captured there
       only through the output's advance in the cycles after it and through its decay. Its value
       is not compared with the two sources. At a failback the switch cycle is judged only as
       exactly as the open readings of the interpolator allow, which right after an anchor
       accept any advance up to the increment or any load.
       A tick's increment is learned from the output, not predicted
       from the servo's trim, so a wrong trim within the servo clamp is caught only by the rate
       bound. The ticks around a holdover correction (slot positions 43 and 44), a timebase
       operation and a configuration change are checked only for a forward-moving output. The
       position of the tick load in the output (13 or 14 cycles after the clk_ref edge) was
       measured on the design. The failover states are checked for legal moves and the lockout
       length here. The top_fo tests predict them from the fault levels with the failover model
       (see Failover model at the top level). A slew that is running when the output returns to the primary is followed only
       until it ends, without its remaining amount.
       The rate bound takes 2r for an interval with a cycle in which the offset decays while
       the model holds a slew pending (up to 96 cycles after its acceptance), so a slew that
       is accepted just before a decay ends and starts after it still gets the wider bound.
       A clk_ref reset that meets an operation 16 or more cycles after its acceptance may come
       before or after the apply tick, so the model then allows the step, or the first addends
       of the slew, without requiring them, and the register scoreboard does not compare
       OP_STATUS again until the next accepted operation.
       The servo's trim per slot, the holdover restore and the base correction are modelled
       only in the servo and holdover model tests (see Servo at the top level). The quick
       check and the clamp at the distance modulo 256 ns after a step that wraps the distance
       are checked by top_interp_wrap alone, on one step of 240 ns.
       Mutant row m017 (a deliberate test bug in the interpolator's distance flag) was applied
       to a copy of the design and run by hand. top_clamp_decay and top_interp_wrap give the
       same output on it as on the design, cycle for cycle. The unit test
       failover_interp_fast kills it in the cycles after reset, before the interpolator's first
       load, while the interpolator still holds zero. The output does not show the interpolator
       until it has been loaded, so we found no top-level stimulus that shows the mutant.
   * - Guard hold on the secondary
     - The output time scoreboard checks that a held output keeps its value on either source,
       but it does not model where the interpolator stands during a hold. It follows the
       interpolator afresh from the first output after a hold on the secondary, so that output
       is checked only against tb_time never decreasing and the rate bound. In
       top_sys_fault_switch the switch that fault 12 causes comes inside the hold. The test
       counts 12 held outputs before each of its three switches, and the scoreboard 89 held
       outputs in all (``make test-top_sys_fault_switch``).
   * - Latency change and the interpolator
     - The interpolator now holds its value after a lowered XC_LATENCY (RR-23), and the
       failover unit test failover_latency_lower runs the change on both sources. No
       top-level test lowers XC_LATENCY. top_cov_checks, whose first version did so, still
       lets the secondary fall behind through SERVO_TRIM instead.
   * - Failover model at the top level
     - The failover model runs only in the four top_fo tests and top_seed_step, which keep to
       nominal clocks and have no detector, band or guard fault. It has no cross-check. The one band excursion it
       predicts is that of the first usable pair after a clk_ref outage on the secondary, whose
       offset it computes from the timing of the outage. It therefore assumes that the pairs
       were within its 30 ns margin of zero before the outage, and it does not compare the
       offset with XC_OFFSET. The specification gives no latency from a pair to its excursion,
       so the move back to holdover is accepted at any of the 16 ticks after the pair. The band
       fault is not predicted, and the request held over an outage is only ever a fault_in
       request. Detector confirmations as a failover cause and clk_sys resets are not run with it,
       and clk_sys stalls only in top_seed_step, where each stall reloads the primary, so no
       pair after an outage is judged for a band excursion and no re-phase waits for a seed. Its windows are one cycle wider on each side than the specification's
       latencies. Whether the return of the count to zero at a clk_ref reset counts as a low
       slot tick is left open by the specification, and the model accepts either.
   * - Servo history depth
     - A first over-threshold slot older than the 84-entry history is clipped to the oldest
       entry, so such a restore keeps part of the excess trim.
   * - Lockstep copies in synthesis
     - ``make synth`` keeps 53 of the 55 state bits of the failover controller's copy and 281 of
       the 305 of the fault core's copy in the default build, and checks that each comparator
       reads them. The 24 missing bits of the fault core copy are constant, as in the main core,
       and the two missing bits of the controller copy are twins of other bits, as one bit of the
       main controller is. The synthesis keeps the polarity of every register, so the copies
       store their state inverted as written. Both routed netlists were proved equal to their RTL
       (see Layout and equivalence).
   * - Lockstep coverage of the log storage
     - The fault log storage has no copy, as the specification allows. A flipped log entry is
       not detected, and neither is a fault in the fault_in synchronizers or in the merge of
       the fault levels, which feed both cores alike.
   * - Self-test reach
     - A round checks the over and calm answers of the three detector compares, the band
       compare of the cross-check, and that both targets answer each injection in the cycle
       after taking it, before the deadline at position 527. The window arithmetic, the
       histories, the N-of-M counts, the fault level registers and the threshold registers
       themselves are not checked, because the injected values follow those same thresholds.
       With OFF at zero no value is calm, so a calm compare stuck at false answers correctly
       there and is not found. It changes nothing in that case, because such a check never
       releases anyway. Rounds and their deadline are placed by the tick count, so a tick count
       that stops also stops the rounds, and no self-test fault rises for it. While the selftest
       unit test or a top-level force test of the self-test forces a compare or a handshake,
       the assertions of the checkers concerned are off, and in Verilator every assertion is,
       because it ignores the scope of ``$assertoff``.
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
     - The channels suspend the time for 64 clk_sys cycles from the apply tick of a step. This
       assumes the step reaches tb_time within that time on either source, which holds by
       inspection of the primary and the interpolator paths but is checked at unit level only,
       where the testbench applies the jump inside the window.
   * - Failover at random onsets
     - top_failover_onset draws the kind of the deviation and its sign with plain random numbers,
       so the 16 seeds of ``make top-failover-seeds`` (301 to 316) gave 5 onsets of 0.5% to 3% and
       11 of 300 to 1,000 ppm, 8 with clk_sys fast and 8 slow. The latency is counted from the
       clk_sys cycle that first sees irq, which rises at the confirming clk_ref edge. The test
       does not check the confirmation time against the detector model, and the two differ at some
       onsets: in seed 308 (about 500 ppm fast) the model confirmed one slot before the design,
       and in seeds 301 and 303 (2.4% and 3% fast) it confirmed nothing before the switch. In
       top_interp_clamp (seed 137, 3% fast) the model places all three confirmations in slot 7,
       two slots after the design and inside the grace period of the test's PRI_INC commit. There
       the rollback model rolled the commit back while the design, as the specification says for a
       fault whose level stays high, kept it, so the commit clears cfg_sensitive of faults 3 to 6.
       Why the detector model confirms late at large offsets was not analysed.
   * - Coverage
     - The coverage step of a CI run of this tree (``make ci`` on a clean clone) gave 98.9% of
       the lines (1,730 of 1,749) and 98.4% of the branches (917 of 932) of rtl/, without
       rtl/chk, and 449 of 450 cover bins. The bin it missed is listed in
       dv/top/cov_known_missed.tsv with its reason. Two units are below 90% on their own. In
       wtb_regfile (3 of 4 branches) no read outside the array can happen, because three
       instances have a power-of-two depth and the servo clips the read of the 84-deep history
       to its fill count. In wtb_cfg_ref (46 of 53 lines) the seven lines missed are a function
       that is only evaluated at elaboration, for the mask of the network fields in the minimal
       build, so it never runs in simulation. The tests that force signals inside the design are
       not merged, and a known failing test is run but not merged. Branch points are
       Verilator's own, one per arm of an if or a case, and an arm that ends in a return gets no
       counter (listed in the verification plan).
   * - Detector statistics
     - The false-alarm figure counts one fast and one slow evaluation per slot, so its windows
       overlap. The 99% figure rests on 200 injections in CI. ``make detector-stats`` (2,000
       injections) runs outside CI on one seed and flagged 2,000 of 2,000 in time on this
       release tree.
   * - Constrained-random distributions
     - The constraint solver does not spread ``dist`` weights evenly. The tests therefore draw
       the kind of a configuration set, the rule it breaks and the cause of a sensitive set with
       plain random numbers, and leave the fields to the solver. Within an edge set the ends of
       each range are drawn through ``dist`` and come up less often than its weights say.
   * - Rollback prediction
     - The model computes only the confirmations of fault_in and the detector checks. It learns
       of the others (band, missing pair, servo saturation and the clk_sys faults) from a rise of
       a reaction pin, so a confirmation while every pin of its reactions is already high, or of
       a fault without a reaction, is not seen. The tests keep irq low at every commit and name
       the faults that may confirm. The detector model places its confirmations from the slot
       counts of the testbench, which can differ from the design's by one count at each end of
       a window, so a set whose window value lies within two counts of a threshold could be
       mispredicted. The too-tight sets of top_rollback keep at least one count of margin on
       their first evaluation. A load that waits because clk_sys has not taken the previous one
       is modelled only for a clk_sys stall that the testbench announces to the model, not for a
       clk_sys reset, and the model places the return of the generation 5 ticks after the
       restart, so a boundary within a tick or two of that point could be mispredicted. The order
       of a commit timeout and a rollback load in one clk_sys cycle cannot be seen at the ports.
       top_timeout_rollback resets clk_ref 0.5 ns to 11 ns after the edge of a rollback boundary
       with a timeout of 1 and 2 cycles and checks that the timeout's copy stands in every case,
       but whether one of those resets made the two meet in one cycle was not observed.
   * - Proof assumptions
     - The switch bound of fo_ctrl is proved for the select, not for
       tb_status.on_secondary, so the output stage's delay is not part of it. It counts
       from a clk_sys fault level that stays high, and from ticks observed while clk_ref is
       up. A failover request seen at a tick while clk_ref is declared lost is held by the
       controller, and no proof covers when that request acts. The reactions of the fault
       core and of the fault unit are checked only across an edge at which their
       configuration held. The fault unit's proof takes the clk_sys faults as they leave
       the crossing, so the crossing's own delay is bounded only by the simulations. The
       event_resets proof asks for at least one rising edge of clk_sys between two of
       clk_ref, so clk_sys never stalls there. The stalls that the specification allows
       are covered by event_resets_free, which has no such rule. Both take reset pins that
       follow the specification (low for 3 clk_ref cycles). Their credit check
       reads the crossing's own in-flight and waiting flags at a clk_ref reset, because the
       specification allows the event in flight to be sent again unless its acknowledge had
       reached clk_sys, which no port shows. The distrust rules of fo_ctrl take the held
       distrust alone, so the held failover requests and the held primary blame, and how they
       add up over an outage inside the hold of the last one, are covered only by the unit
       tests failover_nested_distrust and failover_nested_request. The controller holds the
       request of the first cycle in which a clk_ref outage is seen. The vote levels cannot
       change in that cycle except by a bundle that carries the vote, but the failover request
       can. Where the clk_sys synchronizer of the clk_ref reset pin resolves one cycle late, the
       empty bundle of the reset, whose count the tick synchronizer passes on at the earliest
       one cycle after the pin is seen, can arrive in that very cycle, and the request held is
       then low. No test or proof covers that case, because the simulated synchronizers never
       resolve late. The vote proof does not show
       that an evaluation comes in every slot, so its bound on a band decision counts
       evaluations, not cycles, and it does not judge an episode cut by a clk_ref reset. The
       network sample proof counts a clk_net reset as seen in clk_ref from the third clk_ref
       edge of its pin, so a capture made just before the pin falls may still be presented in
       the first two clk_ref cycles of the reset.
   * - Assertions of the proofs in simulation
     - The concurrent assertions of dv/formal run in seven scenarios, four of them with the
       network source (see Formal proofs in the verification plan for what those reach). Of the
       first three, planted false
       assertions showed that these reach a commit load, an LKG update, irq, the failover
       request of the fault unit and both switch paths, and that only
       top_formal_sva_rollback reaches a rollback load and a commit timeout. Which of them
       take a pulse through a fault event crossing, or a reset of either domain in mid-run,
       was not checked. The levels and log counters of fault_core and fault_unit are checked
       only by the designers' fault checker, and the read-back of a log entry has no
       concurrent assertion.
   * - Servo at the top level
     - top_servo_model, top_servo_phase and the two top_holdover_model runs check the trim of
       every slot against the exact loop model. The other top-level tests do not, because following
       the loop takes about ten ref-window reads per slot at fixed positions, which would change
       their traffic. The holdover tests take the restore depth from the design's own DET_STATUS
       and detector values, because the detector model can differ by one count near a threshold, so
       a wrong detector value is not caught there. The secondary's phase over the holdover entry is
       checked within one PRI_INC (2.8 ns), and the secondary model checks the secondary exactly
       wherever the ports show it in top_servo_model and both top_holdover_model runs (see Secondary time model in
       the verification plan). That model picks the seed among the readings the specification
       allows (the tick of the zero at power-on, the snapshot tick and the frozen clamp of the
       reseed after a clk_ref stall), so a seed placed at another of those ticks is not found. It
       runs otherwise only in top_seed_ref_sys and top_seed_step, and it follows no SEC_INC
       change, PRI_INC feed-forward or slew, and it does not compare the interpolator's clamp. Neither run is made to
       have a gap of fewer than M evaluations
       inside an episode, where the start of the episode and so the age differ from the start of
       its newest run of over-threshold evaluations. The history limit (SERVO_STATUS bit 3), a
       restore across a load shift and a clk_ref reset in holdover are not run at the top level. With
       jitter on both clocks the trim wanders by about 20 ppm around the offset (from 40 to 72 ppm at
       a 50 ppm offset), for which the specification gives no figure.
   * - Interrupt timing of the lost flag
     - The specification gives no cycle for sys_irq after a write to SYS_IRQ_EN, and
       top_lost_clear_stall checks the pin two clk_sys cycles after such a write. That test
       places its first access after a clk_ref loss by the rise of sys_irq, so it cannot see
       whether sys_irq lags the lost flag by a cycle, and a read that spans the rise is not
       compared.
   * - Process order in the testbenches
     - The top-level waits for a tick phase read the model's phase at the falling clk_ref
       edge, and the resets, fault_in changes, event pins and checker enables that followed a
       rising edge are now placed off it (see Testbench structure in the verification plan).
       With that change every top-level test kept its verdict (the 119 tests of tb_top in
       ``make test``: 113 pass and the six known failing fail), the plain and the coverage
       build printed the same log for top_sys_reset, top_ref_reset, top_random_mix,
       top_sys_reset_failover, top_cov_states, top_commit, top_fresh_resets, top_grace_end,
       top_ref_window, top_sys_stall_ref_reset and top_step_failback, and eighteen top-level
       tests, the three lockstep force tests among them, passed in the second simulator (their
       runs of ``make sim-alt-all``). The second simulator draws other random values, so its
       figures are not compared with those of the first.
       Some stimulus can still meet an edge of the other clock by chance: resets and checker
       enables placed after a random delay or after APB traffic, and oscillator controls
       changed at an edge of the other clock. A reset or a control then lands one cycle
       earlier or later in that domain, and a checker enable decides whether one check runs
       at that edge. top_net_v5_sys_reset still asserts rst_sys_n in the time step of a rising
       clk_sys edge, so whether the design and the models take that edge before the reset
       depends on process order. That test is known to fail by less than a clk_sys cycle
       (10.5 ns against its bound of 8.9 ns), and whether this order accounts for it was not
       checked. In the gate-level testbench a falling clk_sys edge meets a rising clk_ref edge
       every 27.78 us, and there the count of reads that met a clk_ref reset may include a read
       or not, but that count is only printed. The power-on reset of the register testbench and
       the reset pulses of the bridge testbench end at fixed or random times, which can meet an
       oscillator edge by chance, and the windows around each reset in those checks absorb the
       cycle this moves.
   * - Random draws in other testbenches
     - The plain and coverage builds of selftest and lockstep_random used to draw different
       values, because the simulator evaluated a draw in an operand of ``&&`` or ``?:``
       always in one build and only when needed in the other, and split a draw assigned to a
       field that spans two words into one draw per word. With the draws moved into variables
       of their own both builds give the same figures: selftest 148 rounds and 823,335 checks,
       selftest_net 153 rounds and 814,755 checks, lockstep_random 115 and 137 resets, 143
       failovers, 80 failbacks and 7,283 confirmations (``make test-selftest``,
       ``make test-selftest_net`` and ``make test-lockstep_random``, each with and without
       COVERAGE=1). The fault, vote and register unit testbenches and a few top-level
       scenarios (the network latency and enable of top_commit_random, the pulse and outage
       lengths of the failover tests, the jitter of the freshness events) still draw in such
       operands, and their two builds were not compared.
