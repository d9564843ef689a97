// Transmit arbiter: deficit round-robin over classes, transmit pipeline and decision output.
module rcc_tx_arbiter
  import rcc_pkg::*;
#(
    parameter rcc_cfg_t Cfg = RccCfgFull,
    parameter type fb_ctx_t = rcc_fb_ctx_t,
    parameter type tx_ctx_t = rcc_tx_ctx_t,
    parameter type done_t = rcc_tx_done_t,
    parameter type beat_t = rcc_tx_beat_t,
    parameter int unsigned ChooseLatency = 5
) (
    input logic clk,
    input logic rst_n,

    input rcc_glb_cfg_t                     glb_cfg_i,
    input rcc_cls_cfg_t [NumClassesMax-1:0] cls_cfg_i,
    input logic         [        TimeW-1:0] now_i,

    // Pacer
    input  logic  [NumClassesMax-1:0] cls_ready_i,
    input  logic  [NumClassesMax-1:0] cls_listed_i,
    output logic  [     CtxBanks-1:0] bank_ok_o,
    output logic                      pop_wait_o,
    output logic                      pop_valid_o,
    output logic  [       ClassW-1:0] pop_cls_o,
    input  logic  [      FlowIdW-1:0] pop_flow_i,
    output logic                      done_valid_o,
    output done_t                     done_o,

    // Context store
    input  logic    [CtxBanks-1:0]      fb_bank_hold_i,
    output logic                        tx_rd_valid_o,
    output logic    [ FlowIdW-1:0]      tx_rd_flow_o,
    input  logic                        tx_rd_data_valid_i,
    input  fb_ctx_t                     tx_rd_fb_i,
    input  tx_ctx_t                     tx_rd_tx_i,
    output logic                        tx_wr_valid_o,
    output logic    [ FlowIdW-1:0]      tx_wr_flow_o,
    output tx_ctx_t                     tx_wr_data_o,
    input  logic    [CtxBanks-1:0][2:0] tx_wbuf_free_i,

    // Path selector
    output logic                      choose_valid_o,
    output logic        [DestIdW-1:0] choose_dest_o,
    output logic        [  PathW-1:0] choose_cur_o,
    output rcc_policy_e               choose_policy_o,
    output logic                      choose_gap_o,
    input  logic                      choose_valid_i,
    input  logic        [  PathW-1:0] choose_path_i,
    input  logic                      choose_none_i,
    input  logic                      probe_dec_valid_i,
    output logic                      probe_dec_ready_o,
    input  logic        [DestIdW-1:0] probe_dec_dest_i,
    input  logic        [  PathW-1:0] probe_dec_path_i,

    // Timer unit
    output logic               timer_req_valid_o,
    input  logic               timer_req_ready_i,
    output logic [FlowIdW-1:0] timer_req_flow_o,
    output logic [ StampW-1:0] timer_req_deadline_o,

    // Decisions, two slots per beat
    output logic [$bits(beat_t)-1:0] m_axis_tx_tdata,
    output logic                     m_axis_tx_tvalid,
    input  logic                     m_axis_tx_tready,

    output logic          unreach_o,
    output rcc_dec_stat_t dec_stat_o
);

  localparam int unsigned QueueDepth = Cfg.dec_queue_depth;
  localparam int unsigned QueueCountW = $clog2(QueueDepth + 1);
  localparam int unsigned DeficitW = 20;  // signed, quantum plus refunds in flight
  localparam int unsigned TurnPatience = 8;  // cycles a listed class may stall others
  localparam int unsigned PatienceW = $clog2(TurnPatience + 1);

  // PIPELINE
  logic                                        active_q;
  logic          [         LenW-1:0]           debit_q;  // MTU debited per pop
  logic                                        room;
  logic          [  QueueCountW-1:0]           queue_count;
  logic          [NumClassesMax-1:0][LenW-1:0] refund;  // zero for a class without one
  logic                                        push_valid;
  rcc_decision_t                               push_dec;

  rcc_tx_pipe #(
      .Cfg          (Cfg),
      .fb_ctx_t     (fb_ctx_t),
      .tx_ctx_t     (tx_ctx_t),
      .done_t       (done_t),
      .dec_t        (rcc_decision_t),
      .ChooseLatency(ChooseLatency)
  ) u_pipe (
      .clk                 (clk),
      .rst_n               (rst_n),
      .glb_cfg_i           (glb_cfg_i),
      .cls_cfg_i           (cls_cfg_i),
      .now_i               (now_i),
      .pop_valid_i         (pop_valid_o),
      .pop_cls_i           (pop_cls_o),
      .pop_flow_i          (pop_flow_i),
      .pop_debit_i         (debit_q),
      .fb_bank_hold_i      (fb_bank_hold_i),
      .tx_wbuf_free_i      (tx_wbuf_free_i),
      .bank_ok_o           (bank_ok_o),
      .queue_count_i       (queue_count),
      .room_o              (room),
      .tx_rd_valid_o       (tx_rd_valid_o),
      .tx_rd_flow_o        (tx_rd_flow_o),
      .tx_rd_data_valid_i  (tx_rd_data_valid_i),
      .tx_rd_fb_i          (tx_rd_fb_i),
      .tx_rd_tx_i          (tx_rd_tx_i),
      .tx_wr_valid_o       (tx_wr_valid_o),
      .tx_wr_flow_o        (tx_wr_flow_o),
      .tx_wr_data_o        (tx_wr_data_o),
      .refund_o            (refund),
      .choose_valid_o      (choose_valid_o),
      .choose_dest_o       (choose_dest_o),
      .choose_cur_o        (choose_cur_o),
      .choose_policy_o     (choose_policy_o),
      .choose_gap_o        (choose_gap_o),
      .choose_valid_i      (choose_valid_i),
      .choose_path_i       (choose_path_i),
      .choose_none_i       (choose_none_i),
      .probe_dec_valid_i   (probe_dec_valid_i),
      .probe_dec_ready_o   (probe_dec_ready_o),
      .probe_dec_dest_i    (probe_dec_dest_i),
      .probe_dec_path_i    (probe_dec_path_i),
      .timer_req_valid_o   (timer_req_valid_o),
      .timer_req_ready_i   (timer_req_ready_i),
      .timer_req_flow_o    (timer_req_flow_o),
      .timer_req_deadline_o(timer_req_deadline_o),
      .push_valid_o        (push_valid),
      .push_dec_o          (push_dec),
      .done_valid_o        (done_valid_o),
      .done_o              (done_o),
      .unreach_o           (unreach_o),
      .dec_stat_o          (dec_stat_o)
  );

  // Pops start the cycle after reset ends
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // CLASS ROUND ROBIN
  // The class holding the turn is served while its deficit is positive. A
  // pop is debited one MTU at once, and a data decision is refunded the
  // unused part when the pass ends. A pass without one is not refunded, so
  // that passes without decisions cannot keep the turn. A turn overshoots
  // by at most one MTU plus the refunds still in flight, and a class with
  // quantum >= MTU is served in every round.
  // When the turn moves, it goes in the same cycle to the next listed class
  // whose deficit plus quantum is positive. Listed classes passed over on
  // the way get their quantum too.
  //
  // A class with flows listed can lack a poppable head for a few cycles (a
  // stripe waiting on its link read, a head in a bank that is not ok, pacer
  // hold). It keeps the turn and its deficit meanwhile, because passing the
  // turn would cost it the rest of its quantum and flatten the shares. The
  // wait is cut after TurnPatience cycles in which another class could pop.
  //
  // The popped class is chosen from flops and the listed bits alone. The
  // ready bits come late from the ready lists, so they only gate the pop of
  // the chosen class at the end of the cycle. Once the patience has run out
  // the turn moves on, even if its holder has become ready in that cycle.
  logic [NumClassesMax-1:0][DeficitW-1:0] deficit_q;  // refunds of this cycle not yet added
  logic [NumClassesMax-1:0][DeficitW-1:0] quantum_q;
  logic [NumClassesMax-1:0][DeficitW-1:0] quantum_two_q;  // 2 x quantum
  logic [NumClassesMax-1:0][DeficitW-1:0] top_debit_q;  // quantum - MTU
  logic [NumClassesMax-1:0][DeficitW-1:0] top_two_debit_q;  // 2 x quantum - MTU
  logic [NumClassesMax-1:0]               positive_q;
  logic [NumClassesMax-1:0]               refill_q;
  logic [       ClassW-1:0]               turn_q;
  logic [NumClassesMax-1:0][DeficitW-1:0] deficit;
  logic [NumClassesMax-1:0][DeficitW-1:0] deficit_next;
  logic [NumClassesMax-1:0]               candidate;
  logic [NumClassesMax-1:0]               passed;
  logic [NumClassesMax-1:0]               first;
  logic [NumClassesMax-1:0]               topped;
  logic [NumClassesMax-1:0]               drained;
  logic [NumClassesMax-1:0]               debited;
  logic [NumClassesMax-1:0]               positive_next;
  logic [NumClassesMax-1:0]               refill_next;
  logic                                   hold_turn;
  logic                                   others_ready;
  logic                                   impatient;
  logic [    PatienceW-1:0]               patience_q;
  logic                                   found;
  logic [       ClassW-1:0]               next_cls;
  logic                                   advance;
  logic                                   pick_valid;

  function automatic logic above_zero(logic [DeficitW-1:0] value);
    return !value[DeficitW-1] && (value != '0);
  endfunction

  // Deficits
  // Every outcome of this cycle's turn and pop is summed from flops, and the
  // decisions, which settle late, only select among the sums and their
  // tests. A refund is added in the cycle it lands and seen by the pick a
  // cycle later. A class that runs dry drops what it had, and one that the
  // turn drains and tops in one cycle (the turn comes back to it) starts
  // again from its quantum.
  //
  // The refund comes from a flop for each class, and every sum that takes it
  // is one carry-save row and one add.
  logic [NumClassesMax-1:0][DeficitW-1:0] sum_top;
  logic [NumClassesMax-1:0][DeficitW-1:0] sum_top_two;
  logic [NumClassesMax-1:0][DeficitW-1:0] sum_debit;
  logic [NumClassesMax-1:0][DeficitW-1:0] sum_top_debit;
  logic [NumClassesMax-1:0][DeficitW-1:0] sum_top_two_debit;
  logic [     DeficitW-1:0]               debit_neg_q;  // -MTU

  function automatic logic [DeficitW-1:0] add_three(logic [DeficitW-1:0] a, logic [DeficitW-1:0] b,
                                                    logic [DeficitW-1:0] c);
    logic [DeficitW-1:0] sum_bits;
    logic [DeficitW-1:0] carry_bits;
    sum_bits   = a ^ b ^ c;
    carry_bits = ((a & b) | (a & c) | (b & c)) << 1;
    return sum_bits + carry_bits;
  endfunction

  always_comb begin
    for (int k = 0; k < NumClassesMax; k++) begin
      logic [DeficitW-1:0] back;
      back                 = DeficitW'(refund[k]);
      deficit[k]           = deficit_q[k] + back;
      sum_top[k]           = add_three(deficit_q[k], back, quantum_q[k]);
      sum_top_two[k]       = add_three(deficit_q[k], back, quantum_two_q[k]);
      sum_debit[k]         = add_three(deficit_q[k], back, debit_neg_q);
      sum_top_debit[k]     = add_three(deficit_q[k], back, top_debit_q[k]);
      sum_top_two_debit[k] = add_three(deficit_q[k], back, top_two_debit_q[k]);
    end
  end

  always_comb begin
    for (int k = 0; k < NumClassesMax; k++) begin
      unique case ({
        drained[k], topped[k], debited[k]
      })
        3'b000: begin
          deficit_next[k]  = deficit[k];
          positive_next[k] = above_zero(deficit[k]);
          refill_next[k]   = above_zero(sum_top[k]);
        end
        3'b001: begin
          deficit_next[k]  = sum_debit[k];
          positive_next[k] = above_zero(sum_debit[k]);
          refill_next[k]   = above_zero(sum_top_debit[k]);
        end
        3'b010: begin
          deficit_next[k]  = sum_top[k];
          positive_next[k] = above_zero(sum_top[k]);
          refill_next[k]   = above_zero(sum_top_two[k]);
        end
        3'b011: begin
          deficit_next[k]  = sum_top_debit[k];
          positive_next[k] = above_zero(sum_top_debit[k]);
          refill_next[k]   = above_zero(sum_top_two_debit[k]);
        end
        3'b100: begin
          deficit_next[k]  = '0;
          positive_next[k] = 1'b0;
          refill_next[k]   = above_zero(quantum_q[k]);
        end
        3'b101: begin
          deficit_next[k]  = debit_neg_q;
          positive_next[k] = 1'b0;
          refill_next[k]   = above_zero(top_debit_q[k]);
        end
        3'b110: begin
          deficit_next[k]  = quantum_q[k];
          positive_next[k] = above_zero(quantum_q[k]);
          refill_next[k]   = above_zero(quantum_two_q[k]);
        end
        default: begin
          deficit_next[k]  = top_debit_q[k];
          positive_next[k] = above_zero(top_debit_q[k]);
          refill_next[k]   = above_zero(top_two_debit_q[k]);
        end
      endcase
    end
  end

  // Classes strictly after the turn and before class k, in round-robin order
  logic [NumClassesMax-1:0][NumClassesMax-1:0] ahead_of;

  always_comb begin
    for (int k = 0; k < NumClassesMax; k++) begin
      for (int j = 0; j < NumClassesMax; j++) begin
        logic [ClassW-1:0] rank_k;
        logic [ClassW-1:0] rank_j;
        rank_k = ClassW'(k) - turn_q - ClassW'(1);
        rank_j = ClassW'(j) - turn_q - ClassW'(1);
        ahead_of[k][j] = rank_j < rank_k;
      end
    end
  end

  // Turn and pop
  always_comb begin
    candidate = cls_listed_i & refill_q;
    impatient = patience_q == PatienceW'(TurnPatience);
    hold_turn = cls_listed_i[turn_q] && positive_q[turn_q] && !impatient;
    others_ready = (cls_ready_i & ~(NumClassesMax'(1) << turn_q)) != '0;

    next_cls = '0;
    for (int k = 0; k < NumClassesMax; k++) begin
      first[k]  = candidate[k] && !(|(candidate & ahead_of[k]));
      passed[k] = cls_listed_i[k] && !candidate[k] && !(|(candidate & ahead_of[k]));
      next_cls  = next_cls | (first[k] ? ClassW'(k) : '0);
    end
    found       = |candidate;

    advance     = active_q && room && !hold_turn;
    pick_valid  = active_q && room && (hold_turn || found);
    pop_cls_o   = hold_turn ? turn_q : next_cls;
    pop_valid_o = pick_valid && cls_ready_i[pop_cls_o];

    topped      = '0;
    drained     = '0;
    debited     = '0;
    if (advance) begin
      topped = passed | first;
      // The class ran dry during its turn, or kept others waiting too long:
      // what it had left is dropped
      drained[turn_q] = positive_q[turn_q];
    end
    if (pop_valid_o) begin
      debited[pop_cls_o] = 1'b1;
    end
  end

  // Quantum and MTU are copied into flops, so a register write takes effect
  // a cycle later. Their sums are copied in the same cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quantum_q       <= '0;
      quantum_two_q   <= '0;
      top_debit_q     <= '0;
      top_two_debit_q <= '0;
      debit_q         <= '0;
      debit_neg_q     <= '0;
      deficit_q       <= '0;
      positive_q      <= '0;
      refill_q        <= '0;
      turn_q          <= '0;
      patience_q      <= '0;
    end else begin
      for (int k = 0; k < NumClassesMax; k++) begin
        quantum_q[k]       <= DeficitW'(cls_cfg_i[k].quantum);
        quantum_two_q[k]   <= DeficitW'(cls_cfg_i[k].quantum) << 1;
        top_debit_q[k]     <= DeficitW'(cls_cfg_i[k].quantum) - DeficitW'(glb_cfg_i.mtu);
        top_two_debit_q[k] <= (DeficitW'(cls_cfg_i[k].quantum) << 1) - DeficitW'(glb_cfg_i.mtu);
      end
      debit_q     <= glb_cfg_i.mtu;
      debit_neg_q <= -DeficitW'(glb_cfg_i.mtu);
      deficit_q   <= deficit_next;
      positive_q  <= positive_next;
      refill_q    <= refill_next;
      if (advance && found) begin
        turn_q <= next_cls;
      end
      if (pop_valid_o || advance) begin
        patience_q <= '0;
      end else if (active_q && room && hold_turn && others_ready) begin
        patience_q <= patience_q + PatienceW'(1);
      end
    end
  end

  // Due flows listed and room for their decisions, but no pop
  logic pop_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_wait_q <= 1'b0;
    end else begin
      pop_wait_q <= active_q && room && !pop_valid_o && cls_listed_i != '0;
    end
  end

  assign pop_wait_o = pop_wait_q;

  // DECISION QUEUE AND OUTPUT BEAT
  logic          out_valid;
  logic          out_pair;
  rcc_decision_t out_first;
  rcc_decision_t out_second;
  beat_t         beat;

  rcc_dec_queue #(
      .entry_t(rcc_decision_t),
      .Depth  (QueueDepth)
  ) u_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_i      (push_valid),
      .data_i      (push_dec),
      .count_o     (queue_count),
      .out_valid_o (out_valid),
      .out_pair_o  (out_pair),
      .out_ready_i (m_axis_tx_tready),
      .out_first_o (out_first),
      .out_second_o(out_second)
  );

  always_comb begin
    beat = '0;
    if (out_valid) begin
      beat.slot0       = out_first;
      beat.slot0.valid = 1'b1;
      if (out_pair) begin
        beat.slot1       = out_second;
        beat.slot1.valid = 1'b1;
      end
    end
  end

  assign m_axis_tx_tdata  = beat;
  assign m_axis_tx_tvalid = out_valid;


`ifndef SYNTHESIS
  // ASSERTIONS
  logic [     CtxBankW-1:0] pop_bank;
  logic [$bits(beat_t)-1:0] tdata_q;

  assign pop_bank = bank_of(pop_flow_i);

  always_ff @(posedge clk) begin
    tdata_q <= m_axis_tx_tdata;
  end

  a_pop_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid_o |-> cls_ready_i[pop_cls_o]);

  a_pop_bank_ok :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid_o |-> bank_ok_o[pop_bank]);

  a_tx_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tx_tvalid && !m_axis_tx_tready |=> m_axis_tx_tvalid && m_axis_tx_tdata == tdata_q);

  // A class is popped only while its deficit, with its quantum when the turn
  // moves to it, is positive
  a_pop_deficit :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid_o |-> hold_turn || refill_q[pop_cls_o]);

  // A ready class always has flows listed
  a_ready_listed :
  assert property (@(posedge clk) disable iff (!rst_n) (cls_ready_i & ~cls_listed_i) == '0);

  // The turn is held for a class that cannot pop only a bounded time
  a_patience :
  assert property (@(posedge clk) disable iff (!rst_n) patience_q <= PatienceW'(TurnPatience));
`endif

endmodule
