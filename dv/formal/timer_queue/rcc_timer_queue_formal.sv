// Proof harness of the request queue of rcc_timer_bank, on one row of arbitrary number and start entry.
module rcc_timer_queue_formal #(
    parameter int unsigned QueueDepth  = 4,
    parameter int unsigned WordW       = 1,
    parameter int unsigned CoarseW     = 2,
    parameter int unsigned FrameCycles = 4
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               init_active_i,
    input  logic [  WordW-1:0] init_word_i,
    input  logic               slot_i,
    input  logic               reserved_i,
    input  logic [CoarseW-1:0] now_coarse_i,
    // Requests before the bank's request stage, taken while room_o is set
    input  logic               a_req_i,
    input  logic [WordW+1:0]   a_row_i,
    input  logic [CoarseW+3:0] a_op_i,
    input  logic               b_req_i,
    input  logic [WordW+1:0]   b_row_i,
    input  logic [CoarseW+3:0] b_op_i,
    output logic               room_o,
    output logic               found_valid_o,
    input  logic               found_pop_i,
    // Sampled during reset: the row watched and the entry it starts from
    input  logic [WordW+1:0]   watch_row_i,
    input  logic [CoarseW+1:0] start_entry_i
);

  localparam int unsigned RowW = WordW + 2;
  localparam int unsigned CountW = $clog2(QueueDepth + 1);

  typedef struct packed {
    logic               armed;
    logic               pending;
    logic [CoarseW-1:0] deadline;
  } entry_t;

  typedef struct packed {
    logic               write;
    logic               armed;
    logic               cond;
    logic               clear;
    logic [CoarseW-1:0] value;
  } op_t;

  // REQUEST STAGE
  // As in the timer unit, a request taken this cycle reaches the bank in the next.
  logic            a_valid_q;
  logic            b_valid_q;
  logic [RowW-1:0] a_row_q;
  logic [RowW-1:0] b_row_q;
  op_t             a_op_q;
  op_t             b_op_q;
  logic            a_take;
  logic            b_take;
  logic            found_pop;

  assign a_take = a_req_i && room_o;
  assign b_take = b_req_i && room_o;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_valid_q <= 1'b0;
      b_valid_q <= 1'b0;
    end else begin
      a_valid_q <= a_take;
      b_valid_q <= b_take;
    end
  end

  always_ff @(posedge clk) begin
    a_row_q <= a_row_i;
    a_op_q  <= a_op_i;
    b_row_q <= b_row_i;
    b_op_q  <= b_op_i;
  end

  // The found register is popped only when it holds a check and loads none
  assign found_pop = found_pop_i && found_valid_o && u_bank.fire == '0;

  logic [   RowW-1:0] found_row;
  logic [CoarseW-1:0] found_deadline;

  rcc_timer_bank #(
      .RowW       (RowW),
      .WordW      (WordW),
      .CoarseW    (CoarseW),
      .QueueDepth (QueueDepth),
      .FrameCycles(FrameCycles),
      .op_t       (op_t),
      .entry_t    (entry_t)
  ) u_bank (
      .clk             (clk),
      .rst_n           (rst_n),
      .init_active_i   (init_active_i),
      .init_word_i     (init_word_i),
      .slot_i          (slot_i),
      .reserved_i      (reserved_i),
      .now_coarse_i    (now_coarse_i),
      .a_valid_i       (a_valid_q),
      .a_row_i         (a_row_q),
      .a_op_i          (a_op_q),
      .b_valid_i       (b_valid_q),
      .b_row_i         (b_row_q),
      .b_op_i          (b_op_q),
      .room_o          (room_o),
      .found_valid_o   (found_valid_o),
      .found_row_o     (found_row),
      .found_deadline_o(found_deadline),
      .found_pop_i     (found_pop)
  );

  // OP MEANING
  // A write sets the deadline and armed bit, a compare disarms when the
  // deadline equals its value, and clear ends a pending check.
  function automatic entry_t apply_op(entry_t entry, op_t op);
    entry_t result;
    result = entry;
    if (op.write) begin
      result.deadline = op.value;
      result.armed    = op.armed;
    end else if (op.cond && entry.deadline == op.value) begin
      result.armed = 1'b0;
    end
    if (op.clear) begin
      result.pending = 1'b0;
    end
    return result;
  endfunction

  // The timer unit's ops: a write, a compare that clears, or a clear alone
  function automatic logic op_shape(op_t op);
    return op.write ? !op.cond : op.clear;
  endfunction

  // WATCHED ROW
  // Every request of the row is applied to the reference entry as it enters
  // the bank, a before b, and every op of the row that leaves the queue for
  // the table is applied to the sent entry. Both start from the same value.
  logic   [RowW-1:0] watch_row_q;
  entry_t            reference_q;
  entry_t            sent_q;
  entry_t            reference_next;
  entry_t            queued_effect;  // the sent entry with the queued ops applied
  logic              head_leaves;
  logic              row_queued;

  assign head_leaves = u_bank.take_request && u_bank.queue_row_q[0] == watch_row_q;

  always_comb begin
    reference_next = reference_q;
    if (a_valid_q && a_row_q == watch_row_q) begin
      reference_next = apply_op(reference_next, a_op_q);
    end
    if (b_valid_q && b_row_q == watch_row_q) begin
      reference_next = apply_op(reference_next, b_op_q);
    end
  end

  always_comb begin
    queued_effect = sent_q;
    row_queued    = 1'b0;
    for (int i = 0; i < QueueDepth; i++) begin
      if (CountW'(i) < u_bank.count_q && u_bank.queue_row_q[i] == watch_row_q) begin
        queued_effect = apply_op(queued_effect, u_bank.queue_op_q[i]);
        row_queued    = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_row_q <= watch_row_i;
      reference_q <= start_entry_i;
      sent_q      <= start_entry_i;
    end else begin
      reference_q <= reference_next;
      if (head_leaves) begin
        sent_q <= apply_op(sent_q, u_bank.queue_op_q[0]);
      end
    end
  end

  // INVARIANTS
  // Internal facts that make the properties above inductive
  logic queued_shapes;
  logic stage_fits;

  always_comb begin
    queued_shapes = (!a_valid_q || op_shape(a_op_q)) && (!b_valid_q || op_shape(b_op_q));
    for (int i = 0; i < QueueDepth; i++) begin
      if (CountW'(i) < u_bank.count_q && !op_shape(u_bank.queue_op_q[i])) begin
        queued_shapes = 1'b0;
      end
    end
  end

  assign stage_fits = (CountW + 1)'(u_bank.count_q) + (CountW + 1)'(a_valid_q) +
      (CountW + 1)'(b_valid_q) <= (CountW + 1)'(QueueDepth) &&
      !(a_valid_q && b_valid_q && a_row_q == b_row_q);

  // PROOF FORM
`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  m_reset_first :
  assume property (@(posedge clk) started_q || !rst_n);
  m_op_shape :
  assume property (@(posedge clk) !rst_n || ((!a_req_i || op_shape(a_op_i)) &&
      (!b_req_i || op_shape(b_op_i))));
  m_two_rows :
  assume property (@(posedge clk) !rst_n || !(a_req_i && b_req_i && a_row_i == b_row_i));

  f_room :
  assert property (@(posedge clk) !rst_n || u_bank.next_count <= (CountW + 1)'(QueueDepth));
  f_effect :
  assert property (@(posedge clk) !rst_n || queued_effect == reference_q);
  f_drained :
  assert property (@(posedge clk) !rst_n || row_queued || sent_q == reference_q);

  h_shapes :
  assert property (@(posedge clk) !rst_n || queued_shapes);
  h_stage_fits :
  assert property (@(posedge clk) !rst_n || stage_fits);

  f_cover_merge :
  cover property (@(posedge clk) rst_n && a_valid_q && a_row_q == watch_row_q &&
      u_bank.a_merge_at != '0 && u_bank.count_q == CountW'(QueueDepth - 2));
  f_cover_full :
  cover property (@(posedge clk) rst_n && u_bank.count_q == CountW'(QueueDepth) && head_leaves);
`endif

  // SIMULATION FORM
`ifndef FORMAL
  s_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_bank.next_count <= (CountW + 1)'(QueueDepth))
  else $error("rcc_timer_queue_formal: request queue overflow");

  s_effect :
  assert property (@(posedge clk) disable iff (!rst_n) queued_effect == reference_q)
  else $error("rcc_timer_queue_formal: queued ops of the row differ from its requests");

  s_drained :
  assert property (@(posedge clk) disable iff (!rst_n) !row_queued |-> sent_q == reference_q)
  else $error("rcc_timer_queue_formal: ops sent for the row differ from its requests");

  s_shapes :
  assert property (@(posedge clk) disable iff (!rst_n) queued_shapes)
  else $error("rcc_timer_queue_formal: queued op of a shape that the timer unit never makes");

  s_stage_fits :
  assert property (@(posedge clk) disable iff (!rst_n) stage_fits)
  else $error("rcc_timer_queue_formal: request stage does not fit the queue");

  s_caller_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      (a_req_i -> op_shape(a_op_i)) && (b_req_i -> op_shape(b_op_i)))
  else $error("rcc_timer_queue_formal: stimulus sent an op that the timer unit never makes");

  s_caller_rows :
  assert property (@(posedge clk) disable iff (!rst_n) a_req_i && b_req_i |-> a_row_i != b_row_i)
  else $error("rcc_timer_queue_formal: stimulus sent both requests to one row");
`endif

endmodule
