-- Feedback and transmit pipelines of two flows on one context bank, cycle by cycle.

-- SIZES
-- Both flows map to the one bank. Feedback issues at cycle c, reads FB
-- and TX, and writes FB at c + FbDepth. A pop at c reads at c + 1 and
-- writes TX at c + 2.
const
  NumFlows: 2;
  OffMod: 16;
  Half: 8;
  PostMax: 1;           -- posted and granted bytes beyond snd_una
  FbDepth: 3;
  QueueDepth: 2;
  WbufDepth: 2;
  RewindMod: 4;
  SeqMod: 8;
  WaitBound: 3;
  TimedFlows: 0;        -- flows whose deadlines expire, 1 for the timer rules

-- RULE SET
-- Forwarding selects the later build that issues a same-flow event on the
-- next cycle. FlowRoom selects the rule of this build for FB write-buffer
-- room: a flow holds one entry from its first event in flight until its
-- buffered write drains, a write replaces the buffered write of its flow,
-- and an entry does not drain while an event of its flow is in flight.
-- Cleared, every event takes an entry of its own. Each Fix constant selects
-- the specification's rule (true) or the earlier rule that the review
-- showed to fail (false).
const
  Forwarding: false;
  FlowRoom: true;
  FixWoken: true;         -- a wake in the pipeline sets the woken flag
  FixDisarmMatch: true;   -- disarm only if the deadline is unchanged
  FixPending: true;       -- scanner skips an entry with a check pending
  FixCreditTimer: true;   -- idle check also needs no unacknowledged backlog
  FixBankHold: true;      -- a blocked event takes the bank after a cycle
  FixFbRoom: true;        -- issue counts FB writes in flight against room

type
  Flow: 0..NumFlows-1;
  Off: 0..OffMod-1;
  Dist: -Half..Half-1;
  RewindCnt: 0..RewindMod-1;
  Seq: 0..SeqMod-1;
  Stage: 1..FbDepth;
  QIdx: 0..QueueDepth-1;
  WIdx: 0..WbufDepth-1;
  EnvChoice: 0..3*NumFlows;         -- none, then POST, GRANT, ACK per flow
  FlowChoice: 0..NumFlows;          -- none, then flow + 1
  EvKind: enum { EvPost, EvGrant, EvAck, EvCheck };
  TimerReq: enum { TNone, TRefresh, TRearm, TDisarm };
  Action: enum { DoneSleep, DoneReinsert };

  FbWord: record
    una: Off;
    grant: Off;
    post: Off;
    rewind_cnt: RewindCnt;
    applied: Seq;       -- ghost: events applied
  end;

  TxWord: record
    nxt: Off;
    max: Off;
    rewind_cnt: RewindCnt;
  end;

  Event: record
    valid: boolean;
    kind: EvKind;
    flow: Flow;
    off: Off;
    fresh: boolean;     -- check: the deadline it carries is still current
    seq: Seq;           -- ghost: order of arrival within the flow
  end;

  FbEntry: record
    valid: boolean;
    flow: Flow;
    word: FbWord;
  end;

  TxEntry: record
    valid: boolean;
    flow: Flow;
    word: TxWord;
  end;

  FbStage: record
    valid: boolean;
    flow: Flow;
    word: FbWord;
    wake: boolean;
    treq: TimerReq;
    fresh: boolean;
  end;

  TxRead: record
    valid: boolean;
    flow: Flow;
  end;

  TxWrite: record
    valid: boolean;
    flow: Flow;
    word: TxWord;
    action: Action;
    arm: boolean;
  end;

  PacerCtx: record
    scheduled: boolean;
    in_pipe: boolean;
    woken: boolean;
    entries: 0..2;      -- ghost: list entries of this flow
  end;

  DeadlineCtx: record
    armed: boolean;
    pending: boolean;
  end;

var
  fb_ram: array [Flow] of FbWord;
  tx_ram: array [Flow] of TxWord;
  fb_wbuf: array [WIdx] of FbEntry;
  tx_wbuf: array [WIdx] of TxEntry;
  queue: array [QIdx] of Event;
  next_seq: array [Flow] of Seq;
  fb_stage: array [Stage] of FbStage;
  tx_read: TxRead;
  tx_write: TxWrite;
  pacer: array [Flow] of PacerCtx;
  deadline: array [Flow] of DeadlineCtx;
  hold: boolean;
  wait: 0..WaitBound+1;   -- ghost: cycles the oldest ready event waited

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

-- TABLE READS
-- A read returns the newest write buffer entry of the flow, else the RAM.
function WrittenFb(f: Flow): FbWord;
var w: FbWord;
begin
  w := fb_ram[f];
  for i: WIdx do
    if fb_wbuf[i].valid & fb_wbuf[i].flow = f then
      w := fb_wbuf[i].word;
    end;
  end;
  return w;
end;

function WrittenTx(f: Flow): TxWord;
var w: TxWord;
begin
  w := tx_ram[f];
  for i: WIdx do
    if tx_wbuf[i].valid & tx_wbuf[i].flow = f then
      w := tx_wbuf[i].word;
    end;
  end;
  return w;
end;

-- Forwarding takes the youngest result still in the feedback pipeline.
function ReadFb(f: Flow): FbWord;
var w: FbWord;
begin
  w := WrittenFb(f);
  if Forwarding then
    for k := FbDepth to 1 by -1 do
      if fb_stage[k].valid & fb_stage[k].flow = f then
        w := fb_stage[k].word;
      end;
    end;
  end;
  return w;
end;

function InFbPipe(f: Flow): boolean;
begin
  return exists k: Stage do fb_stage[k].valid & fb_stage[k].flow = f end;
end;

function FbCount(): 0..WbufDepth;
var n: 0..WbufDepth;
begin
  n := 0;
  for i: WIdx do
    if fb_wbuf[i].valid then
      n := n + 1;
    end;
  end;
  return n;
end;

function TxCount(): 0..WbufDepth;
var n: 0..WbufDepth;
begin
  n := 0;
  for i: WIdx do
    if tx_wbuf[i].valid then
      n := n + 1;
    end;
  end;
  return n;
end;

function FbBuffered(f: Flow): boolean;
begin
  return exists i: WIdx do fb_wbuf[i].valid & fb_wbuf[i].flow = f end;
end;

-- Flows that hold FB write-buffer room
function RoomHolders(): 0..NumFlows;
var n: 0..NumFlows;
begin
  n := 0;
  for f: Flow do
    if InFbPipe(f) | FbBuffered(f) then
      n := n + 1;
    end;
  end;
  return n;
end;

function FbInFlight(): 0..FbDepth;
var n: 0..FbDepth;
begin
  n := 0;
  for k: Stage do
    if fb_stage[k].valid then
      n := n + 1;
    end;
  end;
  return n;
end;

function QueueCount(): 0..QueueDepth;
var n: 0..QueueDepth;
begin
  n := 0;
  for i: QIdx do
    if queue[i].valid then
      n := n + 1;
    end;
  end;
  return n;
end;

-- FLOW CONDITIONS ON WRITTEN STATE
function TxNext(fb: FbWord; tx: TxWord): Off;
begin
  if fb.rewind_cnt != tx.rewind_cnt then
    return fb.una;
  end;
  return SeqMax(tx.nxt, fb.una);
end;

function CanSend(fb: FbWord; nxt: Off): boolean;
begin
  return SeqGt(fb.post, nxt) & !SeqGt(Add(nxt, 1), fb.grant);
end;

function Sendable(f: Flow): boolean;
var fb: FbWord;
begin
  fb := WrittenFb(f);
  return CanSend(fb, TxNext(fb, WrittenTx(f)));
end;

function InFlight(f: Flow): boolean;
var fb: FbWord;
var tx: TxWord;
begin
  fb := WrittenFb(f);
  tx := WrittenTx(f);
  return SeqGt(tx.max, fb.una);
end;

function ChecksInFlight(f: Flow): 0..QueueDepth+FbDepth;
var n: 0..QueueDepth+FbDepth;
begin
  n := 0;
  for i: QIdx do
    if queue[i].valid & queue[i].flow = f & queue[i].kind = EvCheck then
      n := n + 1;
    end;
  end;
  for k: Stage do
    if fb_stage[k].valid & fb_stage[k].flow = f
       & (fb_stage[k].treq = TRearm | fb_stage[k].treq = TDisarm) then
      n := n + 1;
    end;
  end;
  return n;
end;

-- ENVIRONMENT
-- POST and GRANT add one byte, ACK acknowledges the next byte sent.
function EnvFlow(e: EnvChoice): Flow;
begin
  return (e - 1) % NumFlows;
end;

function EnvKind(e: EnvChoice): EvKind;
var k: 0..2;
begin
  k := (e - 1) / NumFlows;
  if k = 0 then
    return EvPost;
  elsif k = 1 then
    return EvGrant;
  end;
  return EvAck;
end;

function EnvOffset(e: EnvChoice): Off;
var f: Flow;
var fb: FbWord;
begin
  f := EnvFlow(e);
  fb := WrittenFb(f);
  if EnvKind(e) = EvPost then
    return Add(fb.post, 1);
  elsif EnvKind(e) = EvGrant then
    return Add(fb.grant, 1);
  end;
  return Add(fb.una, 1);
end;

function EnvOk(e: EnvChoice): boolean;
var f: Flow;
var fb: FbWord;
var tx: TxWord;
begin
  if e = 0 then
    return true;
  end;
  if QueueCount() = QueueDepth then
    return false;
  end;
  f := EnvFlow(e);
  fb := WrittenFb(f);
  tx := WrittenTx(f);
  if EnvKind(e) = EvAck then
    return SeqGt(tx.max, fb.una);
  end;
  return Diff(EnvOffset(e), fb.una) <= PostMax;
end;

-- STAGE LOGIC
function TxDecide(f: Flow): TxWrite;
var fb: FbWord;
var tx: TxWord;
var r: TxWrite;
var was_idle: boolean;
begin
  fb := WrittenFb(f);
  tx := WrittenTx(f);
  was_idle := !SeqGt(tx.max, fb.una);
  tx.nxt := TxNext(fb, tx);
  tx.rewind_cnt := fb.rewind_cnt;
  r.valid := true;
  r.flow := f;
  r.arm := false;
  r.action := DoneSleep;
  if CanSend(fb, tx.nxt) then
    tx.nxt := Add(tx.nxt, 1);
    tx.max := SeqMax(tx.max, tx.nxt);
    r.arm := was_idle;
    if CanSend(fb, tx.nxt) then
      r.action := DoneReinsert;
    end;
  end;
  r.word := tx;
  return r;
end;

function FbApply(ev: Event): FbStage;
var fb: FbWord;
var tx: TxWord;
var r: FbStage;
var inflight: boolean;
var waiting: boolean;
begin
  fb := ReadFb(ev.flow);
  tx := WrittenTx(ev.flow);
  assert fb.applied = ev.seq "event applied out of order or over a lost update";
  r.valid := true;
  r.flow := ev.flow;
  r.wake := false;
  r.treq := TNone;
  r.fresh := ev.fresh;
  if ev.kind = EvPost then
    if SeqGt(ev.off, fb.post) then
      fb.post := ev.off;
      r.wake := true;
    end;
  elsif ev.kind = EvGrant then
    if SeqGt(ev.off, fb.grant) then
      fb.grant := ev.off;
      r.wake := true;
    end;
  elsif ev.kind = EvAck then
    assert !SeqGt(ev.off, tx.max) "ACK beyond snd_max";
    if SeqGt(ev.off, fb.una) then
      fb.una := ev.off;
      fb.grant := SeqMax(fb.grant, ev.off);
      r.wake := true;
      r.treq := TRefresh;
    end;
  else
    inflight := SeqGt(tx.max, fb.una);
    waiting := SeqGt(fb.post, fb.una);
    if inflight | (FixCreditTimer & waiting) then
      fb.rewind_cnt := (fb.rewind_cnt + 1) % RewindMod;
      r.wake := true;
      r.treq := TRearm;
    else
      r.treq := TDisarm;
    end;
  end;
  fb.applied := (fb.applied + 1) % SeqMod;
  r.word := fb;
  return r;
end;

-- Oldest event that passes no older event of its flow and meets the hazard
-- rule. QueueDepth means none.
function Candidate(): 0..QueueDepth;
var c: 0..QueueDepth;
var older: boolean;
begin
  c := QueueDepth;
  for i: QIdx do
    if c = QueueDepth & queue[i].valid then
      older := exists j: QIdx do j < i & queue[j].valid & queue[j].flow = queue[i].flow end;
      if !older & (Forwarding | !InFbPipe(queue[i].flow)) then
        c := i;
      end;
    end;
  end;
  return c;
end;

function FbRoom(f: Flow): boolean;
begin
  if FlowRoom then
    return InFbPipe(f) | FbBuffered(f) | RoomHolders() < WbufDepth;
  end;
  if FixFbRoom then
    return WbufDepth - FbCount() > FbInFlight();
  end;
  return FbCount() < WbufDepth;
end;

function PopOk(p: FlowChoice): boolean;
begin
  if p = 0 then
    return true;
  end;
  return pacer[p-1].entries > 0 & !hold
         & WbufDepth - TxCount() > (tx_read.valid ? 1 : 0) + (tx_write.valid ? 1 : 0);
end;

function ScanOk(s: FlowChoice; e: EnvChoice): boolean;
begin
  if s = 0 then
    return true;
  end;
  if s > TimedFlows then
    return false;
  end;
  return deadline[s-1].armed & (!deadline[s-1].pending | !FixPending)
         & QueueCount() + (e = 0 ? 0 : 1) < QueueDepth;
end;

-- WRITE BUFFERS
-- The RAM copy under a buffered write and an older buffered write of the
-- same flow can never be read again, so they are left undefined.
procedure PushFb(f: Flow; w: FbWord);
var placed: boolean;
begin
  placed := false;
  for i: WIdx do
    if fb_wbuf[i].valid & fb_wbuf[i].flow = f then
      if FlowRoom then
        fb_wbuf[i].word := w;
        placed := true;
      else
        undefine fb_wbuf[i].word;
      end;
    end;
  end;
  for i: WIdx do
    if !placed & !fb_wbuf[i].valid then
      fb_wbuf[i].valid := true;
      fb_wbuf[i].flow := f;
      fb_wbuf[i].word := w;
      placed := true;
    end;
  end;
  assert placed "FB write buffer overflow";
  undefine fb_ram[f];
end;

procedure PushTx(f: Flow; w: TxWord);
var placed: boolean;
begin
  placed := false;
  for i: WIdx do
    if tx_wbuf[i].valid & tx_wbuf[i].flow = f then
      undefine tx_wbuf[i].word;
    end;
  end;
  for i: WIdx do
    if !placed & !tx_wbuf[i].valid then
      tx_wbuf[i].valid := true;
      tx_wbuf[i].flow := f;
      tx_wbuf[i].word := w;
      placed := true;
    end;
  end;
  assert placed "TX write buffer overflow";
  undefine tx_ram[f];
end;

-- The FB buffer drains its first entry whose flow has no event in flight,
-- so a pinned entry does not hold back the others. The TX buffer drains in
-- age order.
procedure Drain();
var d: 0..WbufDepth;
begin
  d := WbufDepth;
  for i: WIdx do
    if d = WbufDepth & fb_wbuf[i].valid & !(FlowRoom & InFbPipe(fb_wbuf[i].flow)) then
      d := i;
    end;
  end;
  if d < WbufDepth then
    if !isundefined(fb_wbuf[d].word.una) then
      fb_ram[fb_wbuf[d].flow] := fb_wbuf[d].word;
    end;
    for i: 0..WbufDepth-2 do
      if i >= d then
        fb_wbuf[i] := fb_wbuf[i+1];
      end;
    end;
    undefine fb_wbuf[WbufDepth-1];
    fb_wbuf[WbufDepth-1].valid := false;
  end;
  if tx_wbuf[0].valid then
    if !isundefined(tx_wbuf[0].word.nxt) then
      tx_ram[tx_wbuf[0].flow] := tx_wbuf[0].word;
    end;
    for i: 0..WbufDepth-2 do
      tx_wbuf[i] := tx_wbuf[i+1];
    end;
    undefine tx_wbuf[WbufDepth-1];
    tx_wbuf[WbufDepth-1].valid := false;
  end;
end;

-- TIMER
procedure Restamp(f: Flow);
begin
  deadline[f].armed := true;
  for i: QIdx do
    if queue[i].valid & queue[i].flow = f & queue[i].kind = EvCheck then
      queue[i].fresh := false;
    end;
  end;
  for k: Stage do
    if fb_stage[k].valid & fb_stage[k].flow = f then
      fb_stage[k].fresh := false;
    end;
  end;
end;

-- CANONICAL FORM
-- Offsets of a flow are stored relative to its written snd_una, rewind
-- counts relative to its written TX count and the ghost order relative to
-- its written FB count. Every test in the model is unchanged by that.
procedure ShiftOff(var o: Off; c: Off);
begin
  if !isundefined(o) then
    o := (o + OffMod - c) % OffMod;
  end;
end;

procedure ShiftFb(var w: FbWord; c: Off; r: RewindCnt; a: Seq);
begin
  if !isundefined(w.una) then
    ShiftOff(w.una, c);
    ShiftOff(w.grant, c);
    ShiftOff(w.post, c);
    w.rewind_cnt := (w.rewind_cnt + RewindMod - r) % RewindMod;
    w.applied := (w.applied + SeqMod - a) % SeqMod;
  end;
end;

procedure ShiftTx(var w: TxWord; c: Off; r: RewindCnt);
begin
  if !isundefined(w.nxt) then
    ShiftOff(w.nxt, c);
    ShiftOff(w.max, c);
    w.rewind_cnt := (w.rewind_cnt + RewindMod - r) % RewindMod;
  end;
end;

procedure Normalize();
var c: Off;
var r: RewindCnt;
var a: Seq;
var fb: FbWord;
var tx: TxWord;
begin
  for f: Flow do
    fb := WrittenFb(f);
    tx := WrittenTx(f);
    c := fb.una;
    r := tx.rewind_cnt;
    a := fb.applied;
    ShiftFb(fb_ram[f], c, r, a);
    ShiftTx(tx_ram[f], c, r);
    for i: WIdx do
      if fb_wbuf[i].valid & fb_wbuf[i].flow = f then
        ShiftFb(fb_wbuf[i].word, c, r, a);
      end;
      if tx_wbuf[i].valid & tx_wbuf[i].flow = f then
        ShiftTx(tx_wbuf[i].word, c, r);
      end;
    end;
    for k: Stage do
      if fb_stage[k].valid & fb_stage[k].flow = f then
        ShiftFb(fb_stage[k].word, c, r, a);
      end;
    end;
    if tx_write.valid & tx_write.flow = f then
      ShiftTx(tx_write.word, c, r);
    end;
    for i: QIdx do
      if queue[i].valid & queue[i].flow = f then
        ShiftOff(queue[i].off, c);
        queue[i].seq := (queue[i].seq + SeqMod - a) % SeqMod;
      end;
    end;
    next_seq[f] := (next_seq[f] + SeqMod - a) % SeqMod;
  end;
end;

-- INITIAL STATE
startstate "reset"
begin
  for f: Flow do
    fb_ram[f].una := 0;
    fb_ram[f].grant := 0;
    fb_ram[f].post := 0;
    fb_ram[f].rewind_cnt := 0;
    fb_ram[f].applied := 0;
    tx_ram[f].nxt := 0;
    tx_ram[f].max := 0;
    tx_ram[f].rewind_cnt := 0;
    next_seq[f] := 0;
    pacer[f].scheduled := false;
    pacer[f].in_pipe := false;
    pacer[f].woken := false;
    pacer[f].entries := 0;
    deadline[f].armed := false;
    deadline[f].pending := false;
  end;
  for i: WIdx do
    undefine fb_wbuf[i];
    fb_wbuf[i].valid := false;
    undefine tx_wbuf[i];
    tx_wbuf[i].valid := false;
  end;
  for i: QIdx do
    undefine queue[i];
    queue[i].valid := false;
  end;
  for k: Stage do
    undefine fb_stage[k];
    fb_stage[k].valid := false;
  end;
  undefine tx_read;
  tx_read.valid := false;
  undefine tx_write;
  tx_write.valid := false;
  hold := false;
  wait := 0;
end;

-- ONE CLOCK CYCLE
-- e: feedback arriving, p: flow popped, s: flow whose deadline the
-- scanner finds expired.
ruleset e: EnvChoice; p: FlowChoice; s: FlowChoice do
  rule "cycle"
    EnvOk(e) & PopOk(p) & ScanOk(s, e)
  ==>
  var next_write: TxWrite;
  var next_stage: FbStage;
  var cand: 0..QueueDepth;
  var issued: boolean;
  var blocked: boolean;
  var wb: FbStage;
  var tw: TxWrite;
  var ev: Event;
  var woke: boolean;
  var placed: boolean;
  var arrival: Off;
  begin
    -- inputs sampled before anything changes
    if e > 0 then
      arrival := EnvOffset(e);
    end;

    -- transmit read and decision
    undefine next_write;
    next_write.valid := false;
    if tx_read.valid then
      next_write := TxDecide(tx_read.flow);
    end;

    -- feedback issue
    undefine next_stage;
    next_stage.valid := false;
    cand := Candidate();
    issued := false;
    blocked := false;
    if cand < QueueDepth then
      if !tx_read.valid & FbRoom(queue[cand].flow) then
        next_stage := FbApply(queue[cand]);
        issued := true;
        for i: QIdx do
          if i >= cand & i < QueueDepth - 1 then
            queue[i] := queue[i+1];
          end;
        end;
        undefine queue[QueueDepth-1];
        queue[QueueDepth-1].valid := false;
      else
        blocked := true;
      end;
    end;
    if blocked then
      wait := wait + 1;
    else
      wait := 0;
    end;
    assert wait <= WaitBound "feedback event starved of its bank";

    -- bank idle: write buffers drain
    if !tx_read.valid & !issued then
      Drain();
    end;

    -- write-backs
    wb := fb_stage[FbDepth];
    tw := tx_write;
    if wb.valid then
      PushFb(wb.flow, wb.word);
    end;
    if tw.valid then
      PushTx(tw.flow, tw.word);
    end;

    -- scanner
    if s > 0 then
      deadline[s-1].pending := true;
      ev.valid := true;
      ev.kind := EvCheck;
      ev.flow := s - 1;
      ev.off := 0;
      ev.fresh := true;
    end;

    -- timer requests, feedback first
    if wb.valid then
      if wb.treq = TRefresh then
        Restamp(wb.flow);
      elsif wb.treq = TRearm then
        Restamp(wb.flow);
        deadline[wb.flow].pending := false;
      elsif wb.treq = TDisarm then
        if wb.fresh | !FixDisarmMatch then
          deadline[wb.flow].armed := false;
        end;
        deadline[wb.flow].pending := false;
      end;
    end;
    if tw.valid & tw.arm then
      Restamp(tw.flow);
    end;

    -- a check created this cycle carries the deadline read before these writes
    if s > 0 then
      if (wb.valid & wb.flow = s - 1 & (wb.treq = TRefresh | wb.treq = TRearm))
         | (tw.valid & tw.arm & tw.flow = s - 1) then
        ev.fresh := false;
      end;
    end;

    -- pacer: pop, then wake and done resolved together
    if p > 0 then
      pacer[p-1].entries := pacer[p-1].entries - 1;
      pacer[p-1].in_pipe := true;
      pacer[p-1].woken := false;
    end;
    for f: Flow do
      woke := wb.valid & wb.wake & wb.flow = f;
      if tw.valid & tw.flow = f then
        pacer[f].in_pipe := false;
        if tw.action = DoneReinsert | pacer[f].woken | woke then
          pacer[f].entries := pacer[f].entries + 1;
        else
          pacer[f].scheduled := false;
        end;
        pacer[f].woken := false;
      elsif woke then
        if !pacer[f].scheduled then
          pacer[f].scheduled := true;
          pacer[f].entries := pacer[f].entries + 1;
        elsif pacer[f].in_pipe & !(p > 0 & p - 1 = f) & FixWoken then
          pacer[f].woken := true;
        end;
      end;
    end;

    -- arrivals: feedback first, then the check
    placed := e = 0;
    if e > 0 then
      for i: QIdx do
        if !queue[i].valid & !placed then
          queue[i].valid := true;
          queue[i].kind := EnvKind(e);
          queue[i].flow := EnvFlow(e);
          queue[i].off := arrival;
          queue[i].fresh := true;
          queue[i].seq := next_seq[EnvFlow(e)];
          next_seq[EnvFlow(e)] := (next_seq[EnvFlow(e)] + 1) % SeqMod;
          placed := true;
        end;
      end;
    end;
    if s > 0 then
      for i: QIdx do
        if !queue[i].valid & ev.valid then
          ev.seq := next_seq[s-1];
          next_seq[s-1] := (next_seq[s-1] + 1) % SeqMod;
          queue[i] := ev;
          ev.valid := false;
        end;
      end;
    end;

    -- advance
    for k := FbDepth to 2 by -1 do
      fb_stage[k] := fb_stage[k-1];
    end;
    fb_stage[1] := next_stage;
    tx_write := next_write;
    undefine tx_read;
    tx_read.valid := false;
    if p > 0 then
      tx_read.valid := true;
      tx_read.flow := p - 1;
    end;
    hold := blocked & FixBankHold;
    Normalize();
  end;
end;

-- PROPERTIES
invariant "no lost wakeup"
  forall f: Flow do Sendable(f) -> pacer[f].scheduled end;

invariant "no double listing"
  forall f: Flow do
    pacer[f].entries <= 1
    & ((pacer[f].entries = 1) = (pacer[f].scheduled & !pacer[f].in_pipe))
  end;

invariant "no lost timer"
  forall f: Flow do InFlight(f) -> (deadline[f].armed | ChecksInFlight(f) > 0) end;

invariant "one check per expiry"
  forall f: Flow do
    ChecksInFlight(f) <= 1 & (deadline[f].pending = (ChecksInFlight(f) = 1))
  end;
