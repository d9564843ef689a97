// Timer requests of the feedback pipeline, queued with room kept for the answer of every check.
module rcc_fb_timer
  import rcc_pkg::*;
#(
    parameter int unsigned Depth   = 8,
    parameter type         timer_t = rcc_fb_timer_t
) (
    input logic clk,
    input logic rst_n,

    // RTO checks as ingress takes them, and room for the next one
    input  logic check_take_i,
    output logic check_room_o,

    // Timer outcome of the event at the write stage
    input logic                 valid_i,
    input logic   [FlowIdW-1:0] flow_i,
    input timer_t               timer_i,

    // Requests to the timer unit
    output logic                          req_valid_o,
    input  logic                          req_ready_i,
    output rcc_timer_kind_e               req_kind_o,
    output logic            [FlowIdW-1:0] req_flow_o,
    output logic            [ StampW-1:0] req_deadline_o,
    output logic            [ StampW-1:0] req_check_o
);

  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned CountW = $clog2(Depth + 1);

  if (Depth < 4 || Depth != (1 << PtrW)) begin : g_depth_check
    $error("rcc_fb_timer: Depth %0d must be a power of two of at least 4", Depth);
  end

  typedef struct packed {
    rcc_timer_kind_e    kind;
    logic [FlowIdW-1:0] flow;
    logic [StampW-1:0]  deadline;
    logic [StampW-1:0]  check;
  } entry_t;

  // QUEUE STATE
  // Checks in flight count from the cycle ingress takes them until their
  // answer enters the queue. Room for all of them is kept at all times, so
  // an answer is never refused, and a refresh takes only what is left over
  // beyond one more check.
  entry_t              entries_q                  [Depth];
  logic   [  PtrW-1:0] head_q;
  logic   [  PtrW-1:0] tail_q;  // next free entry
  logic   [CountW-1:0] count_q;
  logic   [CountW-1:0] flight_q;
  logic   [  PtrW-1:0] last;
  logic                answer;
  logic                refresh;
  logic                fold;
  logic                push;
  logic                pop;
  entry_t              incoming;

  assign last = tail_q - PtrW'(1);
  assign answer = valid_i && timer_i.request && timer_i.answer;
  assign refresh = valid_i && timer_i.request && !timer_i.answer;

  // A refresh replaces the deadline of a queued refresh of its flow when
  // that one is the youngest entry and not the one on offer. Otherwise it
  // takes a free entry, or is skipped. A skipped refresh leaves the older
  // deadline in the table, and the check it fires re-arms to the right time.
  assign fold = refresh && (count_q >= CountW'(2)) && (entries_q[last].kind == TimerRefresh) &&
      (entries_q[last].flow == flow_i);
  assign push = answer ||
      (refresh && !fold && (({1'b0, count_q} + {1'b0, flight_q} + (CountW + 1)'(2)) <=
                            (CountW + 1)'(Depth)));
  assign pop = req_valid_o && req_ready_i;

  assign check_room_o = ({1'b0, count_q} + {1'b0, flight_q}) < (CountW + 1)'(Depth);

  always_comb begin
    incoming.kind     = timer_i.kind;
    incoming.flow     = flow_i;
    incoming.deadline = timer_i.deadline;
    incoming.check    = timer_i.check;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q   <= '0;
      tail_q   <= '0;
      count_q  <= '0;
      flight_q <= '0;
    end else begin
      if (push) begin
        tail_q <= tail_q + PtrW'(1);
      end
      if (pop) begin
        head_q <= head_q + PtrW'(1);
      end
      count_q  <= count_q + CountW'(push) - CountW'(pop);
      flight_q <= flight_q + CountW'(check_take_i) - CountW'(answer);
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      entries_q[tail_q] <= incoming;
    end else if (fold) begin
      entries_q[last].deadline <= timer_i.deadline;
    end
  end

  // OFFER
  assign req_valid_o    = count_q != '0;
  assign req_kind_o     = entries_q[head_q].kind;
  assign req_flow_o     = entries_q[head_q].flow;
  assign req_deadline_o = entries_q[head_q].deadline;
  assign req_check_o    = entries_q[head_q].check;

  // Only the request fields of the outcome are queued
  logic unused_timer;
  assign unused_timer = ^{timer_i.from_prog, timer_i.from_idle, timer_i.span, timer_i.backoff, timer_i.rto_event, timer_i.rts_resend,
                          timer_i.fail_path};

  // ASSERTIONS
`ifndef SYNTHESIS
  logic skip;

  assign skip = refresh && !fold && !push;

  a_answer_room :
  assert property (@(posedge clk) disable iff (!rst_n) answer |-> count_q < CountW'(Depth))
  else $error("rcc_fb_timer: no room for the answer of a check");

  a_answer_taken :
  assert property (@(posedge clk) disable iff (!rst_n) answer |-> flight_q != '0)
  else $error("rcc_fb_timer: answer without a check in flight");

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      ({1'b0, count_q} + {1'b0, flight_q}) <= (CountW + 1)'(Depth))
  else $error("rcc_fb_timer: queue and checks in flight beyond the queue depth");

  a_take_room :
  assert property (@(posedge clk) disable iff (!rst_n) check_take_i |-> check_room_o)
  else $error("rcc_fb_timer: check taken without room for its answer");

  a_offer_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid_o && !req_ready_i |=> req_valid_o && $stable(
      {req_kind_o, req_flow_o, req_deadline_o, req_check_o}
  ))
  else $error("rcc_fb_timer: request withdrawn or changed before it was taken");

  c_refresh_folded :
  cover property (@(posedge clk) disable iff (!rst_n) fold);

  c_refresh_skipped :
  cover property (@(posedge clk) disable iff (!rst_n) skip);
`endif

endmodule
