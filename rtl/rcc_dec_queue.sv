// Decision queue that hands out its two oldest entries per beat.
module rcc_dec_queue #(
    parameter type entry_t = logic,
    parameter int unsigned Depth = 16
) (
    input logic clk,
    input logic rst_n,

    input  logic                           push_i,
    input  entry_t                         data_i,
    output logic   [$clog2(Depth + 1)-1:0] count_o,

    // Registered output beat. The second entry is present when pair_o is set.
    output logic   out_valid_o,
    output logic   out_pair_o,
    input  logic   out_ready_i,
    output entry_t out_first_o,
    output entry_t out_second_o
);

  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned Rows = Depth / 2;
  localparam int unsigned RowW = PtrW - 1;

  // STORAGE
  // Even and odd entries sit in separate arrays, so the two oldest are read
  // one from each and neither array passes the memory size that synthesis
  // keeps in flops.
  entry_t              even_q       [Rows];
  entry_t              odd_q        [Rows];
  logic   [  PtrW-1:0] head_q;
  logic   [  PtrW-1:0] tail_q;
  logic   [CountW-1:0] count_q;
  logic                out_valid_q;
  logic                out_pair_q;
  entry_t              out_first_q;
  entry_t              out_second_q;

  // TAKE UP TO TWO
  logic                take;
  logic                take_one;
  logic                take_two;
  logic   [CountW-1:0] taken;

  assign take     = !out_valid_q || out_ready_i;
  assign take_one = take && (count_q != '0);
  assign take_two = take && (count_q >= CountW'(2));
  assign taken    = take_two ? CountW'(2) : CountW'(take_one);

  logic [RowW-1:0] head_row;
  logic [RowW-1:0] next_row;
  logic [RowW-1:0] tail_row;

  assign head_row = head_q[PtrW-1:1];
  assign next_row = head_row + RowW'(head_q[0]);
  assign tail_row = tail_q[PtrW-1:1];

  always_ff @(posedge clk) begin
    if (push_i && !tail_q[0]) begin
      even_q[tail_row] <= data_i;
    end
    if (push_i && tail_q[0]) begin
      odd_q[tail_row] <= data_i;
    end
    if (take) begin
      out_first_q  <= head_q[0] ? odd_q[head_row] : even_q[head_row];
      out_second_q <= head_q[0] ? even_q[next_row] : odd_q[next_row];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q      <= '0;
      tail_q      <= '0;
      count_q     <= '0;
      out_valid_q <= 1'b0;
      out_pair_q  <= 1'b0;
    end else begin
      if (push_i) begin
        tail_q <= tail_q + PtrW'(1);
      end
      head_q  <= head_q + PtrW'(taken);
      count_q <= count_q + CountW'(push_i) - taken;
      if (take) begin
        out_valid_q <= take_one;
        out_pair_q  <= take_two;
      end
    end
  end

  assign count_o      = count_q;
  assign out_valid_o  = out_valid_q;
  assign out_pair_o   = out_pair_q;
  assign out_first_o  = out_first_q;
  assign out_second_o = out_second_q;

`ifndef SYNTHESIS
  // ASSERTIONS
  if ((1 << PtrW) != Depth) begin : g_depth_check
    $error("rcc_dec_queue: Depth must be a power of two");
  end

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push_i |-> count_q - taken < CountW'(Depth));

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= CountW'(Depth));

  logic   held_pair_q;
  entry_t held_first_q;
  entry_t held_second_q;

  always_ff @(posedge clk) begin
    held_pair_q   <= out_pair_o;
    held_first_q  <= out_first_o;
    held_second_q <= out_second_o;
  end

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid_o && !out_ready_i |=> out_valid_o && out_pair_o == held_pair_q
      && out_first_o == held_first_q && (!out_pair_o || out_second_o == held_second_q));
`endif

endmodule
