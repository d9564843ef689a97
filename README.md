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

What this build does. Each item has its tests in dv/, which `make test` runs, and the Results section gives the figures that they measure:

- AXI4-Stream feedback and request ports with descriptor checks and drops counted by reason. Each event carries its transfer cycle as its event time. The issue window keeps the events of one flow in arrival order, issues them on consecutive cycles if they arrive so, and issues every event within 6 cycles of its transfer. Flow commands and RTO checks keep one issue slot in 8 under port load. s_axis_fb takes an RTS, RX_PROG or PROBE_ACK only while a place is free for it behind ingress (17 receive places, 4 probe places), so no event waits behind a receive or probe beat and every event keeps its issue bound and its 16-cycle feedback latency for any traffic. Both ports also wait while 24 restarts of listed flows wait in the pacer, which leaves the pacer room for every restart still on its way.
- Flow context store: FB and TX tables in 16 banks of single-port SRAM on an XOR-fold of the flow ID, and a read-modify-write pipeline that writes FB 10 cycles after the issue and forwards results, so one flow can be hit on every cycle. Each bank counts 16 FB write reservations. FB writes wait in one buffer of 21 entries shared by the 16 banks, and TX writes in one of 14 (at most 6 of a bank), in which a later write of a flow replaces its buffered one. Both are searched by every read and drained by three lanes into banks that are not read in that cycle. Every event reaches FB within 16 cycles of its transfer for any traffic on the ports, which an assertion checks and FB_LAT_MAX records. Ingress takes a beat only while every bank has write-buffer room for all the events it holds, and holds each event's bank against the transmit pops until it issues. A bank kept from waiting pops makes the ports space their events, so the pops keep one cycle in three of it.
- Pull mode (unscheduled window, credit against grants, a packet cut at grant_end when a grant ends part-way into it, RTS decisions when demand is unannounced), sender mode (rate and window with decrease on congestion marks, NACKs and RTT above target, additive increase, and a window never taken below one MTU by the credit tests, so a flow with backlog always sends), and hybrid mode, chosen per flow or by class default, changed at a packet boundary by MODIFY.
- Reciprocal (seed table with a tabulated Newton base and slope, one product, five stages) from rate to interval within 2^-16, and a delay estimator with srtt, rttvar and RTO.
- Timer unit: per-flow RTO deadlines in 16 banks, scanned every 4,096 cycles, with one check pending per flow. An RTO check, validated in the feedback pipeline, rewinds data in flight (with a rate and window cut in sender and hybrid mode, and a failure counted against the flow's path) or resends the RTS of a flow waiting for credit (its credit test cuts the packet at grant_end as a pass does), and doubles the RTO up to RTO_MAX. Under stream load checks are taken one per 256 cycles. The 64 grant-slot timers sit in the same unit.
- Transmit pacer with a level-0 wheel per class, a shared level-1 wheel of 2,048 slots of 512 cycles with eight lists per slot, an overflow list, and striped ready lists that read each stripe's links ahead of its pops (two reads per cycle), so one class can pop on every cycle. Level-1 cascades take either free level-0 insert port, and pops are held while the time RAM queues hold 21 ops, which bounds each queue at 42. A time-base write with flows listed keeps level-0 flows' remaining delay and releases level-1 and overflow flows at their stored time in the new base. A SETUP or MODIFY of a flow listed in level 1 or the overflow list lists it again in level 0, due at once, and a walk drops the old entry when it reaches it. One listed in level 0 more than 32 cycles ahead is taken out of its slot list and listed again, due at once, by an unlink engine with a queue of 48 restarts, and one taken by a level-1 cascade before its level-0 insert is offered to level 0 due now, and a raised rate reaches the flow's next packet in every level and on the way between them. A pass whose next time lies at most 16 cycles ahead lists its flow through a near store of one flow per class, which puts it in a ready list in the cycle before its time. The passes of one flow can then come 18 cycles apart, and a lone flow of 4,096-byte packets keeps the line rate. Transmit arbiter with deficit round robin over 8 classes, in which only a data decision is refunded, so a pass without one costs its class a whole MTU, a 32-entry decision queue and two decision slots per output beat. The specification gives the service bound of a due flow, which the scoreboard checks on every decision (with the held cycles of the bank counted from the ports in the test that floods one bank).
- Path selector with spray, flowlet and fixed policies on the echoed depth of every accepted ACK and NACK, path failure after RTOs, failed-path probes, PROBE_ACK recovery and unreachable retry.
- Receive side: demand table, SRPT buckets (doubly linked, so RX_TEARDOWN takes a waiting entry out), 8 active senders per class, demotion, grant spacing counted from each grant's transfer and kept while a sender loses and regains its slot, downlink token bucket, grant timeout (timed in the timer unit) and write-off.
- AXI4-Lite register map with flow commands (SETUP, TEARDOWN, MODIFY, READ, RX_SETUP, RX_TEARDOWN), every parameter a register with its range, 64-bit counters per class (decisions, bytes, accepted events by type, congestion marks, drops by reason, RTOs, grants) and per path index (data decisions, bytes, timeouts, failures), interrupts and the worst feedback latency (FB_LAT_MAX). The specification gives the cycle in which a write to each class register, MTU, HYSTERESIS and the grant pacer's registers reaches the pipelines. The C header is sw/rcc_regs.h.

## Layout

| Folder | Contents |
|---|---|
| rtl/ | SystemVerilog; file lists rcc.f (full build, top rcc_top) and rcc_layout.f (1,024 flows and 256 destinations, top rcc_top_layout), and the lint waivers (lint_waivers.vlt) |
| dv/ | cocotb testbench library (tb/), top-level tests (tests/), the test plan with its cover points (test_plan.rst), the narrow build's top (rcc_top_narrow.sv), unit testbenches (unit/), proofs with their simulation harnesses (formal/), the gate-level test (gates/), Murphi models (murphi/), mutant table (mutants/), macro simulation models (macros/), known_issues.txt |
| doc/ | interface.rst (the specification), design_review.rst |
| syn/ | timing constraints (rcc.sdc), and the layout flow's settings (layout.mk), hooks (layout_hold.tcl, layout_signoff.tcl) and result table (layout_report.py), and the units' stand-ins for the equivalence check of the top (unit_boxes.py) |
| sw/ | rcc_regs.h |
| tools/ | everything specific to the team's tools, see tools/README.rst |

## Running

The test command is `make -j8 test` (any job count works). Long test modules run in parts, each its own simulator run, so a parallel make runs them side by side (`TEST_PARTS_` in the Makefile), and every case keeps its `module.case` name. A top-level module runs on the full build unless it names another in `RCC_BUILD`, or lists several in `RCC_BUILDS`, in which case it runs once on each listed build. The first build listed is its main build, which `make coverage` runs, and the runs of the others go to folders named with `@` and the build (`build/test/tests/test_port_rules@full`). The test summary names the build of every failure, and an entry of dv/known_issues.txt covers every build of its module. test_port_rules, test_send_rules, test_grant_rules, test_generation, test_pacer_modify and test_arbiter_corners, which hold the cases of the port rules, run on the layout, full and narrow builds. CI (.ci/run) installs the Python packages, runs `make lint` and `make elab`, and then `make -k -j8 ci` (one job per core), which runs the test command's runs, `make formal`, `make coverage` and `make mutants` side by side in one parallel make, long runs first (`TEST_LONG` in the Makefile), each step with its own check. `make test-order` prints the order in which the runs start. `make test SEED=n` moves the stimulus seed of every test that draws it through the testbench by 1,000,000 x (n - 1), and SEED 1 is the suite's own stimulus (the unit tests that derive their stimulus otherwise are listed under Known issues).

- `make lint` runs Verilator (-Wall, with the waivers and their reasons in rtl/lint_waivers.vlt) and slang on the full and the layout build, and checks that every RTL file is exactly as Verible formats it.
- `make elab` has synthesis read the full and the layout build, and fails on a latch, a combinational loop or an undriven or multiply driven net. The memory macros stay black boxes.
- `make formal` runs the SymbiYosys proofs in dv/formal (see dv/formal/README.rst).
- `make coverage` runs the test modules again under Verilator with line and branch coverage. It fails when a file or the total is below 90% of its lines or branches, a module did not run, or a cover point of dv/test_plan.rst was missed (a point whose test is a listed known issue is reported, not failed). Assertion sections and elaboration-only constant functions are left out, as dv/test_plan.rst says.
- `make mutants` runs the mutant table's rows for the units whose tests pass.

On a clean clone with 8 cores and an empty HOME, the whole CI run (.ci/run) took 130 minutes beside two unit layouts, two synthesis runs and the gate-level run, on the tree before two last changes: the near place write's relink flag (design review PT20) and two list edits of the testbench (dv/coverage_public.vlt and dv/known_issues.txt). It ran lint, elab, every proof (26 tasks), the mutant table (28 killed, row 13 proved equivalent, row 18 waived), make test with 425 passed and the one listed known issue failing on each of its three builds (the random raise cases then still listed passed on all three), and coverage (99.5% of lines, 98.5% of branches, 24 of 24 cover points). Coverage failed on one case, test_tx_pacer_hazard.test_restart_after_walk_read, which reads level-1 signals that the coverage build did not make visible. dv/coverage_public.vlt now lists them, and that case then passed under coverage. After the relink fix, make lint, test_tx_pacer, test_ready_hazard, test_tx_pacer_unlink, test_pull and the gate-level run were run again, and the rest of the suite was not.

Outside CI:
- `make model` runs the two Murphi models (the rumur package must be installed).
- `make synth` synthesizes and times the full build, and `make synth SYNTH_TOP=<module>` one unit with the full configuration.
- `make eqcheck` synthesizes each unit of the layout build alone at the layout configuration and proves its netlist equal to its RTL, with the memory macros compared at their pins. It then proves the logic of the layout top between the units, with every unit a black box in both designs (syn/unit_boxes.py writes a stand-in for each unit that holds one black box with all its pins). Only a proof passes. `make eqcheck-netlist EQ_UNIT=<unit> EQ_NETLIST=<file> [EQ_STAGES=<folder>]` proves a netlist made elsewhere, such as a routed one, in the same way. The context store's proof needs about 12 GB.
- `make gatesim` synthesizes the layout build and runs dv/gates/test_gates.py on the netlist from unknown register values, with the ASAP7 cell models and the macro models and no timing checks. Every control output (each stream's tvalid and tready, the AXI4-Lite valid and ready signals, irq) must be known in every cycle after reset, and test_smoke.test_reset_values and test_pull.test_grant_cut must pass against the model. The run needs about 11 GB (12 GB free) and about an hour.
- `make pnr` takes units of the layout build (1,024 flows and 256 destinations) one at a time through synthesis and the stock OpenROAD-flow-scripts on ASAP7 (`$FLOW_HOME`, platform asap7), from syn/layout.mk and syn/rcc.sdc at 450 MHz, with minimum and maximum delays on every port. Each unit's module is synthesized alone with the layout configuration. A unit fails unless every net is routed, the router's DRC and wiring checks find nothing, setup, hold, recovery and removal slack are not negative at the slow (WC) and fast (BC) corners after extraction, every set or clear pin of a register is reached from rst_n with a recovery and a removal check or tied to a constant, and its routed netlist is proved equal to its RTL (`make eqcheck-netlist`). `PNR_UNITS` names the units. By default these are all nine units of the layout build (ingress, grant pacer, path selector, transmit arbiter, registers, grant scheduler, context store, timer and transmit pacer), the last six at the full layout size although they are past 40,000 cells. The ports are timed against a virtual I/O clock whose latency stands for the clock tree's insertion delay, and hold has an uncertainty of its own (syn/rcc.sdc gives the reasons). rst_n takes the same minimum and maximum delays as the data inputs, so its release is timed for recovery and removal at every register with an asynchronous reset. Synthesis takes the reset net as ideal, and the layout times the reset tree that its repair builds. The memory macros are the ASAP7 platform's own fakeram abstracts (LEF and Liberty in `$FLOW_HOME/platforms/asap7`). Their Liberty view is for the typical corner only, so it is read at both corners. The table is written to build/pnr/summary.txt.

Which tool runs each step is in tools/README.rst.

## Measured results

Figures come from the runs named beside them, on this tree unless stated. Targets are the requirements' figures.

| Figure | Measured | Target | Run |
|---|---|---|---|
| Transmit decisions per cycle, 16,384 active flows over 8 classes, 100,000 cycles, 25% back-to-back repeats, 5% backpressure, RTO checks acting | 0.9964 | 0.98 | `make test`, test_throughput.test_throughput |
| Feedback events per cycle, same run | 0.9973 | 0.98 | `make test`, test_throughput.test_throughput |
| Transmit decisions per cycle, the same load with all 16,384 flows in one class | 0.9963 | 0.98 | `make test`, test_throughput.test_throughput_one_class |
| Feedback events per cycle, same run | 0.9973 | 0.98 | `make test`, test_throughput.test_throughput_one_class |
| Worst feedback latency, transfer to FB write (FB_LAT_MAX), 8-class run with 512 sender-mode flows receiving marks | 14 cycles | 16 cycles | `make test`, test_throughput.test_throughput |
| Worst wait of a due flow against its service bound, same run | 38,335 against 80,416 cycles | within the bound | `make test`, test_throughput.test_throughput |
| Feedback latency at light load, 24 marks | 12 cycles | 16 cycles | `make test`, test_sender.test_feedback_latency |
| Worst feedback latency, runs of 48 distinct flows of one bank | 12 cycles | 16 cycles | `make test`, test_bank_runs.test_bank_run_long |
| Worst feedback latency, RTS and RX_PROG on every cycle for 20,000 cycles with the grant scheduler's promotions and releases and feedback beats between them | 14 cycles | 16 cycles | `make test`, test_receive_load.test_receive_load_latency |
| Same, a burst of PROBE_ACKs between runs of back-to-back ACKs | 13 cycles | 16 cycles | `make test`, test_receive_load.test_probe_ack_burst_latency |
| Decisions before their eligible time | 0 | 0 | `make test`, every top-level test |
| Worst rate error of 64 paced flows over 1,000 packets, one flow per slot | 0.010% | 0.5% | `make test`, test_throughput.test_pacing |
| Same, with 64 flows eligible in one cycle, 5% backpressure | 0.055% | 0.5% | `make test`, test_pacing_slot.test_crowded_slot |
| Same, 64 flows of one context bank with their ACKs | 0.140% | 0.5% | `make test`, test_pacing_bank.test_crowded_slot_one_bank |
| Same, while duplicate GRANTs fill every free feedback cycle of that bank | 0.266% | 0.5% | `make test`, test_pacing_bank.test_crowded_slot_one_bank_flood |
| Second packet after a spacing longer than the level-1 span (1,047,081 to 1,114,118 cycles, the lowest rate through the overflow list) | 6 cycles after its eligible time | not before it | `make test`, test_pacer_rules.test_far_times |
| First pass after a SETUP over a listed entry, level 1 (399,543 cycles ahead) and overflow list (2^28 ahead) | 52 and 52 cycles after the CMD_OP write | the service bound from 16 cycles after the CMD_OP write (2^21 cycles where level 0 of the class has no room) | `make test`, test_pacer_rules.test_far_times |
| Next packet after a MODIFY to one packet per 100 cycles, 300 cycles after the first packet, from one per 6,000, 12,000 and 20,000 cycles (level 1) and from beyond the level-1 span (overflow list; on the narrow build, whose spacing clamp of 2^18 cycles lies inside the level-1 span, from level 1 at that clamp) | 11 cycles after it was due, against service bounds of 67 to 84 cycles, on the layout, full and narrow builds | the service bound | `make test`, test_pacer_modify.test_modify_level1, test_modify_other_levels |
| Next packet after a MODIFY that raises the rate of a flow listed in level 0 (one packet per 666 cycles to one per 100, written 83 cycles after the first packet; old spacings of 500 to 900 cycles; two raises 20 to 200 cycles apart; a raise during the relisted pass; the head, middle or tail of a shared slot) | at most 40 cycles after it was due, against service bounds of 83 cycles, on the layout, full and narrow builds; the other flows of a shared slot never later than without the MODIFY | the service bound | `make test`, test_pacer_modify.test_modify_level0_issue, test_modify_level0_sweep, test_modify_level0_twice, test_modify_level0_in_pass, test_modify_level0_shared_slot |
| Next packet after an ACK whose additive increase raises R, from old spacings of 300 to 900 cycles (level 0), 2,000 to 8,000 cycles (level 1) and beyond the level-1 span, in sender and hybrid mode, one and two raises | at most 28 cycles after it was due, against service bounds of 67 to 99 cycles, on the layout, full and narrow builds; a cut or a held R keeps the listed time | the service bound | `make test`, test_rate_raise |
| Random raises and cuts by MODIFY and ACK under load (164 flows, six classes, 3% stalls) | 26 MODIFY and 1,317 ACK raises checked on the layout build, worst 40 and 47 cycles after due against bounds of 146 and 144, no decision before its eligible time, rate error of the unchanged fast flows 0.011% | the service bound, 0.5% | `make test`, test_rate_churn.test_rate_churn |
| Restarts of 192 flows listed far ahead in level 0, one per cycle | every flow popped 30 to 54 cycles after its wake | within the service bound | `make test`, test_tx_pacer_unlink.test_unlink_stream |
| Restarts of 340 flows listed far ahead in level 0, offered at one per cycle while every pop goes to the relisted flows | none lost, taken in 385 cycles, every flow popped 30 to 69 cycles after its wake | none lost | `make test`, test_tx_pacer_unlink.test_unlink_flood |
| Raising ACKs at one per cycle for 306 flows listed in level 0 (300 in one class, 6 in a class with QUANTUM 15 x MTU), alone, with MODIFY raises between them, and in two sweeps | 0 of 306 flows at the old time; the small class's worst 63 cycles after due against a service bound of 105 (82 in the two sweeps), 78 against 122 with the MODIFYs, on the layout, full and narrow builds | the service bound | `make test`, test_restart_flood |
| Raises by ACK or MODIFY from 16 cycles before to 16 after the cascade start of the flow's level-1 slot (24 flows, 16 rounds) and at the walk of the overflow list | 0 of 384 ACK raises, 0 of 144 MODIFY raises and 0 of 64 raises at the overflow walk lost, worst 36, 30 and 20 cycles after due against bounds of 175, 127 and 95, on the layout, full and narrow builds | the service bound | `make test`, test_cascade_raise |
| Random raises by MODIFY and ACK of flows listed in level 0, level 1 and the overflow list, under a crowd of 300 flows raised at one ACK per cycle and near cascade starts, 3% stalls | none lost, every raised flow's next decision inside its bound (worst 119 cycles inside it), on the layout, full and narrow builds, no decision before its eligible time | the service bound | `make test`, test_restart_mix |
| Rate of a lone flow over 1,000 packets of 4,096 bytes, at RATE_MAX (18.45 cycles per packet) and at one packet per 19 to 40 cycles | 18.450 cycles per packet at RATE_MAX, 19.000 at 19, within 0.01% at every other rate, on the layout, full and narrow builds | 0.5% | `make test`, test_lone_rate |
| Loop of one flow from pop to its next pop when its next time has come | 18 cycles | | `make test`, test_tx_pacer.test_lone_loop |
| Restart after a hold longer than MAX_LAG, and catch-up within it | every flow restarts once with no burst, or catches up by the rule, READ matching the model | the maximum-lag rule | `make test`, test_pacer_rules.test_lag_restart_tready, test_lag_restart_credit, test_lag_boundary |
| Time-base writes (steps of 7 to 300 cycles and of 37 to 1,500 level-1 slots, forward and back, alone and in runs) over torn-down flows listed in level 0, level 1 and the overflow list, set up again during the sweep | every first pass within its bound, every posted packet sent, READ and counters matching the model | the rules of a time-base write | `make test`, test_time_base.test_small_steps, test_large_steps |
| Register writes under traffic (MTU, QUANTUM, MAX_LAG, HYSTERESIS, the rate-rule class registers, BDP, GRANT_INTERVAL, DOWNLINK_RATE, DOWNLINK_BURST), each judged against the cycle that the specification gives | every decision, grant and counter as the model gives | the rules of Writes under traffic | `make test`, test_register_load |
| Reciprocal worst relative error | 2^-16.98 over 128,316 rates | 2^-16 | `make test`, test_rate_unit |
| Share of the deep path (3x depth) under spray at the top, feedback events 1,500 to 2,000 | 0.00% (441 decisions), first 100-decision window below 5% at event 93 | below 5% within 2,000 events | `make test`, test_paths.test_path_balance |
| Latest RTO check after its time, 512 flows timing out together, measured to the decision that shows it | 6,734 cycles | 8,192 cycles | `make test`, test_timeout.test_incast_timeouts |
| Same 512 flows with a feedback beat on every cycle | 266,012 cycles | 270,080 (8,192 + 256 x 1,023) | `make test`, test_timeout.test_incast_timeouts_loaded |
| RTO backoff, RTO_MIN 2,000 and RTO_MAX 16,000 | 4,000, 8,000, 16,000, 16,000, 16,000 | doubling up to RTO_MAX | `make test`, test_timeout.test_rto_backoff |
| Receive-side grant rate in an incast of 300 senders | 222.01 bytes per cycle against DOWNLINK_RATE 222.00 | link rate | `make test`, test_grant.test_incast_many_senders |
| Grant rate with DOWNLINK_BURST 8,192 below an MTU of 9,216, six senders in two classes | 217.15 bytes per cycle, every sender granted, burst at most 9,216 bytes | every sender granted, at most the link rate | `make test`, test_grant.test_bucket_below_mtu |
| Grant rate with grants looped back to the senders of the same engine | 132.83 bytes per cycle against DOWNLINK_RATE 160 | at most the link rate | `make test`, test_loopback.test_grant_loopback |
| 64-bit counters taken past 2^32 and 2^64 by real increments after a deposit near the wrap, read latched | every read matches the model, 16 reads across a carry, one of them a low read while the carry was owed, and 2 crossings | the counter read rule | `make test`, test_csr.test_counter_wrap |
| Worst slack at the ASAP7 slow corner, full build, 450 MHz, ideal clocks | -130.2 ps, 479 failing end points, total -20.7 ns, worst on the unlink engine's queue from its retire pointer (see Known issues); by the synthesis's layout estimate +71 ps | 0 | `make synth` |
| Full build size | 1,503,906 cells, 279,250 registers, 418 macros, 1,380,683 um2 | | `make synth` |
| Worst slack, layout build (1,024 flows, 256 destinations), same corner and clock | -106.4 ps, 591 failing end points, total -23.1 ns, worst on the pacer's near-wake delay and level-0 epoch and accumulator; by the synthesis's layout estimate +24 ps | 0 | `make synth SYNTH_TOP=rcc_top_layout SYNTH_F=rtl/rcc_layout.f` |
| Layout build size | 1,205,963 cells, 258,359 registers, 122 macros, 322,178 um2 | | same run |
| Layout of each unit of the layout build at 450 MHz, setup, hold, recovery and removal at the slow (WC) and fast (BC) corners after extraction, routing, DRC and the proof of the routed netlist | every unit passes, the context store with 5.5 ps of setup slack at WC. Figures by unit under Layout by unit | no negative slack, no violation, proved | `make pnr PNR_UNITS=<unit>` |
| Equivalence of each unit's synthesized netlist with its RTL, and of the layout top's own logic | on an earlier tree, before the level-0 unlink engine, every unit and the top's own logic proved (context store 720 s, transmit pacer 1,369 s, each other unit under 70 s). On this tree the routed netlist of every changed unit was proved in its layout, and `make eqcheck` was not run | every unit proved | `make eqcheck` |
| Gate-level run of the layout netlist from unknown state | test_gates.test_reset_values and test_gates.test_grant_cut passed on this tree, with every control output known in all 4,445 cycles after reset (10,974 ns of simulated time in 37 minutes of simulation beside other runs) | pass | `make gatesim` |
| Murphi credit model | 1,035,744 states, no error | | `make model` |
| Murphi pipeline model (no timed flow) | 980,748 states, no error | | `make model` |
| Proofs of the FIFOs, the skid buffer, the shared FB write buffer, the ingress issue window and the timer bank's queue | every task passes (26 tasks); the shared write buffer bounded to 8 cycles, the others unbounded (dv/formal/README.rst) | | `make formal` |
| Line and branch coverage of rtl/ | 99.5% of lines and 98.5% of branches, 24 of 24 cover points, every file at 90% or more (lowest lines rcc_tx_pkg.sv at 91.7%, lowest branches rcc_grant_merge.sv at 92.3%), in the CI run described under Running | 90%, every cover point | `make coverage` |
| Mutant table (30 rows of deliberate test bugs) | 28 killed, 1 proved equivalent (row 13), 1 waived (row 18) | every row killed or proved, at most two waived | `make mutants` |

### Layout by unit

Each unit of the layout build laid out alone by `make pnr PNR_UNITS=<unit>` on the RTL of this tree, with slack in ps after extraction at the slow (WC) and fast (BC) corners. The clock uncertainty is 50 ps at setup and 20 ps at hold (syn/rcc.sdc), and recovery and removal are checked at every register with an asynchronous reset, none of which is left untimed. Every unit has 0 unrouted nets, 0 router DRC violations and 0 wiring faults, and every routed netlist was proved equal to its RTL. The transmit pacer and the ingress were laid out again on this tree's RTL. The context store's RTL is the same as at its layout after the rate-raise repairs (its core at 34% utilization, syn/layout.mk, because at 40% its global route overflowed beside the FB RAMs). The other six units' RTL is the same as at their last layouts, which are the rows given: the grant pacer, path selector and timer from the port-rule repairs, and the arbiter, registers and grant scheduler from the timing work after them, whose runs predate only shared package functions that those units do not use. No ECO or metal change was made, so no such script is kept. The pacer's pop interface pins are placed together on one edge (syn/pacer_pins.tcl) and its ports take no buffers (syn/layout.mk).

| Unit | Cells after layout | Macros | Setup WC | Hold WC | Recovery WC | Removal WC | Setup BC | Hold BC | Recovery BC | Removal BC | Routed netlist |
|---|---|---|---|---|---|---|---|---|---|---|---|
| rcc_ingress | 16,750 | 0 | +94.3 | +21.4 | +1106.5 | +44.7 | +400.4 | +11.3 | +1221.5 | +81.8 | proved |
| rcc_grant_pacer | 42,313 | 0 | +238.3 | +47.2 | +915.8 | +88.9 | +800.0 | +10.3 | +1129.3 | +98.2 | proved |
| rcc_path_sel | 40,739 | 10 | +273.1 | +34.3 | +685.6 | +201.3 | +812.2 | +8.0 | +1023.4 | +151.5 | proved |
| rcc_tx_arbiter | 71,560 | 0 | +106.6 | +36.5 | +936.6 | +67.6 | +419.0 | +8.1 | +1136.7 | +79.7 | proved |
| rcc_csr | 82,874 | 0 | +443.6 | +54.6 | +688.1 | +118.0 | +999.6 | +15.0 | +1023.1 | +111.3 | proved |
| rcc_grant_sched | 154,429 | 12 | +172.3 | +38.7 | +665.0 | +111.2 | +448.4 | +11.0 | +1025.8 | +89.0 | proved |
| rcc_timer | 174,181 | 0 | +116.1 | +44.5 | +635.6 | +179.7 | +437.1 | +8.7 | +995.7 | +134.1 | proved |
| rcc_ctx_store | 332,254 | 48 | +5.5 | +40.6 | +98.0 | +218.8 | +350.2 | +6.1 | +771.5 | +104.4 | proved |
| rcc_tx_pacer | 580,449 | 52 | +31.4 | +30.7 | +195.6 | +273.3 | +369.2 | +8.2 | +807.8 | +162.1 | proved |

### Synthesis by unit

Cells, registers and memory macros of each unit in the full build's synthesis (`make synth`) and the layout build's (`make synth SYNTH_TOP=rcc_top_layout SYNTH_F=rtl/rcc_layout.f`) of this tree, and the worst end points of the full build by register.

| Unit | Full build cells | Registers | Macros | Layout build cells | Registers | Macros |
|---|---|---|---|---|---|---|
| rcc_csr | 71,492 | 19,383 | 0 | 74,800 | 19,383 | 0 |
| rcc_ingress | 14,570 | 3,938 | 0 | 14,205 | 3,850 | 0 |
| rcc_ctx_store | 209,140 | 38,920 | 192 | 191,547 | 38,816 | 48 |
| rcc_tx_pacer | 808,844 | 137,843 | 88 | 507,084 | 102,383 | 52 |
| rcc_tx_arbiter | 57,475 | 15,549 | 0 | 56,023 | 15,273 | 0 |
| rcc_grant_sched | 146,151 | 29,482 | 40 | 131,261 | 26,978 | 12 |
| rcc_grant_pacer | 32,888 | 3,562 | 0 | 32,191 | 3,534 | 0 |
| rcc_path_sel | 86,947 | 16,929 | 82 | 36,571 | 9,292 | 10 |
| rcc_timer | 76,133 | 13,644 | 16 | 162,028 | 38,850 | 0 |

The layout build's timer is larger because its tables fall below the size that the RAM wrapper maps to macros, so they are built in flops.

| Worst end points of the full build (register, failing bits) | Slack | Start |
|---|---|---|
| unlink engine queue requests (322) | -130.2 ps | unlink engine retire pointer |
| unlink engine queue settle counts (26) | -129.5 ps | unlink engine retire pointer |
| unlink engine launch register (2) | -105.6 ps | predecessor store bank stage |
| register block counter read hold (32) | -105.6 ps | register read address |
| grant pacer tokens (3) | -98.2 ps | grant pacer stage-4 slot |
| unlink engine queue dependences (33) | -91.5 ps | unlink engine retire pointer |
| grant pacer stage-3 valid (1) | -88.0 ps | grant pacer turn |
| arbiter eligibility (2) | -69.9 ps | arbiter credit space |
| unlink engine queue live flags (1) | -65.8 ps | unlink engine retire pointer |
| grant pacer deficit (22) | -63.8 ps | grant pacer turn |
| level-1 walk head fit (2) | -61.6 ps | pacer time base |

## Known issues

Tests that fail and stay in the suite are listed in dv/known_issues.txt, which `make test` reads. It lists one on this tree.

- test_generation.test_setup_skips_tx_generation fails. It sets a flow up 256 times with no pass in between, which it arranged by listing the flow far ahead in level 1, and checks that no SETUP takes the generation of the flow's TX word. Since a SETUP lists such a flow again at once (design review PT11), passes run between the setups, TX follows each generation, and the generations that the case expects no longer hold, so the top level no longer reaches the case. The case fails the same way on the layout, full and narrow builds. The SETUP rule itself is checked by the context store unit case test_ctx_store.test_setup_skips_tx_generation, which fails without it (`make test`, test_generation).
- Two parts of the port-rule repairs are caught by unit cases alone. With the RTO check's window floor of one MTU taken out of a copy of the RTL, test_timer_check.test_check_hybrid_window_below_mtu fails and every top-level case passes, and with a SETUP's skip of TX's generation taken out, test_ctx_store.test_setup_skips_tx_generation fails and every passing top-level case still passes. Every other repair of the port rules was taken out of a copy of the RTL alone, and its top-level cases failed on the layout, full and narrow builds (the grant scheduler's repairs for shortest-first and for a receive entry set up again could only be taken out together with the later grant repairs that touch the same lines).
- Timing is not met on ideal clocks. The full build misses 450 MHz by 130.2 ps (479 failing end points, total -20.7 ns, `make synth`), worst on the unlink engine's queue entries from its retire pointer (the dependence clear of a retiring restart), then the register block's counter read hold and the grant pacer (worst end points under Synthesis by unit). The layout build misses by 106.4 ps (591 failing end points, total -23.1 ns, `make synth SYNTH_TOP=rcc_top_layout SYNTH_F=rtl/rcc_layout.f`), on the pacer's near-wake delay, the level-0 epoch, accumulator and cursor (-103.5 to -82.0 ps) and the time queues' head op from the time base (-81.3 ps). An earlier synthesis of the same tree less the one-line near place-write fix gave -87.1 ps (130 failing end points) and -93.5 ps (73), with other paths worst, because such figures move by up to about 150 ps between runs while the clock is missed and the synthesis then relaxes other paths. These figures are taken before any buffering, with wires by fan-out alone. By the synthesis's estimate of the layout, the full build meets the clock with 71 ps to spare and the layout build with 24 ps, and the transmit pacer's layout meets it (Layout by unit). The path from the arbiter's pipeline read register through the context store's bank fold and ingress's bank hold into the delay estimator's sum is the latest path of that estimate in the full build. No unit layout sees such paths, because each times its ports against a third of the cycle.
- The fakeram Liberty views are for the typical corner only, so macro timing is the same at the slow and fast corners.
- The testbench starts the clock low with reset asserted in every run. With that start test_pacer_rules.test_time_write_listed used to fail its service bound, which was the testbench's own fault: its periodic starvation check compared a flow's last decision with the current cycle, so in the first cycles after a stretch of low tready it flagged flows whose decisions, made on time, still waited in the output queue. The check now judges a flow only up to the last cycle by which every pass shows at the port (from the stamps of the decisions seen, less the pipeline depth), so it acts at least 15 cycles later, and later still while decisions wait behind backpressure. The per-decision service check is unchanged. Cycles in which the testbench holds tready low while its monitor sleeps are not counted as stalls in the service bound, which would matter only if the output queue filled in such a stretch (found by reasoning, not seen).
- The whole suite was run once from random initial values (`make test INIT=random`, seed 1, 1 h 52 min with two jobs) on the tree before the starvation-check fix and the timing changes of the path selector, transmit arbiter and grant units. 226 of its 227 cases passed, both throughput figures among them, and the one failure was test_pacer_rules.test_time_write_listed from the starvation check above. With the fix, the main run of test_pacer_rules and test_lag_boundary, test_registers, test_reset, test_smoke and test_wrap passed from random initial values (17 cases). Only seed 1 was run for the whole suite.
- The proof of the shared write buffer is bounded to 8 cycles at 3 entries, 8 flows and 4 banks. Unbounded runs (PDR, k-induction) did not close within 7 minutes. The proofs of the ingress issue window and the timer bank's queue are unbounded (dv/formal/README.rst).
- In test_pacing_bank.test_crowded_slot_one_bank_flood the scoreboard adds to the service bound of the flooded bank's flows an upper bound of the cycles in which that bank is kept from the pops (the term H), counted from the events, commands and checks that the ports show and from the pacer's hold rule. That bound covers the whole wait there, so in that test the rate and eligibility checks are the ones that can fail. The count from the ports leaves out the cycles in which passes in flight fill the bank's share of the TX write buffer. Every other test counts H as 0, which is tighter than the specification whenever a bank is held, and they pass.
- An ACK whose additive increase raises R restarts its flow, so while the rate of a listed sender or hybrid flow climbs, each such ACK can cost a pass that finds the flow not yet eligible, and its class pays a whole MTU for that pass. In test_rate_churn.test_raise_pass_cost, 307 raises by one unit of R over 20,000 cycles cost the raised class 682 passes without a decision (about 7% of its decisions) on the layout, full and narrow builds, where an ACK that leaves R as it was costs nothing. A restart of a flow listed at most 32 cycles ahead, or between pop and done with its next time at most 32 cycles ahead, costs nothing either.
- At full load with all flows in one class, level 0 runs about 870 of its 1,024 slots behind and about 5% of reinserts go through level 1, which cost no pops in the measured runs. If every slot were occupied the lag could saturate, and the time RAM's pop hold would then cost pops. Plain wakes of sleeping flows at one per cycle are served at one per cycle, so pops stay held for the length of such a burst.
- After a restart (SETUP, MODIFY or an ACK that raised R) of a flow listed in level 1 or the overflow list, the flow's old entry stays in its list, stale, until a walk reaches it (at the latest at the old entry's time, or within a level-1 revolution of 2^20 cycles for the overflow list). Until then every time of the flow beyond level 0 is listed in level 0 at most one span ahead, and the pass made there finds the flow not yet eligible. In test_tx_pacer_modify.test_restart_then_far_spacing a flow with a spacing of 12,000 cycles and an old entry 40,000 cycles ahead made 36 such passes, each costing a pop, for its 4 packets. Such a parked flow passes at most once per 255 cycles, by the cursor's step of at most 4 slots per cycle (reasoned from the RTL, not measured). Only while the level-0 cursor of the class is 1,018 or more slots behind, where no delay fits, does the flow take its stale entry back, and it can then leave as late as the old entry's time. No test reaches that lag (test_throughput.test_throughput_one_class runs about 870 slots behind).
- The pacer keeps three bits per flow for its level-1 entries and the restarts of cascaded flows in registers (49,152 in the full build, 3,072 in the layout build), each written from one-hot decodes of the two halves of the flow numbers and read through selects of the full flow number.
- A restart waits in the unlink engine's queue behind the restarts queued before it, of any class. The queue holds up to 46 of them under the Restart room rule, and where every pop goes to relisted flows the engine takes about nine restarts in ten cycles (`make test`, test_tx_pacer_unlink.test_unlink_flood, 340 restarts at one per cycle popped 30 to 69 cycles after their wakes). A restart behind a long queue can therefore reach its flow later than the service bound of a class with few listed flows, because the bound does not count restarts of other classes. This was found by reasoning from the engine's rate in that unit case. No top-level run saw it: test_restart_flood, test_restart_mix and test_rate_churn check the bound on every decision and pass.
- A cascaded flow that waits in the level-1 put-back buffer (level 0 of its class had no room for its old time) when its restart arrives goes back to level 1 and is offered due now by the next walk of its slot, up to about two level-1 slots (1,024 cycles) later, within the 2^21 cycles that Timing bounds gives where level 0 has no room. No test reaches it.
- The near store holds one flow per class and takes a flow only while every ready-list stripe of its class holds at most two lists. A second fast flow of the same class, or a fast flow of a backlogged class, is relisted through a level-0 slot, whose loop from pop to pop is 25 cycles, and misses the 0.5% pacing target when paced faster than that. No test runs two such flows in one class. The passes of one flow are at least 18 cycles apart, and a lone flow with packets shorter than 18 cycles' worth of its rate (1,024-byte packets above about 57 bytes per cycle) is passed once per 18 cycles (`make test`, test_lone_rate.test_short_packets, judged against that spacing).
- The Restart room rule closes both ports while 24 restarts of listed flows wait in the pacer. Where every feedback event raises the rate of a flow listed far ahead, the unlink engine takes about nine restarts in ten cycles, and the ports then take fewer events than the 0.98 per cycle of the throughput target for that time (found by reasoning, not measured). With the rule in place test_throughput keeps 0.997 events per cycle (`make test`).
- In the gate-level run some registers of level 0 stay unknown while their entries are idle (the unlink queue's fence flags of entries never used, the executors' slot-entry source while a write stage is idle, and the slot time, insert time and class of a near flow's place, which is written as not placed). Each is used only under a valid or placed flag that is known, and every control output stays known. Found in that run's register trace, not by a test of its own.
- The restart rule for a SETUP over a flow listed in level 1 (design review RL23) is caught by the pacer unit case test_tx_pacer_hazard.test_restart_in_walk, which fails without the fix. The top-level case test_pacer_rules.test_setup_during_cascade fails on this tree with the fix taken out, but it passed without the fix before the level-0 insert stage was added, because the walk then left the bank before the restart's store issued, so at the top the catch rests on the pipeline's timing (design review RL23). Both were checked with the fix taken out on the tree before a SETUP or MODIFY took a flow in level 1 to level 0 at once, and not again since.
- The top-level time-base test does not catch the level-1 sweep fault of design review RL22: with that fix taken out of a copy of the RTL it still passed, because the ports do not show when the sweep reaches a slot. The pacer unit tests catch it. The specification lets TIME be written only while no flow is set up, so the test writes it over torn-down flows whose entries are still listed.
- Under full stream load checks are taken one per 256 cycles, so a burst of n timeouts takes up to 256 n cycles more to act. The resends of 512 flows timed out together under a feedback beat on every cycle spread over about 250,000 cycles. This is within the rule of 8,192 cycles plus 256 for every check of another flow taken meanwhile, which test_timeout.test_incast_timeouts_loaded judges. Pending checks are not taken by age, so a check can wait behind checks that came due after it.
- The check bound grows by 256 cycles for every check taken while any beat waited, and one beat can let a check count, so with sparse beats a test bounds a check's lateness only loosely.
- A flow that is not waiting but still has unsent, credited backlog is re-armed and checked once per RTO (design review TM9), which is what loads the check share in the throughput run.
- While commands or checks wait without end, the ports keep 7 of 8 issue slots, below the 0.98 events per cycle target for that time.
- A feedback event issued shortly before a write to a class register can use the old BDP, RTO_MIN or RTO_MAX in one step of the pipeline and the new value in a later one (design review RL48 and RG8 give the cycles). Reading the class word once per event and carrying it would remove this.
- With DOWNLINK_BURST below the MTU, grants go on (design review RG9) but leave below DOWNLINK_RATE: in the unit case with a 512-byte bucket and 1,024-byte grants, 55.0 bytes per cycle against 64 (`make test`, test_grant_unit.test_bucket_below_mtu). The specification's minimum rate for that case rests on a wait of at most 4 cycles for the next choice, which is read from the pipeline, not proved.
- The top-level receive models check the grant spacing more loosely than the specification states it: RxModel only in runs whose grant sink never stalls, and LoopbackRxModel with the stall cycles before a grant added to its gap. The spacing under stalls is checked by test_grant_pacing.test_spacing_after_stall in the grant unit bench.
- The register-under-load tests (test_register_load) leave some outcomes unjudged. In the rate-rule case 43 events fell in the window where either value may apply, and 10 of 16 flows' rate and window were not compared at the end. The grant-side checks (MTU, bucket, spacing) accept either value for 64 cycles plus stalls after the write, because the pick and commit cycles cannot be seen at the ports. MODE, RTO_MIN, RTO_MAX, GRANT_LIMIT, GRANT_TIMEOUT and MTU's use in the rate rule are not written under load.
- test_receive_load bounds a run of low tready on s_axis_fb by 128 cycles, which allows one cycle for each promotion, release and relist of the grant scheduler, one per class of each. The grant scheduler no longer relists (its bucket lists are doubly linked), so the bound is 8 cycles looser than that count. The specification gives no cycle count for those operations.
- The specification gives the first pass after a SETUP of a flow whose older entry is still listed the service bound from 16 cycles after the CMD_OP write, and 2^21 cycles only where level 0 of the class has no room, which the ports do not show. The scoreboard allows 2^21 cycles only in classes that a test names as such, and no test names one, so it holds every such pass to the service bound. test_pacer_rules (test_far_times, test_time_write_listed) and test_time_base still judge their first passes by 2^21 cycles of their own, which is looser than the specification. The measured first passes came 52 cycles after the write.
- test_ctx_store.test_rto_checks sees only 4 to 7 RTS resends on seeds 1 to 4 (`make test TESTS=test_ctx_store SEED=n`), so another seed could fail its cover check on stimulus alone.
- `make test SEED=n` moves the stimulus by 1,000,000 x (n - 1) in the tests that draw it through the testbench's stimulus seed. The context store, path selector, register and timer unit tests derive their stimulus from SEED in their own ways.
- The Murphi pipeline model runs without a timed flow to stay within five minutes. With one timed flow it found no error in 5,947,736 states but took 635 s. Both models model the rules of the specification, not the timer unit's queues as built. The shipped pipeline model also keeps the hazard hold of the first build, and the forwarding between events of one flow that this build has was checked only in a run with `Forwarding` set, which `make model` does not make (dv/murphi/README.rst).
- Sequence-number wrap has no cover point. Every flow starts at offset 0, so no top-level run carries a flow across 2^32 bytes, and test_wrap.test_offsets_far_half checks the serial comparisons at offsets 2^30 to 2^32 away instead (dv/test_plan.rst).
- No test fills the transmit pipeline's queue of 20 timer arms, so the rule that holds pops while it lacks room (design review TM3) is checked only by its assertion, which never meets a full queue.
- After a data decision the scoreboard takes a flow that stays due as due from the later of its next eligible time and the cycle in which the decision is seen on m_axis_tx, because RTO checks, which the ports do not show, can credit it. Its service-bound check is then looser than the specification by up to the decision's delay from its pass to the port. It also cannot see when a flow was listed, so it adds the level-1 term of L whenever the next eligible time lies more than 960 cycles after the flow's last decision. A nearer time goes through level 1 too while its class's level-0 cursor lags by more than 60 slots (Timing bounds), and there the check is tighter than the specification by the 16 cycles of that term. Every run passed it.
- The 64 cycles that Timing bounds gives from an event's transfer to the decision do not match the service bound's T0 + L, where T0 is 16 cycles after the transfer. The tests use the service bound. Which figure the design holds was not settled.
- Mutant row 18 (cross-class promotion order, which the specification does not fix) is waived.
- CI took 130 minutes on a clean clone with 8 cores beside other runs, above the 100 minutes it must stay under and far above the half hour that it aims at. Earlier quiet runs took 48 to 79 minutes, and this round added four top-level test modules on three builds each (test_restart_flood, test_cascade_raise, test_lone_rate, test_restart_mix). The time of a quiet run on this tree was not measured.
- On the layout and narrow builds test_arbiter_corners.test_unreachable_passes asks for a lower share than on the full build. The resends of its 16 fixed flows in class 7, whose RTO checks act on other cycles there, fall into the window that measures the busy classes alone (256 class 7 decisions in its 1,000 cycles), so that window gives 0.719 decisions per cycle instead of 0.960, and the case asks for 0.485 rather than 0.648 while class 0 retries (`make test`, test_arbiter_corners). With the refund of passes without a data decision put back in a copy of the RTL, the busy classes made 0.358 decisions per cycle on the layout and narrow builds and 0.356 on the full build, so the case still fails there.
