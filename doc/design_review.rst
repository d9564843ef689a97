Design review
=============

Resia-CC keeps each flow's state in two tables with one writer each, FB for
the feedback pipeline and TX for the transmit pipeline, and lets credit,
acknowledgment and demand travel as cumulative offsets that only grow. The
plan was reviewed against the requirements by reviewers who had no part in
it. They worked concrete cases through it (operations meeting on one flow or
bank, full queues, errors, wrap and mode changes) and recomputed its
budgets. A second review, held after the first fixes, added four cases. Every
fault below was shown with a failing case, and the plan now carries each
fix.

The covering column names a run or test only where it exists. A Murphi run
is part of ``make model`` and is described in ``dv/murphi/README.rst``. Each
of those models keeps the earlier rule behind a constant, and the run with
that constant cleared reproduces the failing case. Rows marked planned have
no test yet.

Findings
--------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR1
     - The deadline of an idle flow passes and its RTO check reads TX with
       nothing in flight. Before the check writes back, a POST wakes the
       flow, which sends and arms its timer. The check then disarms the new
       deadline, and when that packet is lost the flow never retransmits.
     - high
     - The timer unit alone writes the deadline table. Arm and refresh
       always write a new deadline, and a disarm takes effect only while the
       entry still holds the deadline that its check carried. The check also
       treats posted but unacknowledged bytes as a reason to stay armed.
     - ``make model``, pipeline.m, invariant no lost timer. Timer unit tests
       test_timer.test_disarm_race and
       test_timer_narrow.test_disarm_race_narrow, and the disarm rule of the
       feedback pipeline in test_ctx_store.test_rto_checks. Top level:
       test_timeout.test_disarm_race, where 48 staggered flows meet the race
       by chance (it is not forced).
   * - DR2
     - A sender-mode flow sends 400 KB and an RTO rewinds it to 0. The late
       cumulative ACK for 400 KB lies beyond the rewound snd_nxt and is
       dropped, so the flow resends one MTU at a time forever.
     - high
     - TX keeps snd_max, which is never rewound. ACK and NACK ranges are
       checked against snd_max, and every pop raises snd_nxt to snd_una.
     - ``make model``, credit.m, liveness backlog drains.
       test_pull.test_nack_rewind (ranges against snd_max).
       test_timeout.test_rto_lost_packets_pull, test_rto_lost_packets_sender
       and test_rto_backoff (a late cumulative ACK after a rewind).
   * - DR3
     - A listed flow is torn down and set up again. TX still holds the old
       generation's snd_nxt, the POST idle test reads it, no unscheduled
       window opens and the new flow waits for credit it never asked for.
     - high
     - The feedback pipeline reads a TX word of another generation as
       freshly initialised. The idle test of a POST uses FB alone
       (post_end equal to snd_una), so a rewound snd_nxt cannot hide an idle
       flow either.
     - ``make model``, credit.m, assertion idle flow missed its window.
       test_pull.test_teardown_and_setup_again.
   * - DR4
     - A flow sleeps for 2^31 to 2^32 cycles. Its 32-bit eligible time then
       reads as seconds in the future and it waits up to 4.8 s. The decrease
       guard and the last-progress time alias the same way.
     - high
     - Every stored time is a past time and is tested by an unsigned
       elapsed-time comparison against a bound of at most 2^30 cycles. A
       misread delays by at most that bound, and the maximum-lag rule caps
       any catch-up. The stored-time width is a configuration field.
     - test_alias.test_idle_past_alias (narrow build),
       test_wrap.test_stored_time_wrap_32, pacer unit
       test_tx_pacer.test_stamp_alias. The maximum-lag rule:
       test_pacer_rules.test_lag_restart_tready and
       test_pacer_rules.test_lag_restart_credit.
   * - DR5
     - 64 flows of one bank share a wheel slot. 64 pops in a row read that
       TX bank, its write buffer never drains and overflows, and feedback for
       the bank waits past the 16-cycle budget.
     - high
     - The bank is an XOR-fold of the flow ID. A pop needs write-buffer
       room for every TX write already in flight to its bank, and a
       feedback event that has waited a cycle takes the bank.
     - ``make model``, pipeline.m, write buffer and starvation assertions on
       one shared bank. test_pacing_slot.test_crowded_slot (64 flows over the
       banks meeting in one slot). test_pacing_bank.test_crowded_slot_one_bank
       (64 flows of one bank with their ACKs, row RL9).
   * - DR6
     - Every level-0 insert is a read-modify-write of a slot's head and
       tail. At 0.98 decisions per cycle one class's slot table needs about
       2.6 accesses per cycle on a single port.
     - high
     - Slot occupancy bits sit in flops, and each class's level-0 slot table
       is banked on the slot's low bits with an insert queue per bank.
     - Pacer unit tests test_tx_pacer.test_throughput and test_one_class_paced.
   * - DR7
     - Level 0 spans exactly one 1,024-cycle level-1 slot, so about 1,000
       entries of a slot cannot be cascaded before they are due. Started
       early, they wrap a revolution and cost extra pops.
     - medium
     - Level 1 has 2,048 slots of 512 cycles, and slot k+1 is cascaded while
       slot k is served.
     - Pacer unit test test_tx_pacer.test_all_flows_level1 (row RL6 for the
       list count this needed).
   * - DR8
     - 500 deadlines expire in one scan while checks get one issue slot in
       64. The scanner emits an unserved entry again, and the duplicate
       check rewinds a second time and doubles the RTO twice.
     - medium
     - Each entry has a pending bit, set by the scanner and cleared by the
       check. Checks carry their deadline, and internal events take every
       issue slot that external feedback leaves free.
     - ``make model``, pipeline.m, invariant one check per expiry. Timer unit
       tests test_timer.test_incast and test_timer_narrow.test_incast_narrow.
       test_timeout.test_incast_timeouts (512 flows, one rewind each), and
       under full stream load test_timeout.test_incast_timeouts_loaded (row
       TM10).
   * - DR9
     - A pull-mode flow with data in flight receives a POST. No unscheduled
       window opens because the flow is busy, the receiver grants only the
       demand it knows, and the flow waits with backlog and no credit.
     - high
     - Decisions carry the demand offset. An uncredited pull or hybrid flow
       whose post_end is beyond its last announced demand emits an RTS
       decision.
     - ``make model``, credit.m, liveness backlog drains.
       test_pull.test_rts_on_post_mid_transfer. The test_loopback runs post
       in chunks that later find the flow without credit, and check that
       every flow completes.
   * - DR10
     - Eight senders hold grants and an RTS from a shorter ninth demotes one
       of them and takes its slot. Nine senders then hold unreceived grants,
       and the demoted sender's grant can never time out.
     - high
     - A demoted sender keeps its slot, without new grants, until its
       granted bytes are received or written off.
     - Grant unit test test_grant_unit.test_demotion, top-level
       test_grant.test_demotion_keeps_slot and
       test_grant.test_incast_many_senders.
   * - DR11
     - Arms and refreshes for many flows of one timer bank arrive at one per
       cycle on each port. The bank applies 7 requests in 16 cycles, so its
       8-entry queue overflows within a few cycles, and a lost arm leaves a
       flow with data in flight that never times out.
     - high
     - A request for a flow that is still queued folds into the queued one,
       keeping the disarm rule of DR1. Each request port has a ready, low
       while the request's bank holds more than 6 queued and accepted
       requests, and the pipelines wait on it, so no request is dropped.
     - Timer unit tests test_timer.test_full_rate_one_bank,
       test_timer_narrow.test_full_rate_one_bank_narrow and
       test_timer.test_full_rate_repeats, and at the top
       test_timeout.test_refresh_storm_one_bank.
   * - SR1
     - The last grant or the RTS of a pull flow is lost. The flow sleeps
       with backlog and no credit, nothing is in flight, its timer has been
       disarmed, and the receiver never learns the demand.
     - high
     - The sender timer stays armed while backlog waits for credit. On
       expiry with nothing in flight the check raises FB.rts_cnt, and the
       next pass sets demand_sent back to snd_nxt, so it sends the RTS
       again. On a grant timeout the receiver returns granted_end to
       received_end.
     - ``make model``, credit.m, liveness backlog drains.
       test_ctx_store.test_rto_checks (the check's side).
       test_timeout.test_rts_resend (a lost RTS and a lost final grant).
   * - SR2
     - In sender mode grant_end stays put while snd_una advances. After
       2^31 bytes serial arithmetic reads the stale grant_end as almost 2 GB
       ahead, and a switch into pull mode keeps it as credit. A switch from
       pull to hybrid opened a second unscheduled window.
     - high
     - ACK and NACK raise grant_end to the new snd_una, so grant_end never
       falls behind. Only a switch out of sender mode opens a window.
     - ``make model``, credit.m, invariant grant_end within credit granted.
   * - SR3
     - TX stored the product of length and interval at each send, so a
       congestion mark that cut the rate changed only the packet after
       next.
     - medium
     - TX stores the last length, and the pop multiplies it by the interval
       that it reads from FB, so a rate cut reaches the next packet.
     - test_sender.test_mark_to_interval.
   * - SR4
     - The 16-cycle feedback budget counted the pipeline stages but not the
       queueing in front of the issue window or the bank wait.
     - medium
     - The queue in front of the issue window is kept to two entries and
       s_axis_fb drops tready when it is full, so the budget holds from the
       handshake. A blocked event takes its bank after one cycle.
     - test_sender.test_mark_to_interval and test_throughput.test_mark_latency
       at light load, FB_LAT_MAX under full load in
       test_throughput.test_throughput (row RL3).
   * - SR5
     - ACKs of a dozen distinct flows of one bank arrive on consecutive
       cycles. Write-buffer room for six flows per bank, taken at issue and
       held until the write reaches the RAM 11 cycles later, lets six issue
       while the rest wait, so the later ones reach FB 18 cycles after their
       transfer. With more room, a bank read on most cycles by transmit
       passes and feedback reads kept 11 to 15 writes buffered and still ran
       out. A flow hit every 6 cycles kept its buffered write pinned at the
       head of the buffer, and the writes of other flows queued behind it.
     - high
     - The FB write buffer has 16 entries per bank, which covers an event
       from issue to its RAM write, and any unpinned entry can drain.
       Transmit pops avoid a bank with four or more buffered FB writes, so
       its free cycles go to the buffer. A bank still takes at most one
       event of a distinct flow every two cycles, and longer runs above that
       rate are refused at the ports (row RL14).
     - test_pull.test_drr_shares, test_bank_runs.test_bank_run_short and
       test_bank_runs.test_bank_hot_flow. test_bank_runs.test_bank_run_long
       (row RL14).

Review of the landed block
--------------------------

The first landing was read again as a design review would read it, and the
suite was run once on it. Later tests found more faults. The rows below
keep both, in the same form as above. Rows whose fix is open are listed in
the README's known issues.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RL1
     - A READ of a sender-mode flow showed TX one packet behind the
       decisions seen on m_axis_tx, which could have been a lost TX write.
     - high
     - No TX write was lost. The READ took TX while the flow was still
       paced and its next pass was due. The specification now states when a
       READ reflects a pass, the tests judge a READ only in that window, and
       the context store asserts that every accepted TX write lands in the
       RAM once and in order.
     - test_sender.test_sender_arithmetic,
       test_readback.test_readback_after_quiescence, and the TX landing
       assertions in every test.
   * - RL2
     - Ingress held a flow's next event until 3 cycles after the last one
       issued, and FB write-buffer room was taken per event, so one flow
       could not be hit on consecutive cycles and repeats cost feedback
       throughput.
     - high
     - The hold is gone. Room is held per flow, later writes of a flow
       replace its buffered write, and the entry is pinned while the flow
       has events in flight.
     - test_ctx_store.test_same_flow_every_cycle,
       test_same_flow.test_same_flow_runs and
       test_same_flow.test_same_flow_runs_with_modify, test_ingress,
       ``make model`` (pipeline.m).
   * - RL3
     - The event time was the issue cycle, and an event behind held events
       could reach FB 17 to 21 cycles after its transfer, which no test saw
       under load.
     - high
     - Events carry their transfer cycle. Ingress issues within 6 cycles and
       the pipeline writes FB 10 cycles after the issue, both asserted. The
       worst latency is kept in FB_LAT_MAX.
     - test_sender.test_feedback_latency, test_throughput.test_throughput
       (FB_LAT_MAX at full load), test_same_flow.test_event_time_in_run.
   * - RL4
     - With the same-flow hold gone, internal events took the issue slots
       that ingress's own tready drop left free and got half of all slots.
     - high
     - A command or RTO check takes a free slot only while the ports can
       still be admitted, and the ports keep 63 of every 64 slots.
     - test_ingress.test_internal_share.
   * - RL5
     - An event taken behind an RTS, RX_PROG or PROBE_ACK beat waits for
       that beat to leave, so it can miss the 6-cycle issue bound when the
       receive side stalls.
     - medium
     - None at first. The specification stated that the bound holds while
       those outputs take their events as they come. Row RL35 replaced this
       with the receive and probe places.
     - test_ingress.test_receive_backpressure.
   * - RL6
     - With four lists per level-1 slot the cascade walk reached about 0.96
       flows per cycle at 16,384 flows every 16,700 cycles, so releases
       came up to 13,351 cycles late.
     - high
     - Eight lists per level-1 slot.
     - test_tx_pacer.test_all_flows_level1.
   * - RL7
     - 16,384 restart wakes at one per cycle during setup, while popped
       flows return to level 1 at one per cycle, fill the pacer's time RAM
       queues, hold pops and leave far releases up to 13,150 cycles late.
     - medium
     - A restart on an idle flow is inserted into level 0 directly when no
       reinsert takes the port, and only its store is queued. A cascade
       start no longer stops level-1 inserts, and level-1 queue entries are
       held from the grant, so one frees in every cycle. Pops are held while
       the time RAM queues together hold 21 ops, which bounds each queue at
       42 for any sequence of wakes (specification, Pacer levels), and an
       assertion checks the bound.
     - test_tx_pacer_long.test_setup_burst, test_tx_pacer.test_throughput,
       test_tx_pacer.test_one_time_bank, and the bound assertion, which
       runs in every test that contains the pacer.
   * - RL8
     - Invariant 3 had no figure, and the throughput run saw due flows wait
       longer than its own bound.
     - medium
     - The specification gives the service bound of a due flow, and the
       scoreboard checks it on every decision of every top-level test. Flows
       posted just after setup in the throughput run exceeded it until the
       fix of row RL13.
     - Scoreboard of every top-level test, test_throughput.test_throughput.
   * - RL9
     - 64 paced flows of one context bank share a slot while their ACKs
       reach the same bank. Pops lose the bank to feedback and the flows fall
       8.6% below their rate. With the FB write buffers of 16 entries the
       same case fired the context store's 16-cycle latency assertion,
       because ACKs of distinct flows queued for write-buffer room.
     - high
     - Ingress takes an event only while every bank has write-buffer room for
       all the events it holds (row RL14), and every event holds its bank
       from its transfer until it issues, so no event waits for room or
       meets a transmit read. A bank kept from the pops for 32 cycles, or 8
       while pops wait, makes the ports take one event every three cycles
       for 64 cycles, which leaves the pops one cycle in three of every
       bank.
     - test_pacing_bank.test_crowded_slot_one_bank and
       test_pacing_bank.test_crowded_slot_one_bank_flood (the same flows
       while duplicate GRANTs fill every free feedback cycle). The spacing
       alone: test_ingress.test_transmit_share.
   * - RL10
     - A sender's demand ends off a packet boundary, so its later grants end
       part-way into a packet. The sender sends only whole packets within
       credit and the slot waits for bytes that never come, so the flow
       hangs until a grant timeout and an RTS resend that the unconnected
       timer cannot make.
     - high
     - In pull and hybrid mode a pass cuts the packet at grant_end when a
       whole packet does not fit and grant_end is beyond snd_nxt, so every
       granted byte is sent and the demoted sender's slot drains. We did not
       write off a grant of less than one MTU on demotion instead, because
       the sender keeps that credit and can use it after a rewind moves its
       packet boundaries, which lets a ninth sender of the class send.
     - test_loopback.test_grant_loopback_partial_grant (seed 617),
       test_loopback.test_grant_loopback_seeds (the other seeds of 611 to
       626, with test_grant_loopback on 611),
       test_pull.test_grant_cut (grants that end part-way into a packet) and
       test_pull.test_unscheduled_window (a window that does).
   * - RL11
     - With FB written 10 cycles after issue, an event forwarded before the
       older event's rto closed could find that event gone when its own rto
       stage came.
     - medium
     - rttvar and rto close in stages 5 and 6, and the stage rule is
       checked at elaboration.
     - test_ctx_store.test_same_flow_runs.
   * - RL12
     - The 32-entry decision queue was one array of 8,192 bits in flops,
       which synthesis refuses, so the design could not be timed.
     - high
     - The queue is kept as two arrays of even and odd entries.
     - ``make synth``.
   * - RL13
     - At one decision per cycle a pass ends in every cycle, and its
       reinsert takes level-0 insert port 0. The level-1 walker's output
       group 0 can use only that port, so its walkers stop and no later
       level-1 slot is cascaded. In the throughput run about 2,000 flows that
       went to level 1 while the level-0 cursors lagged after the posts get
       no decision for the rest of the run.
     - high
     - Both cascade output groups take whichever level-0 insert port is
       free, and alternate when only one is. This loads level 1 harder, so
       it needs the queue bound of row RL7.
     - test_throughput.test_throughput (service bound).
   * - RL14
     - GRANTs of 48 distinct flows of one context bank arrive on
       consecutive cycles. Each takes a read and a RAM write of the
       single-port bank, so the bank keeps up with one every two cycles. The
       events queued in ingress and waited for write-buffer room, and the
       later ones reached FB 17 cycles after their transfer.
     - high
     - Ingress admits events only while every bank has at least 7 free FB
       write-buffer entries, which covers every event it holds and every
       event that can join before the next check, so no event waits for
       room. The ports refuse beats instead, and the 16-cycle bound holds
       from the transfer for any traffic.
     - test_bank_runs.test_bank_run_long,
       test_ingress.test_one_bank_run.
   * - RL15
     - Ingress held a bank against the transmit pops only for events that
       waited. An event that moved from its skid buffer into the queue was
       not held, so when an older entry issued first, a pop chosen in that
       cycle read its bank a cycle later and blocked it. With a command
       taking a slot ahead of it, an ACK issued 7 cycles after its transfer
       in the ingress unit test, against 6.
     - medium
     - Every event holds its bank from the cycle after its transfer until it
       issues, counted per bank. The ingress issue-bound assertion no longer
       excuses an event refused by its bank.
     - test_ingress.test_receive_backpressure and
       test_ingress.test_both_ports_and_commands, under the issue-bound
       assertion.
   * - RL16
     - A forward write of the time base of more than 1,024 level-1 slots
       was read as a backward one, so flows in the skipped slots left up to
       one wheel turn late.
     - medium
     - A write restarts the cascade at the current slot, and a sweep
       starts every level-1 slot and the overflow list once.
     - test_tx_pacer_long.test_time_base_forward,
       test_tx_pacer_long.test_time_base_backward and, at the top,
       test_pacer_rules.test_time_write_listed.
   * - TM1
     - ACKs of distinct flows of one timer bank arrive at one per cycle, and
       each refreshes the timer. The bank takes 7 requests in 16 cycles and
       the feedback pipeline cannot wait, so a queue of its requests fills,
       and a check answer lost behind it leaves the pending bit set and the
       flow without an RTO for good.
     - high
     - Feedback requests pass a queue of 8 that keeps room for the answer
       of every check taken, and a check reaches ingress only while that
       room is there. A refresh folds into the newest queued refresh of its
       flow, or takes a spare entry, or is skipped. A skipped refresh leaves
       an older deadline, and the check it fires re-arms to the right time.
     - test_fb_timer.test_answers_kept_refreshes_give_way,
       test_ctx_store.test_rto_checks, test_timeout.test_refresh_storm_one_bank.
   * - TM2
     - A check fired at a deadline that a skipped refresh left behind finds
       the time not reached and re-arms to t + RTO, so the rewind comes up
       to one RTO later than the flow's last progress allows.
     - medium
     - A waiting flow is re-armed to one RTO after the later of last_prog
       and TX.idle_since.
     - test_ctx_store.test_rto_checks.
   * - TM3
     - The transmit pipeline cannot wait either, and a timer bank refuses
       arms while its queue is full. A lost arm leaves a flow that left idle
       without a timer.
     - high
     - Arms wait in a queue of 20, and the transmit pipeline pops no flow
       while that queue lacks room for an arm from every pass in flight
       and one more.
     - Assertion a_arm_room in every top-level test. No test fills the
       queue yet.
   * - TM4
     - A pull flow loses a packet and keeps getting POSTs or GRANTs without
       progress. Each wake ran an uncredited pass or an RTS that armed the
       timer at t + RTO, so the deadline moved on with every wake and the
       lost packet was never sent again.
     - high
     - An uncredited pass or an RTS arms only with nothing in flight. Data
       in flight keeps the deadline of its last progress.
     - test_timeout.test_rto_wakes_with_data_in_flight, which also kills
       mutant row 36.
   * - TM5
     - The check stage reads rto three stages before rto closes, so a check
       right behind an ACK with an RTT sample tests the time against the rto
       before that sample. The class limits are looked up from the class as
       read, to keep the lookup off the forwarding loop, so a check right
       behind a SETUP uses the old class's limits.
     - low
     - Accepted and specified. That ACK or SETUP set last_prog at most 16
       cycles before the check, so only an effective RTO of 16 cycles or
       less changes the outcome. The backoff and every deadline use the
       closed rto and class.
     - test_ctx_store.test_rto_checks, with RTO_MIN of 32 and more.
   * - TM6
     - A refresh folded into an older queued refresh of its flow moves ahead
       of a check answer queued behind that one. The answer then replaces
       the new deadline with a later one computed from an older rto.
     - medium
     - A refresh folds only into the newest entry, and never into the
       request on offer to the timer.
     - test_fb_timer.test_answers_kept_refreshes_give_way.
   * - TM7
     - At full feedback load with 16,384 flows whose ACKs come at random,
       about 6.7% of waits exceed the default RTO_MIN, so checks are always
       waiting and take their share of one issue slot in 64. Feedback falls
       to 0.9761 events per cycle against 0.98.
     - high
     - While a stream beat waits, a check is offered to ingress only once
       255 cycles have passed since the last one was taken (0.9845 in the
       same run). A burst of checks then drains more slowly under full load.
     - test_throughput.test_throughput, fb_events_per_cycle.
   * - TM8
     - A pull flow has nothing in flight, backlog, and grant_end less than
       an MTU beyond snd_una, and is held from its next packet (by pacing
       or its class) for an effective RTO. Its check tested a full packet
       from snd_una against grant_end, took the flow as waiting for credit
       and resent its RTS, although the pass cuts the packet at grant_end
       and sends it without new credit.
     - low
     - The check cuts the packet at grant_end and, in hybrid mode, holds it
       to max(window, MTU), both as the pass does. A packet never exceeds
       the MTU, so any grant beyond snd_una credits the backlog in both
       modes.
     - test_timer_check.test_check_cut_credit,
       test_timer_check.test_check_hybrid_window_below_mtu,
       test_timer_check.test_check_random and
       test_timeout.test_check_with_cut_packet.
   * - TM9
     - A flow that is credited but not served for an effective RTO (its
       class is starved, or its interval is longer) has nothing in flight
       and unsent bytes. Every check finds it not waiting and re-arms t + E,
       so it costs one check per effective RTO for as long as it waits, and
       many such flows take the check share under load.
     - low
     - None. The re-arm is the rule and is needed. A pass that read FB
       before an ACK landed can send without arming, and when the check
       read TX before that send, only the re-arm keeps the timer of the
       new packet.
     - test_throughput.test_throughput (feedback events per cycle with
       these checks acting).
   * - TM10
     - 512 flows time out together under a feedback beat on every cycle,
       and each acknowledged resend brings a check that disarms it. Pending
       checks are taken in scan order, not by age, so the last first check
       waits behind about 1,000 others, some of which came due after it.
       The specification counted only checks taken "ahead of it", which
       did not say from when.
     - low
     - None in the design. The specification counts every check of
       another flow taken from the later of the time and D, and says that
       the order is free.
     - test_timeout.test_incast_timeouts_loaded (252,618 cycles against
       8,192 + 256 x 1,023).
   * - TX2
     - A paced flow whose pass comes exactly MAX_LAG cycles past its
       eligible time (lag = D - N = MAX_LAG) restarted its eligible time,
       where the rule restarts only when the lag is above MAX_LAG. The
       lag test filled the fraction with ones, which compares against
       floor(T / 2^24) where the rule has N = ceil(T / 2^24). The flow lost
       up to MAX_LAG cycles of catch-up.
     - low
     - The lag test fills the fraction with zeros, as the eligibility test
       does.
     - test_pacer_rules.test_lag_boundary (lags of MAX_LAG - 1, MAX_LAG and
       MAX_LAG + 1 at two rates).
   * - LY1
     - After the clock tree of a unit's layout, hold missed at nearly every
       endpoint (2,885 on the ingress), because the clock uncertainty of
       50 ps also counts at hold and the 20 ps minimum input delay is taken
       against the ideal clock edge while the tree inserts about 140 ps.
       Hold repair stopped at its default buffer limit.
     - medium
     - Hold repair may add buffers up to the cell count. The constraints
       changed in two ways. Hold takes an uncertainty of 20 ps instead of
       50 ps, because hold is checked on one edge of one tree, where jitter
       cancels, so only skew remains. The ports are timed against a virtual
       I/O clock whose latency is the tree's insertion delay, because the
       flops outside the block sit on the same tree. The layout results
       rest on these constraints, and the rest of hold is met by buffers.
     - ``make pnr``, every unit.
   * - LY2
     - Hold into a memory macro's address pin, repaired on placement
       estimates, missed by 2.6 to 3.9 ps at the fast corner after
       extraction.
     - low
     - Setup and hold are repaired again on the routed layout's extracted
       parasitics.
     - ``make pnr``, rcc_path_sel.
   * - LY3
     - The grant pacer's 8,939 port bits did not fit the perimeter of a die
       sized by its cells.
     - low
     - Pins on every track and a core utilization of 25% for that unit.
     - ``make pnr``, rcc_grant_pacer.
   * - RL17
     - A pull flow is set up and never sent, and one MTU is posted to it
       2^20 - 1,600 cycles later in the narrow build. Its first pass found
       no backlog and stored the pass time in the pacer. The wake read that
       time as about 1,600 cycles ahead and listed the flow through level 1,
       beyond the 64 + 1,020 cycles that the timing bounds allow. A flow set
       up again over a TX word of its old generation does the same.
     - medium
     - A stored time that is not ahead when written is marked due, and a
       wake that reads it lists the flow at once. A flow that slept on a
       time ahead can still be held by up to that spacing after a long
       sleep, which the service bound of the testbench allows.
     - test_alias.test_wake_after_alias (narrow build).
   * - RL18
     - The level-0 executor picked its slot from the cursor's next position
       in the same cycle, so one path ran from the cursor through the
       occupancy lookup and the insert queue to the slot RAM enables. It
       missed 450 MHz by 824 ps in the full build.
     - high
     - The slot is decided from registers a cycle ahead against the
       cursor's farthest step, each bank keeps a two-entry access queue,
       occupancy updates land a cycle late with forwarding, and insert
       targets and queue heads are registered.
     - ``make synth SYNTH_TOP=rcc_wheel_l0`` (met alone), test_tx_pacer,
       test_tx_pacer_long, test_throughput.
   * - RL19
     - With all 16,384 flows in one class, that class pops in every cycle
       from its own 4 ready-list stripes. Each pop read the link of the
       popped flow, so a stripe popped at most once per 3 cycles, and a head
       whose context bank was held by feedback blocked its stripe. With two
       stripes waiting on their reads and both other heads held, no flow
       could be popped, and the top-level run reached 0.9636 decisions per
       cycle. Level 0 was not the limit there (560 to 880 slots behind, no
       pop hold in the measured window). At full load over 8 classes, the
       time RAM pop hold set at a total of 19 had cost the pacer unit test
       3.5% of its pops.
     - medium
     - Each stripe reads the links of its front list ahead of its pops on
       two read lanes, one for the even and one for the odd link banks, and
       keeps up to 4 flows after its head. A head can be popped while the
       read of the next flow is in flight, and no link read sits on the pop
       path. The hold is set from the next cycle's total against 21. In a
       run with temporary counters, level 0 still ran about 870 slots behind
       at this load and sent about 5% of reinserts through level 1, which
       cost no pops.
     - test_throughput.test_throughput_one_class, test_tx_pacer.test_throughput.
   * - RL20
     - The transmit pacer formed every delay and level test from the time
       base in the cycle it was used. The level-1 walkers chose their steps
       one walker after another behind the cascade start test, and a far
       store, a put-back and a wake insert met the level-1 queue in the
       cycle of their grant. Synthesized alone, the pacer missed 450 MHz by
       1,098 ps.
     - high
     - The pacer registers now + 1 and takes it as now in the next cycle,
       so a time-base write reaches it one cycle late. The start test, the
       done's delay and the near inserts' delays are formed a cycle ahead.
       Every walker is tested at once. Far stores and put-backs wait a
       cycle in an entry stage, one of them beside each insert grant, and a
       near wake insert reaches level 0 one cycle after its read, only with
       its delay below the room. Pacer levels gives the rules.
     - ``make synth SYNTH_TOP=rcc_tx_pacer`` (still misses, by 418 ps, on
       the ready-list pop from bank_ok_i, before the ready lists read their
       links ahead), test_tx_pacer,
       test_tx_pacer_long, test_throughput.
   * - PS1
     - RTO checks issued on consecutive cycles and then ACKs at one per
       cycle. Each failure reaches the path selector 6 cycles after its own
       check's sample slot, and every later cycle carries a sample, so up to
       6 failures wait, and the queue of 4 overflowed.
     - high
     - The failure queue holds 8, with the bound written beside its depth.
     - test_path_sel.test_failures_behind_samples.
   * - PS2
     - A spray or flowlet flow leaves a path with a high EWMA. The path then
       takes no sample, so its EWMA stays high and it may never be chosen
       again, even after a PROBE_ACK brings it up.
     - low
     - None. This is the rule, and the specification says that a path keeps
       its EWMA until it is sampled again.
     - test_paths.test_spray_spread (depth follows load).
   * - PS3
     - The specification gave no timing for up-bit changes or the first
       probe, so a test could not bound when a choice sees a failed or
       recovered path.
     - low
     - Path choice gives the update timing of samples, failures, PROBE_ACKs
       and the first probe.
     - test_paths_fail, test_paths.
   * - RG1
     - GRANT_INTERVAL and AI_RATE had no legal range in the register tables,
       so a test could not decide whether a write should be refused.
     - low
     - Any value is legal, as the tables now say.
     - test_csr.test_setting_ranges, test_registers_range.
   * - CT1
     - Synthesized alone, the context store missed the 450 MHz clock by
       231 ps. The class registers come from another unit, and their port
       budget stood in front of the BDP sums of the apply stage and the RTO
       clamps of the later stages.
     - medium
     - The store keeps a copy of the class registers and MTU in flops, and
       every lookup of the feedback pipeline reads the copy, so a register
       write reaches the pipeline one cycle later than before. The RTO
       limits of a result's class are looked up a stage ahead of the
       backoff and the span clamp, which is legal because a result keeps
       its class after the rate stage. Alone, the store then missed by
       56.0 ps, in the window recurrence of the rate stage and the
       correction product of the reciprocal (known issue).
     - ``make synth SYNTH_TOP=rcc_ctx_store`` for the timing.
       test_ctx_store, test_registers and test_sender for the behaviour.
   * - TX1
     - Synthesis put the class pick in series with the ready bits and the
       deficit adders. The ready bits of the ready lists come late, and the
       popped class selected among the deficit sums before they were added,
       so the path from the ready lists through the pick into the deficit
       flags missed 450 MHz (-167 ps with the arbiter synthesized alone),
       and the pick added about 200 ps to the ready-list pop path of the
       full build.
     - medium
     - The class to pop is chosen from flops and the listed bits alone, and
       its ready bit only gates the pop. Every outcome of the deficit update
       is summed from flops and the cycle's decisions select among the sums.
       As a result a turn holder whose patience has run out gives up the
       turn in the next cycle even if it has become poppable then, which the
       specification now states (Class scheduling). The byte bound and the
       service bound are unchanged. The flags of a class that the turn
       drains and tops in one cycle now follow its quantum, where they
       followed the dropped deficit for one cycle before.
     - ``make synth SYNTH_TOP=rcc_tx_arbiter`` (the pick and the deficit
       flags meet, the transmit pipeline misses by about 20 ps), test_smoke,
       test_pull, test_throughput.test_throughput (service bound on every
       decision).
   * - RL21
     - 64 flows of one context bank meet in one slot while duplicate GRANTs
       fill every free feedback cycle of that bank. After the pacer's
       re-pipelining moved the slot's phase against the flood, three flows
       waited 508 to 524 cycles against a scoreboard bound of 506 to 507
       that counted the bank's held cycles (H) as 0.
     - low
     - No design change. A trace found the bank not ok in 363 to 374 cycles
       of each wait and a pop in every other cycle, so the waits are within
       the specification's bound. The specification now names the third
       cause of a bank not ok for pops (a TX write buffer taken by passes in
       flight). A test that floods a bank tells the scoreboard, which adds
       an upper bound of H from the events, commands and checks that the
       ports show.
     - test_pacing_bank.test_crowded_slot_one_bank_flood
   * - RL22
     - After a write of the time base, the sweep starts empty level-1 slots
       at about one per cycle. A far store or put-back into slot k that
       issues from the level-1 insert queue in the cycle before the sweep
       starts slot k sets the slot's occupancy bit, but its head write lands
       after the start reads the heads. On an empty list the walker takes a
       head that was never written, or one from an earlier turn. On a list
       that holds flows the start clears the bit, so the new flow is in no
       list and is never released.
     - high
     - A sweep start waits while the insert issued in the cycle before
       targets its slot, as a due start already did. Assertions check that
       every head read finds an entry written since that entry was last
       started, and that no start clears an insert whose head write is
       still to land.
     - test_tx_pacer_long.test_time_base_sweep_insert and
       test_time_base_sweep_insert_listed (24 rounds of time-base writes and
       insert timings each, on empty lists and on lists of 8 flows),
       test_tx_pacer_long.test_time_base_forward
   * - RL23
     - A SETUP of a flow listed in level 1 arrives a few cycles after the
       cascade of its slot starts, while the walkers read its time RAM bank
       for the other flows of that slot. Walker reads go ahead of the
       bank's ops, and one queued op does not make the bank crowded, so the
       restart's store waits and the walker reads the old time and class.
       The flow leaves at its old time, up to about 960 cycles after the
       cascade start, and a flow in the overflow list or put back by a
       sweep waits up to one more revolution. No flow is released early,
       lost or listed twice, and the first pass stays within the 2^21
       cycles of Timing bounds.
     - low
     - The pacer marks the op of a restart on a listed flow. A time RAM
       bank counts as crowded for the walkers from the second cycle after
       such an op is queued until it has passed the RAM's read latency, and
       a walker read in either of the two cycles after the push takes the
       restart's time and class from the op. A walk that reads the entry
       after the pacer takes the wake so finds the restart, and where no
       walk has, the pacer lists the flow in level 0 at once (Pacer
       levels).
       Stores of direct restarts are not marked, because a setup burst
       brings them at one per cycle and no walker can meet them.
     - test_tx_pacer_hazard.test_restart_in_walk (12 restarts from 2 to 24
       cycles after the cascade start, the probe last of its list behind 47
       flows of its time bank; on a copy of the RTL without the fix every
       one left after its old time, up to 977 cycles after the restart),
       test_tx_pacer_hazard.test_restart_at_cascade, and the time RAM
       assertion walk_after_ops_p, which now takes these stores in.
       test_pacer_rules.test_setup_during_cascade checks the rule at the
       top level. On the final tree with the time RAM and level-1 changes
       taken out it fails (rounds 0 and 1 waited 455 to 461 cycles for the
       old time), and with them it passes. Before the level-0 insert stage
       was added it passed without the fix too, because the walk then left
       the bank for two cycles after the store was queued.
   * - RL24
     - Eight RTS beats for receive entries in eight classes, spread over the
       receive banks, then a ninth receive beat, on consecutive cycles. The
       grant scheduler issues one promotion per class ahead of receive
       events, the 2-entry receive hand-off in ingress fills, and the POSTs
       taken behind the ninth beat reach FB 18 cycles after their transfer,
       so the context store's feedback latency assertion fires on legal
       input. Found by a run of test_counters on another stimulus seed.
     - high
     - Ingress holds receive beats in a 16-entry backlog behind its 2-entry
       output stage, so the burst is taken at one per cycle while the
       promotions run. A beat still goes straight to the output stage while
       the backlog is empty.
     - test_probe.test_post_behind_receive_burst,
       test_counters.test_counters_mixed with SEED=2
   * - RL40
     - The grant scheduler compared the pacer's grant_end with the
       granted_end of all 64 slots in the cycle of the commit. Synthesized
       alone with a third of the cycle outside each port, the scheduler
       missed 450 MHz by 110.8 ps on that path, and the release search over
       the 64 slots was close behind.
     - medium
     - The scheduler registers the commit at its input. The GRANT_LIMIT
       test reads granted_end against received_end plus the limit, and a
       commit in the register counts as outstanding, so the pacer and the
       slot release see the commit in the same cycles as before. The release
       search runs by class and then across classes.
     - ``make synth SYNTH_TOP=rcc_grant_sched`` (meets with 17.9 ps),
       test_grant_unit, test_grant, test_loopback.
   * - RL41
     - In the transmit pipeline the window and unscheduled credit tests
       formed a room with one carry chain and negated it with a second, and
       the next eligible time summed 56 bits twice in the emit stages. The
       transmit arbiter missed 450 MHz by about 100 ps.
     - medium
     - The credit tests read the sign of the room (or of its negation less
       one) from one carry-save row and a carry-select sum, and the credit
       ends less the MTU are formed a stage early. The 56-bit time sums of
       the emit stages add their low and high halves apart and join them in
       the following stage, which the pipeline already had. No latency
       changed. Open: the deficit sums that take a refund in its own cycle,
       and the spacing products of step 1, miss by up to 69 ps in some
       runs, since the result moves by about that much between runs with
       small changes elsewhere in the unit.
     - ``make synth SYNTH_TOP=rcc_tx_arbiter`` (one revision met with
       18.9 ps, the final one misses by 69.2 ps at refill_q), test_pull,
       test_arbiter_corners, test_throughput.
   * - RL42
     - rcc_fifo, rcc_fifo_dual_push and rcc_csr_count read arrays whose
       size is not a power of two with an index of full width. Synthesis
       warned that such a read past the end gives X in simulation and any
       value in the netlist.
     - low
     - Each read selects among the entries that exist, so an index past
       the end reads entry 0 (a counter read of no counter reads 0) in
       simulation and netlist alike.
     - The proofs in dv/formal/fifo and dv/formal/fifo_dual_push,
       test_csr, test_counters, and the synthesis logs (no such warning).
   * - RL43
     - The specification did not say when a write to GRANT_INTERVAL,
       DOWNLINK_RATE or DOWNLINK_BURST reaches the grant pacer under
       traffic, so a test could not tell a torn value from a late one.
     - low
     - The specification gives the cycle of each, counted from the write
       response, and that every use takes the whole value. The pacer
       already copies each register into one flop that every use reads in
       one cycle, so the RTL is unchanged.
     - test_register_load.test_grant_registers_under_load (each write under
       load against the model), test_registers and test_grant.
   * - RL44
     - The grant pacer cleared ready and hold of a slot through the 64-way
       select of that slot's kill, in every slot's decode. Synthesized alone
       it missed 450 MHz by 24.9 ps from the kill inputs. After that fix the
       7 x 16 quarter products of the spacing missed by 35 ps.
     - low
     - The grant stages write ready and hold without the kill test, which
       the kill of the same slot overrides in that cycle. The spacing is
       summed from eighth products (7 x 8), whose carry chains are short,
       and the due time adds the spacing to a commit time taken one less
       a stage early. Row PT5 moved the start of the spacing to the
       grant's transfer.
     - ``make synth SYNTH_TOP=rcc_grant_pacer`` (meets with 22.9 ps),
       test_grant_unit, test_grant.
   * - TX3
     - The byte bound of Class scheduling cannot hold for a class whose
       QUANTUM is below MTU, which a later MTU write can leave. Such a class
       needs up to ceil(MTU / QUANTUM) turns for one decision, and another
       class sent about 63 MTU between two of its decisions.
     - low
     - The specification states the byte bound for a QUANTUM of at least
       MTU only. The arbiter is unchanged.
     - test_arbiter_corners.test_turn_back_to_impatient_holder (a class with
       QUANTUM 64 under MTU 4096 beside a class whose turn holder runs out
       of patience, judged by the scoreboard, the model's READ and counters,
       the byte bound for the class with the larger quantum and the slow
       class's pace).
   * - RL35
     - RTS beats on every cycle for a long time while the grant scheduler
       runs promotions, releases and relists ahead of receive events. The
       16-entry receive backlog fills, the next RTS waits at the head of the
       feedback skid buffer, and every ACK and POST taken behind it waits
       too. In the unit test an ACK issued 372 cycles after its transfer,
       and the request port fell to 0.02 beats per cycle. At the top the
       context store's latency assertion would fire, which the exemption for
       events behind a receive beat (RL5) did not allow for.
     - high
     - Ingress takes a beat on s_axis_fb only while its receive queue has a
       place for it (17 places, held from transfer until the grant scheduler
       takes the event). A receive beat then leaves in its turn, and the
       exemption is gone from the specification.
     - test_ingress.test_receive_stall_bound,
       test_ingress.test_receive_backpressure (issue bound now checked),
       test_ingress.test_receive_places
   * - RL36
     - PROBE_ACKs behind a run of back-to-back ACKs, which keep the path
       selector's update slot busy. The 2-entry probe output fills, a
       PROBE_ACK waits at the skid head and the events behind it miss their
       bound, as in RL35. In the unit test an ACK issued 360 cycles after
       its transfer.
     - high
     - Probe places as for receive beats. The probe queue holds 4, which
       keeps one PROBE_ACK a cycle through the registered tready.
     - test_ingress.test_probe_stall_bound,
       test_ingress.test_receive_stall_bound, test_ingress.test_receive_places
   * - RL37
     - With receive beats given the queue ahead of receive commands, an
       RTS on every cycle that the grant scheduler takes as it comes keeps
       an RX_SETUP out for as long as the run lasts. With commands first, as
       before, the beat at the skid head waits a cycle and so do the events
       behind it.
     - medium
     - A beat keeps priority. A command takes a place only in a cycle
       without a receive beat and with a place left beyond one for the
       port, and s_axis_fb takes nothing while a command waits.
     - test_ingress.test_receive_places (command behind full places),
       test_ingress.test_receive_backpressure (receive commands among the
       beats), assertion a_fb_ready_command
   * - RL38
     - Counting all 18 entries of the backlog and the output stage as
       places. The backlog refuses a push while full even in a cycle in
       which it pops. After the output stage pops from 2 to 1 with 16 beats
       in the backlog, 17 places are held, so the port may take one more
       beat, and that beat meets a full backlog when it arrives.
     - medium
     - 17 places, so a push always finds the backlog below 16.
     - assertions a_rx_beat_room and a_rx_places in every ingress and
       top-level run, test_ingress.test_receive_places
   * - RL39
     - The ingress issue-bound assertion skipped every event within 12
       cycles of a receive or probe beat that waited, so RL35 and RL36
       passed it.
     - low
     - The assertion checks every issue while the time base steps by one.
       Further assertions tie tready to the places and name every cause of
       a low tready on s_axis_fb.
     - every ingress and top-level run (a_issue_bound, a_fb_ready_places,
       a_fb_ready_causes)
   * - RL45
     - Synthesis of the full build at the slow corner. The reciprocal's
       Newton correction, a 13 x 15 product, missed the clock inside the
       context store (-65.8 ps in the whole block, -108.7 ps with the context
       store alone), the product of rate and seed missed by 34.2 ps, and the
       reciprocal alone missed its input budget by 57.1 ps, because the
       normalising shift and the seed table sat behind a rate that arrives a
       third into the cycle.
     - high
     - The Newton step is computed as x1 = (2 x0 - m_hi x0^2) - x0^2 m_lo,
       with the base and the slope of every seed in the table and one 14 x
       11 product. The first stage only normalises, and the table is read in
       the second. The reciprocal keeps its 5 stages, so FB is still written
       10 cycles after the issue. Its worst relative error is 2^-16.98.
     - test_rate_unit (every seed interval at every exponent and 30,000
       random rates), make synth SYNTH_TOP=rcc_rate_unit (slack 148.7 ps)
       and SYNTH_TOP=rcc_ctx_store (no failing end point in the reciprocal).
   * - RL46
     - Synthesis of the full build. The path selector's probe deadline, the
       sum of now and the probe interval plus one, was a 32-bit add in one
       cycle and missed the clock by 128.6 ps at 3 end points.
     - high
     - The sum is split over the two cycles before its use, low half and
       carry first. Both halves take the interval of the same cycle, and the
       interval is registered at the port before any arithmetic.
     - test_path_sel, test_paths, test_paths_fail, test_paths_random, make
       synth SYNTH_TOP=rcc_path_sel (deadline slack 809.8 ps).
   * - RL47
     - Before the first choice, the flops of the path choice's up-path count
       hold any value. A count of 17 to 31 read the 17-entry candidate table
       past its end, which simulation gives as X and a netlist as any value,
       so the two could differ from a random initial state.
     - low
     - The tables are indexed by the low four bits only, and a count with
       its top bit set takes the last entry, so every index is in range.
     - test_path_sel, make synth SYNTH_TOP=rcc_path_sel (no warning of a
       read past an array's end).
   * - RL48
     - A class register write under traffic. A feedback event reads BDP in
       stages 2 and 3, and RTO_MIN and RTO_MAX in stages 2, 5 and 6, from a
       copy that follows the registers one cycle behind. An event issued 2
       to 5 cycles before the write's response uses the old value in one
       step and the new value in a later one.
     - low
     - None yet. The specification gives the cycle of every read. Taking
       the class word once per event, with the read data, and carrying the
       fields in the pipeline would give one value per event.
     - planned
   * - RL49
     - An MTU write that lowers MTU, applied in the cycle between a grant's
       choice and its emission. The grant pacer cut the grant to the old MTU,
       and its length assertion compares it with the new MTU, so the
       assertion fires on legal input.
     - medium
     - Fixed as RG5.
     - test_register_load.test_mtu_under_grants
   * - RG5
     - 48 MTU writes, some lowering it, while 100 receive flows are granted.
       The run stopped at a grant of 700 bytes, chosen in the cycle before
       B of a write that lowered MTU to 256. The grant pacer's length
       assertion at the commit, a cycle after the choice, compared it with
       the new MTU and fired on legal input.
     - medium
     - The assertion keeps the MTU and remaining bytes of the choice in its
       own flops and checks that the length is exactly their minimum and
       not 0. The grant logic is unchanged.
     - test_register_load.test_mtu_under_grants, test_grant,
       test_grant_unit
   * - RG6
     - The specification gave the MTU of a grant only as that of the cycle
       in which the pacer chooses it, which a test cannot see at
       m_axis_grant, so the model had to guess how far a choice lies before
       the port.
     - low
     - Writes under traffic now states that a grant is first offered 4
       cycles after its choice when no grant waits ahead of it, and later
       only behind grants that m_axis_grant_tready held back. A grant first
       offered in cycle B + 3 or earlier has the old MTU.
     - test_register_load.test_mtu_under_grants (the model takes the old
       MTU up to B and either value in its choice window after it)
   * - RG7
     - A POST on an idle pull flow with ingress quiet, transferred 4 cycles
       before B of a BDP write. The test read the specification as taking
       the window from the rules' BDP of cycle i + 2 and expected the new
       BDP. The POST opened its window with the old one, because grant_end
       and unsched_end come from snd_una + BDP of the read data, of cycle
       i + 1, summed a stage ahead of the rules for timing.
     - low
     - The RTL's cycle holds for every POST and MODIFY, and both ends take
       the same sum, so the specification's table now names the read
       data's sum as the one that opens the window. The test takes the new
       BDP from a transfer at B - 3 on and the old one before B - 7.
     - test_register_load.test_bdp_write_against_posts (old at B - 4, new
       from B - 3, never mixed)
   * - RG8
     - Found in reading the forwarding for RG7. A POST issued right behind
       an event of its flow that is 8 stages ahead takes that event's
       snd_una + BDP, formed with the BDP of 7 cycles before its own read.
       The specification said that only events issued from B - 5 to B - 2
       can use the old and new BDP in two steps, which misses events issued
       up to B + 5.
     - low
     - The specification states that a forwarded sum has the BDP of the
       older event's cycle i + 2, 0 to 7 cycles before the younger event's
       cycle i + 1, and that events issued from B - 2 to B + 5 can mix BDP
       values. The RTL is unchanged.
     - planned (no test writes BDP behind a POST of a busy flow)
   * - RG9
     - DOWNLINK_BURST keeps its reset value of 8,192 and MTU is written to
       9,216, which is legal. A sender with at least 9,216 bytes remaining
       is chosen with len 9,216, which the bucket can never hold. The
       choice is dropped and made again, and that sender never gets a
       grant. With two such senders in one class, the class has a choice
       in every cycle without being charged and keeps the turn. A probe in
       the grant unit's bench (MTU 1,024, DOWNLINK_BURST 512) gave two class
       0 senders of 4,096 bytes no grant in 4,500 cycles, and a class 1
       sender whose RTS came 500 cycles later got none either.
     - high
     - A grant needs min(len, DOWNLINK_BURST) tokens, chosen with the grant
       a stage ahead of the token test, so a grant above the depth leaves
       from a full bucket and takes it below zero by its excess. Any grants
       i to j at the port total at most max(DOWNLINK_BURST, len_j) +
       DOWNLINK_RATE x (c_j - c_i), and with DOWNLINK_BURST at or above the
       MTU the grants are unchanged. Such grants lose the gain of a full
       bucket that waits for a choice (55.1 bytes per cycle against 64 in
       the unit case), which Grants states as a floor. The pacer alone meets
       450 MHz by 33.1 ps (``make synth SYNTH_TOP=rcc_grant_pacer``).
     - test_grant_unit.test_bucket_below_mtu (MTU 1,024, depth 512, three
       senders in each of classes 0 and 1), test_grant.test_bucket_below_mtu
       (MTU 9,216, depth 8,192). Both fail on the RTL without the fix.
   * - RL25
     - Synthesized alone at the full configuration, the transmit pacer
       missed 450 MHz at the level-1 walkers' head registers by 175.7 ps.
       A head took the output queue read and a 32-bit subtract, and through
       the put-back grant it also waited on the time RAM queue heads, their
       delay tests and grants. After routing, on older RTL, the walkers'
       step choice missed by 322.8 ps from the time base to the round-robin
       register, because each step was chosen from the link and head RAM
       data of the same cycle.
     - medium
     - A link or head that arrives is registered before its next step is
       chosen, so a list advances by at most one entry per 4 cycles, and
       the steps in flight of each output group are counted in a register.
       A cascaded flow passes a plain register and then the register of its
       distance ahead of now, whose fit in level 0 is tested a cycle ahead
       against the room of that cycle with one cycle of margin. Flows that
       level 0 cannot take wait in a put-back buffer of 2 entries, which
       takes them by its registered count, so the time RAM grant reaches no
       head register. Pacer levels gives the stages.
     - ``make synth SYNTH_TOP=rcc_tx_pacer`` (no failing path starts in the
       walkers, and the fit register misses by 9.3 ps from the pacer's now
       register), test_tx_pacer, test_tx_pacer_long, test_throughput.
   * - RL26
     - Each time RAM bank took its next op from its 44-entry queue through
       the queue's read multiplexer, and the delay tests, grants and pops
       followed it. Synthesized alone, the pacer missed at the queue count
       (113.0 ps), the wake pipe (139.3 ps) and the level-1 entry stage
       (86.9 ps), and the full build at the queue count and read pointer
       (126.4 ps).
     - medium
     - Each queue keeps its oldest op in a register. An op pushed into an
       empty queue goes to that register at once, and one pushed in the
       cycle in which the only op of its bank issues reaches it a cycle
       later. The write side still takes the wake's op as the pacer
       resolves it, late in the cycle (known issue).
     - ``make synth SYNTH_TOP=rcc_tx_pacer`` (no path from a queue head
       fails), test_tx_pacer, test_tx_pacer_long, test_tx_pacer_hazard.
   * - RL27
     - The pacer chooses the level of a wake insert from the time RAM's read
       data, and that choice reached the level-1 insert queue count and the
       cascade fence in the same cycle (71.0 ps short in one run of the
       pacer alone).
     - medium
     - A wake insert for level 1 waits a cycle in an entry stage of its own,
       as far stores and put-backs already did, and holds its queue entry
       meanwhile.
     - ``make synth SYNTH_TOP=rcc_tx_pacer``, test_tx_pacer_long
       (time-base and sweep cases), test_time_base.

Write buffers
-------------

The FB write buffers of 16 entries per bank gave way to one buffer of 21
entries that the banks share, and the TX buffers of six entries per bank to
one of 14 (see Feedback latency). The sizing argument was reviewed by an
engineer who had not written it, against runs of distinct flows of one bank,
runs of one flow, a crowded slot of one bank's flows, and RTO checks and
commands in the same cycles as port beats. The review found no overflow and
no event that missed its write. The rows below are its findings and two from
synthesis of the first build.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - WB1
     - A crowded slot of bank 0 flows with their ACKs under transmit-share
       spacing leaves bank 0 one unread cycle in three, and its TX writes
       arrive at that rate. With one drain a cycle in rotating order, that
       cycle can go to another bank's leftover write that comes first in
       the rotation, and every such cycle costs bank 0 a pop for good. The
       review's model of the rule gave bank 0 0.314 pops per cycle against
       0.333 with per-bank buffers.
     - medium
     - Each buffer offers a write of each of three banks a cycle and writes
       every one whose bank is not read. Banks with two or more buffered
       writes are offered first. Bank 0 then misses its free cycle only
       when three other banks come first.
     - test_pacing_bank.test_crowded_slot_one_bank and
       test_pacing_bank.test_crowded_slot_one_bank_flood, and the buffer's
       assertion a_drain_progress in every run. The review's model was not
       run on the rule as built.
   * - WB2
     - Distinct flows of bank 0 issue every other cycle while other banks
       take the odd cycles and the transmit reads. An odd cycle whose drain
       goes to another bank is lost to bank 0, its buffered writes creep up
       to 6, its reservations reach 10, and the room rule closes both ports
       (342 to 399 closed cycles in 20,000 in the review's model).
     - low
     - The fix of WB1. A bank with two buffered writes goes ahead of those
       without a backlog.
     - test_bank_runs.test_bank_run_short, test_bank_run_long and
       test_bank_hot_flow (FB latency at most 12 cycles).
   * - WB3
     - The specification outside the rewritten paragraphs still spoke of a
       write buffer per bank (transmit share, service bound term H, requests
       that meet), and did not say that the FB and TX words of a bank are in
       separate RAMs, which the two buffers need to write one bank in the
       same cycle.
     - low
     - Those places now count FB writes, TX write places and reservations
       per bank, and Feedback latency states the separate RAMs.
     - Document only.
   * - WB4
     - A buffered FB write drains while an event of its flow that writes
       nothing (a Duplicate GRANT, a READ or an RTO check that does not act)
       has it pinned. If the flow then gave its reservation back only at a
       drain, the reservation would be lost, and seven such losses in one
       bank close the ports for good. The note under review did not say how
       this ends.
     - high if open
     - The write stage of an event that writes nothing gives the flow's
       reservation back when no younger event of the flow is in flight and
       the flow has no buffered write, so the case ends with the
       reservation returned. The specification now says so.
     - test_ctx_store.test_pinned_drain_release (all three kinds), and the
       check after every idle drain of test_ctx_store that each bank holds
       no reservation and neither buffer holds a write.
   * - WB5
     - The first build of the shared buffers chose its drain candidates
       after the bank of the transmit read, which arrives a third of the
       way into the cycle. The choice chain to the reservation counts and
       the RAM write data missed 450 MHz by about 2 ns in synthesis, and a
       second build that chose four candidate banks from registers and the
       lanes among them after the reads still missed by 0.5 ns, and so did a
       third that grouped the banks in fours.
     - high
     - The three lanes' banks are ranked from registers alone by a prefix
       count in log depth, and the reads only gate the RAM writes, as they
       did with a buffer per bank.
     - Synthesis of rcc_ctx_store alone at the layout configuration, as the
       equivalence rule of ``make eqcheck`` synthesizes it: the estimate of
       the layout meets 2,220 ps with 37 ps to spare. The full
       configuration was not synthesized.
   * - WB6
     - Synthesis warned that reads of the six-entry TX buffers could pass
       the end of their arrays, where simulation gives X and the netlist any
       value.
     - low
     - The shared buffer selects every entry by a one-hot AND-OR and has no
       binary index.
     - The synthesis log of rcc_ctx_store at the layout configuration
       (``make eqcheck``) has no such warning for the write buffers.

   * - RL30
     - The level-0 insert stage added the lag of the insert's class to its
       delay, tested it against the room and formed the target bank in the
       cycle in which the pacer chose among its insert sources (a reinsert,
       a restart, a near wake and two cascade groups, behind the insert
       fill level). It missed 450 MHz by 244.7 ps in the full build.
     - high
     - An input stage registers every insert before the lag is added, and
       takes one off the delay, so the target time is unchanged. The clamp
       is taken from the sum of lag and delay. Near and due times are
       placed one cycle later, as Timing bounds and Pacer levels give.
     - ``make synth SYNTH_TOP=rcc_tx_pacer`` (no failing path in level 0),
       test_tx_pacer, test_pacing_slot, test_pacing_bank, test_pacer_rules,
       test_throughput.test_throughput_one_class.
   * - RL31
     - A join wrote the link of the tail of its stripe's last list. The
       tail was selected through the list index and folded to its link
       bank in the splice cycle, ahead of the write buffer's slot and enable
       decode. It missed 450 MHz by 112.4 ps in the full build and by
       253.1 ps with the pacer alone.
     - high
     - Each stripe keeps the tail of its last list and its link bank in
       registers, set by every splice into the stripe, and each link bank's
       write buffer keeps its first free entry in a register.
     - ``make synth SYNTH_TOP=rcc_tx_pacer``, test_ready_hazard,
       test_tx_pacer.
   * - RL32
     - With the pacer alone and a third of the cycle outside each port,
       bank_ok_i and pop_cls_i went through the stripe choice, its
       encoding, the end-of-list test of the chosen stripe and then every
       head, known-flow and last-flow write of the stripes. The path missed
       by 248.1 ps from bank_ok_i, so the pacer could not meet its port
       budgets for the layout flow.
     - high
     - The stripe choice is one-hot, with its order from registers. Each
       stripe forms its writes for a pop and for no pop from registers, and
       the pop selects between them last. No cycle is added.
     - ``make synth SYNTH_TOP=rcc_tx_pacer`` (no failing path from a
       port), test_ready_hazard, test_tx_pacer,
       test_throughput.test_throughput_one_class.
   * - RL33
     - The registered wake selected its flow's scheduled bit among 16,384,
       and the bit decided the time RAM op in the same cycle. In one run
       the path missed into the time RAM queue by 64.2 ps.
     - medium
     - The bit is read as the wake is registered, and the set and clear of
       that cycle are forwarded to it (assertion wake_sched_p).
     - ``make synth SYNTH_TOP=rcc_tx_pacer``, test_tx_pacer.
   * - RL34
     - A level-0 executor found the occupancy of its bank's floor slot, at
       the cursor plus its farthest step, by a 10-bit sum that then selected
       one of 1,024 occupancy bits, before the insert's access was queued.
       With the pacer alone, one synthesis run missed there by 74.7 ps.
     - medium
     - The occupancy of the three slots that can be a bank's floor (in the
       cursor's row and the two after it) is looked up from the cursor
       alone, and the step picks among them (assertion floor_slot_p).
     - ``make synth SYNTH_TOP=rcc_tx_pacer``, test_tx_pacer,
       test_ready_hazard.

Tighter checks and layout
-------------------------

The testbench's bounds were set against the specification's figures, so
that no check is looser than the figure it measures, and every unit was laid
out on the RTL of this tree. These are the findings.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - SB1
     - With the service bound's L at 64 cycles (plus 16 only through level
       1), where the scoreboard had added 19 cycles and 2 cycles per listed
       flow of the class, two decisions of the crowded slot of one bank
       came 8 and 1 cycles past the bound (flow 688, 327 cycles against
       319). Either the design is late or the bound lacks a term for the
       release of a crowded slot. Not traced.
     - medium
     - The case passes since ingress gives each spaced cycle to one source
       (PT2). Which part of that change made the difference was not
       traced.
     - test_pacing_bank.test_crowded_slot_one_bank.
   * - SB2
     - The testbench's periodic starvation check compared a flow's last
       decision with the current cycle, so right after a stretch of low
       tready it flagged flows whose decisions, made on time, still waited
       in the output queue. Whether a check cycle fell there moved with the
       cycle at which a test started, so the result changed with the clock
       start. A testbench fault, not the design's.
     - medium
     - The check judges a flow only up to the last cycle by which every
       pass shows at the port, and the clock starts low in every run.
     - test_pacer_rules.test_time_write_listed, with either clock start
       and from random initial values.
   * - SB3
     - After layout the transmit pacer misses setup at the slow corner by
       13.2 ps from the input bank_ok_i, through the pop choice, to the
       output pop_flow_o (the path of RL32, which made it meet in
       synthesis).
     - medium
     - Each head's context bank is kept as a one-hot mask and each class's
       heads in their rotating order, both in registers, so bank_ok_i meets
       one AND-OR per head and the flow is picked in one more. The pop
       interface's pins are placed together on one edge, and the pacer's
       ports take no buffers. No register or cycle was added.
     - ``make pnr PNR_UNITS=rcc_tx_pacer`` (setup WC +3.2 ps with this fix
       alone and the pop path at +74.9 ps, from -149.4 ps after the pacer
       grew with the fix of PT11, and +75.9 ps with TC6 too), with the
       netlist of the old RTL proved equal to the new.

Cases at the ports
------------------

These cases were run at the block's ports with legal input and judged
against the specification and the requirements. Each of PT1 to PT12 and
PT14 to PT18 has a top-level test that failed on the RTL before its fix and
passes after it in ``make test``, and most also have a unit test. PT13 was
found in the constraints, and the layout sign-off of ``make pnr`` covers it.
PT14 and PT15 extend PT11 to level 0 and to a rate raised by an ACK, and
PT16 and PT17 cover restarts that meet a full unlink queue or the cascade
of their flow. PT19 was found by reading the unlink engine, and PT20 by the gate-level
run.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - PT1
     - A write of 0 to CMD_OP, which starts nothing, completed with error
       and set IRQ_STATUS bit 1.
     - low
     - A command starts only on a non-zero op.
     - test_port_rules.test_cmd_op_none, test_cmd_op.test_op_none.
   * - PT2
     - Duplicate GRANTs and POSTs of one bank's flows on both stream ports
       in every cycle. Both ports were spaced to one beat in three, but
       both took their beat on the same spaced cycle, so the bank was held
       in every cycle and its flows made 2 decisions in 12,000 cycles
       against about 3,000 with one port.
     - high
     - While spacing, each spaced cycle is given one cycle ahead to one
       source with an event waiting: the ports in turn, and commands and
       checks by their share. An assertion checks that one event at most
       joins per cycle while spacing.
     - test_port_rules.test_bank_fed_from_both_ports,
       test_ingress_spacing.test_share_both_ports,
       test_share_port_and_internal and test_share_all_sources.
   * - PT3
     - A sender or hybrid flow whose window is below one MTU (class BDP
       1,000, MTU 4,096, or an MTU write above the window) never sent,
       because a packet had to fit the window and nothing in flight could
       grow it.
     - high
     - The pass and the RTO check test the window as max(window, MTU).
     - test_send_rules.test_window_below_mtu,
       test_hybrid_window_below_mtu, test_mtu_write_above_window,
       test_timer_check.test_check_hybrid_window_below_mtu.
   * - PT4
     - A flow set up 256 times whose passes made no decision came back to
       the generation of its old TX word, read it as current and sent
       nothing from its new POST.
     - high
     - The first pass after a SETUP writes TX for the new generation even
       without a decision, and a SETUP skips the generation that TX holds,
       so the new generation never meets an older generation's TX, also
       when no pass runs between the setups.
     - test_send_rules.test_setup_generation_wrap,
       test_ctx_store.test_setup_skips_tx_generation, and
       test_generation.test_setup_skips_tx_generation (fails, because the
       fix of PT11 now runs passes between the setups, README known
       issues).
   * - PT5
     - Grants of one sender 29 cycles apart against a spacing of 512 when
       its slot was freed and regained, and 126 to 504 cycles apart right
       after m_axis_grant stalled.
     - high
     - The spacing counts from the grant's transfer, a sender has one grant
       inside the engine at most, and a slot other than by RX_TEARDOWN is
       freed only once the spacing after its last grant allows a choice.
     - test_grant_rules.test_grant_spacing_across_slot_loss,
       test_grant_spacing_after_stall,
       test_grant_pacing.test_spacing_across_slot_regain,
       test_spacing_across_writeoff and test_spacing_after_stall.
   * - PT6
     - A slot released as drained in the cycle in which a grant of it
       committed was loaded with another sender, so 9 senders of one class
       held granted bytes.
     - high
     - The grant pacer flags every slot that has a grant in its token or
       commit stage or in its spacing, and the scheduler frees no flagged
       slot.
     - test_grant_rules.test_slot_held_until_grant_received,
       test_grant_pacing.test_demotion_beside_choice.
   * - PT7
     - The first data packet after an RTS was paced from the RTS, so two
       data decisions of a flow paced at 150 cycles left 25 cycles apart.
     - high
     - The eligible time restarts when last_len is 0, as the pass states.
     - test_send_rules.test_first_packet_after_rts.
   * - PT8
     - With a decision in every cycle no probe entered the output queue,
       so failed paths stayed down while the load lasted.
     - medium
     - While a probe waits and no cycle is free, the arbiter skips one
       pop, which holds back at most one pass in TxPipeDepth + 1 cycles.
     - test_send_rules.test_probe_under_load,
       test_arbiter_corners.test_probe_at_line_rate.
   * - PT9
     - A receive entry set up again in an empty class waited for a slot of
       its old, full class before it was granted.
     - medium
     - The bucket lists are doubly linked, and RX_TEARDOWN takes a waiting
       entry out of its list, so its next RTS lists it in the new class.
     - test_grant_rules.test_rx_setup_new_class,
       test_grant_move.test_move_while_listed and test_remove_from_lists.
   * - PT10
     - While the downlink bucket refused, a choice held its slot, so the
       next smallest sender was chosen and the two alternated. Up to 47 of
       59 grants went to a sender with more remaining than another.
     - medium
     - A choice holds no slot. Each class finds its winner with and without
       the choice under test, and a refused choice is made again in the
       next cycle.
     - test_grant_rules.test_srpt_while_bucket_refuses,
       test_grant_pacing.test_shortest_first_slow_bucket and
       test_shortest_first_five.
   * - PT11
     - A MODIFY that raised the rate of a flow listed far ahead left its
       entry at the old time, so its next packet came up to 17,701 cycles
       after it was due.
     - high
     - The wake of a SETUP or MODIFY lists a flow whose entry waits in
       level 1 or the overflow list again in level 0, due at once, and a
       walk drops the stale entry. Level 0 is repaired under PT14.
     - test_pacer_modify (three cases),
       test_send_rules.test_modify_raises_rate, test_tx_pacer_modify (three
       cases).
   * - PT12
     - Passes without a data decision had their MTU charge refunded in
       full, so a class whose wakes found nothing to send kept its turn and
       the other classes fell to 0.017 decisions per cycle.
     - high
     - Only a data decision is refunded (MTU less its length), so every
       other pass costs its class a whole MTU. Class scheduling and the
       service bound state the new terms, and the scoreboard checks them.
     - test_send_rules.test_class_share_without_decisions,
       test_class_share_while_unreachable,
       test_arbiter_corners.test_wakes_without_backlog,
       test_unreachable_passes.
   * - PT14
     - A MODIFY that raised the rate of a flow listed in level 0 left its
       entry in place, so its next packet came at the time listed with the
       old rate, 573 cycles after it was due for a flow at one packet per
       666 cycles, and up to one level-0 span late.
     - high
     - Every level-0 append records the flow's place (slot time, class,
       predecessor, insert time). An unlink engine takes a restart of a
       flow listed more than 32 cycles ahead, removes the flow from its
       slot through the slot's bank executor, in order with the appends,
       and lists it again due now. It starts one restart per cycle with 16
       in flight. A restart during a pass lists the flow due now only when
       its next time lies more than 32 cycles ahead. PT16 keeps the queue
       from filling.
     - test_pacer_modify.test_modify_level0_issue, test_modify_level0_sweep,
       test_modify_level0_twice, test_modify_level0_in_pass,
       test_modify_level0_shared_slot (each failed before the fix on the
       three builds), test_tx_pacer_unlink, test_rate_churn.
   * - PT15
     - An ACK whose additive increase raised R never restarted its flow, so
       a listed sender or hybrid flow sent its next packet at the time
       listed with the old rate, 3,667 cycles late for a flow at one packet
       per 3,992 cycles.
     - high
     - The rate stage flags an increase that moved R, and the flag sets the
       wake's restart bit, so the flow is relisted as after a MODIFY. A cut
       or an R held at a bound sets nothing. Each raise can cost a pass
       that finds the flow not yet eligible (README known issues).
     - test_rate_raise (its level-0, level-1, two-raise and hybrid cases
       failed before the fix on the three builds),
       test_send_rules.test_ack_raises_rate,
       test_ctx_store.test_raise_restarts, test_rate_churn.
   * - PT16
     - Raising ACKs at one per cycle for 306 flows listed in level 0 (300
       in one class, 6 in a class with QUANTUM 15 x MTU) filled the unlink
       engine's queue of 16, and a restart that found it full was dropped.
       79 to 111 flows sent their next packet at the time listed with the
       old rate, the small class's flows up to 574 cycles after T0 against
       W = 105. In the unit bench, 31 of 340 restarts at one per cycle
       were dropped.
     - high
     - The queue holds 48 restarts, and the oldest queued restart whose
       fence is met and whose place bank is open starts, and a restart
       does not wait behind a head held by its bank. Ingress takes a beat,
       and a command or check joins, only while fewer than 24 restarts
       wait in the pacer (Admission, Restart room). At most 22 more can
       arrive after that and none is dropped, which an assertion checks.
     - test_restart_flood (three cases failed before the fix on the three
       builds), test_tx_pacer_unlink.test_unlink_flood, test_restart_mix.
   * - PT17
     - A raise that reached the pacer after a cascade's walk had read the
       flow's level-1 entry, and before its level-0 insert was handed
       over, met neither the level-1 relist nor the unlink engine, so the
       walk passed the old time on. With ACKs 16 cycles before to 16 after
       the cascade start, 66 of 384 raises were lost, up to 781 cycles
       beyond the service bound. In the unit bench all 13 restarts from 0
       to 12 cycles after the walk read the flow left at the old time.
     - high
     - Level 1 keeps a bit per flow that every restart sets and every
       walker step clears, the set winning in a shared cycle. The
       cascade's offer register reads the bit as it loads a flow and
       compares each later restart with the flow it holds, and a marked
       flow goes to level 0 due now. A flow in the put-back buffer goes
       back to level 1 and is offered due now by the next walk, which the
       no-room case of Timing bounds covers.
     - test_cascade_raise (three cases failed before the fix on the three
       builds), test_tx_pacer_hazard.test_restart_after_walk_read,
       test_restart_mix.
   * - PT18
     - A flow was passed at most once per 25 cycles (the 14-cycle pass,
       the reinsert, its placement, and the pop from 3 cycles after the
       slot's time), so a lone flow at one 4,096-byte packet per 19 cycles
       sent one per 25.000 cycles, 24% below its rate.
     - high
     - A done whose next time lies at most 16 cycles ahead waits in a near
       store of one flow per class and is pushed to a ready-list stripe as
       a one-flow list in the cycle before its time, so the loop is 18
       cycles. Timing bounds states that the passes of one flow are at
       least 18 cycles apart.
     - test_lone_rate (failed before the fix on the three builds),
       test_rate_churn.test_lone_fast_flows, test_tx_pacer.test_lone_loop.
   * - PT19
     - A removal from the middle of a slot list rewrote the whole place of
       the flow after it with the removed flow's slot time and insert
       time, so a later restart of that flow was checked against another
       flow's insert time.
     - medium
     - The predecessor sits in a store of its own, and a relink writes
       only that.
     - test_tx_pacer_unlink.test_unlink_successor_time, which passes on the
       RTL before the fix too, because it does not reach the window.
   * - PT20
     - The near store's place write took an idle bank port but kept the
       relink flag that the port's write stage formed from its last access,
       so after a removal it could reach the predecessor store alone and
       leave the flow's earlier slot record. In the gate-level run the flag
       was unknown, which reached m_axis_tx_tvalid 1,947 cycles into
       test_grant_cut. The RTL run hid it.
     - high
     - The near place write clears the relink flag.
     - ``make gatesim`` (failed before the fix), test_tx_pacer,
       test_ready_hazard, test_tx_pacer_unlink.
   * - PT13
     - The constraints cut every path from rst_n, so recovery and removal
       into the registers with an asynchronous reset were never timed.
     - medium
     - rst_n takes the port delays of the data inputs, synthesis takes its
       net as ideal, and the layout sign-off reports recovery and removal
       at both corners and fails on a negative one or an untimed reset pin.
     - ``make pnr``, every unit.

Timing of the repaired tree
---------------------------

The repairs of the port rules left two unit layouts short of the clock and
the full build further from it in synthesis. We restructured the failing
logic so that every register value and output stays the same in every
cycle, laid each changed unit out again, and synthesized both builds whole.
Where a unit kept its register set, the netlist of the RTL before was
proved equal to the RTL after. The cross-unit path of TC7 is open. TC9
covers the unlink engine and the repairs of PT16 to PT18. Of its
retimings, the ready list's write-buffer count and push place, the level-1
walk's counts and the place store's write path were proved equal to the
RTL before them outside the repository, the time queues' crowded flag, the
cursor wrap, the level-1 issue and fence, the open-bank mask and the
oldest pick by proofs of the changed expressions within the bounds that
assertions keep, and the executor's source and port selects and the
engine's place snoop rest on assertions and the tests.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - TC1
     - After layout the context store missed setup at the slow corner by
       2.2 ps on the rate stage, from its limits through the decrease
       shift, two three-input differences and the increase and decrease
       selects. At the full configuration the rate, window, RTT and rule
       sums failed by up to 245 ps, built as ripple chains.
     - medium
     - Limit-only terms (RATE_MAX less the increase and the like) are
       formed in the apply stage, the shift amount is kept as one-hot step
       selects, and the wide sums are carry-select sums from the package.
       The chained result takes the last select.
     - ``make pnr PNR_UNITS=rcc_ctx_store`` (+1.7 ps), ``make synth
       SYNTH_TOP=rcc_ctx_store`` (no failing end point in the feedback
       pipeline), test_ctx_store, test_rate_unit, test_sender.
   * - TC2
     - At the full configuration the context store missed by 292.9 ps on
       the FB reservation counts, behind the write buffer's drain rank (a
       prefix count over 64 slots, then a lane decode) and the RTO backoff.
     - medium
     - The write buffer counts the occupied banks ahead of each bank in
       the drain order and reports drains per bank, each read port selects
       the buffered or the RAM word with a one-hot select in flops set a
       stage ahead, and the RTO backoff compares every rto in reach with
       the class limits ahead of the flow match.
     - ``make synth SYNTH_TOP=rcc_ctx_store``, the write-buffer proofs of
       ``make formal``, test_ctx_store, test_bank_runs.
   * - TC3
     - The doubly linked buckets of PT9 put the link RAM address of the
       grant scheduler behind the demand table's stage-4 valid, which
       indexed 256 tails, so the full build missed by 361.2 ps.
     - high
     - The buckets register the list operation and look up its list with
       that cycle's updates applied, so the address comes from registers.
       The bucket index and the slots' granted-end compares are formed in
       halves.
     - ``make synth`` (no failing end point in the grant scheduler),
       ``make pnr PNR_UNITS=rcc_grant_sched`` (+172.3 ps), test_grant_unit,
       test_grant_move, test_grant_rules.
   * - TC4
     - The transmit arbiter missed by 88.2 ps at the full configuration
       after a one-line change elsewhere, on products whose Booth selects
       were shared by four pieces, and on 32-bit credit differences.
     - low
     - The products are sums of shifted rows, and the credit tests take
       the sign of a difference from compares in two halves.
     - ``make synth SYNTH_TOP=rcc_tx_arbiter`` (+43.7 ps), ``make pnr
       PNR_UNITS=rcc_tx_arbiter`` (+106.6 ps), old netlist proved equal.
   * - TC5
     - The register block's write-off counter, the one counter with a
       32-bit increment, missed by 34.1 ps at the full configuration.
     - low
     - Its low half adds as a carry select of two 16-bit halves.
     - ``make synth SYNTH_TOP=rcc_csr`` (+168.7 ps), ``make pnr
       PNR_UNITS=rcc_csr``, old netlist proved equal, test_csr.
   * - TC6
     - At the full configuration the pacer missed by 95.7 ps on the append
       path from the level-0 write stage into the ready list's link write
       buffer, by 43.5 ps on pop_flow_o from the stripe fronts, and on
       the level-0 join grant.
     - medium
     - The recent-write match is registered a stage earlier, each bank's
       buffer entries are decoded from its free pointer, a one-hot copy of
       each stripe's front selects the heads, and the join grant meets a
       mask of the classes ahead decoded from the priority register.
     - ``make pnr PNR_UNITS=rcc_tx_pacer`` (+75.9 ps), test_tx_pacer,
       test_pacer_rules, test_pacing_slot.
   * - TC7
     - The whole full build still misses by 174.6 ps before buffering, on
       two nets of high fan-out (the FB RAM write data, the pacer's
       level-1 stale marks) and on a path across three units from the
       arbiter's read register through ingress's bank hold into the
       delay estimator. The layout build misses by 36.2 ps on the same
       cross-unit path.
     - medium
     - The level-1 marks take their writes from one-hot decodes of the
       flow numbers, and an arrival clears a stale bit with the flow's own
       entry bit. Each entry of the write buffer takes its lane from the
       ahead count of its own bank, so its selects do not wait for the
       bank selects. The cross-unit path stays open (README known
       issues).
     - ``make synth`` (both nets meet), ``make synth
       SYNTH_TOP=rcc_top_layout SYNTH_F=rtl/rcc_layout.f``, old pacer
       netlist proved equal, test_tx_pacer, test_ctx_store, ``make
       formal`` (ctx_wbuf).
   * - TC8
     - The specification sent every time up to 960 cycles ahead to level
       0, but a time goes there only below its class's room (1,020 slots
       less the level-0 lag), so while the cursor lags by more than 60
       slots nearer times pass through level 1, whose lateness the service
       bound added only for times beyond 960 cycles. Found by reading.
     - low
     - Timing bounds states the room, and L takes the level-1 term for
       any flow listed in level 1 or the overflow list.
     - The scoreboard keeps the 960-cycle rule, which is tighter, and
       every top-level run passes it (test_throughput_one_class runs about
       870 slots behind).
   * - TC9
     - With the level-0 unlink engine, its place store and the repairs of
       PT16 to PT18, the full build missed by 270.7 ps: the level-0
       executors' access stage into the ready list's link write buffer
       (about 29 levels), the place store's open banks into the engine's
       oldest-ready pick and launch register, and the place store's write
       buffer. An earlier version of the engine missed by 621.9 ps on its
       queue head.
     - medium
     - The engine keeps its queue in registers with a launch register, and
       the place store registers its writes before its buffers and
       forwards from that stage. The open-bank mask compares the count
       register with fixed values, and the oldest pick looks at both parts
       of the ring at once. The executor's slot entry source and its link
       write ports are one-hot registers set a cycle ahead, with the
       matches formed on every source before the select. Each ready-list
       stripe finds its push place from its own registers. The level-0
       cursor wraps on the carry of its add, and the level-1 insert issue,
       fence and walk counts and the time queues' crowded flag are picked
       from sums on registers.
     - ``make synth`` (-130.2 ps; of these paths the unlink engine's queue
       from its retire pointer still fails by 130.2 ps and its launch
       register by 105.6 ps, and in the layout build the level-0 epoch,
       accumulator and cursor by 103.5 to 82.0 ps), ``make synth
       SYNTH_TOP=rcc_tx_pacer``, ``make pnr PNR_UNITS=rcc_tx_pacer``,
       test_tx_pacer, test_ready_hazard, test_tx_pacer_unlink,
       test_restart_flood.
