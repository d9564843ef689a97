// Stored next times of the transmit pacer: banked time RAM and its op queues.
module rcc_tx_pacer_time
  import rcc_pkg::*;
#(
    parameter rcc_cfg_t Cfg = RccCfgFull,
    parameter int unsigned FlowW = $clog2(Cfg.num_flows),
    parameter int unsigned DelayW = $clog2(Cfg.l0_slots) + 1,
    parameter int unsigned TimeBanks = 4,
    parameter int unsigned TimeRowW = FlowW - $clog2(TimeBanks),
    parameter int unsigned Reach = 960,  // longest delay sent to level 0
    parameter int unsigned PipeFlows = 20  // flows between pop and done
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic [StampW-1:0] now_stamp_i,
    output logic              init_done_o,
    output logic              hold_o,

    // Ops of the done and the wake side, in that order within a cycle
    input logic [1:0]             op_valid_i,
    input logic [1:0]             op_read_i,    // read the stored time, then insert
    input logic [1:0]             op_far_i,     // write the stored time, then insert far
    input logic [1:0]             op_insert_i,  // write the stored time, then insert at it
    input logic [1:0][ FlowW-1:0] op_flow_i,
    input logic [1:0][StampW-1:0] op_stamp_i,
    input logic [1:0][ClassW-1:0] op_cls_i,
    input logic                   op_listed_i,  // the wake's op restarts a listed flow
    input logic                   op_park_i,    // the done's flow keeps a stale level-1 entry

    input logic [Cfg.num_classes-1:0][DelayW-1:0] room_i,

    // Level-1 insert queue room: entries it can take this cycle, and whether
    // its walkers wait to put a head back
    input  logic [1:0] l1_credit_i,
    input  logic       l1_reappend_want_i,
    output logic       l1_reappend_grant_o,
    output logic [1:0] l1_reserved_o,

    // Reads of the level-1 walkers, ahead of the ops
    input  logic [TimeBanks-1:0]               walk_req_i,
    input  logic [TimeBanks-1:0][TimeRowW-1:0] walk_row_i,
    input  logic [TimeBanks-1:0]               walk_stale_i,  // of a stale entry, for the checks
    output logic [TimeBanks-1:0]               crowded_o,
    output logic [TimeBanks-1:0][  StampW-1:0] rd_stamp_o,
    output logic [TimeBanks-1:0][  ClassW-1:0] rd_cls_o,

    // Far stores for level 1, in the cycle their time is written
    output logic              far_valid_o,
    output logic [ FlowW-1:0] far_flow_o,
    output logic [StampW-1:0] far_stamp_o,

    // Insert-making ops, RamLatency cycles after they issue
    output logic              ins_valid_o,
    output logic              ins_listed_o,  // the restart of a listed flow
    output logic [ FlowW-1:0] ins_flow_o,
    output logic [StampW-1:0] ins_stamp_o,
    output logic [ClassW-1:0] ins_cls_o
);

  // PARAMETERS
  localparam int unsigned TimeBankW = $clog2(TimeBanks);
  localparam int unsigned TimeRows = Cfg.num_flows / TimeBanks;
  localparam int unsigned TimeDataW = 1 + StampW + ClassW;
  localparam int unsigned L0Slots = Cfg.l0_slots;
  // A RAM request made in a cycle has its data RamLatency cycles later.
  localparam int unsigned ReadDelay = RamLatency;
  // Walkers skip a bank from CrowdedLevel queued ops. A bank reads for a
  // walker a cycle after that choice and takes at most two ops per cycle, so
  // a bank at PriorityLevel is never read by a walker.
  localparam int unsigned CrowdedLevel = 4;
  localparam int unsigned PriorityLevel = CrowdedLevel + 2;
  // Pops stop while all queues together hold TotalHold ops or more. At that
  // total some queue is at PriorityLevel, so an op issues in every such
  // cycle, and only the dones of flows already in the pipeline can add to
  // the total.
  localparam int unsigned TotalHold = TimeBanks * (PriorityLevel - 1) + 1;
  localparam int unsigned TotalBound = TotalHold + 1 + PipeFlows;
  localparam int unsigned TimeQueueDepth = TotalBound + 2;
  localparam int unsigned TimeCountW = $clog2(TimeQueueDepth + 1);
  localparam int unsigned TotalW = $clog2(TimeBanks * TimeQueueDepth + 1);
  localparam logic [StampW-1:0] StampMask =
      (Cfg.stamp_w >= StampW) ? '1 : StampW'((64'd1 << Cfg.stamp_w) - 64'd1);
  // Spacings are clamped to a quarter of the stamp range, so a time further
  // ahead is a past time read across the wrap and is due now.
  localparam logic [StampW-1:0] FutureLimit = StampW'((64'd1 << (Cfg.stamp_w - 2)) + 64'd1);

  typedef enum logic [1:0] {
    OpStore       = 2'd0,  // write the stored time
    OpRead        = 2'd1,  // read the stored time, then insert
    OpStoreInsert = 2'd2,  // write the stored time, then insert at it
    OpStoreFar    = 2'd3   // write the stored time, then insert into level 1
  } time_op_e;

  typedef struct packed {
    time_op_e               op;
    logic                   listed;
    logic                   park;    // a far store that issues as an insert
    logic [FlowW-1:0] flow;
    logic [StampW-1:0]      stamp;
    logic [ClassW-1:0]      cls;
  } time_op_t;

  // A stored time that was not ahead of now when written is marked due, and a
  // wake that reads it lists the flow at once. Its stamp would otherwise read
  // as ahead again once the flow has slept for three quarters of the range.
  typedef struct packed {
    logic              due;
    logic [StampW-1:0] stamp;
    logic [ClassW-1:0] cls;
  } time_word_t;

  function automatic logic [TimeBankW-1:0] time_bank(logic [FlowW-1:0] flow);
    logic [TimeBankW-1:0] fold;
    fold = '0;
    for (int i = 0; i < FlowW; i += TimeBankW) fold = fold ^ TimeBankW'(flow >> i);
    return fold;
  endfunction

  // Delay from now to a stored time, at least one cycle
  function automatic logic [DelayW-1:0] delay_to(logic [StampW-1:0] stamp,
                                                 logic [StampW-1:0] now_stamp);
    logic [StampW-1:0] diff;
    diff = (stamp - now_stamp) & StampMask;
    if ((diff == '0) || (diff > FutureLimit)) return DelayW'(1);
    if (diff >= StampW'(L0Slots)) return DelayW'(L0Slots);
    return DelayW'(diff);
  endfunction

  function automatic logic is_ahead(logic [StampW-1:0] stamp, logic [StampW-1:0] now_stamp);
    logic [StampW-1:0] diff;
    diff = (stamp - now_stamp) & StampMask;
    return (diff != '0) && (diff <= FutureLimit);
  endfunction

  function automatic logic is_near(logic [StampW-1:0] stamp, logic [StampW-1:0] now_stamp);
    logic [StampW-1:0] diff;
    diff = (stamp - now_stamp) & StampMask;
    return (diff == '0) || (diff > FutureLimit) || (diff <= StampW'(Reach));
  endfunction

  // OP QUEUES
  // Stores and reads of one bank stay in order in its queue, so a wake reads
  // the time stored by the sleep before it. Each queue keeps its oldest op in
  // a register in front of the rest, so the issue starts from flops. An op
  // pushed into an empty queue goes straight to that register. One pushed in
  // the cycle in which the only op issues waits a cycle behind it, which keeps
  // the issue off the push path.
  time_op_t [1:0] op_in;
  logic [TimeBanks-1:0] tq_push_first;
  logic [TimeBanks-1:0] tq_push_second;
  logic [TimeBanks-1:0] tq_pop;
  logic [TimeBanks-1:0] tq_empty;
  time_op_t [TimeBanks-1:0] tq_head;
  logic [TimeBanks-1:0][TimeCountW-1:0] tq_count;
  logic [TimeBanks-1:0] time_req;
  logic [TimeBanks-1:0] time_we;
  logic [TimeBanks-1:0][TimeRowW-1:0] time_addr;
  time_word_t [TimeBanks-1:0] time_wdata;
  time_word_t [TimeBanks-1:0] time_rdata;
  logic [TimeBankW-1:0] insert_priority_q;
  logic [TimeBanks-1:0] want_insert;
  logic [TimeBanks-1:0] grant_insert;
  logic [TimeBanks-1:0] want_far;
  logic [TimeBanks-1:0] head_near;
  logic [TimeBanks-1:0] grant_far;
  logic [TimeBankW-1:0] far_priority_q;
  logic init_done_q;
  logic [TimeRowW-1:0] init_row_q;

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      op_in[i].op = op_far_i[i] ? OpStoreFar : op_read_i[i] ? OpRead
                  : op_insert_i[i] ? OpStoreInsert : OpStore;
      op_in[i].listed = (i == 1) && op_listed_i;
      op_in[i].park = (i == 0) && op_park_i;
      op_in[i].flow = op_flow_i[i];
      op_in[i].stamp = op_stamp_i[i];
      op_in[i].cls = op_cls_i[i];
    end
    for (int j = 0; j < TimeBanks; j++) begin
      tq_push_first[j]  = op_valid_i[0] && (time_bank(op_flow_i[0]) == TimeBankW'(j));
      tq_push_second[j] = op_valid_i[1] && (time_bank(op_flow_i[1]) == TimeBankW'(j));
    end
  end

  logic [TimeBanks-1:0] head_valid_q;
  time_op_t [TimeBanks-1:0] head_op_q;
  logic [TimeBanks-1:0] head_from_push;
  logic [TimeBanks-1:0] body_push_first;
  logic [TimeBanks-1:0] body_push_second;
  time_op_t [TimeBanks-1:0] body_first_data;
  logic [TimeBanks-1:0] body_pop;
  logic [TimeBanks-1:0] body_empty;
  time_op_t [TimeBanks-1:0] body_head;
  logic [TimeBanks-1:0][TimeCountW-1:0] body_count;

  always_comb begin
    for (int j = 0; j < TimeBanks; j++) begin
      head_from_push[j] = !head_valid_q[j] && body_empty[j];
      if (head_from_push[j]) begin
        body_push_first[j]  = tq_push_first[j] && tq_push_second[j];
        body_first_data[j]  = op_in[1];
        body_push_second[j] = 1'b0;
      end else begin
        body_push_first[j]  = tq_push_first[j];
        body_first_data[j]  = op_in[0];
        body_push_second[j] = tq_push_second[j];
      end
      body_pop[j] = !body_empty[j] && (!head_valid_q[j] || tq_pop[j]);
      tq_head[j]  = head_op_q[j];
      tq_empty[j] = !head_valid_q[j];
      tq_count[j] = body_count[j] + TimeCountW'(head_valid_q[j]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= '0;
    end else begin
      for (int j = 0; j < TimeBanks; j++) begin
        if (body_pop[j]) begin
          head_valid_q[j] <= 1'b1;
        end else if (head_from_push[j] && (tq_push_first[j] || tq_push_second[j])) begin
          head_valid_q[j] <= 1'b1;
        end else if (tq_pop[j]) begin
          head_valid_q[j] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int j = 0; j < TimeBanks; j++) begin
      if (body_pop[j]) head_op_q[j] <= body_head[j];
      else if (head_from_push[j]) head_op_q[j] <= tq_push_first[j] ? op_in[0] : op_in[1];
    end
  end

  for (genvar j = 0; j < TimeBanks; j++) begin : g_time_bank
    rcc_fifo_dual_push #(
        .T    (time_op_t),
        .Depth(TimeQueueDepth - 1)
    ) u_time_queue (
        .clk          (clk),
        .rst_n        (rst_n),
        .push_first_i (body_push_first[j]),
        .data_first_i (body_first_data[j]),
        .push_second_i(body_push_second[j]),
        .data_second_i(op_in[1]),
        .pop_i        (body_pop[j]),
        .data_o       (body_head[j]),
        .empty_o      (body_empty[j]),
        .count_o      (body_count[j])
    );

    rcc_ram_sp #(
        .Depth(TimeRows),
        .Width(TimeDataW)
    ) u_time_ram (
        .clk    (clk),
        .req_i  (time_req[j]),
        .we_i   (time_we[j]),
        .addr_i (time_addr[j]),
        .wdata_i(time_wdata[j]),
        .rdata_o(time_rdata[j])
    );
  end

  // ISSUE
  // Plain stores issue in every bank at once. One insert-making op issues
  // per cycle over all banks, so wake inserts reach the wheel one at a time,
  // and beside it either a far store or a head that the walkers put back.
  // Every insert-making op holds a level-1 entry from its grant until it
  // leaves, because room in level 0 may shrink meanwhile. Inserts come first.
  // A head that the walkers must put back goes ahead of far stores while no
  // queue is at PriorityLevel, so neither starves.
  logic any_insert;
  logic any_priority;
  logic reappend_first;
  logic any_far;
  logic second_room;
  logic reappend_grant;

  always_comb begin
    any_priority = 1'b0;
    for (int j = 0; j < TimeBanks; j++) begin
      if (tq_count[j] >= TimeCountW'(PriorityLevel)) any_priority = 1'b1;
    end
  end

  always_comb begin
    for (int j = 0; j < TimeBanks; j++) begin
      // A far store that waited until its time came near goes to level 0
      // when that has room for it. The far store of a flow that keeps a
      // stale level-1 entry goes to the pacer's wake inserts, which list it
      // in level 0.
      head_near[j] = is_near(tq_head[j].stamp, now_stamp_i) &&
          (delay_to(tq_head[j].stamp, now_stamp_i) < room_i[tq_head[j].cls]);
      want_insert[j] = init_done_q && !tq_empty[j] && !walk_req_i[j] && (l1_credit_i != '0)
          && ((tq_head[j].op == OpRead) || (tq_head[j].op == OpStoreInsert)
              || ((tq_head[j].op == OpStoreFar) && (head_near[j] || tq_head[j].park)));
    end
    any_insert = (want_insert != '0);
    for (int j = 0; j < TimeBanks; j++) begin
      want_far[j] = init_done_q && !tq_empty[j] && !walk_req_i[j]
          && (tq_head[j].op == OpStoreFar) && !head_near[j] && !tq_head[j].park;
    end
    any_far = (want_far != '0);
    second_room = (3'(l1_credit_i) >= (3'd1 + 3'(any_insert)));
    reappend_first = l1_reappend_want_i && !any_priority;
    reappend_grant = second_room && l1_reappend_want_i && (reappend_first || !any_far);
    grant_insert = '0;
    for (int k = TimeBanks - 1; k >= 0; k--) begin
      if (want_insert[TimeBankW'(insert_priority_q+TimeBankW'(k))]) begin
        grant_insert = '0;
        grant_insert[TimeBankW'(insert_priority_q+TimeBankW'(k))] = 1'b1;
      end
    end
    grant_far = '0;
    for (int k = TimeBanks - 1; k >= 0; k--) begin
      if (want_far[TimeBankW'(far_priority_q+TimeBankW'(k))]) begin
        grant_far = '0;
        grant_far[TimeBankW'(far_priority_q+TimeBankW'(k))] = 1'b1;
      end
    end
    if (!second_room || reappend_grant) grant_far = '0;
    for (int j = 0; j < TimeBanks; j++) begin
      tq_pop[j] = init_done_q && !tq_empty[j] && !walk_req_i[j]
          && ((tq_head[j].op == OpStore) || grant_insert[j] || grant_far[j]);
      time_req[j] = tq_pop[j] || walk_req_i[j] || !init_done_q;
      time_we[j] = !init_done_q || (!walk_req_i[j] && (tq_head[j].op != OpRead));
      time_addr[j] = !init_done_q ? init_row_q
                   : walk_req_i[j] ? walk_row_i[j] : tq_head[j].flow[FlowW-1:TimeBankW];
      time_wdata[j].due = !init_done_q || !is_ahead(tq_head[j].stamp, now_stamp_i);
      time_wdata[j].stamp = init_done_q ? tq_head[j].stamp : '0;
      time_wdata[j].cls = init_done_q ? tq_head[j].cls : '0;
    end
  end

  assign l1_reappend_grant_o = reappend_grant;

  // POP HOLD
  // The total with this cycle's pushes bounds the next total, so pops are
  // held in every cycle whose total may be at TotalHold. A compare two below
  // TotalHold on the total alone held them in too many cycles at full load.
  logic [TotalW-1:0] total;
  logic hold_q;

  always_comb begin
    total = '0;
    for (int j = 0; j < TimeBanks; j++) total = total + TotalW'(tq_count[j]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= 1'b1;
    end else begin
      hold_q <= ((total + TotalW'(op_valid_i[0]) + TotalW'(op_valid_i[1])) >= TotalW'(TotalHold));
    end
  end

  assign hold_o = hold_q;

  // RESTARTS OF LISTED FLOWS
  // The op of a restart on a listed flow keeps the walkers off its bank until
  // it leaves the insert pipeline, where the pacer decides whether the flow's
  // level-1 entry goes stale. The mark is taken from a register, so the bank
  // counts as crowded from the second cycle after the push, and the walkers
  // chose their reads a cycle ahead. A walker read in either of the two
  // cycles after the push therefore takes the restart's time and class from
  // here instead of the RAM.
  localparam int unsigned RestartStages = 2;
  logic [ReadDelay-1:0] wake_pipe_valid_q;
  logic [ReadDelay-1:0] wake_pipe_listed_q;
  logic [ReadDelay-1:0][TimeBankW-1:0] wake_pipe_bank_q;
  logic [TimeBanks-1:0][TimeCountW-1:0] listed_count_q;
  logic [RestartStages-1:0] restart_valid_q;
  logic [RestartStages-1:0][FlowW-1:0] restart_flow_q;
  logic [RestartStages-1:0][StampW-1:0] restart_stamp_q;
  logic [RestartStages-1:0][ClassW-1:0] restart_cls_q;
  logic [TimeBanks-1:0] restart_hit;
  logic [TimeBanks-1:0][StampW-1:0] restart_hit_stamp;
  logic [TimeBanks-1:0][ClassW-1:0] restart_hit_cls;
  logic [ReadDelay-1:0][TimeBanks-1:0] forward_valid_q;
  logic [ReadDelay-1:0][TimeBanks-1:0][StampW-1:0] forward_stamp_q;
  logic [ReadDelay-1:0][TimeBanks-1:0][ClassW-1:0] forward_cls_q;

  // The newest restart of the flow wins.
  always_comb begin
    for (int j = 0; j < TimeBanks; j++) begin
      restart_hit[j] = 1'b0;
      restart_hit_stamp[j] = restart_stamp_q[0];
      restart_hit_cls[j] = restart_cls_q[0];
      for (int k = RestartStages - 1; k >= 0; k--) begin
        if (restart_valid_q[k] && (time_bank(
                restart_flow_q[k]
            ) == TimeBankW'(j)) && (restart_flow_q[k][FlowW-1:TimeBankW] == walk_row_i[j])) begin
          restart_hit[j] = 1'b1;
          restart_hit_stamp[j] = restart_stamp_q[k];
          restart_hit_cls[j] = restart_cls_q[k];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      listed_count_q  <= '0;
      restart_valid_q <= '0;
      forward_valid_q <= '0;
    end else begin
      for (int j = 0; j < TimeBanks; j++) begin
        listed_count_q[j] <= listed_count_q[j] +
            TimeCountW'(restart_valid_q[0] && (time_bank(restart_flow_q[0]) == TimeBankW'(j))) -
            TimeCountW'(wake_pipe_valid_q[ReadDelay-1] && wake_pipe_listed_q[ReadDelay-1] &&
                        (wake_pipe_bank_q[ReadDelay-1] == TimeBankW'(j)));
      end
      restart_valid_q <= {restart_valid_q[0], op_valid_i[1] && op_listed_i};
      forward_valid_q[0] <= walk_req_i & restart_hit;
      for (int k = 1; k < ReadDelay; k++) forward_valid_q[k] <= forward_valid_q[k-1];
    end
  end

  always_ff @(posedge clk) begin
    restart_flow_q <= {restart_flow_q[0], op_flow_i[1]};
    restart_stamp_q <= {restart_stamp_q[0], op_stamp_i[1]};
    restart_cls_q <= {restart_cls_q[0], op_cls_i[1]};
    forward_stamp_q[0] <= restart_hit_stamp;
    forward_cls_q[0] <= restart_hit_cls;
    for (int k = 1; k < ReadDelay; k++) begin
      forward_stamp_q[k] <= forward_stamp_q[k-1];
      forward_cls_q[k]   <= forward_cls_q[k-1];
    end
  end

  always_comb begin
    for (int j = 0; j < TimeBanks; j++) begin
      // The level is tested on the queue body and the head flag apart, to
      // keep the count's add off the walkers' step choice.
      crowded_o[j] = (body_count[j] >= TimeCountW'(CrowdedLevel))
          || (head_valid_q[j] && (body_count[j] >= TimeCountW'(CrowdedLevel - 1)))
          || (listed_count_q[j] != '0);
      rd_stamp_o[j] = forward_valid_q[ReadDelay-1][j] ? forward_stamp_q[ReadDelay-1][j]
                                                      : time_rdata[j].stamp;
      rd_cls_o[j] = forward_valid_q[ReadDelay-1][j] ? forward_cls_q[ReadDelay-1][j]
                                                    : time_rdata[j].cls;
    end
  end

  // INIT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
      init_row_q <= '0;
      insert_priority_q <= '0;
      far_priority_q <= '0;
    end else begin
      if (!init_done_q) begin
        init_row_q <= init_row_q + 1'b1;
        if (init_row_q == TimeRowW'(TimeRows - 1)) init_done_q <= 1'b1;
      end
      if (grant_insert != '0) insert_priority_q <= insert_priority_q + 1'b1;
      if (grant_far != '0) far_priority_q <= far_priority_q + 1'b1;
    end
  end

  assign init_done_o = init_done_q;

  // FAR STORES
  always_comb begin
    far_valid_o = (grant_far != '0);
    far_flow_o  = tq_head[0].flow;
    far_stamp_o = tq_head[0].stamp;
    for (int j = 0; j < TimeBanks; j++) begin
      if (grant_far[j]) begin
        far_flow_o  = tq_head[j].flow;
        far_stamp_o = tq_head[j].stamp;
      end
    end
  end

  // INSERT PIPELINE
  // Insert-making ops wait out the RAM read latency, stores included, so
  // both kinds leave in issue order.
  logic [ReadDelay-1:0] wake_pipe_read_q;
  logic [ReadDelay-1:0][FlowW-1:0] wake_pipe_flow_q;
  time_word_t [ReadDelay-1:0] wake_pipe_word_q;
  time_op_t granted_op;
  logic [TimeBankW-1:0] granted_bank;
  time_word_t wake_word;

  always_comb begin
    granted_op   = tq_head[0];
    granted_bank = '0;
    for (int j = 0; j < TimeBanks; j++) begin
      if (grant_insert[j]) begin
        granted_op   = tq_head[j];
        granted_bank = TimeBankW'(j);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wake_pipe_valid_q <= '0;
    end else begin
      wake_pipe_valid_q[0] <= (grant_insert != '0);
      for (int j = 1; j < ReadDelay; j++) wake_pipe_valid_q[j] <= wake_pipe_valid_q[j-1];
    end
  end

  always_ff @(posedge clk) begin
    wake_pipe_read_q[0] <= (granted_op.op == OpRead);
    wake_pipe_listed_q[0] <= granted_op.listed;
    wake_pipe_bank_q[0] <= granted_bank;
    wake_pipe_flow_q[0] <= granted_op.flow;
    wake_pipe_word_q[0].due <= 1'b0;
    wake_pipe_word_q[0].stamp <= granted_op.stamp;
    wake_pipe_word_q[0].cls <= granted_op.cls;
    for (int j = 1; j < ReadDelay; j++) begin
      wake_pipe_read_q[j]   <= wake_pipe_read_q[j-1];
      wake_pipe_listed_q[j] <= wake_pipe_listed_q[j-1];
      wake_pipe_bank_q[j]   <= wake_pipe_bank_q[j-1];
      wake_pipe_flow_q[j]   <= wake_pipe_flow_q[j-1];
      wake_pipe_word_q[j]   <= wake_pipe_word_q[j-1];
    end
  end

  // A far store that issues as an insert needs no mark past its grant.
  logic unused_granted_park;
  assign unused_granted_park = granted_op.park;

  assign wake_word = wake_pipe_read_q[ReadDelay-1] ? time_rdata[wake_pipe_bank_q[ReadDelay-1]]
                                                   : wake_pipe_word_q[ReadDelay-1];
  always_comb begin
    l1_reserved_o = '0;
    for (int j = 0; j < ReadDelay; j++) l1_reserved_o = l1_reserved_o + 2'(wake_pipe_valid_q[j]);
  end

  assign ins_valid_o = wake_pipe_valid_q[ReadDelay-1];
  assign ins_listed_o = wake_pipe_listed_q[ReadDelay-1];
  assign ins_flow_o = wake_pipe_flow_q[ReadDelay-1];
  assign ins_stamp_o = wake_word.due ? now_stamp_i : wake_word.stamp;
  assign ins_cls_o = wake_word.cls;

  // ASSERTIONS
`ifndef SYNTHESIS
  property one_grant_p;
    @(posedge clk) disable iff (!rst_n) $onehot0(
        grant_insert
    ) && $onehot0(
        grant_far
    );
  endproperty
  assert property (one_grant_p)
  else $error("rcc_tx_pacer_time: two grants of one kind in a cycle");

  property op_kind_p;
    @(posedge clk) disable iff (!rst_n)
      (op_valid_i & ((op_read_i & op_far_i) | (op_read_i & op_insert_i) | (op_far_i & op_insert_i)))
      == '0;
  endproperty
  assert property (op_kind_p)
  else $error("rcc_tx_pacer_time: op of two kinds");

  property no_op_in_init_p;
    @(posedge clk) disable iff (!rst_n) !init_done_q |-> (op_valid_i == '0) && (walk_req_i == '0);
  endproperty
  assert property (no_op_in_init_p)
  else $error("rcc_tx_pacer_time: op or walker read before init done");

  // Queue bound of the timing bounds in the specification
  property total_bound_p;
    @(posedge clk) disable iff (!rst_n) 32'(total) <= TotalBound;
  endproperty
  assert property (total_bound_p)
  else $error("rcc_tx_pacer_time: %0d ops queued, beyond the bound of %0d", total, TotalBound);

  // A queue at PriorityLevel is never read by a walker, so some op issues.
  for (genvar j = 0; j < TimeBanks; j++) begin : g_crowded_checks
    property crowded_level_p;
      @(posedge clk) disable iff (!rst_n)
        crowded_o[j] == ((tq_count[j] >= TimeCountW'(CrowdedLevel)) || (listed_count_q[j] != '0));
    endproperty
    assert property (crowded_level_p)
    else $error("rcc_tx_pacer_time: bank %0d crowded flag off its count", j);
  end

  property priority_progress_p;
    @(posedge clk) disable iff (!rst_n) any_priority |-> (tq_pop != '0);
  endproperty
  assert property (priority_progress_p)
  else $error("rcc_tx_pacer_time: a queue at the priority level and no op issued");

  property one_level1_entry_p;
    @(posedge clk) disable iff (!rst_n) (l1_credit_i == '0) |-> (grant_insert == '0) && (grant_far == '0);
  endproperty
  assert property (one_level1_entry_p)
  else $error("rcc_tx_pacer_time: level-1 insert granted without room");

  property level1_credit_p;
    @(posedge clk) disable iff (!rst_n)
      (32'(any_insert) + 32'(grant_far != '0) + 32'(reappend_grant)) <= 32'(l1_credit_i);
  endproperty
  assert property (level1_credit_p)
  else $error("rcc_tx_pacer_time: more level-1 entries granted than free");

  property one_beside_insert_p;
    @(posedge clk) disable iff (!rst_n) !((grant_far != '0) && reappend_grant);
  endproperty
  assert property (one_beside_insert_p)
  else $error("rcc_tx_pacer_time: far store and put-back granted together");

  // Op shadow per flow: queued ops in order, each marked when it is the store
  // beside a direct restart, which no walker can meet because the flow was
  // idle.
  localparam int unsigned ShadowOps = 8;
  localparam int unsigned ShadowOpW = $clog2(ShadowOps + 1);
  logic [ShadowOps-1:0] shadow_wake_store[Cfg.num_flows];
  logic [ShadowOpW-1:0] shadow_ops[Cfg.num_flows];
  logic [TimeBanks-1:0][FlowW-1:0] walk_flow;
  logic [TimeBanks-1:0] walk_guarded;
  logic [1:0] push_full;

  always_comb begin
    for (int j = 0; j < TimeBanks; j++) begin
      logic [TimeBankW-1:0] low;
      logic [ShadowOps-1:0] in_queue;
      low = TimeBankW'(j) ^ time_bank({walk_row_i[j], TimeBankW'(0)});
      walk_flow[j] = {walk_row_i[j], low};
      in_queue = ShadowOps'((1 << shadow_ops[walk_flow[j]]) - 1);
      walk_guarded[j] = ((in_queue & ~shadow_wake_store[walk_flow[j]]) != '0);
    end
    for (int i = 0; i < 2; i++) begin
      push_full[i] = op_valid_i[i] && (32'(shadow_ops[op_flow_i[i]]) >= ShadowOps);
    end
  end

  // Only the flows of this cycle's pops and pushes change. Events of one
  // flow meet in one bank queue, so each event writes the sum of all of them.
  localparam int unsigned OpEvents = TimeBanks + 2;
  logic [OpEvents-1:0] event_valid;
  logic [OpEvents-1:0][FlowW-1:0] event_flow;
  logic [OpEvents-1:0][ShadowOpW-1:0] event_count;
  logic [OpEvents-1:0][ShadowOps-1:0] event_marks;

  always_comb begin
    for (int j = 0; j < TimeBanks; j++) begin
      event_valid[j] = tq_pop[j];
      event_flow[j]  = tq_head[j].flow;
    end
    for (int i = 0; i < 2; i++) begin
      event_valid[TimeBanks+i] = op_valid_i[i];
      event_flow[TimeBanks+i]  = op_flow_i[i];
    end
    for (int e = 0; e < OpEvents; e++) begin
      logic [ShadowOpW-1:0] count;
      logic [ShadowOps-1:0] marks;
      count = shadow_ops[event_flow[e]];
      marks = shadow_wake_store[event_flow[e]];
      for (int j = 0; j < TimeBanks; j++) begin
        if (tq_pop[j] && (tq_head[j].flow == event_flow[e])) begin
          count = count - 1'b1;
          marks = marks >> 1;
        end
      end
      for (int i = 0; i < 2; i++) begin
        if (op_valid_i[i] && (op_flow_i[i] == event_flow[e]) && (32'(count) < ShadowOps)) begin
          marks[count[ShadowOpW-2:0]] = (i == 1) && (op_in[i].op == OpStore) && !op_listed_i;
          count = count + 1'b1;
        end
      end
      event_count[e] = count;
      event_marks[e] = marks;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int f = 0; f < Cfg.num_flows; f++) shadow_ops[f] <= '0;
    end else begin
      for (int e = 0; e < OpEvents; e++) begin
        if (event_valid[e]) shadow_ops[event_flow[e]] <= event_count[e];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < OpEvents; e++) begin
      if (event_valid[e]) shadow_wake_store[event_flow[e]] <= event_marks[e];
    end
  end

  // A walker never reads the time of a flow whose listing op is still
  // queued, unless the read takes the time of a restart queued in one of the
  // two cycles before, or the entry it reads is stale and dropped.
  for (genvar j = 0; j < TimeBanks; j++) begin : g_walk_checks
    property walk_after_ops_p;
      @(posedge clk) disable iff (!rst_n)
        walk_req_i[j] |-> !walk_guarded[j] || restart_hit[j] || walk_stale_i[j];
    endproperty
    assert property (walk_after_ops_p)
    else
      $error("rcc_tx_pacer_time: walker read of flow %0d with its op still queued", walk_flow[j]);
  end

  for (genvar j = 0; j < TimeBanks; j++) begin : g_pop_checks
    property pop_queued_p;
      @(posedge clk) disable iff (!rst_n) tq_pop[j] |-> (shadow_ops[tq_head[j].flow] != '0);
    endproperty
    assert property (pop_queued_p)
    else $error("rcc_tx_pacer_time: bank %0d issued an op the shadow does not hold", j);
  end

  property shadow_room_p;
    @(posedge clk) disable iff (!rst_n) push_full == '0;
  endproperty
  assert property (shadow_room_p)
  else $error("rcc_tx_pacer_time: more ops of one flow queued than the shadow holds");

  // A walker read and an op never meet in one bank.
  property walk_first_p;
    @(posedge clk) disable iff (!rst_n) (walk_req_i & tq_pop) == '0;
  endproperty
  assert property (walk_first_p)
  else $error("rcc_tx_pacer_time: op issued in a bank the walkers read");
`endif

endmodule
