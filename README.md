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
- Timer unit: per-flow RTO deadlines in 16 banks, scanned every 4,096 cycles, with one check pending per flow. An RTO check, validated in the feedback pipeline, rewinds data in flight (with a rate and window cut in sender and hybrid mode, and a failure counted against the flow's path) or resends the RTS of a flow waiting for credit, and doubles the RTO up to RTO_MAX. Under stream load checks are taken one per 256 cycles. The 64 grant-slot timers sit in the same unit.
- Transmit pacer with a level-0 wheel per class, a shared level-1 wheel of 2,048 slots of 512 cycles with eight lists per slot, an overflow list, and striped ready lists. Level-1 cascades take either free level-0 insert port, and pops are held while the time RAM queues hold 21 ops, which bounds each queue at 42. A time-base write with flows listed keeps level-0 flows' remaining delay and releases level-1 and overflow flows at their stored time in the new base. Transmit arbiter with deficit round robin over 8 classes, a 32-entry decision queue and two decision slots per output beat. The specification gives the service bound of a due flow, which the scoreboard checks on every decision.
- Path selector with spray, flowlet and fixed policies on the echoed depth of every accepted ACK and NACK, path failure after RTOs, failed-path probes, PROBE_ACK recovery and unreachable retry.
- Receive side: demand table, SRPT buckets, 8 active senders per class, demotion, grant spacing, downlink token bucket, grant timeout (timed in the timer unit) and write-off.
- AXI4-Lite register map with flow commands (SETUP, TEARDOWN, MODIFY, READ, RX_SETUP, RX_TEARDOWN), every parameter a register with its range, 64-bit counters per class (decisions, bytes, accepted events by type, congestion marks, drops by reason, RTOs, grants) and per path index (data decisions, bytes, timeouts, failures), interrupts and the worst feedback latency (FB_LAT_MAX). The C header is sw/rcc_regs.h.

## Layout

| Folder | Contents |
|---|---|
| rtl/ | SystemVerilog; file lists rcc.f (full build, top rcc_top) and rcc_layout.f (1,024 flows and 256 destinations, top rcc_top_layout) |
| dv/ | cocotb testbench library (tb/), top-level tests (tests/), unit testbenches (unit/), proofs with their simulation harnesses (formal/), Murphi models (murphi/), mutant table (mutants/), macro simulation models (macros/), known_issues.txt |
| doc/ | interface.rst (the specification), design_review.rst |
| syn/ | timing constraints |
| sw/ | rcc_regs.h |
| tools/ | everything specific to the team's tools, see tools/README.rst |

## Running

The test command is `make -j8 test` (any job count works). Long test modules run in parts, each its own simulator run, so a parallel make runs them side by side (`TEST_PARTS_` in the Makefile), and every case keeps its `module.case` name. CI (.ci/run) installs the Python packages and runs `make lint`, `make elab`, the test command with one job per core, `make formal`, `make coverage` and `make mutants`.

- `make formal` runs the SymbiYosys proofs in dv/formal (see dv/formal/README.rst).
- `make coverage` runs the test modules again under Verilator with line and branch coverage. It fails when a file or the total is below 90% of its lines or branches, a module did not run, or a cover point of dv/test_plan.rst was missed (a point whose test is a listed known issue is reported, not failed). Assertion sections and elaboration-only constant functions are left out, as dv/test_plan.rst says.
- `make mutants` runs the mutant table's rows for the units whose tests pass.

On a clean clone with 8 cores, lint, elab, the tests, the proofs and the coverage run took 44 minutes, of which the tests took 17 and the coverage run 27, and the mutant rows add about 15 more. That is above the half hour that CI aims at.

Outside CI:
- `make model` runs the two Murphi models (the rumur package must be installed).
- `make synth` synthesizes and times the full build, and `make synth SYNTH_TOP=<module>` one unit with the full configuration.

Which tool runs each step is in tools/README.rst.

## Measured results

Figures come from the runs named beside them, on this tree unless stated. Targets are the requirements' figures.

| Figure | Measured | Target | Run |
|---|---|---|---|
| Transmit decisions per cycle, 16,384 active flows over 8 classes, 100,000 cycles, 25% back-to-back repeats, 5% backpressure, RTO checks acting | 0.9949 | 0.98 | `make test`, test_throughput.test_throughput |
| Feedback events per cycle, same run | 0.9968 | 0.98 | `make test`, test_throughput.test_throughput |
| Transmit decisions per cycle, the same load with all 16,384 flows in one class | 0.9636 (missed, see Known issues) | 0.98 | `make test`, test_throughput.test_throughput_one_class |
| Worst feedback latency, transfer to FB write (FB_LAT_MAX), same run with 512 sender-mode flows receiving marks | 14 cycles | 16 cycles | `make test`, test_throughput.test_throughput |
| Worst wait of a due flow against its service bound, same run | 47,063 against 72,919 cycles | within the bound | `make test`, test_throughput.test_throughput |
| Feedback latency at light load, 24 marks | 12 cycles | 16 cycles | `make test`, test_sender.test_feedback_latency |
| Worst feedback latency, runs of 48 distinct flows of one bank | 12 cycles | 16 cycles | `make test`, test_bank_runs.test_bank_run_long |
| Decisions before their eligible time | 0 | 0 | `make test`, every top-level test |
| Worst rate error of 64 paced flows over 1,000 packets, one flow per slot | 0.009% | 0.5% | `make test`, test_throughput.test_pacing |
| Same, with 64 flows eligible in one cycle, 5% backpressure | 0.057% | 0.5% | `make test`, test_pacing_slot.test_crowded_slot |
| Same, 64 flows of one context bank with their ACKs | 0.091% | 0.5% | `make test`, test_pacing_bank.test_crowded_slot_one_bank |
| Same, while duplicate GRANTs fill every free feedback cycle of that bank | 0.187% | 0.5% | `make test`, test_pacing_bank.test_crowded_slot_one_bank_flood |
| Reciprocal worst relative error, 128,316 rates | 2^-16.99 | 2^-16 | `make test`, test_rate_unit |
| Share of the deep path (3x depth) under spray at the top, feedback events 1,500 to 2,000 | 0.00% (439 decisions), first 100-decision window below 5% at event 94 | below 5% within 2,000 events | `make test`, test_paths.test_path_balance |
| Latest RTO check after its time, 512 flows timing out together | 3,619 cycles | 8,192 cycles | `make test`, test_timeout.test_incast_timeouts |
| RTO backoff, RTO_MIN 2,000 and RTO_MAX 16,000 | 4,000, 8,000, 16,000, 16,000, 16,000 | doubling up to RTO_MAX | `make test`, test_timeout.test_rto_backoff |
| Receive-side grant rate in an incast of 300 senders | 222.01 bytes per cycle against DOWNLINK_RATE 222.00 | link rate | `make test`, test_grant.test_incast_many_senders |
| Grant rate with grants looped back to the senders of the same engine | 132.52 bytes per cycle against DOWNLINK_RATE 160 | at most the link rate | `make test`, test_loopback.test_grant_loopback |
| Worst slack at the ASAP7 slow corner, full build, 450 MHz | -584.7 ps ideal clock, -233 ps layout estimate (before the merge of this tree, see Known issues) | 0 | `make synth` |
| Full build size, same run | 1,410,869 cells, 309,209 registers, 1,260,028 um2 | | `make synth` |
| Murphi credit model (before the timer was connected) | 1,035,744 states, no error | | `make model` |
| Murphi pipeline model (no timed flow, before the timer was connected) | 980,748 states, no error | | `make model` |
| Proofs of the FIFOs, the skid buffer and the context write buffer | every task passes, all full proofs (abc pdr) | | `make formal` |
| Line and branch coverage of rtl/ | 99.5% of lines and 98.4% of branches, every file at 90% or more (lowest rcc_grant_merge.sv, 90.3% of branches), 16 of 16 cover points; the CI run of this tree with the grant unit module run again after its last case was added | 90%, every cover point | `make coverage` |
| Mutant table (30 rows of deliberate test bugs) | 28 killed, 1 proved equivalent, 1 waived (row 18); row 22 is killed by the ingress unit test, run alone after the full run found that test_pull no longer kills it | every row killed or proved, at most two waived | `make mutants` |

The unit table of the previous full synthesis is not repeated here, because the tree has changed since. Synthesized alone, the units meet or miss the clock as Known issues says.

## Known issues

Tests that fail and stay in the suite are listed in dv/known_issues.txt, which `make test` reads.

- With all 16,384 flows in one class, decisions reach 0.9636 per cycle against the 0.98 target (test_throughput.test_throughput_one_class; feedback 0.9973 and FB_LAT_MAX 14 in the same run). The cause was not traced. The suspect is the class's level-0 wheel, which at full load joins one slot per cycle and sends most reinserts through level 1 (design review RL19).
- Timing is not met. The last full-build synthesis (`make synth`), run on the re-pipelined level-0 wheel before it was merged with the other changes of this tree, missed 450 MHz by 584.7 ps on ideal clocks (233 ps by the layout estimate), with 1,410,869 cells and 309,209 registers. It was not re-run on this tree. The worst paths are in the transmit pacer: the level-1 insert queue entries from the time RAM queue read pointers (-584.7 ps), the level-1 walkers (-495.8 to -365 ps) and the ready-list pop (-412 ps). The arbiter still picks from readiness formed in the same cycle. Synthesized alone, the level-0 wheel meets the clock (+80.2 ps ideal, `make synth SYNTH_TOP=rcc_wheel_l0`), as do the registers, the timer (+98.3 ps, with the grant-slot timers) and the feedback rules (+18.3 ps). The transmit pipeline (-24.5 ps), the path selector (-7.3 ps) and the grant scheduler (-182.6 ps) miss on ideal clocks and meet by the layout estimate. The whole pacer alone misses by 871.6 ps. `make pnr` and the equivalence and gate-level checks do not exist yet.
- The full build is about 1.41 M cells, most of it the FB write buffers of 16 entries per bank that the feedback latency needs, with their search on every read.
- RTO checks can act later than the specification allows. In test_paths_fail.test_all_paths_fail the first checks of 16 flows whose ACKs are held show in bursts about 17,000 cycles after their time is reached, beyond 8,192 cycles plus 256 per check ahead, and test_paths_fail.test_ack_clears_count shows the same for two flows by 200 to 450 cycles. The cause has not been found from the ports, so a fault in the timer unit's scan is not ruled out. The checks do act, so no flow is left without its retransmission.
- Under full stream load checks are taken one per 256 cycles, so a burst of n timeouts takes up to 256 n cycles more to act. The resends of 512 flows timed out together under a feedback beat on every cycle spread over 252,929 cycles. test_timeout.test_incast_timeouts_loaded fails on its model, which counts fewer checks ahead than the rule allows.
- A flow that is not waiting but still has unsent, credited backlog is re-armed and checked once per RTO, which is what loads the check share in the throughput run.
- The check's credit test takes a flow as credited only when a whole packet (min(MTU, backlog)) fits below grant_end, while a pass may send a packet cut at grant_end. A check on a flow with less than a packet of credit then resends the RTS, which repeats the demand and is harmless.
- test_mode_race.test_modify_inside_burst fails with RTO checks acting in it. Its order replays do not carry the timer model, so a READ that shows 15 rewinds cannot be judged. The cover point of a MODIFY inside a burst rests on this test and is reported as a known miss by `make coverage`.
- An event taken behind an RTS, RX_PROG or PROBE_ACK beat waits for that beat, so the 6-cycle issue bound holds only while the receive side and the path selector take their events as they come. While commands or checks wait without end, the ports keep 7 of 8 issue slots, below the 0.98 events per cycle target for that time.
- At full load every level-0 expiry is a join, and one class joins per cycle, so level 0 runs behind and most reinserts go through level 1. Plain wakes of sleeping flows at one per cycle are served at one per cycle, so pops stay held for the length of such a burst.
- The proofs cover the shared queue blocks only, and the write buffer in its age-ordered form. The replacing form that the FB buffers use is not proved.
- The Murphi pipeline model runs without a timed flow to stay within five minutes. With one timed flow it found no error in 5,947,736 states but took 635 s. Neither model was re-run after the timer was connected.
- No counter test takes a counter past 2^32, so the latched high word is seen holding 0 only.
- Mutant row 18 (cross-class promotion order, which the specification does not fix) is waived.
- rcc_ctx_store.sv is at the 600-line split point.
