// Show-ahead FIFO in flops.
module rcc_fifo #(
    parameter type         T     = logic,
    parameter int unsigned Depth = 4
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       push_i,
    input  T                           data_i,
    output logic                       full_o,
    input  logic                       pop_i,
    output T                           data_o,
    output logic                       empty_o,
    output logic [$clog2(Depth+1)-1:0] count_o
);

  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam logic [PtrW-1:0] LastPtr = PtrW'(Depth - 1);

  if (Depth < 1) begin : g_depth_check
    $error("rcc_fifo: Depth must be at least 1");
  end

  // STORAGE
  T                  mem      [Depth];
  logic [  PtrW-1:0] wr_ptr_q;
  logic [  PtrW-1:0] rd_ptr_q;
  logic [CountW-1:0] count_q;
  logic              push;
  logic              pop;

  assign push = push_i && !full_o;
  assign pop  = pop_i && !empty_o;

  always_ff @(posedge clk) begin
    if (push) begin
      mem[wr_ptr_q] <= data_i;
    end
  end

  // POINTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push) begin
        wr_ptr_q <= (wr_ptr_q == LastPtr) ? '0 : wr_ptr_q + PtrW'(1);
      end
      if (pop) begin
        rd_ptr_q <= (rd_ptr_q == LastPtr) ? '0 : rd_ptr_q + PtrW'(1);
      end
      if (push && !pop) begin
        count_q <= count_q + CountW'(1);
      end else if (pop && !push) begin
        count_q <= count_q - CountW'(1);
      end
    end
  end

  // OUTPUTS
  // The head is selected among the Depth entries only. A pointer beyond the
  // last entry, which the pointer update never makes, reads entry 0 in
  // simulation and netlist alike.
  always_comb begin
    data_o = mem[0];
    for (int i = 1; i < Depth; i++) begin
      if (rd_ptr_q == PtrW'(i)) data_o = mem[i];
    end
  end

  assign full_o  = (count_q == CountW'(Depth));
  assign empty_o = (count_q == '0);
  assign count_o = count_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_push_full :
  assert property (@(posedge clk) disable iff (!rst_n) !(push_i && full_o))
  else $error("rcc_fifo: push when full");

  a_no_pop_empty :
  assert property (@(posedge clk) disable iff (!rst_n) !(pop_i && empty_o))
  else $error("rcc_fifo: pop when empty");

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= CountW'(Depth))
  else $error("rcc_fifo: count %0d beyond depth", count_q);

  a_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({push_i, pop_i}))
  else $error("rcc_fifo: unknown push or pop");

  // The head holds until it is popped
  a_head_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !empty_o && !pop_i |=> (data_o === $past(
      data_o
  )))
  else $error("rcc_fifo: head changed without a pop");
`endif

endmodule
