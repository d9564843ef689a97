// Show-ahead flop FIFO that takes up to two entries per cycle.
module rcc_fifo_dual_push #(
    parameter type T = logic,
    parameter int unsigned Depth = 8
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       push_first_i,
    input  T                           data_first_i,
    input  logic                       push_second_i,
    input  T                           data_second_i,
    input  logic                       pop_i,
    output T                           data_o,
    output logic                       empty_o,
    output logic [$clog2(Depth+1)-1:0] count_o
);

  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned CountW = $clog2(Depth + 1);

  T entries_q[Depth];
  logic [PtrW-1:0] read_ptr_q;
  logic [PtrW-1:0] write_ptr_q;
  logic [CountW-1:0] count_q;
  logic [PtrW-1:0] second_ptr;
  logic [1:0] push_count;

  function automatic logic [PtrW-1:0] advance(logic [PtrW-1:0] ptr, logic [1:0] step);
    logic [PtrW:0] sum;
    sum = {1'b0, ptr} + (PtrW + 1)'(step);
    if (sum >= (PtrW + 1)'(Depth)) sum = sum - (PtrW + 1)'(Depth);
    return sum[PtrW-1:0];
  endfunction

  assign push_count = {1'b0, push_first_i} + {1'b0, push_second_i};
  assign second_ptr = advance(write_ptr_q, {1'b0, push_first_i});
  assign empty_o = (count_q == '0);
  assign count_o = count_q;

  // The head is selected among the Depth entries only, so a pointer beyond
  // the last entry, which advance() never makes, reads entry 0 in simulation
  // and netlist alike.
  always_comb begin
    data_o = entries_q[0];
    for (int i = 1; i < Depth; i++) begin
      if (read_ptr_q == PtrW'(i)) data_o = entries_q[i];
    end
  end

  // STORAGE
  always_ff @(posedge clk) begin
    if (push_first_i) entries_q[write_ptr_q] <= data_first_i;
    if (push_second_i) entries_q[second_ptr] <= data_second_i;
  end

  // POINTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ptr_q  <= '0;
      write_ptr_q <= '0;
      count_q     <= '0;
    end else begin
      write_ptr_q <= advance(write_ptr_q, push_count);
      if (pop_i) read_ptr_q <= advance(read_ptr_q, 2'd1);
      count_q <= count_q + CountW'(push_count) - CountW'(pop_i);
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  property no_underflow_p;
    @(posedge clk) disable iff (!rst_n) pop_i |-> !empty_o;
  endproperty
  assert property (no_underflow_p)
  else $error("rcc_fifo_dual_push: pop while empty");

  property no_overflow_p;
    @(posedge clk) disable iff (!rst_n) (32'(count_q) + 32'(push_count) - 32'(pop_i)) <= 32'(Depth);
  endproperty
  assert property (no_overflow_p)
  else $error("rcc_fifo_dual_push: push beyond depth");
`endif

endmodule
