// Proof harness of rcc_ingress_window, with one tracked event of arbitrary flow, value and place.
module rcc_ingress_window_formal
  import rcc_pkg::*;
#(
    parameter int unsigned QueueDepth = 1,
    parameter int unsigned Window     = 3,
    parameter int unsigned FlowW      = 2,
    parameter int unsigned TagW       = 2,
    parameter int unsigned BankW      = 2
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       push_i,
    input  logic [          FlowW-1:0] push_flow_i,
    input  logic [           TagW-1:0] push_tag_i,
    input  logic [          BankW-1:0] push_bank_i,
    input  logic                       mark_i,         // track the event pushed this cycle
    output logic                       room_o,
    output logic [$clog2(QueueDepth+Window+1)-1:0] count_o,
    input  logic [     (1<<BankW)-1:0] bank_block_i,
    output logic                       issue_valid_o,
    output logic [          FlowW-1:0] issue_flow_o,
    output logic [           TagW-1:0] issue_tag_o,
    output logic [       CtxBanks-1:0] issue_bank_o
);

  localparam int unsigned Depth = QueueDepth + Window;
  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned Flows = 1 << FlowW;
  localparam int unsigned Banks = 1 << BankW;

  typedef struct packed {
    logic [FlowW-1:0] flow;
    logic [TagW-1:0]  tag;
  } evt_t;

  function automatic rcc_cfg_t window_cfg();
    rcc_cfg_t cfg;
    cfg              = RccCfgFull;
    cfg.fbq_depth    = QueueDepth;
    cfg.issue_window = Window;
    return cfg;
  endfunction

  localparam rcc_cfg_t Cfg = window_cfg();

  // Banks beyond the first Banks stay unused, which keeps the proof small
  evt_t                push_evt;
  evt_t                issue_evt;
  logic [CtxBanks-1:0] push_bank;
  logic [CtxBanks-1:0] bank_block;

  assign push_bank  = CtxBanks'(1) << push_bank_i;
  assign bank_block = CtxBanks'(bank_block_i);

  assign push_evt.flow = push_flow_i;
  assign push_evt.tag  = push_tag_i;
  assign issue_flow_o  = issue_evt.flow;
  assign issue_tag_o   = issue_evt.tag;

  rcc_ingress_window #(
      .Cfg  (Cfg),
      .evt_t(evt_t)
  ) u_window (
      .clk          (clk),
      .rst_n        (rst_n),
      .push_i       (push_i),
      .push_evt_i   (push_evt),
      .push_bank_i  (push_bank),
      .room_o       (room_o),
      .count_o      (count_o),
      .bank_block_i (bank_block),
      .issue_valid_o(issue_valid_o),
      .issue_evt_o  (issue_evt),
      .issue_bank_o (issue_bank_o)
  );

  // REFERENCE COUNTS
  // Events queued per flow and in all
  logic [Flows-1:0][CountW-1:0] flow_held_q;
  logic [          CountW-1:0] held_q;
  logic [          CountW-1:0] ahead_at_push;  // events of the pushed flow that stay ahead

  assign ahead_at_push = flow_held_q[push_flow_i] -
      CountW'(issue_valid_o && issue_flow_o == push_flow_i);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flow_held_q <= '0;
      held_q      <= '0;
    end else begin
      for (int unsigned flow = 0; flow < Flows; flow++) begin
        flow_held_q[flow] <= flow_held_q[flow] +
            CountW'(push_i && push_flow_i == FlowW'(flow)) -
            CountW'(issue_valid_o && issue_flow_o == FlowW'(flow));
      end
      held_q <= held_q + CountW'(push_i) - CountW'(issue_valid_o);
    end
  end

  // TRACKED EVENT
  logic                watch_q;
  logic [ FlowW-1:0]   watch_flow_q;
  logic [  TagW-1:0]   watch_tag_q;
  logic [CtxBanks-1:0] watch_bank_q;
  logic [CountW-1:0]   ahead_q;
  logic [ Depth-1:0]   watch_slot_q;  // one-hot, for the invariants below
  logic                flow_issue;
  logic                track_issue;

  assign flow_issue  = watch_q && issue_valid_o && issue_flow_o == watch_flow_q;
  assign track_issue = flow_issue && ahead_q == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_q      <= 1'b0;
      watch_flow_q <= '0;
      watch_tag_q  <= '0;
      watch_bank_q <= '0;
      ahead_q      <= '0;
      watch_slot_q <= '0;
    end else if (!watch_q) begin
      if (push_i && mark_i) begin
        watch_q      <= 1'b1;
        watch_flow_q <= push_flow_i;
        watch_tag_q  <= push_tag_i;
        watch_bank_q <= push_bank;
        ahead_q      <= ahead_at_push;
        watch_slot_q <= u_window.free_hot;
      end
    end else if (track_issue) begin
      watch_q <= 1'b0;
    end else if (flow_issue) begin
      ahead_q <= ahead_q - CountW'(1);
    end
  end

  // INVARIANTS
  // Internal facts that make the properties above inductive. They read the
  // window's slots, age matrix and same-flow matrix.
  logic [Depth-1:0] slot_valid;
  logic [Depth-1:0] older      [Depth];
  logic [Depth-1:0] same       [Depth];
  logic [FlowW-1:0] slot_flow  [Depth];
  logic [CountW-1:0] valid_count;
  logic             flow_counts_match;
  logic             order_total;
  logic             same_matches;
  logic             watch_matches;

  always_comb begin
    slot_valid = u_window.valid_q;
    for (int slot = 0; slot < Depth; slot++) begin
      older[slot]     = u_window.older_q[slot];
      same[slot]      = u_window.same_q[slot];
      slot_flow[slot] = u_window.queue_evt[slot].flow;
    end
  end

  always_comb begin
    logic [CountW-1:0] flow_slots;
    valid_count = '0;
    for (int slot = 0; slot < Depth; slot++) begin
      valid_count = valid_count + CountW'(slot_valid[slot]);
    end
    flow_counts_match = valid_count == held_q;
    for (int unsigned flow = 0; flow < Flows; flow++) begin
      flow_slots = '0;
      for (int slot = 0; slot < Depth; slot++) begin
        flow_slots = flow_slots + CountW'(slot_valid[slot] && slot_flow[slot] == FlowW'(flow));
      end
      if (flow_slots != flow_held_q[flow]) begin
        flow_counts_match = 1'b0;
      end
    end
  end

  always_comb begin
    order_total  = 1'b1;
    same_matches = 1'b1;
    for (int i = 0; i < Depth; i++) begin
      if (slot_valid[i] && older[i][i]) begin
        order_total = 1'b0;
      end
      if (slot_valid[i] && same[i][i]) begin
        same_matches = 1'b0;
      end
      for (int j = 0; j < Depth; j++) begin
        if (i != j && slot_valid[i] && slot_valid[j]) begin
          if (older[i][j] == older[j][i]) begin
            order_total = 1'b0;
          end
          if (same[i][j] != (older[i][j] && slot_flow[i] == slot_flow[j])) begin
            same_matches = 1'b0;
          end
          for (int k = 0; k < Depth; k++) begin
            if (slot_valid[k] && older[i][j] && older[j][k] && !older[i][k]) begin
              order_total = 1'b0;
            end
          end
        end
      end
    end
  end

  always_comb begin
    logic [CountW-1:0] same_ahead;
    watch_matches = 1'b1;
    for (int slot = 0; slot < Depth; slot++) begin
      if (watch_slot_q[slot]) begin
        same_ahead = '0;
        for (int o = 0; o < Depth; o++) begin
          same_ahead = same_ahead + CountW'(same[slot][o] && slot_valid[o]);
        end
        if (!slot_valid[slot] || u_window.queue_evt[slot] != {watch_flow_q, watch_tag_q} ||
            u_window.queue_bank[slot] != watch_bank_q || same_ahead != ahead_q) begin
          watch_matches = 1'b0;
        end
      end
    end
    if (watch_q && (watch_slot_q == '0 || (watch_slot_q & (watch_slot_q - Depth'(1))) != '0)) begin
      watch_matches = 1'b0;
    end
  end

  // PROOF FORM
`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  m_reset_first :
  assume property (@(posedge clk) started_q || !rst_n);
  m_room :
  assume property (@(posedge clk) !rst_n || !push_i || room_o);

  f_count :
  assert property (@(posedge clk) !rst_n || count_o == held_q);
  f_room :
  assert property (@(posedge clk) !rst_n || room_o == (held_q < CountW'(Depth)));
  f_issue_held :
  assert property (@(posedge clk) !rst_n || !issue_valid_o || flow_held_q[issue_flow_o] != '0);
  f_flow_order :
  assert property (@(posedge clk) !rst_n || !track_issue ||
      (issue_tag_o == watch_tag_q && issue_bank_o == watch_bank_q));
  f_bank_free :
  assert property (@(posedge clk) !rst_n || !issue_valid_o || (issue_bank_o & bank_block) == '0);
  f_progress :
  assert property (@(posedge clk) !rst_n || held_q == '0 || bank_block_i != '0 || issue_valid_o);

  h_flow_counts :
  assert property (@(posedge clk) !rst_n || flow_counts_match);
  h_order :
  assert property (@(posedge clk) !rst_n || order_total);
  h_same :
  assert property (@(posedge clk) !rst_n || same_matches);
  h_watch :
  assert property (@(posedge clk) !rst_n || !watch_q || watch_matches);

  f_cover_full_order :
  cover property (@(posedge clk) rst_n && held_q == CountW'(Depth) && track_issue &&
      ahead_at_push == '0 && flow_held_q[watch_flow_q] == CountW'(1) && bank_block_i != '0);
  f_cover_behind_flow :
  cover property (@(posedge clk) rst_n && watch_q && ahead_q == CountW'(2) && flow_issue);
`endif

  // SIMULATION FORM
`ifndef FORMAL
  s_count :
  assert property (@(posedge clk) disable iff (!rst_n) count_o == held_q)
  else $error("rcc_ingress_window_formal: count does not match the events held");

  s_room :
  assert property (@(posedge clk) disable iff (!rst_n) room_o == (held_q < CountW'(Depth)))
  else $error("rcc_ingress_window_formal: room does not match the events held");

  s_issue_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_valid_o |-> flow_held_q[issue_flow_o] != '0)
  else $error("rcc_ingress_window_formal: issue of a flow with no event held");

  s_flow_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      track_issue |-> issue_tag_o == watch_tag_q && issue_bank_o == watch_bank_q)
  else $error("rcc_ingress_window_formal: tracked event issued out of its flow's order");

  s_bank_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_valid_o |-> (issue_bank_o & bank_block) == '0)
  else $error("rcc_ingress_window_formal: issue to a blocked bank");

  s_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
      held_q != '0 && bank_block_i == '0 |-> issue_valid_o)
  else $error("rcc_ingress_window_formal: no issue with events held and no bank blocked");

  s_flow_counts :
  assert property (@(posedge clk) disable iff (!rst_n) flow_counts_match)
  else $error("rcc_ingress_window_formal: slots of a flow do not match its events held");

  s_order :
  assert property (@(posedge clk) disable iff (!rst_n) order_total)
  else $error("rcc_ingress_window_formal: age matrix is not a total order of the slots");

  s_same :
  assert property (@(posedge clk) disable iff (!rst_n) same_matches)
  else $error("rcc_ingress_window_formal: same-flow matrix does not match ages and flows");

  s_watch :
  assert property (@(posedge clk) disable iff (!rst_n) watch_q |-> watch_matches)
  else $error("rcc_ingress_window_formal: tracked slot does not hold the tracked event");

  s_caller_room :
  assert property (@(posedge clk) disable iff (!rst_n) push_i |-> room_o)
  else $error("rcc_ingress_window_formal: stimulus pushed without room");
`endif

endmodule
