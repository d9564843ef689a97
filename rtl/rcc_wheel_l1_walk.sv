// Cascade walkers of the level-1 wheel: list walks, time reads and the queues to level 0.
module rcc_wheel_l1_walk
  import rcc_pkg::*;
#(
    parameter rcc_cfg_t Cfg = RccCfgFull,
    parameter int unsigned FlowW = $clog2(Cfg.num_flows),
    parameter int unsigned DelayW = $clog2(Cfg.l0_slots) + 1,
    parameter int unsigned TimeBanks = 4,
    parameter int unsigned Stripes = 8,
    parameter int unsigned Reach = 960  // longest delay sent to level 0
) (
    input logic              clk,
    input logic              rst_n,
    input logic [StampW-1:0] now_next_i, // next cycle's time

    // List heads: the head RAMs of a started slot, and the overflow list
    input  logic [Stripes-1:0]            load_i,
    input  logic [Stripes-1:0][FlowW-1:0] head_i,
    input  logic                          over_start_i,
    input  logic [  FlowW-1:0]            over_head_i,
    output logic [  Stripes:0]            busy_o,

    // Steps: link and time reads in the flow's bank, a cycle after their
    // choice, away from the bank of the insert write of that cycle
    input  logic                                                next_write_valid_i,
    input  logic [$clog2(TimeBanks)-1:0]                        next_write_bank_i,
    input  logic [        TimeBanks-1:0]                        time_crowded_i,
    output logic [                  1:0]                        issue_valid_o,
    output logic [                  1:0][            FlowW-1:0] issue_flow_o,
    output logic [                  1:0][$clog2(TimeBanks)-1:0] issue_bank_o,
    input  logic [                  1:0]                        issue_drop_i,        // stale entry
    input  logic [        TimeBanks-1:0][            FlowW-1:0] link_i,
    input  logic [        TimeBanks-1:0][           StampW-1:0] time_stamp_i,
    input  logic [        TimeBanks-1:0][           ClassW-1:0] time_cls_i,

    // Heads that level 0 cannot take yet go back into the wheel
    input  logic [Cfg.num_classes-1:0][DelayW-1:0] room_i,
    input  logic                                   reappend_ok_i,
    output logic                                   reappend_want_o,
    output logic                                   reappend_valid_o,
    output logic [          FlowW-1:0]             reappend_flow_o,
    output logic [         StampW-1:0]             reappend_stamp_o,

    // Flows of the offer stages whose stored time a restart wrote after their read
    output logic [1:0][FlowW-1:0] early_flow_o,
    input  logic [1:0]            early_newer_i,
    input  logic [1:0]            head_newer_i,

    // Cascaded flows for level 0, one per lane and cycle
    output logic [1:0]             out_valid_o,
    input  logic [1:0]             out_ready_i,
    output logic [1:0][ FlowW-1:0] out_flow_o,
    output logic [1:0][ClassW-1:0] out_cls_o,
    output logic [1:0][DelayW-1:0] out_delay_o
);

  // PARAMETERS
  localparam int unsigned Walkers = Stripes + 1;  // the last one walks the overflow list
  localparam int unsigned WalkerW = $clog2(Walkers);
  localparam int unsigned OverWalker = Stripes;
  localparam int unsigned BankW = $clog2(TimeBanks);
  localparam int unsigned Lanes = 2;
  localparam int unsigned ReadDelay = RamLatency;
  localparam int unsigned OutDepth = 8;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  localparam logic [StampW-1:0] StampMask =
      (Cfg.stamp_w >= StampW) ? '1 : StampW'((64'd1 << Cfg.stamp_w) - 64'd1);
  localparam logic [StampW-1:0] FutureLimit = StampW'((64'd1 << (Cfg.stamp_w - 2)) + 64'd1);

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
  // spacing clamp, which is a past time read across the wrap. Both tests
  // take the time as its distance ahead of now.
  function automatic logic is_near(logic [StampW-1:0] diff);
    return (diff == '0) || (diff > FutureLimit) || (diff <= StampW'(Reach));
  endfunction

  function automatic logic [DelayW-1:0] delay_of(logic [StampW-1:0] diff);
    if ((diff == '0) || (diff > FutureLimit)) return DelayW'(1);
    if (diff > StampW'(Reach)) return DelayW'(Reach);
    return DelayW'(diff);
  endfunction

  // STATE
  logic [Walkers-1:0] walk_busy_q;
  logic [Walkers-1:0] walk_pend_q;
  logic [Walkers-1:0][FlowW-1:0] walk_cur_q;
  logic [Walkers-1:0][BankW-1:0] walk_bank_q;
  logic [Lanes-1:0][ReadDelay-1:0] lane_valid_q;
  logic [Lanes-1:0][ReadDelay-1:0] lane_drop_q;
  logic [Lanes-1:0][ReadDelay-1:0][WalkerW-1:0] lane_walker_q;
  logic [Lanes-1:0][ReadDelay-1:0][FlowW-1:0] lane_flow_q;
  logic [Lanes-1:0][ReadDelay-1:0][BankW-1:0] lane_bank_q;
  logic [WalkerW-1:0] walk_rr_q;
  // Steps chosen last cycle, reading this cycle
  logic [Lanes-1:0] req_valid_q;
  logic [Lanes-1:0][WalkerW-1:0] req_walker_q;
  logic [Lanes-1:0][FlowW-1:0] req_flow_q;
  logic [Lanes-1:0][BankW-1:0] req_bank_q;

  assign busy_o = walk_busy_q;

  // OUTPUT QUEUES
  // Lane group 0 takes the lower half of the stripes and the overflow walk,
  // group 1 the upper half.
  function automatic logic group_of(logic [WalkerW-1:0] walker);
    return (walker >= WalkerW'(Stripes / 2)) && (walker < WalkerW'(Stripes));
  endfunction

  logic [1:0][1:0] out_push;
  out_entry_t [1:0][1:0] out_data;
  logic [1:0] out_pop;
  logic [1:0] out_empty;
  out_entry_t [1:0] out_head;
  logic [1:0][OutCountW-1:0] out_count;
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

  // OUTPUT REGISTERS
  // Each queue head moves first into a plain register and then into one
  // that keeps its distance ahead of now, formed on the load from flops and
  // counted down every cycle, so neither the queue read nor the subtract
  // stands before the level tests of a cascaded flow. Both registers reload
  // in the cycle they are emptied, so a group still hands over one flow per
  // cycle.
  logic [1:0] early_valid_q;
  out_entry_t [1:0] early_q;
  logic [1:0] head_valid_q;
  out_entry_t [1:0] head_q;
  logic [1:0][StampW-1:0] head_diff_q;
  logic [1:0] head_fits_q;
  logic [1:0] head_take;
  logic [1:0] head_load;
  logic [1:0] early_load;

  // PUT-BACK BUFFER
  // Heads that level 0 cannot take wait here for a level-1 entry. A head
  // enters only while the buffer has room by its registered count, so the
  // grant of the time RAM, which is formed late, reaches no head register.
  localparam int unsigned PutBackDepth = 2;
  logic putback_push;
  out_entry_t putback_in;
  logic putback_empty;
  out_entry_t putback_head;
  logic [$clog2(PutBackDepth+1)-1:0] putback_count;
  logic putback_room;

  rcc_fifo_dual_push #(
      .T    (out_entry_t),
      .Depth(PutBackDepth)
  ) u_putback_queue (
      .clk          (clk),
      .rst_n        (rst_n),
      .push_first_i (putback_push),
      .data_first_i (putback_in),
      .push_second_i(1'b0),
      .data_second_i(putback_in),
      .pop_i        (reappend_ok_i),
      .data_o       (putback_head),
      .empty_o      (putback_empty),
      .count_o      (putback_count)
  );

  assign putback_room = (putback_count < ($clog2(PutBackDepth + 1))'(PutBackDepth));

  // Heads that level 0 takes go there, others back into this wheel, one per
  // cycle. A near time of a class whose level-0 cursor lags too far goes to
  // the next slot to cascade and is tried again then. The fit is tested a
  // cycle ahead against the room of that cycle, which can shrink by one, so
  // nothing from level 0 reaches the offer to level 0 within a cycle.
  logic [1:0] out_fits;
  logic [1:0][StampW-1:0] load_diff;
  logic [1:0][StampW-1:0] hold_diff;
  logic [1:0] load_fits;
  logic [1:0] hold_fits;
  logic [1:0] load_now_fits;  // the same for a time that a restart made due
  logic [1:0] hold_now_fits;

  function automatic logic fits_ahead(logic [StampW-1:0] diff, logic [DelayW-1:0] room);
    return is_near(diff) && (delay_of(diff) < room);
  endfunction

  always_comb begin
    for (int g = 0; g < 2; g++) begin
      load_diff[g] = (early_q[g].stamp - now_next_i) & StampMask;
      hold_diff[g] = (head_diff_q[g] - 1'b1) & StampMask;
      load_fits[g] = fits_ahead(load_diff[g], room_i[ClassW'(32'(early_q[g].cls)%Cfg.num_classes)]);
      hold_fits[g] = fits_ahead(hold_diff[g], room_i[ClassW'(32'(head_q[g].cls)%Cfg.num_classes)]);
      load_now_fits[g] = fits_ahead('0, room_i[ClassW'(32'(early_q[g].cls)%Cfg.num_classes)]);
      hold_now_fits[g] = fits_ahead('0, room_i[ClassW'(32'(head_q[g].cls)%Cfg.num_classes)]);
    end
  end

  assign early_flow_o = {early_q[1].flow, early_q[0].flow};

  always_comb begin
    for (int g = 0; g < 2; g++) begin
      out_delay_o[g] = delay_of(head_diff_q[g]);
      out_fits[g] = head_fits_q[g];
      out_valid_o[g] = head_valid_q[g] && out_fits[g];
      out_flow_o[g] = head_q[g].flow;
      out_cls_o[g] = head_q[g].cls;
    end
    reappend = '0;
    if (head_valid_q[0] && !out_fits[0] && putback_room) begin
      reappend[0] = 1'b1;
    end else if (head_valid_q[1] && !out_fits[1] && putback_room) begin
      reappend[1] = 1'b1;
    end
    putback_push = (reappend != '0);
    putback_in   = reappend[1] ? head_q[1] : head_q[0];
    for (int g = 0; g < 2; g++) begin
      head_take[g]  = (out_valid_o[g] && out_ready_i[g]) || reappend[g];
      head_load[g]  = early_valid_q[g] && (!head_valid_q[g] || head_take[g]);
      early_load[g] = !out_empty[g] && (!early_valid_q[g] || head_load[g]);
      out_pop[g]    = early_load[g];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      early_valid_q <= '0;
      head_valid_q  <= '0;
    end else begin
      for (int g = 0; g < 2; g++) begin
        early_valid_q[g] <= early_load[g] || (early_valid_q[g] && !head_load[g]);
        head_valid_q[g]  <= head_load[g] || (head_valid_q[g] && !head_take[g]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int g = 0; g < 2; g++) begin
      if (early_load[g]) early_q[g] <= out_head[g];
      if (head_load[g]) begin
        head_q[g] <= early_q[g];
        head_diff_q[g] <= early_newer_i[g] ? '0 : load_diff[g];
        head_fits_q[g] <= early_newer_i[g] ? load_now_fits[g] : load_fits[g];
      end else begin
        head_diff_q[g] <= head_newer_i[g] ? '0 : hold_diff[g];
        head_fits_q[g] <= head_newer_i[g] ? hold_now_fits[g] : hold_fits[g];
      end
    end
  end

  assign reappend_want_o  = !putback_empty;
  assign reappend_valid_o = !putback_empty && reappend_ok_i;
  assign reappend_flow_o  = putback_head.flow;
  assign reappend_stamp_o = putback_head.stamp;

  // Re-appended flows keep their class in the time RAM.
  logic unused_reappend_cls;
  assign unused_reappend_cls = ^putback_head.cls;

  // Each walker follows one list. A step reads the link and the stored time
  // of its flow in the bank of that flow. Two steps issue per cycle, in banks
  // free of link writes and not crowded by the pacer's own time RAM ops. A
  // link or head that arrives is registered before its step can be chosen,
  // so the choice starts from flops and not from the RAM outputs.
  logic [Walkers-1:0] avail;
  logic [Walkers-1:0][FlowW-1:0] avail_flow;
  logic [Walkers-1:0] arrive;
  logic [Walkers-1:0][FlowW-1:0] arrive_flow;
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
      ret_next[l]   = link_i[lane_bank_q[l][ReadDelay-1]];
    end
    for (int w = 0; w < Walkers; w++) begin
      avail[w] = walk_busy_q[w] && !walk_pend_q[w];
      avail_flow[w] = walk_cur_q[w];
      arrive[w] = 1'b0;
      arrive_flow[w] = walk_cur_q[w];
      ended[w] = 1'b0;
      if (w < Stripes) begin
        if (load_i[w]) begin
          arrive[w] = 1'b1;
          arrive_flow[w] = head_i[w];
        end
      end
      for (int l = 0; l < Lanes; l++) begin
        if (ret_valid[l] && (ret_walker[l] == WalkerW'(w))) begin
          arrive[w] = (ret_next[l] != ret_flow[l]);
          arrive_flow[w] = ret_next[l];
          ended[w] = (ret_next[l] == ret_flow[l]);
        end
      end
    end
    if (over_start_i) begin
      arrive[OverWalker] = 1'b1;
      arrive_flow[OverWalker] = over_head_i;
    end
  end

  // Step choice. Lane 0 takes the first walker from walk_rr_q that can step,
  // and lane 1 the first of the rest that can step beside it. Both tests are
  // formed for every walker at once, so no choice waits on another.
  logic [TimeBanks-1:0] bank_taken;
  logic [1:0][OutCountW+1:0] group_load;
  logic [1:0][2:0] inflight_q;  // steps of a group between choice and return
  logic [1:0][2:0] inflight_next;
  logic [Walkers-1:0][BankW-1:0] avail_bank;
  logic [Walkers-1:0] rr_upper;
  logic [Walkers-1:0] first_ok;
  logic [Walkers-1:0] first_pick;
  logic [Walkers-1:0] second_ok;
  logic [Walkers-1:0] second_pick;
  logic [1:0] room_one;
  logic [1:0] room_two;

  function automatic logic [Walkers-1:0] first_from(logic [Walkers-1:0] ok,
                                                    logic [Walkers-1:0] upper);
    logic [Walkers-1:0] pick_upper;
    logic [Walkers-1:0] pick_any;
    logic [Walkers-1:0] upper_ok;
    upper_ok   = ok & upper;
    pick_upper = upper_ok & ~(upper_ok - 1'b1);
    pick_any   = ok & ~(ok - 1'b1);
    return (upper_ok != '0) ? pick_upper : pick_any;
  endfunction

  always_comb begin
    bank_taken = time_crowded_i;
    if (next_write_valid_i) bank_taken[next_write_bank_i] = 1'b1;
    for (int g = 0; g < 2; g++) begin
      group_load[g] = (OutCountW + 2)'(out_count[g]) + (OutCountW + 2)'(inflight_q[g]);
      room_one[g]   = group_load[g] < (OutCountW + 2)'(OutDepth);
      room_two[g]   = group_load[g] < (OutCountW + 2)'(OutDepth - 1);
    end

    for (int w = 0; w < Walkers; w++) begin
      avail_bank[w] = walk_bank_q[w];
      rr_upper[w]   = (WalkerW'(w) >= walk_rr_q);
      first_ok[w]   = avail[w] && !bank_taken[avail_bank[w]] && room_one[group_of(WalkerW'(w))];
    end
    first_pick = first_from(first_ok, rr_upper);

    for (int w = 0; w < Walkers; w++) begin
      second_ok[w] = first_ok[w] && !first_pick[w];
      for (int v = 0; v < Walkers; v++) begin
        if (first_pick[v] && (avail_bank[v] == avail_bank[w])) second_ok[w] = 1'b0;
        if (first_pick[v] && (group_of(
                WalkerW'(v)
            ) == group_of(
                WalkerW'(w)
            )) && !room_two[group_of(
                WalkerW'(w)
            )]) begin
          second_ok[w] = 1'b0;
        end
      end
    end
    second_pick = first_from(second_ok, rr_upper);

    issued = first_pick | second_pick;
    issue_valid = {second_pick != '0, first_pick != '0};
    issue_walker = '0;
    issue_flow = '0;
    issue_bank = '0;
    for (int w = 0; w < Walkers; w++) begin
      if (first_pick[w]) begin
        issue_walker[0] = WalkerW'(w);
        issue_flow[0]   = avail_flow[w];
        issue_bank[0]   = avail_bank[w];
      end
      if (second_pick[w]) begin
        issue_walker[1] = WalkerW'(w);
        issue_flow[1]   = avail_flow[w];
        issue_bank[1]   = avail_bank[w];
      end
    end
  end

  // Steps of each group in flight, counted so that the room test starts from
  // flops. The steps issued in a group are taken from the picks by the
  // group's walkers, which keeps the walker number off the count.
  logic [1:0][Walkers-1:0] group_walkers;
  logic [1:0][1:0] group_issued;
  logic [1:0][2:0] group_kept;  // count less the returns, from flops

  always_comb begin
    for (int g = 0; g < 2; g++) begin
      for (int w = 0; w < Walkers; w++) group_walkers[g][w] = (group_of(WalkerW'(w)) == g[0]);
      group_issued[g] = 2'(((first_pick & group_walkers[g]) != '0))
          + 2'(((second_pick & group_walkers[g]) != '0));
      group_kept[g] = inflight_q[g];
      for (int l = 0; l < Lanes; l++) begin
        if (ret_valid[l] && (group_of(ret_walker[l]) == g[0])) begin
          group_kept[g] = group_kept[g] - 1'b1;
        end
      end
      inflight_next[g] = group_kept[g] + 3'(group_issued[g]);
    end
  end

  // Returned steps enter the output queue of their group, but for a stale
  // entry, whose walk only goes on past it.
  always_comb begin
    for (int g = 0; g < 2; g++) begin
      for (int l = 0; l < Lanes; l++) begin
        out_push[g][l] = ret_valid[l] && !lane_drop_q[l][ReadDelay-1] &&
            (group_of(ret_walker[l]) == g[0]);
        out_data[g][l].flow = ret_flow[l];
        out_data[g][l].stamp = time_stamp_i[bank_of_flow(ret_flow[l])];
        out_data[g][l].cls = time_cls_i[bank_of_flow(ret_flow[l])];
      end
    end
  end

  assign issue_valid_o = req_valid_q;
  assign issue_flow_o  = req_flow_q;
  assign issue_bank_o  = req_bank_q;

  // SEQUENTIAL STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_busy_q <= '0;
      walk_pend_q <= '0;
      lane_valid_q <= '0;
      walk_rr_q <= '0;
      req_valid_q <= '0;
      inflight_q <= '0;
    end else begin
      for (int w = 0; w < Walkers; w++) begin
        if (issued[w]) begin
          walk_busy_q[w] <= 1'b1;
          walk_pend_q[w] <= 1'b1;
        end else if (arrive[w]) begin
          walk_busy_q[w] <= 1'b1;
          walk_pend_q[w] <= 1'b0;
        end else if (ended[w]) begin
          walk_busy_q[w] <= 1'b0;
          walk_pend_q[w] <= 1'b0;
        end
      end

      for (int l = 0; l < Lanes; l++) begin
        req_valid_q[l] <= issue_valid[l];
        lane_valid_q[l][0] <= req_valid_q[l];
        for (int j = 1; j < ReadDelay; j++) lane_valid_q[l][j] <= lane_valid_q[l][j-1];
      end
      inflight_q <= inflight_next;
      if (issued != '0) walk_rr_q <= (walk_rr_q == WalkerW'(Walkers - 1)) ? '0 : walk_rr_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    for (int w = 0; w < Walkers; w++) begin
      if (arrive[w]) begin
        walk_cur_q[w]  <= arrive_flow[w];
        walk_bank_q[w] <= bank_of_flow(arrive_flow[w]);
      end
    end
    for (int l = 0; l < Lanes; l++) begin
      req_walker_q[l] <= issue_walker[l];
      req_flow_q[l] <= issue_flow[l];
      req_bank_q[l] <= issue_bank[l];
      lane_walker_q[l][0] <= req_walker_q[l];
      lane_flow_q[l][0] <= req_flow_q[l];
      lane_bank_q[l][0] <= req_bank_q[l];
      lane_drop_q[l][0] <= issue_drop_i[l];
      for (int j = 1; j < ReadDelay; j++) begin
        lane_walker_q[l][j] <= lane_walker_q[l][j-1];
        lane_drop_q[l][j]   <= lane_drop_q[l][j-1];
        lane_flow_q[l][j]   <= lane_flow_q[l][j-1];
        lane_bank_q[l][j]   <= lane_bank_q[l][j-1];
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar g = 0; g < 2; g++) begin : g_out_checks
    property out_room_p;
      @(posedge clk) disable iff (!rst_n)
        (32'(out_count[g]) + 32'(out_push[g][0]) + 32'(out_push[g][1])) <= OutDepth + 32'(out_pop[g]);
    endproperty
    assert property (out_room_p)
    else $error("rcc_wheel_l1_walk: output queue %0d overflow", g);
  end

  // The running count matches the steps in the request and lane stages.
  for (genvar g = 0; g < 2; g++) begin : g_inflight_checks
    logic [2:0] staged;
    always_comb begin
      staged = '0;
      for (int l = 0; l < Lanes; l++) begin
        if (req_valid_q[l] && (group_of(req_walker_q[l]) == g[0])) staged = staged + 1'b1;
        for (int j = 0; j < ReadDelay; j++) begin
          if (lane_valid_q[l][j] && (group_of(lane_walker_q[l][j]) == g[0])) staged = staged + 1'b1;
        end
      end
    end
    property inflight_count_p;
      @(posedge clk) disable iff (!rst_n) inflight_q[g] == staged;
    endproperty
    assert property (inflight_count_p)
    else
      $error(
          "rcc_wheel_l1_walk: group %0d in-flight count %0d, %0d staged", g, inflight_q[g], staged
      );
  end

  property lanes_distinct_p;
    @(posedge clk) disable iff (!rst_n) (issue_valid == 2'b11) |-> (issue_bank[0] != issue_bank[1]);
  endproperty
  assert property (lanes_distinct_p)
  else $error("rcc_wheel_l1_walk: two walker steps in one bank");

  // A walk starts only on an idle walker, so no list is walked twice at once.
  for (genvar p = 0; p < Stripes; p++) begin : g_load_checks
    property load_idle_p;
      @(posedge clk) disable iff (!rst_n) load_i[p] |-> !walk_busy_q[p];
    endproperty
    assert property (load_idle_p)
    else $error("rcc_wheel_l1_walk: stripe %0d loaded while its walker is busy", p);
  end
`endif

endmodule
