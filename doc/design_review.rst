=============
Design review
=============

The architecture plan was reviewed before any design work by reviewers who had
only the requirements and the plan. They worked concrete cases through it step
by step and reported only faults they could show with a failing case. The plan
was fixed for each finding (DR-1 to DR-8). A second review of the fixed plan and
the design decisions found six more cases (SR-1 to SR-6), and each was fixed in
the design decisions. A review of the landed RTL and one synthesis run of each
build raised further faults, and so did later tests and proofs. Their rows are
named RR. Up to RR-14 each carries the number under which it was raised. RR-15
to RR-25 are faults that tests and proofs found after the review of the landed
RTL and that were fixed in the design before they had a row. RR-26 was found by
reading the landed RTL, and its test was written before the fix. RR-27 was listed
among the known issues before it was fixed. RR-28 was found by a
proof and fixed before it had a row. RR-29 was listed among the known issues before
it was fixed, and RR-30 was raised by a review of the released RTL. RR-31 was found by a
proof and RR-32 by a failing top-level test, and each was listed among the known issues
before it was fixed. RR-33 to RR-35 were found at the ports of the tree with the network
input, and each test was written before its fix. RR-36 was listed among the known issues,
found by reasoning, and was then shown at the ports and fixed. RR-37 was found by a
probe and listed among the known issues with its failing test, and RR-38 was found by
reasoning while RR-37 was fixed. RR-39 to RR-43 were raised by a review of the
specification of that fix, by a reviewer who read only the requirements and the
specification. RR-39 and RR-40 were fixed with it. RR-41 and RR-42 lie outside it and
are listed among the known issues, and RR-43 was a wording fault of the new text.

Each row gives the failing case, its severity, the fix, and the test or run that
covers it. A row whose test does not exist yet says so. A unit test named in a
row exercises the case at its unit's interfaces. Test results are reported by
``make test`` and are not recorded here. The rules of every fix are stated in
the specification (wildebeest-tbm interface), and the tests are described in the
verification plan.

The reviewers also recomputed the budgets that had no finding, and they close:
detection takes 83 us in the worst case against 164 us and 0.92 ms against 2.62
ms, an in-tolerance offset gives 3 counts against a threshold of 74 and 47
against 94, a lost clk_ref is declared within 22 clk_sys cycles (30 with the
limit at 24), a lost clk_sys within exactly 4 clk_ref cycles with no margin, and
a failover for a clk_ref fault within 31.25 clk_sys cycles with clk_sys 3% fast.
Every datapath width holds its largest value, and every array stores fewer than
4,096 bits.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 32 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-1
     - clk_sys runs 0.5% fast for 1 ms and then recovers. The output fails
       over, but nothing brings the primary back in phase, so the cross-check
       offset stays near 5 us. With the band fault on failover the output never
       fails back, and without it failback slews onto a primary 5 us off.
     - High
     - While the output is on the secondary and the failover request has been
       low for a slot, the primary is reloaded from the secondary (re-phase) and
       the cross-check history restarts. The lockout starts after the re-phase,
       restarts on a band excursion, and failback needs it to expire.
     - top_transient_recovery, failover_rephase (unit)
   * - DR-2
     - clk_sys drifts by 300 ppm. The slow check confirms about 45 slots later,
       when the servo has already followed the primary to its 200 ppm clamp.
       Restoring the trim from two slots before the confirmation keeps that
       error, and the holdover output runs 200 ppm fast.
     - High
     - A per-slot trim history 2^(W-10) + M + 4 entries deep. Holdover restores
       the trim from before the window of the first over-threshold evaluation
       and corrects the secondary base by the phase the excess trim added.
     - servo_hold_slow and servo_hold_fast_settled (unit, with models of the
       secondary and detector), top_holdover, top_holdover_model_slow,
       top_holdover_model_fast, and ``make top-holdover-rate`` outside CI.
       servo_hold_fast, the same fast fault 30 slots earlier, is a known
       failure (see the known issues)
   * - DR-3
     - A primary flaps at the fast threshold. The second confirmation arrives
       while the sticky status is still set, so it has no status edge, no log
       entry and no timestamp.
     - High
     - A confirmation is the rising edge of the enabled live input, and it
       writes the log even when the status bit is already set.
     - top_flapping_primary, fault_flapping (unit)
   * - DR-4
     - A clk_sys fault programmed for failover (monotonic guard, clk_sys
       register integrity, freshness) travels to clk_ref, through the fault unit
       and back. That takes 37 to 44 clk_sys cycles, past the 32-cycle bound.
     - High
     - The clk_sys active set holds the failover reaction bits of the clk_sys
       faults, and the failover controller acts on them directly. The fault unit
       still logs them.
     - top_sys_fault_failover (access violation, one switch timed),
       top_fo_predict (access violations at random times, each switch
       predicted within its window), top_fresh_failover (freshness fault 19),
       failover_switch (unit, monotonic guard). The monotonic guard and the
       clk_sys register integrity fault with the failover reaction are not run
       at the top level
   * - DR-5
     - A 0.5% fault is confirmed 62 to 83 us after onset, so the primary is 300
       to 400 ns off when the output switches. Switching to the secondary value
       steps or holds the output by that much, past the 40 ns limit.
     - High
     - At a failover the output offset takes up output minus secondary and
       decays at the slew rate, as at failback. The output never steps.
     - top_discontinuity (0.5% fault after 64 disciplined slots),
       top_failover_onset (a fault of 0.5% to 3% or 300 to 1,000 ppm after 64
       disciplined slots, one seed in CI and 16 by ``make top-failover-seeds``
       outside CI), top_transient_recovery, failover_switch (unit, primary
       300 ns ahead and behind). The top-level checker judges the manual
       switches of top_manual_switch against 40 ns too, and those of
       top_manual_switch_disciplined after 64 disciplined slots at +50 ppm
   * - DR-6
     - clk_ref stalls for 1 us without a reset. The slot that spans the stall
       counts 360 extra clk_sys cycles, the fast and phase checks confirm a
       clk_sys fault, and the output fails over to a secondary 1 us behind that
       nothing re-phases.
     - High
     - A slot that spans a lost-clock episode or a reset contributes zero
       deviation. The end of a clk_ref stall is handled like a clk_ref reset, and
       the secondary is reseeded from the selected source time of the first pair.
     - top_ref_stall, top_fo_refreset (a stall in every failover state),
       top_cov_states, detector_directed (unit), bridges_stall (unit)
   * - DR-7
     - A clk_ref reset while the output is on the secondary and the primary is
       5 ms ahead. The secondary reseeds from the primary and the output jumps
       5 ms forward. The reset fault unit also drops the failover request, and a
       failback onto the bad primary follows.
     - High
     - clk_sys synchronizes rst_ref_n itself. The secondary is seeded from the
       selected source time, never from the primary. The failover controller
       keeps its select and the last failover request until a full slow window
       of fresh evaluations exists.
     - top_ref_reset, top_fo_refreset (a reset in every failover state, with a
       ref-window read right after it), failover_refreset (unit)
   * - DR-8
     - Software switches back to the primary one slot after a fast-fault
       failover while clk_sys is still 0.5% fast. The manual switch back and a
       commit that selects the primary skipped the trust check and the lockout.
     - Medium
     - A manual switch back and a source-selection commit go through the
       failback gate. A manual switch to the secondary stays immediate.
     - top_manual_switch, top_fo_predict, failover_rephase (unit)
   * - SR-1
     - clk_sys stops and restarts without a reset. The secondary was reseeded
       from the output time, which is stale by the length of the stop, so both
       timers ended up behind true time.
     - High
     - The secondary keeps running. clk_ref marks the next 4 ticks with
       sys_reload, clk_sys reloads the primary from the secondary, clears the
       output offset and holds tb_valid low until the reload is done.
     - top_sys_stall, in part: it checks that tb_valid returns and that no
       frequency fault follows, but not the output against true time after the
       restart
   * - SR-2
     - After a failover on a frequency fault, the band fault stays confirmed
       because the primary is off. The re-phase waited for every failover
       request to fall, including the band fault, and the band fault could only
       clear after a re-phase, so failback never happened.
     - High
     - The re-phase waits only for the failover request of faults other than
       the band fault. It clears the band history, and a pair that leaves the
       band during the lockout triggers a new re-phase.
     - top_transient_recovery, failover_rephase (unit)
   * - SR-3
     - The holdover base correction of the secondary reaches the output after
       the switch and steps it by up to 184 ns.
     - High
     - The correction is sent in the tick bundle with the first corrected
       value, and the failover controller subtracts it from the output offset
       when the interpolator loads that value.
     - servo_case3 (unit, with a model of the failover offset), top_holdover,
       top_holdover_model_slow and top_holdover_model_fast (largest output
       step around the correction)
   * - SR-4
     - A positive output offset decays while the interpolator is clamped (clk_sys
       fast). The source stands still and the output decreases by the decrement.
     - High
     - The offset decays only in cycles in which the source advances by at least
       the slew step plus the decrement, and by at most the slew step.
     - top_clamp_decay, failover_decay_clamp (unit)
   * - SR-5
     - A clk_ref reset during an offset decay. The secondary was seeded from the
       output time, which already contains the offset, and the offset was then
       added again, so the output stepped by the offset.
     - High
     - The secondary is seeded from the selected source time (output minus
       offset), and the interpolator holds until the seeded value arrives.
     - failover_refreset (unit), top_ref_reset_decay (three clk_ref resets
       in the decay on the secondary after a manual switch with the primary
       400 ns ahead, and one on the primary after the failback),
       top_ref_reset_decay_behind (the same with the primary 400 ns behind)
   * - SR-6
     - A load changes the nominal secondary increment and the servo absorbs the
       change in its integrator. A later holdover restores a trim from before the
       load, which belongs to the old nominal increment, and the secondary runs
       off by the change.
     - High
     - The load applies the same trim shift to the history entries from before
       it, so a restored trim belongs to the new nominal increment.
     - servo_case6 (unit), top_nominal_change
   * - RR-1
     - Synthesis proves that the complement copy of every complement-protected
       register equals the inverted value, removes it, and turns the compare
       into a constant. About 3,900 register bits became constants in each
       build, the clk_ref integrity level among them, so the register-integrity
       fault was not in the netlist.
     - High
     - Both copies in wtb_cpl_reg carry ``dont_touch`` and the compare register
       ``keep``, and the bits outside a configuration word's field mask are no
       longer registers. ``make synth`` lists every register bit that has no
       flip-flop, and fails when a pair, its compare, an integrity level or a
       lockstep copy with its comparator named in syn/redundant.txt is missing
       from the netlist. The lockstep copies are kept without attributes: the
       run does not find them equal to the delayed main units.
     - ``make synth`` (both builds), regs_integrity. At the top level
       top_sys_fault_failover (access violation), top_fresh_failover
       (freshness) and top_sys_fault_switch (clk_sys register integrity
       mismatch, forced for one cycle, and the monotonic guard, caused from the
       ports), each with the failover reaction
   * - RR-2
     - Review of the landed RTL, item 2. Holdover restores the whole trim from
       the history, which holds the proportional response to that slot's pair
       error. About 17 ppm per 1.4 ns of pair error stays in the holdover rate,
       and the top level sees the trim wander by about 20 ppm at nominal clocks.
     - High
     - The history stores the integrator (the frequency estimate) next to the
       running sum of the trims in force. Holdover restores the integrator, and
       the base correction counts the trims in force against it.
     - servo_hold_noise, servo_hold_slow, servo_hold_fast_only, servo_case3,
       servo_case6 (unit, the model restores the integrator). ``make
       top-holdover-rate``, outside CI, measured the rate against the crystal
       at the top level: 0.91 ppm at nominal clocks and 46.49 ppm at a +50 ppm clk_sys
       offset, 3.51 ppm from the disciplined rate
   * - RR-3
     - clk_sys is stopped over the slot tick whose bundle carries cfg_load.
       clk_ref loads the new set, but clk_sys never sees the load and keeps the
       commit pending with the old active set. No timeout ends it because
       clk_ref runs. The same happens to a missed rollback or LKG update.
     - High
     - The bundle carries a load generation bit and the kind of the last
       announced load. clk_sys applies a load at the first tick it observes
       with a new generation and returns the generation to clk_ref, which makes
       no further announced load before it sees it.
     - regs_missed_load (unit): commit, LKG update and rollback each missed in
       a clk_sys stall, and a stall over a commit and the end of its grace
       period. top_load_deferred: a clk_sys stall over a commit load and the
       end of its grace period. top_rollback_missed: a clk_sys stall over the
       tick of a rollback, taken at the first tick after the restart
   * - RR-4
     - clk_sys restarts after a stall. tb_time holds its value from before the
       stall with tb_valid high until clk_sys observes a skipped tick, up to 16
       clk_sys cycles (12 measured).
     - Medium
     - The lost clk_sys declaration of clk_ref is synchronized into clk_sys and
       gates tb_valid. The synchronizer still holds its low level from before
       the stop, so tb_valid falls at the second edge after the restart.
     - top_sys_stall_valid (ten stalls of 120 ns to 3 us at random phases),
       top_sys_stall, every bridges test (the level through the tick bridge)
   * - RR-5
     - Software makes two access violations. Fault 11 was the sticky SYS_FAULT
       bit, so the second was neither confirmed nor logged. A sys-side fault
       level shorter than the synchronizer could be missed in clk_ref.
     - High
     - Every rising edge of a sys-side fault level is an event that crosses as
       a request toggle with an acknowledge and arrives as a one-cycle pulse.
       An event that comes while one is in flight waits, and further events
       merge with it. Fault 11 is the violation itself.
     - bridges_events (one-cycle and back-to-back events of every sys-side
       fault, bursts, events across a clk_ref reset and stall, no event from a
       clk_sys reset), top_sys_fault_events, top_sys_fault_failover
   * - RR-6
     - A ref-window access is in flight when clk_ref resets. The reset returns
       the acknowledge toggle to zero, which looks like the answer when the
       outstanding request toggled to zero. Only the order of two
       synchronizers kept the access from ending OKAY with a reset value.
     - Medium
     - Request and answer are codes of a toggle and a live bit. Both resets
       return a code to zero, which a live request never is, and each side
       acts only on a code it has sampled twice. The answer data are not reset.
     - regs_refwin_reset (unit): a read cut by a clk_ref reset at each of 41
       cycles of its access, once with clk_sys seeing the reset and once blind
       to it
   * - RR-7
     - PREADY and PSLVERR were decoded in the access phase from PADDR, PWRITE,
       PSTRB, PPROT and PWDATA, so combinational paths ran from the APB inputs
       to the APB outputs (PADDR to PSLVERR was the latest path of the default
       build).
     - Medium
     - The setup phase registers the request beside its decode, and the access
       phase works from these registers only. The word of each configuration set
       is registered in the setup phase too, and the choice between them waits
       for the access phase. clk_sys registers still answer without a wait state.
     - regs unit tests, top_reg_access, top_unlock, top_commit, top_ref_window;
       ``make synth`` reports no path from an input port to an output port
   * - RR-8
     - Both builds met 2,778 ps by the synthesis estimate with 73 ps and 67 ps to
       spare, which layout would not keep.
     - Medium
     - Synthesis spends all slack it is given on area, so the constraints now
       hold back 10% of each period as setup uncertainty. The write path of the
       slew-step products (from the lock state through the write checks into
       the multiplier) loads the products under the write enable instead of
       computing them behind it, and the setup-phase read path lost the set
       choice (RR-7). No stated latency changed.
     - ``make synth`` (both builds), figures in the README
   * - RR-9
     - A clk_sys stall that ends while clk_ref is in reset. The reset clears the
       lost clk_sys declaration and the count of ticks, and clk_sys takes the
       jump of the tick count for its return to zero, so no skipped tick and no
       reload follow. The output lags the crystal by the stall with tb_valid
       high (1 us for a 1 us stall).
     - Medium
     - A 10-bit Gray count of clk_ref cycles, cleared only by the clk_sys reset,
       crosses into clk_sys. A move by more than one step between two clk_sys
       cycles drops tb_valid from the third edge after the restart. If clk_ref
       is in reset then, or clk_sys has seen no tick since its reset, the
       primary is reloaded at the first tick with a valid secondary and
       tb_valid returns 4 cycles later. Otherwise the stall counts as a skipped
       tick. The stall itself stays lost, because nothing measured it across
       the clk_ref reset (known issues, clk_sys restart).
     - bridges_stall_reset and failover_stall_reset (unit),
       top_sys_stall_ref_reset
   * - RR-10
     - The detector stops answering self-test injections (its ready or done
       stuck low). The round waits for the answer without a bound, so fault 14
       never rises and the injection goes undetected. The same holds for the
       cross-check and fault 15. A calm compare of the detector stuck at false
       answers the below injection with "not over" and passes, so a fault that
       can never clear goes unflagged.
     - Medium
     - Every round has a deadline at position 527. A round still lacking an
       answer then is closed as failed, its waiting injection is withdrawn and
       it is not counted, so fault 14 or 15 rises at position 528, 16 clk_ref
       cycles after the round's start. An answer outside the cycle after its
       take counts as wrong. The below injection must answer "calm" unless its
       OFF is zero, which the detector reports with the answer.
     - selftest (unit, with ready and done of both targets forced low and
       high, the calm answer forced false, and OFF at zero),
       force_selftest_answer_det, force_selftest_answer_xc,
       force_selftest_calm
   * - RR-11
     - A clk_ref reset in lockout on the secondary with a committed XC_BAND of
       20 us. The secondary is reseeded from the held output and lags the
       primary by about 5 us, and clk_ref judged the first usable pair against
       the reset band of 500 ns, because it kept the reset set until its first
       slot boundary. The excursion restarted the lockout. The detector and the
       self-test also ran on the reset set for that slot, and after a stall a
       set applied by the commit timeout reached clk_ref only at the next
       boundary.
     - Medium
     - clk_ref reloads the clk_sys active set on the edge of tick 1 after its
       reset, and after a stall when the first snapshot with the ref_lost flag
       arrives. The detector takes a reloaded set for its next evaluation. So
       clk_ref judges no pair, window or band with a set that clk_sys no
       longer holds.
     - regs_ref_reload (unit): three clk_ref resets with a 20 us band and pairs
       5 us apart, then a stall over which the timeout applies a 1 us band;
       detector_reload (unit); top_ref_reset, top_ref_stall, top_fo_both
   * - RR-12
     - The event crossing was proved over resets with both clocks free. An event
       has crossed and the clk_sys request holds toggle 1 and live 1. clk_ref
       is reset, and the clk_sys reset pin falls as clk_ref leaves its reset,
       with no clk_sys edge for about two clk_ref cycles. clk_ref samples the
       old code as its starting point, while clk_sys, once out of reset, takes
       the zero acknowledge that clk_ref gave from its reset, turns live with
       toggle 0, and clk_ref pulses a fault that was never raised. With the
       zero acknowledge removed, a second case followed: clk_sys stalls across
       a clk_ref reset, sends on an acknowledge from before that reset, then
       sees the reset and sends the event again after clk_ref has delivered it.
     - Medium
     - clk_ref acknowledges only codes it has sampled since its own reset, and
       its acknowledge says whether it took the code as its starting point
       without a pulse. clk_sys sends an event in flight again only on such an
       acknowledge of that very request, no longer on the reset itself. No
       stated latency changed.
     - event_resets_free (full, pdr), event_resets, event_bridge,
       bridges_events (unit), top_sys_fault_events
   * - RR-13
     - An open interval goes late, and one to three cycles later a looser
       FRESH_MAX is loaded, or the time is suspended (tb_valid low, a step).
       The channel judged lateness only at its rotation visit, against the limit
       and the suspension of that cycle, so no alarm rose: a missed real fault
       under live reconfiguration (fresh_late_loosen, fresh_random seeds 5 to 8
       and 36).
     - High
     - Each channel decides in every cycle whether its open interval is late,
       against the largest FRESH_MAX and the suspension of that cycle, over two
       pipeline stages (the interval in a 33-bit low half and two flags of the
       high half, then the 32-bit compare). It holds the result until its lane
       reads it, one cycle after the visit, so every cycle up to the visit is
       covered. Lateness of an interval whose closing event comes before the
       next visit travels with the event: the lane raises the alarm before it
       judges the event, and if the event ends the alarm, the channel shows the
       alarm for one cycle first. No stated latency changed.
     - fresh_late_loosen (unit: a looser FRESH_MAX and a suspension one to four
       cycles after the first late cycle, each with and without a passing
       closing event, on every rotation phase), fresh_random (seed 36 in CI,
       seeds 1 to 8 and 36 by ``make fresh-seeds``), top_fresh_late_loosen
   * - RR-14
     - Two top-level tests failed with their cause open. In top_cov_bus a step
       was accepted in the cycle in which clk_ref entered reset, and the time
       model waited for a 7 ns step that the specification drops. In
       top_cov_op_resets the model expected a step of zero at the output, kept a
       slew that a clk_ref reset had ended, and kept OP_STATUS busy over that
       reset, so it missed the next slew.
     - Low
     - The design follows the specification in both, and the model was fixed.
       It reads an operation accepted in the reset cycle before the reset drops
       it, expects no step of zero, ends a slew for good at a clk_ref reset and
       clears busy there.
     - top_cov_bus, top_cov_op_resets
   * - RR-15
     - At power-on the delayed reset of a lockstep copy started from any value
       and was cleared only at the first clock edge, so the copy could run for
       one edge while its domain was already in reset.
     - Low
     - The reset of each copy also follows its domain's reset directly.
     - lockstep (proof: no mismatch in any cycle from the first edge of reset
       on, in reset too), lockstep_random (unit)
   * - RR-16
     - A reload after a clk_sys stall put the primary below the output, or a
       reload on the secondary cleared a positive output offset. The output
       followed any candidate while it was invalid, so it took the lower value
       and stepped back.
     - High
     - The output takes a value only from a valid source and keeps its last
       value through an invalid interval, so the first value after the gap is
       guarded like any other and a reload below the output is held. A reload
       on the secondary keeps the offset.
     - failover_switch (unit: a reload on the secondary that keeps the offset,
       a reload 200 ns below the output that the guard holds), the failover
       checker's assertion that the output never decreases
   * - RR-17
     - A configuration-sensitive confirmation in the last clk_ref cycle of a
       slot. The rollback request was registered first, so the rollback came
       one slot late, and in the last cycle of the grace period it came after
       the grace period had ended.
     - Medium
     - A confirmation rolls back at the boundary that its cycle ends, and the
       rollback fault level stays up for the cycle after the load. A
       confirmation after the grace period requests no rollback.
     - regs_grace_edges (unit), top_grace_end
   * - RR-18
     - A commit timeout fell due in the cycle of the commit's own load tick. The
       load ended the commit while the timeout set its applied flag, which then
       stayed set, so the next commit could not time out.
     - Medium
     - The load alone completes the commit, and a new commit clears the flag.
     - commit_timeout (proof, which found it), regs_commit_ctrl (unit: the
       timeout due in the cycle of the load, then a second commit that times
       out in a clk_ref reset)
   * - RR-19
     - XC_OFFSET_LO and XC_OFFSET_HI are read in two ref-window accesses, and a
       new pair may come between them. Software could combine LO of one pair
       with HI of the next, 2^32 LSB off when the offset changed sign
       (top_servo_model saw this).
     - Low
     - A read of XC_OFFSET_LO keeps bits 47:32 of the same offset, and
       XC_OFFSET_HI returns them until the next LO read.
     - regs_offset_read (unit, the offset changed between the reads),
       top_servo_model
   * - RR-20
     - A clk_sys reset within a clk_ref cycle of a snapshot load toggled the
       load flag straight back, so snap_valid stayed high for two clk_ref
       cycles and the pair was passed on twice. The snapshot bridge checker
       flagged it in top_cov_held.
     - Low
     - A flag change in the clk_ref cycle after another is dropped.
     - top_cov_held (a transfer held over each of 28 clk_sys resets, with the
       bridge checker)
   * - RR-21
     - A clk_ref reset with the output on the primary. clk_sys took the return
       of the tick count to zero for a skipped tick, so tb_valid was low for the
       whole reset although the primary ran on. In the first cycle of a clk_ref
       outage the failover controller also used the requests held from the
       previous outage instead of the live ones.
     - Medium
     - The failover unit does not pass that skip on, and the controller takes
       the live requests at the start of an outage.
     - top_fo_refreset (tb_valid high on the primary through every reset, the
       held request predicted by the failover model), top_fo_both
   * - RR-22
     - The first bundles after a clk_sys reset carry a failover request, as after a
       confirmed failover whose request stays up in clk_ref across a clk_sys reset, and
       the secondary is at 3 s. The controller switched before the interpolator's first
       load, so the switch gap was taken against its reset value of zero. The gap was
       clipped, and tb_time became valid 1,073,741,823 ns ahead of the secondary and
       decayed only at the slew rate (failover_reset_request). With a secondary below
       1.07 s the whole secondary time would have been added.
     - High
     - The select still moves at once, but the switch gap waits for the interpolator's
       first load since reset. Until then the offset is held at zero and tb_valid is low,
       and the gap is taken up in the cycle after that load. A switch from a primary that
       has not been valid since reset clears the offset instead, because the primary
       still holds zero. The switch bounds are unchanged.
     - top_sys_reset_failover, failover_reset_request and failover_late_primary
       (unit), fo_ctrl (full,
       pdr), lockstep
   * - RR-23
     - A commit that lowered XC_LATENCY by 400 ns, with the output on the
       primary, left the interpolator running on the old latency for the rest
       of the tick, 383 ns above the lowered clamp, and its next load would have
       stepped it back by about 380 ns. The specification did not say how a new
       latency reaches the interpolator.
     - Medium
     - A lowered latency freezes the interpolator from the cycle after the
       commit. No tick loads until a base prepared after the commit is at least
       the frozen value, so the value only moves forward. The high half of the
       base takes the latency latched at the tick, so a commit right after a
       tick no longer mixes two latencies. The failover checker accepts a held
       value above a lowered clamp.
     - failover_latency_lower
   * - RR-24
     - A ref-window read of REF_SCRATCH that clk_ref does not answer ended
       with PSLVERR two cycles after REF_TIMEOUT, after 3, 4, 6 and 10 wait
       states for a REF_TIMEOUT of 1, 2, 4 and 8. The count started only in the
       cycle after the access phase began, and the end of the access took
       another registered cycle.
     - Low
     - The count now holds the cycles since the access phase began and is
       compared with REF_TIMEOUT minus one, taken a cycle ahead into a register,
       so the compare is still one compare of two registers. The access
       phase's own cycle ends the access at once when REF_TIMEOUT is 1 (or 0),
       and no request is sent then. The access ends after exactly REF_TIMEOUT
       wait states.
     - top_ref_timeout, regs_refwin, top_ref_window
   * - RR-25
     - After clk_ref was declared lost and ran again, a write of 1 to SYS_FAULT
       bit 0 followed without an idle cycle by a read of STATUS gave 0x180.
       SYS_FAULT bit 0 was clear, but STATUS bit 7 still showed the flag,
       because the clear reached the lost clk_ref check through a register.
     - Low
     - The clear leaves the register unit without the register, so the flag
       drops at the same edge as SYS_FAULT bit 0.
     - top_lost_flag_clear
   * - RR-26
     - A write of 1 to SYS_FAULT bit 0 while clk_ref was still declared lost
       cleared that bit, but the lost clk_ref check kept its flag because the
       stall won over the clear. STATUS bit 7 then stayed set with SYS_FAULT
       bit 0 at 0 and sys_irq low, and the bit did not rise again for that
       loss, because it was set only on the rising edge of the flag.
     - Medium
     - SYS_FAULT bit 0 reads the flag of the lost clk_ref check itself, and
       sys_irq takes it from there, so a clear that the stall wins leaves both
       set. SYS_FAULT bit 0 and sys_irq now rise in the same cycle as STATUS
       bit 7, one cycle earlier than before. The register checker asserts
       that a read of either register returns the flag of its setup phase.
     - regs_lost_clear, top_lost_clear_stall, top_lost_flag_clear, top_ref_stall
   * - RR-27
     - After a clk_ref stall the two activity samples on either side of the gap
       could be equal with clk_sys running, so fault 0 pulsed for one clk_ref
       cycle and was logged. The 4-bit code matched whenever the gap spanned a
       multiple of 16 clk_sys edges. A gap of exactly 16 edges (about 44 ns),
       which clk_sys does not declare at the reset LOST_REF, gave it every time.
     - Medium
     - The code has 5 bits, so a gap shorter than 31 clk_sys cycles cannot wrap
       it, and every longer gap is declared in clk_sys before clk_ref restarts.
       The snapshot bridge toggles a level at each declaration and brings it
       into clk_ref beside the code, and the detector takes the one comparison
       in which the toggle changed as a move. The bound of four clk_ref edges
       for a clk_sys stop is unchanged.
     - lost_sys (unit: bridges, lost clk_ref check and detector, gaps of 16k
       clk_sys edges and of 4 to 130 edges at LOST_REF 10, 16 and 24, clk_sys
       stops, a stop as clk_ref restarts after a gap, a gap right after a stop)
   * - RR-28
     - The ref-window crossing was proved over resets with both clocks free.
       clk_sys has not yet had a clock edge at power-up, so its request
       registers hold no reset value, and clk_ref leaves its reset and serves
       whatever live code and fields they show. The same path serves an access
       twice when clk_sys stops over a whole clk_ref reset of the required
       length. It cannot withdraw the request, clk_ref returns its acknowledge
       to zero and serves the request again after the reset, so a read ends
       OKAY with a value of after the reset and a write takes effect after it.
       Two further cases followed while the fix was worked out. With the
       request withdrawn at a clk_ref reset, and again at a clk_sys reset, the
       code changes without an answer, and a zero acknowledge from before that
       change let the next access reuse the code of the abandoned request. That
       access ended OKAY with the old answer, and the one after it was served
       twice.
     - High
     - clk_ref serves a live code only when it follows a live code. Its
       synchronizer runs through its reset, and it answers every live code it
       takes in reset, and every live code that follows one with the live bit
       low, with an error and without effect. A refusal changes only the error
       flag of the answer. clk_sys no longer withdraws the request at a clk_ref
       reset. After a clk_sys reset it raises the live bit without an access
       once the zero code is answered, and every error returns read data zero.
       The first access after a clk_sys reset now waits for two answers. The
       first after a clk_ref reset needs no extra answer, because clk_ref has
       taken the held request before or during its reset.
     - refwin_resets (proof, which found it), regs_refwin_stall (unit: a read
       and a write with clk_sys stopped over a clk_ref reset from each of 41
       cycles of the access, which failed before the fix), regs_refwin_reset
       (no read served after the reset, blind or not), top_ref_window,
       top_ref_timeout, top_ref_window_stall (top level through both reset
       synchronizers, 16 reads and writes with clk_sys stopped 0 to 20 cycles
       after the first edge of the access phase and restarted inside the
       clk_ref reset or after it). A transfer that no edge of its access
       phase has sampled before the reset is an access after the reset, as the
       specification states (top_ref_window_setup_stall).
   * - RR-29
     - Software gave fault 13 the failover reaction. On the primary a failover request that
       meets a distrusted secondary raises both_bad, and with it fault 13, which then held
       the request by itself. Once the secondary was trusted again the controller switched
       to it, although the request that started it had ended.
     - Medium
     - A commit whose set gives fault 13 the failover reaction is refused with CS_BAD_REACT
       (12), whether or not the fault is enabled, so neither the active set nor the LKG set
       can hold it. An elaboration check refuses a reset set that fails any commit rule, and
       the register checker asserts the rule of both sets.
     - regs_commit (unit: the reaction alone on a disabled fault, with the other reactions,
       and behind a CS_BAD_SERVO rule)
   * - RR-30
     - A clk_sys stall across a whole number of 1,024 clk_ref cycles, or one cycle more,
       moved the 10-bit clk_ref cycle count of the tick bridge by no step or by one, so
       clk_sys did not see it. Where the stall ended inside a clk_ref reset nothing else
       told clk_sys either, and tb_valid stayed high with the output a whole stall behind
       the crystal (20.48 us for one wrap). The unit test of the fix found a second case.
       After a stall across a multiple of 256 clk_ref cycles the count left in the tick
       synchronizer matched the wrapped tick number of a bank written during the stall,
       and clk_sys could take that bank while clk_ref rewrote it.
     - High
     - clk_sys sends the cycle count it has seen back to clk_ref. After 8 clk_ref cycles
       in which the echo does not move, clk_ref toggles a silence level once and keeps
       the last code of the echo. clk_sys takes the toggle as a stall while its own count
       is still at that code or one step past it, so the stall pulse comes at the third
       edge after the restart for every stall over two clk_ref edges or more. Each tick
       bank carries the silence level that clk_sys sees beside its count, so a count from
       before a long stall never matches a bank written during it.
     - bridges_stall_wrap (unit: stalls of 1,024 and 2,048 clk_ref cycles and their
       neighbours, with clk_ref running and ending inside a clk_ref reset, which failed
       before the fix), top_sys_stall_wrap (stalls of 1,023 to 2,049 clk_ref cycles ending
       inside a clk_ref reset, where tb_valid stayed high before the fix at 1,024, 1,025,
       2,048 and 2,049 cycles with the output 20.5 us and 41 us behind the crystal)
   * - RR-31
     - A clk_ref outage that began inside the hold of the last one made the failover
       controller hold the live distrust of its first cycle, and after a clk_ref reset the
       vote has forgotten its episodes, so that level was low. A request for the secondary
       that the held distrust had blocked then moved the select onto the distrusted
       secondary, or re-phased the primary from it. The held failover requests and the
       held blame were replaced the same way, so a held request could stop blocking the
       re-phase before the fault unit had judged a slow window.
     - High
     - An outage that begins while a hold runs adds the requests and vote levels of its
       first cycle to those held, and the hold restarts when it ends. The specification
       now names the first cycle of the outage, not the last cycle before it, because a
       vote level that arrives with a tick in that cycle would otherwise be lost.
     - proof fo_ctrl_nested (pdr, failed before the fix, now folded into fo_ctrl),
       failover_nested_distrust and failover_nested_request (unit: a stall inside the
       hold of a clk_ref reset and the reverse, which failed before the fix)
   * - RR-32
     - After a clk_sys reset the output resumed about 8 ns behind the true time, calm
       clocks included. The primary took its first load at the first tick that clk_sys
       observed after the reset. That count was already waiting when the tick
       synchronizer left reset, so it was seen up to a whole tick after its edge, while
       lat compensates an observation 2 to 3 cycles after it. The same case showed a
       second fault. The next tick can follow the stale one by a single cycle, and the
       primary read the low and high ns segments of the secondary time from the bundle
       one and two cycles after the load tick, so they could come from the next tick.
     - Medium
     - The first tick observed after a clk_sys reset never loads the primary, and the
       first load takes the next tick. The primary keeps its own copy of the secondary
       time of the load tick for the three cycles over which the segments are loaded.
     - timers_sys_reset (unit: 24 clk_sys resets at random tick phases through the tick
       bridge, primary against the true time, which failed before the fix by -12.5 to
       +6.0 ns), timers_pri_reset_load (unit: first tick after a reset with and without a
       reload request, and loads followed at once by the next tick, which failed before
       each part of the fix), top_net_v5_sys_reset
   * - RR-33
     - After a clk_sys reset alone, clk_ref kept the committed set until the next slot
       boundary, up to 20.48 us. With ERR_OUT.period 40 committed, error_out went on
       toggling every 40 clk_ref edges after the reset, and thresholds, band, fault
       configuration and severities were judged with a set that clk_sys no longer held.
     - Medium
     - clk_ref loads the active set in the first cycle in which it sees the clk_sys reset,
       when the clk_sys sets already hold their reset values, and announces no load while
       it sees the reset. The reload at the next slot boundary stays for a clk_sys that was
       stopped when its reset began.
     - regs_sys_reset_reload and regs_sys_reset_reload_minimal (unit: resets of 3 to 95
       clk_ref cycles and resets that meet a grace end, a pending commit or a rollback,
       which failed before the fix), top_sys_reset_cfg and top_minimal_sys_reset_cfg
   * - RR-34
     - A clk_sys stall followed within a few cycles of its restart by a declared clk_ref
       stall. The first snapshot after the clk_ref restart still carried the primary from
       before its reload, behind by the clk_sys stall, and the reseed took it. The
       secondary was set back by up to the clk_sys stall, the interpolator stood above its
       clamp, and a band fault failed the output over onto the set-back secondary. On the
       secondary, a clk_sys stall just after a clk_ref stall gave a stale interpolator
       value to the reseed, and the monotonic guard held the output.
     - High
     - The snapshot carries a stale-source flag, high while the selected source waits for
       the load that a clk_sys restart calls for. A reseed after a clk_ref stall takes the
       first snapshot, from the one with the lost flag on, whose source is valid and not
       stale, and the secondary's pairs are left out of the cross-check until then. The
       follow of a distrusted secondary skips stale sources in the same way.
     - timers_sec_stale (unit, failed before the fix), timers_sec_reseed, top_seed_sys_ref,
       top_minimal_seed_sys_ref and top_seed_ref_sys (both inputs of the failing case,
       which tripped the clamp assertion before the fix)
   * - RR-35
     - With the vote on, clk_ref 0.6% fast for 6 slots opens a fast episode blamed on the
       reference. clk_ref recovers, and 512 ticks later clk_sys runs 0.6% slow, which keeps
       the same episode open. The blame was held for the whole episode, so the clk_sys
       fault was never failed over and the distrusted secondary followed the slow output.
     - High
     - A reference blame moves once to the primary, never back, at a network evaluation
       in admitted that finds a PN check confirmed and larger than its NR while the NR
       check of the same kind is clear. The move takes every open reference blame, and
       the episode's own fault is then confirmed and failed over.
     - vote_blame_move (unit, failed before the fix), proof vote, the move rows of
       ``make vote-stats-targets``, top_net_episode_sys_after_ref,
       top_net_episode_sys_after_ref_reset and top_net_episode_sys_after_ref_slow (failed
       before the fix), top_net_episode_ref_tail and top_cov_vote_held (the blame must not
       move)
   * - RR-36
     - A step written during a clk_ref stall that began after a tick at phase 12 to 14 of
       the snapshot period. clk_ref took the step two ticks after the restart, so the ref_lost
       snapshot belonged to a tick at or just before the apply tick (tick 1,008 after a stall
       from tick 1,004), and its source time did not hold the step yet. The reseed replaced
       the secondary's base, which did, so the secondary lost the step. XC_OFFSET read the
       step, the interpolator stood above its clamp, and a band fault failed the output over
       onto the secondary without the step. A holdover base correction, the first seed after
       a clk_ref reset and a reseed that waited for a usable snapshot had the same hole, and
       the rebase of a distrusted secondary ignored base corrections. Next to it, a base
       correction whose first corrected tick came too soon after the tick before it to be
       loaded (clk_sys below about 250 MHz) was dropped by the interpolator, and the next
       load stepped the output by the correction.
     - High
     - A seed, a reseed and the rebase of a distrusted secondary skip a snapshot whose tick
       is not at least three ticks later than the tick on which the newest step or base
       correction lands, and a seed or reseed takes the next snapshot instead. The
       interpolator keeps a pending correction over a tick that follows on without a load.
     - timers_sec_step_reseed, timers_sec_step_seed, timers_sec_step_follow and
       failover_corr_slow (unit, failed before the fix), top_stall_step,
       top_minimal_stall_step, top_seed_step, top_ref_reset_step, top_minimal_ref_reset_step
       and top_stall_step_wait (failed before the fix), and timers_pri_op_reload,
       timers_load_ops, failover_corr_switch and failover_corr_rephase (loads of the primary
       and of the output next to a step or a correction, which passed before the fix)
   * - RR-37
     - A step written so that clk_sys stops 1.9 ns before the clk_ref edge of its apply
       tick A and restarts 27.8 ns later, after the edge of A + 1. Only the bundle of A
       carried op_apply, and clk_sys observed A - 1 and then A + 1, so the primary never
       added the step and OP_STATUS stayed busy for good. Every later operation ended
       with PSLVERR, XC_OFFSET read the whole step, and fault 6 failed the output over. A
       slew was lost the same way, and after a gap of three or more edges the reload
       brought the step but busy still stayed set.
     - High
     - Every bundle carries op_ack, the operation toggle that clk_ref has taken, and
       clk_sys completes an operation at the first observed tick whose op_ack equals the
       toggle it sent. The primary adds a late step there, unless that tick also loads the
       primary, and starts a late slew there.
     - regs_op_skip and timers_pri_late_op (unit, failed before the fix),
       top_sys_gap_step, top_minimal_sys_gap_step, top_sys_gap_slew,
       top_minimal_sys_gap_slew and top_ref_reset_op (failed before the fix), and
       top_sys_gap_snap (gaps at snapshot ticks and slot boundaries)
   * - RR-38
     - A holdover correction whose tick (the bundle with hold_corr_valid) clk_sys skips,
       or whose following tick it skips. The correction was never taken up, or the tick
       after the skip, which does not load, dropped it. The next load then stepped the
       output by the correction, forward or back into the monotonic guard.
     - High
     - Every bundle carries hold_gen, the parity of the corrections taken, and clk_sys
       takes a correction at the first observed tick with a valid secondary and a new
       parity. A waiting correction stays over every tick that does not load, and a second
       one adds to it.
     - failover_corr_skip, failover_corr_skip_next, failover_corr_skip_two and
       failover_corr_pair (unit, failed before the fix), bridges_corr (unit),
       top_sys_gap_corr and top_minimal_sys_gap_corr (failed before the fix)
   * - RR-39
     - After a clk_sys reset clk_sys returns its operation toggle to 0, but bundles written
       before clk_ref has seen that toggle drop still carry op_ack 1. An operation written
       within a few clk_sys cycles of the end of the reset, after an odd number of
       operations, was completed by such a bundle before clk_ref took it, so the primary
       added the step ticks before the secondary, or a load at the same tick left it out
       for good.
     - High
     - After its reset clk_sys sends no operation until it has observed, at least 40
       cycles after the reset, a bundle whose op_ack is 0. An operation accepted before
       then waits with busy set.
     - regs_op_stale (unit, failed before the fix), timers_sec_sys_reset_ops (unit),
       top_sys_reset_op and top_sys_reset_op_slew (operations written as early as the
       register interface allows after a clk_sys reset; the first passed before the fix,
       the second was not run there)
   * - RR-40
     - A holdover correction waits for the load of its first corrected tick, and clk_ref
       is reset before that tick. The secondary is seeded afresh from the output, which
       never held the correction, and the waiting correction would then have been taken
       up at the first load after the seed and stepped the output.
     - Medium
     - An observed tick without a valid secondary drops a waiting correction.
     - The checker of the failover unit (a waiting correction is dropped only at a load or
       at a tick without a valid secondary). No directed test.
   * - RR-41
     - clk_sys stops and clk_ref is reset within the stop, so clk_sys never sees the
       clk_ref reset and keeps its toggle at 1. After its reset clk_ref takes that toggle
       as a new request and applies the last operation, whose kind and amount the stopped
       register unit still holds, on the secondary alone.
     - Medium
     - None in this fix, because it has another cause than a skipped tick. Listed among
       the known issues.
     - No test.
   * - RR-42
     - A step written at power-on before the secondary is seeded. The primary adds it
       while it is not loaded yet, and the first seed from a snapshot without a valid
       source starts from zero, so neither timer holds the step while OP_STATUS says
       applied.
     - Medium
     - None in this fix, because it has another cause than a skipped tick. Listed among
       the known issues.
     - No test.
   * - RR-43
     - The new text said that a primary load at the tick that completes a late step
       takes a secondary time that already holds the step. At tick A itself the load
       takes secondary(A), which does not.
     - Low
     - The specification says that a load at tick A adds the step as before, and that only
       a load at a later tick leaves it out. The RTL already did so.
     - timers_pri_op_reload and timers_pri_late_op (unit)

Third timebase input and vote
=============================

The plan of the network input and the vote was reviewed in the same way by a
reviewer who had only the requirements and the plan. Each finding was fixed in
the plan before the design (V-1 to V-9). The reviewer recomputed and found to
close: the network sample reaches clk_ref by tick position 8 at the slowest
supported clk_net, the failover path stays near 23 clk_sys cycles, a 0.5% and a
300 ppm deviation of each source are detected in about 4 and 44 slots, the
sample noise stays far below the thresholds in nanoseconds, and the two new
histories fit in flops.

One more case was found while the specification was written. The plan decided a
band episode at the next network evaluation from the fast-window values. A
clk_ref 0.5% fast from tick 10 of a slot adds only about 100 ns to NR by then,
below the fast OFF threshold of 103 ns, and a 300 ppm deviation never reaches
it on the fast window, so both would have blamed the primary and failed over
onto the bad secondary (row V-1b).

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 32 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - V-1
     - clk_ref goes 0.5% fast at tick 10 of a slot. The band fault confirms
       near tick 560 of the same slot, and the vote reads network values from
       the slot boundary before the onset, so it blames the primary and fails
       over onto the fast secondary.
     - High
     - A band episode is pending while the network source is admitted and is
       decided by a later network evaluation.
     - top_net_v1_band_ref
   * - V-1b
     - The fix of V-1 as planned (one evaluation, fast window) still blames
       the primary for a 0.5% onset early in a slot and for every 300 ppm
       onset.
     - High
     - The band decision waits for the first evaluation at which a network
       check of any kind is above its OFF threshold, and at most one slow
       window, after which it blames the primary. A band fault without a rate
       deviation (a corrupted timer value) therefore fails over up to one
       slow window late while the network source is admitted, which is
       listed among the known issues.
     - top_net_v1_band_ref (0.5% and 300 ppm, fast and slow, random onsets),
       vote_band (unit)
   * - V-2
     - Software slews +10 us at 1,000 ppm. PN taken from primary time gains
       1.3 us over the slow window, so a 300 ppm clk_ref fault during the slew
       is blamed on the primary. Steps do the same.
     - High
     - NR and PN come from clock counts and the increments of the active set,
       never from timer values or the slewed increment.
     - top_net_v2_slew_step, net_check_directed (unit: increments in force, never the slewed one)
   * - V-3
     - A ref-only reset or clk_ref stall during a reference blame clears the
       blame and the admission. The fast check confirms again with no admitted
       source, blames the primary, and after the held request expires the
       select moves to the bad secondary.
     - High
     - The admission state is kept in clk_sys from the tick bundle and
       reloaded by clk_ref with the active set. The failover controller holds
       the secondary-distrusted level for the same slow window as the request.
     - top_net_v3_ref_reset_stall, bridges_kept (unit)
   * - V-4
     - After an external-fault failover the lockout runs, then clk_ref goes
       0.5% fast. The reference is blamed, but the output stays on the
       distrusted secondary to the end of the lockout. A blame before the
       re-phase reloads the primary from the bad secondary.
     - High
     - On the secondary with no primary-blamed episode open, a distrusted
       secondary cancels the re-phase and the lockout and fails back at once
       with the offset slew. A re-phase never loads from a distrusted
       secondary.
     - top_net_v4_holdover_ref, failover_distrust_failback (unit)
   * - V-5
     - clk_ref runs 0.5% slow and is blamed. The servo stops at its clamp, the
       secondary falls 48 us behind in 10 ms, and a sys-only reset reloads the
       primary from it.
     - High
     - The servo holds its trim while the secondary is distrusted, and the
       secondary reseeds from the output time of every pair while the output
       is on the primary.
     - top_net_v5_sys_reset, servo_distrust_hold (unit)
   * - V-6
     - clk_net at 50 MHz moves the activity code about once per clk_ref
       cycle, so a slightly faster clk_ref raises a false network loss.
     - Medium
     - clk_net is supported from 100 to 250 MHz.
     - top_net_v6_net_clock, net_bridge_nominal_100, net_bridge_jitter_100 and net_bridge_jitter_250 (unit)
   * - V-7
     - Fault 28 was configuration-sensitive, so a PTP step inside a grace
       period rolled back an unrelated valid commit.
     - Medium
     - Fault 28 is not configuration-sensitive by default.
     - top_net_v7_grace
   * - V-8
     - With +-100 ppm per source two healthy sources differ by 200 ppm and
       fire the slow check, and no threshold meets both targets.
     - Medium
     - In tolerance means at most +-100 ppm between any two healthy sources.
     - top_net_v8_tolerance, vote_stats_targets (unit statistics, offsets
       stated)
   * - V-9
     - The network phase checks were to take the detector's leak of 1.5
       counts, which read as 1.5 ns is 73 ppm, below healthy offsets.
     - Medium
     - The network checks have their own leak and thresholds in nanoseconds.
     - top_net_v9_phase, net_check_tolerance (unit, 2,000 slots at +-100 ppm with jitter)

Review of the network input as first built
==========================================

The first landed RTL of the network input and the vote was read against the
plan, and the plan was corrected where it was the cause.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 32 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - N-1
     - The output is on the secondary in the lockout after a failover, and
       clk_ref goes 0.5% fast. Each band excursion re-phases the primary, and
       the span flag of every re-phase made the detector leave out that slot
       and the two after it, and PN with them. No detector episode opened,
       nothing was blamed, and the output stayed on the fast secondary to the
       end of the lockout. A later flap of clk_sys was missed the same way.
     - High
     - A re-phase changes no clock count, so it no longer sets the span flag.
       It restarts the cross-check only, and the detector and PN count its
       slots. The restart alone leaves out the pair captured across the
       re-phase, because that pair reaches clk_ref no earlier than the
       restart. Resets, lost clocks and the reloads after a clk_sys stall
       still set the flag.
     - top_net_v4_holdover_ref, top_net_step_failback,
       top_net_flapping_primary, top_lockout_ref_fast (minimal build),
       detector_rephase (unit: re-phases in mid-deviation confirm in the
       same slot as without them)
   * - N-2
     - A band episode while the network source is admitted waited for a
       network value above its OFF threshold, up to one slow window (64
       slots, 1.3 ms at the reset window), and one whose level fell first
       ended with neither fault 6 nor fault 26. A corrupted primary timer
       value, which moves the phase and no clock rate, was failed over
       1.3 ms late or never.
     - High
     - A band episode is decided at its rise if the last evaluation already
       points at one side, and otherwise at the next evaluation, at most one
       slot and 16 cycles later. The rule weighs the rate change (the fast
       value less the scaled slow value) of NR and PN against a 14 ns noise
       floor and against each other, their sum being free of the clk_net
       sample noise, and their phase and slow values. It blames the reference
       only where NR shows a deviation and PN does not. An episode that falls
       first is decided at the fall, and its fault is raised for that cycle
       and logged.
     - vote_band (unit: each decision path, the bound and the fall), vote_random
       and vote_random_2 (unit: fault 6 or fault 26 for every band episode, both
       only after a move), ``make vote-band-stats`` (outside CI),
       top_net_phase_fault,
       top_net_band_short, top_net_band_first
