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

    // Up to Lanes entries a cycle, each to the RAM of its bank unless that
    // bank is read. At most two banks are read in a cycle, and the reads
    // come late. The flow and word of a bank that is not offered are zero.
    input  logic                                             drain_enable_i,
    input  logic  [          Banks-1:0]                      read_i,
    output logic  [          Banks-1:0]                      drain_o,
    output logic  [          Banks-1:0][          FlowW-1:0] drain_flow_o,
    output data_t [          Banks-1:0]                      drain_data_o,
    output logic  [          Banks-1:0]                      drain_release_o,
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

  // Each entry tests all lower entries at once, so the pick is a wide NOR
  // and not a chain through the entries.
  function automatic entries_t lowest(entries_t set);
    entries_t pick;
    for (int unsigned entry = 0; entry < Depth; entry++) begin
      pick[entry] = set[entry] && (set & ((entries_t'(1) << entry) - entries_t'(1))) == '0;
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
  // Up to three banks, one more than the banks read in a cycle, offer
  // their lowest entry, chosen from the registers alone: banks with a
  // backlog first, then in an order that rotates past the last bank
  // drained. An offered bank is written unless it is read, so a bank that
  // is not read and holds a write always drains. The reads come late and
  // only gate the writes.
  logic [Banks-1:0]            occupied;
  logic [Banks-1:0]            backlog;
  logic [Banks-1:0]            occupied_q;  // a write of the bank is buffered
  logic [Banks-1:0]            backlog_q;  // Backlog or more writes of the bank
  logic [Banks-1:0]            bank_after_q;  // banks past the last one drained
  logic [Banks-1:0][Depth-1:0] bank_first;  // lowest entry of each bank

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

  // A bank drains ahead of another when it has a backlog and the other has
  // none, then when it lies past the rotation point and the other does not,
  // then when its index is lower. Every bank counts the occupied banks ahead
  // of it in thermometer counts (bit i set for a count above i) that
  // saturate at the lanes, four banks at a time and then in a tree, so lane
  // k takes the bank with k banks ahead.
  localparam int unsigned Groups = Banks / 4;
  localparam int unsigned Levels = $clog2(Groups);

  if (Banks < 4 || (1 << (Levels + 2)) != Banks) begin : g_banks_check
    $error("rcc_ctx_wbuf: Banks must be a power of two of at least 4");
  end

  typedef logic [Lanes-1:0] ahead_t;

  function automatic ahead_t ahead_of(logic [3:0] group);
    ahead_t count;
    for (int unsigned bit_index = 0; bit_index < Lanes; bit_index++) begin
      count[bit_index] = $countones(group) > bit_index;
    end
    return count;
  endfunction

  function automatic ahead_t ahead_add(ahead_t first, ahead_t second);
    ahead_t sum;
    for (int unsigned bit_index = 0; bit_index < Lanes; bit_index++) begin
      sum[bit_index] = first[bit_index] || second[bit_index];
      for (int unsigned low = 0; low < bit_index; low++) begin
        sum[bit_index] = sum[bit_index] || (first[low] && second[bit_index-1-low]);
      end
    end
    return sum;
  endfunction

  logic   [Banks-1:0][      1:0] drain_key;  // lower drains first
  logic   [Banks-1:0][Banks-1:0] ahead;  // ahead[bank][other]: other drains before bank
  ahead_t [Banks-1:0]            ahead_count;

  always_comb begin
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      drain_key[bank] = {!backlog[bank], !bank_after_q[bank]};
    end
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      for (int unsigned other = 0; other < Banks; other++) begin
        if (other < bank) begin
          ahead[bank][other] = occupied[other] && drain_key[other] <= drain_key[bank];
        end else if (other > bank) begin
          ahead[bank][other] = occupied[other] && drain_key[other] < drain_key[bank];
        end else begin
          ahead[bank][other] = 1'b0;
        end
      end
    end
  end

  for (genvar bank = 0; bank < Banks; bank++) begin : g_ahead
    for (genvar level = 0; level <= Levels; level++) begin : g_level
      ahead_t count[Groups>>level];

      for (genvar node = 0; node < (Groups >> level); node++) begin : g_node
        if (level == 0) begin : g_leaf
          assign count[node] = ahead_of(ahead[bank][4*node+:4]);
        end else begin : g_sum
          assign count[node] = ahead_add(
              g_level[level-1].count[2*node], g_level[level-1].count[2*node+1]
          );
        end
      end
    end

    assign ahead_count[bank] = g_level[Levels].count[0];
  end

  // LANES
  // The lanes carry the words of the offered banks. Flows, releases and
  // replacements are formed per bank from its lowest entry, ahead of the
  // choice, which then only gates them.
  logic     [Banks-1:0]            offered;
  logic     [Lanes-1:0][Banks-1:0] lane_bank;  // one-hot or zero
  entries_t                        entry_first;  // lowest entry of its bank
  ahead_t   [Depth-1:0]            entry_ahead;  // ahead count of the entry's bank
  entries_t [Lanes-1:0]            lane_sel;
  logic     [Banks-1:0][FlowW-1:0] head_flow;
  data_t    [Lanes-1:0]            lane_data;
  logic     [Banks-1:0]            head_keep;  // the head is replaced in the same cycle
  entries_t                        drain_sel;
  logic     [Banks-1:0]            leave;

  always_comb begin
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      offered[bank] = occupied[bank] && !ahead_count[bank][Lanes-1];
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        lane_bank[lane][bank] = occupied[bank] && ahead_count[bank] == ahead_t'((1 << lane) - 1);
      end
    end
  end

  // Each entry takes its lane from the ahead count of its own bank, so the
  // entry selects do not wait for the bank selects. Each of the two fans out
  // to every bit of a word.
  always_comb begin
    for (int unsigned entry = 0; entry < Depth; entry++) begin
      entry_first[entry] = 1'b0;
      entry_ahead[entry] = '0;
      for (int unsigned bank = 0; bank < Banks; bank++) begin
        entry_first[entry] = entry_first[entry] || bank_first[bank][entry];
        entry_ahead[entry] = entry_ahead[entry] | ({Lanes{bank_q[entry][bank]}} & ahead_count[bank]);
      end
    end
  end

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    always_comb begin
      for (int unsigned entry = 0; entry < Depth; entry++) begin
        lane_sel[lane][entry] = entry_first[entry] && entry_ahead[entry] == ahead_t'((1 << lane) - 1);
      end
    end

    assign lane_data[lane] = data_of(lane_sel[lane], data_q);
  end

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    always_comb begin
      head_flow[bank] = '0;
      for (int unsigned entry = 0; entry < Depth; entry++) begin
        head_flow[bank] = head_flow[bank] | ({FlowW{bank_first[bank][entry]}} & flow_q[entry]);
      end
      drain_data_o[bank] = '0;
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        drain_data_o[bank] = drain_data_o[bank] |
            ({$bits(data_t) {lane_bank[lane][bank]}} & lane_data[lane]);
      end
    end

    assign drain_flow_o[bank] = offered[bank] ? head_flow[bank] : '0;

    assign head_keep[bank] = (bank_first[bank] & replace_sel) != '0;
    assign drain_o[bank] = drain_enable_i && offered[bank] && !read_i[bank];
    assign leave[bank] = drain_o[bank] && !head_keep[bank];
  end

  always_comb begin
    drain_sel = '0;
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      drain_sel = drain_sel | (drain_o[bank] ? bank_first[bank] : '0);
    end
  end

  // STATE
  logic [Banks-1:0] append_bank;
  logic [Banks-1:0] bank_after_next;

  assign append_bank = append ? Banks'(1) << push_bank_i : '0;

  // Bank counts step by one, so the sums are formed ahead of the late drains
  logic [Banks-1:0][CountW-1:0] bank_count_next;
  logic [Banks-1:0]             occupied_next;
  logic [Banks-1:0]             backlog_next;

  always_comb begin
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      if (append_bank[bank] && !leave[bank]) begin
        bank_count_next[bank] = bank_count_q[bank] + CountW'(1);
        occupied_next[bank]   = 1'b1;
        backlog_next[bank]    = bank_count_q[bank] >= CountW'(Backlog - 1);
      end else if (leave[bank] && !append_bank[bank]) begin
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
      if (drain_o[bank]) begin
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
      if (drain_o != '0) begin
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
    entries_t                       pin_left;

    function automatic logic [PinW-1:0] pin_max(logic [PinW-1:0] first, logic [PinW-1:0] second);
      return (first > second) ? first : second;
    endfunction

    // The count of each outcome of the push is formed first, and the push's
    // entry selects, which come late and fan out to the words, only choose.
    always_comb begin
      for (int unsigned entry = 0; entry < Depth; entry++) begin
        logic [PinW-1:0] kept;
        logic [PinW-1:0] raise;
        logic [PinW-1:0] held;
        kept  = (pin_q[entry] != '0) ? pin_q[entry] - PinW'(1) : '0;
        raise = '0;
        for (int unsigned port = 0; port < Ports; port++) begin
          if (search_pin_i[port] && search_match[port][entry]) begin
            raise = search_pin_cycles_i;
          end
        end
        held = pin_max(kept, raise);
        if (append_sel[entry]) begin
          pin_next[entry] = pin_max(push_pin_i, raise);
        end else if (replace_sel[entry]) begin
          pin_next[entry] = pin_max(held, push_pin_i);
        end else begin
          pin_next[entry] = held;
        end
      end
    end

    // A release judges the lowest entry of a bank that it drains, which the
    // write of the cycle leaves alone (a replaced entry stays). Its pin is
    // therefore taken without the write, to keep the release off the push's
    // entry selects.
    always_comb begin
      for (int unsigned entry = 0; entry < Depth; entry++) begin
        pin_left[entry] = pin_q[entry] > PinW'(1);
        for (int unsigned port = 0; port < Ports; port++) begin
          if (search_pin_i[port] && search_match[port][entry] && search_pin_cycles_i != '0) begin
            pin_left[entry] = 1'b1;
          end
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pin_q <= '0;
      end else begin
        pin_q <= pin_next;
      end
    end

    for (genvar bank = 0; bank < Banks; bank++) begin : g_release
      assign drain_release_o[bank] = leave[bank] && (bank_first[bank] & ~pin_left) != '0;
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

  // The entry selects match the lowest entries of the lane's bank.
  entries_t [Lanes-1:0] lane_sel_of_banks;

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      lane_sel_of_banks[lane] = '0;
      for (int unsigned bank = 0; bank < Banks; bank++) begin
        lane_sel_of_banks[lane] = lane_sel_of_banks[lane] |
            ({Depth{lane_bank[lane][bank]}} & bank_first[bank]);
      end
    end
  end

  a_lane_entries :
  assert property (@(posedge clk) disable iff (!rst_n) lane_sel == lane_sel_of_banks)
  else $error("rcc_ctx_wbuf: lane entry selects disagree with the lane banks");

  a_offers_within_lanes :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(offered) <= Lanes)
  else $error("rcc_ctx_wbuf: more than %0d banks offered", Lanes);

  for (genvar bank = 0; bank < Banks; bank++) begin : g_drain_check
    a_drain_unread :
    assert property (@(posedge clk) disable iff (!rst_n)
        drain_o[bank] |-> occupied_q[bank] && !read_i[bank])
    else $error("rcc_ctx_wbuf: drain into bank %0d, which is read or empty", bank);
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
