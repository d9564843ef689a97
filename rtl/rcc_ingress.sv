// Event ingress with descriptor checks, routing and the feedback issue window.
module rcc_ingress
  import rcc_pkg::*;
#(
    parameter rcc_cfg_t Cfg        = RccCfgFull,
    parameter type      fb_desc_t  = rcc_fb_desc_t,
    parameter type      req_desc_t = rcc_req_desc_t,
    parameter type      evt_t      = rcc_fb_evt_t,
    parameter type      cmd_t      = rcc_cmd_t,
    parameter type      rx_evt_t   = rcc_rx_evt_t,
    parameter type      probe_t    = rcc_probe_ack_t
) (
    input logic clk,
    input logic rst_n,
    input logic port_enable_i,
    input logic [TimeW-1:0] now_i,

    // Feedback events
    input  fb_desc_t s_axis_fb_tdata,
    input  logic     s_axis_fb_tvalid,
    output logic     s_axis_fb_tready,

    // Transmit requests
    input  req_desc_t s_axis_req_tdata,
    input  logic      s_axis_req_tvalid,
    output logic      s_axis_req_tready,

    // Flow commands
    input  logic cmd_valid_i,
    output logic cmd_ready_o,
    input  cmd_t cmd_i,

    // RTO checks
    input  logic               rto_valid_i,
    output logic               rto_ready_o,
    input  logic [FlowIdW-1:0] rto_flow_i,
    input  logic [ StampW-1:0] rto_deadline_i,

    // Feedback pipeline issue
    input  logic [CtxBanks-1:0] bank_block_i,
    output logic [CtxBanks-1:0] fb_bank_hold_o,
    output logic                issue_valid_o,
    output evt_t                issue_evt_o,

    // Receive-side events
    output logic    rx_valid_o,
    input  logic    rx_ready_i,
    output rx_evt_t rx_evt_o,

    // Probe acknowledgments
    output logic   probe_valid_o,
    input  logic   probe_ready_i,
    output probe_t probe_o,

    // Dropped descriptors
    output logic      drop_valid_o,
    output rcc_drop_e drop_reason_o
);

  // SIZES
  localparam int unsigned Window = Cfg.issue_window;
  localparam int unsigned Depth = Cfg.fbq_depth + Cfg.issue_window;
  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned SlotW = $clog2(Depth);
  localparam int unsigned HistDepth = FbHazardCycles - 1;  // issues of the cycles before this one
  localparam int unsigned ShareW = 6;  // internal share under load is one slot in 2^ShareW
  localparam logic [ShareW-1:0] ShareLimit = '1;
  localparam int unsigned SideDepth = 2;

  if (Window < 1 || Cfg.fbq_depth < 1) begin : g_bad_window
    $error("rcc_ingress: issue_window and fbq_depth must be at least 1");
  end
  if (FbHazardCycles < 3) begin : g_bad_hazard
    $error("rcc_ingress: FbHazardCycles below 3 is not supported");
  end

  typedef enum logic [1:0] {
    RouteQueue,
    RouteRx,
    RouteProbe,
    RouteDrop
  } route_e;

  // FEEDBACK PORT
  logic      fb_in_valid;
  logic      fb_skid_ready;
  logic      fb_head_valid;
  logic      fb_head_ready;
  fb_desc_t  fb_head;
  route_e    fb_route;
  rcc_drop_e fb_reason;
  evt_t      fb_evt;
  rx_evt_t   fb_rx_evt;
  probe_t    fb_probe;

  assign fb_in_valid      = s_axis_fb_tvalid && port_enable_i;
  assign s_axis_fb_tready = fb_skid_ready && port_enable_i;

  rcc_axis_skid #(
      .T(fb_desc_t)
  ) u_fb_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .s_valid_i(fb_in_valid),
      .s_ready_o(fb_skid_ready),
      .s_data_i (s_axis_fb_tdata),
      .m_valid_o(fb_head_valid),
      .m_ready_i(fb_head_ready),
      .m_data_o (fb_head)
  );

  // Decode and checks
  always_comb begin
    fb_route         = RouteDrop;
    fb_reason        = DropNone;

    fb_evt           = '0;
    fb_evt.t_in      = now_i;
    fb_evt.qdepth    = fb_head.qdepth;
    fb_evt.ts_echo   = fb_head.ts_echo;
    fb_evt.offset    = fb_head.offset;
    fb_evt.flow      = fb_head.flow;
    fb_evt.gen       = fb_head.gen;
    fb_evt.path      = fb_head.path;
    fb_evt.ecn       = fb_head.ecn;
    fb_evt.cnp       = fb_head.cnp;

    fb_rx_evt        = '0;
    fb_rx_evt.offset = fb_head.offset;
    fb_rx_evt.flow   = fb_head.flow;
    fb_rx_evt.gen    = fb_head.gen;

    fb_probe         = '0;
    fb_probe.dest    = fb_head.dest;
    fb_probe.path    = fb_head.path;

    case (fb_head.kind)
      FbAck: begin
        fb_route    = RouteQueue;
        fb_evt.kind = EvAck;
      end
      FbNack: begin
        fb_route    = RouteQueue;
        fb_evt.kind = EvNack;
      end
      FbGrant: begin
        fb_route    = RouteQueue;
        fb_evt.kind = EvGrant;
      end
      FbCnp: begin
        fb_route    = RouteQueue;
        fb_evt.kind = EvCnp;
      end
      FbRts: begin
        fb_route       = RouteRx;
        fb_rx_evt.kind = RxRts;
      end
      FbRxProg: begin
        fb_route       = RouteRx;
        fb_rx_evt.kind = RxProg;
      end
      FbProbeAck: begin
        fb_route = RouteProbe;
      end
      default: begin
        fb_reason = DropBadType;
      end
    endcase

    // A probe acknowledgment names a destination, not a flow
    if (fb_reason == DropNone) begin
      if (fb_head.rsvd != '0) begin
        fb_reason = DropReserved;
      end else if (fb_route != RouteProbe && 32'(fb_head.flow) >= Cfg.num_flows) begin
        fb_reason = DropFlowRange;
      end else if (fb_route == RouteProbe && 32'(fb_head.dest) >= Cfg.num_dests) begin
        fb_reason = DropDestRange;
      end
    end
    if (fb_reason != DropNone) begin
      fb_route = RouteDrop;
    end
  end

  // REQUEST PORT
  logic      req_in_valid;
  logic      req_skid_ready;
  logic      req_head_valid;
  logic      req_head_ready;
  req_desc_t req_head;
  route_e    req_route;
  rcc_drop_e req_reason;
  evt_t      req_evt;

  assign req_in_valid      = s_axis_req_tvalid && port_enable_i;
  assign s_axis_req_tready = req_skid_ready && port_enable_i;

  rcc_axis_skid #(
      .T(req_desc_t)
  ) u_req_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .s_valid_i(req_in_valid),
      .s_ready_o(req_skid_ready),
      .s_data_i (s_axis_req_tdata),
      .m_valid_o(req_head_valid),
      .m_ready_i(req_head_ready),
      .m_data_o (req_head)
  );

  always_comb begin
    req_evt        = '0;
    req_evt.t_in   = now_i;
    req_evt.kind   = EvPost;
    req_evt.offset = req_head.post_end;
    req_evt.flow   = req_head.flow;
    req_evt.gen    = req_head.gen;

    req_reason     = DropNone;
    if (req_head.kind != ReqPost) begin
      req_reason = DropBadType;
    end else if (req_head.rsvd != '0) begin
      req_reason = DropReserved;
    end else if (32'(req_head.flow) >= Cfg.num_flows) begin
      req_reason = DropFlowRange;
    end
    req_route = (req_reason == DropNone) ? RouteQueue : RouteDrop;
  end

  // ARRIVAL ORDER
  // One record per cycle with a handshake names the ports that took a beat.
  // A skid head leaves only while its port is marked in the oldest record,
  // so beats leave the two ports in handshake order. Beats taken in the
  // same cycle may leave together, the feedback port first for the queue.
  // The skids hold at most four beats, so at most four records are open.
  localparam int unsigned OrderDepth = 4;

  logic                            fb_in_fire;
  logic                            req_in_fire;
  logic [                     1:0] order_head;
  logic                            order_empty;
  logic                            order_full;
  logic                            order_pop;
  logic [                     1:0] order_done_q;
  logic [                     1:0] order_left;
  logic [                     1:0] order_leaving;
  logic                            fb_turn;
  logic                            req_turn;
  logic                            fb_go;
  logic                            req_go;
  logic [$clog2(OrderDepth+1)-1:0] order_count_unused;

  assign fb_in_fire  = fb_in_valid && fb_skid_ready;
  assign req_in_fire = req_in_valid && req_skid_ready;

  rcc_fifo #(
      .T    (logic [1:0]),
      .Depth(OrderDepth)
  ) u_order_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .push_i (fb_in_fire || req_in_fire),
      .data_i ({req_in_fire, fb_in_fire}),
      .full_o (order_full),
      .pop_i  (order_pop),
      .data_o (order_head),
      .empty_o(order_empty),
      .count_o(order_count_unused)
  );

  assign fb_turn = !order_empty && order_head[0] && !order_done_q[0];
  assign req_turn = !order_empty && order_head[1] && !order_done_q[1];
  assign fb_go = fb_head_valid && fb_turn;
  assign req_go = req_head_valid && req_turn;
  assign order_leaving = {req_go && req_head_ready, fb_go && fb_head_ready};
  assign order_left = order_head & ~order_done_q & ~order_leaving;
  assign order_pop = !order_empty && order_left == 2'b00;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_done_q <= '0;
    end else if (order_pop) begin
      order_done_q <= '0;
    end else if (!order_empty) begin
      order_done_q <= order_head & ~order_left;
    end
  end

  // INTERNAL SOURCES
  logic    cmd_to_queue;
  logic    cmd_to_rx;
  logic    cmd_discard;
  evt_t    cmd_evt;
  rx_evt_t cmd_rx_evt;
  evt_t    rto_evt;

  always_comb begin
    cmd_to_queue    = 1'b0;
    cmd_to_rx       = 1'b0;
    cmd_discard     = 1'b0;

    cmd_evt         = '0;
    cmd_evt.t_in    = now_i;
    cmd_evt.args    = cmd_i.args;
    cmd_evt.flow    = cmd_i.flow;

    cmd_rx_evt      = '0;
    cmd_rx_evt.flow = cmd_i.flow;
    cmd_rx_evt.cls  = cmd_i.args.cls;

    case (cmd_i.op)
      CmdSetup: begin
        cmd_to_queue = cmd_valid_i;
        cmd_evt.kind = EvSetup;
      end
      CmdTeardown: begin
        cmd_to_queue = cmd_valid_i;
        cmd_evt.kind = EvTeardown;
      end
      CmdModify: begin
        cmd_to_queue = cmd_valid_i;
        cmd_evt.kind = EvModify;
      end
      CmdRead: begin
        cmd_to_queue = cmd_valid_i;
        cmd_evt.kind = EvRead;
      end
      CmdRxSetup: begin
        cmd_to_rx       = cmd_valid_i;
        cmd_rx_evt.kind = RxSetup;
      end
      CmdRxTeardown: begin
        cmd_to_rx       = cmd_valid_i;
        cmd_rx_evt.kind = RxTeardown;
      end
      default: begin
        cmd_discard = cmd_valid_i;
      end
    endcase
  end

  always_comb begin
    rto_evt         = '0;
    rto_evt.t_in    = now_i;
    rto_evt.kind    = EvRtoCheck;
    rto_evt.flow    = rto_flow_i;
    rto_evt.ts_echo = TimeW'(rto_deadline_i);
  end

  // QUEUE MERGE
  // Internal events take any slot the ports leave free, and after
  // 2^ShareW - 1 slots lost in a row they take one.
  logic [CountW-1:0] count_q;
  logic              slot_free;
  logic              ext_fb_want;
  logic              ext_req_want;
  logic              ext_want;
  logic              int_want;
  logic              int_turn;
  logic              grant_fb;
  logic              grant_req;
  logic              grant_cmd;
  logic              grant_rto;
  logic              push;
  evt_t              push_evt;
  logic [ShareW-1:0] int_wait_q;
  logic              int_rto_first_q;

  assign slot_free = count_q < CountW'(Depth);
  assign ext_fb_want = fb_go && fb_route == RouteQueue;
  assign ext_req_want = req_go && req_route == RouteQueue;
  assign ext_want = ext_fb_want || ext_req_want;
  assign int_want = cmd_to_queue || rto_valid_i;
  assign int_turn = int_want && (!ext_want || int_wait_q == ShareLimit);

  assign grant_fb = slot_free && !int_turn && ext_fb_want;
  assign grant_req = slot_free && !int_turn && ext_req_want && !ext_fb_want;
  assign grant_cmd = slot_free && int_turn && cmd_to_queue && (!rto_valid_i || !int_rto_first_q);
  assign grant_rto = slot_free && int_turn && rto_valid_i && (!cmd_to_queue || int_rto_first_q);
  assign push = grant_fb || grant_req || grant_cmd || grant_rto;

  always_comb begin
    push_evt = rto_evt;
    if (grant_fb) begin
      push_evt = fb_evt;
    end else if (grant_req) begin
      push_evt = req_evt;
    end else if (grant_cmd) begin
      push_evt = cmd_evt;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      int_wait_q      <= '0;
      int_rto_first_q <= 1'b0;
    end else begin
      if (grant_cmd) begin
        int_rto_first_q <= 1'b1;
      end else if (grant_rto) begin
        int_rto_first_q <= 1'b0;
      end

      if (grant_cmd || grant_rto) begin
        int_wait_q <= '0;
      end else if (int_want && (grant_fb || grant_req)) begin
        int_wait_q <= int_wait_q + 1'b1;
      end
    end
  end

  // RECEIVE-SIDE AND PROBE OUTPUTS
  logic    rx_full;
  logic    rx_empty;
  logic    rx_push;
  logic    cmd_rx_push;
  logic    fb_rx_push;
  rx_evt_t rx_push_evt;
  logic    probe_full;
  logic    probe_empty;
  logic    probe_push;
  logic [$clog2(SideDepth+1)-1:0] rx_count_unused;
  logic [$clog2(SideDepth+1)-1:0] probe_count_unused;

  // Commands are rare and wait for their response, so they go first
  assign cmd_rx_push = cmd_to_rx && !rx_full;
  assign fb_rx_push  = fb_go && fb_route == RouteRx && !rx_full && !cmd_to_rx;
  assign rx_push     = cmd_rx_push || fb_rx_push;
  assign rx_push_evt = cmd_rx_push ? cmd_rx_evt : fb_rx_evt;
  assign rx_valid_o  = !rx_empty;

  rcc_fifo #(
      .T    (rx_evt_t),
      .Depth(SideDepth)
  ) u_rx_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .push_i (rx_push),
      .data_i (rx_push_evt),
      .full_o (rx_full),
      .pop_i  (rx_valid_o && rx_ready_i),
      .data_o (rx_evt_o),
      .empty_o(rx_empty),
      .count_o(rx_count_unused)
  );

  assign probe_push    = fb_go && fb_route == RouteProbe && !probe_full;
  assign probe_valid_o = !probe_empty;

  rcc_fifo #(
      .T    (probe_t),
      .Depth(SideDepth)
  ) u_probe_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .push_i (probe_push),
      .data_i (fb_probe),
      .full_o (probe_full),
      .pop_i  (probe_valid_o && probe_ready_i),
      .data_o (probe_o),
      .empty_o(probe_empty),
      .count_o(probe_count_unused)
  );

  // DROPS
  // Two bad descriptors taken in one cycle are reported in turn, the
  // feedback port first, while the other waits in its skid buffer.
  logic      fb_drop_want;
  logic      req_drop_want;
  logic      take_fb_drop;
  logic      take_req_drop;
  logic      drop_valid_q;
  rcc_drop_e drop_reason_q;

  assign fb_drop_want  = fb_go && fb_route == RouteDrop;
  assign req_drop_want = req_go && req_route == RouteDrop;
  assign take_fb_drop  = fb_drop_want;
  assign take_req_drop = req_drop_want && !fb_drop_want;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_valid_q  <= 1'b0;
      drop_reason_q <= DropNone;
    end else begin
      drop_valid_q  <= take_fb_drop || take_req_drop;
      drop_reason_q <= take_fb_drop ? fb_reason : (take_req_drop ? req_reason : DropNone);
    end
  end

  assign drop_valid_o  = drop_valid_q;
  assign drop_reason_o = drop_reason_q;

  // SOURCE HANDSHAKES
  assign fb_head_ready  = grant_fb || fb_rx_push || probe_push || take_fb_drop;
  assign req_head_ready = grant_req || take_req_drop;
  assign cmd_ready_o    = grant_cmd || cmd_rx_push || cmd_discard;
  assign rto_ready_o    = grant_rto;

  // FEEDBACK QUEUE AND ISSUE WINDOW
  // One age-ordered array. Slot 0 is the oldest event, and only the first
  // Window slots may issue. The rest is the short queue in front of them.
  // Each entry keeps its bank one-hot and its flow matches in flops, so
  // only the bank blocks from the context store feed the issue choice.
  evt_t                 queue_evt    [    Depth];
  logic [ CtxBanks-1:0] queue_bank   [    Depth];  // one-hot
  logic [    Depth-1:0] same_q       [    Depth];  // same flow as the older entry in each slot
  logic [HistDepth-1:0] recent_q     [    Depth];  // same flow as each recent issue
  logic [  FlowIdW-1:0] hist_flow_q  [HistDepth];
  logic [HistDepth-1:0] hist_valid_q;
  logic [   Window-1:0] entry_valid;
  logic [   Window-1:0] order_hold;
  logic [   Window-1:0] hazard_hold;
  logic [   Window-1:0] waiting;
  logic [   Window-1:0] blocked;
  logic [   Window-1:0] eligible;
  logic [    SlotW-1:0] issue_slot;
  logic [    Depth-1:0] issue_hot;
  logic [   CountW-1:0] write_slot;
  logic                 hold_any;
  logic [ CtxBanks-1:0] hold_bank;
  logic [ CtxBanks-1:0] hold_q;

  // Eligibility
  always_comb begin
    for (int p = 0; p < Window; p++) begin
      entry_valid[p] = CountW'(p) < count_q;
      order_hold[p]  = 1'b0;
      for (int o = 0; o < p; o++) begin
        if (same_q[p][o]) begin
          order_hold[p] = 1'b1;
        end
      end
      hazard_hold[p] = |recent_q[p];
      waiting[p]     = entry_valid[p] && !order_hold[p] && !hazard_hold[p];
      blocked[p]     = |(queue_bank[p] & bank_block_i);
      eligible[p]    = waiting[p] && !blocked[p];
    end
  end

  // Oldest eligible event, and oldest one kept back by its bank alone
  always_comb begin
    issue_valid_o = 1'b0;
    issue_slot    = '0;
    issue_hot     = '0;
    issue_evt_o   = queue_evt[0];
    hold_any      = 1'b0;
    hold_bank     = '0;
    for (int p = Window - 1; p >= 0; p--) begin
      if (eligible[p]) begin
        issue_valid_o = 1'b1;
        issue_slot    = SlotW'(p);
        issue_hot     = Depth'(1) << p;
        issue_evt_o   = queue_evt[p];
      end
      if (waiting[p] && blocked[p]) begin
        hold_any  = 1'b1;
        hold_bank = queue_bank[p];
      end
    end
  end

  assign write_slot = count_q - CountW'(issue_valid_o);

  // Bank hold for the transmit side
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= '0;
    end else begin
      hold_q <= hold_any ? hold_bank : '0;
    end
  end

  assign fb_bank_hold_o = hold_q;

  // Occupancy and issue history
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q      <= '0;
      hist_valid_q <= '0;
    end else begin
      count_q      <= write_slot + CountW'(push);
      hist_valid_q <= {hist_valid_q[HistDepth-2:0], issue_valid_o};
    end
  end

  always_ff @(posedge clk) begin
    hist_flow_q[0] <= issue_evt_o.flow;
    for (int k = 1; k < HistDepth; k++) begin
      hist_flow_q[k] <= hist_flow_q[k-1];
    end
  end

  // Flow matches of the new event against every entry and recent issue
  logic [    Depth-1:0] push_same;
  logic [HistDepth-1:0] push_recent;
  logic                 push_issued;

  always_comb begin
    for (int j = 0; j < Depth; j++) begin
      push_same[j] = queue_evt[j].flow == push_evt.flow;
    end
    push_issued = |(push_same & issue_hot);
    push_recent = '0;
    push_recent[0] = issue_valid_o && push_issued;
    for (int k = 1; k < HistDepth; k++) begin
      push_recent[k] = hist_valid_q[k-1] && (hist_flow_q[k-1] == push_evt.flow);
    end
  end

  // Entries behind the issued one move up a slot, and a new one lands
  // after the last valid slot. The match columns move with the entries.
  function automatic int source(int index, logic shift, int from);
    return (shift && index >= from && index + 1 < Depth) ? index + 1 : index;
  endfunction

  always_ff @(posedge clk) begin
    for (int p = 0; p < Depth; p++) begin
      if (push && CountW'(p) == write_slot) begin
        queue_evt[p]  <= push_evt;
        queue_bank[p] <= CtxBanks'(1) << bank_of(push_evt.flow);
      end else if (issue_valid_o && SlotW'(p) >= issue_slot) begin
        queue_evt[p]  <= queue_evt[(p+1<Depth)?p+1 : p];
        queue_bank[p] <= queue_bank[(p+1<Depth)?p+1 : p];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < Depth; p++) begin
        same_q[p]   <= '0;
        recent_q[p] <= '0;
      end
    end else begin
      for (int p = 0; p < Depth; p++) begin
        if (push && CountW'(p) == write_slot) begin
          for (int o = 0; o < Depth; o++) begin
            same_q[p][o] <= (o < p) && push_same[source(o, issue_valid_o, int'(issue_slot))];
          end
          recent_q[p] <= push_recent;
        end else begin
          for (int o = 0; o < Depth; o++) begin
            same_q[p][o] <= (o < p) &&
                same_q[source(p, issue_valid_o, int'(issue_slot))]
                      [source(o, issue_valid_o, int'(issue_slot))];
          end
          recent_q[p] <= {recent_q[source(p, issue_valid_o, int'(issue_slot))][HistDepth-2:0],
                          issue_valid_o && (|(same_q[source(p, issue_valid_o, int'(issue_slot))] &
                                              issue_hot))};
        end
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Push number of every entry, moved with the entry, and per flow the
  // number and cycle of its last issue (number zero: none since reset)
  localparam int unsigned FlowSpace = 2 ** FlowIdW;
  longint unsigned push_number_q;
  longint unsigned cycle_q;
  longint unsigned queue_tag     [    Depth];
  longint unsigned last_tag      [FlowSpace];
  longint unsigned last_cycle    [FlowSpace];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_number_q <= 0;
      cycle_q       <= 0;
      for (int p = 0; p < Depth; p++) begin
        queue_tag[p] <= 0;
      end
      for (int f = 0; f < FlowSpace; f++) begin
        last_tag[f]   <= 0;
        last_cycle[f] <= 0;
      end
    end else begin
      cycle_q <= cycle_q + 1;
      if (push) begin
        push_number_q <= push_number_q + 1;
      end
      for (int p = 0; p < Depth; p++) begin
        if (push && CountW'(p) == write_slot) begin
          queue_tag[p] <= push_number_q + 1;
        end else if (issue_valid_o && SlotW'(p) >= issue_slot) begin
          queue_tag[p] <= queue_tag[(p+1<Depth)?p+1 : p];
        end
      end

      // Issue order and spacing per flow
      if (issue_valid_o) begin
        if (last_tag[issue_evt_o.flow] != 0) begin
          assert (queue_tag[issue_slot] > last_tag[issue_evt_o.flow])
          else $error("rcc_ingress: flow %0d issued out of order", issue_evt_o.flow);
          assert (cycle_q - last_cycle[issue_evt_o.flow] >= 64'(FbHazardCycles))
          else $error("rcc_ingress: flow %0d issued inside the hazard hold", issue_evt_o.flow);
        end
        last_tag[issue_evt_o.flow]   <= queue_tag[issue_slot];
        last_cycle[issue_evt_o.flow] <= cycle_q;
      end
    end
  end

  // Stream and request handshakes
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_fb_tvalid && !s_axis_fb_tready |=> s_axis_fb_tvalid && $stable(
      s_axis_fb_tdata
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_req_tvalid && !s_axis_req_tready |=> s_axis_req_tvalid && $stable(
      s_axis_req_tdata
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid_i && !cmd_ready_o |=> cmd_valid_i && $stable(
      cmd_i
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      rto_valid_i && !rto_ready_o |=> rto_valid_i && $stable(
      rto_flow_i
  ) && $stable(
      rto_deadline_i
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_valid_o && !rx_ready_i |=> rx_valid_o && $stable(
      rx_evt_o
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      probe_valid_o && !probe_ready_i |=> probe_valid_o && $stable(
      probe_o
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      !port_enable_i |-> !s_axis_fb_tready && !s_axis_req_tready);

  // Arrival order records
  assert property (@(posedge clk) disable iff (!rst_n)
      (fb_head_valid || req_head_valid) |-> !order_empty);
  assert property (@(posedge clk) disable iff (!rst_n) (fb_in_fire || req_in_fire) |-> !order_full);

  // Commands the registers never send
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid_i |-> !cmd_discard);

  // Issue rules
  assert property (@(posedge clk) disable iff (!rst_n) issue_valid_o |-> !bank_block_i[bank_of(
      issue_evt_o.flow
  )]);
  for (genvar p = 1; p < Window; p++) begin : g_order_check
    for (genvar o = 0; o < p; o++) begin : g_older
      assert property (@(posedge clk) disable iff (!rst_n)
          issue_valid_o && issue_slot == SlotW'(p) |-> queue_evt[o].flow != queue_evt[p].flow);
    end
  end
  for (genvar k = 0; k < HistDepth; k++) begin : g_hazard_check
    assert property (@(posedge clk) disable iff (!rst_n)
        issue_valid_o && hist_valid_q[k] |-> hist_flow_q[k] != issue_evt_o.flow);
  end

  // The kept matches against the flows themselves
  for (genvar p = 0; p < Window; p++) begin : g_match_check
    logic order_want;
    logic hazard_want;

    always_comb begin
      order_want = 1'b0;
      for (int o = 0; o < p; o++) begin
        if (queue_evt[o].flow == queue_evt[p].flow) begin
          order_want = 1'b1;
        end
      end
      hazard_want = 1'b0;
      for (int k = 0; k < HistDepth; k++) begin
        if (hist_valid_q[k] && hist_flow_q[k] == queue_evt[p].flow) begin
          hazard_want = 1'b1;
        end
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n)
        entry_valid[p] |-> order_hold[p] == order_want && hazard_hold[p] == hazard_want &&
        queue_bank[p] == CtxBanks'(1) << bank_of(queue_evt[p].flow));
  end
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(fb_bank_hold_o));

  // Queue bounds
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= CountW'(Depth));
  assert property (@(posedge clk) disable iff (!rst_n) push |-> count_q < CountW'(Depth));
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {grant_fb, grant_req, grant_cmd, grant_rto}
  ));
`endif

endmodule
