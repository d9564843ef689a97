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

  rcc_timer (deadline table and scanner) is built and unit-tested but not yet connected.
```

## Features

What this build does, each item tested as the Results section says:

- AXI4-Stream feedback and request ports with descriptor checks, drops counted by reason, and an issue window that keeps the events of one flow in order.
- Flow context store: FB and TX tables in 16 banks of single-port SRAM on an XOR-fold of the flow ID, write buffers searched by every read, and a read-modify-write pipeline that forwards results so one flow can be hit on consecutive cycles.
- Pull mode (unscheduled window, credit against grants, RTS decisions when demand is unannounced), sender mode (rate and window with decrease on congestion marks, NACKs and RTT above target, additive increase), and hybrid mode, chosen per flow or by class default, changed at a packet boundary by MODIFY.
- Reciprocal (seed table and one Newton step) from rate to interval within 2^-16, and a delay estimator with srtt, rttvar and RTO.
- Transmit pacer with a level-0 wheel per class, a shared level-1 wheel of 2,048 slots of 512 cycles, an overflow list, and striped ready lists. Transmit arbiter with deficit round robin over 8 classes, a 32-entry decision queue and two decision slots per output beat.
- Path selector with spray, flowlet and fixed policies, failed-path probes and unreachable retry.
- Receive side: demand table, SRPT buckets, 8 active senders per class, demotion, grant spacing, downlink token bucket, grant timeout and write-off.
- AXI4-Lite register map with flow commands (SETUP, TEARDOWN, MODIFY, READ, RX_SETUP, RX_TEARDOWN), 64-bit counters and interrupts. The C header is sw/rcc_regs.h.

## Layout

| Folder | Contents |
|---|---|
| rtl/ | SystemVerilog; file lists rcc.f (full build, top rcc_top) and rcc_layout.f (1,024 flows and 256 destinations, top rcc_top_layout) |
| dv/ | cocotb testbench library (tb/), top-level tests (tests/), unit testbenches (unit/), Murphi models (murphi/), mutant table (mutants/), macro simulation models (macros/), known_issues.txt |
| doc/ | interface.rst (the specification), design_review.rst |
| syn/ | timing constraints |
| sw/ | rcc_regs.h |
| tools/ | everything specific to the team's tools, see tools/README.rst |

## Running

The test command is `make -j8 test` (any job count works). CI (.ci/run) installs the Python packages and runs `make lint`, `make elab`, the test command with one job per core, and `make mutants`, which runs the mutant table's rows for the units whose tests pass. Outside CI, `make model` runs the two Murphi models (the rumur package must be installed) and `make synth` synthesizes and times the full build. Which tool runs each step is in tools/README.rst.

## Measured results

Figures come from the runs named beside them, on this tree unless stated. Targets are the requirements' figures.

| Figure | Measured | Target | Run |
|---|---|---|---|
| Transmit decisions per cycle, 16,384 active flows, 100,000 cycles, 25% back-to-back repeats, 5% backpressure | 1.0000 | 0.98 | `make test`, test_throughput.test_throughput |
| Feedback events per cycle, same conditions | 0.9723 | 0.98 (missed) | `make test`, test_throughput.test_throughput |
| Decisions before their eligible time | 0 | 0 | `make test`, test_throughput |
| Worst rate error of 64 paced flows over 1,000 packets | 0.010% | 0.5% | `make test`, test_throughput.test_pacing |
| Congestion mark to new rate in FB (flow READ) | 17 to 21 cycles after the CNP transfer, at light load | 16 cycles | `make test`, test_sender.test_mark_to_interval |
| Reciprocal worst relative error | 2^-16.83 | 2^-16 | `make test`, test_rate_unit |
| Share of the deep path (3x depth) under spray, samples 1,500 to 2,000, path selector alone | 0.00% | below 5% within 2,000 events | `make test`, test_path_sel.test_path_balance |
| Receive-side grant rate in an incast of 300 senders | 222.01 bytes per cycle against DOWNLINK_RATE 222.00 | link rate | `make test`, test_grant.test_incast_many_senders |
| Worst slack at the ASAP7 slow corner, full build, 450 MHz | -899.7 ps ideal clock, -504 ps layout estimate | 0 | `make synth`, on the tree before the last DRR change |
| Full build size | 948,707 cells, 185,460 registers, 1,153,683 um2 (SRAM macros about 1,015,000 um2) | | `make synth` |
| Murphi credit model | 1,035,744 states, no error | | `make model` |
| Murphi pipeline model | 2,131,893 states, no error | | `make model` |
| Mutant table (30 rows of deliberate test bugs) | 22 killed, 1 proved equivalent, 2 waived, 5 not run (pacer rows) | every row killed or proved, at most two waived | `make mutants` |

## Known issues

Tests that fail and stay in the suite are listed in dv/known_issues.txt, which `make test` reads.

- Timing is not met. `make synth` misses 450 MHz by 899.7 ps on ideal clocks (504 ps by the layout estimate). The worst paths are in the transmit pacer: the ready-list pop loop through the arbiter's class choice, and the level-0 wheel's insert executor. The rate unit's Newton step, the grant scheduler's slot update and the arbiter's eligibility stage miss by 250 to 490 ps. The layout build has not been synthesized, and `make pnr` and the equivalence and gate-level checks do not exist yet.
- Feedback throughput is below target (test_throughput.test_throughput). Ingress holds a second event of one flow for 3 cycles, which costs issue slots when events repeat. The same test finds due flows waiting up to 74,728 cycles under full load, beyond its own bound of 73,728 (the specification gives no figure).
- The 16-cycle mark-to-interval bound holds only without queueing. The ingress queue holds six events, so an event behind held events can take longer. Under full load it is not measured.
- A flow READ in the sender-mode test shows TX one packet behind the decisions seen on m_axis_tx (test_sender.test_sender_arithmetic). It appeared with the last round of pipeline changes and is not diagnosed: either the test reads while the flow is still sending, or a TX write is lost, which would resend data. Until it is settled this is a possible data fault.
- Writing the time base while flows are listed in the pacer moves them by the size of the jump. A backward write restarts the level-1 cascade at the current slot. A forward write of more than 1,024 level-1 slots is read as a backward one, and flows in the skipped slots can be released up to one wheel turn late.
- At 16,384 flows every 16,700 cycles the level-1 cascade walks about 0.8 flows per cycle, so releases come up to 13,351 cycles late (test_tx_pacer.test_all_flows_level1).
- The feedback pipeline stores the issue cycle, not the transfer cycle, as the event time (test_sender.test_event_time_exact). The difference is at most the ingress wait.
- The timer unit is built and tested alone but not connected. No RTO check is raised, so a lost packet is never retransmitted, a lost final grant or RTS leaves the flow waiting, and the RTO and RTS-resent counters read 0.
- The path selector gets no depth samples or failures yet, so its EWMAs stay 0, spray and flowlet keep the current path, no path fails and no probe is sent. Path balance is measured only on the path selector alone, and the all-paths-failed case only in its unit test. The per-path counters read 0.
- Grant-slot timers sit in the grant scheduler, not in the timer unit as planned. After a write-off the sender needs a repeated RTS, which only the unconnected timer would send.
- Up to 64 flows in one wheel slot is not reached by the pacing test, whose flows spread one per slot.
- Mutant rows 18 (cross-class promotion order, which the specification does not fix) and 24 (ingress share of internal events, which needs an ingress unit test) are waived. The five transmit pacer rows are not run, because the pacer's unit test is too slow for the table and has a known failure.
- A timer bank takes about 7 requests in 16 cycles. A burst of refreshes or arms to many flows of one bank would overflow its queue, which an assertion reports.
- Line and branch coverage under Verilator (`make coverage`) and the SymbiYosys proofs do not exist yet.
- rcc_tx_pipe.sv, rcc_grant_sched.sv, rcc_csr.sv and rcc_ctx_store.sv are past the 600-line split point.
