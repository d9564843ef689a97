// Write buffer of one context bank, searched by every read of that bank.
module rcc_ctx_wbuf #(
    parameter int unsigned Depth    = 4,
    parameter int unsigned RowW     = 10,
    parameter type         data_t   = logic,
    parameter bit          Coalesce = 1'b0,   // a write to a buffered row replaces it in place
    parameter int unsigned PinW     = 4
) (
    input logic clk,
    input logic rst_n,

    // Writes in. With Coalesce, push_hit_o says whether the row is buffered,
    // and the entry stays pinned for push_pin_i cycles.
    input  logic             push_i,
    input  logic  [RowW-1:0] push_row_i,
    input  data_t            push_data_i,
    input  logic  [PinW-1:0] push_pin_i,
    output logic             push_hit_o,

    // Next write out to the bank: the oldest, or with Coalesce the first
    // unpinned one (head_pinned_o when every entry is pinned)
    input  logic                        pop_i,
    output logic                        empty_o,
    output logic                        head_pinned_o,
    output logic  [           RowW-1:0] head_row_o,
    output data_t                       head_data_o,
    output logic  [$clog2(Depth+1)-1:0] count_o,

    // Search, newest write first. A hit can pin its entry.
    input  logic  [RowW-1:0] search_row_i,
    output logic             search_hit_o,
    output data_t            search_data_o,
    input  logic             search_pin_i,
    input  logic  [PinW-1:0] search_pin_cycles_i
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
  logic  [ Depth-1:0][PinW-1:0] pin_q;
  logic  [CountW-1:0]           count_q;
  logic  [  PtrW-1:0]           oldest;  // where the age-ordered searches start
  logic  [  PtrW-1:0]           write_index;
  logic  [  PtrW-1:0]           pop_index;
  logic                         pop_ready;

  function automatic logic [PtrW-1:0] next_ptr(logic [PtrW-1:0] ptr);
    return (ptr == LastPtr) ? '0 : ptr + PtrW'(1);
  endfunction

  // A coalescing write takes the entry that the push search found
  logic            push_hit;
  logic [PtrW-1:0] push_index;
  logic            append;
  logic            replace;

  always_comb begin
    logic [PtrW-1:0] index;
    push_hit   = 1'b0;
    push_index = oldest;
    index      = oldest;
    for (int unsigned age = 0; age < Depth; age++) begin
      if (valid_q[index] && row_q[index] == push_row_i) begin
        push_hit   = 1'b1;
        push_index = index;
      end
      index = next_ptr(index);
    end
  end

  assign push_hit_o = Coalesce && push_hit;
  assign replace    = push_i && push_hit_o;
  assign append     = push_i && !push_hit_o;

  // ORDER
  // Without Coalesce a row can be buffered twice, so entries drain in age
  // order. With Coalesce every row has one entry and any unpinned entry can
  // drain, so a pinned entry never holds back the others.
  if (Coalesce) begin : g_slots
    logic [PtrW-1:0] free_index;
    logic [PtrW-1:0] drain_index;
    logic            drain_found;

    always_comb begin
      free_index  = '0;
      drain_index = '0;
      drain_found = 1'b0;
      for (int entry = Depth - 1; entry >= 0; entry--) begin
        if (!valid_q[entry]) begin
          free_index = PtrW'(entry);
        end
        if (valid_q[entry] && pin_q[entry] == '0) begin
          drain_index = PtrW'(entry);
          drain_found = 1'b1;
        end
      end
    end

    assign oldest      = '0;
    assign write_index = free_index;
    assign pop_index   = drain_index;
    assign pop_ready   = drain_found;
  end else begin : g_fifo
    logic [PtrW-1:0] head_q;
    logic [PtrW-1:0] tail_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_q <= '0;
        tail_q <= '0;
      end else begin
        if (pop_i) begin
          head_q <= next_ptr(head_q);
        end
        if (append) begin
          tail_q <= next_ptr(tail_q);
        end
      end
    end

    assign oldest      = head_q;
    assign write_index = tail_q;
    assign pop_index   = head_q;
    assign pop_ready   = valid_q[head_q];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      count_q <= '0;
    end else begin
      if (pop_i) begin
        valid_q[pop_index] <= 1'b0;
      end
      if (append) begin
        valid_q[write_index] <= 1'b1;
      end
      count_q <= count_q + CountW'(append) - CountW'(pop_i);
    end
  end

  always_ff @(posedge clk) begin
    if (append) begin
      row_q[write_index]  <= push_row_i;
      data_q[write_index] <= push_data_i;
    end
    if (replace) begin
      data_q[push_index] <= push_data_i;
    end
  end

  assign empty_o     = count_q == '0;
  assign head_row_o  = row_q[pop_index];
  assign head_data_o = data_q[pop_index];
  assign count_o     = count_q;

  // SEARCH
  // With Coalesce a row has at most one entry, so the matches select the
  // data by AND-OR. Without it entries are visited from the oldest, so the
  // last match is the newest.
  logic [Depth-1:0] search_match;

  always_comb begin
    for (int unsigned entry = 0; entry < Depth; entry++) begin
      search_match[entry] = valid_q[entry] && row_q[entry] == search_row_i;
    end
  end

  if (Coalesce) begin : g_search_one
    logic [$bits(data_t)-1:0] search_bits;

    always_comb begin
      search_bits = '0;
      for (int unsigned entry = 0; entry < Depth; entry++) begin
        search_bits = search_bits | ({$bits(data_t) {search_match[entry]}} & data_q[entry]);
      end
    end

    assign search_hit_o  = |search_match;
    assign search_data_o = data_t'(search_bits);
  end else begin : g_search_newest
    logic [PtrW-1:0] search_index;

    always_comb begin
      logic [PtrW-1:0] index;
      search_hit_o = 1'b0;
      search_index = oldest;
      index        = oldest;
      for (int unsigned age = 0; age < Depth; age++) begin
        if (search_match[index]) begin
          search_hit_o = 1'b1;
          search_index = index;
        end
        index = next_ptr(index);
      end
    end

    assign search_data_o = data_q[search_index];
  end

  // PINS
  // A pinned entry is not drained. Each count falls by one a cycle, and a
  // new pin keeps the longer of the two.

  if (Coalesce) begin : g_pins
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pin_q <= '0;
      end else begin
        for (int unsigned entry = 0; entry < Depth; entry++) begin
          logic [PinW-1:0] count;
          count = (pin_q[entry] != '0) ? pin_q[entry] - PinW'(1) : '0;
          if (push_i && ((append && PtrW'(entry) == write_index) ||
                         (replace && PtrW'(entry) == push_index)) && push_pin_i > count) begin
            count = push_pin_i;
          end
          if (search_pin_i && search_match[entry] && search_pin_cycles_i > count) begin
            count = search_pin_cycles_i;
          end
          pin_q[entry] <= count;
        end
      end
    end
  end else begin : g_no_pins
    assign pin_q = '0;

    logic unused_pins;

    assign unused_pins = ^{push_pin_i, search_pin_i, search_pin_cycles_i, push_index, push_hit};
  end

  assign head_pinned_o = !empty_o && !pop_ready;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      append |-> (count_q < CountW'(Depth)) || (!Coalesce && pop_i))
  else $error("rcc_ctx_wbuf: write into a full buffer");

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop_i |-> !empty_o)
  else $error("rcc_ctx_wbuf: drain of an empty buffer");

  a_count_matches :
  assert property (@(posedge clk) disable iff (!rst_n) count_q == CountW'($countones(valid_q)))
  else $error("rcc_ctx_wbuf: count and valid bits disagree");

  a_no_pinned_pop :
  assert property (@(posedge clk) disable iff (!rst_n) pop_i |-> pin_q[pop_index] == '0)
  else $error("rcc_ctx_wbuf: drain of a pinned entry");

  a_no_replace_popped :
  assert property (@(posedge clk) disable iff (!rst_n) replace && pop_i |-> push_index != pop_index)
  else $error("rcc_ctx_wbuf: write replaced an entry as it drained");

  // With Coalesce a row is buffered at most once
  if (Coalesce) begin : g_row_check
    for (genvar first = 0; first < Depth; first++) begin : g_first
      for (genvar second = first + 1; second < Depth; second++) begin : g_second
        a_one_entry_per_row :
        assert property (@(posedge clk) disable iff (!rst_n)
            valid_q[first] && valid_q[second] |-> row_q[first] != row_q[second])
        else $error("rcc_ctx_wbuf: row buffered twice");
      end
    end
  end
`endif

endmodule
