===========================
wildebeest-tbm interface
===========================

wildebeest-tbm keeps the safe time of the chip. Two timers produce it. The
primary timer adds an increment on every clk_sys cycle. The secondary timer
counts clk_ref cycles and multiplies the count by its own increment, so no
arithmetic is shared between them. Coincident snapshots of both timers are
brought into clk_ref, where the cross-check, the deviation detector, the servo
and the fault unit judge them. The failover multiplexer in clk_sys drives the
output from exactly one source and never lets it run backward.

All judgement happens in clk_ref because the crystal is the clock we trust. A
frequency deviation between the two clocks is attributed to clk_sys. A dead
clk_ref stops the fault unit, and error_out then stops toggling, which the
external PMIC catches.

A third source, the network time of the SoC's PTP hardware clock, can join
as a voter (`Network time input and vote`_). It never drives the output. It
only tells which of the two clocks is at fault when they disagree.

This document specifies everything seen at the ports and registers. A limit named here is the specification's. The reference model and the
top-level tests are written from it.


Builds and parameters
=====================

wtb_top has four bit parameters. Each includes an optional unit.

============  =======  ===============================================
Parameter     Default  Unit
============  =======  ===============================================
EN_FRESH      1        Eight event-freshness channels
EN_SELFTEST   1        Latent-fault self-test of detector and cross-check
EN_LOCKSTEP   1        Delayed copies of the failover controller and fault core
EN_NET        1        Network time input, network checks and the vote
============  =======  ===============================================

Two builds are shipped and both are linted, tested and timed. The default build
sets all four parameters and the minimal build clears all four. When a unit is
absent its status registers read as zero, its inputs are ignored, and its fault
inputs are tied low. Its configuration fields stay in the configuration sets and
can be written and read back, but they have no effect. The freshness words,
SELFTEST_CTRL and the NET words are the exceptions: they are not stored and read
as zero (see `Freshness monitors in the minimal build`_, `Self-test in the
minimal build`_ and `Network time input and vote`_). The BUILD register tells software which
units are present.


Clocks and resets
=================

clk_sys runs at 360 MHz (2.778 ns) and clk_ref at 50 MHz (20 ns). clk_net, the
clock of the PTP hardware clock, runs at any frequency from 100 to 250 MHz
(timed at 250 MHz in the constraints). The three are asynchronous to each other. The APB port and the timebase output run on clk_sys.
The fault reaction outputs run on clk_ref.

Each domain has its own active-low reset pin (rst_sys_n, rst_ref_n, rst_net_n). The pin asserts the domain's reset
at once and is released through a two-stage synchronizer, so the logic leaves
reset on the second rising edge of its clock after the pin rises. Each reset pin
must be held low for at least 3 clk_ref cycles, so that the other domain is sure
to see it. A reset of one domain alone leaves the other running, as described in
`Resets and lost clocks`_.


Ports
=====

Every output takes the listed reset value at the first rising edge of its
domain's clock after the domain's reset pin falls, and holds it until the domain
leaves reset.

=================  ====  =====  ==========  ===========  =======================================
Port               Dir   Width  Domain      Reset value  Description
=================  ====  =====  ==========  ===========  =======================================
clk_sys            in    1      \-          \-           System clock, 360 MHz
rst_sys_n          in    1      async       \-           clk_sys domain reset, active low
clk_ref            in    1      \-          \-           Reference clock, 50 MHz crystal
rst_ref_n          in    1      async       \-           clk_ref domain reset, active low
clk_net            in    1      \-          \-           PTP clock, 100 to 250 MHz
rst_net_n          in    1      async       \-           clk_net domain reset, active low
net_sec            in    48     net         \-           PTP time, seconds
net_nsec           in    30     net         \-           PTP time, nanoseconds (0 to 999,999,999)
net_valid          in    1      net         \-           The PTP clock is locked to its grandmaster
paddr              in    12     sys         \-           APB address (byte address, bits 1:0 ignored)
psel               in    1      sys         \-           APB select
penable            in    1      sys         \-           APB enable
pwrite             in    1      sys         \-           APB write
pwdata             in    32     sys         \-           APB write data
pstrb              in    4      sys         \-           APB write strobes
pprot              in    3      sys         \-           APB protection, bit 0 privileged
prdata             out   32     sys         0            APB read data
pready             out   1      sys         0            APB ready
pslverr            out   1      sys         0            APB error
fault_in           in    32     async       \-           External faults, active high levels (faults 32 to 63)
fresh_evt_tgl      in    8      async       \-           Freshness event toggle per channel
fresh_evt_seq      in    64     async       \-           Channel c sequence in bits 8c+7:8c
fresh_evt_crc      in    256    async       \-           Channel c frame CRC in bits 32c+31:32c
irq                out   1      ref         0            Fault interrupt
nmi                out   1      ref         0            Fault non-maskable interrupt
reset_req          out   1      ref         0            Reset request to the system
safe_state         out   1      ref         0            Safe state, latched until clk_ref reset
error_out          out   1      ref         0            Heartbeat pin to the PMIC
sys_irq            out   1      sys         0            Interrupt of the clk_sys fault status
tb_time            out   96     sys         0            Safe timebase, ns in 95:32, fraction in 31:0
tb_valid           out   1      sys         0            tb_time is running on a trusted source
tb_status          out   6      sys         0            Output status, see `Output status`_
=================  ====  =====  ==========  ===========  =======================================

net_sec and net_nsec are sampled on rising clk_net edges and may change on
every edge. Without EN_NET the five network ports are ignored.

fault_in is synchronized in clk_ref by two stages. A fault_in level must stay
high for at least two clk_ref cycles to be seen. fresh_evt_seq and fresh_evt_crc
of a channel must be stable from two clk_sys cycles before a toggle of its
fresh_evt_tgl bit until eight clk_sys cycles after it, and a channel's toggle
must not change again within eight clk_sys cycles.


Time formats
============

Time is 96 bits, 64 bits of nanoseconds above 32 bits of fraction, so one LSB is
2^-32 ns. All time arithmetic is modulo 2^96 two's complement.

An increment is 40 bits, 8 bits of nanoseconds above 32 bits of fraction. The
reset increments are:

==========  ===============  =====================
Timer       Register value   Meaning
==========  ===============  =====================
Primary     0x02_C71C71C7    2.777777777 ns
Secondary   0x14_00000000    20 ns exactly
==========  ===============  =====================

Signed offsets of the cross-check are Q32.16 (48 bits, LSB 2^-16 ns). Latency
and band registers are unsigned Q16.16 ns. The servo trim is a signed 32-bit
number in 2^-32 ns, added to the secondary increment.

A slew rate is given in units of 2^-20 of the increment (about 0.954 ppm). Its
maximum, 1,048, is 999.45 ppm. The slew step of a timer is its increment times
the rate, shifted right by 20 (truncated). At reset the primary slew step is
11,923,911 LSB (2.776 ps per clk_sys cycle) and the secondary slew step is
85,852,160 LSB (19.99 ps per reference tick).


Ticks, slots and snapshots
==========================

A reference tick is one clk_ref cycle. The secondary timer keeps a 64-bit tick
count k, which is zero in reset and counts every clk_ref cycle after it. With
the two-stage reset synchronizer, k becomes 1 at the third rising edge of
clk_ref after rst_ref_n rises. Tick k occurs at the clk_ref edge at which the
count becomes k. A slot is 1,024 ticks (20.48 us), and tick k is a slot boundary
when k is a multiple of 1,024. Every sixteenth tick (k a multiple of 16) is a
snapshot tick.

clk_sys observes each tick 2 to 3 clk_sys cycles after its clk_ref edge, through
a Gray-coded count. With each tick it receives a bundle, written on the same
edge, that carries the secondary time of this tick and of the next one and the
actions that happen at this tick (configuration load, timebase operation, reload
of the primary). Every tick action in this document is therefore seen by clk_sys
in the cycle in which it observes that tick. If clk_sys misses ticks (it was
stopped or in reset) it observes only the newest one. Three kinds of action are
carried over the ticks that it misses, because the bundles after them tell of
them: a configuration load (see `Configuration commit`_), a timebase operation
(see `Timebase operations`_) and a holdover correction (see `Base correction
without a step`_). clk_sys takes each at a later observed tick, as those
sections say. A snapshot or a slot boundary of a missed tick is not seen.

When clk_sys observes a snapshot tick it captures, in that cycle, the primary
time, the selected source time (tb_time before the output offset is added), a
free-running 32-bit clk_sys cycle count and the source select, tagged with the
tick number. Three flags describe what happened since the previous snapshot. The
span flag is set when the clk_sys reset ended, clk_ref was declared lost or was
in reset, or the primary was reloaded after a clk_sys stall (the first tick of a
sys_reload episode, or the load after a stall that ended while clk_ref was in
reset). A re-phase also loads the primary but does not set the span flag,
because the cycle count runs free through it. The ref_lost flag is set
when clk_ref was declared lost. The src_valid flag is set when the selected
source is valid, that is, the primary has been loaded or the interpolator is
running. The src_stale flag is set when the selected source may still hold its
value from before a clk_sys restart. That is the case from a skipped tick, or
from the cycle in which clk_sys sees that it missed clk_ref edges, until the
primary load of the following sys_reload episode is done or eight more ticks
without sys_reload have been observed, after a stall that ended while clk_ref
was in reset until 4 cycles after the primary load that follows it, and while a
switch to the secondary waits for the interpolator's first load. clk_ref reads the snapshot and pairs it with the secondary time of
the same tick. The pair is held for 16 ticks, so one pair arrives every 16
ticks.

The observation delay is 2.5 clk_sys cycles on average. The register XC_LATENCY
(reset 6.944 ns, 0x0006_F1C7) compensates it wherever the two timers are
compared or one is loaded from the other. In this document ``lat`` is XC_LATENCY
shifted left by 16, in time LSB.


Primary timer
=============

The primary timer adds the active primary increment PRI_INC to its time on every
clk_sys cycle. A slew adds or removes the slew step per cycle, and a step adds a
whole number of nanoseconds once (see `Timebase operations`_). Its value is seen
only as the output source while the output is on the primary.

The primary is loaded from the secondary at an observed tick whose bundle
reports a valid secondary, in these cases:

* after a clk_sys reset, at the first observed tick whose bundle says the
  secondary is valid
* at the first observed tick of a sys_reload episode (after clk_sys stopped and
  restarted), that is, a tick whose bundle carries sys_reload after a tick
  without it, as the first tick after the clk_sys reset, or as a skipped tick
  (see `Output status`_), because the ticks it jumped over may have ended one
  episode and started the next
* at the re-phase (see `Re-phase, lockout and failback`_)
* after a clk_sys stall that ended while clk_ref was in reset, at the first
  observed tick whose bundle reports a valid secondary (see `clk_sys stall`_).

clk_ref writes sys_reload only after it has seen the activity code of clk_sys
move again, so after a single stall the first tick with sys_reload is written
after the restart and is observed 2 to 3 cycles after its edge. Later ticks of
the same sys_reload episode do not load the primary again. The first load after
a clk_sys reset skips a tick whose bundle carries op_apply, because the register
unit no longer holds that operation. Until its first load after a clk_sys reset
the primary holds zero, so tb_time is zero and tb_valid is
low.

The first tick that clk_sys observes after its reset never loads the primary,
in any of the cases above. Its count was already waiting when the tick
synchronizer left reset, so it can be observed up to a whole tick after its
edge, while lat stands for an observation 2 to 3 cycles after the edge. The
load then takes the next observed tick that meets the first case. For example,
when clk_sys leaves reset 12 ns after a tick edge, that tick is observed about
12 ns later than lat assumes, and a load there would leave the primary about
12 ns behind. The load at the next tick lands within half a clk_sys period of
the true time (``make test-timers_sys_reset``).

A load behaves as if the primary were set to ``sec_time + lat`` in the cycle T
that observes the tick and counted on from there with PRI_INC. The loaded value
appears in cycle T + 4, so the primary time is ``sec_time + lat + 4 * PRI_INC``
in that cycle, and the primary is not valid in cycles T + 1 to T + 3. A new
PRI_INC applied in cycle L first shows in the advance from cycle L + 3 to L + 4.


Secondary timer
===============

The secondary time at tick k is ``secondary(k) = secondary(k-1) + inc(k)`` where
``inc(k) = SEC_INC + trim`` is the increment in force at tick k, or the next
value of a slew. The implementation computes this as a base plus ticks times the
increment and rebases at every slot boundary and increment change, which gives
the same exact sum. Because it computes four ticks ahead, a change of SEC_INC
loaded at slot boundary S first applies to ``secondary(S+4)``, and a change of
the trim seen in clk_ref cycle x first applies to ``secondary(x+4)``. The trim
comes from the servo (see `Discipline servo and holdover`_).

The secondary is unseeded after a clk_ref reset. It is seeded from the first
snapshot that arrives after the reset, whatever its source, unless the step rule
below skips it. The seed depends on the snapshot's src_valid flag, which is set
while the selected source (the loaded primary or the running interpolator) is
valid:

* with src_valid set, ``secondary(j) = max(src_time - lat, 0)``, where j is the
  snapshot tick and src_time the snapshot's selected source time. The secondary
  extrapolates from there with the increment in force when the snapshot arrives,
  and its first valid value is for the tick four cycles after that arrival
* with src_valid clear (both domains were reset together), the secondary starts
  from zero at once.

A seeded secondary is reseeded after a clk_ref stall, when a snapshot arrives
that carries the ref_lost flag (clk_ref was declared lost in clk_sys since the
previous snapshot). The reseed takes the first snapshot, starting with that one,
whose source is usable, which means src_valid set and src_stale clear, and which
the step rule below does not skip. It sets ``secondary(j) = max(src_time - lat,
0)`` as above. A snapshot taken after
a clk_sys restart but before the load that the restart waits for (the primary
load of a sys_reload episode, or the next interpolator load) holds a source that
lags by the clk_sys stall, and it is skipped, as is one taken before the primary
was first loaded after a clk_sys reset. Until the reseed the secondary runs on
from where it stopped, and its bundles stay valid, so the interpolator and the
primary load of a sys_reload episode go on from it. Its snapshot ticks count as
not valid for the cross-check, so every pair up to and including the one that
reseeds is left out, as the pair with the ref_lost flag is. Other causes of a
span never reseed the secondary.

For example, take a clk_sys stall of 122 ns on the primary and a clk_ref stall
of 58 ns that starts just after clk_sys restarts. The first snapshot tick after
the clk_ref restart comes before the first tick with sys_reload, so its
snapshot carries the ref_lost flag and src_stale. The next tick reloads the
primary from the secondary, and the snapshot 16 ticks later reseeds the
secondary from that primary, which moves it by less than one increment. The
reload wins back the clk_sys stall, but the secondary stopped with clk_ref, so
the output then lags the crystal by the 58 ns of the clk_ref stall.

A seed, a reseed and the rebase of a distrusted secondary (see `Failover with a
distrusted secondary`_) all follow one step rule. They skip a snapshot whose tick
j is not at least three ticks later than the tick at which the newest step or
base correction taken by the secondary lands on it. A step with apply tick A
lands on secondary(A + 1), and a base correction presented in cycle c lands on
secondary(c + 3), so the snapshot is skipped while j < A + 4 or j < c + 6. The
secondary already holds that step or correction in its base, but the source time
of such a snapshot may not hold it yet, and a seed from it would drop it. The
seed or reseed then takes the next snapshot that meets its other conditions. For
example, a step written during a clk_ref stall that begins after tick 1,004 is
taken at tick 1,006 with A = 1,008, so the reseed skips the ref_lost snapshot of
tick 1,008 and takes the one of tick 1,024 (``make test-top_stall_step``).

The secondary is never seeded from the primary time, because the primary may be
the distrusted source. With the seeding snapshot arriving in clk_ref cycle c,
the first valid value is secondary(c + 4), and the bundle reports the secondary
as valid from tick c + 4 on.

At power-on the secondary therefore starts from zero, and the primary is then
loaded from it. Software sets the absolute time with a step.

A clk_ref stall stops the secondary with its tick count, and it runs on from where
it stopped, so on the secondary the interpolator resumes from its frozen clamp at the
first tick after the restart. The reseed usually takes the pair with the ref_lost
flag, which belongs to the first snapshot tick j after the restart, and sets
``secondary(j) = src_time - lat``. On the secondary, src_time is the interpolator in
the clk_sys cycle that observes tick j. That is ``secondary(j-1) + lat`` plus the
PRI_INC steps taken since, clamped at ``secondary(j) + lat`` of the running
secondary, so the reseed leaves the secondary where it was or sets it back by less
than one increment. For example, with clk_sys 3% fast and clk_ref stopped after tick
104,650, src_time stood 7 steps past ``secondary(104,655) + lat``, and the reseed set
secondary(104,656) back by 0.56 ns (``make test-top_holdover_model_fast``).
When clk_sys also stalls after the clk_ref restart and before tick j, the
interpolator of the cycle that observes j still holds its clamp from before the
clk_sys stall, so the snapshot carries src_stale. The reseed then takes the next
snapshot, after the interpolator has loaded again, and again moves the secondary
by less than one increment.


Timebase output
===============

tb_time is the selected source plus the output offset, registered on clk_sys.
The source is either the primary time or the interpolated secondary. In normal
operation the output is on the primary with a zero offset, so tb_time advances
by exactly PRI_INC every clk_sys cycle. The output pipeline is 9 clk_sys cycles
deep, so tb_time in cycle c is the source of cycle c - 9 plus the offset of
cycle c.

Interpolator
------------

The interpolator turns the secondary into a clk_sys time. At an observed tick k
whose bundle reports a valid secondary it loads ``I = sec_time(k) + lat``,
provided that sec_time(k) equals the sec_next of the previous observed tick and
that tick came at least 5 clk_sys cycles earlier. In the n-th cycle after the
tick its value is::

    I(n) = min(sec_time(k) + lat + n * PRI_INC,  sec_next(k) + lat - hc)

where hc is the holdover correction when the bundle carries one and zero
otherwise. The cycle that observes tick k is n = 0, and in it the interpolator
still shows the value of the previous load for that cycle, which is at most the
previous clamp. The new load shows from n = 1. The increment is the PRI_INC seen at the previous observed tick, so a
new PRI_INC reaches the interpolator at the second tick after its load. A tick
that fails the load conditions is not loaded, and the value stays at its clamp
until the next tick. With clk_sys fast the interpolator reaches the clamp and
holds until the next tick. With clk_sys slow it jumps forward at the next load.
Either way it never decreases. The interpolator runs in every mode, so it is
ready at a failover, and it holds while the bundle reports the secondary as not
valid.

The ``lat`` of a load is the XC_LATENCY in force in the cycle of the previous
observed tick, so a new latency reaches the interpolator at the second tick
after its commit. A raised latency moves the value forward at that load, as a
slow clk_sys does. A lowered latency would put the clamp and the next load below
the value already reached, so the interpolator keeps the value it shows in the
first cycle with the lowered latency, and it loads no tick until the value
prepared at a tick observed in or after the commit cycle is at least the kept
value. It then follows the formula again, so a latency change moves the
interpolator only forward, and it stays above its clamp for about one tick per
20 ns of the lowering (20 ticks for 400 ns).

The exact distance to the clamp takes three cycles to form, so the first four
cycles after a load use a quick check. With ``d = (sec_next[39:32] -
sec_time[39:32]) mod 256`` and ``L = ceil(4 * PRI_INC / 2^32)`` (12 at the reset
increment), if the bundle carries a holdover correction or d is at most L, the
value stays at ``sec_time(k) + lat`` for n = 1 to 4 and follows the formula from
n = 5 on. A normal tick has d of about 20, so this happens only on a tick with a
holdover correction or after a step that wraps the distance.

The exact distance ``sec_next(k) - sec_time(k) - hc`` is also kept modulo 2^40
LSB (256 ns), so the clamp of the formula is taken at ``sec_time(k) + lat`` plus
that distance modulo 256 ns. Only a tick of 256 ns or more, which comes after a
step of about 236 ns or more on the secondary, is affected. Its clamp comes early,
the interpolator holds for the rest of the tick, and the next load steps it
forward. For example, after a step of +240 ns
the distance is about 260 ns, the clamp is taken 4 ns above the load, and the
load of the next tick advances the value by about 259 ns.

Output offset
-------------

The offset lets the select change without a step in either direction. It is a
signed 64-bit value in time LSB. At a switch it becomes ``old source - new
source + previous offset``, so the output of the switch cycle equals the old
source plus the old offset. A gap beyond 2^62 LSB (about 1.07 s) is clipped, and
the output then steps by the excess.

In a cycle without an event the offset moves toward zero by ``min(slew_step,
|offset|)`` if the selected source advanced by at least PRI_INC in that cycle,
and otherwise it is unchanged. Here slew_step is the primary slew step (see
`Time formats`_). It is recomputed and in use at most 47 cycles after PRI_INC
or SLEW_RATE changes. After any event (a switch, a clear, a holdover correction
or a new slew step) the decay pauses for 4 cycles. So source plus offset never decreases, even
while the interpolator is clamped, and the output runs at between 0.999 and
1.001 times its source rate while the offset decays. At reset rate a 400 ns
offset decays in about 144,000 clk_sys cycles (400 us).

Monotonic guard
---------------

tb_time takes a new value only from a valid source. While the source is not
valid, tb_time keeps its last value, so it holds through every invalid
interval. A valid value below tb_time is not taken either. tb_time then holds,
tb_status.guard_hold is set, and the level of fault 12 (monotonic guard) is high
for that cycle and 32 more. Its rising edge is one event of fault 12, so a hold
that comes within that time is not confirmed again.

The guard compares the first valid value after an invalid interval with the
value held from before it. A clk_sys stall on the primary shows when a hold
comes about. The output holds the primary time at the stop, and the primary
runs on from there after the restart unless it is reloaded. It is reloaded only
when clk_ref declares clk_sys lost for two still samples and sends sys_reload
(see `clk_sys stall`_). Three clk_ref edges must then fall between two clk_sys
edges, so a gap between clk_sys edges longer than 3 clk_ref cycles (60 ns) is
always reloaded, one shorter than 2 cycles (40 ns) never, and one in between
only at some phases (``make test-top_sys_stall_land``). The load takes the
secondary, which ran on through the stall, so a primary that led the secondary
by more than the stall comes back below the held value by the lead less the
stall. The reloaded primary is not valid until 4 cycles after the
load, which comes at the first observed tick with sys_reload, and it runs on in
that time. The first valid value is therefore below tb_time only when the lead
exceeds the stall by more than the time from the restart until the reloaded
primary is valid. The output then holds, with guard_hold set, until the primary
has caught up, instead of stepping back.

For example, with the primary 486 ns ahead of the secondary, a 150 ns stall
left tb_valid low from the second to the 44th clk_sys edge after the restart,
so the reloaded primary was valid from about the 36th edge (9 cycles earlier,
100 ns after the restart). The output then held for 88 cycles (244 ns), which
is the lead less the stall and less those 100 ns, plus three cycles (``make
test-top_cov_checks``).

Output status
-------------

tb_valid is high while the output runs on a valid source. It is low:

* on the primary, until the first primary load after a clk_sys reset, and for 4
  cycles after a primary load from sys_reload
* from a skipped tick until the primary load of the following sys_reload
  episode is done, or until eight more ticks without sys_reload have been
  observed. A skipped tick is one at which clk_sys sees the Gray count move by
  more than one step, which happens when clk_sys was stopped or too slow, and at
  the first tick after a clk_sys reset. A new skipped tick restarts the count.
  The return of the count to zero at a clk_ref reset is observed as a tick but
  is not a skipped tick, so a clk_ref reset leaves tb_valid high on the primary
* on the secondary, while clk_ref is declared lost or in reset, while the last
  bundle reported the secondary as not valid, and until the interpolator has been
  loaded once (one cycle longer after a switch that waited for that load, see
  `Switch to the secondary`_).
* on either source, while the lost clk_sys declaration of clk_ref (the level of
  fault 0), synchronized into clk_sys by two stages, is high (see `clk_sys
  stall`_).
* on either source, in the cycle in which clk_sys sees that it missed clk_ref
  edges and the 16 cycles after it, and after a stall that ended while clk_ref
  was in reset until 4 cycles after the primary load that follows it (see
  `clk_sys stall`_). Missed edges seen otherwise count as a skipped tick.

===  ============  ===========================================================
Bit  Name          Set for the output of the same cycle when
===  ============  ===========================================================
0    on_secondary  The output comes from the interpolator
1    both_bad      On the secondary, and clk_ref is lost, in reset or not seeded
2    guard_hold    The monotonic guard held this output
3    decaying      The output offset is not zero
4    lockout       The controller is in the lockout state
5    holdover      The controller is in the holdover, re-phase or settle state
===  ============  ===========================================================

Bounds of the output
--------------------

These bounds hold at every clk_sys cycle outside a clk_sys reset:

* tb_time never decreases.
* Exactly one source drives the output, and the select is one-hot.
* tb_status.on_secondary rises within 32 clk_sys cycles of a confirmation of a
  fault with the failover reaction (see `Failover`_).
* At a switch in either direction the output of the switch cycle is the old
  source plus the old offset (see `Output offset`_), so it advances by the old
  source's advance in that cycle, not by the difference of the sources. From the
  next cycle on it is the new source plus the new offset, and a tick that the
  interpolator starts in the switch cycle is therefore taken into the offset. The
  discontinuity, the output's advance in the switch cycle minus PRI_INC, is at
  most 40 ns in magnitude, and in practice one increment plus rounding.
* A switch gap beyond 2^62 LSB is clipped (see `Output offset`_), and the
  discontinuity bound does not hold for it. The output of the switch cycle then
  differs from the old source plus the old offset by the excess over the clip.
  It steps forward by that excess when the new source is ahead, and the
  monotonic guard holds it when the new source is behind.
* While a trusted source drives the output, and outside a both-distrusted
  episode, tb_time is that source plus the output offset. The trusted source is
  the primary while the output is on the primary and the interpolated secondary
  while it is on the secondary. On the primary with a zero offset, tb_time is
  therefore exactly the primary time of 9 cycles earlier. At a switch the output
  keeps to the old source within the discontinuity bound above. The bound does
  not apply in the first three clk_sys cycles after clk_sys restarts from a
  stall, during which tb_time may still hold its stale value with tb_valid high
  (see `clk_sys stall`_). Nor does it apply to an advance into or out of a cycle
  with tb_valid low. The first valid output after an invalid interval takes the
  source value that the output held back (see `Monotonic guard`_), and it can
  step forward by about the length of the hold. For example, after a clk_sys
  stall of 150 ns on the secondary the first valid output advanced by PRI_INC
  plus 234 ns, and a failback two cycles later still advanced by PRI_INC
  alone. The drop to zero at a clk_sys reset is part of the reset.
* The output never differs from its source by more than the magnitude of the
  offset loaded at the last switch. That magnitude never grows between switches,
  except by a holdover base correction (see `Base correction without a step`_).

The primary is the master time scale, and nothing in the block steers it to the
crystal (the servo steers the secondary onto the primary). Against crystal time
only the rate of the output is bounded. Take an interval of at least one slot of
crystal time t in which one source drives the output, tb_valid stays high, and
no step, switch, primary load or clk_sys restart falls, and which starts at
least one tick after tb_valid rises. The first interpolator load after the
secondary is seeded jumps forward over the ticks between the snapshot and the
first valid secondary value, and the interval leaves that jump out. The advance of tb_time
over the interval then differs from ``t * (1 + f)`` by at most ``r * t`` plus two
increments of the source, where:

* f is the clock offset in force. On the primary it is the sum of PRI_INC over
  the clk_sys cycles of the interval divided by t, minus one. On the secondary
  it is ``(SEC_INC + trim) / 20 ns - 1``, and because the trim is not seen at the
  ports the bound on the secondary uses every trim within the servo clamp.
* r is the slew rate (SLEW_RATE times 2^-20) when a slew or an offset decay runs
  in the interval, and zero otherwise.

The two increments cover the phase of the tick observation and of the
interpolator at both ends of the interval.

A slew and an offset decay can run at the same time, and a slew in the
direction of the decay then adds its step to every decay move. While they run
together the bound widens to the sum of their rates, so an interval in which
both run in at least one clk_sys cycle is bounded by ``2 * r * t`` plus the two
increments.

A guard hold can last longer than a tick after tb_valid rises, and an interval
can then start while the monotonic guard holds the output (tb_status.guard_hold
set). A held output stands still above its source. For an interval that contains
held outputs the upper limit of the bound applies as usual, and the lower limit
is replaced by the value held, which tb_time at the end of the interval must
reach. The full bound applies again to an interval that starts at the first
output after the hold or later. On the primary with a zero offset that output
lies less than PRI_INC above the held value, because it is the first source
value that is not below it.

Failover
========

The failover controller in clk_sys owns the select, the offset and the lockout.
It acts on these requests:

* the failover request of the fault unit, carried in the tick bundle, which is
  high while any enabled fault input whose reaction includes failover is high
* the same request without the cross-check band fault (fault 6), also in the
  bundle
* the levels of the clk_sys faults (1, 10 to 13, 16 to 24) that are enabled and
  have the failover reaction in the clk_sys active set. The controller takes them
  directly, without the round trip through clk_ref
* a band excursion, which the cross-check reports for every usable pair outside
  the band
* the requested source (see `Manual switch and source selection`_)
* the secondary-distrusted and primary-blamed levels of the vote (see
  `Failover with a distrusted secondary`_).

Controller states
-----------------

=========  =========  ================================================================
State      Select     Leaves when
=========  =========  ================================================================
primary    primary    Any failover request, a clk_sys fault with failover, or a
                      request for the secondary (to holdover)
holdover   secondary  The request without the band fault and the clk_sys faults have
                      been low across one whole slot, that is, at two observed slot
                      ticks and in between (to re-phase)
re-phase   secondary  The next observed tick with a valid bundle, at which the primary
                      is reloaded (to settle)
settle     secondary  4 cycles have passed and the primary is valid (to lockout)
lockout    secondary  FO_CTRL.lockout observed slot ticks have passed (to ready).
                      A commit refuses a lockout of 0, so the state is never skipped
ready      secondary  The gate opens (failback to primary)
=========  =========  ================================================================

From every state but primary, a distrusted secondary with a primary that is not
blamed returns the controller to primary, as described under `Failover with a
distrusted secondary`_. Holdover, re-phase, settle and lockout can therefore
move straight to primary as well.

In lockout and ready, a failover request other than the band fault, a clk_sys
fault with failover, or a new band excursion returns the controller to holdover,
so the lockout restarts after a new re-phase. The band fault alone neither
blocks the re-phase nor restarts the lockout, because it is what the re-phase
repairs.

The controller keeps the low-slot history in every state, and every observed
slot tick counts for it, whether or not its bundle is valid. The whole low slot
may therefore lie before the controller enters holdover. A request for the
secondary after a quiet slot moves on to re-phase in the next cycle, and the
primary is re-phased at the next observed tick with a valid bundle. A failover
request other than the band fault, or a clk_sys fault with failover, clears the
history, so a real failover always waits for a new low slot.

Switch to the secondary
-----------------------

When the controller leaves the primary state, the select moves to the secondary
and the offset is loaded as described above. tb_status.on_secondary rises 10
clk_sys cycles after the cycle in which clk_sys observes the first tick whose
bundle carries the failover request, and 11 cycles after a clk_sys fault level.
For a manual switch it rises from the 11th clk_sys edge after the edge that
completes the CTRL write. For a fault judged in clk_ref the whole path from the
confirmation is within 32 clk_sys cycles.

A switch never takes up a gap against a source that has not been loaded since
the clk_sys reset. Before the interpolator's first load (as with a request in
the first bundles after a clk_sys reset) the select still moves at once, but the
offset stays at zero and tb_valid low until the gap is taken up in the cycle
after that load, and before the primary is first valid the switch clears the
offset instead.

Re-phase, lockout and failback
------------------------------

While the select is on the secondary, the primary drives nothing and may be far
off. The controller therefore re-phases it before trusting it again. At the
re-phase tick it loads the primary from the secondary as described under
`Primary timer`_ and sends a restart to the cross-check, which clears the band
history and the band fault. The lockout then counts FO_CTRL.lockout observed
slot ticks (reset 16, 328 us).

The re-phase sets no span flag (see `Ticks, slots and snapshots`_), so the
detector and PN count the slot of the re-phase and the slots after it, and their
running sums, phase values and confirmation histories go on through it. This matters in the lockout, where every band excursion re-phases
the primary again. For example, when clk_ref goes 0.5% fast in the lockout, the
fast check confirms in the same slot as it would without the re-phases that the
band excursions cause in between (about 4 slots after the onset). Only the
cross-check restarts, and the pair captured across the re-phase is left out of
it (see `Cross-check`_).

The gate opens in the ready state when there is no failover request (the band
fault included), no clk_sys fault with failover, no request for the secondary,
no request held over a clk_ref outage, no reload, and no holdover correction in
the next cycle. The select then moves to the primary. The offset takes up the
difference and decays as above, so failback never steps.

Manual switch and source selection
----------------------------------

The requested source is the primary after reset. CTRL.switch_secondary and a
configuration load that changes FO_CTRL.sel_secondary from 0 to 1 request the
secondary. CTRL.switch_primary and a load that changes it from 1 to 0 request
the primary. The last command wins, and a load that leaves FO_CTRL.sel_secondary
unchanged does not change the requested source. A load acts as a manual switch
in the cycle after the one that observes its tick, when the new active set is
first seen. After a load that requests the secondary, tb_status.on_secondary
therefore rises 12 cycles after the observing cycle.

A request for the secondary takes effect at once, through the holdover state.
The primary is then re-phased and the lockout runs as after a failover. A
request for the primary acts only at the gate, so a switch back during an active
fault or during the lockout is deferred until the gate opens.

clk_ref outages
---------------

While clk_ref is declared lost or in reset, and for ``2^(W-10) + 2`` observed
slot ticks with a valid bundle after it returns, where W is the slow window (66
with the reset value, 16 when W is out of range), the controller keeps the
failover requests it saw before clk_ref went away. The select and the offset are
kept through a clk_ref reset. A clk_ref reset clears the fault unit, so without
this hold the output could fail back onto a primary that is still bad.

The held requests take the place of the live ones in every rule of the
controller. The requests and vote levels held are those of the first cycle in
which the outage is seen in clk_sys (the lost declaration or the synchronized reset). The vote
levels kept in clk_sys change only with a bundle that carries the vote, and
clk_ref sends none from a reset or stall until its vote has reloaded. That cycle
therefore shows every level the vote had, also one that came with a tick
observed in the same cycle, which the cycle before the outage would miss.
The slot tick at which the hold ends still counts with the held value, so a high
held request needs two more low slot ticks after it before the holdover ends. An
outage with low held requests does not break a low slot, and the slot ticks on
both sides of it count toward the same whole low slot.

An outage that begins while the hold of the last one runs adds the requests and
vote levels of its first cycle to those already held, and the hold starts again
when it ends.
clk_ref has not judged a slow window in between, and after a clk_ref reset the
live requests and vote levels no longer show what the first outage held. For
example, with W at 10 (a hold of 3 slot ticks), a secondary distrusted when a
clk_ref reset begins stays distrusted through a clk_ref stall that begins one
slot tick into the hold, although the vote has forgotten its episode by then. A
request for the secondary made after the reset switches only after the third
observed slot tick with a valid bundle after the stall (``make
test-failover_nested_distrust``).

An outage alone does not move the controller. In lockout the count of observed
slot ticks (which need a valid bundle) resumes when clk_ref returns, and in
ready the controller keeps waiting for the gate. An outage on the secondary
usually does move it, through the cross-check. The secondary is seeded from the
frozen output (see `Both sources distrusted`_), so it now lags the primary by
about the length of the outage. When that lag exceeds the band, the first usable
pair after the outage is a band excursion, and the controller returns from
lockout or ready to holdover. The band is that of the active set, also right
after a clk_ref reset or stall, because clk_ref reloads the active set before it
judges a pair (see `clk_ref reset alone`_ and `clk_ref stall`_). The re-phase that follows reloads the primary from
the secondary, so the failback again finds both sources together. For example,
with a band of 500 ns a clk_ref stall of 1,300 ns in lockout restarts the
lockout, while a stall of 300 ns does not. The gate stays shut while clk_ref
is declared lost or in reset and for the whole hold after it, even when the held
requests are low, because the fault unit has not judged a full slow window
since clk_ref returned.

Both sources distrusted
-----------------------

If clk_ref is declared lost, is in reset or has an unseeded secondary while the
select is on the secondary, the output stays on the interpolator, which freezes
at its clamp, tb_valid falls and tb_status.both_bad is set. The level of fault
13 follows both_bad, and it never carries the failover reaction (see `Fault
configuration`_). The select stays on the secondary. After a clk_ref reset
the secondary is seeded from the frozen source time and the output resumes from
it. After a clk_ref stall the output resumes at the first tick after the restart,
from the frozen clamp, and the reseed that follows moves the secondary back by
less than one increment (see `Secondary timer`_). Either way the output lags the
crystal by the length of the outage. While the select is on the primary, a failed
secondary changes nothing on the output.


Cross-check
===========

clk_ref keeps the secondary time and valid flag of the last 16 snapshot ticks,
so it can pair a snapshot with the secondary time of its own tick. For every
pair the cross-check computes the phase offset in exact 96-bit arithmetic and
then truncates and saturates it::

    d      = pri_time - secondary(k) - lat           (96 bits, modulo 2^96)
    offset = sat48(d >>> 16)                         (signed Q32.16 ns)

``>>>`` is an arithmetic shift (rounding toward minus infinity) of the 96-bit
two's complement value, and sat48 clamps to the signed 48-bit range
(0x7FFF_FFFF_FFFF to -0x8000_0000_0000). The offset is shown in XC_OFFSET.

XC_OFFSET shows the offset of the latest pair, usable or not, which changes
with every pair. A read of XC_OFFSET_LO also keeps bits 47:32 of the same
offset, and XC_OFFSET_HI returns those kept bits until the next read of
XC_OFFSET_LO (zero after a clk_ref reset). Software therefore reads LO first and
then HI, and the two words always belong to one offset.

A pair is outside the band when ``|offset| > band``, with XC_BAND converted to
Q32.16, so an offset exactly at the band is inside. The band fault (fault 6)
sets when at least N of the last M usable pairs were outside the band (XC_NOFM)
and clears when the last M usable pairs were all inside it. In between it holds.
A pair that belongs to the slot boundary of a configuration load is judged with
the set from before the load. Every usable pair outside the band also sends a
band excursion to the failover controller.

A pair is not usable, enters no history and does not feed the servo when:

* it carries the span flag
* it is one of the first two pairs after a clk_ref reset or after clk_ref saw the
  clk_sys reset
* it arrives in the clk_ref cycle in which a restart from the failover
  controller is seen, or it is the first pair after that cycle
* the secondary was not valid at its tick, or was waiting for a reseed (see
  `Secondary timer`_).

A restart clears the history and the band fault in the clk_ref cycle in which it
is seen. The restart toggles in the cycle after the re-phase tick is observed,
as the snapshot flag does when the re-phase tick is a snapshot tick, and both
cross into clk_ref through two flops. The snapshot then takes one more clk_ref
register, so the pair of the re-phase tick arrives in the cycle of the restart
or after it and is left out either way. Its primary time is from before the
load. The pair of every later tick carries the re-phased primary, because the
load shows in the primary 4 clk_sys cycles after the re-phase tick, before the
next tick is observed.

The missing-pair fault (fault 7) is raised in the 21st clk_ref cycle after the
last pair when no pair came in between, so a pair 20 ticks after the previous
one is in time. It clears with the next pair. It is armed by the first pair
after a clk_ref reset and disarmed while clk_ref sees the clk_sys reset. A
clk_sys stall therefore raises it too.


Deviation detector
==================

The detector compares the clk_sys cycle count of each slot with the count
expected from the crystal. It runs three windowed checks and two lost-clock
checks.

Lost clocks
-----------

clk_sys declares clk_ref lost in the cycle after LOST_REF clk_sys cycles (10 to
24, reset 16) have passed without an observed tick. Because a tick is observed 2
to 3 cycles after its edge, this is at most LOST_REF + 4 clk_sys cycles after
the last clk_ref edge (28 at the largest limit). The declaration ends at the
next observed tick. It also sets the sticky clk_ref lost flag, which SYS_FAULT
bit 0 and STATUS bit 7 show (see `Field layouts of clk_sys registers`_), and
the flag is fault 1 of the fault unit once clk_ref runs again. clk_sys never declares clk_ref lost because
of a clk_ref reset. It does not count while it sees rst_ref_n asserted, and from
the release of rst_ref_n until the first observed tick it uses a limit of 96
clk_sys cycles instead of LOST_REF, so a clk_ref that never starts is still
declared lost. The limit is at least 10 because ticks can be up to 9
clk_sys cycles apart when the clocks are 3% apart. A commit refuses a LOST_REF
outside 10 to 24 (CS_BAD_LOST), so the check never sees one in operation. Should
an active set hold one anyway, the check uses the nearer end of the range.

clk_ref declares clk_sys lost (fault 0) in the cycle after two consecutive
synchronized samples of the 5-bit activity code, which advances every clk_sys
cycle, are equal. That is the fourth clk_ref edge after clk_sys stops, for
clk_sys between 0.3 and 2.0 times nominal. The declaration ends when the code
moves again. If the episode lasted two or more still samples (two clk_ref
cycles), the bundles of the next 4 ticks then carry sys_reload. The check is
masked while clk_ref sees the clk_sys reset (fault 2 is raised instead), for 4
clk_ref cycles after that reset ends, and for 4 cycles after a clk_ref reset.

A clk_ref gap, a stretch between two clk_ref edges longer than the period, can
move the code by a multiple of 32 while clk_sys runs, so the two samples on
either side of it would look still. A gap shorter than 31 clk_sys cycles
cannot do this. Every longer gap is declared lost in clk_sys (see above)
before clk_ref restarts, and clk_sys toggles a level at each such declaration.
The toggle crosses into clk_ref beside the code, and the one comparison across
a gap in which it changed counts as a move, because clk_sys ran for LOST_REF
cycles in that gap. This also ends a lost clk_sys episode with its sys_reload.
A comparison that does not span a declared gap is never changed, so the bound
of four clk_ref edges is kept, also for a clk_sys stop that begins as clk_ref
restarts after a gap. For example, with clk_sys at nominal a 44 ns clk_ref
gap (16 clk_sys edges) is too short to declare and moves the code by 16, which
is not still, while an 89 ns gap (32 edges) is declared and its comparison is
taken as a move (``make test-lost_sys``).

Slot arithmetic
---------------

Let ``C(s)`` be the sys_count of the snapshot of the slot boundary S that ends
slot s. A snapshot counts as the boundary snapshot of S when its tick number is
0 and it arrives in a clk_ref cycle with k between S + 1 and S + 11. A boundary
snapshot that arrives later is not used. The measured count is ``m(s) = (C(s) -
C(s-1)) mod 2^32``. The expected count comes from a 16-bit fraction accumulator
F, zero after a clk_ref reset and never cleared otherwise::

    a     = F + DET_EXPECT                  (Q16.16 register, reset 0x1CCC_CCCD)
    e(s)  = a >> 16
    F     = a & 0xFFFF

The accumulator advances at every slot boundary, so the sum of e(s) over any run
of slots is exact. With the reset value the expected counts after a clk_ref
reset run 7372, 7373, 7373, 7373, 7373 and then repeat, which is 36,864 every
five slots. The slot deviation is ``dev(s) = m(s) - e(s)``, clamped to plus or
minus (2^24 - 1), or zero when the slot is excluded. A slot is disturbed when
one of these happened in it:

* its start or end boundary snapshot is missing
* a snapshot with the span flag arrived
* clk_sys was lost or in reset.

A re-phase of the primary does not disturb a slot, because it changes no cycle
count (see `Re-phase, lockout and failback`_).

A disturbed slot and the two slots after it are excluded. A clk_ref reset counts
as a disturbance, so the evaluations at k = 12, 1,036 and 2,060 after the reset
are not counted, and the first counted slot is the one from 2,048 to 3,072,
evaluated at k = 3,084.

The running sum is ``R(s) = R(s-1) + dev(s)`` (32 bits, wrapping), zero after a
clk_ref reset, and a 64-entry history keeps R at the last 64 boundaries. The
value of a window of 2^W ticks is ``V_W(s) = R(s) - R(s - 2^(W-10))``, where R
before the clk_ref reset counts as zero. A window change therefore takes effect
at the next evaluation without loss.

The phase check uses a leaky sum P in Q24.8 counts, zero after a clk_ref reset::

    t   = P + (dev(s) << 8)
    P   = t - LEAK   if t >  LEAK
    P   = t + LEAK   if t < -LEAK
    P   = 0          otherwise
    V_P = P >>> 8                           (whole counts, rounded down)

LEAK is DET_PHASE_LEAK in Q8.8 counts per slot (reset 0x0180, 1.5 counts). P is
40 bits wide and saturates at plus or minus 2^39.

Checks, hysteresis and confirmation
-----------------------------------

Every slot boundary evaluates each check, excluded slots included (their
deviation counts as zero). A check is over when the magnitude of its value (V_W,
or V_P for the phase check) exceeds the on-threshold (``|V| > ON``) and calm
when it is below the off-threshold (``|V| < OFF``), with ``|V|`` saturating at
2^31 - 1. Its fault sets when at least N of the last M evaluations (this one
included) were over, and clears when the last M evaluations were all calm.
Otherwise it holds. The confirmation histories are cleared only by a clk_ref
reset.

The evaluation of the slot that ends at S runs from clk_ref cycle S + 12 to S +
16. DET_SLOT_DEV shows the new slot deviation from S + 13, DET_PHASE_VAL from S
+ 14, DET_FAST_VAL and DET_SLOW_VAL from S + 15, and the three fault levels
change at S + 16, so the fault unit confirms a check fault at the edge of S +
17.

=====  =============  ====  ===  =====  =====  ==========================
Check  Window         ON    OFF  N      M      Fault
=====  =============  ====  ===  =====  =====  ==========================
Fast   2^12 ticks     74    37   2      3      3 (0.25% of 29,491 counts)
Slow   2^16 ticks     94    60   2      3      4 (200 ppm of 471,859)
Phase  leaky sum      256   128  1      1      5
=====  =============  ====  ===  =====  =====  ==========================

The table gives the reset values. A 0.5% deviation is confirmed about 4 slots
(82 us) after onset and a 300 ppm deviation about 45 slots (0.92 ms) after
onset. An in-tolerance offset of 100 ppm gives about 3 counts on the fast window
and 47 on the slow one.

Reconfiguration at a slot boundary
----------------------------------

A configuration load at slot boundary S is first used by the evaluation at
S + 1,036, which evaluates the slot that starts at S. The evaluation at S + 12
still uses the old set. From then on:

* a new window size reads the history at the next evaluation, with no reset of
  the sums
* new thresholds and N-of-M apply to later evaluations, and the confirmation
  histories are kept (a smaller M looks at the newest M entries only)
* a new DET_EXPECT applies from the slot that starts at S, and the fraction
  accumulator is kept
* a new LOST_REF applies from the cycle in which clk_sys observes tick S.

The reload of the active set after a clk_ref reset or stall is not tied to a
slot boundary (see `Resets and lost clocks`_). The detector uses the reloaded
set from its next evaluation on, whichever slot that evaluation belongs to.


Discipline servo and holdover
=============================

The servo trims the secondary increment so that the secondary follows the
primary's phase and frequency while the primary is trusted, and it freezes into
holdover when the primary is distrusted.

Loop
----

The servo runs one PI step per slot on the cross-check offset of the usable pair
of tick 0 of the slot (the boundary pair). The error e is that offset saturated
to signed 32 bits in 2^-16 ns. The gains are ``Kp = SERVO_KP * 2^-shift`` and
``Ki = SERVO_KI * 2^-shift`` (unsigned, from SERVO_KP and SERVO_KI), in trim LSB
per 2^-16 ns of error. The reset gains are 16,384 shifted by 10 for Kp and
16,384 shifted by 14 for Ki. Per slot the loop then corrects a quarter of the
phase error through Kp and 1/64 through Ki, which places a double pole at 0.875.
The integrator I keeps 16 guard bits below the trim LSB (2^-48 ns per tick). At
an update::

    trim = clamp(round((Kp * e + I) / 2^16))      (round half up)
    I    = clamp(I + Ki * e)

with I the integrator before the update. The products are exact for shifts up to
16 and rounded down below the guard LSB for larger shifts. The bound of both
clamps is ``min(SERVO_CLAMP, 2^31 - 1)`` (the integrator's scaled by 2^16), and
the reset clamp is 17,179,869 LSB, 200 ppm of 20 ns. The trim stays within 1 LSB
of a real-valued model of the same loop fed with the same errors. Fault 8 (servo
saturation) is a level that is high while the unclamped trim reaches or passes
the bound.

While both gains are zero the servo does not run. The trim is then
``clamp(SERVO_TRIM)``, the integrator follows it and SERVO_STATUS bit 2 is
clear. A load that makes a gain non-zero continues from that trim without a
jump, and a non-zero gain ignores SERVO_TRIM.

Slot timing
-----------

All positions are k modulo 1,024 in the clk_ref cycle where the action is
visible.

============  ==================================================================
Position      Action
============  ==================================================================
0             A configuration load is visible, with its trim shift for a change
              of SEC_INC
1 to 24       The usable pair with tick 0 is taken as the error. A pair that is
              not usable or arrives later leaves the slot without an update
3             The trim shift for a change of PRI_INC is visible
32            Decision: update, enter holdover, leave holdover or keep
41            The new or restored trim is visible, and so is a base correction
42            hold_corr_valid is presented in the bundle of tick 43
============  ==================================================================

Every trim value therefore runs for exactly 1,024 ticks. Because the detector
evaluates at position 16, a slot whose evaluation confirms a fault never updates
the loop.

Trust and holdover
------------------

At position 32 the primary is trusted when a usable pair has been seen since the
clk_ref reset, the latest usable pair was taken while the output was on the
primary, and the failover request of the fault unit is low. Nothing is decided
before the first usable pair.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - State at position 32
     - Result
   * - Not in holdover, trusted, boundary pair on the primary
     - PI update
   * - Not in holdover, not trusted
     - Enter holdover and restore
   * - In holdover, not trusted
     - Keep, trim frozen
   * - In holdover, trusted
     - Leave holdover, and update if the boundary pair was on the primary

Every slot, updated or not, writes an entry into an 84-entry history at
position 41, just before that slot's update. The entry describes the 1,024
ticks that end there. It holds the frequency estimate, which is the integrator
in force during those ticks rounded half up to the trim LSB, and the running sum
of the trims in force up to and including its own. Entries are counted from the
newest, so at a decision entry 1 is the one the previous slot wrote, and the
estimate of entry n is the integrator from before the last n updates. On
entering holdover the servo goes back n entries, where n is the largest of these
terms for the checks whose fault level is set: the fast check's age plus
``2^(W_fast - 10)``, the slow check's age plus ``2^(W_slow - 10)``, and the
phase check's age plus ``2^(W_slow - 10)``. The age is the number of slots since
the start of the check's episode, which is the latest evaluation over its
on-threshold with none of the M evaluations before it over. The start does not
move while the check is confirmed, and an age of 128 or more counts as 255.
With no check set (band fault, external fault,
manual switch) n is 1, which undoes only the last update. n is limited to the
stored entries, and SERVO_STATUS bit 3 tells when that happened. The restored
integrator is only as good as the loop was n slots back. The loop is settled 64
slots after its first update, so a restore from a settled loop needs the
decision to come at least n + 64 slots after that update (129 slots for a
slow-check restore with the reset window).

Let Z be the sum of all load shifts since the reset, h the trim in force minus
Z, S the running sum of h, and g the frequency estimate minus Z (all modulo
2^40). With g_r and S_r taken from entry n, S_now from entry 1 and h_current the
trim in force since entry 1 was written, the restored trim is ``clamp(g_r +
Z)``, the integrator is set to it, and::

    excess    = 1024 * (S_now + h_current - S_r - n * g_r)     (2^-32 ns)
    hold_corr = saturate32(round(-excess / 2^16))              (Q16.16 ns, half up)
    base_corr = hold_corr * 2^16                               (2^-32 ns)

The excess therefore counts the n trims in force after entry n: those of
entries n - 1 to 1 and the current one.

We restore the integrator and not the trim, because the trim also carries the
proportional response Kp * e to the last pair's error. With the reset gains that
term is about 17 ppm per 1.4 ns of pair error, and it would stay in the holdover
rate for the whole holdover. The correction still counts the trims that were
really in force, so the proportional terms of the n slots are handed over as
phase. A positive hold_corr moves the secondary forward. For example, with
clk_sys 300 ppm slow the trim sits at -200 ppm for about 42 slots before the
slow check confirms, and hold_corr is +172 ns. The restored trim is from before
that window, so the secondary then runs at crystal rate. A restored trim beyond
the bound is clamped, and the correction still uses the unclamped value. In
holdover the trim changes only by load shifts. With both gains zero the holdover
state is kept for the status and nothing is restored.

Base correction without a step
------------------------------

The correction reaches the secondary and the output without a step. The servo
presents base_corr in cycle c (position 41), and the secondary adds it to
secondary(j) for every j from c + 3 on, like a step. hold_corr_valid is
presented in cycle c + 1, in the bundle of tick c + 2, whose sec_next is the
first corrected value. The failover controller subtracts ``hold_corr << 16``
from its output offset in the cycle in which the interpolator loads that value,
if the select is on the secondary, and takes no failback in that cycle. The
output keeps its value and the offset decays as usual. When the tick of the
first corrected value is not loaded because it came fewer than 5 clk_sys cycles
after the tick before it (clk_sys running below about 250 MHz), the
interpolator stays at the uncorrected clamp and the correction waits for the
next load, which takes it up in the same way.

Every bundle carries hold_gen, the parity of the corrections that the secondary
has taken, which changes in the bundle that carries hold_corr_valid. When
clk_sys skips that tick, or the tick after it, it still takes the correction,
at the first observed tick whose bundle reports a valid secondary and a new
parity. A tick that does not load leaves a waiting correction in place for
whatever reason it does not load (a skip, too soon, or frozen), so the
correction is taken up at the next load, and the output neither steps nor
holds. A second correction that comes before that load adds to the waiting one.
An observed tick without a valid secondary drops a waiting correction, because
the secondary is then unseeded or being reseeded and no longer holds it (after a
clk_ref reset, for example). Only the tick that carries hold_corr_valid itself subtracts hc from its
clamp, because on a later tick sec_time and sec_next are both corrected. A
bundle without a valid secondary, and the first tick after a clk_sys reset,
only record the parity.

Configuration loads
-------------------

========================  ========================================================
Change at the load        Servo action
========================  ========================================================
SEC_INC                   In the load cycle the trim, I and Z drop by the change,
                          so SEC_INC plus trim is unchanged
PRI_INC                   The trim, I and Z rise by
                          ``round((new - old) * DET_EXPECT / 2^26)``, with
                          DET_EXPECT of the new set, visible at position 3
Gains                     Nothing, so the trim moves only by Kp * e at the next
                          update
SERVO_CLAMP               The trim is clamped to the new bound in the load cycle
Detector windows          Used for restores from the next slot boundary
========================  ========================================================

Because Z enters every history entry, a trim restored from before a load carries
that load's shift, and the excess sum counts only the trims that the loop itself
added. For example, a change of SEC_INC from 20 ns to 20.002 ns is absorbed as a
trim of -8,589,935, and a restore 30 slots later gives -8,589,935 and a
correction of 0 ns. The first load after a clk_ref reset is the reload of the
active set and is taken without a shift. Shifts happen only while the servo
drives the trim.

The feed-forward of PRI_INC lands 3 ticks after the primary has its new
increment and the secondary pipeline adds 4 more, so a change of d ns per tick
leaves a phase offset of about 7 d (14 ps for 100 ppm), which the loop removes.

SERVO_STATUS holds: 0 holdover, 1 saturated (the fault 8 level), 2 the servo
drives the trim (a gain is non-zero), 3 the last restore reached past the stored
history, 5:4 the check used by the last restore (0 none, 1 fast, 2 slow, 3
phase), 6 the last slot updated the loop.


Fault unit
==========

The fault unit runs on clk_ref and has 64 fault inputs.

=======  =========================  ======  =============================================
Fault    Name                       Domain  Source
=======  =========================  ======  =============================================
0        Lost clk_sys               ref     Detector, activity code stuck
1        Lost clk_ref               sys     Setting of the sticky clk_ref lost flag
2        clk_sys reset              ref     rst_sys_n seen asserted in clk_ref
3        Fast                       ref     Detector fast check
4        Slow                       ref     Detector slow check
5        Phase                      ref     Detector phase check
6        Cross-check band           ref     Cross-check band confirmation
7        Missing pair               ref     Cross-check, no pair within 20 ticks
8        Servo saturation           ref     Servo at its clamp
9        Rollback                   ref     High for one clk_ref cycle at a rollback load
10       Register integrity         both    Complement mismatch of any stored register
11       Access violation           sys     Register unit, one event per violating write
12       Monotonic guard            sys     Failover multiplexer
13       Both sources distrusted    sys     Failover multiplexer
14       Self-test detector         ref     Self-test (tied low when absent)
15       Self-test cross-check      ref     Self-test (tied low when absent)
16-23    Freshness channel 0-7      sys     Freshness channels (tied low when absent)
24       Lockstep failover          sys     Lockstep comparator (tied low when absent)
25       Lockstep fault core        ref     Lockstep comparator (tied low when absent)
26       Reference outlier          ref     Vote, an episode blamed on clk_ref
27       Network outlier            ref     Vote, network source excluded
28       Network source lost        ref     Vote, see `Admission`_
29-31    Spare                      \-      Tied low
32-63    fault_in[0] to [31]        async   Synchronized in clk_ref
=======  =========================  ======  =============================================

Sys-side faults
---------------

A clk_sys fault is raised as a clk_sys level, and every rising edge of that
level is one event. Each event reaches the fault unit as a one-cycle pulse in
clk_ref, so it is confirmed and logged exactly once. The crossing has a request
toggle per fault that clk_ref acknowledges. An event whose fault has nothing in
flight is sent at once, its pulse is seen by the fault unit at most 4 clk_ref
cycles later, and the acknowledge is back in clk_sys at most 4 clk_ref cycles
plus 3 clk_sys cycles after the event (about 90 ns).

Events of one fault that come faster than that are not all kept. The rule is:

* An event that comes while the previous event of the same fault is in flight
  waits and is sent when the acknowledge returns.
* Further events of that fault merge with the waiting one until it is sent. An
  event in the clk_sys cycle in which the waiting one is sent does not merge. It
  waits in turn for the next acknowledge.

So two events of one fault are always confirmed twice, however close, and
events at least 4 clk_ref cycles plus 3 clk_sys cycles apart are each confirmed
once. Two back-to-back access violations, two clk_sys cycles apart, are
confirmed and logged twice.

Events that come while clk_ref is stopped or in reset wait in clk_sys under the
same rule and are confirmed once clk_ref runs again. Over a stall that is the
event in flight and one merged event, and over a reset a single merged event,
because an event in flight when clk_ref enters reset is sent again after the
reset unless its acknowledge had reached clk_sys first. A clk_sys reset drops the events that
have not been sent. Both rules need the reset pulses of `Clocks and resets`_.

Fault 10 is the OR of the clk_sys pulse and the level of the clk_ref integrity
check, so a clk_sys event while the clk_ref level is high is not confirmed
again. For a clk_sys fault FAULT_LIVE shows the pulse, so a W1C of its status
bit is never held off by the input level. The failover request of the fault
unit follows the pulse as well, while the failover controller acts on the clk_sys
level directly (see `Failover`_).

Fault configuration
-------------------

Each fault has one configuration word (FAULT_CFG) in the configuration set.

=====  =============  ===================================================
Bits   Field          Meaning
=====  =============  ===================================================
0      enable         The fault can confirm
2:1    sev            Severity 0 to 3, compared with ERR_OUT.sev
3      irq            Reaction: irq
4      nmi            Reaction: nmi
5      failover       Reaction: failover request
6      reset          Reaction: reset_req
7      safe           Reaction: safe_state
8      cfg_sensitive  A confirmation within the grace period rolls back
31:9   \-             Reserved, read as zero
=====  =============  ===================================================

Fault 13 must never have the failover reaction. Its level follows both_bad, and
on the primary both_bad rises from a failover request that meets a distrusted
secondary (see `Failover with a distrusted secondary`_). With the reaction,
fault 13 would hold that request itself, and the controller would switch once
the secondary is trusted again even when the original request has ended. A
commit whose set has bit 5 set in the FAULT_CFG word of fault 13 is therefore
refused with CS_BAD_REACT, whether or not the fault is enabled. The reset set
clears that bit, and the active and LKG sets are loaded only from the reset
set, from a set that passed the commit rules or from each other, so no set in
force ever gives fault 13 the failover reaction.

The reset configuration is:

========  ======  ===  =========================  =============  ==========
Fault     Enable  Sev  Reactions                  cfg_sensitive  Word
========  ======  ===  =========================  =============  ==========
0         1       3    irq                        0              0x00F
1         1       2    irq                        0              0x00D
2         1       1    irq                        0              0x00B
3 to 6    1       2    irq, failover              1              0x12D
7         1       2    irq                        0              0x00D
8         1       1    irq                        1              0x10B
9         1       2    irq                        0              0x00D
10        1       3    irq, nmi                   0              0x01F
11        1       1    irq                        0              0x00B
12        1       3    irq, failover              0              0x02F
13        1       3    irq, nmi                   0              0x01F
14, 15    1       2    irq                        0              0x00D
16 to 23  1       1    irq                        0              0x00B
24        1       3    irq, nmi                   0              0x01F
25        1       3    irq, nmi, safe             0              0x09F
26, 27    1       2    irq                        1              0x10D
28        1       2    irq                        0              0x00D
29 to 63  0       2    none                       0              0x004
========  ======  ===  =========================  =============  ==========

Confirmation, status and reactions
----------------------------------

A confirmation is a rising edge of an enabled fault input (input AND enable)
between two clk_ref cycles. A confirmation belongs to the clk_ref cycle that
begins at the edge that sets its status bit. Enabling a fault whose input is high
therefore confirms it. A confirmation sets the fault's sticky status bit in FAULT_STATUS
and writes the log, even when the status bit is already set, so a flapping fault
is logged at every confirmation.

Software clears a status bit by writing 1 to it (W1C). The write is ignored, and
not remembered, for a fault whose input level is still high, whether the fault
is enabled or not. It also loses against a confirmation of the same fault that
it meets, including the confirmation of a one-cycle pulse whose level is already
low again, so software writes again later. Reactions and error_out follow the
status bits with the reaction and severity fields of the set in force, and never
look at the enable bit. A status bit therefore stays set, and keeps its
reactions, when its fault is disabled later, while a disabled fault produces no
new confirmation and no failover request.

============  ==============================================================
Output        Behaviour
============  ==============================================================
irq           High while a status bit with reaction irq is set
nmi           High while a status bit with reaction nmi is set
reset_req     High while a status bit with reaction reset is set
safe_state    Set by a status bit with reaction safe, cleared only by clk_ref reset
failover      High while an enabled fault input with reaction failover is high
============  ==============================================================

The failover request follows the live inputs, not the sticky status, so failback
needs no software once the cause has cleared. The detector's hysteresis keeps a
flapping primary from toggling it.

The status bit is set, and irq, nmi, reset_req and safe_state change, at the
first clk_ref edge that samples the risen input, which is within 2 clk_ref
cycles of the rise. The failover request reaches the bundle of the following
tick. For fault_in the synchronizer adds two edges, so the status bit is set at
the second clk_ref edge after the first edge that samples the pin high.

error_out
---------

error_out toggles every ERR_OUT.period clk_ref cycles (reset 25,000, a 1 kHz
square wave) while no status bit of a fault with severity ERR_OUT.sev or higher
(reset 2) is set. On an edge at which such a status bit is set, the confirming
edge included, error_out holds its level and its count restarts from zero. On
every other edge the count advances, and error_out toggles on the edge at which
the count reaches ERR_OUT.period. So after the last such status bit is cleared,
the first toggle comes ERR_OUT.period edges later, counting the clearing edge. A
load that shortens the period below the present count makes error_out toggle on
the next edge. error_out is low after a clk_ref reset. A lockstep mismatch of
the fault core freezes error_out and sets safe_state directly.

Fault log
---------

The log holds 16 entries. An entry is written in every clk_ref cycle in which at
least one confirmation happens, one cycle after the confirmation. It holds the
64-bit vector of the faults that confirmed in that cycle, the nanosecond part of
secondary(k), where k is the tick at whose edge the status bits were set, and an
8-bit sequence number. Simultaneous confirmations
therefore share one entry and one exact timestamp.

The sequence number starts at zero after a clk_ref reset and increments with
every entry stored. When the log is full, a new entry is dropped, no sequence
number is used, and the saturating 8-bit overflow count in LOG_STATUS rises.

Software reads an entry by writing its position to LOG_INDEX (0 is the oldest
entry) and reading LOG_VEC, LOG_TIME and LOG_SEQ. A position at or above the
entry count reads as zero. Writing 1 to LOG_RETIRE bit 0 removes the oldest
entry, and the remaining ones move up by one position. A retire of an empty log
has no effect. New entries are added behind the existing ones, so the reads of
one entry stay consistent unless a retire comes between them. No read has a side
effect. The overflow count is cleared only by a clk_ref reset.


Network time input and vote
===========================

With two timers the block can only tell that they disagree, and it blames
clk_sys. The network time of the SoC's PTP hardware clock is a third clock that
lets the block tell which of the two is the odd one out. It never drives the
output. Its epoch is the grandmaster's, and steps and slews of our timebase
never reach it, so the vote compares how fast the three clocks run and never
where a timer stands.

Network samples
---------------

clk_net synchronizes the Gray tick count of clk_ref. At every snapshot tick (a
tick number that is a multiple of 16) it captures net_sec, net_nsec and
net_valid together with the tick number and hands them to clk_ref, which reads
them while they are held for the next 16 ticks. The time captured is that of a
clk_net edge 2 to 4 clk_net cycles after the clk_ref edge of the tick, so one
sample carries up to one clk_net period of noise. The sample of a slot-boundary
tick is in clk_ref by tick position 8 of the slot at 100 MHz. A sample is never
invented or repeated, also across resets of clk_net or clk_ref:

* A capture made before or during a clk_ref reset is dropped. A flag change seen
  in the first 3 clk_ref cycles after the reset is taken as the starting value
  and presents no sample.
* After a clk_net reset, clk_net captures again only after it has seen the tick
  count step twice. A snapshot tick within 2 ticks of the release of rst_net_n
  is never sampled, and one from 3 clk_net cycles plus 3 ticks after it always
  is.
* A sample is presented only if its tick is 1 to 7 ticks old and differs from
  the last one presented, so a leftover capture is dropped even when a clk_net
  reset was not seen.

clk_net is declared lost when its activity code is unchanged between two
consecutive clk_ref samples, which happens within 4 clk_ref cycles of clk_net
stopping. From 100 to 250 MHz, with clk_ref up to 3% off, a running clk_net is
never declared lost while its logic runs. A clk_net reset holds the activity
code, so while rst_net_n is low clk_net is declared lost as well as in reset
(NET_STATUS shows both), even if the clock itself runs. Both are network events
and raise fault 28, so the state and the faults are the same either way. clk_ref
also sees the rst_net_n pin through its own synchronizer, so a clk_net reset is
seen while clk_net is stopped, and net_valid through two stages.

Slot deviations
---------------

At every slot boundary the network checks form two slot deviations in whole
nanoseconds, from clock counts and never from timer values:

* NR, the network time elapsed over the slot minus 1,024 times the secondary
  increment SEC_INC
* PN, the slot's clk_sys cycle count times the primary increment PRI_INC,
  minus the network time elapsed.

A clk_ref running fast makes NR negative, a clk_sys running fast makes PN
positive, and a network clock running fast makes NR positive and PN negative.
Steps, slews, re-phase loads and reseeds of our timers never enter NR or PN.
The increments are those of the active set in force during the slot, never the
slewed one. The cycle count is the difference of the counts of the two
boundary snapshots, as the detector measures it. The fractions of both products
are carried from slot to slot, so the sum of the slot deviations over any run of
slots is exact.

The network time of a sample is its time minus NET_CTRL.latency nanoseconds.
The elapsed time is formed on differences. With dsec the difference of the
seconds and dnsec that of the nanoseconds, the elapsed time is dnsec when dsec
is 0 and dnsec + 10^9 when dsec is 1. Any other dsec saturates both slot
deviations, with the sign of the error, and every slot deviation is saturated to
+-(2^24 - 1) ns, so the 32-bit window sums never overflow.

A slot contributes zero to a deviation when:

* the boundary sample at either end is missing or was captured with net_valid
  low
* net_valid was low, clk_net was lost or clk_net was in reset at any time in
  the slot
* for PN only, the detector does not count the slot (a clk_sys or clk_ref event,
  see `Slot arithmetic`_). A re-phase is no such event, so its slot counts for
  PN. NR does not involve clk_sys, so such a
  slot still counts for NR, and a clk_ref stall or reset leaves it out through
  the reload of the active set, which counts as a network event for the slot
* the network checks were restarted at any time from its start boundary to its
  evaluation
* a load at its end changed NET_CTRL.latency, PRI_INC or SEC_INC.

Network checks
--------------

NR and PN each have the three checks of the detector, on the detector's windows
(DET_WIN) and with the detector's N-of-M (DET_NOFM), so the vote always compares
like with like. The fast and slow values are running-sum differences over the
window, taken from a 64-entry history of each deviation. The phase value is the
leaky sum of the slot deviations, formed as the detector forms its own, with the
leak NET_PHASE_LEAK in Q8.8 ns per slot. Thresholds and leak are in
nanoseconds. Their reset values are the detector's converted at the nominal
clk_sys period (2.778 ns).

=====  ===========  ======  =======  =====  =====
Check  Window       ON      OFF      N      M
=====  ===========  ======  =======  =====  =====
Fast   2^12 ticks   206 ns  103 ns   2      3
Slow   2^16 ticks   261 ns  167 ns   2      3
Phase  leaky sum    711 ns  356 ns   1      1
=====  ===========  ======  =======  =====  =====

Each check confirms and clears by the rules of `Checks, hysteresis and
confirmation`_. The network checks evaluate in the same clk_ref cycles as the
detector, so the vote has this slot's NR and PN values when a detector level of
this slot rises. They evaluate only while the network source is not off. A
restart of the network checks clears the sums, histories, phase values and
confirmations.

Episodes and blame
------------------

The vote decides whom each episode of a primary-reference check blames. An
episode of fast, slow or phase (faults 3 to 5) or of the cross-check band
(fault 6) lasts while the check's level is high.

A detector episode is decided in the clk_ref cycle in which its level rises. It
blames the reference when the network source is admitted and the NR value of
the same kind for the same slot is larger than the PN value, both taken as
magnitudes. It blames the primary otherwise. No threshold applies here, because
the detector has already seen a deviation, and at a slow confirmation the
in-tolerance offset of the two healthy clocks can fill part of the window, so
NR can still be below its OFF threshold. The gated fault rises in the same cycle as the detector's level, so
the vote adds nothing to the failover path.

A band episode usually starts inside a slot, before any network window has seen
the cause, and a 300 ppm deviation reaches a narrow band long before a network
window value passes its threshold. A band episode is therefore judged on values
that remove the in-tolerance offset of the healthy clocks. At every evaluation
we form, for each series (NR and PN) from its fast value F, slow value S and
phase value P:

* the rate change ``R = F - (S >>> h)``, the fast value minus the slow value
  scaled down to the length of the fast window. Here h is ``Ws - Wf``, or zero
  when the slow window is not the longer one, with Wf and Ws the fast and slow
  windows of DET_WIN bounded as the detector bounds them, and >>> is an
  arithmetic shift that rounds towards minus infinity.

A series shows a deviation when any of these holds:

* ``|R| > 14 + (14 >> h)`` ns
* the common rate change ``C = R(NR) + R(PN)`` has ``|C| > 16 + (16 >> h)`` ns
  and ``|R|`` of this series is larger than that of the other
* ``|P| > 14`` ns
* ``|S|`` is above the slow OFF threshold.

The vote decides a band episode as follows:

* A band episode that rises while the network source is not admitted blames the
  primary at once, as in release 1.0.
* At the rise, while the network source is admitted, the values of the last
  evaluation decide the episode if exactly one series shows a deviation. It
  blames the reference if that series is NR and the primary if it is PN.
* Otherwise the next evaluation decides it. It blames the reference if NR shows
  a deviation and PN does not, and the primary otherwise.
* When the band level falls before the decision, the episode is decided in the
  cycle of the fall by the rule of the next evaluation, applied to the values
  of the last evaluation (including one in that cycle). Its fault, 6 or 26, is
  high in that cycle only and is confirmed and logged like any other.
* In the first cycle before the decision in which the network source is no
  longer admitted, the episode blames the primary, also when its level falls in
  that cycle, because the restart of the network checks clears the values.

The next evaluation comes at most one slot and 16 clk_ref cycles after the
rise, so every band episode is decided within that time. Until the decision
neither its fault nor fault 26 is high.
A decision between evaluations uses the slow OFF threshold and windows that the
vote uses at that time (`Configuration`_), so after a load they are those of the
new set once the evaluation of the load slot has passed.

The figures behind the rule are these. A network sample carries up to one
clk_net period of noise, at most 10 ns from 100 MHz on. F, R and P each take the
difference of two samples, and PN also that of two clk_sys counts, so on a
healthy series they stay within one clk_net period, one clk_sys period (about
3 ns) and 1 ns of rounding, below 14 ns. The scaled slow value adds its own
share of the noise to R, hence the ``14 >> h`` term. With the healthy clocks up to 100 ppm apart, F
carries up to 8.2 ns of offset over a 4-slot window and S the same per 4 slots,
so the offset cancels in R. It never passes the leak of P (NET_PHASE_LEAK, about
203 ppm or 4.16 ns per slot) nor the slow OFF threshold (131 ns over the 64-slot
window against 167 ns).

NR and PN are formed from the same network times, so the sample noise enters
them with opposite signs and C is free of it. C is the rate change of clk_sys
against clk_ref, with only the clk_sys count quantization and the rounding of
the shifts, about 5 ns. When one clock moves, the series that carries C has the
larger R unless the sample noise exceeds half of C. A 300 ppm step adds 6.1 ns
per slot to one series, so once it fills the fast window R and C are about
24.6 ns, less 0.4 ns for every slot of the step already in the slow window. The
sample noise alone can pull R below its floor, but it cannot make the other
series the larger one while C is above 2 clk_net periods. P grows by about 2 ns
per slot at 300 ppm, and S passes its OFF threshold after some 50 slots, so P
and S carry the evidence when the band rises long after the onset and R has
faded.

For example, clk_ref going 0.5% fast at tick 10 of a slot reaches a 50 ns band
near tick 560 of the same slot. The last evaluation shows nothing, so the
episode waits for the next one, about 470 cycles later, where R and P of NR are
about 100 ns and PN shows only its noise, and the reference is blamed. A
corrupted timer value moves the phase and no clock rate. C stays within the
quantization, neither series shows a deviation, and the episode blames the
primary at the next evaluation.

A band-first episode of a clk_sys deviation is blamed right in any case, because
an episode without evidence blames the primary. One of a clk_ref deviation is
blamed right only if the values it is decided on carry the deviation. At 0.5%
they do from the first evaluation after the onset, and the offset leaves the
band by 1.6 ns per pair, more than the 1.4 ns of pair noise, so the level stays
high until the next evaluation. A 300 ppm step moves the offset by only 0.1 ns
per pair. At the band edge the level can then rise and fall again within a few
pairs, and the episode is decided on the evaluation before the rise.

R and C carry a 300 ppm step only once it has run for about 4 slots (the fast
window at the reset DET_WIN). A step from a healthy +50 ppm to +300 ppm is only
250 ppm, for which C reaches about 20 ns against its 17 ns floor. From about 10
slots on the step fades into the slow window, while P and S pass their limits
only some 15 to 50 slots after the onset. The band must therefore not rise
before the deviation has run for about 4 slots, counted to the evaluation
before the rise. With the servo off the offset grows by 6.1 ns per slot at 300
ppm, which asks for a band of at least 30 ns. Where the band rises later, R, C
and P of a 250 ppm step stay close to their floors until P or S passes its
limit, so the sample noise can still hide it. With the servo on, the servo
takes up to 200 ppm of the step, and the band rises later (7 to 19 slots after
the onset at 30 ns, 10 to 29 slots at 40 ns).

At the reset band of 500 ns (XC_BAND) a 0.5% step reaches the band about 5
slots after the onset, and a 300 ppm step with the servo off some 80 slots
after it. The detector confirms both first, so such a deviation opens a
detector episode, and a band episode that follows it is decided on values far
above their floors.

=========  ===============================================================
Blamed     Effect while the episode lasts
=========  ===============================================================
Primary    Fault 3, 4, 5 or 6 is high, with its reactions (failover at reset)
Reference  Fault 26 is high instead, the secondary is distrusted, and band
           excursions do not reach the failover controller
=========  ===============================================================

A reference blame can move to the primary while its episode lasts, once and
in that direction only. It moves at a network evaluation while the network
source is admitted, if for one of the three kinds (fast, slow, phase) the PN
check is confirmed, the NR check is not, and the PN value is larger than the
NR value, both taken as magnitudes. Every episode blamed on the reference moves, and
an episode decided in that cycle is decided on the primary, so the secondary
is trusted again from that cycle on. The episode's own fault (3, 4, 5 or 6) is
then high in place of fault 26, and it is confirmed and logged like any other
rise, with its reactions.

The evidence must be a confirmed PN check, because PN involves no clk_ref. It
stays within the healthy offset during a reference fault, and also at its
tail, when the NR windows drain while the detector's level is still held by
its hysteresis. A fading NR alone would turn every reference fault into a
failover onto the secondary at its end. A network fault confirms NR and PN of
the same kind together, so a kind whose NR check is confirmed gives no
evidence. A primary blame never moves, because
its failover may already have taken place, and a reference blame would then
fail back onto the blamed primary.

Otherwise a blame is held for the whole episode, through an exclusion of the
network source, a commit that disables the vote, a clk_net reset and any load.
No blame moves while the network source is not admitted, as there is then no
third clock to tell. Note that qualify cannot complete while clk_sys deviates,
because PN stays above its ON threshold, so a clk_sys deviation inside a
reference-blamed episode that has lost the network source is failed over only
when the episode ends. A confirmation in the cycle of a load is voted with the
state and thresholds of before the load, as it is judged by the old set. While
any episode blamed on the reference is open, the secondary is distrusted. While
any episode blamed on the primary is open, the primary is blamed. Every
episode raises its fault or fault 26 before it ends, and raises both only if
its blame moved, fault 26 first.

The move bounds the failover of a clk_sys deviation that starts inside a
reference-blamed episode, once the reference deviation has ended. PN runs on
the detector's windows, thresholds and N-of-M and sees the same deviation, so
its check confirms at about the evaluation at which the detector would. The NR
window of that kind is free of the reference deviation once it starts after
the onset, and its check clears M evaluations later. With the reset windows,
thresholds and N-of-M:

* At 0.5% (102.4 ns per slot) PN fast is above its ON threshold (206 ns) by
  the fourth evaluation after the onset and again at the fifth, so it is
  confirmed by the fifth. From the fifth on the fast window starts after the
  onset, so NR fast holds only the healthy offset and the sample noise, some
  20 ns, and its check is clear by the seventh. The blame moves within 7
  slots and 16 clk_ref cycles (143.7 us) of the onset, and the failover
  follows within 32 clk_sys cycles, inside the 164 us of the requirement.
* At 300 ppm (6.1 ns per slot) PN slow is confirmed about 45 slots after the
  onset, as the detector's slow check. The slow window is free of the
  reference deviation from the 65th evaluation after the onset, NR slow is then
  at most 131 ns, below its OFF threshold and below PN slow, and its check is
  clear by the 67th. The blame moves within 67 slots (1.37 ms) of the onset,
  inside 2.62 ms.

For example, clk_ref runs 0.6% fast for 6 slots from a slot boundary, which
opens a fast episode blamed on the reference. Half a slot after clk_ref is
back at its nominal rate, clk_sys runs 0.6% slow, so the detector's fast level
stays high. PN fast is confirmed at the fourth evaluation after the clk_sys
onset. NR fast drains by 123 ns per slot and is below its OFF threshold from
that evaluation on, so its check clears at the sixth, where fault 3 rises and
fault 26 falls, 113 us after the onset. The secondary
has been rebased onto the output at every snapshot pair since the rise, so it
is within one pair interval of the primary's deviation (about 2 ns) of the
output, and the failover takes that up into the output offset without a step.
The servo has held its trim since the rise and enters holdover as at any
failover.

Admission
---------

The network source takes part in the vote only once it has shown that it agrees
with the primary and the reference.

=========  ================================================================
State      Meaning and exit
=========  ================================================================
off        NET_CTRL.enable is 0 in the active set. A load that enables it
           goes to qualify
qualify    The network checks run. After 2^(W-10) consecutive evaluations
           of counted slots in which no NR or PN check was above its ON
           threshold, it goes to admitted (W the slow window). An evaluation
           above an ON threshold restarts the count
admitted   The vote uses NR and PN
excluded   The network source was blamed. A load of a set with
           NET_CTRL.rearm set, or net_valid falling and rising again, goes to
           qualify
=========  ================================================================

A network event is any of: clk_net lost, clk_net in reset, net_valid low, or a
boundary sample missing at an evaluation. In qualify and admitted a network
event returns the state to the start of qualify and restarts the network checks,
and they stay restarted while the event lasts. In excluded a network event keeps
the state. A load that disables the vote goes to off from every state, and the
open episodes keep their blame. Every entry to qualify restarts the network
checks.

The network source is blamed when, while it is admitted, for some kind the NR
check and the PN check of that kind are both confirmed while the
primary-reference check of that kind (fault 3, 4 or 5) is low. The state then
goes to excluded. In qualify the network checks only decide the qualify count.

======  ================================================================
Fault   Level
======  ================================================================
26      An episode blamed on the reference is open
27      The network source is excluded
28      The state is not off and clk_net is lost, clk_net is in reset,
        net_valid is low, or the last evaluation since the state left off
        found its boundary sample missing
======  ================================================================

Fault 28 is not configuration-sensitive, because no setting causes it. A PTP
step inside a grace period (with net_valid low around it, as the integrator must
do) therefore rolls nothing back.

Failover with a distrusted secondary
------------------------------------

The secondary-distrusted level and the primary-blamed level cross to clk_sys in
the tick bundle, and the failover controller acts on them:

* On the primary, the controller does not switch to a distrusted secondary. A
  failover request or a clk_sys fault with the failover reaction that meets a
  distrusted secondary leaves the output on the primary, drops tb_valid and
  raises fault 13 while both last. If the request is still high when the
  secondary is trusted again, the switch happens then. Fault 13 itself never
  requests a failover, because a commit refuses it the failover reaction (see
  `Fault configuration`_).
* A manual switch to the secondary or a commit that selects it waits until the
  secondary is trusted.
* On the secondary with the secondary distrusted and the primary not blamed,
  the controller cancels a pending re-phase and the lockout and fails back at
  once. The output offset takes up output minus primary and decays at the slew
  rate, so the output never steps.
* On the secondary with the primary also blamed, both sources are distrusted as
  in `Both sources distrusted`_.
* A re-phase never reloads the primary while the secondary is distrusted.

In the first case and the fourth, tb_time keeps running on its source and only
tb_valid is low (tb_status.both_bad set). The output freezes only where a
source stops, as in `Both sources distrusted`_.

While the secondary is distrusted the servo holds its trim and integrator. While
it is distrusted and the output is on the primary, the secondary is rebased onto
the output time of every snapshot pair with a usable source (src_valid set and
src_stale clear), with the arithmetic of a seed, but its valid stays high and a
running slew goes on. A pair that reseeds the secondary does not rebase it as
well, and a pair that the step rule of `Secondary timer`_ skips does not rebase
it either. The secondary therefore never strays from the output by more than one pair
interval of the crystal's deviation (1.6 ns at 0.5%). A clk_sys reset, which
loads the primary from the tick bundle, then resumes close to the time before
the reset (see `Resets`_).

Configuration
-------------

NET_CTRL holds the enable, the re-arm command and the latency compensation.
The network thresholds and leak are in NET_FAST_THR, NET_SLOW_THR,
NET_PHASE_THR and NET_PHASE_LEAK. They belong to the configuration set, are
validated at a commit like the detector's thresholds and load at a slot
boundary like them. The evaluation at the load slot (position 12 after the
boundary of the load) still uses the set before the load, for the network
checks, the band decision and the count of qualify alike, and later evaluations
use the new set. The confirmation histories are kept. NET_CTRL.rearm acts at every load of a set
in which it is set, so software sets it for one commit and clears it in the
next. A load that enables the vote starts qualify and changes no open episode.

Resets
------

A clk_net reset alone restarts the clk_net logic. While the network source is
not off, the reset is a network event: fault 28 rises and the state returns to
qualify, except in excluded. No sample captured before the reset is used after
it. The APB port, the output and the other domains are not affected.

A clk_ref reset or stall must not forget a blame. The admission state is
therefore kept in clk_sys from every bundle that carries it, and clk_ref reloads
it with the active set after its reset or stall (off if the reloaded set
disables the vote, qualify if the kept state is off and the set enables it). The
reset or stall itself drops boundary samples and can stop the activity code for a
sample, so a lost clk_net is no network event until two evaluations have passed
after the reload, and neither is a boundary sample missing at those two
evaluations. The episodes that open afterwards are voted as before. The failover controller holds
the secondary-distrusted and the primary-blamed levels across a clk_ref reset or
stall for the same slow window for which it holds the failover request, and
through any further outage that begins inside that window (see `clk_ref
outages`_), so that it neither selects a blamed secondary nor falls back onto a
blamed primary while clk_ref has not voted again. A clk_sys reset alone clears the kept
copy until the next bundle.

A clk_sys reset during a reference blame loads the primary from a secondary
that was last rebased onto the output at a snapshot tick j before the reset.
From the edge of tick j to the edge of the tick k whose bundle the load takes,
the secondary runs with its own rate error d, the crystal's deviation less the
trim that the servo holds. The source time of tick j and the secondary time of
tick k are each taken 2 to 3 clk_sys cycles after the edge, while ``lat``
stands for 2.5 cycles, so the two observations add at most one clk_sys period T.
The output therefore resumes within::

    |d| * (t_k - t_j) + T

of the time before the reset plus the time elapsed, with t_j and t_k the times
of the two edges. Tick j is one of the last two snapshot ticks before the reset
begins, because the pair of a snapshot taken just before the reset may not
reach clk_ref. Tick k is the first tick whose edge follows the first clk_sys
edge out of reset, because the tick observed before it never loads (see
`Primary timer`_), and clk_sys leaves reset at most two cycles after the pin
rises. For example, with clk_ref 0.5% slow (ticks
of 20.1 ns), the trim held at zero and a reset of 100 ns, t_k - t_j is at most
32 ticks (643.2 ns) plus the reset, two cycles (5.6 ns) and one tick (20.1 ns),
768.9 ns in all, and the output resumes within 3.8 + 2.8 = 6.6 ns
(``make test-top_net_v5_sys_reset``).

Status and counts
-----------------

The ref window shows the network state, the blame of every open episode, the
last NR and PN values of each check and four counts, each 16 bits, saturating
and cleared only by the clk_ref reset: primary blames (episodes decided on the
primary and blames moved to it), reference blames (episodes decided on the
reference), network blames (entries to excluded) and network losses (rises of
fault 28). An episode whose blame moved counts once in each of the first two.

===========  =======  ================================================================
Register     Bits     Field
===========  =======  ================================================================
NET_STATUS   1:0      Admission state (0 off, 1 qualify, 2 admitted, 3 excluded)
\            2        net_valid as synchronized in clk_ref
\            3        clk_net lost
\            4        clk_net in reset
\            5        Secondary distrusted
\            6        A band decision is pending
\            7        Fault 28 level
\            11:8     Episode open (fast, slow, phase, band)
\            15:12    Episode blamed on the reference (same order), 0 while it is
                      pending or blamed on the primary
\            18:16    NR checks confirmed (fast, slow, phase)
\            21:19    PN checks confirmed (fast, slow, phase)
VOTE_BLAMES  15:0     Primary blames
\            31:16    Reference blames
VOTE_NET     15:0     Network blames
\            31:16    Network losses
===========  =======  ================================================================

Without EN_NET the network ports are ignored, faults 26 to 28 are tied low, the
NET words of the three sets and the network window registers read as zero, and
every episode blames the primary at once. A write to the NET words is ignored
without an error, and a locked or unprivileged write to them ends with PSLVERR
and raises fault 11, as for every shadow register.


Register interface
==================

The register unit is a 32-bit APB4 completer on clk_sys with a 12-bit byte
address. Registers are word-aligned, and an access with paddr bits 1:0 not zero
ends with PSLVERR like an unmapped one.

Wait states
-----------

Registers in clk_sys complete with no wait state. A read of a clk_sys register
returns the value that the register holds in the setup cycle of the transfer.
The one exception to the rule of no wait state is a write of CTRL.commit right
after a write of PRI_INC_LO, PRI_INC_HI or SLEW_RATE, which takes one wait state
(see `Configuration commit`_). Registers in the ref window
(0xA00 to 0xAFC) are served by clk_ref through a request and acknowledge
crossing. PREADY stays low until the answer returns, which normally takes about
20 to 30 clk_sys cycles at nominal clocks. The access ends with PSLVERR and a
read value of zero:

* when REF_TIMEOUT clk_sys cycles (reset 64) have passed since its access phase
  began without an answer, or after one wait state for a REF_TIMEOUT of 0 or 1
  (see REF_TIMEOUT in `Field layouts of clk_sys registers`_)
* at once, without a wait state, while clk_sys sees clk_ref in reset or the
  clk_ref lost flag is set (the flag is sticky until software clears SYS_FAULT
  bit 0)
* at once when clk_ref enters reset or is declared lost during the wait.

A write that ends with PSLVERR without an answer, after a timeout of 2 cycles or
more or because clk_ref entered reset or was declared lost during the wait, may
or may not have taken effect, and clk_ref can still serve it once after it
ended. It never takes effect after a clk_ref reset that followed its request.
SYS_FAULT bit 6 is set after every timeout. A late answer is recognised
by its toggle parity and dropped. The next ref-window access first waits, within
its own timeout, for that late answer before its request is sent.

An answer is never mistaken across a reset of either domain, and clk_ref
serves each request at most once. The request is a code of a toggle and a live
bit, and clk_ref answers with the code it took last. clk_sys changes the code
only after the previous one has been answered, and each access flips the
toggle. clk_ref serves a live code only when it follows a live code. It keeps
taking the request through its own reset and answers every live code it takes
there with an error and without serving it, because that request can be older
than the reset (clk_sys may have been stopped over the whole reset). The answer
data are held in clk_ref registers that the clk_ref reset does not clear, so an
answer carries the data of its own request. An access in flight when clk_ref
enters reset therefore ends either with the answer clk_ref gave before the
reset or with PSLVERR and read data zero, and a write in flight does not take
effect after the reset. It never ends OKAY with a value clk_ref did not send for
it. An access is in flight from the first clk_sys edge of its access phase, at
which clk_sys sends its request. A transfer whose access phase no clk_sys edge
has sampled before a clk_ref reset, because clk_sys was stopped, takes place
after that reset and is served as any access after it. For example, a read of
REF_SCRATCH then returns the reset value, and a write takes effect once.

A clk_sys reset returns the code to zero. Once clk_ref has answered the zero
code, clk_sys raises the live bit without an access and waits for that answer
as well, so the first ref-window access after a clk_sys reset waits for two
answers.

The lock, PPROT and PSTRB rules are checked in clk_sys, so a ref-window access
that breaks one of them ends with PSLVERR without a wait state and never reaches
clk_ref. An unmapped offset inside the window is answered by clk_ref with an
error after the usual wait.

Reset and the first access
--------------------------

While clk_sys is in reset, PREADY is low and no transfer is accepted. The reset
ends on the second rising edge of clk_sys after rst_sys_n rises, and "the first
cycle after the reset" is the cycle after that edge. A transfer whose setup or
access phase falls before that edge is held with PREADY low and completes with
wait states once the reset has ended, never while the logic is in reset. A
transfer whose setup phase falls in the first cycle after the reset completes
normally, without a wait state and with the reset values of all registers. While
clk_ref is in reset, ref-window accesses end with PSLVERR, and clk_sys registers
work normally.

Unlock sequence
---------------

Configuration writes are protected. The unit is locked after reset. Writing
0xA5C3_0F96 (key 1) and then 0x5A3C_F069 (key 2) to LOCK in two consecutive APB
writes unlocks it. Any other APB write between the two keys, to any address,
relocks it, and a write of key 1 always restarts the sequence. Once unlocked,
the unit stays unlocked across protected writes until a write of any other value
to LOCK or an accepted commit, which both relock it. An accepted commit executes
and then relocks. A refused commit (by validation or CS_BUSY) leaves the lock as
it was. A LOCK write with a partial PSTRB ends with PSLVERR and still relocks,
and any write between the two keys breaks the sequence, erroneous or not. Reads
do not affect the lock.

Every write is protected except writes to LOCK, SYS_FAULT and HEARTBEAT. The
protected writes include every shadow register, CTRL, OP_AMOUNT_LO and _HI,
OP_CTRL, SYS_IRQ_EN, COMMIT_TIMEOUT, REF_TIMEOUT and every ref-window register.
Writing key 1 while the unit is unlocked relocks it with key 1 seen.

Errors
------

A transfer ends with PSLVERR in any of these cases. An erroneous write changes
nothing except the side effects listed. An unprivileged write raises fault 11
whatever else applies, while a protected write in the locked state raises it only
when the address is mapped and writable. In the ref window the writable offsets
are FAULT_STATUS_LO, FAULT_STATUS_HI, LOG_INDEX, LOG_RETIRE, SERVO_TRIM and
REF_SCRATCH, so a locked write to any other window offset ends with PSLVERR
without raising fault 11.

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Case
     - Also
   * - Read or write of an unmapped or misaligned address
     - \-
   * - Write with PPROT[0] = 0 to any address except LOCK
     - Fault 11 (SYS_FAULT bit 1)
   * - Write to a read-only register
     - \-
   * - Protected write while locked
     - Fault 11 (SYS_FAULT bit 1)
   * - Write with PSTRB other than 0xF to a command register (CTRL, OP_CTRL,
       HEARTBEAT), SYS_FAULT or a ref-window register
     - \-
   * - Write with PSTRB other than 0xF to LOCK
     - Relocks the unit
   * - Any erroneous write between the two keys of the unlock sequence
     - Breaks the sequence and relocks the unit
   * - Shadow write while a commit is pending
     - \-
   * - Commit refused by validation, or written while another is pending
     - STATUS.commit_status, SYS_FAULT bit 4
   * - CTRL write with both switch_secondary and switch_primary set
     - \-
   * - Timebase operation refused (value, kind 3, or clk_ref in reset)
     - OP_STATUS.refused, and SYS_FAULT bit 3 for a step
   * - Timebase operation while OP_STATUS.busy is set
     - \-
   * - Ref-window access while clk_ref is in reset or the clk_ref lost flag is
       set, or after the timeout
     - Read data zero, SYS_FAULT bit 6 on a timeout
   * - Ref-window access to an unmapped window offset or a write to a read-only
       window register (answered by clk_ref)
     - Read data zero

PPROT[1] and PPROT[2] are ignored, and reads are allowed at any privilege. A
write with a partial PSTRB to a shadow register, OP_AMOUNT or another read-write
clk_sys register merges the enabled bytes, and a PSTRB of zero is a write that
changes nothing. Reserved bits read as zero and ignore
writes. Reading a write-only command register returns zero.


Register map
============

Control and status (clk_sys)
----------------------------

======  ==============  ======  ====  ==========================================
Offset  Name            Access  Prot  Reset
======  ==============  ======  ====  ==========================================
0x000   ID              RO      \-    0x5754_4231
0x004   BUILD           RO      \-    0x000F_0100 default, 0x0000_0100 minimal
0x008   LOCK            RW      \-    0 (locked)
0x00C   CTRL            WO      yes   \-
0x010   STATUS          RO      \-    0
0x014   SYS_FAULT       W1C     \-    0
0x018   SYS_IRQ_EN      RW      yes   0x0000_0001
0x01C   COMMIT_TIMEOUT  RW      yes   0x0000_0400
0x020   OP_AMOUNT_LO    RW      yes   0
0x024   OP_AMOUNT_HI    RW      yes   0
0x028   OP_CTRL         WO      yes   \-
0x02C   OP_STATUS       RO      \-    0
0x030   TIME_LO         RO      \-    tb_time[31:0]
0x034   TIME_MID        RO      \-    tb_time[63:32]
0x038   TIME_HI         RO      \-    tb_time[95:64]
0x03C   OUT_STATUS      RO      \-    0
0x040   REF_TIMEOUT     RW      yes   0x0000_0040
0x044   HEARTBEAT       WO      \-    \-
======  ==============  ======  ====  ==========================================

Configuration set
-----------------

The configuration exists three times in clk_sys, each register stored with its
bitwise complement: the shadow set that software writes, the active set that the
design uses, and the last-known-good (LKG) set. The shadow set is at the offsets
below, the active set at the offset plus 0x300 and the LKG set at the offset
plus 0x600. Shadow registers are read-write and protected. Active and LKG
registers are read-only. All three reset to the values in the table.

.. list-table::
   :header-rows: 1
   :widths: 10 20 50 20

   * - Shadow
     - Name
     - Fields
     - Reset
   * - 0x100
     - PRI_INC_LO
     - 31:0 primary increment fraction
     - 0xC71C_71C7
   * - 0x104
     - PRI_INC_HI
     - 7:0 primary increment ns
     - 0x0000_0002
   * - 0x108
     - SEC_INC_LO
     - 31:0 secondary increment fraction
     - 0x0000_0000
   * - 0x10C
     - SEC_INC_HI
     - 7:0 secondary increment ns
     - 0x0000_0014
   * - 0x110
     - SLEW_RATE
     - 10:0 rate in 2^-20 units
     - 0x0000_0418
   * - 0x114
     - DET_EXPECT
     - 31:0 expected count per slot, Q16.16
     - 0x1CCC_CCCD
   * - 0x118
     - DET_WIN
     - 4:0 fast W, 12:8 slow W
     - 0x0000_100C
   * - 0x11C
     - DET_FAST_THR
     - 15:0 on, 31:16 off, in counts
     - 0x0025_004A
   * - 0x120
     - DET_SLOW_THR
     - 15:0 on, 31:16 off, in counts
     - 0x003C_005E
   * - 0x124
     - DET_PHASE_THR
     - 15:0 on, 31:16 off, in counts
     - 0x0080_0100
   * - 0x128
     - DET_PHASE_LEAK
     - 15:0 leak per slot, Q8.8 counts
     - 0x0000_0180
   * - 0x12C
     - DET_NOFM
     - 3:0 fast N, 7:4 fast M, 11:8 slow N, 15:12 slow M, 19:16 phase N, 23:20 phase M
     - 0x0011_3232
   * - 0x130
     - LOST_REF
     - 4:0 limit in clk_sys cycles
     - 0x0000_0010
   * - 0x134
     - XC_LATENCY
     - 31:0 latency, Q16.16 ns
     - 0x0006_F1C7
   * - 0x138
     - XC_BAND
     - 31:0 band, Q16.16 ns
     - 0x01F4_0000
   * - 0x13C
     - XC_NOFM
     - 3:0 N, 7:4 M
     - 0x0000_0032
   * - 0x140
     - SERVO_KP
     - 15:0 mantissa, 20:16 shift
     - 0x000A_4000
   * - 0x144
     - SERVO_KI
     - 15:0 mantissa, 20:16 shift
     - 0x000E_4000
   * - 0x148
     - SERVO_CLAMP
     - 31:0 trim limit in 2^-32 ns
     - 0x0106_24DD
   * - 0x14C
     - FO_CTRL
     - 15:0 lockout in slots, 16 sel_secondary
     - 0x0000_0010
   * - 0x150
     - GRACE
     - 15:0 grace period in slots
     - 0x0000_0040
   * - 0x154
     - ERR_OUT
     - 15:0 period in clk_ref cycles, 17:16 sev
     - 0x0002_61A8
   * - 0x158
     - SELFTEST_CTRL
     - 15:0 period in slots, 16 enable
     - 0x0001_0004
   * - 0x15C
     - NET_CTRL
     - 0 enable, 1 rearm, 31:16 latency compensation in ns
     - 0x0014_0000
   * - 0x160
     - NET_FAST_THR
     - 15:0 on, 31:16 off, in ns
     - 0x0067_00CE
   * - 0x164
     - NET_SLOW_THR
     - 15:0 on, 31:16 off, in ns
     - 0x00A7_0105
   * - 0x168
     - NET_PHASE_THR
     - 15:0 on, 31:16 off, in ns
     - 0x0164_02C7
   * - 0x16C
     - NET_PHASE_LEAK
     - 15:0 leak per slot, Q8.8 ns
     - 0x0000_042B
   * - 0x180
     - FRESH[c]
     - Channel c at 0x180 + 12c, see below
     - see below
   * - 0x200
     - FAULT_CFG[n]
     - Fault n at 0x200 + 4n, see `Fault configuration`_
     - see the fault table

Each freshness channel c has three words.

========  ================  =========================================  ===========
Offset    Name              Fields                                     Reset
========  ================  =========================================  ===========
+0        FRESH_MIN[c]      31:0 minimum interval in ns                0
+4        FRESH_MAX[c]      31:0 maximum interval in ns                0xFFFF_FFFF
+8        FRESH_CTRL[c]     0 enable, 1 heartbeat, 2 seq_check,        0x0000_0400
                            15:8 crc_limit
========  ================  =========================================  ===========

Offsets from 0x170 to 0x17C and from 0x1E0 to 0x1FC are unmapped, and so are the
same gaps in the active and LKG sets.

Ref window (clk_ref)
--------------------

These registers live in clk_ref and are reset by the clk_ref reset, to zero
except where the value follows live inputs. Writes are protected and need a full
PSTRB. A write to a read-only register of the window is answered with an error.

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 60

   * - Offset
     - Name
     - Access
     - Fields
   * - 0xA00
     - FAULT_STATUS_LO
     - W1C
     - Sticky status of faults 31:0
   * - 0xA04
     - FAULT_STATUS_HI
     - W1C
     - Sticky status of faults 63:32
   * - 0xA08
     - FAULT_LIVE_LO
     - RO
     - Live inputs of faults 31:0
   * - 0xA0C
     - FAULT_LIVE_HI
     - RO
     - Live inputs of faults 63:32
   * - 0xA10
     - FAULT_REACT
     - RO
     - 0 irq, 1 nmi, 2 failover request, 3 reset_req, 4 safe_state
   * - 0xA14
     - LOG_STATUS
     - RO
     - 4:0 entry count (0 to 16), 15:8 overflow count, 23:16 next sequence number
   * - 0xA18
     - LOG_INDEX
     - RW
     - 3:0 position of the entry shown (reset 0)
   * - 0xA1C
     - LOG_RETIRE
     - WO
     - 0 retire the oldest entry
   * - 0xA20
     - LOG_VEC_LO
     - RO
     - Fault vector 31:0 of the entry shown
   * - 0xA24
     - LOG_VEC_HI
     - RO
     - Fault vector 63:32
   * - 0xA28
     - LOG_TIME_LO
     - RO
     - Secondary time, ns 31:0
   * - 0xA2C
     - LOG_TIME_HI
     - RO
     - Secondary time, ns 63:32
   * - 0xA30
     - LOG_SEQ
     - RO
     - 7:0 sequence number
   * - 0xA40
     - DET_STATUS
     - RO
     - 0 fast fault, 1 slow fault, 2 phase fault, 3 clk_sys lost, 4 clk_sys in
       reset, 5 last evaluated slot was counted, 6 history full (64 evaluations
       since the clk_ref reset), 7 sys_reload presented
   * - 0xA44
     - DET_FAST_VAL
     - RO
     - Last fast window value, signed counts
   * - 0xA48
     - DET_SLOW_VAL
     - RO
     - Last slow window value, signed counts
   * - 0xA4C
     - DET_PHASE_VAL
     - RO
     - Last phase value V_P, signed counts
   * - 0xA50
     - DET_SLOT_DEV
     - RO
     - Last slot deviation, signed counts
   * - 0xA60
     - XC_OFFSET_LO
     - RO
     - Offset bits 31:0 (Q32.16)
   * - 0xA64
     - XC_OFFSET_HI
     - RO
     - Bits 47:32 of the offset of the last XC_OFFSET_LO read, sign-extended to
       32 bits
   * - 0xA68
     - XC_STATUS
     - RO
     - 0 band fault, 1 missing-pair fault, 2 last usable pair outside the band,
       3 pairs are being ignored, 7:4 pairs outside the band among the last M
   * - 0xA70
     - SERVO_TRIM
     - RW
     - Manual trim, signed 2^-32 ns (reset 0)
   * - 0xA78
     - SERVO_TRIM_ACT
     - RO
     - Trim in use by the secondary, signed 2^-32 ns
   * - 0xA74
     - SERVO_STATUS
     - RO
     - See `Discipline servo and holdover`_
   * - 0xA80
     - SELFTEST_STATUS
     - RO
     - See `SELFTEST_STATUS`_
   * - 0xA90
     - SEC_TIME_LO
     - RO
     - Secondary time, fraction
   * - 0xA94
     - SEC_TIME_MID
     - RO
     - Secondary time, ns 31:0
   * - 0xA98
     - SEC_TIME_HI
     - RO
     - Secondary time, ns 63:32
   * - 0xAA0
     - NET_STATUS
     - RO
     - See `Status and counts`_
   * - 0xAA4
     - NET_NR_FAST
     - RO
     - Last fast value of NR, signed ns
   * - 0xAA8
     - NET_NR_SLOW
     - RO
     - Last slow value of NR, signed ns
   * - 0xAAC
     - NET_NR_PHASE
     - RO
     - Last phase value of NR, signed ns
   * - 0xAB0
     - NET_PN_FAST
     - RO
     - Last fast value of PN, signed ns
   * - 0xAB4
     - NET_PN_SLOW
     - RO
     - Last slow value of PN, signed ns
   * - 0xAB8
     - NET_PN_PHASE
     - RO
     - Last phase value of PN, signed ns
   * - 0xABC
     - VOTE_BLAMES
     - RO
     - See `Status and counts`_
   * - 0xAC0
     - VOTE_NET
     - RO
     - See `Status and counts`_
   * - 0xAF0
     - REF_SCRATCH
     - RW
     - 32-bit scratch register (reset 0)

Other offsets in the window are unmapped and end with PSLVERR.

Freshness status (clk_sys)
--------------------------

=============  ===============  ======  ==============================================
Offset         Name             Access  Fields
=============  ===============  ======  ==============================================
0xB00          FRESH_STATUS     RO      Status of the freshness unit, see
                                        `Freshness monitors`_
0xB10 + 4c     FRESH_LAST[c]    RO      Last event of channel c, see
                                        `Freshness monitors`_
=============  ===============  ======  ==============================================

Field layouts of clk_sys registers
----------------------------------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Register
     - Fields
   * - BUILD
     - 15:0 version (0x0100), 16 EN_FRESH, 17 EN_SELFTEST, 18 EN_LOCKSTEP,
       19 EN_NET
   * - LOCK (read)
     - 0 unlocked, 1 key 1 seen
   * - CTRL
     - 0 commit, 1 switch_secondary, 2 switch_primary. A commit and one switch
       bit can be written together, and both take effect unless the write ends
       with PSLVERR.
   * - STATUS
     - 3:0 commit_status, 4 commit pending, 5 last commit applied by the
       timeout, 6 clk_ref in reset, 7 clk_ref lost (sticky, see SYS_FAULT bit 0),
       8 unlocked
   * - SYS_FAULT, SYS_IRQ_EN
     - 0 clk_ref lost, 1 access violation, 2 register integrity, 3 step refused,
       4 commit refused, 5 commit applied by the timeout, 6 ref-window timeout,
       7 rollback
   * - COMMIT_TIMEOUT
     - 15:0 clk_sys cycles
   * - OP_AMOUNT_HI:LO
     - Signed 64-bit amount in ns
   * - OP_CTRL
     - 1:0 kind (1 step, 2 slew)
   * - OP_STATUS
     - 0 busy, 1 refused, 2 applied, 3 aborted, 5:4 kind of the last accepted
       operation
   * - OUT_STATUS
     - 5:0 tb_status, 8 tb_valid
   * - REF_TIMEOUT
     - 15:0 clk_sys cycles that a ref-window access waits for its answer. A
       value of 0 acts as 1. With either value no request is sent to clk_ref,
       and the access ends with PSLVERR and read data zero in the cycle after
       its access phase began (exactly one wait state), whether clk_ref runs or
       not, so a write has no effect. An access that `Wait states`_ ends at once
       still ends without a wait state.
   * - HEARTBEAT
     - 7:0 one heartbeat event per channel written with 1

SYS_FAULT collects events of clk_sys. Each bit is set by its event, stays set
until software writes 1 to it, and an event in the same cycle as the write wins.
Bit 2 is set again in every cycle while a complement mismatch persists. sys_irq
is high while any bit of SYS_FAULT AND SYS_IRQ_EN is set.

The clk_ref lost flag is sticky. SYS_FAULT bit 0 and STATUS bit 7 both read this
one flag, so they never disagree. It is set when clk_sys declares clk_ref lost
and is cleared only by writing 1 to SYS_FAULT bit 0. The declaration wins over
the write in every cycle it lasts, so a write of 1 while clk_ref is still
declared lost leaves the flag set and is not remembered. For example, software
that writes 1 to SYS_FAULT bit 0 during a clk_ref stall still reads the flag set
in both registers, clears it with another write after clk_ref runs again, and
finds it set again after the next loss.
Besides fault 1, only the ref window uses the flag. While it is set every
ref-window access ends with PSLVERR at once, even after clk_ref runs again. Everything else in this
document that depends on clk_ref being declared lost (tb_valid, both_bad, the
commit timeout, the failover hold) follows the live declaration, which ends at
the next observed tick.

Three clk_sys faults reach the fault unit from the register unit as events (see
`Sys-side faults`_). Fault 1 is raised when the sticky clk_ref lost flag is set,
fault 10 when the complement mismatch of clk_sys begins, and fault 11 at every
access violation. SYS_FAULT bit 1 is the sticky record of the violations for
software and does not feed the fault unit, so every violation is confirmed and
logged whether the bit is set or not.

TIME_LO, TIME_MID and TIME_HI return tb_time of the cycle of the read. To read
the nanoseconds coherently, software reads TIME_HI, TIME_MID and TIME_HI again
and repeats if the two TIME_HI values differ.


Configuration commit
====================

Software writes the shadow set and then writes CTRL.commit. The unit validates
the shadow set at once. A set that fails is refused with PSLVERR, and
STATUS.commit_status gives the first failing rule in this order:

==============  =====  ========================================================
Code            Value  Rule
==============  =====  ========================================================
CS_OK           0      Last commit applied, or none since reset
CS_PENDING      1      A commit is pending (STATUS bit 4 set)
CS_BAD_INC      2      PRI_INC outside 0x02_B0000000 to 0x02_E0000000, or
                       SEC_INC outside 0x13_00000000 to 0x15_00000000
CS_BAD_WINDOW   3      A window W outside 10 to 16, or DET_EXPECT outside
                       0x1770_0000 to 0x2328_0000 (6,000 to 9,000 counts)
CS_BAD_THRESH   4      An ON of zero, an OFF not below its ON (detector, and
                       network checks with EN_NET), XC_BAND zero,
                       FO_CTRL lockout zero, GRACE zero, ERR_OUT period
                       below 2, or SELFTEST_CTRL enabled with a period of zero
CS_BAD_NOFM     5      An N of zero, an N above its M, or an M above 8 (fast,
                       slow, phase and cross-check)
CS_BAD_SLEW     6      SLEW_RATE zero or above 1,048, or a primary slew step of
                       zero (PRI_INC times SLEW_RATE below 2^20)
CS_BAD_LOST     7      LOST_REF outside 10 to 24
CS_BAD_FRESH    8      An enabled channel with FRESH_MIN not below FRESH_MAX or
                       a crc_limit of zero (checked only when EN_FRESH is set)
CS_BAD_SERVO    9      SERVO_CLAMP zero or above 85,899,345 (1,000 ppm of 20 ns)
CS_BUSY         10     Commit written while another is pending
CS_ROLLED_BACK  11     The active set was rolled back to the LKG set
CS_BAD_REACT    12     FAULT_CFG of fault 13 with the failover reaction (bit 5),
                       whether or not fault 13 is enabled
==============  =====  ========================================================

The CS_BAD_REACT rule is checked last, after the CS_BAD_SERVO rule, so a set
that fails another rule as well reads the code of that rule.

Fields without a rule are taken as written. Within the PRI_INC and SEC_INC
ranges no slew step can be zero. A refused commit also sets SYS_FAULT
bit 4.

An accepted commit crosses to clk_ref before it loads. A commit whose CTRL write
completes at least 3 clk_ref cycles before a slot boundary loads at that
boundary. A later one may load at the next boundary.

The slew step rule needs the product of PRI_INC and SLEW_RATE, which takes one
clk_sys cycle more than the other rules. A CTRL write with the commit bit set
that directly follows a write to PRI_INC_LO, PRI_INC_HI or SLEW_RATE, with no
idle cycle between the two transfers, therefore completes with one wait state.
The commit is judged after the wait and sees the set as written. With an idle
cycle between the transfers there is no wait state.

A commit written while another is pending (including one applied by the timeout)
is refused with CS_BUSY before any validation, and the pending commit is not
affected. commit_status then reads CS_BUSY until the pending commit is applied.

Commit timeout
--------------

If clk_ref is stopped (declared lost and not yet running again) or in reset
while a commit is pending, clk_sys counts the consecutive cycles in which this
is true. After COMMIT_TIMEOUT cycles (reset 1,024) it copies the shadow set to
the active set itself and sets STATUS bit 5 and SYS_FAULT bit 5. The commit
stays pending, with the shadow set frozen and commit_status at CS_PENDING, until
clk_ref runs again and loads the same shadow set at a slot boundary with
cfg_load, as for a normal commit. That load clears pending, sets CS_OK and
starts the grace period.

STATUS bit 5 stays set through that load and clears when the next commit is
accepted. A refused commit leaves it alone. SYS_FAULT bit 5 is the sticky event
bit and is cleared by its own W1C, which does not change STATUS bit 5.

Grace period and last-known-good set
------------------------------------

Every commit load at slot boundary S starts a grace period of G = GRACE slots of
the newly loaded set (reset 64), the slots from S to ``S + 1024 * G``. A
confirmation of a fault whose active cfg_sensitive bit is set, in any clk_ref
cycle of slot ``S + 1024 * j`` with j below G except the load cycle itself,
requests a rollback. The rollback loads the LKG set into both domains at the
next slot boundary ``R = S + 1024 * (j + 1)``, which is at most ``S + 1024 *
G``, the same way as a commit (the bundle of tick R carries lkg_load). Every
invalid commit is therefore rolled back within one grace period. If the grace
period ends with no request, the bundle of tick ``S + 1024 * G`` carries
lkg_update instead, and clk_sys copies the active set to the LKG set when it
observes that tick. A rollback at that tick takes priority over the LKG update.

A new commit load during a grace period ends it without an LKG update and
starts a new one. A reload of the active set after a reset or stall leaves a
running grace period alone, and a clk_sys reset seen in clk_ref cancels it. A
GRACE of zero acts like one slot.

The clk_ref cycles of slot ``S + 1024 * j`` are those in which the tick count
is ``S + 1024 * j`` to ``S + 1024 * (j + 1) - 1``. The load cycle is therefore
the first cycle after the edge of tick S, and the last cycle of a slot is the
one whose edge writes the bundle of the next boundary. A confirmation in that
last cycle rolls back at that very boundary. For j = G - 1 the bundle of tick
``S + 1024 * G`` then carries lkg_load in place of lkg_update. A confirmation
in the cycle of tick ``S + 1024 * G`` or later falls after the grace period and
requests no rollback, unless the end of the grace period waits (see `Loads
missed by clk_sys`_).

The input of fault 9 rises in the clk_ref cycle after the confirmation that
requests the rollback and falls at the rollback load, so fault 9 is confirmed
right after the request. After a confirmation in the last cycle of a slot the
rollback load is at the next edge, and the input is high for the one cycle after
it. clk_sys sets SYS_FAULT bit 7 when it observes R, and sets
STATUS.commit_status to CS_ROLLED_BACK unless a commit is pending, in which case
the code stays and the pending commit loads one slot later. A rollback load
starts no grace period. A fault confirmed in the first clk_ref cycle after a
load is judged by the old set and requests no rollback.

Loads missed by clk_sys
-----------------------

The three set loads that the bundle announces (cfg_load, lkg_load and
lkg_update) must reach clk_sys even when it does not observe the announcing
tick, because it was stopped over it. Every announced load therefore also flips
a load generation bit, and the bundle keeps the generation and the kind of the
last announced load until the next one. clk_sys keeps the generation it has
applied and compares it at every tick it observes. Normally the two differ only
at the announcing tick, and clk_sys applies the load in the cycle in which it
observes that tick, as described above. If it missed that tick, it applies the
load at the first tick it observes after the restart, so both domains again
hold the same active and LKG sets.

clk_sys returns the applied generation to clk_ref through a two-stage
synchronizer, and clk_ref makes no further announced load until it has seen it,
which takes about 3 clk_ref cycles after the tick. Because announced loads are a
slot apart, this changes nothing in normal operation. A commit load, rollback or
LKG update that falls due while clk_sys has not yet taken the previous load (it
is stopped, or in reset before clk_ref sees the reset) waits for a later slot
boundary. One that falls due while clk_ref sees a clk_sys reset is not announced
at all, because both domains then return to the reset set. A grace period whose
end waits this way stays open, and a confirmation in the extra slots requests a
rollback as within the grace period.

A clk_sys reset returns both generations to zero, since clk_ref follows the
reset with its own generation. A clk_ref reset returns the generation of clk_ref
to zero, and clk_sys takes it at the next tick it observes without any load.


Timebase operations
===================

Software changes the time with a step or a slew. It writes the signed amount in
ns to OP_AMOUNT and then the kind to OP_CTRL (1 step, 2 slew). Both timers apply
the operation at the same reference tick, so the cross-check sees no offset from
it.

An accepted operation sets OP_STATUS.busy, clears refused, applied and aborted,
and records its kind in OP_STATUS. The operation keeps the amount that OP_AMOUNT
held when it was accepted. clk_ref picks the apply tick A, two ticks after it
sees the request, and the bundle of tick A carries op_apply. OP_STATUS.applied is
set when clk_sys observes tick A (or a later tick, see below).

clk_sys sends each accepted operation to clk_ref by flipping a toggle, which
returns to 0 with either reset. Every bundle carries op_ack, the last toggle
that clk_ref has taken, and it changes to the toggle of an operation in the
bundle of that operation's tick A. clk_ref takes a new toggle of kind 0 (the
register unit's reset value) at once and applies nothing, so op_ack follows a
clk_sys reset back to 0 a few clk_ref cycles later.

Step
  The amount is added once. The secondary adds it to secondary(j) for every
  j > A. The primary adds it in the cycle that observes tick A, so its value when
  it observes tick A+1 includes the step exactly once. Busy clears when clk_sys
  observes tick A. A step of zero is accepted and changes nothing.

Slew
  The amount is absorbed gradually at SLEW_RATE. The primary adds its slew step,
  with the sign of the amount, to every cycle's addend from the cycle after it
  observes tick A, and adds the exact remainder in the last cycle. The secondary
  does the same with its own slew step per tick, from tick A+1. Busy clears when
  the primary has absorbed the whole amount. At reset rate a 1 us slew takes
  about 1 ms.

clk_sys can skip tick A, when it stops before the edge of A and restarts after a
later edge. It then takes the operation at the first tick that it observes after
A, whose bundle carries op_ack of this operation, and everything that the rules
above do at tick A happens there instead: OP_STATUS.applied is set, busy clears
for a step, the primary adds the step in that cycle and starts a slew from the
next one. A primary load at that later tick (the first tick of a sys_reload
episode) takes a secondary time that already holds the step, so the primary then
adds no step. A load at tick A itself takes secondary(A), which does not hold the
step yet, so the primary adds it as usual. Either way the primary holds the step exactly once, and XC_OFFSET
moves only by the time that clk_sys lost. For example, a 27.8 ns stop of clk_sys
that covers the edges of ticks A and A+1 applies the step at tick A+1, and
XC_OFFSET moves by the 27.8 ns that clk_sys lost, as after any such stop
(``make test-top_sys_gap_step``). A slew that starts late on the primary also ends late,
by the ticks that clk_sys skipped. Over a longer stop the secondary slews on
while the primary does not, as over any clk_sys stall during a slew, so after
the reload that follows the primary absorbs more than the amount by the slew
steps of the stop (see the known issues).

An operation is refused with PSLVERR and OP_STATUS.refused, and nothing changes,
for a negative step, a slew amount outside plus or minus 2^31 ns (both ends are
accepted), a kind of 3, or while clk_ref is in reset. A refused step also sets
SYS_FAULT bit 3. These value checks come first, so an operation with a value
error is refused even while OP_STATUS.busy is set. An operation without a value
error written while OP_STATUS.busy is set ends with PSLVERR and changes nothing,
so a step while a slew is running is rejected. A write of kind 0 completes
without error and changes nothing, OP_STATUS and SYS_FAULT included, also while
busy. OP_STATUS.refused stays
set until the next accepted operation. If clk_ref is reset while an accepted
operation waits for its apply tick, the operation is dropped, OP_STATUS.aborted
is set and busy clears. An operation accepted while clk_ref is stopped waits
until clk_ref runs again. After a clk_sys reset, an accepted operation also
waits, busy set, until clk_sys has observed a tick at least 40 cycles after the
reset whose bundle shows the operation toggle of the reset, so that no bundle
written before clk_ref saw the reset can complete it.

A slew ends early when a domain restarts. A clk_sys reset clears the primary's
slew, and clk_ref ends the secondary's slew when it sees that reset. While it
sees the reset, clk_ref also drops every request, because the register unit no
longer holds it (its toggle still shows in op_ack). While
clk_sys sees clk_ref in reset, the primary ends its slew, and a slew whose apply
tick comes in that time does not start. Over a clk_ref stall the primary keeps
slewing, but the secondary's slew ends at its reseed, so the two timers then
differ by the primary's remaining amount until its slew ends.

A step reaches the output through whichever source is selected, so the output
jumps forward by the amount and never back. A step during an offset decay
changes both sources equally, so the offset is unchanged.


Resets and lost clocks
======================

The failover state always lives in clk_sys. A reset of one domain alone leaves
the other running.

clk_sys reset alone
-------------------

All clk_sys registers take their reset values, including the three configuration
sets, the lock, SYS_FAULT and any pending commit or operation. The select
returns to the primary, the offset to zero and the lockout ends. tb_time is zero
and tb_valid low until the primary is loaded from the first bundle that reports
a valid secondary. The register unit accepts no transfer during the reset. A
slew that was running is cancelled in both timers, because clk_ref stops the
secondary's slew when it sees the reset.

clk_ref raises fault 2 while it sees the reset, keeps the secondary running, and
excludes the slots and pairs that span the reset. In the first cycle in which
it sees the reset, it loads the clk_sys active set, which holds the reset values
by then, so that both domains run the same set again. The copy in clk_ref
changes at the third clk_ref edge after rst_sys_n is asserted (the fourth if the
synchronizer resolves late), wherever that falls in the slot. The reset must
last at least 3 clk_ref cycles for this. clk_ref announces no load while it sees
the reset, because the reset clears the pending commit and ends the grace period.

clk_ref reset alone
-------------------

The fault status, log, reactions, error_out, safe_state, the detector and
cross-check histories, the servo with its trim history and integrator,
SERVO_TRIM and REF_SCRATCH take their reset values. The servo restarts from a
zero trim outside holdover and decides nothing before its first usable pair. The
tick count restarts at zero and the secondary is unseeded until the first
snapshot after the reset seeds it (see `Secondary timer`_). clk_ref holds the
reset configuration only while it is in reset. On the edge of tick 1 it reloads
the clk_sys active set, and every unit in clk_ref uses that set from tick 1 on.
After a clk_ref reset, clk_ref therefore evaluates no pair, window or band until
its copy of the active set has been reloaded, and the first evaluated pair is
judged against the band of the active set. The reload is not announced in the
bundle and starts no grace period.

clk_sys does not declare clk_ref lost while it sees rst_ref_n asserted. It keeps
its select and output offset, holds the interpolator until the secondary is
valid again, and ends ref-window accesses with PSLVERR.

A commit pending when clk_ref enters reset stays pending. The commit timeout
counts the cycles of the reset, and if COMMIT_TIMEOUT passes first, clk_sys
applies the set as described in `Commit timeout`_. In either case clk_ref loads
the pending shadow set at its first slot boundary after the reset (tick 1,024)
with cfg_load, as for a normal commit. That load clears pending, sets CS_OK and
starts the grace period at tick 1,024. For example, a commit written 300 ticks
into a slot and followed by a 400 ns clk_ref reset with COMMIT_TIMEOUT at 4,000
is not applied by clk_sys and loads at tick 1,024 after the reset.

clk_ref stall
-------------

A clk_ref stall longer than LOST_REF clk_sys cycles is declared in clk_sys. It
is handled like a clk_ref reset as far as the secondary, the detector and the
cross-check are concerned. The slot and the pairs that span it are excluded, and
the secondary is reseeded from the first snapshot with a usable source, from the
one with the ref_lost flag on (see `Secondary timer`_).
SYS_FAULT bit 0 and the clk_ref lost flag are set, and fault 1 reaches the fault
unit when clk_ref runs again. Ref-window accesses keep failing until software
clears SYS_FAULT bit 0.

clk_ref reloads the clk_sys active set when that first snapshot with the
ref_lost flag arrives, and uses the reloaded set from the next cycle on. A set
that the commit timeout applied during the stall is therefore in force in
clk_ref from there, well before the commit itself loads at a slot boundary.
Every pair whose snapshot arrives after that one, and every slot that contains
the stall or follows it, is judged with the reloaded set. The pair of the
ref_lost snapshot itself is not usable, because it carries the span flag. Only
work that belongs to the time before the stall can come between the restart and
the reload: a pair whose snapshot was taken before the stall but read after it,
and the evaluation of a slot that ended fewer than 12 ticks before the stall. Both
are judged with the set of before the stall.

clk_net reset alone
-------------------

See `Resets`_ of the network input. No transfer crosses from clk_net other
than the network samples, so no port waits on it.

clk_sys stall
-------------

clk_ref declares clk_sys lost (fault 0). The secondary keeps running and is
never reseeded from clk_sys. When clk_ref sees clk_sys activity again, the
bundles of the next 4 ticks carry sys_reload. The slots and pairs that span the
stall are excluded.

clk_sys cannot see its own stall, so clk_ref tells it. The level of fault 0 is
synchronized into clk_sys, and tb_valid is low while the synchronized level is
high. The synchronizer holds the low level it had before the stop and samples
the declaration at the first clk_sys edge after the restart. After a stall that
clk_ref has declared before clk_sys restarts, tb_valid is low from the third
clk_sys edge after the restart at the latest, so tb_time may show its stale
value with tb_valid high only in the first three cycles. The level
stays high until clk_ref sees the activity code move, about 2 to 3 clk_ref
cycles after the restart. By then clk_sys has seen a skipped tick, which keeps
tb_valid low. At the first tick with sys_reload it loads the primary once and,
if the output is on the primary, clears the output offset. tb_valid returns 4
cycles after the load. On the secondary the offset is kept, because the
interpolator runs on across the stall.

clk_sys also sees its stall on its own, from a count of clk_ref cycles. A
10-bit Gray count of clk_ref cycles crosses into clk_sys beside the tick count.
The clk_sys reset clears it and the clk_ref reset does not, because the crystal
runs on while its domain is held in reset. Between two clk_sys cycles the count
moves by at most one step, so any other move means that clk_sys missed clk_ref
edges.

The count wraps every 1,024 clk_ref cycles, so across a stall of a whole number
of wraps, or of one cycle more, it moves by no step or by one and shows nothing.
We catch those stalls from the clk_ref side. clk_sys sends the count it has seen
back to clk_ref, and clk_ref counts the cycles in which that echo stays still,
which happens only while clk_sys is stopped. At 8 such cycles clk_ref toggles a
silence level once and keeps the last code of the echo. The toggle crosses into
clk_sys, which takes it as a stall if its own count is still that code or one
step past it. A toggle that clk_ref raised just as clk_sys restarted, before the
echo came back, finds clk_sys further on and is ignored, because the count has
already shown that stall. The silence level, like the count, runs through
clk_ref resets and is cleared only by the clk_sys reset.

Either way clk_sys sees the stall in the cycle after the third clk_sys edge
after the restart, for every stall that spans two clk_ref edges or more, however
long. For example, a stall of exactly 1,024 clk_ref cycles leaves the count
where it was, and the silence level, toggled some 20 us earlier, gives the stall
at that third edge. After a clk_sys reset the check starts at the first single
step of the count. tb_valid is low in the cycle in which the stall is seen and
in the 16 cycles after it, which covers the output pipeline. So after every
stall that spans two clk_ref edges or more, tb_time shows its stale value with
tb_valid high in the first three cycles after the restart at most, whether
clk_ref declares the stall or not.

What follows depends on whether clk_ref can know of the stall. If clk_sys sees
clk_ref in reset in the cycle in which it sees the missed edges, or it has seen
clk_ref in reset and observed no tick since, the stall ended while clk_ref was
in reset, or before clk_sys saw the first tick after the reset. The clk_ref
reset clears the declaration, so no sys_reload follows, and clk_sys takes the
stall on itself. tb_valid stays low until the primary has been loaded at the
first observed tick whose bundle reports a valid secondary, and it returns 4
cycles after that load. The secondary is seeded after the reset from the
snapshot of the selected source (see `Secondary timer`_), which already lags by
the stall, so the load brings both timers together but cannot win the stall
back. Nothing in the block measured it across the clk_ref reset. In every other
case the missed edges count as a skipped tick, and the rules above apply.

For example, take a 1 us clk_sys stall that starts 500 ns before a 650 ns
clk_ref reset, so that clk_sys restarts 150 ns before the reset ends. tb_valid
falls at the third edge after the restart and stays low through the reset, the
seed from the first snapshot after it and the load at the first tick with a
valid secondary, about 20 observed ticks in all (``make test-failover_stall_reset``). The
output then runs 1 us behind the crystal with tb_valid high.

With clk_ref running, the sys_reload episode follows every stall across which
clk_ref takes two or more still samples of the activity code, which is every
stall that spans three clk_ref edges and so every stall longer than 3 clk_ref
cycles. Its load takes the primary from the secondary, which ran on through the
stall, so the output wins back the stall and any lag from before it. Snapshots
taken between the restart and that load carry src_stale, so neither a reseed
after a clk_ref stall nor the rebase of a distrusted secondary takes the primary
from before the load (see `Secondary timer`_). A stall that spans two clk_ref edges is
seen through the missed edges and the skipped tick, and fault 0 pulses for one
cycle, but no reload follows, so the primary, and with it tb_time on the
primary, stays behind the crystal by the time that clk_sys lost (under 60 ns).
A stall that spans at most one clk_ref edge is not seen at all, so tb_valid
stays high and the lost time (under 40 ns) also stays in the lag, which grows
with every such stall.

After either reset
------------------

After a reset of either domain the cross-check ignores its first two pairs, and
the detector excludes the slot of the reset and the two slots after it. The
failover controller holds the failover requests it saw before a clk_ref outage
as described under `clk_ref outages`_.


Concurrent requests
===================

Where two requests meet on one register or resource, the outcome is fixed.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Requests
     - Outcome
   * - W1C of a fault status bit and a new confirmation of that fault in one clk_ref cycle
     - The bit stays set and the entry is logged
   * - W1C of a SYS_FAULT bit and a new event of that bit
     - The bit stays set
   * - A commit load and a fault confirmation in one clk_ref cycle
     - The fault is judged by the old set and requests no rollback
   * - A log write and a retire in one clk_ref cycle
     - The retire happens first, so a full log stores the new entry with no overflow
   * - Two or more confirmations in one clk_ref cycle
     - One entry with all their bits and one time
   * - A confirmation while the log is full and no retire
     - The entry is dropped, overflow count rises
   * - A shadow write while a commit is pending
     - PSLVERR, the shadow set is unchanged
   * - A commit while a commit is pending
     - PSLVERR, CS_BUSY, the pending commit stays
   * - A rollback request and a pending commit at the same slot boundary
     - The rollback loads first, and the commit loads at the next slot boundary
   * - A counted confirmation in the last clk_ref cycle of a slot
     - The rollback loads at the boundary that ends the slot, ahead of a pending commit
       or an LKG update due there
   * - A commit written in the transfer right after a write of PRI_INC or SLEW_RATE
     - One wait state, and the commit is judged with the new values
   * - The end of a grace period and a new commit load at one tick
     - The LKG set takes the old active set, then the active set takes the new one
   * - A step or slew while OP_STATUS.busy is set
     - PSLVERR, nothing changes
   * - An OP_AMOUNT write while an operation is pending
     - The pending operation keeps its amount
   * - A step during an offset decay (failback or failover)
     - Both sources step, the offset is unchanged
   * - A load that changes PRI_INC or SLEW_RATE during a slew
     - The slew continues and keeps its remaining amount. The primary uses the
       new slew step from about 30 clk_sys cycles after the load, and the
       secondary from the fourth tick after it
   * - A failover request during the decay after a failback
     - The select moves to the secondary, and the offset is reloaded as at every switch
   * - A manual switch to the primary while the gate is closed
     - Deferred until the gate opens
   * - Manual switch to the secondary while already on it
     - The select stays, and failback waits for a request for the primary
   * - Key 1 written, then any other write, then key 2
     - The unit stays locked
   * - A commit timeout and a rollback load in one clk_sys cycle
     - The rollback wins, and the timeout fires one cycle later
   * - A commit timeout and the commit's own load in one clk_sys cycle
     - The load applies the commit, and no timeout fires
   * - The reload after a clk_ref stall and a commit or rollback load at the same clk_ref edge
     - The commit or rollback loads, and it stands for the reload, because clk_sys takes the
       same set at that tick
   * - A ref-window access and a clk_ref reset or loss during the wait
     - The access ends with PSLVERR at once
   * - clk_sys stopped over the tick that announces a set load
     - clk_sys applies the load at the first tick it observes after the restart
   * - A second event of a clk_sys fault while the first is crossing
     - The second is sent after the first is acknowledged, and both are confirmed
   * - The monotonic guard hold and a switch in one cycle
     - The switch is made, the hold continues until the computed output reaches the held value



Known limitations
=================

These behaviours are known and are kept in this release:

* A clk_sys reset shorter than the 3 clk_ref cycles required under `Clocks and
  resets`_ may not be seen in clk_ref. clk_ref then keeps the committed set while
  clk_sys restarts from the reset set.
* After a commit applied by the timeout, the shadow set stays frozen for as
  long as clk_ref is dead, so no new commit can be made in that time.
* Fault 0 can pulse once after a clk_ref stall (see `Lost clocks`_).


Optional units
==============

The three optional units are built into the default build and left out of the
minimal build (see `Builds and parameters`_). Their registers read as zero and
their faults stay low when they are left out.

Freshness monitors
------------------

With EN_FRESH set, eight channels on clk_sys watch event sources. A channel takes its
events from its fresh_evt_tgl bit, or, when its heartbeat bit is set, from
writes of 1 to its HEARTBEAT bit, and the toggle is then ignored. A toggle event
is seen in the clk_sys cycle in which the synchronized toggle differs from its
previous value, which is two or three cycles after the pin changes. The
sequence and CRC of the event are taken from fresh_evt_seq and fresh_evt_crc in
that cycle. A heartbeat event is seen in the cycle after the access phase of the
HEARTBEAT write. Each event is timestamped with tb_time[95:32] of the cycle in
which it is seen.

Checks
~~~~~~

An interval is the time from the event that opens it to the next event. Every
event is judged exactly once. The first event after the channel is enabled is
judged without any check. It only opens an interval, and it already sets the
channel's bit in FRESH_STATUS 15:8 and its sequence in FRESH_LAST. Every later
event is judged by these checks:

==============  ===  ==========================================================
Cause           Bit  The event fails when
==============  ===  ==========================================================
too early       16   its interval is below the minimum of the interval
too late        17   its interval is above the maximum of the interval
sequence        18   seq_check is set and its sequence is not the previous
                     sequence plus one, modulo 256
frozen frame    19   its CRC equals the previous CRC and the repeat count, with
                     this event, exceeds crc_limit
overrun         20   it arrived while the channel still held an unjudged event
==============  ===  ==========================================================

The too-late check also runs while no event comes. An open interval is late in
the first cycle in which tb_time[95:32] minus its opening timestamp exceeds its
maximum. Each cycle is judged with the maximum and the suspension of that cycle,
so a looser FRESH_MAX loaded after that cycle, or a suspension that starts after
it, does not undo the lateness. The repeat count is the number of events in a
row whose CRC equalled the previous one, and it saturates at 255. With
crc_limit 4, a CRC that stays the same over six events raises the alarm at the
sixth event (five repeats).

A failed check raises the channel's alarm, which is the input of fault 16 + c.
The alarm ends in the cycle in which the next event that passes every check is
judged. While the alarm is high, the causes of every failed check are collected,
and they are cleared when the alarm ends. Note that the first event after a late
interval has a long interval itself, so it fails the too-late check, and only
the event after it can end the alarm.

Heartbeat events carry no sequence or CRC. The sequence and frozen-frame checks
skip them, the repeat count is zero after them, and the channel counts them in
its sequence field (previous plus one).

Alarm bound
~~~~~~~~~~~

The channels are judged in rotation by two checker lanes, each serving four
channels, one channel per clk_sys cycle. A channel is therefore visited every
four cycles, and a judgement takes four more cycles. The alarm of a failed
event is high, and FRESH_STATUS and FRESH_LAST show the judgement, from a cycle
between 5 and 8 clk_sys cycles after the cycle in which the event is seen. A
late interval raises the alarm between 4 and 7 cycles after the first cycle in
which it is late, whatever is loaded or suspended after that cycle. This holds
even when the event that closes the interval is seen before the alarm has risen
and passes every check: the alarm is then high for at least one cycle, with the
too-late cause and the previous event in FRESH_LAST, before the judgement of
that event ends it. Both bounds also hold for the end of an alarm.

Registers
~~~~~~~~~

=============  ======  =======================================================
Register       Bits    Field
=============  ======  =======================================================
FRESH_STATUS   7:0     Alarm of channel c in bit c
FRESH_STATUS   15:8    Channel c has judged an event since it was enabled or
                       its heartbeat bit changed, in bit 8 + c
FRESH_LAST[c]  7:0     Sequence of the last judged event
FRESH_LAST[c]  15:8    Repeat count of the CRC
FRESH_LAST[c]  20:16   Causes collected while the alarm is high (see Checks)
=============  ======  =======================================================

All fields are zero after a clk_sys reset and for a disabled channel.

Configuration loads
~~~~~~~~~~~~~~~~~~~

The channels read the clk_sys active set, so a commit takes effect in the
cycle in which clk_sys loads it. The rules for a load in mid-stream are:

* Limits. An interval is judged against the smallest FRESH_MIN and the largest
  FRESH_MAX of the sets that were active in any cycle from the cycle its opening
  event was seen to the cycle its closing event was seen. The too-late check of
  an open interval uses the largest FRESH_MAX so far. A loosened limit thus
  applies at once, and a tightened limit from the next interval. A looser
  FRESH_MAX loaded after the first cycle in which an open interval is late does
  not prevent its alarm (see `Alarm bound`_). The closing event of that interval
  is still judged against the largest FRESH_MAX, and it ends the alarm if it
  passes every check.
* Enable. Enabling a channel only starts it, and its first event opens an
  interval without any check. A disabled channel holds no event, shows zero in
  its fields, and its alarm falls without raising a fault.
* Heartbeat mode. A load that changes the heartbeat bit restarts the channel as
  if it had been disabled and enabled again. The next event from the new source
  only opens an interval.
* seq_check. The previous sequence is kept while seq_check is clear, so setting
  it checks the next event against the last one. seq_check and crc_limit are
  taken from the set active in the cycle in which the event is seen.
* crc_limit. The repeat count carries over a load, and the next event is judged
  against the new limit. A lowered limit that the count already exceeds raises
  the alarm at the next repeated CRC.

Timebase events
~~~~~~~~~~~~~~~

The intervals are measured on tb_time. At a failover or failback the output
moves by the old source's advance in the switch cycle, so an interval that
contains a switch is off by the discontinuity, at most 40 ns. FRESH_MIN and FRESH_MAX should leave that
margin.

The time is suspended in every cycle in which tb_valid is low, which covers a
clk_sys stall, a reset of clk_ref and a lost clk_ref on the secondary, and for
64 clk_sys cycles from the cycle in which clk_sys observes the apply tick of a
step. A suspension stops the too-late check of every channel from its first
suspended cycle. An interval that was late in a cycle before the suspension
still raises its alarm (see `Alarm bound`_). An event seen while the time is
suspended is checked for sequence and CRC but opens no interval. An interval
that contains a suspended cycle gets no too-early or too-late check at its
closing event. Once the suspension ends, each channel
that has seen an event since it was enabled opens a new interval at its next
rotation visit, at most three cycles later. That interval has no too-early
check, and its too-late check applies. An event seen before that visit opens
the interval itself, as a normal event. So a step never causes an alarm, and a
channel that stops sending is still flagged within one FRESH_MAX (plus three
cycles) of the end of the suspension.

A clk_sys reset returns every channel to its reset state, and the reset set has
every channel disabled. The event inputs are ignored during the reset.

Events faster than the port rule
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each channel holds one event until its checker lane visits it. An event that
arrives while the channel still holds an unjudged one is dropped, and the held
event is judged with the overrun cause. An event that respects the port rule
never overruns, because its channel is visited within four cycles. HEARTBEAT
writes to one channel less than four cycles apart can overrun. Two toggle
changes within one clk_sys cycle can cancel in the synchronizer, so that no
event is seen, and the next sequence check then fails. In every case the other
channels are not affected.

Freshness monitors in the minimal build
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Without EN_FRESH the freshness configuration words are not stored in any of
the three sets. They read as zero, writes to them are ignored without an
error, and the commit rule CS_BAD_FRESH is not checked. A locked or
unprivileged write to them ends with PSLVERR and raises fault 11, as for every
shadow register. FRESH_STATUS and FRESH_LAST read zero, HEARTBEAT writes are
accepted and ignored, faults 16 to 23 are tied low and the event inputs are
unused.

Self-test
---------

With EN_SELFTEST set, the self-test checks the comparators of the deviation
detector and of the cross-check while the design runs. It lives in clk_ref. In a
round it sends synthetic values through the same compare logic that judges the
real windows and pairs, in cycles where that logic has nothing else to compare,
and checks the answers. The results go only to SELFTEST_STATUS and to faults 14
and 15.

Rounds
~~~~~~

SELFTEST_CTRL gives the period P in slots (bits 15:0) and the enable (bit 16),
from the set in force in clk_ref. The self-test keeps a slot count c, zero after
a clk_ref reset. At position 512 of every slot (k modulo 1,024 = 512):

* with the enable clear, c becomes 0, no round runs, and both fault levels are
  low from position 513 on
* with the enable set and c + 1 at least P, a round runs and c becomes 0
* otherwise c rises by one.

So rounds run in every P-th slot, and after a clk_ref reset with the reset
value (P = 4) the first round is in the slot that starts at k = 3,072. A load
that sets the enable starts counting in the slot of the load, which counts as
the first of the P. A load that changes P takes effect at position 512 of the
same slot, so a shorter period whose count is already reached runs a round
there.

A round sends six injections to the detector, one per clk_ref cycle from
position 513 to 518, in this order: fast above, fast below, slow above, slow
below, phase above, phase below. It sends two injections to the cross-check,
above and then below, from position 513 on. The detector is always idle then,
because it compares only at position 15. The cross-check takes an injection in a
cycle in which it compares no pair, so a pair in the same cycle goes first and
the injection follows a cycle later. The detector's fault 14 level and its round
count change at position 520, and the cross-check's fault 15 level and round
count at position 516, or 517 when a pair delayed one of its injections.

Values and answers
~~~~~~~~~~~~~~~~~~

The injected values are formed from the thresholds that the comparator uses in
the injection cycle, so they always follow the set in force. For the detector
those are the thresholds of the slot being evaluated (see `Reconfiguration at a
slot boundary`_), and for the cross-check the active XC_BAND in Q32.16. A commit
that changes the thresholds during a round therefore cannot cause a false
self-test fault.

===========  =========  ==========================  ========================================
Unit         Injection  Magnitude                   Correct answer
===========  =========  ==========================  ========================================
Detector     Above      ON + 1 counts               Over (``|V| > ON``) and not calm
Detector     Below      OFF - 1 counts, 0 if OFF=0  Not over, and calm (not calm if OFF=0)
Cross-check  Above      band + 1, in 2^-16 ns       Outside the band
Cross-check  Below      band - 1, in 2^-16 ns       Inside the band
===========  =========  ==========================  ========================================

The sign of all injections of a round alternates from round to round, positive
in the first round after a clk_ref reset, so both halves of the magnitude logic
are exercised. The commit rules keep ON above OFF and the band above zero, so each
injection has exactly one correct answer.

The calm answer of the below injection is checked too, so a release path stuck
at "not calm" is found. With OFF at zero no value is calm, and "not calm" is
then the correct answer.

With EN_NET every injection into the detector goes in the same cycle into the
network check of the same kind, with a magnitude formed the same way from that
check's own ON and OFF in nanoseconds, and both its NR and its PN comparator
answer. Their answers belong to the detector's round.

A round of the detector fails when any of its answers is wrong (six, or
eighteen with EN_NET), and a round of the cross-check when either of its two is
wrong. A target answers exactly one
clk_ref cycle after it takes an injection, and an answer in any other cycle
counts as wrong.

Every round has a deadline at position 527. A unit whose round still lacks its
last answer then, because the target did not take an injection or did not
answer it, closes the round as failed. Its injection still waiting is
withdrawn, and its round count does not advance. So no round is left open
after its deadline, and a target that never answers is found like one that
answers wrongly.

The fault 14 (detector) or 15 (cross-check) level goes high at the end of a
failed round and low at the end of a round that passed. It rises within 16
clk_ref cycles of the start of the failing round at position 512:

=================================  ============  ================
Failing round                      Fault 14      Fault 15
=================================  ============  ================
Wrong or untimely answer           Position 520  Position 516/517
Answer missing at the deadline     Position 528  Position 528
=================================  ============  ================

The fault unit confirms the level as any other (reset word 0x00D, irq), so the
status bit and irq follow one edge later, at most 17 clk_ref cycles after the
round's start. A comparator that gives a wrong answer for an injected value, for
example one stuck at over or at not over, therefore raises its fault within P
slots and 8 clk_ref cycles of going wrong, and a target that stops answering
within P slots and 16 cycles, about 82 us at the reset period.

An injection is tagged as such inside the comparator. It shifts no confirmation
history, changes no fault level of the detector or the cross-check, no first
over slot used by the servo, no value shown in DET_STATUS, DET_*_VAL, XC_OFFSET
or XC_STATUS, sends no band excursion and feeds no servo error. A real
evaluation or pair is never delayed by an injection. A run with the self-test
enabled therefore gives the same timebase, status, faults, log and reactions,
cycle for cycle, as the same run with it disabled, apart from SELFTEST_STATUS
and faults 14 and 15.

SELFTEST_STATUS
~~~~~~~~~~~~~~~

=====  ===========================================================
Bits   Field
=====  ===========================================================
7:0    Detector rounds completed since the clk_ref reset, wrapping
15:8   Cross-check rounds completed since the clk_ref reset, wrapping
16     Fault 14 level, the last detector round failed
17     Fault 15 level, the last cross-check round failed
31:18  Reserved, read as zero
=====  ===========================================================

A round closed at its deadline is not counted, so a round count that stops
while the other one runs on points at the target that does not answer.

Resets, lost clocks and loads
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The comparators, their thresholds and the self-test all run on clk_ref, so
nothing on clk_sys changes a round.

* While clk_sys is lost, stalled or in reset, rounds go on as usual. The reload
  of the active set at a clk_sys reset is a load like any other.
* A clk_ref stall stops the self-test with its clock, and it continues where it
  was, with the same count, when clk_ref runs again. The deadline counts clk_ref
  cycles, so a stall in a round does not fail it.
* A clk_ref reset clears the count, the sign, both round counts and both fault
  levels. The active set reloaded at tick 1 is used from then on.
* Holdover, failover and re-phase do not affect the rounds, and a round does not
  affect them.
* Commit and rollback loads happen at position 0, never during a round. Their
  new period and enable are used from position 512 of the same slot, and their
  thresholds as described above. The reload at a clk_sys reset comes at any
  position, and the one after a clk_ref stall a few ticks after a snapshot tick,
  so both can fall in a round. Each injection is then formed from the thresholds
  in force in its own cycle, so every answer stays correct.

A commit is refused with CS_BAD_THRESH when SELFTEST_CTRL has the enable set and
a period of zero (see `Configuration commit`_).

Self-test in the minimal build
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With EN_SELFTEST clear, SELFTEST_CTRL reads as zero in the shadow, active and
LKG sets, a write to it completes without error and is not stored, and it is not
validated. A locked or unprivileged write to it ends with PSLVERR and raises
fault 11, as for every shadow register. SELFTEST_STATUS reads as zero, and
faults 14 and 15 are tied low.

Lockstep
--------

With EN_LOCKSTEP set, the failover controller (clk_sys) and the fault core
(clk_ref) each have a second copy. The fault core is the confirmation, reaction,
error pin and log control logic of the fault unit. The log storage has no copy.
Each copy receives the inputs of its main unit two cycles of its clock late and
stores every state register inverted. A comparator in the copy's domain checks,
in every cycle, each output and each state register of the copy against the
same output or register of the main unit two cycles earlier. The outputs of the
copies drive nothing else.

====================  ======  =====  ================================================
Copy of               Domain  Fault  Effect of a mismatch
====================  ======  =====  ================================================
Failover controller   sys     24     Level in SYS_FAULT_MASK, sent to clk_ref
Fault core            ref     25     Level into the fault unit, error_out frozen and
                                     safe_state set without the fault core
====================  ======  =====  ================================================

A mismatch is sticky. It stays high until the next reset of the copy's domain,
and no register write clears it. A reset of the other domain does not clear it.

Bound
~~~~~

When a state register of either unit, main or copy, holds a value that differs
from what its copy or main unit holds two cycles apart, the mismatch level is
high at most 3 cycles of that domain's clock later. A flipped state register of
the main unit reaches the comparator two cycles later, through the same delay as
its outputs. A flip in the copy is compared in the same cycle. Each comparator
registers its result once, so the level is visible in the cycle after the
comparison. A flip that the unit itself overwrites in the next cycle is still
caught, because the register is compared and not only its effect on an output.

Fault 24 then takes the path of every clk_sys fault level. It reaches the fault
unit through the sys-side fault crossing, and, when fault 24 is enabled with the
failover reaction in the clk_sys active set, the failover controller takes it
directly, as for the other clk_sys faults under `Failover`_. With the reset
configuration it raises irq and nmi.

Fault 25 acts in two ways. It enters the fault unit as input 25 and is confirmed
and logged like any other fault, but the fault core may be the part that is
broken. So in the same cycle in which the fault 25 level rises, error_out stops
and keeps the level it had in the previous cycle, and safe_state rises. Both
hold until the clk_ref reset, whatever the fault configuration says and whatever
the fault core does. irq and nmi follow the fault core as usual.

Resets, stalls and loads
~~~~~~~~~~~~~~~~~~~~~~~~

The copy enters reset with the main unit and leaves it two cycles later, and the
comparator starts in the third cycle after the domain leaves reset. It is off while the
domain is in reset. A reset of the other domain reaches a copy only through its
inputs, which are delayed like all other inputs, so it causes no mismatch. A
stall of either clock stops the main unit, its copy and its comparator together
when it is their own clock, and changes only their inputs when it is the other.
Configuration loads, commits and rollbacks change the configuration inputs of
both units, two cycles apart, so they cause no mismatch either.

Faults 24 and 25 never rise in a run without a flipped register or a hardware
fault.

In the minimal build neither copy exists. Faults 24 and 25 are tied low, and
error_out and safe_state come from the fault core alone.
