// Timer unit: per-flow RTO deadline table, its scanner and the check queue.
module rcc_timer
  import rcc_pkg::*;
#(
    parameter rcc_cfg_t Cfg = RccCfgFull,
    localparam int unsigned GrantSlots = NumClassesMax * Cfg.overcommit,
    localparam int unsigned GrantSlotW = $clog2(GrantSlots)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic [  TimeW-1:0] now_i,
    output logic               init_done_o,
    // Arms from the transmit pipeline
    input  logic               tx_req_valid_i,
    output logic               tx_req_ready_o,
    input  logic [FlowIdW-1:0] tx_req_flow_i,
    input  logic [ StampW-1:0] tx_req_deadline_i,
    // Refresh, disarm, re-arm and clear from the feedback pipeline
    input  logic               fb_req_valid_i,
    output logic               fb_req_ready_o,
    input  logic [        1:0] fb_req_kind_i,
    input  logic [FlowIdW-1:0] fb_req_flow_i,
    input  logic [ StampW-1:0] fb_req_deadline_i,
    input  logic [ StampW-1:0] fb_req_check_i,
    // RTO checks to ingress, offered only with room for their answers and
    // spaced while a stream beat waits
    input  logic               check_room_i,
    input  logic               stream_wait_i,
    output logic               rto_valid_o,
    input  logic               rto_ready_i,
    output logic [FlowIdW-1:0] rto_flow_o,
    output logic [ StampW-1:0] rto_deadline_o,

    // Grant-slot timers of the grant scheduler
    input logic [NumClassesMax-1:0][StampW-1:0] grant_timeout_i,
    input logic [GrantSlots-1:0] grant_arm_i,
    input logic [GrantSlots-1:0] grant_clear_i,
    output logic grant_expire_valid_o,
    output logic [GrantSlotW-1:0] grant_expire_slot_o
);

  // PARAMETERS
  localparam int unsigned NumFlows = Cfg.num_flows;
  localparam int unsigned Banks = CtxBanks;
  localparam int unsigned FlowW = $clog2(NumFlows);
  localparam int unsigned RowW = FlowW - CtxBankW;
  localparam int unsigned SlotW = 2;  // four rows per RAM word
  localparam int unsigned WordW = RowW - SlotW;
  localparam int unsigned Words = 1 << WordW;

  // Deadlines are kept in units of 2^CoarseShift cycles, rounded up, over the
  // stored-time width.
  localparam int unsigned CoarseShift = 10;
  localparam int unsigned CoarseW = Cfg.stamp_w - CoarseShift;

  localparam int unsigned QueueDepth = 8;  // requests per bank
  localparam int unsigned CheckDepth = 4;
  localparam int unsigned FrameSlots = 8;  // read slots per scanner reservation
  localparam int unsigned FrameCycles = 2 * FrameSlots;
  localparam int unsigned FrameW = $clog2(FrameSlots);

  if (NumFlows != (1 << FlowW) || RowW < SlotW + 1 || FlowW > FlowIdW) begin : g_flows_check
    $error("rcc_timer: num_flows %0d must be a power of two from 128 to 2^16", NumFlows);
  end
  if (Cfg.stamp_w > StampW || CoarseW < 4) begin : g_stamp_check
    $error("rcc_timer: stamp_w %0d out of range", Cfg.stamp_w);
  end
  if (Cfg.ctx_banks != Banks) begin : g_banks_check
    $error("rcc_timer: the table is built for %0d banks", Banks);
  end

  // TYPES
  typedef enum logic [1:0] {
    ReqRefresh = 2'd0,
    ReqDisarm  = 2'd1,  // disarm if the deadline still equals the check's
    ReqRearm   = 2'd2,
    ReqClear   = 2'd3
  } req_kind_e;

  typedef struct packed {
    logic               armed;
    logic               pending;   // a check is out and not yet answered
    logic [CoarseW-1:0] deadline;
  } entry_t;

  // An op sets the deadline and armed bit (write), or disarms when the stored
  // deadline equals value (cond), and may clear pending.
  typedef struct packed {
    logic               write;
    logic               armed;
    logic               cond;
    logic               clear;
    logic [CoarseW-1:0] value;
  } op_t;

  typedef struct packed {
    logic [FlowIdW-1:0] flow;
    logic [StampW-1:0] deadline;
  } check_t;

  function automatic logic [CoarseW-1:0] coarse_ceil(logic [Cfg.stamp_w-1:0] stamp);
    return stamp[Cfg.stamp_w-1:CoarseShift] + CoarseW'(stamp[CoarseShift-1:0] != '0);
  endfunction

  function automatic logic [FlowIdW-1:0] flow_of(logic [CtxBankW-1:0] bank, logic [RowW-1:0] row);
    logic [FlowIdW-CtxBankW-1:0] wide;
    wide = (FlowIdW - CtxBankW)'(row);
    return {wide, bank ^ wide[3:0] ^ wide[7:4] ^ wide[11:8]};
  endfunction

  // INIT
  logic             init_active_q;
  logic [WordW-1:0] init_word_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_active_q <= 1'b1;
      init_word_q   <= '0;
    end else if (init_active_q) begin
      init_word_q <= init_word_q + WordW'(1);
      if (init_word_q == WordW'(Words - 1)) begin
        init_active_q <= 1'b0;
      end
    end
  end

  assign init_done_o = !init_active_q;

  // SLOTS AND TIME
  logic               odd_q;
  logic [ FrameW-1:0] frame_q;
  logic               slot;
  logic               reserved;
  logic [CoarseW-1:0] now_coarse_q;

  assign slot     = !odd_q;
  assign reserved = (frame_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      odd_q        <= 1'b0;
      frame_q      <= '0;
      now_coarse_q <= '0;
    end else begin
      odd_q        <= !odd_q;
      now_coarse_q <= now_i[Cfg.stamp_w-1:CoarseShift];
      if (slot) begin
        frame_q <= frame_q + FrameW'(1);
      end
    end
  end

  // REQUEST STAGE
  // A request is taken only while its bank keeps room for it. Feedback
  // applies before transmit in one cycle, and two requests of one flow
  // become one op here, so each bank sees at most one op per flow per cycle.
  logic [Banks-1:0] bank_room;
  logic             fb_take;
  logic             tx_take;
  op_t              fb_op;
  op_t              tx_op;
  op_t              a_op;
  logic             same_flow;
  logic [Banks-1:0] a_valid_q;  // one bit per bank
  logic [ RowW-1:0] a_row_q;
  op_t              a_op_q;
  logic [Banks-1:0] b_valid_q;
  logic [ RowW-1:0] b_row_q;
  op_t              b_op_q;

  assign fb_req_ready_o = !init_active_q && bank_room[bank_of(fb_req_flow_i)];
  assign tx_req_ready_o = !init_active_q && bank_room[bank_of(tx_req_flow_i)];
  assign fb_take        = fb_req_valid_i && fb_req_ready_o;
  assign tx_take        = tx_req_valid_i && tx_req_ready_o;

  always_comb begin
    fb_op = '0;
    unique case (req_kind_e'(fb_req_kind_i))
      ReqRefresh: begin
        fb_op.write = 1'b1;
        fb_op.armed = 1'b1;
        fb_op.value = coarse_ceil(fb_req_deadline_i[Cfg.stamp_w-1:0]);
      end
      ReqDisarm: begin
        fb_op.cond  = 1'b1;
        fb_op.clear = 1'b1;
        fb_op.value = coarse_ceil(fb_req_check_i[Cfg.stamp_w-1:0]);
      end
      ReqRearm: begin
        fb_op.write = 1'b1;
        fb_op.armed = 1'b1;
        fb_op.clear = 1'b1;
        fb_op.value = coarse_ceil(fb_req_deadline_i[Cfg.stamp_w-1:0]);
      end
      default: begin
        fb_op.clear = 1'b1;
      end
    endcase

    tx_op       = '0;
    tx_op.write = 1'b1;
    tx_op.armed = 1'b1;
    tx_op.value = coarse_ceil(tx_req_deadline_i[Cfg.stamp_w-1:0]);
  end

  assign same_flow = fb_take && tx_take && (fb_req_flow_i == tx_req_flow_i);

  // The arm overwrites deadline and armed bit, and a clear from the feedback
  // request still applies.
  always_comb begin
    a_op = fb_op;
    if (same_flow) begin
      a_op       = tx_op;
      a_op.clear = fb_op.clear;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_valid_q <= '0;
      b_valid_q <= '0;
    end else begin
      a_valid_q <= fb_take ? (Banks'(1) << bank_of(fb_req_flow_i)) : '0;
      b_valid_q <= (tx_take && !same_flow) ? (Banks'(1) << bank_of(tx_req_flow_i)) : '0;
    end
  end

  always_ff @(posedge clk) begin
    a_row_q <= fb_req_flow_i[FlowW-1:CtxBankW];
    a_op_q  <= a_op;
    b_row_q <= tx_req_flow_i[FlowW-1:CtxBankW];
    b_op_q  <= tx_op;
  end

  // BANKS
  logic [  Banks-1:0] found_valid;
  logic [   RowW-1:0] found_row     [Banks];
  logic [CoarseW-1:0] found_deadline[Banks];
  logic [  Banks-1:0] found_pop;

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    rcc_timer_bank #(
        .RowW       (RowW),
        .WordW      (WordW),
        .CoarseW    (CoarseW),
        .QueueDepth (QueueDepth),
        .FrameCycles(FrameCycles),
        .op_t       (op_t),
        .entry_t    (entry_t)
    ) u_bank (
        .clk             (clk),
        .rst_n           (rst_n),
        .init_active_i   (init_active_q),
        .init_word_i     (init_word_q),
        .slot_i          (slot),
        .reserved_i      (reserved),
        .now_coarse_i    (now_coarse_q),
        .a_valid_i       (a_valid_q[b]),
        .a_row_i         (a_row_q),
        .a_op_i          (a_op_q),
        .b_valid_i       (b_valid_q[b]),
        .b_row_i         (b_row_q),
        .b_op_i          (b_op_q),
        .room_o          (bank_room[b]),
        .found_valid_o   (found_valid[b]),
        .found_row_o     (found_row[b]),
        .found_deadline_o(found_deadline[b]),
        .found_pop_i     (found_pop[b])
    );
  end

  // CHECK ARBITER
  // Round robin over the banks' found registers, one check per cycle into
  // the check FIFO.
  logic   [            CtxBankW-1:0] last_q;
  logic   [            CtxBankW-1:0] grant;
  logic                              push;
  logic                              checks_full;
  logic                              checks_empty;
  check_t                            check_in;
  check_t                            check_out;
  logic   [$clog2(CheckDepth+1)-1:0] check_count;

  always_comb begin
    grant = '0;
    for (int b = Banks - 1; b >= 0; b--) begin
      if (found_valid[b]) begin
        grant = CtxBankW'(b);
      end
    end
    for (int b = Banks - 1; b >= 0; b--) begin
      if (found_valid[b] && (CtxBankW'(b) > last_q)) begin
        grant = CtxBankW'(b);
      end
    end
  end

  assign push      = (found_valid != '0) && !checks_full;
  assign found_pop = push ? (Banks'(1) << grant) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_q <= '0;
    end else if (push) begin
      last_q <= grant;
    end
  end

  assign check_in.flow     = flow_of(grant, found_row[grant]);
  assign check_in.deadline = StampW'({found_deadline[grant], CoarseShift'(0)});

  rcc_fifo #(
      .T    (check_t),
      .Depth(CheckDepth)
  ) u_checks (
      .clk    (clk),
      .rst_n  (rst_n),
      .push_i (push),
      .data_i (check_in),
      .full_o (checks_full),
      .pop_i  (rto_valid_o && rto_ready_i),
      .data_o (check_out),
      .empty_o(checks_empty),
      .count_o(check_count)
  );

  // CHECK SPACING
  // While a stream beat waits, a check is offered only once CheckGap cycles
  // have passed since the last one was taken, so a backlog of checks takes
  // one issue slot in 256 from the streams. An offered check stays offered,
  // and the room for its answer stays until it is taken.
  localparam int unsigned CheckGapW = 8;

  logic [CheckGapW-1:0] check_gap_q;
  logic                 check_offered_q;
  logic                 check_allowed;

  assign check_allowed = check_offered_q || (check_gap_q == '1) || !stream_wait_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_gap_q     <= '0;
      check_offered_q <= 1'b0;
    end else begin
      check_offered_q <= rto_valid_o && !rto_ready_i;
      if (rto_valid_o && rto_ready_i) begin
        check_gap_q <= '0;
      end else if (check_gap_q != '1) begin
        check_gap_q <= check_gap_q + CheckGapW'(1);
      end
    end
  end

  assign rto_valid_o    = !checks_empty && check_room_i && check_allowed;
  assign rto_flow_o     = check_out.flow;
  assign rto_deadline_o = check_out.deadline;

  // Bits above the stored-time width carry nothing
  logic unused_timer;
  assign unused_timer = ^{now_i[TimeW-1:Cfg.stamp_w], now_i[CoarseShift-1:0], check_count};

  if (Cfg.stamp_w < StampW) begin : g_narrow_stamp
    logic unused_stamp;
    assign unused_stamp = ^{tx_req_deadline_i[StampW-1:Cfg.stamp_w],
                            fb_req_deadline_i[StampW-1:Cfg.stamp_w],
                            fb_req_check_i[StampW-1:Cfg.stamp_w]};
  end

  // GRANT-SLOT TIMERS
  rcc_timer_grant #(
      .Cfg(Cfg)
  ) u_grant (
      .clk           (clk),
      .rst_n         (rst_n),
      .now_i         (now_i),
      .timeout_i     (grant_timeout_i),
      .arm_i         (grant_arm_i),
      .clear_i       (grant_clear_i),
      .expire_valid_o(grant_expire_valid_o),
      .expire_slot_o (grant_expire_slot_o)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  a_flow_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (!fb_req_valid_i || 32'(fb_req_flow_i) < NumFlows) &&
                   (!tx_req_valid_i || 32'(tx_req_flow_i) < NumFlows))
  else $error("rcc_timer: request for a flow beyond num_flows");

  a_requests_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) fb_take || tx_take |-> init_done_o)
  else $error("rcc_timer: request taken before init done");

  a_fb_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fb_req_valid_i && !fb_req_ready_o |=> fb_req_valid_i && $stable(
      {fb_req_kind_i, fb_req_flow_i, fb_req_deadline_i, fb_req_check_i}
  ))
  else $error("rcc_timer: feedback request withdrawn before it was taken");

  a_tx_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   tx_req_valid_i && !tx_req_ready_o |=> tx_req_valid_i && $stable(
      {tx_req_flow_i, tx_req_deadline_i}
  ))
  else $error("rcc_timer: transmit request withdrawn before it was taken");

  a_check_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rto_valid_o && !rto_ready_i |=> rto_valid_o && $stable(
      {rto_flow_o, rto_deadline_o}
  ))
  else $error("rcc_timer: check withdrawn before its transfer");

  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !checks_full)
  else $error("rcc_timer: check FIFO overflow");

  a_grant_valid :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> found_valid[grant])
  else $error("rcc_timer: check taken from a bank with none");

  a_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {fb_req_valid_i, tx_req_valid_i, rto_ready_i, check_room_i, stream_wait_i}
  ))
  else $error("rcc_timer: unknown valid or ready");
`endif

endmodule
