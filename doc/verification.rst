=================
Verification plan
=================

The block is verified against the specification (wildebeest-tbm interface), not
against the RTL. A transaction-level reference model and all top-level tests are
written from the specification by someone who has not read the RTL. Where the
model and the design disagree, the specification decides which one is fixed.
Expected values always come from the model or from an independent calculation in
the testbench, never from the design.

The units whose corner cases are hard to reach from the ports also get their own
testbenches: the crossing bridges, the timers, the cross-check, the deviation
detector, the self-test, the servo, the failover multiplexer, the fault unit,
the register unit and the freshness monitors.


Testbench structure
===================

Unit testbenches
----------------

Each unit testbench drives its unit through its interfaces with a cycle model of
its own, written from the specification. It lives in ``dv/unit/<unit>/`` with a
``test.mk`` that registers its tests.

A testbench must change an input that the unit samples on a clock either by a
nonblocking assignment at the clock edge or between two edges (at the falling
edge, or 1 ps after the rising one). A blocking write in the time step of the
edge may or may not be sampled by that edge, depending on the order in which the
simulator runs the processes, and that order changes with the build options. The
same holds for testbench variables that one process writes and another reads at
the same edge. For example, the failover testbench used to raise its manual
switch to the primary in the time step of a rising edge and drop it at the next
falling edge. The build with coverage never sampled it, so failover_rephase
waited in the ready state until its cycle watchdog.

The oscillator models of clk_sys and clk_ref run free, so an edge of one clock can fall
in the time step of an edge of the other, and a delay after one clock's edge does not keep
a write away from the other clock. Code timed by one clock therefore changes an input or a
testbench variable that is read at the edges of the other clock by a nonblocking
assignment. A count kept by the process of one clock and read by the process of the other
is updated nonblocking as well, so that the reader always gets the value from before its
own edge. The processes of the two clocks draw from random streams of their own, because a
shared stream would hand out its values in process order whenever two edges meet. Clock
controls such as a stop flag or a period scale are set at their declaration and changed off
the clock's own edge times.

In the top-level testbench the model advances its tick at the rising clk_ref edge. The waits
for a tick phase (wait_tick_phase and wait_slots) therefore read the phase at the falling
edge, from a copy that the model process writes nonblocking, and return there. The stimulus
that follows them starts between two edges, and a reset asserted at that falling edge cannot
decide the wait. Other loops that poll the model's tick wait for falling edges as well. A
reset pin or fault_in that follows a wait for rising edges is changed at the next falling
edge of the clock that samples it, and an event pin or a checker enable that is changed at a
rising edge is written nonblocking. The oscillator model reads its controls right after it
drives an edge, before the processes woken by that edge run, so a control changed at an edge
of its own clock always takes effect from the next half period.

A random draw is never an operand of ``&&``, ``||`` or ``?:``, and it is never assigned
straight to a field of a packed structure that may span two words. It goes into a variable
of its own first, under an ``if`` where the draw is conditional. The simulator evaluated such
operands always in the build without coverage and only when needed in the build with it, and
it split an assignment to a field that spans two words into one draw per word, so the two
builds of selftest and lockstep_random drew different values.

=========  ===================  ============================================================
Unit       Folder               Approach
=========  ===================  ============================================================
Bridges    dv/unit/bridges      Two oscillator models with offset, jitter, stall and reset.
                                Checks every tick is seen once, bundles are never torn, the
                                snapshot pairs with the right tick and the activity code
                                moves between any two clk_ref samples.
Detector   dv/unit/detector     Snapshots computed from two oscillator models. Checks the
                                exact slot and window arithmetic, exclusion of spanning
                                slots, reconfiguration at a slot boundary and the detection
                                targets.
Failover   dv/unit/failover     Tick bundles from a secondary model, clk_sys fast and slow.
                                Checks the interpolator clamp, the offset decay rule, switch,
                                re-phase and the clk_ref reset case.
Fault      dv/unit/fault        A cycle model of confirmation, status, reactions, error_out
                                and the log. Directed cases and random traffic.
Timers     dv/unit/timers       A 96-bit model of each timer, and both timers together for
                                the alignment of operations at the apply tick.
Xcheck     dv/unit/xcheck       Snapshot pairs with chosen offsets against the offset,
                                band and confirmation rules, with a self-test injection in
                                every cycle without a pair.
Selftest   dv/unit/selftest     The self-test driving the real detector and cross-check. A
                                model of the round schedule predicts every round, its
                                injections and its verdict, and stuck compares and answers
                                are forced onto the real comparators and handshakes.
Regs       dv/unit/regs         An APB driver and a model of the register map, lock, commit,
                                rollback and ref window, with resets of either domain.
Servo      dv/unit/servo        Models of the secondary, the detector and the failover
                                offset around the servo, and a real-valued model of the loop.
Lockstep   dv/unit/lockstep     Both lockstepped units with their copies under random
                                traffic and resets of either domain. Flips every state bit of
                                the main unit and of the copy, and forces every compared bit
                                on either side for one cycle.
Fresh      dv/unit/fresh        A model of the channel rules, compared every cycle with the
                                state 4 to 8 cycles earlier, and the alarm latency of each
                                rise against its bound.
=========  ===================  ============================================================

Top-level testbench
-------------------

The top-level testbench in ``dv/top/`` is class-based and constrained-random. It
has no UVM. Its parts are plain classes and modules:

* two oscillator models (``dv/common``) for clk_sys and clk_ref, each with a
  frequency offset, a ramp, bounded or RMS jitter, stop and restart
* a reset driver for each domain that can assert reset at any time, also in
  mid-traffic
* an APB agent (driver and monitor) that issues reads and writes with random
  PSTRB, PPROT and idle gaps, and knows the unlock sequence
* event sources for fault_in and the freshness inputs
* a reference model (``dv/model``) that follows the specification at transaction
  level
* a scoreboard that compares the model with the monitors
* covergroups for the cover points below (package wtb_top_cov_pkg), sampled from
  the scoreboard, the pins and the model
* transaction classes with rand fields and constraints (package
  wtb_top_rand_pkg) for configuration sets, oscillator scenarios, fault_in
  injections, APB bursts, steps and slews, manual switches and resets.

A configuration set is drawn as one of four kinds. A nominal set is safe for the
clocks in force. An edge set has every field at or next to an end of its range.
An invalid set breaks one chosen commit rule and passes every rule before it. A
sensitive set is valid but too tight for the clocks (a band below 1 ps, or a slow
threshold below the window value the model expects), so a
configuration-sensitive fault confirms within its grace period. An APB burst is
one slot of traffic, and its transfers are filled in post_randomize, so a test
calls randomize() only a few times per slot. Seeds are fixed in ``test.mk``, and
the targets in `Other runs`_ repeat a test over more seeds by hand. Verilator
solves the constraints with Z3, which CI installs.

The reference model (package wtb_model_pkg) is fed by the same events that the
testbench creates, that is, the clock edges it generates, the APB transactions,
the resets and the fault inputs. It keeps the exact secondary time of every tick, the configuration sets and
their commit, grace and rollback state, the lock, the timebase operations, the
failover state and the fault unit with its log.

The model places every set load on a clk_ref tick. A commit loads at the slot
boundary after clk_ref sees it, and the commit timeout copies the shadow set
once clk_ref has been declared lost or in reset for COMMIT_TIMEOUT clk_sys
cycles. The model judges every confirmation it knows of by the set clk_ref used
before that edge. A sensitive one after the load edge S and before the edge of
``S + 1024 * G`` requests a rollback at the next slot boundary, which also moves
a commit due there by one slot. A grace period that ends without a request
copies the active set to the LKG set. The model computes the confirmations of
fault_in and of the three detector checks itself. The other faults are known
only from the reaction pins. A rise of irq, nmi, reset_req or safe_state that
no predicted confirmation explains is taken as a confirmation of the faults
with that reaction, among those the test names as possible causes. If these
differ in cfg_sensitive, the model cannot place the rollback, and it masks the
active and LKG reads until the next commit load (tests count such rises and
require none). Reads are masked only within two ticks of a load, because
clk_sys takes a load 2 to 3 clk_sys cycles after the clk_ref edge of its tick,
and within 10 clk_sys cycles and 0.2% of a commit timeout. It computes the detector's
expected counts and window sums with the integer arithmetic of the
specification. Because a synchronizer takes 2 or 3 cycles, a clk_sys cycle count
sampled at a slot boundary is known only to within one count. A window value is
therefore checked to within two counts, and threshold tests keep their
deviations at least 4 counts away from a threshold. The detector unit testbench
checks the exact arithmetic with exact counts.

Checkers
--------

Each unit has a checker module in ``rtl/chk/`` with its handshake and invariant
assertions, bound with ``bind`` and active in every test that includes the unit.

The top-level bound checker (``dv/top/wtb_top_chk.sv``) watches the ports of
wtb_top. It checks that:

* tb_time never decreases outside a clk_sys reset, and advances by exactly
  PRI_INC per cycle where a test enables that check (with exactly one step
  allowed)
* during a slew the extra advance per cycle stays within the slew step and sums
  to the amount
* the discontinuity at every switch is at most 40 ns, judged over the advance
  of the cycle in which tb_status.on_secondary changes, the three before and
  the two after it. An advance into or out of a cycle with tb_valid low is left
  out, and a clk_sys reset ends the judgement of a switch just before it
* failback never happens while tb_status.lockout is set
* the APB requester and completer follow the protocol, and PREADY is low in reset
* safe_state falls only with a clk_ref reset, and every output has its reset value
  while its domain is in reset
* irq, nmi, reset_req and safe_state follow a fault_in bit with that reaction
  within 5 clk_ref edges.

Output time model and scoreboard
--------------------------------

The class wtb_time_scoreboard (package wtb_model_time_pkg) compares tb_time and
tb_status with the model in every clk_sys cycle. It is fed by the clk_sys edges
that the testbench counts, the clk_ref edges for crystal time, and the model's
configuration sets and accepted timebase operations.

While the output is on the primary, the model follows it exactly. It takes the
output value once after each primary load, because the load value depends on the
phase in which clk_sys observes the tick, and from then on predicts every cycle's
advance as the sum of these terms, each of which must match to the LSB:

* PRI_INC of the active set. After a load that changes it, the new value must
  appear within 40 clk_sys cycles, once, and never before the load.
* A step, exactly once, within 96 clk_sys cycles of its acceptance, not counting
  the cycles in which clk_ref is stopped. A step of zero is not expected at all.
  A clk_ref reset within 16 cycles of the acceptance drops the step, because
  clk_ref cannot have reached its apply tick by then. After a later reset the
  step may show once or not at all.
* A slew addend of exactly the slew step with the sign of the amount in every
  cycle from its start, and the exact remainder last, so that the whole amount is
  absorbed. A change of the slew step may take effect within 70 cycles. A clk_ref
  reset ends the slew: the output may show addends for 24 more cycles, until the
  primary has seen the reset through its synchronizer and the output pipeline,
  and none after. A slew accepted within 16 cycles before the reset never starts.
* An offset decay move of exactly the slew step toward zero, or none, while
  tb_status.decaying is set, and the remainder in the cycle where it clears. All
  moves of one decay have the same sign.

Any other advance is a mismatch. The model then takes the output value again
and goes on. The offset absorbed by each decay on the primary is reported.

Against the crystal only the rate is checked, as the specification states it.
Crystal time is the count of clk_ref edges times 20 ns. Every interval of at
least one slot with one source, tb_valid high for at least 16 cycles before its
start, no step, switch, primary load,
clk_sys restart or configuration change is judged. On the primary the advance
must be the sum of PRI_INC over its cycles, within the slew rate times the
interval when a slew or decay ran, plus two PRI_INC. The slew term is doubled
for an interval with a cycle in which tb_status.decaying is set while the model
holds a slew pending or running, or in which the model takes a slew addend and a
decay move together. On the secondary the advance must lie within SEC_INC plus
or minus the servo clamp per 20 ns of crystal time, with the same slew term,
plus two times SEC_INC and the clamp.
An interval may start while the monotonic guard holds the output. It is then
judged against the upper limit alone, and tb_time at its end must be at or
above the last value held in it. The number of such intervals is reported.

Around a clk_sys stall a test can also have the model judge the output's phase
against the crystal, that is tb_time minus crystal time. The phase is sampled
before the stall and again once the output has settled after it. The lag between
the two must stay within two increments of the source, the two increments of the
rate bound. A larger lag passes only where the output was flagged the way the
specification asks for a stall that ends in a clk_ref reset. tb_valid must then
be low from the fourth clk_sys edge after the restart at the latest, stay low
past the first snapshot tick after the reset (tick 16), which seeds the
secondary that the primary is reloaded from, and rise exactly once after that.
top_sys_stall_ref_reset and top_sys_stall_wrap use this check.

The failover controller's states are taken from tb_status (primary, holdover,
lockout, ready). Only the moves of the controller table are legal, and a lockout
that runs to ready must end at the FO_CTRL.lockout-th slot tick after it started,
within two ticks for the observation and the output pipeline. Both moves are
also placed to the cycle. The lockout ends in the cycle where a slot tick's
interpolation starts (13 or 14 cycles after its clk_ref edge), and the settle
state ends five cycles after the start of a tick's interpolation, which is the
re-phase tick and its four settle cycles. The re-phase tick itself is not
predicted, because the top-level model has no fault unit.

A clk_ref edge that falls at the same time as a clk_sys edge is placed after that
clk_sys edge, as the design's synchronizer sees it. The two simulators run the
testbench's clock blocks in different orders at such a time, so the model holds
each tick until the clk_sys edge of its time step has been counted. After a
clk_ref restart that a test makes at a clk_sys edge, with both clocks at their
nominal rates, every fifth tick meets a clk_sys edge.

As a probe of the model, the planted fault of mutant row m004 (in the primary's
slew arithmetic) was applied to a copy of the design and top_step_slew was run on
it by hand. The time model reported that the slew never started at the output,
next to the register scoreboard's OP_STATUS mismatches. In the same way, row m019
(in the slew step of the output offset decay) failed top_manual_switch on the
time model, which found decay moves other than the slew step after the failback.

While tb_status.both_bad is set, tb_valid must be low, and from the 18th cycle of
the episode on the output must hold. The interpolator reaches its clamp at most 8
cycles after the last tick (a secondary increment of 21 ns over the smallest
valid PRI_INC), the output pipeline adds 9, and the offset decay pauses while the
source stands still.

On the secondary the model follows the interpolator and the output offset
cycle by cycle (class wtb_interp_tracker). The absolute secondary time is not
visible at the ports, so the model follows the source relative to the output at
the switch and learns a tick's distance to its clamp (the secondary increment
with the trim in force) at the next tick. From then on every cycle must match
exactly:

* In the cycles of a tick the source advances by the interpolator's PRI_INC
  until it reaches the clamp, which is the next tick's secondary time, and then
  holds. The cycle that observes the next tick still shows the old tick's value
  or its clamp, and the following cycle shows the new tick's value plus one
  PRI_INC.
* The new tick starts 13 or 14 cycles after its clk_ref edge as the testbench
  counts them (observation and the 9-cycle output pipeline). The width of two
  cycles is the specification's, the position was measured once on the design.
* Each tick's distance equals the one before. It may change only where the
  specification lets the secondary increment change: at the ticks of a SEC_INC
  load (slot position 4), of the PRI_INC feed-forward (7), of a base correction
  (44) and of a new or restored trim (45), and around a timebase operation.
* The offset moves by exactly the slew step toward zero in a cycle whose source
  advance is at least PRI_INC, and not at all in other cycles, in the four cycles
  after a switch, or once tb_status.decaying is clear. Its last move is the
  remainder, and every move of one decay has the same sign.
* The output of the switch cycle advances by exactly the old source's advance,
  with no decay move. On a switch to the secondary that is the primary's
  PRI_INC plus any slew addend or step. At a failback it is the interpolator's
  advance, judged against every open reading, so a tick that starts in the
  failback cycle shows there. From the next cycle the output follows the new
  source, and a tick that starts in the switch cycle to the secondary is taken
  into the offset. Both readings of a tick next to the switch stay open as long
  as the tick's load window allows either.
* A cycle on the secondary that the monotonic guard holds, a switch cycle
  included, must repeat the output before it. The model then follows the
  interpolator afresh from the first cycle after the hold, because the output
  trails its source by the held distance.
* A tick's increment minus SEC_INC, which is the trim, is within the servo
  clamp. A reading that needs a larger trim is dropped, so a secondary that
  leaves the clamp ends with no fitting reading and fails.
* A tick whose bundle may carry a holdover correction (slot position 43) may
  instead hold its load value for four cycles, as the quick check states. The
  model then follows the source afresh from the next tick, because the
  correction moves the offset by an amount it does not know.

The model keeps every reading of the unknowns that fits the output so far (the
observation cycle of a tick, the sign of the offset, a changed increment) and
fails when none fits. A load right after a clamped cycle that shows exactly the
clamp value is counted as a held clamp. While a configuration change, a step or
a slew is in progress, the offset moves of both slew steps, a paused decay and a
changed increment at every tick are accepted.

Failover controller model
-------------------------

The class wtb_fo_model (package wtb_model_fo_pkg) predicts the failover
controller's state from what the testbench drives, and compares it with
tb_status in every clk_sys cycle of the top_fo tests. Its inputs are the
fault_in levels as the reference model synchronizes them, the reaction words of
the active set, the requested source that the reference model keeps from CTRL
writes and from loads of FO_CTRL.sel_secondary, access violations (fault 11)
that the test reports when their transfer ends, the clk_ref reset pin, and the
clk_ref loss that the test declares.

The fault unit's failover request is the OR of the enabled fault_in inputs with
the failover reaction, two clk_ref edges after the synchronizer output, which is
the bundle of the tick after the status edge. clk_ref reloads the active set on
the edge of tick 1 after a reset, so the reaction words of the active set decide
the request from the first tick on. At every tick the
model steps the controller table. The holdover moves to re-phase once two
observed slot ticks in a row had the request low with no request between them,
the next tick with a valid bundle leads to settle and lockout, FO_CTRL.lockout
slot ticks to ready, and the gate back to the primary. The low slots are
followed at every observed slot tick in every state, so a holdover that starts
after a whole low slot (a manual switch in normal operation) goes on to the
re-phase at the next tick. A request held over a clk_ref outage stays in force
for ``2^(W-10) + 2`` valid slot ticks after clk_ref returns and still counts at
the tick at which the hold ends. An outage with a low held request does not
break a low slot. The lockout counts only slot ticks with a valid bundle, and
the gate stays shut while clk_ref is away and for the whole hold after it.

After a clk_ref outage with the output on the secondary, the model predicts the
offset of the first usable pair, which is the pair of tick 48 after a reset and
that of the third snapshot after a stall, which the cross-check takes like a
reset. The secondary is seeded from the held source time, the clamp of the last
tick before the outage, so that offset is the primary's advance since that tick
(clk_sys cycles times PRI_INC) less the secondary's advance over the same ticks
(SEC_INC each). For example, a clk_ref reset of 1,000 ns gives about 1,400 ns,
because the reset, the synchronizer and the 16 ticks up to the seeding snapshot
all count. The pair is judged against the band of the active set, which clk_ref
reloads before it evaluates a pair after a reset. Outside the band, a controller
in lockout or ready returns to holdover at one of the next 16 ticks, and when
the low slots allow it the re-phase follows at the next tick. The specification
gives no latency for the excursion or for its holdover in tb_status, so the
lockout must only show 1 to 23 edges after the holdover, two ticks and the
settle state. A re-phase after the outage reloads the primary from the lagging
secondary, so an outage in holdover or re-phase predicts no move.

tb_status shows four groups of states (primary, holdover with re-phase and
settle, lockout, ready). Each predicted move must show within a window of
clk_sys cycles, counted as the testbench counts edges:

=================================  ===========  =========================================
Origin                             Window       Reason
=================================  ===========  =========================================
Tick with the request or slot      13 to 16     Observed at edge 3 or 4, status 10 later
clk_sys fault or CTRL switch       11 to 13     Status 11 after the request
Load of sel_secondary              15 to 18     Observed, 12 cycles to the status
Re-phase tick to lockout           17 to 21     Tick window, settle of 4 cycles
Pair of a band excursion           13 to 144    Holdover within the next 16 ticks
Holdover shown to lockout          1 to 23      Re-phase within two ticks, settle
=================================  ===========  =========================================

The edges are counted from the clk_ref edge or from the edge that ends the
transfer, and tb_status is sampled one edge after it changes. A gate that opens
gets one cycle more. Outside these windows the shown group must equal the
prediction. The windows keep one cycle each side of the specification's figures
for the sampling of the two clocks. The report gives the latencies that were
seen for each origin.

Where the model cannot place an event exactly, it keeps one reading for each
choice and drops those that the output contradicts. It fails only when no
reading fits. These choices are:

* whether a slot tick in the first ticks after a clk_ref stall already has a
  valid bundle, which decides whether it counts for the lockout and the hold
* whether the return of the count to zero at a clk_ref reset counts as a low
  slot tick, which the specification leaves open
* whether clk_sys observes a tick whose clk_ref edge came within four cycles
  before a switch to the secondary, which moves the re-phase to that tick, or
  before a clk_ref reset, which can return the count to zero first and so undo
  a re-phase at that tick
* whether the first usable pair after a clk_ref outage is a band excursion, where
  its predicted offset lies within 30 ns of the band. The margin covers a cycle
  of observation at each end, the phase of the pairs before the outage, and a
  last tick that clk_sys may miss when the reset follows its edge.

The first valid bundle after an outage waits for the seed or reseed, which takes
the snapshot of tick 16 after a reset and the first snapshot after a stall. The
model lets it wait one snapshot more for every snapshot that may be skipped: by
the step rule of the specification, for a step the reference model accepted
with an apply tick less than 4 ticks before the snapshot and taken before it
arrives, or after a stall by a clk_sys stall that missed the snapshot or left
it stale (up to 9 ticks after the restart). The window of the first valid
bundle, the re-phase that waits for it, the first usable pair and the time after
which clk_ref counts as surely back all move with it, and a snapshot that
clk_sys missed moves the two pairs left out after the outage. A clk_sys stall of
more than 4 clk_ref cycles after the outage reloads the primary from the
secondary, so the model then expects no band excursion from the lag.

While the output is on the secondary and clk_ref has been away for more than 40
cycles, both_bad must be set and tb_valid low. On the primary both_bad is never
set, and tb_valid stays high while only clk_ref is away. Once clk_ref has run
again for 44 ticks (16 more for every snapshot the seed may skip), both_bad must
be clear.

The tests keep clk_sys requests between slot positions 64 and 900, so that the
model knows their order against the slot ticks, and run with nominal clocks. The
detector, the band and the monotonic guard are causes of a failover that the
model does not predict, so each test ends by checking that none of them was
confirmed. The model's moves are sampled in its own covergroup (cg_fo_model).

On this tree, with the reload of the active set after a clk_ref reset, the
model agrees with the design in all four top_fo tests in both simulators, with
every move shown 14 or 15 edges after its tick, 12 after a clk_sys request and 19
after a re-phase tick. In top_fo_refreset (seed 164) the model judged 9 or 10
first usable pairs after an outage, 5 or 6 of them band excursions, whose
holdover showed at most 50 edges after the pair's tick. Its two rounds with the
outage in the re-phase widen the report's figure for a re-phase tick to 12 to 62
edges in both simulators, because after the outage the model knows the re-phase
tick only to the window of the first valid bundle. In top_fo_both no pair
left the band of 20 us.

Secondary time model
--------------------

The class wtb_sec_model (package wtb_model_sec_pkg) follows the absolute
secondary time of every tick in top_servo_model and in both top_holdover_model
runs, the tests that read the servo's trim in every slot, and in top_seed_ref_sys
and top_seed_step, where the servo is off. It computes secondary(k) as a seed
plus SEC_INC for every tick since the seed, plus the trim of every tick, the
base correction and every step. A trim visible at slot position 41
applies from tick 45 of its slot and a base correction from tick 44. The trims
are those of the exact servo model, which the tests compare with SERVO_TRIM_ACT
in every slot, so the expected values never come from the design.

The seed depends on when a snapshot crosses, so the model keeps every seed the
specification allows as a reading. At power-on the secondary starts from zero at
a tick between the first snapshot tick (16) and the next one (32). After a clk_ref
stall on the secondary it is reseeded at the first snapshot tick j after the
stop, from the interpolator in the cycle that observes j. The readings are
secondary(j-1) plus 5 or more PRI_INC steps, where 5 is the fewest cycles between
two loaded ticks, and the clamp secondary(j), beyond which the reseed never goes.
When j-1 is the last tick before the stop, only the clamp is kept, because the
interpolator stood at it through the stall. The test reads the tick count at the
last clk_ref edge before or after the model counts that edge, so both ticks are
taken as the stop. A snapshot that a clk_sys stall may have left stale gives a
reading for it and one for the next snapshot.

The model follows every step that the reference model accepts, from tick A + 1
on. The apply tick A is four ticks after the last tick for a step written while
clk_ref stands still, and otherwise one of three ticks, each a reading. A seed
or reseed skips a snapshot by the step rule when a step or base correction lands
less than three ticks before the snapshot tick and was taken before the snapshot
arrived, which the model places 3 ticks after the snapshot tick. A take up to 6
ticks after it keeps a reading with the skip and one without. A slew fails the
model, which does not follow one. Every value seen at the ports must fit at least one reading.
Readings that do not fit are dropped,
and the model fails when none is left. The readings that remain at the end are
printed.

==================  ================================================  ============================================
Seen at             Check                                             When
==================  ================================================  ============================================
XC_OFFSET           The boundary pair exactly, against the primary    Every slot, while the output runs on the
                    of either cycle that may observe the tick (the    primary with no offset in both cycles
                    output 12 and 13 cycles after its clk_ref edge)
SEC_TIME            Each word exactly, for one of the ticks from the  Once per slot, and after the holdover
                    one before the access to the one at its end       entry, the decay and the clk_ref stall
LOG_TIME            The nanoseconds of secondary(S + 17) exactly,     Holdover runs, entries of the detector
                    for a check whose level DET_STATUS first shows    confirmations that end the loop
                    in the slot that starts at S
tb_time             secondary(k) + lat + PRI_INC exactly, in one of   Every tick on the secondary once the
                    the two cycles that may start tick k (13 or 14    offset has decayed, except slot positions
                    after its clk_ref edge)                           43 and 44
==================  ================================================  ============================================

Some values cannot be seen. While the offset decays, tb_time is the
interpolator plus an offset that no port shows, and while the output runs on the
secondary the primary is not shown, so pairs are not checked then. Between a
clk_ref reset or stall and the first valid value after the seed the
specification gives the secondary no value. The interpolator's clamp,
secondary(k + 1) + lat, shows exactly in the cycles where it holds, but the model
compares only the first value of each tick.

On this tree top_servo_model (seed 129) checked 84 pairs and 252 SEC_TIME words,
and top_holdover_model_slow (seed 151) 110 pairs, 336 words, one log time and
8,954 ticks of the output, with no mismatch in Verilator or the second simulator.
The reading left was the zero at tick 16 in every run.
top_holdover_model_fast (seed 152) checked 67 pairs, 210 words, one log time and
16,455 ticks of the output, with no mismatch in Verilator or the second simulator.
Its reading left was the reseed at tick 104,656, 7 PRI_INC steps past
secondary(104,655). With this reseed, top_servo_model and top_holdover_model_slow
were run again in Verilator only, with the same counts.

Scoreboard of the transfers
---------------------------

The scoreboard compares every completed APB transfer with the reference model
(PSLVERR and read data under a care mask, because a few bits change at moments
the model can only place to within a cycle). The detector part of the model is
fed with the clk_sys edge count of every slot, counted by the testbench.

The model keeps one sticky clk_ref lost flag and predicts STATUS bit 7 and
SYS_FAULT bit 0 from it, so the two are compared with the same value at every
read. The flag is set when the test tells the model that clk_ref has been
declared lost. A write of 1 to SYS_FAULT bit 0 leaves it set while clk_ref is
declared lost and clears it once clk_ref runs again. Between the stop and the
declaration the model cannot place the rise, and after the restart the
declaration may last until the first observed tick, so the flag is masked from
the stop until the declaration and after a clear written within one clk_ref
period and 8 clk_sys cycles of the restart. Tests that check sys_irq compare the
pin with the enabled bits of the modelled SYS_FAULT and fail where an enabled bit
is unknown.

In every tb_top test the testbench watches the fault 14, 15, 24 and 25 levels of
the self-test and the lockstep comparators in every cycle and fails the test when
one rises that the test does not expect. At the end it also reads FAULT_STATUS_LO
and SELFTEST_STATUS and fails on such a bit.

The freshness tests use a channel model (``dv/model/wtb_fresh_model_pkg.sv``)
that timestamps events from its own model of the output time, the anchor value of
tb_time plus PRI_INC for every clk_sys edge since the anchor, moved by exactly the
amount of a step. It places the suspension of a step from the output's jump, and
the suspension of tb_valid low from the port. Where a judgement lies within
1 ns of a limit, within 60 ns of a configuration load or of a late limit, or
within 40 ns of the event, the model leaves the affected bits out of the
comparison, and a channel with such an open judgement is left out of the count
of fault log entries. Intervals that contain a failover get a 40 ns tolerance.

top_fresh_late_loosen places its loads to the cycle. It counts the clk_sys edges
before the clk_ref edge of the boundary tick (N), so clk_sys observes the tick in
the cycle that starts at edge N + 3 and the loaded set is first seen from N + 4.
A deadline in cycle N + 2 or earlier is late under the old FRESH_MAX, one in
N + 4 or later is not, and one in N + 3 is left undecided, because the
specification leaves it open whether the set of the observing cycle is already
the new one. Where a clk_sys edge lies within 50 ps of the clk_ref edge, N + 2
to N + 4 are undecided. An undecided interval may add one log entry, which must
then lie near its deadline.


Tests
=====

A test passes when the simulator exits with zero, the log contains a line that
starts with ``TEST PASSED`` and no error line, and its check count is above
zero. Every test has a cycle watchdog that fails it. Seeds are fixed in the
``test.mk`` files.

The top-level testbench reseeds its own process from ``+seed`` before the test
starts, so every draw of a top-level test follows its seed. In Verilator
``$urandom(seed)`` alone was not enough, because the stream stays with the
simulator's own seed once other processes draw as well. The unit testbenches
that draw with ``$urandom`` do the same through the package wtb_seed_pkg. Every
process of theirs that draws (the test itself, and the stimulus loops of the
lockstep, self-test, cross-check and register testbenches) reseeds itself from
``+seed`` when it starts, with a stream number of its own, and prints its first
draw, so two logs show that the seed took effect. The testbenches of the
detector, the bridges, the servo and the clock sources draw from their own
generator seeded from ``+seed``, and the failover and commit sequencing
testbenches draw nothing. The Verilator runs start
every register from a random value. In ``make sim-alt-all`` the second simulator
starts the design from X, and ``make sim-alt`` runs seven top-level tests a second
time with the design started from a random two-state state drawn from the test's
seed (the runs named ``random_start.<test>``).

Unit tests
----------

These unit tests are written and registered. Their results are reported by
``make test`` and are not part of this plan.

=========================  =============================================================
Test                       Checks
=========================  =============================================================
bridges_nominal            Ticks, bundles and snapshots at nominal rates
bridges_ppm                The same with both clocks offset by up to 3%
bridges_jitter             The same with edge jitter
bridges_stall              A stall of each clock, multi-step Gray jumps, activity code
bridges_reset              A reset of each domain alone in mid-traffic
bridges_events             Sys-side fault events: one-cycle, back-to-back and spaced events
                           of every sys-side fault, a burst, an event in the cycle in which
                           a waiting event is sent and one cycle later, events across a
                           clk_ref reset and stall, a clk_sys reset without events (RR-5)
bridges_stall_reset        clk_sys stalls of 100 ns to 10 us ending inside a clk_ref reset,
                           30 ns after it, and around a whole reset: one stall pulse each,
                           read at the third edge after the restart, and in every run a
                           pulse exactly where the clk_ref edges counted before a clk_sys
                           edge are 2 or more (RR-9)
bridges_stall_wrap         clk_sys stalls of 1,024 and 2,048 clk_ref cycles, 30 ns short of
                           them to 30 ns beyond in steps of 5 ns, with clk_ref running, and
                           five of each ending inside a clk_ref reset: one stall pulse at
                           the third edge after each restart, gaps of 1,024k - 1, 1,024k and
                           1,024k + 1 clk_ref edges all seen, no tick taken from a bank
                           written during the stall (RR-30)
bridges_corr               The correction flag against a model of the bridge: a skip over
                           the change of the correction parity, each parity before and
                           during a clk_sys reset, bundles without a valid secondary
                           (RR-38)
timers_pri_carry           Primary segment carries against a 96-bit model
timers_pri_inc             Primary increment changes
timers_pri_slew            Primary slew steps and exact remainder
timers_pri_step            Primary step at the apply tick
timers_pri_random          Random increments, slews and steps against the model
timers_pri_reset_load      First tick after a reset not loaded, with and without a reload
                           request, and loads followed at once by the next tick (RR-32)
timers_pri_op_reload       Reloads of the primary at the tick before a step or slew
                           applies, at it and after it, with ticks 5 to 7, 2 and 1 cycles
                           apart, against the cycle model (RR-36)
timers_pri_late_op         Late operations on the primary: a step or slew completed at a
                           tick after its apply tick, once, and a late step on a tick that
                           also loads left out, against the cycle model (RR-37)
timers_sec_basic           Secondary recurrence, rebase and increment changes
timers_sec_ops             Secondary step and slew at the apply tick
timers_sec_reseed          Seeding after a clk_ref reset and a reseed after a stall
timers_sec_stale           Reseeds and follows against stale and missing sources: a reseed
                           waits for a snapshot whose source is valid and not stale, with
                           valid bundles and the cross-check value hidden meanwhile (RR-34)
timers_sec_random          Random increments, trims and operations against the model
timers_sec_corr            Holdover base corrections of both signs and at their extremes,
                           before and right after the seed, back to back, with steps and
                           slews, and at slot boundaries with and without a trim change
timers_sec_step_reseed     Reseeds against the newest step or base correction: the ref_lost
                           snapshot at the apply tick, waiting reseeds, a snapshot two
                           ticks after the landing tick skipped and one three ticks after
                           taken, and a step or correction in the reseed cycle kept (RR-36)
timers_sec_step_seed       The first seed after a step, its boundary after a clk_ref reset,
                           a step in the seed cycle, and a correction while unseeded dropped
                           and not counted (RR-36)
timers_sec_step_follow     The rebase of a distrusted secondary against corrections and
                           steps of either order, with the same boundary (RR-36)
timers_sec_sys_reset_ops   op_ack against the toggle seen, requests dropped while a clk_sys
                           reset is seen, and a running slew ended by it (RR-39)
timers_align               Both timers aligned at the apply tick across steps and slews
timers_sys_reset           24 clk_sys resets at random tick phases through the tick bridge,
                           primary off the true time by lat less 2 to 3 clk_sys cycles
                           in every cycle after each load (RR-32)
timers_load_ops            Loads of the primary next to an apply tick through the tick
                           bridge, and a step swept across 64 clk_sys resets so that the
                           first load lands before the apply tick or skips it. Every
                           observed tick finds the primary within one clk_sys period of
                           secondary(k) plus the latency (RR-36)
xcheck                     Offset arithmetic, saturation, band, N-of-M, ignored and
                           missing pairs, a pair in the cycle of a restart and the pair
                           after it left out, all with self-test injections in the free
                           cycles, injections against a changing band and a stuck
                           band compare
detector_directed          Fraction accumulator, clk_ref stall, lost clk_sys, span,
                           reconfiguration, fault set and clear, 3,000 self-test
                           injections with thresholds loaded in between
detector_reload            A set reloaded on the first edge after a clk_ref reset judges
                           the first evaluation, and sets reloaded between boundaries (as
                           after a stall) judge the next one, against the model
detector_rephase           A 0.5% deviation run twice per seed, once with four re-phases
                           while it builds up (on a plain, a snapshot, a slot-boundary and
                           an evaluation tick) that move the primary time and set no span.
                           The fast fault rises at the same tick and slot in both runs,
                           within the bound, and every evaluation matches the model (N-1)
detector_targets           Detection targets and false alarms with modelled oscillators
detector_phase             The phase sum driven to +2^39 by clamped slot deviations, held
                           there, and moved off it by one slot below the expectation, against
                           the phase formula, with the phase fault at the limit
lost_ref                   Lost clk_ref limit and the ref reset exception
lost_sys                   Lost clk_sys check from the activity code in clk_sys to fault 0,
                           with the bridges and the lost clk_ref check. No fault 0 after
                           clk_ref gaps of exactly 16k clk_sys edges (k up to 8) and of 4 to
                           130 edges at LOST_REF 10, 16 and 24 (RR-27). Fault 0 by the fourth
                           clk_ref edge after clk_sys stops of 3 to 13 clk_ref cycles and
                           2 us, also when the stop begins as clk_ref restarts after a
                           declared gap, and sys_reload after each stop of four still edges,
                           also when a declared gap follows the restart
selftest                   Round schedule at the reset period, every slot and random
                           periods and enables, thresholds and band changed at random
                           cycles (rounds included, OFF at zero in a quarter of the
                           sets), six stuck compares and the calm answer stuck at false
                           each flagged within one period and 8 cycles, ready and done
                           of both targets stuck low flagged at the deadline within one
                           period and 16 cycles, done stuck high flagged, a calm compare
                           stuck at false with OFF at zero not flagged, the enable
                           cleared with a fault up, a clk_ref stall and a reset in
                           mid-round with the first cycle after it
failover_interp_fast       Interpolator clamp with clk_sys fast
failover_interp_slow       Interpolator forward jump with clk_sys slow
failover_switch            Switch in both directions, offset load, discontinuity, latency,
                           a reload on the secondary that keeps the offset, and a reload
                           200 ns below the output that the guard holds
failover_decay_clamp       Offset decay while the interpolator is clamped (SR-4)
failover_switch_phase      Manual switches at 16 phases against the ticks with clk_sys
                           slow: the switch cycle advances by the old source's advance
                           and the next cycle by the new one's (checked at every switch
                           of every failover test)
failover_rephase           Re-phase, lockout, excursion, failback, manual switch back, and
                           a re-phase on a snapshot tick. The span flag of every snapshot
                           is checked against a model in which a reload sets it and a
                           re-phase (known by its restart toggle) does not
failover_wrap              The output crossing 2^32 ns ahead of its source with a positive
                           offset and behind it with a negative one, within 400 ns of the
                           source in every such cycle
failover_gap_clip          A switch to a secondary 2 s ahead takes up exactly -2^62 LSB and
                           the output steps by the rest in the switch cycle itself, and a switch
                           away from a primary 2 s ahead leaves the output held by the guard
                           with an offset just below +2^62 LSB. The switch-cycle check of the
                           other tests is left out here. The clipped gap of a failback is
                           formed but never taken up, because a failback follows a re-phase
                           that loads the primary from the secondary
failover_latency_lower     XC_LATENCY 400 ns up and back down on the primary and on the
                           secondary: the interpolator never decreases, lies above its
                           clamp only at a held value, and matches the formula with the
                           new latency once it resumes, and tb_time never decreases
failover_reset_request     A failover request in the first bundles after a clk_sys reset,
                           with the secondary at 3 s: the output within 40 ns of the
                           secondary after the switch (RR-22)
failover_late_primary      The same with a primary whose first load comes at the
                           interpolator's first load, as after bundles with op_apply, and
                           which shows zero until four cycles after it. The switch clears
                           the offset, and the output is within 40 ns of the secondary (RR-22)
failover_refreset          clk_ref reset during a decay (SR-5, DR-7): the count returns to
                           zero with an empty bundle, tb_valid stays low until the reseeded
                           secondary is loaded, src_time at the first snapshot is the
                           interpolator frozen at its clamp, and the held output lies at
                           most two ticks below it plus the offset
failover_skipped           clk_sys stalls without a reload (one skipped tick, the output
                           invalid for about eight ticks) and with the reload episode at
                           the skipped tick, a few ticks later and around it
failover_stall_reset       The same stalls against a clk_ref reset on the primary: tb_valid
                           low from the third edge after the restart, one reload at the
                           first tick with a reseeded secondary and tb_valid back 4 to 15
                           cycles later, or, for a reset that clk_sys never saw, no reload
                           and eight stale ticks, then one rise of tb_valid and the output
                           on the primary (RR-9)
failover_short_stall       92 clk_sys stalls of 10 to 120 ns at four phases with clk_ref
                           running and the lost clk_sys check of clk_ref modelled: tb_valid
                           high over at most one clk_ref edge and low from the third edge
                           otherwise, a reload exactly after two or more still samples,
                           and the lag of the output behind the crystal, which grows by
                           the time lost or is within half a cycle after a reload
failover_corr_switch       A failover request in the bundle before, of and after the tick
                           with the first corrected value, and a failback gate opening in
                           the cycle that loads it: the correction taken up once and the
                           failback deferred by one cycle (RR-36)
failover_corr_rephase      Re-phases at the same three ticks, the correction taken up once
                           (RR-36)
failover_corr_slow         Twelve corrections of both signs with clk_sys at 1.6 times its
                           period, so that the first corrected tick is often too soon to
                           load: the offset takes each correction up once at the next
                           load (RR-36)
failover_corr_skip         A correction whose tick clk_sys skips: the offset takes it up
                           once at the next load and the output neither steps nor holds
                           (RR-38)
failover_corr_skip_next    The same with the tick after the correction skipped (RR-38)
failover_corr_skip_two     The same with both ticks skipped (RR-38)
failover_corr_pair         A second correction while one waits, both taken up as one (RR-38)
fault_simultaneous         Several confirmations in one cycle share one entry
fault_flapping             Every confirmation of a flapping input is logged (DR-3)
fault_w1c                  W1C rules, and a W1C meeting a new confirmation
fault_log_full             Overflow count and dropped entries
fault_log_retire           Retire, and a retire meeting a log write
fault_react                Every reaction output and its latency
fault_error_out            error_out period, freeze and restart
fault_ext_sync             fault_in synchronization and latency
fault_cfg_load             A load meeting a confirmation
fault_random               Random traffic against the model, seeds 1 and 2
regs_map                   Every register's reset value and access type, default build
regs_map_minimal           The same on the minimal build
regs_lock                  Unlock sequence and relock cases
regs_commit                Validation codes (fault 13 with the failover reaction among them,
                           RR-29), shadow freeze, load at the slot tick
regs_commit_ctrl           Commit sequencing alone: a timeout due in the cycle of the commit's
                           own load, then a second commit that times out in a clk_ref reset,
                           and a rollback in the cycle in which the timeout falls due (limits 3
                           and 15, the largest of the test's 4-bit counter)
regs_commit_wait           The wait state of a commit right behind a PRI_INC or SLEW_RATE
                           write, and none behind other words or after an idle cycle
regs_rollback              Grace period, rollback and LKG update
regs_grace                 The reset grace period of 64 slots and one of a single slot: no
                           LKG update inside it, exactly one at its end, active set and
                           clk_ref copy unchanged by it
regs_timeout               Commit timeout with clk_ref stopped or in reset
regs_refwin                Ref-window wait, timeout, late answer and immediate errors
regs_integrity             Complement mismatch of each stored set
regs_ops                   Timebase operation acceptance, refusal and busy
regs_op_skip               Operations whose apply tick is skipped by gaps of 2, 3, 7 and 12
                           edges, and gaps that only delay it: completed at the first tick
                           with the operation's op_ack (RR-37)
regs_op_stale              No early completion from a stale op_ack after a clk_sys reset, a
                           clk_ref reset, clk_sys stopped in its reset and a clk_ref stall
                           (RR-39)
regs_resets                Reset of each domain in mid-access, first access after it
regs_ref_reset             clk_ref reset alone, the ref window and lost-clock flag after it
regs_traffic               Random register traffic
regs_missed_load           Commit, LKG update and rollback ticks missed in a clk_sys stall,
                           and a stall over a commit and its grace end (RR-3)
regs_deferred_rollback     A rollback requested in the slot that a deferred grace end keeps
                           open, loaded at the first boundary after clk_sys takes the commit
regs_offset_read           XC_OFFSET_HI returns the upper bits of the offset seen by the last
                           XC_OFFSET_LO read, while the offset changes between the reads
regs_grace_edges           Confirmations in the last cycle of a slot, in the last cycle of
                           the grace period and in the first cycle after it
regs_refwin_reset          A ref-window read cut by a clk_ref reset at each of 41 cycles,
                           seen by clk_sys and hidden from it (RR-6)
regs_refwin_stall          A ref-window read and write with clk_sys stopped over a whole
                           clk_ref reset, from each of 41 cycles of the access (RR-28)
regs_ref_reload            Cross-check and detector behind the ref copy: after three clk_ref
                           resets with a 20 us band and pairs 5 us apart, every pair and slot
                           before the first boundary is judged with the committed set, and
                           after a stall the set applied by the timeout judges from the
                           first snapshot with ref_lost (RR-11)
regs_lost_clear            Two clk_ref losses. During each stall, writes of 1 to SYS_FAULT
                           bit 0 (each with a read right behind) leave the lost flag set in
                           SYS_FAULT bit 0, STATUS bit 7 and sys_irq. After the restart it is
                           still set, and one write clears it in both (RR-26)
regs_sys_reset_reload      clk_sys resets alone of 3, 10 and 54 to 95 clk_ref cycles after a
                           commit, one seen at the boundary that ends a grace period, at and
                           after the boundary of a pending commit, and at that of a rollback:
                           the copy holds the reset set from the third clk_ref edge after the
                           pin falls, no load is announced while clk_ref sees the reset and
                           clk_sys takes none after it, in both builds
servo_lock                 Phase error after 64 slots at +50 ppm
servo_lock_neg             The same at -50 ppm
servo_track                Phase error under a ramp from -50 to +30 ppm with jitter
servo_gains                Trim against a real-valued model of the loop
servo_clamp                Clamp, saturation level, a smaller clamp at a load
servo_hold_slow            Holdover on a 300 ppm slow-check fault, restore of the
                           integrator and correction (DR-2, RR-2)
servo_hold_noise           Holdover at +50 ppm with 1.389 ns of pair jitter, rate of the
                           restored integrator (RR-2)
servo_hold_fast            Holdover on a 0.5% fault with both checks set, 100 slots
                           after the loop starts (known failure)
servo_hold_fast_settled    The same fault 130 slots after the loop starts
servo_hold_ramp            Holdover on a fault that ramps to 0.5% over 10 slots
servo_hold_fast_only       Holdover on a fast-check fault alone
servo_case3                Output continuity across the base correction (SR-3)
servo_case6                Restore after a nominal increment change (SR-6)
servo_feedforward          Feed-forward of a +100 ppm PRI_INC change
servo_feedforward_neg      The same at -100 ppm
servo_clip                 Restore clamped at the bound
servo_manual               Manual trim with both gains zero
lockstep_random            No mismatch over 100,000 clk_ref cycles of random traffic with
                           random resets of either domain, error_out running
lockstep_flip_main         Every state bit of both main units flipped in mid-traffic,
                           mismatch within 3 cycles, sticky, cleared by the domain reset,
                           safe_state and a frozen error_out on a fault core mismatch
lockstep_flip_copy         The same for every state bit of both copies
lockstep_inject_main       Every compared bit forced for one cycle on the main side
lockstep_inject_copy       Every compared bit forced for one cycle on the copy side
fresh_limits               Intervals 1 ns each side of FRESH_MIN and FRESH_MAX, late
                           while idle, sequence +1 and +2, crc_limit and one more
                           repeat, repeat count saturation, heartbeat channels
fresh_reconfig             Limits tightened and loosened inside an interval, enable,
                           disable with the alarm high, heartbeat switch, crc_limit
                           lowered inside a run, seq_check set, random commits
fresh_timebase             Steps, failover jumps of up to 40 ns, tb_valid low, and
                           channels that stop during a suspension
fresh_resets               clk_sys reset in mid-traffic and a toggle in the first
                           cycle after it
fresh_overrun              Heartbeats and toggles faster than the port rule on two
                           channels, the other six checked throughout
fresh_random               Random sources, commits, suspensions and jumps on all
                           eight channels (seed 36 in CI, seeds 1 to 8 and 36 by
                           ``make fresh-seeds``)
fresh_late_loosen          A looser FRESH_MAX or a suspension one to four cycles after
                           an open interval goes late, with and without a passing
                           closing event, on every rotation phase
=========================  =============================================================

Top-level tests
---------------

These top-level tests are written and registered. Each runs on the default
build except top_minimal.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Checks
   * - top_reg_access
     - Reset value and PSLVERR of every offset from 0x000 to 0xFFC, writes to read-only, active, LKG and unmapped offsets, random data through every shadow field mask, PSTRB merge and refusal, unprivileged writes and fault 11, two switch bits, reads without side effects
   * - top_unlock
     - Locked write and fault 11, the key sequence, relock by a LOCK write and by an interposed write (also an erroring one), key 2 alone, a wrong key 2, key 1 restart, reads in between, relock by a commit, unprivileged unlock
   * - top_commit
     - Every validation code and the order of the rules, shadow freeze and CS_BUSY, old active set before and new after the slot boundary, grace and LKG update, commit timeout with clk_ref stopped, placed by the model
   * - top_ref_window
     - REF_SCRATCH and SERVO_TRIM, wait states, an unmapped window offset, partial PSTRB, a timeout with zero data, a late answer dropped, immediate errors while clk_ref is lost or in reset, an access waiting when clk_ref enters reset, reset values after a clk_ref reset, and a read with a clk_ref reset at 15 points from 4 cycles before its access phase to 3 cycles into it, in half cycles, each ending with PSLVERR and zero data
   * - top_ref_window_stall
     - 16 accesses to REF_SCRATCH, reads and writes in turn, each with clk_sys stopped 0 to 20 cycles after the first rising edge of the access phase, a clk_ref reset of 80 to 300 ns that starts 20 to 200 ns into the stall, and clk_sys restarted 10 to 300 ns after the release or, in four cases, inside the reset. Each access must end within REF_TIMEOUT wait states, with PSLVERR and zero data or, for a read, OKAY with the value from before the reset, with a timeout only on PSLVERR. REF_SCRATCH must be back at its reset value after the reset unless a timed-out write may have landed
   * - top_ref_window_setup_stall
     - The cases of top_ref_window_stall, with clk_sys stopped once the setup phase is driven, so the first rising edge of the access phase comes after the clk_ref reset. Such an access takes place after the reset, so a read must end OKAY with the reset value or, when clk_sys restarts inside the reset, with PSLVERR and zero data, and a write must take effect exactly when it ends OKAY
   * - top_step_slew
     - Exact PRI_INC advance with exactly one step, busy second step, cross-check offset after the step, refused negative step and kind 3, ignored kind 0, slews of both signs absorbed exactly in the predicted number of cycles, step during a slew, out-of-range slew, PRI_INC 100 ppm up and back by commits with a slew under the new increment, each change placed by the time model
   * - top_time_bound
     - TIME_MID against tb_time, exact advance and the rate bound against the crystal at 30 ppm with jitter, at least 30 judged intervals, no detector or band fault
   * - top_transient_recovery
     - DR-1 and SR-2: clk_sys 0.5% fast for 10 slots, failover latency and discontinuity, holdover, re-phase, lockout, failback through the gate, log entries of faults 3 and 4 against the detector model, exact rate after the decay, rate bound throughout
   * - top_ref_stall
     - DR-6: clk_ref stopped for 1 us on the primary (sys_irq, lost flag, no frequency fault, no failover, small cross-check offset after the reseed), then on the secondary (tb_valid low, both_bad, fault 13, output resuming from its frozen value)
   * - top_sys_stall
     - SR-1: clk_sys stopped for 1 us, at most 3 cycles of stale output with tb_valid high, tb_valid returns after the reload, fault 0 logged within 4 clk_ref cycles of the stop, no frequency fault, no failover
   * - top_sys_stall_valid
     - RR-4: ten clk_sys stalls of 120 ns to 3 us at random phases, tb_valid low after the third edge of each restart, one rise of tb_valid after it, at most 3 cycles of stale output, no frequency fault
   * - top_sys_stall_ref_reset
     - Eight clk_sys stalls on the primary that end inside a clk_ref reset, 100 ns, 10 us and six draws between them on a logarithmic scale, with the reset starting before the stall or inside it in turn, then one stall of 2 us on the secondary inside a clk_ref reset. After each, the time model judges the output's phase against the crystal and where tb_valid falls and rises
   * - top_sys_stall_wrap
     - RR-30: six clk_sys stalls on the primary of 1,023, 1,024, 1,025, 2,047, 2,048 and 2,049 clk_ref cycles, each ending inside a clk_ref reset that began 200 ns before it, judged by the time model as in top_sys_stall_ref_reset
   * - top_sys_stall_land
     - 48 clk_sys stalls on the primary of 5 ns to 3 us at random phases. After a gap over 60 ns between clk_sys edges the reloaded primary must lie within 1.5 PRI_INC of its time before the stall plus the time elapsed less its lead over the secondary, which the bench takes from the secondary time of the last tick. After a gap under 40 ns it must have advanced exactly PRI_INC per edge, and in between it must fit one of the two. At least 24 reloads and 6 stops must be seen
   * - top_seed_sys_ref, top_minimal_seed_sys_ref
     - RR-34: 32 pairs of a clk_sys stall of 100 ns to 3 us and, 0 to 21 clk_sys cycles
       after its restart, a declared clk_ref stall of 45 to 90 ns, half of them aimed so
       that clk_ref restarts just before a snapshot tick (at least 4 must hit). After each
       pair XC_OFFSET within 2 PRI_INC, no fault 6 or 12, the output on the primary and
       valid, never decreasing, and its phase within the loss of the clk_ref stall
   * - top_seed_ref_sys
     - RR-34: 12 pairs on the secondary in lockout with the servo gains at zero, a clk_ref
       stall of 300 to 800 ns and 0 to 4 ticks after its restart a clk_sys stall of 100
       to 150 ns. The output against the secondary model, no guard hold, no fault 6 or 12,
       and the loss of the outage within 3 PRI_INC
   * - top_seed_step
     - The pairs of top_seed_ref_sys with a step of 50 to 200 ns written in each clk_ref
       stall, which stops at snapshot phases 4 to 15 in turn, and the clk_sys stall 4 to 6
       ticks after the restart. The step rule holds back the reseed from phase 9 on (at
       least 7 reseeds). The output against the secondary model, the loss of the outage
       less the step within 3 PRI_INC, and the states predicted by the failover model
   * - top_stall_step, top_minimal_stall_step
     - RR-36: a step written 20 ns into a clk_ref stall of 150 to 400 ns that starts right
       after a tick at each of the 16 phases of the snapshot period, four times at the phase
       that puts the apply tick on the next snapshot tick (once at slot position 1,004 with a
       step of 1,000 ns). OP_STATUS, the lost flag, XC_OFFSET within one PRI_INC and the
       servo's drift, no fault 6 or 12, the output on the primary and valid in every cycle,
       and tb_time against the time model with exactly one step
   * - top_ref_reset_step, top_minimal_ref_reset_step
     - RR-36: ten clk_ref resets on the primary, each followed by a step whose apply tick
       falls from five ticks before the first snapshot tick to three after it. XC_OFFSET of
       the judged pairs, no fault 6 or 12, no switch, and the output's phase moved by the
       step to within 1 ns
   * - top_stall_step_wait
     - RR-36: a clk_ref stall followed by a clk_sys stall that leaves the ref_lost snapshot
       stale, with a step aimed at and around the snapshot that the waiting reseed takes,
       judged as in top_ref_reset_step
   * - top_sys_gap_step
     - Twenty clk_sys gaps of 14 to 96 ns placed against the apply tick of a step, calibrated
       from OP_STATUS reads, at five clk_sys phases: gaps that end before the apply tick,
       delay its observation, skip it or start after it, with and without a reload. OP_STATUS
       applied and not busy, XC_OFFSET of the first pair after the gap against the time the
       primary lost (after a reload, the first new pair shown from the first snapshot tick at
       least 8 ticks after the restart on, within 64 ticks of that tick), no fault 6 or 12,
       the output on the primary, tb_valid, and tb_time advanced by the step exactly once,
       then a second step accepted and applied (RR-37)
   * - top_sys_gap_slew
     - The same twenty placements with a slew of 395 ns, and a slew of -800 to -1,200 ns on
       the eleven that skip the apply tick: OP_STATUS busy until the primary has absorbed the
       amount, then applied, the slew late only by the skipped ticks, the amount absorbed
       exactly without a reload, XC_OFFSET within the lag of the gap, no fault 6 or 8 (RR-37)
   * - top_minimal_sys_gap_step, top_minimal_sys_gap_slew
     - The two tests above on the minimal build (RR-37)
   * - top_sys_gap_corr, top_minimal_sys_gap_corr
     - Holdover corrections of about 69 ns of both signs after a clk_sys fault of 0.3%, with
       clk_sys stops of one, two and four clk_ref edges over the correction's tick, the tick
       after it or both: the output against crystal time within 8.4 ns, never ahead of its
       track, no guard hold or fault 12, tb_valid by the gap's length, and the offset decaying
       at the slew step afterwards (RR-38)
   * - top_sys_reset_op, top_sys_reset_op_slew
     - Steps, and slews in the second test, written as early as the register interface
       allows after clk_sys resets of 70 to 130 ns, the OP_CTRL write ending 26 to 330 ns after
       the release: every operation complete, XC_OFFSET within one PRI_INC, the output moved by
       exactly the amounts, a following step accepted (RR-39)
   * - top_sys_gap_snap
     - Two-edge clk_sys gaps over snapshot ticks and slot boundaries, with and without a step
       or slew in flight, 32 cases: no fault 1, 3 to 6 or 12, OP_STATUS complete, tb_time
       never decreasing, the output against the time model
   * - top_ref_reset_op
     - A step in flight when clk_ref is reset at points from the OP_CTRL write to a few ticks
       after the apply tick, with and without a two-edge clk_sys gap over the apply tick:
       aborted or applied by both timers, never busy for good (RR-37)
   * - top_sys_gap_pair
     - The cases of top_sys_gap_step with a reload, where the pair of the first snapshot tick
       at least 8 ticks after the restart must arrive within 16 plus 4 ticks of that tick and
       XC_OFFSET read 12 ticks after it must show the reloaded primary. Known to fail (see
       the known issues)
   * - top_sys_reset
     - clk_sys reset during reads, a read in the first cycle after the reset, the output exact on the primary after the reload, clk_ref registers kept, fault 2
   * - top_ref_reset
     - DR-7: clk_ref reset during reads, REF_SCRATCH reset, still on the primary, and after a 0.5% failover no failback onto the bad primary for 10 slots
   * - top_ref_reset_decay, top_ref_reset_decay_behind
     - SR-5: with the detector thresholds raised, clk_sys runs 3% fast for 13.3 us so that the primary leads by 400 ns (3% slow in the second run, so that it trails by 400 ns and the offset is negative), and a manual switch to the secondary follows. In the decay on the secondary clk_ref is reset for 400 ns at slot positions 300, 700 and 20, then the output fails back in the decay and one more reset comes on the primary. The output phase against the crystal is averaged over 36 cycles before and after each reset, and the source's loss over a reset on the secondary is counted in clk_ref edges, from the clamp it froze at to the snapshot of tick 16 that seeds it. The phase after the decay is the source phase, which gives the offset of every sample. The offset must be the lead within 40 ns at the switch, stay between zero and that value, never rise by more than one tick and two increments, and never fall by more than the decay allows, across each reset too. Every valid cycle advances within 40 ns of PRI_INC except the first interpolator load after each reseed, which jumps over the ticks from the seeding snapshot and is held to 15 ticks. No guard hold and no fault 12
   * - top_clamp_decay
     - SR-4: clk_sys 3% fast, failover latency, offset decaying while the interpolator is clamped, no guard hold, no fault 12, rate bound
   * - top_interp_clamp
     - clk_sys 3% fast on the secondary, then PRI_INC 3% up, so that seven cycles pass the next tick's value: the clamp held and loaded exactly at least 100 times, no guard hold, no fault 12. The commit clears cfg_sensitive of faults 3 to 6, because the detector model places their confirmations late at 3% (see the known issues)
   * - top_interp_wrap
     - A step of 240 ns on the secondary, whose apply tick has a byte distance of 4 to its clamp: the tick holds its load value for n = 1 to 4, reaches the clamp at the distance modulo 256 ns (SEC_INC plus the trim plus 240 ns minus 256 ns, within the servo clamp) at n = 5 and holds there, and the next load advances by exactly 256 ns plus PRI_INC, with no offset and no mismatch of the interpolator readings
   * - top_failover_states
     - Every move of the failover controller with an access violation (fault 11 with failover) as the cause: primary to holdover to lockout, lockout back to holdover on a new fault, failback, then a request for the secondary held in ready, ready back to holdover on a new fault, and failback on the request for the primary, each move counted by the time model. Holdover to ready needs a lockout of 0, which a commit refuses, so it is not run
   * - top_fo_predict
     - Six fault_in inputs with random reaction words, half with failover, driven with random pulses of 2 to 40 ticks and levels of 300 to 2,500 ticks, manual switches both ways, commits of FO_CTRL.sel_secondary with a new lockout, and access violations with the failover reaction, inside and outside the lockout: every state of the controller predicted by the failover model in every cycle
   * - top_fo_flap
     - One failover input high for 100 to 900 ticks and low for 600 to 1,600 ticks, 24 times: each rise logged exactly once, every failback at least one slot plus the lockout after the last fall, states predicted by the failover model
   * - top_fo_both
     - A clk_ref stall and a clk_ref reset of 2 to 6 us a few ticks after a failover request, and again after a manual switch: both_bad set, tb_valid low and tb_time frozen while clk_ref is away, the output resuming from the frozen value without the outage, the held request, states predicted by the failover model. The band of 20 us holds the lag after each outage, so no excursion is expected
   * - top_fo_refreset
     - A clk_ref reset and a stall in the primary, holdover (input high across the outage, and input falling in it), re-phase (a whole low slot after an access violation, timed from the slot tick's clk_ref edge), lockout (also just after the re-phase that follows a manual switch) and ready states, with a ref-window read right after each reset: the held request, the hold of three slot ticks and the moves after it predicted by the failover model, tb_valid high on the primary throughout. With a band of 500 ns, every outage in lockout or ready is followed by the band excursion of the first usable pair, which the model predicts from the length of the outage
   * - top_sys_reset_failover
     - clk_sys resets alone, at random phases and of 64 to 1,500 ns, with the trim held at zero by servo gains of zero, so that the secondary's phase against the crystal is known from the primary it was loaded from. The failover request cleared before the reset (fault_in with the failover reaction, released), a switch to the secondary written in the first cycles after the reset, and a detector failover at 2% whose request stays up, with the first reset of each round ending around the confirmation edge the detector model predicts. After each reset: outputs at their reset values in the reset, tb_valid low through the skipped tick and eight ticks, then within 40 ns of the secondary, never decreasing and with the expected select for 3,000 cycles, a read held across the reset or one placed in the first cycle after it. (RR-22)
   * - top_sys_reset_cfg, top_minimal_sys_reset_cfg
     - clk_sys resets alone of 3, 10, 20, 54, 75 and 95 clk_ref cycles at slot positions 20 to 1,015, the last ending just before a boundary and one spanning it, each after a commit with ERR_OUT.period 40 and a grace period of one slot and its LKG update. A read of the active ERR_OUT in the first cycle after the reset gives the reset value without a wait state. From 20 clk_ref cycles after the release to 100 past the next boundary error_out does not toggle, and after the 10-cycle reset at position 100 its next toggle comes exactly 25,000 edges after the previous one. In the runs that also give one fault_in the nmi reaction at severity 0 (status set before the reset), enable another with the reset reaction and clear the servo gains, nmi and reset_req follow the reset set from there, FAULT_REACT and SERVO_STATUS bit 2 agree with the model, and the input that the reset set disables is neither confirmed nor logged. Fault 2 is set and logged once per reset, with a log time within 200 ns of the output time at the assertion
   * - top_commit_fault_same_cycle
     - Commit loads placed at -3 to +3 ticks from a fault_in confirmation: no rollback for a confirmation at the load edge and a rollback from the next edge on, as the model predicts, every active and LKG word against the model, fault 9 logged once per rollback, the fault_in fault once per pulse
   * - top_commit_whole
     - Two sets that differ in 81 words, committed in turn with the active set read word by word without pause from the commit write, about 320 ticks before the load, to 300 ticks after the end of the grace period, and a rollback read the same way: every read from one of the two sets, the old set never read again once the new one was seen, no new read before the tick of the load and no old read after the tick that follows it, no change at an LKG update or in two slots after the rollback
   * - top_rollback_edges
     - A sensitive fault_in confirmation 3 ticks after the end of a grace period (LKG update, no rollback), a fault that is not sensitive within the grace period (no rollback), a rollback and a pending commit at one slot boundary (the rollback first, CS_PENDING kept, the commit one slot later and its own LKG update), and the missing-pair fault made sensitive with the reset reaction in a 600 ns clk_sys stall (rollback), each against the model with every LKG word read, fault 9 logged once per rollback, then a commit written in a clk_ref reset: applied by the commit timeout, pending until clk_ref loads it after the reset, and the LKG set after its grace period
   * - top_grace_end
     - A sensitive fault_in confirmation 2 and 1 edges before the end of grace periods of 1 and 2 slots, at the end and 1 and 2 edges after it, STATUS polled every 2 ticks: a rollback at the end of the grace period from its last cycle too, none from the edge of the end on, each against the model with every LKG word read. Then a commit written in the first slot of a grace period of one slot loads at its end: the LKG set takes the first commit's set, the active set the second's, and the second's own LKG update follows a slot later
   * - top_load_deferred
     - clk_sys stopped from 300 ticks before a commit load to 400 ticks after the end of its grace period of one slot: the load taken at the restart, the LKG set unchanged until the next slot boundary, where the LKG update comes one slot late. In a second round a sensitive fault_in confirmation in that extra slot rolls back at its end instead, with CS_ROLLED_BACK and SYS_FAULT bit 7, each against the model with every LKG word read. A third round stops clk_sys over a commit load and the rollback that a confirmation in its first slot requests, so the rollback loads one slot late, and a fourth stops it over a rollback with a commit pending behind it, which clk_sys takes at the restart with CS_PENDING kept, so the commit loads one slot late
   * - top_rollback_missed
     - RR-3: three nominal sets made too tight (the fast check over one slot with DET_EXPECT 8 counts high), each with PRI_INC one LSB up, so that the output shows which set clk_sys uses. clk_sys is stopped from 50 to 400 ticks before the rollback tick the model predicts to 20 to 700 ticks after it, at random instants of a tick. Checked: the new set's PRI_INC at the output before the stall, the active PRI_INC_LO of the LKG set in a read 5 to 7 cycles after the restart, before a second tick can be observed, CS_ROLLED_BACK and SYS_FAULT bit 7, the LKG PRI_INC in every output advance for 400 cycles after the restart (the first valid outputs after an invalid interval and guard holds left out), the output continuing from its value before the stall by the elapsed time less the primary's lead, within two PRI_INC, every active word against the LKG set the model held, the model taking the rollback without a wait, fault 9 logged once and faults 3 to 5 as the detector model confirms them, tb_time never decreasing and no switch
   * - top_commit_ref_reset
     - A commit pending when clk_ref is reset for 400 ns before its slot boundary, and for 1.5 us across it, with a commit timeout of 4,000 cycles: still pending without the timeout after the reset, loaded at tick 1,024 after it with CS_OK, and the LKG set after its grace period of one slot
   * - top_timeout_rollback
     - A rollback due at a slot boundary with a commit pending behind it, and a clk_ref reset 0.5 ns to 11 ns after the edge of that boundary in steps of 1.5 ns, with a commit timeout of 1 and 2 cycles: the timeout applied, its copy of the shadow set active afterwards whether or not the rollback was taken, the commit pending with CS_PENDING until it loads after the reset
   * - top_flapping_primary
     - DR-3: clk_sys 0.8% fast for 3 slots and then nominal, four times, faults 3 to 5 logged exactly as often as the detector model confirms them
   * - top_manual_switch
     - DR-8: manual switch to the secondary at once, switch back deferred through re-phase and lockout, cancelled by a later request, deferred during an active fault
   * - top_manual_switch_disciplined
     - DR-5: clk_sys +50 ppm from power-on and 64 disciplined slots, with the servo driving a positive trim, then a manual switch to the secondary and a switch back that waits for the re-phase and a lockout of two slots. The discontinuity of each switch is within 40 ns, as the checker requires at every switch
   * - top_sys_fault_failover
     - DR-4: fault 11 with the failover reaction set by a commit, cycles from the PSLVERR edge to on_secondary, failback without software, fault 11 logged once
   * - top_sys_fault_events
     - RR-5: two access violations back to back logged twice, a third while SYS_FAULT bit 1 and the status bit are set logged again, a one-cycle clk_sys integrity mismatch confirmed and logged once
   * - top_sys_fault_switch
     - DR-4: faults 10 and 12 with the failover reaction set by a commit. Four clk_sys register integrity mismatches of one cycle at random clk_sys edges of a tick, forced on the register unit's fault line at the top as in top_sys_fault_events, because no port can cause one (the force is behind SYS_FAULT, so bit 2 is not checked). Then three monotonic guard holds caused from the ports: with servo gains of zero, a trim of -85,000,000 LSB lets the secondary fall behind by 20 ns a slot until the primary leads it by the stall plus 150 ns, and a clk_sys stall of 100 to 150 ns at a random instant of a tick, long enough for clk_ref to declare clk_sys lost, reloads the primary below the output. Checked for each: on_secondary within 32 clk_sys cycles, counted from the edge that samples the forced level or from the first output with guard_hold, no switch before the hold, holdover, the discontinuity of the switch and of the failback without software (40 ns), the fault confirmed and logged once, no detector or band fault, tb_time never decreasing
   * - top_step_failback
     - A +1,000 ns step in the decay after a failback (slew rate 32 so that the offset outlives the failback): one exact step at the output placed by the time model within the decay, cross-check offset small
   * - top_fault_log
     - 20 confirmations: 16 entries and overflow 4, vectors, sequence numbers and time differences against the model, reads past the count, retire, W1C ignored while the input is high
   * - top_error_out
     - ERR_OUT period 50: exact toggle period, toggling with a severity 1 fault, frozen with severity 2 and 3, first toggle one period after the clear
   * - top_discontinuity
     - DR-5: 64 slots disciplined at clk_sys +20 ppm, then +0.5%: failover latency and discontinuity
   * - top_holdover
     - DR-2: 64 disciplined slots, then clk_sys drifts by +300 ppm and, after the failback, by -300 ppm until the slow check alone fails the output over. Each time the discontinuity at the switch and the largest output step around the holdover correction (40 ns), SERVO_STATUS, the restored trim among the trims before the drift, the rate against the crystal over 24 slots of holdover (100 ppm) and the output against the ticks times the restored increment (4 PRI_INC), failback within 150 slots of the recovery
   * - top_nominal_change
     - SR-6: SEC_INC raised by 100 ppm under the servo, the trim shifted by the change at the load, then clk_sys 1,000 ppm off until the slow check fails the output over about 30 slots later: the restored trim among the trims from before the load plus the load shift
   * - top_minimal
     - Minimal build: BUILD, the register sweep of top_reg_access, optional-unit registers zero, freshness fields not validated, events and heartbeats without effect, faults 14 to 25 never set
   * - top_servo_model
     - clk_sys +50 ppm from power-on: the boundary pair's offset read as it replaces the pair before it, with LO read again after HI to show that no later pair came in between, and SERVO_TRIM_ACT read every slot, the trim equal to the exact loop model after every update and within 1 LSB of the real-valued loop, phase error within 20 ns after 64 slots, then 18 slots with gains whose products need the guard bits and the rounding (Ki shift 18). The secondary model checks XC_OFFSET of every boundary pair and SEC_TIME once per slot (see Secondary time model)
   * - top_random
     - 600 random transfers with random PSTRB, PPROT, unlock and errors against the model, 30 fault_in pulses, clk_sys within 80 ppm and clk_ref within 30 ppm with jitter, no detector fault and no failover
   * - top_rollback
     - Random nominal and sensitive sets committed under traffic, clock offset of 60 to 90 ppm with jitter. A sensitive set is too tight through one of five causes: the band, the slow check, the fast check (DET_EXPECT 8 counts high with a one-slot window), the phase check (DET_EXPECT 8 counts high without leak) or servo saturation (a clamp of 1,000 to 10,000 LSB). Before each commit the test waits until the newest 8 evaluations of the detector model hold no over, because the confirmation histories survive a load and a good set with a larger M would still count them. Every rollback predicted by the model and seen by the design, at a slot boundary no later than the end of its grace period, STATUS and SYS_FAULT bit 7 against the model, fault 9 logged once and the cause logged, every active and LKG word against the model and the active set against the last good set the test recorded, no good set rolled back, every other logged fault against the detector model, exact PRI_INC advance and no switch throughout
   * - top_servo_phase
     - A constant offset of 50 ppm between the oscillators with jitter on both, reset gains: XC_OFFSET of the boundary pair and the trim of every slot, the trim equal to the exact loop model and against a real-valued model of the loop fed with the same errors (2 LSB), the phase after 64 windows (20 ns)
   * - top_holdover_model_slow, top_holdover_model_fast
     - 64 slots disciplined at nominal clocks with the trim of every slot against the exact loop model, then clk_sys -300 ppm (slow) or +3% (fast) from the middle of a slot. At the holdover decision the model takes the restore depth from DET_STATUS and the detector values read in every slot, and predicts the restored trim, SERVO_STATUS bits 3 to 5 and the base correction. Checked are SERVO_TRIM_ACT at the decision and after the offset decay, no output step above 40 ns around the correction, the secondary's phase from the boundary of the fault slot to a tick after the decay (the trims of every slot plus the correction, within one PRI_INC) and the rate over 8 slots. The fast run then stops clk_ref for 1.5 us in holdover: tb_valid low and both_bad set while it is stopped, then valid again on the secondary, still in holdover with the same trim and rate. The secondary model checks XC_OFFSET of every boundary pair on the primary, SEC_TIME once per slot and after the holdover entry, LOG_TIME of the confirmation that starts the holdover, and tb_time at every tick once the offset has decayed, across the reseed of the fast run too
   * - top_failover_onset
     - 64 slots disciplined at a random in-tolerance offset, then clk_sys 0.5% to 3% or 300 to 1,000 ppm off, fast or slow, at a random tick and phase: failover latency from irq (32 cycles) and discontinuity (40 ns). The kind and the sign are drawn with plain random numbers, and the solver picks the offset within them
   * - top_commit_rules
     - Random invalid sets that break each commit rule in turn, with the later rules free: PSLVERR, commit_status and SYS_FAULT bit 4, and the model's validation against the rule the set was drawn for. Every fourth set is an edge set that must be accepted and loaded, with the faults it would raise disabled and the bound against crystal time off
   * - top_commit_both_bad_failover
     - Sets that give fault 13 the failover reaction, enabled and disabled and with every reaction: refused with CS_BAD_REACT, PSLVERR and SYS_FAULT bit 4, every active and LKG word unchanged against the model. With SERVO_CLAMP zero or LOST_REF 9 as well the earlier rule's code is read. Sets with every reaction but failover are accepted. The select never moves and the output stays valid on the primary
   * - top_random_mix
     - 24 slots, each with a random APB burst (gaps, ref-window accesses, wrong PSTRB and PPROT, unlocks) and one event: a fault_in pulse or level on one of 8 inputs with random severity and reactions, a step or slew (also refused ones), a manual switch, a reset of either domain in mid-traffic followed by a second reset with an access right after it, or a stop of either clock for 0.2 to 2 us at a random phase. Clock offset in tolerance or a ramp. Checked by the scoreboard, the reaction and switch checks of the checker, and the reset values after each reset
   * - top_minimal_sys_reset, top_minimal_ref_reset, top_minimal_commit, top_minimal_discontinuity, top_minimal_holdover, top_minimal_random, top_minimal_rollback
     - The core tests of the same names on the minimal build
   * - top_lockout_ref_fast
     - Design review row N-1 on the minimal build: fault_in[0] with the failover reaction fails the output over, and in the lockout clk_ref goes 0.5% fast. Every band excursion then re-phases the primary, and fault 3 must still be confirmed and logged within 164 us of the onset (TARGET line), at the tick the detector model predicts, with the output on the secondary. Failback after clk_ref is nominal again

   * - top_fresh_limits
     - Freshness channel 0 at one output step each side of FRESH_MIN and FRESH_MAX, the late alarm while no event comes, sequence +1 and +2, crc_limit and crc_limit + 1 repeats, two causes at once, FRESH_STATUS, FRESH_LAST and fault 16 in the log against the channel model
   * - top_fresh_heartbeat
     - Random heartbeat source (period, jitter, a missing beat) on heartbeat channels, toggles of a heartbeat channel and HEARTBEAT bits of a toggle channel ignored, an early heartbeat
   * - top_fresh_reconfig
     - Loads in mid-interval: raised FRESH_MIN and lowered FRESH_MAX apply from the next interval, a raised FRESH_MAX at once, a lowered crc_limit, seq_check cleared and set, disable with the alarm high, enable, heartbeat bit changed
   * - top_fresh_timebase
     - A 10,000 ns step inside an interval gives no alarm (suspension), the interval after it has no too-early check, a manual failover inside a 3,000 ns interval with limits 100 ns away gives no alarm
   * - top_fresh_resets
     - Four channels in traffic through a clk_sys reset (channels back to reset, an event and a FRESH_STATUS read in the first cycle after it) and a clk_ref reset (an event in the first cycle after it)
   * - top_fresh_failover
     - Fault 19 set to the failover reaction: on_secondary follows an early event within 3 + 8 + 32 clk_sys cycles of the edge that samples the toggle
   * - top_fresh_random
     - Vsync and CRC sources (jitter, a missing and an early frame, CRC runs, sequence slips) on all eight channels while random commits change their windows, registers and log against the channel model
   * - top_fresh_late_loosen
     - All eight channels on heartbeats. In each of 12 slots every channel opens an interval whose FRESH_MAX deadline falls a drawn number of cycles before the boundary that loads a looser FRESH_MAX (0 to 6 cycles in half the draws, up to 900 in the rest) or up to 8 cycles after it, and closes it after the load. FRESH_STATUS read 10 cycles after the load shows the alarm of every late interval and of no other, and every late limit has its own log entry of fault 16 + c within 300 ns, with no entry left over. A deadline in the cycle that clk_sys may or may not already run on the new set is left undecided
   * - selftest_pair
     - Two copies of wtb_top on the same clocks and stimulus, self-test every slot in one and off in the other: tb_time, tb_valid, tb_status, sys_irq, completed reads, irq, nmi, reset_req, safe_state and error_out equal in every cycle, fault status and log equal apart from faults 14 and 15, random threshold commits during rounds, no failed round. A rollback at the slot boundary of a commit load defers that load by one slot, so each threshold set waits until STATUS shows no commit pending. It runs in Verilator (``make test-selftest_pair``) and, because its sources are top-level ones, in the second simulator as part of ``make sim-alt-all`` (``make build/results/selftest_pair.alt``). On its seed 204 it passes in both, and in the second simulator it also passes on seeds 205 to 207 (``selftest_pair_ARGS`` given on the command line), with every write accepted
   * - force_selftest_stuck_det, force_selftest_stuck_xc, force_selftest_calm
     - The fast compare of the detector, in the second test the band compare of the cross-check, forced to "not over", and in the third the detector's calm answer forced to false, by the testbench: irq and the fault 14 or 15 status bit within one self-test period plus 17 clk_ref cycles of the force and within 17 cycles of the failing round's start, the fault live, only that fault in the status and one log entry holding it, no failover, the level low again after the first passing round
   * - force_selftest_answer_det, force_selftest_answer_xc
     - Ready and then done of the detector, or of the cross-check in the other test, forced low: irq exactly 17 clk_ref cycles after the failing round's start and within one period plus 17 cycles of the force, the same status and log checks, the round count of that unit stopped while the other one runs on, the level low again after the first passing round
   * - top_selftest_rule
     - SELFTEST_CTRL enabled with a zero period refused with CS_BAD_THRESH and SYS_FAULT bit 4, disabled with a zero period and enabled with period 1 accepted, then rounds in every slot
   * - force_lockstep_fo_main, force_lockstep_fo_copy, force_lockstep_fault_main, force_lockstep_fault_copy
     - One state bit of the failover controller (quiet-slot count) or the fault core (error pin counter), main or lagging copy, flipped between two edges while fault_in[3] keeps confirming as fault 35: the fault 24 or 25 level within 3 cycles of its clock, nmi for fault 24, and for fault 25 (disabled in the fault configuration) safe_state in the same cycle and error_out frozen over 200 clk_ref cycles at ERR_OUT period 50, the level sticky after a status clear
   * - top_opt_minimal
     - Minimal build: SELFTEST_CTRL and the freshness words read zero in all three sets before and after writes and a commit, the commit takes an invalid channel and a zero self-test period, events and heartbeats leave FRESH_STATUS, FRESH_LAST, SELFTEST_STATUS and faults 14 to 25 at zero
   * - top_cov_held
     - A transfer of every register class in both directions held over each of 28 clk_sys resets, with the setup phase in the reset or at its last edge: PSLVERR as the model expects and at least one wait state. Then a ref-window read held over a clk_sys reset that begins while clk_ref is in reset, which ends with PSLVERR
   * - top_cov_bus
     - Steps and slews refused while clk_ref is in reset, ref-window writes ended at once by the clk_sys rules, clk_ref answering an unmapped window offset and a read-only window register with an error, a commit right after a PRI_INC write (refused and accepted), all 32 fault_in inputs confirmed in one cycle with one log entry holding all of them, every pairing of a step or slew with a busy unit, slews of zero and of a negative amount, kind 3 refused and kind 0 accepted while busy, a step dropped by a clk_ref reset before its apply tick, and a step accepted while clk_ref is stopped and applied once it runs
   * - top_cov_op_resets
     - A step of zero, and slews ended early by a clk_ref reset and by a clk_sys reset, each done within its limit
   * - top_cov_states
     - With a lockout of three slots, SLEW_RATE 16, so that the offset decays slowly, and fault_in[0] set to the failover reaction alone, which holds the controller in holdover while it is high: clk_sys stalls in holdover, lockout and ready, a clk_ref stall, a clk_ref reset, a step, a slew and a clk_sys stall while the offset decays after a failback, clk_ref resets in holdover, lockout and ready, a clk_sys stall and a clk_ref reset while both sources are distrusted, a clk_sys reset with a clk_ref reset inside it in each of these states, and a clk_sys reset that meets both distrusted from a clk_ref reset. Holdover, lockout, ready and both distrusted must be reached whenever the test asks for them, and the select must be back on the primary after every clk_sys reset. The events while the offset decays are skipped when the failback leaves no offset
   * - top_cov_decay
     - In the offset decay left by a lagging secondary, a slew of -20 ns, against the decay, that ends in the decay, a clk_ref stall with tb_valid high, and a clk_sys stall that shows the missing pair in XC_STATUS and whose reload clears the offset, then XC_STATUS showing pairs ignored after a clk_ref reset. At least one rate interval with the slew inside the decay must be judged
   * - top_decay_slew
     - The scenario of top_cov_decay on the same seed with a slew of +20 ns, in the direction of the decay, so that the output gains PRI_INC plus two slew steps in the cycles where both run: every advance exact, and every rate interval within the bound, with 2r where the slew ran inside the decay. Run by hand on a copy of the testbench that kept the bound at r, it failed with 20,520.767 ns over 20,480.556 ns of crystal time against at most 20,506.580 ns. It also passes in the second simulator (``make build/results/top_decay_slew.alt``)
   * - top_cov_checks
     - With both gains zero, a fast window of 2^14 ticks and the phase check at N = 2 of M = 3 (ON 5, OFF 3, leak 8 counts): clk_sys 2,200 ppm fast for one slot gives one over evaluation and no fault, for two slots the fault and fault 5 logged once, every evaluation's DET_STATUS, DET_PHASE_VAL and DET_FAST_VAL against the detector model, and the fast value still holding all three slots ten slots later. SERVO_TRIM at -85,000,000 meanwhile lets the secondary fall about 486 ns behind the primary, and a clk_sys stall of 150 ns then reloads the primary below the output: one monotonic guard hold, the output unchanged while guard_hold is set and less than PRI_INC above the held value after it, fault 12 (irq alone) confirmed and logged once, the output still on the primary, and two slots later at least one rate interval judged that started in the hold. Run by hand on a copy of the testbench that kept the full lower limit for an interval with a guard hold, it failed with 20,281.437 ns over 20,480.556 ns of crystal time against at least 20,475.000 ns, while top_sys_fault_switch, whose three such intervals lie on the secondary with its wider bound, still passed
   * - top_ref_timeout
     - Reads of REF_SCRATCH with REF_TIMEOUT 1, 2, 4 and 8 and no answer in time: PSLVERR, zero data and exactly REF_TIMEOUT wait states, SYS_FAULT bit 6
   * - top_ref_timeout_zero
     - REF_TIMEOUT 0 and then 1 with clk_ref running: 24 ref-window accesses each (reads of REF_SCRATCH, SERVO_TRIM, LOG_STATUS and an unmapped offset, writes of REF_SCRATCH), the first right after the REF_TIMEOUT write. PREADY, PSLVERR and PRDATA are taken in every access cycle, and each access must have exactly one wait state with PREADY and PSLVERR low, then PSLVERR and zero data. SYS_FAULT bit 6 is set and REF_SCRATCH keeps its value. Then REF_TIMEOUT 0 in three rounds with clk_ref stopped just after an edge: a read and a write with exactly one wait state before clk_ref is declared lost, and with none once the lost flag is set, which leaves bit 6 clear. It also passes in the second simulator (``make build/results/top_ref_timeout_zero.alt``). Run by hand on a copy of the testbench that wrote 2 where the test writes 0, it failed 30 checks, with two wait states and REF_SCRATCH taking the writes
   * - top_lost_flag_clear
     - clk_ref stopped until declared lost and run again, then a write of 1 to SYS_FAULT bit 0 with a read of STATUS, and in a second round of SYS_FAULT, right after it without an idle cycle: the clk_ref lost flag clear in both
   * - top_lost_clear_stall
     - Two clk_ref losses with every read compared with the model, which predicts the lost flag exactly. In the first loss a write of 1 to SYS_FAULT bit 0 in the first cycle after the declaration (marked by the rise of sys_irq), with reads of SYS_FAULT and STATUS right behind it: the flag set in both and sys_irq high. In the second loss back-to-back reads of STATUS and SYS_FAULT from the stop until the flag rises, each equal to sys_irq whenever the pin has the same level before and after the read. A read that spans the rise is not compared, so a sys_irq one cycle behind the flag would pass. In each loss four writes of 1 to SYS_FAULT bit 0 with a read right behind leave the flag set and sys_irq high. In the second loss sys_irq then follows SYS_IRQ_EN at 0 and back at 1, checked two clk_sys cycles after each write because the specification gives no cycle for an enable change. After each restart the flag is still set, one write clears it in both registers with sys_irq low, and a ref-window read is accepted


No top-level test measures the detection latency or the false-alarm rate. Those
figures come from the detector unit testbench (see Targets). The netlist is
tested by the gate-level runs (see Gate-level runs).


Targets
=======

The targets are the requirements' figures. The measured column is filled only
from a run of the named make target and stays empty until then. ``make test``
and ``make detector-targets`` run tests of CI. ``make detector-stats``, ``make
top-failover-seeds``, ``make top_commit_random_long`` and the coverage run are
outside CI and are run by hand, and their figures say so. Those three, like
``make top-holdover-rate`` and ``make detector-phase-low``, were run on this
release tree with every design change of the design review and passed.

.. list-table::
   :header-rows: 1
   :widths: 40 30 15 15

   * - Target
     - Test
     - Make target
     - Measured
   * - 0.5% deviation flagged within two 4,096-tick windows (164 us)
     - detector_targets
     - detector-targets, detector-stats
     - 79.34 us worst of 16 onsets, 83.12 us worst of 100 (detector-stats,
       outside CI)
   * - 300 ppm deviation flagged within two 65,536-tick windows (2.62 ms)
     - detector_targets
     - detector-targets, detector-stats
     - 1,003.72 us worst of 8 onsets, 1,017.40 us worst of 50 (detector-stats,
       outside CI)
   * - At least 99% of injected faults above threshold flagged within their bound
     - detector_targets
     - detector-targets, detector-stats
     - 200 of 200 (100%), 2,000 of 2,000 (100%, detector-stats, outside CI)
   * - At most one false alarm per 10,000 windows at 100 ppm plus jitter
     - detector_targets (10,000 windows), longer run in detector-stats
     - detector-targets, detector-stats
     - 0 in 10,037 windows per check, 0 in 100,018 (detector-stats, outside
       CI)
   * - Lost clk_ref flagged within 32 clk_sys cycles
     - lost_ref, bridges_stall, top_ref_stall
     - detector-targets
     - 27 cycles worst (limit 24), in test-lost_ref
   * - Lost clk_sys flagged within 4 clk_ref cycles
     - detector_directed, top_sys_stall, lost_sys
     - detector-targets, test-lost_sys
     - 4 cycles worst of 16 stops (detector-targets), 4 clk_ref edges worst of 85 stops
       (test-lost_sys)
   * - Source switch within 32 clk_sys cycles of confirmation
     - failover_switch, top_sys_fault_failover, top_sys_fault_switch, top_discontinuity,
       top_failover_onset
     - test, top-failover-seeds
     - 20 cycles (top_discontinuity), 12 (top_sys_fault_failover), 11 for every one of
       4 integrity mismatches and 3 guard holds (top_sys_fault_switch), 10 and 11 (failover_switch),
       21 cycles worst over 16 random onsets (top-failover-seeds outside CI, seeds 301 to 316:
       5 onsets of 0.5% to 3% and 11 of 300 to 1,000 ppm, 8 with clk_sys fast and 8 slow)
   * - Discontinuity at most 40 ns after 64 disciplined windows
     - top_discontinuity, failover_switch, top_failover_onset
     - test, top-failover-seeds
     - 0.000 ns (top_discontinuity), 0.000 ns worst over the same 16 random onsets
       (top-failover-seeds, outside CI)
   * - Servo phase error within 20 ns after 64 windows at 50 ppm
     - servo_lock, servo_lock_neg, servo_track (unit), top_servo_model, top_servo_phase
     - test
     - 0.015 ns (servo_lock), 1.296 ns with ramp and jitter (servo_track), 0.731 ns
       (top_servo_model), 1.523 ns with jitter on both clocks (top_servo_phase)
   * - Trimmed increment within 2 LSB of a real-valued model
     - servo_gains (unit), top_servo_model, top_servo_phase
     - test
     - 0.487 LSB worst (servo_gains), 0.489 LSB worst over 84 updates (top_servo_model),
       0.000 LSB over 72 updates (top_servo_phase)
   * - At most one false fault per 1,000 random commits under traffic
     - top_commit_random (40 commits in CI, 1,000 in the long run)
     - top_commit_random_long
     - 0 in 1,000 commits, no confirmation of any fault source, output exact on the
       primary over 7,424,539 clk_sys cycles (top_commit_random_long, outside CI)
   * - Every invalid commit rolled back within one grace period
     - regs_rollback, top_rollback, top_rollback_edges
     - test-top_rollback
     - 7 of 7 sets too tight for the clocks rolled back, through each of the
       five causes, the latest 5 ticks before the end of its grace period,
       and none of 9 good sets (top_rollback). On the minimal build 9 of 9
       and none of 7 (test-top_minimal_rollback). The missing pair of a
       clk_sys stall rolls back too (top_rollback_edges)
   * - 90% of lines and branches covered
     - the top-level tests except the force-point tests, and the unit tests of the freshness
       monitors, the self-test, the lockstep copies, the event crossing, the register unit
       (without the tests that force a net), the detector, the lost-clock check, the servo,
       the failover multiplexer, the network bridge, the network checks and the vote
     - coverage
     - 98.9% of lines (1,697 of 1,716) and 98.5% of branches (896 of 910) of rtl/ (rtl/chk
       excluded), 397 of 397 cover bins, in the CI run of the tree with the network input,
       every test in the list merged but the known failing ones (``make ci``)

The servo phase and trim targets are measured at unit level against models of the
secondary and the detector, and at the top level by top_servo_model, which follows
the loop arithmetic of every slot, and top_servo_phase, which runs with jitter on
both clocks. The specification's own bound for the trim is 1 LSB of the real-valued
loop, tighter than the target's 2 LSB, and top_servo_model checks that.
``make test-servo_hold_noise`` measures the holdover rate at unit level as 0.289 ppm
from the primary's rate before the fault, with 1.389 ns of pair jitter. The same
test gave 7.131 ppm on the design that restored the whole trim.

The requirements give no figure for the holdover rate. ``make top-holdover-rate``
disciplines the secondary for 64 slots, drifts clk_sys by a further 300 ppm until
the slow check fails the output over, and measures the rate of the output
against the crystal over 16 slots of holdover after the offset has decayed. On
this release tree it measured 0.91 ppm at nominal clocks and 46.49 ppm at a
clk_sys offset of +50 ppm, which is 3.51 ppm below the disciplined offset. Both
runs also check the rate within 100 ppm and the output within 4 PRI_INC of the
ticks times the secondary increment, and both passed.

``make top-slew-stall``, also by hand, runs a slew across clk_sys stalls of 300 ns
to 40 us at SLEW_RATE 1048 and 262 with the servo gains at zero, and prints
XC_OFFSET after both timers have ended the slew next to the secondary's slew over
the stall, which the specification expects there. Every stall came within 2 ns of
it (-39.98 ns against -40.02 ns after 40 us at 1048). The run reports a failure,
because the time model of the testbench does not follow a slew that runs on across a
stall and its reload (see the known issues).

``make test-top_holdover_model_slow`` and ``make test-top_holdover_model_fast``
follow the servo into holdover. In the slow run (clk_sys -300 ppm) the slow check fails the output over in slot 44 of the drift,
and the model predicts a restore from 65 slots back to -56,612 LSB (-0.659 ppm)
with a correction of +168.594 ns. In the fast run (clk_sys +3%) the output fails
over in slot 2, both checks are set, the slow check's term wins, and the model
predicts 110,790 LSB (1.290 ppm) and -3.337 ns. The design's trim equals the
prediction in both, and the secondary's phase after the offset decay is within
0.0001 ns of the model in both. We read the restore depth from DET_STATUS and the
detector values of the design, because the detector model can miss a threshold
by one count. The specification handles a clk_ref stall as a reset only for the
secondary, the detector and the cross-check, so the servo keeps its holdover
state and trim across it, and the fast run checks that after a 1.5 us stall.


Corner cases
============

The requirements name these corner cases. Each has a test and a cover point.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Corner case
     - Test
   * - clk_sys 3% fast while interpolation is clamped
     - top_clamp_decay, top_interp_clamp, failover_interp_fast, failover_decay_clamp
   * - A step that wraps the interpolator's distance to its clamp
     - top_interp_wrap
   * - The secondary timer failing during holdover
     - top_ref_stall (clk_ref stopped while the output is on the secondary),
       top_ref_reset (clk_ref reset while the output is on the secondary),
       top_holdover_model_fast (clk_ref stopped in holdover after a frequency failover)
   * - A commit landing in the same cycle as a fault confirmation
     - top_commit_fault_same_cycle, fault_cfg_load
   * - A primary flapping at its threshold
     - top_flapping_primary, fault_flapping
   * - A software step during failback
     - top_step_failback

Every reset is also tested alone, in mid-traffic, and with an APB access in the
first cycle after it ends (top_sys_reset, top_ref_reset, bridges_reset,
regs_resets).


Cover points
============

The covergroups sample these points. Crosses are plain, and coverage is read
from the coverage database by ``make coverage``, not from the testbench. The
builds of ``make COVERAGE=1 test`` carry the coverage instrumentation and every
run writes its own data file, so ``make coverage`` compiles and runs nothing.
CI runs it right after its test step. It merges the data of the tests and fails
when one of them has not run (``COV_PARTIAL=1`` reports a subset instead), when
a run that passed left no data, when a covergroup declared in the bench or a
design file is missing from the merged data, or when a section of the report is
missing. A failing test is not merged, and a known failing one does not fail
the step. A missed bin fails the step unless it is listed in
``dv/top/cov_known_missed.tsv`` with its reason, and a row there whose bin was
hit fails it too, so the table holds exactly the bins that are still open.
The simulator takes no ignore_bins in a cross, so the bins that no stimulus at
the ports can reach are listed in ``dv/top/cov_exclusions.tsv``, each with its
reason from the specification, and the report leaves them out. It fails when
an excluded bin is hit, because the reason is then wrong. For example, a
ref-window access is answered through the crossing to clk_ref and back, so it
never completes OKAY with fewer than two wait states. Points
that are seen neither at the pins nor in the model (the re-phase as a state of
its own, the interpolator clamp during a decay, cross-check saturation and each
kind of ignored pair, a log write meeting a
retire, a clear meeting a new confirmation) are left to the unit testbenches.

* Failover state: on primary, failed over, manual secondary, re-phase, lockout,
  decaying after failback, both distrusted. Every transition between them, and a
  failover request during the decay after a failback.
* Offset decay in cycles with the interpolator clamped, with a positive and a
  negative offset.
* Detector: each check over, calm and in between, fault set and cleared, N-1 of
  M over, each window size from 10 to 16, a load that changes the window, the
  thresholds, N-of-M and the expected count, and excluded slots of each kind.
* Cross-check: offset inside and outside the band, saturated, each kind of
  ignored pair, missing pair.
* Commit: every status code, commit timeout, rollback, LKG update, a load in the
  cycle of a confirmation, a rollback and a pending commit at one slot boundary,
  the end of a grace period and a new load at one tick.
* Grace period (cg_rollback): a sensitive confirmation at the load edge, in the
  first slot and in a later slot of the grace period, in its last cycle, just
  after it, a confirmation that is not sensitive within it, and a rollback load
  that meets a pending commit.
* APB: every PSLVERR case, ref-window timeout, partial PSTRB on a merging
  register, unprivileged access, an interrupted unlock sequence, an access in the
  first cycle after each reset.
* Fault unit: every fault number confirmed, every reaction, several
  confirmations in one cycle, log full, a write and a retire in one cycle, a W1C
  meeting a new confirmation, error_out frozen and toggling.
* Timebase operations: step, slew of each sign, refused negative step, each busy
  case, a step during a decay.
* Resets and lost clocks: each in each failover state.
* Vote: every admission state, and every transition the specification allows
  (off to qualify, qualify to admitted, admitted to qualify and to excluded,
  excluded to qualify, and each of the other three to off). Each way into
  qualify (a load that enables the vote, a network event in admitted and in
  qualify, a re-arm, net_valid falling and rising while excluded). Each network
  event shown by NET_STATUS outside off (net_valid low, clk_net lost, clk_net in
  reset, and fault 28 with the pins good, which is a missing boundary sample),
  and the kind whose network checks excluded the source. A primary and a
  reference blame of each kind, and a blame held through an exclusion, a
  disabling commit and a reset of clk_net, clk_sys and clk_ref. A failover
  request that meets a distrusted secondary, with its fault 13, and the failback
  from a distrusted secondary in holdover and in lockout.
* Optional units present and absent.

The vote's admission state, its ways into qualify and the kind of an exclusion
are taken from the network model at every clk_ref edge, and a state that the
model takes from a read is no transition. Blames and network events are taken
from the NET_STATUS and FAULT_LIVE_LO reads of the tests, so they count what the
design showed, and the blames of detector episodes also from the decisions the
model is sure of. A blame counts as held through an event when a read or the
model showed it before the event, the first read after the event shows it
again, and the output select has not moved in between. A clk_ref reset
restarts the vote, so there the hold is seen at tb_status: a failover request
meets the secondary that was distrusted before the reset, and the output is
still on the primary with both_bad set 64 clk_ref cycles after the release.
top_cov_vote_held drives the blames held through events, top_cov_vote_events
each network event, top_cov_vote_phase a phase episode of either blame, and
top_cov_vote_failback the failback from holdover. top_cov_vote_reset_lost holds a
running clk_net in reset for 40 ticks and expects NET_STATUS to show it in reset
and lost with fault 28 (the reset holds the activity code), and neither flag 40
ticks after the release. The network model shows a clk_net in reset as lost
too. The bin of the failback from lockout is still open, with its reason in
``dv/top/cov_known_missed.tsv``.

Line and branch points that do not count
----------------------------------------

A few line and branch points of rtl/ stay at zero in ``make COVERAGE=1 test
coverage``, and they are counted as misses in its figures. No stimulus reaches
some of them, one needs a run too long for make test, and the simulator cannot
count the rest. The report has an exclusion list for cover bins only, so we
list these points here with the reason. Line numbers are those of the source
file.

.. list-table::
   :header-rows: 1
   :widths: 25 15 60

   * - Unit
     - Lines
     - Reason
   * - wtb_detector
     - 282 to 283
     - The slot deviation is clamped at -(2^24 - 1), but the measured count is an
       unsigned 32-bit difference and the expected count is at most 65,536
       (DET_EXPECT is Q16.16 in 32 bits), so no deviation is below -65,536.
   * - wtb_detector, wtb_det_check
     - 338 to 339, 44 to 45
     - The phase sum at -2^39, and the magnitude of the phase value -2^31 that only
       that sum gives. The sum falls by at most 65,536 counts a slot, so it needs at
       least 32,769 counted slots (34 million clk_ref cycles) with a stopped count
       and DET_EXPECT at its largest value, and 238,609 slots within the commit rule
       of 9,000 counts. ``make detector-phase-low`` runs detector_phase with 32,772
       such slots outside make test and reaches both (5 of 32,775 evaluations at the
       limit, phase value -2^31 and the phase fault set). On this release tree it
       passed with these figures in 138 s of processor time on the plain build. An
       earlier run took 161 s with the coverage instrumentation, and with COVERAGE=1
       its data takes the place of the short run's.
   * - wtb_fo_ctrl
     - 288
     - Default arm of the stale-time state, whose two bits name four states, each
       with an arm of its own.
   * - wtb_ref_access
     - 111 (branch), 141 to 142
     - An access that starts while clk_ref is lost or in reset. The register unit
       answers such an access with PSLVERR itself and raises start only when
       lost_ref and ref_in_reset are both low, which are the same signals in the
       same cycle. Lines 141 to 142 are the default arm of a case over all four
       states.
   * - wtb_regfile
     - 50 (else of the range check)
     - A read past the last entry. The detector history (64), the cross-check table
       (16) and the fault log (16) have a power-of-two depth, so no address is out
       of range. The 84-deep trim history reads at most its fill count back from the
       write pointer, because the servo clips its reach to that count. This leaves
       wtb_regfile at 3 of 4 branches, below the 90% target.
   * - wtb_out_stage, wtb_regs, wtb_servo, wtb_xcheck
     - 139 (branch), 164 to 166, 89, 90, 103, 104, 115, 116, 133 (branches), 74, 75
       (branches)
     - The simulator's coverage puts no counter into an if or case arm that ends
       in a return, so these arms read zero whatever the stimulus. We ran a scratch
       copy of rtl/ with these functions rewritten to one return (not committed)
       with the 17 servo tests, xcheck, regs_lock, regs_refwin, regs_map and
       regs_traffic. Both clamps of the servo's clamp_acc, the age limit of reach_of
       and both saturations of the cross-check offset were reached, and xcheck checks
       the saturated offsets. The first arm of ref_writable was reached once
       (regs_refwin). Neither saturation of the pair error (saturate_err) nor of the
       scaled gain product (scale_gain), and not the default arm of ref_writable,
       was reached in those runs, and no test was added for them. The borrow arm of
       top_negative in wtb_out_stage is the one taken by the clipped negative gaps of
       the top-level tests, whose else arm at the same line did count zero.


Continuous integration
======================

CI runs ``bash .ci/run``, which installs what the build needs and calls ``make
ci``. That runs the steps lint, elab, formal, test, coverage, mutants and
sim-alt in this order, each under ``make -j`` with CI_JOBS jobs (every core by
default). A failing step does not stop the ones after it, and each step ends with
a line giving its wall time and the processor time of its processes.

The test step builds with coverage, so every test is compiled and run once and
the coverage step only merges. Tests with the same top, sources and flags share
one build. The shared builds of the default and the minimal top-level tests
carry most of the simulation time, so their C++ is compiled at -O2 (VOPT_RUN).
Only their set-up code and the file that holds the task states_reach of tb_top
stay at -O0. That task becomes one C++ function of about 200,000 lines, and the
compiler had not finished it at -O2 after 20 minutes. Every other build stays at
-O0 (VOPT), because there the compile takes longer than the runs. The longest tests (LONG_TESTS in ``dv/top/test.mk``) and the
longest proofs start first, so that none of them is left running alone at the
end of its step.

The mutant step comes after the test step and takes the test step's passes as
the runs of the unchanged design, so it builds only the mutated copies. A
mutant run is built at -O0 and without coverage. In the second simulator CI runs
the seven top-level runs with the proofs' assertions bound in and the seven
random-start runs. ``make sim-alt-all`` runs every top-level test there, outside
CI.

The simulation builds go through ccache when it is installed (``.ci/run`` installs
it). A mutant build differs from the design's in the objects of one module, so in
the two-core run below 533 of the 955 compiles of the whole run came from the
cache, and the mutant step took 36 minutes of processor time, against 58 minutes
without the cache in an earlier run on eight loaded cores.

The table gives the step lines of one run of ``bash .ci/run`` with CI_JOBS=2,
confined to cores 0 and 1 with taskset, from a clean clone with an empty HOME.
Every other process of the machine was kept on its other six cores, where the
synthesis, layout and gate-level runs of the release and simulations ran at the
same time, so the figures are upper bounds. The tree was that of this release
before the testbench race fixes and the last five top-level tests. The whole run
took 72.4 minutes of wall time and 139 minutes of processor time, against the
target of under 100 minutes on two cores. The requirements aim at half an hour
for the whole of CI. On the final tree of this release, ``bash .ci/run`` with
CI_JOBS=6, confined to six cores that ran nothing else, took 30.8 minutes of wall
time and 149 minutes of processor time (lint 0.3, elab 0.1, formal 6.1, test
16.3, coverage 0.2, mutants 7.4 and sim-alt 0.4 minutes), with 201 tests passing
and servo_hold_fast known failing. On the tree with the network input, ``bash .ci/run``
on a clean clone with all eight cores of a machine that ran nothing else took 16.4
minutes of wall time and 110 minutes of processor time (lint 0.2, elab 0.0, formal
2.1, test 10.0, coverage 0.1, mutants 3.8 and sim-alt 0.2 minutes), with 260 tests
passing and seven known failing. That tree was not run on two cores. On the tree with the
fixes of design review rows N-1 and N-2, the same run on eight cores that ran nothing else
took 31.8 minutes of wall time and 145 minutes of processor time (lint 0.1, elab 0.1, formal
15.3, test 12.2, coverage 0.1, mutants 3.7 and sim-alt 0.3 minutes), with 289 tests passing,
servo_hold_fast known failing and 16 of 16 proofs. The formal step is now the longest, because
net_resets alone takes about 13 minutes on one core. In that run row m005 survived its old test,
and it was then run alone against timers_pri_reset_load, which kills it. This tree was not run
on two cores either, and its processor time puts a two-core run at 73 minutes at the least.
On the tree with the fixes of design review rows RR-33 to RR-35, ``bash .ci/run`` on a clean
clone with an empty HOME and CI_JOBS=7 took 28.2 minutes of wall time and 144 minutes of
processor time (lint 0.1, elab 0.0, formal 8.4, test 14.3, coverage 0.1, mutants 4.8 and
sim-alt 0.3 minutes), with 302 tests passing, servo_hold_fast known failing, 16 of 16 proofs,
51 mutants killed and one waived. Gate-level runs used the other cores for its first minutes.
It was not run on two cores. On the tree with the fix of design review row RR-36, the same run
with CI_JOBS=7 on eight cores that ran nothing else took 29.4 minutes of wall time and 147
minutes of processor time (lint 0.1, elab 0.0, formal 9.3, test 14.1, coverage 0.1, mutants 5.2
and sim-alt 0.4 minutes), with 316 tests passing, servo_hold_fast and top_sys_gap_step known
failing, 16 of 16 proofs, 51 mutants killed and one waived. It was not run on two cores, and
its processor time puts a two-core run at about 75 minutes at the least.

On the tree with the fixes of design review rows RR-37 to RR-40, the same run on a clean clone
with CI_JOBS=7 on eight cores took 51.7 minutes of wall time and 227 minutes of processor time
(lint 0.1, elab 0.0, formal 20.6, test 23.3, coverage 0.2, mutants 7.0 and sim-alt 0.4
minutes), with 335 tests passing, servo_hold_fast and top_sys_gap_pair known failing, 16 of 16
proofs, 51 mutants killed and one waived. One hand run of the slew stall test shared the
machine for its first ten minutes. The proof net_resets alone took 20.6 minutes, where the
whole formal step took 9.3 before, although none of its files changed except the package,
whose new bundle fields it does not use. So this machine ran slower than the one before, and
the figures of the two runs do not compare. It was not run on two cores. Its processor time
puts a two-core run at about 115 minutes at the least on this machine, against the limit of
120 minutes.

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 40

   * - Step
     - Wall time
     - Processor time
     - Note
   * - lint
     - 0.2 min
     - 0.3 min
     -
   * - elab
     - 0.0 min
     - 0.0 min
     -
   * - formal
     - 5.9 min
     - 8.6 min
     - 14 of 14 proofs pass
   * - test
     - 47.3 min
     - 92.8 min
     - 197 pass, servo_hold_fast and top_ref_window_stall known failing (the latter
       passes since its testbench fix)
   * - coverage
     - 0.1 min
     - 0.1 min
     - Every target met, 397 of 397 cover bins
   * - mutants
     - 18.1 min
     - 35.7 min
     - 43 killed, m026 waived
   * - sim-alt
     - 0.7 min
     - 1.3 min
     - 10 of 10 pass

With coverage, top_commit took 34.7 s of processor time at -O0 and 3.2 s at -O2
(both built on a loaded machine by ``make COVERAGE=1`` with VOPT_RUN set), and
both wrote the same coverage data. top_holdover took 1,365 s at -O0 in an earlier
whole run and 136 s at -O2 in the run of the table. The 15 failover unit tests share
one -O0 build, and their runs took 150 s of processor time with coverage and 137 s
without it (``make COVERAGE=1 test-failover_<name>`` and ``make
test-failover_<name>`` for each, 189 s and 171 s with the build, on a loaded
machine). failover_decay_clamp took 76 s of the 150 s.

Other runs
==========

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Make target
     - What it runs
   * - lint
     - Verilator with -Wall and slang on both builds, every waiver with a reason
   * - elab
     - The synthesis tool reads the whole design and reports no unintended latch, combinational loop, undriven or multiply driven net, on both builds
   * - test
     - All unit and top-level tests, directed and random on fixed seeds
   * - sim-alt
     - In the second simulator, the seven top-level runs with the proofs' concurrent assertions bound in, and seven top-level tests from a random two-state start of the design, in CI
   * - sim-alt-all
     - Every top-level test in the second simulator from X, and the seven random-start runs, outside CI
   * - detector-targets
     - The detector, lost-clock and detection-target tests, printing their TARGET lines and failing on a missed target
   * - detector-stats
     - A longer run of detector_targets (2,000 injections, about 30 minutes of processor time), outside make test
   * - detector-phase-low
     - detector_phase with the phase sum also driven to its lower limit (32,772 slots, about 34 million clk_ref cycles), outside make test
   * - top_commit_random_long
     - top_commit_random with 1,000 commits, outside make test
   * - top-failover-seeds
     - top_failover_onset over the seeds of ONSET_SEEDS (16 by default), with the worst failover latency and discontinuity, outside make test
   * - top-holdover-rate
     - The holdover rate against the crystal after 64 slots disciplined at clk_sys offsets of 0 and +50 ppm, outside make test
   * - top-seeds
     - Any top-level scenario (SEED_TEST, top_random_mix by default) over the seeds of SEEDS, outside make test
   * - fresh-seeds
     - fresh_random over the seeds of FRESH_SEEDS (1 to 8 and 36 by default), outside make test
   * - coverage
     - Merges the coverage data written by the runs of ``make COVERAGE=1 test`` and reports it against 90% of lines and branches and the cover points, in CI
   * - formal
     - Proofs of formal/\*.sby with SymbiYosys, full or to a stated depth, in CI
   * - gate-sim, gate-x
     - The gate-level test of a netlist in both simulators, outside CI (see `Gate-level runs`_)
   * - mutants
     - The deliberate one-line RTL faults of ``dv/mutants/mutants.tsv``, each run against the test that must catch it, in CI after the test step
   * - synth
     - Synthesis and timing of both builds at full size, with the netlist check of the redundant registers, outside CI
   * - pnr
     - Synthesis and layout of the builds of PNR_BUILDS at the slow and fast corners, failing on an unrouted net, a router DRC entry or a negative slack, outside CI
   * - eq-pnr-<build>, eq-synth-<build>
     - Equivalence of the routed or the synthesized netlist of a build with its RTL, outside CI

The runs outside make test have a wall-clock limit of three hours (LONG_TIMEOUT),
because a shared machine can slow them down several times.

Layout and equivalence
======================

Both builds are laid out whole on ASAP7, each as one block, by ``make pnr-<build>``
from pnr/config.mk and the synthesis constraints. The layout is timed at the slow
corner (WC, SS cells at 100 C) and the fast corner (BC, FF cells at 25 C) from the
extracted wires, with propagated clocks. Every port except the clocks has a
minimum and a maximum delay, so the hold side of the ports is checked at BC. The
figures are read back from the final DEF and SPEF by pnr/report.tcl in OpenROAD,
not taken from the flow's own reports, and the run fails when one of them is
missing or when any of these holds:

* a signal net with two or more pins has no wire
* the router's DRC report has an entry
* the setup or hold slack of either corner is negative
* a port lacks an input or output delay, a register has no clock, or the timing
  graph has a loop
* a driver with loads has no parasitics.

The setup slack is measured with the 10% setup uncertainty of the constraints
still applied, so it is what remains beyond that margin. The flow's last step
merges the cell layouts into the block's GDS with KLayout. The router's own DRC is
the only rule check: the flow has no sign-off DRC or LVS deck for ASAP7, and
neither was run.

``make eq-pnr-<build>`` proves the routed netlist equal to the RTL of its build
(the parameters of the build, ``rtl/wtb.f``). The check starts both designs
with all three reset pins low for eight ticks, so it covers every run that begins
with a reset of all three domains and nothing before it. From there it runs with the
registers free (not paired one to one) in the one-way mode, so a register that
synthesis or layout merged, copied or dropped is still covered. Without the
reset, every power-up state of the netlist had to behave as some power-up state
of the RTL, and the check of the default build ended without an answer at its
one-hour limit on an earlier tree. Where the RTL
leaves a value unknown (the reference names an x constant, a memory read and an
index that can hold x), the check takes it as a free value, and the netlist has
to match whatever it holds. Every clock of the constraints is listed and the
pulse rule is off, so glitches on clocks and resets and the clock crossings are not checked
by it. The crossings rest on the two-stage synchronizers, the crossing
constraints and the crossing tests.

Formal proofs
=============

``make formal`` runs every formal/\*.sby file and passes only when every task
of each file ends in PASS. Each harness instantiates the unit with free inputs,
holds it in reset until the first clock edge and states its properties as
immediate assertions, one expression each. A full proof holds in every reachable
state, either by ABC's pdr or by k-induction in smtbmc (a base case and an
induction step of k cycles, both with Yices). A bounded proof holds for the
stated number of cycles from reset.

A proof whose assumptions could never be met would pass without checking
anything. The files of commit_timeout, event_bridge, fault_unit and lockstep
therefore have a cover task as well, which fails unless every cover statement of
the harness is reached. These reach the timeout bound with COMMIT_TIMEOUT at 6,
three events across the crossing, a stored log entry read back at position
2, an overflow of the log and all five reactions at once in the fault unit, and
both comparators comparing with the failover unit in holdover, with two log
entries and irq in the fault unit, and again after a reset in mid-run.

The units have no width parameters of their own except the commit timeout and
the complement register, because their widths come from the package. The other
proofs therefore run at the design's widths. The complement register is proved
at 12 bits with used and unused bits, since its logic is the same for every bit. We chose the engine per unit: a full proof where one finishes
within a few minutes, bounded model checking where none does.

.. list-table::
   :header-rows: 1
   :widths: 13 15 17 55

   * - Proof
     - Unit
     - Engine, result
     - Properties
   * - fo_ctrl
     - Failover controller
     - pdr, full
     - The select is one-hot in every cycle from the first edge of reset on.
       Holdover and lockout run on the secondary. A clk_sys fault with
       failover held on the primary moves the select within 11 cycles, and an
       observed tick whose bundle carries the failover request (with clk_ref
       up) moves it within 10 cycles. These are the specification's figures
       for tb_status.on_secondary, so they bound the controller's share. A
       switch takes up its gap only after the secondary has been valid since
       reset, the output is stale while the select waits on the secondary for
       that, and a switch from a primary not yet valid since reset clears the
       offset. No path moves the select onto a distrusted secondary (a
       failover request, a clk_sys fault with failover, a manual switch or a
       commit that selects it), and no re-phase reloads the primary while the
       secondary is distrusted, neither by the controller's own decision nor
       by the restart it sends to the cross-check. The switch bounds count only
       while the secondary is trusted. The harness forms the distrust from the
       specification in wtb_prop_distrust: the live level, or during a clk_ref
       outage and for 2^(W-10) + 2 observed slot ticks with a valid bundle
       after it (W the slow window, 16 when out of range) the level of the
       cycle in which the outage is first seen. An outage that begins inside
       the hold of the last one adds that level to the one held, and the hold
       restarts. On copies of the RTL, a re-phase without its distrust gate, a
       switch from the primary without it and a held distrust tied low each
       made the proof fail. So did the controller that took the live level
       alone at an outage inside the hold: pdr found a run of five cycles in
       which the secondary is distrusted as a clk_ref outage begins, the live
       level falls during the hold, software asks for the secondary, a second
       outage begins, and the select moves onto the secondary in the next
       cycle. The held failover requests and the held blame are not part of
       the proof (see failover_nested_distrust and failover_nested_request).
   * - vote
     - Vote, with its admission unit
     - pdr, full
     - Every input is free, the network values, evaluations, loads, reloads
       and admission state included. For each of the four kinds (fast, slow,
       phase, band) an episode lasts while its level is high. Its own fault
       (3 to 6) and its bit of NET_STATUS[15:12] are never high together and
       show only while the episode lasts, where a band episode may also show
       its blame in the cycle of its fall. Once shown, a primary blame never
       changes and never returns to pending while the level stays high. A
       reference blame stays, or moves to the primary only in a cycle with the
       move evidence (an evaluation in admitted with a confirmed PN check
       larger than its NR while the NR check of its kind is clear), and in
       such a cycle every reference blame moves. Every episode has shown one
       of the two by the cycle of its fall, and both only after a move. A detector
       episode shows its blame in the cycle its level rises, and a band
       episode by the cycle after the first evaluation that follows its rise.
       Fault 26 is the OR of the reference blames, sec_distrusted equals it,
       and pri_blamed is the OR of faults 3 to 6. The bound of one slot and
       16 cycles then rests on an evaluation in every slot, which this proof
       does not show. An episode cut by a clk_ref reset is not judged, because
       the reset clears the vote and the fault unit alike. The RTL before the
       band decision of design review row N-2 fails it in three cycles, with a
       band episode that falls while pending. On copies of the RTL, a fall that
       does not decide, a decision at the fall that is not shown, a detector
       blame taken afresh in every cycle and a band episode decided only at its
       fall each made the proof fail.
   * - net_resets
     - Network sample bridge with the reset synchronizers of clk_net and clk_ref
     - pdr, full
     - clk_net and clk_ref and their reset pins are free as in event_resets_free
       (either clock may stop for any time, with any number of resets of
       either domain), and the harness keeps the clk_ref tick count that the
       bridge follows. Every presented sample is the capture that clk_ref
       read at its take, made while clk_ref was out of reset and with no
       clk_ref reset since, and not made before a clk_net reset that clk_ref
       has seen (3 clk_ref edges into the reset pin). It is presented once,
       with the tick, time and net_valid of that capture, 1 to 7 ticks old at
       its take, and with a tick that differs from the last one presented
       since the clk_ref reset. The network time carries one free bit of the
       seconds and one of the nanoseconds. On copies of the RTL, a take without
       the age check, one without the hold-off of a clk_net reset, one without
       the refill after a clk_ref reset and one without the check against the
       last tick presented each made the proof fail.
   * - commit_ctrl
     - Commit controller (16-bit timeout)
     - pdr, full
     - A load of the shadow set into the active set needs a pending commit and
       comes at a tick announcing cfg_load or at the commit timeout. A load of
       the LKG set into the active set comes at a tick announcing lkg_load. The
       LKG set is written only at a tick announcing lkg_update. A commit
       becomes pending only in the cycle after a request.
   * - commit_timeout
     - Commit controller (4-bit timeout)
     - pdr, full
     - A pending commit is loaded from the shadow set within COMMIT_TIMEOUT
       cycles of clk_ref being in reset or declared lost, counted from the
       last observed tick, with one cycle added for each rollback load (the
       rollback wins). The environment keeps ticks at least 6 cycles apart and
       away from a clk_ref reset, declares clk_ref lost only after 10 cycles
       without a tick and ends the declaration after the next tick, never
       announces cfg_load and lkg_load at one tick, and holds COMMIT_TIMEOUT.
       It first failed where a timeout met the tick load of its own commit, which
       then left the next commit without a timeout. The commit controller was fixed
       (no timeout in the cycle of the commit's own load) and the proof passes.
   * - cfg_sets
     - Configuration sets, default build
     - k-induction k = 2, full (sets), smtbmc, depth 6 (integrity)
     - From the reset set on, the active set holds or takes the whole shadow or
       LKG set, and the LKG set holds or takes the whole active set. The harness
       follows one bit at a free index that holds for the whole run, so the
       proof covers every bit without a second copy of the sets. No integrity
       fault is raised without a flipped bit.
   * - cpl_reg
     - Complement register (12 bits, a mix of used and unused bits)
     - pdr, full
     - The value holds or takes the input whole, with the unused bits at their
       reset value, and mismatch stays low. The registers behind fault 10 are
       such pairs. How cfg_sets merges their mismatches into integrity_error is
       proved only to depth 6.
   * - fault_core
     - Fault core and its inverted-state copy
     - pdr, full
     - A confirmation is the rising edge of the enabled input. Status rises
       only with a confirmation and falls only by a W1C of a low input. Every
       cycle with a confirmation writes one log entry with that vector and the
       next sequence number, or counts one overflow. The log counters follow
       the writes and retires, safe_state holds until reset, and the copy
       gives the same outputs and decoded state.
   * - fault_react
     - Fault core
     - k-induction (k = 4), full
     - A confirmed fault has its status bit set in the same cycle. irq, nmi
       and reset_req equal the OR of the status bits with that reaction, and
       such a status bit sets safe_state, with no delay. The failover request
       follows the enabled live inputs one edge later.
   * - out_stage
     - Output stage
     - k-induction (k = 8), full
     - While tb_valid stays high, tb_time never decreases, for any source
       values, select, switch and offset inputs. A held output raises the
       monotonic fault.
   * - event_bridge
     - Sys-side event crossing
     - pdr, full
     - On two free-running clocks, until the first reset after power-up, at
       most one event is in flight (sends in clk_sys less pulses in clk_ref is
       0 or 1), and clk_sys sends an event only when one is waiting, so merged
       events are sent once.
   * - fault_unit
     - Whole fault unit, without lockstep, and its reactions also with lockstep
     - pdr, full (levels, confirmations and log counters), k-induction k = 4,
       full (reactions, both builds of the unit), smtbmc, depth 14 (log entry
       read back)
     - The fault levels are the pins, with the clk_sys faults from the crossing
       as pulses, fault 10 as the OR of both domains and fault_in two edges
       late through its synchronizer. A confirmation is the rising edge of the
       enabled level, and its status bit is set in the same cycle. irq, nmi and
       reset_req equal the OR of the status bits with that reaction, and such a
       status bit sets safe_state, with no delay. safe_state then holds until
       reset. The failover request follows
       the enabled levels one edge later. The log counters through the ref
       window follow one entry per cycle with a confirmation, or one overflow
       when full. An entry picked freely among the stored ones reads back
       through LOG_INDEX with its vector, the nanosecond part of sec_time in the
       confirming cycle and its sequence number, until it is retired.
   * - lockstep
     - Failover unit and fault unit, each with its lockstep copy and comparator
     - k-induction k = 5, full (both units)
     - The main unit and its copy run from reset on the same free inputs, with
       any number of later resets. The mismatch flag of either comparator
       stays low in every cycle, in reset too. The copy lags by two cycles and
       the flag by one more, so the induction closes at k = 5 and fails at
       k = 4. The harnesses instantiate wtb_failover and wtb_fault with
       EN_LOCKSTEP set, so the wiring of the copies into their units is part
       of the proof. On a copy of the RTL, one delayed input of each copy
       taken from the wrong field made both tasks fail.
   * - event_resets
     - Sys-side event crossing with both reset synchronizers
     - pdr, full
     - Both clocks and both reset pins are free inputs on the proof's own step
       clock. The pins start low, and a pin rises only after 3 rising edges of
       clk_ref while it was low. clk_sys has at least one rising edge between
       two of clk_ref. Over any number of resets of either domain, every pulse
       that clk_ref takes out of reset is paid for by an event, a rising edge
       of the level that clk_sys sampled out of reset. The credit of
       undelivered events is held at three, and a clk_ref reset cuts it to one,
       which stays only while clk_sys has an event waiting or in flight. So no
       event is invented, and none is delivered twice between two clk_ref
       resets. The harness has no cover task, because a cover run to the
       interesting scenes takes too long for CI. The shortest run to a pulse
       that only the credit kept over a clk_ref reset in mid-run pays for
       takes 67 steps (power-up, an event, the reset and the event sent
       again). ABC bmc3 found it on a copy of the harness with that scene as
       the assertion, and a bounded run of the harness itself to depth 70
       passed in 7.7 minutes.
   * - event_resets_free
     - The same, with both clocks free
     - pdr, full
     - Either clock may stop for any time, so clk_sys can stall around either
       reset and then act on an acknowledge that is several clk_ref cycles
       old. The two pulses that pdr found here before the crossing was changed
       are described in the design review (RR-12).
   * - refwin_resets
     - Ref-window crossing, both halves, with both reset synchronizers and the
       clk_ref reset level as clk_sys sees it
     - pdr, full (the free task without the field and data checks)
     - Clocks and reset pins are free as in event_resets, with any number of
       resets of either domain. The steady task gives clk_sys a rising edge
       between any two of clk_ref, and the free task lets either clock stop for
       any time. An access starts only while the unit is idle and holds its
       fields until it ends, and REF_TIMEOUT is a free constant of 3 bits.
       clk_ref serves a request at most once, with the fields it was sent
       with, and never once a clk_ref reset has begun after it was sent. An
       access ends once, OKAY only with the answer clk_ref gave to its own
       request, and with read data zero on an error. It ends after at most
       REF_TIMEOUT wait states (one when REF_TIMEOUT is 0). A clk_sys reset
       counts as sending the zero fields it leaves in the request registers.
       Offsets and data are reduced as the known issues list. The free task
       leaves out the two checks of fields and data (DATA_CHECKS at 0),
       because pdr had not decided them after 22 minutes there. The steady
       task proves all of them. The cases that pdr found before the crossing
       was changed are described in the design review (RR-28).

The whole run, ``make -j3 formal``, took 9.7 minutes on three cores of a
shared machine that other jobs kept at a load of about 40 on its 8 cores, and
9.3 minutes of processor time. sby runs the tasks of one file in parallel, and
event_resets alone took most of the run. The times of each file in that run
are below. For event_resets and event_resets_free the times in parentheses are
from a later run of the three crossing proofs alone on the changed crossing
(``make -j3`` on build/results/event_resets_free.proof, event_resets.proof and
event_bridge.proof), on the same machine at a load of about 20.

===================  =========
Proof                Time (s)
===================  =========
cfg_sets             273
commit_ctrl          3
commit_timeout       7
cpl_reg              2
event_bridge         84
event_resets         490 (148)
event_resets_free    6, failed (88)
fault_core           185
fault_react          8
fault_unit           146
fo_ctrl              5
lockstep             43
out_stage            7
===================  =========

refwin_resets and the shared clock rules of wtb_prop_clocks came after that
run. ``make build/results/refwin_resets.proof`` took 202 s for the steady task
and 61 s for the free task, which ran in parallel on the same machine. With
them, event_resets took 189 s and event_resets_free 78 s.

The proofs of the distrusted secondary and of the network input came later, on
a machine at a load of about 20. ``make build/results/<proof>.proof`` took 6 s
for fo_ctrl and 9 s for vote. With outages inside the hold of the last one,
which an earlier harness left out, fo_ctrl took 4 s on a machine at a load of
about 7.
net_resets took 785 s of wall time and 781 s of processor time, so it
starts first among the long proofs. pdr proves its data check last, and with
the full 78 bits of network time it had not decided it after 30 minutes.

In a bounded proof the first cycles are spent leaving reset. For example, the
output stage first shows two valid cycles in a row at step 12, so its former
depth of 16 checked only four of them. Two tasks stay bounded. The read-back of a log entry
in fault_unit did not finish in pdr within 25 minutes on a loaded machine, and
k-induction cannot close it, because an entry stays in the log for any number
of cycles. At depth 14 the log holds up to about ten entries and has not yet
wrapped. The counts and sequence numbers of every entry are proved in full. The
integrity check of cfg_sets needs an induction of k = 4, because a flipped bit
reaches integrity_error two edges later, and at that depth k-induction did not
finish in 20 minutes and pdr not in 40 minutes.

Two proofs and part of a third first ran bounded and are full now. The cfg_sets
harness kept a second copy of both sets, and the induction then did not finish
in 400 s. The event crossing counted events in 6-bit counts from the start,
which wrapped, so its rule did not hold beyond 64 events and no full proof
could exist. The commit timeout needed only pdr.

Properties whose configuration input may change are checked only across an
edge at which it held, because the specification leaves open whether a
reaction uses the set before or after a load in the same cycle.

Each property of fo_ctrl, commit_ctrl, commit_timeout, cfg_sets,
fault_react, out_stage, lockstep, event_bridge and event_resets is also written
as a concurrent assertion in dv/formal/wtb_formal_sva.sv, which binds into
every instance of the units (the lockstep copies and every fault event crossing
included). The tests top_formal_sva_sys_fault (the sys_fault_failover
scenario), top_formal_sva_detector (the discontinuity scenario) and
top_formal_sva_rollback (the rollback_edges scenario) run them in both
simulators. Planted false assertions on a copy of the file showed that
these runs reach a commit load, irq, the failover request of the fault unit and
both switch paths. Each of the three reaches an LKG update, and
top_formal_sva_rollback alone reaches a rollback load and a commit timeout. The
crossing's assertions count events and pulses as the proof harness does, with
the credit cut to one at a clk_ref reset, and its rules of the first run hold
until either domain is reset after power-up. The levels and log counters of
fault_core and fault_unit run in the designers' fault checker, and the
read-back of a log entry has no concurrent assertion.

The rules of vote and net_resets are written as concurrent assertions in
dv/formal/wtb_net_sva.sv, and those of the distrusted secondary in the failover
controller's checker of dv/formal/wtb_formal_sva.sv. They share the distrust
model (formal/wtb_prop_distrust.sv) and the episode tracking
(formal/wtb_prop_episodes.sv) with the harnesses. a_fault_switch and
a_tick_switch count, as the proof does, only while the secondary is trusted.
Before that, top_formal_sva_net raised a_tick_switch wherever a bundle's
request met a distrusted secondary. The network checker follows
every capture of clk_net and the copy that clk_ref reads at each of its edges,
with epochs of clk_ref that advance in every cycle of a clk_ref reset and from
the third clk_ref edge of a clk_net reset pin on. Four network scenarios run
them in both simulators: top_formal_sva_net (net_failover),
top_formal_sva_net_ref_reset (net_v3_ref_reset_stall), top_formal_sva_net_clock
(net_v6_net_clock) and top_formal_sva_net_reset (net_reset_stop). Planted false
assertions on a copy of the files showed what they reach. top_formal_sva_net
reaches a distrusted secondary while the output is on the primary, a bundle's
failover request that meets it, a re-phase, a switch on a bundle's request, and
primary and reference blames of fast and slow episodes and their falls.
top_formal_sva_net_ref_reset reaches a reference blame of a band episode decided
at its rise and samples after a clk_ref reset in mid-run,
top_formal_sva_net_clock a band episode decided after an evaluation, and
top_formal_sva_net_reset samples after a clk_net reset in mid-run. A clk_sys
fault switch on the primary with a trusted secondary is not reached in the
network runs, and top_formal_sva_sys_fault reaches it. No phase episode, no
band episode blamed on the primary and no band episode decided at its fall
occurs in these runs. The last
two occur in top_net_v1_band_ref, which is known failing for its own checks,
and a run of that scenario with the assertions bound in raised none of them.

Invariants of the requirements
------------------------------

The requirements name four invariants. The table gives for each the proofs
that show it, the concurrent assertions that check it in simulation and what
only simulation checks. Every proof runs at the design's widths (96-bit time,
64 faults, a 16-entry log) except commit_timeout (4-bit timeout) and cpl_reg
(12 bits). A full proof holds for any number of cycles from reset.

.. list-table::
   :header-rows: 1
   :widths: 16 32 22 30

   * - Invariant
     - Proved
     - Concurrent assertions
     - Checked only in simulation
   * - The output never decreases and stays within its bound of the trusted
       source
     - out_stage, full (k = 8): while tb_valid stays high, tb_time never
       decreases for any source values, select, switch and offset inputs, and a
       held output raises the monotonic fault. Nothing about the distance to
       the source is proved, at the unit boundary or above it.
     - a_out_never_back and a_hold_reported (dv/formal), a_monotonic (failover
       checker, every cycle outside reset)
     - That tb_time is the trusted source plus the output offset, exact to the
       LSB on the primary (output time scoreboard), that the offset magnitude
       never grows in a quiet cycle and decays by at most the slew step
       (a_decay_bound in the failover checker), and the 40 ns discontinuity at
       a switch (top-level checker).
   * - Exactly one source drives the output
     - fo_ctrl, full (pdr): the select is one-hot in every cycle from the first
       edge of reset on, and holdover and lockout run on the secondary.
       lockstep, full (k = 5): the controller's copy never disagrees, so the
       lockstep fault is not raised by a healthy controller.
     - a_one_hot and a_states_on_secondary (dv/formal), a_one_hot (failover
       checker), a_lockstep_quiet (dv/formal)
     - That the output stage passes the selected source (output time
       scoreboard), and the 32-cycle bound from a confirmation to
       tb_status.on_secondary. The proof bounds only the controller's share
       (11 and 10 cycles to the select).
   * - The active set changes only whole and only at a commit or rollback
     - cfg_sets, full (k = 2, default build): the active set holds or takes the
       whole shadow or LKG set, the LKG set holds or takes the whole active set.
       commit_ctrl, full (pdr): the active set takes the shadow set only for a
       pending commit at its tick or at the commit timeout, and the LKG set
       only at a rollback tick. The LKG set is written only at an announced
       update.
       commit_timeout, full (pdr, 4-bit timeout). cfg_sets integrity, depth 6.
     - a_active_whole, a_lkg_whole, a_integrity, a_commit_load,
       a_rollback_load, a_lkg_update, a_pending_rise and a_timeout_load
       (dv/formal)
     - The connection of the commit controller to the sets inside the register
       unit, the clk_ref copy of the active set and its load at the slot
       boundary, the sets of the minimal build, and integrity beyond six
       cycles.
   * - Every confirmed fault is logged once and reacted to within its bound
     - fault_core and fault_unit, full (pdr): a confirmation is the rising edge
       of the enabled level, fault_in arrives two edges late, and every cycle
       with a confirmation writes one log entry or counts one overflow.
       fault_react and fault_unit reactions, full (k = 4): status, irq, nmi,
       reset_req and safe_state follow in the confirming cycle. fault_unit log
       read-back, depth 14. event_bridge, full (pdr), until the first reset:
       one event in flight, merged events sent once. event_resets, full (pdr),
       with clk_sys never slower than clk_ref, and event_resets_free, full
       (pdr), with both clocks free: no clk_sys fault pulse is
       invented or repeated over any number of resets of either domain.
       lockstep, full
       (k = 5): the fault core's copy never disagrees, so it never sets
       safe_state on its own.
     - a_confirm_status, a_react_levels and a_react_failover (dv/formal),
       the log counters in the fault checker, a_pulse_paid, a_one_in_flight,
       a_send_owed and a_lockstep_quiet (dv/formal)
     - The latency of the crossing (4 clk_ref cycles), the read-back of entries
       once the log has wrapped, the reaction to a fault_in pin within 5
       clk_ref edges at the top level.

Gate-level runs
===============

dv/gate/tb_gate.v is a plain Verilog test of the netlist. Both clocks run at
their nominal periods and both resets are held for five clk_ref cycles. The
test reads ID, waits for tb_valid, unlocks, enables fault 32 (fault_in[0]) with
the reset_req reaction and commits. It polls STATUS until the commit is applied
and reads the active FAULT_CFG word back. Throughout the run, while tb_valid is
high, tb_time must never decrease, and on the primary with no status bit set it
must advance by exactly PRI_INC per clk_sys cycle. The outputs of a domain must
be at their reset values after every edge of its clock from the first one at
which its reset pin is low up to the first one after the pin rises. APB outputs
are sampled at the falling edge of clk_sys, so that no sample races the
flip-flops of the netlist.

The test has two scenarios. The basic one (no plusarg) checks the rate over at
least 2,000 cycles and then raises fault_in[0]. reset_req must be low after the
second clk_ref edge and high after the third, where the first edge is the one
that samples the pin. The status bit is read back through the ref window, and
reset_req must stay high.

The resets scenario (``+resets``) starts the same way and raises fault_in[0] as
above, then resets each domain alone while reads run back to back:

* clk_ref is reset for eight cycles while REF_SCRATCH, SYS_IRQ_EN and ID are
  read in turn. A ref-window read must end OKAY with the value written before,
  or with PSLVERR and zero, never by the timeout, and without a wait state once
  rst_ref_n has been low for eight clk_sys cycles. At least one must end with
  PSLVERR. The clk_sys reads must be unaffected. The ref-window read whose setup
  phase falls in the first clk_sys cycle after the clk_ref reset ends may end
  with PSLVERR, and is repeated until it ends OKAY. Every read must return zero,
  the reset value. FAULT_STATUS_HI must then read zero, irq, nmi, reset_req and
  safe_state must be low and the output must still be on the primary.
* clk_sys is reset for eight clk_ref cycles while SYS_IRQ_EN, REF_SCRATCH and ID
  are read in turn. The read that meets the reset must be held with PREADY low
  and complete with wait states after it, returning the reset value of
  SYS_IRQ_EN. REF_SCRATCH must keep its value, and fault 2 must have raised irq
  by the end of the reset.
* clk_sys is reset again with the bus idle, and a read of SYS_IRQ_EN whose setup
  phase falls in the first cycle after the reset must complete without a wait
  state and return the reset value. FAULT_STATUS_LO must show fault 2, tb_valid
  must rise again and the rate is checked over another 2,000 cycles.

Each run ends with every control output known.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Make target
     - What it runs
   * - gate-sim
     - Both scenarios in Icarus Verilog 13 with the ASAP7 cell models, on the
       synthesized and on the routed netlist of every build of GATE_BUILDS
       (both shipped builds by default), with +build naming the build, whose
       BUILD register the test checks. Icarus notes that it does not support the ifnone paths in
       the timing blocks of three sequential cells, which a run without specify
       delays does not use.
   * - gate-x
     - Both scenarios in the second simulator from unknown values, with the
       cells' timing paths off, on the same two netlists.

On the final tree of the release all 16 runs pass: both scenarios on the
synthesized and the routed netlist of both builds, in both simulators. Every run
of the default build gave the same figures as the test on the RTL in Verilator. In the basic scenario tb_valid rose 169 clk_sys cycles after
reset, the commit applied at the 107th poll of STATUS and the rate was checked
over 9,184 cycles. In the resets scenario 9 reads met the clk_ref reset and 7 of
them ended with PSLVERR, the first ref-window read after it ended OKAY after 31
wait states, and the read held over the clk_sys reset took 59 wait states. The
runs made on the final tree are listed under Gate-level simulation in Known
issues. In Icarus Verilog a run on the synthesized default build took about 25
minutes on a loaded machine (30 minutes for the routed one of the final tree),
and in the second simulator under a minute.

The runs take $(BUILD_DIR)/synth/<build>/netlist.v and the routed
6_final.v of ``make pnr-<build>``, and make a missing netlist first. A routed
netlist older than the synthesized one stops the run, because it would belong
to an earlier synthesis. Neither target is in CI. A run from X of the netlist
with rst_sys_n never asserted showed the test reporting the unknown outputs. Two
deliberate faults in copies of the RTL, run through the resets scenario in
Verilator, were caught: REF_SCRATCH left out of the clk_ref reset, and
ref-window accesses in the clk_ref reset sent to clk_ref instead of ending at
once.

Network input and vote
======================

The network input and the vote are tested at three levels. The unit tests
drive each new unit at its interfaces and compare it with a model in the
testbench, written from the specification. A statistics bench measures the
blame targets on the clk_ref units alone, fed by modelled clocks, because a
300 ppm step needs thousands of slots. The top-level tests drive the ports of
wtb_top with a PTP clock model and judge the results with the reference model.

Unit tests
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Tests
     - What they check
   * - net_bridge_* (11 runs)
     - One sample per snapshot tick with the right tick number and network time
       at clk_net 100, 125 and 250 MHz against clk_ref +-3% with jitter, clk_net
       stop and restart (lost within 4 clk_ref cycles), clk_net and clk_ref
       resets alone in mid-traffic, net_valid changes, random start state.
   * - bridges_kept
     - The vote levels kept in clk_sys from bundles with vote_valid, held over
       clk_ref resets and stalls, cleared by a clk_sys reset.
   * - net_check_directed, _confirm, _hysteresis, _restart, _tolerance,
       _selftest, _random
     - NR and PN of every slot against an integer model (second carries,
       saturation, every exclusion cause, increments and latency changed at a
       load), fast, slow and phase confirmations at 0.5% and 300 ppm of either
       sign, N-of-M and hysteresis, restart, sources at +-100 ppm with jitter
       (V-9), self-test injections of every kind, random runs with clk_ref
       resets.
   * - vote_det_blame, _band, _blame_held, _admission, _net_events,
       _exclusion, _load_cycle, _reload, _counts, _excursion, _blame_move,
       _random, _random_2
     - Every blame and admission rule against a cycle model: the rise of a
       detector episode, a band episode decided at its rise, at the next
       evaluation or at its fall, blame
       held through exclusion, disable, network resets and loads, each network
       event, exclusion and re-arm, the set before a load at the load slot,
       reload after a clk_ref reset or stall, counts and their saturation, band
       excursions dropped during distrust.
   * - failover_distrust_request, _manual, _failback, _both, _refreset,
       lockstep_distrust
     - The failover controller with a distrusted secondary: no switch and
       tb_valid low with fault 13, manual switch and commit held, immediate
       failback with the offset slew, no re-phase from the secondary, both
       blames held over a clk_ref reset, and the lockstep copy in step.
   * - failover_nested_distrust, failover_nested_request
     - A second clk_ref outage (stall or reset) one slot tick into the hold of
       the first, with W at 10. A distrust held from the first outage keeps a
       manual switch and a bundle request on the primary until the third
       valid slot tick after the second outage. A held request other than the
       band fault delays the re-phase on the secondary to the fifth such slot
       tick, and on the primary a held request and a held distrust keep
       both_bad high for the whole hold and end together without a switch.
   * - servo_distrust_hold, timers_sec_follow, selftest_net, regs_net,
       regs_net_minimal
     - The servo hold, the secondary following the output time without
       dropping valid, self-test rounds with network answers, the NET words,
       their commit rule, the window registers and BUILD in both builds.

Top-level tests
---------------

The top-level tests of the network input are registered in
``dv/top/net_tests.mk`` and ``dv/top/commit_net.mk``. Most of them commit a
slow window of 2^12 or 2^13 ticks at the start, so that qualify and a slow
confirmation take a few slots instead of 64. That keeps each run under about a
minute, and it means the detection times they print are not the targets. The
targets are measured by the statistics bench. The band tests keep the
requirement's windows, because the band rule compares the fast value with the
slow value scaled to the fast window, and they wait 64 slots for admission.

The model does not contain the cross-check. In the band tests the testbench
reads XC_STATUS at position 10 of every pair's 16 ticks and hands the band level
with the pair's tick to the network model, which then decides each band episode
by the rule of the specification from its own NR and PN values. Where a value
lies within the model's tolerance of its threshold, the model keeps both
outcomes, and the design must show one of them. The tolerance is two clk_net
periods plus 4 ns, and these tests run clk_net at 250 MHz to keep it below the
14 ns floor.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Case
   * - top_net_blame_fast, top_net_blame_slow
     - clk_sys, clk_ref and the network time at 0.5% and 300 ppm of either
       sign, each blamed on its source (faults 3 to 5, 26 or 27), the select
       never moving to a distrusted secondary, failover on a primary blame
   * - top_net_v1_band_ref to top_net_v9_phase
     - The cases of design review rows V-1 to V-9
   * - top_net_step_valid, top_net_valid_flap
     - A PTP step with net_valid high (network blamed) and low (fault 28 only,
       qualify again), net_valid flapping
   * - top_net_commit_vote
     - Enabling and disabling the vote at the slot of a confirmation and in
       the middle of an episode
   * - top_net_sec_holdover
     - The secondary failing in holdover with the network admitted and not
   * - top_net_flapping_primary, top_net_step_failback
     - A primary flapping at its threshold with the network admitted, and a
       software step during failback after a reference blame
   * - top_net_reset_stop
     - clk_net reset alone in mid-traffic with an access in the first cycle
       after it, clk_net stop and restart
   * - top_net_failover
     - Failover on a primary blame within 32 clk_sys cycles, a request that
       meets a distrusted secondary, a manual switch held until trust returns
   * - top_net_minimal
     - The minimal build: NET registers read zero, faults 26 to 28 never rise
   * - top_net_phase_fault
     - Design review row N-2: a phase fault of the primary without a rate change while
       admitted, made by forcing one clear bit (from bit 9 up) of the primary's low
       nanosecond register for part of one clk_sys cycle, against a band of 100 ns. Fault 6
       and not fault 26, at the tick the model decides, failover within 32 clk_sys cycles
       of the confirmation, and one log entry for the episode
   * - top_net_episode_sys_after_ref, _reset, _slow
     - RR-35: clk_ref 0.6% fast for 6 slots blamed on the reference, then clk_sys 0.6% slow
       from 512 ticks after clk_ref recovers, on short windows, on the reset windows and
       on the slow check. The blame moves at the evaluation the model predicts, the
       primary fault is logged once, and the output fails over within 164 us of the onset
       and 32 clk_sys cycles of the confirmation without a step
   * - top_net_episode_ref_tail
     - The tail of a clk_ref fault of 6 slots with healthy clk_sys and network: the episode
       stays open with the blame on the reference, no primary fault and no switch
   * - top_net_band_short
     - Band excursions shorter than a slot while admitted, clk_sys and then clk_ref 2% fast
       and 2% slow for 200 ticks each against a band of 25 ns: the episode decided at its
       fall, the fault at the tick the model decides and exactly one entry of fault 6 or 26
       in the log
   * - top_net_band_first_ref, top_net_band_first_sys
     - clk_ref or clk_sys at 0.5% and 300 ppm of each sign, with the servo off and then on,
       with the requirement's windows and a band of 25 ns (50 ns with the servo on), so that
       the band fires before the detector. Each case starts from a calm cross-check. The first band episode
       blames the source the model decides (the reference with fault 26 and no switch, or
       the primary with fault 6 and failover within 32 clk_sys cycles), at the tick the
       model allows, within one slot and 16 cycles of the pair that raised the band. The
       band level is read once per pair, at position 10. A clk_sys episode decided at its
       rise fails over and is cleared by the re-phase at the next tick, before that read,
       so when fault 6 or 26 has risen and no read saw the band, the test hands the model an
       episode raised by the pair before the fault and cleared by the next one
   * - top_net_random
     - Random commits with the NET fields, clk_net resets, net_valid flaps and
       guarded PTP steps, checked against the model
   * - top_commit_random_net
     - 200 random valid commits with the NET fields, enabling and disabling
       the vote, with every fault source counted

Targets of the vote
-------------------

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Target
     - Make target
     - Measured
   * - Blame of a 0.5% deviation of each source within two 4,096-tick windows
       (164 us), at least 99% right
     - ``make vote-stats`` (outside CI), ``make vote-stats-targets`` (CI size)
     - clk_sys 334 of 334, clk_ref 334 of 334, network 333 of 333, worst 83.90 us (``make vote-stats``)
   * - Blame of a 300 ppm deviation of each source within two 65,536-tick
       windows (2.62 ms), at least 99% right
     - ``make vote-stats``
     - clk_sys 331 of 333 (99.40%), clk_ref 332 of 333 (99.70%), network 333 of 333, worst 1,174.64 us (``make vote-stats``)
   * - At most one false reference blame, network blame or exclusion per
       10,000 windows, all sources in tolerance with jitter
     - ``make vote-stats``
     - 0 reference blames and 0 network blames in 100,087 windows (``make vote-stats``)
   * - Blame of a band-first episode of clk_sys or clk_ref, 0.5% within
       164 us and 300 ppm within 2.62 ms, at least 99% right for every
       size, sign and servo mode
     - ``make vote-band-stats`` (outside CI)
     - MISSED: 1,598 of 1,600 at a band of 40 ns (300 ppm) and 50 ns (0.5%) with clk_net at 125 MHz, clk_ref +300 ppm with the servo on 98 of 100 and every other case 100 of 100, see `Band-first episodes`_ (``make vote-band-stats``)
   * - A clk_sys deviation inside an episode blamed on the reference
       failed over within 164 us of its onset (RR-35)
     - ``make vote-stats-targets`` (move rows), ``make
       test-top_net_episode_sys_after_ref``
     - worst 111.32 us at 0.5% and 1,109.90 us at 300 ppm in the statistics bench (``make
       vote-stats``), 2 of 2 at each size, and no move in 4 of 4 reference tails; 99.9 us at the top level, 20 clk_sys
       cycles after the confirmation
   * - Failover on a primary blame within 32 clk_sys cycles, never onto a
       distrusted secondary
     - ``make test-top_net_failover``
     - 20 clk_sys cycles (clk_sys 0.5% fast, primary blamed), and a request that meets a distrusted secondary leaves the select on the primary
   * - Network lost within 4 clk_ref cycles of clk_net stopping
     - ``make test-net_bridge_stop_125``, ``make test-top_net_reset_stop``
     - 3 clk_ref edges in every stop of the unit runs at 100 and 125 MHz, fault 28 within 3 clk_ref cycles at the top level
   * - At most one false fault per 1,000 random commits with the NET fields
     - ``make top_commit_random_net_long`` (outside CI)
     - 0 false faults in 1,000 commits, all accepted, with 897 reads of the NET registers judged by the network model and none off (149 s of processor time); the CI run of 200 commits passes with 0 false faults

The statistics figures come from one run of ``make vote-stats`` (seed 6, 2,000 steps, about
11 minutes of processor time) on the tree with the move of a reference blame (Episodes and
blame). Its blame figures are those of the runs before the move. The bench never has NR slots that
the detector leaves out. The failover and lost figures come from the TARGET lines of the named
tests in the last runs before the final changes of the vote.

The statistics bench draws the healthy sources within +-50 ppm of nominal, so
every two are within 100 ppm of each other, and steps one source to +-0.5% or
+-300 ppm of nominal at a random position in a slot. Each network sample carries
up to one clk_net period of noise, at 125 MHz unless a run sets ``+net_mhz``.

Band-first episodes
-------------------

``make vote-band-stats`` runs the same bench with band-first episodes. The
cross-check is not in the bench, so a band model stands in for it: the offset of
the primary against the secondary, a pair every 16 ticks with 1.4 ns of noise,
the band fault set at 2 of the last 3 pairs outside the band and cleared at 3
inside, and with the servo on a PI step per slot clamped at 200 ppm, as the servo
does. With the servo off the trim holds the healthy offset of before the onset.
Each run steps clk_sys or clk_ref and counts only when the band rises before any
detector level. Its first band episode must blame the faulty source within one
slot and 16 cycles of its rise. The target is the one of the blame rows above,
at least 99% right for every source, size, sign and servo mode.

The defaults of the make target are seed 8, 100 runs per source, size, sign and
servo mode, a band of 40 ns at 300 ppm and 50 ns at 0.5%, and clk_net at 125 MHz.
The run takes about 4 minutes of processor time and fails, because one case
misses the target (see the known issues).
The other rows below come from the same seed with the band and clk_net set in
VOTE_BAND_ARGS, for example ``make vote-band-stats VOTE_BAND_ARGS="+seed=8
+band_runs=100 +band_slow_ns=20 +net_mhz=100"``. Every clk_sys episode and every
0.5% episode (band 50 ns) was blamed right in every row, so the table gives only
the clk_ref 300 ppm cases. Each cell counts the episodes blamed right among the
band-first ones of 100 runs.

.. list-table::
   :header-rows: 1
   :widths: 12 12 13 13 13 13 24

   * - Band at 300 ppm
     - clk_net
     - +300 ppm, servo off
     - +300 ppm, servo on
     - -300 ppm, servo off
     - -300 ppm, servo on
     - All band-first episodes
   * - 20 ns
     - 100 MHz
     - 80 of 100
     - 96 of 100
     - 88 of 100
     - 99 of 100
     - 1,563 of 1,600
   * - 20 ns
     - 125 MHz
     - 88 of 100
     - 99 of 100
     - 98 of 100
     - 100 of 100
     - 1,585 of 1,600
   * - 30 ns
     - 100 MHz
     - 100 of 100
     - 98 of 100
     - 99 of 100
     - 99 of 100
     - 1,596 of 1,600
   * - 30 ns
     - 125 MHz
     - 99 of 100
     - 97 of 100
     - 100 of 100
     - 100 of 100
     - 1,596 of 1,600
   * - 40 ns
     - 100 MHz
     - 98 of 100
     - 99 of 100
     - 99 of 100
     - 98 of 100
     - 1,594 of 1,600
   * - 40 ns
     - 125 MHz
     - 100 of 100
     - 98 of 100
     - 100 of 100
     - 100 of 100
     - 1,598 of 1,600
   * - 60 ns
     - 100 MHz
     - 97 of 100
     - 100 of 100
     - 98 of 100
     - 100 of 100
     - 1,595 of 1,600
   * - 60 ns
     - 125 MHz
     - 98 of 100
     - 100 of 100
     - 98 of 100
     - 99 of 100
     - 1,595 of 1,600
   * - 100 ns
     - 100 MHz
     - 100 of 100
     - 33 of 33
     - 99 of 100
     - 40 of 40
     - 1,340 of 1,341
   * - 100 ns
     - 125 MHz
     - 100 of 100
     - 29 of 29
     - 97 of 100
     - 31 of 31
     - 1,324 of 1,327

The share falls below 99% in at least one case at every band but 100 ns with clk_net at
100 MHz, which met it with 1,340 of 1,341. Below 30 ns with the
servo off the band rises before the step shows in the network values, so most
misses are episodes that fall before the next evaluation (Episodes and blame in
the specification). From 30 to 100 ns 1 to 3 episodes in 100 are still lost in
single cases. The runs of 40 ns with seed 9 gave 1,599 of 1,600 at 125 MHz, where
every case met the target, and 1,594 of 1,600 at 100 MHz, with 96 of 100 for
-300 ppm and the servo on. At 100 ns with the servo on the band
rose before the detector in only about a third of the runs. At the reset band of
500 ns (``+band_slow_ns=500 +band_fast_ns=500``) none of the 1,600 runs was
band-first, because a detector level rose first or the band did not rise within
the bound.

Not yet built
=============

Every unit is built and has its unit and top-level tests. The synth, pnr,
equivalence and gate-level targets and the longer runs of `Other runs`_ are not
part of CI, and coverage is. Open failures stay in the known issues list.
