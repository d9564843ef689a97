// Grant pacer: sender spacing, downlink token bucket, class choice and output.
module rcc_grant_pacer
  import rcc_pkg::*;
#(
    parameter rcc_cfg_t Cfg = RccCfgFull,
    parameter type grant_desc_t = rcc_grant_desc_t,
    parameter type grant_stat_t = rcc_grant_stat_t,
    localparam int unsigned NumSlots = NumClassesMax * Cfg.overcommit,
    localparam int unsigned SlotW = $clog2(NumSlots)
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic         [        TimeW-1:0]              now_i,
    input  rcc_glb_cfg_t                                  glb_cfg_i,
    input  rcc_cls_cfg_t [NumClassesMax-1:0]              cls_cfg_i,
    input  rcc_rx_cfg_t                                   rx_cfg_i,
    input  logic         [     NumSlots-1:0]              slot_live_i,
    input  logic         [     NumSlots-1:0]              slot_grantable_i,
    input  logic         [     NumSlots-1:0][OffsetW-1:0] slot_remaining_i,
    input  logic         [     NumSlots-1:0][OffsetW-1:0] slot_granted_i,
    input  logic         [     NumSlots-1:0][FlowIdW-1:0] slot_flow_i,
    input  logic         [     NumSlots-1:0][   GenW-1:0] slot_gen_i,
    input  logic         [     NumSlots-1:0]              slot_kill_i,
    output logic                                          grant_valid_o,
    output logic         [        SlotW-1:0]              grant_slot_o,
    output logic         [      OffsetW-1:0]              grant_end_o,
    output logic         [     NumSlots-1:0]              slot_busy_o,
    input  logic                                          writeoff_valid_i,
    input  logic         [      OffsetW-1:0]              writeoff_bytes_i,
    input  logic                                          drop_valid_i,
    output logic         [             63:0]              m_axis_grant_tdata,
    output logic                                          m_axis_grant_tvalid,
    input  logic                                          m_axis_grant_tready,
    output grant_stat_t                                   grant_stat_o
);

  // PARAMETERS
  localparam int unsigned PerClass = Cfg.overcommit;
  localparam int unsigned SlotIdxW = $clog2(PerClass);
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned QueueIdxW = $clog2(QueueDepth);
  localparam int unsigned QueueCountW = $clog2(QueueDepth + 1);
  localparam int unsigned DeficitW = 20;
  localparam int unsigned TokenW = 24;  // whole bytes of the bucket depth
  localparam int unsigned BalanceW = TokenW + 1;  // signed whole bytes in the bucket
  localparam int unsigned TokenFracW = RateFracW;
  localparam int unsigned ProductW = LenW + 32;
  localparam int unsigned DropCountW = 4;
  // A slot ready at the end of cycle t sends its next grant in cycle
  // t + ReadyLead or later, so the spacing sets ready this many cycles early.
  localparam int unsigned ReadyLead = 6;
  localparam logic [StampW-1:0] StampMask =
      (Cfg.stamp_w >= StampW) ? '1 : StampW'((64'd1 << Cfg.stamp_w) - 64'd1);
  localparam logic [StampW-1:0] SpacingClamp = StampW'(64'd1 << (Cfg.stamp_w - 2));

  typedef struct packed {
    grant_desc_t      desc;
    logic [SlotW-1:0] slot;
    logic [LenW-1:0]  len;
  } queue_entry_t;

  logic [StampW-1:0] now_stamp;
  assign now_stamp = now_i[StampW-1:0] & StampMask;

  // CHOICE AND COMMIT STAGES
  logic p3_valid_q;
  logic [SlotW-1:0] p3_slot_q;
  logic [LenW-1:0] p3_len_q;
  logic [LenW-1:0] p3_need_q;
  logic [OffsetW-1:0] p3_granted_q;
  logic [FlowIdW-1:0] p3_flow_q;
  logic [GenW-1:0] p3_gen_q;
  logic p4_valid_q;
  logic [SlotW-1:0] p4_slot_q;

  // SENDER SPACING STATE
  logic [NumSlots-1:0] ready_q;  // the last grant has left and its spacing allows a choice
  logic [NumSlots-1:0] armed_q;  // due_q holds the end of a running spacing
  logic [NumSlots-1:0] short_q;  // the grant not yet sent needs no wait after it
  logic [NumSlots-1:0][StampW-1:0] due_q;  // S until the grant leaves, then the cycle of ready
  logic [NumSlots-1:0] testing;  // the choice in the token test
  logic [NumSlots-1:0] committed;  // the grant of the last token test
  logic [NumSlots-1:0] eligible;

  // A choice holds nothing until it passes the token test, so a refused
  // choice stays the smallest of its class and is made again in the next
  // cycle, and no longer sender is chosen behind it.
  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      testing[s]   = p3_valid_q && (p3_slot_q == SlotW'(s));
      committed[s] = p4_valid_q && (p4_slot_q == SlotW'(s));
      eligible[s]  = slot_grantable_i[s] && ready_q[s] && !committed[s] && !slot_kill_i[s];
    end
  end

  // P1: SMALLEST REMAINING PER CLASS
  // Each class finds its winner twice, with the tested choice and without
  // it. The next cycle takes the second where that choice became a grant.
  logic [NumSlots-1:0][PerClass-1:0] beats;  // i before j in the order
  logic [NumSlots-1:0] wins_kept;
  logic [NumSlots-1:0] wins_out;
  logic [NumClassesMax-1:0][PerClass-1:0] p2_win_kept_q;
  logic [NumClassesMax-1:0][PerClass-1:0] p2_win_out_q;
  logic [NumClassesMax-1:0] p2_has_kept_q;
  logic [NumClassesMax-1:0] p2_has_out_q;

  always_comb begin
    for (int c = 0; c < NumClassesMax; c++) begin
      for (int i = 0; i < PerClass; i++) begin
        for (int j = 0; j < PerClass; j++) begin
          if (j < i) begin
            beats[c*PerClass+i][j] =
                slot_remaining_i[c*PerClass+i] < slot_remaining_i[c*PerClass+j];
          end else begin
            beats[c*PerClass+i][j] =
                slot_remaining_i[c*PerClass+i] <= slot_remaining_i[c*PerClass+j];
          end
        end
      end
    end

    for (int c = 0; c < NumClassesMax; c++) begin
      for (int i = 0; i < PerClass; i++) begin
        wins_kept[c*PerClass+i] = eligible[c*PerClass+i];
        wins_out[c*PerClass+i]  = eligible[c*PerClass+i] && !testing[c*PerClass+i];
        for (int j = 0; j < PerClass; j++) begin
          if (j != i && eligible[c*PerClass+j] && !beats[c*PerClass+i][j]) begin
            wins_kept[c*PerClass+i] = 1'b0;
            if (!testing[c*PerClass+j]) wins_out[c*PerClass+i] = 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p2_win_kept_q <= '0;
      p2_win_out_q  <= '0;
      p2_has_kept_q <= '0;
      p2_has_out_q  <= '0;
    end else begin
      for (int c = 0; c < NumClassesMax; c++) begin
        p2_win_kept_q[c] <= wins_kept[c*PerClass+:PerClass];
        p2_win_out_q[c]  <= wins_out[c*PerClass+:PerClass];
        p2_has_kept_q[c] <= (wins_kept[c*PerClass+:PerClass] != '0);
        p2_has_out_q[c]  <= (wins_out[c*PerClass+:PerClass] != '0);
      end
    end
  end

  logic [NumClassesMax-1:0][PerClass-1:0] p2_win;
  logic [NumClassesMax-1:0] p2_has;

  always_comb begin
    for (int c = 0; c < NumClassesMax; c++) begin
      if (p4_valid_q && p4_slot_q[SlotW-1:SlotIdxW] == ClassW'(c)) begin
        p2_win[c] = p2_win_out_q[c];
        p2_has[c] = p2_has_out_q[c];
      end else begin
        p2_win[c] = p2_win_kept_q[c];
        p2_has[c] = p2_has_kept_q[c];
      end
    end
  end

  // LINK SETTINGS
  // The link rate and the bucket depth are copied into flops, so a register
  // write takes effect a cycle later.
  logic [ RateW-1:0] rate_q;
  logic [TokenW-1:0] cap_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rate_q <= '0;
      cap_q  <= '0;
    end else begin
      rate_q <= rx_cfg_i.downlink_rate;
      cap_q  <= (rx_cfg_i.downlink_burst >> TokenW) != '0 ? '1 : TokenW'(rx_cfg_i.downlink_burst);
    end
  end

  // P2: CLASS CHOICE BY DEFICIT ROUND ROBIN
  logic [ClassW-1:0] turn_q;
  logic [NumClassesMax-1:0][DeficitW-1:0] deficit_q;  // signed
  logic turn_serve;
  logic [SlotIdxW-1:0] pick_index;
  logic [SlotW-1:0] pick_slot;
  logic pick;
  logic [LenW-1:0] pick_len;
  logic [LenW-1:0] pick_need;
  logic [LenW-1:0] need_limit;
  logic [OffsetW-1:0] pick_remaining;
  logic turn_move;
  logic [ClassW-1:0] turn_next;
  logic turn_found;

  assign turn_serve = p2_has[turn_q] && ($signed(deficit_q[turn_q]) > 0);

  always_comb begin
    pick_index = '0;
    for (int i = 0; i < PerClass; i++) begin
      if (p2_win[turn_q][i]) pick_index = SlotIdxW'(i);
    end
    pick_slot = SlotW'({turn_q, pick_index});
    pick_remaining = slot_remaining_i[pick_slot];
    if ((pick_remaining >> LenW) != '0 || pick_remaining[LenW-1:0] > glb_cfg_i.mtu) begin
      pick_len = glb_cfg_i.mtu;
    end else begin
      pick_len = pick_remaining[LenW-1:0];
    end

    // Tokens the grant needs, min(len, depth). A grant above the depth waits
    // for a full bucket and takes it below zero, so a depth below the MTU
    // cannot hold a sender back for good.
    if ((cap_q >> LenW) != '0 || cap_q[LenW-1:0] > glb_cfg_i.mtu) begin
      need_limit = glb_cfg_i.mtu;
    end else begin
      need_limit = cap_q[LenW-1:0];
    end
    if ((pick_remaining >> LenW) != '0 || pick_remaining[LenW-1:0] > need_limit) begin
      pick_need = need_limit;
    end else begin
      pick_need = pick_remaining[LenW-1:0];
    end
    pick = turn_serve && !slot_kill_i[pick_slot] && slot_grantable_i[pick_slot] && (pick_len != '0);

    turn_move = !turn_serve;
    turn_found = 1'b0;
    turn_next = turn_q;
    for (int k = NumClassesMax; k >= 1; k--) begin
      if (p2_has[ClassW'(turn_q+ClassW'(k))]) begin
        turn_found = 1'b1;
        turn_next  = ClassW'(turn_q + ClassW'(k));
      end
    end
  end

  // P3 REGISTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p3_valid_q <= 1'b0;
    end else begin
      p3_valid_q <= pick;
    end
  end

  always_ff @(posedge clk) begin
    p3_slot_q    <= pick_slot;
    p3_len_q     <= pick_len;
    p3_need_q    <= pick_need;
    p3_granted_q <= slot_granted_i[pick_slot];
    p3_flow_q    <= slot_flow_i[pick_slot];
    p3_gen_q     <= slot_gen_i[pick_slot];
  end

  // P3: TOKENS AND COMMIT
  logic signed [BalanceW-1:0] tokens_q;
  logic [TokenFracW-1:0] token_frac_q;  // fraction before the clear of a full bucket
  logic token_frac_clear_q;
  logic [TokenFracW-1:0] token_frac;
  logic token_carry_q;
  logic tokens_ok;
  logic [QueueCountW-1:0] queue_count_q;
  logic queue_room;
  logic emit;
  logic [ClassW-1:0] p3_cls;

  assign p3_cls = ClassW'(p3_slot_q >> SlotIdxW);
  assign tokens_ok = tokens_q >= $signed(BalanceW'(p3_need_q));
  assign queue_room = (32'(queue_count_q) + (p4_valid_q ? 32'd1 : 32'd0)) < QueueDepth;
  // A slot is chosen again while its last choice is tested. The second
  // choice is dropped where the first became the grant.
  assign emit = p3_valid_q && tokens_ok && queue_room && slot_live_i[p3_slot_q] &&
      !slot_kill_i[p3_slot_q] && !(p4_valid_q && p4_slot_q == p3_slot_q);

  // Token bucket. The fraction carry reaches the whole bytes a cycle late.
  logic [TokenFracW:0] frac_sum;
  logic signed [BalanceW-1:0] refill;
  logic signed [BalanceW-1:0] after_grant;
  logic signed [BalanceW-1:0] token_cap;
  logic signed [BalanceW-1:0] token_next;  // below the cap when taken
  logic token_full;

  always_comb begin
    token_frac = token_frac_clear_q ? '0 : token_frac_q;
    frac_sum = {1'b0, token_frac} + {1'b0, rate_q[RateFracW-1:0]};
    refill = tokens_q + BalanceW'(rate_q[RateW-1:RateFracW]) + BalanceW'(token_carry_q);
    after_grant = tokens_q + BalanceW'(rate_q[RateW-1:RateFracW]) + BalanceW'(token_carry_q) -
        BalanceW'(p3_len_q);
    token_cap = $signed(BalanceW'(cap_q));
    token_next = emit ? after_grant : refill;
  end

  // Cap tests. Both outcomes of the commit are tested against the cap, which
  // the commit then selects, to keep the compare off the slot inputs. The
  // difference tokens + gain - cap is split at bit 14: the low half is summed
  // in full, and its carry (-2 to 1) selects one of four tests of the high
  // halves, which run beside it. So no carry crosses the whole bucket before
  // the compare.
  localparam int unsigned SplitW = 14;
  localparam int unsigned HighW = BalanceW - SplitW;
  localparam int unsigned LowSumW = SplitW + 3;

  function automatic logic bucket_full(logic [LowSumW-1:0] low_sum, logic [3:0] high_ok);
    return high_ok[{~low_sum[SplitW+1], low_sum[SplitW]}];
  endfunction

  logic signed [HighW:0] high_gap;  // tokens - cap above the split
  logic [3:0] high_ok;  // high_gap at least 2, 1, 0 and -1
  logic [LowSumW-1:0] refill_low;
  logic [LowSumW-1:0] grant_low;

  always_comb begin
    high_gap = $signed({tokens_q[BalanceW-1], tokens_q[BalanceW-1:SplitW]}) -
        $signed({2'b0, cap_q[TokenW-1:SplitW]});
    high_ok[0] = high_gap >= 2;
    high_ok[1] = high_gap >= 1;
    high_ok[2] = high_gap >= 0;
    high_ok[3] = high_gap >= -1;
    refill_low = LowSumW'(tokens_q[SplitW-1:0]) + LowSumW'(rate_q[RateW-1:RateFracW]) +
        LowSumW'(token_carry_q) - LowSumW'(cap_q[SplitW-1:0]);
    grant_low = LowSumW'(tokens_q[SplitW-1:0]) + LowSumW'(rate_q[RateW-1:RateFracW]) +
        LowSumW'(token_carry_q) - LowSumW'(p3_len_q) - LowSumW'(cap_q[SplitW-1:0]);
    token_full = emit ? bucket_full(grant_low, high_ok) : bucket_full(refill_low, high_ok);
  end

  // A full bucket clears its fraction through a flag, read back in the next
  // cycle, so the late cap test drives the whole bytes alone.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tokens_q <= '0;
      token_frac_q <= '0;
      token_frac_clear_q <= 1'b0;
      token_carry_q <= 1'b0;
    end else begin
      token_frac_q <= frac_sum[TokenFracW-1:0];
      token_frac_clear_q <= token_full;
      if (token_full) begin
        tokens_q <= token_cap;
        token_carry_q <= 1'b0;
      end else begin
        tokens_q <= token_next;
        token_carry_q <= frac_sum[TokenFracW];
      end
    end
  end


  // Deficits: the turn moves when its class has no candidate or no deficit.
  // Every outcome, with and without the quantum and with and without the
  // charge, is summed from flops. The turn search and the commit, which
  // waits on the token compare, then only select one.
  logic [NumClassesMax-1:0][DeficitW-1:0] deficit_next;

  for (genvar c = 0; c < NumClassesMax; c++) begin : g_deficit
    logic [DeficitW-1:0] quantum;
    logic [DeficitW-1:0] charged;
    logic [DeficitW-1:0] keep_sum;
    logic [DeficitW-1:0] charge_sum;
    logic [DeficitW-1:0] top;
    logic [DeficitW-1:0] keep;
    logic [DeficitW-1:0] charge;
    logic                keep_positive;
    logic                charge_positive;
    logic                commit;
    logic                forfeit;
    logic                refill_turn;

    assign quantum = DeficitW'(cls_cfg_i[c].quantum);
    assign charged = deficit_q[c] - DeficitW'(p3_len_q);
    assign keep_sum = deficit_q[c] + quantum;
    assign charge_sum = deficit_q[c] + quantum - DeficitW'(p3_len_q);
    assign keep_positive = $signed(deficit_q[c]) > 0;
    assign charge_positive = $signed(deficit_q[c]) > $signed(DeficitW'(p3_len_q));

    assign refill_turn = turn_move && turn_found && turn_next == ClassW'(c);
    assign top = refill_turn ? quantum : '0;
    assign keep = refill_turn ? keep_sum : deficit_q[c];
    assign charge = refill_turn ? charge_sum : charged;

    assign commit = emit && p3_cls == ClassW'(c);
    assign forfeit = turn_move && turn_q == ClassW'(c) && !p2_has[c] &&
        (commit ? charge_positive : keep_positive);
    assign deficit_next[c] = forfeit ? top : (commit ? charge : keep);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_q <= '0;
      deficit_q <= '0;
    end else begin
      deficit_q <= deficit_next;
      if (turn_move && turn_found) turn_q <= turn_next;
    end
  end

  // P4: COMMIT TO THE SLOT AND QUEUE
  logic [LenW-1:0] p4_len_q;
  grant_desc_t p4_desc_q;
  logic p4_push;
  logic p4_cancel;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p4_valid_q <= 1'b0;
    end else begin
      p4_valid_q <= emit;
    end
  end

  // Eighth products of len x GRANT_INTERVAL (a half of len times a byte of
  // the interval), formed a stage ahead of their sums. Each ends in a short
  // carry chain, because len fans out to every product from one flop.
  localparam int unsigned LenHalfW = LenW / 2;
  localparam int unsigned PieceW = 8;
  localparam int unsigned EighthW = LenHalfW + PieceW;
  localparam int unsigned HalfProductW = LenW + 16;
  logic [1:0][3:0][EighthW-1:0] p4_eighth_q;  // [len half][interval byte]
  logic [31:0] interval_q;  // GRANT_INTERVAL, a cycle late

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      interval_q <= '0;
    end else begin
      interval_q <= rx_cfg_i.grant_interval;
    end
  end

  always_ff @(posedge clk) begin
    for (int h = 0; h < 2; h++) begin
      for (int k = 0; k < 4; k++) begin
        p4_eighth_q[h][k] <= EighthW'(p3_len_q[h*LenHalfW+:LenHalfW]) *
            EighthW'(interval_q[k*PieceW+:PieceW]);
      end
    end
  end

  always_ff @(posedge clk) begin
    p4_slot_q <= p3_slot_q;
    p4_len_q <= p3_len_q;
    p4_desc_q <= '0;
    p4_desc_q.grant_end <= p3_granted_q + OffsetW'(p3_len_q);
    p4_desc_q.flow <= p3_flow_q;
    p4_desc_q.gen <= p3_gen_q;
    p4_desc_q.cls <= p3_cls;
  end

  assign p4_push = p4_valid_q && !slot_kill_i[p4_slot_q];
  assign p4_cancel = p4_valid_q && slot_kill_i[p4_slot_q];
  assign grant_valid_o = p4_valid_q;
  assign grant_slot_o = p4_slot_q;
  assign grant_end_o = p4_desc_q.grant_end;
  assign slot_busy_o = committed | ~ready_q;

  // P5 AND P6: SPACING
  // S = ceil(len x GRANT_INTERVAL / 2^24), as two 14 x 16 products summed
  // from their eighths.
  logic p5_valid_q;
  logic [SlotW-1:0] p5_slot_q;
  logic [HalfProductW-1:0] p5_low_q;  // len x interval[15:0]
  logic [HalfProductW-1:0] p5_high_q;  // len x interval[31:16]
  logic p6_valid_q;
  logic [SlotW-1:0] p6_slot_q;
  logic [StampW-1:0] p6_spacing_q;
  logic p6_short_q;
  logic [ProductW:0] p5_sum;
  logic [ProductW-RateFracW:0] p5_cycles;

  // len x 16 interval bits from its four eighths: low and high half of len
  // times the low and high byte
  function automatic logic [HalfProductW-1:0] half_product(
      logic [EighthW-1:0] low_low, logic [EighthW-1:0] low_high, logic [EighthW-1:0] high_low,
      logic [EighthW-1:0] high_high);
    return HalfProductW'(low_low) + (HalfProductW'(low_high) << PieceW) +
        (HalfProductW'(high_low) << LenHalfW) + (HalfProductW'(high_high) << (LenHalfW + PieceW));
  endfunction

  always_comb begin
    p5_sum = (ProductW + 1)'(p5_low_q) + ((ProductW + 1)'(p5_high_q) << 16) +
        (ProductW + 1)'((1 << RateFracW) - 1);
    p5_cycles = p5_sum[ProductW:RateFracW];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p5_valid_q <= 1'b0;
      p6_valid_q <= 1'b0;
    end else begin
      p5_valid_q <= p4_push;
      p6_valid_q <= p5_valid_q && !slot_kill_i[p5_slot_q];
    end
  end

  always_ff @(posedge clk) begin
    p5_slot_q <= p4_slot_q;
    p5_low_q <= half_product(
        p4_eighth_q[0][0], p4_eighth_q[0][1], p4_eighth_q[1][0], p4_eighth_q[1][1]
    );
    p5_high_q <= half_product(
        p4_eighth_q[0][2], p4_eighth_q[0][3], p4_eighth_q[1][2], p4_eighth_q[1][3]
    );
    p6_slot_q <= p5_slot_q;
    p6_spacing_q <= (StampW'(p5_cycles) > SpacingClamp) ? SpacingClamp : StampW'(p5_cycles);
    p6_short_q <= StampW'(p5_cycles) <= StampW'(ReadyLead);
  end

  // OUTPUT QUEUE
  // Grants wait here for m_axis_grant. A queued grant of a freed slot is
  // dropped at the head; the one offered on the port is no longer ours, and
  // its transfer no longer counts for the slot.
  queue_entry_t [QueueDepth-1:0] queue_q;
  logic [QueueDepth-1:0] queue_cancel_q;
  logic [QueueIdxW-1:0] queue_rd_q;
  logic [QueueIdxW-1:0] queue_wr_q;
  logic queue_empty;
  logic head_cancel;
  logic head_drop;
  logic head_load;
  logic queue_pop;
  logic out_valid_q;
  logic out_stale_q;  // offered grant of a freed slot
  queue_entry_t out_q;
  queue_entry_t head;

  assign queue_empty = (queue_count_q == '0);
  assign head = queue_q[queue_rd_q];
  assign head_cancel = queue_cancel_q[queue_rd_q] || slot_kill_i[head.slot];
  assign head_drop = !queue_empty && head_cancel;
  assign head_load = !queue_empty && !head_cancel && (!out_valid_q || m_axis_grant_tready);
  assign queue_pop = head_drop || head_load;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_rd_q <= '0;
      queue_wr_q <= '0;
      queue_count_q <= '0;
      queue_cancel_q <= '0;
      out_valid_q <= 1'b0;
      out_stale_q <= 1'b0;
    end else begin
      for (int e = 0; e < QueueDepth; e++) begin
        if (slot_kill_i[queue_q[e].slot]) queue_cancel_q[e] <= 1'b1;
      end
      if (p4_push) begin
        queue_wr_q <= queue_wr_q + 1'b1;
        queue_cancel_q[queue_wr_q] <= 1'b0;
      end
      if (queue_pop) queue_rd_q <= queue_rd_q + 1'b1;
      if (p4_push && !queue_pop) queue_count_q <= queue_count_q + 1'b1;
      else if (!p4_push && queue_pop) queue_count_q <= queue_count_q - 1'b1;
      if (head_load) out_valid_q <= 1'b1;
      else if (m_axis_grant_tready) out_valid_q <= 1'b0;
      if (head_load) out_stale_q <= 1'b0;
      else if (slot_kill_i[out_q.slot]) out_stale_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (p4_push) begin
      queue_q[queue_wr_q].desc <= p4_desc_q;
      queue_q[queue_wr_q].slot <= p4_slot_q;
      queue_q[queue_wr_q].len  <= p4_len_q;
    end
    if (head_load) out_q <= head;
  end

  assign m_axis_grant_tvalid = out_valid_q;
  assign m_axis_grant_tdata  = 64'(out_q.desc);

  // SPACING FROM THE TRANSFER
  // A grant's spacing starts in the cycle it leaves on m_axis_grant. A short
  // spacing sets ready there. A longer one takes a cycle to add the transfer
  // time and sets ready ReadyLead cycles before it ends.
  logic sent;
  logic sent_bypass;
  logic sent_short;
  logic sent_valid_q;
  logic [SlotW-1:0] sent_slot_q;
  logic [StampW-1:0] sent_time_q;
  logic [StampW-1:0] sent_lead_q;  // S - ReadyLead
  logic sent_now;
  logic [StampW-1:0] sent_due;

  assign sent = out_valid_q && m_axis_grant_tready && !out_stale_q && !slot_kill_i[out_q.slot];
  assign sent_bypass = p6_valid_q && (p6_slot_q == out_q.slot);
  assign sent_short = sent_bypass ? p6_short_q : short_q[out_q.slot];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_valid_q <= 1'b0;
    end else begin
      sent_valid_q <= sent && !sent_short;
    end
  end

  always_ff @(posedge clk) begin
    sent_slot_q <= out_q.slot;
    sent_time_q <= now_stamp;
    sent_lead_q <= (sent_bypass ? p6_spacing_q : due_q[out_q.slot]) - StampW'(ReadyLead);
  end

  assign sent_now = sent_lead_q <= StampW'(1);
  assign sent_due = (sent_time_q + sent_lead_q) & StampMask;

  // The grant stages write ready without their kill test, because the kill
  // of the same slot below overrides them. This keeps the 64-way kill select
  // out of the decode of every slot.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= '1;
      armed_q <= '0;
    end else begin
      for (int s = 0; s < NumSlots; s++) begin
        if (armed_q[s] && due_q[s] == now_stamp) begin
          ready_q[s] <= 1'b1;
          armed_q[s] <= 1'b0;
        end
      end
      if (p4_valid_q) ready_q[p4_slot_q] <= 1'b0;
      if (sent && sent_short) ready_q[out_q.slot] <= 1'b1;
      if (sent_valid_q) begin
        ready_q[sent_slot_q] <= sent_now;
        armed_q[sent_slot_q] <= !sent_now;
      end
      // A slot freed by RX_TEARDOWN starts over for its next sender. Any
      // other free waits for ready.
      for (int s = 0; s < NumSlots; s++) begin
        if (slot_kill_i[s]) begin
          ready_q[s] <= 1'b1;
          armed_q[s] <= 1'b0;
        end
      end
    end
  end

  // The spacing waits beside the slot until its grant leaves.
  always_ff @(posedge clk) begin
    if (p6_valid_q) begin
      due_q[p6_slot_q]   <= p6_spacing_q;
      short_q[p6_slot_q] <= p6_short_q;
    end
    if (sent_valid_q) due_q[sent_slot_q] <= sent_due;
  end

  // STATISTICS
  // Up to three drops can meet in a cycle. They are counted one per cycle.
  logic [DropCountW-1:0] drop_pending_q;
  logic [DropCountW-1:0] drop_total;

  assign drop_total = drop_pending_q + DropCountW'(drop_valid_i) + DropCountW'(p4_cancel) +
      DropCountW'(head_drop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_pending_q <= '0;
      grant_stat_o   <= '0;
    end else begin
      drop_pending_q <= (drop_total != '0) ? drop_total - 1'b1 : '0;
      grant_stat_o <= '0;
      grant_stat_o.grant_valid <= out_valid_q && m_axis_grant_tready;
      grant_stat_o.cls <= out_q.desc.cls;
      grant_stat_o.len <= out_q.len;
      grant_stat_o.writeoff_valid <= writeoff_valid_i;
      grant_stat_o.writeoff_bytes <= writeoff_bytes_i;
      grant_stat_o.drop_valid <= (drop_total != '0);
    end
  end

  logic unused_pacer;
  assign unused_pacer = ^{now_i[TimeW-1:StampW], glb_cfg_i, cls_cfg_i, p5_sum[RateFracW-1:0]};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_grant_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_grant_tvalid && !m_axis_grant_tready
                   |=> m_axis_grant_tvalid && $stable(
      m_axis_grant_tdata
  ))
  else $error("rcc_grant_pacer: grant changed while offered");

  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) p4_push |->
                   (queue_count_q < QueueCountW'(QueueDepth)) || queue_pop)
  else $error("rcc_grant_pacer: output queue overflow");

  // Length of the choice, from its own MTU and remaining bytes. The check at
  // the commit must not take the MTU of its own cycle, which a write may
  // have lowered since the choice.
  logic [   LenW-1:0] check_mtu_q;
  logic [OffsetW-1:0] check_remaining_q;
  logic [OffsetW-1:0] check_len;

  always_ff @(posedge clk) begin
    check_mtu_q       <= glb_cfg_i.mtu;
    check_remaining_q <= pick_remaining;
  end

  assign check_len = (check_remaining_q < OffsetW'(check_mtu_q)) ? check_remaining_q :
      OffsetW'(check_mtu_q);

  a_grant_length :
  assert property (@(posedge clk) disable iff (!rst_n) emit |->
                   p3_len_q != '0 && OffsetW'(p3_len_q) == check_len)
  else
    $error(
        "rcc_grant_pacer: grant length %0d is not min(MTU %0d, remaining %0d) of its choice",
        p3_len_q,
        check_mtu_q,
        check_remaining_q
    );

  // A slot is chosen and granted only while ready, so one grant of a slot at
  // most is inside the pacer.
  a_pick_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pick |-> ready_q[pick_slot])
  else $error("rcc_grant_pacer: slot chosen before its spacing passed");

  a_grant_ready :
  assert property (@(posedge clk) disable iff (!rst_n) emit |-> ready_q[p3_slot_q])
  else $error("rcc_grant_pacer: second grant of a slot inside the pacer");

  a_sent_once :
  assert property (@(posedge clk) disable iff (!rst_n) sent |-> !ready_q[out_q.slot] &&
                   !armed_q[out_q.slot])
  else $error("rcc_grant_pacer: grant left for a slot with no grant inside");

  // A grant takes its length in tokens, or a bucket full to the depth of its
  // choice. The bucket never falls a whole grant below zero.
  logic [TokenW-1:0] check_cap_q;
  logic signed [BalanceW-1:0] check_len_tokens;
  logic signed [BalanceW-1:0] check_depth;
  logic signed [BalanceW-1:0] check_floor;

  always_ff @(posedge clk) begin
    check_cap_q <= cap_q;
  end

  assign check_len_tokens = BalanceW'(p3_len_q);
  assign check_depth = BalanceW'(check_cap_q);
  assign check_floor = -BalanceW'(1 << LenW);

  a_tokens_cover :
  assert property (@(posedge clk) disable iff (!rst_n) emit |->
                   tokens_q >= check_len_tokens || tokens_q >= check_depth)
  else $error("rcc_grant_pacer: grant beyond the token bucket");

  a_tokens_floor :
  assert property (@(posedge clk) disable iff (!rst_n) tokens_q > check_floor)
  else $error("rcc_grant_pacer: bucket a whole grant below zero");

  a_drop_counter :
  assert property (@(posedge clk) disable iff (!rst_n) drop_total < DropCountW'(15))
  else $error("rcc_grant_pacer: drop counter saturated");
`endif

endmodule
