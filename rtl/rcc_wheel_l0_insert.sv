// Level-0 insert stage: target slot times and the per-bank insert queues.
module rcc_wheel_l0_insert
  import rcc_pkg::*;
#(
    parameter rcc_cfg_t Cfg = RccCfgFull,
    parameter int unsigned FlowW = $clog2(Cfg.num_flows),
    parameter int unsigned DelayW = $clog2(Cfg.l0_slots) + 1,
    parameter int unsigned WheelW = 16,
    parameter int unsigned LagW = $clog2(Cfg.l0_slots) + 2,
    parameter int unsigned IssuedW = 12
) (
    input logic clk,
    input logic rst_n,

    // New inserts, two per cycle, delay in cycles after now
    input  logic [        1:0]             ins_valid_i,
    input  logic [        1:0][ FlowW-1:0] ins_flow_i,
    input  logic [        1:0][ClassW-1:0] ins_cls_i,
    input  logic [        1:0][DelayW-1:0] ins_delay_i,
    input  logic [IssuedW-1:0]             ins_now_i,    // low bits of the current time
    output logic                           ins_busy_o,
    output logic                           ins_full_o,

    // Inserts entering each bank queue in this cycle
    output logic [Cfg.l0_banks-1:0][1:0] entered_o,

    // Class positions: cursor and lag
    input logic [Cfg.num_classes-1:0][WheelW-1:0] cursor_i,
    input logic [Cfg.num_classes-1:0][  LagW-1:0] lag_i,

    // Queue heads, one per bank
    output logic [Cfg.l0_banks-1:0]              head_valid_o,
    output logic [Cfg.l0_banks-1:0][  FlowW-1:0] head_flow_o,
    output logic [Cfg.l0_banks-1:0][ ClassW-1:0] head_cls_o,
    output logic [Cfg.l0_banks-1:0][ WheelW-1:0] head_time_o,
    output logic [Cfg.l0_banks-1:0][IssuedW-1:0] head_issued_o,
    input  logic [Cfg.l0_banks-1:0]              head_pop_i
);

  // PARAMETERS
  localparam int unsigned NumClasses = Cfg.num_classes;
  localparam int unsigned L0Slots = Cfg.l0_slots;
  localparam int unsigned L0Banks = Cfg.l0_banks;
  localparam int unsigned SlotW = $clog2(L0Slots);
  localparam int unsigned BankW = $clog2(L0Banks);
  // The last slot of the span leaves room to move an insert by L0Banks-1 slots.
  localparam int unsigned SpanLast = L0Slots - L0Banks;
  localparam int unsigned SumW = ((LagW > DelayW) ? LagW : DelayW) + 1;
  localparam int unsigned InsDepth = 8;
  localparam int unsigned InsCountW = $clog2(InsDepth + 1);
  localparam int unsigned TotalW = InsCountW + BankW;
  // Cascaded flows stop at InsBusyLevel queued inserts. Pops stop only at
  // InsFullLevel, which leaves room for the inserts of every flow in the
  // transmit pipeline, so a cascade burst does not hold them.
  localparam int unsigned InsBusyLevel = 8;
  localparam int unsigned InsFullLevel = 12;

  typedef struct packed {
    logic [FlowW-1:0] flow;
    logic [ClassW-1:0] cls;
    logic [WheelW-1:0] slot_time;
    logic [IssuedW-1:0] issued;  // time the insert was handed over
  } ins_entry_t;

  // Signed order of wheel times
  function automatic logic time_before(logic [WheelW-1:0] a, logic [WheelW-1:0] b);
    logic [WheelW-1:0] diff;
    diff = a - b;
    return diff[WheelW-1];
  endfunction

  // INPUT STAGE
  // The pacer picks among its insert sources late in the cycle, so the
  // inserts are registered before the lag of their class is added. The
  // delay then counts from the cycle before, and one is taken off it.
  logic [1:0] in_valid_q;
  logic [1:0][FlowW-1:0] in_flow_q;
  logic [1:0][ClassW-1:0] in_cls_q;
  logic [1:0][DelayW-1:0] in_delay_q;  // delay less one
  logic [IssuedW-1:0] in_issued_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= '0;
    end else begin
      in_valid_q <= ins_valid_i;
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < 2; i++) begin
      in_flow_q[i]  <= ins_flow_i[i];
      in_cls_q[i]   <= ins_cls_i[i];
      in_delay_q[i] <= ins_delay_i[i] - 1'b1;
    end
    in_issued_q <= ins_now_i;
  end

  // TARGET TIMES
  // The target is the delay after the current time of the class, at most
  // the end of the span from its cursor. The offset from the cursor is
  // registered with that cursor, and the next cycle adds them.
  typedef struct packed {
    logic [FlowW-1:0] flow;
    logic [ClassW-1:0] cls;
    logic [WheelW-1:0] cursor;
    logic [SlotW-1:0] offset;
    logic [BankW-1:0] bank;  // of the target
    logic [IssuedW-1:0] issued;
  } stage_t;

  logic [1:0] stage_valid_q;
  stage_t [1:0] stage_q;
  ins_entry_t [1:0] target;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= in_valid_q;
    end
  end

  // The clamp is taken from the sum itself, so the room of the class is not
  // formed and compared on this path.
  always_ff @(posedge clk) begin
    for (int i = 0; i < 2; i++) begin
      logic [ SumW-1:0] sum;
      logic [SlotW-1:0] offset;
      sum = SumW'(lag_i[in_cls_q[i]]) + SumW'(in_delay_q[i]);
      offset = SlotW'(sum);
      if (sum > SumW'(SpanLast)) offset = SlotW'(SpanLast);
      stage_q[i].flow   <= in_flow_q[i];
      stage_q[i].cls    <= in_cls_q[i];
      stage_q[i].issued <= in_issued_q;
      stage_q[i].cursor <= cursor_i[in_cls_q[i]];
      stage_q[i].offset <= offset;
      stage_q[i].bank   <= cursor_i[in_cls_q[i]][BankW-1:0] + offset[BankW-1:0];
    end
  end

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      target[i].flow = stage_q[i].flow;
      target[i].cls = stage_q[i].cls;
      target[i].issued = stage_q[i].issued;
      target[i].slot_time = stage_q[i].cursor + WheelW'(stage_q[i].offset);
    end
  end

  // BANK CHOICE
  // The first bank from the target with room. Moving an insert to a later
  // slot delays it by at most L0Banks-1 cycles and never releases it early.
  logic [L0Banks-1:0][InsCountW-1:0] queue_count;
  logic [L0Banks-1:0] queue_empty;
  ins_entry_t [L0Banks-1:0] queue_head;
  logic [L0Banks-1:0] room_one;
  logic [L0Banks-1:0] room_two;
  logic [1:0] placed_ok;
  logic [1:0][BankW-1:0] placed_bank;
  ins_entry_t [1:0] placed;
  logic [L0Banks-1:0] push_first;
  logic [L0Banks-1:0] push_second;

  // Offset from base of the first open bank
  function automatic logic [BankW-1:0] first_open(logic [L0Banks-1:0] open, logic [BankW-1:0] base);
    logic [2*L0Banks-1:0] doubled;
    logic [L0Banks-1:0] rotated;
    logic [BankW-1:0] first;
    doubled = {open, open};
    rotated = L0Banks'(doubled >> base);
    first   = '0;
    for (int k = L0Banks - 1; k >= 0; k--) begin
      if (rotated[k]) first = BankW'(k);
    end
    return first;
  endfunction

  logic [1:0][BankW-1:0] first;

  always_comb begin
    logic [L0Banks-1:0][BankW-1:0] first_after;
    logic [L0Banks-1:0] ok_after;
    for (int b = 0; b < L0Banks; b++) begin
      room_one[b] = (queue_count[b] < InsCountW'(InsDepth));
      room_two[b] = (queue_count[b] < InsCountW'(InsDepth - 1));
    end

    first[0] = first_open(room_one, stage_q[0].bank);
    placed_ok[0] = (room_one != '0);
    placed_bank[0] = stage_q[0].bank + first[0];

    // The bank the first insert takes may have room for one only. The
    // choice is formed for each bank it may take and picked once it is known.
    for (int v = 0; v < L0Banks; v++) begin
      logic [L0Banks-1:0] open;
      open = room_one;
      open[v] = room_two[v];
      first_after[v] = first_open(open, stage_q[1].bank);
      ok_after[v] = (open != '0);
    end
    first[1] = first_open(room_one, stage_q[1].bank);
    placed_ok[1] = (room_one != '0);
    if (stage_valid_q[0] && placed_ok[0]) begin
      first[1] = first_after[placed_bank[0]];
      placed_ok[1] = ok_after[placed_bank[0]];
    end
    placed_bank[1] = stage_q[1].bank + first[1];

    for (int i = 0; i < 2; i++) begin
      logic [L0Banks-1:0][WheelW-1:0] moved;
      for (int k = 0; k < L0Banks; k++) begin
        moved[k] = target[i].slot_time + WheelW'(k);
      end
      placed[i] = target[i];
      placed[i].slot_time = moved[first[i]];
    end
    for (int b = 0; b < L0Banks; b++) begin
      push_first[b]  = stage_valid_q[0] && placed_ok[0] && (placed_bank[0] == BankW'(b));
      push_second[b] = stage_valid_q[1] && placed_ok[1] && (placed_bank[1] == BankW'(b));
      entered_o[b]   = 2'(push_first[b]) + 2'(push_second[b]);
    end
  end

  // INSERT QUEUES
  // Each queue has its head in a register of its own, so the executor
  // starts from flops. An insert that finds the queue empty and the head
  // free goes straight to the head.
  logic [L0Banks-1:0] head_valid_q;
  ins_entry_t [L0Banks-1:0] head_q;
  logic [L0Banks-1:0] head_take;
  logic [L0Banks-1:0] bypass_first;
  logic [L0Banks-1:0] bypass_second;
  logic [L0Banks-1:0] queue_push_first;
  logic [L0Banks-1:0] queue_push_second;

  always_comb begin
    for (int b = 0; b < L0Banks; b++) begin
      head_take[b] = !head_valid_q[b] || head_pop_i[b];
      bypass_first[b] = head_take[b] && queue_empty[b] && push_first[b];
      bypass_second[b] = head_take[b] && queue_empty[b] && !push_first[b] && push_second[b];
      queue_push_first[b] = push_first[b] && !bypass_first[b];
      queue_push_second[b] = push_second[b] && !bypass_second[b];
    end
  end

  for (genvar b = 0; b < L0Banks; b++) begin : g_queue
    rcc_fifo_dual_push #(
        .T    (ins_entry_t),
        .Depth(InsDepth)
    ) u_insert_queue (
        .clk          (clk),
        .rst_n        (rst_n),
        .push_first_i (queue_push_first[b]),
        .data_first_i (placed[0]),
        .push_second_i(queue_push_second[b]),
        .data_second_i(placed[1]),
        .pop_i        (head_take[b] && !queue_empty[b]),
        .data_o       (queue_head[b]),
        .empty_o      (queue_empty[b]),
        .count_o      (queue_count[b])
    );

    assign head_valid_o[b] = head_valid_q[b];
    assign head_flow_o[b] = head_q[b].flow;
    assign head_cls_o[b] = head_q[b].cls;
    assign head_time_o[b] = head_q[b].slot_time;
    assign head_issued_o[b] = head_q[b].issued;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= '0;
    end else begin
      for (int b = 0; b < L0Banks; b++) begin
        if (head_take[b]) begin
          head_valid_q[b] <= !queue_empty[b] || bypass_first[b] || bypass_second[b];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < L0Banks; b++) begin
      if (head_take[b]) begin
        if (!queue_empty[b]) begin
          head_q[b] <= queue_head[b];
        end else if (bypass_first[b]) begin
          head_q[b] <= placed[0];
        end else begin
          head_q[b] <= placed[1];
        end
      end
    end
  end

  // FILL LEVEL
  // Inserts in the input and target stages and in the head registers count
  // as queued.
  logic [TotalW-1:0] queued_total;

  always_comb begin
    queued_total = TotalW'(in_valid_q[0]) + TotalW'(in_valid_q[1])
        + TotalW'(stage_valid_q[0]) + TotalW'(stage_valid_q[1]);
    for (int b = 0; b < L0Banks; b++) begin
      queued_total = queued_total + TotalW'(queue_count[b]) + TotalW'(head_valid_q[b]);
    end
  end

  assign ins_busy_o = (queued_total >= TotalW'(InsBusyLevel));
  assign ins_full_o = (queued_total >= TotalW'(InsFullLevel));

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar i = 0; i < 2; i++) begin : g_insert_checks
    property insert_placed_p;
      @(posedge clk) disable iff (!rst_n) stage_valid_q[i] |-> placed_ok[i];
    endproperty
    assert property (insert_placed_p)
    else $error("rcc_wheel_l0_insert: insert queues full, insert %0d lost", i);

    property insert_delay_p;
      @(posedge clk) disable iff (!rst_n)
        ins_valid_i[i] |-> (ins_delay_i[i] != '0) && (32'(ins_delay_i[i]) <= L0Slots);
    endproperty
    assert property (insert_delay_p)
    else $error("rcc_wheel_l0_insert: insert delay out of range");

    // The pacer sends only delays that fit the span with room for the lag,
    // so no insert is clamped and released early.
    property insert_in_span_p;
      @(posedge clk) disable iff (!rst_n)
        ins_valid_i[i] |-> (32'(lag_i[ins_cls_i[i]]) + 32'(ins_delay_i[i])) <= SpanLast;
    endproperty
    assert property (insert_in_span_p)
    else $error("rcc_wheel_l0_insert: insert %0d beyond the span, clamped", i);

    // The lag grows by at most one in a cycle, which the delay less one
    // takes up, so the registered insert fits as well.
    property stage_in_span_p;
      @(posedge clk) disable iff (!rst_n)
        in_valid_q[i] |-> (32'(lag_i[in_cls_q[i]]) + 32'(in_delay_q[i])) <= SpanLast;
    endproperty
    assert property (stage_in_span_p)
    else $error("rcc_wheel_l0_insert: registered insert %0d beyond the span, clamped", i);

    property stage_bank_p;
      @(posedge clk) disable iff (!rst_n)
        stage_valid_q[i] |-> (stage_q[i].bank == target[i].slot_time[BankW-1:0]);
    endproperty
    assert property (stage_bank_p)
    else $error("rcc_wheel_l0_insert: insert %0d target bank differs from its time", i);

    property insert_class_p;
      @(posedge clk) disable iff (!rst_n) ins_valid_i[i] |-> (32'(ins_cls_i[i]) < NumClasses);
    endproperty
    assert property (insert_class_p)
    else $error("rcc_wheel_l0_insert: insert into a class that is not built");
  end

  // Every insert taken reaches an executor once: the inserts taken and not
  // yet popped are exactly those that the fill level counts.
  logic [TotalW-1:0] taken_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q <= '0;
    end else begin
      taken_q <= taken_q + TotalW'($countones(ins_valid_i)) -
          TotalW'($countones(head_pop_i & head_valid_q));
    end
  end

  property inserts_kept_p;
    @(posedge clk) disable iff (!rst_n) taken_q == queued_total;
  endproperty
  assert property (inserts_kept_p)
  else $error("rcc_wheel_l0_insert: %0d inserts taken, %0d queued", taken_q, queued_total);

  property pop_valid_head_p;
    @(posedge clk) disable iff (!rst_n) (head_pop_i & ~head_valid_q) == '0;
  endproperty
  assert property (pop_valid_head_p)
  else $error("rcc_wheel_l0_insert: pop of an empty queue head");

  for (genvar b = 0; b < L0Banks; b++) begin : g_bank_checks
    property queue_bank_p;
      @(posedge clk) disable iff (!rst_n)
        head_valid_q[b] |-> (head_q[b].slot_time[BankW-1:0] == BankW'(b));
    endproperty
    assert property (queue_bank_p)
    else $error("rcc_wheel_l0_insert: insert queued in the wrong bank");

    // Lists due in the lifetime of an insert stay inside one revolution
    property queued_in_span_p;
      @(posedge clk) disable iff (!rst_n)
        head_valid_q[b]
        |-> ((head_q[b].slot_time - cursor_i[head_q[b].cls]) < WheelW'(L0Slots))
            || time_before(
          head_q[b].slot_time, cursor_i[head_q[b].cls]
      );
    endproperty
    assert property (queued_in_span_p)
    else $error("rcc_wheel_l0_insert: insert beyond the span of its class");

    // The head register is filled first
    property head_first_p;
      @(posedge clk) disable iff (!rst_n) !queue_empty[b] |-> head_valid_q[b];
    endproperty
    assert property (head_first_p)
    else $error("rcc_wheel_l0_insert: queue %0d holds inserts behind an empty head", b);
  end
`endif

endmodule
