// Flow context store: banked FB and TX tables and the feedback pipeline.
module rcc_ctx_store
  import rcc_pkg::*;
#(
    parameter rcc_cfg_t Cfg = RccCfgFull,
    parameter type evt_t = rcc_fb_evt_t,
    parameter type fb_ctx_t = rcc_fb_ctx_t,
    parameter type tx_ctx_t = rcc_tx_ctx_t,
    parameter type wake_t = rcc_wake_t,
    parameter type cmd_rsp_t = rcc_cmd_rsp_t,
    parameter type ev_stat_t = rcc_ev_stat_t,
    parameter int unsigned TimerQueueDepth = 8  // timer requests, checks in flight included
) (
    input logic clk,
    input logic rst_n,

    // Configuration and time
    input  rcc_glb_cfg_t                     glb_cfg_i,
    input  rcc_cls_cfg_t [NumClassesMax-1:0] cls_cfg_i,
    input  logic         [        TimeW-1:0] now_i,
    output logic                             init_done_o,

    // Feedback events from ingress
    input logic issue_valid_i,
    input evt_t issue_evt_i,
    input logic [CtxBanks-1:0] issue_bank_i,  // one-hot bank of the flow
    output logic [CtxBanks-1:0] bank_block_o,
    output logic [CtxBanks-1:0] drain_hold_o,
    output logic [CtxBanks-1:0][$clog2(Cfg.fb_wbuf_depth+1)-1:0] fb_room_o,

    // Transmit read
    input  logic                  tx_rd_valid_i,
    input  logic    [FlowIdW-1:0] tx_rd_flow_i,
    output logic                  tx_rd_data_valid_o,
    output fb_ctx_t               tx_rd_fb_o,
    output tx_ctx_t               tx_rd_tx_o,

    // Transmit write
    input  logic                        tx_wr_valid_i,
    input  logic    [ FlowIdW-1:0]      tx_wr_flow_i,
    input  tx_ctx_t                     tx_wr_data_i,
    output logic    [CtxBanks-1:0][2:0] tx_wbuf_free_o,

    // Side effects
    output logic                   wake_valid_o,
    output wake_t                  wake_o,
    output logic                   cmd_rsp_valid_o,
    output cmd_rsp_t               cmd_rsp_o,
    output logic                   drop_valid_o,
    output rcc_drop_e              drop_reason_o,
    output logic      [ClassW-1:0] drop_cls_o,

    // Timer requests and RTO outcomes
    output logic                          timer_req_valid_o,
    input  logic                          timer_req_ready_i,
    output rcc_timer_kind_e               timer_req_kind_o,
    output logic            [FlowIdW-1:0] timer_req_flow_o,
    output logic            [ StampW-1:0] timer_req_deadline_o,
    output logic            [ StampW-1:0] timer_req_check_o,
    output logic                          rto_event_o,
    output logic                          rts_resend_o,
    output logic            [ ClassW-1:0] rto_cls_o,
    input  logic                          check_take_i,
    output logic                          check_room_o,

    // Path selector samples and failures
    output logic               sample_valid_o,
    output logic [DestIdW-1:0] sample_dest_o,
    output logic [  PathW-1:0] sample_path_o,
    output logic [ DepthW-1:0] sample_qdepth_o,
    output logic               sample_ack_o,
    output logic               fail_valid_o,
    output logic [DestIdW-1:0] fail_dest_o,
    output logic [  PathW-1:0] fail_path_o,

    // Events taken without a drop
    output ev_stat_t ev_stat_o,

    // Feedback latency of each external event, transfer to write or drop
    output logic              fb_lat_valid_o,
    output logic [FbLatW-1:0] fb_lat_o
);

  // PIPELINE STAGES
  // Stage 0 is the issue cycle, which sends the RAM read. Read data, merged
  // with the write buffers, is on hand in StageData, where the result of
  // every older event of the flow still in the pipeline replaces it. The
  // checks and the offset fields apply in StageApply, and the rate, window
  // and last_dec in StageRate. An event of the same flow one cycle behind
  // takes each stage's result straight back into its own register of that
  // stage. The reciprocal takes the rate from StageRecip, and the FB
  // write enters the write buffer in StageWrite. Two fields close later:
  // rttvar in StageVar and rto in StageRto. Each takes its input from the
  // newest older event of the flow further down the pipeline, if any. Both
  // stages sit early enough that this event is still in the pipeline.
  // Transmit read data comes straight from the RAM data flops, so the RAM's
  // request-to-data time is the transmit read latency.
  localparam int unsigned RamReadCycles = TxReadLatency;
  localparam int unsigned StageData = RamReadCycles;
  localparam int unsigned StageApply = StageData + 1;
  localparam int unsigned StageRate = StageApply + 1;
  localparam int unsigned StageRecip = StageRate + 1;
  localparam int unsigned StageWrite = StageRecip + RecipLatency;
  localparam int unsigned StageDev = StageRate;
  localparam int unsigned StageVar = StageDev + 1;
  localparam int unsigned StageRto = StageVar + 1;
  localparam int unsigned FbLatBound = 16;  // transfer to FB write, any load
  localparam int unsigned SampleStages = 3;  // issue to the sample in rcc_delay_est
  localparam int unsigned SampleW = 24;
  localparam int unsigned StageSpan = StageRto + 2;  // effective RTO of the timer request
  localparam int unsigned StageDeadline = StageSpan + 1;

  if (StageApply != SampleStages || StageVar != StageRecip || StageRto >= StageWrite ||
      2 * StageRto - StageData > StageWrite || StageDeadline > StageWrite ||
      StageRto - 1 < StageRecip || StageSpan - 2 < StageRecip) begin : g_stage_check
    $error("rcc_ctx_store: RTT sample, rto or timer stage out of step with the pipeline");
  end

  // Event fields the pipeline keeps
  typedef struct packed {
    rcc_cmd_args_t            args;
    logic [OffsetW-1:0]       offset;
    logic [FlowIdW-1:0] flow;
    logic [GenW-1:0]          gen;
    rcc_ev_kind_e             kind;
    logic                     ecn;
    logic                     cnp;
    logic [PathW-1:0]         path;    // for the depth sample
    logic [DepthW-1:0]        qdepth;
    logic [StampW-1:0]        stamp;   // event time
    logic                     report;  // external event, latency reported
    logic [FbLatW-1:0]        lat;     // latency at the write stage, from stage 2
  } ev_rec_t;

  // Result of the event, carried to the write stage
  typedef struct packed {
    fb_ctx_t                  fb;
    logic [OffsetW-1:0]       una_bdp;
    logic sample;                           // RTT sample taken
    logic                     first;
    logic [SampleW-1:0]       rtt;
    logic [StampW-1:0]        dev;          // |M - srtt / 8| after the sample
    logic [FlowIdW-1:0] flow;
    logic                     write;
    logic                     recip;
    logic                     wake;
    logic                     restart;
    logic                     raised;       // the rate rose
    logic [ClassW-1:0]        cls;
    logic                     rsp;
    logic                     rsp_error;
    logic [GenW-1:0]          rsp_gen;
    logic                     drop;
    rcc_drop_e                drop_reason;
    logic                     report;
    logic [FbLatW-1:0]        lat;
    rcc_fb_timer_t            timer;
  } result_t;

  // REQUESTS
  // Events before init ends are ignored.
  logic issue_fire;

  assign issue_fire = issue_valid_i && init_done_o;

  // CLASS REGISTERS
  // A copy in flops feeds every class lookup and the MTU, so that a
  // register write reaches the pipeline one cycle later. Without it the
  // port budget sits in front of the BDP sums and RTO clamps of the apply
  // stage.
  rcc_cls_cfg_t [NumClassesMax-1:0] cls_cfg_q;
  logic         [         LenW-1:0] mtu_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cls_cfg_q <= '0;
      mtu_q     <= '0;
    end else begin
      cls_cfg_q <= cls_cfg_i;
      mtu_q     <= glb_cfg_i.mtu;
    end
  end

  // WRITE STAGE
  logic    [StageWrite:StageRecip] result_valid_q;
  result_t [StageWrite:StageRecip] result_q;
  logic                            recip_valid;
  logic    [        IntervalW-1:0] recip_interval;
  result_t                         write_result;
  fb_ctx_t                         write_fb;
  logic                            write_valid;

  always_comb begin
    write_result = result_q[StageWrite];
    write_fb     = write_result.fb;
    if (write_result.recip) begin
      write_fb.interval = recip_interval;
    end
  end

  assign write_valid = result_valid_q[StageWrite];

  // EVENT RECORDS
  // Cycles until the youngest younger event of the written flow writes
  localparam int unsigned PinW = $clog2(StageWrite + 1);

  logic    [StageRate:1] ev_valid_q;
  ev_rec_t [StageRate:1] ev_q;
  logic    [FlowIdW-1:0] follow_flow;
  logic                  follow_older;
  logic    [   PinW-1:0] write_pin;

  // CONTEXT BANKS
  logic                  fb_rd_data_valid;
  fb_ctx_t               fb_rd_fb;
  tx_ctx_t               fb_rd_tx;

  rcc_ctx_banks #(
      .Cfg       (Cfg),
      .fb_ctx_t  (fb_ctx_t),
      .tx_ctx_t  (tx_ctx_t),
      .PinW      (PinW),
      .HoldCycles(StageWrite - 1)
  ) u_banks (
      .clk               (clk),
      .rst_n             (rst_n),
      .init_done_o       (init_done_o),
      .fb_rd_valid_i     (issue_valid_i),
      .fb_rd_flow_i      (issue_evt_i.flow),
      .fb_rd_bank_i      (issue_bank_i),
      .bank_block_o      (bank_block_o),
      .drain_hold_o      (drain_hold_o),
      .fb_room_o         (fb_room_o),
      .fb_rd_data_valid_o(fb_rd_data_valid),
      .fb_rd_fb_o        (fb_rd_fb),
      .fb_rd_tx_o        (fb_rd_tx),
      .room_valid_i      (ev_valid_q[1]),
      .room_flow_i       (follow_flow),
      .room_older_i      (follow_older),
      .fb_wr_valid_i     (write_valid),
      .fb_wr_write_i     (write_result.write),
      .fb_wr_flow_i      (write_result.flow),
      .fb_wr_data_i      (write_fb),
      .fb_wr_pin_i       (write_pin),
      .tx_rd_valid_i     (tx_rd_valid_i),
      .tx_rd_flow_i      (tx_rd_flow_i),
      .tx_rd_data_valid_o(tx_rd_data_valid_o),
      .tx_rd_fb_o        (tx_rd_fb_o),
      .tx_rd_tx_o        (tx_rd_tx_o),
      .tx_wr_valid_i     (tx_wr_valid_i),
      .tx_wr_flow_i      (tx_wr_flow_i),
      .tx_wr_data_i      (tx_wr_data_i),
      .tx_wbuf_free_o    (tx_wbuf_free_o)
  );

  // EVENT RECORDS AND FORWARDING
  result_t               result;
  fb_ctx_t               early_fb;
  logic    [OffsetW-1:0] early_una_bdp;
  fb_ctx_t               base_fb;
  fb_ctx_t               fwd_fb;
  logic    [OffsetW-1:0] fwd_una_bdp;
  logic                  fwd_chain;
  logic                  fwd_chain2;

  rcc_fb_event #(
      .Cfg       (Cfg),
      .evt_t     (evt_t),
      .fb_ctx_t  (fb_ctx_t),
      .ev_rec_t  (ev_rec_t),
      .result_t  (result_t),
      .StageData (StageData),
      .StageApply(StageApply),
      .StageRate (StageRate),
      .StageRecip(StageRecip),
      .StageWrite(StageWrite),
      .PinW      (PinW)
  ) u_event (
      .clk            (clk),
      .rst_n          (rst_n),
      .cls_cfg_i      (cls_cfg_q),
      .now_i          (now_i),
      .issue_fire_i   (issue_fire),
      .issue_evt_i    (issue_evt_i),
      .ev_valid_o     (ev_valid_q),
      .ev_o           (ev_q),
      .apply_fb_i     (early_fb),
      .apply_una_bdp_i(early_una_bdp),
      .rate_fb_i      (base_fb),
      .rate_una_bdp_i (result.una_bdp),
      .result_valid_i (result_valid_q),
      .result_i       (result_q),
      .write_fb_i     (write_fb),
      .follow_flow_o  (follow_flow),
      .follow_older_o (follow_older),
      .write_pin_o    (write_pin),
      .rd_fb_i        (fb_rd_fb),
      .fwd_fb_o       (fwd_fb),
      .fwd_una_bdp_o  (fwd_una_bdp),
      .fwd_chain_o    (fwd_chain),
      .fwd_chain2_o   (fwd_chain2)
  );

  // Words at the apply stage
  fb_ctx_t               apply_fb_q;
  logic    [OffsetW-1:0] apply_una_bdp_q;
  tx_ctx_t               apply_tx_q;
  logic    [ StampW-1:0] apply_idle_q;  // elapsed(event time, TX.idle_since)
  logic    [ StampW-1:0] apply_rto_min_q;
  logic    [ StampW-1:0] apply_rto_max_q;
  logic                  apply_chain_q;
  logic                  apply_chain2_q;

  always_ff @(posedge clk) begin
    if (fb_rd_data_valid) begin
      apply_fb_q      <= fwd_fb;
      apply_una_bdp_q <= fwd_una_bdp;
      apply_tx_q      <= fb_rd_tx;
      apply_idle_q    <= elapsed(ev_q[StageData].stamp, fb_rd_tx.idle_since, Cfg.stamp_w);
      // The RTO limits follow the class as read from the tables, and not
      // the forwarded one, to keep the lookup off the forwarding loop. Only
      // a SETUP changes the class, and it leaves last_prog too recent for a
      // check right behind it to reach its time.
      apply_rto_min_q <= cls_cfg_q[fb_rd_fb.cls].rto_min;
      apply_rto_max_q <= cls_cfg_q[fb_rd_fb.cls].rto_max;
      apply_chain_q   <= fwd_chain;
      apply_chain2_q  <= fwd_chain2;
    end
  end

  // RTT SAMPLE
  logic                     rtt_ok;
  logic [      SampleW-1:0] rtt_sample;
  logic [NumClassesMax-1:0] rtt_above;
  logic [       StampW-1:0] srtt_next;
  logic [       StampW-1:0] dev;
  logic [       StampW-1:0] var_in;
  logic [       StampW-1:0] var_next;
  logic [       StampW-1:0] rto_in;
  logic [       StampW-1:0] rto_next;
  logic [      SampleW-1:0] rtt_sample_q;

  rcc_delay_est u_delay_est (
      .clk           (clk),
      .rst_n         (rst_n),
      .cls_cfg_i     (cls_cfg_q),
      .issue_valid_i (issue_fire),
      .time_i        (issue_evt_i.t_in),
      .ts_echo_i     (issue_evt_i.ts_echo),
      .sample_ok_o   (rtt_ok),
      .sample_o      (rtt_sample),
      .above_target_o(rtt_above),
      .srtt_i        (apply_fb_q.srtt),
      .srtt_o        (srtt_next),
      .dev_sample_i  (rtt_sample_q),
      .dev_srtt_i    (base_fb.srtt),
      .dev_o         (dev),
      .var_first_i   (result_q[StageVar].first),
      .var_sample_i  (result_q[StageVar].rtt),
      .var_dev_i     (result_q[StageVar].dev),
      .var_rttvar_i  (var_in),
      .var_rttvar_o  (var_next),
      .rto_cls_i     (result_q[StageRto].fb.cls),
      .rto_srtt_i    (result_q[StageRto].fb.srtt),
      .rto_rttvar_i  (result_q[StageRto].fb.rttvar),
      .rto_o         (rto_next)
  );

  // The newest older event of the flow past StageVar or StageRto holds the
  // current rttvar or rto, unless this event is a SETUP, which clears both
  // (its restart flag marks it). An event forwarded to this one before the
  // field closed is at most as far behind it as StageData is behind the
  // stage, so only that window is searched.
  localparam int unsigned VarReach = 2 * StageVar - StageData;
  localparam int unsigned RtoReach = 2 * StageRto - StageData;

  logic [RtoReach:StageRto] rto_pick;  // one-hot, the stage that holds the current rto

  always_comb begin
    var_in = result_q[StageVar].fb.rttvar;
    if (!result_q[StageVar].restart) begin
      for (int stage = VarReach; stage > int'(StageVar); stage--) begin
        if (result_valid_q[stage] && (result_q[stage].flow == result_q[StageVar].flow)) begin
          var_in = result_q[stage].fb.rttvar;
        end
      end
    end
    rto_pick = '0;
    rto_pick[StageRto] = 1'b1;
    if (!result_q[StageRto].restart) begin
      for (int stage = RtoReach; stage > int'(StageRto); stage--) begin
        if (result_valid_q[stage] && (result_q[stage].flow == result_q[StageRto].flow)) begin
          rto_pick = '0;
          rto_pick[stage] = 1'b1;
        end
      end
    end
  end

  // APPLY STAGE
  rcc_fb_modify #(
      .Cfg     (Cfg),
      .fb_ctx_t(fb_ctx_t),
      .tx_ctx_t(tx_ctx_t)
  ) u_modify (
      .clk               (clk),
      .rst_n             (rst_n),
      .cls_cfg_i         (cls_cfg_q),
      .mtu_i             (mtu_q),
      .valid_i           (ev_valid_q[StageApply]),
      .kind_i            (ev_q[StageApply].kind),
      .gen_i             (ev_q[StageApply].gen),
      .offset_i          (ev_q[StageApply].offset),
      .args_i            (ev_q[StageApply].args),
      .stamp_i           (ev_q[StageApply].stamp),
      .ecn_i             (ev_q[StageApply].ecn),
      .cnp_i             (ev_q[StageApply].cnp),
      .fb_i              (apply_fb_q),
      .una_bdp_i         (apply_una_bdp_q),
      .tx_i              (apply_tx_q),
      .idle_elapsed_i    (apply_idle_q),
      .rto_min_i         (apply_rto_min_q),
      .rto_max_i         (apply_rto_max_q),
      .chain_i           (apply_chain_q),
      .chain2_i          (apply_chain2_q),
      .settled_rate_i    (result_q[StageRecip].fb.rate),
      .settled_window_i  (result_q[StageRecip].fb.window),
      .settled_last_dec_i(result_q[StageRecip].fb.last_dec),
      .rtt_ok_i          (rtt_ok),
      .rtt_above_i       (rtt_above),
      .srtt_next_i       (srtt_next),
      .early_fb_o        (early_fb),
      .early_una_bdp_o   (early_una_bdp),
      .base_fb_o         (base_fb),
      .fb_o              (result.fb),
      .una_bdp_o         (result.una_bdp),
      .write_o           (result.write),
      .recip_o           (result.recip),
      .wake_o            (result.wake),
      .restart_o         (result.restart),
      .raised_o          (result.raised),
      .cls_o             (result.cls),
      .rsp_o             (result.rsp),
      .rsp_error_o       (result.rsp_error),
      .rsp_gen_o         (result.rsp_gen),
      .drop_o            (result.drop),
      .drop_reason_o     (result.drop_reason),
      .sample_o          (result.sample),
      .first_o           (result.first),
      .timer_o           (result.timer)
  );

  // The sample waits a cycle for the rate stage
  always_ff @(posedge clk) begin
    if (ev_valid_q[StageApply]) begin
      rtt_sample_q <= rtt_sample;
    end
  end

  assign result.flow   = ev_q[StageRate].flow;
  assign result.rtt    = rtt_sample_q;
  assign result.dev    = dev;
  assign result.report = ev_q[StageRate].report;
  assign result.lat    = ev_q[StageRate].lat;

  // A command response carries the TX word. Commands are one at a time, so
  // one register holds it until the response.
  tx_ctx_t cmd_tx_q;

  always_ff @(posedge clk) begin
    if (ev_valid_q[StageApply] &&
        (ev_q[StageApply].kind inside {EvSetup, EvTeardown, EvModify, EvRead})) begin
      cmd_tx_q <= apply_tx_q;
    end
  end

  // RTO BACKOFF AND TIMER DEADLINE
  // An RTO sets rto = min(2 x effective RTO, RTO_MAX) from the rto it
  // closes with. Two stages later the timer request takes the effective RTO
  // of the written rto and the base time of its deadline, and a stage after
  // that the deadline itself. The RTO limits of the result's class are
  // looked up a stage ahead of each use, because the class select fans out
  // to every bit of both limits.
  logic [       StampW-1:0] backoff_min;
  logic [       StampW-1:0] backoff_max;
  logic [       StampW-1:0] backoff_min_q;
  logic [       StampW-1:0] backoff_max_q;
  logic [       StampW-1:0] span_min_q;
  logic [       StampW-1:0] span_max_q;
  logic [       StampW-1:0] backoff_twice;
  logic [         StampW:0] backoff_min_twice;
  logic [       StampW-1:0] rto_backoff;
  logic [       StampW-1:0] span_min;
  logic [       StampW-1:0] span_max;
  logic [       StampW-1:0] span_rto;

  // Every rto that rto_in can take is held against the limits ahead of the
  // flow match, which then only selects.
  logic [RtoReach:StageRto] rto_below;
  logic [RtoReach:StageRto] rto_above;
  logic                     pick_below;
  logic                     pick_above;

  always_comb begin
    backoff_min       = backoff_min_q;
    backoff_max       = backoff_max_q;
    backoff_min_twice = {backoff_min, 1'b0};
    rto_in            = '0;
    pick_below        = 1'b0;
    pick_above        = 1'b0;
    for (int unsigned stage = StageRto; stage <= RtoReach; stage++) begin
      rto_below[stage] = result_q[stage].fb.rto < backoff_min;
      rto_above[stage] = {result_q[stage].fb.rto, 1'b0} > {1'b0, backoff_max};
      rto_in = rto_in | ({StampW{rto_pick[stage]}} & result_q[stage].fb.rto);
      pick_below = pick_below || (rto_pick[stage] && rto_below[stage]);
      pick_above = pick_above || (rto_pick[stage] && rto_above[stage]);
    end
    backoff_twice = rto_in << 1;
    if (pick_below) begin
      rto_backoff = (backoff_min_twice > {1'b0, backoff_max}) ? backoff_max :
          backoff_min_twice[StampW-1:0];
    end else begin
      rto_backoff = pick_above ? backoff_max : backoff_twice;
    end

    span_min = span_min_q;
    span_max = span_max_q;
    span_rto = result_q[StageSpan-1].fb.rto;
    if (span_rto < span_min) begin
      span_rto = span_min;
    end else if (span_rto > span_max) begin
      span_rto = span_max;
    end
  end

  always_ff @(posedge clk) begin
    if (result_valid_q[StageRto-1]) begin
      backoff_min_q <= cls_cfg_q[result_q[StageRto-1].fb.cls].rto_min;
      backoff_max_q <= cls_cfg_q[result_q[StageRto-1].fb.cls].rto_max;
    end
    if (result_valid_q[StageSpan-2]) begin
      span_min_q <= cls_cfg_q[result_q[StageSpan-2].fb.cls].rto_min;
      span_max_q <= cls_cfg_q[result_q[StageSpan-2].fb.cls].rto_max;
    end
  end

  // RECIPROCAL STAGES
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid_q <= '0;
    end else begin
      result_valid_q <= {result_valid_q[StageWrite-1:StageRecip], ev_valid_q[StageRate]};
    end
  end

  always_ff @(posedge clk) begin
    if (ev_valid_q[StageRate]) begin
      result_q[StageRecip] <= result;
    end
    for (int unsigned stage = StageRecip + 1; stage <= StageWrite; stage++) begin
      if (result_valid_q[stage-1]) begin
        result_q[stage] <= result_q[stage-1];
        if (stage == StageVar + 1) begin
          result_q[stage].fb.rttvar <= result_q[stage-1].sample ? var_next : var_in;
        end
        if (stage == StageRto + 1) begin
          result_q[stage].fb.rto <= result_q[stage-1].sample ? rto_next :
              (result_q[stage-1].timer.backoff ? rto_backoff : rto_in);
        end
        if (stage == StageSpan) begin
          result_q[stage].timer.span <= span_rto;
          if (result_q[stage-1].timer.from_idle) begin
            result_q[stage].timer.deadline <= result_q[stage-1].timer.span;
          end else if (result_q[stage-1].timer.from_prog) begin
            result_q[stage].timer.deadline <= result_q[stage-1].fb.last_prog;
          end
        end
        if (stage == StageDeadline) begin
          result_q[stage].timer.deadline <= result_q[stage-1].timer.deadline +
              result_q[stage-1].timer.span;
        end
      end
    end
  end

  rcc_rate_unit u_rate_unit (
      .clk             (clk),
      .rst_n           (rst_n),
      .recip_valid_i   (result_valid_q[StageRecip] && result_q[StageRecip].recip),
      .recip_rate_i    (result_q[StageRecip].fb.rate),
      .recip_valid_o   (recip_valid),
      .recip_interval_o(recip_interval)
  );

  // SIDE EFFECTS
  // Sent the cycle after the FB write enters its write buffer, where every
  // transmit read already finds it. An event that raised the rate restarts
  // its flow, so that a listed flow's next pass reads the new interval.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wake_valid_o    <= 1'b0;
      cmd_rsp_valid_o <= 1'b0;
      drop_valid_o    <= 1'b0;
      fb_lat_valid_o  <= 1'b0;
    end else begin
      wake_valid_o    <= write_valid && write_result.wake;
      cmd_rsp_valid_o <= write_valid && write_result.rsp;
      drop_valid_o    <= write_valid && write_result.drop;
      fb_lat_valid_o  <= write_valid && write_result.report;
    end
  end

  always_ff @(posedge clk) begin
    wake_o.flow     <= write_result.flow;
    wake_o.cls      <= write_result.cls;
    wake_o.restart  <= write_result.restart || write_result.raised;
    cmd_rsp_o.tx    <= cmd_tx_q;
    cmd_rsp_o.fb    <= write_fb;
    cmd_rsp_o.gen   <= write_result.rsp_gen;
    cmd_rsp_o.error <= write_result.rsp_error;
    drop_reason_o   <= write_result.drop_reason;
    drop_cls_o      <= write_result.cls;
    fb_lat_o        <= write_result.lat;
  end

  // DEPTH SAMPLES AND EVENT STATISTICS
  rcc_fb_report #(
      .ev_stat_t(ev_stat_t)
  ) u_report (
      .clk            (clk),
      .rst_n          (rst_n),
      .stage_valid_i  (ev_valid_q[StageRate]),
      .stage_path_i   (ev_q[StageRate].path),
      .stage_qdepth_i (ev_q[StageRate].qdepth),
      .stage_kind_i   (ev_q[StageRate].kind),
      .stage_ecn_i    (ev_q[StageRate].ecn),
      .stage_cnp_i    (ev_q[StageRate].cnp),
      .stage_drop_i   (result.drop),
      .stage_cls_i    (result.cls),
      .stage_dest_i   (result.fb.dest),
      .sample_valid_o (sample_valid_o),
      .sample_dest_o  (sample_dest_o),
      .sample_path_o  (sample_path_o),
      .sample_qdepth_o(sample_qdepth_o),
      .sample_ack_o   (sample_ack_o),
      .ev_stat_o      (ev_stat_o)
  );

  // TIMER AND PATH OUTPUTS
  // Timer requests leave from the write stage through their queue. An RTO
  // and its path failure are reported with the other side effects.
  rcc_fb_timer #(
      .Depth  (TimerQueueDepth),
      .timer_t(rcc_fb_timer_t)
  ) u_fb_timer (
      .clk           (clk),
      .rst_n         (rst_n),
      .check_take_i  (check_take_i),
      .check_room_o  (check_room_o),
      .valid_i       (write_valid),
      .flow_i        (write_result.flow),
      .timer_i       (write_result.timer),
      .req_valid_o   (timer_req_valid_o),
      .req_ready_i   (timer_req_ready_i),
      .req_kind_o    (timer_req_kind_o),
      .req_flow_o    (timer_req_flow_o),
      .req_deadline_o(timer_req_deadline_o),
      .req_check_o   (timer_req_check_o)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rto_event_o  <= 1'b0;
      rts_resend_o <= 1'b0;
      fail_valid_o <= 1'b0;
    end else begin
      rto_event_o  <= write_valid && write_result.timer.rto_event;
      rts_resend_o <= write_valid && write_result.timer.rts_resend;
      fail_valid_o <= write_valid && write_result.timer.rto_event;
    end
  end

  always_ff @(posedge clk) begin
    rto_cls_o   <= write_fb.cls;
    fail_dest_o <= DestIdW'(write_fb.dest);
    fail_path_o <= write_result.timer.fail_path;
  end

  // Only MTU of the global registers is used here
  logic unused_inputs;

  assign unused_inputs = ^{glb_cfg_i, recip_valid,
                           write_result.una_bdp, write_result.sample, write_result.first,
                           write_result.rtt, write_result.dev};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_issue_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) issue_valid_i |-> init_done_o)
  else $error("rcc_ctx_store: event issued before init ended");

  a_known_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_valid_i |-> issue_evt_i.kind inside {EvAck, EvNack, EvGrant, EvCnp, EvPost, EvSetup,
                                                 EvTeardown, EvModify, EvRead, EvRtoCheck})
  else $error("rcc_ctx_store: unknown event kind");

  // The specification's bound, from the transfer of an external event to
  // its FB write or drop
  a_fb_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      fb_lat_valid_o |-> fb_lat_o <= FbLatW'(FbLatBound))
  else
    $error(
        "rcc_ctx_store: feedback event left the pipeline %0d cycles after its transfer", fb_lat_o
    );

  // Events move one stage a cycle, so a plain shift register follows t_in
  logic [TimeW-1:0] shadow_t_in[StageWrite:1];
  logic [TimeW-1:0] want_age;

  always_ff @(posedge clk) begin
    shadow_t_in[1] <= issue_evt_i.t_in;
    for (int unsigned stage = 2; stage <= StageWrite; stage++) begin
      shadow_t_in[stage] <= shadow_t_in[stage-1];
    end
  end

  assign want_age = now_i - shadow_t_in[StageWrite];

  a_latency_value :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_valid && write_result.report |->
      write_result.lat == ((want_age > TimeW'((1 << FbLatW) - 1)) ? '1 : want_age[FbLatW-1:0]))
  else
    $error(
        "rcc_ctx_store: latency %0d of flow %0h, want %0d",
        $sampled(
            write_result.lat
        ),
        $sampled(
            write_result.flow
        ),
        $sampled(
            want_age
        )
    );

  a_recip_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      recip_valid == (write_valid && write_result.recip))
  else $error("rcc_ctx_store: reciprocal out of step with the write stage");

  a_raise_wakes :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_valid && write_result.raised |-> write_result.wake && write_result.write)
  else $error("rcc_ctx_store: rate of flow %0h raised without a wake", write_result.flow);

  // One command at a time
  logic cmd_in_flight;

  always_comb begin
    cmd_in_flight = 1'b0;
    for (int unsigned stage = 1; stage <= StageRate; stage++) begin
      if (ev_valid_q[stage] && ev_q[stage].kind inside {EvSetup, EvTeardown, EvModify, EvRead})
      begin
        cmd_in_flight = 1'b1;
      end
    end
    for (int unsigned stage = StageRecip; stage <= StageWrite; stage++) begin
      if (result_valid_q[stage] && result_q[stage].rsp) begin
        cmd_in_flight = 1'b1;
      end
    end
  end

  a_one_command :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_valid_i && (issue_evt_i.kind inside {EvSetup, EvTeardown, EvModify, EvRead})
      |-> !cmd_in_flight)
  else $error("rcc_ctx_store: second command in the pipeline");

  // A shadow of FB takes each result as it is applied, and the apply stage
  // must see exactly it, apart from the fields that close in later stages.
  localparam int unsigned FlowIndexW = $clog2(Cfg.num_flows);

  fb_ctx_t shadow_early  [Cfg.num_flows];
  fb_ctx_t shadow_applied[Cfg.num_flows];

  always_ff @(posedge clk) begin
    if (ev_valid_q[StageApply]) begin
      shadow_early[ev_q[StageApply].flow[FlowIndexW-1:0]] <= early_fb;
    end
    if (ev_valid_q[StageRate]) begin
      shadow_applied[result.flow[FlowIndexW-1:0]] <= result.fb;
    end
  end

  // The check stage must see the checked fields of every older event, and
  // the rate stage the rate, window and last_dec.
  logic    [FlowIndexW-1:0] apply_flow;
  fb_ctx_t                  apply_want;
  fb_ctx_t                  apply_got;
  logic    [FlowIndexW-1:0] rate_flow;
  logic    [     RateW-1:0] rate_want;
  logic    [   OffsetW-1:0] window_want;
  logic    [    StampW-1:0] last_dec_want;

  // A flow with no applied event yet reads as after init
  logic                     shadow_early_seen  [Cfg.num_flows];
  logic                     shadow_applied_seen[Cfg.num_flows];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned flow = 0; flow < Cfg.num_flows; flow ++) begin
        shadow_early_seen[flow]   <= 1'b0;
        shadow_applied_seen[flow] <= 1'b0;
      end
    end else begin
      if (ev_valid_q[StageApply]) begin
        shadow_early_seen[ev_q[StageApply].flow[FlowIndexW-1:0]] <= 1'b1;
      end
      if (ev_valid_q[StageRate]) begin
        shadow_applied_seen[result.flow[FlowIndexW-1:0]] <= 1'b1;
      end
    end
  end

  always_comb begin
    apply_flow          = ev_q[StageApply].flow[FlowIndexW-1:0];
    apply_want          = shadow_early_seen[apply_flow] ? shadow_early[apply_flow] : '0;
    apply_got           = apply_fb_q;
    apply_want.interval = '0;
    apply_got.interval  = '0;
    apply_want.rttvar   = '0;
    apply_got.rttvar    = '0;
    apply_want.rto      = '0;
    apply_got.rto       = '0;
    apply_want.rate     = '0;
    apply_got.rate      = '0;
    apply_want.window   = '0;
    apply_got.window    = '0;
    apply_want.last_dec = '0;
    apply_got.last_dec  = '0;
    rate_flow           = ev_q[StageRate].flow[FlowIndexW-1:0];
    rate_want           = '0;
    window_want         = '0;
    last_dec_want       = '0;
    if (shadow_applied_seen[rate_flow]) begin
      rate_want     = shadow_applied[rate_flow].rate;
      window_want   = shadow_applied[rate_flow].window;
      last_dec_want = shadow_applied[rate_flow].last_dec;
    end
  end

  a_apply_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      ev_valid_q[StageApply] |-> apply_got == apply_want)
  else $error("rcc_ctx_store: event of flow %0h applied to a stale FB word", apply_flow);

  // An event that sets a field itself is checked only on the others
  logic rate_set;
  logic window_set;
  logic last_dec_set;

  assign rate_set     = u_modify.u_rate.base_q.write && (ev_q[StageRate].kind inside {EvSetup, EvModify});
  assign window_set = u_modify.u_rate.base_q.write && (ev_q[StageRate].kind == EvSetup);
  assign last_dec_set = window_set;

  a_rate_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      ev_valid_q[StageRate] |->
      (rate_set || u_modify.u_rate.rate_q == rate_want) &&
      (window_set || u_modify.u_rate.window_q == window_want) &&
      (last_dec_set || u_modify.u_rate.last_dec_q == last_dec_want))
  else $error("rcc_ctx_store: event of flow %0h applied to a stale rate or window", rate_flow);
`endif

endmodule
