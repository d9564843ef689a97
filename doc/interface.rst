================================
Resia-CC interface specification
================================

Resia-CC is the congestion-control and pacing engine of an 800 Gb/s NIC. It
sits beside the packet datapath on one clock (450 MHz) and keeps state for up
to 16,384 flows and 4,096 destinations with 16 paths each. The datapath hands
it parsed feedback and transmit requests on two AXI4-Stream inputs. The engine
answers with transmit decisions (which flow sends which bytes, on which path
and when) and with grants for the flows it receives. Software sets up flows,
programs classes and reads counters over AXI4-Lite.

Each flow runs in one of three modes, chosen per flow or per traffic class at
run time. In pull mode a sender transmits one unscheduled bandwidth-delay
product (BDP) and then only against grants from its receiver. In sender mode a
rate and window algorithm driven by delay and congestion marks limits it.
Hybrid mode applies both limits. Every mode keeps the same cumulative byte
offsets, so a mode change takes effect at a packet boundary and neither loses
nor double-counts credit.

Inside, two pipelines share the per-flow state. The feedback pipeline applies
one event per cycle and is the only writer of each flow's feedback word (FB).
The transmit pipeline makes one decision per cycle and is the only writer of
each flow's transmit word (TX). Each reads the other's word and never writes
it. This split shows at the ports in two ways. An event changes what a flow
may send only from the first transmit pass that reads FB after the event's
write. A decision already made completes on the values it read.

Units that are not yet in this build are specified here too, marked plainly,
so that one reference model serves every build.


Builds
======

The engine has one configuration parameter (``Cfg``). Three builds are
defined. The stored-time width of the narrow build is small, so that tests
reach the aliasing of stored times in a short simulation.

.. list-table::
   :header-rows: 1

   * - Field
     - Full
     - Layout
     - Narrow (test)
   * - num_flows
     - 16,384
     - 1,024
     - 1,024
   * - num_dests
     - 4,096
     - 256
     - 256
   * - num_paths
     - 16
     - 16
     - 16
   * - num_classes
     - 8
     - 8
     - 8
   * - stamp_w (stored-time width)
     - 32
     - 32
     - 20
   * - l0_slots (level-0 wheel slots per class)
     - 1,024
     - 1,024
     - 1,024
   * - dec_queue_depth
     - 32
     - 32
     - 32
   * - overcommit (grant slots per class)
     - 8
     - 8
     - 8

This build contains the pull-mode path from end to end, the receive side that
grants credit to remote senders, and path choice. The table lists what is in
it.

.. list-table::
   :header-rows: 1

   * - Function
     - This build
   * - Ingress checks, feedback pipeline, FB and TX words, reciprocal
     - yes
   * - Pull mode credit, unscheduled window, RTS decisions, rewind
     - yes
   * - Level-0 timing wheel, transmit pipeline, DRR over classes
     - yes
   * - Registers, flow commands, counters, interrupts
     - yes
   * - Grant scheduler and grant pacer (m_axis_grant, RX_SETUP, RX_TEARDOWN,
       RTS and RX_PROG)
     - yes
   * - Path selector: spray and flowlet choices, probe decisions, unreachable
       retry
     - yes
   * - Sender and hybrid mode arithmetic (rate and window changes)
     - yes
   * - Delay estimator
     - yes
   * - Timer unit and RTO checks
     - yes
   * - Level-1 wheel and overflow list
     - yes
   * - Forwarding between events of one flow
     - yes


Ports
=====

.. list-table::
   :header-rows: 1
   :widths: 28 8 10 54

   * - Port
     - Dir
     - Width
     - Function
   * - clk
     - in
     - 1
     - clock, every port is synchronous to its rising edge
   * - rst_n
     - in
     - 1
     - asynchronous reset, active low
   * - s_axil_awaddr, s_axil_araddr
     - in
     - 16
     - register byte address
   * - s_axil_awprot, s_axil_arprot
     - in
     - 3
     - ignored
   * - s_axil_awvalid, s_axil_awready
     - in, out
     - 1
     - write address handshake
   * - s_axil_wdata, s_axil_wstrb
     - in
     - 32, 4
     - write data and byte strobes
   * - s_axil_wvalid, s_axil_wready
     - in, out
     - 1
     - write data handshake
   * - s_axil_bresp
     - out
     - 2
     - write response, OKAY (0) or SLVERR (2)
   * - s_axil_bvalid, s_axil_bready
     - out, in
     - 1
     - write response handshake
   * - s_axil_arvalid, s_axil_arready
     - in, out
     - 1
     - read address handshake
   * - s_axil_rdata, s_axil_rresp
     - out
     - 32, 2
     - read data, response always OKAY
   * - s_axil_rvalid, s_axil_rready
     - out, in
     - 1
     - read data handshake
   * - s_axis_fb_tdata
     - in
     - 192
     - one feedback event per beat
   * - s_axis_fb_tvalid, s_axis_fb_tready
     - in, out
     - 1
     - feedback handshake
   * - s_axis_req_tdata
     - in
     - 64
     - one transmit request (POST) per beat
   * - s_axis_req_tvalid, s_axis_req_tready
     - in, out
     - 1
     - request handshake
   * - m_axis_tx_tdata
     - out
     - 512
     - two decision slots per beat
   * - m_axis_tx_tvalid, m_axis_tx_tready
     - out, in
     - 1
     - decision handshake
   * - m_axis_grant_tdata
     - out
     - 64
     - one grant per beat
   * - m_axis_grant_tvalid, m_axis_grant_tready
     - out, in
     - 1
     - grant handshake
   * - irq
     - out
     - 1
     - interrupt, level, active high

AXI4-Stream
-----------

A transfer takes place in a cycle where tvalid and tready are both high. The
streams carry tdata only, with no tlast, tkeep, tid or tuser, and every beat
is one descriptor. Our outputs follow the AXI4-Stream rule that tvalid and
tdata stay stable from the cycle tvalid rises until the transfer. Our inputs
expect the same of the datapath, and a beat is taken only at its transfer. An
input tready may stay low for any number of cycles, and an output waits for
tready without limit and without dropping anything.

AXI4-Lite
---------

The register port is AXI4-Lite with 32-bit data and a 16-bit byte address.
The low two address bits are ignored. Write address and write data may arrive
in either order or together, and the write takes effect when both have been
taken. A write must set all four byte strobes. Any other strobe pattern
changes nothing and returns SLVERR. One write and one read may be
outstanding at a time. A read returns its data two cycles after its address
is taken, and a write responds two cycles after both its address and its
data are taken. When a read and a write are taken in the same cycle, their
order is free, and a test must not depend on it.

Every read returns OKAY. A read of an unmapped address returns 0. A write to
an unmapped or read-only address changes nothing and returns OKAY. A write
whose value lies outside the register's legal range changes nothing and
returns SLVERR. Reserved bits read 0. On a read-write register, a write that
sets a reserved bit changes nothing and returns SLVERR.

Reset and initialisation
------------------------

The engine has one clock and one reset, so a reset of the engine is a reset
of all of it. rst_n is asserted asynchronously, and its release must be
synchronous to clk. While rst_n is low, every ready and every valid output is
low, irq is low, and no port accepts a transfer.

A reset returns every register to its reset value, clears every counter and
the time base, and empties every queue. A decision that was offered on
m_axis_tx but not taken is lost. After a reset every flow is invalid with
generation 0, and every field of its FB and TX words is 0.

When rst_n rises, the engine clears its RAMs. STATUS bit 0 (init done) is 0
during this sequence and rises when it ends, at most 4 x num_flows cycles
after reset. Until then:

- s_axis_fb_tready and s_axis_req_tready stay low, so no stream transfer
  takes place. A beat that the datapath offers waits, and is taken normally
  after init.
- m_axis_tx_tvalid and m_axis_grant_tvalid stay low.
- CMD_STATUS and STATUS report a command as busy, and a write to CMD_OP starts
  nothing.
- the register port works normally, except that its ready outputs are also
  low in the first cycle after reset. An access offered then is taken in a
  later cycle and answered normally.

A reset of the engine alone leaves the datapath with decisions and grants of
flows that no longer exist. Feedback for them is dropped as invalid and
counted, so the datapath and software set flows up again after a reset.


Numbers and time
================

Offsets
-------

Sequence and credit are 32-bit cumulative byte offsets per flow. Every flow
starts at offset 0 when it is set up. An offset a is later than an offset b
when ``(a - b) mod 2^32`` is between 1 and 2^31 - 1. We write seq_gt(a, b) for
this test and seq_max(a, b) for a when seq_gt(a, b) and b otherwise. "Beyond"
in this note means seq_gt, and "not beyond" its negation. A backlog,
in-flight count or credit is a difference of two offsets modulo 2^32. The
host keeps post_end within 2^30 of snd_una, and every rule below keeps the
other offsets of a flow within 2^31 of each other. The fabric and the
datapath must not deliver a message (ACK, NACK, GRANT, RTS or RX_PROG) after
its flow has moved on by more than 2^30 bytes. An older message could
otherwise be read as new, because seq_gt is false both ways at a distance of
exactly 2^31.

Time
----

The time base ``now`` is a 64-bit count of clock cycles. It is 0 in the first
cycle after reset and grows by one every cycle. Software can write it (TIME_LO
then TIME_HI), for example to start a test near a wrap, but only while no
flow is set up. A flow torn down can still be listed in the pacer, and Pacer
levels gives what a write does to it. The ts field of a decision is the full
64-bit time.

A per-flow stored time (elig, last_send, idle_since, last_prog, last_dec)
holds bits [31:0] of now. Only its low stamp_w bits are significant, and a
model compares stored times read back over READ in those bits only. Every
stored time is a past time, and every test on one is an elapsed-time
comparison::

   elapsed(now, t) = (now - t) mod 2^stamp_w
   test:  elapsed(now, t) >= bound

Every bound is at most 2^(stamp_w - 2) cycles (2^30 in the full build).
After an idle period longer than 2^stamp_w cycles, a stored time can read as
recent, which delays the action that waits on it by at most its bound. The
maximum-lag rule below then stops any catch-up burst.

Rate and interval
-----------------

A rate is unsigned Q8.24 in bytes per cycle (32 bits, value raw / 2^24). The
line rate is about 222 bytes per cycle. A rate is legal when raw >= 256
(2^-16 bytes per cycle). An interval is unsigned Q16.24 in cycles per byte (40
bits, value raw / 2^24).

The interval of a rate is computed by a reciprocal (seed table and one Newton
step). With rate raw value r, the exact interval raw value is 2^48 / r. The
result i must satisfy::

   | i - 2^48 / r |  <=  2^-16 x 2^48 / r

and saturates at 2^40 - 1. Saturation is reached only near the lowest legal
rate (r = 256 gives exactly 2^40). The reciprocal is not specified bit by
bit, so the model checks each interval read back over READ against this bound
and then uses the value read for pacing.

The spacing after a packet of length L bytes is S = L x interval, a Q30.24
value in cycles. S is clamped to 2^(stamp_w - 2) cycles (raw
2^(stamp_w + 22)). With MTU at most 9,216 and the interval at most 2^40 - 1,
S stays below 2^30, so the clamp acts only when stamp_w is below 31, as in
the narrow build.

Generation
----------

Every flow has an 8-bit generation. SETUP sets it to the previous value plus
one, modulo 256, or plus two when plus one equals the TX.gen that the SETUP
reads with FB. The first SETUP after reset gives generation 1. Every event,
decision and grant carries the generation. An event whose generation
differs from the flow's is dropped, so a grant for a torn-down flow never
credits its successor.

TX.gen names the generation that the TX word was written for. A pass writes
TX with the generation it read from FB. A pass still in flight when a SETUP
applies read a generation that FB held before the SETUP, which is never the
new one, so TX.gen differs from the new generation until the first pass that
reads it. That pass writes TX for the new generation, with or without a
decision (see The pass), and a READ then shows TX.gen = FB.gen. Until then
the transmit and feedback pipelines take the older word as initialised,
however many SETUPs come before the first pass.

Context banks
-------------

The flow state sits in 16 banks. The bank of a flow is the XOR of the four
nibbles of its 16-bit ID (bank = f[3:0] ^ f[7:4] ^ f[11:8] ^ f[15:12]). Tests
that load one bank use flows with equal XOR.


Descriptors
===========

Each descriptor is a packed structure. The tables give the bit positions in
tdata, with bit 0 the least significant. Reserved input bits must be 0, and a
beat with a reserved bit set is dropped. Reserved output bits are 0.

Feedback (s_axis_fb, 192 bits)
------------------------------

.. list-table::
   :header-rows: 1
   :widths: 14 12 74

   * - Bits
     - Field
     - Meaning
   * - [191:176]
     - qdepth
     - queue depth echoed by the fabric, in the switch's units (ACK and NACK)
   * - [175:112]
     - ts_echo
     - the ts of the decision this feedback answers (ACK)
   * - [111:80]
     - offset
     - ACK: acknowledged end. NACK: offset to resend from. GRANT: new grant
       end. RTS: demand end. RX_PROG: received end.
   * - [79:64]
     - dest
     - destination (PROBE_ACK only)
   * - [63:48]
     - flow
     - flow ID (every type except PROBE_ACK)
   * - [47:40]
     - gen
     - generation (every type except PROBE_ACK)
   * - [39:36]
     - path
     - path the feedback came back on (ACK, NACK, PROBE_ACK)
   * - [35]
     - ecn
     - congestion experienced echo (ACK)
   * - [34]
     - cnp
     - congestion notification carried on an ACK or NACK
   * - [33:4]
     - reserved
     - must be 0
   * - [3:0]
     - kind
     - event type, below

.. list-table::
   :header-rows: 1
   :widths: 10 14 76

   * - kind
     - Name
     - Goes to
   * - 1
     - ACK
     - feedback pipeline
   * - 2
     - NACK
     - feedback pipeline
   * - 3
     - GRANT
     - feedback pipeline
   * - 4
     - CNP
     - feedback pipeline
   * - 5
     - RTS
     - grant scheduler
   * - 6
     - RX_PROG
     - grant scheduler
   * - 7
     - PROBE_ACK
     - path selector
   * - 0, 8 to 15
     - none
     - dropped at ingress (BadType)

The fields that a type does not use are ignored, not checked. The flow field
is checked against num_flows for every type except PROBE_ACK, and the dest
field against num_dests for PROBE_ACK only.

Requests (s_axis_req, 64 bits)
------------------------------

.. list-table::
   :header-rows: 1
   :widths: 14 12 74

   * - Bits
     - Field
     - Meaning
   * - [63:32]
     - post_end
     - end offset of the bytes the host has posted on the flow
   * - [31:16]
     - flow
     - flow ID
   * - [15:8]
     - gen
     - generation
   * - [7:4]
     - reserved
     - must be 0
   * - [3:0]
     - kind
     - 1 (POST), any other value is dropped (BadType)

Decisions (m_axis_tx, 512 bits)
-------------------------------

A beat holds two 256-bit slots. Slot 0 is tdata[255:0] and slot 1 is
tdata[511:256]. Bit positions below are within a slot.

.. list-table::
   :header-rows: 1
   :widths: 14 12 74

   * - Bits
     - Field
     - Meaning
   * - [255:192]
     - ts
     - time of the transmit pass that made the decision, or for a probe the
       time it entered the output queue
   * - [191:160]
     - demand
     - post_end as the pass read it (0 for a probe)
   * - [159:128]
     - seq
     - first byte offset of a data decision, snd_nxt for an RTS, 0 for a probe
   * - [127:112]
     - dest
     - destination
   * - [111:96]
     - flow
     - flow ID (0 for a probe)
   * - [95:80]
     - len
     - bytes, 1 to MTU for data, 0 for RTS and probe
   * - [79:72]
     - gen
     - generation (0 for a probe)
   * - [71:68]
     - path
     - path
   * - [67:65]
     - cls
     - class (0 for a probe)
   * - [64]
     - unsched
     - data decision lies wholly inside the unscheduled window
   * - [63:62]
     - kind
     - 0 data, 1 RTS, 2 probe, 3 never sent
   * - [61:1]
     - reserved
     - 0
   * - [0]
     - valid
     - slot holds a decision

Every beat carries a decision in slot 0. Slot 1 holds the next decision in
order or is empty (valid 0, other bits unspecified). Decisions leave in the
order they were made, slot 0 before slot 1 and beat after beat. How decisions
are packed into beats is free. Because a beat stays stable until its
transfer, a decision made while a beat waits goes out in a later beat.

Grants (m_axis_grant, 64 bits)
------------------------------

.. list-table::
   :header-rows: 1
   :widths: 14 12 74

   * - Bits
     - Field
     - Meaning
   * - [63:32]
     - grant_end
     - cumulative grant end offset for the sender
   * - [31:16]
     - flow
     - flow ID at the receiver
   * - [15:8]
     - gen
     - generation learned from the sender's first RTS or RX_PROG
   * - [7:3]
     - reserved
     - 0
   * - [2:0]
     - cls
     - class given at RX_SETUP


Flow state
==========

Each flow has an FB word and a TX word. READ returns both, and software sees
them in CMD_DATA0 to CMD_DATA31 as one 719-bit vector {TX, FB} with FB in the
low bits. Word k of CMD_DATA is bits [32k+31:32k] of the vector, words 23 to
31 read 0, and bits [31:15] of word 22 read 0. The Words column gives each
field as a concatenation of word slices, high part first (``{2[3:0],
1[31:4]}`` means bits [3:0] of word 2 above bits [31:4] of word 1).

FB word
-------

.. list-table::
   :header-rows: 1
   :widths: 12 12 20 56

   * - Vector bits
     - Field
     - Words
     - Meaning
   * - [0]
     - valid
     - 0[0]
     - flow set up
   * - [8:1]
     - gen
     - 0[8:1]
     - generation
   * - [10:9]
     - mode
     - 0[10:9]
     - 0 class default, 1 pull, 2 sender, 3 hybrid
   * - [13:11]
     - cls
     - 0[13:11]
     - traffic class
   * - [29:14]
     - dest
     - 0[29:14]
     - destination
   * - [31:30]
     - policy
     - 0[31:30]
     - 0 class default, 1 spray, 2 flowlet, 3 fixed
   * - [35:32]
     - path
     - 1[3:0]
     - programmed path
   * - [67:36]
     - snd_una
     - {2[3:0], 1[31:4]}
     - acknowledged end
   * - [99:68]
     - grant_end
     - {3[3:0], 2[31:4]}
     - credit limit (grants and unscheduled window)
   * - [131:100]
     - post_end
     - {4[3:0], 3[31:4]}
     - posted end
   * - [163:132]
     - unsched_end
     - {5[3:0], 4[31:4]}
     - end of the unscheduled window
   * - [195:164]
     - rewind_off
     - {6[3:0], 5[31:4]}
     - offset of the last rewind
   * - [199:196]
     - rewind_cnt
     - 6[7:4]
     - rewinds requested, modulo 16
   * - [231:200]
     - rate
     - {7[7:0], 6[31:8]}
     - rate, Q8.24 bytes per cycle (R in sender mode)
   * - [263:232]
     - window
     - {8[7:0], 7[31:8]}
     - window W, bytes
   * - [295:264]
     - last_dec
     - {9[7:0], 8[31:8]}
     - time of the last decrease
   * - [327:296]
     - srtt
     - {10[7:0], 9[31:8]}
     - smoothed RTT, cycles x 8
   * - [359:328]
     - rttvar
     - {11[7:0], 10[31:8]}
     - RTT variance, cycles x 4
   * - [391:360]
     - rto
     - {12[7:0], 11[31:8]}
     - retransmit timeout, cycles
   * - [423:392]
     - last_prog
     - {13[7:0], 12[31:8]}
     - time of the last progress
   * - [463:424]
     - interval
     - {14[15:0], 13[31:8]}
     - interval of rate, Q16.24 cycles per byte
   * - [467:464]
     - rts_cnt
     - 14[19:16]
     - RTS resends requested by RTO checks, modulo 16

TX word
-------

.. list-table::
   :header-rows: 1
   :widths: 12 12 20 56

   * - Vector bits
     - Field
     - Words
     - Meaning
   * - [475:468]
     - gen
     - 14[27:20]
     - generation the word was initialised for
   * - [476]
     - busy
     - 14[28]
     - 1 when a decision wrote the word, 0 when a pass without a decision
       initialised it
   * - [508:477]
     - snd_nxt
     - {15[28:0], 14[31:29]}
     - next offset to send
   * - [540:509]
     - snd_max
     - {16[28:0], 15[31:29]}
     - highest end ever sent, never rewound
   * - [572:541]
     - demand_sent
     - {17[28:0], 16[31:29]}
     - demand last announced to the receiver
   * - [604:573]
     - elig
     - {18[28:0], 17[31:29]}
     - eligible time of the last packet, integer cycles
   * - [628:605]
     - elig_frac
     - {19[20:0], 18[31:29]}
     - fraction of elig, 24 bits
   * - [642:629]
     - last_len
     - {20[2:0], 19[31:21]}
     - length of the last data decision
   * - [646:643]
     - path
     - 20[6:3]
     - path of the last data decision
   * - [678:647]
     - last_send
     - {21[6:0], 20[31:7]}
     - time of the last data decision
   * - [682:679]
     - rewind_cnt
     - 21[10:7]
     - rewinds applied, modulo 16
   * - [714:683]
     - idle_since
     - {22[10:0], 21[31:11]}
     - time the flow last left idle
   * - [718:715]
     - rts_cnt
     - 22[14:11]
     - RTS resends applied, modulo 16

Effective mode and policy
-------------------------

The effective mode of a flow is FB.mode, or the MODE field of its class
register when FB.mode is 0. The class register never holds 0 (it reads as
pull), so the effective mode is always pull, sender or hybrid. The effective
policy follows the same rule with the POLICY field. Every rule reads the
effective value at the time it runs, so a change of a class default reaches
its flows at their next event or pass and opens no unscheduled window.

Timing of stored times
----------------------

The transmit pipeline samples now once per pass, and every time it stores or
compares, and the ts of its decision, is that one value (the pass time). So
the model knows elig, last_send and idle_since exactly from the decisions.

Where this note writes "the event time", it means the value of now in the
cycle of the event's transfer on s_axis_fb or s_axis_req, so that the
arithmetic below can be modelled bit for bit. A command takes now in the
cycle ingress accepts it from the registers, which is no earlier than the
CMD_OP write and no later than its completion, and an RTO check the cycle
ingress takes it from the timer unit. A model checks the stored times of a
command (last_prog, last_dec) within that window. The feedback pipeline
stores an event time with the bits above stamp_w cleared.


Flow commands
=============

Software runs one flow command at a time. It writes the flow ID to CMD_FLOW
and the arguments to CMD_ARGS, CMD_DEST and CMD_RATE, then writes the code to
CMD_OP. The command copies the staging registers when it starts, so they may
be rewritten at once for the next command. CMD_STATUS bit 0 (busy) is 1 from
the CMD_OP write until the command completes, and a write to CMD_OP while busy
or before init done starts nothing and returns OKAY. A command completes
within 256 cycles under any load on the streams. On completion CMD_STATUS bit
1 (error) and bits [15:8] (generation) are set, an error also sets IRQ_STATUS
bit 1, and a READ fills CMD_DATA. Only READ changes CMD_DATA.

.. list-table::
   :header-rows: 1
   :widths: 8 16 76

   * - Op
     - Name
     - Effect
   * - 0
     - none
     - starts nothing
   * - 1
     - SETUP
     - set the flow up with a new generation
   * - 2
     - TEARDOWN
     - make the flow invalid
   * - 3
     - MODIFY
     - change mode, policy, path and rate
   * - 4
     - READ
     - copy FB and TX to CMD_DATA
   * - 5
     - RX_SETUP
     - set up the receive side of the flow
   * - 6
     - RX_TEARDOWN
     - tear down the receive side of the flow
   * - 7
     - unknown
     - completes with error

Before a command starts, the register block checks its fields. A command that
fails these checks completes with error and changes nothing, and its
generation field is unspecified.

- every command: CMD_FLOW below num_flows
- SETUP: CMD_DEST below num_dests
- SETUP and MODIFY: CMD_RATE legal (raw >= 256)
- op 7 is unknown

The feedback pipeline then applies ops 1 to 4 in order with the flow's
events. For every such command that reaches it, the generation field
returns FB.gen after the command, which on an error is the flow's current
generation. Ops 5 and 6 go to the grant scheduler instead, complete 3 cycles
after it takes them, and leave the generation field unspecified.

SETUP
   If the flow is valid, the command fails and nothing changes. Otherwise FB
   becomes: valid 1, the next gen (see Generation), mode, cls, policy and path
   from CMD_ARGS, dest from CMD_DEST, rate from CMD_RATE, interval =
   recip(rate), window = BDP of the class, last_dec = last_prog = the event
   time, and every other field 0 (snd_una, grant_end, post_end, unsched_end,
   rewind_off, rewind_cnt, srtt, rttvar, rto, rts_cnt). TX is not written. The
   flow is woken to be listed at once.
TEARDOWN
   If the flow is invalid, the command fails. Otherwise FB.valid becomes 0 and
   every other field, the generation included, is kept. The flow is not woken.
MODIFY
   If the flow is invalid, the command fails. Otherwise mode, policy, path,
   rate and interval = recip(rate) are replaced. Class and destination stay as
   set up. When the old effective mode is sender and the new one pull or
   hybrid, the unscheduled window opens: grant_end = seq_max(grant_end,
   snd_una + BDP) and unsched_end = snd_una + BDP. A change between pull and
   hybrid opens none. The flow is woken to be listed at once.
READ
   Returns FB and TX as stored, with no error for an invalid flow. Nothing
   changes. Which events and passes it reflects is given under command order
   against events and under READ against transmit passes.
RX_SETUP
   If the receive entry of the flow is valid, the command fails and nothing
   changes. Otherwise the entry becomes valid in the class from CMD_ARGS,
   with demand_end = received_end = 0 and no generation yet. The other
   fields of CMD_ARGS, CMD_DEST and CMD_RATE are not used.
RX_TEARDOWN
   If the receive entry is invalid, the command fails. Otherwise the entry
   becomes invalid, and its slot, if it holds one, is freed at once.

Command order against events
----------------------------

A command joins the feedback queue and applies in order with that flow's
events. An event whose transfer is more than 16 cycles before the CMD_OP
write applies before the command. An event whose transfer follows the
completion of the command applies after it. For an event in between, the
order is free, and a test that compares exact state accepts both.

A receive command may overtake RTS and RX_PROG events that wait for the
grant scheduler. So an RTS or RX_PROG of the flow whose transfer follows the
completion of the command applies after it, and for one transferred earlier
the order is free.

READ against transmit passes
----------------------------

A READ takes FB and TX in one cycle after its CMD_OP write and before it
completes. A pass writes TX in the cycle its decision, if any, enters the
output queue, so the READ reflects every pass whose decision was transferred on
m_axis_tx before the CMD_OP write. It reflects no pass popped after the
completion. A pass in between, still in flight or with its decision in the
output queue, may or may not be reflected.

The READ therefore shows TX exactly as the decisions transferred before its
CMD_OP write leave it when no decision of the flow is transferred from the
CMD_OP write until the first cycle after the completion in which
m_axis_tx_tvalid is low. A test that compares TX with the decisions it has
seen checks this window and repeats a READ that met a decision of its flow.
A flow with no decision in its generation shows either the TX word of an
older generation or, once its first pass has run, the word that pass
initialised (TX.gen = FB.gen, busy = 0), whose times no port shows.
Quiet streams do not make a flow quiet. A flow that is backlogged and
credited stays listed until its eligible time, which can be many thousands
of cycles after its last event at a low rate.


Feedback events
===============

Common checks
-------------

Ingress checks every beat in this order, and the first failing check drops
it: kind (BadType), reserved bits (Reserved), flow below num_flows
(FlowRange), dest below num_dests for PROBE_ACK (DestRange). An ingress drop
is counted in the global counter of its reason and sets IRQ_STATUS bit 0.

The feedback pipeline then checks ACK, NACK, GRANT, CNP and POST against FB:
the flow must be valid (else Invalid) and the event's gen must equal FB.gen
(else Gen). The type rules below follow, with their own Range and Duplicate
checks. A pipeline drop is counted in the class FB.cls of the flow as stored,
which is the old class of a torn-down flow and 0 for a flow never set up.
Duplicate drops go to the class duplicates counter and every other pipeline
drop to the class pipeline-drops counter. A dropped event changes nothing else
and wakes nothing.

When TX.gen differs from FB.gen (the flow was set up again and has not been
passed since), the feedback pipeline reads TX as freshly initialised: snd_nxt
= snd_max = demand_sent = FB.snd_una and busy = 0.

Events in every mode
--------------------

GRANT(offset)
   Beyond snd_una + 2^30: Range. Not beyond grant_end: Duplicate. Otherwise
   grant_end = offset, and the flow is woken.
POST(post_end)
   Not beyond FB.post_end: Duplicate. Otherwise post_end is raised to the new
   value. If the flow was idle (FB.snd_una = old post_end, so nothing is in
   flight or unsent; TX.snd_nxt can lag snd_una after a rewind and a late
   ACK, and is not consulted) and its effective mode is pull or hybrid,
   the unscheduled window opens: grant_end = seq_max(grant_end, snd_una +
   BDP) and unsched_end = snd_una + BDP. The flow is woken.
ACK(offset)
   Beyond TX.snd_max: Range. Not beyond snd_una: Duplicate. Otherwise snd_una
   = offset, grant_end = seq_max(grant_end, offset), unsched_end =
   seq_max(unsched_end, offset), last_prog = the event time, and the flow is
   woken. Raising grant_end and unsched_end to snd_una keeps them within 2^31
   of the other offsets on a long transfer.
NACK(offset)
   Beyond TX.snd_max, or snd_una beyond offset: Range. Otherwise snd_una,
   grant_end and unsched_end are raised to offset as for an ACK (last_prog =
   the event time when snd_una moves), rewind_off = offset, rewind_cnt =
   rewind_cnt + 1 modulo 16, and the flow is woken. Every NACK in range
   rewinds, a repeated one included.
CNP
   Pull mode: Unsupported (counted, nothing changes). Sender and hybrid mode:
   a decrease as given under sender-mode arithmetic. A CNP held off by the
   once-per-srtt rule changes nothing and is not counted as a drop. A
   decrease writes FB but does not wake the flow.

The ecn and cnp bits are ignored in pull mode. The qdepth field of an
accepted ACK or NACK goes to the path selector in every mode (Path choice).

.. list-table:: Effect of an accepted event by effective mode
   :header-rows: 1
   :widths: 12 30 30 28

   * - Event
     - Pull
     - Sender
     - Hybrid
   * - GRANT
     - raises grant_end
     - raises grant_end (not used for credit)
     - raises grant_end
   * - POST
     - raises post_end, opens window if idle
     - raises post_end
     - raises post_end, opens window if idle
   * - ACK
     - advances snd_una, RTT sample
     - advances snd_una, RTT sample, increase or decrease
     - as sender
   * - NACK
     - rewind
     - rewind, decrease
     - as sender
   * - CNP
     - Unsupported
     - decrease
     - decrease

Feedback latency
----------------

An event changes FB (the interval included) within 16 cycles of its
transfer on s_axis_fb or s_axis_req, queueing included, for any traffic on
the ports. Ingress holds tready low rather than take an event that it could
not issue in time, so an event that is refused has no latency yet. The budget
is split between the two units. Ingress issues an event at most 6 cycles after its
transfer (2 cycles without queueing), and the feedback pipeline writes FB
exactly 10 cycles after the issue, whatever the event and the load. The
write enters the FB write buffer, where every later read finds it. The
wake, command response and drop report follow one cycle after the write.

.. list-table:: Feedback pipeline stages
   :header-rows: 1
   :widths: 15 85

   * - Cycle after issue
     - Work
   * - 0
     - Issue, FB and TX read of the bank
   * - 1
     - Write-buffer search
   * - 2
     - Read data, replaced by the result of the newest older event of the
       flow still in the pipeline
   * - 3
     - Checks, offset fields and srtt
   * - 4
     - Rate, window and last_dec, and the deviation of the RTT sample
   * - 5
     - rttvar, and the reciprocal's normalisation
   * - 6
     - rto (an RTO's backoff included), and the reciprocal's table read (the
       Newton step's base and slope at the seed)
   * - 7
     - Newton product (slope times the mantissa bits below the seed index)
   * - 8
     - Newton sum and rounding
   * - 9
     - Interval shift and saturation
   * - 10
     - FB write into the write buffer, and the timer request into its queue
   * - 11
     - Wake, command response, drop report, latency report and RTO report

An event of a flow may issue in the cycle after the previous event of that
flow, or at any later cycle. It sees every field that all older events of the
flow have written, with one exception. The interval is taken afresh from the
rate of every write, so a flow whose rate is 0 (never set up) keeps the
interval that it was read with.

For every ACK, NACK, GRANT, CNP and POST, the pipeline measures now - t_in at
its write stage, which is the latency from the transfer to the FB write or to
the drop. The value saturates at 255. A flow command or RTO check is not
measured.

A transmit pass whose read comes after the write uses the new values, so a
decision with ts at least 16 + TxPipeDepth cycles after the transfer of a mark
reflects it.

Each bank has 16 FB write reservations (fb_wbuf_depth). An event takes a
reservation of its bank at issue. If its flow already holds one, by an
older event in flight or a buffered write, it gives the new one back a
cycle later. A flow keeps its reservation until it has no event in flight
and no buffered write, so one flow hit on every cycle holds one
reservation. Sixteen reservations cover the 11 cycles from an issue to the
earliest RAM write of its result, so events of distinct flows of one bank
can issue on consecutive cycles.

The FB writes wait in one write buffer of 21 entries that the 16 banks
share. An entry holds a flow ID, its bank, the FB word and the cycles until
the youngest event of the flow in flight writes. Only writes that have left
the write stage and have not yet reached the RAM take an entry. A write of
a flow that has an entry replaces the buffered word, so a flow has at most
one entry. The TX writes wait in a second shared buffer of 14 entries,
which holds a flow ID, its bank and the TX word, and replaces in the same
way. Both buffers are in flops, because in one cycle they are searched by
the feedback read and the transmit read, take a write and drain up to
three entries, which no single-port macro allows.

Every read searches both buffers for its flow a cycle after the RAM read.
Each cycle a buffer offers one buffered write of each of three banks,
chosen before the reads of the cycle are known: banks with two or more
buffered writes first, and the others in an order that rotates past the
last bank written. An offered write reaches the RAM unless its bank is
read in that cycle. At most two banks are read in a cycle, so a buffer
writes at least one entry whenever it holds a write of a bank that is not
read. The FB and TX words of a bank are in separate RAMs, so both buffers
can write one bank in the same cycle. A buffered FB write can
reach the RAM while an event of its flow is in flight. The flow then keeps
its reservation, and that event's write takes a new entry. An event that
writes nothing (a drop, a READ or an RTO check that does not act) gives
its flow's reservation back at its write stage when no younger event of
the flow is in flight and the flow has no buffered write.

While four or more FB writes of a bank wait, the transmit pipeline does not
pop a flow of that bank, so the cycles that feedback reads leave free go to
the buffer. A pop also needs one of the six TX write places of its bank
(wbuf_depth) for every pass of that bank in flight.

Ingress holds the events of both stream ports, the flow commands and the RTO
checks in one queue of six entries, of which the oldest four may issue. Each
cycle it issues the oldest event whose flow has no older event queued and
whose bank the context store can take, so events of one flow issue in
arrival order and can issue on consecutive cycles. The tready of s_axis_fb
is low in a cycle in which a beat taken there would have more than three
events ahead of it in ingress, and that of s_axis_req when a beat would have
more than two, because a request taken in the same cycle as a feedback beat
goes behind it.

Flow commands and RTO checks take every issue slot that the stream ports
leave free. While the ports have events waiting, a waiting command or check
takes one slot after every 7 slots that the ports take, so the ports keep
at least 7 of every 8 slots. A command or check joins the queue only while
at most three events are queued and at most four are held in all, and it
issues within 6 cycles of joining.

Admission
~~~~~~~~~

An event of a flow with no buffered FB write takes two cycles of
its bank, one for the read and one for the RAM write. A bank therefore keeps
up with at most one such event every two cycles, and more than that must be
refused at the ports. The first two rules below keep every event that
ingress has taken within its 6 cycles, the third keeps a share of each
bank for the transmit pops, and the fourth keeps room in the pacer for
every restart:

- Room. Both ports take a beat, and a command or RTO check joins, only if
  every bank had at least 7 free FB write reservations in the cycle
  before. The 7 cover the three events that a beat may have ahead of it, one
  issue not yet counted in the reservations, and the three events (two beats and
  a command or check) that can join in one cycle.
- Bank hold. Every event holds its bank from the cycle after its transfer,
  or after it joins, until the cycle in which it issues or leaves ingress.
  The transmit pipeline does not pop a flow of a held bank, so the read that
  a pop makes a cycle later never meets an event of the ports in ingress. A
  command or check can meet one such read, in the cycle after it joins.
- Transmit share. A bank is kept from the transmit pops while it is held
  or four of its FB writes are buffered. When the cycles in which a bank was
  kept in a row add up to 32, where a cycle in which the arbiter had due
  flows listed and decision room but popped none counts four, both ports
  and the internal sources space their events for the next 64 cycles. While
  spacing, at most one event joins in a cycle, and only after two cycles in
  which none joined. Such a cycle is given, in the cycle before, to one
  source with an event waiting there (tvalid high, or a command or check
  offered). A command or check gets it when neither port has a beat waiting,
  or when the ports have taken 7 slots ahead of it as in the share above.
  Otherwise the two ports get it in turn, and only the port given the cycle
  has tready high in it. An event taken with nothing ahead of it holds its
  bank for two cycles, so every bank is then free for the pops in one cycle
  of three, with a cycle between for the write buffers. Held by events, a
  bank is therefore kept from waiting pops for 8 cycles before the spacing
  starts, and the events already taken then issue within their 6 cycles.
- Restart room. Both ports take a beat, and a command or RTO check joins,
  only if in the cycle before fewer than 24 restarts of listed flows waited
  in the pacer (in its time RAM queues or the unlink queue, see Pacer
  levels). An event's wake reaches the pacer at most 17 cycles after its
  transfer or join, its restart is counted 2 cycles later, and ingress
  sees the count 2 cycles after that. The pacer takes at most one wake per
  cycle, which gives at most 22 more restarts once the count reaches 24,
  and the unlink queue (see Pacer levels) has room for all of them.

The argument for the room rule is a count. Let R be the reservations held
in a bank and H the events held in ingress (queued or in the skid
buffers). An issue moves one event from H to R, a returned reservation
lowers R, and R grows by at most one a cycle. New events join only while H
is at most four and R was at most 9 a cycle earlier, and at most three join
in one cycle, so R + H never exceeds 16. Every event in ingress therefore
finds a reservation when it issues, and no event waits for write-buffer
room. Events of distinct flows of one bank are taken at about one every two
cycles during a long run, and the ports are closed for the rest.

The write buffers are sized by a second count. Let B(b) be the FB writes of
bank b in the buffer at the start of a cycle, and S their sum over the
banks.

- B(b) is at most R of bank b, because every buffered write holds the
  reservation of its flow.
- An event issues to bank b only while its R is at most 15.
- The transmit pipeline reads bank c a cycle after it pops a flow of c, and
  it pops only while B(c) is at most 3, so B(c) is at most 4 in the cycle
  of the read.
- In a cycle at most two banks are read, the bank of the feedback issue and
  the bank of the transmit read, which are never the same. At most one
  write enters the buffer, and at least one leaves whenever a buffered
  write belongs to a bank that is not read.

S grows only in a cycle in which every buffered write belongs to a bank
read in that cycle, where S is at most 15 + 4 = 19. S therefore never
exceeds 20, and a write that enters finds one of the 21 entries free. The
same count for TX, with at most six TX writes of a bank buffered, gives S
at most 13 and 14 entries.

No write waits for an entry, so every event writes FB exactly 10 cycles
after its issue. A buffered write leaves in a cycle in which its bank is
not read, unless three other banks come first in the drain order. Events
of distinct flows of one bank at one every two cycles leave every other
cycle of that bank free, and a bank with two buffered writes goes ahead of
the banks without a backlog. The bank then holds five events in flight
and, unless other banks keep a backlog of their own, one or two buffered
writes, 7 reservations at most.

With the room and bank hold rules, a port event is never kept from issuing
by its bank. The queue then issues in every cycle in which it holds an
event, and it takes one event a cycle from the skid buffers. A beat taken
with at most three events ahead of it issues within 2 + 3 cycles of its
transfer, plus one cycle if a command or check joins ahead of it. A beat
waits for at most 5 slots, and a command or check takes at most one slot
in 8 while the ports have events waiting, so at most one joins ahead of it,
which gives the 6 cycles. A command or check has at most three events ahead
of it and can meet one transmit read, which also gives 6 cycles from
joining. Spacing and the restart room only delay events at the ports, so they
cost no event its bound.

Receive and probe places
~~~~~~~~~~~~~~~~~~~~~~~~

RTS and RX_PROG beats go on to the grant scheduler and PROBE_ACK beats to the
path selector, each through a queue in ingress. Neither unit takes them at a
fixed rate, because the grant scheduler issues its own promotions and
releases ahead of receive events, and the path selector takes a PROBE_ACK
only in a cycle without a sample. Ingress therefore takes such a beat only
when its queue has a place for it. The beat then leaves the skid buffer in
its arrival turn, and no event taken after it waits for either unit. The
places are counted as follows:

- A receive place is held by an RTS or RX_PROG beat from the cycle after its
  transfer until the grant scheduler takes it or ingress drops it, and by a
  receive command (RX_SETUP, RX_TEARDOWN) from the cycle after it is accepted
  until the grant scheduler takes it. There are 17 receive places.
- A probe place is held by a PROBE_ACK beat from the cycle after its transfer
  until the path selector takes it or ingress drops it. There are 4 probe
  places.

The tready of s_axis_fb is low in a cycle that starts with all 17 receive
places or all 4 probe places held, and in the cycle after one in which a
receive command waited for a place. A receive command takes a place only in
a cycle in which no RTS or RX_PROG beat enters the queue, and only if a
place is left after one for a beat that s_axis_fb may take in that cycle.
Because the port stays closed while the command waits, a run of receive
beats cannot keep it out. The tready of s_axis_req does not depend on the
places.

Together with the admission rules, these are the only reasons for a low
tready after init. At the ports this means:

- Every ACK, NACK, GRANT, CNP and POST meets the 6-cycle issue bound and the
  16-cycle latency above, whatever the receive side and the path selector do
  (FB_LAT_MAX never exceeds 16).
- An RTS, RX_PROG or PROBE_ACK beat has no latency bound of its own. The
  port stays closed only while the grant scheduler or the path selector
  holds back its events, so it is not held without end.
- Where the admission rules let it, s_axis_fb takes 17 receive beats or 4
  PROBE_ACKs in a row even when the unit behind takes none of them. When that unit takes its events as they
  come, the port takes these beats at one per cycle.

Transmit decisions
==================

The pacer lists every flow that may send at the time it becomes eligible.
When a listed flow is due, the arbiter picks it (DRR over classes) and runs
one transmit pass for it. A flow is never in two passes at once. Each pass
reads FB and TX once, at the pass time t, and makes at most one decision.

The pass
--------

1. If FB is invalid, the pass ends and the flow is dropped from the pacer. If
   the flow was listed in a class other than FB.cls (it was set up again in
   another class), the pass goes on in class FB.cls: its decision carries
   FB.cls and the flow is listed again in FB.cls. The popped class is the
   one charged for the pick.
2. If TX.gen differs from FB.gen, or TX.busy is 0, TX is initialised: gen =
   FB.gen, snd_nxt = snd_max = demand_sent = FB.snd_una, elig = t, elig_frac
   = 0, last_len = 0, path = FB.path, rewind_cnt = FB.rewind_cnt, rts_cnt =
   FB.rts_cnt, last_send = t, idle_since = t and busy = 0.
3. If FB.rewind_cnt differs from TX.rewind_cnt, the rewind is applied once:
   snd_nxt = seq_max(FB.rewind_off, FB.snd_una) and TX.rewind_cnt =
   FB.rewind_cnt. Then snd_nxt = seq_max(snd_nxt, FB.snd_una). If FB.rts_cnt
   differs from TX.rts_cnt, an RTO check has asked for the RTS again:
   demand_sent = snd_nxt (the raised value) and TX.rts_cnt = FB.rts_cnt.
4. Eligibility. Let E = elig, F = elig_frac, S = last_len x FB.interval
   (clamped), T = F + S, N = ceil(T / 2^24) and D = elapsed(t, E). The flow is
   eligible when D >= N. If not (the interval grew since the last packet), the
   pass ends with no decision and no TX write, and the flow is listed at
   E + N.
5. Backlog and length. backlog = post_end - snd_nxt when post_end is beyond
   snd_nxt, else 0, and len = min(MTU, backlog). If len = 0, the flow sleeps.
   In pull and hybrid mode, when snd_nxt + len is beyond grant_end and
   grant_end is beyond snd_nxt, the packet is cut at grant_end: len =
   grant_end - snd_nxt.
6. Credit. The flow is credited when snd_nxt + len is not beyond the limit of
   its effective mode: grant_end in pull mode, snd_una + max(window, MTU) in
   sender mode, both in hybrid mode. A window below one MTU (a class BDP or
   WINDOW_MAX below the MTU, or a later MTU write) therefore still lets the
   flow send one packet once nothing is in flight.
7. Not credited. In pull or hybrid mode, when post_end is beyond
   demand_sent, the pass emits an RTS decision and sets demand_sent =
   post_end. The flow then sleeps. An accepted GRANT, POST, ACK or NACK, or a
   MODIFY, wakes it.
8. Credited. The pass chooses the path by the effective policy, as given
   under path choice. If the choice finds no path up, the pass ends with no
   decision, and the flow is listed at t + UNREACH_RETRY.
   Otherwise the pass emits a data decision and updates TX as below.
9. After a data decision, if another packet is possible (the new backlog is
   non-zero and the packet that step 5 would give is credited), the flow is
   listed at its next eligible time. Otherwise it sleeps, and a wake lists it
   no earlier than that time, except the wake of a SETUP, a MODIFY or an
   event that raised R, which lists it at once.

A pass that emits a data or RTS decision writes TX with busy = 1. An RTS
decision keeps TX.path and the eligible time. A pass without a decision
that read TX.gen different from FB.gen, an invalid FB included, writes TX
initialised as in step 2 and raised as in step 3, with busy = 0. Any other
pass without a decision writes nothing. Either way the next pass redoes the
initialisation, rewind, raise and RTS resend of steps 2 and 3, which gives
the same result.

Data decision
-------------

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Field
     - Value
   * - kind
     - 0 (data)
   * - seq, len
     - snd_nxt, len
   * - demand
     - post_end
   * - unsched
     - 1 when snd_nxt + len is not beyond unsched_end, else 0
   * - ts
     - t
   * - flow, gen, cls, dest
     - from FB
   * - path
     - the chosen path

TX then becomes: snd_nxt = snd_nxt + len, snd_max = seq_max(snd_max, snd_nxt
+ len), demand_sent = post_end, last_len = len, last_send = t, path = the
decision's path, and idle_since = t when nothing was in flight before the
decision (snd_max not beyond FB.snd_una). The new eligible time is set as
follows, with lag = D - N:

- when last_len was 0 (first packet since TX was initialised) or lag >
  MAX_LAG of the class, elig = t and elig_frac = 0 (restart).
- otherwise {elig, elig_frac} = {E, F} + S, that is elig = E + floor(T /
  2^24) modulo 2^32 and elig_frac = T mod 2^24.

The next eligible time of the flow is then elig + ceil((elig_frac + len x
interval) / 2^24), with the interval read by the next pass. Because the
multiplication happens at the next pass, and a restart lists a flow waiting
further ahead again due now (see Timing bounds), a rate change reaches the
very next packet. Because the chain runs from
eligible times and not from send times, a pass made late (crowded slot,
backpressure) does not lower the rate, and the maximum lag bounds the burst
that catches up.

RTS decision
------------

kind 1, seq = snd_nxt, len = 0, demand = post_end, unsched = 0, ts = t,
flow, gen, cls and dest from FB, and path = TX.path (after the
initialisation of step 2). An RTS makes no path choice and changes
demand_sent only. RTS
decisions of one generation carry strictly increasing demand, except the
RTS that follows an RTS resend (see timer unit and RTO), which may repeat
the last demand.

Invariants
----------

The model checks these on every decision:

- no data decision leaves before its eligible time: ts >= E + N as computed
  at that pass.
- credit: in pull and hybrid mode seq + len is not beyond the highest
  grant_end the flow had (grants and unscheduled windows) before the pass.
  In sender and hybrid mode seq + len is not beyond snd_una + max(window,
  MTU).
- data decisions of one generation carry contiguous seq ranges, except where
  feedback moved snd_nxt. After a NACK or an RTO with data in flight, seq
  restarts at seq_max(rewind_off, snd_una), and seq is never behind the
  snd_una the pass read.
- len = min(MTU, backlog) at the pass, except a packet cut at the grant_end
  that the pass read (step 5).
- no decision of a generation has a ts more than TxPipeDepth cycles after
  the first read of CMD_STATUS that shows the TEARDOWN of that generation
  complete.

The model cannot predict the cycle of each pass. It predicts the contents of
each decision from the flow state, and the timing within the bounds below.

Class scheduling
----------------

The arbiter serves the classes by deficit round robin. Classes take turns in
index order. At its turn a class's deficit grows by its QUANTUM, and the class
is served while it has a due flow and a positive deficit. Each pick is
charged one MTU at once. A pass that makes a data decision gets MTU - len
back 12 cycles later. A pass without one (an RTS decision, or no decision)
gets nothing back and costs its class a whole MTU, so passes without
decisions end a turn as full packets would. A class with no due flow at its
turn, or whose due flows run out during its turn, loses a positive deficit.
A class keeps its turn and its deficit while it has a due flow listed, even
in a cycle in which none of its flows can be popped (a head in a bank that
is not ok, or a ready-list stripe waiting on its link read). After 8 such
cycles in which another class could pop, the turn passes in the next cycle
and the class loses a positive deficit, even if one of its heads has become
poppable in that cycle.
Moving the turn costs no cycle: every class with a due flow that the turn
passes over gets its QUANTUM in that cycle.

Each pass uses the MTU in force at its pop, for its length, its window and its
charge. Writes under traffic gives the cycles in which QUANTUM and MTU writes
take effect.

A pass ends TxPipeDepth = 14 cycles after its pop, so up to TxPipeDepth + 1
= 15 passes are in flight at once. The byte bound below, which tests check,
follows from it, and the wait of one due flow is given under Service bound.
Between two consecutive data decisions of a class c that
has a due, credited flow throughout and QUANTUM[c] of at least MTU, every
other class k sends at most (z + 1) x QUANTUM[k] + MTU x (TxPipeDepth + 1)
bytes, where z is the number of passes of class c between the two that make
no data decision, because each of them can use up a turn of c. A
class whose QUANTUM is below MTU (left so by a later MTU write, for example)
needs up to ceil(MTU / QUANTUM[c]) turns for one decision, and the other
classes take their turns in between, so no such bound is given for it.

Output queue
------------

Decisions wait in a 32-entry queue for m_axis_tx. The arbiter starts a pass
only when the queue can hold the decisions of every pass in flight, so no
decision is ever dropped. The queue is deeper than the plan's 16 entries
because path choice made the pass 14 cycles long, and 16 entries could not
cover the passes in flight while m_axis_tx stalls on 5% of cycles. tvalid is
high while the queue holds a decision.

A probe decision enters the queue in a cycle in which no pass pushes a
decision, if the queue then still has room for every pass in flight and one
more. While a probe waits and the passes in flight, with the one started in
that cycle, leave no such cycle, the arbiter starts no pass in the next
cycle, and the probe enters TxPipeDepth cycles later. With m_axis_tx ready,
a probe thus enters at most TxPipeDepth + 1 cycles after its offer and holds
back at most one pass, and passes are held back at most once in TxPipeDepth
+ 1 cycles. The queue cannot overflow, because a pass starts only while the
queue has room for every pass in flight and a probe enters only while it
leaves room for one more.

Timing bounds
-------------

- A flow listed at time T is never passed before T.
- A flow that is valid, backlogged, credited and past its eligible time makes
  its decision within 64 cycles of the transfer of the event that made it so,
  when its class is the only one with due flows and m_axis_tx is ready. A
  flow idle for more than 2^(stamp_w - 1) cycles may wait up to one level-0
  span (1,020 cycles) and its last spacing (last_len x interval, at most
  2^(stamp_w - 2) cycles) longer, because the pacer and the pass can misread
  a stored time that lies ahead.
- The pacer sends to level 0 the times up to 960 cycles after now that also
  lie below the room of their class (1,020 slots less the lag of its
  level-0 cursor behind now), and a class's level-0 wheel holds them up to
  1,019 cycles ahead of the class's position (see Pacer levels). Other
  times go to level 1 or the overflow list, so while the cursor lags by
  more than 60 slots some times under 960 cycles ahead pass through
  level 1. A restart (see Pacer levels) lists a flow whose entry lies more
  than 32 cycles ahead again, due at once, in whichever level the entry
  waits or on its way from level 1 to level 0 in a cascade, so its next
  pass comes within the service bound from 16 cycles
  after the CMD_OP write or the event's transfer. An entry at most 32 cycles
  ahead when the unlink engine checks it (about 12 cycles after the
  transfer while the queues are empty) stays. Level 0 releases it at most 3
  cycles after its time, so at most 31 cycles after T0, which lies at least
  16 cycles after the transfer, and L = 64 covers that with the pass (see
  Service bound). Where level 0 of the class has no room (see Pacer
  levels), the next pass comes within 2^21 cycles. A cascaded flow that
  level 0 had no room for at its old time, and that still waits in the
  put-back buffer when its restart arrives, is listed due now by the next
  walk of its slot, within two level-1 slots (1,024 cycles).
- A pass whose next time lies at most 16 cycles ahead in the cycle after
  its done lists its flow through the near store of its class while that
  store is free and the class's ready lists are short (see Pacer levels).
  The flow can then be popped from that time, and no earlier than 18 cycles
  (TxPipeDepth + 4) after the pop of the pass. The passes of one flow are
  at least 18 cycles apart, so a flow alone keeps its rate while its
  spacing (len x interval) is 18 cycles or more, and is passed once per 18
  cycles at a shorter spacing.
- A flow listed in level 0 for a time at least 4 cycles after its insert is
  placed in the slot of that time while the insert queue of its bank is
  empty. A nearer time, or one already due, is then placed at most 7 cycles
  after the insert (see Pacer levels). The first flow of a slot can be
  popped from 3 cycles after the slot's time when it is alone in its list
  and from 4 cycles otherwise, or one cycle later when an insert's write to
  that slot is still waiting then. Each later flow of the list needs the
  link read of the one before it, which takes 3 cycles (see Pacer levels).
- The pacer holds pops while its time RAM queues together hold 21 ops or
  more (see Pacer levels), which bounds every queue for any sequence of
  wakes.
- A pass made late by a crowded slot changes no rate. Over 1,000 packets a
  flow's rate stays within 0.5% of its programmed rate while up to 64 flows
  share a slot.

Service bound
-------------

A flow f of class c is due from T0, the later of its eligible time and 16
cycles after the transfer of the event (or the CMD_OP write) that made it
valid, backlogged and credited. With m_axis_tx ready, its next decision has
a ts no later than T0 + W, where::

    W = L + K + R x (sum over listed classes k other than c of (X[k] + 8)) + P + H

    L    = 64, plus 16 when f was listed in level 1 or the overflow list
    K    = 4 x n[c] - 1
    X[k] = ceil((QUANTUM[k] + 12 x (MTU - m[k])) / m[k])
    R    = ceil(K / max(1, floor(QUANTUM[c] / MTU))) x ceil(MTU / QUANTUM[c])

The terms are as follows:

- n[k] is the number of flows listed in class k. The number of valid flows
  of class k that are not asleep bounds it.
- m[k] is the smallest len of a data decision of class k since reset, or MTU
  when there is none.
- L covers the release lateness (3 cycles in level 0, 16 more through level
  1), the wake path and the pass itself.
- K bounds the pops of class c ahead of f. Each of the 4 ready-list stripes
  of a class is first in, first out, and the stripes are taken in turn.
- X[k] bounds the pops of class k in one of its turns, whether they make a
  decision or not. Its deficit starts at most QUANTUM[k] above zero, plus
  the refunds of up to 12 data decisions still in flight when its last turn
  ended, and each pop costs at least m[k] once refunded. With every len
  equal to MTU, X[k] = ceil(QUANTUM[k] / MTU).
- R is the number of turns of class c that K pops need. QUANTUM[c] = 0 gives
  no bound.
- The 8 per turn is the longest a turn holder with listed flows but no
  poppable head keeps the turn while other classes could pop.
- P counts the probe decisions with a ts of T0 or later that leave
  m_axis_tx ahead of f's decision. Each can have held back one pass (see
  Output queue).
- H counts the cycles in which f's context bank is not ok or the pacer
  holds pops. A bank is not ok while ingress holds an event of it, while
  four of its FB writes wait in the write buffer, or while the passes in
  flight and the TX writes not yet in the RAM take all six TX write places
  of the bank. H is not seen at the ports, and the bound assumes it is 0 when no
  bank is held.

With 8 classes of 2,048 flows, QUANTUM = MTU and len = MTU in every class,
the bound is 64 + 16 + 8,191 + 8,191 x 7 x 9 = 524,304 cycles. When a
decision leaves in every cycle of the window, no turn is held and the 8 per
turn drops out, which gives 65,608 cycles.

Path choice
-----------

The path selector holds, per destination and path, an EWMA of the echoed
depth (Q16.4, 20 bits, reset 0), an up bit (reset 1) and a failure count
(reset 0, saturating at 15).

Each data decision chooses its path by the effective policy. Fixed uses
FB.path whatever its state and makes no choice. Flowlet chooses when
elapsed(t, TX.last_send) > FLOWLET_GAP or TX.path is down, and keeps TX.path
otherwise. Spray chooses for every decision. A choice works on U, the up
paths of the destination in ascending order, with n the number of paths in
U, the current path c = TX.path, and r the 16-bit LFSR value::

   n = 0:               no path
   n = 1:               U[0]
   current path c up:   k = (r[7:0] x (n - 1)) >> 8
                        b = element k of U without c
                        choose b if ewma[b] + HYSTERESIS < ewma[c], else c
   current path down:   i = (r[7:0] x n) >> 8
                        j = (i + 1 + ((r[15:8] x (n - 1)) >> 8)) mod n
                        choose U[j] if ewma[U[j]] < ewma[U[i]], else U[i]

The LFSR is a 16-bit Fibonacci register, taps 16, 14, 13 and 11, seed 1,
stepping as value' = {value[14:0], value[15] ^ value[13] ^ value[12] ^
value[10]}. It steps once per choice, in decision order, the n = 0 and n = 1
cases included, and not for a fixed flow or a flowlet that keeps its path.
The first choice after reset uses the seed, and each choice steps the
register after using it. A
choice sees the path-table updates given under Update timing. While every
EWMA of a destination is equal, a choice keeps c, so spray and flowlet flows
stay on TX.path, which is FB.path when TX was initialised. A MODIFY of the
path moves fixed flows at once, and the others only through a choice.

With no path, the pass makes no decision, the flow is listed again
UNREACH_RETRY cycles after the pass time, the unreachable counter counts it
and IRQ_STATUS bit 2 is set.

The table is updated as follows.

- Sample. Every accepted ACK or NACK updates the entry of FB.dest and the
  event's path: d = 16 x qdepth - ewma, ewma = ewma + sign(d) x (abs(d) >>
  EWMA_SHIFT). A down path still takes samples. An ACK also clears the
  failure count of that entry, but does not bring a down path up. A dropped
  event gives no sample. An EWMA changes only by samples, so a path that
  carries no traffic keeps its last value until it is sampled again.
- Failure. A valid RTO check with data in flight adds one to the count of
  (FB.dest, TX.path), with TX as the check read it (see timer unit and
  RTO). The path goes down when the new count reaches FAIL_THRESHOLD.
- Probe. Failed paths are probed in destination then path order, one probe
  decision per PROBE_INTERVAL cycles (kind 2, dest, path, ts, other fields
  0). The order is exact while the set of failed paths does not change, and
  a path that fails behind the current position of the walk waits for the
  next round. An interval below about 8 cycles is not met where the walk
  changes destination. The walk offers each probe PROBE_INTERVAL cycles
  after it offered the one before, and a probe's ts is the cycle in which it
  enters the output queue, so its wait there (Output queue) moves the ts.
  The ts of two consecutive probes are therefore at least PROBE_INTERVAL - w
  cycles apart, where w is the earlier probe's wait, which is at most
  TxPipeDepth + 1 = 15 cycles while m_axis_tx is ready. Probes are counted in the probe counter and not in
  the class counters.
- PROBE_ACK. A PROBE_ACK for (dest, path) brings the path up and clears its
  count.

Update timing
~~~~~~~~~~~~~

The table takes one update per cycle, and none is lost. A data decision with
pass time t sees every update taken at or before cycle t + 5 and none taken
later. The updates are taken as follows:

- A sample is taken 5 cycles after its event issues from ingress, so 7 to 11
  cycles after the event's transfer while ingress keeps its issue bound
  (Feedback latency). The feedback pipeline issues at most one event per
  cycle, so samples never wait.
- A failure is taken 11 cycles after its RTO check issues, which is 12 to 17
  cycles after the check's event time while ingress keeps its issue bound,
  or later when samples hold the slot.
  Failures that wait are taken in order, ahead of PROBE_ACKs, in the first
  cycles without a sample.
- A PROBE_ACK is taken in the first cycle, 3 or more cycles after its
  transfer, in which no sample is taken and no failure waits. While ACK and
  NACK events issue back to back, it waits for a gap among them.

A data decision with pass time t therefore sees no sample of an event
transferred at or after t - 1, and the sample of every event transferred at
or before t - 6. For an event transferred in between, either can happen. It
sees no PROBE_ACK transferred after t + 2 and no failure whose check has an
event time after t - 7.

When no other path is failed, the first probe of a path that goes down is
offered 8 cycles after the table write that takes it down, and that write
comes 4 cycles after the failure is taken.


Receive side
============

The grant scheduler keeps a receive entry per flow ID: valid, gen, cls,
demand_end, received_end and its list state. A sender also has granted_end
while it holds an active slot. Outside a slot every granted byte has been
received or written off, so granted_end equals received_end there and is
not stored. RTS and RX_PROG carry no class, and the class of an entry is the
one given at RX_SETUP. The generation is taken from the first RTS or RX_PROG
after RX_SETUP, and every later one must carry it.

Receive events
--------------

An RTS or RX_PROG for an invalid entry, or with another generation, is
dropped and counted as a receive-side drop.

- RTS(offset): demand_end = seq_max(demand_end, offset).
- RX_PROG(offset): received_end = seq_max(received_end, offset), and in a
  slot granted_end = seq_max(granted_end, received_end), so unscheduled bytes
  count as granted.
- remaining = demand_end - granted_end when demand_end is beyond granted_end,
  else 0. outstanding = granted_end - received_end.

A credited pull flow sends no RTS, and its data packets carry its demand.
The receiving datapath hands the demand of every data packet to its engine
as an RTS event (offset = demand) when it is beyond the demand it last
handed over.

The receive entries sit in 4 banks. The bank of a flow is the XOR of the
eight 2-bit fields of its ID. Events of distinct flows that all fall in one
bank are taken at about one per two cycles, while back-to-back events of one
flow, and events spread over the banks, are taken at one per cycle.
The grant scheduler runs its promotions and releases ahead of receive
events, and a burst of RTS over all classes sets off one promotion
per class. Ingress holds up to 17 receive beats and commands for it
(Receive and probe places), so such a burst is taken at one per cycle while
those operations run. Under a longer load s_axis_fb closes once the places
are held, and s_axis_req stays open.

Slots and buckets
-----------------

Each class has 8 active slots. A sender holds a slot from its promotion until
its granted bytes are received or written off. A sender with remaining
demand and no slot waits in an SRPT bucket, floor(log2(remaining)) when it
is listed (bucket 0 to 31, lower is better, first in first out within a
bucket). It keeps that bucket until it is promoted, and a later RTS or
RX_PROG does not move it. RX_TEARDOWN takes a waiting sender out of its
bucket, so after an RX_SETUP in any class its next RTS lists it in that
class at once. For this the scheduler takes an RX_TEARDOWN only once the
operations ahead of it have left its pipeline, and takes no receive event
in the 7 cycles after it. A freed slot promotes the head of the best
bucket, and a sender with no remaining demand by then is skipped.

A class is full when every slot is active or reserved by a promotion in
flight. Every RTS from a waiting sender runs the demotion check. When the
class is full and the bucket of the sender's remaining after the RTS is
strictly better than the worst bucket among the active senders with
remaining demand, the worst of them (highest slot index on a tie) is
demoted. A slot with no remaining demand is never demoted. A demoted sender
gets no new grants, but a grant chosen up to 2 cycles before the demotion
still commits. It keeps its slot until its outstanding bytes are received
or written off, and only then does the slot go to the best waiting sender.

A slot is freed when remaining and outstanding are both 0, on RX_TEARDOWN,
or on a grant timeout: no grant and no RX_PROG advance for GRANT_TIMEOUT
cycles while outstanding is non-zero. Except on RX_TEARDOWN, the slot is
freed only once the last grant of its sender has left on m_axis_grant and the
spacing after it (Grants) allows a choice, so a sender that loses its slot
and is promoted again keeps its spacing. An entry set up again after
RX_TEARDOWN starts with none. The grant-slot timers of the timer unit find a
timeout, and the scheduler takes it, within 69 cycles after it expires. A
timeout writes off the grant (granted_end = received_end) and counts the
bytes written off. The sender then waits, unlisted, for a repeated RTS,
which lists it again. After a demoted sender drains, or after a free on
completion, the sender is listed again if demand remains. The sender's RTO
timer resends its RTS (Timer unit and RTO).

Grants
------

An active, not demoted sender is eligible for a grant when remaining > 0,
outstanding < GRANT_LIMIT and the spacing after its last grant allows. The
spacing after a grant of len bytes is S = ceil(len x GRANT_INTERVAL / 2^24)
cycles, clamped to 2^(stamp_w - 2), and counts from the cycle in which the
grant transfers on m_axis_grant. It allows the next choice from the later of
2 cycles after that transfer and 4 cycles before S ends, the first choice
whose grant cannot be offered before S ends. So a sender has at most one
grant inside the engine, and two grants of one sender transfer at least S
cycles apart however long m_axis_grant_tready is held low. Once the spacing
allows a choice the sender stays eligible on this count, so the aliasing of
stored times never blocks it.

At most one grant is chosen per cycle, by DRR across classes (with their
QUANTUM) and, within a class, the sender with the smallest remaining (lowest
slot index on a tie). The grant has len = min(MTU, remaining). Only the
chosen grant is tested against the downlink token bucket, which must hold
min(len, DOWNLINK_BURST) bytes. Otherwise the choice is dropped and made
again in a later cycle, and no smaller grant is offered. The bucket is a
signed Q32.24 byte count, empty after reset, that gains DOWNLINK_RATE every
cycle up to DOWNLINK_BURST and loses len per grant. The carry from its
fraction reaches the whole bytes one cycle late.

A grant larger than DOWNLINK_BURST (an MTU write can leave the depth below
the MTU) therefore needs a full bucket, and it takes the bucket below zero
by its excess. The bucket must then refill before any later grant. At
m_axis_grant, with m_axis_grant_tready held high, this gives the rule that
the tests check: any grants i to j, leaving in cycles c_i to c_j, total at
most max(DOWNLINK_BURST, len_j) + DOWNLINK_RATE x (c_j - c_i) bytes. With
DOWNLINK_BURST at or above the MTU the bound is DOWNLINK_BURST +
DOWNLINK_RATE x (c_j - c_i), as for a plain bucket.

The gain of a cycle in which the bucket is already full is lost. Grants of
DOWNLINK_BURST bytes or more always wait for a full bucket, which waits up
to 4 cycles for the next choice while senders are eligible throughout. A
stream of such grants of len bytes then leaves at no less than
DOWNLINK_RATE x len / (len + 4 x DOWNLINK_RATE) bytes per cycle. A depth well
above the MTU, such as the reset value of 8,192 with an MTU of 4,096, keeps
the full rate.

A grant carries grant_end = granted_end + len as of its choice, with flow,
gen and cls, and its commit raises granted_end with seq_max. A grant_end is
never beyond demand_end. An RX_PROG that raises granted_end between the
choice and the commit does not cancel the grant, so its grant_end can lie
behind received_end, and the sender then counts it as Duplicate.

The grant scheduler registers every commit at its input before it compares
the grant_end with the slot, a pipeline stage placed there for timing. So
granted_end rises, and the slot's grant timer is refreshed, 4 cycles after
the choice. The stage moves no bound given here. The scheduler's tests of
outstanding bytes and of GRANT_LIMIT read granted_end directly, so the pacer
sees the committed grant before it can choose the sender again.

A grant that reaches demand_end ends wherever the announced demand ended,
which need not be a boundary of the sender's packets, and the grants after a
later RTS go on from there in MTU steps. The sender cuts a packet at
grant_end when a whole one does not fit (step 5 of the pass), so every
granted byte is sent. A demoted sender's slot waits for exactly those bytes,
and it would otherwise be held until a grant timeout.

A grant still inside the engine (not yet offered on m_axis_grant) is
cancelled when its entry is torn down or its slot is freed by completion or
write-off, and the cancellation is counted as a receive-side drop. A beat
offered on the port always leaves. The latency from a choice to the port is
given under Writes under traffic for the tests of register writes, and other
tests must not rely on it.


Requests that meet
==================

This section gives the outcome wherever two requests can meet on one flow or
resource, or states that their order is free.

Events on the two stream ports
   Events from one port apply in transfer order. Between s_axis_fb and
   s_axis_req the order is free, whatever the transfer cycles. An event on one
   port applies after an event of the same flow on the other only when its
   transfer follows a point where the first is known to have applied (a READ
   shows it or a decision reflects it). A GRANT and a POST of one flow end in
   the same FB either way, because both raise with seq_max, but the GRANT may
   count as Duplicate in one order and not in the other. An ACK and a POST of
   one flow can differ in outcome: if the ACK applies first and acknowledges
   everything, the POST finds the flow idle and opens a window, and in the
   other order it does not. The model accepts either order.
Two events of one flow on one port
   They apply in transfer order, and the second can issue in the cycle after
   the first.
Events of distinct flows on one context bank
   Each takes a read and a RAM write of the bank. The ports refuse beats
   while any bank is short of FB write reservations (see Admission), so every
   event taken keeps its 16-cycle bound, and the events apply in transfer
   order as usual.
An event and a transmit pop on one context bank
   The event has the bank. A pop avoids a bank while ingress holds an event
   of it or four of its FB writes wait in the write buffer, and while the
   passes in flight and unwritten TX writes take all six TX write places of
   the bank. A bank kept from the
   pops for 32 cycles in a row, or about 8 while pops wait, makes the ports
   space their events for 64 cycles, so the pops get one cycle in three of
   every bank (see Admission).
A command and an event of one flow
   As given under command order against events.
A READ and a transmit pass of one flow
   As given under READ against transmit passes.
Two commands
   Commands never meet, because software starts one at a time.
An event and a transmit pass of one flow
   The pass uses FB as of its read. An event whose write lands after the read
   reaches the next pass. The event's wake is never lost: if the flow is in a
   pass when the wake arrives, the pass ends by listing the flow again
   instead of sleeping. It is listed at once after the wake of a SETUP, a
   MODIFY or an event that raised R, or when the pass dropped it for an
   invalid FB, and at its next eligible time otherwise.
A wake and the end of a pass in one cycle
   Resolved in one place. The flow is listed exactly once, and never twice.
Wake of a flow already listed
   The wake of an event changes nothing, unless the event raised R. That
   wake and the wake of a SETUP or MODIFY are given under Timing bounds.
SETUP of a flow whose old entry is still listed
   The new generation takes over the old entry, or the new listing in level
   0 that Timing bounds gives.
   If the class changed, the first pass goes on in class FB.cls (step 1 of
   The pass): its decision carries FB.cls and counts there, and the DRR
   charge falls on the popped class.
TEARDOWN with decisions in flight
   Passes that read FB before the TEARDOWN write still make their decisions
   with the old generation, and those decisions leave the queue normally. The
   last of them is bounded as given under invariants. Feedback that arrives
   later is dropped as Invalid, or as Gen once the flow is set up again.
ACK or NACK for data sent before a rewind
   Accepted while not beyond snd_max, which is never rewound.
Several NACKs before a pass
   The pass applies the last rewind_off once. If 16 NACKs in range land
   before the next pass, the count wraps and no rewind is applied.
Two RTS from one flow
   A flow emits a new RTS only when post_end has moved beyond the demand it
   last announced, so each carries more demand. The receive side merges RTS
   demand with seq_max, so a repeated or late RTS changes no demand. It
   lists a sender that waits after a write-off, and it does not move a
   listed sender to another bucket.
A receive command and an RTS or RX_PROG
   As given under command order against events.
A grant and a demotion, RX_PROG or free of its sender
   A grant chosen up to 2 cycles before a demotion commits. An RX_PROG
   between choice and commit does not cancel it. A free or RX_TEARDOWN
   cancels a grant not yet offered on the port and counts it as a
   receive-side drop.
A mode change and a pass
   Each pass reads one FB, so each decision follows exactly one mode. The
   change takes effect at the first pass that reads it.
A GRANT and a TEARDOWN
   A GRANT applied before the TEARDOWN raises grant_end, which the next
   SETUP clears. One applied after is dropped as Invalid or Gen.
Counter increment and read in one cycle
   The read returns the value before or after the increment.
IRQ_STATUS set and clear in one cycle
   The bit stays set.


Registers
=========

All registers are 32 bits. Access types: RO read-only, RW read and write, W1C
write 1 to clear, WO write-only (reads 0). Reset values are hexadecimal where
marked 0x, decimal otherwise.

Global and command registers
----------------------------

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 16 48

   * - Address
     - Name
     - Access
     - Reset
     - Fields and legal range
   * - 0x0000
     - ID
     - RO
     - 0x52434301
     - identifies the block
   * - 0x0004
     - VERSION
     - RO
     - 0x00010000
     - interface version
   * - 0x0008
     - CTRL
     - RO
     - 0
     - reserved, reads 0
   * - 0x000C
     - STATUS
     - RO
     - 0x2
     - [0] init done, [1] command busy (1 during init)
   * - 0x0010
     - TIME_LO
     - RW
     - 0
     - read: now[31:0], and latches now[63:32] for TIME_HI. Write: stages the
       low word
   * - 0x0014
     - TIME_HI
     - RW
     - 0
     - read: the latched high word. Write: now = {written, staged}
   * - 0x0018
     - IRQ_STATUS
     - W1C
     - 0
     - [0] ingress drop, [1] command error, [2] destination unreachable
   * - 0x001C
     - IRQ_ENABLE
     - RW
     - 0
     - [2:0], as IRQ_STATUS
   * - 0x0020
     - MTU
     - RW
     - 4096
     - 64 to 9,216 bytes
   * - 0x0024
     - UNREACH_RETRY
     - RW
     - 4096
     - 1 to 2^(stamp_w-2) cycles
   * - 0x0028
     - FLOWLET_GAP
     - RW
     - 2048
     - 1 to 2^(stamp_w-2) cycles
   * - 0x002C
     - EWMA_SHIFT
     - RW
     - 3
     - [3:0], 1 to 8
   * - 0x0030
     - HYSTERESIS
     - RW
     - 16
     - [19:0], Q16.4 depth units
   * - 0x0034
     - FAIL_THRESHOLD
     - RW
     - 3
     - [3:0], 1 to 15
   * - 0x0038
     - PROBE_INTERVAL
     - RW
     - 4500
     - 1 to 2^(stamp_w-2) cycles
   * - 0x003C
     - DOWNLINK_RATE
     - RW
     - 0xDE000000
     - Q8.24 bytes per cycle, at least 256
   * - 0x0040
     - CMD_FLOW
     - RW
     - 0
     - [15:0] flow ID
   * - 0x0044
     - CMD_ARGS
     - RW
     - 0
     - [1:0] mode, [4:2] class, [6:5] policy, [10:7] path
   * - 0x0048
     - CMD_DEST
     - RW
     - 0
     - [15:0] destination
   * - 0x004C
     - CMD_RATE
     - RW
     - 0
     - Q8.24 rate, checked at SETUP and MODIFY
   * - 0x0050
     - CMD_OP
     - WO
     - 0
     - [2:0] op, starts the command. A write that sets a bit above [2:0]
       starts nothing and returns SLVERR
   * - 0x0054
     - CMD_STATUS
     - RO
     - 0x1
     - [0] busy, [1] error, [15:8] generation
   * - 0x0058
     - DOWNLINK_BURST
     - RW
     - 8192
     - MTU to 2^20 bytes
   * - 0x005C
     - GRANT_INTERVAL
     - RW
     - 0x00012735
     - Q8.24 cycles per byte of the receive link, any value
   * - 0x0060
     - FB_LAT_MAX
     - RW
     - 0
     - [7:0] worst feedback latency in cycles, saturating at 255. A write
       clears it
   * - 0x0080 + 4k
     - CMD_DATA0 to 31
     - RO
     - 0
     - word k of the last READ

STATUS bit 1 and CMD_STATUS bit 0 are the same busy bit, and both read 1
during init. The write to TIME_HI takes effect in the cycle after its
transfer. now equals the written value in cycle B, the first cycle in which
s_axil_bvalid is high for the write, and counts on from there. A write to IRQ_STATUS
clears the bits that are set in its value, ignores its reserved bits and
returns OKAY. irq is high when IRQ_STATUS AND IRQ_ENABLE is non-zero, at
most two cycles after the status bit is set, and low at most two cycles
after the bits are cleared or disabled.

A range bound that names another register (MTU, RATE_MIN, RATE_MAX, RTO_MIN,
RTO_MAX) takes that register's value at the time of the write. An MTU write
is checked against 64 to 9,216 only, so it can leave QUANTUM, DOWNLINK_BURST,
WINDOW_MAX or GRANT_LIMIT below the new MTU, and those keep their values.
Grants go on with DOWNLINK_BURST below the MTU, as given under Grants.

FB_LAT_MAX holds the largest feedback latency of every ACK, NACK, GRANT, CNP
and POST that passes the ingress checks, since reset or since the last write
to it. RTS, RX_PROG, PROBE_ACK, beats dropped at ingress and commands leave it
unchanged. The
latency of an event counts from the cycle of its stream transfer to the cycle
in which the feedback pipeline writes its FB result or drops it. Every write
with all four strobes clears the register to 0 and returns OKAY, whatever
the value, reserved bits included. A latency reported in the cycle of the
clear is lost.

Receive settings under traffic
------------------------------

Cycle B here is the first cycle in which s_axil_bvalid is high for the
write. A write to DOWNLINK_RATE, DOWNLINK_BURST or GRANT_INTERVAL reaches the
grant pacer in cycle B + 1. Every use of the register there takes its whole
value, old or new, and never a mix of the two.

- DOWNLINK_RATE: the bucket gains the old value in cycle B and every earlier
  cycle, and the new value from cycle B + 1 on. The carry of the fraction
  gained in cycle B reaches the whole bytes in cycle B + 1, as in any cycle.
- DOWNLINK_BURST: the new depth caps the bucket from the gain of cycle B + 1
  on, so a token test in cycle B + 2 or later sees at most the new depth. A
  lower depth drops the excess tokens at once. A grant larger than the depth
  needs the old depth in a token test in cycle B + 1 or earlier, and the new
  depth from cycle B + 2 on.
- GRANT_INTERVAL: the spacing S of a grant is computed from the value read in
  the cycle after its choice, 3 cycles before the grant can first be offered
  on m_axis_grant. A grant first offered in cycle B + 3 or earlier is spaced
  with the old value. A grant first offered in cycle B + 4 or later is
  spaced with the new value unless it waited in the output queue behind a
  grant that m_axis_grant_tready held back, in which case either value can
  apply.

Class registers
---------------

Class c (0 to 7) has a block at 0x0100 + 0x40 x c.

.. list-table::
   :header-rows: 1
   :widths: 10 16 8 16 50

   * - Offset
     - Name
     - Access
     - Reset
     - Fields and legal range
   * - 0x00
     - MODE
     - RW
     - 0x0000000D
     - [1:0] default mode (1 pull), [3:2] default policy (3 fixed). A 0
       written to either field is stored as the reset value of that field.
   * - 0x04
     - QUANTUM
     - RW
     - 4096
     - [15:0], MTU (at the time of the write) to 65,535 bytes
   * - 0x08
     - BDP
     - RW
     - 1048576
     - 0 to 2^30 bytes
   * - 0x0C
     - MAX_LAG
     - RW
     - 65536
     - 0 to 2^(stamp_w-2) cycles
   * - 0x10
     - TARGET_DELAY
     - RW
     - 6750
     - 1 to 2^24 - 1 cycles
   * - 0x14
     - MD_SHIFT
     - RW
     - 2
     - [3:0], 1 to 8
   * - 0x18
     - AI_RATE
     - RW
     - 0x00010000
     - Q8.24 bytes per cycle per ACK, any value
   * - 0x1C
     - AI_WINDOW
     - RW
     - 64
     - bytes per ACK, 0 to 65,535
   * - 0x20
     - RATE_MIN
     - RW
     - 0x00010000
     - Q8.24, 256 to RATE_MAX
   * - 0x24
     - RATE_MAX
     - RW
     - 0xDE000000
     - Q8.24, RATE_MIN to 2^32 - 1
   * - 0x28
     - WINDOW_MAX
     - RW
     - 2097152
     - MTU to 2^30 bytes
   * - 0x2C
     - RTO_MIN
     - RW
     - 45000
     - 1 to RTO_MAX cycles
   * - 0x30
     - RTO_MAX
     - RW
     - 4500000
     - RTO_MIN to 2^(stamp_w-2) cycles, reset clamped to 2^(stamp_w-2)
   * - 0x34
     - GRANT_LIMIT
     - RW
     - 1048576
     - MTU to 2^30 bytes
   * - 0x38
     - GRANT_TIMEOUT
     - RW
     - 90000
     - 1 to 2^(stamp_w-2) cycles

Writes under traffic
--------------------

A register write is applied in the cycle before its response is offered, so
the settings hold the new value from the cycle in which bvalid rises (cycle
B below). All fields of one register change in that cycle. Every class
register, MTU and HYSTERESIS is a single word, so none of them is ever seen
half written, and a refused write changes nothing. The pipelines take the
settings as given below. A cycle is named by the value of now in it, and "the
value of cycle X" is the new value when X >= B and the old value otherwise.

In a transmit pass, t is the pass time, which is three cycles after the pop.

.. list-table:: Settings in a transmit pass
   :header-rows: 1
   :widths: 28 46 26

   * - Register
     - Use
     - Value
   * - MTU
     - length, credit checks, charge and refund of the pass
     - of cycle t - 4
   * - MODE (both fields), MAX_LAG, RTO_MIN, RTO_MAX
     - effective mode and policy, restart lag, RTO timer arm
     - of cycle t + 1
   * - HYSTERESIS
     - path choice of a data decision
     - of cycle t + 8
   * - QUANTUM
     - refill of a class whose turn starts, or is passed over, in cycle c
     - of cycle c - 1

A pass reads each of these registers once and reads no other class register,
so it never combines an old and a new value of one register.

In a feedback event, i is the issue cycle of the stage table under Feedback
latency. The context store copies the class registers and MTU into flops, so
a read in stage k takes the value of cycle i + k - 1.

.. list-table:: Settings in a feedback event
   :header-rows: 1
   :widths: 28 46 26

   * - Register
     - Use
     - Value
   * - RATE_MIN, RATE_MAX, AI_RATE, AI_WINDOW, WINDOW_MAX, MD_SHIFT, MTU
     - rate and window rules
     - of cycle i + 2
   * - MODE (mode field)
     - effective mode of the rules
     - of cycle i + 2
   * - TARGET_DELAY
     - congestion test of the RTT sample
     - of cycle i + 1
   * - BDP
     - snd_una + BDP of the read data, which opens the window of a POST or
       MODIFY (grant_end and unsched_end both)
     - of cycle i + 1
   * - BDP
     - offset + BDP of an ACK or NACK, snd_una + BDP of the result, and the
       SETUP window, in the rules
     - of cycle i + 2
   * - RTO_MIN, RTO_MAX
     - limits of the apply stage
     - of cycle i + 1
   * - RTO_MIN, RTO_MAX
     - RTO backoff
     - of cycle i + 4
   * - RTO_MIN, RTO_MAX
     - RTO of an RTT sample, span of the timer request
     - of cycle i + 5

When an older event of the flow is still in the pipeline, the read data of
stage 2 is replaced by the result of the newest such event, and snd_una + BDP
with it. That sum was formed in the older event's rules with the BDP of its
own cycle i + 2, which is 0 to 7 cycles before the cycle i + 1 of the younger
event. An event issued in cycles B - 5 to B - 2 can therefore use the old
value of RTO_MIN or RTO_MAX in one step and the new value in a later step,
and one issued in cycles B - 2 to B + 5 can do so with BDP. Every other
register is read once per event.

On the receive side, the grant pacer chooses a grant with len = min(MTU,
remaining), both of the cycle of the choice. A choice that the token bucket
refuses is made again later, with the MTU of that later cycle. A grant is
first offered on m_axis_grant 4 cycles after its choice when no other grant
waits ahead of it in the output queue or on the port, and later otherwise.
Grants wait there only behind grants that m_axis_grant_tready held back. So a
grant first offered in cycle B + 3 or earlier has the old MTU, and one first
offered in cycle B + 4 or later with no grant waiting ahead of it has the new
MTU. The grant pacer's class refill takes QUANTUM of its own cycle.
GRANT_LIMIT is compared with the bytes outstanding on every slot in every
cycle and takes effect one cycle after B. GRANT_TIMEOUT is read at each visit
of the grant timer scan. Each of these reads takes one whole value.

Counters
--------

Counters are 64 bits, read-only, cleared by reset only, and they wrap. Reading
a counter's low word returns bits [31:0] and latches bits [63:32] in one
holding register shared by all counters. Reading any counter's high word
returns the holding register. So software reads the low word and then the
high word of the same counter. A read returns the value that the counter
holds in the cycle in which the read's address is taken. A counter moves two
cycles after the unit reports its event, and the feedback pipeline reports a
drop in the cycle after its write, so a pipeline drop is counted within the
feedback latency plus 3 cycles. Each high word sits at the low word's address + 4.

The counters come in five blocks: the class counters, the drop reasons, the
global events, the path counters and the class event counters. In the
tables c is the class (0 to 7) and p the path index (0 to 15).

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Address
     - Counter
   * - 0x1000 + 0x20 c + 0x00
     - data and RTS decisions of class c
   * - 0x1000 + 0x20 c + 0x08
     - bytes of class c (sum of len)
   * - 0x1000 + 0x20 c + 0x10
     - pipeline drops of class c (Invalid, Gen, Range, Unsupported)
   * - 0x1000 + 0x20 c + 0x18
     - duplicates of class c
   * - 0x1100 + 0x08 r
     - drops with reason r (1 to 9), at ingress and in the pipeline
   * - 0x1180
     - RTO events
   * - 0x1188
     - RTS resent after a timeout
   * - 0x1190
     - grants emitted
   * - 0x1198
     - grant bytes written off
   * - 0x11A0
     - unreachable retries
   * - 0x11A8
     - probe decisions
   * - 0x11B0
     - receive-side drops: RTS and RX_PROG dropped, and grants cancelled
       inside the engine
   * - 0x1200 + 0x20 p + 0x00
     - data decisions on path index p
   * - 0x1200 + 0x20 p + 0x08
     - bytes of the data decisions on path index p (sum of len)
   * - 0x1200 + 0x20 p + 0x10
     - timeouts on path index p: RTO checks that add to the failure count of
       a path with this index
   * - 0x1200 + 0x20 p + 0x18
     - failures of path index p: paths with this index taken down
   * - 0x1400 + 0x80 c + 0x00
     - ACKs accepted in class c
   * - 0x1400 + 0x80 c + 0x08
     - NACKs accepted in class c
   * - 0x1400 + 0x80 c + 0x10
     - GRANTs accepted in class c
   * - 0x1400 + 0x80 c + 0x18
     - CNPs accepted in class c
   * - 0x1400 + 0x80 c + 0x20
     - POSTs accepted in class c
   * - 0x1400 + 0x80 c + 0x28
     - congestion marks in class c: accepted CNPs, and accepted events of
       every other type with the ecn or cnp bit set, in every mode
   * - 0x1400 + 0x80 c + 0x30
     - RTO events of class c
   * - 0x1400 + 0x80 c + 0x38
     - grants emitted in class c
   * - 0x1400 + 0x80 c + 0x40
     - grant bytes emitted in class c (sum of len)
   * - 0x1400 + 0x80 c + 0x48
     - Invalid drops of class c
   * - 0x1400 + 0x80 c + 0x50
     - Gen drops of class c
   * - 0x1400 + 0x80 c + 0x58
     - Range drops of class c
   * - 0x1400 + 0x80 c + 0x60
     - Unsupported drops of class c

An event is accepted when the feedback pipeline takes it without a drop, and
a CNP held off by the once-per-srtt rule is accepted. An accepted event counts
in the class FB.cls of its flow, and a grant in the class that it carries.
Probe decisions count in neither the class nor the path counters. A low word
in a block that holds no counter there (a class or path index that the build
lacks, or offsets 0x68 to 0x7F of a class event block) reads 0 and loads 0
into the holding register.

Errors
======

.. list-table::
   :header-rows: 1
   :widths: 40 12 12 36

   * - Case
     - Where
     - Reason
     - Counted and reported
   * - kind 0 or 8 to 15 on s_axis_fb, kind other than 1 on s_axis_req
     - ingress
     - 1 BadType
     - global counter, IRQ_STATUS[0]
   * - reserved bit set
     - ingress
     - 2 Reserved
     - global counter, IRQ_STATUS[0]
   * - flow ID at or above num_flows
     - ingress
     - 3 FlowRange
     - global counter, IRQ_STATUS[0]
   * - PROBE_ACK dest at or above num_dests
     - ingress
     - 4 DestRange
     - global counter, IRQ_STATUS[0]
   * - flow invalid
     - pipeline
     - 5 Invalid
     - class pipeline drops and class reason counter
   * - generation differs from FB.gen
     - pipeline
     - 6 Gen
     - class pipeline drops and class reason counter
   * - ACK beyond snd_max, NACK outside snd_una to snd_max, GRANT beyond
       snd_una + 2^30
     - pipeline
     - 7 Range
     - class pipeline drops and class reason counter
   * - ACK not beyond snd_una, GRANT not beyond grant_end, POST not beyond
       post_end
     - pipeline
     - 8 Duplicate
     - class duplicates
   * - CNP in pull mode
     - pipeline
     - 9 Unsupported
     - class pipeline drops and class reason counter
   * - SETUP of a valid flow, TEARDOWN or MODIFY of an invalid flow,
       RX_SETUP of a valid receive entry, RX_TEARDOWN of an invalid one, field
       check failed, op 7
     - command
     - none
     - CMD_STATUS error, IRQ_STATUS[1]
   * - register write out of range
     - registers
     - none
     - SLVERR, register unchanged
   * - RTS or RX_PROG for an invalid receive entry or another generation
     - receive
     - none
     - receive-side drops
   * - all paths of a destination failed
     - transmit
     - none
     - retried after UNREACH_RETRY, counter, IRQ_STATUS[2]
   * - output backpressure
     - transmit
     - none
     - internal stall, nothing dropped

Reason 0 is never reported. A receive-side drop counts in no reason counter
and sets no interrupt. A PROBE_ACK that passes the ingress checks is never
dropped.


Performance
===========

These are the targets of the specification. Tests measure them, and the
known-issues list says where this build falls short.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Figure
     - Target and conditions
   * - Feedback throughput
     - 0.98 events per cycle over 100,000 cycles with 16,384 active flows,
       uniformly random flow IDs, 25% back-to-back repeats of one flow, and
       backpressure on 5% of cycles
   * - Decision throughput
     - 0.98 decisions per cycle under the same conditions
   * - Pacing
     - no flow before its eligible time, rate over 1,000 packets within 0.5%
       of the programmed rate with up to 64 flows in one slot
   * - Feedback latency
     - 16 cycles from the transfer of a mark to the new interval in FB, for
       any traffic
   * - Path balance
     - with one of 16 paths echoing three times the depth of the others, its
       share of new packets below 5% within 2,000 feedback events

The feedback throughput target assumes flows spread over the context banks.
Ingress keeps the latency bound by refusing beats, not by letting events
wait (see Admission). Events of distinct flows that all fall in one bank are
therefore taken at about one every two cycles. While feedback keeps a bank
from waiting pops, the two ports together take at most one beat in three
cycles for 64 cycles.


Congestion control, timers and pacer levels
===========================================

The rules in this section cover sender-mode arithmetic, the delay estimator,
the timer unit and the pacer levels. The formats, gains and rounding are fixed so that the model can be
exact.
Shifts truncate toward zero unless stated. Where a rule below needs a new
field, the word layouts above will grow, and this note will give the new
positions.

Sender-mode arithmetic
----------------------

Sender and hybrid flows keep a rate R (FB.rate, Q8.24) and a window W
(FB.window, bytes). The interval is recip(R) after every change of R. The
event time t is the transfer cycle of the event. The class registers give
TARGET_DELAY, MD_SHIFT (s), AI_RATE, AI_WINDOW, RATE_MIN, RATE_MAX and
WINDOW_MAX.

An accepted ACK, NACK or CNP signals congestion when any of these holds:

- the event is a CNP or a NACK
- the ecn or cnp bit is set
- the event is an ACK with an RTT sample M above TARGET_DELAY

On congestion, if elapsed(t, last_dec) >= srtt >> 3 (srtt before this
event's sample, and always when srtt is 0), the flow decreases::

   R = min(R, max(R - (R >> s), RATE_MIN))
   W = min(W, max(W - (W >> s), MTU))
   last_dec = t

Otherwise congestion changes nothing. An ACK that advances snd_una without
congestion increases, and an increase never lowers a value::

   R = max(R, min(R + AI_RATE, RATE_MAX))        (33-bit sum)
   W = max(W, min(W + AI_WINDOW, WINDOW_MAX))

A dropped ACK (Range or Duplicate) has no effect on R, W or the RTT state. In
sender mode the transmit pass checks credit against W as step 6 of the pass
gives. In hybrid mode it checks both limits, and the unscheduled window and
RTS rules of pull mode apply. MODIFY sets R to CMD_RATE. GRANT events still raise grant_end in
sender mode, so a switch to pull or hybrid finds it current.

An increase that leaves R higher than it was restarts the flow in the
pacer, as the wake of a MODIFY does, so that its next pass reads the new
interval (see Pacer levels). An increase that leaves R as it was (R at
RATE_MAX, or AI_RATE = 0) and a decrease do not.

Delay estimator
---------------

An ACK that advances snd_una, in any mode, takes an RTT sample from its
ts_echo. The 64-bit difference t - ts_echo gives no sample when it is 2^63 or
more (an echo from the future), and otherwise M = min(difference, 2^24 - 1)
cycles. srtt is held in cycles x 8 and rttvar in cycles x 4::

   first sample (srtt = 0):  srtt' = 8 M
                             rttvar' = 2 M
   later samples:            srtt' = srtt - (srtt >> 3) + M
                             rttvar' = rttvar - (rttvar >> 2)
                                       + | M - (srtt' >> 3) |
   after each sample:        rto = clamp((srtt' >> 3) + rttvar',
                                         RTO_MIN, RTO_MAX)

The rttvar update uses the new srtt. These gains are 1/8 and 1/4. The
effective RTO of a flow is clamp(rto, RTO_MIN, RTO_MAX), so a flow with no
sample yet (rto = 0) uses RTO_MIN.

Timer unit and RTO
------------------

The timer unit keeps, per flow, an armed bit, a check-pending bit and a
deadline, and scans every flow at least once every 4,096 cycles. A deadline
is stored in units of 1,024 cycles, rounded up. When the scan finds an armed
flow without a pending check whose deadline has come, it sets the pending
bit and sends an RTO check that carries the stored deadline in cycles. A flow
never has two checks out.

A flow waits when it is valid and either has data in flight (TX.snd_max
beyond snd_una) or, in pull or hybrid mode, has backlog that is not
credited. The timer is armed as follows:

- The transmit pipeline arms it with deadline = t + the effective RTO of the
  pass, on a data decision that leaves idle (snd_max not beyond snd_una
  before it), and, in pull or hybrid mode with nothing in flight, on an RTS
  decision and on a pass that sleeps uncredited with backlog. With data in
  flight these passes do not arm, so wakes that keep coming do not postpone
  the RTO of that data.
- The feedback pipeline refreshes it on every progress (an accepted ACK, or
  a NACK that moves snd_una) with deadline = t + the effective RTO after the
  event.
- The feedback pipeline answers every check, as given below.

Requests
~~~~~~~~

The deadline table takes requests from the two pipelines, each port offering
at most one per cycle with a valid and a ready. A request is taken in a cycle
where both are high, and an offered request must stay unchanged until it is
taken. Requests taken in one cycle apply feedback first. The kinds are:

- arm (transmit) and refresh (feedback): deadline = the request's deadline,
  armed.
- re-arm (feedback): as refresh, and the pending check is answered.
- clear (feedback): the pending check is answered, and the entry is kept.
  The feedback pipeline does not use it.
- disarm (feedback): the pending check is answered, and the entry is
  disarmed only while it still holds the deadline that the check carried.

The table sits in 16 banks on the XOR-fold of the flow ID that the context
store uses. A bank applies a request every second cycle and gives one of
every eight of those turns to the scanner, so it applies requests for
distinct flows at 7 in 16 cycles. Each bank queues up to 8 requests, and a
request for a flow that is still queued is folded into the queued one: a
newer arm, refresh, re-arm or clear replaces or extends it, and only a
disarm behind an arm, refresh, re-arm or disarm of its flow takes a queue
entry of its own. Ready is low until init done, and then low for a request
whose bank holds more than 6 queued and accepted requests, so no request is
ever dropped. Requests spread over the banks are seldom refused, while
requests that all fall in one bank are taken at no less than 7 in 16 cycles.

The transmit pipeline queues its arms in 20 entries and loses none. It pops
no flow while that queue lacks room for an arm from every pass in flight and
one more, so a long refusal holds transmit decisions.

The feedback pipeline cannot wait, so its requests pass through a queue of 8
entries, and the refreshes give way:

- A check goes to ingress only while the queue has room for the answers of
  all checks taken and not yet answered, and one more. The answer of a check
  is never dropped.
- A refresh replaces the deadline of a queued refresh of its flow when that
  one is the newest entry and not on offer. Otherwise it takes an entry if
  two are free beyond the answers of the checks in flight (one stays for
  the next check), and is skipped if not.

A refresh per ACK to one bank exceeds what the bank takes, so refreshes are
skipped under such load. A skipped refresh leaves an older deadline in the
table. The check then comes at that deadline, finds the time not reached or
the flow not waiting, and re-arms as below.

Checks
~~~~~~

Ingress takes a check as an event of its flow, whose event time t is the
cycle it takes it, and the feedback pipeline applies it in order with the
flow's other events. While a beat waits on s_axis_fb or s_axis_req, the
timer unit offers a check to ingress only once 255 cycles have passed since
the previous check was taken, so a backlog of checks costs the streams at
most one issue slot in 256 and not the share that ingress would give it. A
check once offered stays offered until ingress takes it. The check reads FB as of every older event and TX as
read at its issue. Let E be the effective RTO, clamp(rto, RTO_MIN, RTO_MAX).
The time is reached when elapsed(t, last_prog) >= E and elapsed(t,
TX.idle_since) >= E. When TX.gen differs from FB.gen, TX reads as
initialised (nothing in flight) and only last_prog is tested.

With nothing in flight a pass would raise snd_nxt to snd_una, so the credit
of the backlog is tested from snd_una: backlog = post_end - snd_una when
post_end is beyond snd_una, else 0, and len = min(MTU, backlog). When
snd_una + len is beyond grant_end and grant_end is beyond snd_una, the
packet is cut at grant_end (len = grant_end - snd_una). The backlog is
credited when snd_una + len is not beyond grant_end and, in hybrid mode, len
is not above max(window, MTU), as in the pass. MTU is the register's value
when the check is applied. Because len never exceeds that MTU, the window
never withholds this credit, and in both modes the backlog is credited
when grant_end is beyond snd_una.

A check of a flow that waits, with the time reached, acts:

- Data in flight: rewind to snd_una (rewind_off = snd_una, rewind_cnt + 1).
  In sender and hybrid mode R = min(R, RATE_MIN), W = MTU and last_dec = t,
  and the interval follows R. The failure count of (FB.dest, TX.path) grows
  by one, with TX as the check read it, so the path is that of the last data
  decision written before the check issued. The RTO event counter counts it.
- Nothing in flight, backlog waiting for credit (pull or hybrid): resend the
  RTS with rts_cnt + 1. The next pass finds FB.rts_cnt different from TX and
  sets demand_sent = snd_nxt (step 3 of the pass), so the flow, still
  uncredited, emits an RTS with demand = post_end. The RTS-resend counter
  counts it.

Either way rto = min(2 x E, RTO_MAX), last_prog = t and the flow is woken.
A check is never dropped, its latency is not measured, and it changes
nothing when it does not act. Every check is answered:

.. list-table::
   :header-rows: 1
   :widths: 40 14 46

   * - Outcome
     - Answer
     - Deadline
   * - acted
     - re-arm
     - t + the new rto
   * - waits, time not reached
     - re-arm
     - E after the later of last_prog and TX.idle_since (last_prog when the
       two are equally old or TX.gen differs)
   * - flow invalid, or not waiting with post_end = snd_una
     - disarm
     - the check's own
   * - not waiting, post_end differs from snd_una
     - re-arm
     - t + E

The disarm takes effect only while the deadline table still holds the
deadline that the check carried, and a valid flow is disarmed only when
post_end = snd_una (nothing in flight and nothing unsent). Both rules are
needed. A pass can read FB before an ACK lands, send without arming, and
leave a check that read TX before that send with nothing in flight. Only the
post_end test keeps that flow's timer. An invalid flow is disarmed whatever
its offsets, because no pass sends for it and its next SETUP starts from
idle.

A check acts no earlier than the time is reached, and no later than 8,192
cycles after the later of that time and D, where D is the latest deadline
asked for the flow by an arm, refresh or answer since its last check. D
lies beyond the time only when a refresh was skipped and the effective RTO
fell after it. The bound grows by 256 cycles for every check of another
flow that ingress took, while a beat waited on s_axis_fb or s_axis_req,
between the later of that time and D and the cycle it takes this check.
The order in which pending checks of different flows are taken is not
specified, so a check can wait behind checks that came due after it. A
check acts at its event time t.

The time test uses the rto that the check stage sees, and the RTO limits of
the class as read from the tables. An ACK with an RTT sample, or a SETUP, of
the same flow that issues in one of the three cycles before the check can
leave it the rto from before that event, and a SETUP that issues up to 10
cycles before it can leave it the limits of the old class. Such an event set
last_prog at most 16 cycles before t, so the outcome differs only with an
effective RTO of 16 cycles or less, and an exact check of the outcome needs
RTO_MIN of at least 32. The new rto and every deadline use the rto and
class after all older events.

Grant-slot timers
~~~~~~~~~~~~~~~~~

The timer unit also keeps one timer per active slot of the grant scheduler
(8 classes of 8 slots), with an armed bit and the time of the slot's last
activity. The scheduler sends, one cycle after the event:

- arm: on a promotion into the slot, on a grant commit and on an RX_PROG
  that advances received_end. The activity time is set and the timer armed.
- clear: when the slot is freed or torn down. The timer is disarmed.

A scanner visits one slot per cycle and reports a slot whose timer is armed
and whose activity lies GRANT_TIMEOUT of its class or more in the past. A
report is discarded when the slot was armed again after the scanner read it.
The scheduler takes a report only while the slot still has outstanding
bytes and was not armed in the cycle before, and then writes off the grant
as given under slots and buckets.

Pacer levels
------------

Level 0 has 1,024 one-cycle slots per class, and new times are taken up to
1,019 cycles ahead of the class's position. The slot of an insert is decided
from registers three cycles after the pacer hands it over, or later while the
insert queue of its bank holds earlier inserts, and it is written in a later
cycle. A time that is then at least as far ahead of the class's cursor as
the cursor can move in that cycle (up to 4 slots) goes into its own slot,
which holds for every time at least 4 cycles ahead while the queue is empty.
Any other time goes into the first slot of its bank (the slot number modulo
4) at or beyond that reach, at most 4 slots after the time while the queue is
empty. Either moves by up to 3 more slots when the insert queue of its bank
is full. The cursor waits at a slot whose write is still pending, so such a
list is spliced one cycle late.

The first of those three cycles is an input stage. It registers each
insert before the lag of its class is added, because the pacer picks among
its insert sources (a reinsert, a restart, a near wake and two cascade
groups) late in the cycle. The stage takes one off the delay, which then
counts from the cycle before, so the target time of an insert does not
change. The stage costs a near or due time one cycle of placement, which
the figures above and under Timing bounds include, and inserts in it count
toward the fill level that holds cascades and pops. The service bound keeps
L = 64. A wake that makes its flow due now is placed one cycle later, and
the scoreboard, which checks the bound on every decision, found no decision
beyond it in test_pacing_slot, test_pacing_bank, test_pacer_rules and
test_throughput.test_throughput_one_class (`make test`).

A pass ends with a done, which lists its flow again. A done whose next time
lies at most 16 cycles ahead, counted in the cycle after the done, skips the
slots when the near store of its class is free and each stripe of the class
holds at most two lists. The store holds one flow per class. It pushes the
flow to a ready-list stripe as a list of one flow in the cycle before its
time, or at once when that cycle has passed, so the flow can be popped from
its time and at the earliest 3 cycles after its done, which comes 15
cycles after the pop of its pass. While the flow is due,
the class's cursor splices no slot, and the store takes only a stripe with
room that the lists already in flight from the wheel leave, other than the
stripe that one of them reaches in that cycle. The done goes to level 0
instead when the store is occupied, when the class's stripes are longer,
or when every level-0 bank writes a place in the next cycle or the place
store holds its writers. The flow's place is written as not placed in the
cycle after the done, on a bank port whose write stage is idle, so a later
restart finds no place of an earlier listing and leaves the flow where it
is.

Expired lists wait in the ready lists of their class, which has 4 stripes
of up to 4 lists each. A list for a full stripe is joined onto the last list
of its stripe. Each stripe reads the links of its front list ahead of its
pops and keeps up to 4 flows after its head. Its head can be popped when it
ends its list, when the next flow is known, or while the link read of the
next flow is in flight. The link store takes two such reads per cycle, one
in an even and one in an odd link bank, and each read lane serves the
stripes that wait for it in turn. A read takes 3 cycles from its request to
the next request of the same stripe, so a stripe pops at most one flow per
3 cycles over time, and pops the flows it read ahead in a row once its head
is no longer held in a context bank that is not ok. One class that pops in
every cycle therefore keeps going while the heads of one or two of its
stripes are held.

Level 1 has 2,048 slots of 512
cycles shared by the classes, a span of 2^20 cycles. A time beyond the span
goes to an overflow list that is walked once per level-1 revolution. No flow
is released before the time it is listed at.

The wake of a SETUP or MODIFY, or of an event that raised R (see
sender-mode arithmetic), restarts its flow, so that its next pass reads
the new interval. A restart of a listed flow stores the time now.
Once every older op of the flow has left the time RAM, the pacer looks up
the flow's level-1 entry. If the flow is listed in level 1 or the overflow
list, or is on its way there, the pacer lists it in level 0, due now, and
marks that entry stale. A walk drops a stale entry when it reaches it, at
the latest at the entry's time, or within a level-1 revolution in the
overflow list.

Otherwise level 0 takes the flow out of its slot and lists it again, due
now, when the slot lies more than 32 cycles after now. We keep a place per
flow for this. Every level-0 append writes the slot's time, the class, the
time the insert was handed to level 0 and the flow before it in the slot's
list. A removal from the middle of a list writes only the predecessor of
the flow after it, which keeps its own slot time and insert time. A
restart of a listed flow that is not relisted from level 1 is queued for
the unlink engine. The queue holds 48 restarts, at most one per flow, and
a restart of a flow that is already queued takes over that entry. The
Restart room rule (see Admission) keeps an entry free for every restart.
The engine starts up to one restart per cycle, the oldest queued one that
is ready, and keeps up to 16 in flight, each through these steps in the
order in which they started:

- It waits 5 cycles and then until every level-0 insert made before the
  restart has its place written. It starts when the place bank of the
  flow holds at most one buffered write in the next cycle, and reads the
  flow's place there, which a write still buffered in the place store
  passes on. In a later cycle it reads the flow's link from a bank with no
  write waiting. From the place read on it follows the place and link
  writes of level 0 to the flow.
- It goes on only when the place is in a slot more than 32 cycles ahead and
  its insert was handed over before the restart. A later insert belongs to a
  pass that read the new interval or to a flow already listed again.
- It hands a removal to the executor of the slot's bank, one per cycle. The
  executor performs it in order with the other accesses of that slot and
  takes the flow's neighbours from the engine in its write stage, so
  removals of neighbours in one list can be in flight together. A head or
  tail moves in the slot entry, a flow between two others is joined over by
  a link write, and a slot left with no flow stays occupied, with no list to
  splice, until the cursor passes it.
- It lists the flow in level 0, due now, on an insert port that no pacer
  insert takes, ahead of the cascades.

A queued restart waits while an earlier restart of its flow in the engine
is not yet checked, and restarts behind it that are ready start first. It
is dropped when that earlier restart will list the flow again, and when
the flow is listed again while it waits, because the relist comes after
the restart.

While the queues are empty a restarted flow is popped about 30 cycles
after its wake. Restarts of 192 flows listed far ahead, at one per cycle,
were popped 30 to 54 cycles after their wakes (`make test`,
test_tx_pacer_unlink.test_unlink_stream). Where every pop goes to the
relisted flows and their passes list them far ahead again, the removals,
relists and reinserts need more slot read-modify-writes than level 0
performs, and the engine takes about nine restarts in ten cycles. In
test_tx_pacer_unlink.test_unlink_flood (`make test`), 340 such restarts
offered at one per cycle while the pacer's restart room allowed were taken
in 385 cycles and popped 30 to 69 cycles after their wakes.
A place whose slot time reads as ahead after 2^(stamp_w - 1) cycles in a
ready list would be taken for a listed one, as stored times are.

The link of an entry is kept per flow, so a flow with a stale entry takes
no other entry in level 1 or the overflow list. The store of a later time
of such a flow beyond level 0 issues as an insert, and the flow is listed
in level 0 as far ahead as the room of its class allows. The pass made
there finds the flow not yet eligible and lists it again. The room of a
class is 1,020 slots less the lag of its level-0 cursor behind now. A
parked flow is placed 1,019 slots past the class's cursor as it stood when
the pass ended, or about 960 cycles after now while the room is above 961,
and the cursor moves at most 4 slots per cycle. Such passes therefore come
at most once per 255 cycles, whatever the room. Only while the room is
below 3, where no delay fits, does the flow take its stale entry back,
and a walk then reads that entry at the flow's new time, so the flow can
leave as late as the old entry's time. While the room is below 2 a restart
leaves the level-1 entry as it is.

Level-1 slot k+1 is cascaded into level 0 while slot k is served, from 64
cycles into slot k. Each slot holds eight lists, and the cascade follows them
at up to two flows per cycle. Each list is read from its newest entry. The
link of an entry is registered before the next step of its list is chosen, so
one list advances by at most one entry per 4 cycles. A cascaded flow then
passes two registers before it is offered to level 0, the second of which
holds its distance ahead of now. A flow that level 0 cannot take waits in a
put-back buffer of 2 entries for a level-1 entry, and a cascaded flow is
taken from the walk only while that buffer has room. With every flow of the
full build listed
through level 1 at intervals of 16,700 cycles and pops free to take one flow
per cycle, a flow is popped no later than 16 cycles after its time (`make
test`, test_tx_pacer.test_all_flows_level1, where the flows are set up one
per two cycles).

A restart of a flow that a cascade has taken from level 1 and not yet
handed to level 0 lists it there due now. Each flow has a bit that its
restarts set and the walkers' steps clear, and a step in the cycle of a
restart leaves it set, because that step read the old time. The register
that offers a cascaded flow to level 0 reads the bit as it takes the flow
and compares each later restart with the flow it holds, and a marked flow
goes to level 0 due now. A flow handed over before the pacer registered the
wake is in level 0 before the restart, and the unlink engine takes it out.
Restarts from 0 to 12 cycles after the walk read the flow, one of 41 flows
listed for one time, were popped 33 to 47 cycles after their wakes
(`make test`, test_tx_pacer_hazard.test_restart_after_walk_read). A
cascaded flow that level 0 had no room for at its old time, and that is
still in the put-back buffer when the pacer looks up its entry, goes back
to level 1. The walk that reads it next, in one of the next two slots to
cascade, takes the restart's time and lists it due now.

A cascade start never stops level-1 inserts. From the cycle in which slot
k+1 is due to start, near times that go to level 1 are placed in slot k+2,
and every other time already belongs to a later slot. The start waits for
the inserts queued before that cycle, and the slot's list heads are read
over the next few cycles on the head RAM ports that inserts leave free.
Both cascade output groups take whichever level-0 insert port is free, and
they alternate when only one is. A near reinsert or a restart wake uses a
port in every cycle at full load, so a group tied to one port would stop its
walkers and every later cascade.

The pacer keeps the stored times in four time RAM banks, each with a queue of
ops. The bank of a flow is the XOR of the 2-bit groups of its number. A done
adds at most one op (the store of a sleep or a far reinsert), and so does a
wake (the read of a plain wake on an idle flow, or the store of a restart). A
restart on an idle flow is inserted into level 0 directly, in a cycle in
which no reinsert takes the port and its class has room. Otherwise, and
on a listed flow, the restart queues an op that stores its time and then
inserts it (on a listed flow only as given above). Each bank
issues its ops in order, one per cycle. Over all banks, one op that inserts
issues per cycle, and beside it either one far store or the put-back of a
cascaded flow. Each queue keeps its oldest op in a register in front of the
others. An op queued in the cycle in which the only op of its bank issues
reaches that register a cycle later than it would in an empty queue. The
level-1 walkers read the same banks. They skip a bank while its queue holds 4
or more ops, and also from the second cycle after the op of a restart on a
listed flow is queued until that op has passed the read latency of the RAM,
so no walk reaches the flow's entry while the pacer decides whether it goes
stale. Walkers choose their reads a cycle ahead, so a read in either of the
two cycles after the op is queued takes the time and class of the restart
from the op instead of the RAM.

A stored time that is not ahead of now when it is written is marked due,
and a wake that reads it lists the flow at once. Such a time is stored by
the sleep of a pass that leaves the flow nothing to wait for, for example
the first pass after a SETUP, which finds no backlog. Without the mark, the
time of a flow that sleeps for more than three quarters of the stamp range
would read as up to 2^(stamp_w - 2) cycles ahead, and its wake would wait
that long. A flow that sleeps with a time ahead keeps it, so its wake after
a long sleep can still be held by up to the spacing it slept on.

Level 1 takes one insert per cycle from a queue of 8 entries. An op that may
insert into level 1 issues only when an entry is free for it and holds that
entry until its insert leaves the time RAM. A far store and a put-back
(a cascaded flow that level 0 cannot take yet) enter the queue one cycle
after their grant, and a wake insert for level 1 one cycle after it leaves
the time RAM. Each holds its entry for that cycle in an entry stage of its
own. Queued and held entries stay below 8, so an entry frees in every
cycle. Inserts come first.
A put-back goes ahead of the far stores while no time RAM queue holds 6 or
more ops, and after them otherwise.

A wake that reads its stored time is handed to level 0 one cycle after the
read, and only when its delay is below the room of its class, because the
room can shrink by one in that cycle. Otherwise it goes to level 1.

Pops are held (cls_ready low) in every cycle in which the four time RAM
queues together hold 21 ops or more. Wakes cannot be refused, and with this
rule no time RAM queue ever holds more than 42 ops, for any sequence of
wakes and dones. An assertion checks the bound. We argue it as follows:

- With 21 ops or more queued, some queue holds at least 6. No walker reads
  that bank, because the walkers chose their reads a cycle earlier, when it
  held at least 4. A level-1 entry is free, so its head op or an op of
  another bank issues in that cycle.
- The ops that issue therefore offset the wakes, at most one per cycle, and
  only dones add to the total. While pops are held, those are the dones of
  flows already between pop and done, at most 20 (the size of the pacer's
  table of such flows).
- The total grows by at most two per cycle, so it is at most 22 in the
  first cycle at 21 or more. It adds at most 20 before it falls below 21
  again, which gives 42.

Each queue has 44 entries. With every flow of the full build set up at one
restart per cycle while the first passes reinsert into level 1, pops keep
up, and afterwards every flow is popped within 16 cycles of its time (`make
test`, test_tx_pacer_long.test_setup_burst).

The pacer registers the time base plus one and takes it as now in the next
cycle, so a write of the time base reaches the pacer one cycle late. It
shows there as a time that did not step by one. A flow listed in level 0
then keeps the delay it had left. Level 1
starts again at the current slot, and a sweep starts each of its 2,048 slots
once more, whatever its time, in the cycles in which no slot is due. The
sweep walks the overflow list when it passes slot 0. Each flow it finds is
read against the new time base and goes to level 0 or back to the slot of
its time, so a flow listed in level 1 or the overflow list leaves at its
stored time in the new base, and a flow whose time has passed leaves within
2^14 cycles of the write while up to 300 flows are listed in level 1 and the
overflow list. No bound is given for more listed flows. The sweep takes about two cycles per empty slot. We
measured:

- after a write 1,500 slots ahead, with 300 flows listed, every flow whose
  time had passed left within 2,430 cycles of the write, and every flow
  listed during the sweep left within 16 cycles of its time. The test
  requires 2^14 cycles (`make test`,
  test_tx_pacer_long.test_time_base_forward).
- after a write 300 slots back, every flow in level 1 left within 16 cycles
  of its stored time in the new base (`make test`,
  test_tx_pacer_long.test_time_base_backward).
