// Proof harness of rcc_ctx_wbuf, with one tracked write of arbitrary row, value and position.
module rcc_ctx_wbuf_formal #(
    parameter int unsigned Depth = 3,
    parameter int unsigned RowW  = 2,
    parameter int unsigned DataW = 2
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       push_i,
    input  logic [           RowW-1:0] push_row_i,
    input  logic [          DataW-1:0] push_data_i,
    input  logic                       mark_i,        // track the write pushed this cycle
    input  logic                       pop_i,
    output logic                       empty_o,
    output logic [           RowW-1:0] head_row_o,
    output logic [          DataW-1:0] head_data_o,
    output logic [$clog2(Depth+1)-1:0] count_o,
    input  logic [           RowW-1:0] search_row_i,
    output logic                       search_hit_o,
    output logic [          DataW-1:0] search_data_o
);

  localparam int unsigned CountW = $clog2(Depth + 1);

  typedef logic [DataW-1:0] data_t;

  rcc_ctx_wbuf #(
      .Depth (Depth),
      .RowW  (RowW),
      .data_t(data_t)
  ) u_wbuf (
      .clk          (clk),
      .rst_n        (rst_n),
      .push_i       (push_i),
      .push_row_i   (push_row_i),
      .push_data_i  (push_data_i),
      .pop_i        (pop_i),
      .empty_o      (empty_o),
      .head_row_o   (head_row_o),
      .head_data_o  (head_data_o),
      .count_o      (count_o),
      .search_row_i (search_row_i),
      .search_hit_o (search_hit_o),
      .search_data_o(search_data_o)
  );

  // REFERENCE ROWS
  // Rows of the writes held, oldest first, kept as a shift register.
  logic [CountW-1:0]           held_q;
  logic [ Depth-1:0][RowW-1:0] rows_q;
  logic [ Depth-1:0][RowW-1:0] rows_next;
  logic [CountW-1:0]           slot;
  logic                        row_held;

  assign slot = held_q - CountW'(pop_i);

  always_comb begin
    rows_next = rows_q;
    if (pop_i) begin
      for (int unsigned i = 0; i + 1 < Depth; i++) begin
        rows_next[i] = rows_q[i+1];
      end
    end
    if (push_i) begin
      rows_next[slot] = push_row_i;
    end
  end

  always_comb begin
    row_held = 1'b0;
    for (int unsigned i = 0; i < Depth; i++) begin
      if (CountW'(i) < held_q && rows_q[i] == search_row_i) begin
        row_held = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
      rows_q <= '0;
    end else begin
      held_q <= held_q + CountW'(push_i) - CountW'(pop_i);
      rows_q <= rows_next;
    end
  end

  // TRACKED WRITE
  // Held until it drains, then landed until a newer write of its row arrives.
  typedef enum logic [1:0] {
    TrackIdle,
    TrackHeld,
    TrackLanded
  } track_e;

  track_e              track_q;
  logic   [  RowW-1:0] watch_row_q;
  logic   [ DataW-1:0] watch_data_q;
  logic   [CountW-1:0] ahead_q;
  logic                newer_q;  // a later write of the tracked row was pushed
  logic                held;
  logic                landed;
  logic                track_pop;
  logic                same_row_push;

  assign held          = (track_q == TrackHeld);
  assign landed        = (track_q == TrackLanded);
  assign track_pop     = held && pop_i && (ahead_q == '0);
  assign same_row_push = push_i && (push_row_i == watch_row_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_q      <= TrackIdle;
      watch_row_q  <= '0;
      watch_data_q <= '0;
      ahead_q      <= '0;
      newer_q      <= 1'b0;
    end else begin
      unique case (track_q)
        TrackIdle: begin
          if (push_i && mark_i) begin
            track_q      <= TrackHeld;
            watch_row_q  <= push_row_i;
            watch_data_q <= push_data_i;
            ahead_q      <= slot;
            newer_q      <= 1'b0;
          end
        end
        TrackHeld: begin
          if (track_pop) begin
            track_q <= (newer_q || same_row_push) ? TrackIdle : TrackLanded;
          end else if (pop_i) begin
            ahead_q <= ahead_q - CountW'(1);
          end
          if (same_row_push) begin
            newer_q <= 1'b1;
          end
        end
        TrackLanded: begin
          if (same_row_push) begin
            track_q <= TrackIdle;
          end
        end
        default: begin
          track_q <= TrackIdle;
        end
      endcase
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
  assume property (@(posedge clk) !rst_n || !push_i || pop_i || held_q < CountW'(Depth));
  m_no_underflow :
  assume property (@(posedge clk) !rst_n || !pop_i || held_q != '0);

  f_empty :
  assert property (@(posedge clk) !rst_n || empty_o == (held_q == '0));
  f_count :
  assert property (@(posedge clk) !rst_n || count_o == held_q);
  f_drain_order :
  assert property (@(posedge clk) !rst_n || !track_pop ||
      (head_row_o == watch_row_q && head_data_o == watch_data_q));
  f_no_stale_drain :
  assert property (@(posedge clk) !rst_n || !landed || !pop_i || head_row_o != watch_row_q);
  f_search_newest :
  assert property (@(posedge clk) !rst_n || !held || newer_q ||
      search_row_i != watch_row_q || (search_hit_o && search_data_o == watch_data_q));
  f_search_hit :
  assert property (@(posedge clk) !rst_n || search_hit_o == row_held);

  f_cover_newest :
  cover property (@(posedge clk) rst_n && held && !newer_q && ahead_q != '0 &&
      search_row_i == watch_row_q && held_q == CountW'(Depth) && row_held);
  f_cover_landed :
  cover property (@(posedge clk) rst_n && landed && held_q == CountW'(Depth));
  f_cover_full_swap :
  cover property (@(posedge clk) rst_n && push_i && pop_i &&
      held_q == CountW'(Depth) && search_row_i == push_row_i && row_held);
`endif

  // SIMULATION FORM
`ifndef FORMAL
  s_empty :
  assert property (@(posedge clk) disable iff (!rst_n) empty_o == (held_q == '0))
  else $error("rcc_ctx_wbuf_formal: empty does not match the writes held");

  s_count :
  assert property (@(posedge clk) disable iff (!rst_n) count_o == held_q)
  else $error("rcc_ctx_wbuf_formal: count does not match the writes held");

  s_drain_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      track_pop |-> head_row_o == watch_row_q && head_data_o == watch_data_q)
  else $error("rcc_ctx_wbuf_formal: tracked write drained with the wrong row, data or position");

  s_no_stale_drain :
  assert property (@(posedge clk) disable iff (!rst_n) landed && pop_i |-> head_row_o != watch_row_q)
  else $error("rcc_ctx_wbuf_formal: an older write drained over the newest one of its row");

  s_search_newest :
  assert property (@(posedge clk) disable iff (!rst_n)
      held && !newer_q && search_row_i == watch_row_q |-> search_hit_o && search_data_o == watch_data_q)
  else $error("rcc_ctx_wbuf_formal: search missed the newest write of its row");

  s_search_hit :
  assert property (@(posedge clk) disable iff (!rst_n) search_hit_o == row_held)
  else $error("rcc_ctx_wbuf_formal: search hit does not match the rows held");

  s_caller_depth :
  assert property (@(posedge clk) disable iff (!rst_n) push_i && !pop_i |-> held_q < CountW'(Depth))
  else $error("rcc_ctx_wbuf_formal: stimulus wrote into a full buffer");

  s_caller_pop :
  assert property (@(posedge clk) disable iff (!rst_n) pop_i |-> held_q != '0)
  else $error("rcc_ctx_wbuf_formal: stimulus drained an empty buffer");
`endif

endmodule
