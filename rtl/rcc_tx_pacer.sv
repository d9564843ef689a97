// Transmit pacer: scheduled state, stored next times and the level-0 wheel.
module rcc_tx_pacer
  import rcc_pkg::*;
#(
    parameter rcc_cfg_t Cfg = RccCfgFull,
    parameter type wake_t = rcc_wake_t,
    parameter type done_t = rcc_tx_done_t
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic  [        TimeW-1:0] now_i,
    output logic                      init_done_o,
    input  logic                      wake_valid_i,
    input  wake_t                     wake_i,
    input  logic  [     CtxBanks-1:0] bank_ok_i,
    output logic  [NumClassesMax-1:0] cls_ready_o,
    output logic  [NumClassesMax-1:0] cls_listed_o,
    input  logic                      pop_valid_i,
    input  logic  [       ClassW-1:0] pop_cls_i,
    output logic  [      FlowIdW-1:0] pop_flow_o,
    input  logic                      done_valid_i,
    input  done_t                     done_i
);

  // PARAMETERS
  localparam int unsigned NumFlows = Cfg.num_flows;
  localparam int unsigned FlowW = $clog2(NumFlows);
  localparam int unsigned L0Slots = Cfg.l0_slots;
  localparam int unsigned DelayW = $clog2(L0Slots) + 1;
  localparam int unsigned StripeW = $clog2(Cfg.ready_stripes);
  // A RAM request made in a cycle has its data RamLatency cycles later.
  localparam int unsigned ReadDelay = RamLatency;
  // Flows popped and not yet done. The arbiter keeps at most its decision
  // queue depth in flight, and a done frees its entry one cycle late here.
  localparam int unsigned PipeSlots = 20;
  localparam int unsigned PipeIdxW = $clog2(PipeSlots);
  localparam int unsigned TimeBanks = 4;
  localparam int unsigned TimeBankW = $clog2(TimeBanks);
  localparam int unsigned TimeRows = NumFlows / TimeBanks;
  localparam int unsigned TimeRowW = FlowW - TimeBankW;
  localparam int unsigned TimeDataW = StampW + ClassW;
  // Every flow in the pipeline can still add one store after pops stop.
  localparam int unsigned TimeQueueDepth = 32;
  localparam int unsigned TimeQueueBusy = 8;
  localparam int unsigned TimeCountW = $clog2(TimeQueueDepth + 1);
  // Level 0 takes delays up to Reach cycles. Level-1 slot k+1 cascades from
  // Lead cycles into slot k, so every time it holds is within Reach by then.
  localparam int unsigned Lead = 64;
  localparam int unsigned Reach = (2 << Cfg.l1_slot_shift) - Lead;
  localparam int unsigned CrowdedLevel = 4;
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
    logic [FlowW-1:0] flow;
    logic [StampW-1:0]      stamp;
    logic [ClassW-1:0]      cls;
  } time_op_t;

  typedef struct packed {
    logic [StampW-1:0] stamp;
    logic [ClassW-1:0] cls;
  } time_word_t;

  function automatic logic [TimeBankW-1:0] time_bank(logic [FlowW-1:0] flow);
    logic [TimeBankW-1:0] fold;
    fold = '0;
    for (int i = 0; i < FlowW; i += TimeBankW) fold = fold ^ TimeBankW'(flow >> i);
    return fold;
  endfunction

  // Delay from now to a stored or next time, at least one cycle
  function automatic logic [DelayW-1:0] delay_to(logic [StampW-1:0] stamp,
                                                 logic [StampW-1:0] now_stamp);
    logic [StampW-1:0] diff;
    diff = (stamp - now_stamp) & StampMask;
    if ((diff == '0) || (diff > FutureLimit)) return DelayW'(1);
    if (diff >= StampW'(L0Slots)) return DelayW'(L0Slots);
    return DelayW'(diff);
  endfunction

  function automatic logic is_near(logic [StampW-1:0] stamp, logic [StampW-1:0] now_stamp);
    logic [StampW-1:0] diff;
    diff = (stamp - now_stamp) & StampMask;
    return (diff == '0) || (diff > FutureLimit) || (diff <= StampW'(Reach));
  endfunction

  logic [StampW-1:0] now_stamp;
  assign now_stamp = now_i[StampW-1:0] & StampMask;

  localparam int unsigned NumClassesCfg = Cfg.num_classes;

  // INPUT REGISTERS
  logic  wake_valid_q;
  wake_t wake_q;
  logic  done_valid_q;
  done_t done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wake_valid_q <= 1'b0;
      done_valid_q <= 1'b0;
    end else begin
      wake_valid_q <= wake_valid_i;
      done_valid_q <= done_valid_i;
    end
  end

  always_ff @(posedge clk) begin
    wake_q <= wake_i;
    done_q <= done_i;
  end

  // FLOW STATE
  logic [NumFlows-1:0] sched_q;
  logic [PipeSlots-1:0] pipe_valid_q;
  logic [PipeSlots-1:0][FlowW-1:0] pipe_flow_q;
  logic [PipeSlots-1:0] pipe_woken_q;
  logic [PipeSlots-1:0] pipe_fresh_q;  // popped last cycle
  logic [PipeSlots-1:0] pipe_restart_q;
  logic [PipeSlots-1:0][ClassW-1:0] pipe_cls_q;

  logic [FlowW-1:0] wake_flow;
  logic [FlowW-1:0] done_flow;
  logic [PipeSlots-1:0] done_match;
  logic [PipeSlots-1:0] wake_match;
  logic entry_woken;
  logic entry_restart;
  logic [ClassW-1:0] entry_cls;
  logic done_found;
  logic wake_in_pipe;
  logic same_flow;
  logic done_woken;
  logic done_restart;
  logic [ClassW-1:0] done_woken_cls;
  logic wake_idle;
  logic wake_listed;

  assign wake_flow = wake_q.flow[FlowW-1:0];
  assign done_flow = done_q.flow[FlowW-1:0];

  always_comb begin
    entry_woken = 1'b0;
    entry_restart = 1'b0;
    entry_cls = '0;
    for (int i = 0; i < PipeSlots; i++) begin
      done_match[i] = pipe_valid_q[i] && (pipe_flow_q[i] == done_flow);
      wake_match[i] = pipe_valid_q[i] && !pipe_fresh_q[i] && (pipe_flow_q[i] == wake_flow);
      entry_woken = entry_woken | (done_match[i] & pipe_woken_q[i]);
      entry_restart = entry_restart | (done_match[i] & pipe_restart_q[i]);
      entry_cls = entry_cls | (pipe_cls_q[i] & {ClassW{done_match[i]}});
    end
  end

  assign done_found = (done_match != '0);
  assign wake_in_pipe = (wake_match != '0);
  assign same_flow = wake_valid_q && done_valid_q && (wake_flow == done_flow);

  // A wake that meets the done of its own flow counts as a wake during the pass.
  assign done_woken = entry_woken || same_flow;
  assign done_restart = entry_restart || (same_flow && wake_q.restart);
  assign done_woken_cls = same_flow ? wake_q.cls : entry_cls;
  // A wake in the cycle of its flow's pop was a wake on a listed flow: the
  // pass reads the context after that cycle and sees what the wake reports.
  assign wake_idle = !sched_q[wake_flow];
  assign wake_listed = !wake_idle && !wake_in_pipe;

  // EVENT RESOLUTION
  logic done_insert;
  logic done_store;
  logic done_forget;
  logic done_far;
  logic [NumClassesCfg-1:0][DelayW-1:0] level0_room;
  logic [ClassW-1:0] done_insert_cls;
  logic [StampW-1:0] done_insert_stamp;
  logic wake_event;
  logic wake_op_valid;
  time_op_t wake_op;
  time_op_t done_op;

  always_comb begin
    done_insert = 1'b0;
    done_store  = 1'b0;
    done_forget = 1'b0;
    if (done_valid_q) begin
      unique case (done_q.action)
        DoneReinsert: done_insert = 1'b1;
        DoneSleep: begin
          done_insert = done_woken;
          done_store  = !done_woken;
          done_forget = !done_woken;
        end
        default: begin
          done_insert = done_woken;
          done_forget = !done_woken;
        end
      endcase
    end
    done_insert_cls = done_woken ? done_woken_cls : done_q.cls;
    done_insert_stamp = done_restart ? now_stamp : done_q.time_next;
    done_far = done_insert &&
        !(is_near(done_insert_stamp, now_stamp) &&
          (delay_to(done_insert_stamp, now_stamp) < level0_room[done_insert_cls]));

    // A far insert stores its time first, because the cascade reads it there.
    done_op.op = OpStore;
    done_op.flow = done_flow;
    done_op.stamp = done_q.time_next;
    done_op.cls = done_q.cls;
    if (done_far) begin
      done_op.op = OpStoreFar;
      done_op.stamp = done_insert_stamp;
      done_op.cls = done_insert_cls;
    end

    wake_event = wake_valid_q && !same_flow;
    wake_op.flow = wake_flow;
    wake_op.stamp = now_stamp;
    wake_op.cls = wake_q.cls;
    wake_op.op = OpStore;
    wake_op_valid = 1'b0;
    if (wake_event && wake_idle) begin
      wake_op_valid = 1'b1;
      wake_op.op = wake_q.restart ? OpStoreInsert : OpRead;
    end else if (wake_event && wake_listed && wake_q.restart) begin
      // The entry keeps its place. The new time is read by a later cascade.
      wake_op_valid = 1'b1;
    end
  end

  // Pipeline entry for a pop
  logic [PipeIdxW-1:0] pop_index;
  logic pop_slot_free;
  logic [FlowW-1:0] pop_flow;

  always_comb begin
    pop_index = '0;
    pop_slot_free = 1'b0;
    for (int i = PipeSlots - 1; i >= 0; i--) begin
      if (!pipe_valid_q[i]) begin
        pop_index = PipeIdxW'(i);
        pop_slot_free = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int f = 0; f < NumFlows; f++) sched_q[f] <= 1'b0;
      pipe_valid_q   <= '0;
      pipe_woken_q   <= '0;
      pipe_restart_q <= '0;
      pipe_fresh_q   <= '0;
    end else begin
      pipe_fresh_q <= '0;
      if (done_valid_q) begin
        pipe_valid_q <= pipe_valid_q & ~done_match;
        if (done_forget) sched_q[done_flow] <= 1'b0;
      end
      if (wake_event && wake_idle) sched_q[wake_flow] <= 1'b1;
      if (wake_event && wake_in_pipe) begin
        for (int i = 0; i < PipeSlots; i++) begin
          if (wake_match[i]) begin
            pipe_woken_q[i]   <= 1'b1;
            pipe_restart_q[i] <= pipe_restart_q[i] || wake_q.restart;
          end
        end
      end
      if (pop_valid_i && pop_slot_free) begin
        pipe_valid_q[pop_index]   <= 1'b1;
        pipe_fresh_q[pop_index]   <= 1'b1;
        pipe_woken_q[pop_index]   <= 1'b0;
        pipe_restart_q[pop_index] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pop_valid_i) pipe_flow_q[pop_index] <= pop_flow;
    for (int i = 0; i < PipeSlots; i++) begin
      if (wake_event && wake_match[i]) pipe_cls_q[i] <= wake_q.cls;
    end
  end

  // TIME RAM
  // Stores and reads of one bank stay in order in its queue, so a wake reads
  // the time stored by the sleep before it.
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
  logic time_busy;
  logic [TimeBanks-1:0] walk_req;
  logic [TimeBanks-1:0][TimeRowW-1:0] walk_row;
  logic [TimeBanks-1:0] time_crowded;
  logic [TimeBanks-1:0][StampW-1:0] time_rstamp;
  logic [TimeBanks-1:0][ClassW-1:0] time_rcls;
  logic l1_hold;

  always_comb begin
    for (int j = 0; j < TimeBanks; j++) begin
      tq_push_first[j] = done_valid_q && (done_store || done_far) &&
          (time_bank(done_flow) == TimeBankW'(j));
      tq_push_second[j] = wake_op_valid && (time_bank(wake_flow) == TimeBankW'(j));
    end
  end

  for (genvar j = 0; j < TimeBanks; j++) begin : g_time_bank
    rcc_fifo_dual_push #(
        .T    (time_op_t),
        .Depth(TimeQueueDepth)
    ) u_time_queue (
        .clk          (clk),
        .rst_n        (rst_n),
        .push_first_i (tq_push_first[j]),
        .data_first_i (done_op),
        .push_second_i(tq_push_second[j]),
        .data_second_i(wake_op),
        .pop_i        (tq_pop[j]),
        .data_o       (tq_head[j]),
        .empty_o      (tq_empty[j]),
        .count_o      (tq_count[j])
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

  // Plain stores issue in every bank at once. One insert-making op issues
  // per cycle over all banks, so wake inserts reach the wheel one at a time.
  always_comb begin
    for (int j = 0; j < TimeBanks; j++) begin
      // A far store that waited until its time came near goes to level 0
      // when that has room for it.
      head_near[j] = is_near(tq_head[j].stamp, now_stamp) &&
          (delay_to(tq_head[j].stamp, now_stamp) < level0_room[tq_head[j].cls]);
      // Only an op that may end in level 1 waits for room there.
      want_insert[j] = init_done_q && !tq_empty[j] && !walk_req[j]
          && (((tq_head[j].op == OpRead) && !l1_hold)
              || ((tq_head[j].op == OpStoreInsert) && (head_near[j] || !l1_hold))
              || ((tq_head[j].op == OpStoreFar) && head_near[j]));
      want_far[j] = init_done_q && !tq_empty[j] && !walk_req[j] && !l1_hold
          && (tq_head[j].op == OpStoreFar) && !head_near[j];
    end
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
    time_busy = 1'b0;
    for (int j = 0; j < TimeBanks; j++) begin
      tq_pop[j] = init_done_q && !tq_empty[j] && !walk_req[j]
          && ((tq_head[j].op == OpStore) || grant_insert[j] || grant_far[j]);
      time_req[j] = tq_pop[j] || walk_req[j] || !init_done_q;
      time_we[j] = !init_done_q || (!walk_req[j] && (tq_head[j].op != OpRead));
      time_addr[j] = !init_done_q ? init_row_q
                   : walk_req[j] ? walk_row[j] : tq_head[j].flow[FlowW-1:TimeBankW];
      time_wdata[j].stamp = init_done_q ? tq_head[j].stamp : '0;
      time_wdata[j].cls = init_done_q ? tq_head[j].cls : '0;
      if (tq_count[j] >= TimeCountW'(TimeQueueBusy)) time_busy = 1'b1;
    end
  end

  always_comb begin
    for (int j = 0; j < TimeBanks; j++) begin
      time_crowded[j] = (tq_count[j] >= TimeCountW'(CrowdedLevel));
      time_rstamp[j] = time_rdata[j].stamp;
      time_rcls[j] = time_rdata[j].cls;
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

  // Insert-making ops wait out the RAM read latency, stores included, so
  // both kinds leave in issue order.
  logic [ReadDelay-1:0] wake_pipe_valid_q;
  logic [ReadDelay-1:0] wake_pipe_read_q;
  logic [ReadDelay-1:0][TimeBankW-1:0] wake_pipe_bank_q;
  logic [ReadDelay-1:0][FlowW-1:0] wake_pipe_flow_q;
  time_word_t [ReadDelay-1:0] wake_pipe_word_q;
  time_op_t granted_op;

  // A far store goes to level 1 in the cycle its time is written.
  logic [FlowW-1:0] far_flow;
  logic [StampW-1:0] far_stamp;

  always_comb begin
    far_flow  = tq_head[0].flow;
    far_stamp = tq_head[0].stamp;
    for (int j = 0; j < TimeBanks; j++) begin
      if (grant_far[j]) begin
        far_flow  = tq_head[j].flow;
        far_stamp = tq_head[j].stamp;
      end
    end
  end

  always_comb begin
    granted_op = tq_head[0];
    for (int j = 0; j < TimeBanks; j++) begin
      if (grant_insert[j]) granted_op = tq_head[j];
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
    wake_pipe_bank_q[0] <= time_bank(granted_op.flow);
    wake_pipe_flow_q[0] <= granted_op.flow;
    wake_pipe_word_q[0].stamp <= granted_op.stamp;
    wake_pipe_word_q[0].cls <= granted_op.cls;
    for (int j = 1; j < ReadDelay; j++) begin
      wake_pipe_read_q[j] <= wake_pipe_read_q[j-1];
      wake_pipe_bank_q[j] <= wake_pipe_bank_q[j-1];
      wake_pipe_flow_q[j] <= wake_pipe_flow_q[j-1];
      wake_pipe_word_q[j] <= wake_pipe_word_q[j-1];
    end
  end

  time_word_t wake_word;
  assign wake_word = wake_pipe_read_q[ReadDelay-1] ? time_rdata[wake_pipe_bank_q[ReadDelay-1]]
                                                   : wake_pipe_word_q[ReadDelay-1];

  // INSERT REQUESTS
  logic done_insert_q;
  logic [FlowW-1:0] done_insert_flow_q;
  logic [ClassW-1:0] done_insert_cls_q;
  logic [StampW-1:0] done_insert_stamp_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_insert_q <= 1'b0;
    end else begin
      done_insert_q <= done_insert && !done_far;
    end
  end

  always_ff @(posedge clk) begin
    done_insert_flow_q  <= done_flow;
    done_insert_cls_q   <= done_insert_cls;
    done_insert_stamp_q <= done_insert_stamp;
  end

  logic [1:0] ins_valid;
  logic [1:0][FlowW-1:0] ins_flow;
  logic [1:0][ClassW-1:0] ins_cls;
  logic [1:0][DelayW-1:0] ins_delay;
  logic ins_busy;

  // Pacer inserts take the level-0 ports first, cascaded flows the free ones.
  logic wake_ins_valid;
  logic wake_ins_near;
  logic [1:0] casc_valid;
  logic [1:0] casc_ready;
  logic [1:0][FlowW-1:0] casc_flow;
  logic [1:0][ClassW-1:0] casc_cls;
  logic [1:0][DelayW-1:0] casc_delay;
  logic far_valid;

  assign wake_ins_valid = wake_pipe_valid_q[ReadDelay-1];
  assign wake_ins_near = is_near(
      wake_word.stamp, now_stamp
  ) && (delay_to(
      wake_word.stamp, now_stamp
  ) <= level0_room[wake_word.cls]);
  assign far_valid = wake_ins_valid && !wake_ins_near;
  assign casc_ready[0] = !done_insert_q && !ins_busy;
  assign casc_ready[1] = !(wake_ins_valid && wake_ins_near) && !ins_busy;

  always_comb begin
    ins_valid[0] = done_insert_q;
    ins_flow[0]  = done_insert_flow_q;
    ins_cls[0]   = done_insert_cls_q;
    ins_delay[0] = delay_to(done_insert_stamp_q, now_stamp);
    if (!done_insert_q) begin
      ins_valid[0] = casc_valid[0] && casc_ready[0];
      ins_flow[0]  = casc_flow[0];
      ins_cls[0]   = casc_cls[0];
      ins_delay[0] = casc_delay[0];
    end
    ins_valid[1] = wake_ins_valid && wake_ins_near;
    ins_flow[1]  = wake_pipe_flow_q[ReadDelay-1];
    ins_cls[1]   = wake_word.cls;
    ins_delay[1] = delay_to(wake_word.stamp, now_stamp);
    if (!(wake_ins_valid && wake_ins_near)) begin
      ins_valid[1] = casc_valid[1] && casc_ready[1];
      ins_flow[1]  = casc_flow[1];
      ins_cls[1]   = casc_cls[1];
      ins_delay[1] = casc_delay[1];
    end
  end

  // LEVEL 1 AND OVERFLOW
  rcc_wheel_l1 #(
      .Cfg      (Cfg),
      .FlowW    (FlowW),
      .DelayW   (DelayW),
      .TimeBanks(TimeBanks),
      .TimeRowW (TimeRowW),
      .Lead     (Lead),
      .Reach    (Reach)
  ) u_wheel_l1 (
      .clk           (clk),
      .rst_n         (rst_n),
      .now_stamp_i   (now_stamp),
      .init_done_i   (init_done_q),
      .ins_valid_i   ({grant_far != '0, far_valid}),
      .ins_flow_i    ({far_flow, wake_pipe_flow_q[ReadDelay-1]}),
      .ins_stamp_i   ({far_stamp, wake_word.stamp}),
      .ins_hold_o    (l1_hold),
      .room_i        (level0_room),
      .time_req_o    (walk_req),
      .time_row_o    (walk_row),
      .time_crowded_i(time_crowded),
      .time_stamp_i  (time_rstamp),
      .time_cls_i    (time_rcls),
      .out_valid_o   (casc_valid),
      .out_ready_i   (casc_ready),
      .out_flow_o    (casc_flow),
      .out_cls_o     (casc_cls),
      .out_delay_o   (casc_delay)
  );

  // WHEEL AND READY LISTS
  localparam int unsigned NumClasses = Cfg.num_classes;
  localparam int unsigned Stripes = Cfg.ready_stripes;
  localparam int unsigned SegCountW = 3;

  logic [NumClasses-1:0] splice_valid;
  logic [NumClasses-1:0] splice_merge;
  logic [NumClasses-1:0][StripeW-1:0] splice_stripe;
  logic [NumClasses-1:0][FlowW-1:0] splice_head;
  logic [NumClasses-1:0][FlowW-1:0] splice_tail;
  logic [NumClasses-1:0][Stripes-1:0][SegCountW-1:0] stripe_free;
  logic link_hold;
  logic [1:0] link_wr_valid;
  logic [1:0][FlowW-1:0] link_wr_addr;
  logic [1:0][FlowW-1:0] link_wr_data;
  logic hold_pops;

  rcc_wheel_l0 #(
      .Cfg      (Cfg),
      .FlowW    (FlowW),
      .DelayW   (DelayW),
      .StripeW  (StripeW),
      .SegCountW(SegCountW)
  ) u_wheel_l0 (
      .clk            (clk),
      .rst_n          (rst_n),
      .ins_valid_i    (ins_valid),
      .ins_flow_i     (ins_flow),
      .ins_cls_i      (ins_cls),
      .ins_delay_i    (ins_delay),
      .ins_busy_o     (ins_busy),
      .room_o         (level0_room),
      .splice_valid_o (splice_valid),
      .splice_merge_o (splice_merge),
      .splice_stripe_o(splice_stripe),
      .splice_head_o  (splice_head),
      .splice_tail_o  (splice_tail),
      .stripe_free_i  (stripe_free),
      .link_hold_i    (link_hold),
      .link_wr_valid_o(link_wr_valid),
      .link_wr_addr_o (link_wr_addr),
      .link_wr_data_o (link_wr_data)
  );

  // Pops stop while the insert or time queues fill, so the stores and inserts
  // of every flow still in the pipeline find room.
  assign hold_pops = ins_busy || time_busy || !init_done_q;

  rcc_ready_list #(
      .Cfg      (Cfg),
      .FlowW    (FlowW),
      .StripeW  (StripeW),
      .SegCountW(SegCountW)
  ) u_ready_list (
      .clk            (clk),
      .rst_n          (rst_n),
      .splice_valid_i (splice_valid),
      .splice_merge_i (splice_merge),
      .splice_stripe_i(splice_stripe),
      .splice_head_i  (splice_head),
      .splice_tail_i  (splice_tail),
      .stripe_free_o  (stripe_free),
      .link_hold_o    (link_hold),
      .link_wr_valid_i(link_wr_valid),
      .link_wr_addr_i (link_wr_addr),
      .link_wr_data_i (link_wr_data),
      .hold_i         (hold_pops),
      .bank_ok_i      (bank_ok_i),
      .cls_ready_o    (cls_ready_o),
      .cls_listed_o   (cls_listed_o),
      .pop_valid_i    (pop_valid_i),
      .pop_cls_i      (pop_cls_i),
      .pop_flow_o     (pop_flow)
  );

  assign pop_flow_o = FlowIdW'(pop_flow);

  // The stored times keep the low bits of the cycle counter.
  logic unused_now;
  assign unused_now = ^now_i[TimeW-1:StampW];

  // ASSERTIONS
`ifndef SYNTHESIS
  property pipe_room_p;
    @(posedge clk) disable iff (!rst_n) pop_valid_i |-> pop_slot_free;
  endproperty
  assert property (pipe_room_p)
  else $error("rcc_tx_pacer: more flows in the transmit pipeline than entries");

  property done_known_p;
    @(posedge clk) disable iff (!rst_n) done_valid_q |-> done_found;
  endproperty
  assert property (done_known_p)
  else $error("rcc_tx_pacer: done for a flow not in the pipeline");

  property pop_scheduled_p;
    @(posedge clk) disable iff (!rst_n) pop_valid_i |-> sched_q[pop_flow];
  endproperty
  assert property (pop_scheduled_p)
  else $error("rcc_tx_pacer: popped flow has no scheduled bit");

  property no_input_in_init_p;
    @(posedge clk) disable iff (!rst_n) !init_done_q |-> !wake_valid_i && !done_valid_i;
  endproperty
  assert property (no_input_in_init_p)
  else $error("rcc_tx_pacer: wake or done before init done");

  property flow_range_p;
    @(posedge clk) disable iff (!rst_n)
      (wake_valid_i |-> (32'(wake_i.flow) < NumFlows))
      and (done_valid_i |-> (32'(done_i.flow) < NumFlows));
  endproperty
  assert property (flow_range_p)
  else $error("rcc_tx_pacer: flow out of range");

  // Shadow of the listed flows: a flow enters a list only when it is in none,
  // and leaves only by a pop.
  logic [NumFlows-1:0] listed_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int f = 0; f < NumFlows; f++) listed_q[f] <= 1'b0;
    end else begin
      for (int i = 0; i < 2; i++) begin
        if (ins_valid[i]) listed_q[ins_flow[i]] <= 1'b1;
      end
      if (pop_valid_i) listed_q[pop_flow] <= 1'b0;
    end
  end

  for (genvar i = 0; i < 2; i++) begin : g_listing_checks
    property insert_unlisted_p;
      @(posedge clk) disable iff (!rst_n)
        ins_valid[i] |-> !listed_q[ins_flow[i]] && sched_q[ins_flow[i]];
    endproperty
    assert property (insert_unlisted_p)
    else $error("rcc_tx_pacer: flow listed twice");
  end

  property inserts_distinct_p;
    @(posedge clk) disable iff (!rst_n) (ins_valid == 2'b11) |-> (ins_flow[0] != ins_flow[1]);
  endproperty
  assert property (inserts_distinct_p)
  else $error("rcc_tx_pacer: one flow inserted twice in a cycle");

  property pop_listed_p;
    @(posedge clk) disable iff (!rst_n) pop_valid_i |-> listed_q[pop_flow];
  endproperty
  assert property (pop_listed_p)
  else $error("rcc_tx_pacer: popped flow was not listed");
`endif

endmodule
