// Level-0 unlink engine: takes restarted flows out of their slot lists and lists them again.
module rcc_wheel_l0_unlink
  import rcc_pkg::*;
#(
    parameter rcc_cfg_t Cfg = RccCfgFull,
    parameter int unsigned FlowW = $clog2(Cfg.num_flows),
    parameter int unsigned DelayW = $clog2(Cfg.l0_slots) + 1,
    parameter int unsigned PlaceTimeW = Cfg.stamp_w,
    parameter int unsigned PlacedW = 12,
    parameter int unsigned LagW = $clog2(Cfg.l0_slots) + 2,
    parameter int unsigned Margin = 32,
    parameter int unsigned Tags = 8,
    parameter int unsigned TagW = $clog2(Tags),
    parameter int unsigned QueueDepth = 48,
    parameter int unsigned QueueCountW = $clog2(QueueDepth + 1)
) (
    input  logic clk,
    input  logic rst_n,
    output logic init_done_o,

    // Restarts of listed flows, with the class to list them in
    input  logic                   req_valid_i,
    input  logic [      FlowW-1:0] req_flow_i,
    input  logic [     ClassW-1:0] req_cls_i,
    input  logic [           10:0] req_age_i,
    output logic [QueueCountW-1:0] queue_used_o, // entries taken in the request queue

    // Inserts entering each bank queue, and inserts whose place is written
    input logic [Cfg.l0_banks-1:0][1:0] entered_i,
    input logic [Cfg.l0_banks-1:0]      placed_i,

    // Place writes of the executors. A relink writes only the predecessor.
    input  logic [Cfg.l0_banks-1:0]                                      place_wr_valid_i,
    input  logic [Cfg.l0_banks-1:0]                                      place_wr_relink_i,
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
    output logic [                TagW-1:0] unlink_tag_o,
    output logic [              ClassW-1:0] unlink_cls_o,
    output logic [$clog2(Cfg.l0_slots)-1:0] unlink_slot_o,
    output logic [               FlowW-1:0] unlink_flow_o,
    input  logic                            unlink_taken_i,

    // Neighbours and place of every removal in flight, by tag
    output logic [Tags-1:0]            unlink_prev_valid_o,
    output logic [Tags-1:0][FlowW-1:0] unlink_prev_o,
    output logic [Tags-1:0][FlowW-1:0] unlink_next_o,

    // Removals performed, at most one per executor and cycle
    input logic [Cfg.l0_banks-1:0]           unlink_done_i,
    input logic [Cfg.l0_banks-1:0][TagW-1:0] unlink_done_tag_i,
    input logic [Cfg.l0_banks-1:0]           unlink_ok_i,

    // The flow listed again, due now
    output logic              relist_valid_o,
    output logic [ FlowW-1:0] relist_flow_o,
    output logic [ClassW-1:0] relist_cls_o,
    input  logic              relist_ready_i
);

  // PARAMETERS
  localparam int unsigned L0Banks = Cfg.l0_banks;
  localparam int unsigned SlotW = $clog2(Cfg.l0_slots);
  localparam int unsigned WhereW = PlaceTimeW + PlacedW + ClassW + 1;
  localparam int unsigned PrevW = FlowW + 1;
  // A restart older than this is not compared with place times. It keeps
  // its entry, which can only happen with the time RAM queues far beyond
  // their usual fill.
  localparam int unsigned AgeLimit = 1024;
  localparam int unsigned QueuePtrW = $clog2(QueueDepth);
  localparam int unsigned TagCountW = $clog2(Tags + 1);
  localparam int unsigned ReadDelay = RamLatency;
  // An insert handed to level 0 reaches its bank queue within 4 cycles. A
  // queued restart takes its fence this many cycles after it is queued or
  // merged, so the fence covers every insert made before the restart.
  localparam int unsigned SettleCycles = 5;
  localparam int unsigned SettleW = $clog2(SettleCycles + 1);
  localparam int unsigned TicketW = 8;
  // A flow is taken out only while its class has this much level-0 room,
  // and its relist waits while the room is 1 or less.
  localparam int unsigned RelistRoom = 16;
  localparam int unsigned PlaceBanks = 8;
  localparam int unsigned PlaceBankW = $clog2(PlaceBanks);
  localparam int unsigned PlaceRows = Cfg.num_flows / PlaceBanks;
  localparam int unsigned InitW = $clog2(PlaceRows);

  if (Tags != (1 << TagW)) begin : g_tags_check
    $error("rcc_wheel_l0_unlink: Tags must be a power of two");
  end

  function automatic logic [QueuePtrW-1:0] queue_next(logic [QueuePtrW-1:0] index);
    return (32'(index) == QueueDepth - 1) ? '0 : index + 1'b1;
  endfunction

  typedef struct packed {
    logic placed;
    logic [PlaceTimeW-1:0] slot_time;
    logic [PlacedW-1:0] placed_at;
    logic [ClassW-1:0] cls;
  } where_t;

  typedef struct packed {
    logic prev_valid;
    logic [FlowW-1:0] prev;
  } prev_t;

  typedef struct packed {
    logic placed;
    logic [PlaceTimeW-1:0] slot_time;
    logic [PlacedW-1:0] placed_at;
    logic [ClassW-1:0] cls;
    logic prev_valid;
    logic [FlowW-1:0] prev;
  } place_t;

  typedef struct packed {
    logic [FlowW-1:0] flow;
    logic [ClassW-1:0] cls;
    logic [PlacedW-1:0] restart_at;
    logic old;
    logic [PlaceBankW-1:0] bank;
  } req_t;

  function automatic logic [PlaceBankW-1:0] place_bank(logic [FlowW-1:0] flow);
    logic [PlaceBankW-1:0] fold;
    fold = '0;
    for (int i = 0; i < FlowW; i += PlaceBankW) fold = fold ^ PlaceBankW'(flow >> i);
    return fold;
  endfunction

  // TICKETS
  logic [L0Banks-1:0][TicketW-1:0] entered_q;
  logic [L0Banks-1:0][TicketW-1:0] placed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entered_q <= '0;
      placed_q  <= '0;
    end else begin
      for (int b = 0; b < L0Banks; b++) begin
        entered_q[b] <= entered_q[b] + TicketW'(entered_i[b]);
        placed_q[b]  <= placed_q[b] + TicketW'(placed_i[b]);
      end
    end
  end

  // INTAKE
  logic in_valid_q;
  req_t in_req_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) in_valid_q <= 1'b0;
    else in_valid_q <= req_valid_i;
  end

  always_ff @(posedge clk) begin
    in_req_q.flow <= req_flow_i;
    in_req_q.cls <= req_cls_i;
    in_req_q.restart_at <= PlacedW'(cursor_i[0] + PlaceTimeW'(lag_i[0])) - PlacedW'(req_age_i);
    in_req_q.old <= (32'(req_age_i) >= AgeLimit);
    in_req_q.bank <= place_bank(req_flow_i);
  end

  // TRACKER STATE
  // Restarts whose reads are issued, in order. Pointers follow each other
  // around the ring: retire, inject, check, probe, allocate.
  logic [Tags-1:0] tr_valid_q;
  logic [Tags-1:0][FlowW-1:0] tr_flow_q;
  logic [Tags-1:0][ClassW-1:0] tr_cls_q;
  logic [Tags-1:0][PlacedW-1:0] tr_restart_at_q;
  logic [Tags-1:0] tr_old_q;
  place_t [Tags-1:0] tr_place_q;
  logic [Tags-1:0][FlowW-1:0] tr_next_q;
  logic [Tags-1:0] tr_prev_fixed_q;  // a place write of the flow came after the read
  logic [Tags-1:0] tr_next_fixed_q;  // a link write of the flow came after the read
  logic [Tags-1:0] tr_place_in_q;
  logic [Tags-1:0] tr_link_in_q;
  logic [Tags-1:0] tr_probed_q;
  logic [Tags-1:0] tr_checked_q;
  logic [Tags-1:0] tr_far_q;
  logic [Tags-1:0] tr_passed_q;  // injected, or skipped as near
  logic [Tags-1:0] tr_done_q;
  logic [Tags-1:0] tr_ok_q;
  logic [TagW-1:0] alloc_q;
  logic [TagW-1:0] probe_q;
  logic [TagW-1:0] check_q;
  logic [TagW-1:0] inject_q;
  logic [TagW-1:0] retire_q;
  logic [TagCountW-1:0] tr_count_q;
  logic retire_free;
  logic relist_fire;

  // REQUEST QUEUE
  // One live entry per flow, in arrival order with gaps. A restart of a
  // queued flow replaces that entry's restart time and takes a new fence,
  // because a place read for the later restart serves the earlier one too.
  // Any entry whose fence is met and whose place bank is open can start,
  // oldest first, so a restart never waits behind one held by its bank or
  // by an earlier restart of its own flow. Entries die when they start,
  // when their flow is listed again, or when an earlier restart of their
  // flow will list it again, and dead entries leave from the head.
  logic [QueueDepth-1:0] q_live_q;
  req_t [QueueDepth-1:0] q_req_q;
  logic [QueueDepth-1:0][SettleW-1:0] q_settle_q;
  logic [QueueDepth-1:0][L0Banks-1:0][TicketW-1:0] q_fence_q;
  logic [QueueDepth-1:0] q_fenced_q;
  // Restarts of the same flow in the tracker or the launch stage, by tag
  logic [QueueDepth-1:0][Tags-1:0] q_dep_q;
  logic [QueuePtrW-1:0] q_head_q;
  logic [QueuePtrW-1:0] q_tail_q;
  logic [QueueCountW-1:0] q_count_q;

  logic launch_valid_q;
  req_t launch_q;
  logic [PlaceBanks-1:0] bank_open;

  logic q_pop;
  logic q_push;
  logic in_kill;
  logic [QueueDepth-1:0] in_match;
  logic [QueueDepth-1:0] q_kill;
  logic [QueueDepth-1:0] q_waits;
  logic [QueueDepth-1:0] q_covered;
  logic [QueueDepth-1:0] q_ready;
  logic [Tags-1:0] in_dep;
  logic [Tags-1:0] dep_clear;
  logic select_valid;
  logic [QueueDepth-1:0] select_onehot;
  req_t select_req;
  logic [QueueDepth-1:0] q_older_q;  // entries from the head to the end of the ring
  logic tr_room;

  always_comb begin
    in_kill = relist_fire && (relist_flow_o == in_req_q.flow);
    for (int i = 0; i < QueueDepth; i++) begin
      in_match[i] = q_live_q[i] && (q_req_q[i].flow == in_req_q.flow);
      q_kill[i]   = relist_fire && q_live_q[i] && (q_req_q[i].flow == relist_flow_o);
    end
    q_push = in_valid_q && !in_kill && (in_match == '0) && (q_count_q != QueueCountW'(QueueDepth));

    // A new entry depends on the tracked restarts of its flow, and on the
    // one in the launch stage, which takes tag alloc_q in this cycle.
    for (int t = 0; t < Tags; t++) begin
      in_dep[t] = (tr_valid_q[t] && (tr_flow_q[t] == in_req_q.flow))
          || (launch_valid_q && (launch_q.flow == in_req_q.flow) && (alloc_q == TagW'(t)));
      dep_clear[t] = retire_free && (retire_q == TagW'(t));
    end
  end

  // Readiness, from registers. An entry that meets a restart of its flow
  // at the intake takes it over instead.
  always_comb begin
    for (int i = 0; i < QueueDepth; i++) begin
      q_waits[i]   = 1'b0;
      q_covered[i] = 1'b0;
      for (int t = 0; t < Tags; t++) begin
        if (q_dep_q[i][t] && !tr_checked_q[t]) q_waits[i] = 1'b1;
        if (q_dep_q[i][t] && tr_checked_q[t] && tr_far_q[t] && !(tr_done_q[t] && !tr_ok_q[t])) begin
          q_covered[i] = 1'b1;
        end
      end
      q_ready[i] = q_live_q[i] && (q_settle_q[i] == '0) && q_fenced_q[i] && !q_waits[i]
          && !q_covered[i] && bank_open[q_req_q[i].bank] && !(in_valid_q && in_match[i]);
    end
  end

  // Oldest ready entry: the first from the head to the end of the ring,
  // else the first from its start. The pick is one-hot, so the launch stage
  // takes it through an and-or mux.
  assign tr_room = (32'(tr_count_q) + 32'(launch_valid_q)) < Tags;

  // The first set bit of both halves is found at once, ahead of the choice
  // between them.
  function automatic logic [QueueDepth-1:0] first_set(logic [QueueDepth-1:0] bits);
    logic [QueueDepth-1:0] below;
    below[0] = 1'b0;
    for (int i = 1; i < QueueDepth; i++) below[i] = below[i-1] | bits[i-1];
    return bits & ~below;
  endfunction

  always_comb begin
    logic [QueueDepth-1:0] older;
    older = q_ready & q_older_q;
    select_onehot = (older != '0) ? first_set(older) : first_set(q_ready);
    select_valid = (q_ready != '0) && tr_room && init_done_o;
    select_req = '0;
    for (int i = 0; i < QueueDepth; i++) begin
      select_req = select_req | (q_req_q[i] & {$bits(req_t) {select_onehot[i]}});
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) launch_valid_q <= 1'b0;
    else launch_valid_q <= select_valid;
  end

  always_ff @(posedge clk) begin
    if (select_valid) launch_q <= select_req;
  end

  assign q_pop = (q_count_q != '0) && !q_live_q[q_head_q];
  assign queue_used_o = q_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_live_q   <= '0;
      q_settle_q <= '0;
      q_fenced_q <= '0;
      q_dep_q    <= '0;
      q_head_q   <= '0;
      q_older_q  <= '1;
      q_tail_q   <= '0;
      q_count_q  <= '0;
    end else begin
      for (int i = 0; i < QueueDepth; i++) begin
        logic fenced;
        fenced = (q_settle_q[i] == '0);
        for (int b = 0; b < L0Banks; b++) begin
          logic [TicketW-1:0] owed;
          owed = q_fence_q[i][b] - placed_q[b];
          if (owed[TicketW-1] == 1'b0 && owed != '0) fenced = 1'b0;
        end
        q_fenced_q[i] <= fenced;
        if (q_settle_q[i] != '0) q_settle_q[i] <= q_settle_q[i] - 1'b1;
        if (in_valid_q && !in_kill && in_match[i]) q_settle_q[i] <= SettleW'(SettleCycles);
        if (q_kill[i] || q_covered[i] || (select_valid && select_onehot[i])) q_live_q[i] <= 1'b0;
        q_dep_q[i] <= q_dep_q[i] & ~dep_clear;
      end
      if (q_pop) begin
        q_head_q <= queue_next(q_head_q);
        if (32'(q_head_q) == QueueDepth - 1) q_older_q <= '1;
        else q_older_q[q_head_q] <= 1'b0;
      end
      if (q_push) begin
        q_live_q[q_tail_q] <= 1'b1;
        q_settle_q[q_tail_q] <= SettleW'(SettleCycles);
        q_dep_q[q_tail_q] <= in_dep & ~dep_clear;
        q_tail_q <= queue_next(q_tail_q);
      end
      q_count_q <= q_count_q + QueueCountW'(q_push) - QueueCountW'(q_pop);
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < QueueDepth; i++) begin
      if (q_settle_q[i] == SettleW'(1)) q_fence_q[i] <= entered_q;
      if (in_valid_q && !in_kill && in_match[i]) begin
        q_req_q[i].cls <= in_req_q.cls;
        q_req_q[i].restart_at <= in_req_q.restart_at;
        q_req_q[i].old <= in_req_q.old;
      end
    end
    if (q_push) q_req_q[q_tail_q] <= in_req_q;
  end

  // PLACE STORES
  // The slot, class and insert time of each flow are written by appends
  // alone, and its predecessor by appends and by the removal of the flow
  // before it. Every record is written not placed after reset, before the
  // pacer takes its first wake.
  logic init_done_q;
  logic [InitW-1:0] init_row_q;
  logic [L0Banks-1:0] where_wr_valid;
  where_t [L0Banks-1:0] where_wr_data;
  prev_t [L0Banks-1:0] prev_wr_data;
  place_t [L0Banks-1:0] place_wr;
  logic [PlaceBanks-1:0] where_open;
  logic [PlaceBanks-1:0] prev_open;
  logic where_hold;
  logic prev_hold;
  where_t rd_where;
  prev_t rd_prev;
  place_t rd_data;

  assign place_wr = place_wr_data_i;

  always_comb begin
    for (int p = 0; p < L0Banks; p++) begin
      where_wr_valid[p] = place_wr_valid_i[p] && !place_wr_relink_i[p];
      where_wr_data[p].placed = place_wr[p].placed;
      where_wr_data[p].slot_time = place_wr[p].slot_time;
      where_wr_data[p].placed_at = place_wr[p].placed_at;
      where_wr_data[p].cls = place_wr[p].cls;
      prev_wr_data[p].prev_valid = place_wr[p].prev_valid;
      prev_wr_data[p].prev = place_wr[p].prev;
    end
  end

  rcc_wheel_l0_place #(
      .Cfg  (Cfg),
      .FlowW(FlowW),
      .Width(WhereW),
      .Ports(L0Banks),
      .Banks(PlaceBanks),
      .InitW(InitW)
  ) u_where (
      .clk       (clk),
      .rst_n     (rst_n),
      .init_i    (!init_done_q),
      .init_row_i(init_row_q),
      .wr_valid_i(where_wr_valid),
      .wr_flow_i (place_wr_flow_i),
      .wr_data_i (where_wr_data),
      .hold_o    (where_hold),
      .open_o    (where_open),
      .rd_valid_i(launch_valid_q),
      .rd_flow_i (launch_q.flow),
      .rd_bank_i (launch_q.bank),
      .rd_data_o (rd_where)
  );

  rcc_wheel_l0_place #(
      .Cfg  (Cfg),
      .FlowW(FlowW),
      .Width(PrevW),
      .Ports(L0Banks),
      .Banks(PlaceBanks),
      .InitW(InitW)
  ) u_prev (
      .clk       (clk),
      .rst_n     (rst_n),
      .init_i    (!init_done_q),
      .init_row_i(init_row_q),
      .wr_valid_i(place_wr_valid_i),
      .wr_flow_i (place_wr_flow_i),
      .wr_data_i (prev_wr_data),
      .hold_o    (prev_hold),
      .open_o    (prev_open),
      .rd_valid_i(launch_valid_q),
      .rd_flow_i (launch_q.flow),
      .rd_bank_i (launch_q.bank),
      .rd_data_o (rd_prev)
  );

  assign place_hold_o = where_hold || prev_hold;
  assign bank_open = where_open & prev_open;

  always_comb begin
    rd_data.placed = rd_where.placed;
    rd_data.slot_time = rd_where.slot_time;
    rd_data.placed_at = rd_where.placed_at;
    rd_data.cls = rd_where.cls;
    rd_data.prev_valid = rd_prev.prev_valid;
    rd_data.prev = rd_prev.prev;
  end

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

  // TRACKER
  logic [ReadDelay-1:0] place_pipe_q;
  logic [ReadDelay-1:0][TagW-1:0] place_tag_q;
  logic [ReadDelay-1:0] link_pipe_q;
  logic [ReadDelay-1:0][TagW-1:0] link_tag_q;
  logic alloc;

  // The launch stage takes a tag and issues the place read.
  assign alloc = launch_valid_q;

  // Snoops of the writes to each tracked flow's place and link. The write
  // of a cycle in which the read issues is not in the RAM yet. Place writes
  // of one cycle are of distinct flows, so their match takes an and-or.
  logic [Tags-1:0][L0Banks-1:0] place_match;
  logic [Tags-1:0] place_hit;
  logic [Tags-1:0] prev_valid_hit;
  logic [Tags-1:0][FlowW-1:0] prev_hit;
  logic [Tags-1:0] link_hit;
  logic [Tags-1:0][FlowW-1:0] next_hit;

  always_comb begin
    for (int t = 0; t < Tags; t++) begin
      logic [FlowW-1:0] flow;
      logic active;
      logic allocating;
      allocating = alloc && (alloc_q == TagW'(t));
      flow = allocating ? launch_q.flow : tr_flow_q[t];
      active = tr_valid_q[t] || allocating;
      place_hit[t] = 1'b0;
      prev_valid_hit[t] = 1'b0;
      prev_hit[t] = '0;
      for (int p = 0; p < L0Banks; p++) begin
        place_match[t][p] = active && place_wr_valid_i[p] && (place_wr_flow_i[p] == flow);
        place_hit[t] = place_hit[t] | place_match[t][p];
        prev_valid_hit[t] = prev_valid_hit[t] | (place_wr[p].prev_valid & place_match[t][p]);
        prev_hit[t] = prev_hit[t] | (place_wr[p].prev & {FlowW{place_match[t][p]}});
      end
      link_hit[t] = 1'b0;
      next_hit[t] = link_wr_data_i[0];
      for (int p = 0; p < 2; p++) begin
        if (active && link_wr_valid_i[p] && (link_wr_addr_i[p] == flow)) begin
          link_hit[t] = 1'b1;
          next_hit[t] = link_wr_data_i[p];
        end
      end
    end
  end

  // Probes, in order
  logic probe_fire;

  assign probe_valid_o = tr_valid_q[probe_q] && !tr_probed_q[probe_q];
  assign probe_flow_o = tr_flow_q[probe_q];
  assign probe_fire = probe_valid_o && probe_grant_i;

  // Check, in order: the flow is unlinked only when its slot lies more than
  // Margin cycles after now. A nearer flow is released in time anyway: from
  // Margin cycles ahead it leaves at most Margin + 3 cycles after the check,
  // which the service bound's L of 64 covers (see Service bound).
  logic check_fire;
  logic check_far;

  logic [PlaceTimeW-1:0] check_slot_time;
  logic [ClassW-1:0] check_cls;
  logic [PlaceTimeW-1:0] check_now;
  logic [PlaceTimeW-1:0] check_ahead;
  logic [PlacedW-1:0] check_since;

  assign check_slot_time = tr_place_q[check_q].slot_time;
  assign check_cls = tr_place_q[check_q].cls;
  assign check_now = cursor_i[check_cls] + PlaceTimeW'(lag_i[check_cls]);
  assign check_ahead = check_slot_time - check_now;
  // An insert handed over after the restart belongs to a pass that read the
  // new interval, or to a flow listed again already, so it stays.
  assign check_since = tr_place_q[check_q].placed_at - tr_restart_at_q[check_q];
  assign check_fire = tr_valid_q[check_q] && tr_place_in_q[check_q] && tr_link_in_q[check_q]
      && !tr_checked_q[check_q];
  assign check_far = tr_place_q[check_q].placed && !check_ahead[PlaceTimeW-1]
      && !tr_old_q[check_q] && (check_since[PlacedW-1] || (check_since == '0))
      && (check_ahead > PlaceTimeW'(Margin)) && (room_i[tr_cls_q[check_q]] >= DelayW'(RelistRoom));

  // Inject, in order
  logic inject_skip;

  assign unlink_valid_o = tr_valid_q[inject_q] && tr_checked_q[inject_q] && tr_far_q[inject_q]
      && !tr_passed_q[inject_q];
  assign inject_skip = tr_valid_q[inject_q] && tr_checked_q[inject_q] && !tr_far_q[inject_q]
      && !tr_passed_q[inject_q];
  assign unlink_tag_o = inject_q;
  assign unlink_cls_o = tr_place_q[inject_q].cls;
  assign unlink_slot_o = tr_place_q[inject_q].slot_time[SlotW-1:0];
  assign unlink_flow_o = tr_flow_q[inject_q];

  always_comb begin
    for (int t = 0; t < Tags; t++) begin
      unlink_prev_valid_o[t] = tr_place_q[t].prev_valid;
      unlink_prev_o[t] = tr_place_q[t].prev;
      unlink_next_o[t] = tr_next_q[t];
    end
  end

  // Retire, in order. The relist waits for level-0 room, so that it never
  // goes beyond the span.
  logic retire_settled;

  assign retire_settled = tr_valid_q[retire_q] && tr_checked_q[retire_q] && tr_passed_q[retire_q];
  assign relist_valid_o = retire_settled && tr_far_q[retire_q] && tr_done_q[retire_q]
      && tr_ok_q[retire_q] && (room_i[tr_cls_q[retire_q]] > DelayW'(1));
  assign relist_flow_o = tr_flow_q[retire_q];
  assign relist_cls_o = tr_cls_q[retire_q];
  assign relist_fire = relist_valid_o && relist_ready_i;
  assign retire_free = relist_fire || (retire_settled
      && (!tr_far_q[retire_q] || (tr_done_q[retire_q] && !tr_ok_q[retire_q])));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tr_valid_q <= '0;
      tr_place_in_q <= '0;
      tr_link_in_q <= '0;
      tr_probed_q <= '0;
      tr_checked_q <= '0;
      tr_far_q <= '0;
      tr_passed_q <= '0;
      tr_done_q <= '0;
      tr_ok_q <= '0;
      tr_prev_fixed_q <= '0;
      tr_next_fixed_q <= '0;
      alloc_q <= '0;
      probe_q <= '0;
      check_q <= '0;
      inject_q <= '0;
      retire_q <= '0;
      tr_count_q <= '0;
      place_pipe_q <= '0;
      link_pipe_q <= '0;
    end else begin
      place_pipe_q <= {place_pipe_q[ReadDelay-2:0], alloc};
      link_pipe_q  <= {link_pipe_q[ReadDelay-2:0], probe_fire};
      tr_count_q   <= tr_count_q + TagCountW'(alloc) - TagCountW'(retire_free);

      if (alloc) begin
        tr_valid_q[alloc_q] <= 1'b1;
        tr_place_in_q[alloc_q] <= 1'b0;
        tr_link_in_q[alloc_q] <= 1'b0;
        tr_probed_q[alloc_q] <= 1'b0;
        tr_checked_q[alloc_q] <= 1'b0;
        tr_far_q[alloc_q] <= 1'b0;
        tr_passed_q[alloc_q] <= 1'b0;
        tr_done_q[alloc_q] <= 1'b0;
        tr_ok_q[alloc_q] <= 1'b0;
        tr_prev_fixed_q[alloc_q] <= 1'b0;
        tr_next_fixed_q[alloc_q] <= 1'b0;
        alloc_q <= alloc_q + 1'b1;
      end
      if (probe_fire) begin
        tr_probed_q[probe_q] <= 1'b1;
        probe_q <= probe_q + 1'b1;
      end
      if (place_pipe_q[ReadDelay-1]) tr_place_in_q[place_tag_q[ReadDelay-1]] <= 1'b1;
      if (link_pipe_q[ReadDelay-1]) tr_link_in_q[link_tag_q[ReadDelay-1]] <= 1'b1;
      for (int t = 0; t < Tags; t++) begin
        if (place_hit[t]) tr_prev_fixed_q[t] <= 1'b1;
        if (link_hit[t]) tr_next_fixed_q[t] <= 1'b1;
      end
      if (check_fire) begin
        tr_checked_q[check_q] <= 1'b1;
        tr_far_q[check_q] <= check_far;
        check_q <= check_q + 1'b1;
      end
      if ((unlink_valid_o && unlink_taken_i) || inject_skip) begin
        tr_passed_q[inject_q] <= 1'b1;
        inject_q <= inject_q + 1'b1;
      end
      for (int b = 0; b < L0Banks; b++) begin
        if (unlink_done_i[b]) begin
          tr_done_q[unlink_done_tag_i[b]] <= 1'b1;
          tr_ok_q[unlink_done_tag_i[b]]   <= unlink_ok_i[b];
        end
      end
      if (retire_free) begin
        tr_valid_q[retire_q] <= 1'b0;
        retire_q <= retire_q + 1'b1;
      end
    end
  end

  // Tracked fields. A snoop that meets the read's return wins over the read.
  always_ff @(posedge clk) begin
    place_tag_q[0] <= alloc_q;
    link_tag_q[0]  <= probe_q;
    for (int j = 1; j < ReadDelay; j++) begin
      place_tag_q[j] <= place_tag_q[j-1];
      link_tag_q[j]  <= link_tag_q[j-1];
    end
    if (alloc) begin
      tr_flow_q[alloc_q] <= launch_q.flow;
      tr_cls_q[alloc_q] <= launch_q.cls;
      tr_restart_at_q[alloc_q] <= launch_q.restart_at;
      tr_old_q[alloc_q] <= launch_q.old;
    end
    if (place_pipe_q[ReadDelay-1]) begin
      logic [TagW-1:0] t;
      t = place_tag_q[ReadDelay-1];
      tr_place_q[t].placed <= rd_data.placed;
      tr_place_q[t].slot_time <= rd_data.slot_time;
      tr_place_q[t].placed_at <= rd_data.placed_at;
      tr_place_q[t].cls <= rd_data.cls;
      if (!tr_prev_fixed_q[t]) begin
        tr_place_q[t].prev_valid <= rd_data.prev_valid;
        tr_place_q[t].prev <= rd_data.prev;
      end
    end
    if (link_pipe_q[ReadDelay-1] && !tr_next_fixed_q[link_tag_q[ReadDelay-1]]) begin
      tr_next_q[link_tag_q[ReadDelay-1]] <= probe_data_i;
    end
    for (int t = 0; t < Tags; t++) begin
      if (place_hit[t]) begin
        tr_place_q[t].prev_valid <= prev_valid_hit[t];
        tr_place_q[t].prev <= prev_hit[t];
      end
      if (link_hit[t]) tr_next_q[t] <= next_hit[t];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  property no_request_in_init_p;
    @(posedge clk) disable iff (!rst_n) !init_done_q |-> !req_valid_i;
  endproperty
  assert property (no_request_in_init_p)
  else $error("rcc_wheel_l0_unlink: request before the place store is written");

  // An unlinked flow lies well ahead of its class's cursor, so its slot
  // cannot expire under the removal.
  logic [PlaceTimeW-1:0] inject_ahead;
  assign inject_ahead = tr_place_q[inject_q].slot_time
      - (cursor_i[unlink_cls_o] + PlaceTimeW'(lag_i[unlink_cls_o]));

  property inject_ahead_p;
    @(posedge clk) disable iff (!rst_n)
      unlink_valid_o |-> (inject_ahead > PlaceTimeW'(Margin / 2)) && !inject_ahead[PlaceTimeW-1];
  endproperty
  assert property (inject_ahead_p)
  else $error("rcc_wheel_l0_unlink: flow %0d came near its slot before the removal", unlink_flow_o);

  property queue_older_p;
    @(posedge clk) disable iff (!rst_n)
      q_older_q == ~((QueueDepth'(1) << q_head_q) - QueueDepth'(1));
  endproperty
  assert property (queue_older_p)
  else $error("rcc_wheel_l0_unlink: age mask off the queue head");

  property queue_count_p;
    @(posedge clk) disable iff (!rst_n)
      (32'(q_count_q) <= QueueDepth)
      && (32'(q_tail_q) == (32'(q_head_q) + 32'(q_count_q)) % QueueDepth);
  endproperty
  assert property (queue_count_p)
  else $error("rcc_wheel_l0_unlink: request queue count off its pointers");

  // Admission keeps a free entry for every restart (see the pacer's restart
  // room), so no restart is ever lost.
  property queue_room_p;
    @(posedge clk) disable iff (!rst_n)
      in_valid_q && !in_kill && (in_match == '0) |-> (q_count_q != QueueCountW'(QueueDepth));
  endproperty
  assert property (queue_room_p)
  else $error("rcc_wheel_l0_unlink: restart of flow %0d found the queue full", in_req_q.flow);

  // A started restart has no earlier restart of its flow still unchecked,
  // and none that will list the flow again.
  property launch_alone_p;
    @(posedge clk) disable iff (!rst_n) select_valid |-> $onehot(
        select_onehot
    ) && ((select_onehot & (q_waits | q_covered)) == '0);
  endproperty
  assert property (launch_alone_p)
  else $error("rcc_wheel_l0_unlink: restart started beside an earlier one of its flow");

  property tracker_count_p;
    @(posedge clk) disable iff (!rst_n)
      (32'(tr_count_q) <= Tags) && (alloc_q == TagW'(retire_q + TagW'(tr_count_q)))
      && ($countones(
        tr_valid_q
    ) == 32'(tr_count_q));
  endproperty
  assert property (tracker_count_p)
  else $error("rcc_wheel_l0_unlink: tracker count off its pointers");

  property place_return_p;
    @(posedge clk) disable iff (!rst_n)
      place_pipe_q[ReadDelay-1] |-> tr_valid_q[place_tag_q[ReadDelay-1]]
          && !tr_place_in_q[place_tag_q[ReadDelay-1]];
  endproperty
  assert property (place_return_p)
  else $error("rcc_wheel_l0_unlink: place read returned to a free tag");

  property link_return_p;
    @(posedge clk) disable iff (!rst_n)
      link_pipe_q[ReadDelay-1] |-> tr_valid_q[link_tag_q[ReadDelay-1]]
          && !tr_link_in_q[link_tag_q[ReadDelay-1]];
  endproperty
  assert property (link_return_p)
  else $error("rcc_wheel_l0_unlink: link read returned to a free tag");

  for (genvar b = 0; b < L0Banks; b++) begin : g_done_checks
    property done_injected_p;
      @(posedge clk) disable iff (!rst_n)
        unlink_done_i[b] |-> tr_valid_q[unlink_done_tag_i[b]] && tr_passed_q[unlink_done_tag_i[b]]
            && tr_far_q[unlink_done_tag_i[b]] && !tr_done_q[unlink_done_tag_i[b]];
    endproperty
    assert property (done_injected_p)
    else
      $error("rcc_wheel_l0_unlink: removal done for tag %0d not in flight", unlink_done_tag_i[b]);

    property done_ok_p;
      @(posedge clk) disable iff (!rst_n) unlink_done_i[b] |-> unlink_ok_i[b];
    endproperty
    assert property (done_ok_p)
    else
      $error("rcc_wheel_l0_unlink: removal of tag %0d did not find its flow", unlink_done_tag_i[b]);
  end

  // One live request per flow, and one removal per flow in flight
  for (genvar i = 0; i < QueueDepth; i++) begin : g_queue_checks
    for (genvar k = i + 1; k < QueueDepth; k++) begin : g_pair
      property queue_once_p;
        @(posedge clk) disable iff (!rst_n)
          q_live_q[i] && q_live_q[k] |-> (q_req_q[i].flow != q_req_q[k].flow);
      endproperty
      assert property (queue_once_p)
      else $error("rcc_wheel_l0_unlink: flow %0d queued twice", q_req_q[i].flow);
    end
  end

  for (genvar t = 0; t < Tags; t++) begin : g_snoop_checks
    property place_match_once_p;
      @(posedge clk) disable iff (!rst_n) $onehot0(
          place_match[t]
      );
    endproperty
    assert property (place_match_once_p)
    else $error("rcc_wheel_l0_unlink: two place writes of tracked tag %0d in a cycle", t);
  end

  for (genvar i = 0; i < Tags; i++) begin : g_tracker_checks
    for (genvar k = i + 1; k < Tags; k++) begin : g_pair
      property removal_once_p;
        @(posedge clk) disable iff (!rst_n)
          tr_valid_q[i] && tr_valid_q[k] && (tr_flow_q[i] == tr_flow_q[k])
          |-> !(tr_checked_q[i] && tr_far_q[i]) || !(tr_checked_q[k] && tr_far_q[k]);
      endproperty
      assert property (removal_once_p)
      else $error("rcc_wheel_l0_unlink: two removals of flow %0d in flight", tr_flow_q[i]);
    end
  end
`endif

endmodule
