// Level-0 unlink engine: takes a restarted flow out of its slot list and lists it again.
module rcc_wheel_l0_unlink
  import rcc_pkg::*;
#(
    parameter rcc_cfg_t Cfg = RccCfgFull,
    parameter int unsigned FlowW = $clog2(Cfg.num_flows),
    parameter int unsigned DelayW = $clog2(Cfg.l0_slots) + 1,
    parameter int unsigned PlaceTimeW = Cfg.stamp_w,
    parameter int unsigned PlacedW = 12,
    parameter int unsigned LagW = $clog2(Cfg.l0_slots) + 2,
    parameter int unsigned Margin = 32
) (
    input  logic clk,
    input  logic rst_n,
    output logic init_done_o,

    // Restarts of listed flows, with the class to list them in
    input  logic              req_valid_i,
    input  logic [ FlowW-1:0] req_flow_i,
    input  logic [ClassW-1:0] req_cls_i,
    input  logic [      10:0] req_age_i,
    output logic              req_drop_o,

    // Inserts entering each bank queue, and inserts whose place is written
    input logic [Cfg.l0_banks-1:0][1:0] entered_i,
    input logic [Cfg.l0_banks-1:0]      placed_i,

    // Place writes of the executors
    input  logic [Cfg.l0_banks-1:0]                                      place_wr_valid_i,
    input  logic [Cfg.l0_banks-1:0][                          FlowW-1:0] place_wr_flow_i,
    input  logic [Cfg.l0_banks-1:0][PlaceTimeW+PlacedW+ClassW+FlowW+1:0] place_wr_data_i,
    output logic                                                         place_hold_o,

    // Link of the flow from the link store, and the link writes of level 0
    output logic                        probe_valid_o,
    output logic [FlowW-1:0]            probe_flow_o,
    input  logic                        probe_grant_i,
    input  logic [FlowW-1:0]            probe_data_i,
    input  logic [      1:0]            link_wr_valid_i,
    input  logic [      1:0][FlowW-1:0] link_wr_addr_i,
    input  logic [      1:0][FlowW-1:0] link_wr_data_i,

    // Class positions
    input logic [Cfg.num_classes-1:0][PlaceTimeW-1:0] cursor_i,
    input logic [Cfg.num_classes-1:0][      LagW-1:0] lag_i,
    input logic [Cfg.num_classes-1:0][    DelayW-1:0] room_i,

    // Removal op for the executor of the slot's bank
    output logic                            unlink_valid_o,
    output logic [              ClassW-1:0] unlink_cls_o,
    output logic [$clog2(Cfg.l0_slots)-1:0] unlink_slot_o,
    output logic [               FlowW-1:0] unlink_flow_o,
    input  logic                            unlink_taken_i,
    output logic                            unlink_prev_valid_o,
    output logic [               FlowW-1:0] unlink_prev_o,
    output logic [               FlowW-1:0] unlink_next_o,
    output logic [          PlaceTimeW-1:0] unlink_time_o,
    output logic [             PlacedW-1:0] unlink_placed_at_o,
    input  logic                            unlink_done_i,
    input  logic                            unlink_ok_i,

    // The flow listed again, due now
    output logic              relist_valid_o,
    output logic [ FlowW-1:0] relist_flow_o,
    output logic [ClassW-1:0] relist_cls_o,
    input  logic              relist_ready_i
);

  // PARAMETERS
  localparam int unsigned L0Banks = Cfg.l0_banks;
  localparam int unsigned SlotW = $clog2(Cfg.l0_slots);
  localparam int unsigned PlaceW = PlaceTimeW + PlacedW + ClassW + FlowW + 2;
  // A restart older than this is not compared with place times. It keeps
  // its entry, which can only happen with the time RAM queues far beyond
  // their usual fill.
  localparam int unsigned AgeLimit = 1024;
  localparam int unsigned ReqDepth = 8;
  localparam int unsigned ReadDelay = RamLatency;
  // An insert handed to level 0 reaches its bank queue within this many
  // cycles, so a fence taken that late covers every insert made before the
  // restart's request.
  localparam int unsigned SettleCycles = 4;
  localparam int unsigned SettleW = $clog2(SettleCycles + 1);
  localparam int unsigned TicketW = 8;
  // The flow is listed again within a few cycles of the check, and level-0
  // room shrinks by at most one per cycle, so this much room keeps the
  // relist inside the span.
  localparam int unsigned RelistRoom = 16;
  localparam int unsigned PlaceRows = Cfg.num_flows / 8;
  localparam int unsigned InitW = $clog2(PlaceRows);

  typedef struct packed {
    logic placed;
    logic [PlaceTimeW-1:0] slot_time;
    logic [PlacedW-1:0] placed_at;
    logic [ClassW-1:0] cls;
    logic prev_valid;
    logic [FlowW-1:0] prev;
  } place_t;

  typedef enum logic [2:0] {
    StIdle,
    StSettle,
    StFence,
    StRead,
    StCheck,
    StInject,
    StExec,
    StRelist
  } state_e;

  // REQUEST QUEUE
  // A restart that finds the queue full keeps its entry.
  typedef struct packed {
    logic [FlowW-1:0] flow;
    logic [ClassW-1:0] cls;
    logic [PlacedW-1:0] restart_at;
    logic old;
  } req_t;

  req_t req_in;
  req_t req_head;
  logic req_empty;
  logic req_full;
  logic req_pop;
  logic [$clog2(ReqDepth+1)-1:0] req_count;

  assign req_in.flow = req_flow_i;
  assign req_in.cls = req_cls_i;
  assign req_in.restart_at = PlacedW'(cursor_i[0] + PlaceTimeW'(lag_i[0])) - PlacedW'(req_age_i);
  assign req_in.old = (32'(req_age_i) >= AgeLimit);
  assign req_drop_o = req_valid_i && req_full;

  rcc_fifo #(
      .T    (req_t),
      .Depth(ReqDepth)
  ) u_request_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .push_i (req_valid_i && !req_full),
      .data_i (req_in),
      .pop_i  (req_pop),
      .data_o (req_head),
      .empty_o(req_empty),
      .full_o (req_full),
      .count_o(req_count)
  );

  logic unused_count;
  assign unused_count = ^req_count;

  // PLACE STORE
  // Every record is written not placed after reset, before the pacer takes
  // its first wake.
  logic init_done_q;
  logic [InitW-1:0] init_row_q;
  logic rd_valid;
  logic rd_ready;
  place_t rd_data;

  rcc_wheel_l0_place #(
      .Cfg  (Cfg),
      .FlowW(FlowW),
      .Width(PlaceW),
      .Ports(L0Banks),
      .InitW(InitW)
  ) u_place (
      .clk       (clk),
      .rst_n     (rst_n),
      .init_i    (!init_done_q),
      .init_row_i(init_row_q),
      .wr_valid_i(place_wr_valid_i),
      .wr_flow_i (place_wr_flow_i),
      .wr_data_i (place_wr_data_i),
      .hold_o    (place_hold_o),
      .rd_valid_i(rd_valid),
      .rd_flow_i (req_head.flow),
      .rd_ready_o(rd_ready),
      .rd_data_o (rd_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
      init_row_q  <= '0;
    end else if (!init_done_q) begin
      init_row_q <= init_row_q + 1'b1;
      if (init_row_q == InitW'(PlaceRows - 1)) init_done_q <= 1'b1;
    end
  end

  assign init_done_o = init_done_q;

  // ENGINE
  state_e state_q;
  logic [SettleW-1:0] settle_q;
  logic [L0Banks-1:0][TicketW-1:0] entered_q;
  logic [L0Banks-1:0][TicketW-1:0] placed_q;
  logic [L0Banks-1:0][TicketW-1:0] fence_q;
  logic fenced;
  logic place_asked_q;
  logic link_asked_q;
  logic [ReadDelay-1:0] place_pipe_q;
  logic [ReadDelay-1:0] link_pipe_q;
  logic place_in_q;
  logic link_in_q;
  logic snooped_q;
  logic [FlowW-1:0] next_q;
  place_t place_q;
  logic snoop_hit;
  logic [FlowW-1:0] snoop_data;
  logic [PlaceTimeW-1:0] now_of_cls;
  logic [PlaceTimeW-1:0] ahead;
  logic far_ahead;
  logic [PlacedW-1:0] placed_since;

  always_comb begin
    fenced = 1'b1;
    for (int b = 0; b < L0Banks; b++) begin
      logic [TicketW-1:0] owed;
      owed = fence_q[b] - placed_q[b];
      if (owed[TicketW-1] == 1'b0 && owed != '0) fenced = 1'b0;
    end
  end

  // Link writes to the flow from the probe on; the later port wins.
  always_comb begin
    snoop_hit  = 1'b0;
    snoop_data = link_wr_data_i[0];
    for (int p = 0; p < 2; p++) begin
      if (link_wr_valid_i[p] && (link_wr_addr_i[p] == req_head.flow)) begin
        snoop_hit  = 1'b1;
        snoop_data = link_wr_data_i[p];
      end
    end
  end

  // The flow is unlinked only when its slot lies more than Margin cycles
  // after now. A nearer flow is released in time anyway: from Margin cycles
  // ahead it leaves at most Margin + 3 cycles after the check, which the
  // service bound's L of 64 covers (see Service bound).
  assign now_of_cls = cursor_i[place_q.cls] + PlaceTimeW'(lag_i[place_q.cls]);
  assign ahead = place_q.slot_time - now_of_cls;
  // An insert handed over after the restart belongs to a pass that read the
  // new interval, or to a flow listed again already, so it stays.
  assign placed_since = place_q.placed_at - req_head.restart_at;
  assign far_ahead = place_q.placed && !ahead[PlaceTimeW-1]
      && !req_head.old && (placed_since[PlacedW-1] || (placed_since == '0))
      && (ahead > PlaceTimeW'(Margin))
      && (room_i[req_head.cls] >= DelayW'(RelistRoom));

  assign rd_valid = (state_q == StRead) && !place_asked_q;
  assign probe_valid_o = (state_q == StRead) && !link_asked_q;
  assign probe_flow_o = req_head.flow;

  assign unlink_valid_o = (state_q == StInject);
  assign unlink_cls_o = place_q.cls;
  assign unlink_slot_o = place_q.slot_time[SlotW-1:0];
  assign unlink_flow_o = req_head.flow;
  assign unlink_prev_valid_o = place_q.prev_valid;
  assign unlink_prev_o = place_q.prev;
  assign unlink_next_o = next_q;
  assign unlink_time_o = place_q.slot_time;
  assign unlink_placed_at_o = place_q.placed_at;

  assign relist_valid_o = (state_q == StRelist);
  assign relist_flow_o = req_head.flow;
  assign relist_cls_o = req_head.cls;

  always_comb begin
    req_pop = 1'b0;
    unique case (state_q)
      StCheck:  req_pop = !far_ahead;
      StExec:   req_pop = unlink_done_i && !unlink_ok_i;
      StRelist: req_pop = relist_ready_i;
      default:  req_pop = 1'b0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= StIdle;
      settle_q <= '0;
      entered_q <= '0;
      placed_q <= '0;
      place_asked_q <= 1'b0;
      link_asked_q <= 1'b0;
      place_pipe_q <= '0;
      link_pipe_q <= '0;
      place_in_q <= 1'b0;
      link_in_q <= 1'b0;
      snooped_q <= 1'b0;
    end else begin
      for (int b = 0; b < L0Banks; b++) begin
        entered_q[b] <= entered_q[b] + TicketW'(entered_i[b]);
        placed_q[b]  <= placed_q[b] + TicketW'(placed_i[b]);
      end
      place_pipe_q <= {place_pipe_q[ReadDelay-2:0], rd_valid && rd_ready};
      link_pipe_q  <= {link_pipe_q[ReadDelay-2:0], probe_valid_o && probe_grant_i};
      if (place_pipe_q[ReadDelay-1]) place_in_q <= 1'b1;
      if (link_pipe_q[ReadDelay-1]) link_in_q <= 1'b1;
      if (probe_valid_o && probe_grant_i) begin
        snooped_q <= snoop_hit;
      end else if (snoop_hit) begin
        snooped_q <= 1'b1;
      end

      unique case (state_q)
        StIdle: begin
          if (!req_empty) begin
            state_q  <= StSettle;
            settle_q <= SettleW'(SettleCycles);
          end
        end
        StSettle: begin
          settle_q <= settle_q - 1'b1;
          if (settle_q == SettleW'(1)) state_q <= StFence;
        end
        StFence: begin
          if (fenced) begin
            state_q <= StRead;
            place_asked_q <= 1'b0;
            link_asked_q <= 1'b0;
            place_in_q <= 1'b0;
            link_in_q <= 1'b0;
          end
        end
        StRead: begin
          if (rd_valid && rd_ready) place_asked_q <= 1'b1;
          if (probe_valid_o && probe_grant_i) link_asked_q <= 1'b1;
          if (place_in_q && link_in_q) state_q <= StCheck;
        end
        StCheck:  state_q <= far_ahead ? StInject : StIdle;
        StInject: if (unlink_taken_i) state_q <= StExec;
        StExec:   if (unlink_done_i) state_q <= unlink_ok_i ? StRelist : StIdle;
        StRelist: if (relist_ready_i) state_q <= StIdle;
        default:  state_q <= StIdle;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if ((state_q == StSettle) && (settle_q == SettleW'(1))) fence_q <= entered_q;
    if (place_pipe_q[ReadDelay-1]) place_q <= rd_data;
    if (link_pipe_q[ReadDelay-1]) begin
      next_q <= (snoop_hit || snooped_q) ? (snoop_hit ? snoop_data : next_q) : probe_data_i;
    end else if (snoop_hit && (link_asked_q || (probe_valid_o && probe_grant_i))) begin
      next_q <= snoop_data;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  property relist_room_p;
    @(posedge clk) disable iff (!rst_n) relist_valid_o |-> (room_i[relist_cls_o] > DelayW'(1));
  endproperty
  assert property (relist_room_p)
  else $error("rcc_wheel_l0_unlink: relist of flow %0d without level-0 room", relist_flow_o);

  property no_request_in_init_p;
    @(posedge clk) disable iff (!rst_n) !init_done_q |-> !req_valid_i;
  endproperty
  assert property (no_request_in_init_p)
  else $error("rcc_wheel_l0_unlink: request before the place store is written");

  // An unlinked flow lies well ahead of its class's cursor, so its slot
  // cannot expire under the removal.
  property inject_ahead_p;
    @(posedge clk) disable iff (!rst_n)
      unlink_valid_o |-> (ahead > PlaceTimeW'(Margin / 2)) && !ahead[PlaceTimeW-1];
  endproperty
  assert property (inject_ahead_p)
  else $error("rcc_wheel_l0_unlink: flow %0d came near its slot before the removal", unlink_flow_o);

  property settle_count_p;
    @(posedge clk) disable iff (!rst_n) (state_q == StSettle) |-> (settle_q != '0);
  endproperty
  assert property (settle_count_p)
  else $error("rcc_wheel_l0_unlink: settle count ran out");
`endif

endmodule
