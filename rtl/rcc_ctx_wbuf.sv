// Write buffer shared by the context banks, searched by flow on every read.
module rcc_ctx_wbuf #(
    parameter int unsigned Depth  = 21,
    parameter int unsigned Banks  = 16,
    parameter int unsigned FlowW  = 14,
    parameter type         data_t = logic,
    parameter int unsigned Ports  = 2,
    parameter bit          Pins   = 1'b0,   // keep pin counts and report released reservations
    parameter int unsigned PinW   = 4,
    parameter int unsigned Lanes  = 2       // RAM writes a cycle, fixed
) (
    input logic clk,
    input logic rst_n,

    // Writes in. A write of a buffered flow replaces its word, and
    // push_hit_o says whether the flow is buffered.
    input  logic                      push_i,
    input  logic  [        FlowW-1:0] push_flow_i,
    input  logic  [$clog2(Banks)-1:0] push_bank_i,
    input  data_t                     push_data_i,
    input  logic  [         PinW-1:0] push_pin_i,
    output logic                      push_hit_o,

    // Searches. A port's hit can pin its entry.
    input  logic  [Ports-1:0][FlowW-1:0] search_flow_i,
    input  logic  [Ports-1:0]            search_pin_i,
    input  logic  [ PinW-1:0]            search_pin_cycles_i,
    output logic  [Ports-1:0]            search_hit_o,
    output data_t [Ports-1:0]            search_data_o,

    // Up to two entries a cycle to the RAMs of banks that are not read. At
    // most two banks are read in a cycle, and the reads come late.
    input  logic                                             drain_enable_i,
    input  logic  [          Banks-1:0]                      read_i,
    output logic  [          Lanes-1:0]                      drain_o,
    output logic  [          Lanes-1:0][          Banks-1:0] drain_bank_o,
    output logic  [          Lanes-1:0][          FlowW-1:0] drain_flow_o,
    output data_t [          Lanes-1:0]                      drain_data_o,
    output logic  [          Lanes-1:0]                      drain_release_o,
    output logic  [          Banks-1:0][$clog2(Depth+1)-1:0] bank_count_o,
    output logic  [$clog2(Depth+1)-1:0]                      count_o
);

  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned Reads = 2;  // banks read in a cycle at most
  localparam int unsigned Backlog = 2;  // buffered writes that put a bank ahead in the drain order

  if (Depth < 2) begin : g_depth_check
    $error("rcc_ctx_wbuf: Depth must be at least 2");
  end
  if (Lanes < Reads + 1) begin : g_lanes_check
    $error("rcc_ctx_wbuf: the drain needs a lane more than the %0d reads", Reads);
  end

  typedef logic [Depth-1:0] entries_t;

  // ENTRIES
  entries_t                          valid_q;
  logic     [ Depth-1:0][ FlowW-1:0] flow_q;
  logic     [ Depth-1:0][ Banks-1:0] bank_q;  // one-hot
  data_t    [ Depth-1:0]             data_q;
  logic     [CountW-1:0]             count_q;
  logic     [ Banks-1:0][CountW-1:0] bank_count_q;

  function automatic entries_t lowest(entries_t set);
    entries_t pick;
    logic     found;
    pick  = '0;
    found = 1'b0;
    for (int unsigned entry = 0; entry < Depth; entry++) begin
      if (set[entry] && !found) begin
        pick[entry] = 1'b1;
        found       = 1'b1;
      end
    end
    return pick;
  endfunction

  function automatic data_t data_of(entries_t pick, data_t [Depth-1:0] words);
    logic [$bits(data_t)-1:0] bits;
    bits = '0;
    for (int unsigned entry = 0; entry < Depth; entry++) begin
      bits = bits | ({$bits(data_t) {pick[entry]}} & words[entry]);
    end
    return data_t'(bits);
  endfunction

  // PUSH
  entries_t push_match;
  entries_t free_first;
  entries_t replace_sel;
  entries_t append_sel;
  entries_t write_sel;
  logic     append;

  always_comb begin
    for (int unsigned entry = 0; entry < Depth; entry++) begin
      push_match[entry] = valid_q[entry] && flow_q[entry] == push_flow_i;
    end
  end

  assign free_first  = lowest(~valid_q);
  assign push_hit_o  = push_match != '0;
  assign append      = push_i && !push_hit_o;
  assign replace_sel = push_i ? push_match : '0;
  assign append_sel  = append ? free_first : '0;
  assign write_sel   = replace_sel | append_sel;

  // SEARCH
  logic [Ports-1:0][Depth-1:0] search_match;

  for (genvar port = 0; port < Ports; port++) begin : g_search
    always_comb begin
      for (int unsigned entry = 0; entry < Depth; entry++) begin
        search_match[port][entry] = valid_q[entry] && flow_q[entry] == search_flow_i[port];
      end
    end

    assign search_hit_o[port]  = search_match[port] != '0;
    assign search_data_o[port] = data_of(search_match[port], data_q);
  end

  // DRAIN CHOICE
  // Three lanes, one more than the banks read in a cycle, each offer the
  // lowest entry of a distinct bank, chosen from the registers alone: banks
  // with a backlog first, then in an order that rotates past the last bank
  // drained. A lane writes unless its bank is read, so a bank that is not
  // read and holds a write always drains. The reads come late and only
  // gate the writes.
  logic     [Banks-1:0]            occupied;
  logic     [Banks-1:0]            backlog;
  logic     [Banks-1:0]            occupied_q;  // a write of the bank is buffered
  logic     [Banks-1:0]            backlog_q;  // Backlog or more writes of the bank
  logic     [Banks-1:0]            bank_after_q;  // banks past the last one drained
  logic     [Banks-1:0][Depth-1:0] bank_first;  // lowest entry of each bank
  entries_t [Lanes-1:0]            lane_sel;

  assign occupied = occupied_q;
  assign backlog  = backlog_q;

  always_comb begin
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      entries_t column;
      for (int unsigned entry = 0; entry < Depth; entry++) begin
        column[entry] = valid_q[entry] && bank_q[entry][bank];
      end
      bank_first[bank] = lowest(column);
    end
  end

  // The banks stand in four classes, class-major: backlog past the rotation
  // point, backlog before it, then the others in the same two parts. A
  // prefix count over that order ranks every occupied bank in log depth,
  // and lane k takes the bank ranked k. Counts are thermometer codes that
  // saturate past the lanes (bit i set for a count above i), so each step
  // is two gates deep.
  localparam int unsigned Classes = 4;
  localparam int unsigned Slots = Classes * Banks;
  localparam int unsigned Stages = $clog2(Slots);

  typedef logic [Lanes:0] rank_t;

  function automatic rank_t rank_add(rank_t first, rank_t second);
    rank_t sum;
    for (int unsigned bit_index = 0; bit_index <= Lanes; bit_index++) begin
      sum[bit_index] = first[bit_index] || second[bit_index];
      for (int unsigned low = 0; low < bit_index; low++) begin
        sum[bit_index] = sum[bit_index] || (first[low] && second[bit_index-1-low]);
      end
    end
    return sum;
  endfunction

  logic  [Slots-1:0] order;
  rank_t             rank  [Slots];

  always_comb begin
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      order[0*Banks+bank] = occupied[bank] && backlog[bank] && bank_after_q[bank];
      order[1*Banks+bank] = occupied[bank] && backlog[bank] && !bank_after_q[bank];
      order[2*Banks+bank] = occupied[bank] && !backlog[bank] && bank_after_q[bank];
      order[3*Banks+bank] = occupied[bank] && !backlog[bank] && !bank_after_q[bank];
    end
  end

  // One array per stage, so that no array feeds itself
  for (genvar stage = 0; stage <= Stages; stage++) begin : g_rank
    localparam int unsigned Step = (1 << stage) >> 1;  // distance added in this stage

    rank_t count[Slots];

    for (genvar slot = 0; slot < Slots; slot++) begin : g_slot
      if (stage == 0) begin : g_start
        assign count[slot] = {{Lanes{1'b0}}, order[slot]};
      end else if (slot >= Step) begin : g_add
        assign count[slot] = rank_add(
            g_rank[stage-1].count[slot], g_rank[stage-1].count[slot-Step]
        );
      end else begin : g_keep
        assign count[slot] = g_rank[stage-1].count[slot];
      end
    end
  end

  for (genvar slot = 0; slot < Slots; slot++) begin : g_final
    assign rank[slot] = g_rank[Stages].count[slot];
  end

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      drain_bank_o[lane] = '0;
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        if (order[slot] && rank[slot][lane] && !rank[slot][lane+1]) begin
          drain_bank_o[lane][slot%Banks] = 1'b1;
        end
      end
    end
  end

  // LANES
  entries_t             drain_sel;
  logic     [Lanes-1:0] lane_keep;  // the drained entry is replaced in the same cycle
  logic     [Lanes-1:0] leave;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    always_comb begin
      lane_sel[lane] = '0;
      for (int unsigned bank = 0; bank < Banks; bank++) begin
        lane_sel[lane] = lane_sel[lane] | ({Depth{drain_bank_o[lane][bank]}} & bank_first[bank]);
      end
      drain_flow_o[lane] = '0;
      for (int unsigned entry = 0; entry < Depth; entry++) begin
        drain_flow_o[lane] = drain_flow_o[lane] | ({FlowW{lane_sel[lane][entry]}} & flow_q[entry]);
      end
    end

    assign drain_o[lane] = drain_enable_i && drain_bank_o[lane] != '0 &&
        (drain_bank_o[lane] & read_i) == '0;
    assign drain_data_o[lane] = data_of(lane_sel[lane], data_q);
    assign lane_keep[lane] = (lane_sel[lane] & replace_sel) != '0;
    assign leave[lane] = drain_o[lane] && !lane_keep[lane];
  end

  always_comb begin
    drain_sel = '0;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      drain_sel = drain_sel | (drain_o[lane] ? lane_sel[lane] : '0);
    end
  end

  // STATE
  logic [Banks-1:0] append_bank;
  logic [Banks-1:0] drained_banks;
  logic [Banks-1:0] bank_after_next;

  assign append_bank = append ? Banks'(1) << push_bank_i : '0;

  always_comb begin
    drained_banks = '0;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      drained_banks = drained_banks | (drain_o[lane] ? drain_bank_o[lane] : '0);
    end
  end

  // Bank counts step by one, so the sums are formed ahead of the late drains
  logic [Banks-1:0][CountW-1:0] bank_count_next;
  logic [Banks-1:0]             occupied_next;
  logic [Banks-1:0]             backlog_next;

  always_comb begin
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      logic gone;
      gone = 1'b0;
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        gone = gone || (leave[lane] && drain_bank_o[lane][bank]);
      end
      if (append_bank[bank] && !gone) begin
        bank_count_next[bank] = bank_count_q[bank] + CountW'(1);
        occupied_next[bank]   = 1'b1;
        backlog_next[bank]    = bank_count_q[bank] >= CountW'(Backlog - 1);
      end else if (gone && !append_bank[bank]) begin
        bank_count_next[bank] = bank_count_q[bank] - CountW'(1);
        occupied_next[bank]   = bank_count_q[bank] > CountW'(1);
        backlog_next[bank]    = bank_count_q[bank] > CountW'(Backlog);
      end else begin
        bank_count_next[bank] = bank_count_q[bank];
        occupied_next[bank]   = occupied_q[bank];
        backlog_next[bank]    = backlog_q[bank];
      end
    end
  end

  // The rotation moves past the highest bank drained
  always_comb begin
    logic seen;
    seen = 1'b0;
    for (int bank = Banks - 1; bank >= 0; bank--) begin
      if (drained_banks[bank]) begin
        seen = 1'b1;
      end
      bank_after_next[bank] = !seen;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q      <= '0;
      bank_after_q <= '1;
      count_q      <= '0;
      bank_count_q <= '0;
      occupied_q   <= '0;
      backlog_q    <= '0;
    end else begin
      valid_q <= (valid_q & ~drain_sel) | write_sel;
      count_q <= count_q + CountW'(append) - CountW'($countones(leave));
      bank_count_q <= bank_count_next;
      occupied_q   <= occupied_next;
      backlog_q    <= backlog_next;
      if (drained_banks != '0) begin
        bank_after_q <= bank_after_next;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned entry = 0; entry < Depth; entry++) begin
      if (write_sel[entry]) begin
        flow_q[entry] <= push_flow_i;
        bank_q[entry] <= Banks'(1) << push_bank_i;
        data_q[entry] <= push_data_i;
      end
    end
  end

  assign count_o      = count_q;
  assign bank_count_o = bank_count_q;

  // PINS
  // A pinned entry still drains, but its flow keeps its reservation. Each
  // count falls by one a cycle and a new pin keeps the longer of the two. A
  // new entry starts from its own pin.
  if (Pins) begin : g_pins
    logic     [Depth-1:0][PinW-1:0] pin_q;
    logic     [Depth-1:0][PinW-1:0] pin_next;
    entries_t                       pin_clear;

    always_comb begin
      for (int unsigned entry = 0; entry < Depth; entry++) begin
        logic [PinW-1:0] count;
        count = (pin_q[entry] != '0 && !append_sel[entry]) ? pin_q[entry] - PinW'(1) : '0;
        if (write_sel[entry] && push_pin_i > count) begin
          count = push_pin_i;
        end
        for (int unsigned port = 0; port < Ports; port++) begin
          if (search_pin_i[port] && search_match[port][entry] && search_pin_cycles_i > count) begin
            count = search_pin_cycles_i;
          end
        end
        pin_next[entry]  = count;
        pin_clear[entry] = count == '0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pin_q <= '0;
      end else begin
        pin_q <= pin_next;
      end
    end

    for (genvar lane = 0; lane < Lanes; lane++) begin : g_release
      assign drain_release_o[lane] = leave[lane] && (lane_sel[lane] & pin_clear) != '0;
    end
  end else begin : g_no_pins
    logic unused_pins;

    assign drain_release_o = '0;
    assign unused_pins     = ^{push_pin_i, search_pin_i, search_pin_cycles_i};
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) append |-> valid_q != '1)
  else $error("rcc_ctx_wbuf: write into a full buffer");

  a_count_matches :
  assert property (@(posedge clk) disable iff (!rst_n) count_q == CountW'($countones(valid_q)))
  else $error("rcc_ctx_wbuf: count and valid bits disagree");

  a_two_reads :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(read_i) <= Reads)
  else $error("rcc_ctx_wbuf: more than two banks read");

  for (genvar first = 0; first < Lanes; first++) begin : g_apart
    for (genvar second = first + 1; second < Lanes; second++) begin : g_second
      a_lanes_apart :
      assert property (@(posedge clk) disable iff (!rst_n)
          (drain_bank_o[first] & drain_bank_o[second]) == '0)
      else $error("rcc_ctx_wbuf: lanes %0d and %0d offer one bank", first, second);
    end
  end

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane_check
    a_drain_unread :
    assert property (@(posedge clk) disable iff (!rst_n) drain_o[lane] |-> $onehot(
        drain_bank_o[lane]
    ) && (drain_bank_o[lane] & read_i) == '0)
    else $error("rcc_ctx_wbuf: lane %0d drains into a bank that is read", lane);
  end

  // Any entry of a bank that is not read drains
  entries_t idle_bank;

  always_comb begin
    for (int unsigned entry = 0; entry < Depth; entry++) begin
      idle_bank[entry] = valid_q[entry] && (bank_q[entry] & read_i) == '0;
    end
  end

  a_drain_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_enable_i && idle_bank != '0 |-> drain_o != '0)
  else $error("rcc_ctx_wbuf: no drain with an entry of an idle bank");

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank_check
    entries_t in_bank;

    for (genvar entry = 0; entry < Depth; entry++) begin : g_entry
      assign in_bank[entry] = valid_q[entry] && bank_q[entry][bank];
    end

    a_bank_flags :
    assert property (@(posedge clk) disable iff (!rst_n)
        occupied_q[bank] == (bank_count_q[bank] != '0) &&
        backlog_q[bank] == (bank_count_q[bank] >= CountW'(Backlog)))
    else $error("rcc_ctx_wbuf: flags of bank %0d disagree with its count", bank);

    a_bank_count :
    assert property (@(posedge clk) disable iff (!rst_n) bank_count_q[bank] == CountW'($countones(
        in_bank
    )))
    else $error("rcc_ctx_wbuf: count of bank %0d disagrees with its entries", bank);
  end

  for (genvar first = 0; first < Depth; first++) begin : g_first
    for (genvar second = first + 1; second < Depth; second++) begin : g_second
      a_one_entry_per_flow :
      assert property (@(posedge clk) disable iff (!rst_n)
          valid_q[first] && valid_q[second] |-> flow_q[first] != flow_q[second])
      else $error("rcc_ctx_wbuf: flow buffered twice");
    end
  end
`endif

endmodule
