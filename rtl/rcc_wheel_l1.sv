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
    input logic [StampW-1:0] now_next_i,   // next cycle's time
    input logic              init_done_i,

    // Inserts that level 0 cannot take, time already in the time RAM: a wake
    // insert, and a far store granted this cycle
    input logic [                1:0]             ins_valid_i,
    input logic [                1:0][ FlowW-1:0] ins_flow_i,
    input logic [                1:0][StampW-1:0] ins_stamp_i,
    input logic [Cfg.num_classes-1:0][DelayW-1:0] room_i,

    // Entries of flows: whether a flow has one, and whether it is stale, and
    // the flow of a restart whose live entry goes stale
    input  logic [      1:0][FlowW-1:0] look_flow_i,
    output logic [      1:0]            look_node_o,
    output logic [      1:0]            look_stale_o,
    input  logic                        express_valid_i,
    input  logic [FlowW-1:0]            express_flow_i,

    // A wake that restarts its flow, which stores the time now
    input logic             restart_valid_i,
    input logic [FlowW-1:0] restart_flow_i,

    // Queue room: entries held by time RAM inserts in flight, the entries
    // free for this cycle's grants, and the put-back of a walker head
    input  logic [1:0] reserved_i,
    output logic [1:0] credit_o,
    output logic       reappend_want_o,
    input  logic       reappend_grant_i,

    // Time RAM reads of the walkers, ahead of the pacer's own ops
    output logic [TimeBanks-1:0]               time_req_o,
    output logic [TimeBanks-1:0][TimeRowW-1:0] time_row_o,
    output logic [TimeBanks-1:0]               time_stale_o,    // of a stale entry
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
  // Eight lists per slot give the walkers enough independent chains to find
  // two free time RAM banks in most cycles.
  localparam int unsigned Stripes = 8;
  localparam int unsigned StripeW = $clog2(Stripes);
  localparam int unsigned BankW = $clog2(TimeBanks);
  localparam int unsigned LinkRows = Cfg.num_flows / TimeBanks;
  localparam int unsigned ReadDelay = RamLatency;
  localparam int unsigned WriteStage = ReadDelay - 1;  // insert pipeline stage that writes
  // Queued and reserved entries stay below QueueDepth, so the queue pops in
  // every cycle it is not empty and one entry is free in every cycle.
  localparam int unsigned QueueDepth = 8;
  localparam int unsigned QueueCountW = $clog2(QueueDepth + 1);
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

  // Stripes whose head is being read for a walk, and busy walkers
  logic [ReadDelay-1:0][Stripes-1:0] load_q;
  logic [Stripes:0] walk_busy;

  // Cascade start: inserts queued before the start was due, and heads of
  // the started slot not yet read
  logic fence_q;
  logic [QueueCountW-1:0] fence_left_q;
  logic [QueueCountW-1:0] fence_kept;  // queue count after this cycle's pop
  logic [QueueCountW-1:0] fence_count;  // the same with this cycle's pushes
  logic [Stripes-1:0] start_pend_q;
  logic [SlotW-1:0] start_slot_q;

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
  // behind. From then on, near times go to slot j+1, and every other time is
  // for a later slot already. The start waits only for the inserts queued
  // before, so inserts never stop for it. Its head reads take the head RAM
  // ports that the inserts leave free, over the next few cycles.
  logic [SlotW-1:0] now_slot;
  logic [SlotW-1:0] slot_rel;
  logic stripes_idle;
  logic start_due;
  logic drained;
  logic start;
  logic over_start;
  logic over_walk_q;
  logic [FlowW-1:0] over_walk_head_q;

  // The start time test is formed a cycle ahead, from the next slot to
  // start and the next time.
  logic [SlotW-1:0] next_slot_d;
  logic [SlotW-1:0] ahead_slot;
  logic [Shift-1:0] ahead_offset;
  logic [SlotW-1:0] ahead_rel;
  logic time_ok_q;

  assign now_slot = now_stamp_i[Shift+SlotW-1:Shift];
  assign slot_rel = next_slot_q - now_slot;
  assign ahead_slot = now_next_i[Shift+SlotW-1:Shift];
  assign ahead_offset = now_next_i[Shift-1:0];
  assign ahead_rel = next_slot_d - ahead_slot;

  // A write of the time base shows as a stamp that did not step by one. The
  // cascade then restarts at the current slot, and a sweep starts every slot
  // once more, whatever its time, in cycles in which no slot is due. Each
  // listed flow is so read against the new time base and goes to level 0 or
  // back to the slot of its time. A sweep start needs no fence, because an
  // insert that misses it is cascaded when its slot comes due. It waits only
  // for an insert into its slot issued last cycle, whose occupancy bit is set
  // a cycle before its head write lands.
  logic [StampW-1:0] stamp_next_q;
  logic jump_q;  // the time stepped other than by one last cycle
  logic sweep_q;
  logic [SlotW:0] sweep_left_q;
  logic [SlotW-1:0] sweep_slot_q;
  logic due_start;
  logic sweep_start;
  logic [SlotW-1:0] started_slot;


  always_comb begin
    stripes_idle = (start_pend_q == '0);
    for (int p = 0; p < Stripes; p++) begin
      if (walk_busy[p]) stripes_idle = 1'b0;
      for (int j = 0; j < ReadDelay; j++) begin
        if (load_q[j][p]) stripes_idle = 1'b0;
      end
    end
  end

  logic queue_empty;
  logic [QueueCountW-1:0] queue_count;
  queue_entry_t queue_head;
  logic [SlotW-1:0] near_slot;

  // An insert issued last cycle writes its head a cycle from now.
  logic insert_open;

  assign insert_open = ip_valid_q[0] && !ip_over_q[0];
  assign drained = fence_q && (fence_left_q == '0)
      && !(insert_open && (ip_slot_q[0] == next_slot_q));
  assign start_due = init_done_i && time_ok_q && stripes_idle && !jump_q;
  assign due_start = start_due && drained;
  assign sweep_start = init_done_i && sweep_q && stripes_idle && !jump_q && !start_due
      && !(insert_open && (ip_slot_q[0] == sweep_slot_q));
  assign start = due_start || sweep_start;
  assign started_slot = due_start ? next_slot_q : sweep_slot_q;
  assign over_start = start && (started_slot == '0) && over_valid_q && !walk_busy[Stripes]
      && !over_walk_q;

  // The overflow walker takes its list a cycle after the start, so the start
  // test stays off its step choice. The head is the one of the start cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      over_walk_q <= 1'b0;
    end else begin
      over_walk_q <= over_start;
    end
  end

  always_ff @(posedge clk) begin
    if (over_start) over_walk_head_q <= over_head_q;
  end
  assign near_slot = fence_q ? SlotW'(next_slot_q + 1'b1) : next_slot_q;

  // The engine follows the clock until the RAMs are ready.
  always_comb begin
    next_slot_d = next_slot_q;
    if (!init_done_i) next_slot_d = now_slot + 1'b1;
    else if (jump_q) next_slot_d = now_slot;
    else if (due_start) next_slot_d = next_slot_q + 1'b1;
  end

  // QUEUE ROOM
  // A wake insert, and a far store or a put-back, each wait a cycle in an
  // entry stage, so their kind is formed from registers and the late level
  // choice of a wake insert stops at a register. Each holds its entry
  // meanwhile.
  logic wake_stage_valid_q;
  logic [FlowW-1:0] wake_stage_flow_q;
  logic [StampW-1:0] wake_stage_stamp_q;
  logic stage_valid_q;
  logic [FlowW-1:0] stage_flow_q;
  logic [StampW-1:0] stage_stamp_q;
  logic signed [QueueCountW+2:0] room_left;

  always_comb begin
    room_left = (QueueCountW + 3)'(QueueDepth - 1) - (QueueCountW + 3)'(queue_count)
        - (QueueCountW + 3)'(reserved_i) - (QueueCountW + 3)'(stage_valid_q)
        - (QueueCountW + 3)'(wake_stage_valid_q) + (QueueCountW + 3)'(!queue_empty);
    if (room_left < 0) credit_o = '0;
    else if (room_left > 3) credit_o = 2'd3;
    else credit_o = 2'(room_left);
  end

  // WALKERS
  logic reappend_ok;
  logic next_write_valid;
  logic [BankW-1:0] next_write_bank;
  logic [1:0] issue_valid;
  logic [1:0][FlowW-1:0] issue_flow;
  logic [1:0][BankW-1:0] issue_bank;
  logic [1:0] issue_drop;
  logic reappend_valid;
  logic [FlowW-1:0] reappend_flow;
  logic [StampW-1:0] reappend_stamp;
  logic [1:0][FlowW-1:0] early_flow;
  logic [1:0] early_newer;
  logic [1:0] head_newer;
  logic w_valid;
  logic [FlowW-1:0] w_flow;
  logic [FlowW-1:0] w_link;
  logic [BankW-1:0] w_bank;

  assign reappend_ok = reappend_grant_i;
  assign next_write_valid = ip_valid_q[WriteStage-1];
  assign next_write_bank = bank_of_flow(ip_flow_q[WriteStage-1]);

  rcc_wheel_l1_walk #(
      .Cfg      (Cfg),
      .FlowW    (FlowW),
      .DelayW   (DelayW),
      .TimeBanks(TimeBanks),
      .Stripes  (Stripes),
      .Reach    (Reach)
  ) u_walk (
      .clk               (clk),
      .rst_n             (rst_n),
      .now_next_i        (now_next_i),
      .load_i            (load_q[ReadDelay-1]),
      .head_i            (head_rdata),
      .over_start_i      (over_walk_q),
      .over_head_i       (over_walk_head_q),
      .busy_o            (walk_busy),
      .next_write_valid_i(next_write_valid),
      .next_write_bank_i (next_write_bank),
      .time_crowded_i    (time_crowded_i),
      .issue_valid_o     (issue_valid),
      .issue_flow_o      (issue_flow),
      .issue_bank_o      (issue_bank),
      .issue_drop_i      (issue_drop),
      .link_i            (link_rdata),
      .time_stamp_i      (time_stamp_i),
      .time_cls_i        (time_cls_i),
      .room_i            (room_i),
      .reappend_ok_i     (reappend_ok),
      .reappend_want_o   (reappend_want_o),
      .reappend_valid_o  (reappend_valid),
      .reappend_flow_o   (reappend_flow),
      .reappend_stamp_o  (reappend_stamp),
      .early_flow_o      (early_flow),
      .early_newer_i     (early_newer),
      .head_newer_i      (head_newer),
      .out_valid_o       (out_valid_o),
      .out_ready_i       (out_ready_i),
      .out_flow_o        (out_flow_o),
      .out_cls_o         (out_cls_o),
      .out_delay_o       (out_delay_o)
  );

  // ENTRY STATE
  // One bit per flow marks an entry in a list, or on its way into one from
  // the entry stages, and one more marks it stale. A restart of a listed flow
  // takes the flow to level 0 and leaves its entry here, stale, until a
  // walker step reaches it and drops it. The pacer keeps such a flow in
  // level 0 while its room allows. Otherwise the flow arrives here and takes
  // its old entry back, which a walk then reads at the flow's new time, so
  // a flow never has two entries and its link stays its own.
  localparam int unsigned LowW = FlowW / 2;
  localparam int unsigned HighW = FlowW - LowW;
  localparam int unsigned Lows = 1 << LowW;
  localparam int unsigned Highs = 1 << HighW;

  typedef struct packed {
    logic [Highs-1:0] high;
    logic [Lows-1:0]  low;
  } flow_hot_t;

  function automatic flow_hot_t hot_of(logic valid, logic [FlowW-1:0] flow);
    flow_hot_t hot;
    hot.high = valid ? (Highs'(1) << flow[FlowW-1:LowW]) : '0;
    hot.low  = Lows'(1) << flow[LowW-1:0];
    return hot;
  endfunction

  logic [Cfg.num_flows-1:0] node_q;
  logic [Cfg.num_flows-1:0] stale_q;
  logic [Cfg.num_flows-1:0] newer_q;
  logic express_q;
  logic [FlowW-1:0] express_flow_q;
  logic [1:0] stage_in;
  logic [1:0][FlowW-1:0] stage_in_flow;
  logic [1:0] revive;

  always_comb begin
    stage_in = {stage_valid_q, wake_stage_valid_q};
    stage_in_flow = {stage_flow_q, wake_stage_flow_q};
    for (int i = 0; i < 2; i++) begin
      revive[i] = stage_in[i] && node_q[stage_in_flow[i]]
          && !(issue_valid[0] && (issue_flow[0] == stage_in_flow[i]))
          && !(issue_valid[1] && (issue_flow[1] == stage_in_flow[i]));
    end
    for (int i = 0; i < 2; i++) begin
      look_node_o[i] = node_q[look_flow_i[i]]
          || (stage_in[0] && (stage_in_flow[0] == look_flow_i[i]))
          || (stage_in[1] && (stage_in_flow[1] == look_flow_i[i]));
      look_stale_o[i] = (stale_q[look_flow_i[i]] || (express_q && (express_flow_q == look_flow_i[i])))
          && !(revive[0] && (stage_in_flow[0] == look_flow_i[i]))
          && !(revive[1] && (stage_in_flow[1] == look_flow_i[i]));
    end
    for (int l = 0; l < 2; l++) begin
      issue_drop[l] = stale_q[issue_flow[l]] || (express_q && (express_flow_q == issue_flow[l]));
    end
  end

  // MARK UPDATES
  // Each flow's bits take their writes from one-hot decodes of the two
  // halves of the flow numbers. An arrival clears the stale bit of a flow
  // whose entry bit is set, which is revive without its read of the array,
  // so no path into the marks reads them. A step clears its flow ahead of an
  // entry that arrives in the same cycle.
  flow_hot_t [1:0] arrive_hot;
  flow_hot_t [1:0] step_hot;
  flow_hot_t express_hot;
  flow_hot_t restart_hot;
  logic [Cfg.num_flows-1:0] arrive;
  logic [Cfg.num_flows-1:0] step;
  logic [Cfg.num_flows-1:0] mark;
  logic [Cfg.num_flows-1:0] restarted;

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      arrive_hot[i] = hot_of(stage_in[i], stage_in_flow[i]);
      step_hot[i]   = hot_of(issue_valid[i], issue_flow[i]);
    end
    express_hot = hot_of(express_q, express_flow_q);
    restart_hot = hot_of(restart_valid_i, restart_flow_i);
    for (int h = 0; h < Highs; h++) begin
      for (int l = 0; l < Lows; l++) begin
        arrive[h*Lows+l] = (arrive_hot[0].high[h] && arrive_hot[0].low[l])
            || (arrive_hot[1].high[h] && arrive_hot[1].low[l]);
        step[h*Lows+l] = (step_hot[0].high[h] && step_hot[0].low[l])
            || (step_hot[1].high[h] && step_hot[1].low[l]);
        mark[h*Lows+l] = express_hot.high[h] && express_hot.low[l];
        restarted[h*Lows+l] = restart_hot.high[h] && restart_hot.low[l];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int f = 0; f < Cfg.num_flows; f++) begin
        node_q[f]  <= 1'b0;
        stale_q[f] <= 1'b0;
        newer_q[f] <= 1'b0;
      end
      express_q <= 1'b0;
    end else begin
      express_q <= express_valid_i;
      for (int f = 0; f < Cfg.num_flows; f++) begin
        node_q[f]  <= arrive[f] || (node_q[f] && !step[f]);
        stale_q[f] <= !step[f] && !(arrive[f] && node_q[f]) && (mark[f] || stale_q[f]);
        newer_q[f] <= restarted[f] || (newer_q[f] && !step[f]);
      end
    end
  end

  // RESTARTS IN TRANSIT
  // A walker step takes the flow out of level 1 with the time it read, and
  // the flow then waits in the output stages until level 0 takes it. A
  // restart in between finds neither a live entry nor a level-0 place. Each
  // flow therefore keeps a bit set by its restarts and cleared by its steps,
  // the set first because a step in the restart's own cycle read the old
  // time. A later step reads the restart's time, from the op or the RAM. The
  // offer stage looks the bit up as it loads a flow and matches each later
  // restart while it holds one, and a marked flow goes to level 0 due now.
  always_comb begin
    for (int g = 0; g < 2; g++) begin
      early_newer[g] = newer_q[early_flow[g]]
          || (restart_valid_i && (restart_flow_i == early_flow[g]));
      head_newer[g] = restart_valid_i && (restart_flow_i == out_flow_o[g]);
    end
  end

  always_ff @(posedge clk) begin
    express_flow_q <= express_flow_i;
  end

  // INSERT QUEUE
  // A wake insert and the staged entry enter per cycle.
  queue_entry_t [1:0] source;
  logic [1:0] source_valid;
  queue_entry_t queue_first;
  queue_entry_t queue_second;
  logic push_first;
  logic push_second;
  logic queue_pop;
  kind_e wake_kind;
  kind_e stage_kind;

  always_comb begin
    wake_kind = kind_of(wake_stage_stamp_q, now_stamp_i);
    stage_kind = kind_of(stage_stamp_q, now_stamp_i);
    source[0].flow = wake_stage_flow_q;
    source[0].over = (wake_kind == KindOver);
    source[0].slot = (wake_kind == KindNear) ? near_slot : slot_of(wake_stage_stamp_q);
    source[1].flow = stage_flow_q;
    source[1].over = (stage_kind == KindOver);
    source[1].slot = (stage_kind == KindNear) ? near_slot : slot_of(stage_stamp_q);
    source_valid = stage_in & ~revive;
    push_first = (source_valid != '0);
    push_second = (source_valid == 2'b11);
    queue_first = source_valid[0] ? source[0] : source[1];
    queue_second = source[1];

    // The pushes pick the fence count from sums formed on registers, because
    // a revive reads the entry marks late in the cycle.
    fence_kept = queue_count - QueueCountW'(queue_pop);
    fence_count = fence_kept;
    if (push_second) fence_count = fence_kept + QueueCountW'(2);
    else if (push_first) fence_count = fence_kept + QueueCountW'(1);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= 1'b0;
      wake_stage_valid_q <= 1'b0;
    end else begin
      stage_valid_q <= ins_valid_i[1] || reappend_valid;
      wake_stage_valid_q <= ins_valid_i[0];
    end
  end

  always_ff @(posedge clk) begin
    wake_stage_flow_q <= ins_flow_i[0];
    wake_stage_stamp_q <= ins_stamp_i[0];
    stage_flow_q <= ins_valid_i[1] ? ins_flow_i[1] : reappend_flow;
    stage_stamp_q <= ins_valid_i[1] ? ins_stamp_i[1] : reappend_stamp;
  end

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
  //
  // An insert for the next turn of a slot that is starting begins a new
  // list, and it avoids the stripes whose old head is still to be read, so
  // its write never lands first. At most one write and two such reads are
  // open, so a stripe is always left.
  logic [StripeW-1:0] issue_stripe;
  logic issue_occ;
  logic issue_fwd;
  logic [FlowW-1:0] issue_link;
  logic [Stripes-1:0] stripe_blocked;
  logic [Stripes-1:0] issue_row;
  logic issue_clash;
  logic [Stripes-1:0] issue_fwd_row;
  logic [Stripes-1:0] issue_read_row;
  logic [Stripes-1:0] issue_pick;  // one-hot issue_stripe

  assign queue_pop = !queue_empty;

  always_comb begin
    for (int p = 0; p < Stripes; p++) begin
      stripe_blocked[p] = (ip_valid_q[WriteStage] && !ip_over_q[WriteStage]
                           && (ip_stripe_q[WriteStage] == StripeW'(p)))
          || (start_pend_q[p] && (queue_head.slot == start_slot_q));
    end
    issue_stripe = stripe_rr_q;
    for (int k = Stripes - 1; k >= 0; k--) begin
      if (!stripe_blocked[StripeW'(stripe_rr_q+StripeW'(k))]) begin
        issue_stripe = StripeW'(stripe_rr_q + StripeW'(k));
      end
    end
    // The tests of every stripe are formed from the slot alone and the
    // chosen stripe only picks among them, so the rotation does not run
    // through the lookup over every slot.
    issue_row = occ_q[queue_head.slot];
    issue_clash = start && (queue_head.slot == started_slot);
    issue_fwd_row = '0;
    for (int j = ReadDelay - 2; j >= 0; j--) begin
      if (ip_valid_q[j] && !ip_over_q[j] && (ip_slot_q[j] == queue_head.slot)) begin
        issue_fwd_row[ip_stripe_q[j]] = 1'b1;
      end
    end
    issue_read_row = issue_row & ~issue_fwd_row & {Stripes{!issue_clash}};
    issue_pick = '0;
    issue_pick[issue_stripe] = 1'b1;
    issue_occ = ((issue_row & issue_pick) != '0) && !issue_clash;
    issue_fwd = ((issue_fwd_row & issue_pick) != '0);
    // The overflow walk takes the list as it stands, so an insert in its
    // first cycle begins a new list.
    if (queue_head.over) issue_link = (over_valid_q && !over_start) ? over_head_q : queue_head.flow;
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
  assign w_valid = ip_valid_q[WriteStage];
  assign w_flow = ip_flow_q[WriteStage];
  assign w_bank = bank_of_flow(w_flow);
  assign w_link = (ip_read_q[WriteStage] && !ip_fwd_q[WriteStage])
      ? head_rdata[ip_stripe_q[WriteStage]] : ip_link_q[WriteStage];

  // RAM PORTS
  // Head RAM ports go to the insert write, then the insert read, then the
  // head reads of a started slot.
  logic [Stripes-1:0] start_want;
  logic [Stripes-1:0] start_read;
  logic [  SlotW-1:0] start_slot;

  assign start_want = start ? occ_q[started_slot] : start_pend_q;
  assign start_slot = start ? started_slot : start_slot_q;

  always_comb begin
    for (int p = 0; p < Stripes; p++) begin
      head_req[p] = 1'b0;
      head_we[p] = 1'b0;
      head_addr[p] = queue_head.slot;
      head_wdata[p] = w_flow;
      start_read[p] = 1'b0;
      if (w_valid && !ip_over_q[WriteStage] && (ip_stripe_q[WriteStage] == StripeW'(p))) begin
        head_req[p]  = 1'b1;
        head_we[p]   = 1'b1;
        head_addr[p] = ip_slot_q[WriteStage];
      end else if (queue_pop && !queue_head.over && issue_pick[p] && issue_read_row[p]) begin
        head_req[p] = 1'b1;
      end else if (start_want[p]) begin
        head_req[p]   = 1'b1;
        head_addr[p]  = start_slot;
        start_read[p] = 1'b1;
      end
    end
    for (int b = 0; b < TimeBanks; b++) begin
      link_req[b] = 1'b0;
      link_we[b] = 1'b0;
      link_addr[b] = w_flow[FlowW-1:BankW];
      link_wdata[b] = w_link;
      time_req_o[b] = 1'b0;
      time_row_o[b] = '0;
      time_stale_o[b] = 1'b0;
      if (w_valid && (w_bank == BankW'(b))) begin
        link_req[b] = 1'b1;
        link_we[b]  = 1'b1;
      end
      for (int l = 0; l < 2; l++) begin
        if (issue_valid[l] && (issue_bank[l] == BankW'(b))) begin
          link_req[b] = 1'b1;
          link_addr[b] = issue_flow[l][FlowW-1:BankW];
          time_req_o[b] = 1'b1;
          time_row_o[b] = issue_flow[l][FlowW-1:BankW];
          time_stale_o[b] = issue_drop[l];
        end
      end
    end
  end

  // SEQUENTIAL STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < Slots; k++) occ_q[k] <= '0;
      next_slot_q <= '0;
      time_ok_q <= 1'b0;
      stripe_rr_q <= '0;
      over_valid_q <= 1'b0;
      ip_valid_q <= '0;
      load_q <= '0;
      fence_q <= 1'b0;
      fence_left_q <= '0;
      start_pend_q <= '0;
      start_slot_q <= '0;
      stamp_next_q <= '0;
      jump_q <= 1'b0;
      sweep_q <= 1'b0;
      sweep_left_q <= '0;
      sweep_slot_q <= '0;
    end else begin
      // Registered, so the compare stays off the start path
      stamp_next_q <= now_next_i;
      jump_q <= init_done_i && (now_stamp_i != stamp_next_q);
      if (!init_done_i) begin
        sweep_q <= 1'b0;
      end else if (jump_q) begin
        sweep_q <= 1'b1;
        sweep_left_q <= (SlotW + 1)'(Slots);
        sweep_slot_q <= now_slot + 1'b1;
      end else if (sweep_start) begin
        sweep_slot_q <= sweep_slot_q + 1'b1;
        sweep_left_q <= sweep_left_q - 1'b1;
        if (sweep_left_q == (SlotW + 1)'(1)) sweep_q <= 1'b0;
      end

      next_slot_q <= next_slot_d;
      time_ok_q <= (ahead_rel == '0) || ahead_rel[SlotW-1]
          || ((ahead_rel == SlotW'(1)) && (ahead_offset >= Shift'(Lead)));

      if (start) occ_q[started_slot] <= '0;
      if (queue_pop && !queue_head.over) begin
        occ_q[queue_head.slot][issue_stripe] <= 1'b1;
      end
      if (queue_pop) stripe_rr_q <= stripe_rr_q + 1'b1;

      if (queue_pop && queue_head.over) over_valid_q <= 1'b1;
      else if (over_start) over_valid_q <= 1'b0;

      ip_valid_q[0] <= queue_pop;
      for (int j = 1; j < ReadDelay; j++) ip_valid_q[j] <= ip_valid_q[j-1];

      // Inserts queued before the fence, this cycle's pushes included
      if (!init_done_i || jump_q || due_start) begin
        fence_q <= 1'b0;
      end else if (start_due && !fence_q) begin
        fence_q <= 1'b1;
        fence_left_q <= fence_count;
      end else if (fence_q && queue_pop && (fence_left_q != '0)) begin
        fence_left_q <= fence_left_q - 1'b1;
      end

      start_pend_q <= start_want & ~start_read;
      if (start) start_slot_q <= started_slot;

      load_q[0] <= start_read;
      for (int j = 1; j < ReadDelay; j++) load_q[j] <= load_q[j-1];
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

  property queue_reserve_p;
    @(posedge clk) disable iff (!rst_n)
      (32'(queue_count) + 32'(reserved_i) + 32'(stage_valid_q) + 32'(wake_stage_valid_q))
      <= QueueDepth - 1;
  endproperty
  assert property (queue_reserve_p)
  else $error("rcc_wheel_l1: insert queue and reserved entries beyond its room");

  // The far store and the put-back share the entry stage.
  property stage_single_p;
    @(posedge clk) disable iff (!rst_n) !(ins_valid_i[1] && reappend_valid);
  endproperty
  assert property (stage_single_p)
  else $error("rcc_wheel_l1: far store and put-back in one cycle");

  property put_back_granted_p;
    @(posedge clk) disable iff (!rst_n) reappend_grant_i |-> reappend_valid;
  endproperty
  assert property (put_back_granted_p)
  else $error("rcc_wheel_l1: put-back granted and not taken");

  // An insert never writes a head that a start has still to read.
  property start_read_first_p;
    @(posedge clk) disable iff (!rst_n)
      (queue_pop && !queue_head.over && (queue_head.slot == start_slot_q))
      |-> !start_pend_q[issue_stripe];
  endproperty
  assert property (start_read_first_p)
  else $error("rcc_wheel_l1: insert into a stripe whose old head is not read yet");

  // The start reads every old head at once, bar the one being written.
  property start_cycle_read_p;
    @(posedge clk) disable iff (!rst_n)
      (queue_pop && !queue_head.over && start && (queue_head.slot == started_slot))
      |-> !start_want[issue_stripe] || start_read[issue_stripe];
  endproperty
  assert property (start_cycle_read_p)
  else $error("rcc_wheel_l1: insert into a started stripe before its old head is read");

  // One entry per flow: a step finds the entry of its flow, a flow arrives
  // with no entry or a stale one, and only a live entry goes stale.
  for (genvar l = 0; l < 2; l++) begin : g_step_checks
    property step_entry_p;
      @(posedge clk) disable iff (!rst_n) issue_valid[l] |-> node_q[issue_flow[l]];
    endproperty
    assert property (step_entry_p)
    else $error("rcc_wheel_l1: walker step on flow %0d, which has no entry", issue_flow[l]);
  end

  for (genvar i = 0; i < 2; i++) begin : g_arrival_checks
    property arrival_alone_p;
      @(posedge clk) disable iff (!rst_n)
        revive[i] |-> stale_q[stage_in_flow[i]] && !(express_q && (express_flow_q == stage_in_flow[i]));
    endproperty
    assert property (arrival_alone_p)
    else $error("rcc_wheel_l1: flow %0d arrived while its entry is live", stage_in_flow[i]);
  end

  property express_live_p;
    @(posedge clk) disable iff (!rst_n)
      express_q |-> node_q[express_flow_q] && !stale_q[express_flow_q]
          && !(issue_valid[0] && (issue_flow[0] == express_flow_q))
          && !(issue_valid[1] && (issue_flow[1] == express_flow_q));
  endproperty
  assert property (express_live_p)
  else
    $error("rcc_wheel_l1: flow %0d restarted with no live entry or under a step", express_flow_q);

  // A flow offered to level 0 after a restart since its step goes due now.
  for (genvar g = 0; g < 2; g++) begin : g_newer_checks
    property newer_due_p;
      @(posedge clk) disable iff (!rst_n)
        (out_valid_o[g] && newer_q[out_flow_o[g]]) |-> (out_delay_o[g] == DelayW'(1));
    endproperty
    assert property (newer_due_p)
    else $error("rcc_wheel_l1: flow %0d offered at its old time after a restart", out_flow_o[g]);
  end

  // A walker step never reads a link bank that an insert writes.
  property link_port_p;
    @(posedge clk) disable iff (!rst_n)
      w_valid |-> !((issue_valid[0] && (issue_bank[0] == w_bank))
                    || (issue_valid[1] && (issue_bank[1] == w_bank)));
  endproperty
  assert property (link_port_p)
  else $error("rcc_wheel_l1: walker step and insert write in one link bank");

  // Head RAM shadow: entries written since the start that last read them,
  // and per entry the insert writes still to land
  logic [Slots-1:0][Stripes-1:0] head_written_q;
  logic [Slots-1:0][Stripes-1:0][1:0] head_pending_q;
  logic [Stripes-1:0] head_writing;
  logic [Stripes-1:0] insert_issuing;
  logic start_pending;

  always_comb begin
    start_pending = 1'b0;
    for (int p = 0; p < Stripes; p++) begin
      head_writing[p]   = head_req[p] && head_we[p];
      insert_issuing[p] = queue_pop && !queue_head.over && (issue_stripe == StripeW'(p));
      if (head_pending_q[started_slot][p]
          > 2'(head_writing[p] && (head_addr[p] == started_slot))) begin
        start_pending = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < Slots; k++) begin
        head_written_q[k] <= '0;
        head_pending_q[k] <= '0;
      end
    end else begin
      for (int p = 0; p < Stripes; p++) begin
        if (start_read[p]) head_written_q[start_slot][p] <= 1'b0;
        if (head_writing[p]) begin
          head_written_q[head_addr[p]][p] <= 1'b1;
          head_pending_q[head_addr[p]][p] <= head_pending_q[head_addr[p]][p] - 1'b1;
        end
        if (insert_issuing[p]) begin
          head_pending_q[queue_head.slot][p] <= head_pending_q[queue_head.slot][p] + 1'b1;
        end
      end
    end
  end

  // Every head read is of an occupied stripe, so it must find a head
  // written since that entry was last started.
  for (genvar p = 0; p < Stripes; p++) begin : g_head_checks
    property head_read_written_p;
      @(posedge clk) disable iff (!rst_n)
        (head_req[p] && !head_we[p]) |-> head_written_q[head_addr[p]][p];
    endproperty
    assert property (head_read_written_p)
    else $error("rcc_wheel_l1: stripe %0d head read before its write", p);

    // Each head write lands for an insert, and at most three are open on
    // one entry, so the shadow count holds them.
    property head_write_counted_p;
      @(posedge clk) disable iff (!rst_n)
        (head_writing[p] |-> (head_pending_q[head_addr[p]][p] != '0))
        and (insert_issuing[p] |-> (head_pending_q[queue_head.slot][p] != 2'b11));
    endproperty
    assert property (head_write_counted_p)
    else $error("rcc_wheel_l1: stripe %0d head write without its insert", p);

    // The issue never picks the stripe written this cycle.
    property issue_write_apart_p;
      @(posedge clk) disable iff (!rst_n) !(insert_issuing[p] && head_writing[p]);
    endproperty
    assert property (issue_write_apart_p)
    else $error("rcc_wheel_l1: insert issue on stripe %0d beside its head write", p);
  end

  // A start never clears the occupancy of an insert whose head write lands
  // after this cycle, or the start would read an older head and leave the
  // new flow out of every list.
  property start_after_writes_p;
    @(posedge clk) disable iff (!rst_n) start |-> !start_pending;
  endproperty
  assert property (start_after_writes_p)
  else $error("rcc_wheel_l1: slot started before an insert into it writes its head");

  // Outside a sweep, a slot insert never targets a slot whose cascade has
  // started.
  property slot_open_p;
    @(posedge clk) disable iff (!rst_n)
      (queue_pop && !queue_head.over && init_done_i && !sweep_q && (slot_rel == SlotW'(2)))
      |-> (queue_head.slot != SlotW'(next_slot_q - 1'b1));
  endproperty
  assert property (slot_open_p)
  else $error("rcc_wheel_l1: insert into a slot already cascaded");

`endif

endmodule
