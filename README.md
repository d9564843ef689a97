# Resia-CC

Resia-CC is the congestion-control and pacing engine of an 800 Gb/s AI-fabric NIC. It sits beside the packet datapath, takes parsed feedback (acknowledgments, negative acknowledgments, grants, congestion notifications, requests to send and receive progress), and decides which flow sends next, on which path, and which grants leave. The full build holds 16,384 flow contexts and 4,096 destinations with 16 paths each, and is written for one clock at 450 MHz in ASAP7. The specification is doc/interface.rst.

```
                 +-------------------------------------------------------------+
  s_axil ------->| rcc_csr: registers, flow commands, time base, counters, irq  |---> irq
                 +----+--------------------------------------------------+-----+
                      | commands                                         ^ counts
                      v                                                  |
  s_axis_fb  --->+-------------+ issue  +-----------------+ wake  +--------------+
  s_axis_req --->| rcc_ingress |------->| rcc_ctx_store   |------>| rcc_tx_pacer |
                 | checks,     |<-------| FB and TX banks |       | wheel L0, L1,|
                 | issue window| banks  | RMW pipeline    |       | overflow,    |
                 +--+-------+--+        | rcc_rate_unit   |       | ready lists  |
        RTS, RX    |       | probe ack  | rcc_delay_est   |       +---+------+---+
        progress   |       v            +--------+--------+       pop |      ^ done
                   |  +--------------+  TX read  |                   v      |
                   |  | rcc_path_sel |<--------- | -------------+----------------+
                   |  | path table,  | choice    +------------->| rcc_tx_arbiter |---> m_axis_tx
                   |  | probes       |-------------------------->| DRR, pipeline, |
                   |  +--------------+  probes                   | decision queue |
                   v                                             +----------------+
          +-----------------+   slots   +-----------------+
          | rcc_grant_sched |---------->| rcc_grant_pacer |-------------------------> m_axis_grant
          | demand table,   |<----------| spacing, bucket |
          | SRPT, active set|  commits  +-----------------+
          +-----------------+

  rcc_timer: per-flow RTO deadlines and the grant-slot timers. It takes arms from the
  transmit pipeline and refreshes and check answers from the feedback pipeline, sends
  RTO checks to ingress, and times the grant slots of rcc_grant_sched.
```

## Features

What this build does, each item tested as the Results section says:

- AXI4-Stream feedback and request ports with descriptor checks and drops counted by reason. Each event carries its transfer cycle as its event time. The issue window keeps the events of one flow in arrival order, issues them on consecutive cycles if they arrive so, and issues every event within 6 cycles of its transfer. Flow commands and RTO checks keep one issue slot in 8 under port load.
- Flow context store: FB and TX tables in 16 banks of single-port SRAM on an XOR-fold of the flow ID, and a read-modify-write pipeline that writes FB 10 cycles after the issue and forwards results, so one flow can be hit on every cycle. Each bank has an FB write buffer of 16 entries, in which later writes of a flow replace its buffered one, and a TX write buffer of 6 entries, both searched by every read. Every event reaches FB within 16 cycles of its transfer for any traffic on the ports, which an assertion checks and FB_LAT_MAX records. Ingress takes a beat only while every bank has write-buffer room for all the events it holds, and holds each event's bank against the transmit pops until it issues. A bank kept from waiting pops makes the ports space their events, so the pops keep one cycle in three of it.
- Pull mode (unscheduled window, credit against grants, a packet cut at grant_end when a grant ends part-way into it, RTS decisions when demand is unannounced), sender mode (rate and window with decrease on congestion marks, NACKs and RTT above target, additive increase), and hybrid mode, chosen per flow or by class default, changed at a packet boundary by MODIFY.
- Reciprocal (seed table and one Newton step, five stages) from rate to interval within 2^-16, and a delay estimator with srtt, rttvar and RTO.
- Timer unit: per-flow RTO deadlines in 16 banks, scanned every 4,096 cycles, with one check pending per flow. An RTO check, validated in the feedback pipeline, rewinds data in flight (with a rate and window cut in sender and hybrid mode, and a failure counted against the flow's path) or resends the RTS of a flow waiting for credit (its credit test cuts the packet at grant_end as a pass does), and doubles the RTO up to RTO_MAX. Under stream load checks are taken one per 256 cycles. The 64 grant-slot timers sit in the same unit.
- Transmit pacer with a level-0 wheel per class, a shared level-1 wheel of 2,048 slots of 512 cycles with eight lists per slot, an overflow list, and striped ready lists that read each stripe's links ahead of its pops (two reads per cycle), so one class can pop on every cycle. Level-1 cascades take either free level-0 insert port, and pops are held while the time RAM queues hold 21 ops, which bounds each queue at 42. A time-base write with flows listed keeps level-0 flows' remaining delay and releases level-1 and overflow flows at their stored time in the new base. Transmit arbiter with deficit round robin over 8 classes, a 32-entry decision queue and two decision slots per output beat. The specification gives the service bound of a due flow, which the scoreboard checks on every decision (with the held cycles of the bank counted from the ports in the test that floods one bank).
- Path selector with spray, flowlet and fixed policies on the echoed depth of every accepted ACK and NACK, path failure after RTOs, failed-path probes, PROBE_ACK recovery and unreachable retry.
- Receive side: demand table, SRPT buckets, 8 active senders per class, demotion, grant spacing, downlink token bucket, grant timeout (timed in the timer unit) and write-off.
- AXI4-Lite register map with flow commands (SETUP, TEARDOWN, MODIFY, READ, RX_SETUP, RX_TEARDOWN), every parameter a register with its range, 64-bit counters per class (decisions, bytes, accepted events by type, congestion marks, drops by reason, RTOs, grants) and per path index (data decisions, bytes, timeouts, failures), interrupts and the worst feedback latency (FB_LAT_MAX). The C header is sw/rcc_regs.h.

## Layout

| Folder | Contents |
|---|---|
| rtl/ | SystemVerilog; file lists rcc.f (full build, top rcc_top) and rcc_layout.f (1,024 flows and 256 destinations, top rcc_top_layout) |
| dv/ | cocotb testbench library (tb/), top-level tests (tests/), unit testbenches (unit/), proofs with their simulation harnesses (formal/), the gate-level test (gates/), Murphi models (murphi/), mutant table (mutants/), macro simulation models (macros/), known_issues.txt |
| doc/ | interface.rst (the specification), design_review.rst |
| syn/ | timing constraints (rcc.sdc), and the layout flow's settings (layout.mk), hooks (layout_hold.tcl, layout_signoff.tcl) and result table (layout_report.py), and the units' stand-ins for the equivalence check of the top (unit_boxes.py) |
| sw/ | rcc_regs.h |
| tools/ | everything specific to the team's tools, see tools/README.rst |

## Running

The test command is `make -j8 test` (any job count works). Long test modules run in parts, each its own simulator run, so a parallel make runs them side by side (`TEST_PARTS_` in the Makefile), and every case keeps its `module.case` name. CI (.ci/run) installs the Python packages, runs `make lint` and `make elab`, and then `make -k -j8 ci` (one job per core), which runs the test command's runs, `make formal`, `make coverage` and `make mutants` side by side in one parallel make, long runs first (`TEST_LONG` in the Makefile), each step with its own check. `make test-order` prints the order in which the runs start. `make test SEED=n` moves every test's stimulus seed by 1,000,000 x (n - 1), and SEED 1 is the suite's own stimulus.

- `make formal` runs the SymbiYosys proofs in dv/formal (see dv/formal/README.rst).
- `make coverage` runs the test modules again under Verilator with line and branch coverage. It fails when a file or the total is below 90% of its lines or branches, a module did not run, or a cover point of dv/test_plan.rst was missed (a point whose test is a listed known issue is reported, not failed). Assertion sections and elaboration-only constant functions are left out, as dv/test_plan.rst says.
- `make mutants` runs the mutant table's rows for the units whose tests pass.

On a clean clone with 8 cores, the whole CI run of this tree took 59 minutes (.ci/run, its steps sharing the cores in one make). That is above the half hour that CI aims at. The steps cannot be much shorter by ordering, since the cores stay busy to the end, and test_throughput alone takes about 24 minutes.

Outside CI:
- `make model` runs the two Murphi models (the rumur package must be installed).
- `make synth` synthesizes and times the full build, and `make synth SYNTH_TOP=<module>` one unit with the full configuration.
- `make eqcheck` synthesizes each unit of the layout build alone at the layout configuration and proves its netlist equal to its RTL, with the memory macros compared at their pins. It then proves the logic of the layout top between the units, with every unit a black box in both designs (syn/unit_boxes.py writes a stand-in for each unit that holds one black box with all its pins). Only a proof passes. `make eqcheck-netlist EQ_UNIT=<unit> EQ_NETLIST=<file> [EQ_STAGES=<folder>]` proves a netlist made elsewhere, such as a routed one, in the same way. The context store's proof needs about 12 GB.
- `make gatesim` synthesizes the layout build and runs dv/gates/test_gates.py on the netlist from unknown register values, with the ASAP7 cell models and the macro models and no timing checks. Every control output (each stream's tvalid and tready, the AXI4-Lite valid and ready signals, irq) must be known in every cycle after reset, and test_smoke.test_reset_values and test_pull.test_grant_cut must pass against the model. The run needs about 11 GB (12 GB free) and about an hour.
- `make pnr` takes units of the layout build (1,024 flows and 256 destinations) one at a time through synthesis and the stock OpenROAD-flow-scripts on ASAP7 (`$FLOW_HOME`, platform asap7), from syn/layout.mk and syn/rcc.sdc at 450 MHz, with minimum and maximum delays on every port. Each unit's module is synthesized alone with the layout configuration. A unit fails unless every net is routed, the router's DRC and wiring checks find nothing, setup and hold slack are not negative at the slow (WC) and fast (BC) corners after extraction, and its routed netlist is proved equal to its RTL (`make eqcheck-netlist`). `PNR_UNITS` names the units. By default these are the ingress, grant pacer, path selector, transmit arbiter, registers, grant scheduler and timer, the last two at the full layout size although they are past 40,000 cells. The memory macros are the ASAP7 platform's own fakeram abstracts (LEF and Liberty in `$FLOW_HOME/platforms/asap7`). Their Liberty view is for the typical corner only, so it is read at both corners. The table is written to build/pnr/summary.txt.

Which tool runs each step is in tools/README.rst.

## Measured results

Figures come from the runs named beside them, on this tree unless stated. Targets are the requirements' figures.

| Figure | Measured | Target | Run |
|---|---|---|---|
| Transmit decisions per cycle, 16,384 active flows over 8 classes, 100,000 cycles, 25% back-to-back repeats, 5% backpressure, RTO checks acting | 0.9958 | 0.98 | `make test`, test_throughput.test_throughput |
| Feedback events per cycle, same run | 0.9973 | 0.98 | `make test`, test_throughput.test_throughput |
| Transmit decisions per cycle, the same load with all 16,384 flows in one class | 0.9964 | 0.98 | `make test`, test_throughput.test_throughput_one_class |
| Feedback events per cycle, same run | 0.9973 | 0.98 | `make test`, test_throughput.test_throughput_one_class |
| Worst feedback latency, transfer to FB write (FB_LAT_MAX), 8-class run with 512 sender-mode flows receiving marks | 14 cycles | 16 cycles | `make test`, test_throughput.test_throughput |
| Worst wait of a due flow against its service bound, same run | 43,490 against 72,433 cycles | within the bound | `make test`, test_throughput.test_throughput |
| Feedback latency at light load, 24 marks | 12 cycles | 16 cycles | `make test`, test_sender.test_feedback_latency |
| Worst feedback latency, runs of 48 distinct flows of one bank | 12 cycles | 16 cycles | `make test`, test_bank_runs.test_bank_run_long |
| Decisions before their eligible time | 0 | 0 | `make test`, every top-level test |
| Worst rate error of 64 paced flows over 1,000 packets, one flow per slot | 0.009% | 0.5% | `make test`, test_throughput.test_pacing |
| Same, with 64 flows eligible in one cycle, 5% backpressure | 0.053% | 0.5% | `make test`, test_pacing_slot.test_crowded_slot |
| Same, 64 flows of one context bank with their ACKs | 0.110% | 0.5% | `make test`, test_pacing_bank.test_crowded_slot_one_bank |
| Same, while duplicate GRANTs fill every free feedback cycle of that bank | 0.312% | 0.5% | `make test`, test_pacing_bank.test_crowded_slot_one_bank_flood |
| Second packet after a spacing longer than the level-1 span (1,047,081 to 1,114,118 cycles, the lowest rate through the overflow list) | 6 cycles after its eligible time | not before it | `make test`, test_pacer_rules.test_far_times |
| First pass after a SETUP over a listed entry, level 1 (399,543 cycles ahead) and overflow list (2^28 ahead) | 398,692 and 754 cycles | 2^21 cycles | `make test`, test_pacer_rules.test_far_times |
| Restart after a hold longer than MAX_LAG, and catch-up within it | every flow restarts once with no burst, or catches up by the rule, READ matching the model | the maximum-lag rule | `make test`, test_pacer_rules.test_lag_restart_tready, test_lag_restart_credit, test_lag_boundary |
| Time-base writes (steps of 7 to 300 cycles and of 37 to 1,500 level-1 slots, forward and back, alone and in runs) over torn-down flows listed in level 0, level 1 and the overflow list, set up again during the sweep | every first pass within its bound, every posted packet sent, READ and counters matching the model | the rules of a time-base write | `make test`, test_time_base.test_small_steps, test_large_steps |
| Reciprocal worst relative error, 128,316 rates | 2^-16.99 | 2^-16 | `make test`, test_rate_unit |
| Share of the deep path (3x depth) under spray at the top, feedback events 1,500 to 2,000 | 0.00% (439 decisions), first 100-decision window below 5% at event 95 | below 5% within 2,000 events | `make test`, test_paths.test_path_balance |
| Latest RTO check after its time, 512 flows timing out together, measured to the decision that shows it | 6,718 cycles | 8,192 cycles | `make test`, test_timeout.test_incast_timeouts |
| Same 512 flows with a feedback beat on every cycle | 252,625 cycles | 270,080 (8,192 + 256 x 1,023) | `make test`, test_timeout.test_incast_timeouts_loaded |
| RTO backoff, RTO_MIN 2,000 and RTO_MAX 16,000 | 4,000, 8,000, 16,000, 16,000, 16,000 | doubling up to RTO_MAX | `make test`, test_timeout.test_rto_backoff |
| Receive-side grant rate in an incast of 300 senders | 222.01 bytes per cycle against DOWNLINK_RATE 222.00 | link rate | `make test`, test_grant.test_incast_many_senders |
| Grant rate with grants looped back to the senders of the same engine | 135.26 bytes per cycle against DOWNLINK_RATE 160 | at most the link rate | `make test`, test_loopback.test_grant_loopback |
| Worst slack at the ASAP7 slow corner, full build, 450 MHz, on this tree before the level-1 sweep and receive backlog fixes (design review RL22, RL24) | -176.9 ps ideal clock, +28 ps layout estimate | 0 | `make synth` |
| Full build size, same run | 1,522,629 cells, 336,667 registers, 1,277,847 um2 | | `make synth` |
| Layout of the units of the layout build at 450 MHz: worst setup and hold slack at the slow (WC) and fast (BC) corners, router DRC, equivalence | 7 of 9 units pass on this tree: worst setup +2.6 ps (rcc_timer, WC), worst hold +5.8 ps (rcc_tx_arbiter, BC), 0 DRC violations, 0 unrouted nets, every routed netlist proved. Per unit (setup WC / hold BC, cells after layout): ingress +88.0/+10.0 (21,614), grant pacer +32.3/+7.2 (45,761), path selector +62.5/+10.1 (53,040, 10 macros), transmit arbiter +34.1/+5.8 (102,145), registers +197.5/+8.5 (108,111), grant scheduler +10.6/+7.5 (153,217, 8 macros), timer +2.6/+10.1 (214,675). The transmit pacer and the context store were not run on this tree | no negative slack, no violation, proved | `make pnr` |
| Equivalence of each unit's synthesized netlist with its RTL, layout build, macros compared at their pins | all 9 units proved (rcc_ctx_store, 722,603 cells, in 1,975 s; rcc_tx_pacer, 324,346 cells, in 4,097 s, on its RTL before the level-1 sweep fix of design review RL22; the others in 8 to 249 s) | every unit proved | `make eqcheck` |
| Equivalence of the layout top's own logic, units as black boxes | proved (13 cells, 9 boxes compared at their pins) | proved | `make eqcheck` |
| Gate-level run of the layout netlist (1,525,658 cells) from unknown state, on the RTL before the level-1 sweep fix of design review RL22: control outputs after reset, reset values, pull-mode grant cut against the model | control outputs known in all 1,023 and 4,470 cycles after reset, test_smoke.test_reset_values and test_pull.test_grant_cut pass | pass | `make gatesim` |
| Murphi credit model | 1,035,744 states, no error | | `make model` |
| Murphi pipeline model (no timed flow) | 980,748 states, no error | | `make model` |
| Proofs of the FIFOs, the skid buffer and the context write buffer | every task passes (19 tasks), the full proofs by abc pdr | | `make formal` |
| Line and branch coverage of rtl/ | 99.4% of lines and 98.2% of branches, every file at 90% or more (lowest lines rcc_ctx_banks.sv at 93.8%, lowest branches rcc_grant_merge.sv at 90.3%), 19 of 19 cover points | 90%, every cover point | `make coverage` |
| Mutant table (30 rows of deliberate test bugs) | 28 killed, 1 proved equivalent (row 13), 1 waived (row 18) | every row killed or proved, at most two waived | `make mutants` |

## Known issues

Tests that fail and stay in the suite are listed in dv/known_issues.txt, which `make test` reads.

- In test_pacing_bank.test_crowded_slot_one_bank_flood the scoreboard adds to the service bound of the flooded bank's flows an upper bound of the cycles in which that bank is kept from the pops (the term H), counted from the events, commands and checks that the ports show and from the pacer's hold rule. That bound covers the whole wait there, so in that test the rate and eligibility checks are the ones that can fail. Three flows of the bank wait 508 to 524 cycles. A trace of the RTL found 363 to 374 cycles of each wait with the bank not ok and a pop in every other cycle, so those waits are within the specification's bound (682 to 693 cycles with H). The count from the ports leaves out the cycles in which passes in flight fill the bank's TX write buffer. Every other test counts H as 0, which is tighter than the specification whenever a bank is held, and they pass.
- Timing is not met on ideal clocks. The full-build synthesis of this tree before the level-1 sweep and receive backlog fixes (`make synth`) misses 450 MHz by 176.9 ps on ideal clocks and meets it by 28 ps by the layout estimate, with 1,522,629 cells and 336,667 registers. The worst paths are the level-0 insert stage from the wheel's lag (-176.9 ps), the context store's result recurrence (-175.5 ps), the level-1 head RAM address from the level-1 insert queue (-158.7 ps), the path selector's probe wrap bits (-123.2 ps) and the grant slots (-85.7 ps). Synthesized alone, the transmit pacer misses by 253.1 ps with the level-1 sweep fix and by 258.9 ps before it (`make synth SYNTH_TOP=rcc_tx_pacer`). The full build was not synthesized again after the two fixes. On the branches before the merge, the units alone gave: ingress +80.6 ps, timer +62.9 ps, feedback rules +14.3 ps, path selector +26.6 ps, feedback rate +152.6 ps, arbiter -20.8 ps, context store -56.0 ps (in the rate stage's window recurrence and the reciprocal's correction product), grant scheduler -110.8 ps and grant pacer -24.9 ps (both only from input ports, which the constraints give a third of the cycle), ready lists -313.3 ps (only from input ports). Full-build figures vary by up to about 150 ps between runs of the same RTL while the clock is missed, because the synthesis relaxes other paths then.
- `make pnr`, `make eqcheck` and `make gatesim` ran on this tree before two RTL fixes and the assertions added with and after them: the level-1 sweep start (design review RL22, rcc_wheel_l1.sv, a part of the transmit pacer, which `make pnr` does not take) and the ingress's receive backlog (RL24, rcc_ingress.sv). Neither the layout and equivalence of the ingress and the pacer nor the gate-level run were repeated after them. Synthesized alone after its change, the ingress meets 450 MHz by 102.1 ps at the layout size (13,952 cells, from 10,768).
- `make pnr` does not take the transmit pacer or the context store by default. The pacer (307,649 cells at the layout size) routed with no DRC violation and met hold, but missed setup at the slow corner by 322.8 ps, from the time base to the level-1 walker's round-robin register, in one run on the RTL before the pacer was re-pipelined (`make pnr PNR_UNITS=rcc_tx_pacer`). Its routed netlist's proof was stopped without a verdict. The context store (723,088 cells) was not run, because by the memory of the smaller units' runs it would need more than the machine had free, and no reduced configuration of it exists. Neither unit was run on this tree, for the same reason.
- Hold at the layout corners is met by buffers on most registers and inputs. The clock uncertainty of 50 ps also counts at hold, and the 20 ps minimum input delay is taken against the ideal clock edge while the clock tree inserts about 140 ps. The ingress grows from 10,946 cells synthesized to 21,614 after layout.
- The fakeram Liberty views are for the typical corner only, so macro timing is the same at the slow and fast corners.
- The gate-level pull-mode case runs after the reset-value case in the same simulator run, so registers without reset start from the values that case left, not from X. `make gatesim GATE_CASES=test_grant_cut` runs it alone from unknown state, which has not been run.
- The full build is about 1.52 M cells, most of it the FB write buffers of 16 entries per bank that the feedback latency needs, with their search on every read.
- At full load with all flows in one class, level 0 runs about 870 of its 1,020 slots behind and about 5% of reinserts go through level 1, which cost no pops in the measured runs. If every slot were occupied the lag could saturate, and the time RAM's pop hold would then cost pops. Plain wakes of sleeping flows at one per cycle are served at one per cycle, so pops stay held for the length of such a burst.
- A restart wake (SETUP) of a flow listed in level 1 or the overflow list can reach the level-1 walkers after they have read the flow's stored time, because walker reads of a time RAM bank go ahead of its queued ops. The flow then leaves at its old time, up to about 960 cycles after the cascade start of its slot, or up to one more revolution from the overflow list or a sweep put-back, and its first pass moves it to the new class with no decision. This is within the 2^21 cycles that the specification gives for the first pass after such a SETUP, but the restart is not taken at the handling that read the old time (design review RL23, not fixed).
- The top-level time-base test does not catch the level-1 sweep fault of design review RL22: with that fix taken out of a copy of the RTL it still passed, because the ports do not show when the sweep reaches a slot. The pacer unit tests catch it. The specification lets TIME be written only while no flow is set up, so the test writes it over torn-down flows whose entries are still listed.
- Under full stream load checks are taken one per 256 cycles, so a burst of n timeouts takes up to 256 n cycles more to act. The resends of 512 flows timed out together under a feedback beat on every cycle spread over 252,932 cycles. This is within the rule of 8,192 cycles plus 256 for every check of another flow taken meanwhile (each flow's first check and its disarming check, up to 1,023), which test_timeout.test_incast_timeouts_loaded judges. Pending checks are not taken by age, so a check can wait behind checks that came due after it.
- The check bound grows by 256 cycles for every check taken while any beat waited, and one beat can let a check count, so with sparse beats a test bounds a check's lateness only loosely.
- A flow that is not waiting but still has unsent, credited backlog is re-armed and checked once per RTO (design review TM9), which is what loads the check share in the throughput run.
- The specification does not say in which cycle a write to a class register, MTU, HYSTERESIS or the grant pacer's registers (GRANT_INTERVAL, DOWNLINK_RATE, DOWNLINK_BURST) reaches the pipelines. The tests write them while the affected traffic is quiet. The timing changes of this tree take those writes into flops, so they reach the pipelines one cycle later than before.
- The ingress's receive backlog of 16 beats absorbs bursts. Receive events arriving at one per cycle for a long time, with the grant scheduler's promotions, releases and relists mixed in, could still fill it and hold the ports. The context store's feedback latency assertion has no exemption for events taken behind a receive or probe beat that waits for its output, which the specification exempts from the 16-cycle bound, so it would fire in that case. Neither was reproduced.
- An event taken behind an RTS, RX_PROG or PROBE_ACK beat waits for that beat, so the 6-cycle issue bound holds only while the receive side and the path selector take their events as they come. While commands or checks wait without end, the ports keep 7 of 8 issue slots, below the 0.98 events per cycle target for that time.
- The proofs cover the shared queue blocks only, and the write buffer in its age-ordered form. The replacing form that the FB buffers use is not proved.
- The Murphi pipeline model runs without a timed flow to stay within five minutes. With one timed flow it found no error in 5,947,736 states but took 635 s. Both models model the rules of the specification, not the timer unit's queues as built.
- With random initial register values (`INIT=random`), some seeds stop at cycle 0 on the registers' ready-in-reset assertion, because the clock's first edge comes before the reset edge when both start at 0. This is an artifact of the testbench's clock start. Starting the clock low would shift every test's clock phase and was not run on the whole suite.
- No counter test takes a counter past 2^32, so the latched high word is seen holding 0 only.
- Mutant row 18 (cross-class promotion order, which the specification does not fix) is waived.
- On a clean clone with 8 cores, CI takes about 59 minutes, above the half hour that it aims at.
