// Proof harness of rcc_fifo_dual_push, with one tracked entry of arbitrary value and position.
module rcc_fifo_dual_push_formal #(
    parameter int unsigned Depth = 3,
    parameter int unsigned DataW = 3
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       push_first_i,
    input  logic [          DataW-1:0] data_first_i,
    input  logic                       push_second_i,
    input  logic [          DataW-1:0] data_second_i,
    input  logic                       pop_i,
    input  logic                       mark_first_i,   // track the first entry pushed this cycle
    input  logic                       mark_second_i,  // track the second one, unless the first is
    output logic [          DataW-1:0] data_o,
    output logic                       empty_o,
    output logic [$clog2(Depth+1)-1:0] count_o
);

  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned SumW = CountW + 1;

  typedef logic [DataW-1:0] data_t;

  rcc_fifo_dual_push #(
      .T    (data_t),
      .Depth(Depth)
  ) u_fifo (
      .clk          (clk),
      .rst_n        (rst_n),
      .push_first_i (push_first_i),
      .data_first_i (data_first_i),
      .push_second_i(push_second_i),
      .data_second_i(data_second_i),
      .pop_i        (pop_i),
      .data_o       (data_o),
      .empty_o      (empty_o),
      .count_o      (count_o)
  );

  // REFERENCE COUNT
  logic [CountW-1:0] held_q;
  logic [  SumW-1:0] held_next;

  assign held_next = SumW'(held_q) + SumW'(push_first_i) + SumW'(push_second_i) - SumW'(pop_i);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      held_q <= held_next[CountW-1:0];
    end
  end

  // TRACKED ENTRY
  logic              track_q;
  logic [ DataW-1:0] watch_q;
  logic [CountW-1:0] ahead_q;
  logic              track_pop;
  logic              mark_first;
  logic              mark_second;

  assign track_pop   = track_q && pop_i && (ahead_q == '0);
  assign mark_first  = push_first_i && mark_first_i;
  assign mark_second = push_second_i && mark_second_i && !mark_first;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_q <= 1'b0;
      watch_q <= '0;
      ahead_q <= '0;
    end else if (!track_q) begin
      if (mark_first) begin
        track_q <= 1'b1;
        watch_q <= data_first_i;
        ahead_q <= held_q - CountW'(pop_i);
      end else if (mark_second) begin
        track_q <= 1'b1;
        watch_q <= data_second_i;
        ahead_q <= held_q + CountW'(push_first_i) - CountW'(pop_i);
      end
    end else if (track_pop) begin
      track_q <= 1'b0;
    end else if (pop_i) begin
      ahead_q <= ahead_q - CountW'(1);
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
  m_no_overflow :
  assume property (@(posedge clk) !rst_n || held_next <= SumW'(Depth));
  m_no_underflow :
  assume property (@(posedge clk) !rst_n || !(pop_i && held_q == '0));

  f_empty :
  assert property (@(posedge clk) !rst_n || empty_o == (held_q == '0));
  f_count :
  assert property (@(posedge clk) !rst_n || count_o == held_q);
  f_order :
  assert property (@(posedge clk) !rst_n || !track_pop || data_o == watch_q);

  f_cover_second :
  cover property (@(posedge clk) rst_n && track_pop && held_q == CountW'(Depth) && !push_first_i);
`endif

  // SIMULATION FORM
`ifndef FORMAL
  s_empty :
  assert property (@(posedge clk) disable iff (!rst_n) empty_o == (held_q == '0))
  else $error("rcc_fifo_dual_push_formal: empty does not match the entries held");

  s_count :
  assert property (@(posedge clk) disable iff (!rst_n) count_o == held_q)
  else $error("rcc_fifo_dual_push_formal: count does not match the entries held");

  s_order :
  assert property (@(posedge clk) disable iff (!rst_n) track_pop |-> data_o == watch_q)
  else $error("rcc_fifo_dual_push_formal: tracked entry left with the wrong data or position");

  s_caller_depth :
  assert property (@(posedge clk) disable iff (!rst_n) held_next <= SumW'(Depth))
  else $error("rcc_fifo_dual_push_formal: stimulus pushed beyond the depth");

  s_caller_pop :
  assert property (@(posedge clk) disable iff (!rst_n) pop_i |-> held_q != '0)
  else $error("rcc_fifo_dual_push_formal: stimulus popped an empty FIFO");
`endif

endmodule
