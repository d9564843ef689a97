// Per-flow transmit pipeline: context read, pacing and credit checks, decision, TX write and completion.
module rcc_tx_pipe
  import rcc_pkg::*;
  import rcc_tx_pkg::*;
#(
    parameter rcc_cfg_t Cfg = RccCfgFull,
    parameter type fb_ctx_t = rcc_fb_ctx_t,
    parameter type tx_ctx_t = rcc_tx_ctx_t,
    parameter type done_t = rcc_tx_done_t,
    parameter type dec_t = rcc_decision_t,
    parameter int unsigned ChooseLatency = PathChooseLatency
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

    // Deficit refund of each class: the pop was debited one MTU, the pass used len
    output logic [NumClassesMax-1:0][LenW-1:0] refund_o,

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
    input  logic               timer_req_ready_i,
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
  // cycle 3. Steps 1 to 4 take one stage each, so the outcome is known in
  // cycle 8, which asks for a path. The answer lands in cycle 13, and the TX
  // write, decision push, refund, timer arm and statistics leave in cycle 14,
  // the completion in cycle 15. The pipeline never stalls.
  localparam int unsigned StageRead = 1;
  localparam int unsigned StageData = StageRead + TxReadLatency;
  localparam int unsigned StageCtx = StageData + 1;
  localparam int unsigned StageDiff = StageCtx + 1;
  localparam int unsigned StageSpace = StageDiff + 1;
  localparam int unsigned StageElig = StageSpace + 1;
  localparam int unsigned StageMake = StageElig + 1;
  localparam int unsigned StagePath = StageMake + ChooseLatency;
  localparam int unsigned StageWrite = StagePath + 1;
  localparam int unsigned StageDone = StageWrite + 1;

  localparam int unsigned QueueDepth = Cfg.dec_queue_depth;
  localparam int unsigned QueueCountW = $clog2(QueueDepth + 1);
  localparam int unsigned PendingW = $clog2(StageWrite + 1);
  localparam int unsigned BusyW = $clog2(StageWrite + 1);
  localparam int unsigned ArmDepth = 20;
  localparam int unsigned ArmCountW = $clog2(ArmDepth + 1);

  if (ArmDepth < StageWrite + 2) begin : g_arm_depth_check
    $error("rcc_tx_pipe: arm queue of %0d cannot cover the passes in flight", ArmDepth);
  end

  // The write stage ends a pass, so it must come TxPipeDepth cycles after
  // the pop, as the service bound counts
  if (StageWrite != TxPipeDepth) begin : g_depth_check
    $error("rcc_tx_pipe: write stage %0d differs from TxPipeDepth %0d", StageWrite, TxPipeDepth);
  end

  logic         [StageDone:StageRead] live_q;
  rcc_tx_slot_t                       read_q;
  rcc_tx_slot_t                       wait_q;
  rcc_tx_slot_t                       data_q;
  rcc_tx_slot_t                       read_d;
  rcc_tx_slot_t                       read_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= '0;
    end else begin
      live_q <= {live_q[StageDone-1:StageRead], pop_valid_i};
    end
  end

  always_ff @(posedge clk) begin
    read_q <= read_d;
    wait_q <= read_slot;
    data_q <= wait_q;
  end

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
  logic [ CtxBanks-1:0]            read_hit;
  logic [ CtxBanks-1:0]            retire_hit;
  logic [ CtxBanks-1:0][BusyW-1:0] bank_busy_q;
  logic [ CtxBanks-1:0][BusyW-1:0] bank_busy;
  logic [ PendingW-1:0]            pending;
  logic [QueueCountW:0]            queue_used;
  logic [ CtxBankW-1:0]            write_bank;

  always_comb begin
    for (int b = 0; b < CtxBanks; b++) begin
      read_hit[b]   = live_q[StageRead] && (read_slot.bank == CtxBankW'(b));
      retire_hit[b] = live_q[StageWrite] && (write_bank == CtxBankW'(b));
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

  assign queue_used = (QueueCountW + 1)'(pending) + (QueueCountW + 1)'(queue_count_i);

  // ARM QUEUE
  // Every pass in flight may arm, so a pop waits while the queue lacks room
  // for all of them and one more. The room is formed a cycle ahead from the
  // count and the passes in flight, with one more pass allowed for the pop
  // of this cycle, to keep the sum off the pop path.
  typedef struct packed {
    logic [FlowIdW-1:0] flow;
    logic [StampW-1:0] deadline;
  } arm_t;

  logic                 arm_valid;
  arm_t                 arm_in;
  arm_t                 arm_out;
  logic                 arm_full;
  logic                 arm_empty;
  logic [ArmCountW-1:0] arm_count;
  logic                 arm_room_q;

  rcc_fifo #(
      .T    (arm_t),
      .Depth(ArmDepth)
  ) u_arms (
      .clk    (clk),
      .rst_n  (rst_n),
      .push_i (arm_valid),
      .data_i (arm_in),
      .full_o (arm_full),
      .pop_i  (timer_req_valid_o && timer_req_ready_i),
      .data_o (arm_out),
      .empty_o(arm_empty),
      .count_o(arm_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arm_room_q <= 1'b0;
    end else begin
      arm_room_q <= ((ArmCountW + 1)'(arm_count) + (ArmCountW + 1)'(arm_valid) +
                     (ArmCountW + 1)'(pending) + (ArmCountW + 1)'(2)) <= (ArmCountW + 1)'(ArmDepth);
    end
  end

  // PROBE SLOT
  // A probe decision enters only in a cycle whose write stage pushes none of
  // its own. While one waits and the pop of this cycle and every stage before
  // the write stage hold a pass, the next pop is skipped, so a free write
  // slot reaches the probe StageWrite cycles later.
  logic probe_skip_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      probe_skip_q <= 1'b0;
    end else begin
      probe_skip_q <= probe_dec_valid_i && !probe_dec_ready_o && !probe_skip_q && pop_valid_i
          && (&live_q[StageWrite-1:StageRead]);
    end
  end

  assign room_o = (queue_used < (QueueCountW + 1)'(QueueDepth)) && arm_room_q && !probe_skip_q;

  assign timer_req_valid_o = !arm_empty;
  assign timer_req_flow_o = arm_out.flow;
  assign timer_req_deadline_o = arm_out.deadline;

  // STEPS 1 AND 2: CONTEXT AND CREDIT
  rcc_tx_ctx_word_t   ctx_q;
  rcc_tx_space_word_t space_q;

  rcc_tx_credit #(
      .Cfg     (Cfg),
      .fb_ctx_t(fb_ctx_t),
      .tx_ctx_t(tx_ctx_t)
  ) u_credit (
      .clk          (clk),
      .rst_n        (rst_n),
      .live_diff_i  (live_q[StageDiff]),
      .flowlet_gap_i(glb_cfg_i.flowlet_gap),
      .cls_cfg_i    (cls_cfg_i),
      .now_i        (now_i),
      .data_slot_i  (data_q),
      .fb_i         (tx_rd_fb_i),
      .tx_i         (tx_rd_tx_i),
      .ctx_o        (ctx_q),
      .space_o      (space_q)
  );

  // STEPS 3 AND 4: SPACING, ELIGIBILITY AND OUTCOME
  rcc_tx_make_word_t make_q;

  rcc_tx_elig #(
      .Cfg(Cfg)
  ) u_elig (
      .clk        (clk),
      .rst_n      (rst_n),
      .live_elig_i(live_q[StageElig]),
      .space_i    (space_q),
      .make_o     (make_q)
  );

  // STEPS 5 TO 7: DECISION, PATH, WRITE AND COMPLETION
  rcc_tx_emit #(
      .Cfg          (Cfg),
      .tx_ctx_t     (tx_ctx_t),
      .done_t       (done_t),
      .dec_t        (dec_t),
      .ChooseLatency(ChooseLatency)
  ) u_emit (
      .clk                 (clk),
      .rst_n               (rst_n),
      .unreach_retry_i     (glb_cfg_i.unreach_retry),
      .now_i               (now_i),
      .live_make_i         (live_q[StageMake]),
      .live_path_i         (live_q[StagePath]),
      .live_write_i        (live_q[StageWrite]),
      .live_done_i         (live_q[StageDone]),
      .make_i              (make_q),
      .choose_valid_o      (choose_valid_o),
      .choose_dest_o       (choose_dest_o),
      .choose_cur_o        (choose_cur_o),
      .choose_policy_o     (choose_policy_o),
      .choose_gap_o        (choose_gap_o),
      .choose_valid_i      (choose_valid_i),
      .choose_path_i       (choose_path_i),
      .choose_none_i       (choose_none_i),
      .probe_dec_valid_i   (probe_dec_valid_i),
      .probe_dec_ready_o   (probe_dec_ready_o),
      .probe_dec_dest_i    (probe_dec_dest_i),
      .probe_dec_path_i    (probe_dec_path_i),
      .queue_used_i        (queue_used),
      .tx_wr_valid_o       (tx_wr_valid_o),
      .tx_wr_flow_o        (tx_wr_flow_o),
      .tx_wr_data_o        (tx_wr_data_o),
      .write_bank_o        (write_bank),
      .refund_o            (refund_o),
      .timer_req_valid_o   (arm_valid),
      .timer_req_flow_o    (arm_in.flow),
      .timer_req_deadline_o(arm_in.deadline),
      .push_valid_o        (push_valid_o),
      .push_dec_o          (push_dec_o),
      .done_valid_o        (done_valid_o),
      .done_o              (done_o),
      .unreach_o           (unreach_o),
      .dec_stat_o          (dec_stat_o)
  );

  // Configuration fields this pipeline does not use, and the captured
  // context, which only the assertions read
  logic unused_fields;
  assign unused_fields = ^{
    tx_rd_data_valid_i,
    glb_cfg_i.mtu,
    glb_cfg_i.probe_interval,
    glb_cfg_i.hysteresis,
    glb_cfg_i.fail_threshold,
    glb_cfg_i.ewma_shift,
    ctx_q
  };

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [StageDone:StageRead][FlowIdW-1:0] popped_flow_q;

  always_ff @(posedge clk) begin
    popped_flow_q <= {popped_flow_q[StageDone-1:StageRead], pop_flow_i};
  end

  // Context data comes back exactly TxReadLatency cycles after the request
  a_read_latency :
  assert property (@(posedge clk) disable iff (!rst_n) tx_rd_data_valid_i == live_q[StageData])
  else $error("rcc_tx_pipe: context data out of step");

  // The captured context belongs to the pass in that stage
  a_ctx_flow :
  assert property (@(posedge clk) disable iff (!rst_n)
      live_q[StageCtx] |-> ctx_q.slot.flow == popped_flow_q[StageCtx])
  else $error("rcc_tx_pipe: context of another flow");

  // Exactly one completion per pop, for the popped flow
  a_done_per_pop :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid_i |-> ##StageDone done_valid_o)
  else $error("rcc_tx_pipe: pop without completion");

  a_done_flow :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid_o |-> done_o.flow == popped_flow_q[StageDone])
  else $error("rcc_tx_pipe: completion of another flow");

  // No write buffer is ever offered more TX writes than it has room for
  for (genvar b = 0; b < CtxBanks; b++) begin : g_bank_check
    a_wbuf_room :
    assert property (@(posedge clk) disable iff (!rst_n) bank_busy[b] <= BusyW'(tx_wbuf_free_i[b]))
    else $error("rcc_tx_pipe: TX write buffer of bank %0d overcommitted", b);
  end

  // An arm is never refused
  a_arm_room :
  assert property (@(posedge clk) disable iff (!rst_n) arm_valid |-> !arm_full)
  else $error("rcc_tx_pipe: timer arm queue overflow");

  // A waiting probe finds a free push slot within StageWrite + 1 cycles
  // while the queue has room for it and one more pass
  localparam int unsigned ProbeWaitW = $clog2(StageWrite + 3);

  logic                  probe_room;
  logic [ProbeWaitW-1:0] probe_wait_q;

  assign probe_room = queue_used + (QueueCountW + 1)'(2) <= (QueueCountW + 1)'(QueueDepth);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      probe_wait_q <= '0;
    end else if (probe_dec_valid_i && !probe_dec_ready_o && probe_room) begin
      probe_wait_q <= probe_wait_q + ProbeWaitW'(1);
    end else begin
      probe_wait_q <= '0;
    end
  end

  a_probe_wait :
  assert property (@(posedge clk) disable iff (!rst_n) probe_wait_q <= ProbeWaitW'(StageWrite + 1))
  else $error("rcc_tx_pipe: probe decision kept from the queue");

  // Decision queue room covers every decision still in the pipeline
  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) queue_used <= (QueueCountW + 1)'(QueueDepth))
  else $error("rcc_tx_pipe: decision queue overcommitted");
`endif

endmodule
