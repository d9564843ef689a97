// Ingress event queue and the issue window in front of the feedback pipeline.
module rcc_ingress_window
  import rcc_pkg::*;
#(
    parameter rcc_cfg_t Cfg   = RccCfgFull,
    parameter type      evt_t = rcc_fb_evt_t
) (
    input logic clk,
    input logic rst_n,

    // New events, one per cycle
    input  logic                                                    push_i,
    input  evt_t                                                    push_evt_i,
    input  logic [                                    CtxBanks-1:0] push_bank_i,  // one-hot
    output logic                                                    room_o,
    output logic [$clog2(Cfg.fbq_depth + Cfg.issue_window + 1)-1:0] count_o,

    // Issue to the feedback pipeline
    input  logic [CtxBanks-1:0] bank_block_i,
    output logic                issue_valid_o,
    output evt_t                issue_evt_o,
    output logic [CtxBanks-1:0] issue_bank_o
);

  // SIZES
  localparam int unsigned Window = Cfg.issue_window;
  localparam int unsigned Depth = Cfg.fbq_depth + Cfg.issue_window;
  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned SlotW = $clog2(Depth);

  if (Window < 3 || Cfg.fbq_depth < 1) begin : g_bad_window
    $error("rcc_ingress_window: issue_window must be at least 3 and fbq_depth at least 1");
  end

  // QUEUE STATE
  // Entries stay in the slot they were written to. An age matrix gives
  // their order and a same-flow matrix the older entries of each flow, so
  // neither an issue nor a push moves any event. Only the bank blocks from
  // the context store and the push itself arrive late in the cycle, and
  // both drive no more than the valid bits and the issue mux.
  evt_t                queue_evt [Depth];
  logic [CtxBanks-1:0] queue_bank[Depth];  // one-hot
  logic [   Depth-1:0] older_q   [Depth];  // entries older than each slot
  logic [   Depth-1:0] same_q    [Depth];  // older entries of the same flow
  logic [   Depth-1:0] valid_q;
  logic [  CountW-1:0] count_q;
  logic [   Depth-1:0] in_window;
  logic [   Depth-1:0] waiting;
  logic [   Depth-1:0] eligible;
  logic [   Depth-1:0] issue_hot;
  logic [   Depth-1:0] free_hot;

  assign room_o  = count_q < CountW'(Depth);
  assign count_o = count_q;

  // ELIGIBILITY
  // Only the oldest Window entries may issue, and none with an older entry
  // of its flow still queued.
  always_comb begin
    for (int slot = 0; slot < Depth; slot++) begin
      in_window[slot] = valid_q[slot] && $countones(older_q[slot] & valid_q) < Window;
      waiting[slot]   = in_window[slot];
      if (|(same_q[slot] & valid_q)) begin
        waiting[slot] = 1'b0;
      end
      eligible[slot] = waiting[slot] && !(|(queue_bank[slot] & bank_block_i));
    end
  end

  // ISSUE CHOICE
  // The oldest eligible entry, picked by AND-OR.
  always_comb begin
    for (int slot = 0; slot < Depth; slot++) begin
      issue_hot[slot] = eligible[slot] && !(|(older_q[slot] & eligible));
    end
  end

  always_comb begin
    logic [$bits(evt_t)-1:0] evt_bits;
    evt_bits     = '0;
    issue_bank_o = '0;
    for (int slot = 0; slot < Depth; slot++) begin
      evt_bits     = evt_bits | ({$bits(evt_t) {issue_hot[slot]}} & queue_evt[slot]);
      issue_bank_o = issue_bank_o | ({CtxBanks{issue_hot[slot]}} & queue_bank[slot]);
    end
    issue_evt_o = evt_t'(evt_bits);
  end

  assign issue_valid_o = |eligible;

  // FREE SLOT
  // The lowest slot not in use takes the next push. It is chosen from flops,
  // and a slot freed by this cycle's issue is reused from the next cycle.
  always_comb begin
    free_hot = '0;
    for (int slot = Depth - 1; slot >= 0; slot--) begin
      if (!valid_q[slot]) begin
        free_hot = Depth'(1) << slot;
      end
    end
  end

  // OCCUPANCY
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      count_q <= '0;
    end else begin
      valid_q <= (valid_q & ~issue_hot) | (push_i ? free_hot : '0);
      count_q <= count_q - CountW'(issue_valid_o) + CountW'(push_i);
    end
  end

  // WRITE
  // The free slot takes the offered event in every cycle, which is harmless
  // while its valid bit stays low, so the late push only sets that bit.
  logic [Depth-1:0] push_same;

  always_comb begin
    for (int slot = 0; slot < Depth; slot++) begin
      push_same[slot] = queue_evt[slot].flow == push_evt_i.flow;
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < Depth; slot++) begin
      if (free_hot[slot]) begin
        queue_evt[slot]  <= push_evt_i;
        queue_bank[slot] <= push_bank_i;
      end
    end
  end

  // ORDER
  // A new entry is younger than every slot in use. Its own column is
  // cleared in every row, since no later entry can be younger.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < Depth; slot++) begin
        older_q[slot] <= '0;
        same_q[slot]  <= '0;
      end
    end else begin
      for (int slot = 0; slot < Depth; slot++) begin
        if (free_hot[slot]) begin
          older_q[slot] <= ~free_hot;
          same_q[slot]  <= push_same & ~free_hot;
        end else begin
          older_q[slot] <= older_q[slot] & ~free_hot;
          same_q[slot]  <= same_q[slot] & ~free_hot;
        end
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Push number of every entry, and per flow the number of its last issue
  // (zero: none since reset). The checks below take the order from these
  // numbers, not from the matrices.
  localparam int unsigned FlowSpace = 2 ** FlowIdW;
  longint unsigned             push_number_q;
  longint unsigned             queue_tag     [    Depth];
  longint unsigned             last_tag      [FlowSpace];
  logic            [SlotW-1:0] issue_slot;

  always_comb begin
    issue_slot = '0;
    for (int slot = 0; slot < Depth; slot++) begin
      if (issue_hot[slot]) begin
        issue_slot = SlotW'(slot);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_number_q <= 0;
      for (int slot = 0; slot < Depth; slot++) begin
        queue_tag[slot] <= 0;
      end
      for (int f = 0; f < FlowSpace; f++) begin
        last_tag[f] <= 0;
      end
    end else begin
      if (push_i) begin
        push_number_q <= push_number_q + 1;
      end
      for (int slot = 0; slot < Depth; slot++) begin
        if (push_i && free_hot[slot]) begin
          queue_tag[slot] <= push_number_q + 1;
        end
      end

      // Issue order per flow
      if (issue_valid_o) begin
        if (last_tag[issue_evt_o.flow] != 0) begin
          assert (queue_tag[issue_slot] > last_tag[issue_evt_o.flow])
          else $error("rcc_ingress_window: flow %0d issued out of order", issue_evt_o.flow);
        end
        last_tag[issue_evt_o.flow] <= queue_tag[issue_slot];
      end
    end
  end

  // Issue rules: one entry, from the oldest Window, the oldest that may go
  assert property (@(posedge clk) disable iff (!rst_n)
      push_i |-> push_bank_i == CtxBanks'(1) << bank_of(
      push_evt_i.flow
  ));
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(issue_hot));
  assert property (@(posedge clk) disable iff (!rst_n) issue_valid_o |-> !bank_block_i[bank_of(
      issue_evt_o.flow
  )]);
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_valid_o |-> issue_bank_o == CtxBanks'(1) << bank_of(
      issue_evt_o.flow
  ));

  for (genvar slot = 0; slot < Depth; slot++) begin : g_slot_check
    int unsigned ahead;
    logic        order_want;
    logic        older_eligible;

    always_comb begin
      ahead          = 0;
      order_want     = 1'b0;
      older_eligible = 1'b0;
      for (int o = 0; o < Depth; o++) begin
        if (o != slot && valid_q[o] && queue_tag[o] < queue_tag[slot]) begin
          ahead++;
          if (queue_evt[o].flow == queue_evt[slot].flow) begin
            order_want = 1'b1;
          end
          if (eligible[o]) begin
            older_eligible = 1'b1;
          end
        end
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n)
        valid_q[slot] |-> in_window[slot] == (ahead < Window) &&
        waiting[slot] == (in_window[slot] && !order_want) &&
        queue_bank[slot] == CtxBanks'(1) << bank_of(
        queue_evt[slot].flow
    ));

    assert property (@(posedge clk) disable iff (!rst_n)
        issue_hot[slot] |-> valid_q[slot] && !older_eligible);
  end

  // Events of one flow on consecutive cycles
  c_same_flow_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n)
      issue_valid_o ##1 issue_valid_o && issue_evt_o.flow == $past(
      issue_evt_o.flow
  ));

  // Queue bounds
  assert property (@(posedge clk) disable iff (!rst_n) count_q == CountW'($countones(valid_q)));
  assert property (@(posedge clk) disable iff (!rst_n) push_i |-> count_q < CountW'(Depth));
`endif

endmodule
