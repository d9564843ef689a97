// Write buffer of one context bank, searched by every read of that bank.
module rcc_ctx_wbuf #(
    parameter int unsigned Depth  = 4,
    parameter int unsigned RowW   = 10,
    parameter type         data_t = logic
) (
    input logic clk,
    input logic rst_n,

    // Writes in
    input logic             push_i,
    input logic  [RowW-1:0] push_row_i,
    input data_t            push_data_i,

    // Oldest write out to the bank
    input  logic                        pop_i,
    output logic                        empty_o,
    output logic  [           RowW-1:0] head_row_o,
    output data_t                       head_data_o,
    output logic  [$clog2(Depth+1)-1:0] count_o,

    // Search, newest write first
    input  logic  [RowW-1:0] search_row_i,
    output logic             search_hit_o,
    output data_t            search_data_o
);

  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam logic [PtrW-1:0] LastPtr = PtrW'(Depth - 1);

  if (Depth < 2) begin : g_depth_check
    $error("rcc_ctx_wbuf: Depth must be at least 2");
  end

  // ENTRIES
  logic  [ Depth-1:0]           valid_q;
  logic  [ Depth-1:0][RowW-1:0] row_q;
  data_t [ Depth-1:0]           data_q;
  logic  [  PtrW-1:0]           head_q;
  logic  [  PtrW-1:0]           tail_q;
  logic  [CountW-1:0]           count_q;

  function automatic logic [PtrW-1:0] next_ptr(logic [PtrW-1:0] ptr);
    return (ptr == LastPtr) ? '0 : ptr + PtrW'(1);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (pop_i) begin
        valid_q[head_q] <= 1'b0;
        head_q          <= next_ptr(head_q);
      end
      if (push_i) begin
        valid_q[tail_q] <= 1'b1;
        tail_q          <= next_ptr(tail_q);
      end
      count_q <= count_q + CountW'(push_i) - CountW'(pop_i);
    end
  end

  always_ff @(posedge clk) begin
    if (push_i) begin
      row_q[tail_q]  <= push_row_i;
      data_q[tail_q] <= push_data_i;
    end
  end

  assign empty_o     = !valid_q[head_q];
  assign head_row_o  = row_q[head_q];
  assign head_data_o = data_q[head_q];
  assign count_o     = count_q;

  // SEARCH
  // Entries are visited from the oldest, so the last match is the newest.
  logic [PtrW-1:0] search_index;

  always_comb begin
    logic [PtrW-1:0] index;
    search_hit_o = 1'b0;
    search_index = head_q;
    index        = head_q;
    for (int unsigned age = 0; age < Depth; age++) begin
      if (valid_q[index] && row_q[index] == search_row_i) begin
        search_hit_o = 1'b1;
        search_index = index;
      end
      index = next_ptr(index);
    end
  end

  assign search_data_o = data_q[search_index];

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_i |-> (count_q < CountW'(Depth)) || pop_i)
  else $error("rcc_ctx_wbuf: write into a full buffer");

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop_i |-> !empty_o)
  else $error("rcc_ctx_wbuf: drain of an empty buffer");

  a_count_matches :
  assert property (@(posedge clk) disable iff (!rst_n) count_q == CountW'($countones(valid_q)))
  else $error("rcc_ctx_wbuf: count and valid bits disagree");
`endif

endmodule
