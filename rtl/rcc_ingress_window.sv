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
  // One age-ordered array. Slot 0 is the oldest event, and only the first
  // Window slots may issue. Each entry keeps its bank one-hot and its flow
  // matches against the older entries in flops, so only the bank blocks
  // from the context store feed the issue choice.
  evt_t                queue_evt   [Depth];
  logic [CtxBanks-1:0] queue_bank  [Depth];  // one-hot
  logic [   Depth-1:0] same_q      [Depth];  // same flow as the older entry in each slot
  logic [  CountW-1:0] count_q;
  logic [  Window-1:0] entry_valid;
  logic [  Window-1:0] order_hold;
  logic [  Window-1:0] waiting;
  logic [  Window-1:0] blocked;
  logic [  Window-1:0] eligible;
  logic [   SlotW-1:0] issue_slot;
  logic [   Depth-1:0] issue_hot;
  logic [  CountW-1:0] write_slot;

  assign room_o  = count_q < CountW'(Depth);
  assign count_o = count_q;

  // ELIGIBILITY
  always_comb begin
    for (int p = 0; p < Window; p++) begin
      entry_valid[p] = CountW'(p) < count_q;
      order_hold[p]  = 1'b0;
      for (int o = 0; o < p; o++) begin
        if (same_q[p][o]) begin
          order_hold[p] = 1'b1;
        end
      end
      waiting[p]  = entry_valid[p] && !order_hold[p];
      blocked[p]  = |(queue_bank[p] & bank_block_i);
      eligible[p] = waiting[p] && !blocked[p];
    end
  end

  // ISSUE CHOICE
  always_comb begin
    issue_valid_o = 1'b0;
    issue_slot    = '0;
    issue_hot     = '0;
    issue_evt_o   = queue_evt[0];
    for (int p = Window - 1; p >= 0; p--) begin
      if (eligible[p]) begin
        issue_valid_o = 1'b1;
        issue_slot    = SlotW'(p);
        issue_hot     = Depth'(1) << p;
        issue_evt_o   = queue_evt[p];
      end
    end
  end

  assign write_slot = count_q - CountW'(issue_valid_o);

  // Bank of the issued event, one-hot
  always_comb begin
    issue_bank_o = '0;
    for (int p = 0; p < Window; p++) begin
      if (issue_hot[p]) begin
        issue_bank_o = queue_bank[p];
      end
    end
  end

  // OCCUPANCY
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else begin
      count_q <= write_slot + CountW'(push_i);
    end
  end

  // FLOW MATCHES
  logic [Depth-1:0] push_same;

  always_comb begin
    for (int j = 0; j < Depth; j++) begin
      push_same[j] = queue_evt[j].flow == push_evt_i.flow;
    end
  end

  // SHIFT AND WRITE
  // Entries behind the issued one move up a slot, and a new one lands
  // after the last valid slot. The match columns move with the entries.
  function automatic int source(int index, logic shift, int from);
    return (shift && index >= from && index + 1 < Depth) ? index + 1 : index;
  endfunction

  always_ff @(posedge clk) begin
    for (int p = 0; p < Depth; p++) begin
      if (push_i && CountW'(p) == write_slot) begin
        queue_evt[p]  <= push_evt_i;
        queue_bank[p] <= CtxBanks'(1) << bank_of(push_evt_i.flow);
      end else if (issue_valid_o && SlotW'(p) >= issue_slot) begin
        queue_evt[p]  <= queue_evt[(p+1<Depth)?p+1 : p];
        queue_bank[p] <= queue_bank[(p+1<Depth)?p+1 : p];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < Depth; p++) begin
        same_q[p] <= '0;
      end
    end else begin
      for (int p = 0; p < Depth; p++) begin
        if (push_i && CountW'(p) == write_slot) begin
          for (int o = 0; o < Depth; o++) begin
            same_q[p][o] <= (o < p) && push_same[source(o, issue_valid_o, int'(issue_slot))];
          end
        end else begin
          for (int o = 0; o < Depth; o++) begin
            same_q[p][o] <= (o < p) && same_q[source(p, issue_valid_o, int'(issue_slot))][
                source(o, issue_valid_o, int'(issue_slot))];
          end
        end
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Push number of every entry, moved with the entry, and per flow the
  // number of its last issue (zero: none since reset)
  localparam int unsigned FlowSpace = 2 ** FlowIdW;
  longint unsigned push_number_q;
  longint unsigned queue_tag     [    Depth];
  longint unsigned last_tag      [FlowSpace];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_number_q <= 0;
      for (int p = 0; p < Depth; p++) begin
        queue_tag[p] <= 0;
      end
      for (int f = 0; f < FlowSpace; f++) begin
        last_tag[f] <= 0;
      end
    end else begin
      if (push_i) begin
        push_number_q <= push_number_q + 1;
      end
      for (int p = 0; p < Depth; p++) begin
        if (push_i && CountW'(p) == write_slot) begin
          queue_tag[p] <= push_number_q + 1;
        end else if (issue_valid_o && SlotW'(p) >= issue_slot) begin
          queue_tag[p] <= queue_tag[(p+1<Depth)?p+1 : p];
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

  // Issue rules
  assert property (@(posedge clk) disable iff (!rst_n) issue_valid_o |-> !bank_block_i[bank_of(
      issue_evt_o.flow
  )]);
  for (genvar p = 1; p < Window; p++) begin : g_order_check
    for (genvar o = 0; o < p; o++) begin : g_older
      assert property (@(posedge clk) disable iff (!rst_n)
          issue_valid_o && issue_slot == SlotW'(p) |-> queue_evt[o].flow != queue_evt[p].flow);
    end
  end

  // Events of one flow on consecutive cycles
  c_same_flow_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n)
      issue_valid_o ##1 issue_valid_o && issue_evt_o.flow == $past(
      issue_evt_o.flow
  ));

  // The kept matches against the flows themselves
  for (genvar p = 0; p < Window; p++) begin : g_match_check
    logic order_want;

    always_comb begin
      order_want = 1'b0;
      for (int o = 0; o < p; o++) begin
        if (queue_evt[o].flow == queue_evt[p].flow) begin
          order_want = 1'b1;
        end
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n)
        entry_valid[p] |-> order_hold[p] == order_want &&
        queue_bank[p] == CtxBanks'(1) << bank_of(
        queue_evt[p].flow
    ));
  end

  // Queue bounds
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= CountW'(Depth));
  assert property (@(posedge clk) disable iff (!rst_n) push_i |-> count_q < CountW'(Depth));
`endif

endmodule
