// Per-flow transmit pipeline: context read, pacing and credit checks, decision, TX write and completion.
module rcc_tx_pipe
  import rcc_pkg::*;
#(
    parameter rcc_cfg_t Cfg = RccCfgFull,
    parameter type fb_ctx_t = rcc_fb_ctx_t,
    parameter type tx_ctx_t = rcc_tx_ctx_t,
    parameter type done_t = rcc_tx_done_t,
    parameter type dec_t = rcc_decision_t,
    parameter int unsigned ChooseLatency = 5
) (
    input logic clk,
    input logic rst_n,

    input rcc_glb_cfg_t                     glb_cfg_i,
    input rcc_cls_cfg_t [NumClassesMax-1:0] cls_cfg_i,
    input logic         [        TimeW-1:0] now_i,

    // Pop from the pacer, already granted by the class arbiter
    input logic               pop_valid_i,
    input logic [ ClassW-1:0] pop_cls_i,
    input logic [FlowIdW-1:0] pop_flow_i,
    input logic [   LenW-1:0] pop_debit_i,

    // Admission: bank and decision queue room
    input  logic [                       CtxBanks-1:0]      fb_bank_hold_i,
    input  logic [                       CtxBanks-1:0][2:0] tx_wbuf_free_i,
    output logic [                       CtxBanks-1:0]      bank_ok_o,
    input  logic [$clog2(Cfg.dec_queue_depth + 1)-1:0]      queue_count_i,
    output logic                                            room_o,

    // Context read and TX write
    output logic                  tx_rd_valid_o,
    output logic    [FlowIdW-1:0] tx_rd_flow_o,
    input  logic                  tx_rd_data_valid_i,
    input  fb_ctx_t               tx_rd_fb_i,
    input  tx_ctx_t               tx_rd_tx_i,
    output logic                  tx_wr_valid_o,
    output logic    [FlowIdW-1:0] tx_wr_flow_o,
    output tx_ctx_t               tx_wr_data_o,

    // Deficit refund: the pop was debited one MTU, the pass used len
    output logic              refund_valid_o,
    output logic [ClassW-1:0] refund_cls_o,
    output logic [  LenW-1:0] refund_o,

    // Path choice, answered ChooseLatency cycles after the request
    output logic                      choose_valid_o,
    output logic        [DestIdW-1:0] choose_dest_o,
    output logic        [  PathW-1:0] choose_cur_o,
    output rcc_policy_e               choose_policy_o,
    output logic                      choose_gap_o,
    input  logic                      choose_valid_i,
    input  logic        [  PathW-1:0] choose_path_i,
    input  logic                      choose_none_i,

    // Probe decisions from the path selector
    input  logic               probe_dec_valid_i,
    output logic               probe_dec_ready_o,
    input  logic [DestIdW-1:0] probe_dec_dest_i,
    input  logic [  PathW-1:0] probe_dec_path_i,

    // Timer arm with an absolute deadline
    output logic               timer_req_valid_o,
    output logic [FlowIdW-1:0] timer_req_flow_o,
    output logic [ StampW-1:0] timer_req_deadline_o,

    // Results
    output logic          push_valid_o,
    output dec_t          push_dec_o,
    output logic          done_valid_o,
    output done_t         done_o,
    output logic          unreach_o,
    output rcc_dec_stat_t dec_stat_o
);

  // STAGES
  // A pop in cycle 0 reads the context in cycle 1 and gets its data in
  // cycle 3. The outcome is known in cycle 7, which asks for a path. The
  // answer lands in cycle 12, and the TX write, decision push, refund, timer
  // arm and statistics leave in cycle 13, the completion in cycle 14. The
  // pipeline never stalls.
  localparam int unsigned StageRead = 1;
  localparam int unsigned StageData = StageRead + TxReadLatency;
  localparam int unsigned StageCtx = StageData + 1;
  localparam int unsigned StageDiff = StageCtx + 1;
  localparam int unsigned StageElig = StageDiff + 1;
  localparam int unsigned StageMake = StageElig + 1;
  localparam int unsigned StageEmit = StageMake + 1;
  localparam int unsigned StagePath = StageMake + ChooseLatency;
  localparam int unsigned StageWrite = StagePath + 1;
  localparam int unsigned StageDone = StageWrite + 1;

  localparam int unsigned QueueDepth = Cfg.dec_queue_depth;
  localparam int unsigned QueueCountW = $clog2(QueueDepth + 1);
  localparam int unsigned PendingW = $clog2(StageWrite + 1);
  localparam int unsigned BusyW = $clog2(StageWrite + 1);

  if (ChooseLatency < 2) begin : g_latency_check
    $error("rcc_tx_pipe: ChooseLatency %0d must be at least 2", ChooseLatency);
  end

  // Fixed-point widths: length times interval is Q30.24 cycles
  localparam int unsigned SplitW = 20;
  localparam int unsigned PartW = LenW + SplitW;
  localparam int unsigned ProdW = LenW + IntervalW;
  localparam int unsigned ProdIntW = ProdW - IntervalFracW;
  localparam int unsigned WideW = StampW + EligFracW;
  localparam int unsigned GapW = WideW + 2;
  localparam int unsigned LagW = StampW + 2;

  // Every spacing and lag bound is clamped to a quarter of the stamp range
  localparam logic [StampW-1:0] SpanClamp = StampW'(1) << (Cfg.stamp_w - 2);
  localparam logic [EligFracW-1:0] FracOnes = '1;

  typedef enum logic [2:0] {
    PassDiscard,
    PassWait,
    PassSleep,
    PassRts,
    PassData,
    PassUnreach
  } pass_e;

  // Spacing: the two partial products summed and clamped
  function automatic logic [ProdW-1:0] spacing(logic [PartW-1:0] part_lo,
                                               logic [PartW-1:0] part_hi);
    logic [ProdW-1:0]    sum;
    logic [ProdIntW-1:0] above;
    sum   = {part_hi + PartW'(part_lo[PartW-1:SplitW]), part_lo[SplitW-1:0]};
    above = sum[ProdW-1:IntervalFracW] & ~ProdIntW'(SpanClamp - StampW'(1));
    if (|above) begin
      sum = {ProdIntW'(SpanClamp), {IntervalFracW{1'b0}}};
    end
    return sum;
  endfunction

  // Credit test: limit - end is the unused room, and the end fits when it is
  // not later than the limit in serial order
  function automatic logic fits(logic [OffsetW-1:0] room);
    return !seq_gt('0, room);
  endfunction

  // STAGE REGISTERS
  typedef struct packed {
    logic [FlowIdW-1:0] flow;
    logic [ClassW-1:0]        pop_cls;
    logic [LenW-1:0]          debit;
    logic [CtxBankW-1:0]      bank;
  } slot_t;

  typedef struct packed {
    slot_t                 slot;
    logic [TimeW-1:0]      now;
    logic                  fb_valid;
    logic [GenW-1:0]       gen;
    logic [ClassW-1:0]     cls;
    logic [DestIdW-1:0]    dest;
    logic [PathW-1:0]      path;
    logic [ModeW-1:0]      mode;
    logic [PolicyW-1:0]    policy;
    logic [StampW-1:0]     rto;
    logic [OffsetW-1:0]    snd_una;
    logic [OffsetW-1:0]    grant_end;
    logic [OffsetW-1:0]    post_end;
    logic [OffsetW-1:0]    unsched_end;
    logic [OffsetW-1:0]    window;
    logic [IntervalW-1:0]  interval;
    logic [RewindCntW-1:0] rewind_cnt;
    logic [OffsetW-1:0]    nxt_sel;
    logic [OffsetW-1:0]    snd_max;
    logic [OffsetW-1:0]    demand_sent;
    logic [StampW-1:0]     elig;
    logic [EligFracW-1:0]  elig_frac;
    logic [LenW-1:0]       last_len;
    logic [PathW-1:0]      tx_path;
    logic [StampW-1:0]     last_send;
    logic [StampW-1:0]     idle_since;
  } ctx_t;

  typedef struct packed {
    slot_t                 slot;
    logic [TimeW-1:0]      now;
    logic                  fb_valid;
    logic [GenW-1:0]       gen;
    logic [ClassW-1:0]     cls;
    logic [DestIdW-1:0]    dest;
    logic [PathW-1:0]      path;
    logic                  use_grant;
    logic                  use_window;
    logic [PolicyW-1:0]    policy;
    logic                  gap;
    logic [StampW-1:0]     rto;
    logic [OffsetW-1:0]    snd_nxt;
    logic                  idle;
    logic [OffsetW-1:0]    post_end;
    logic [OffsetW-1:0]    grant_end;
    logic [OffsetW-1:0]    window_end;
    logic [OffsetW-1:0]    unsched_end;
    logic [IntervalW-1:0]  interval;
    logic [RewindCntW-1:0] rewind_cnt;
    logic [StampW-1:0]     since_elig;
    logic [StampW-1:0]     lag_limit;
    logic [PartW-1:0]      part_lo;
    logic [PartW-1:0]      part_hi;
    logic                  rts_want;
    logic                  post_above_max;
    logic                  fits_grant_post;
    logic                  fits_window_post;
    logic                  fits_unsched_post;
    logic [OffsetW-1:0]    snd_max;
    logic [StampW-1:0]     elig;
    logic [EligFracW-1:0]  elig_frac;
    logic [LenW-1:0]       last_len;
    logic [PathW-1:0]      tx_path;
    logic [StampW-1:0]     last_send;
    logic [StampW-1:0]     idle_since;
  } diff_t;

  typedef struct packed {
    slot_t                 slot;
    logic [TimeW-1:0]      now;
    logic                  fb_valid;
    logic [GenW-1:0]       gen;
    logic [ClassW-1:0]     cls;
    logic [DestIdW-1:0]    dest;
    logic [PathW-1:0]      path;
    logic                  use_grant;
    logic                  use_window;
    logic [PolicyW-1:0]    policy;
    logic                  gap;
    logic [StampW-1:0]     deadline;
    logic [OffsetW-1:0]    snd_nxt;
    logic                  idle;
    logic [OffsetW-1:0]    post_end;
    logic [OffsetW-1:0]    grant_end;          // credit assertion only
    logic [OffsetW-1:0]    window_end;         // credit assertion only
    logic [IntervalW-1:0]  interval;
    logic [RewindCntW-1:0] rewind_cnt;
    logic [StampW-1:0]     since_elig;
    logic [LagW-1:0]       lag_edge;
    logic [ProdW-1:0]      prod;
    logic [LenW-1:0]       len;
    logic                  has_backlog;
    logic                  full;
    logic                  more;
    logic                  full_two;
    logic                  rts_want;
    logic                  fits_grant_one;
    logic                  fits_grant_two;
    logic                  fits_grant_post;
    logic                  fits_window_one;
    logic                  fits_window_two;
    logic                  fits_window_post;
    logic                  fits_unsched_one;
    logic                  fits_unsched_post;
    logic [OffsetW-1:0]    end_one;
    logic                  one_above_max;
    logic                  post_above_max;
    logic [OffsetW-1:0]    snd_max;
    logic [StampW-1:0]     elig;
    logic [EligFracW-1:0]  elig_frac;
    logic [LenW-1:0]       last_len;
    logic [PathW-1:0]      tx_path;
    logic [StampW-1:0]     last_send;
    logic [StampW-1:0]     idle_since;
  } elig_t;

  typedef struct packed {
    slot_t                 slot;
    logic [TimeW-1:0]      now;
    pass_e                 pass;
    logic [LenW-1:0]       refund;
    logic                  another;
    logic [PolicyW-1:0]    policy;
    logic                  gap;
    logic [StampW-1:0]     deadline;
    logic                  arm_wait;
    logic [GenW-1:0]       gen;
    logic [ClassW-1:0]     cls;
    logic [DestIdW-1:0]    dest;
    logic [PathW-1:0]      path;
    logic [OffsetW-1:0]    post_end;
    logic [RewindCntW-1:0] rewind_cnt;
    logic                  lag;
    logic [WideW-1:0]      next_elig;
    logic [StampW-1:0]     wait_time;
    logic [PartW-1:0]      part_lo;
    logic [PartW-1:0]      part_hi;
    logic [OffsetW-1:0]    seq;
    logic [OffsetW-1:0]    snd_nxt_new;
    logic [OffsetW-1:0]    snd_max_new;
    logic [LenW-1:0]       len;
    logic                  unsched;
    logic                  idle;
    logic [StampW-1:0]     elig;
    logic [EligFracW-1:0]  elig_frac;
    logic [LenW-1:0]       last_len;
    logic [PathW-1:0]      tx_path;
    logic [StampW-1:0]     last_send;
    logic [StampW-1:0]     idle_since;
  } make_t;

  typedef struct packed {
    slot_t             slot;
    pass_e             pass;
    logic [LenW-1:0]   refund;
    logic              another;
    logic              ask;
    logic              idle;
    logic              arm_wait;
    logic [StampW-1:0] deadline;
    logic [StampW-1:0] retry_time;
    logic [ClassW-1:0] cls;
    logic [StampW-1:0] now;
    logic [WideW-1:0]  elig_new;
    logic [WideW-1:0]  elig_ahead;
    logic [ProdW-1:0]  prod;
    logic [StampW-1:0] wait_time;
    tx_ctx_t           tx;
    dec_t              dec;
  } emit_t;

  logic  [StageDone:StageRead] live_q;
  slot_t                       read_q;
  slot_t                       wait_q;
  slot_t                       data_q;
  ctx_t                        ctx_q;
  diff_t                       diff_q;
  elig_t                       elig_q;
  make_t                       make_q;
  emit_t [StagePath:StageEmit] hold_q;
  emit_t                       path_q;
  emit_t                       write_q;
  done_t                       done_q;

  slot_t                       read_d;
  slot_t                       read_slot;
  ctx_t                        ctx_d;
  diff_t                       diff_d;
  elig_t                       elig_d;
  make_t                       make_d;
  emit_t                       emit_d;
  emit_t                       write_d;
  done_t                       done_d;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= '0;
    end else begin
      live_q <= {live_q[StageDone-1:StageRead], pop_valid_i};
    end
  end

  always_ff @(posedge clk) begin
    read_q  <= read_d;
    wait_q  <= read_slot;
    data_q  <= wait_q;
    ctx_q   <= ctx_d;
    diff_q  <= diff_d;
    elig_q  <= elig_d;
    make_q  <= make_d;
    hold_q  <= {hold_q[StagePath-1:StageEmit], emit_d};
    write_q <= write_d;
    done_q  <= done_d;
  end

  assign path_q = hold_q[StagePath];

  // POP AND READ REQUEST
  // The bank is filled in one stage later, from the flow flop, to keep the
  // XOR fold off the pop path.
  always_comb begin
    read_d         = '0;
    read_d.flow    = pop_flow_i;
    read_d.pop_cls = pop_cls_i;
    read_d.debit   = pop_debit_i;
  end

  always_comb begin
    read_slot      = read_q;
    read_slot.bank = bank_of(read_q.flow);
  end

  assign tx_rd_valid_o = live_q[StageRead];
  assign tx_rd_flow_o  = read_q.flow;

  // ADMISSION
  // A pop holds a TX write buffer entry of its bank from the pop until its
  // write slot, whether or not it writes. The write buffer counts a write
  // from the cycle after it is presented, which is when it leaves here.
  logic [CtxBanks-1:0]            read_hit;
  logic [CtxBanks-1:0]            retire_hit;
  logic [CtxBanks-1:0][BusyW-1:0] bank_busy_q;
  logic [CtxBanks-1:0][BusyW-1:0] bank_busy;
  logic [PendingW-1:0]            pending;

  always_comb begin
    for (int b = 0; b < CtxBanks; b++) begin
      read_hit[b]   = live_q[StageRead] && (read_slot.bank == CtxBankW'(b));
      retire_hit[b] = live_q[StageWrite] && (write_q.slot.bank == CtxBankW'(b));
      bank_busy[b]  = bank_busy_q[b] + BusyW'(read_hit[b]);
      bank_ok_o[b]  = !fb_bank_hold_i[b] && (BusyW'(tx_wbuf_free_i[b]) > bank_busy[b]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_busy_q <= '0;
    end else begin
      for (int b = 0; b < CtxBanks; b++) begin
        bank_busy_q[b] <= bank_busy[b] - BusyW'(retire_hit[b]);
      end
    end
  end

  always_comb begin
    pending = '0;
    for (int s = StageRead; s <= StageWrite; s++) begin
      pending = pending + PendingW'(live_q[s]);
    end
  end

  assign room_o = (QueueCountW + 1)'(pending) + (QueueCountW + 1)'(queue_count_i)
      < (QueueCountW + 1)'(QueueDepth);

  // CONTEXT CAPTURE
  // A TX word of another generation is replaced by a fresh one. A pending
  // rewind is taken once, by copying the count on the next write.
  fb_ctx_t fb_in;
  tx_ctx_t tx_in;
  logic    fresh;
  logic    rewind;

  assign fb_in  = tx_rd_fb_i;
  assign tx_in  = tx_rd_tx_i;
  assign fresh  = tx_in.gen != fb_in.gen;
  assign rewind = !fresh && (fb_in.rewind_cnt != tx_in.rewind_cnt);

  always_comb begin
    ctx_d             = '0;
    ctx_d.slot        = data_q;
    ctx_d.now         = now_i;
    ctx_d.fb_valid    = fb_in.valid;
    ctx_d.gen         = fb_in.gen;
    ctx_d.cls         = fb_in.cls;
    ctx_d.dest        = fb_in.dest;
    ctx_d.path        = fb_in.path;
    ctx_d.mode        = fb_in.mode;
    ctx_d.policy      = fb_in.policy;
    ctx_d.rto         = fb_in.rto;
    ctx_d.snd_una     = fb_in.snd_una;
    ctx_d.grant_end   = fb_in.grant_end;
    ctx_d.post_end    = fb_in.post_end;
    ctx_d.unsched_end = fb_in.unsched_end;
    ctx_d.window      = fb_in.window;
    ctx_d.interval    = fb_in.interval;
    ctx_d.rewind_cnt  = fb_in.rewind_cnt;
    if (fresh) begin
      ctx_d.nxt_sel     = fb_in.snd_una;
      ctx_d.snd_max     = fb_in.snd_una;
      ctx_d.demand_sent = fb_in.snd_una;
      ctx_d.elig        = now_i[StampW-1:0];
      ctx_d.elig_frac   = '0;
      ctx_d.last_len    = '0;
      ctx_d.tx_path     = fb_in.path;
      ctx_d.last_send   = now_i[StampW-1:0];
      ctx_d.idle_since  = now_i[StampW-1:0];
    end else begin
      ctx_d.nxt_sel     = rewind ? fb_in.rewind_off : tx_in.snd_nxt;
      ctx_d.snd_max     = tx_in.snd_max;
      ctx_d.demand_sent = tx_in.demand_sent;
      ctx_d.elig        = tx_in.elig;
      ctx_d.elig_frac   = tx_in.elig_frac;
      ctx_d.last_len    = tx_in.last_len;
      ctx_d.tx_path     = tx_in.path;
      ctx_d.last_send   = tx_in.last_send;
      ctx_d.idle_since  = tx_in.idle_since;
    end
  end

  // STEP 1: RAISE SND_NXT, ELAPSED TIME, FIRST MULTIPLY
  // The effective RTO is the stored one clamped to the class limits, so a
  // flow with no RTT sample yet (rto 0) gets the minimum.
  rcc_cls_cfg_t               ctx_cls_cfg;
  logic         [  ModeW-1:0] ctx_mode;
  logic         [PolicyW-1:0] ctx_policy;
  logic         [OffsetW-1:0] window_end;
  logic         [ StampW-1:0] rto_low;

  always_comb begin
    ctx_cls_cfg = cls_cfg_i[ctx_q.cls];
    ctx_mode    = ctx_q.mode;
    if (ctx_mode == ModeClass) begin
      ctx_mode = (ctx_cls_cfg.mode == ModeClass) ? ModePull : ctx_cls_cfg.mode;
    end
    ctx_policy = ctx_q.policy;
    if (ctx_policy == PolicyClass) begin
      ctx_policy = (ctx_cls_cfg.policy == PolicyClass) ? PolicyFixed : ctx_cls_cfg.policy;
    end
    window_end = ctx_q.snd_una + ctx_q.window;
    rto_low    = (ctx_q.rto > ctx_cls_cfg.rto_min) ? ctx_q.rto : ctx_cls_cfg.rto_min;
  end

  always_comb begin
    diff_d = '0;
    diff_d.slot = ctx_q.slot;
    diff_d.now = ctx_q.now;
    diff_d.fb_valid = ctx_q.fb_valid;
    diff_d.gen = ctx_q.gen;
    diff_d.cls = ctx_q.cls;
    diff_d.dest = ctx_q.dest;
    diff_d.path = ctx_q.path;
    diff_d.use_grant = (ctx_mode == ModePull) || (ctx_mode == ModeHybrid);
    diff_d.use_window = (ctx_mode == ModeSender) || (ctx_mode == ModeHybrid);
    diff_d.policy = ctx_policy;
    diff_d.gap = elapsed(ctx_q.now[StampW-1:0], ctx_q.last_send, Cfg.stamp_w) >
        glb_cfg_i.flowlet_gap;
    diff_d.rto = (rto_low < ctx_cls_cfg.rto_max) ? rto_low : ctx_cls_cfg.rto_max;
    diff_d.snd_nxt = seq_max(ctx_q.nxt_sel, ctx_q.snd_una);
    diff_d.idle = !seq_gt(ctx_q.snd_max, ctx_q.snd_una);
    diff_d.post_end = ctx_q.post_end;
    diff_d.grant_end = ctx_q.grant_end;
    diff_d.window_end = window_end;
    diff_d.unsched_end = ctx_q.unsched_end;
    diff_d.interval = ctx_q.interval;
    diff_d.rewind_cnt = ctx_q.rewind_cnt;
    diff_d.since_elig = elapsed(ctx_q.now[StampW-1:0], ctx_q.elig, Cfg.stamp_w);
    diff_d.lag_limit = (ctx_cls_cfg.max_lag > SpanClamp) ? SpanClamp : ctx_cls_cfg.max_lag;
    diff_d.part_lo = PartW'(ctx_q.last_len) * PartW'(ctx_q.interval[SplitW-1:0]);
    diff_d.part_hi = PartW'(ctx_q.last_len) * PartW'(ctx_q.interval[IntervalW-1:SplitW]);
    diff_d.rts_want = seq_gt(ctx_q.post_end, ctx_q.demand_sent);
    diff_d.post_above_max = seq_gt(ctx_q.post_end, ctx_q.snd_max);
    diff_d.fits_grant_post = fits(ctx_q.grant_end - ctx_q.post_end);
    diff_d.fits_window_post = fits(window_end - ctx_q.post_end);
    diff_d.fits_unsched_post = fits(ctx_q.unsched_end - ctx_q.post_end);
    diff_d.snd_max = ctx_q.snd_max;
    diff_d.elig = ctx_q.elig;
    diff_d.elig_frac = ctx_q.elig_frac;
    diff_d.last_len = ctx_q.last_len;
    diff_d.tx_path = ctx_q.tx_path;
    diff_d.last_send = ctx_q.last_send;
    diff_d.idle_since = ctx_q.idle_since;
  end

  // STEP 2: BACKLOG, LENGTH AND CREDIT OFFSETS
  // The MTU is the one the pop was debited with, so the refund is never
  // negative. Every credit test is done against both possible ends of this packet
  // (one MTU on, or post_end) and of the next one, so the length choice
  // later is only a select.
  logic [OffsetW-1:0] mtu;
  logic [OffsetW-1:0] mtu_two;
  logic [OffsetW-1:0] backlog;
  logic [OffsetW-1:0] over_one;
  logic [OffsetW-1:0] over_two;
  logic [OffsetW-1:0] one_vs_max;
  logic               has_backlog;
  logic               full;
  logic               more;

  always_comb begin
    mtu         = OffsetW'(diff_q.slot.debit);
    mtu_two     = mtu << 1;
    backlog     = diff_q.post_end - diff_q.snd_nxt;
    over_one    = backlog - mtu;
    over_two    = backlog - mtu_two;
    one_vs_max  = diff_q.snd_nxt + mtu - diff_q.snd_max;
    has_backlog = (backlog != '0) && !backlog[OffsetW-1];
    full        = has_backlog && !over_one[OffsetW-1];
    more        = full && (over_one != '0);
  end

  always_comb begin
    elig_d                   = '0;
    elig_d.slot              = diff_q.slot;
    elig_d.now               = diff_q.now;
    elig_d.fb_valid          = diff_q.fb_valid;
    elig_d.gen               = diff_q.gen;
    elig_d.cls               = diff_q.cls;
    elig_d.dest              = diff_q.dest;
    elig_d.path              = diff_q.path;
    elig_d.use_grant         = diff_q.use_grant;
    elig_d.use_window        = diff_q.use_window;
    elig_d.policy            = diff_q.policy;
    elig_d.gap               = diff_q.gap;
    elig_d.deadline          = diff_q.now[StampW-1:0] + diff_q.rto;
    elig_d.snd_nxt           = diff_q.snd_nxt;
    elig_d.idle              = diff_q.idle;
    elig_d.post_end          = diff_q.post_end;
    elig_d.grant_end         = diff_q.grant_end;
    elig_d.window_end        = diff_q.window_end;
    elig_d.interval          = diff_q.interval;
    elig_d.rewind_cnt        = diff_q.rewind_cnt;
    elig_d.since_elig        = diff_q.since_elig;
    elig_d.lag_edge          = LagW'(diff_q.since_elig) - LagW'(diff_q.lag_limit) - LagW'(1);
    elig_d.prod              = spacing(diff_q.part_lo, diff_q.part_hi);
    elig_d.len               = full ? diff_q.slot.debit : (has_backlog ? LenW'(backlog) : '0);
    elig_d.has_backlog       = has_backlog;
    elig_d.full              = full;
    elig_d.more              = more;
    elig_d.full_two          = more && !over_two[OffsetW-1];
    elig_d.rts_want          = diff_q.rts_want;
    elig_d.fits_grant_one    = fits(diff_q.grant_end - diff_q.snd_nxt - mtu);
    elig_d.fits_grant_two    = fits(diff_q.grant_end - diff_q.snd_nxt - mtu_two);
    elig_d.fits_grant_post   = diff_q.fits_grant_post;
    elig_d.fits_window_one   = fits(diff_q.window_end - diff_q.snd_nxt - mtu);
    elig_d.fits_window_two   = fits(diff_q.window_end - diff_q.snd_nxt - mtu_two);
    elig_d.fits_window_post  = diff_q.fits_window_post;
    elig_d.fits_unsched_one  = fits(diff_q.unsched_end - diff_q.snd_nxt - mtu);
    elig_d.fits_unsched_post = diff_q.fits_unsched_post;
    elig_d.end_one           = diff_q.snd_nxt + mtu;
    elig_d.one_above_max     = (one_vs_max != '0) && !one_vs_max[OffsetW-1];
    elig_d.post_above_max    = diff_q.post_above_max;
    elig_d.snd_max           = diff_q.snd_max;
    elig_d.elig              = diff_q.elig;
    elig_d.elig_frac         = diff_q.elig_frac;
    elig_d.last_len          = diff_q.last_len;
    elig_d.tx_path           = diff_q.tx_path;
    elig_d.last_send         = diff_q.last_send;
    elig_d.idle_since        = diff_q.idle_since;
  end

  // STEP 3: ELIGIBILITY, LAG AND THE PASS OUTCOME
  // Eligible when the time since the last eligible time covers the fraction
  // plus the spacing. Lag restart when it exceeds that by more than the class
  // maximum lag, tested as since - limit - 1 >= floor(frac + spacing).
  logic  [  WideW-1:0] elig_wide;
  logic  [   GapW-1:0] elig_gap;
  logic  [   GapW-1:0] lag_gap;
  logic  [  WideW-1:0] wait_sum;
  logic                eligible;
  logic                credited;
  logic                next_credited;
  pass_e               pass;
  logic  [OffsetW-1:0] snd_end;
  logic                end_above_max;

  always_comb begin
    elig_wide = {elig_q.elig, elig_q.elig_frac};
    elig_gap  = {2'b00, elig_q.since_elig, {EligFracW{1'b0}}} - GapW'(elig_q.elig_frac)
        - GapW'(elig_q.prod);
    lag_gap = {elig_q.lag_edge, FracOnes} - GapW'(elig_q.elig_frac) - GapW'(elig_q.prod);
    wait_sum = elig_wide + WideW'(elig_q.prod) + WideW'(FracOnes);
    eligible = !elig_gap[GapW-1];

    credited =
        (!elig_q.use_grant || (elig_q.full ? elig_q.fits_grant_one : elig_q.fits_grant_post))
        && (!elig_q.use_window
            || (elig_q.full ? elig_q.fits_window_one : elig_q.fits_window_post));
    next_credited =
        (!elig_q.use_grant || (elig_q.full_two ? elig_q.fits_grant_two : elig_q.fits_grant_post))
        && (!elig_q.use_window
            || (elig_q.full_two ? elig_q.fits_window_two : elig_q.fits_window_post));

    if (!elig_q.fb_valid) begin
      pass = PassDiscard;
    end else if (!eligible) begin
      pass = PassWait;
    end else if (!elig_q.has_backlog) begin
      pass = PassSleep;
    end else if (credited) begin
      pass = PassData;
    end else if (elig_q.use_grant && elig_q.rts_want) begin
      pass = PassRts;
    end else begin
      pass = PassSleep;
    end

    snd_end       = elig_q.full ? elig_q.end_one : elig_q.post_end;
    end_above_max = elig_q.full ? elig_q.one_above_max : elig_q.post_above_max;
  end

  always_comb begin
    make_d = '0;
    make_d.slot = elig_q.slot;
    make_d.now = elig_q.now;
    make_d.pass = pass;
    make_d.refund = (pass == PassData) ? elig_q.slot.debit - elig_q.len : elig_q.slot.debit;
    make_d.another = elig_q.more && next_credited;
    make_d.policy = elig_q.policy;
    make_d.gap = elig_q.gap;
    make_d.deadline = elig_q.deadline;
    make_d.arm_wait    = elig_q.use_grant && elig_q.has_backlog
        && ((pass == PassRts) || (pass == PassSleep));
    make_d.gen = elig_q.gen;
    make_d.cls = elig_q.fb_valid ? elig_q.cls : elig_q.slot.pop_cls;
    make_d.dest = elig_q.dest;
    make_d.path = elig_q.path;
    make_d.post_end = elig_q.post_end;
    make_d.rewind_cnt = elig_q.rewind_cnt;
    make_d.lag = !lag_gap[GapW-1];
    make_d.next_elig = elig_wide + WideW'(elig_q.prod);
    make_d.wait_time = wait_sum[WideW-1:EligFracW];
    make_d.part_lo = PartW'(elig_q.len) * PartW'(elig_q.interval[SplitW-1:0]);
    make_d.part_hi = PartW'(elig_q.len) * PartW'(elig_q.interval[IntervalW-1:SplitW]);
    make_d.seq = elig_q.snd_nxt;
    make_d.snd_nxt_new = (pass == PassData) ? snd_end : elig_q.snd_nxt;
    make_d.snd_max_new = (pass == PassData) && end_above_max ? snd_end : elig_q.snd_max;
    make_d.len = elig_q.len;
    make_d.unsched = elig_q.full ? elig_q.fits_unsched_one : elig_q.fits_unsched_post;
    make_d.idle = elig_q.idle;
    make_d.elig = elig_q.elig;
    make_d.elig_frac = elig_q.elig_frac;
    make_d.last_len = elig_q.last_len;
    make_d.tx_path = elig_q.tx_path;
    make_d.last_send = elig_q.last_send;
    make_d.idle_since = elig_q.idle_since;
  end

  // STEP 4: DECISION AND TX WORD
  // A data decision goes out on the programmed path here. When the policy
  // asks for a choice, the answer replaces it at the path stage.
  logic              make_data;
  logic [ WideW-1:0] elig_new;
  logic [ WideW-1:0] now_wide;
  logic [StampW-1:0] retry_gap;

  assign make_data = make_q.pass == PassData;
  assign now_wide  = {make_q.now[StampW-1:0], {EligFracW{1'b0}}};
  assign elig_new  = make_q.lag ? now_wide : make_q.next_elig;
  assign retry_gap = (glb_cfg_i.unreach_retry > SpanClamp) ? SpanClamp : glb_cfg_i.unreach_retry;

  always_comb begin
    emit_d = '0;
    emit_d.slot = make_q.slot;
    emit_d.pass = make_q.pass;
    emit_d.refund = make_q.refund;
    emit_d.another = make_q.another;
    emit_d.ask = make_q.policy != PolicyFixed;
    emit_d.idle = make_q.idle;
    emit_d.arm_wait = make_q.arm_wait;
    emit_d.deadline = make_q.deadline;
    emit_d.retry_time = make_q.now[StampW-1:0] + retry_gap;
    emit_d.cls = make_q.cls;
    emit_d.now = make_q.now[StampW-1:0];
    emit_d.elig_new = elig_new;
    emit_d.elig_ahead = make_q.lag ? '0 : make_q.next_elig - now_wide;
    emit_d.prod = spacing(make_q.part_lo, make_q.part_hi);
    emit_d.wait_time = make_q.wait_time;

    emit_d.tx.gen = make_q.gen;
    emit_d.tx.busy = 1'b1;
    emit_d.tx.snd_nxt = make_q.snd_nxt_new;
    emit_d.tx.snd_max = make_q.snd_max_new;
    emit_d.tx.demand_sent = make_q.post_end;
    emit_d.tx.rewind_cnt = make_q.rewind_cnt;
    if (make_data) begin
      emit_d.tx.elig       = elig_new[WideW-1:EligFracW];
      emit_d.tx.elig_frac  = elig_new[EligFracW-1:0];
      emit_d.tx.last_len   = make_q.len;
      emit_d.tx.path       = make_q.path;
      emit_d.tx.last_send  = make_q.now[StampW-1:0];
      emit_d.tx.idle_since = make_q.idle ? make_q.now[StampW-1:0] : make_q.idle_since;
    end else begin
      emit_d.tx.elig       = make_q.elig;
      emit_d.tx.elig_frac  = make_q.elig_frac;
      emit_d.tx.last_len   = make_q.last_len;
      emit_d.tx.path       = make_q.tx_path;
      emit_d.tx.last_send  = make_q.last_send;
      emit_d.tx.idle_since = make_q.idle_since;
    end

    emit_d.dec.ts      = make_q.now;
    emit_d.dec.demand  = make_q.post_end;
    emit_d.dec.seq     = make_q.seq;
    emit_d.dec.dest    = make_q.dest;
    emit_d.dec.flow    = make_q.slot.flow;
    emit_d.dec.len     = make_data ? 16'(make_q.len) : '0;
    emit_d.dec.gen     = make_q.gen;
    emit_d.dec.path    = make_data ? make_q.path : make_q.tx_path;
    emit_d.dec.cls     = make_q.cls;
    emit_d.dec.unsched = make_data && make_q.unsched;
    emit_d.dec.kind    = make_data ? DecData : DecRts;
    emit_d.dec.valid   = 1'b1;
  end

  // Path request, from the outcome flops
  assign choose_valid_o  = live_q[StageMake] && make_data && (make_q.policy != PolicyFixed);
  assign choose_dest_o   = make_q.dest;
  assign choose_cur_o    = make_q.tx_path;
  assign choose_policy_o = rcc_policy_e'(make_q.policy);
  assign choose_gap_o    = make_q.gap;

  // STEP 5: PATH ANSWER
  // With no path up, the pass ends like a pass without a decision and the
  // flow is listed again after the retry time.
  logic path_asked;

  assign path_asked = live_q[StagePath] && (path_q.pass == PassData) && path_q.ask;

  always_comb begin
    write_d = path_q;
    if (path_asked) begin
      write_d.dec.path = choose_path_i;
      write_d.tx.path  = choose_path_i;
      if (choose_none_i) begin
        write_d.pass   = PassUnreach;
        write_d.refund = path_q.slot.debit;
      end
    end
  end

  // STEP 6: WRITE, PUSH, REFUND, ARM AND THE NEXT TIME
  // The pacer gets a time no earlier than the decision time and at most a
  // quarter of the stamp range after it, so it can tell past from future
  // modulo the stamp width. A pass that found the flow eligible and sent
  // nothing reports the decision time itself.
  logic             write_dec;
  logic             dec_push;
  logic             probe_take;
  dec_t             probe_dec;
  logic [WideW-1:0] next_sum;
  logic [WideW-1:0] next_ahead;

  assign write_dec = (write_q.pass == PassData) || (write_q.pass == PassRts);
  assign dec_push = live_q[StageWrite] && write_dec;
  assign tx_wr_valid_o = dec_push;
  assign tx_wr_flow_o = write_q.slot.flow;
  assign tx_wr_data_o = write_q.tx;

  // Deficit refund: the pop was debited one MTU
  assign refund_valid_o = live_q[StageWrite];
  assign refund_cls_o = write_q.slot.pop_cls;
  assign refund_o = write_q.refund;

  // A flow leaving idle, or waiting uncredited with backlog, arms its timer
  assign timer_req_valid_o = live_q[StageWrite]
      && (((write_q.pass == PassData) && write_q.idle) || write_q.arm_wait);
  assign timer_req_flow_o = write_q.slot.flow;
  assign timer_req_deadline_o = write_q.deadline;

  assign unreach_o = live_q[StageWrite] && (write_q.pass == PassUnreach);

  // Probe decisions take a free push slot. They leave room for this cycle's
  // pop on top of every pass in flight, so the pop check needs no probe term.
  assign probe_dec_ready_o = !dec_push
      && ((QueueCountW + 1)'(pending) + (QueueCountW + 1)'(queue_count_i) + (QueueCountW + 1)'(2)
          <= (QueueCountW + 1)'(QueueDepth));
  assign probe_take = probe_dec_valid_i && probe_dec_ready_o;

  always_comb begin
    probe_dec       = '0;
    probe_dec.ts    = now_i;
    probe_dec.dest  = probe_dec_dest_i;
    probe_dec.path  = probe_dec_path_i;
    probe_dec.kind  = DecProbe;
    probe_dec.valid = 1'b1;
  end

  assign push_valid_o = dec_push || probe_take;
  assign push_dec_o   = dec_push ? write_q.dec : probe_dec;

  always_comb begin
    dec_stat_o       = '0;
    dec_stat_o.valid = push_valid_o;
    dec_stat_o.cls   = push_dec_o.cls;
    dec_stat_o.len   = LenW'(push_dec_o.len);
    dec_stat_o.kind  = push_dec_o.kind;
  end

  always_comb begin
    next_sum         = write_q.elig_new + WideW'(write_q.prod) + WideW'(FracOnes);
    next_ahead       = write_q.elig_ahead + WideW'(write_q.prod) + WideW'(FracOnes);
    done_d           = '0;
    done_d.flow      = write_q.slot.flow;
    done_d.cls       = write_q.cls;
    done_d.time_next = write_q.now;
    unique case (write_q.pass)
      PassDiscard: done_d.action = DoneDiscard;
      PassWait: begin
        done_d.action    = DoneReinsert;
        done_d.time_next = write_q.wait_time;
      end
      PassUnreach: begin
        done_d.action    = DoneReinsert;
        done_d.time_next = write_q.retry_time;
      end
      PassData: begin
        done_d.action = write_q.another ? DoneReinsert : DoneSleep;
        if (!next_ahead[WideW-1]) begin
          done_d.time_next = next_sum[WideW-1:EligFracW];
        end
      end
      default: done_d.action = DoneSleep;
    endcase
  end

  // STEP 7: COMPLETION
  assign done_valid_o = live_q[StageDone];
  assign done_o       = done_q;

  // Context and configuration fields this pipeline does not use
  logic unused_fields;
  assign unused_fields = ^{
    ctx_cls_cfg,
    fb_in,
    tx_in,
    tx_rd_data_valid_i,
    glb_cfg_i.mtu,
    glb_cfg_i.probe_interval,
    glb_cfg_i.hysteresis,
    glb_cfg_i.fail_threshold,
    glb_cfg_i.ewma_shift,
    write_q.ask,
    elig_q.grant_end,
    elig_q.window_end,
    wait_sum[EligFracW-1:0],
    next_sum[EligFracW-1:0],
    next_ahead[WideW-2:0]
  };

`ifndef SYNTHESIS
  // ASSERTIONS
  logic [StageDone:StageRead][FlowIdW-1:0] popped_flow_q;
  logic [         StampW-1:0]              done_now_q;
  logic                                    data_fits;
  logic [         StampW-1:0]              done_ahead;

  always_ff @(posedge clk) begin
    popped_flow_q <= {popped_flow_q[StageDone-1:StageRead], pop_flow_i};
    done_now_q    <= write_q.now;
  end

  always_comb begin
    data_fits = 1'b1;
    if (elig_q.use_grant && seq_gt(snd_end, elig_q.grant_end)) begin
      data_fits = 1'b0;
    end
    if (elig_q.use_window && seq_gt(snd_end, elig_q.window_end)) begin
      data_fits = 1'b0;
    end
  end
  assign done_ahead = elapsed(done_o.time_next, done_now_q, Cfg.stamp_w);

  // Context data comes back exactly TxReadLatency cycles after the request
  a_read_latency :
  assert property (@(posedge clk) disable iff (!rst_n) tx_rd_data_valid_i == live_q[StageData]);

  // Exactly one completion per pop, for the popped flow
  a_done_per_pop :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid_i |-> ##StageDone done_valid_o);
  a_done_flow :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid_o |-> done_o.flow == popped_flow_q[StageDone]);

  // Data never goes beyond the limit of its mode
  a_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      live_q[StageElig] && pass == PassData |-> data_fits);

  // A pass never uses more than the MTU it was debited with
  a_refund :
  assert property (@(posedge clk) disable iff (!rst_n)
      live_q[StageMake] |-> make_q.len <= make_q.slot.debit);

  // No write buffer is ever offered more TX writes than it has room for
  for (genvar b = 0; b < CtxBanks; b++) begin : g_bank_check
    a_wbuf_room :
    assert property (@(posedge clk) disable iff (!rst_n) bank_busy[b] <= BusyW'(tx_wbuf_free_i[b]));
  end

  // The next time handed to the pacer lies within a quarter stamp range ahead
  a_time_next_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid_o && done_o.action != DoneDiscard |-> done_ahead <= SpanClamp + StampW'(1));

  // Decision queue room covers every decision still in the pipeline
  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      (QueueCountW + 1)'(pending) + (QueueCountW + 1)'(queue_count_i)
      <= (QueueCountW + 1)'(QueueDepth));

  // Every path request is answered at the path stage of its pass, and only then
  a_choose_answer :
  assert property (@(posedge clk) disable iff (!rst_n) choose_valid_i == path_asked);
  a_choose_policy :
  assert property (@(posedge clk) disable iff (!rst_n)
      choose_valid_o |-> choose_policy_o == PolicySpray || choose_policy_o == PolicyFlowlet);

  // A probe offer is held until taken, and takes only a free push slot
  a_probe_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      probe_dec_valid_i && !probe_dec_ready_o |=> probe_dec_valid_i
      && $stable(
      probe_dec_dest_i
  ) && $stable(
      probe_dec_path_i
  ));
  a_probe_slot :
  assert property (@(posedge clk) disable iff (!rst_n) probe_take |-> !dec_push);

  // An unreachable pass writes no TX and makes no decision
  a_unreach_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) unreach_o |-> !tx_wr_valid_o && !dec_push);

  // The timer is armed by a data decision or by an uncredited sleep with backlog
  a_timer_arm :
  assert property (@(posedge clk) disable iff (!rst_n)
      timer_req_valid_o |-> (dec_push && write_q.dec.kind == DecData) || write_q.arm_wait);
`endif

endmodule
