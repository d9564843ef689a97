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
    output logic                      restart_room_o,
    input  logic                      wake_valid_i,
    input  wake_t                     wake_i,
    input  logic                      wake_cmd_i,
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
  // Flows popped and not yet done. The arbiter keeps at most its decision
  // queue depth in flight, and a done frees its entry one cycle late here.
  localparam int unsigned PipeSlots = 20;
  localparam int unsigned PipeIdxW = $clog2(PipeSlots);
  localparam int unsigned TimeBanks = 4;
  localparam int unsigned TimeRowW = FlowW - $clog2(TimeBanks);
  // Level 0 takes delays up to Reach cycles. Level-1 slot k+1 cascades from
  // Lead cycles into slot k, so every time it holds is within Reach by then.
  localparam int unsigned Lead = 64;
  localparam int unsigned Reach = (2 << Cfg.l1_slot_shift) - Lead;
  localparam logic [StampW-1:0] StampMask =
      (Cfg.stamp_w >= StampW) ? '1 : StampW'((64'd1 << Cfg.stamp_w) - 64'd1);
  // Spacings are clamped to a quarter of the stamp range, so a time further
  // ahead is a past time read across the wrap and is due now.
  localparam logic [StampW-1:0] FutureLimit = StampW'((64'd1 << (Cfg.stamp_w - 2)) + 64'd1);
  // A restart that skips the time RAM queue reaches level 0 a cycle later.
  // Level-0 room shrinks by at most one per cycle, so with this much room it
  // never goes to level 1, whose walkers could read its time before its
  // queued store lands.
  localparam int unsigned DirectRoom = 4;
  // A flow whose old level-1 entry still waits for a walk (see the wake
  // inserts) takes no other entry there. Its far times leave the time RAM as
  // inserts and are parked in level 0 instead, as far ahead as the room less
  // one allows, because the room may shrink by one before the insert. Below
  // ParkRoom no delay fits, so the flow takes its old entry back. A parked
  // slot lies 1,019 slots past the class's cursor, or 960 cycles ahead while
  // the room exceeds Reach + 1, and the cursor steps at most 4 slots a
  // cycle, so a parked flow passes at most once per 255 cycles.
  localparam int unsigned ParkRoom = 3;
  // A restart leaves a flow listed at most this many cycles ahead where it
  // is. The flow is then released in time for the service bound, and a pass
  // made before its time would cost its class a whole MTU.
  localparam int unsigned RestartMargin = 32;
  // Restarts of listed flows wait for the unlink engine in a queue of
  // UnlinkQueue entries. Ingress takes events only while fewer than
  // RestartOpen restarts are queued there or wait in the time RAM queues.
  // A wake comes at most 17 cycles after its event's transfer or join and
  // is counted 2 cycles later, ingress sees the count 2 cycles after that,
  // and the pacer takes one wake per cycle, so at most 22 more restarts can
  // arrive once the count reaches RestartOpen.
  localparam int unsigned UnlinkQueue = 48;
  localparam int unsigned UnlinkUsedW = $clog2(UnlinkQueue + 1);
  localparam int unsigned RestartOpen = 24;
  localparam int unsigned RestartLate = 22;
  localparam int unsigned RestartCountW = 8;

  if (RestartOpen + RestartLate > UnlinkQueue) begin : g_restart_room_check
    $error("rcc_tx_pacer: unlink queue too short for the restarts in flight");
  end

  // A done whose next time lies at most NearReach cycles ahead skips the
  // level-0 slots through the near store, when its class's entry is free.
  // The store's wait starts a cycle later and ends a cycle before the time,
  // NearLead cycles short of the time ahead, when it pushes the flow to a
  // ready list. The flow's loop is then its pass and three cycles.
  localparam int unsigned NearReach = 16;
  localparam int unsigned NearLead = 2;
  localparam int unsigned NearWaitW = 4;
  localparam int unsigned LinkBankW = 3;  // eight link banks in the ready lists


  // Delay of a stored or next time that lies diff cycles after now, at least
  // one cycle
  function automatic logic [DelayW-1:0] delay_of(logic [StampW-1:0] diff);
    if ((diff == '0) || (diff > FutureLimit)) return DelayW'(1);
    if (diff >= StampW'(L0Slots)) return DelayW'(L0Slots);
    return DelayW'(diff);
  endfunction

  // The same a cycle later, when the time lies diff - 1 cycles ahead
  function automatic logic [DelayW-1:0] delay_next_of(logic [StampW-1:0] diff);
    if ((diff <= StampW'(1)) || (diff > FutureLimit + 1'b1)) return DelayW'(1);
    if (diff > StampW'(L0Slots)) return DelayW'(L0Slots);
    return DelayW'(diff - 1'b1);
  endfunction

  function automatic logic near_of(logic [StampW-1:0] diff);
    return (diff == '0) || (diff > FutureLimit) || (diff <= StampW'(Reach));
  endfunction

  // TIME BASE
  // The time base steps by one per cycle, so now + 1 is registered and taken
  // as now in the next cycle, and now + 2 for what is formed a cycle ahead.
  // This keeps the time base off every compare path. A write of the time
  // base reaches the pacer one cycle late.
  logic [StampW-1:0] now_stamp;
  logic [StampW-1:0] now_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_stamp <= '0;
      now_next  <= '0;
    end else begin
      now_stamp <= (now_i[StampW-1:0] + StampW'(1)) & StampMask;
      now_next  <= (now_i[StampW-1:0] + StampW'(2)) & StampMask;
    end
  end

  localparam int unsigned NumClassesCfg = Cfg.num_classes;

  // INPUT REGISTERS
  // The wake of a flow command (SETUP or MODIFY) restarts the flow, so that
  // its next pass reads the new interval at once.
  logic  wake_valid_q;
  wake_t wake_q;
  logic  wake_cmd_q;
  logic  wake_restart;
  logic  done_valid_q;
  done_t done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wake_valid_q <= 1'b0;
      wake_cmd_q   <= 1'b0;
      done_valid_q <= 1'b0;
    end else begin
      wake_valid_q <= wake_valid_i;
      wake_cmd_q   <= wake_cmd_i;
      done_valid_q <= done_valid_i;
    end
  end

  assign wake_restart = wake_q.restart || wake_cmd_q;

  // The done's time is taken relative to now on the way in, in two halves,
  // so that no full-width carry chain follows the port. The borrow of the
  // low half is taken into the high half in the next cycle.
  localparam int unsigned HalfW = StampW / 2;
  logic [HalfW-1:0] done_diff_low_q;
  logic [HalfW-1:0] done_diff_high_q;
  logic done_borrow_q;
  logic [StampW-1:0] done_diff;

  always_ff @(posedge clk) begin
    wake_q <= wake_i;
    done_q <= done_i;
    {done_borrow_q, done_diff_low_q} <= {1'b0, done_i.time_next[HalfW-1:0]}
        - {1'b0, now_next[HalfW-1:0]};
    done_diff_high_q <= done_i.time_next[StampW-1:HalfW] - now_next[StampW-1:HalfW];
  end

  assign done_diff = {done_diff_high_q - HalfW'(done_borrow_q), done_diff_low_q} & StampMask;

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
  logic wake_sched_q;  // scheduled bit of the registered wake's flow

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
  assign done_restart = entry_restart || (same_flow && wake_restart);
  assign done_woken_cls = same_flow ? wake_q.cls : entry_cls;
  // A wake in the cycle of its flow's pop was a wake on a listed flow: the
  // pass reads the context after that cycle and sees what the wake reports.
  assign wake_idle = !wake_sched_q;
  assign wake_listed = !wake_idle && !wake_in_pipe;

  // EVENT RESOLUTION
  logic done_insert;
  logic done_store;
  logic done_forget;
  logic done_far;
  logic [NumClassesCfg-1:0][DelayW-1:0] level0_room;
  logic [ClassW-1:0] done_insert_cls;
  logic [StampW-1:0] done_insert_stamp;
  logic done_relist;  // a restart met the pass and its next time lies far ahead
  logic [NumClassesCfg-1:0] done_room_ok;
  logic [NumClassesCfg-1:0] restart_room_ok;
  logic wake_event;
  logic [1:0] op_valid;
  logic [1:0] op_read;
  logic [1:0] op_far;
  logic [1:0] op_insert;
  logic [1:0][FlowW-1:0] op_flow;
  logic [1:0][StampW-1:0] op_stamp;
  logic [1:0][ClassW-1:0] op_cls;
  logic done_near;
  logic direct_valid;
  logic done_stale_q;  // the done's flow has a stale level-1 entry
  logic [NumClassesCfg-1:0] park_room_ok;
  logic [NumClassesCfg-1:0][DelayW-1:0] park_delay;
  logic [NumClassesCfg-1:0] near_open;
  logic near_place_ok;
  logic near_due;  // the done's next time has come
  logic near_take;
  logic [NearWaitW-1:0] near_wait;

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
    done_relist = done_restart && (done_diff > StampW'(RestartMargin)) && (done_diff <= FutureLimit);
    done_insert_stamp = done_relist ? now_stamp : done_q.time_next;
    // The room test is made for every class, ahead of the class choice.
    // A restart is due now.
    for (int c = 0; c < NumClassesCfg; c++) begin
      done_room_ok[c] = near_of(done_diff) && (delay_of(done_diff) < level0_room[c]);
      restart_room_ok[c] = (DelayW'(1) < level0_room[c]);
      park_room_ok[c] = (level0_room[c] >= DelayW'(ParkRoom));
      park_delay[c] = (level0_room[c] > DelayW'(Reach + 1)) ? DelayW'(Reach - 1)
                                                           : level0_room[c] - DelayW'(2);
    end
    done_far = done_insert && !(done_relist ? restart_room_ok[done_insert_cls]
                                            : done_room_ok[done_insert_cls]);

    // Near store
    near_due = done_relist || (done_diff <= StampW'(NearLead)) || (done_diff > FutureLimit);
    near_wait = near_due ? '0 : NearWaitW'(done_diff - StampW'(NearLead));
    near_take = done_insert && !done_far && (near_due || (done_diff <= StampW'(NearReach)))
        && near_open[done_insert_cls] && near_place_ok;

    // A far insert stores its time first, because the cascade reads it there.
    op_valid[0] = done_valid_q && (done_store || done_far);
    op_read[0] = 1'b0;
    op_far[0] = done_far;
    op_insert[0] = 1'b0;
    op_flow[0] = done_flow;
    op_stamp[0] = done_far ? done_insert_stamp : done_q.time_next;
    op_cls[0] = done_far ? done_insert_cls : done_q.cls;

    // A restart on a listed flow stores its time and then, if the flow is
    // listed in level 1 or the overflow list, lists it again in level 0 (see
    // the wake inserts). A restart on an idle flow takes level-0 port 0
    // when no reinsert does and its class has room, and only its store is
    // queued. Restarts at one per cycle would otherwise need every insert
    // grant of the time RAM.
    wake_event = wake_valid_q && !same_flow;
    done_near = done_insert && !done_far;
    direct_valid = wake_event && wake_idle && wake_restart && !done_near
        && (level0_room[wake_q.cls] >= DelayW'(DirectRoom));
    op_valid[1] = wake_event && (wake_idle || (wake_listed && wake_restart));
    op_read[1] = wake_idle && !wake_restart;
    op_far[1] = 1'b0;
    op_insert[1] = wake_restart && !direct_valid;
    op_flow[1] = wake_flow;
    op_stamp[1] = now_stamp;
    op_cls[1] = wake_q.cls;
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
            pipe_restart_q[i] <= pipe_restart_q[i] || wake_restart;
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

  // The scheduled bit of a wake is read as the wake is registered, because
  // the lookup over every flow is too deep to follow the register. The
  // updates of that cycle are forwarded, a wake's set ahead of a done's clear.
  logic [FlowW-1:0] wake_in_flow;

  assign wake_in_flow = wake_i.flow[FlowW-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wake_sched_q <= 1'b0;
    end else if (wake_event && wake_idle && (wake_flow == wake_in_flow)) begin
      wake_sched_q <= 1'b1;
    end else if (done_valid_q && done_forget && (done_flow == wake_in_flow)) begin
      wake_sched_q <= 1'b0;
    end else begin
      wake_sched_q <= sched_q[wake_in_flow];
    end
  end

  always_ff @(posedge clk) begin
    if (pop_valid_i) pipe_flow_q[pop_index] <= pop_flow;
    for (int i = 0; i < PipeSlots; i++) begin
      if (wake_event && wake_match[i]) pipe_cls_q[i] <= wake_q.cls;
    end
  end

  // TIME RAM
  logic init_done;
  logic level0_init_done;
  logic time_hold;
  logic [1:0] l1_credit;
  logic l1_reappend_want;
  logic l1_reappend_grant;
  logic [1:0] l1_reserved;
  logic [TimeBanks-1:0] walk_req;
  logic [TimeBanks-1:0][TimeRowW-1:0] walk_row;
  logic [TimeBanks-1:0] walk_stale;
  logic [TimeBanks-1:0] time_crowded;
  logic [TimeBanks-1:0][StampW-1:0] time_rstamp;
  logic [TimeBanks-1:0][ClassW-1:0] time_rcls;
  logic time_far_valid;
  logic [FlowW-1:0] far_flow;
  logic [StampW-1:0] far_stamp;
  logic wake_ins_valid;
  logic wake_ins_listed;
  logic [FlowW-1:0] wake_ins_flow;
  logic [StampW-1:0] wake_ins_stamp;
  logic [ClassW-1:0] wake_ins_cls;

  rcc_tx_pacer_time #(
      .Cfg      (Cfg),
      .FlowW    (FlowW),
      .DelayW   (DelayW),
      .TimeBanks(TimeBanks),
      .TimeRowW (TimeRowW),
      .Reach    (Reach),
      .PipeFlows(PipeSlots)
  ) u_time (
      .clk                (clk),
      .rst_n              (rst_n),
      .now_stamp_i        (now_stamp),
      .init_done_o        (init_done),
      .hold_o             (time_hold),
      .op_valid_i         (op_valid),
      .op_read_i          (op_read),
      .op_far_i           (op_far),
      .op_insert_i        (op_insert),
      .op_flow_i          (op_flow),
      .op_stamp_i         (op_stamp),
      .op_cls_i           (op_cls),
      .op_listed_i        (wake_listed),
      .op_park_i          (done_stale_q),
      .room_i             (level0_room),
      .l1_credit_i        (l1_credit),
      .l1_reappend_want_i (l1_reappend_want),
      .l1_reappend_grant_o(l1_reappend_grant),
      .l1_reserved_o      (l1_reserved),
      .walk_req_i         (walk_req),
      .walk_row_i         (walk_row),
      .walk_stale_i       (walk_stale),
      .crowded_o          (time_crowded),
      .rd_stamp_o         (time_rstamp),
      .rd_cls_o           (time_rcls),
      .far_valid_o        (time_far_valid),
      .far_flow_o         (far_flow),
      .far_stamp_o        (far_stamp),
      .ins_valid_o        (wake_ins_valid),
      .ins_listed_o       (wake_ins_listed),
      .ins_flow_o         (wake_ins_flow),
      .ins_stamp_o        (wake_ins_stamp),
      .ins_cls_o          (wake_ins_cls)
  );

  assign init_done_o = init_done && level0_init_done;

  // INSERT REQUESTS
  logic near_insert_q;
  logic [FlowW-1:0] near_flow_q;
  logic [ClassW-1:0] near_cls_q;
  logic [DelayW-1:0] near_delay_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      near_insert_q <= 1'b0;
    end else begin
      near_insert_q <= (done_near && !near_take) || direct_valid;
    end
  end

  always_ff @(posedge clk) begin
    near_flow_q  <= done_near ? done_flow : wake_flow;
    near_cls_q   <= done_near ? done_insert_cls : wake_q.cls;
    near_delay_q <= (done_near && !done_relist) ? delay_next_of(done_diff) : DelayW'(1);
  end

  logic [1:0] ins_valid;
  logic [1:0][FlowW-1:0] ins_flow;
  logic [1:0][ClassW-1:0] ins_cls;
  logic [1:0][DelayW-1:0] ins_delay;
  logic ins_busy;
  logic ins_full;

  // Pacer inserts take the level-0 ports first, cascaded flows the free ones.
  logic wake_ins_near;
  logic [1:0] casc_valid;
  logic [1:0] casc_ready;
  logic [1:0][FlowW-1:0] casc_flow;
  logic [1:0][ClassW-1:0] casc_cls;
  logic [1:0][DelayW-1:0] casc_delay;
  logic far_valid;
  logic relist_valid;
  logic [FlowW-1:0] relist_flow;
  logic [ClassW-1:0] relist_cls;
  logic [1:0] relist_take;  // the relist of an unlinked flow takes this port
  logic [1:0] port_free;
  logic [1:0] port_casc;  // a cascaded flow is inserted on this port
  logic [1:0] port_group;  // cascade output group of that flow
  logic share_single;
  logic share_group_q;  // group served first when both want one free port

  // Wake inserts
  // A near wake insert is registered and takes port 1 in the next cycle,
  // with its delay formed for that cycle. As for a near reinsert, its delay
  // must be below the room, because room may shrink by one meanwhile.
  // The restart of a listed flow inserts only when the flow's entry is live
  // in level 1 or the overflow list. The flow is then listed in level 0, due
  // now, and that entry goes stale until a walk reaches and drops it. A
  // parked flow's pass before its time lists it again. Otherwise level 0
  // takes the flow out of its slot, if it waits there, and lists it again.
  logic [StampW-1:0] wake_ins_diff;
  logic wake_ins_time_near;
  logic [1:0] look_node;
  logic [1:0] look_stale;
  logic wake_ins_live;
  logic wake_ins_go;
  logic express_valid;
  logic unlink_req_valid;
  logic [10:0] unlink_req_age;
  logic [UnlinkUsedW-1:0] unlink_used;
  logic wake_near_q;
  logic [FlowW-1:0] wake_near_flow_q;
  logic [ClassW-1:0] wake_near_cls_q;
  logic [DelayW-1:0] wake_near_delay_q;
  logic wake_park_q;
  logic [DelayW-1:0] wake_park_delay_q;

  assign wake_ins_diff = (wake_ins_stamp - now_stamp) & StampMask;
  assign wake_ins_time_near = near_of(
      wake_ins_diff
  ) && (delay_of(
      wake_ins_diff
  ) < level0_room[wake_ins_cls]);
  assign wake_ins_live = look_node[1] && !look_stale[1];
  assign wake_ins_go = wake_ins_valid
      && (!wake_ins_listed || (wake_ins_live && wake_ins_time_near));
  assign wake_ins_near = wake_ins_time_near || (look_stale[1] && park_room_ok[wake_ins_cls]);
  assign far_valid = wake_ins_go && !wake_ins_near;
  assign express_valid = wake_ins_go && wake_ins_listed;
  assign unlink_req_valid = wake_ins_valid && wake_ins_listed && !wake_ins_go;

  // Age of the restart that made the request, saturated
  always_comb begin
    logic [StampW-1:0] age;
    age = (now_stamp - wake_ins_stamp) & StampMask;
    unlink_req_age = (age > StampW'(2047)) ? 11'd2047 : 11'(age);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wake_near_q <= 1'b0;
    end else begin
      wake_near_q <= wake_ins_go && wake_ins_near;
    end
  end

  // The stale mark of a done's flow is read as the done is registered, as
  // the scheduled bit of a wake is. A done's flow has no live level-1 entry,
  // so its mark can only clear meanwhile, and a stale read then costs a pass.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_stale_q <= 1'b0;
    end else begin
      done_stale_q <= look_stale[0];
    end
  end

  always_ff @(posedge clk) begin
    wake_near_flow_q <= wake_ins_flow;
    wake_near_cls_q <= wake_ins_cls;
    wake_near_delay_q <= delay_of((wake_ins_stamp - now_next) & StampMask);
    wake_park_q <= look_stale[1];
    wake_park_delay_q <= park_delay[wake_ins_cls];
  end

  // An unlinked flow is listed again on a port that no pacer insert takes,
  // ahead of the cascades.
  always_comb begin
    relist_take[1] = relist_valid && !wake_near_q && !ins_busy;
    relist_take[0] = relist_valid && !relist_take[1] && !near_insert_q && !ins_busy;
  end

  assign port_free[0] = !near_insert_q && !ins_busy && !relist_take[0];
  assign port_free[1] = !wake_near_q && !ins_busy && !relist_take[1];

  // Cascade port sharing
  // A pass ends in almost every cycle at full load, so port 0 is rarely free.
  // Either group therefore takes whichever port is free, and the two groups
  // alternate when only one is. A group bound to port 0 would stop its
  // walkers, and with them every later level-1 cascade.
  always_comb begin
    logic single_port;
    logic single_group;
    casc_ready = '0;
    port_casc = '0;
    port_group = 2'b10;
    single_port = port_free[1];
    single_group = (casc_valid == 2'b11) ? share_group_q : casc_valid[1];
    share_single = 1'b0;
    if (port_free == 2'b11) begin
      casc_ready = 2'b11;
      port_casc  = casc_valid;
    end else if (port_free != '0) begin
      casc_ready[single_group] = 1'b1;
      port_casc[single_port] = casc_valid[single_group];
      port_group[single_port] = single_group;
      share_single = (casc_valid == 2'b11);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      share_group_q <= 1'b0;
    end else if (share_single) begin
      share_group_q <= !share_group_q;
    end
  end

  always_comb begin
    ins_valid[0] = near_insert_q;
    ins_flow[0]  = near_flow_q;
    ins_cls[0]   = near_cls_q;
    ins_delay[0] = near_delay_q;
    if (relist_take[0]) begin
      ins_valid[0] = 1'b1;
      ins_flow[0]  = relist_flow;
      ins_cls[0]   = relist_cls;
      ins_delay[0] = DelayW'(1);
    end else if (!near_insert_q) begin
      ins_valid[0] = port_casc[0];
      ins_flow[0]  = casc_flow[port_group[0]];
      ins_cls[0]   = casc_cls[port_group[0]];
      ins_delay[0] = casc_delay[port_group[0]];
    end
    ins_valid[1] = wake_near_q;
    ins_flow[1] = wake_near_flow_q;
    ins_cls[1] = wake_near_cls_q;
    ins_delay[1] = (wake_park_q && (wake_park_delay_q < wake_near_delay_q)) ? wake_park_delay_q
                                                                            : wake_near_delay_q;
    if (relist_take[1]) begin
      ins_valid[1] = 1'b1;
      ins_flow[1]  = relist_flow;
      ins_cls[1]   = relist_cls;
      ins_delay[1] = DelayW'(1);
    end else if (!wake_near_q) begin
      ins_valid[1] = port_casc[1];
      ins_flow[1]  = casc_flow[port_group[1]];
      ins_cls[1]   = casc_cls[port_group[1]];
      ins_delay[1] = casc_delay[port_group[1]];
    end
  end

  // LEVEL 1 AND OVERFLOW
  // Every restart goes to level 1, whose cascade hands a flow taken before
  // it to level 0 due now. One on an idle flow meets no such flow.
  logic wake_restart_seen;

  assign wake_restart_seen = wake_valid_q && wake_restart;

  rcc_wheel_l1 #(
      .Cfg      (Cfg),
      .FlowW    (FlowW),
      .DelayW   (DelayW),
      .TimeBanks(TimeBanks),
      .TimeRowW (TimeRowW),
      .Lead     (Lead),
      .Reach    (Reach)
  ) u_wheel_l1 (
      .clk             (clk),
      .rst_n           (rst_n),
      .now_stamp_i     (now_stamp),
      .now_next_i      (now_next),
      .init_done_i     (init_done),
      .ins_valid_i     ({time_far_valid, far_valid}),
      .ins_flow_i      ({far_flow, wake_ins_flow}),
      .ins_stamp_i     ({far_stamp, wake_ins_stamp}),
      .look_flow_i     ({wake_ins_flow, done_i.flow[FlowW-1:0]}),
      .look_node_o     (look_node),
      .look_stale_o    (look_stale),
      .express_valid_i (express_valid),
      .express_flow_i  (wake_ins_flow),
      .restart_valid_i (wake_restart_seen),
      .restart_flow_i  (wake_flow),
      .room_i          (level0_room),
      .reserved_i      (l1_reserved),
      .reappend_grant_i(l1_reappend_grant),
      .credit_o        (l1_credit),
      .reappend_want_o (l1_reappend_want),
      .time_req_o      (walk_req),
      .time_row_o      (walk_row),
      .time_stale_o    (walk_stale),
      .time_crowded_i  (time_crowded),
      .time_stamp_i    (time_rstamp),
      .time_cls_i      (time_rcls),
      .out_valid_o     (casc_valid),
      .out_ready_i     (casc_ready),
      .out_flow_o      (casc_flow),
      .out_cls_o       (casc_cls),
      .out_delay_o     (casc_delay)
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
  logic [NumClasses-1:0] near_push_valid;
  logic [NumClasses-1:0][StripeW-1:0] near_push_stripe;
  logic [NumClasses-1:0][FlowW-1:0] near_push_flow;
  logic link_hold;
  logic [1:0] link_wr_valid;
  logic [1:0] link_wr_relink;
  logic [1:0][FlowW-1:0] link_wr_addr;
  logic [1:0][FlowW-1:0] link_wr_data;
  logic [1:0][LinkBankW-1:0] link_wr_bank;
  logic hold_pops;
  logic probe_valid;
  logic [FlowW-1:0] probe_flow;
  logic probe_grant;
  logic [FlowW-1:0] probe_data;

  rcc_wheel_l0 #(
      .Cfg        (Cfg),
      .FlowW      (FlowW),
      .DelayW     (DelayW),
      .StripeW    (StripeW),
      .SegCountW  (SegCountW),
      .Margin     (RestartMargin),
      .UnlinkQueue(UnlinkQueue),
      .NearWaitW  (NearWaitW),
      .LinkBankW  (LinkBankW)
  ) u_wheel_l0 (
      .clk               (clk),
      .rst_n             (rst_n),
      .near_valid_i      (near_take),
      .near_flow_i       (done_flow),
      .near_cls_i        (done_insert_cls),
      .near_wait_i       (near_wait),
      .near_open_o       (near_open),
      .near_place_ok_o   (near_place_ok),
      .ins_valid_i       (ins_valid),
      .ins_flow_i        (ins_flow),
      .ins_cls_i         (ins_cls),
      .ins_delay_i       (ins_delay),
      .ins_busy_o        (ins_busy),
      .ins_full_o        (ins_full),
      .room_o            (level0_room),
      .init_done_o       (level0_init_done),
      .unlink_req_valid_i(unlink_req_valid),
      .unlink_req_flow_i (wake_ins_flow),
      .unlink_req_cls_i  (wake_ins_cls),
      .unlink_req_age_i  (unlink_req_age),
      .unlink_used_o     (unlink_used),
      .relist_valid_o    (relist_valid),
      .relist_flow_o     (relist_flow),
      .relist_cls_o      (relist_cls),
      .relist_ready_i    (relist_take != '0),
      .splice_valid_o    (splice_valid),
      .splice_merge_o    (splice_merge),
      .splice_stripe_o   (splice_stripe),
      .splice_head_o     (splice_head),
      .splice_tail_o     (splice_tail),
      .stripe_free_i     (stripe_free),
      .near_push_valid_o (near_push_valid),
      .near_push_stripe_o(near_push_stripe),
      .near_push_flow_o  (near_push_flow),
      .link_hold_i       (link_hold),
      .link_wr_valid_o   (link_wr_valid),
      .link_wr_relink_o  (link_wr_relink),
      .link_wr_addr_o    (link_wr_addr),
      .link_wr_data_o    (link_wr_data),
      .link_wr_bank_o    (link_wr_bank),
      .probe_valid_o     (probe_valid),
      .probe_flow_o      (probe_flow),
      .probe_grant_i     (probe_grant),
      .probe_data_i      (probe_data)
  );

  // Pops stop while the level-0 insert queues or the time RAM queues fill, so
  // the stores and inserts of every flow still in the pipeline find room.
  assign hold_pops = ins_full || time_hold || !init_done || !level0_init_done;

  rcc_ready_list #(
      .Cfg      (Cfg),
      .FlowW    (FlowW),
      .StripeW  (StripeW),
      .SegCountW(SegCountW),
      .LinkBankW(LinkBankW)
  ) u_ready_list (
      .clk             (clk),
      .rst_n           (rst_n),
      .splice_valid_i  (splice_valid),
      .splice_merge_i  (splice_merge),
      .splice_stripe_i (splice_stripe),
      .splice_head_i   (splice_head),
      .splice_tail_i   (splice_tail),
      .stripe_free_o   (stripe_free),
      .near_valid_i    (near_push_valid),
      .near_stripe_i   (near_push_stripe),
      .near_flow_i     (near_push_flow),
      .link_hold_o     (link_hold),
      .link_wr_valid_i (link_wr_valid),
      .link_wr_relink_i(link_wr_relink),
      .link_wr_addr_i  (link_wr_addr),
      .link_wr_data_i  (link_wr_data),
      .link_wr_bank_i  (link_wr_bank),
      .probe_valid_i   (probe_valid),
      .probe_flow_i    (probe_flow),
      .probe_grant_o   (probe_grant),
      .probe_data_o    (probe_data),
      .hold_i          (hold_pops),
      .bank_ok_i       (bank_ok_i),
      .cls_ready_o     (cls_ready_o),
      .cls_listed_o    (cls_listed_o),
      .pop_valid_i     (pop_valid_i),
      .pop_cls_i       (pop_cls_i),
      .pop_flow_o      (pop_flow)
  );

  assign pop_flow_o = FlowIdW'(pop_flow);

  // The stored times keep the low bits of the cycle counter.
  logic unused_now;
  assign unused_now = ^now_i[TimeW-1:StampW];

  // RESTART ROOM
  // Restarts of listed flows queued in the time RAM, counted from their op
  // until they leave it for the unlink engine or level 0.
  logic [RestartCountW-1:0] restart_ops_q;
  logic restart_op_in;
  logic restart_op_out;
  logic restart_room_q;

  assign restart_op_in  = op_valid[1] && wake_listed && wake_restart;
  assign restart_op_out = wake_ins_valid && wake_ins_listed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_ops_q  <= '0;
      restart_room_q <= 1'b0;
    end else begin
      restart_ops_q <= restart_ops_q + RestartCountW'(restart_op_in)
          - RestartCountW'(restart_op_out);
      restart_room_q <= (32'(restart_ops_q) + 32'(unlink_used)) < RestartOpen;
    end
  end

  assign restart_room_o = restart_room_q;

  // A done needs only the stale mark of its flow.
  logic unused_look;
  assign unused_look = look_node[0];

  // ASSERTIONS
`ifndef SYNTHESIS
  property restart_ops_p;
    @(posedge clk) disable iff (!rst_n)
      !(restart_op_out && (restart_ops_q == '0) && !restart_op_in)
      && !(restart_op_in && !restart_op_out && (restart_ops_q == '1));
  endproperty
  assert property (restart_ops_p)
  else $error("rcc_tx_pacer: count of queued restarts off its ops");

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

  property wake_sched_p;
    @(posedge clk) disable iff (!rst_n) wake_valid_q |-> (wake_sched_q == sched_q[wake_flow]);
  endproperty
  assert property (wake_sched_p)
  else $error("rcc_tx_pacer: scheduled bit of a wake read on the way in differs");

  property pop_scheduled_p;
    @(posedge clk) disable iff (!rst_n) pop_valid_i |-> sched_q[pop_flow];
  endproperty
  assert property (pop_scheduled_p)
  else $error("rcc_tx_pacer: popped flow has no scheduled bit");

  property no_input_in_init_p;
    @(posedge clk) disable iff (!rst_n) !init_done |-> !wake_valid_i && !done_valid_i;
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
      if (near_take) listed_q[done_flow] <= 1'b1;
      if (pop_valid_i) listed_q[pop_flow] <= 1'b0;
    end
  end

  // A relist follows the flow's removal from its slot, which level 0 checks.
  for (genvar i = 0; i < 2; i++) begin : g_listing_checks
    property insert_unlisted_p;
      @(posedge clk) disable iff (!rst_n)
        ins_valid[i] |-> (!listed_q[ins_flow[i]] || relist_take[i]) && sched_q[ins_flow[i]];
    endproperty
    assert property (insert_unlisted_p)
    else $error("rcc_tx_pacer: flow listed twice");
  end

  // Every cascaded flow that leaves the walker is inserted on one port
  property cascade_taken_p;
    @(posedge clk) disable iff (!rst_n) $countones(
        casc_valid & casc_ready
    ) == $countones(
        port_casc
    );
  endproperty
  assert property (cascade_taken_p)
  else $error("rcc_tx_pacer: cascaded flow taken without a level-0 port");

  property inserts_distinct_p;
    @(posedge clk) disable iff (!rst_n) (ins_valid == 2'b11) |-> (ins_flow[0] != ins_flow[1]);
  endproperty
  assert property (inserts_distinct_p)
  else $error("rcc_tx_pacer: one flow inserted twice in a cycle");

  // A near flow is listed once, as any insert
  property near_unlisted_p;
    @(posedge clk) disable iff (!rst_n) near_take |-> !listed_q[done_flow] && sched_q[done_flow];
  endproperty
  assert property (near_unlisted_p)
  else $error("rcc_tx_pacer: near flow listed twice");

  property pop_listed_p;
    @(posedge clk) disable iff (!rst_n) pop_valid_i |-> listed_q[pop_flow];
  endproperty
  assert property (pop_listed_p)
  else $error("rcc_tx_pacer: popped flow was not listed");
`endif

endmodule
