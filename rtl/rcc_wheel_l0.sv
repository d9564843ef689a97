// Level-0 timing wheel of the transmit pacer: slot tables, insert queues and expiry.
module rcc_wheel_l0
  import rcc_pkg::*;
#(
    parameter rcc_cfg_t Cfg = RccCfgFull,
    parameter int unsigned FlowW = $clog2(Cfg.num_flows),
    parameter int unsigned DelayW = $clog2(Cfg.l0_slots) + 1,
    parameter int unsigned StripeW = $clog2(Cfg.ready_stripes),
    parameter int unsigned SegCountW = 3
) (
    input logic clk,
    input logic rst_n,

    // New inserts, two per cycle, delay in cycles after now
    input  logic [                1:0]             ins_valid_i,
    input  logic [                1:0][ FlowW-1:0] ins_flow_i,
    input  logic [                1:0][ClassW-1:0] ins_cls_i,
    input  logic [                1:0][DelayW-1:0] ins_delay_i,
    output logic                                   ins_busy_o,
    output logic                                   ins_full_o,
    output logic [Cfg.num_classes-1:0][DelayW-1:0] room_o,

    // Expired lists, one per class and cycle
    output logic [Cfg.num_classes-1:0]                                       splice_valid_o,
    output logic [Cfg.num_classes-1:0]                                       splice_merge_o,
    output logic [Cfg.num_classes-1:0][          StripeW-1:0]                splice_stripe_o,
    output logic [Cfg.num_classes-1:0][            FlowW-1:0]                splice_head_o,
    output logic [Cfg.num_classes-1:0][            FlowW-1:0]                splice_tail_o,
    input  logic [Cfg.num_classes-1:0][Cfg.ready_stripes-1:0][SegCountW-1:0] stripe_free_i,

    // Appends to the link store, two per cycle
    input  logic                  link_hold_i,
    output logic [1:0]            link_wr_valid_o,
    output logic [1:0][FlowW-1:0] link_wr_addr_o,
    output logic [1:0][FlowW-1:0] link_wr_data_o
);

  // PARAMETERS
  localparam int unsigned NumClasses = Cfg.num_classes;
  localparam int unsigned Stripes = Cfg.ready_stripes;
  localparam int unsigned L0Slots = Cfg.l0_slots;
  localparam int unsigned SlotW = $clog2(L0Slots);
  localparam int unsigned L0Banks = Cfg.l0_banks;
  localparam int unsigned BankW = $clog2(L0Banks);
  localparam int unsigned RowW = SlotW - BankW;
  localparam int unsigned SlotRows = L0Slots / L0Banks;
  localparam int unsigned WheelW = 16;  // slot times, compared modulo 2^16
  // A RAM request made in a cycle has its data RamLatency cycles later.
  localparam int unsigned ReadDelay = RamLatency;
  localparam int unsigned HistDepth = ReadDelay - 1;
  // The last slot of the span leaves room to move an insert by L0Banks-1 slots.
  localparam int unsigned SpanLast = L0Slots - L0Banks;
  localparam int unsigned InsDepth = 8;
  localparam int unsigned InsCountW = $clog2(InsDepth + 1);
  // Cascaded flows stop at InsBusyLevel queued inserts. Pops stop only at
  // InsFullLevel, which leaves room for the inserts of every flow in the
  // transmit pipeline, so a cascade burst does not hold them.
  localparam int unsigned InsBusyLevel = 8;
  localparam int unsigned InsFullLevel = 12;
  localparam int unsigned SlotDataW = 2 * FlowW;
  localparam int unsigned RmwPerCycle = 2;  // one per link append port
  // Cycles a cursor is behind the current time. The count saturates, which
  // only moves that class's later lists later, because beyond the span every
  // insert of the class is held at the end of its span anyway.
  localparam int unsigned LagW = SlotW + 2;
  localparam int unsigned LagMax = (1 << LagW) - 1;

  typedef struct packed {
    logic [FlowW-1:0] flow;
    logic [ClassW-1:0] cls;
    logic [WheelW-1:0] slot_time;
  } ins_entry_t;

  typedef struct packed {
    logic [FlowW-1:0] head;
    logic [FlowW-1:0] tail;
  } slot_entry_t;

  // Signed order of wheel times
  function automatic logic time_before(logic [WheelW-1:0] a, logic [WheelW-1:0] b);
    logic [WheelW-1:0] diff;
    diff = a - b;
    return diff[WheelW-1];
  endfunction

  // STATE
  logic [NumClasses-1:0][WheelW-1:0] cursor_q;
  logic [NumClasses-1:0][LagW-1:0] lag_q;
  logic [NumClasses-1:0][LagW-1:0] lag_next;
  logic [NumClasses-1:0][L0Slots-1:0] occ_q;
  logic [NumClasses-1:0][L0Slots-1:0] occ_d;

  // Executor read pipelines, one per bank, the last stage with the write
  logic [L0Banks-1:0][ReadDelay-1:0] ex_valid_q;
  logic [L0Banks-1:0][ReadDelay-1:0][ClassW-1:0] ex_cls_q;
  logic [L0Banks-1:0][ReadDelay-1:0][SlotW-1:0] ex_slot_q;
  logic [L0Banks-1:0][ReadDelay-1:0][FlowW-1:0] ex_flow_q;

  // Recent slot writes of each executor, newest first
  logic [L0Banks-1:0][HistDepth-1:0] hist_valid_q;
  logic [L0Banks-1:0][HistDepth-1:0][ClassW-1:0] hist_cls_q;
  logic [L0Banks-1:0][HistDepth-1:0][SlotW-1:0] hist_slot_q;
  slot_entry_t [L0Banks-1:0][HistDepth-1:0] hist_data_q;

  // Splice read pipeline of each class
  logic [NumClasses-1:0][ReadDelay-1:0] splice_valid_q;
  logic [NumClasses-1:0][ReadDelay-1:0][SlotW-1:0] splice_slot_q;
  logic [NumClasses-1:0][ReadDelay-1:0][StripeW-1:0] splice_stripe_q;

  logic [BankW-1:0] rmw_priority_q;
  logic [ClassW-1:0] merge_priority_q;
  logic [NumClasses-1:0][ReadDelay-1:0] splice_merge_q;

  // SLOT RAMS
  logic [NumClasses-1:0][L0Banks-1:0] ram_req;
  logic [NumClasses-1:0][L0Banks-1:0] ram_we;
  logic [NumClasses-1:0][L0Banks-1:0][RowW-1:0] ram_addr;
  slot_entry_t [NumClasses-1:0][L0Banks-1:0] ram_wdata;
  slot_entry_t [NumClasses-1:0][L0Banks-1:0] ram_rdata;

  for (genvar c = 0; c < NumClasses; c++) begin : g_class_ram
    for (genvar b = 0; b < L0Banks; b++) begin : g_bank_ram
      rcc_ram_sp #(
          .Depth(SlotRows),
          .Width(SlotDataW)
      ) u_slot_ram (
          .clk    (clk),
          .req_i  (ram_req[c][b]),
          .we_i   (ram_we[c][b]),
          .addr_i (ram_addr[c][b]),
          .wdata_i(ram_wdata[c][b]),
          .rdata_o(ram_rdata[c][b])
      );
    end
  end

  // INSERT QUEUES
  logic [1:0][WheelW-1:0] target;
  logic [1:0][WheelW-1:0] placed;
  logic [1:0][BankW-1:0] placed_bank;
  logic [1:0] placed_ok;
  logic [L0Banks-1:0][InsCountW-1:0] queue_count;
  logic [L0Banks-1:0] queue_empty;
  ins_entry_t [L0Banks-1:0] queue_head;
  logic [L0Banks-1:0] queue_pop;
  logic [L0Banks-1:0] push_first;
  logic [L0Banks-1:0] push_second;
  ins_entry_t [1:0] new_entry;
  logic [InsCountW+BankW-1:0] queued_total;

  // Target slot time, the delay after the current time of the class, at
  // most the end of the span from its cursor. Then the first bank from it
  // with room. Moving an insert to a later slot delays it by at most
  // L0Banks-1 cycles and never releases it early.
  always_comb begin
    logic [L0Banks-1:0][InsCountW-1:0] free;
    logic [BankW-1:0] bank;
    logic [LagW:0] offset;
    for (int b = 0; b < L0Banks; b++) begin
      free[b] = InsCountW'(InsDepth) - queue_count[b];
    end
    for (int i = 0; i < 2; i++) begin
      offset = {1'b0, lag_q[ins_cls_i[i]]} + (LagW + 1)'(ins_delay_i[i]);
      if (offset > (LagW + 1)'(SpanLast)) offset = (LagW + 1)'(SpanLast);
      target[i] = cursor_q[ins_cls_i[i]] + WheelW'(offset);
      placed[i] = target[i];
      placed_bank[i] = target[i][BankW-1:0];
      placed_ok[i] = 1'b0;
      for (int k = L0Banks - 1; k >= 0; k--) begin
        bank = target[i][BankW-1:0] + BankW'(k);
        if (free[bank] != '0) begin
          placed[i] = target[i] + WheelW'(k);
          placed_bank[i] = bank;
          placed_ok[i] = 1'b1;
        end
      end
      if (ins_valid_i[i] && placed_ok[i]) free[placed_bank[i]] = free[placed_bank[i]] - 1'b1;
      new_entry[i].flow = ins_flow_i[i];
      new_entry[i].cls = ins_cls_i[i];
      new_entry[i].slot_time = placed[i];
    end
    for (int b = 0; b < L0Banks; b++) begin
      push_first[b]  = ins_valid_i[0] && placed_ok[0] && (placed_bank[0] == BankW'(b));
      push_second[b] = ins_valid_i[1] && placed_ok[1] && (placed_bank[1] == BankW'(b));
    end
  end

  for (genvar b = 0; b < L0Banks; b++) begin : g_queue
    rcc_fifo_dual_push #(
        .T    (ins_entry_t),
        .Depth(InsDepth)
    ) u_insert_queue (
        .clk          (clk),
        .rst_n        (rst_n),
        .push_first_i (push_first[b]),
        .data_first_i (new_entry[0]),
        .push_second_i(push_second[b]),
        .data_second_i(new_entry[1]),
        .pop_i        (queue_pop[b]),
        .data_o       (queue_head[b]),
        .empty_o      (queue_empty[b]),
        .count_o      (queue_count[b])
    );
  end

  always_comb begin
    queued_total = '0;
    for (int b = 0; b < L0Banks; b++) begin
      queued_total = queued_total + (InsCountW + BankW)'(queue_count[b]);
    end
  end

  assign ins_busy_o = (queued_total >= (InsCountW + BankW)'(InsBusyLevel));
  assign ins_full_o = (queued_total >= (InsCountW + BankW)'(InsFullLevel));

  // Longest delay each class takes without clamping, shorter while its cursor lags
  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      room_o[c] = (32'(lag_q[c]) >= SpanLast) ? '0 : DelayW'(SpanLast - 32'(lag_q[c]));
    end
  end

  // EXPIRY
  // Each class cursor is the oldest slot time of its class not yet spliced,
  // and its time has always come. It splices one slot per cycle and skips
  // empty due slots up to a bank group at a time. A list goes to the stripe
  // of its slot's low bits, or to the next one with room. When every stripe
  // of its class is full, the list is joined onto the last list of its
  // stripe through the link store. One class per cycle may join, so a
  // backlogged class still expires on time and keeps its full span.
  logic [NumClasses-1:0][SlotW-1:0] cursor_slot;
  logic [NumClasses-1:0][BankW-1:0] cursor_bank;
  logic [NumClasses-1:0] occ_here;
  logic [NumClasses-1:0] expire_conflict;
  logic [NumClasses-1:0] stripe_room;
  logic [NumClasses-1:0] expire_ready;
  logic [NumClasses-1:0] merge_grant;
  logic [NumClasses-1:0][StripeW-1:0] splice_stripe;
  logic [NumClasses-1:0] expire_issue;
  logic [NumClasses-1:0] advance;
  logic [NumClasses-1:0][WheelW-1:0] cursor_next;

  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      logic [2:0] inflight;
      logic [StripeW-1:0] stripe;
      cursor_slot[c] = cursor_q[c][SlotW-1:0];
      cursor_bank[c] = cursor_slot[c][BankW-1:0];
      occ_here[c] = occ_q[c][cursor_slot[c]];

      // The bank executor may be writing this class, or have a read of this
      // very slot in flight whose write the splice must see.
      expire_conflict[c] = ex_valid_q[cursor_bank[c]][ReadDelay-1]
          && (ex_cls_q[cursor_bank[c]][ReadDelay-1] == ClassW'(c));
      for (int j = 0; j < ReadDelay; j++) begin
        if (ex_valid_q[cursor_bank[c]][j] && (ex_cls_q[cursor_bank[c]][j] == ClassW'(c))
            && (ex_slot_q[cursor_bank[c]][j] == cursor_slot[c])) begin
          expire_conflict[c] = 1'b1;
        end
      end

      stripe_room[c]   = 1'b0;
      splice_stripe[c] = cursor_slot[c][StripeW-1:0];
      for (int k = Stripes - 1; k >= 0; k--) begin
        stripe   = cursor_slot[c][StripeW-1:0] + StripeW'(k);
        inflight = '0;
        for (int j = 0; j < ReadDelay; j++) begin
          if (splice_valid_q[c][j] && (splice_stripe_q[c][j] == stripe)) begin
            inflight = inflight + 1'b1;
          end
        end
        if (32'(stripe_free_i[c][stripe]) > 32'(inflight)) begin
          stripe_room[c]   = 1'b1;
          splice_stripe[c] = stripe;
        end
      end

      expire_ready[c] = occ_here[c] && !expire_conflict[c];
    end

    merge_grant = '0;
    for (int k = NumClasses - 1; k >= 0; k--) begin
      logic [ClassW-1:0] cls;
      cls = ClassW'((32'(merge_priority_q) + 32'(k)) % NumClasses);
      if (expire_ready[cls] && !stripe_room[cls] && !link_hold_i) begin
        merge_grant = '0;
        merge_grant[cls] = 1'b1;
      end
    end

    for (int c = 0; c < NumClasses; c++) begin
      logic [WheelW-1:0] step;
      expire_issue[c] = expire_ready[c] && (stripe_room[c] || merge_grant[c]);
      advance[c] = !occ_here[c] || expire_issue[c];

      step = WheelW'(1);
      for (int k = 1; k < L0Banks; k++) begin
        if ((step == WheelW'(k)) && (lag_q[c] >= LagW'(k))
            && !occ_q[c][cursor_slot[c]+SlotW'(k)]) begin
          step = WheelW'(k + 1);
        end
      end
      cursor_next[c] = advance[c] ? cursor_q[c] + step : cursor_q[c];
      if (!advance[c]) begin
        lag_next[c] = (lag_q[c] == LagW'(LagMax)) ? lag_q[c] : lag_q[c] + 1'b1;
      end else begin
        lag_next[c] = lag_q[c] + 1'b1 - LagW'(step);
      end
    end
  end

  // EXECUTORS
  // Each bank executor takes the head of its insert queue. An insert whose
  // slot the cursor has passed moves to the first slot of its bank at or
  // after the cursor, so it is late by at most a bank group and never early.
  // An empty slot is written at once, and an occupied slot is read and
  // rewritten, with the link of its old tail appended. Two read-modify-writes
  // start per cycle over all banks, one for each append port of the link
  // store.
  logic [L0Banks-1:0] head_late;
  logic [L0Banks-1:0] port_busy;
  logic [L0Banks-1:0] want_empty;
  logic [L0Banks-1:0] want_rmw;
  logic [L0Banks-1:0] grant_rmw;
  logic [L0Banks-1:0][SlotW-1:0] head_slot;
  logic [1:0] rmw_granted;

  always_comb begin
    for (int b = 0; b < L0Banks; b++) begin
      logic [ClassW-1:0] cls;
      logic [WheelW-1:0] cursor;
      logic [ BankW-1:0] to_bank;
      cls = queue_head[b].cls;
      cursor = cursor_next[cls];
      to_bank = BankW'(b) - cursor[BankW-1:0];
      head_late[b] = time_before(queue_head[b].slot_time, cursor);
      head_slot[b] = queue_head[b].slot_time[SlotW-1:0];
      if (head_late[b]) head_slot[b] = cursor[SlotW-1:0] + SlotW'(to_bank);
      port_busy[b] = (expire_issue[cls] && (cursor_bank[cls] == BankW'(b)))
          || (ex_valid_q[b][ReadDelay-1] && (ex_cls_q[b][ReadDelay-1] == cls));
      want_empty[b] = !queue_empty[b] && !port_busy[b] && !occ_q[cls][head_slot[b]];
      want_rmw[b] = !queue_empty[b] && !port_busy[b] && occ_q[cls][head_slot[b]];
    end

    grant_rmw   = '0;
    rmw_granted = '0;
    for (int k = 0; k < L0Banks; k++) begin
      if (want_rmw[BankW'(rmw_priority_q+BankW'(k))] && !link_hold_i
          && (rmw_granted < 2'(RmwPerCycle))) begin
        grant_rmw[BankW'(rmw_priority_q+BankW'(k))] = 1'b1;
        rmw_granted = rmw_granted + 1'b1;
      end
    end

    for (int b = 0; b < L0Banks; b++) begin
      queue_pop[b] = want_empty[b] || grant_rmw[b];
    end
  end

  // Write stage: the slot's head and tail come from the RAM, or from this
  // executor's own write of the same slot that the read could not yet see.
  slot_entry_t [L0Banks-1:0] w_current;
  logic [L0Banks-1:0][ClassW-1:0] w_cls;
  logic [L0Banks-1:0][SlotW-1:0] w_slot;
  logic [L0Banks-1:0][FlowW-1:0] w_flow;
  logic [L0Banks-1:0] w_valid;

  always_comb begin
    for (int b = 0; b < L0Banks; b++) begin
      w_valid[b] = ex_valid_q[b][ReadDelay-1];
      w_cls[b] = ex_cls_q[b][ReadDelay-1];
      w_slot[b] = ex_slot_q[b][ReadDelay-1];
      w_flow[b] = ex_flow_q[b][ReadDelay-1];
      w_current[b] = ram_rdata[w_cls[b]][b];
      for (int j = HistDepth - 1; j >= 0; j--) begin
        if (hist_valid_q[b][j] && (hist_cls_q[b][j] == w_cls[b])
            && (hist_slot_q[b][j] == w_slot[b])) begin
          w_current[b] = hist_data_q[b][j];
        end
      end
    end
  end

  always_comb begin
    logic port;
    port = 1'b0;
    link_wr_valid_o = '0;
    link_wr_addr_o = '0;
    link_wr_data_o = '0;
    for (int b = 0; b < L0Banks; b++) begin
      if (w_valid[b]) begin
        link_wr_valid_o[port] = 1'b1;
        link_wr_addr_o[port] = w_current[b].tail;
        link_wr_data_o[port] = w_flow[b];
        port = 1'b1;
      end
    end
  end

  // SLOT RAM PORTS
  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      for (int b = 0; b < L0Banks; b++) begin
        ram_req[c][b] = 1'b0;
        ram_we[c][b] = 1'b0;
        ram_addr[c][b] = head_slot[b][SlotW-1:BankW];
        ram_wdata[c][b].head = queue_head[b].flow;
        ram_wdata[c][b].tail = queue_head[b].flow;
        if (expire_issue[c] && (cursor_bank[c] == BankW'(b))) begin
          ram_req[c][b]  = 1'b1;
          ram_addr[c][b] = cursor_slot[c][SlotW-1:BankW];
        end else if (w_valid[b] && (w_cls[b] == ClassW'(c))) begin
          ram_req[c][b] = 1'b1;
          ram_we[c][b] = 1'b1;
          ram_addr[c][b] = w_slot[b][SlotW-1:BankW];
          ram_wdata[c][b].head = w_current[b].head;
          ram_wdata[c][b].tail = w_flow[b];
        end else if ((want_empty[b] || grant_rmw[b]) && (queue_head[b].cls == ClassW'(c))) begin
          ram_req[c][b] = 1'b1;
          ram_we[c][b]  = want_empty[b];
        end
      end
    end
  end

  // SPLICES
  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      slot_entry_t list;
      list = ram_rdata[c][splice_slot_q[c][ReadDelay-1][BankW-1:0]];
      splice_valid_o[c] = splice_valid_q[c][ReadDelay-1];
      splice_merge_o[c] = splice_merge_q[c][ReadDelay-1];
      splice_stripe_o[c] = splice_stripe_q[c][ReadDelay-1];
      splice_head_o[c] = list.head;
      splice_tail_o[c] = list.tail;
    end
  end

  // OCCUPANCY
  always_comb begin
    occ_d = occ_q;
    for (int c = 0; c < NumClasses; c++) begin
      if (expire_issue[c]) occ_d[c][cursor_slot[c]] = 1'b0;
    end
    for (int b = 0; b < L0Banks; b++) begin
      if (want_empty[b]) occ_d[queue_head[b].cls][head_slot[b]] = 1'b1;
    end
  end

  // SEQUENTIAL STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cursor_q <= '0;
      lag_q <= '0;
      occ_q <= '0;
      ex_valid_q <= '0;
      hist_valid_q <= '0;
      splice_valid_q <= '0;
      rmw_priority_q <= '0;
      merge_priority_q <= '0;
      splice_merge_q <= '0;
    end else begin
      cursor_q <= cursor_next;
      lag_q <= lag_next;
      occ_q <= occ_d;
      for (int b = 0; b < L0Banks; b++) begin
        ex_valid_q[b][0] <= grant_rmw[b];
        for (int j = 1; j < ReadDelay; j++) ex_valid_q[b][j] <= ex_valid_q[b][j-1];
        hist_valid_q[b][0] <= w_valid[b];
        for (int j = 1; j < HistDepth; j++) hist_valid_q[b][j] <= hist_valid_q[b][j-1];
      end
      for (int c = 0; c < NumClasses; c++) begin
        splice_valid_q[c][0] <= expire_issue[c];
        splice_merge_q[c][0] <= merge_grant[c] && !stripe_room[c];
        for (int j = 1; j < ReadDelay; j++) splice_merge_q[c][j] <= splice_merge_q[c][j-1];
        for (int j = 1; j < ReadDelay; j++) splice_valid_q[c][j] <= splice_valid_q[c][j-1];
      end
      if (grant_rmw != '0) rmw_priority_q <= rmw_priority_q + 1'b1;
      if (merge_grant != '0) begin
        merge_priority_q <= ClassW'((32'(merge_priority_q) + 1) % NumClasses);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < L0Banks; b++) begin
      ex_cls_q[b][0]  <= queue_head[b].cls;
      ex_slot_q[b][0] <= head_slot[b];
      ex_flow_q[b][0] <= queue_head[b].flow;
      for (int j = 1; j < ReadDelay; j++) begin
        ex_cls_q[b][j]  <= ex_cls_q[b][j-1];
        ex_slot_q[b][j] <= ex_slot_q[b][j-1];
        ex_flow_q[b][j] <= ex_flow_q[b][j-1];
      end
      hist_cls_q[b][0] <= w_cls[b];
      hist_slot_q[b][0] <= w_slot[b];
      hist_data_q[b][0].head <= w_current[b].head;
      hist_data_q[b][0].tail <= w_flow[b];
      for (int j = 1; j < HistDepth; j++) begin
        hist_cls_q[b][j]  <= hist_cls_q[b][j-1];
        hist_slot_q[b][j] <= hist_slot_q[b][j-1];
        hist_data_q[b][j] <= hist_data_q[b][j-1];
      end
    end
    for (int c = 0; c < NumClasses; c++) begin
      splice_slot_q[c][0]   <= cursor_slot[c];
      splice_stripe_q[c][0] <= splice_stripe[c];
      for (int j = 1; j < ReadDelay; j++) begin
        splice_slot_q[c][j]   <= splice_slot_q[c][j-1];
        splice_stripe_q[c][j] <= splice_stripe_q[c][j-1];
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar i = 0; i < 2; i++) begin : g_insert_checks
    property insert_placed_p;
      @(posedge clk) disable iff (!rst_n) ins_valid_i[i] |-> placed_ok[i];
    endproperty
    assert property (insert_placed_p)
    else $error("rcc_wheel_l0: insert queues full, insert %0d lost", i);

    property insert_delay_p;
      @(posedge clk) disable iff (!rst_n)
        ins_valid_i[i] |-> (ins_delay_i[i] != '0) && (32'(ins_delay_i[i]) <= L0Slots);
    endproperty
    assert property (insert_delay_p)
    else $error("rcc_wheel_l0: insert delay out of range");

    // The pacer sends only delays that fit the span with room for the lag,
    // so no insert is clamped and released early.
    property insert_in_span_p;
      @(posedge clk) disable iff (!rst_n)
        ins_valid_i[i] |-> (32'(lag_q[ins_cls_i[i]]) + 32'(ins_delay_i[i])) <= SpanLast;
    endproperty
    assert property (insert_in_span_p)
    else $error("rcc_wheel_l0: insert %0d beyond the span, clamped", i);

    property insert_class_p;
      @(posedge clk) disable iff (!rst_n) ins_valid_i[i] |-> (32'(ins_cls_i[i]) < NumClasses);
    endproperty
    assert property (insert_class_p)
    else $error("rcc_wheel_l0: insert into a class that is not built");
  end

  for (genvar c = 0; c < NumClasses; c++) begin : g_class_checks
    // The cursor only skips slots whose time has come, so it never runs
    // ahead of the current time.
    property skip_due_p;
      @(posedge clk) disable iff (!rst_n)
        advance[c] |-> (32'(WheelW'(cursor_next[c] - cursor_q[c])) <= 32'(lag_q[c]) + 1);
    endproperty
    assert property (skip_due_p)
    else $error("rcc_wheel_l0: class %0d cursor skipped a slot before its time", c);

    // Lists due in the lifetime of an insert stay inside one revolution
    for (genvar b = 0; b < L0Banks; b++) begin : g_span_bank
      property queued_in_span_p;
        @(posedge clk) disable iff (!rst_n)
          (!queue_empty[b] && (queue_head[b].cls == ClassW'(c)))
          |-> ((queue_head[b].slot_time - cursor_q[c]) < WheelW'(L0Slots))
              || time_before(
            queue_head[b].slot_time, cursor_q[c]
        );
      endproperty
      assert property (queued_in_span_p)
      else $error("rcc_wheel_l0: insert beyond the span of class %0d", c);
    end

    for (genvar b = 0; b < L0Banks; b++) begin : g_port_bank
      logic [2:0] users;
      assign users = 3'(expire_issue[c] && (cursor_bank[c] == BankW'(b)))
          + 3'(w_valid[b] && (w_cls[b] == ClassW'(c)))
          + 3'((want_empty[b] || grant_rmw[b]) && (queue_head[b].cls == ClassW'(c)));
      property one_port_user_p;
        @(posedge clk) disable iff (!rst_n) users <= 3'd1;
      endproperty
      assert property (one_port_user_p)
      else $error("rcc_wheel_l0: two users of slot RAM %0d/%0d", c, b);
    end
  end

  for (genvar b = 0; b < L0Banks; b++) begin : g_bank_checks
    property queue_bank_p;
      @(posedge clk) disable iff (!rst_n)
        !queue_empty[b] |-> (queue_head[b].slot_time[BankW-1:0] == BankW'(b));
    endproperty
    assert property (queue_bank_p)
    else $error("rcc_wheel_l0: insert queued in the wrong bank");

    property rmw_on_occupied_p;
      @(posedge clk) disable iff (!rst_n) w_valid[b] |-> occ_q[w_cls[b]][w_slot[b]];
    endproperty
    assert property (rmw_on_occupied_p)
    else $error("rcc_wheel_l0: slot expired under a pending append");
  end

  property append_ports_p;
    @(posedge clk) disable iff (!rst_n) $countones(
        w_valid
    ) <= RmwPerCycle;
  endproperty
  assert property (append_ports_p)
  else $error("rcc_wheel_l0: more link appends than ports in one cycle");
`endif

endmodule
