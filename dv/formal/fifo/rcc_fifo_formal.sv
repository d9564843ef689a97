// Proof harness of rcc_fifo, with one tracked entry of arbitrary value and position.
module rcc_fifo_formal #(
    parameter int unsigned Depth = 3,
    parameter int unsigned DataW = 3
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       push_i,
    input  logic [          DataW-1:0] data_i,
    input  logic                       pop_i,
    input  logic                       mark_i,   // track the entry pushed this cycle
    output logic                       full_o,
    output logic [          DataW-1:0] data_o,
    output logic                       empty_o,
    output logic [$clog2(Depth+1)-1:0] count_o
);

  localparam int unsigned CountW = $clog2(Depth + 1);

  typedef logic [DataW-1:0] data_t;

  rcc_fifo #(
      .T    (data_t),
      .Depth(Depth)
  ) u_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .push_i (push_i),
      .data_i (data_i),
      .full_o (full_o),
      .pop_i  (pop_i),
      .data_o (data_o),
      .empty_o(empty_o),
      .count_o(count_o)
  );

  // REFERENCE COUNT
  logic [CountW-1:0] held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + CountW'(push_i) - CountW'(pop_i);
    end
  end

  // TRACKED ENTRY
  // The tracked entry leaves on the pop that finds no entry ahead of it.
  logic              track_q;
  logic [ DataW-1:0] watch_q;
  logic [CountW-1:0] ahead_q;
  logic              track_pop;

  assign track_pop = track_q && pop_i && (ahead_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_q <= 1'b0;
      watch_q <= '0;
      ahead_q <= '0;
    end else if (!track_q) begin
      if (push_i && mark_i) begin
        track_q <= 1'b1;
        watch_q <= data_i;
        ahead_q <= held_q - CountW'(pop_i);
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

  // The previous cycle is kept in registers rather than $past, so that a
  // reset clears it.
  logic             stall_q;  // head shown and not popped
  logic [DataW-1:0] head_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall_q <= 1'b0;
      head_q  <= '0;
    end else begin
      stall_q <= !empty_o && !pop_i;
      head_q  <= data_o;
    end
  end

  m_reset_first :
  assume property (@(posedge clk) started_q || !rst_n);
  m_no_push_full :
  assume property (@(posedge clk) !(push_i && full_o));
  m_no_pop_empty :
  assume property (@(posedge clk) !(pop_i && empty_o));

  f_full :
  assert property (@(posedge clk) !rst_n || full_o == (held_q == CountW'(Depth)));
  f_empty :
  assert property (@(posedge clk) !rst_n || empty_o == (held_q == '0));
  f_count :
  assert property (@(posedge clk) !rst_n || count_o == held_q);
  f_order :
  assert property (@(posedge clk) !rst_n || !track_pop || data_o == watch_q);
  f_head_stable :
  assert property (@(posedge clk) !rst_n || !stall_q || data_o == head_q);

  f_cover_wrap :
  cover property (@(posedge clk) rst_n && track_pop && held_q == CountW'(Depth));
`endif

  // SIMULATION FORM
`ifndef FORMAL
  s_full :
  assert property (@(posedge clk) disable iff (!rst_n) full_o == (held_q == CountW'(Depth)))
  else $error("rcc_fifo_formal: full does not match the entries held");

  s_empty :
  assert property (@(posedge clk) disable iff (!rst_n) empty_o == (held_q == '0))
  else $error("rcc_fifo_formal: empty does not match the entries held");

  s_count :
  assert property (@(posedge clk) disable iff (!rst_n) count_o == held_q)
  else $error("rcc_fifo_formal: count does not match the entries held");

  s_order :
  assert property (@(posedge clk) disable iff (!rst_n) track_pop |-> data_o == watch_q)
  else $error("rcc_fifo_formal: tracked entry left with the wrong data or position");

  s_head_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !empty_o && !pop_i |=> data_o == $past(
      data_o
  ))
  else $error("rcc_fifo_formal: head changed without a pop");
`endif

endmodule
