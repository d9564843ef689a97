// Shared configuration, descriptor and inter-unit types of Resia-CC.
package rcc_pkg;

  // FIXED FIELD WIDTHS
  // Descriptors carry these widths at every build size. A build checks the
  // flow and destination fields against its own table sizes.
  localparam int unsigned FlowIdW = 16;
  localparam int unsigned DestIdW = 16;
  localparam int unsigned GenW = 8;
  localparam int unsigned PathW = 4;
  localparam int unsigned ClassW = 3;
  localparam int unsigned OffsetW = 32;
  localparam int unsigned TimeW = 64;
  localparam int unsigned StampW = 32;  // stored past times
  localparam int unsigned DepthW = 16;
  localparam int unsigned LenW = 14;
  localparam int unsigned RateW = 32;  // Q8.24 bytes per cycle
  localparam int unsigned RateFracW = 24;
  localparam int unsigned IntervalW = 40;  // Q16.24 cycles per byte
  localparam int unsigned IntervalFracW = 24;
  localparam int unsigned EligFracW = 24;
  localparam int unsigned RewindCntW = 4;
  localparam int unsigned RtsCntW = 4;
  localparam int unsigned ModeW = 2;
  localparam int unsigned PolicyW = 2;

  localparam int unsigned NumPathsMax = 16;
  localparam int unsigned CtxBanks = 16;
  localparam int unsigned CtxBankW = 4;

  // PIPELINE TIMING
  // Read latency of rcc_ram_sp: request at edge 0, data valid after edge 2.
  localparam int unsigned RamLatency = 2;
  // Reciprocal latency, rate in to interval out
  localparam int unsigned RecipLatency = 5;
  // Transmit read: request to TX and FB data at the arbiter
  localparam int unsigned TxReadLatency = RamLatency;
  // Path choice, request to answer
  localparam int unsigned PathChooseLatency = 5;
  // Most flows in the transmit pipeline at once, pop to done
  localparam int unsigned TxPipeDepth = 14;
  // Feedback latency as reported to the registers, saturating
  localparam int unsigned FbLatW = 8;
  localparam int unsigned NumClassesMax = 8;

  // BUILD CONFIGURATION
  typedef struct packed {
    int unsigned num_flows;
    int unsigned num_dests;
    int unsigned num_paths;
    int unsigned num_classes;
    int unsigned overcommit;
    int unsigned ctx_banks;
    int unsigned l0_slots;
    int unsigned l0_banks;
    int unsigned l1_slots;
    int unsigned l1_slot_shift;
    int unsigned ready_stripes;
    int unsigned stamp_w;
    int unsigned fbq_depth;
    int unsigned issue_window;
    int unsigned wbuf_depth;
    int unsigned fb_wbuf_depth;
    int unsigned dec_queue_depth;
    int unsigned req_queue_depth;
  } rcc_cfg_t;

  localparam rcc_cfg_t RccCfgFull = '{
      num_flows: 16384,
      num_dests: 4096,
      num_paths: 16,
      num_classes: 8,
      overcommit: 8,
      ctx_banks: 16,
      l0_slots: 1024,
      l0_banks: 4,
      l1_slots: 2048,
      l1_slot_shift: 9,
      ready_stripes: 4,
      stamp_w: 32,
      fbq_depth: 2,
      issue_window: 4,
      wbuf_depth: 6,
      fb_wbuf_depth: 16,
      dec_queue_depth: 32,
      req_queue_depth: 4
  };

  localparam rcc_cfg_t RccCfgLayout = '{
      num_flows: 1024,
      num_dests: 256,
      num_paths: 16,
      num_classes: 8,
      overcommit: 8,
      ctx_banks: 16,
      l0_slots: 1024,
      l0_banks: 4,
      l1_slots: 2048,
      l1_slot_shift: 9,
      ready_stripes: 4,
      stamp_w: 32,
      fbq_depth: 2,
      issue_window: 4,
      wbuf_depth: 6,
      fb_wbuf_depth: 16,
      dec_queue_depth: 32,
      req_queue_depth: 4
  };

  // Test build: small tables and a narrow stored time, so aliasing of past
  // times is reached in a short simulation.
  localparam rcc_cfg_t RccCfgNarrow = '{
      num_flows: 1024,
      num_dests: 256,
      num_paths: 16,
      num_classes: 8,
      overcommit: 8,
      ctx_banks: 16,
      l0_slots: 1024,
      l0_banks: 4,
      l1_slots: 2048,
      l1_slot_shift: 9,
      ready_stripes: 4,
      stamp_w: 20,
      fbq_depth: 2,
      issue_window: 4,
      wbuf_depth: 6,
      fb_wbuf_depth: 16,
      dec_queue_depth: 32,
      req_queue_depth: 4
  };

  // MODES AND POLICIES
  typedef enum logic [ModeW-1:0] {
    ModeClass  = 2'd0,  // take the class default
    ModePull   = 2'd1,
    ModeSender = 2'd2,
    ModeHybrid = 2'd3
  } rcc_mode_e;

  typedef enum logic [PolicyW-1:0] {
    PolicyClass   = 2'd0,  // take the class default
    PolicySpray   = 2'd1,
    PolicyFlowlet = 2'd2,
    PolicyFixed   = 2'd3
  } rcc_policy_e;

  // PORT DESCRIPTORS
  typedef enum logic [3:0] {
    FbAck      = 4'd1,
    FbNack     = 4'd2,
    FbGrant    = 4'd3,
    FbCnp      = 4'd4,
    FbRts      = 4'd5,
    FbRxProg   = 4'd6,
    FbProbeAck = 4'd7
  } rcc_fb_type_e;

  typedef enum logic [3:0] {ReqPost = 4'd1} rcc_req_type_e;

  typedef enum logic [1:0] {
    DecData  = 2'd0,
    DecRts   = 2'd1,
    DecProbe = 2'd2
  } rcc_dec_kind_e;

  // s_axis_fb beat, 192 bits
  typedef struct packed {
    logic [DepthW-1:0]        qdepth;
    logic [TimeW-1:0]         ts_echo;
    logic [OffsetW-1:0]       offset;
    logic [DestIdW-1:0]       dest;
    logic [FlowIdW-1:0] flow;
    logic [GenW-1:0]          gen;
    logic [PathW-1:0]         path;
    logic                     ecn;
    logic                     cnp;
    logic [29:0]              rsvd;
    logic [3:0]               kind;
  } rcc_fb_desc_t;

  // s_axis_req beat, 64 bits
  typedef struct packed {
    logic [OffsetW-1:0]       post_end;
    logic [FlowIdW-1:0] flow;
    logic [GenW-1:0]          gen;
    logic [3:0]               rsvd;
    logic [3:0]               kind;
  } rcc_req_desc_t;

  // One transmit decision, 256 bits with its slot valid bit
  typedef struct packed {
    logic [TimeW-1:0]         ts;
    logic [OffsetW-1:0]       demand;
    logic [OffsetW-1:0]       seq;
    logic [DestIdW-1:0]       dest;
    logic [FlowIdW-1:0] flow;
    logic [15:0]              len;
    logic [GenW-1:0]          gen;
    logic [PathW-1:0]         path;
    logic [ClassW-1:0]        cls;
    logic                     unsched;
    logic [1:0]               kind;
    logic [60:0]              rsvd;
    logic                     valid;
  } rcc_decision_t;

  // m_axis_tx beat, 512 bits. Slot 0 is the older decision.
  typedef struct packed {
    rcc_decision_t slot1;
    rcc_decision_t slot0;
  } rcc_tx_beat_t;

  // m_axis_grant beat, 64 bits
  typedef struct packed {
    logic [OffsetW-1:0]       grant_end;
    logic [FlowIdW-1:0] flow;
    logic [GenW-1:0]          gen;
    logic [4:0]               rsvd;
    logic [ClassW-1:0]        cls;
  } rcc_grant_desc_t;

  // TOP-LEVEL PORT WIDTHS
  localparam int unsigned AxilAddrW = 16;
  localparam int unsigned AxilDataW = 32;
  localparam int unsigned AxilStrbW = AxilDataW / 8;
  localparam int unsigned AxilProtW = 3;
  localparam int unsigned AxilRespW = 2;
  localparam int unsigned FbDescW = $bits(rcc_fb_desc_t);
  localparam int unsigned ReqDescW = $bits(rcc_req_desc_t);
  localparam int unsigned TxBeatW = $bits(rcc_tx_beat_t);
  localparam int unsigned GrantDescW = $bits(rcc_grant_desc_t);

  // FLOW COMMANDS
  typedef enum logic [2:0] {
    CmdNop        = 3'd0,
    CmdSetup      = 3'd1,
    CmdTeardown   = 3'd2,
    CmdModify     = 3'd3,
    CmdRead       = 3'd4,
    CmdRxSetup    = 3'd5,
    CmdRxTeardown = 3'd6
  } rcc_cmd_op_e;

  typedef struct packed {
    logic [RateW-1:0]   rate;
    logic [DestIdW-1:0] dest;
    logic [PathW-1:0]   path;
    logic [PolicyW-1:0] policy;
    logic [ClassW-1:0]  cls;
    logic [ModeW-1:0]   mode;
  } rcc_cmd_args_t;

  typedef struct packed {
    rcc_cmd_args_t            args;
    logic [FlowIdW-1:0] flow;
    rcc_cmd_op_e              op;
  } rcc_cmd_t;

  // FLOW CONTEXT WORDS
  // FB is written by the feedback pipeline alone, TX by the transmit
  // pipeline alone. READ returns both, FB first.
  typedef struct packed {
    logic [RtsCntW-1:0]    rts_cnt;      // RTS resends requested, modulo 16
    logic [IntervalW-1:0]  interval;
    logic [StampW-1:0]     last_prog;
    logic [StampW-1:0]     rto;
    logic [StampW-1:0]     rttvar;
    logic [StampW-1:0]     srtt;
    logic [StampW-1:0]     last_dec;
    logic [OffsetW-1:0]    window;
    logic [RateW-1:0]      rate;
    logic [RewindCntW-1:0] rewind_cnt;
    logic [OffsetW-1:0]    rewind_off;
    logic [OffsetW-1:0]    unsched_end;
    logic [OffsetW-1:0]    post_end;
    logic [OffsetW-1:0]    grant_end;
    logic [OffsetW-1:0]    snd_una;
    logic [PathW-1:0]      path;
    logic [PolicyW-1:0]    policy;
    logic [DestIdW-1:0]    dest;
    logic [ClassW-1:0]     cls;
    logic [ModeW-1:0]      mode;
    logic [GenW-1:0]       gen;
    logic                  valid;
  } rcc_fb_ctx_t;

  typedef struct packed {
    logic [RtsCntW-1:0]    rts_cnt;      // RTS resends applied, modulo 16
    logic [StampW-1:0]     idle_since;
    logic [RewindCntW-1:0] rewind_cnt;
    logic [StampW-1:0]     last_send;
    logic [PathW-1:0]      path;
    logic [LenW-1:0]       last_len;
    logic [EligFracW-1:0]  elig_frac;
    logic [StampW-1:0]     elig;
    logic [OffsetW-1:0]    demand_sent;
    logic [OffsetW-1:0]    snd_max;
    logic [OffsetW-1:0]    snd_nxt;
    logic                  busy;         // data in flight or unsent when last written
    logic [GenW-1:0]       gen;
  } rcc_tx_ctx_t;

  // INTERNAL EVENTS
  // Feedback-queue entries: external feedback, POST, flow commands and
  // RTO checks, applied in order per flow by the feedback pipeline.
  typedef enum logic [3:0] {
    EvAck      = 4'd1,
    EvNack     = 4'd2,
    EvGrant    = 4'd3,
    EvCnp      = 4'd4,
    EvPost     = 4'd5,
    EvSetup    = 4'd6,
    EvTeardown = 4'd7,
    EvModify   = 4'd8,
    EvRead     = 4'd9,
    EvRtoCheck = 4'd10
  } rcc_ev_kind_e;

  typedef struct packed {
    logic [TimeW-1:0]         t_in;     // transfer cycle, the event time
    rcc_cmd_args_t            args;     // commands only
    logic [DepthW-1:0]        qdepth;
    logic [TimeW-1:0]         ts_echo;  // RTO check: deadline in the low bits
    logic [OffsetW-1:0]       offset;
    logic [FlowIdW-1:0] flow;
    logic [GenW-1:0]          gen;
    logic [PathW-1:0]         path;
    logic                     ecn;
    logic                     cnp;
    rcc_ev_kind_e             kind;
  } rcc_fb_evt_t;

  // Receive-side events for the grant scheduler
  typedef enum logic [1:0] {
    RxRts      = 2'd0,
    RxProg     = 2'd1,
    RxSetup    = 2'd2,
    RxTeardown = 2'd3
  } rcc_rx_kind_e;

  typedef struct packed {
    logic [ClassW-1:0]        cls;
    logic [OffsetW-1:0]       offset;
    logic [FlowIdW-1:0] flow;
    logic [GenW-1:0]          gen;
    rcc_rx_kind_e             kind;
  } rcc_rx_evt_t;

  typedef struct packed {
    logic [DestIdW-1:0] dest;
    logic [PathW-1:0]   path;
  } rcc_probe_ack_t;

  // Path table entry and the one update per cycle that the table takes
  localparam int unsigned EwmaW = 20;  // Q16.4 depth
  localparam int unsigned FailCountW = 4;

  typedef struct packed {
    logic [EwmaW-1:0]      ewma;
    logic                  up;
    logic [FailCountW-1:0] count;
  } rcc_path_entry_t;

  // The part of an entry that path choice reads
  typedef struct packed {
    logic [EwmaW-1:0] ewma;
    logic             up;
  } rcc_path_choice_t;

  typedef enum logic [1:0] {
    PathOpSample = 2'd0,
    PathOpFail   = 2'd1,
    PathOpProbe  = 2'd2
  } rcc_path_op_e;

  typedef struct packed {
    rcc_path_op_e       kind;
    logic [DestIdW-1:0] dest;
    logic [PathW-1:0]   path;
    logic [DepthW-1:0]  qdepth;
    logic               ack;
  } rcc_path_update_t;

  // Command completion, from the feedback pipeline to the registers
  typedef struct packed {
    rcc_tx_ctx_t tx;
    rcc_fb_ctx_t fb;
    logic [GenW-1:0] gen;
    logic error;
  } rcc_cmd_rsp_t;

  // PACER INTERFACE
  // A wake asks the pacer to list a flow. Restart lists it at the current
  // time regardless of its stored next time (SETUP, or an event that raised
  // the rate).
  typedef struct packed {
    logic [FlowIdW-1:0] flow;
    logic [ClassW-1:0]        cls;
    logic                     restart;
  } rcc_wake_t;

  typedef enum logic [1:0] {
    DoneSleep    = 2'd0,
    DoneReinsert = 2'd1,
    DoneDiscard  = 2'd2
  } rcc_done_action_e;

  // End of one flow's pass through the transmit pipeline. Time is the next
  // eligible time (reinsert) or the stored next time (sleep).
  typedef struct packed {
    logic [StampW-1:0] time_next;
    logic [FlowIdW-1:0] flow;
    logic [ClassW-1:0] cls;
    rcc_done_action_e action;
  } rcc_tx_done_t;

  // STATISTICS
  typedef enum logic [3:0] {
    DropNone        = 4'd0,
    DropBadType     = 4'd1,
    DropReserved    = 4'd2,
    DropFlowRange   = 4'd3,
    DropDestRange   = 4'd4,
    DropInvalid     = 4'd5,
    DropGen         = 4'd6,
    DropRange       = 4'd7,
    DropDuplicate   = 4'd8,
    DropUnsupported = 4'd9
  } rcc_drop_e;

  // Timer requests from the feedback pipeline
  typedef enum logic [1:0] {
    TimerRefresh = 2'd0,
    TimerDisarm  = 2'd1,
    TimerRearm   = 2'd2,
    TimerClear   = 2'd3
  } rcc_timer_kind_e;

  // Timer outcome of one feedback event, carried to the write stage. The
  // deadline starts as the event time, takes last_prog or TX.idle_since
  // instead where the flags say so, and gains the effective RTO after the
  // rto stage. Until then span carries TX.idle_since.
  typedef struct packed {
    logic              request;     // a timer request leaves with the write
    logic              answer;      // it answers an RTO check
    rcc_timer_kind_e   kind;
    logic              from_prog;   // deadline counts from last_prog
    logic              from_idle;   // deadline counts from TX.idle_since
    logic [StampW-1:0] deadline;
    logic [StampW-1:0] span;        // effective RTO after the rto stage
    logic [StampW-1:0] check;       // deadline the check carried
    logic              backoff;     // rto = min(2 x effective RTO, RTO_MAX)
    logic              rto_event;   // rewind of data in flight
    logic              rts_resend;
    logic [PathW-1:0]  fail_path;
  } rcc_fb_timer_t;

  typedef struct packed {
    logic              valid;
    logic [ClassW-1:0] cls;
    logic [PathW-1:0]  path;
    logic [LenW-1:0]   len;
    logic [1:0]        kind;
  } rcc_dec_stat_t;

  // Feedback event taken by the pipeline without a drop
  typedef struct packed {
    logic              valid;
    logic [ClassW-1:0] cls;
    rcc_ev_kind_e      kind;   // ACK, NACK, GRANT, CNP or POST
    logic              mark;   // CNP, or ecn or cnp bit set
  } rcc_ev_stat_t;

  // REGISTER MAP
  // Byte addresses on s_axil. Per-class blocks repeat every ClassStride.
  localparam logic [15:0] RegId = 16'h0000;
  localparam logic [15:0] RegVersion = 16'h0004;
  localparam logic [15:0] RegStatus = 16'h000C;
  localparam logic [15:0] RegTimeLo = 16'h0010;
  localparam logic [15:0] RegTimeHi = 16'h0014;
  localparam logic [15:0] RegIrqStatus = 16'h0018;
  localparam logic [15:0] RegIrqEnable = 16'h001C;
  localparam logic [15:0] RegMtu = 16'h0020;
  localparam logic [15:0] RegUnreach = 16'h0024;
  localparam logic [15:0] RegFlowletGap = 16'h0028;
  localparam logic [15:0] RegEwmaShift = 16'h002C;
  localparam logic [15:0] RegHysteresis = 16'h0030;
  localparam logic [15:0] RegFailThresh = 16'h0034;
  localparam logic [15:0] RegProbeIntvl = 16'h0038;
  localparam logic [15:0] RegDlRate = 16'h003C;
  localparam logic [15:0] RegDlBurst = 16'h0058;
  localparam logic [15:0] RegGrantIntvl = 16'h005C;
  localparam logic [15:0] RegFbLatMax = 16'h0060;
  localparam logic [15:0] RegCmdFlow = 16'h0040;
  localparam logic [15:0] RegCmdArgs = 16'h0044;
  localparam logic [15:0] RegCmdDest = 16'h0048;
  localparam logic [15:0] RegCmdRate = 16'h004C;
  localparam logic [15:0] RegCmdOp = 16'h0050;
  localparam logic [15:0] RegCmdStatus = 16'h0054;
  localparam logic [15:0] RegCmdData = 16'h0080;  // 32 words of READ data
  localparam logic [15:0] RegClassBase = 16'h0100;
  localparam logic [15:0] ClassStride = 16'h0040;
  localparam logic [15:0] ClsMode = 16'h0000;  // mode and policy defaults
  localparam logic [15:0] ClsQuantum = 16'h0004;
  localparam logic [15:0] ClsBdp = 16'h0008;
  localparam logic [15:0] ClsMaxLag = 16'h000C;
  localparam logic [15:0] ClsTargetDly = 16'h0010;
  localparam logic [15:0] ClsMdShift = 16'h0014;
  localparam logic [15:0] ClsAiRate = 16'h0018;
  localparam logic [15:0] ClsAiWindow = 16'h001C;
  localparam logic [15:0] ClsRateMin = 16'h0020;
  localparam logic [15:0] ClsRateMax = 16'h0024;
  localparam logic [15:0] ClsWindowMax = 16'h0028;
  localparam logic [15:0] ClsRtoMin = 16'h002C;
  localparam logic [15:0] ClsRtoMax = 16'h0030;
  localparam logic [15:0] ClsGrantLimit = 16'h0034;
  localparam logic [15:0] ClsGrantTmo = 16'h0038;
  localparam logic [15:0] RegCountBase = 16'h1000;  // per class, 0x20 apart
  localparam logic [15:0] RegDropBase = 16'h1100;  // by reason, 8 apart
  localparam logic [15:0] RegEventBase = 16'h1180;  // global event counters
  localparam logic [15:0] RegPathBase = 16'h1200;  // per path index, 0x20 apart
  localparam logic [15:0] RegClassEvBase = 16'h1400;  // per class, 0x80 apart

  localparam logic [31:0] RccIdValue = 32'h5243_4301;
  localparam logic [31:0] RccVersionValue = 32'h0001_0000;

  // Registers that the units read
  typedef struct packed {
    logic [StampW-1:0] probe_interval;
    logic [19:0]       hysteresis;      // Q16.4 depth units
    logic [3:0]        fail_threshold;
    logic [3:0]        ewma_shift;
    logic [StampW-1:0] flowlet_gap;
    logic [StampW-1:0] unreach_retry;
    logic [LenW-1:0]   mtu;
  } rcc_glb_cfg_t;

  // Receive-side registers
  typedef struct packed {
    logic [31:0]      grant_interval;  // Q8.24 cycles per byte of the receive link
    logic [31:0]      downlink_burst;  // token bucket depth, bytes
    logic [RateW-1:0] downlink_rate;   // Q8.24 bytes per cycle
  } rcc_rx_cfg_t;

  typedef struct packed {
    logic [StampW-1:0]  grant_timeout;
    logic [OffsetW-1:0] grant_limit;
  } rcc_rx_cls_cfg_t;

  // Grant statistics, one pulse per grant or write-off
  typedef struct packed {
    logic               grant_valid;
    logic [ClassW-1:0]  cls;
    logic [LenW-1:0]    len;
    logic               writeoff_valid;
    logic [OffsetW-1:0] writeoff_bytes;
    logic               drop_valid;
  } rcc_grant_stat_t;

  typedef struct packed {
    logic [StampW-1:0]  rto_max;
    logic [StampW-1:0]  rto_min;
    logic [OffsetW-1:0] window_max;
    logic [RateW-1:0]   rate_max;
    logic [RateW-1:0]   rate_min;
    logic [15:0]        ai_window;
    logic [RateW-1:0]   ai_rate;
    logic [3:0]         md_shift;
    logic [StampW-1:0]  target_delay;
    logic [StampW-1:0]  max_lag;
    logic [OffsetW-1:0] bdp;
    logic [15:0]        quantum;
    logic [PolicyW-1:0] policy;
    logic [ModeW-1:0]   mode;
  } rcc_cls_cfg_t;

  // HELPERS
  // Serial-arithmetic order of 32-bit offsets: a is later than b
  function automatic logic seq_gt(logic [OffsetW-1:0] a, logic [OffsetW-1:0] b);
    logic [OffsetW-1:0] diff;
    diff = a - b;
    return (diff != '0) && !diff[OffsetW-1];
  endfunction

  function automatic logic [OffsetW-1:0] seq_max(logic [OffsetW-1:0] a, logic [OffsetW-1:0] b);
    return seq_gt(a, b) ? a : b;
  endfunction

  // Elapsed time since a stored past time, modulo the stored-time width
  function automatic logic [StampW-1:0] elapsed(logic [StampW-1:0] now_stamp,
                                                logic [StampW-1:0] past, int unsigned stamp_w);
    logic [StampW-1:0] diff;
    logic [StampW-1:0] mask;
    diff = now_stamp - past;
    mask = (stamp_w >= StampW) ? '1 : ((StampW'(1) << stamp_w) - StampW'(1));
    return diff & mask;
  endfunction

  // Context bank of a flow: XOR-fold of its ID over CtxBankW bits. The row
  // inside the bank is the flow ID without its low CtxBankW bits.
  function automatic logic [CtxBankW-1:0] bank_of(logic [FlowIdW-1:0] flow);
    return flow[3:0] ^ flow[7:4] ^ flow[11:8] ^ flow[15:12];
  endfunction

  // CARRY-SELECT SUMS
  // Wide sums on late paths are built from chunks of AddChunkW bits, each
  // summed with and without a carry in, with a Kogge-Stone tree over the
  // chunks that picks the carries. While a unit misses the clock, synthesis
  // builds plain additions there as ripple chains, and shares one adder
  // between sums picked by a late select. Operands are zero-extended to
  // AddW bits, and AddW is a multiple of AddChunkW.
  localparam int unsigned AddW = StampW + 3;
  localparam int unsigned AddChunkW = 5;
  localparam int unsigned AddChunks = AddW / AddChunkW;

  // The chunk is written as gates, so that no two chunk sums are shared
  function automatic logic [AddChunkW:0] chunk_sum(logic [AddChunkW-1:0] a, logic [AddChunkW-1:0] b,
                                                   logic carry_in);
    logic [AddChunkW-1:0] sum;
    logic                 carry;
    carry = carry_in;
    for (int unsigned bit_index = 0; bit_index < AddChunkW; bit_index++) begin
      sum[bit_index] = a[bit_index] ^ b[bit_index] ^ carry;
      carry = (a[bit_index] & b[bit_index]) | (carry & (a[bit_index] ^ b[bit_index]));
    end
    return {carry, sum};
  endfunction

  function automatic logic [AddW-1:0] sum_select(logic [AddW-1:0] a, logic [AddW-1:0] b,
                                                 logic carry_in);
    logic [AddChunks-1:0][AddChunkW:0] plain;  // chunk sums without a carry in
    logic [AddChunks-1:0][AddChunkW:0] raised;  // and with one
    logic [AddChunks-1:0]              carry_out;  // carry out of chunks 0 to k, without a carry in
    logic [AddChunks-1:0]              carry_raised;  // and with one
    logic [     AddW-1:0]              sum;
    logic                              carry;
    logic                              high_out;
    logic                              high_raised;
    for (int unsigned chunk = 0; chunk < AddChunks; chunk++) begin
      plain[chunk] = chunk_sum(a[chunk*AddChunkW+:AddChunkW], b[chunk*AddChunkW+:AddChunkW], 1'b0);
      raised[chunk] = chunk_sum(a[chunk*AddChunkW+:AddChunkW], b[chunk*AddChunkW+:AddChunkW], 1'b1);
      carry_out[chunk] = plain[chunk][AddChunkW];
      carry_raised[chunk] = raised[chunk][AddChunkW];
    end

    // Kogge-Stone over the chunks
    for (int unsigned span = 1; span < AddChunks; span *= 2) begin
      for (int chunk = AddChunks - 1; chunk >= int'(span); chunk--) begin
        high_out            = carry_out[chunk];
        high_raised         = carry_raised[chunk];
        carry_out[chunk]    = high_out || (high_raised && carry_out[chunk-span]);
        carry_raised[chunk] = high_out || (high_raised && carry_raised[chunk-span]);
      end
    end

    for (int unsigned chunk = 0; chunk < AddChunks; chunk++) begin
      if (chunk == 0) begin
        carry = carry_in;
      end else begin
        carry = carry_in ? carry_raised[chunk-1] : carry_out[chunk-1];
      end
      sum[chunk*AddChunkW+:AddChunkW] = carry ? raised[chunk][AddChunkW-1:0] :
          plain[chunk][AddChunkW-1:0];
    end
    return sum;
  endfunction

  function automatic logic [AddW-1:0] difference(logic [AddW-1:0] a, logic [AddW-1:0] b);
    return sum_select(a, ~b, 1'b1);
  endfunction

  // a + b + c + carry_in, with the three terms reduced to two by a carry-save row
  function automatic logic [AddW-1:0] sum3(logic [AddW-1:0] a, logic [AddW-1:0] b,
                                           logic [AddW-1:0] c, logic carry_in);
    logic [AddW-1:0] half;
    logic [AddW-1:0] carries;
    half = a ^ b ^ c;
    carries = {
      (a[AddW-2:0] & b[AddW-2:0]) | (a[AddW-2:0] & c[AddW-2:0]) | (b[AddW-2:0] & c[AddW-2:0]),
      carry_in
    };
    return sum_select(half, carries, 1'b0);
  endfunction

  // a - b - c, which is a + ~b + ~c + 2
  function automatic logic [AddW-1:0] difference3(logic [AddW-1:0] a, logic [AddW-1:0] b,
                                                  logic [AddW-1:0] c);
    logic [AddW-1:0] half;
    logic [AddW-1:0] carries;
    half = a ^ ~b ^ ~c;
    carries = {
      (a[AddW-2:0] & ~b[AddW-2:0]) | (a[AddW-2:0] & ~c[AddW-2:0]) | (~b[AddW-2:0] & ~c[AddW-2:0]),
      1'b1
    };
    return sum_select(half, carries, 1'b1);
  endfunction

endpackage
