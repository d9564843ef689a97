// Event ingress with descriptor checks, routing and the feedback issue window.
module rcc_ingress
  import rcc_pkg::*;
#(
    parameter rcc_cfg_t    Cfg        = RccCfgFull,
    parameter type         fb_desc_t  = rcc_fb_desc_t,
    parameter type         req_desc_t = rcc_req_desc_t,
    parameter type         evt_t      = rcc_fb_evt_t,
    parameter type         cmd_t      = rcc_cmd_t,
    parameter type         rx_evt_t   = rcc_rx_evt_t,
    parameter type         probe_t    = rcc_probe_ack_t,
    parameter int unsigned RoomW      = $clog2(Cfg.fb_wbuf_depth + 1)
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
    input  logic [CtxBanks-1:0]            bank_block_i,
    input  logic [CtxBanks-1:0][RoomW-1:0] fb_room_i,
    input  logic                           restart_room_i,  // the pacer has room for restarts
    input  logic [CtxBanks-1:0]            drain_hold_i,
    input  logic                           pop_wait_i,
    output logic [CtxBanks-1:0]            tx_bank_hold_o,
    output logic                           issue_valid_o,
    output evt_t                           issue_evt_o,
    output logic [CtxBanks-1:0]            issue_bank_o,    // one-hot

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
  localparam int unsigned IssueBound = 6;  // cycles from transfer to issue
  localparam int unsigned Depth = Cfg.fbq_depth + Cfg.issue_window;
  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned OccupancyW = CountW + 2;
  localparam int unsigned ShareW = 3;  // internal share under load is one slot in 2^ShareW
  localparam logic [ShareW-1:0] ShareLimit = '1;
  localparam int unsigned SideDepth = 2;
  localparam int unsigned RxBacklog = 16;  // receive beats held behind the output stage
  localparam int unsigned ProbeDepth = 4;  // covers the registered tready at one beat a cycle

  // Receive places. The backlog refuses a push while full even in a cycle
  // in which it pops, and it holds beats only behind an output beat, so one
  // place of the output stage is left out to keep every push clear of a
  // full backlog.
  localparam int unsigned RxPlaces = RxBacklog + 1;
  localparam int unsigned RxPlaceW = $clog2(RxPlaces + 1);
  localparam int unsigned ProbePlaceW = $clog2(ProbeDepth + 1);

  // Most events held ahead of a new one. An event issues within this many
  // cycles of its transfer when nothing blocks the oldest entry, which
  // leaves three cycles of the issue bound for the internal share and for
  // transmit reads of a bank not yet held.
  localparam int unsigned FbAhead = 3;
  localparam int unsigned ReqAhead = FbAhead - 1;  // a request taken with a feedback beat goes second
  localparam int unsigned IntAhead = FbAhead;

  // FB write room that every bank must have before the ports open: the
  // events held, one issue not yet in the room count, and the three events
  // (two beats and a command or check) that can join in one cycle.
  localparam int unsigned RoomNeed = FbAhead + 4;

  if (Cfg.fb_wbuf_depth < RoomNeed) begin : g_bad_room
    $error("rcc_ingress: fb_wbuf_depth must be at least FbAhead + 4");
  end

  if (Depth < FbAhead + 2) begin : g_bad_depth
    $error("rcc_ingress: the queue must hold FbAhead + 2 events");
  end

  // STREAM PORTS
  logic                     fb_accept_q;
  logic                     req_accept_q;
  logic                     fb_in_fire;
  logic                     req_in_fire;
  logic                     fb_in_rx;
  logic                     fb_in_probe;
  logic                     fb_head_rx;
  logic                     fb_head_probe;
  logic      [         1:0] fb_entries;
  logic      [         1:0] req_entries;
  logic                     fb_head_valid;
  logic                     fb_head_ready;
  logic      [CtxBanks-1:0] fb_head_bank;
  logic                     fb_to_queue;
  logic                     fb_to_rx;
  logic                     fb_to_probe;
  rcc_drop_e                fb_reason;
  evt_t                     fb_evt;
  rx_evt_t                  fb_rx_evt;
  probe_t                   fb_probe;
  logic                     req_head_valid;
  logic                     req_head_ready;
  logic      [CtxBanks-1:0] req_head_bank;
  logic                     req_to_queue;
  rcc_drop_e                req_reason;
  evt_t                     req_evt;

  rcc_ingress_decode #(
      .Cfg       (Cfg),
      .fb_desc_t (fb_desc_t),
      .req_desc_t(req_desc_t),
      .evt_t     (evt_t),
      .rx_evt_t  (rx_evt_t),
      .probe_t   (probe_t)
  ) u_decode (
      .clk              (clk),
      .rst_n            (rst_n),
      .port_enable_i    (port_enable_i),
      .now_i            (now_i),
      .fb_accept_i      (fb_accept_q),
      .req_accept_i     (req_accept_q),
      .s_axis_fb_tdata  (s_axis_fb_tdata),
      .s_axis_fb_tvalid (s_axis_fb_tvalid),
      .s_axis_fb_tready (s_axis_fb_tready),
      .s_axis_req_tdata (s_axis_req_tdata),
      .s_axis_req_tvalid(s_axis_req_tvalid),
      .s_axis_req_tready(s_axis_req_tready),
      .fb_in_fire_o     (fb_in_fire),
      .req_in_fire_o    (req_in_fire),
      .fb_entries_o     (fb_entries),
      .req_entries_o    (req_entries),
      .fb_in_rx_o       (fb_in_rx),
      .fb_in_probe_o    (fb_in_probe),
      .fb_head_rx_o     (fb_head_rx),
      .fb_head_probe_o  (fb_head_probe),
      .fb_head_valid_o  (fb_head_valid),
      .fb_head_ready_i  (fb_head_ready),
      .fb_head_bank_o   (fb_head_bank),
      .fb_to_queue_o    (fb_to_queue),
      .fb_to_rx_o       (fb_to_rx),
      .fb_to_probe_o    (fb_to_probe),
      .fb_reason_o      (fb_reason),
      .fb_evt_o         (fb_evt),
      .fb_rx_evt_o      (fb_rx_evt),
      .fb_probe_o       (fb_probe),
      .req_head_valid_o (req_head_valid),
      .req_head_ready_i (req_head_ready),
      .req_head_bank_o  (req_head_bank),
      .req_to_queue_o   (req_to_queue),
      .req_reason_o     (req_reason),
      .req_evt_o        (req_evt)
  );

  // ARRIVAL ORDER
  // One record per cycle with a handshake names the ports that took a beat.
  // A skid head leaves only while its port is marked in the oldest record,
  // so beats leave the two ports in handshake order. Beats taken in the
  // same cycle may leave together, the feedback port first for the queue.
  // The skids hold at most four beats, so at most four records are open.
  localparam int unsigned OrderDepth = 4;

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
  // A command or an RTO check takes the cycle it joins the queue as its time.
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

  // BANK ROOM
  // Checked on registered room counts, so the check lags a cycle, and
  // RoomNeed covers that cycle's issue and arrivals. The pacer's restart
  // room is registered too, and counts the events in flight behind ingress.
  logic room_ok;
  logic room_ok_q;
  logic fb_spaced_next;  // the feedback port may take a beat next cycle
  logic req_spaced_next;  // the request port may take a beat next cycle
  logic int_spaced_q;  // an internal event may join this cycle
  logic int_lost_slot;  // a port beat took a spaced cycle while an internal event waited

  always_comb begin
    room_ok = restart_room_i;
    for (int b = 0; b < CtxBanks; b++) begin
      if (fb_room_i[b] < RoomW'(RoomNeed)) begin
        room_ok = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      room_ok_q <= 1'b0;
    end else begin
      room_ok_q <= room_ok;
    end
  end

  // QUEUE MERGE
  // Internal events take any slot the ports leave free, and after
  // 2^ShareW - 1 slots lost in a row they take one. They join only while
  // at most IntAhead events are queued, to keep their own issue bound. A
  // free slot is taken only while the ports can still be admitted, so that
  // internal events cannot keep tready low on their own. Like the ports,
  // they wait while a bank is short of FB write room, and they join at
  // most one event beyond the port limit.
  logic [    CountW-1:0] count;
  logic                  slot_free;
  logic [OccupancyW-1:0] held;
  logic                  int_room;
  logic                  int_spare;
  logic                  ext_fb_want;
  logic                  ext_req_want;
  logic                  ext_want;
  logic                  int_want;
  logic                  int_turn;
  logic                  ext_yield;  // a port event gives its slot up
  logic                  grant_fb;
  logic                  grant_req;
  logic                  grant_cmd;
  logic                  grant_rto;
  logic                  push;
  evt_t                  push_evt;
  logic [  CtxBanks-1:0] push_bank;
  logic [  CtxBanks-1:0] cmd_bank;
  logic [  CtxBanks-1:0] rto_bank;
  logic [    ShareW-1:0] int_wait_q;
  logic                  int_rto_first_q;

  // Events held, queued or in the skid buffers, kept in a register of its
  // own so that the merge compares flops
  logic [OccupancyW-1:0] held_q;
  logic [OccupancyW-1:0] held_next;

  assign held = held_q;
  assign int_room = room_ok_q && int_spaced_q && count <= CountW'(IntAhead) &&
      held <= OccupancyW'(FbAhead + 1);
  assign int_spare = held < OccupancyW'(FbAhead - 1);
  assign ext_fb_want = fb_go && fb_to_queue;
  assign ext_req_want = req_go && req_to_queue;
  assign ext_want = ext_fb_want || ext_req_want;
  assign int_want = (cmd_to_queue || rto_valid_i) && int_room;

  // A source that lost a slot keeps its request up until it is granted, so
  // a full wait count already implies an internal request. Against a port
  // event the turn is then decided from flops alone, which keeps the late
  // command and check inputs off the port grants and their wide muxes.
  assign ext_yield = int_wait_q == ShareLimit && int_room;
  assign int_turn = ext_want ? ext_yield : (int_want && int_spare);

  assign grant_fb = slot_free && !ext_yield && ext_fb_want;
  assign grant_req = slot_free && !ext_yield && ext_req_want && !ext_fb_want;
  assign grant_cmd = slot_free && int_turn && cmd_to_queue && (!rto_valid_i || !int_rto_first_q);
  assign grant_rto = slot_free && int_turn && rto_valid_i && (!cmd_to_queue || int_rto_first_q);
  assign push = grant_fb || grant_req || grant_cmd || grant_rto;

  // The bank goes with the event through the same mux, because the grant
  // settles late and a fold after it would not fit the cycle.
  assign cmd_bank = CtxBanks'(1) << bank_of(cmd_i.flow);
  assign rto_bank = CtxBanks'(1) << bank_of(rto_flow_i);

  always_comb begin
    push_evt  = rto_evt;
    push_bank = rto_bank;
    if (grant_fb) begin
      push_evt  = fb_evt;
      push_bank = fb_head_bank;
    end else if (grant_req) begin
      push_evt  = req_evt;
      push_bank = req_head_bank;
    end else if (grant_cmd) begin
      push_evt  = cmd_evt;
      push_bank = cmd_bank;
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
      end else if (int_want && (grant_fb || grant_req) || int_lost_slot) begin
        int_wait_q <= int_wait_q + 1'b1;
      end
    end
  end

  // RECEIVE-SIDE AND PROBE OUTPUTS
  logic                               rx_full;
  logic                               rx_empty;
  logic                               rx_push;
  logic                               cmd_rx_push;
  logic                               cmd_rx_wait;
  logic                               fb_rx_push;
  rx_evt_t                            rx_push_evt;
  logic                               probe_full;
  logic                               probe_empty;
  logic                               probe_push;
  logic    [ $clog2(SideDepth+1)-1:0] rx_count;
  logic                               rx_out_full;
  logic                               rx_backlog_empty;
  logic                               rx_backlog_push;
  logic                               rx_backlog_pop;
  rx_evt_t                            rx_backlog_head;
  logic                               rx_out_push;
  rx_evt_t                            rx_out_evt;
  logic    [ $clog2(RxBacklog+1)-1:0] rx_backlog_count;
  logic    [$clog2(ProbeDepth+1)-1:0] probe_count;

  // Places. A receive or probe beat takes a place from its transfer until
  // the unit behind takes it or it is dropped, and a receive command from
  // its push. The feedback port takes a beat only with a place of each kind
  // free, so a receive or probe beat leaves in its turn and no event behind
  // it waits for the grant scheduler or the path selector.
  logic    [            RxPlaceW-1:0] rx_places_q;
  logic    [            RxPlaceW-1:0] rx_places_next;
  logic    [         ProbePlaceW-1:0] probe_places_q;
  logic    [         ProbePlaceW-1:0] probe_places_next;
  logic                               fb_head_leaves;
  logic                               rx_open_next;
  logic                               probe_open_next;

  // A beat in its turn always has its place. A receive command takes a
  // place that no beat may claim, in a cycle without a receive beat, and
  // while it waits the feedback port takes nothing, so a run of receive
  // beats cannot keep it out.
  assign fb_rx_push = fb_go && fb_to_rx;
  assign cmd_rx_push     = cmd_to_rx && !fb_rx_push &&
      RxPlaceW'(rx_places_q) + RxPlaceW'(fb_accept_q) < RxPlaceW'(RxPlaces);
  assign cmd_rx_wait = cmd_to_rx && !cmd_rx_push;
  assign rx_push = cmd_rx_push || fb_rx_push;
  assign rx_push_evt = fb_rx_push ? fb_rx_evt : cmd_rx_evt;
  assign rx_valid_o = !rx_empty;

  // A beat goes straight to the output stage while the backlog is empty. The
  // backlog takes the beats that arrive while the grant scheduler runs its
  // promotions, releases and relists ahead of them, which a burst of RTS over
  // all classes sets off, so that the ports are not held meanwhile.
  assign rx_backlog_pop = !rx_backlog_empty && !rx_out_full;
  assign rx_backlog_push = rx_push && (!rx_backlog_empty || rx_out_full);
  assign rx_out_push = rx_backlog_pop || (rx_push && rx_backlog_empty && !rx_out_full);
  assign rx_out_evt = rx_backlog_pop ? rx_backlog_head : rx_push_evt;

  rcc_fifo #(
      .T    (rx_evt_t),
      .Depth(RxBacklog)
  ) u_rx_backlog (
      .clk    (clk),
      .rst_n  (rst_n),
      .push_i (rx_backlog_push),
      .data_i (rx_push_evt),
      .full_o (rx_full),
      .pop_i  (rx_backlog_pop),
      .data_o (rx_backlog_head),
      .empty_o(rx_backlog_empty),
      .count_o(rx_backlog_count)
  );

  rcc_fifo #(
      .T    (rx_evt_t),
      .Depth(SideDepth)
  ) u_rx_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .push_i (rx_out_push),
      .data_i (rx_out_evt),
      .full_o (rx_out_full),
      .pop_i  (rx_valid_o && rx_ready_i),
      .data_o (rx_evt_o),
      .empty_o(rx_empty),
      .count_o(rx_count)
  );

  assign probe_push    = fb_go && fb_to_probe;
  assign probe_valid_o = !probe_empty;

  rcc_fifo #(
      .T    (probe_t),
      .Depth(ProbeDepth)
  ) u_probe_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .push_i (probe_push),
      .data_i (fb_probe),
      .full_o (probe_full),
      .pop_i  (probe_valid_o && probe_ready_i),
      .data_o (probe_o),
      .empty_o(probe_empty),
      .count_o(probe_count)
  );

  // Place counts
  assign fb_head_leaves = fb_head_valid && fb_head_ready;
  assign rx_places_next = rx_places_q + RxPlaceW'(fb_in_fire && fb_in_rx) +
      RxPlaceW'(cmd_rx_push) - RxPlaceW'(fb_head_leaves && fb_head_rx && !fb_rx_push) -
      RxPlaceW'(rx_valid_o && rx_ready_i);
  assign probe_places_next = probe_places_q + ProbePlaceW'(fb_in_fire && fb_in_probe) -
      ProbePlaceW'(fb_head_leaves && fb_head_probe && !probe_push) -
      ProbePlaceW'(probe_valid_o && probe_ready_i);
  assign rx_open_next = rx_places_next < RxPlaceW'(RxPlaces) && !cmd_rx_wait;
  assign probe_open_next = probe_places_next < ProbePlaceW'(ProbeDepth);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_places_q    <= '0;
      probe_places_q <= '0;
    end else begin
      rx_places_q    <= rx_places_next;
      probe_places_q <= probe_places_next;
    end
  end

  // DROPS
  // Two bad descriptors taken in one cycle are reported in turn, the
  // feedback port first, while the other waits in its skid buffer.
  logic      fb_drop_want;
  logic      req_drop_want;
  logic      take_fb_drop;
  logic      take_req_drop;
  logic      drop_valid_q;
  rcc_drop_e drop_reason_q;

  assign fb_drop_want  = fb_go && fb_reason != DropNone;
  assign req_drop_want = req_go && req_reason != DropNone;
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

  // QUEUE AND ISSUE WINDOW
  logic [CtxBanks-1:0] issue_bank;

  assign issue_bank_o = issue_bank;

  rcc_ingress_window #(
      .Cfg  (Cfg),
      .evt_t(evt_t)
  ) u_window (
      .clk          (clk),
      .rst_n        (rst_n),
      .push_i       (push),
      .push_evt_i   (push_evt),
      .push_bank_i  (push_bank),
      .room_o       (slot_free),
      .count_o      (count),
      .bank_block_i (bank_block_i),
      .issue_valid_o(issue_valid_o),
      .issue_evt_o  (issue_evt_o),
      .issue_bank_o (issue_bank)
  );

  // PORT ADMISSION
  // tready is registered from the number of events held next cycle, queued
  // or in the skid buffers, so no event is taken behind more than FbAhead,
  // and from the FB write room of the banks. The feedback port also needs a
  // free receive place and a free probe place.
  assign held_next = OccupancyW'(count) - OccupancyW'(issue_valid_o) + OccupancyW'(push) +
      OccupancyW'(fb_entries) + OccupancyW'(fb_in_fire) - OccupancyW'(fb_head_valid && fb_head_ready) +
      OccupancyW'(req_entries) + OccupancyW'(req_in_fire) -
      OccupancyW'(req_head_valid && req_head_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q       <= '0;
      fb_accept_q  <= 1'b0;
      req_accept_q <= 1'b0;
    end else begin
      held_q <= held_next;
      fb_accept_q  <= room_ok && fb_spaced_next && held_next <= OccupancyW'(FbAhead) &&
          rx_open_next && probe_open_next;
      req_accept_q <= room_ok && req_spaced_next && held_next <= OccupancyW'(ReqAhead);
    end
  end

  // BANK HOLD
  // Every event holds its bank from the cycle after its transfer, or after
  // it joins, to the cycle it issues or leaves. The transmit side avoids the
  // held banks in its next pop, so the read that the pop makes a cycle
  // later meets no port event that ingress holds. A command or check can
  // meet one read, in the cycle after it joins. Banks whose FB write buffer
  // fills are avoided too.
  localparam int unsigned BankCountW = $clog2(Depth + 4 + 1);  // queue and both skid buffers

  logic [CtxBanks-1:0][BankCountW-1:0] bank_count_q;
  logic [CtxBanks-1:0][BankCountW-1:0] bank_count;
  logic [CtxBanks-1:0]                 fb_in_bank;
  logic [CtxBanks-1:0]                 req_in_bank;
  logic [CtxBanks-1:0]                 int_in_bank;
  logic [CtxBanks-1:0]                 fb_out_bank;
  logic [CtxBanks-1:0]                 req_out_bank;
  logic [CtxBanks-1:0]                 issue_out_bank;
  logic [CtxBanks-1:0]                 hold_q;

  assign fb_in_bank = fb_in_fire ? CtxBanks'(1) << bank_of(s_axis_fb_tdata.flow) : '0;
  assign req_in_bank = req_in_fire ? CtxBanks'(1) << bank_of(s_axis_req_tdata.flow) : '0;
  assign int_in_bank = (grant_cmd ? cmd_bank : '0) | (grant_rto ? rto_bank : '0);
  assign fb_out_bank = fb_head_valid && fb_head_ready && !grant_fb ? fb_head_bank : '0;
  assign req_out_bank = req_head_valid && req_head_ready && !grant_req ? req_head_bank : '0;
  assign issue_out_bank = issue_valid_o ? issue_bank : '0;

  always_comb begin
    for (int b = 0; b < CtxBanks; b++) begin
      bank_count[b] = bank_count_q[b] + BankCountW'(fb_in_bank[b]) + BankCountW'(req_in_bank[b]) +
          BankCountW'(int_in_bank[b]) - BankCountW'(fb_out_bank[b]) -
          BankCountW'(req_out_bank[b]) - BankCountW'(issue_out_bank[b]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_count_q <= '0;
      hold_q       <= '0;
    end else begin
      bank_count_q <= bank_count;
      for (int b = 0; b < CtxBanks; b++) begin
        hold_q[b] <= bank_count[b] != '0;
      end
    end
  end

  // TRANSMIT SHARE
  // A bank kept from the pops for DenyLimit cycles in a row, or for fewer
  // while pops wait, makes the ports and internal sources space their
  // events for SpaceCycles cycles. One event joins after two cycles in
  // which none joined. An event taken with nothing ahead holds its bank for
  // two cycles, so the pops get one cycle in three of every bank and the
  // write buffers a free cycle.
  localparam int unsigned DenyLimit = 32;
  localparam int unsigned WaitWeight = 4;  // a cycle in which pops wait counts this many
  localparam int unsigned SpaceCycles = 64;
  localparam int unsigned DenyW = $clog2(DenyLimit + 1);
  localparam int unsigned SpaceW = $clog2(SpaceCycles + 1);

  logic [CtxBanks-1:0][DenyW-1:0] deny_q;
  logic [   DenyW-1:0]            deny_step;
  logic [CtxBanks-1:0]            denied;
  logic                           starved;
  logic [  SpaceW-1:0]            space_left_q;
  logic                           joined;
  logic [         1:0]            joined_q;  // events joined one and two cycles ago
  logic                           space_next;
  logic                           slot_next;
  logic                           fb_ask;
  logic                           req_ask;
  logic                           int_ask;
  logic                           int_pick;
  logic                           fb_pick;
  logic                           req_pick;
  logic                           req_turn_q;

  assign denied    = hold_q | drain_hold_i;
  assign deny_step = pop_wait_i ? DenyW'(WaitWeight) : DenyW'(1);
  assign joined    = fb_in_fire || req_in_fire || grant_cmd || grant_rto;

  always_comb begin
    starved = 1'b0;
    for (int b = 0; b < CtxBanks; b++) begin
      if (deny_q[b] == DenyW'(DenyLimit)) begin
        starved = 1'b1;
      end
    end
  end

  // Spaced cycles. The next one goes to a single source, chosen now from
  // those with an event waiting, because two events that join together hold
  // a bank for three cycles and leave the pops none. A waiting beat keeps
  // tvalid up, so the port chosen takes it. The internal sources keep their
  // share, and the two ports take turns.
  assign space_next = space_left_q != '0 || starved;
  assign slot_next = !joined && !joined_q[0];
  assign fb_ask = s_axis_fb_tvalid && port_enable_i && room_ok && rx_open_next && probe_open_next;
  assign req_ask = s_axis_req_tvalid && port_enable_i && room_ok;
  assign int_ask = (cmd_to_queue || rto_valid_i) && room_ok;
  assign int_pick = int_ask && (int_wait_q == ShareLimit || !(fb_ask || req_ask));
  assign fb_pick = !int_pick && fb_ask && !(req_ask && req_turn_q);
  assign req_pick = !int_pick && req_ask && !fb_pick;

  assign fb_spaced_next = !space_next || (slot_next && fb_pick);
  assign req_spaced_next = !space_next || (slot_next && req_pick);
  assign int_lost_slot = space_left_q != '0 && (fb_in_fire || req_in_fire) &&
      (cmd_to_queue || rto_valid_i) && int_wait_q != ShareLimit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deny_q       <= '0;
      space_left_q <= '0;
      joined_q     <= '0;
      int_spaced_q <= 1'b0;
      req_turn_q   <= 1'b0;
    end else begin
      joined_q     <= {joined_q[0], joined};
      int_spaced_q <= !space_next || (slot_next && int_pick);
      if (space_next && slot_next && (fb_pick || req_pick)) begin
        req_turn_q <= fb_pick;
      end
      if (starved) begin
        space_left_q <= SpaceW'(SpaceCycles);
      end else if (space_left_q != '0) begin
        space_left_q <= space_left_q - SpaceW'(1);
      end
      for (int b = 0; b < CtxBanks; b++) begin
        if (!denied[b]) begin
          deny_q[b] <= '0;
        end else if (deny_q[b] + deny_step >= DenyW'(DenyLimit)) begin
          deny_q[b] <= DenyW'(DenyLimit);
        end else begin
          deny_q[b] <= deny_q[b] + deny_step;
        end
      end
    end
  end

  assign tx_bank_hold_o = denied;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Request handshakes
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

  // Arrival order records
  assert property (@(posedge clk) disable iff (!rst_n)
      (fb_head_valid || req_head_valid) |-> !order_empty);
  assert property (@(posedge clk) disable iff (!rst_n) (fb_in_fire || req_in_fire) |-> !order_full);

  // Commands the registers never send
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid_i |-> !cmd_discard);

  // Merge
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {grant_fb, grant_req, grant_cmd, grant_rto}
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      (grant_cmd || grant_rto) && ext_want |-> int_wait_q == ShareLimit);
  a_wait_has_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      int_wait_q != '0 |-> cmd_to_queue || rto_valid_i)
  else $error("rcc_ingress: internal wait count with no internal request");

  // Spaced events
  a_spaced :
  assert property (@(posedge clk) disable iff (!rst_n) space_left_q != '0 && $past(
      space_left_q != '0
  ) && joined |-> joined_q == 2'b00)
  else $error("rcc_ingress: events joined less than three cycles apart while spacing");
  a_spaced_one :
  assert property (@(posedge clk) disable iff (!rst_n) space_left_q != '0 |-> $onehot0(
      {fb_in_fire, req_in_fire, grant_cmd || grant_rto}
  ))
  else $error("rcc_ingress: two events joined in one cycle while spacing");
  c_spaced_sources_meet :
  cover property (@(posedge clk) disable iff (!rst_n)
      space_next && slot_next && fb_ask && req_ask && int_ask);
  c_spacing :
  cover property (@(posedge clk) disable iff (!rst_n) starved);

  a_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      held == OccupancyW'(count) + OccupancyW'(fb_entries) + OccupancyW'(req_entries))
  else $error("rcc_ingress: held count %0d out of step with the queue and skid buffers", held);

  // The bank counts cover every event held
  logic [OccupancyW-1:0] counted;

  always_comb begin
    counted = '0;
    for (int b = 0; b < CtxBanks; b++) begin
      counted = counted + OccupancyW'(bank_count_q[b]);
    end
  end

  a_bank_counts :
  assert property (@(posedge clk) disable iff (!rst_n) counted == held)
  else $error("rcc_ingress: bank counts sum to %0d, %0d events held", counted, held);

  // Every bank has FB write room for all the events held
  for (genvar b = 0; b < CtxBanks; b++) begin : g_room_check
    a_room_covers_held :
    assert property (@(posedge clk) disable iff (!rst_n) held <= OccupancyW'(fb_room_i[b]))
    else
      $error(
          "rcc_ingress: %0d events held with FB write room for %0d in bank %0d",
          held,
          fb_room_i[b],
          b
      );
  end

  // Issue bound. It is checked while the time base steps by one.
  localparam int unsigned HistoryW = 2 * IssueBound;
  logic [   TimeW-1:0] now_last_q;
  logic [HistoryW-1:0] time_jump_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_last_q  <= '0;
      time_jump_q <= '1;
    end else begin
      now_last_q  <= now_i;
      time_jump_q <= {time_jump_q[HistoryW-2:0], now_i != now_last_q + TimeW'(1)};
    end
  end

  a_issue_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_valid_o && time_jump_q == '0 |-> now_i - issue_evt_o.t_in <= TimeW'(IssueBound))
  else
    $error(
        "rcc_ingress: flow %0d issued %0d cycles after its transfer",
        $sampled(
            issue_evt_o.flow
        ),
        $sampled(
            now_i - issue_evt_o.t_in
        )
    );

  // Receive and probe places. A beat in its turn finds room behind it, and
  // the places cover every beat held in the skid buffer and the FIFOs.
  logic [1:0] fb_rx_held;
  logic [1:0] fb_probe_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fb_rx_held    <= '0;
      fb_probe_held <= '0;
    end else begin
      fb_rx_held <= fb_rx_held + 2'(fb_in_fire && fb_in_rx) - 2'(fb_head_leaves && fb_head_rx);
      fb_probe_held <= fb_probe_held + 2'(fb_in_fire && fb_in_probe) -
          2'(fb_head_leaves && fb_head_probe);
    end
  end

  a_rx_beat_room :
  assert property (@(posedge clk) disable iff (!rst_n) rx_push |-> !rx_full)
  else $error("rcc_ingress: receive beat with no room in the backlog");
  a_probe_beat_room :
  assert property (@(posedge clk) disable iff (!rst_n) probe_push |-> !probe_full)
  else $error("rcc_ingress: probe beat with no room in the probe FIFO");
  a_rx_places :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_places_q <= RxPlaceW'(RxPlaces) &&
      32'(rx_places_q) == 32'(fb_rx_held) + 32'(rx_backlog_count) + 32'(rx_count))
  else $error("rcc_ingress: %0d receive places held against the beats held", rx_places_q);
  a_probe_places :
  assert property (@(posedge clk) disable iff (!rst_n)
      probe_places_q <= ProbePlaceW'(ProbeDepth) &&
      32'(probe_places_q) == 32'(fb_probe_held) + 32'(probe_count))
  else $error("rcc_ingress: %0d probe places held against the beats held", probe_places_q);

  // Port rule. s_axis_fb takes a beat only in a cycle that starts with a
  // free receive place and a free probe place, and after a cycle in which
  // no receive command waited. Every cause of a low tready is named here.
  a_fb_ready_places :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_fb_tready |-> rx_places_q < RxPlaceW'(RxPlaces) &&
      probe_places_q < ProbePlaceW'(ProbeDepth))
  else $error("rcc_ingress: feedback beat offered a place that is held");
  a_fb_ready_command :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_rx_wait |=> !s_axis_fb_tready)
  else $error("rcc_ingress: feedback port open while a receive command waits");
  a_fb_ready_causes :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && room_ok && fb_spaced_next && held_next <= OccupancyW'(FbAhead) && !cmd_rx_wait ##1
      port_enable_i && fb_entries != 2'd2 && rx_places_q < RxPlaceW'(RxPlaces) &&
      probe_places_q < ProbePlaceW'(ProbeDepth) |-> s_axis_fb_tready)
  else $error("rcc_ingress: feedback port closed for no stated cause");

  // Receive beats in the backlog are younger than those in the output stage
  a_rx_backlog_behind :
  assert property (@(posedge clk) disable iff (!rst_n) !rx_backlog_empty |-> !rx_empty)
  else $error("rcc_ingress: receive backlog holds beats while the output stage is empty");

  // Admission against the queue depth
  assert property (@(posedge clk) disable iff (!rst_n)
      held_next <= OccupancyW'(Depth + SideDepth + SideDepth));
`endif

endmodule
