-- Credit messages of one flow between a sender engine and a receiver engine.

-- SIZES
-- Offsets wrap at OffMod, so serial arithmetic wraps within a few transfers.
-- One MTU is one byte. The window of sender mode is one or two bytes.
const
  OffMod: 16;
  Half: 8;
  Quarter: 4;           -- GRANT range limit beyond snd_una
  Bdp: 2;
  WinFull: 2;
  PostMax: 2;           -- host posts at most this far beyond snd_una
  Life: 2;              -- network lifetime, in bytes acknowledged
  MaxGen: 2;
  NetCap: 2;
  RewindMod: 4;

-- RULE SET
-- Each constant selects the specification's rule (true) or the earlier
-- rule that the review showed to fail (false). make model runs all true.
const
  FixAckRaise: true;        -- ACK and NACK raise grant_end to snd_una
  FixSwitchWindow: true;    -- only a switch out of sender mode opens a window
  FixCreditTimer: true;     -- timer stays armed while backlog waits for credit
  FixTxFresh: true;         -- TX of another generation reads as fresh
  FixRtsDemand: true;       -- uncredited flow with new demand sends an RTS
  FixSndMax: true;          -- ACK range checked against snd_max
  FixIdleFb: true;          -- POST idle test is post_end = snd_una in FB

type
  Off: 0..OffMod-1;
  Dist: -Half..Half-1;
  Ahead: 0..Half-1;
  Gen: 0..MaxGen;
  RewindCnt: 0..RewindMod-1;
  Window: 1..WinFull;
  Mode: enum { Pull, Sender, Hybrid };
  Kind: enum { MData, MRts, MGrant, MAck, MNack };
  Output: enum { ONone, OData, ORts };
  Slot: 0..NetCap-1;

  Msg: record
    full: boolean;
    kind: Kind;
    gen: Gen;
    off: Off;          -- data: seq, RTS: demand, others: offset
    demand: Off;       -- data only
  end;

  FbCtx: record
    valid: boolean;
    gen: Gen;
    mode: Mode;
    snd_una: Off;
    grant_end: Off;
    post_end: Off;
    rewind_off: Off;
    rewind_cnt: RewindCnt;
    window: Window;
  end;

  TxCtx: record
    gen: Gen;
    snd_nxt: Off;
    snd_max: Off;
    demand_sent: Off;
    rewind_cnt: RewindCnt;
  end;

  RxCtx: record
    valid: boolean;
    gen: Gen;
    demand_end: Off;
    granted_end: Off;
    received_end: Off;
  end;

var
  fb: FbCtx;
  tx: TxCtx;
  rx: RxCtx;
  listed: boolean;      -- flow is in the pacer
  armed: boolean;       -- sender timer
  net: array [Slot] of Msg;
  credit: Ahead;        -- ghost: credit granted this generation, beyond snd_una
  frozen: boolean;      -- ghost: no more loss or software action

-- SERIAL ARITHMETIC
function Add(a: Off; b: 0..OffMod): Off;
begin
  return (a + b) % OffMod;
end;

function Diff(a: Off; b: Off): Dist;
var d: 0..OffMod-1;
begin
  d := (a + OffMod - b) % OffMod;
  if d >= Half then
    return d - OffMod;
  end;
  return d;
end;

function SeqGt(a: Off; b: Off): boolean;
begin
  return Diff(a, b) > 0;
end;

function SeqMax(a: Off; b: Off): Off;
begin
  if SeqGt(a, b) then
    return a;
  end;
  return b;
end;

function Max(a: Ahead; b: Ahead): Ahead;
begin
  if a > b then
    return a;
  end;
  return b;
end;

-- NETWORK
function KindNum(k: Kind): 0..4;
begin
  if k = MData then
    return 0;
  elsif k = MRts then
    return 1;
  elsif k = MGrant then
    return 2;
  elsif k = MAck then
    return 3;
  end;
  return 4;
end;

function Key(m: Msg): 0..8191;
var demand: 0..OffMod-1;
begin
  if !m.full then
    return 8191;
  end;
  demand := 0;
  if m.kind = MData then
    demand := m.demand;
  end;
  return ((KindNum(m.kind) * (MaxGen + 1) + m.gen) * OffMod + m.off) * OffMod + demand;
end;

-- Sorted, so that one bag of messages is one state
procedure NetSort();
var t: Msg;
begin
  for i: 0..NetCap-2 do
    for j: 0..NetCap-2 do
      if Key(net[j]) > Key(net[j+1]) then
        t := net[j];
        net[j] := net[j+1];
        net[j+1] := t;
      end;
    end;
  end;
end;

function NetFree(): boolean;
begin
  return exists s: Slot do !net[s].full end;
end;

procedure NetClear(s: Slot);
begin
  undefine net[s];
  net[s].full := false;
end;

procedure Send(k: Kind; g: Gen; o: Off; d: Off);
var placed: boolean;
begin
  placed := false;
  for s: Slot do
    if !placed & !net[s].full then
      net[s].full := true;
      net[s].kind := k;
      net[s].gen := g;
      net[s].off := o;
      if k = MData then
        net[s].demand := d;
      end;
      placed := true;
    end;
  end;
  assert placed "network full on send";
  NetSort();
end;

-- Serial arithmetic is unchanged by a common shift, so every offset of the
-- live generation is stored relative to snd_una. Wrap is still reached,
-- because stale offsets sit just below zero.
procedure Shift(var o: Off; c: Off);
begin
  o := (o + OffMod - c) % OffMod;
end;

procedure Normalize();
var c: Off;
var r: RewindCnt;
begin
  -- a message that neither end can accept again is dropped
  for s: Slot do
    if net[s].full then
      if net[s].gen != fb.gen & net[s].gen != rx.gen then
        NetClear(s);
      end;
    end;
  end;

  -- only the difference of the rewind counts matters, and the offset
  -- only while a rewind is pending
  if fb.valid & tx.gen = fb.gen then
    r := tx.rewind_cnt;
    fb.rewind_cnt := (fb.rewind_cnt + RewindMod - r) % RewindMod;
    tx.rewind_cnt := 0;
  end;
  if fb.valid & !(tx.gen = fb.gen & fb.rewind_cnt != 0) then
    fb.rewind_off := fb.snd_una;
  end;

  -- a receiver left on an older generation keeps its own origin
  if rx.valid & !(fb.valid & rx.gen = fb.gen) then
    c := rx.received_end;
    Shift(rx.demand_end, c);
    Shift(rx.granted_end, c);
    Shift(rx.received_end, c);
    for s: Slot do
      if net[s].full then
        if net[s].gen = rx.gen then
          Shift(net[s].off, c);
          if net[s].kind = MData then
            Shift(net[s].demand, c);
          end;
        end;
      end;
    end;
  end;

  if fb.valid then
    c := fb.snd_una;
    Shift(fb.snd_una, c);
    Shift(fb.grant_end, c);
    Shift(fb.post_end, c);
    Shift(fb.rewind_off, c);
    if tx.gen = fb.gen then
      Shift(tx.snd_nxt, c);
      Shift(tx.snd_max, c);
      Shift(tx.demand_sent, c);
    end;
    if rx.valid & rx.gen = fb.gen then
      Shift(rx.demand_end, c);
      Shift(rx.granted_end, c);
      Shift(rx.received_end, c);
    end;
    for s: Slot do
      if net[s].full then
        if net[s].gen = fb.gen then
          Shift(net[s].off, c);
          if net[s].kind = MData then
            Shift(net[s].demand, c);
          end;
        end;
      end;
    end;
  end;
  NetSort();
end;

-- TX AS THE FEEDBACK SIDE SEES IT
function ViewFresh(): boolean;
begin
  return tx.gen != fb.gen & FixTxFresh;
end;

function ViewSndNxt(): Off;
begin
  if ViewFresh() then
    return fb.snd_una;
  end;
  return tx.snd_nxt;
end;

function ViewSndMax(): Off;
begin
  if ViewFresh() then
    return fb.snd_una;
  end;
  return tx.snd_max;
end;

-- SENDER STATE CHANGES
procedure Wake();
begin
  if fb.valid then
    listed := true;
  end;
end;

-- A current-generation message further than Life behind snd_una has
-- outlived the network. Checked at every advance, so no offset aliases.
procedure AdvanceUna(o: Off);
var step: Ahead;
begin
  step := Diff(o, fb.snd_una);
  if credit > step then
    credit := credit - step;
  else
    credit := 0;
  end;
  fb.snd_una := o;
  if FixAckRaise then
    fb.grant_end := SeqMax(fb.grant_end, o);
  end;
  for s: Slot do
    if net[s].full then
      if net[s].gen = fb.gen & Diff(net[s].off, o) < -Life then
        NetClear(s);
      end;
    end;
  end;
  NetSort();
end;

procedure OpenWindow();
begin
  fb.grant_end := SeqMax(fb.grant_end, Add(fb.snd_una, Bdp));
end;

-- TRANSMIT DECISION
-- The pop reads FB and TX, decides and writes TX in one step here. The
-- pipeline model splits it into cycles.
function Credited(nxt: Off): boolean;
var grant_ok: boolean;
var window_ok: boolean;
begin
  grant_ok := !SeqGt(Add(nxt, 1), fb.grant_end);
  window_ok := !SeqGt(Add(nxt, 1), Add(fb.snd_una, fb.window));
  if fb.mode = Pull then
    return grant_ok;
  elsif fb.mode = Sender then
    return window_ok;
  end;
  return grant_ok & window_ok;
end;

procedure TxPrepare();
begin
  if tx.gen != fb.gen then
    tx.gen := fb.gen;
    tx.snd_nxt := fb.snd_una;
    tx.snd_max := fb.snd_una;
    tx.demand_sent := fb.snd_una;
    tx.rewind_cnt := fb.rewind_cnt;
  end;
  if tx.rewind_cnt != fb.rewind_cnt then
    tx.snd_nxt := SeqMax(fb.rewind_off, fb.snd_una);
    tx.rewind_cnt := fb.rewind_cnt;
    if FixCreditTimer then
      tx.demand_sent := tx.snd_nxt;
    end;
  end;
  tx.snd_nxt := SeqMax(tx.snd_nxt, fb.snd_una);
end;

function PopOutput(): Output;
var t: TxCtx;
begin
  if !fb.valid then
    return ONone;
  end;
  t := tx;
  if t.gen != fb.gen then
    t.snd_nxt := fb.snd_una;
    t.demand_sent := fb.snd_una;
    t.rewind_cnt := fb.rewind_cnt;
  end;
  if t.rewind_cnt != fb.rewind_cnt then
    t.snd_nxt := SeqMax(fb.rewind_off, fb.snd_una);
    if FixCreditTimer then
      t.demand_sent := t.snd_nxt;
    end;
  end;
  t.snd_nxt := SeqMax(t.snd_nxt, fb.snd_una);
  if !SeqGt(fb.post_end, t.snd_nxt) then
    return ONone;
  end;
  if Credited(t.snd_nxt) then
    return OData;
  end;
  if fb.mode != Sender & SeqGt(fb.post_end, t.demand_sent) & FixRtsDemand then
    return ORts;
  end;
  return ONone;
end;

-- INITIAL STATE
startstate "reset"
begin
  undefine fb;
  fb.valid := false;
  fb.gen := 0;
  tx.gen := 0;
  tx.snd_nxt := 0;
  tx.snd_max := 0;
  tx.demand_sent := 0;
  tx.rewind_cnt := 0;
  undefine rx;
  rx.valid := false;
  rx.gen := 0;
  listed := false;
  armed := false;
  for s: Slot do
    NetClear(s);
  end;
  credit := 0;
  frozen := false;
  Normalize();
end;

-- TRANSMIT PIPELINE
rule "pop"
  listed & (NetFree() | PopOutput() = ONone)
==>
var out: Output;
var una_before: Off;
begin
  out := PopOutput();
  listed := false;
  if fb.valid then
    TxPrepare();
    if out = OData then
      if fb.mode = Sender then
        credit := Max(credit, Diff(Add(tx.snd_nxt, 1), fb.snd_una));
      end;
      Send(MData, fb.gen, tx.snd_nxt, fb.post_end);
      tx.snd_nxt := Add(tx.snd_nxt, 1);
      tx.snd_max := SeqMax(tx.snd_max, tx.snd_nxt);
      tx.demand_sent := fb.post_end;
      armed := true;
      if SeqGt(fb.post_end, tx.snd_nxt) & Credited(tx.snd_nxt) then
        listed := true;
      end;
    elsif out = ORts then
      Send(MRts, fb.gen, fb.post_end, 0);
      tx.demand_sent := fb.post_end;
      armed := true;
    end;
  end;
  Normalize();
end;

-- HOST AND SOFTWARE
ruleset p: 1..PostMax do
  rule "post"
    !frozen & fb.valid & Diff(fb.post_end, fb.snd_una) < p
  ==>
  var idle: boolean;
  begin
    idle := fb.post_end = fb.snd_una;
    if !FixIdleFb then
      assert idle = (ViewSndNxt() = fb.snd_una & idle) "idle flow missed its window";
    end;
    if idle & fb.mode != Sender then
      OpenWindow();
      credit := Max(credit, Bdp);
    end;
    fb.post_end := Add(fb.snd_una, p);
    Wake();
    Normalize();
  end;
end;

ruleset m: Mode do
  rule "setup"
    !frozen & !fb.valid & fb.gen < MaxGen
  ==>
  begin
    fb.valid := true;
    fb.gen := fb.gen + 1;
    fb.mode := m;
    fb.snd_una := 0;
    fb.grant_end := 0;
    fb.post_end := 0;
    fb.rewind_off := 0;
    fb.rewind_cnt := 0;
    fb.window := WinFull;
    credit := 0;
    if tx.gen != fb.gen & FixTxFresh then
      undefine tx;
      tx.gen := fb.gen - 1;
    end;
    Wake();
    Normalize();
  end;

  rule "modify"
    !frozen & fb.valid & fb.mode != m
  ==>
  begin
    if m != Sender & (fb.mode = Sender | !FixSwitchWindow) then
      OpenWindow();
    end;
    if m != Sender & fb.mode = Sender then
      credit := Max(credit, Bdp);
    end;
    fb.mode := m;
    Wake();
    Normalize();
  end;
end;

rule "teardown"
  !frozen & fb.valid
==>
var g: Gen;
begin
  g := fb.gen;
  undefine fb;
  fb.valid := false;
  fb.gen := g;
  if FixTxFresh then
    undefine tx;
    tx.gen := g;
  end;
  credit := 0;
  Normalize();
end;

-- The receiver is set up for the sender's current generation, and is torn
-- down only after the sender.
rule "rx setup"
  fb.valid & rx.gen != fb.gen
==>
begin
  rx.valid := true;
  rx.gen := fb.gen;
  rx.demand_end := 0;
  rx.granted_end := 0;
  rx.received_end := 0;
  Normalize();
end;

rule "rx teardown"
  !frozen & rx.valid & !(fb.valid & fb.gen = rx.gen)
==>
var g: Gen;
begin
  g := rx.gen;
  undefine rx;
  rx.valid := false;
  rx.gen := g;
  Normalize();
end;

rule "freeze"
  !frozen
==>
begin
  frozen := true;
  Normalize();
end;

-- SENDER TIMER
-- A deadline may pass at any time, so early expiries are explored too.
rule "timer expiry"
  armed
==>
var inflight: boolean;
var waiting: boolean;
begin
  if !fb.valid then
    armed := false;
  else
    inflight := SeqGt(ViewSndMax(), fb.snd_una);
    waiting := SeqGt(fb.post_end, fb.snd_una);
    if inflight | (FixCreditTimer & waiting) then
      fb.rewind_off := fb.snd_una;
      fb.rewind_cnt := (fb.rewind_cnt + 1) % RewindMod;
      if inflight then
        fb.window := 1;
      end;
      Wake();
    else
      armed := false;
    end;
  end;
  Normalize();
end;

-- RECEIVER
rule "grant"
  rx.valid & NetFree() & SeqGt(rx.demand_end, rx.granted_end)
  & Diff(rx.granted_end, rx.received_end) < Bdp
==>
begin
  rx.granted_end := Add(rx.granted_end, 1);
  Send(MGrant, rx.gen, rx.granted_end, 0);
  if fb.valid & fb.gen = rx.gen then
    credit := Max(credit, Diff(rx.granted_end, fb.snd_una));
  end;
  Normalize();
end;

rule "grant write-off"
  rx.valid & SeqGt(rx.granted_end, rx.received_end)
==>
begin
  rx.granted_end := rx.received_end;
  Normalize();
end;

-- DELIVERY
ruleset s: Slot do
  rule "lose"
    !frozen & net[s].full
  ==>
  begin
    NetClear(s);
    NetSort();
    Normalize();
  end;

  rule "deliver"
    net[s].full
  ==>
  var m: Msg;
  var current: boolean;
  begin
    m := net[s];
    NetClear(s);
    current := fb.valid & m.gen = fb.gen;

    -- receiver side
    if m.kind = MData | m.kind = MRts then
      if rx.valid & m.gen = rx.gen then
        if m.kind = MRts then
          rx.demand_end := SeqMax(rx.demand_end, m.off);
        else
          rx.demand_end := SeqMax(rx.demand_end, m.demand);
          if m.off = rx.received_end then
            rx.received_end := Add(rx.received_end, 1);
            rx.granted_end := SeqMax(rx.granted_end, rx.received_end);
            Send(MAck, rx.gen, rx.received_end, 0);
          elsif SeqGt(m.off, rx.received_end) then
            Send(MNack, rx.gen, rx.received_end, 0);
          else
            Send(MAck, rx.gen, rx.received_end, 0);
          end;
        end;
      end;

    -- sender side, stale generation or torn-down flow is dropped
    elsif current then
      if m.kind = MGrant then
        assert !SeqGt(m.off, Add(fb.snd_una, Quarter)) "GRANT out of range";
        if SeqGt(m.off, fb.grant_end) then
          fb.grant_end := m.off;
          Wake();
        end;
      elsif m.kind = MAck then
        if FixSndMax then
          assert !SeqGt(m.off, ViewSndMax()) "ACK beyond snd_max";
        end;
        if SeqGt(m.off, fb.snd_una)
           & (FixSndMax | !SeqGt(m.off, SeqMax(ViewSndNxt(), fb.snd_una))) then
          AdvanceUna(m.off);
          fb.window := WinFull;
          Wake();
        end;
      else
        assert !SeqGt(m.off, ViewSndMax()) "NACK beyond snd_max";
        if !SeqGt(fb.snd_una, m.off) then
          AdvanceUna(m.off);
          fb.rewind_off := m.off;
          fb.rewind_cnt := (fb.rewind_cnt + 1) % RewindMod;
          Wake();
        end;
      end;
    end;
    NetSort();
    Normalize();
  end;
end;

-- PROPERTIES
-- Credit granted is the receiver's grants for this generation, the
-- unscheduled windows that the rules allow, the window of each sender-mode
-- send and the acknowledged offset. Unused credit plus bytes in flight is
-- max(grant_end, snd_max) - snd_una.
invariant "grant_end within credit granted"
  fb.valid -> Diff(fb.grant_end, fb.snd_una) <= credit;

invariant "bytes sent within credit granted"
  fb.valid -> (Diff(ViewSndMax(), fb.snd_una) >= 0
               & Diff(ViewSndMax(), fb.snd_una) <= credit);

invariant "offsets ordered"
  fb.valid -> (Diff(fb.post_end, fb.snd_una) >= 0
               & Diff(fb.post_end, fb.snd_una) <= PostMax
               & Diff(fb.post_end, ViewSndMax()) >= 0);

invariant "receiver within sender"
  (fb.valid & rx.valid & rx.gen = fb.gen)
  -> (Diff(rx.received_end, fb.snd_una) >= 0
      & Diff(ViewSndMax(), rx.received_end) >= 0);

-- Once software and the network stop interfering, every posted byte of a
-- live flow is sent and acknowledged.
liveness "backlog drains"
  !frozen | !fb.valid | fb.snd_una = fb.post_end;
