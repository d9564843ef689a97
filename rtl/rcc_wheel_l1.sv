// Level-1 wheel and overflow list of the transmit pacer, with the cascade engine.
module rcc_wheel_l1
  import rcc_pkg::*;
#(
    parameter rcc_cfg_t Cfg = RccCfgFull,
    parameter int unsigned FlowW = $clog2(Cfg.num_flows),
    parameter int unsigned DelayW = $clog2(Cfg.l0_slots) + 1,
    parameter int unsigned TimeBanks = 4,
    parameter int unsigned TimeRowW = FlowW - $clog2(TimeBanks),
    parameter int unsigned Lead = 64,  // cycles into slot k before slot k+1 cascades
    parameter int unsigned Reach = 1024 - Lead  // longest delay sent to level 0
) (
    input logic              clk,
    input logic              rst_n,
    input logic [StampW-1:0] now_stamp_i,
    input logic              init_done_i,

    // Inserts that level 0 cannot take, two per cycle, time already in the
    // time RAM
    input  logic [                1:0]             ins_valid_i,
    input  logic [                1:0][ FlowW-1:0] ins_flow_i,
    input  logic [                1:0][StampW-1:0] ins_stamp_i,
    output logic                                   ins_hold_o,
    input  logic [Cfg.num_classes-1:0][DelayW-1:0] room_i,

    // Time RAM reads of the walkers, ahead of the pacer's own ops
    output logic [TimeBanks-1:0]               time_req_o,
    output logic [TimeBanks-1:0][TimeRowW-1:0] time_row_o,
    input  logic [TimeBanks-1:0]               time_crowded_i,
    input  logic [TimeBanks-1:0][  StampW-1:0] time_stamp_i,
    input  logic [TimeBanks-1:0][  ClassW-1:0] time_cls_i,

    // Cascaded flows for level 0, one per lane and cycle
    output logic [1:0]             out_valid_o,
    input  logic [1:0]             out_ready_i,
    output logic [1:0][ FlowW-1:0] out_flow_o,
    output logic [1:0][ClassW-1:0] out_cls_o,
    output logic [1:0][DelayW-1:0] out_delay_o
);

  // PARAMETERS
  localparam int unsigned Slots = Cfg.l1_slots;
  localparam int unsigned SlotW = $clog2(Slots);
  localparam int unsigned Shift = Cfg.l1_slot_shift;
  localparam int unsigned Stripes = 4;
  localparam int unsigned StripeW = $clog2(Stripes);
  localparam int unsigned Walkers = Stripes + 1;  // the last one walks the overflow list
  localparam int unsigned WalkerW = $clog2(Walkers);
  localparam int unsigned OverWalker = Stripes;
  localparam int unsigned BankW = $clog2(TimeBanks);
  localparam int unsigned LinkRows = Cfg.num_flows / TimeBanks;
  localparam int unsigned Lanes = 2;
  localparam int unsigned ReadDelay = RamLatency;
  localparam int unsigned QueueDepth = 8;
  localparam int unsigned QueueCountW = $clog2(QueueDepth + 1);
  // The pacer stops far inserts here. Two more can still come out of its
  // time RAM pipeline, and one re-append per cycle may join them.
  localparam int unsigned QueueHoldLevel = 4;
  localparam int unsigned OutDepth = 8;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  localparam int unsigned SumW = StampW + 2;
  localparam logic [SumW-1:0] SpanLimit = SumW'((64'(Slots) + 64'd1) << Shift);
  localparam logic [StampW-1:0] StampMask =
      (Cfg.stamp_w >= StampW) ? '1 : StampW'((64'd1 << Cfg.stamp_w) - 64'd1);
  localparam logic [StampW-1:0] FutureLimit = StampW'((64'd1 << (Cfg.stamp_w - 2)) + 64'd1);

  typedef enum logic [1:0] {
    KindNear = 2'd0,
    KindSlot = 2'd1,
    KindOver = 2'd2
  } kind_e;

  typedef struct packed {
    logic [FlowW-1:0] flow;
    logic                   over;
    logic [SlotW-1:0]       slot;
  } queue_entry_t;

  typedef struct packed {
    logic [FlowW-1:0] flow;
    logic [StampW-1:0] stamp;
    logic [ClassW-1:0] cls;
  } out_entry_t;

  function automatic logic [BankW-1:0] bank_of_flow(logic [FlowW-1:0] flow);
    logic [BankW-1:0] fold;
    fold = '0;
    for (int i = 0; i < FlowW; i += BankW) fold = fold ^ BankW'(flow >> i);
    return fold;
  endfunction

  // Level 0 takes a time up to Reach cycles ahead, and a time beyond the
  // spacing clamp, which is a past time read across the wrap. A later time within the
  // span goes to the level-1 slot of its own time bits, which has not been
  // cascaded yet, and anything later to the overflow list.
  function automatic kind_e kind_of(logic [StampW-1:0] stamp, logic [StampW-1:0] now_stamp);
    logic [StampW-1:0] diff;
    logic [  SumW-1:0] ahead;
    diff  = (stamp - now_stamp) & StampMask;
    ahead = SumW'(now_stamp[Shift-1:0]) + SumW'(diff);
    if ((diff == '0) || (diff > FutureLimit) || (diff <= StampW'(Reach))) return KindNear;
    if (ahead < SpanLimit) return KindSlot;
    return KindOver;
  endfunction

  function automatic logic [DelayW-1:0] delay_of(logic [StampW-1:0] stamp,
                                                 logic [StampW-1:0] now_stamp);
    logic [StampW-1:0] diff;
    diff = (stamp - now_stamp) & StampMask;
    if ((diff == '0) || (diff > FutureLimit)) return DelayW'(1);
    if (diff > StampW'(Reach)) return DelayW'(Reach);
    return DelayW'(diff);
  endfunction

  function automatic logic [SlotW-1:0] slot_of(logic [StampW-1:0] stamp);
    return SlotW'(stamp >> Shift);
  endfunction

  // STATE
  logic [Slots-1:0][Stripes-1:0] occ_q;
  logic [SlotW-1:0] next_slot_q;
  logic [StripeW-1:0] stripe_rr_q;
  logic over_valid_q;
  logic [FlowW-1:0] over_head_q;

  // Insert pipeline: issue, then the write stage ReadDelay cycles later
  logic [ReadDelay-1:0] ip_valid_q;
  logic [ReadDelay-1:0] ip_over_q;
  logic [ReadDelay-1:0][FlowW-1:0] ip_flow_q;
  logic [ReadDelay-1:0][SlotW-1:0] ip_slot_q;
  logic [ReadDelay-1:0][StripeW-1:0] ip_stripe_q;
  logic [ReadDelay-1:0] ip_read_q;
  logic [ReadDelay-1:0] ip_fwd_q;
  logic [ReadDelay-1:0][FlowW-1:0] ip_link_q;

  // Walkers and their read lanes
  logic [Walkers-1:0] walk_busy_q;
  logic [Walkers-1:0] walk_pend_q;
  logic [Walkers-1:0][FlowW-1:0] walk_cur_q;
  logic [ReadDelay-1:0][Stripes-1:0] load_q;
  logic [Lanes-1:0][ReadDelay-1:0] lane_valid_q;
  logic [Lanes-1:0][ReadDelay-1:0][WalkerW-1:0] lane_walker_q;
  logic [Lanes-1:0][ReadDelay-1:0][FlowW-1:0] lane_flow_q;
  logic [Lanes-1:0][ReadDelay-1:0][BankW-1:0] lane_bank_q;
  logic [WalkerW-1:0] walk_rr_q;

  // RAMS
  logic [Stripes-1:0] head_req;
  logic [Stripes-1:0] head_we;
  logic [Stripes-1:0][SlotW-1:0] head_addr;
  logic [Stripes-1:0][FlowW-1:0] head_wdata;
  logic [Stripes-1:0][FlowW-1:0] head_rdata;
  logic [TimeBanks-1:0] link_req;
  logic [TimeBanks-1:0] link_we;
  logic [TimeBanks-1:0][TimeRowW-1:0] link_addr;
  logic [TimeBanks-1:0][FlowW-1:0] link_wdata;
  logic [TimeBanks-1:0][FlowW-1:0] link_rdata;

  for (genvar p = 0; p < Stripes; p++) begin : g_head_ram
    rcc_ram_sp #(
        .Depth(Slots),
        .Width(FlowW)
    ) u_head_ram (
        .clk    (clk),
        .req_i  (head_req[p]),
        .we_i   (head_we[p]),
        .addr_i (head_addr[p]),
        .wdata_i(head_wdata[p]),
        .rdata_o(head_rdata[p])
    );
  end

  for (genvar b = 0; b < TimeBanks; b++) begin : g_link_ram
    rcc_ram_sp #(
        .Depth(LinkRows),
        .Width(FlowW)
    ) u_link_ram (
        .clk    (clk),
        .req_i  (link_req[b]),
        .we_i   (link_we[b]),
        .addr_i (link_addr[b]),
        .wdata_i(link_wdata[b]),
        .rdata_o(link_rdata[b])
    );
  end

  // CASCADE START
  // Slot j starts Lead cycles into slot j-1, or at once when the engine is
  // behind. The insert queue drains first, so no insert for slot j is still
  // on its way when its heads are read.
  logic [SlotW-1:0] now_slot;
  logic [Shift-1:0] now_offset;
  logic [SlotW-1:0] slot_rel;
  logic time_ok;
  logic stripes_idle;
  logic start_due;
  logic drained;
  logic start;
  logic over_start;

  assign now_slot = now_stamp_i[Shift+SlotW-1:Shift];
  assign now_offset = now_stamp_i[Shift-1:0];
  assign slot_rel = next_slot_q - now_slot;
  assign time_ok = (slot_rel == '0) || slot_rel[SlotW-1]
      || ((slot_rel == SlotW'(1)) && (now_offset >= Shift'(Lead)));

  // The cursor runs at most two slots ahead of the clock, so a larger lead
  // means the time base was written back. The cursor then restarts at the
  // current slot, because new inserts go to slots it has already passed.
  logic rewound;
  assign rewound = init_done_i && !slot_rel[SlotW-1] && (slot_rel > SlotW'(2));

  always_comb begin
    stripes_idle = 1'b1;
    for (int p = 0; p < Stripes; p++) begin
      if (walk_busy_q[p]) stripes_idle = 1'b0;
      for (int j = 0; j < ReadDelay; j++) begin
        if (load_q[j][p]) stripes_idle = 1'b0;
      end
    end
  end

  logic queue_empty;
  logic [QueueCountW-1:0] queue_count;
  queue_entry_t queue_head;

  assign start_due = init_done_i && time_ok && stripes_idle;
  assign drained = queue_empty && (ip_valid_q == '0);
  assign start = start_due && drained;
  assign over_start = start && (next_slot_q == '0) && over_valid_q && !walk_busy_q[OverWalker];
  assign ins_hold_o = (queue_count >= QueueCountW'(QueueHoldLevel)) || start_due;

  // OUTPUT QUEUES
  // Lane group 0 takes stripes 0 and 1 and the overflow walk, group 1 the others.
  function automatic logic group_of(logic [WalkerW-1:0] walker);
    return (walker == WalkerW'(2)) || (walker == WalkerW'(3));
  endfunction

  logic [1:0][1:0] out_push;
  out_entry_t [1:0][1:0] out_data;
  logic [1:0] out_pop;
  logic [1:0] out_empty;
  out_entry_t [1:0] out_head;
  logic [1:0][OutCountW-1:0] out_count;
  kind_e [1:0] out_kind;
  logic [1:0] reappend;

  for (genvar g = 0; g < 2; g++) begin : g_out_queue
    rcc_fifo_dual_push #(
        .T    (out_entry_t),
        .Depth(OutDepth)
    ) u_out_queue (
        .clk          (clk),
        .rst_n        (rst_n),
        .push_first_i (out_push[g][0]),
        .data_first_i (out_data[g][0]),
        .push_second_i(out_push[g][1]),
        .data_second_i(out_data[g][1]),
        .pop_i        (out_pop[g]),
        .data_o       (out_head[g]),
        .empty_o      (out_empty[g]),
        .count_o      (out_count[g])
    );
  end

  // Heads that level 0 takes go there, others back into this wheel, one per
  // cycle. A near time of a class whose level-0 cursor lags too far goes to
  // the next slot to cascade and is tried again then.
  logic [1:0] out_fits;

  always_comb begin
    for (int g = 0; g < 2; g++) begin
      out_kind[g] = kind_of(out_head[g].stamp, now_stamp_i);
      out_delay_o[g] = delay_of(out_head[g].stamp, now_stamp_i);
      out_fits[g] = (out_kind[g] == KindNear)
          && (out_delay_o[g] <= room_i[ClassW'(32'(out_head[g].cls) % Cfg.num_classes)]);
      out_valid_o[g] = !out_empty[g] && out_fits[g];
      out_flow_o[g] = out_head[g].flow;
      out_cls_o[g] = out_head[g].cls;
    end
    reappend = '0;
    if (!out_empty[0] && !out_fits[0] && !ins_hold_o && (ins_valid_i != 2'b11)) begin
      reappend[0] = 1'b1;
    end else if (!out_empty[1] && !out_fits[1] && !ins_hold_o && (ins_valid_i != 2'b11)) begin
      reappend[1] = 1'b1;
    end
    for (int g = 0; g < 2; g++) begin
      out_pop[g] = (out_valid_o[g] && out_ready_i[g]) || reappend[g];
    end
  end

  // INSERT QUEUE
  // Up to two of the far inserts and a re-append enter per cycle, the
  // re-append only when a port is left.
  queue_entry_t [2:0] source;
  logic [2:0] source_valid;
  queue_entry_t queue_first;
  queue_entry_t queue_second;
  logic push_first;
  logic push_second;
  logic queue_pop;
  out_entry_t reappend_entry;

  assign reappend_entry = reappend[1] ? out_head[1] : out_head[0];

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      source[i].flow = ins_flow_i[i];
      source[i].over = (kind_of(ins_stamp_i[i], now_stamp_i) == KindOver);
      source[i].slot = (kind_of(ins_stamp_i[i], now_stamp_i) == KindNear) ? next_slot_q :
          slot_of(ins_stamp_i[i]);
    end
    source[2].flow = reappend_entry.flow;
    source[2].over = (kind_of(reappend_entry.stamp, now_stamp_i) == KindOver);
    source[2].slot = (kind_of(reappend_entry.stamp, now_stamp_i) == KindNear) ? next_slot_q :
        slot_of(reappend_entry.stamp);
    source_valid = {reappend != '0, ins_valid_i};
    push_first = 1'b0;
    push_second = 1'b0;
    queue_first = source[0];
    queue_second = source[2];
    for (int i = 0; i < 3; i++) begin
      if (source_valid[i] && !push_first) begin
        push_first  = 1'b1;
        queue_first = source[i];
      end else if (source_valid[i] && !push_second) begin
        push_second  = 1'b1;
        queue_second = source[i];
      end
    end
  end

  // Re-appended flows keep their class in the time RAM.
  logic unused_reappend_cls;
  assign unused_reappend_cls = ^reappend_entry.cls;

  rcc_fifo_dual_push #(
      .T    (queue_entry_t),
      .Depth(QueueDepth)
  ) u_insert_queue (
      .clk          (clk),
      .rst_n        (rst_n),
      .push_first_i (push_first),
      .data_first_i (queue_first),
      .push_second_i(push_second),
      .data_second_i(queue_second),
      .pop_i        (queue_pop),
      .data_o       (queue_head),
      .empty_o      (queue_empty),
      .count_o      (queue_count)
  );

  // INSERT ISSUE
  // Inserts push onto the head of a stripe list. The stripe rotates and
  // avoids the head RAM written this cycle. An insert right behind one to
  // the same list takes its flow as the old head, since the RAM read cannot
  // see that write yet.
  localparam int unsigned WriteStage = ReadDelay - 1;
  logic [StripeW-1:0] issue_stripe;
  logic issue_occ;
  logic issue_fwd;
  logic [FlowW-1:0] issue_link;

  assign queue_pop = !queue_empty;

  always_comb begin
    issue_stripe = stripe_rr_q;
    if (ip_valid_q[WriteStage] && !ip_over_q[WriteStage]
        && (ip_stripe_q[WriteStage] == issue_stripe)) begin
      issue_stripe = issue_stripe + 1'b1;
    end
    issue_occ = occ_q[queue_head.slot][issue_stripe];
    issue_fwd = 1'b0;
    for (int j = ReadDelay - 2; j >= 0; j--) begin
      if (ip_valid_q[j] && !ip_over_q[j] && (ip_slot_q[j] == queue_head.slot)
          && (ip_stripe_q[j] == issue_stripe)) begin
        issue_fwd = 1'b1;
      end
    end
    if (queue_head.over) issue_link = over_valid_q ? over_head_q : queue_head.flow;
    else issue_link = queue_head.flow;
    for (int j = ReadDelay - 2; j >= 0; j--) begin
      if (!queue_head.over && ip_valid_q[j] && !ip_over_q[j] && (ip_slot_q[j] == queue_head.slot)
          && (ip_stripe_q[j] == issue_stripe)) begin
        issue_link = ip_flow_q[j];
      end
    end
  end

  // Write stage: the new head, and the flow's link to the old head or to
  // itself at the end of a list.
  logic w_valid;
  logic [FlowW-1:0] w_flow;
  logic [FlowW-1:0] w_link;
  logic [BankW-1:0] w_bank;

  assign w_valid = ip_valid_q[WriteStage];
  assign w_flow = ip_flow_q[WriteStage];
  assign w_bank = bank_of_flow(w_flow);
  assign w_link = (ip_read_q[WriteStage] && !ip_fwd_q[WriteStage])
      ? head_rdata[ip_stripe_q[WriteStage]] : ip_link_q[WriteStage];

  // WALKERS
  // Each walker follows one list, one step per read latency. A step reads
  // the link and the stored time of its flow in the bank of that flow. Two
  // steps issue per cycle, in banks free of link writes and not crowded by
  // the pacer's own time RAM ops.
  logic [Walkers-1:0] avail;
  logic [Walkers-1:0][FlowW-1:0] avail_flow;
  logic [Walkers-1:0] ended;
  logic [Lanes-1:0] ret_valid;
  logic [Lanes-1:0][WalkerW-1:0] ret_walker;
  logic [Lanes-1:0][FlowW-1:0] ret_flow;
  logic [Lanes-1:0][FlowW-1:0] ret_next;
  logic [Lanes-1:0] issue_valid;
  logic [Lanes-1:0][WalkerW-1:0] issue_walker;
  logic [Lanes-1:0][FlowW-1:0] issue_flow;
  logic [Lanes-1:0][BankW-1:0] issue_bank;
  logic [Walkers-1:0] issued;

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      ret_valid[l]  = lane_valid_q[l][ReadDelay-1];
      ret_walker[l] = lane_walker_q[l][ReadDelay-1];
      ret_flow[l]   = lane_flow_q[l][ReadDelay-1];
      ret_next[l]   = link_rdata[lane_bank_q[l][ReadDelay-1]];
    end
    for (int w = 0; w < Walkers; w++) begin
      avail[w] = walk_busy_q[w] && !walk_pend_q[w];
      avail_flow[w] = walk_cur_q[w];
      ended[w] = 1'b0;
      if (w < Stripes) begin
        if (load_q[ReadDelay-1][w]) begin
          avail[w] = 1'b1;
          avail_flow[w] = head_rdata[w];
        end
      end
      for (int l = 0; l < Lanes; l++) begin
        if (ret_valid[l] && (ret_walker[l] == WalkerW'(w))) begin
          avail[w] = (ret_next[l] != ret_flow[l]);
          avail_flow[w] = ret_next[l];
          ended[w] = (ret_next[l] == ret_flow[l]);
        end
      end
    end
    if (over_start) begin
      avail[OverWalker] = 1'b1;
      avail_flow[OverWalker] = over_head_q;
    end
  end

  always_comb begin
    logic [TimeBanks-1:0] bank_taken;
    logic [1:0][OutCountW+1:0] group_load;
    logic [WalkerW-1:0] w;
    logic group;
    logic [BankW-1:0] bank;
    logic [Lanes-1:0] lane_used;
    bank_taken = time_crowded_i;
    if (w_valid) bank_taken[w_bank] = 1'b1;
    for (int g = 0; g < 2; g++) group_load[g] = (OutCountW + 2)'(out_count[g]);
    for (int l = 0; l < Lanes; l++) begin
      for (int j = 0; j < ReadDelay; j++) begin
        if (lane_valid_q[l][j]) begin
          group = group_of(lane_walker_q[l][j]);
          group_load[group] = group_load[group] + 1'b1;
        end
      end
    end
    issue_valid = '0;
    issue_walker = '0;
    issue_flow = '0;
    issue_bank = '0;
    issued = '0;
    lane_used = '0;
    for (int k = 0; k < Walkers; k++) begin
      w = WalkerW'((32'(walk_rr_q) + 32'(k)) % Walkers);
      group = group_of(w);
      bank = bank_of_flow(avail_flow[w]);
      if (avail[w] && !bank_taken[bank] && (lane_used != '1)
          && (group_load[group] < (OutCountW + 2)'(OutDepth))) begin
        if (!lane_used[0]) begin
          issue_valid[0] = 1'b1;
          issue_walker[0] = w;
          issue_flow[0] = avail_flow[w];
          issue_bank[0] = bank;
          lane_used[0] = 1'b1;
        end else begin
          issue_valid[1] = 1'b1;
          issue_walker[1] = w;
          issue_flow[1] = avail_flow[w];
          issue_bank[1] = bank;
          lane_used[1] = 1'b1;
        end
        issued[w] = 1'b1;
        bank_taken[bank] = 1'b1;
        group_load[group] = group_load[group] + 1'b1;
      end
    end
  end

  // Returned steps enter the output queue of their group.
  always_comb begin
    for (int g = 0; g < 2; g++) begin
      for (int l = 0; l < Lanes; l++) begin
        out_push[g][l] = ret_valid[l] && (group_of(ret_walker[l]) == g[0]);
        out_data[g][l].flow = ret_flow[l];
        out_data[g][l].stamp = time_stamp_i[bank_of_flow(ret_flow[l])];
        out_data[g][l].cls = time_cls_i[bank_of_flow(ret_flow[l])];
      end
    end
  end

  // RAM PORTS
  always_comb begin
    for (int p = 0; p < Stripes; p++) begin
      head_req[p] = 1'b0;
      head_we[p] = 1'b0;
      head_addr[p] = queue_head.slot;
      head_wdata[p] = w_flow;
      if (w_valid && !ip_over_q[WriteStage] && (ip_stripe_q[WriteStage] == StripeW'(p))) begin
        head_req[p]  = 1'b1;
        head_we[p]   = 1'b1;
        head_addr[p] = ip_slot_q[WriteStage];
      end else if (queue_pop && !queue_head.over && (issue_stripe == StripeW'(p)) && issue_occ
                   && !issue_fwd) begin
        head_req[p] = 1'b1;
      end else if (start && occ_q[next_slot_q][p]) begin
        head_req[p]  = 1'b1;
        head_addr[p] = next_slot_q;
      end
    end
    for (int b = 0; b < TimeBanks; b++) begin
      link_req[b] = 1'b0;
      link_we[b] = 1'b0;
      link_addr[b] = w_flow[FlowW-1:BankW];
      link_wdata[b] = w_link;
      time_req_o[b] = 1'b0;
      time_row_o[b] = '0;
      if (w_valid && (w_bank == BankW'(b))) begin
        link_req[b] = 1'b1;
        link_we[b]  = 1'b1;
      end
      for (int l = 0; l < Lanes; l++) begin
        if (issue_valid[l] && (issue_bank[l] == BankW'(b))) begin
          link_req[b]   = 1'b1;
          link_addr[b]  = issue_flow[l][FlowW-1:BankW];
          time_req_o[b] = 1'b1;
          time_row_o[b] = issue_flow[l][FlowW-1:BankW];
        end
      end
    end
  end

  // SEQUENTIAL STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occ_q <= '0;
      next_slot_q <= '0;
      stripe_rr_q <= '0;
      over_valid_q <= 1'b0;
      ip_valid_q <= '0;
      walk_busy_q <= '0;
      walk_pend_q <= '0;
      load_q <= '0;
      lane_valid_q <= '0;
      walk_rr_q <= '0;
    end else begin
      // The engine follows the clock until the RAMs are ready.
      if (!init_done_i) next_slot_q <= now_slot + 1'b1;
      else if (rewound) next_slot_q <= now_slot;
      else if (start) next_slot_q <= next_slot_q + 1'b1;

      if (start) occ_q[next_slot_q] <= '0;
      if (queue_pop && !queue_head.over) begin
        occ_q[queue_head.slot][issue_stripe] <= 1'b1;
      end
      if (queue_pop) stripe_rr_q <= stripe_rr_q + 1'b1;

      if (queue_pop && queue_head.over) over_valid_q <= 1'b1;
      else if (over_start) over_valid_q <= 1'b0;

      ip_valid_q[0] <= queue_pop;
      for (int j = 1; j < ReadDelay; j++) ip_valid_q[j] <= ip_valid_q[j-1];

      load_q[0] <= '0;
      if (start) load_q[0] <= occ_q[next_slot_q];
      for (int j = 1; j < ReadDelay; j++) load_q[j] <= load_q[j-1];

      for (int w = 0; w < Walkers; w++) begin
        if (issued[w]) begin
          walk_busy_q[w] <= 1'b1;
          walk_pend_q[w] <= 1'b1;
        end else if (avail[w]) begin
          walk_busy_q[w] <= 1'b1;
          walk_pend_q[w] <= 1'b0;
        end else if (ended[w]) begin
          walk_busy_q[w] <= 1'b0;
          walk_pend_q[w] <= 1'b0;
        end
      end

      for (int l = 0; l < Lanes; l++) begin
        lane_valid_q[l][0] <= issue_valid[l];
        for (int j = 1; j < ReadDelay; j++) lane_valid_q[l][j] <= lane_valid_q[l][j-1];
      end
      if (issued != '0) walk_rr_q <= WalkerW'((32'(walk_rr_q) + 1) % Walkers);
    end
  end

  always_ff @(posedge clk) begin
    if (queue_pop && queue_head.over) over_head_q <= queue_head.flow;
    ip_over_q[0] <= queue_head.over;
    ip_flow_q[0] <= queue_head.flow;
    ip_slot_q[0] <= queue_head.slot;
    ip_stripe_q[0] <= issue_stripe;
    ip_read_q[0] <= !queue_head.over && issue_occ && !issue_fwd;
    ip_fwd_q[0] <= !queue_head.over && issue_fwd;
    ip_link_q[0] <= issue_link;
    for (int j = 1; j < ReadDelay; j++) begin
      ip_over_q[j] <= ip_over_q[j-1];
      ip_flow_q[j] <= ip_flow_q[j-1];
      ip_slot_q[j] <= ip_slot_q[j-1];
      ip_stripe_q[j] <= ip_stripe_q[j-1];
      ip_read_q[j] <= ip_read_q[j-1];
      ip_fwd_q[j] <= ip_fwd_q[j-1];
      ip_link_q[j] <= ip_link_q[j-1];
    end
    for (int w = 0; w < Walkers; w++) begin
      if (avail[w]) walk_cur_q[w] <= avail_flow[w];
    end
    for (int l = 0; l < Lanes; l++) begin
      lane_walker_q[l][0] <= issue_walker[l];
      lane_flow_q[l][0]   <= issue_flow[l];
      lane_bank_q[l][0]   <= issue_bank[l];
      for (int j = 1; j < ReadDelay; j++) begin
        lane_walker_q[l][j] <= lane_walker_q[l][j-1];
        lane_flow_q[l][j]   <= lane_flow_q[l][j-1];
        lane_bank_q[l][j]   <= lane_bank_q[l][j-1];
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (Reach + Lead <= (2 << Shift))
    else $error("rcc_wheel_l1: level-0 reach does not cover two level-1 slots");
    assert (Reach + Lead <= Cfg.l0_slots)
    else $error("rcc_wheel_l1: level-0 reach beyond the level-0 span");
  end

  property insert_room_p;
    @(posedge clk) disable iff (!rst_n)
      (32'(queue_count) + 32'(push_first) + 32'(push_second)) <= QueueDepth + 32'(queue_pop);
  endproperty
  assert property (insert_room_p)
  else $error("rcc_wheel_l1: insert queue overflow");

  // A slot insert never targets a slot whose cascade has started.
  property slot_open_p;
    @(posedge clk) disable iff (!rst_n)
      (queue_pop && !queue_head.over && init_done_i && (slot_rel == SlotW'(2)))
      |-> (queue_head.slot != SlotW'(next_slot_q - 1'b1));
  endproperty
  assert property (slot_open_p)
  else $error("rcc_wheel_l1: insert into a slot already cascaded");

  for (genvar g = 0; g < 2; g++) begin : g_out_checks
    property out_room_p;
      @(posedge clk) disable iff (!rst_n)
        (32'(out_count[g]) + 32'(out_push[g][0]) + 32'(out_push[g][1])) <= OutDepth + 32'(out_pop[g]);
    endproperty
    assert property (out_room_p)
    else $error("rcc_wheel_l1: output queue %0d overflow", g);
  end

  property lanes_distinct_p;
    @(posedge clk) disable iff (!rst_n) (issue_valid == 2'b11) |-> (issue_bank[0] != issue_bank[1]);
  endproperty
  assert property (lanes_distinct_p)
  else $error("rcc_wheel_l1: two walker steps in one bank");
`endif

endmodule
