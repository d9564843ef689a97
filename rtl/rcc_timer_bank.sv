// One bank of the RTO deadline table: request queue, RAM pipeline and scanner.
module rcc_timer_bank
  import rcc_pkg::*;
#(
    parameter int unsigned RowW        = 10,     // flow row inside the bank
    parameter int unsigned WordW       = 8,      // RAM word, four rows
    parameter int unsigned CoarseW     = 22,     // stored deadline width
    parameter int unsigned QueueDepth  = 8,
    parameter int unsigned FrameCycles = 16,     // cycles between reserved scanner slots
    parameter type         op_t        = logic,
    parameter type         entry_t     = logic
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               init_active_i,
    input  logic [  WordW-1:0] init_word_i,
    input  logic               slot_i,            // a RAM read may start this cycle
    input  logic               reserved_i,        // this slot belongs to the scanner
    input  logic [CoarseW-1:0] now_coarse_i,
    // Requests of this cycle, a applied before b
    input  logic               a_valid_i,
    input  logic [   RowW-1:0] a_row_i,
    input  op_t                a_op_i,
    input  logic               b_valid_i,
    input  logic [   RowW-1:0] b_row_i,
    input  op_t                b_op_i,
    output logic               room_o,            // two more requests can be taken
    // Checks fired by the scanner, oldest slot first
    output logic               found_valid_o,
    output logic [   RowW-1:0] found_row_o,
    output logic [CoarseW-1:0] found_deadline_o,
    input  logic               found_pop_i
);

  // PARAMETERS
  localparam int unsigned SlotW = 2;
  localparam int unsigned Slots = 1 << SlotW;
  localparam int unsigned Words = 1 << WordW;
  localparam int unsigned Rows = 1 << RowW;
  localparam int unsigned CountW = $clog2(QueueDepth + 1);
  localparam int unsigned ScanBound = Words * FrameCycles;

  if (QueueDepth < 4) begin : g_depth_check
    $error("rcc_timer_bank: a queue of %0d cannot keep room for two requests", QueueDepth);
  end
  if (WordW < 1 || RowW != WordW + SlotW) begin : g_row_check
    $error("rcc_timer_bank: %0d rows do not make RAM words of %0d", RowW, Slots);
  end

  typedef entry_t [Slots-1:0] word_t;

  // OP RULES
  // A newer op of a row merges into the queued one when the pair composes
  // without reading the entry. A disarm behind a queued write or disarm is
  // appended instead, since its outcome depends on the stored deadline.
  function automatic logic can_merge(logic older_write, logic older_cond, logic newer_write,
                                     logic newer_cond);
    return newer_write || !newer_cond || !(older_write || older_cond);
  endfunction

  function automatic op_t compose(op_t older, op_t newer);
    op_t result;
    result = newer;
    if (newer.write) begin
      result.clear = older.clear || newer.clear;
    end else if (!newer.cond) begin
      result       = older;
      result.clear = 1'b1;
    end
    return result;
  endfunction

  function automatic entry_t apply(entry_t entry, op_t op);
    entry_t result;
    result = entry;
    if (op.write) begin
      result.deadline = op.value;
      result.armed    = op.armed;
    end else if (op.cond && (entry.deadline == op.value)) begin
      result.armed = 1'b0;
    end
    if (op.clear) begin
      result.pending = 1'b0;
    end
    return result;
  endfunction

  // Expired when now is at or past the deadline, modulo 2^CoarseW. A deadline
  // is at most a quarter of the range ahead, so half the range tells them apart.
  function automatic logic expired(logic [CoarseW-1:0] deadline, logic [CoarseW-1:0] now);
    logic [CoarseW-1:0] ahead;
    ahead = deadline - now;
    return (ahead == '0) || ahead[CoarseW-1];
  endfunction

  function automatic logic [Slots-1:0] due_of(word_t word, logic [CoarseW-1:0] now);
    logic [Slots-1:0] result;
    for (int s = 0; s < Slots; s++) begin
      result[s] = word[s].armed && !word[s].pending && expired(word[s].deadline, now);
    end
    return result;
  endfunction

  // SLOT CHOICE
  // Every other cycle is a read slot. The reserved slot goes to the scanner,
  // any other to the queue head, or to the scanner when the queue is empty.
  logic [CountW-1:0] count_q;
  logic [  RowW-1:0] queue_row_q  [QueueDepth];
  op_t               queue_op_q   [QueueDepth];
  logic              op_slot;
  logic              take_request;
  logic              take_scan;
  logic [ WordW-1:0] scan_word_q;

  assign op_slot      = slot_i && !init_active_i;
  assign take_request = op_slot && !reserved_i && (count_q != '0);
  assign take_scan    = op_slot && !take_request;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_word_q <= '0;
    end else if (take_scan) begin
      scan_word_q <= scan_word_q + WordW'(1);
    end
  end

  // REQUEST QUEUE
  // Entry 0 is the head. A request merges into the youngest queued op of its
  // row when they compose, else it is appended. The head leaving this cycle
  // takes no merge.
  logic [QueueDepth-1:0] a_match;
  logic [QueueDepth-1:0] b_match;
  logic [QueueDepth-1:0] a_merge_at;
  logic [QueueDepth-1:0] b_merge_at;
  logic                  a_append;
  logic                  b_append;
  logic [      RowW-1:0] grown_row   [QueueDepth+2];
  op_t                   grown_op    [QueueDepth+2];
  logic [      CountW:0] grown_count;
  logic [      CountW:0] next_count;

  always_comb begin
    logic a_seen;
    logic b_seen;
    for (int i = 0; i < QueueDepth; i++) begin
      a_match[i] = (CountW'(i) < count_q) && !(take_request && (i == 0)) &&
          (queue_row_q[i] == a_row_i);
      b_match[i] = (CountW'(i) < count_q) && !(take_request && (i == 0)) &&
          (queue_row_q[i] == b_row_i);
    end
    a_seen = 1'b0;
    b_seen = 1'b0;
    for (int i = QueueDepth - 1; i >= 0; i--) begin
      a_merge_at[i] = a_valid_i && a_match[i] && !a_seen &&
          can_merge(queue_op_q[i].write, queue_op_q[i].cond, a_op_i.write, a_op_i.cond);
      b_merge_at[i] = b_valid_i && b_match[i] && !b_seen &&
          can_merge(queue_op_q[i].write, queue_op_q[i].cond, b_op_i.write, b_op_i.cond);
      a_seen = a_seen || a_match[i];
      b_seen = b_seen || b_match[i];
    end
  end

  assign a_append = a_valid_i && (a_merge_at == '0);
  assign b_append = b_valid_i && (b_merge_at == '0);

  always_comb begin
    for (int i = 0; i < QueueDepth; i++) begin
      grown_row[i] = queue_row_q[i];
      grown_op[i]  = queue_op_q[i];
      if (a_merge_at[i]) begin
        grown_op[i] = compose(queue_op_q[i], a_op_i);
      end
      if (b_merge_at[i]) begin
        grown_op[i] = compose(queue_op_q[i], b_op_i);
      end
    end
    for (int i = QueueDepth; i < QueueDepth + 2; i++) begin
      grown_row[i] = '0;
      grown_op[i]  = '0;
    end

    for (int i = 0; i < QueueDepth + 2; i++) begin
      if (a_append && ((CountW + 1)'(i) == {1'b0, count_q})) begin
        grown_row[i] = a_row_i;
        grown_op[i]  = a_op_i;
      end
      if (b_append && ((CountW + 1)'(i) == {1'b0, count_q} + (CountW + 1)'(a_append))) begin
        grown_row[i] = b_row_i;
        grown_op[i]  = b_op_i;
      end
    end
  end

  assign grown_count = {1'b0, count_q} + (CountW + 1)'(a_append) + (CountW + 1)'(b_append);
  assign next_count  = grown_count - (CountW + 1)'(take_request);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else begin
      count_q <= CountW'(next_count);
    end
  end

  // ROOM
  // A request taken now reaches the queue one cycle after the ones already
  // in the request stage, before this bank pops again, so room is kept for
  // both of those and two more.
  assign room_o = ({1'b0, count_q} + (CountW + 1)'(a_valid_i) + (CountW + 1)'(b_valid_i)) <=
      (CountW + 1)'(QueueDepth - 2);

  always_ff @(posedge clk) begin
    for (int i = 0; i < QueueDepth; i++) begin
      queue_row_q[i] <= take_request ? grown_row[i+1] : grown_row[i];
      queue_op_q[i]  <= take_request ? grown_op[i+1] : grown_op[i];
    end
  end

  // RAM
  // Reads start in even cycles and writes land in odd ones, three cycles
  // after their read, so the port never sees both in one cycle.
  logic              ram_req;
  logic              ram_we;
  logic  [WordW-1:0] ram_addr;
  word_t             ram_wdata;
  word_t             ram_rdata;
  logic              write_q;
  logic  [WordW-1:0] write_word_q;
  word_t             write_data_q;

  always_comb begin
    ram_req   = op_slot;
    ram_we    = 1'b0;
    ram_addr  = take_request ? queue_row_q[0][RowW-1:SlotW] : scan_word_q;
    ram_wdata = write_data_q;
    if (init_active_i) begin
      ram_req   = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = init_word_i;
      ram_wdata = '0;
    end else if (write_q) begin
      ram_req  = 1'b1;
      ram_we   = 1'b1;
      ram_addr = write_word_q;
    end
  end

  rcc_ram_sp #(
      .Depth(Words),
      .Width($bits(word_t))
  ) u_ram (
      .clk    (clk),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // READ STAGES
  // The op one slot ahead writes after this op's read, so its result is
  // forwarded when both touch one word.
  logic            s1_valid_q;
  logic            s1_scan_q;
  logic [RowW-1:0] s1_row_q;
  op_t             s1_op_q;
  logic            s2_valid_q;
  logic            s2_scan_q;
  logic            s2_forward_q;
  logic [RowW-1:0] s2_row_q;
  op_t             s2_op_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= op_slot;
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (op_slot) begin
      s1_scan_q <= take_scan;
      s1_row_q  <= take_request ? queue_row_q[0] : {scan_word_q, SlotW'(0)};
      s1_op_q   <= queue_op_q[0];
    end
    if (s1_valid_q) begin
      s2_scan_q    <= s1_scan_q;
      s2_row_q     <= s1_row_q;
      s2_op_q      <= s1_op_q;
      s2_forward_q <= write_q && (write_word_q == s1_row_q[RowW-1:SlotW]);
    end
  end

  // UPDATE
  // A request rewrites its own slot. A scan marks every expired, armed slot
  // without a pending check as fired, when the found register is empty. Both
  // expiry tests use now as of the cycle before, so the one on a forwarded
  // word is done a cycle early and the select comes after the subtract.
  logic  [  SlotW-1:0] s2_slot;
  logic  [CoarseW-1:0] now_before_q;
  logic  [  Slots-1:0] forward_due_q;
  word_t               base;
  word_t               result;
  logic  [  Slots-1:0] due;
  logic  [  Slots-1:0] fire;
  logic                found_empty;
  logic                writes;

  always_ff @(posedge clk) begin
    now_before_q <= now_coarse_i;
    if (s1_valid_q) begin
      forward_due_q <= due_of(write_data_q, now_coarse_i);
    end
  end

  assign s2_slot = s2_row_q[SlotW-1:0];
  assign base    = s2_forward_q ? write_data_q : ram_rdata;
  assign due     = s2_forward_q ? forward_due_q : due_of(ram_rdata, now_before_q);

  always_comb begin
    fire   = (s2_valid_q && s2_scan_q && found_empty) ? due : '0;
    result = base;
    for (int s = 0; s < Slots; s++) begin
      result[s].pending = base[s].pending || fire[s];
    end
    if (!s2_scan_q) begin
      result[s2_slot] = apply(base[s2_slot], s2_op_q);
    end
    writes = s2_valid_q && (!s2_scan_q || (fire != '0));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q <= 1'b0;
    end else begin
      write_q <= writes;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid_q) begin
      write_word_q <= s2_row_q[RowW-1:SlotW];
      write_data_q <= result;
    end
  end

  // FOUND REGISTER
  // Checks of one scan wait here until the arbiter moves them to the check
  // FIFO. While any wait, this bank's scans fire nothing and leave pending
  // clear, so a skipped expiry is found again on the next visit.
  logic [Slots-1:0]              found_mask_q;
  logic [WordW-1:0]              found_word_q;
  logic [Slots-1:0][CoarseW-1:0] found_deadline_q;
  logic [SlotW-1:0]              found_slot;
  logic [Slots-1:0]              found_first;

  assign found_empty = (found_mask_q == '0);

  always_comb begin
    found_slot = '0;
    for (int s = Slots - 1; s >= 0; s--) begin
      if (found_mask_q[s]) begin
        found_slot = SlotW'(s);
      end
    end
    found_first = Slots'(1) << found_slot;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      found_mask_q <= '0;
    end else if (fire != '0) begin
      found_mask_q <= fire;
    end else if (found_pop_i) begin
      found_mask_q <= found_mask_q & ~found_first;
    end
  end

  always_ff @(posedge clk) begin
    if (fire != '0) begin
      found_word_q <= s2_row_q[RowW-1:SlotW];
      for (int s = 0; s < Slots; s++) begin
        found_deadline_q[s] <= base[s].deadline;
      end
    end
  end

  assign found_valid_o    = !found_empty;
  assign found_row_o      = {found_word_q, found_slot};
  assign found_deadline_o = found_deadline_q[found_slot];

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [Rows-1:0] sent_q;  // rows with a check fired and not yet answered
  logic [Slots-1:0] fire_again;
  longint unsigned cycle_q;
  longint unsigned visit_q[Words];
  logic [4:0] scan_gap_q;

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      fire_again[s] = fire[s] && sent_q[{s2_row_q[RowW-1:SlotW], SlotW'(s)}];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_q     <= '0;
      cycle_q    <= '0;
      scan_gap_q <= '0;
      for (int w = 0; w < Words; w++) begin
        visit_q[w] <= '0;
      end
    end else begin
      cycle_q <= cycle_q + 1;
      for (int s = 0; s < Slots; s++) begin
        if (fire[s]) begin
          sent_q[{s2_row_q[RowW-1:SlotW], SlotW'(s)}] <= 1'b1;
        end
      end
      if (s2_valid_q && !s2_scan_q && s2_op_q.clear) begin
        sent_q[s2_row_q] <= 1'b0;
      end
      if (init_active_i) begin
        scan_gap_q <= '0;
        for (int w = 0; w < Words; w++) begin
          visit_q[w] <= cycle_q;
        end
      end else if (take_scan) begin
        scan_gap_q           <= '0;
        visit_q[scan_word_q] <= cycle_q;
      end else if (scan_gap_q != '1) begin
        scan_gap_q <= scan_gap_q + 5'd1;
      end
    end
  end

  a_one_check :
  assert property (@(posedge clk) disable iff (!rst_n) fire_again == '0)
  else $error("rcc_timer_bank: second check fired for a row with one outstanding");

  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) next_count <= (CountW + 1)'(QueueDepth))
  else $error("rcc_timer_bank: request queue overflow");

  a_merge_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(a_valid_i && b_valid_i && (a_row_i == b_row_i)))
  else $error("rcc_timer_bank: both requests of one cycle for one row");

  a_port_free :
  assert property (@(posedge clk) disable iff (!rst_n) !(write_q && op_slot))
  else $error("rcc_timer_bank: read and write in one cycle");

  a_init_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !(init_active_i && (write_q || s2_valid_q)))
  else $error("rcc_timer_bank: table op during init");

  a_scan_gap :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(scan_gap_q) < FrameCycles)
  else $error("rcc_timer_bank: scanner idle for %0d cycles", scan_gap_q);

  a_scan_visit :
  assert property (@(posedge clk) disable iff (!rst_n)
                   take_scan |-> (cycle_q - visit_q[scan_word_q]) <= longint'(ScanBound))
  else
    $error(
        "rcc_timer_bank: word %0d not scanned for %0d cycles",
        scan_word_q,
        cycle_q - visit_q[scan_word_q]
    );

  a_found_pop :
  assert property (@(posedge clk) disable iff (!rst_n) found_pop_i |-> !found_empty && (fire == '0))
  else $error("rcc_timer_bank: found register popped while empty or loading");
`endif

endmodule
