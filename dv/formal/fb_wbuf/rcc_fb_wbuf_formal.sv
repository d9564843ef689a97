// Proof harness of rcc_ctx_wbuf in its coalescing form, against a map of every row.
module rcc_fb_wbuf_formal #(
    parameter int unsigned Depth = 3,
    parameter int unsigned RowW  = 2,
    parameter int unsigned DataW = 2,
    parameter int unsigned PinW  = 2
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       push_i,
    input  logic [           RowW-1:0] push_row_i,
    input  logic [          DataW-1:0] push_data_i,
    input  logic [           PinW-1:0] push_pin_i,
    output logic                       push_hit_o,
    input  logic                       pop_i,
    output logic                       empty_o,
    output logic                       head_pinned_o,
    output logic [           RowW-1:0] head_row_o,
    output logic [          DataW-1:0] head_data_o,
    output logic [$clog2(Depth+1)-1:0] count_o,
    input  logic [           RowW-1:0] search_row_i,
    output logic                       search_hit_o,
    output logic [          DataW-1:0] search_data_o,
    input  logic                       search_pin_i,
    input  logic [           PinW-1:0] search_pin_cycles_i
);

  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned Rows = 1 << RowW;

  typedef logic [DataW-1:0] data_t;

  rcc_ctx_wbuf #(
      .Depth   (Depth),
      .RowW    (RowW),
      .data_t  (data_t),
      .Coalesce(1'b1),
      .PinW    (PinW)
  ) u_wbuf (
      .clk                (clk),
      .rst_n              (rst_n),
      .push_i             (push_i),
      .push_row_i         (push_row_i),
      .push_data_i        (push_data_i),
      .push_pin_i         (push_pin_i),
      .push_hit_o         (push_hit_o),
      .pop_i              (pop_i),
      .empty_o            (empty_o),
      .head_pinned_o      (head_pinned_o),
      .head_row_o         (head_row_o),
      .head_data_o        (head_data_o),
      .count_o            (count_o),
      .search_row_i       (search_row_i),
      .search_hit_o       (search_hit_o),
      .search_data_o      (search_data_o),
      .search_pin_i       (search_pin_i),
      .search_pin_cycles_i(search_pin_cycles_i)
  );

  // REFERENCE MAP
  // Every row's newest write and pin count. A row is held from its first
  // write until it drains.
  logic  [  Rows-1:0]           held_q;
  data_t [  Rows-1:0]           data_q;
  logic  [  Rows-1:0][PinW-1:0] pin_q;
  logic  [  Rows-1:0][PinW-1:0] pin_next;
  logic  [CountW-1:0]           held_count;
  logic                         free_row_held;  // a held row that may drain

  always_comb begin
    held_count    = '0;
    free_row_held = 1'b0;
    for (int unsigned row = 0; row < Rows; row++) begin
      held_count = held_count + CountW'(held_q[row]);
      if (held_q[row] && pin_q[row] == '0) begin
        free_row_held = 1'b1;
      end
    end
  end

  always_comb begin
    for (int unsigned row = 0; row < Rows; row++) begin
      pin_next[row] = (pin_q[row] != '0) ? pin_q[row] - PinW'(1) : '0;
      if (push_i && push_row_i == RowW'(row) && push_pin_i > pin_next[row]) begin
        pin_next[row] = push_pin_i;
      end
      if (search_pin_i && held_q[row] && search_row_i == RowW'(row) &&
          search_pin_cycles_i > pin_next[row]) begin
        pin_next[row] = search_pin_cycles_i;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
      data_q <= '0;
      pin_q  <= '0;
    end else begin
      pin_q <= pin_next;
      if (pop_i) begin
        held_q[head_row_o] <= 1'b0;
      end
      if (push_i) begin
        held_q[push_row_i] <= 1'b1;
        data_q[push_row_i] <= push_data_i;
      end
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
  assume property (@(posedge clk) !rst_n || !push_i || push_hit_o || count_o < CountW'(Depth));
  m_drain_free :
  assume property (@(posedge clk) !rst_n || !pop_i || (!empty_o && !head_pinned_o));
  m_no_replace_drained :
  assume property (@(posedge clk) !rst_n || !(push_i && push_hit_o && pop_i &&
      push_row_i == head_row_o));
  m_no_pin_drained :
  assume property (@(posedge clk) !rst_n || !(search_pin_i && pop_i && search_row_i == head_row_o));

  f_count :
  assert property (@(posedge clk) !rst_n || count_o == held_count);
  f_empty :
  assert property (@(posedge clk) !rst_n || empty_o == (held_q == '0));
  f_push_hit :
  assert property (@(posedge clk) !rst_n || push_hit_o == held_q[push_row_i]);
  f_search_newest :
  assert property (@(posedge clk) !rst_n || (search_hit_o == held_q[search_row_i] &&
      (!search_hit_o || search_data_o == data_q[search_row_i])));
  f_drain_newest :
  assert property (@(posedge clk) !rst_n || !pop_i || (held_q[head_row_o] &&
      head_data_o == data_q[head_row_o] && pin_q[head_row_o] == '0));
  f_head_pinned :
  assert property (@(posedge clk) !rst_n || head_pinned_o == (held_q != '0 && !free_row_held));

  f_cover_full_replace :
  cover property (@(posedge clk) rst_n && held_count == CountW'(Depth) && push_i && push_hit_o &&
      pop_i);
  f_cover_pinned_head :
  cover property (@(posedge clk) rst_n && held_count == CountW'(Depth) && pin_q[head_row_o] != '0 &&
      free_row_held && pop_i);
  f_cover_all_pinned :
  cover property (@(posedge clk) rst_n && held_count == CountW'(Depth) && head_pinned_o);
`endif

  // SIMULATION FORM
`ifndef FORMAL
  s_count :
  assert property (@(posedge clk) disable iff (!rst_n) count_o == held_count)
  else $error("rcc_fb_wbuf_formal: count does not match the rows held");

  s_empty :
  assert property (@(posedge clk) disable iff (!rst_n) empty_o == (held_q == '0))
  else $error("rcc_fb_wbuf_formal: empty does not match the rows held");

  s_push_hit :
  assert property (@(posedge clk) disable iff (!rst_n) push_hit_o == held_q[push_row_i])
  else $error("rcc_fb_wbuf_formal: push hit does not match the rows held");

  s_search_newest :
  assert property (@(posedge clk) disable iff (!rst_n)
      search_hit_o == held_q[search_row_i] &&
      (search_hit_o -> search_data_o == data_q[search_row_i]))
  else $error("rcc_fb_wbuf_formal: search missed the newest write of its row");

  s_drain_newest :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_i |-> held_q[head_row_o] && head_data_o == data_q[head_row_o] && pin_q[head_row_o] == '0)
  else $error("rcc_fb_wbuf_formal: drain of a row not held, pinned or not its newest write");

  s_head_pinned :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_pinned_o == (held_q != '0 && !free_row_held))
  else $error("rcc_fb_wbuf_formal: head pinned does not match the pins held");

  s_caller_depth :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_i && !push_hit_o |-> count_o < CountW'(Depth))
  else $error("rcc_fb_wbuf_formal: stimulus wrote a new row into a full buffer");

  s_caller_drain :
  assert property (@(posedge clk) disable iff (!rst_n) pop_i |-> !empty_o && !head_pinned_o)
  else $error("rcc_fb_wbuf_formal: stimulus drained an empty or pinned buffer");

  s_caller_replace :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_i && push_hit_o && pop_i |-> push_row_i != head_row_o)
  else $error("rcc_fb_wbuf_formal: stimulus replaced the entry being drained");

  s_caller_pin :
  assert property (@(posedge clk) disable iff (!rst_n)
      search_pin_i && pop_i |-> search_row_i != head_row_o)
  else $error("rcc_fb_wbuf_formal: stimulus pinned the entry being drained");
`endif

endmodule
