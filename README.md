# wildebeest-tbm

A redundant safety timebase for the safety island of a cockpit domain controller. Two diverse
96-bit nanosecond timers run on independent clocks (clk_sys at 360 MHz from the SoC PLL, clk_ref
at 50 MHz from a crystal). Coincident snapshots of both are compared in clk_ref, a tick-count
deviation detector judges the clocks against each other, a servo disciplines the secondary, and a
failover multiplexer in clk_sys drives the output from exactly one source without ever letting it
run backward. A third clock, the network time of the SoC's PTP hardware clock on its own clk_net,
can join as a voter: it never drives the output, but when the two timers disagree it tells which
of them is at fault, so a drifting crystal no longer makes the output fail over onto it.

```
                 clk_sys (360 MHz)                      |            clk_ref (50 MHz)
                                                        |
 APB4 ──► wtb_regs ── shadow/active/LKG ── xfer ────────┼──► wtb_cfg_ref ── ref register window
            │                                           |        │
            ▼                                           |        ▼
   wtb_primary_timer ──► snapshot ── wtb_snap_bridge ───┼──► wtb_xcheck ──► wtb_servo ──► trim
            │                                           |    wtb_detector ─┐               │
            ▼                                           |                  ▼               ▼
   wtb_failover ◄─── tick bundle ─── wtb_tick_bridge ◄──┼─── wtb_fault ◄── faults   wtb_secondary_timer
   (interpolator, offset, guard)                        |      │
            │                                           |      └──► irq, nmi, reset_req,
            ▼                                           |           safe_state, error_out
   tb_time, tb_valid, tb_status                         |
                                                        |
                        clk_net (100 to 250 MHz)        |
 net_sec, net_nsec, net_valid ──► wtb_net_bridge ───────┼──► wtb_net_check ──► wtb_vote
                                                        |    (NR, PN)          blame of faults 3 to 6,
                                                        |                      faults 26 to 28, admission,
                                                        |                      vote levels into the tick bundle
```

This tree holds release 1.0 and the network time input with the vote. Both shipped builds (the
default build with the four optional units and the minimal build without them) are linted,
elaborated, tested, synthesized, laid out at both corners with clk_net timed at 250 MHz, proved
equal to their RTL after layout and run at gate level on this tree. What the tree does not
meet, the tests that still fail and the weaknesses we know of are listed in
doc/known_issues.rst.

The specification of everything seen at the ports and registers is doc/interface.rst. The plan
review and the cases it raised are in doc/design_review.rst, the test plan and results in
doc/verification.rst, and what is not done yet in doc/known_issues.rst. The software register
header is sw/wtb_regs.h.

## Features

- Primary timer in three 32-bit segments with registered carries, slew up to 1,000 ppm and
  step (a negative step is refused), both applied at the same tick in both timers.
- Secondary timer computing base plus ticks times increment, rebasing every slot, reseeding
  after a ref-only reset or a clk_ref loss.
- Tick and snapshot bridges with Gray-coded counts, tested at nominal rates, 3% offsets, jitter,
  stalls and one-domain resets. Sys-side faults cross as acknowledged events, one confirmation
  per event, and set loads missed by a stopped clk_sys are applied at its next tick.
- Cross-check with band, N-of-M confirmation and missing-pair check.
- Deviation detector with lost-clock checks, fast, slow and leaky phase windows, hysteresis and
  N-of-M, and reconfiguration at slot boundaries.
- Discipline servo with holdover, trim history and the holdover base correction.
- Failover multiplexer with the clamped interpolator, output offset and its decay, re-phase,
  lockout and failback gate, manual switch and the monotonic guard.
- Fault unit with 64 inputs, severity and reactions, error pin and 16-entry log.
- APB4 register unit with the unlock key, complement-protected shadow, active and
  last-known-good sets, commit at a slot boundary, commit timeout, grace period and rollback,
  and a ref register window whose answers survive a reset of either domain.
- Freshness monitors with eight channels, toggle or heartbeat events, interval, sequence and
  frozen-frame checks judged in rotation by two checker lanes, and live reconfiguration.
- Latent-fault self-test of the detector and cross-check comparators.
- Lockstep copies of the failover controller and the fault core.
- Network time input (EN_NET): a bridge from clk_net that samples the PTP time at every snapshot
  tick, network checks that compare the network time with the reference ticks (NR) and with the
  clk_sys cycles (PN) on the detector's windows, and a 2-of-3 vote that blames every episode of
  the fast, slow, phase and band checks on the primary or the reference, admits the network
  source only after a whole slow window of agreement, and excludes it when it is the outlier.
  A reference blame never moves the select to the secondary, and on the secondary it leads to
  a failback without a step.

The four optional units are built: eight event-freshness channels (EN_FRESH), the self-test of
the detector and cross-check comparators (EN_SELFTEST), lockstep copies of the failover
controller and the fault core (EN_LOCKSTEP), and the network time input with the vote (EN_NET).
The minimal build leaves all four out.

## Running the tests

```
make test        # unit and top-level tests; last line "N passed, M failed"
make lint        # Verilator -Wall and slang on the default and the minimal build
make elab        # the synthesis tool reads the whole design: no latch, loop, undriven net
make formal      # proofs of formal/*.sby, full where the engine finishes
make COVERAGE=1 test coverage   # line, branch and cover-point figures of the test step
make mutants     # planted one-line faults of every unit, each against its test
make sim-alt     # the proofs' assertions and random-start runs in the second simulator
make ci          # lint, elab, formal, test with coverage, coverage, mutants and sim-alt
make sim-alt-all # every top-level test in the second simulator (outside CI)
make synth       # synthesis of both builds with the netlist check of the redundant registers
make pnr         # synthesis and layout of both builds at both corners (outside CI)
make eq-pnr-default eq-pnr-minimal   # routed netlists against the RTL (outside CI)
make gate-sim gate-x    # both builds' netlists at gate level, in two simulators (outside CI)
make detector-targets   # detection targets measured at unit level
make vote-stats-targets # blame targets of the vote at unit level, CI size
```

Longer runs outside CI: `make detector-stats`, `make top_commit_random_long`,
`make top-failover-seeds`, `make top-holdover-rate`, `make top-seeds`, `make vote-stats` and
`make top_commit_random_net_long`.

CI runs `bash .ci/run`, which installs what it needs and calls `make ci`. The tools that run
each step, with their versions, are listed in tools/README.rst.

## Measured results

| Target (requirements) | Figure | Make target |
| --- | --- | --- |
| 0.5% deviation flagged within 164 us | 79.34 us worst over 16 onsets | `make detector-targets` |
| 300 ppm flagged within 2.62 ms | 1.004 ms worst over 8 onsets | `make detector-targets` |
| 99% of injected faults flagged within bound | 200 of 200 | `make detector-targets` |
| Detection, longer run: flagged in bound, worst 0.5% and 300 ppm latency, false alarms | 2,000 of 2,000, 83.12 us over 100 onsets, 1,017.40 us over 50 onsets, 0 in 100,018 windows per check | `make detector-stats` |
| At most 1 false alarm per 10,000 windows | 0 in 10,037 windows per check | `make detector-targets` |
| Lost clk_ref within 32 sys cycles | 27 cycles worst at limit 24 | `make test-lost_ref` |
| Lost clk_sys within 4 ref cycles | 4 cycles worst | `make detector-targets` |
| Servo phase within 20 ns after 64 windows at 50 ppm | 0.015 ns | `make test-servo_lock` |
| Trim within 2 LSB of a real-valued model | 0.487 LSB worst | `make test-servo_gains` |
| Servo phase within 20 ns after 64 windows at 50 ppm (top level) | 0.731 ns | `make test-top_servo_model` |
| Trim within 2 LSB of a real-valued model (top level, 84 slots) | 0.489 LSB worst | `make test-top_servo_model` |
| Servo phase at the top level, 50 ppm with jitter on both clocks | 1.523 ns | `make test-top_servo_phase` |
| Trim at the top level against a real-valued model | 0.000 LSB over 72 updates | `make test-top_servo_phase` |
| Every invalid commit rolled back within one grace period | 7 of 7 too-tight sets (band, slow, fast and phase checks, servo saturation), none of 9 good ones, each as the model predicts (minimal build: 9 of 9, none of 7) | `make test-top_rollback` |
| At most 1 false fault per 1,000 random commits under traffic, every fault source counted | 0 in 1,000 commits, output exact on the primary over 7.4 million clk_sys cycles | `make top_commit_random_long` |
| Failover within 32 sys cycles (0.5% fault, 64 disciplined slots) | 20 cycles | `make test-top_discontinuity` |
| Failover within 32 sys cycles (sys-side fault 11) | 12 cycles | `make test-top_sys_fault_failover` |
| Failover within 32 sys cycles (clk_sys register integrity fault 10 and monotonic guard fault 12) | 11 cycles for each of 4 mismatches and 3 guard holds | `make test-top_sys_fault_switch` |
| Discontinuity at most 40 ns (0.5% fault, 64 disciplined slots) | 0.000 ns | `make test-top_discontinuity` |
| Failover and discontinuity at random onsets (0.5% to 3% or 300 to 1,000 ppm, either sign) | 21 cycles and 0.000 ns worst over 16 seeds | `make top-failover-seeds` |
| Discontinuity at most 40 ns (failover and failback after a transient) | 0.000 ns and 0.556 ns | `make test-top_transient_recovery` |
| Failover within 32 sys cycles (freshness fault 19 with the failover reaction) | 17 cycles from the edge sampling the toggle, alarm included | `make test-top_fresh_failover` |
| Lockstep mismatch within 3 cycles of a flipped state bit (failover controller, main and copy) | 3 and 1 clk_sys cycles | `make test-force_lockstep_fo_main`, `make test-force_lockstep_fo_copy` |
| Lockstep mismatch within 3 cycles of a flipped state bit (fault core, main and copy) | 3 and 1 clk_ref cycles | `make test-force_lockstep_fault_main`, `make test-force_lockstep_fault_copy` |
| Stuck detector compare: irq within one self-test period plus 17 cycles (4,113 clk_ref cycles) | 2,993 cycles, 9 after the round's start | `make test-force_selftest_stuck_det` |
| Stuck cross-check compare: irq within one self-test period plus 17 cycles (4,113 clk_ref cycles) | 2,989 cycles, 5 after the round's start | `make test-force_selftest_stuck_xc` |
| Detector calm answer stuck at false: irq within one self-test period plus 17 cycles | 2,993 cycles, 9 after the round's start | `make test-force_selftest_calm` |
| Missing self-test answer (ready or done low, either target): irq within one self-test period plus 17 cycles | 1,977 to 3,001 cycles, 17 after the round's start in all four cases | `make test-force_selftest_answer_det`, `make test-force_selftest_answer_xc` |
| Holdover entry at the top level: restored trim and base correction against the servo model | exact trim, 0.000 ns phase error (slow and fast fault) | `make test-top_holdover_model_slow`, `make test-top_holdover_model_fast` |
| Active set changes only whole, at a commit or rollback | 81 words read without pause over four commits and one rollback, never a mix | `make test-top_commit_whole` |
| Blame of a 0.5% deviation of clk_sys, clk_ref or the network within 164 us, at least 99% right | 1,001 of 1,001 steps right, worst 83.90 us | `make vote-stats` |
| Blame of a 300 ppm deviation within 2.62 ms, at least 99% right | 996 of 999 steps right (clk_sys 99.40%, clk_ref 99.70%, network 100%), worst 1,174.64 us | `make vote-stats` |
| Blame of band-first episodes (band 50 ns at 0.5%, 40 ns at 300 ppm), at least 99% right in each case of 100 runs per source, size, sign and servo mode | 1,598 of 1,600 right, every clk_sys and 0.5% case 100%, clk_ref +300 ppm with the servo on 98 of 100 (missed, see doc/known_issues.rst) | `make vote-band-stats` |
| False reference blame, network blame or exclusion at most 1 per 10,000 windows | 0 in 100,087 windows, sources within 100 ppm of each other with jitter | `make vote-stats` |
| A clk_sys deviation inside an episode blamed on the reference blamed on the primary within 164 us (0.5%) and 2.62 ms (300 ppm), and no move at the tail of a reference fault | 2 of 2 at each size, worst 111.32 us and 1,109.90 us, 4 of 4 tails kept on the reference | `make vote-stats` |
| Failover on a primary blame within 32 clk_sys cycles | 20 cycles | `make test-top_net_failover` |
| clk_sys 0.6% slow inside a fast episode blamed on the reference: blame moved and failed over within 164 us of the onset, and within 32 clk_sys cycles of the confirmation | 99.9 us and 20 cycles (fast check), 107.5 us and 20 cycles (reset windows), 93.7 us and 20 cycles (slow check), no move at the tail of a reference fault | `make test-top_net_episode_sys_after_ref`, `make test-top_net_episode_sys_after_ref_reset`, `make test-top_net_episode_sys_after_ref_slow`, `make test-top_net_episode_ref_tail` |
| Failover on a band episode without a rate deviation (forced primary time), within 32 clk_sys cycles of the decision | fault 6 at the next evaluation, failover 21 cycles after it | `make test-top_net_phase_fault` |
| clk_ref 0.5% fast on the secondary in lockout, confirmed within 164 us (minimal build) | 81.3 us | `make test-top_lockout_ref_fast` |
| Network lost within 4 clk_ref cycles of clk_net stopping | 3 clk_ref edges in every stop | `make test-net_bridge_stop_125`, `make test-top_net_reset_stop` |
| At most 1 false fault per 1,000 commits with the NET fields | 0 in 1,000 commits, 902 NET register reads against the model, on the tree before the fix of RR-36 | `make top_commit_random_net_long` |
| Holdover rate against the crystal (no figure in the requirements) | 0.91 ppm at nominal clocks, 46.49 ppm at a +50 ppm clk_sys offset (3.51 ppm from the disciplined rate) | `make top-holdover-rate` |

The detector figures are unit-level, the servo figures come from both levels and the failover
figures from the top-level testbench. The rows of the vote, the lockout row and the commit run
with the NET fields were measured before the move of a reference blame (design review row
RR-35). The rows of `make vote-stats`, `make vote-band-stats` and of that move were measured on
the units of this tree, which the fixes of design review rows RR-36 to RR-40 left unchanged, and the
commit run with the NET fields on the tree just before the fix of RR-36. The other figures were measured on the release 1.0 tree. The tests
behind them run in `make test` and pass on this tree, but their printed figures were not
collected again, and the longer runs outside CI (`make detector-stats`, `make
top-failover-seeds`, `make top_commit_random_long` and `make top-holdover-rate`) were not
repeated after the changes of design review rows N-1, N-2 and RR-29 to
RR-40. After a clk_sys stall, tb_valid fell at the second clk_sys edge
after the restart in all 10 stalls of `make test-top_sys_stall_valid`, where the specification
allows three. The layout and equivalence figures are under Layout and equivalence below.

### Coverage, proofs and gate level

| Check | Figure | Make target |
| --- | --- | --- |
| Line and branch coverage of rtl/ (target 90%), cover points | 98.9% of lines (1,730 of 1,749), 98.4% of branches (917 of 932), 449 of 450 cover bins with the vote's included, merged by the coverage step from a CI run of this tree on a clean clone (the tests that force a net and the known failures left out). The missed bin is listed with its reason in dv/top/cov_known_missed.tsv | `make ci` (`make COVERAGE=1 test coverage`) |
| Proofs | 16 of 16 pass, among them the vote (an episode's blame changes at most once, from the reference to the primary, and only at an evaluation with a confirmed PN check larger than its NR while the NR check of its kind is clear, and an episode raises its own fault or fault 26, both only after such a move, fault 26 first), the network bridge over resets of clk_net and clk_ref (net_resets, with one free bit of seconds and of nanoseconds), and the failover controller with a distrusted secondary held over nested clk_ref outages. fault_unit and cfg_sets each keep one bounded task (the log read-back at depth 14, the integrity check at depth 6). The invariants of the requirements are mapped to the proofs in doc/verification.rst | `make formal` |
| Synthesized and routed netlists in the gate-level test, with clk_net at 250 MHz, the vote enabled and each of the three domains reset alone in mid-traffic (Icarus Verilog, cell models) | both scenarios pass on the synthesized and the routed netlist of both builds (8 runs) | `make gate-sim` |
| Synthesized and routed netlists from unknown values in the second simulator, both scenarios | both scenarios pass on the synthesized and the routed netlist of both builds (8 runs), every control output known | `make gate-x` |

Coverage is a CI step. `make ci` builds the tests with coverage and merges their data after the
test step (see the verification plan, section Continuous integration). A whole `bash .ci/run`
confined to two cores with taskset took 72.4 minutes (target under 100), with other jobs on the
machine's other cores, on a tree of this release before its last testbench changes. On six
otherwise idle cores the run of the release 1.0 tree took 30.8 minutes, and with seven jobs on
eight cores the run of the tree before the fixes of design review rows RR-37 to RR-40 took 29.4
minutes. The run of this tree with seven jobs on eight cores took 51.7 minutes and 227 minutes
of processor time, on a machine that ran the unchanged longest proof at less than half the
earlier speed (see the verification plan). This tree was not run on two cores.

### Synthesis

`make synth` maps both builds to the ASAP7 cells at the slow corner, writes its reports into
`$(BUILD_DIR)/synth/<build>` and fails when a register pair, its compare, an integrity level or
a lockstep copy listed in syn/redundant.txt is missing from the netlist (tools/README.rst describes the run). The
constraints hold back 10% of each period as setup uncertainty, because synthesis spends any
slack it is given on area. The spare time below is the slack plus that uncertainty.

| Figure (`make synth`) | Default build | Minimal build |
| --- | --- | --- |
| Flip-flops | 51,989 | 32,239 |
| Cells and area (library units) | 230,461 and 33,075 | 145,685 and 20,634 |
| Register bits turned into constants | 117 | 115 |
| Register bits of the source without a flip-flop | 1,611 | 570 |
| clk_sys spare time by the layout estimate (target 10%) | 289 ps (10.4%) | 290 ps (10.4%) |
| clk_sys spare time, ideal clocks before buffering | 64 ps (2.3%) | 123 ps (4.4%) |
| clk_ref spare time, ideal clocks before buffering | 4,652 ps (23.3%) | 4,653 ps (23.3%) |
| clk_net spare time, ideal clocks before buffering | 2,337 ps (58.4%) | no clk_net logic |
| Paths from an input port to an output port | 0 | 0 |
| Rules of syn/redundant.txt not met | 0 of 23 | 0 of 19 |

Both builds were synthesized from the RTL of this tree, one after the other, with simulation
runs on the other cores. With ideal clocks the latest clk_sys path of both builds runs in the
interpolator, from the flag value_plus_q, which drives all 32 bits of plus_high_q, into that
register. Ideal clocks give every net a delay by its fan-out before any buffer is placed, so
this high-fanout flag looks slow there. The layout buffers it and meets timing (below), and the
layout estimate of synthesis keeps the 10% rule of both builds. The clk_ref figure is set by
the activity code of clk_sys, which the constraints bound to one clk_sys period (2,778 ps) and
which meets it with 2,652 ps to spare. The latest clk_net path runs from the net_valid port into
the network holding register.

### Layout and equivalence

`make pnr-<build>` places and routes a synthesized build on ASAP7 with the stock OpenROAD flow
scripts, from pnr/config.mk and the same syn/wtb.sdc as synthesis, and times it at the slow (WC)
and fast (BC) corners with the extracted wires. Each build is laid out whole, as one block.
Synthesis and layout took about 12 minutes for both builds on six cores of a machine that ran
simulations beside it, so nothing is gained by splitting them into units. The figures are
read back from the final layout by pnr/report.tcl, and the run fails on an unrouted net, a
router DRC entry, a port without delays or a negative slack. The constraints keep their 10%
setup uncertainty (278 ps on clk_sys) in the layout, so the setup slack below is what remains
beyond it. `make eq-pnr-<build>` then proves the routed netlist equal to the RTL of its build,
from a reset of all three domains (tools/README.rst describes both runs, doc/verification.rst
what they check). Both builds below were laid out from the synthesis above, in a new run of the
whole flow rather than an ECO, and the tree holds no ECO or metal-change scripts.

| Figure (`make pnr-<build>`, `make eq-pnr-<build>`) | Default build | Minimal build |
| --- | --- | --- |
| Die at 50% utilization | 261.2 by 261.2 um | 207.1 by 207.1 um |
| Cells after layout, without fill and tap cells | 240,317 | 151,849 |
| Flip-flops | 51,989 | 32,239 |
| Signal nets routed | 247,044 of 247,044 | 156,381 of 156,381 |
| Router DRC violations | 0 | 0 |
| Worst setup slack, WC and BC | 324.7 ps and 887.2 ps | 346.6 ps and 895.3 ps |
| Worst hold slack, WC and BC | 45.8 ps and 21.2 ps | 57.7 ps and 22.6 ps |
| clk_net setup and hold slack at 4,000 ps, WC and BC | 1,996.3 and 2,017.0 ps, 69.2 and 31.8 ps | no clk_net logic |
| Activity codes against one period of their clock, WC and BC | clk_sys 2,663.8 and 2,725.2 ps, clk_net 3,886.5 and 3,948.5 ps | clk_sys 2,664.6 and 2,726.3 ps |
| Routed netlist against the RTL, from a reset of all three domains | equivalent (2 minutes) | equivalent (2 minutes) |

At the slow corner the latest clk_sys path of the default build runs in the output stage, from
u_failover.u_out.out_time into itself, and that of the minimal build from the primary time into
pri_advance_q of the same stage. At the fast corner the latest clk_sys paths are the outputs
pslverr (default) and prdata (minimal) against their port budgets. The worst hold paths are short register-to-register
paths, which the flow padded with hold buffers. The equivalence check names all three reset
pins, so it claims that every run of the netlist that starts with all three resets low behaves
as the RTL does, and says nothing about the state before the first reset. Without the reset the
check of the default build had to match every power-up state and ended without an answer at its
one-hour limit on an earlier tree.
