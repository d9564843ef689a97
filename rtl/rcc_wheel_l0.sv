// Level-0 timing wheel of the transmit pacer: slot tables, executors and expiry.
module rcc_wheel_l0
  import rcc_pkg::*;
#(
    parameter rcc_cfg_t Cfg = RccCfgFull,
    parameter int unsigned FlowW = $clog2(Cfg.num_flows),
    parameter int unsigned DelayW = $clog2(Cfg.l0_slots) + 1,
    parameter int unsigned StripeW = $clog2(Cfg.ready_stripes),
    parameter int unsigned SegCountW = 3,
    parameter int unsigned Margin = 32,
    parameter int unsigned UnlinkQueue = 48,  // restarts waiting for the unlink engine
    parameter int unsigned UnlinkUsedW = $clog2(UnlinkQueue + 1),
    parameter int unsigned NearWaitW = 4,
    parameter int unsigned LinkBankW = 3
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
    output logic                                   init_done_o,

    // Flows due within a few cycles, listed without a slot
    input  logic                       near_valid_i,
    input  logic [          FlowW-1:0] near_flow_i,
    input  logic [         ClassW-1:0] near_cls_i,
    input  logic [      NearWaitW-1:0] near_wait_i,
    output logic [Cfg.num_classes-1:0] near_open_o,
    output logic                       near_place_ok_o,

    // Restarts of listed flows, to be taken out of their slots
    input  logic                   unlink_req_valid_i,
    input  logic [      FlowW-1:0] unlink_req_flow_i,
    input  logic [     ClassW-1:0] unlink_req_cls_i,
    input  logic [           10:0] unlink_req_age_i,    // cycles since the restart, saturated
    output logic [UnlinkUsedW-1:0] unlink_used_o,       // entries taken in the unlink queue

    // Flows taken out of their slots, listed again due now
    output logic              relist_valid_o,
    output logic [ FlowW-1:0] relist_flow_o,
    output logic [ClassW-1:0] relist_cls_o,
    input  logic              relist_ready_i,

    // Expired lists, one per class and cycle
    output logic [Cfg.num_classes-1:0]                                       splice_valid_o,
    output logic [Cfg.num_classes-1:0]                                       splice_merge_o,
    output logic [Cfg.num_classes-1:0][          StripeW-1:0]                splice_stripe_o,
    output logic [Cfg.num_classes-1:0][            FlowW-1:0]                splice_head_o,
    output logic [Cfg.num_classes-1:0][            FlowW-1:0]                splice_tail_o,
    input  logic [Cfg.num_classes-1:0][Cfg.ready_stripes-1:0][SegCountW-1:0] stripe_free_i,
    output logic [Cfg.num_classes-1:0]                                       near_push_valid_o,
    output logic [Cfg.num_classes-1:0][          StripeW-1:0]                near_push_stripe_o,
    output logic [Cfg.num_classes-1:0][            FlowW-1:0]                near_push_flow_o,

    // Appends to the link store, two per cycle
    input  logic                      link_hold_i,
    output logic [1:0]                link_wr_valid_o,
    output logic [1:0]                link_wr_relink_o,  // a removal joins its neighbours
    output logic [1:0][    FlowW-1:0] link_wr_addr_o,
    output logic [1:0][    FlowW-1:0] link_wr_data_o,
    output logic [1:0][LinkBankW-1:0] link_wr_bank_o,    // link bank of the address

    // Link reads of the unlink engine
    output logic             probe_valid_o,
    output logic [FlowW-1:0] probe_flow_o,
    input  logic             probe_grant_i,
    input  logic [FlowW-1:0] probe_data_i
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
  localparam int unsigned SlotDataW = 2 * FlowW + 1;
  localparam int unsigned RmwPerCycle = 2;  // one per link append port
  // Cycles a cursor is behind the current time. The count saturates, which
  // only moves that class's later lists later, because beyond the span every
  // insert of the class is held at the end of its span anyway.
  localparam int unsigned LagW = SlotW + 2;
  localparam int unsigned LagMax = (1 << LagW) - 1;
  localparam int unsigned StepW = BankW + 1;  // cursor steps of 1 to L0Banks slots
  // Slot times of the place store run on from the wheel time, so that a
  // flow that waits long in a ready list is not taken for a listed one.
  localparam int unsigned PlaceTimeW = Cfg.stamp_w;
  localparam int unsigned EpochW = PlaceTimeW - WheelW;
  // Low bits of the time an insert was handed to level 0, kept with its
  // place to tell an insert made after a restart from one the restart found
  localparam int unsigned PlacedW = 12;
  localparam int unsigned PlaceW = PlaceTimeW + PlacedW + ClassW + FlowW + 2;
  localparam int unsigned UnlinkTags = 16;  // restarts in flight in the unlink engine
  localparam int unsigned UnlinkTagW = $clog2(UnlinkTags);

  if (ReadDelay < 2) begin : g_latency_check
    $error("rcc_wheel_l0: the executors need a RAM latency of at least 2");
  end

  // Slot accesses waiting per bank. Two let an executor take a new insert
  // on a count from registers while its oldest access waits for the RAM.
  localparam int unsigned AccDepth = 2;
  localparam int unsigned AccCountW = $clog2(AccDepth + 1);

  // A removal can leave an occupied slot with no flow. It stays occupied
  // until it expires, and its splice is dropped.
  typedef struct packed {
    logic empty;
    logic [FlowW-1:0] head;
    logic [FlowW-1:0] tail;
  } slot_entry_t;

  typedef struct packed {
    logic rmw;
    logic remove;
    logic [ClassW-1:0] cls;
    logic [SlotW-1:0] slot;
    logic [FlowW-1:0] flow;
    logic [PlacedW-1:0] issued;
    logic [UnlinkTagW-1:0] tag;
  } access_t;

  // Place of a listed flow: its slot's time and its predecessor in the list
  typedef struct packed {
    logic placed;
    logic [PlaceTimeW-1:0] slot_time;
    logic [PlacedW-1:0] placed_at;
    logic [ClassW-1:0] cls;
    logic prev_valid;
    logic [FlowW-1:0] prev;
  } place_t;

  // Signed order of wheel times
  function automatic logic time_before(logic [WheelW-1:0] a, logic [WheelW-1:0] b);
    logic [WheelW-1:0] diff;
    diff = a - b;
    return diff[WheelW-1];
  endfunction

  // Link bank of a flow in the ready lists' link store: XOR fold of its ID
  function automatic logic [LinkBankW-1:0] link_bank(logic [FlowW-1:0] flow);
    logic [LinkBankW-1:0] fold;
    fold = '0;
    for (int i = 0; i < FlowW; i += LinkBankW) fold = fold ^ LinkBankW'(flow >> i);
    return fold;
  endfunction

  // STATE
  // Occupancy sets waiting for the flops, one per bank
  logic [L0Banks-1:0] set_valid_q;
  logic [L0Banks-1:0][ClassW-1:0] set_cls_q;
  logic [L0Banks-1:0][SlotW-1:0] set_slot_q;

  // An occupancy set still waiting for the flops, for a slot of the class
  function automatic logic pending_set(
      logic [L0Banks-1:0] valid, logic [L0Banks-1:0][ClassW-1:0] set_cls,
      logic [L0Banks-1:0][SlotW-1:0] set_slot, logic [ClassW-1:0] cls, logic [SlotW-1:0] slot);
    logic [BankW-1:0] bank;
    bank = slot[BankW-1:0];
    return valid[bank] && (set_cls[bank] == cls) && (set_slot[bank] == slot);
  endfunction

  logic [NumClasses-1:0][WheelW-1:0] cursor_q;
  logic [NumClasses-1:0][EpochW-1:0] epoch_q;  // cursor wraps
  logic [NumClasses-1:0][PlaceTimeW-1:0] cursor_ext;
  logic [NumClasses-1:0][LagW-1:0] lag_q;
  logic [NumClasses-1:0][LagW-1:0] lag_next;
  logic [NumClasses-1:0] clear_valid_q;
  logic [NumClasses-1:0][SlotW-1:0] clear_slot_q;
  logic [NumClasses-1:0][L0Slots-1:0] occ_q;
  logic [NumClasses-1:0][L0Slots-1:0] occ_d;

  // Slot accesses decided ahead, oldest first
  access_t [L0Banks-1:0][AccDepth-1:0] acc_q;
  logic [L0Banks-1:0][AccCountW-1:0] acc_count_q;

  // Read-modify-write pipelines, one per bank, the last stage with the write
  logic [L0Banks-1:0][ReadDelay-1:0] ex_valid_q;
  logic [L0Banks-1:0][ReadDelay-1:0][ClassW-1:0] ex_cls_q;
  logic [L0Banks-1:0][ReadDelay-1:0][SlotW-1:0] ex_slot_q;
  logic [L0Banks-1:0][ReadDelay-1:0][FlowW-1:0] ex_flow_q;
  logic [L0Banks-1:0][ReadDelay-1:0] ex_remove_q;
  logic [L0Banks-1:0][ReadDelay-1:0][UnlinkTagW-1:0] ex_tag_q;
  logic [L0Banks-1:0][ReadDelay-1:0][PlaceTimeW-1:0] ex_time_q;
  logic [L0Banks-1:0][ReadDelay-1:0][PlacedW-1:0] ex_now_q;

  // Empty-slot writes, delayed to write their place with the appends
  logic [L0Banks-1:0][ReadDelay-1:0] empty_valid_q;
  logic [L0Banks-1:0][ReadDelay-1:0][ClassW-1:0] empty_cls_q;
  logic [L0Banks-1:0][ReadDelay-1:0][FlowW-1:0] empty_flow_q;
  logic [L0Banks-1:0][ReadDelay-1:0][PlaceTimeW-1:0] empty_time_q;
  logic [L0Banks-1:0][ReadDelay-1:0][PlacedW-1:0] empty_now_q;

  // Recent slot writes of each executor, newest first
  logic [L0Banks-1:0][HistDepth-1:0] hist_valid_q;
  logic [L0Banks-1:0][HistDepth-1:0][ClassW-1:0] hist_cls_q;
  logic [L0Banks-1:0][HistDepth-1:0][SlotW-1:0] hist_slot_q;
  slot_entry_t [L0Banks-1:0][HistDepth-1:0] hist_data_q;
  // Each recent write matches the write stage's slot, compared a cycle ahead
  logic [L0Banks-1:0][HistDepth-1:0] hist_hit_q;
  logic [L0Banks-1:0][HistDepth-1:0] hist_hit_next;
  // One-hot source of the write stage's slot entry, decided a cycle ahead:
  // the class RAM read, then the newest matching recent write
  localparam int unsigned Sources = NumClasses + HistDepth;
  logic [L0Banks-1:0][Sources-1:0] w_source_q;
  logic [L0Banks-1:0][Sources-1:0] w_source_next;
  // Link write port of each executor, one-hot per port, decided a cycle ahead
  logic [1:0][L0Banks-1:0] w_port_q;
  logic [1:0][L0Banks-1:0] w_port_next;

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
  logic [L0Banks-1:0] head_valid;
  logic [L0Banks-1:0][FlowW-1:0] head_flow;
  logic [L0Banks-1:0][ClassW-1:0] head_cls;
  logic [L0Banks-1:0][WheelW-1:0] head_time;
  logic [L0Banks-1:0] head_pop;
  logic [L0Banks-1:0][1:0] entered;
  logic [L0Banks-1:0][PlacedW-1:0] head_issued;

  rcc_wheel_l0_insert #(
      .Cfg   (Cfg),
      .FlowW (FlowW),
      .DelayW(DelayW),
      .WheelW(WheelW),
      .LagW   (LagW),
      .IssuedW(PlacedW)
  ) u_insert (
      .clk          (clk),
      .rst_n        (rst_n),
      .ins_valid_i  (ins_valid_i),
      .ins_flow_i   (ins_flow_i),
      .ins_cls_i    (ins_cls_i),
      .ins_delay_i  (ins_delay_i),
      .ins_now_i    (PlacedW'(cursor_q[0]) + PlacedW'(lag_q[0])),
      .ins_busy_o   (ins_busy_o),
      .ins_full_o   (ins_full_o),
      .entered_o    (entered),
      .cursor_i     (cursor_q),
      .lag_i        (lag_q),
      .head_valid_o (head_valid),
      .head_flow_o  (head_flow),
      .head_cls_o   (head_cls),
      .head_time_o  (head_time),
      .head_issued_o(head_issued),
      .head_pop_i   (head_pop)
  );

  always_comb begin
    for (int c = 0; c < NumClasses; c++) cursor_ext[c] = {epoch_q[c], cursor_q[c]};
  end

  // Longest delay each class takes without clamping, shorter while its cursor lags
  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      room_o[c] = (32'(lag_q[c]) >= SpanLast) ? '0 : DelayW'(SpanLast - 32'(lag_q[c]));
    end
  end

  // NEAR STORE
  // A done whose next time is at most a few cycles away skips the slot and
  // waits here, one flow per class, so that a fast flow is passed again
  // within a pass and a few cycles. Its place is written as not placed in
  // the cycle after it is taken, on a bank port whose write stage is then
  // idle, so a restart never finds a stale place of an earlier listing.
  logic [NumClasses-1:0] near_claim;
  logic [L0Banks-1:0] place_free_next;
  logic [L0Banks-1:0] near_port;
  logic [L0Banks-1:0] near_port_q;
  logic [FlowW-1:0] near_place_flow_q;
  logic place_hold;

  rcc_wheel_l0_near #(
      .Cfg      (Cfg),
      .FlowW    (FlowW),
      .StripeW  (StripeW),
      .SegCountW(SegCountW),
      .WaitW    (NearWaitW),
      .ReadDelay(ReadDelay)
  ) u_near (
      .clk              (clk),
      .rst_n            (rst_n),
      .take_valid_i     (near_valid_i),
      .take_flow_i      (near_flow_i),
      .take_cls_i       (near_cls_i),
      .take_wait_i      (near_wait_i),
      .open_o           (near_open_o),
      .inflight_valid_i (splice_valid_q),
      .inflight_stripe_i(splice_stripe_q),
      .stripe_free_i    (stripe_free_i),
      .claim_o          (near_claim),
      .push_valid_o     (near_push_valid_o),
      .push_stripe_o    (near_push_stripe_o),
      .push_flow_o      (near_push_flow_o)
  );

  always_comb begin
    near_port = '0;
    for (int b = L0Banks - 1; b >= 0; b--) begin
      place_free_next[b] = !ex_valid_q[b][ReadDelay-2] && !empty_valid_q[b][ReadDelay-2];
    end
    for (int b = L0Banks - 1; b >= 0; b--) begin
      if (place_free_next[b]) near_port = L0Banks'(1) << b;
    end
  end

  assign near_place_ok_o = (place_free_next != '0) && !place_hold;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      near_port_q <= '0;
    end else begin
      near_port_q <= near_valid_i ? near_port : '0;
    end
  end

  always_ff @(posedge clk) begin
    near_place_flow_q <= near_flow_i;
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
  logic [NumClasses-1:0] expire_ready;
  logic [NumClasses-1:0][Stripes-1:0] stripe_open;
  logic [NumClasses-1:0] stripe_room;
  logic [NumClasses-1:0][StripeW-1:0] splice_stripe;
  logic [NumClasses-1:0] merge_want;
  logic [NumClasses-1:0] merge_grant;
  logic [NumClasses-1:0] expire_issue;
  logic [NumClasses-1:0] advance;
  logic [NumClasses-1:0][StepW-1:0] step;
  logic [NumClasses-1:0][L0Banks-1:0][LagW-1:0] lag_less;  // lag less 0 to L0Banks-1
  logic [NumClasses-1:0][BankW:0] cursor_low;
  logic [NumClasses-1:0][WheelW-BankW-1:0] cursor_up;
  logic [NumClasses-1:0][WheelW-1:0] cursor_next;
  logic [NumClasses-1:0] cursor_wrap;

  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      logic [  StripeW-1:0] base;
      logic [2*Stripes-1:0] doubled;
      logic [  Stripes-1:0] rotated;
      logic [  StripeW-1:0] first;
      cursor_slot[c] = cursor_q[c][SlotW-1:0];
      cursor_bank[c] = cursor_slot[c][BankW-1:0];
      occ_here[c] = occ_q[c][cursor_slot[c]] ||
          pending_set(set_valid_q, set_cls_q, set_slot_q, ClassW'(c), cursor_slot[c]);

      // The bank executor may be writing this class, or have an access to
      // this very slot waiting or a read of it in flight, whose write the
      // splice must see.
      expire_conflict[c] = ex_valid_q[cursor_bank[c]][ReadDelay-1]
          && (ex_cls_q[cursor_bank[c]][ReadDelay-1] == ClassW'(c));
      for (int j = 0; j < AccDepth; j++) begin
        if ((acc_count_q[cursor_bank[c]] > AccCountW'(j))
            && (acc_q[cursor_bank[c]][j].cls == ClassW'(c))
            && (acc_q[cursor_bank[c]][j].slot == cursor_slot[c])) begin
          expire_conflict[c] = 1'b1;
        end
      end
      for (int j = 0; j < ReadDelay; j++) begin
        if (ex_valid_q[cursor_bank[c]][j] && (ex_cls_q[cursor_bank[c]][j] == ClassW'(c))
            && (ex_slot_q[cursor_bank[c]][j] == cursor_slot[c])) begin
          expire_conflict[c] = 1'b1;
        end
      end
      expire_ready[c] = occ_here[c] && !expire_conflict[c] && !near_claim[c];

      // Stripes with room for one more list, counting the splices in flight
      for (int s = 0; s < Stripes; s++) begin
        logic [SegCountW-1:0] inflight;
        inflight = '0;
        for (int j = 0; j < ReadDelay; j++) begin
          if (splice_valid_q[c][j] && (splice_stripe_q[c][j] == StripeW'(s))) begin
            inflight = inflight + 1'b1;
          end
        end
        stripe_open[c][s] = (stripe_free_i[c][s] > inflight);
      end
      stripe_room[c] = (stripe_open[c] != '0);

      // First open stripe from the slot's own
      base = cursor_slot[c][StripeW-1:0];
      doubled = {stripe_open[c], stripe_open[c]};
      rotated = Stripes'(doubled >> base);
      first = '0;
      for (int k = Stripes - 1; k >= 0; k--) begin
        if (rotated[k]) first = StripeW'(k);
      end
      splice_stripe[c] = base + first;

      // A join gives way to an access of its class waiting on the same RAM,
      // and a splice into a stripe with room takes the RAM first.
      merge_want[c] = expire_ready[c] && !stripe_room[c] && !link_hold_i
          && !((acc_count_q[cursor_bank[c]] != '0) && (acc_q[cursor_bank[c]][0].cls == ClassW'(c)));
    end

    // Join grant, rotating from merge_priority_q. The classes ahead of each
    // one are decoded from the register, so the wants only meet a mask.
    for (int c = 0; c < NumClasses; c++) begin
      logic [NumClasses-1:0] ahead;
      for (int d = 0; d < NumClasses; d++) begin
        if (merge_priority_q <= ClassW'(c)) begin
          ahead[d] = (merge_priority_q <= ClassW'(d)) && (d < c);
        end else begin
          ahead[d] = (merge_priority_q <= ClassW'(d)) || (d < c);
        end
      end
      merge_grant[c] = merge_want[c] && ((merge_want & ahead) == '0);
    end

    for (int c = 0; c < NumClasses; c++) begin
      expire_issue[c] = expire_ready[c] && (stripe_room[c] || merge_grant[c]);
      advance[c] = !occ_here[c] || expire_issue[c];

      step[c] = StepW'(1);
      for (int k = 1; k < L0Banks; k++) begin
        if ((step[c] == StepW'(k)) && (lag_q[c] >= LagW'(k))
            && !occ_q[c][cursor_slot[c]+SlotW'(k)]
            && !pending_set(
                set_valid_q, set_cls_q, set_slot_q, ClassW'(c), cursor_slot[c] + SlotW'(k)
            )) begin
          step[c] = StepW'(k + 1);
        end
      end

      // Only the bank bits add the late step. The rest take a carry into a
      // sum formed from registers.
      cursor_low[c] = {1'b0, cursor_q[c][BankW-1:0]} + (advance[c] ? step[c] : '0);
      cursor_up[c] = cursor_q[c][WheelW-1:BankW] + 1'b1;
      cursor_next[c] = {
        cursor_low[c][BankW] ? cursor_up[c] : cursor_q[c][WheelW-1:BankW], cursor_low[c][BankW-1:0]
      };
      // The cursor wraps on the carry out of the whole add, which the upper
      // part passes on only when all its bits are set.
      cursor_wrap[c] = cursor_low[c][BankW] && (&cursor_q[c][WheelW-1:BankW]);

      // The lag moves by one less than the step, or grows by one unless
      // saturated. Every outcome is formed from registers, and the late step
      // only picks one.
      lag_next[c] = (lag_q[c] == LagW'(LagMax)) ? lag_q[c] : lag_q[c] + 1'b1;
      for (int k = 0; k < L0Banks; k++) lag_less[c][k] = lag_q[c] - LagW'(k);
      if (advance[c]) begin
        lag_next[c] = lag_less[c][0];
        for (int k = 1; k < L0Banks; k++) begin
          if (step[c] == StepW'(k + 1)) lag_next[c] = lag_less[c][k];
        end
      end
    end
  end

  // EXECUTORS
  // Each bank executor takes the head of its insert queue and decides its
  // slot a cycle or more before the RAM access. An insert whose slot the
  // cursor may pass this cycle moves to the first slot of its bank at or
  // after the farthest cursor step, so it is late by at most a bank group
  // and never early. The step bound comes from registers, which keeps the
  // cursor off this path. An empty slot is marked occupied as the insert is
  // taken, so the cursor stops there until the write is done.
  // Accesses wait in order for a cycle in which neither the write stage nor
  // the expiry has the RAM. An empty slot is then written, and an occupied
  // one is read and rewritten, with the link of its old tail appended. Two
  // read-modify-writes start per cycle over all banks, one for each append
  // port of the link store.
  logic [NumClasses-1:0][StepW-1:0] step_max;
  logic [NumClasses-1:0][L0Banks-1:0][SlotW-1:0] floor_slot;
  logic [NumClasses-1:0][L0Banks-1:0] floor_occ;
  logic [NumClasses-1:0][L0Banks-1:0] claim;

  // The floor slot of a bank lies 0 to 2 rows after the cursor's row. The
  // occupancy of those three slots is looked up from the cursor alone, and
  // the step only picks among them, which keeps the adder off the lookup.
  localparam int unsigned FloorRows = 3;

  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      logic [RowW-1:0] row;
      logic [ BankW:0] floor_low;  // cursor bank plus the step
      step_max[c] = (lag_q[c] >= LagW'(L0Banks - 1)) ? StepW'(L0Banks) : StepW'(lag_q[c]) + StepW'(1);
      row = cursor_slot[c][SlotW-1:BankW];
      floor_low = {1'b0, cursor_bank[c]} + (BankW + 1)'(step_max[c]);
      for (int b = 0; b < L0Banks; b++) begin
        logic [FloorRows-1:0][SlotW-1:0] candidate;
        logic [FloorRows-1:0] candidate_occ;
        logic [1:0] rows_ahead;
        for (int k = 0; k < FloorRows; k++) begin
          candidate[k] = {RowW'(row + RowW'(k)), BankW'(b)};
          candidate_occ[k] = occ_q[c][candidate[k]] ||
              pending_set(set_valid_q, set_cls_q, set_slot_q, ClassW'(c), candidate[k]);
        end
        rows_ahead = 2'(floor_low[BankW]) + 2'(BankW'(b) < floor_low[BankW-1:0]);
        floor_slot[c][b] = rows_ahead[1] ? candidate[2] : candidate[{1'b0, rows_ahead[0]}];
        floor_occ[c][b] = rows_ahead[1] ? candidate_occ[2] : candidate_occ[{1'b0, rows_ahead[0]}];

        // Only a splice that certainly issues holds the executor, so a list
        // waiting for stripe room never stops the inserts of its bank.
        claim[c][b] = expire_ready[c] && stripe_room[c] && (cursor_bank[c] == BankW'(b));
      end
    end
  end

  logic [L0Banks-1:0] head_late;
  logic [L0Banks-1:0][SlotW-1:0] head_slot;
  logic [L0Banks-1:0] head_occupied;
  access_t [L0Banks-1:0] acc_head;
  logic [L0Banks-1:0] acc_valid;
  logic [L0Banks-1:0] acc_blocked;
  logic [L0Banks-1:0] acc_empty;
  logic [L0Banks-1:0] want_rmw;
  logic [L0Banks-1:0] grant_rmw;
  logic [L0Banks-1:0] acc_perform;
  logic [L0Banks-1:0] acc_load;
  logic [L0Banks-1:0] head_load;
  logic [L0Banks-1:0] unlink_load;
  logic [L0Banks-1:0][PlaceTimeW-1:0] perform_time;
  logic [L0Banks-1:0][PlacedW-1:0] perform_now;
  logic [1:0] rmw_granted;
  logic unlink_valid;
  logic [ClassW-1:0] unlink_cls;
  logic [SlotW-1:0] unlink_slot;
  logic [FlowW-1:0] unlink_flow;
  logic [UnlinkTagW-1:0] unlink_tag;

  always_comb begin
    for (int b = 0; b < L0Banks; b++) begin
      logic [SlotW-1:0] own_slot;
      logic [NumClasses-1:0] late;
      own_slot = {head_time[b][SlotW-1:BankW], BankW'(b)};

      // Every class is compared and the class picks one, to keep the class
      // select behind the subtraction.
      for (int c = 0; c < NumClasses; c++) begin
        logic [WheelW-1:0] ahead;
        ahead   = head_time[b] - cursor_q[c];
        late[c] = ahead[WheelW-1] || (ahead < WheelW'(step_max[c]));
      end
      head_late[b] = late[head_cls[b]];
      head_slot[b] = own_slot;
      head_occupied[b] = occ_q[head_cls[b]][own_slot]
          || (set_valid_q[b] && (set_cls_q[b] == head_cls[b]) && (set_slot_q[b] == own_slot));
      if (head_late[b]) begin
        head_slot[b] = floor_slot[head_cls[b]][b];
        head_occupied[b] = floor_occ[head_cls[b]][b];
      end
      // A removal goes ahead of the insert queue into its bank's accesses.
      unlink_load[b] = unlink_valid && (unlink_slot[BankW-1:0] == BankW'(b))
          && (acc_count_q[b] != AccCountW'(AccDepth));
      acc_load[b] = (head_valid[b] || unlink_load[b]) && (acc_count_q[b] != AccCountW'(AccDepth));
      head_load[b] = acc_load[b] && !unlink_load[b];
      head_pop[b] = head_load[b];

      acc_head[b] = acc_q[b][0];
      acc_valid[b] = (acc_count_q[b] != '0);
      acc_blocked[b] = (ex_valid_q[b][ReadDelay-1] && (ex_cls_q[b][ReadDelay-1] == acc_head[b].cls))
          || claim[acc_head[b].cls][b] || place_hold;
      acc_empty[b] = acc_valid[b] && !acc_head[b].rmw && !acc_blocked[b];
      want_rmw[b] = acc_valid[b] && acc_head[b].rmw && !acc_blocked[b];

      // The cursor waits at a slot with an access pending, so the slot lies
      // at most one revolution ahead of it.
      perform_time[b] = cursor_ext[acc_head[b].cls]
          + PlaceTimeW'(SlotW'(acc_head[b].slot - cursor_slot[acc_head[b].cls]));
      perform_now[b] = acc_head[b].issued;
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
      acc_perform[b] = acc_empty[b] || grant_rmw[b];
    end
  end

  // Write stage: the slot's head and tail come from the RAM, or from this
  // executor's own write of the same slot that the read could not yet see.
  // An append adds its flow as the tail. A removal takes its flow out with
  // the neighbours the unlink engine read: a head or tail moves in the
  // slot, and a flow between two others joins them with a link write.
  slot_entry_t [L0Banks-1:0] w_current;
  slot_entry_t [L0Banks-1:0] w_new;
  logic [L0Banks-1:0][ClassW-1:0] w_cls;
  logic [L0Banks-1:0][SlotW-1:0] w_slot;
  logic [L0Banks-1:0][FlowW-1:0] w_flow;
  logic [L0Banks-1:0] w_valid;
  logic [L0Banks-1:0] w_remove;
  logic [L0Banks-1:0] w_unlink_ok;
  logic [L0Banks-1:0] w_is_head;
  logic [L0Banks-1:0] w_is_tail;
  logic [L0Banks-1:0] w_link_valid;
  logic [L0Banks-1:0] w_link_relink;
  logic [L0Banks-1:0][FlowW-1:0] w_link_addr;
  logic [L0Banks-1:0][FlowW-1:0] w_link_data;
  logic [L0Banks-1:0][LinkBankW-1:0] w_link_bank;
  logic [L0Banks-1:0][LinkBankW-1:0] w_prev_bank;
  // Per source of the slot entry, formed before the source select
  slot_entry_t [L0Banks-1:0][Sources-1:0] source_entry;
  logic [L0Banks-1:0][Sources-1:0] source_head_hit;
  logic [L0Banks-1:0][Sources-1:0] source_tail_hit;
  logic [L0Banks-1:0][Sources-1:0][LinkBankW-1:0] source_tail_bank;
  logic [L0Banks-1:0][LinkBankW-1:0] w_tail_bank;
  logic [L0Banks-1:0] place_valid;
  logic [L0Banks-1:0] place_relink;  // the predecessor of the flow alone
  logic [L0Banks-1:0][FlowW-1:0] place_flow;
  place_t [L0Banks-1:0] place_data;
  logic [L0Banks-1:0] placed;
  logic [UnlinkTags-1:0] unlink_prev_valid;
  logic [UnlinkTags-1:0][FlowW-1:0] unlink_prev;
  logic [UnlinkTags-1:0][FlowW-1:0] unlink_next;
  logic [L0Banks-1:0][UnlinkTagW-1:0] w_tag;
  logic [L0Banks-1:0] w_prev_valid;
  logic [L0Banks-1:0][FlowW-1:0] w_prev;
  logic [L0Banks-1:0][FlowW-1:0] w_next;

  always_comb begin
    for (int b = 0; b < L0Banks; b++) begin
      w_valid[b] = ex_valid_q[b][ReadDelay-1];
      w_cls[b] = ex_cls_q[b][ReadDelay-1];
      w_slot[b] = ex_slot_q[b][ReadDelay-1];
      w_flow[b] = ex_flow_q[b][ReadDelay-1];
      w_remove[b] = ex_remove_q[b][ReadDelay-1];
      w_tag[b] = ex_tag_q[b][ReadDelay-1];
      w_prev_valid[b] = unlink_prev_valid[w_tag[b]];
      w_prev[b] = unlink_prev[w_tag[b]];
      w_next[b] = unlink_next[w_tag[b]];
      w_prev_bank[b] = link_bank(w_prev[b]);

      // The matches and the tail's bank are formed on every source, so that
      // only a one-hot select from registers lies between the RAM and them.
      for (int i = 0; i < Sources; i++) begin
        source_entry[b][i] = (i < NumClasses) ? ram_rdata[i%NumClasses][b]
            : hist_data_q[b][(i-NumClasses)%HistDepth];
        source_head_hit[b][i] = !source_entry[b][i].empty && (source_entry[b][i].head == w_flow[b]);
        source_tail_hit[b][i] = !source_entry[b][i].empty && (source_entry[b][i].tail == w_flow[b]);
        source_tail_bank[b][i] = link_bank(source_entry[b][i].tail);
      end
      w_current[b]   = '0;
      w_is_head[b]   = 1'b0;
      w_is_tail[b]   = 1'b0;
      w_tail_bank[b] = '0;
      for (int i = 0; i < Sources; i++) begin
        if (w_source_q[b][i]) begin
          w_current[b]   = w_current[b] | source_entry[b][i];
          w_is_head[b]   = w_is_head[b] | source_head_hit[b][i];
          w_is_tail[b]   = w_is_tail[b] | source_tail_hit[b][i];
          w_tail_bank[b] = w_tail_bank[b] | source_tail_bank[b][i];
        end
      end

      // The link write's address and data are picked by the operation
      // alone, because they matter only where the write is valid.
      w_new[b] = w_current[b];
      w_unlink_ok[b] = 1'b0;
      w_link_valid[b] = 1'b0;
      w_link_relink[b] = w_remove[b];
      w_link_addr[b] = w_remove[b] ? w_prev[b] : w_current[b].tail;
      w_link_bank[b] = w_remove[b] ? w_prev_bank[b] : w_tail_bank[b];
      w_link_data[b] = w_remove[b] ? w_next[b] : w_flow[b];
      place_valid[b] = 1'b0;
      place_relink[b] = 1'b0;
      place_flow[b] = w_flow[b];
      place_data[b].placed = 1'b1;
      place_data[b].slot_time = ex_time_q[b][ReadDelay-1];
      place_data[b].placed_at = ex_now_q[b][ReadDelay-1];
      place_data[b].cls = w_cls[b];
      place_data[b].prev_valid = !w_current[b].empty;
      place_data[b].prev = w_current[b].tail;
      if (!w_remove[b]) begin
        w_new[b].empty = 1'b0;
        w_new[b].tail  = w_flow[b];
        if (w_current[b].empty) w_new[b].head = w_flow[b];
        w_link_valid[b] = w_valid[b] && !w_current[b].empty;
        place_valid[b]  = w_valid[b];
      end else begin
        w_unlink_ok[b] = !w_current[b].empty && (w_is_head[b] || w_prev_valid[b]);
        if (w_unlink_ok[b]) begin
          if (w_is_head[b] && w_is_tail[b]) begin
            w_new[b].empty = 1'b1;
          end else if (w_is_head[b]) begin
            w_new[b].head = w_next[b];
          end else if (w_is_tail[b]) begin
            w_new[b].tail = w_prev[b];
          end else begin
            w_link_valid[b] = w_valid[b];
            place_valid[b] = w_valid[b];
            place_relink[b] = 1'b1;
            place_flow[b] = w_next[b];
            place_data[b].prev_valid = 1'b1;
            place_data[b].prev = w_prev[b];
          end
        end
      end

      // An empty-slot write records its place in the same stage, and never
      // meets an append or removal there, because each bank performs one
      // access per cycle.
      placed[b] = (w_valid[b] && !w_remove[b]) || empty_valid_q[b][ReadDelay-1];
      if (empty_valid_q[b][ReadDelay-1]) begin
        place_valid[b] = 1'b1;
        place_relink[b] = 1'b0;
        place_flow[b] = empty_flow_q[b][ReadDelay-1];
        place_data[b].slot_time = empty_time_q[b][ReadDelay-1];
        place_data[b].placed_at = empty_now_q[b][ReadDelay-1];
        place_data[b].cls = empty_cls_q[b][ReadDelay-1];
        place_data[b].prev_valid = 1'b0;
      end

      // A near flow's place takes a port whose write stage is idle. That
      // stage still holds the operation of its last access, so the relink
      // flag is cleared, which would otherwise send the write to the
      // predecessor store alone.
      if (near_port_q[b]) begin
        place_valid[b] = 1'b1;
        place_relink[b] = 1'b0;
        place_flow[b] = near_place_flow_q;
        place_data[b].placed = 1'b0;
        place_data[b].prev_valid = 1'b0;
      end

      // Matches of the next cycle, between the recent writes as they will
      // stand and the access one stage before the write
      for (int j = 0; j < HistDepth; j++) begin
        if (j == 0) begin
          hist_hit_next[b][j] = w_valid[b] && (w_cls[b] == ex_cls_q[b][ReadDelay-2])
              && (w_slot[b] == ex_slot_q[b][ReadDelay-2]);
        end else begin
          hist_hit_next[b][j] = hist_valid_q[b][j-1]
              && (hist_cls_q[b][j-1] == ex_cls_q[b][ReadDelay-2])
              && (hist_slot_q[b][j-1] == ex_slot_q[b][ReadDelay-2]);
        end
      end

      // Source of the next cycle: the newest match, else the class RAM
      w_source_next[b] = '0;
      for (int i = 0; i < NumClasses; i++) begin
        w_source_next[b][i] = (ex_cls_q[b][ReadDelay-2] == ClassW'(i)) && (hist_hit_next[b] == '0);
      end
      for (int j = HistDepth - 1; j >= 0; j--) begin
        if (hist_hit_next[b][j]) begin
          w_source_next[b][NumClasses+HistDepth-1:NumClasses] = '0;
          w_source_next[b][NumClasses+j] = 1'b1;
        end
      end
    end

    // Executors of the next write stage take the ports in bank order. At
    // most RmwPerCycle of them are valid, and one that writes no link
    // leaves its port idle.
    w_port_next = '0;
    for (int b = 0; b < L0Banks; b++) begin
      if (ex_valid_q[b][ReadDelay-2]) begin
        if (w_port_next[0] == '0) w_port_next[0][b] = 1'b1;
        else w_port_next[1][b] = 1'b1;
      end
    end
  end

  always_comb begin
    link_wr_valid_o  = '0;
    link_wr_relink_o = '0;
    link_wr_addr_o   = '0;
    link_wr_data_o   = '0;
    link_wr_bank_o   = '0;
    for (int p = 0; p < 2; p++) begin
      for (int b = 0; b < L0Banks; b++) begin
        if (w_port_q[p][b]) begin
          link_wr_valid_o[p]  = link_wr_valid_o[p] | w_link_valid[b];
          link_wr_relink_o[p] = link_wr_relink_o[p] | w_link_relink[b];
          link_wr_addr_o[p]   = link_wr_addr_o[p] | w_link_addr[b];
          link_wr_data_o[p]   = link_wr_data_o[p] | w_link_data[b];
          link_wr_bank_o[p]   = link_wr_bank_o[p] | w_link_bank[b];
        end
      end
    end
  end

  // UNLINK
  logic unlink_taken;
  logic [L0Banks-1:0] unlink_done;
  logic [L0Banks-1:0][UnlinkTagW-1:0] unlink_done_tag;
  logic [L0Banks-1:0] unlink_ok;
  logic [L0Banks-1:0][PlaceW-1:0] place_wdata;

  always_comb begin
    unlink_taken = (unlink_load != '0);
    for (int b = 0; b < L0Banks; b++) begin
      place_wdata[b] = place_data[b];
      unlink_done[b] = w_valid[b] && w_remove[b];
      unlink_done_tag[b] = w_tag[b];
      unlink_ok[b] = w_unlink_ok[b];
    end
  end

  rcc_wheel_l0_unlink #(
      .Cfg       (Cfg),
      .FlowW     (FlowW),
      .DelayW    (DelayW),
      .PlaceTimeW(PlaceTimeW),
      .PlacedW   (PlacedW),
      .LagW      (LagW),
      .Margin    (Margin),
      .Tags      (UnlinkTags),
      .QueueDepth(UnlinkQueue)
  ) u_unlink (
      .clk                (clk),
      .rst_n              (rst_n),
      .init_done_o        (init_done_o),
      .req_valid_i        (unlink_req_valid_i),
      .req_flow_i         (unlink_req_flow_i),
      .req_cls_i          (unlink_req_cls_i),
      .req_age_i          (unlink_req_age_i),
      .queue_used_o       (unlink_used_o),
      .entered_i          (entered),
      .placed_i           (placed),
      .place_wr_valid_i   (place_valid),
      .place_wr_relink_i  (place_relink),
      .place_wr_flow_i    (place_flow),
      .place_wr_data_i    (place_wdata),
      .place_hold_o       (place_hold),
      .probe_valid_o      (probe_valid_o),
      .probe_flow_o       (probe_flow_o),
      .probe_grant_i      (probe_grant_i),
      .probe_data_i       (probe_data_i),
      .link_wr_valid_i    (link_wr_valid_o),
      .link_wr_addr_i     (link_wr_addr_o),
      .link_wr_data_i     (link_wr_data_o),
      .cursor_i           (cursor_ext),
      .lag_i              (lag_q),
      .room_i             (room_o),
      .unlink_valid_o     (unlink_valid),
      .unlink_cls_o       (unlink_cls),
      .unlink_slot_o      (unlink_slot),
      .unlink_flow_o      (unlink_flow),
      .unlink_tag_o       (unlink_tag),
      .unlink_taken_i     (unlink_taken),
      .unlink_prev_valid_o(unlink_prev_valid),
      .unlink_prev_o      (unlink_prev),
      .unlink_next_o      (unlink_next),
      .unlink_done_i      (unlink_done),
      .unlink_done_tag_i  (unlink_done_tag),
      .unlink_ok_i        (unlink_ok),
      .relist_valid_o     (relist_valid_o),
      .relist_flow_o      (relist_flow_o),
      .relist_cls_o       (relist_cls_o),
      .relist_ready_i     (relist_ready_i)
  );

  // SLOT RAM PORTS
  // The write stage, the expiry and the waiting access never meet on one
  // RAM: the expiry waits for the write stage, and the access for both.
  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      for (int b = 0; b < L0Banks; b++) begin
        ram_req[c][b] = 1'b0;
        ram_we[c][b] = 1'b0;
        ram_addr[c][b] = acc_head[b].slot[SlotW-1:BankW];
        ram_wdata[c][b].empty = 1'b0;
        ram_wdata[c][b].head = acc_head[b].flow;
        ram_wdata[c][b].tail = acc_head[b].flow;
        if (w_valid[b] && (w_cls[b] == ClassW'(c))) begin
          ram_req[c][b] = 1'b1;
          ram_we[c][b] = 1'b1;
          ram_addr[c][b] = w_slot[b][SlotW-1:BankW];
          ram_wdata[c][b] = w_new[b];
        end else if (expire_issue[c] && (cursor_bank[c] == BankW'(b))) begin
          ram_req[c][b]  = 1'b1;
          ram_addr[c][b] = cursor_slot[c][SlotW-1:BankW];
        end else if (acc_perform[b] && (acc_head[b].cls == ClassW'(c))) begin
          ram_req[c][b] = 1'b1;
          ram_we[c][b]  = acc_empty[b];
        end
      end
    end
  end

  // SPLICES
  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      slot_entry_t list;
      list = ram_rdata[c][splice_slot_q[c][ReadDelay-1][BankW-1:0]];
      splice_valid_o[c] = splice_valid_q[c][ReadDelay-1] && !list.empty;
      splice_merge_o[c] = splice_merge_q[c][ReadDelay-1];
      splice_stripe_o[c] = splice_stripe_q[c][ReadDelay-1];
      splice_head_o[c] = list.head;
      splice_tail_o[c] = list.tail;
    end
  end

  // OCCUPANCY
  // A spliced slot is cleared a cycle late, which keeps the expiry off the
  // occupancy flops. Nothing reads the bit meanwhile: the cursor has moved
  // on, and every insert lies ahead of it within one revolution. A slot
  // that an executor takes empty is set a cycle late as well, and every
  // lookup sees the set waiting in the meantime (pending_set).
  always_comb begin
    occ_d = occ_q;
    for (int c = 0; c < NumClasses; c++) begin
      if (clear_valid_q[c]) occ_d[c][clear_slot_q[c]] = 1'b0;
    end
    for (int b = 0; b < L0Banks; b++) begin
      if (set_valid_q[b]) occ_d[set_cls_q[b]][set_slot_q[b]] = 1'b1;
    end
  end

  // SEQUENTIAL STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cursor_q <= '0;
      epoch_q <= '0;
      lag_q <= '0;
      occ_q <= '0;
      clear_valid_q <= '0;
      set_valid_q <= '0;
      acc_count_q <= '0;
      ex_valid_q <= '0;
      empty_valid_q <= '0;
      hist_valid_q <= '0;
      hist_hit_q <= '0;
      w_source_q <= '0;
      w_port_q <= '0;
      splice_valid_q <= '0;
      rmw_priority_q <= '0;
      merge_priority_q <= '0;
      splice_merge_q <= '0;
    end else begin
      cursor_q <= cursor_next;
      for (int c = 0; c < NumClasses; c++) begin
        if (cursor_wrap[c]) epoch_q[c] <= epoch_q[c] + 1'b1;
      end
      lag_q <= lag_next;
      occ_q <= occ_d;
      clear_valid_q <= expire_issue;
      set_valid_q <= head_load & ~head_occupied;
      for (int b = 0; b < L0Banks; b++) begin
        acc_count_q[b]   <= acc_count_q[b] + AccCountW'(acc_load[b]) - AccCountW'(acc_perform[b]);
        ex_valid_q[b][0] <= grant_rmw[b];
        for (int j = 1; j < ReadDelay; j++) ex_valid_q[b][j] <= ex_valid_q[b][j-1];
        empty_valid_q[b][0] <= acc_empty[b];
        for (int j = 1; j < ReadDelay; j++) empty_valid_q[b][j] <= empty_valid_q[b][j-1];
        hist_valid_q[b][0] <= w_valid[b];
        hist_hit_q[b] <= hist_hit_next[b];
        w_source_q[b] <= w_source_next[b];
        for (int j = 1; j < HistDepth; j++) hist_valid_q[b][j] <= hist_valid_q[b][j-1];
      end
      for (int c = 0; c < NumClasses; c++) begin
        splice_valid_q[c][0] <= expire_issue[c];
        splice_merge_q[c][0] <= merge_grant[c] && !stripe_room[c];
        for (int j = 1; j < ReadDelay; j++) splice_merge_q[c][j] <= splice_merge_q[c][j-1];
        for (int j = 1; j < ReadDelay; j++) splice_valid_q[c][j] <= splice_valid_q[c][j-1];
      end
      w_port_q <= w_port_next;
      if (grant_rmw != '0) rmw_priority_q <= rmw_priority_q + 1'b1;
      if (merge_grant != '0) begin
        merge_priority_q <= ClassW'((32'(merge_priority_q) + 1) % NumClasses);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < L0Banks; b++) begin
      set_cls_q[b]  <= head_cls[b];
      set_slot_q[b] <= head_slot[b];
      for (int j = 0; j < AccDepth; j++) begin
        logic [AccCountW-1:0] index;
        index = acc_count_q[b] - AccCountW'(acc_perform[b]);
        if (acc_load[b] && (index == AccCountW'(j))) begin
          acc_q[b][j].rmw <= head_occupied[b] || unlink_load[b];
          acc_q[b][j].remove <= unlink_load[b];
          acc_q[b][j].cls <= unlink_load[b] ? unlink_cls : head_cls[b];
          acc_q[b][j].slot <= unlink_load[b] ? unlink_slot : head_slot[b];
          acc_q[b][j].flow <= unlink_load[b] ? unlink_flow : head_flow[b];
          acc_q[b][j].issued <= head_issued[b];
          acc_q[b][j].tag <= unlink_tag;
        end else if (acc_perform[b] && (j + 1 < AccDepth)) begin
          acc_q[b][j] <= acc_q[b][(j+1)%AccDepth];
        end
      end
      ex_cls_q[b][0] <= acc_head[b].cls;
      ex_slot_q[b][0] <= acc_head[b].slot;
      ex_flow_q[b][0] <= acc_head[b].flow;
      ex_remove_q[b][0] <= acc_head[b].remove;
      ex_tag_q[b][0] <= acc_head[b].tag;
      ex_time_q[b][0] <= perform_time[b];
      ex_now_q[b][0] <= perform_now[b];
      empty_now_q[b][0] <= perform_now[b];
      empty_cls_q[b][0] <= acc_head[b].cls;
      empty_flow_q[b][0] <= acc_head[b].flow;
      empty_time_q[b][0] <= perform_time[b];
      for (int j = 1; j < ReadDelay; j++) begin
        ex_cls_q[b][j] <= ex_cls_q[b][j-1];
        ex_slot_q[b][j] <= ex_slot_q[b][j-1];
        ex_flow_q[b][j] <= ex_flow_q[b][j-1];
        ex_remove_q[b][j] <= ex_remove_q[b][j-1];
        ex_tag_q[b][j] <= ex_tag_q[b][j-1];
        ex_time_q[b][j] <= ex_time_q[b][j-1];
        ex_now_q[b][j] <= ex_now_q[b][j-1];
        empty_now_q[b][j] <= empty_now_q[b][j-1];
        empty_cls_q[b][j] <= empty_cls_q[b][j-1];
        empty_flow_q[b][j] <= empty_flow_q[b][j-1];
        empty_time_q[b][j] <= empty_time_q[b][j-1];
      end
      hist_cls_q[b][0]  <= w_cls[b];
      hist_slot_q[b][0] <= w_slot[b];
      hist_data_q[b][0] <= w_new[b];
      for (int j = 1; j < HistDepth; j++) begin
        hist_cls_q[b][j]  <= hist_cls_q[b][j-1];
        hist_slot_q[b][j] <= hist_slot_q[b][j-1];
        hist_data_q[b][j] <= hist_data_q[b][j-1];
      end
    end
    for (int c = 0; c < NumClasses; c++) begin
      clear_slot_q[c] <= cursor_slot[c];
      splice_slot_q[c][0] <= cursor_slot[c];
      splice_stripe_q[c][0] <= splice_stripe[c];
      for (int j = 1; j < ReadDelay; j++) begin
        splice_slot_q[c][j]   <= splice_slot_q[c][j-1];
        splice_stripe_q[c][j] <= splice_stripe_q[c][j-1];
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar c = 0; c < NumClasses; c++) begin : g_class_checks
    // The cursor only skips slots whose time has come, so it never runs
    // ahead of the current time.
    property skip_due_p;
      @(posedge clk) disable iff (!rst_n)
        advance[c] |-> (32'(WheelW'(cursor_next[c] - cursor_q[c])) <= 32'(lag_q[c]) + 1);
    endproperty
    assert property (skip_due_p)
    else $error("rcc_wheel_l0: class %0d cursor skipped a slot before its time", c);

    property step_range_p;
      @(posedge clk) disable iff (!rst_n) (step[c] >= StepW'(1)) && (step[c] <= StepW'(L0Banks));
    endproperty
    assert property (step_range_p)
    else $error("rcc_wheel_l0: class %0d cursor step out of range", c);

    property cursor_wrap_p;
      @(posedge clk) disable iff (!rst_n) cursor_wrap[c] == (cursor_next[c] < cursor_q[c]);
    endproperty
    assert property (cursor_wrap_p)
    else $error("rcc_wheel_l0: class %0d cursor wrap taken from the carry is wrong", c);

    for (genvar b = 0; b < L0Banks; b++) begin : g_port_bank
      logic [2:0] users;
      assign users = 3'(expire_issue[c] && (cursor_bank[c] == BankW'(b)))
          + 3'(w_valid[b] && (w_cls[b] == ClassW'(c)))
          + 3'(acc_perform[b] && (acc_head[b].cls == ClassW'(c)));
      property one_port_user_p;
        @(posedge clk) disable iff (!rst_n) users <= 3'd1;
      endproperty
      assert property (one_port_user_p)
      else $error("rcc_wheel_l0: two users of slot RAM %0d/%0d", c, b);
    end
  end

  for (genvar b = 0; b < L0Banks; b++) begin : g_bank_checks
    // The slot an executor takes is never one that its cursor leaves or
    // skips in the same cycle.
    logic [WheelW-1:0] taken_time;
    logic [WheelW-1:0] floor_time;
    assign floor_time = cursor_q[head_cls[b]] + WheelW'(step_max[head_cls[b]]);
    assign taken_time = head_late[b]
        ? floor_time + WheelW'(BankW'(BankW'(b) - floor_time[BankW-1:0]))
        : head_time[b];
    property taken_ahead_p;
      @(posedge clk) disable iff (!rst_n) head_load[b] |-> !time_before(
          taken_time, cursor_next[head_cls[b]]
      );
    endproperty
    assert property (taken_ahead_p)
    else $error("rcc_wheel_l0: bank %0d took a slot its cursor passes", b);

    for (genvar c = 0; c < NumClasses; c++) begin : g_floor_checks
      logic [SlotW-1:0] floor;
      assign floor = cursor_slot[c] + SlotW'(step_max[c]);
      property floor_slot_p;
        @(posedge clk) disable iff (!rst_n)
          floor_slot[c][b] == SlotW'(floor + SlotW'(BankW'(BankW'(b) - floor[BankW-1:0])));
      endproperty
      assert property (floor_slot_p)
      else $error("rcc_wheel_l0: class %0d floor slot of bank %0d off its step", c, b);
    end

    property never_early_p;
      @(posedge clk) disable iff (!rst_n) head_load[b] |-> !time_before(
          taken_time, head_time[b]
      );
    endproperty
    assert property (never_early_p)
    else $error("rcc_wheel_l0: bank %0d moved an insert before its time", b);

    for (genvar j = 0; j < AccDepth; j++) begin : g_access_checks
      logic occupied;
      assign occupied = occ_q[acc_q[b][j].cls][acc_q[b][j].slot]
          || (set_valid_q[b] && (set_cls_q[b] == acc_q[b][j].cls)
          && (set_slot_q[b] == acc_q[b][j].slot));
      property access_on_occupied_p;
        @(posedge clk) disable iff (!rst_n) (acc_count_q[b] > AccCountW'(j)) |-> occupied;
      endproperty
      assert property (access_on_occupied_p)
      else $error("rcc_wheel_l0: slot expired under a waiting access");
    end

    property access_count_p;
      @(posedge clk) disable iff (!rst_n) 32'(acc_count_q[b]) <= AccDepth;
    endproperty
    assert property (access_count_p)
    else $error("rcc_wheel_l0: access queue of bank %0d beyond its depth", b);

    for (genvar j = 0; j < HistDepth; j++) begin : g_hist_checks
      property hist_hit_p;
        @(posedge clk) disable iff (!rst_n)
          w_valid[b] |-> hist_hit_q[b][j] == (hist_valid_q[b][j] && (hist_cls_q[b][j] == w_cls[b])
              && (hist_slot_q[b][j] == w_slot[b]));
      endproperty
      assert property (hist_hit_p)
      else $error("rcc_wheel_l0: bank %0d recent write %0d match off its slot", b, j);
    end

    // The source select a cycle ahead is the class, else the newest match
    logic [Sources-1:0] source_expect;
    always_comb begin
      source_expect = Sources'(1) << w_cls[b];
      for (int j = HistDepth - 1; j >= 0; j--) begin
        if (hist_hit_q[b][j]) source_expect = Sources'(1) << (NumClasses + j);
      end
    end
    property source_select_p;
      @(posedge clk) disable iff (!rst_n) w_valid[b] |-> (w_source_q[b] == source_expect);
    endproperty
    assert property (source_select_p)
    else $error("rcc_wheel_l0: bank %0d slot entry source off its class and matches", b);

    property port_taken_p;
      @(posedge clk) disable iff (!rst_n) w_valid[b] == (w_port_q[0][b] || w_port_q[1][b]);
    endproperty
    assert property (port_taken_p)
    else $error("rcc_wheel_l0: bank %0d write stage without its link write port", b);

    property rmw_on_occupied_p;
      @(posedge clk) disable iff (!rst_n) w_valid[b] |-> occ_q[w_cls[b]][w_slot[b]];
    endproperty
    assert property (rmw_on_occupied_p)
    else $error("rcc_wheel_l0: slot expired under a pending append");
  end

  for (genvar p = 0; p < 2; p++) begin : g_link_port_checks
    property port_one_bank_p;
      @(posedge clk) disable iff (!rst_n) $onehot0(
          w_port_q[p]
      );
    endproperty
    assert property (port_one_bank_p)
    else $error("rcc_wheel_l0: two executors on link write port %0d", p);
  end

  int write_stages;
  int link_writes;
  int port_writes;
  assign write_stages = $countones(w_valid);
  assign link_writes  = $countones(w_link_valid);
  assign port_writes  = $countones(link_wr_valid_o);
  property link_writes_carried_p;
    @(posedge clk) disable iff (!rst_n)
      (write_stages <= RmwPerCycle) && (link_writes == port_writes);
  endproperty
  assert property (link_writes_carried_p)
  else $error("rcc_wheel_l0: a link write found no port");

  // Slot list shadow: every slot list as its accesses were taken, their
  // writes still to land, and what each access expects to find. Removals
  // are looked up by walking the shadow list, which only the simulation does.
  localparam int unsigned ShadowW = 16;
  logic [ShadowW-1:0] shadow_count[NumClasses][L0Slots];
  logic [ShadowW-1:0] shadow_pending[NumClasses][L0Slots];
  logic shadow_occ[NumClasses][L0Slots];
  logic [FlowW-1:0] shadow_head[NumClasses][L0Slots];
  logic [FlowW-1:0] shadow_tail[NumClasses][L0Slots];
  logic [FlowW-1:0] shadow_link[Cfg.num_flows];
  slot_entry_t expect_entry[Cfg.num_flows];
  logic expect_found[Cfg.num_flows];
  logic expect_head[Cfg.num_flows];
  logic [FlowW-1:0] expect_prev[Cfg.num_flows];
  logic [FlowW-1:0] expect_next[Cfg.num_flows];
  slot_entry_t [NumClasses-1:0][ReadDelay-1:0] splice_expect_q;

  // Slot events of one bank: access taken, empty slot written, read-modify-write written
  localparam int unsigned Events = 3;
  logic [L0Banks-1:0][Events-1:0] event_valid;
  logic [L0Banks-1:0][Events-1:0][ClassW-1:0] event_cls;
  logic [L0Banks-1:0][Events-1:0][SlotW-1:0] event_slot;
  logic [L0Banks-1:0][ClassW-1:0] load_cls;
  logic [L0Banks-1:0][SlotW-1:0] load_slot;
  logic [L0Banks-1:0] event_unpaired;
  logic [NumClasses-1:0] expire_listed;
  logic [NumClasses-1:0] expire_pending;
  logic [NumClasses-1:0] skip_listed;

  always_comb begin
    for (int b = 0; b < L0Banks; b++) begin
      load_cls[b] = unlink_load[b] ? unlink_cls : head_cls[b];
      load_slot[b] = unlink_load[b] ? unlink_slot : head_slot[b];
      event_valid[b][0] = acc_load[b];
      event_cls[b][0] = load_cls[b];
      event_slot[b][0] = load_slot[b];
      event_valid[b][1] = acc_empty[b];
      event_cls[b][1] = acc_head[b].cls;
      event_slot[b][1] = acc_head[b].slot;
      event_valid[b][2] = w_valid[b];
      event_cls[b][2] = w_cls[b];
      event_slot[b][2] = w_slot[b];
      event_unpaired[b] = 1'b0;
      for (int e = 1; e < Events; e++) begin
        if (event_valid[b][e] && (shadow_pending[event_cls[b][e]][event_slot[b][e]] == '0)) begin
          event_unpaired[b] = 1'b1;
        end
      end
    end
    for (int c = 0; c < NumClasses; c++) begin
      expire_listed[c] = shadow_occ[c][cursor_slot[c]];
      expire_pending[c] = (shadow_pending[c][cursor_slot[c]] != '0);
      skip_listed[c] = 1'b0;
      for (int k = 0; k < L0Banks; k++) begin
        if (advance[c] && (StepW'(k) < step[c]) && !((k == 0) && expire_issue[c])
            && shadow_occ[c][cursor_slot[c]+SlotW'(k)]) begin
          skip_listed[c] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < NumClasses; c++) begin
        for (int s = 0; s < L0Slots; s++) begin
          shadow_count[c][s] <= '0;
          shadow_pending[c][s] <= '0;
          shadow_occ[c][s] <= 1'b0;
        end
      end
    end else begin
      for (int c = 0; c < NumClasses; c++) begin
        if (expire_issue[c]) begin
          shadow_count[c][cursor_slot[c]] <= '0;
          shadow_occ[c][cursor_slot[c]]   <= 1'b0;
        end
      end
      for (int b = 0; b < L0Banks; b++) begin
        if (head_load[b]) begin
          shadow_count[head_cls[b]][head_slot[b]] <= shadow_count[head_cls[b]][head_slot[b]] + 1'b1;
          shadow_occ[head_cls[b]][head_slot[b]] <= 1'b1;
        end
        if (unlink_load[b] && (shadow_count[unlink_cls][unlink_slot] != '0)) begin
          shadow_count[unlink_cls][unlink_slot] <= shadow_count[unlink_cls][unlink_slot] - 1'b1;
        end

        // Events of one bank may meet on one slot, so each writes the sum of all
        for (int e = 0; e < Events; e++) begin
          logic [ShadowW-1:0] pending;
          if (event_valid[b][e]) begin
            pending = shadow_pending[event_cls[b][e]][event_slot[b][e]];
            for (int f = 0; f < Events; f++) begin
              if (event_valid[b][f] && (event_cls[b][f] == event_cls[b][e])
                  && (event_slot[b][f] == event_slot[b][e])) begin
                pending = (f == 0) ? pending + 1'b1 : pending - 1'b1;
              end
            end
            shadow_pending[event_cls[b][e]][event_slot[b][e]] <= pending;
          end
        end
      end
    end
  end

  // Lists change in the order their accesses are taken. Accesses of one
  // cycle are in different banks, so on different slots and flows.
  always_ff @(posedge clk) begin
    for (int b = 0; b < L0Banks; b++) begin
      logic [ClassW-1:0] c;
      logic [ SlotW-1:0] s;
      logic [ FlowW-1:0] flow;
      c = load_cls[b];
      s = load_slot[b];
      flow = unlink_load[b] ? unlink_flow : head_flow[b];
      if (acc_load[b]) begin
        expect_entry[flow].empty <= (shadow_count[c][s] == '0);
        expect_entry[flow].head  <= shadow_head[c][s];
        expect_entry[flow].tail  <= shadow_tail[c][s];
      end
      if (head_load[b]) begin
        if (shadow_count[c][s] == '0) shadow_head[c][s] <= flow;
        else shadow_link[shadow_tail[c][s]] <= flow;
        shadow_tail[c][s] <= flow;
      end
      if (unlink_load[b]) begin
        logic found;
        logic [FlowW-1:0] prev;
        logic [FlowW-1:0] walk;
        found = 1'b0;
        prev  = '0;
        walk  = shadow_head[c][s];
        for (int i = 0; i < (1 << ShadowW); i++) begin
          if (i >= 32'(shadow_count[c][s])) break;
          if (walk == flow) begin
            found = 1'b1;
            break;
          end
          prev = walk;
          walk = shadow_link[walk];
        end
        expect_found[flow] <= found;
        expect_head[flow]  <= found && (shadow_head[c][s] == flow);
        expect_prev[flow]  <= prev;
        expect_next[flow]  <= shadow_link[flow];
        if (found) begin
          if (shadow_head[c][s] == flow) shadow_head[c][s] <= shadow_link[flow];
          else shadow_link[prev] <= shadow_link[flow];
          if (shadow_tail[c][s] == flow) shadow_tail[c][s] <= prev;
        end
      end
    end
    for (int c = 0; c < NumClasses; c++) begin
      splice_expect_q[c][0].empty <= (shadow_count[c][cursor_slot[c]] == '0);
      splice_expect_q[c][0].head  <= shadow_head[c][cursor_slot[c]];
      splice_expect_q[c][0].tail  <= shadow_tail[c][cursor_slot[c]];
      for (int j = 1; j < ReadDelay; j++) splice_expect_q[c][j] <= splice_expect_q[c][j-1];
    end
  end

  for (genvar c = 0; c < NumClasses; c++) begin : g_shadow_class_checks
    // A splice reads an occupied slot whose every write has landed.
    property splice_written_p;
      @(posedge clk) disable iff (!rst_n) expire_issue[c] |-> expire_listed[c] && !expire_pending[c];
    endproperty
    assert property (splice_written_p)
    else $error("rcc_wheel_l0: class %0d slot spliced before its writes land", c);

    property splice_list_p;
      @(posedge clk) disable iff (!rst_n)
        splice_valid_q[c][ReadDelay-1]
        |-> (splice_valid_o[c] == !splice_expect_q[c][ReadDelay-1].empty)
            && (!splice_valid_o[c] || ((splice_head_o[c] == splice_expect_q[c][ReadDelay-1].head)
            && (splice_tail_o[c] == splice_expect_q[c][ReadDelay-1].tail)));
    endproperty
    assert property (splice_list_p)
    else $error("rcc_wheel_l0: class %0d splice read a list other than its accesses made", c);

    property skip_empty_p;
      @(posedge clk) disable iff (!rst_n) !skip_listed[c];
    endproperty
    assert property (skip_empty_p)
    else $error("rcc_wheel_l0: class %0d cursor passed an occupied slot", c);
  end

  for (genvar b = 0; b < L0Banks; b++) begin : g_shadow_bank_checks
    property load_occupancy_p;
      @(posedge clk) disable iff (!rst_n)
        head_load[b] |-> (head_occupied[b] == shadow_occ[head_cls[b]][head_slot[b]]);
    endproperty
    assert property (load_occupancy_p)
    else $error("rcc_wheel_l0: bank %0d insert saw the wrong occupancy of its slot", b);

    // An access finds the head and tail that the slot held when it was taken.
    slot_entry_t expected;
    assign expected = expect_entry[w_flow[b]];
    property append_current_p;
      @(posedge clk) disable iff (!rst_n)
        w_valid[b] |-> (w_current[b].empty == expected.empty)
            && (expected.empty || ((w_current[b].head == expected.head)
            && (w_current[b].tail == expected.tail)));
    endproperty
    assert property (append_current_p)
    else $error("rcc_wheel_l0: bank %0d access read a slot entry before its write", b);

    // A removal finds its flow listed and the neighbours that the list holds.
    property unlink_found_p;
      @(posedge clk) disable iff (!rst_n)
        w_valid[b] && w_remove[b] |-> expect_found[w_flow[b]] && w_unlink_ok[b]
            && (expect_head[w_flow[b]] || (w_prev_valid[b]
            && (w_prev[b] == expect_prev[w_flow[b]])))
            && ((w_current[b].tail == w_flow[b]) || (w_next[b] == expect_next[w_flow[b]]));
    endproperty
    assert property (unlink_found_p)
    else $error("rcc_wheel_l0: bank %0d removal of flow %0d off its list", b, w_flow[b]);

    property unlink_ahead_p;
      @(posedge clk) disable iff (!rst_n) unlink_load[b] |-> !time_before(
          cursor_q[unlink_cls] + WheelW'(SlotW'(unlink_slot - cursor_slot[unlink_cls])),
          cursor_next[unlink_cls]
      ) && shadow_occ[unlink_cls][unlink_slot];
    endproperty
    assert property (unlink_ahead_p)
    else $error("rcc_wheel_l0: bank %0d removal from a slot that expires", b);

    property write_counted_p;
      @(posedge clk) disable iff (!rst_n) !event_unpaired[b];
    endproperty
    assert property (write_counted_p)
    else $error("rcc_wheel_l0: bank %0d slot write without its access", b);
  end

  // A near flow's place write finds its port idle and the place store open
  for (genvar b = 0; b < L0Banks; b++) begin : g_near_place_checks
    property near_port_idle_p;
      @(posedge clk) disable iff (!rst_n)
        near_port_q[b] |-> !w_valid[b] && !empty_valid_q[b][ReadDelay-1];
    endproperty
    assert property (near_port_idle_p)
    else $error("rcc_wheel_l0: near place write met a slot write on port %0d", b);
  end

  property near_take_place_p;
    @(posedge clk) disable iff (!rst_n) near_valid_i |-> near_place_ok_o;
  endproperty
  assert property (near_take_place_p)
  else $error("rcc_wheel_l0: near flow taken without a place port");

  property append_ports_p;
    @(posedge clk) disable iff (!rst_n) $countones(
        w_valid
    ) <= RmwPerCycle;
  endproperty
  assert property (append_ports_p)
  else $error("rcc_wheel_l0: more link appends than ports in one cycle");
`endif

endmodule
