// Ready lists of the transmit pacer: striped segment queues, pops and the link store.
module rcc_ready_list
  import rcc_pkg::*;
#(
    parameter rcc_cfg_t Cfg = RccCfgFull,
    parameter int unsigned FlowW = $clog2(Cfg.num_flows),
    parameter int unsigned StripeW = $clog2(Cfg.ready_stripes),
    parameter int unsigned SegCountW = 3,
    parameter int unsigned LinkBankW = 3
) (
    input logic clk,
    input logic rst_n,

    // Expired lists from the wheel, one per class and cycle
    input  logic [Cfg.num_classes-1:0]                                       splice_valid_i,
    input  logic [Cfg.num_classes-1:0]                                       splice_merge_i,
    input  logic [Cfg.num_classes-1:0][          StripeW-1:0]                splice_stripe_i,
    input  logic [Cfg.num_classes-1:0][            FlowW-1:0]                splice_head_i,
    input  logic [Cfg.num_classes-1:0][            FlowW-1:0]                splice_tail_i,
    output logic [Cfg.num_classes-1:0][Cfg.ready_stripes-1:0][SegCountW-1:0] stripe_free_o,

    // One-flow lists from the near store, each in a stripe of its own
    input logic [Cfg.num_classes-1:0]              near_valid_i,
    input logic [Cfg.num_classes-1:0][StripeW-1:0] near_stripe_i,
    input logic [Cfg.num_classes-1:0][  FlowW-1:0] near_flow_i,

    // Appends from the wheel, never refused
    output logic                      link_hold_o,
    input  logic [1:0]                link_wr_valid_i,
    input  logic [1:0]                link_wr_relink_i,  // joins two listed flows, for the checks
    input  logic [1:0][    FlowW-1:0] link_wr_addr_i,
    input  logic [1:0][    FlowW-1:0] link_wr_data_i,
    input  logic [1:0][LinkBankW-1:0] link_wr_bank_i,    // link bank of the address

    // Link reads of the level-0 unlink engine, in cycles the chase leaves free
    input  logic             probe_valid_i,
    input  logic [FlowW-1:0] probe_flow_i,
    output logic             probe_grant_o,
    output logic [FlowW-1:0] probe_data_o,

    // Pops
    input  logic                     hold_i,
    input  logic [     CtxBanks-1:0] bank_ok_i,
    output logic [NumClassesMax-1:0] cls_ready_o,
    output logic [NumClassesMax-1:0] cls_listed_o,
    input  logic                     pop_valid_i,
    input  logic [       ClassW-1:0] pop_cls_i,
    output logic [        FlowW-1:0] pop_flow_o
);

  // PARAMETERS
  localparam int unsigned NumClasses = Cfg.num_classes;
  localparam int unsigned Stripes = Cfg.ready_stripes;
  localparam int unsigned SegDepth = 4;  // expired lists queued per stripe
  localparam int unsigned SegPtrW = $clog2(SegDepth);
  // Per cycle the link store takes two chase reads, two appends and one join.
  localparam int unsigned LinkBanks = 1 << LinkBankW;
  localparam int unsigned LinkRows = Cfg.num_flows / LinkBanks;
  localparam int unsigned LinkRowW = FlowW - LinkBankW;
  localparam int unsigned WritePorts = 3;  // two appends, then a join
  localparam int unsigned WriteDepth = 8;  // buffered link writes per bank
  localparam int unsigned WritePtrW = $clog2(WriteDepth);
  localparam int unsigned WriteCountW = $clog2(WriteDepth + 1);
  // A bank with buffered writes drains one per cycle and takes no reads.
  // Appends and joins start only while every bank is at most AppendLevel,
  // which leaves room for those already in the wheel's pipelines.
  localparam int unsigned AppendLevel = 1;
  // A RAM request made in a cycle has its data RamLatency cycles later.
  localparam int unsigned ReadDelay = RamLatency;
  // Each stripe follows its front list ahead of the pops and keeps up to
  // KnownDepth flows after the head. A read lane serves the link banks of
  // its own low bank bits, so the lanes never meet on a bank.
  localparam int unsigned KnownDepth = 4;
  localparam int unsigned KnownCountW = $clog2(KnownDepth + 1);
  localparam int unsigned ReadLanes = 2;
  localparam int unsigned LaneW = $clog2(ReadLanes);
  localparam int unsigned Users = NumClasses * Stripes;  // class, then stripe
  localparam int unsigned UserW = $clog2(Users);

  if ((Users != (1 << UserW)) || (ReadLanes != (1 << LaneW)) || (ReadLanes > LinkBanks))
  begin : g_lane_check
    $error("rcc_ready_list: classes, stripes and read lanes must be powers of two");
  end

  // Link bank of a flow: XOR fold of its ID in LinkBankW-bit pieces, so the
  // row is the flow without its low bits.
  function automatic logic [LinkBankW-1:0] link_bank(logic [FlowW-1:0] flow);
    logic [LinkBankW-1:0] fold;
    fold = '0;
    for (int i = 0; i < FlowW; i += LinkBankW) fold = fold ^ LinkBankW'(flow >> i);
    return fold;
  endfunction

  function automatic logic [CtxBankW-1:0] ctx_bank(logic [FlowW-1:0] flow);
    return bank_of(FlowIdW'(flow));
  endfunction

  // STRIPES
  logic [NumClasses-1:0][Stripes-1:0][SegDepth-1:0][FlowW-1:0] seg_head_q;
  logic [NumClasses-1:0][Stripes-1:0][SegDepth-1:0][FlowW-1:0] seg_tail_q;
  // Banks of each head, kept beside it so that readiness needs no fold
  logic [NumClasses-1:0][Stripes-1:0][SegDepth-1:0][CtxBankW-1:0] seg_ctx_bank_q;
  logic [NumClasses-1:0][Stripes-1:0][SegDepth-1:0][LinkBankW-1:0] seg_link_bank_q;
  logic [NumClasses-1:0][Stripes-1:0][SegPtrW-1:0] seg_front_q;
  // One-hot copy of the front, which selects the heads on the pop path
  logic [NumClasses-1:0][Stripes-1:0][SegDepth-1:0] seg_front_hot_q;
  logic [NumClasses-1:0][Stripes-1:0][SegCountW-1:0] seg_count_q;
  // Tail of the last list of each stripe, with its link bank, for a join
  logic [NumClasses-1:0][Stripes-1:0][FlowW-1:0] back_tail_q;
  logic [NumClasses-1:0][Stripes-1:0][LinkBankW-1:0] back_bank_q;
  logic [NumClasses-1:0][StripeW-1:0] rotate_q;

  // Flows known after the head of the front list, oldest first
  logic [NumClasses-1:0][Stripes-1:0][KnownDepth-1:0][FlowW-1:0] known_flow_q;
  logic [NumClasses-1:0][Stripes-1:0][KnownDepth-1:0][CtxBankW-1:0] known_ctx_bank_q;
  logic [NumClasses-1:0][Stripes-1:0][KnownDepth-1:0][LinkBankW-1:0] known_link_bank_q;
  logic [NumClasses-1:0][Stripes-1:0][KnownCountW-1:0] known_count_q;
  logic [NumClasses-1:0][Stripes-1:0] chase_busy_q;  // a link read in flight
  // Last known flow of the front list, whose link the chase reads next
  logic [NumClasses-1:0][Stripes-1:0][FlowW-1:0] last_flow_q;
  logic [NumClasses-1:0][Stripes-1:0][LinkBankW-1:0] last_link_bank_q;
  logic [NumClasses-1:0][Stripes-1:0] last_at_tail_q;  // nothing left to read
  logic [NumClasses-1:0][Stripes-1:0] head_wait_q;  // the head is that read

  // Chase read pipelines, one per lane, tagged with the stripe
  logic [ReadLanes-1:0][ReadDelay-1:0] read_valid_q;
  logic [ReadLanes-1:0][ReadDelay-1:0][ClassW-1:0] read_cls_q;
  logic [ReadLanes-1:0][ReadDelay-1:0][StripeW-1:0] read_stripe_q;
  logic [ReadLanes-1:0][ReadDelay-1:0][LinkBankW-1:0] read_bank_q;
  logic [ReadLanes-1:0][Users-1:0] lane_after_q;  // users after the last grant

  // Link write buffers
  logic [LinkBanks-1:0][WriteDepth-1:0][FlowW-1:0] wbuf_addr_q;
  logic [LinkBanks-1:0][WriteDepth-1:0][FlowW-1:0] wbuf_data_q;
  logic [LinkBanks-1:0][WritePtrW-1:0] wbuf_front_q;
  logic [LinkBanks-1:0][WriteCountW-1:0] wbuf_count_q;
  logic [LinkBanks-1:0][WritePtrW-1:0] wbuf_back_q;  // first free entry
  logic [LinkBanks-1:0] read_ok_q;  // no buffered write

  // LINK RAMS
  logic [LinkBanks-1:0] link_req;
  logic [LinkBanks-1:0] link_we;
  logic [LinkBanks-1:0][LinkRowW-1:0] link_addr;
  logic [LinkBanks-1:0][FlowW-1:0] link_wdata;
  logic [LinkBanks-1:0][FlowW-1:0] link_rdata;

  for (genvar k = 0; k < LinkBanks; k++) begin : g_link_ram
    rcc_ram_sp #(
        .Depth(LinkRows),
        .Width(FlowW)
    ) u_link_ram (
        .clk    (clk),
        .req_i  (link_req[k]),
        .we_i   (link_we[k]),
        .addr_i (link_addr[k]),
        .wdata_i(link_wdata[k]),
        .rdata_o(link_rdata[k])
    );
  end

  // HEADS AND READINESS
  // A stripe can pop its head when the head ends its list, when the next
  // flow is known, or when the read of the next flow is in flight, so no
  // link read sits between readiness and the pop.
  logic [ReadLanes-1:0][FlowW-1:0] link_data;
  logic [NumClasses-1:0][Stripes-1:0][FlowW-1:0] head_now;
  logic [NumClasses-1:0][Stripes-1:0][FlowW-1:0] tail_now;
  logic [NumClasses-1:0][Stripes-1:0][CtxBankW-1:0] head_ctx_bank;
  logic [NumClasses-1:0][Stripes-1:0][LinkBankW-1:0] head_link_bank;
  logic [NumClasses-1:0][Stripes-1:0] arriving;
  logic [NumClasses-1:0][Stripes-1:0][FlowW-1:0] arriving_data;
  logic [NumClasses-1:0][Stripes-1:0] last_in_segment;
  logic [NumClasses-1:0][Stripes-1:0] next_ready;
  logic [NumClasses-1:0][Stripes-1:0] poppable;  // all but the bank and the hold
  logic [NumClasses-1:0][Stripes-1:0] chosen;  // one-hot
  logic [NumClasses-1:0][Stripes-1:0] pop_take;  // a pop takes a known flow as head
  logic [NumClasses-1:0][Stripes-1:0] pop_wait;  // a pop waits for the link in flight

  // A chase reads a link only once it is in the RAM: the link of a flow
  // that is not the tail of its list was written before the flow was known
  // as such, and a bank with buffered writes takes no reads.
  always_comb begin
    for (int l = 0; l < ReadLanes; l++) link_data[l] = link_rdata[read_bank_q[l][ReadDelay-1]];
  end

  always_comb begin
    cls_listed_o = '0;
    for (int c = 0; c < NumClasses; c++) begin
      for (int s = 0; s < Stripes; s++) begin
        arriving[c][s] = 1'b0;
        arriving_data[c][s] = link_data[0];
        for (int l = 0; l < ReadLanes; l++) begin
          if (read_valid_q[l][ReadDelay-1] && (read_cls_q[l][ReadDelay-1] == ClassW'(c))
              && (read_stripe_q[l][ReadDelay-1] == StripeW'(s))) begin
            arriving[c][s] = 1'b1;
            arriving_data[c][s] = link_data[l];
          end
        end
        head_now[c][s] = '0;
        head_ctx_bank[c][s] = '0;
        for (int j = 0; j < SegDepth; j++) begin
          head_now[c][s] = head_now[c][s] | (seg_front_hot_q[c][s][j] ? seg_head_q[c][s][j] : '0);
          head_ctx_bank[c][s] = head_ctx_bank[c][s]
              | (seg_front_hot_q[c][s][j] ? seg_ctx_bank_q[c][s][j] : '0);
        end
        tail_now[c][s] = seg_tail_q[c][s][seg_front_q[c][s]];
        head_link_bank[c][s] = seg_link_bank_q[c][s][seg_front_q[c][s]];
        // With no flow known after it, the head is the last known flow.
        last_in_segment[c][s] = (known_count_q[c][s] == '0) && last_at_tail_q[c][s];
        next_ready[c][s] = last_in_segment[c][s] || (known_count_q[c][s] != '0)
            || chase_busy_q[c][s];
        poppable[c][s] = (seg_count_q[c][s] != '0) && !head_wait_q[c][s] && next_ready[c][s];
        pop_take[c][s] = (known_count_q[c][s] != '0);
        pop_wait[c][s] = (known_count_q[c][s] == '0) && !last_at_tail_q[c][s];
      end
      for (int s = 0; s < Stripes; s++) begin
        if (seg_count_q[c][s] != '0) cls_listed_o[c] = 1'b1;
      end
    end
  end

  // POP CHOICE
  // The bank test is the late input, so the rest is formed from registers
  // first: a one-hot mask of each head's context bank, clear unless the head
  // can pop, and the heads of each class in the rotating order. The hold and
  // the class are applied after the bank test.
  // The pop takes the heads in the rotating order and the stripe updates
  // take them by stripe, each from its own bank test, so that no rotation
  // follows bank_ok_i on either path.
  logic [NumClasses-1:0][Stripes-1:0][CtxBanks-1:0] stripe_mask;
  logic [NumClasses-1:0][Stripes-1:0] stripe_ready;
  logic [NumClasses-1:0][Stripes-1:0][CtxBanks-1:0] order_mask;  // by place in the rotation
  logic [NumClasses-1:0][Stripes-1:0][FlowW-1:0] order_flow;
  logic [NumClasses-1:0][Stripes-1:0] order_ready;
  logic [NumClasses-1:0][Stripes-1:0] order_first;  // one-hot
  logic [NumClasses-1:0] pop_class;  // one-hot, clear in a hold

  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      for (int s = 0; s < Stripes; s++) begin
        stripe_mask[c][s] = '0;
        stripe_mask[c][s][head_ctx_bank[c][s]] = poppable[c][s];
      end
      for (int k = 0; k < Stripes; k++) begin
        logic [StripeW-1:0] s;
        s = StripeW'(rotate_q[c] + StripeW'(k));
        order_mask[c][k] = stripe_mask[c][s];
        order_flow[c][k] = head_now[c][s];
      end
    end
  end

  always_comb begin
    cls_ready_o = '0;
    pop_flow_o  = '0;
    for (int c = 0; c < NumClasses; c++) begin
      pop_class[c] = (pop_cls_i == ClassW'(c)) && !hold_i;
      for (int k = 0; k < Stripes; k++) begin
        order_ready[c][k] = ((order_mask[c][k] & bank_ok_i) != '0);
      end
      for (int k = 0; k < Stripes; k++) begin
        order_first[c][k] = order_ready[c][k];
        for (int j = 0; j < k; j++) begin
          if (order_ready[c][j]) order_first[c][k] = 1'b0;
        end
        pop_flow_o = pop_flow_o | ((pop_class[c] && order_first[c][k]) ? order_flow[c][k] : '0);
      end
      cls_ready_o[c] = !hold_i && (order_ready[c] != '0);

      for (int s = 0; s < Stripes; s++) begin
        stripe_ready[c][s] = ((stripe_mask[c][s] & bank_ok_i) != '0);
      end
      for (int s = 0; s < Stripes; s++) begin
        logic [Stripes-1:0] ahead;
        for (int t = 0; t < Stripes; t++) begin
          ahead[t] = (StripeW'(t - rotate_q[c]) < StripeW'(s - rotate_q[c]));
        end
        chosen[c][s] = !hold_i && stripe_ready[c][s] && ((stripe_ready[c] & ahead) == '0);
      end
    end
  end

  // POP
  logic [StripeW-1:0] pop_stripe;

  always_comb begin
    pop_stripe = '0;
    for (int s = 0; s < Stripes; s++) begin
      if (chosen[pop_cls_i][s]) pop_stripe = StripeW'(s);
    end
  end

  // LINK WRITES
  logic [WritePorts-1:0] write_valid;
  logic [WritePorts-1:0][FlowW-1:0] write_addr;
  logic [WritePorts-1:0][FlowW-1:0] write_data;
  logic [WritePorts-1:0][LinkBankW-1:0] write_bank;
  logic [LinkBanks-1:0] drain;

  // A list for a full stripe is joined onto the stripe's last list: the
  // link of that list's tail points at the new head. The last list is never
  // the front one while the stripe holds two or more, so no chase reads it.
  logic [NumClasses-1:0] join_list;
  logic [NumClasses-1:0][SegPtrW-1:0] join_back;
  // The tail and its bank come from registers kept for the last list, to
  // keep the list index and the bank fold off the write buffer's enables.
  logic [FlowW-1:0] join_addr;
  logic [FlowW-1:0] join_data;
  logic [LinkBankW-1:0] join_bank;

  always_comb begin
    join_addr = '0;
    join_data = '0;
    join_bank = '0;
    for (int c = 0; c < NumClasses; c++) begin
      join_back[c] = SegPtrW'(seg_front_q[c][splice_stripe_i[c]]
                              + SegPtrW'(seg_count_q[c][splice_stripe_i[c]] - 1'b1));
      join_list[c] = splice_valid_i[c] && splice_merge_i[c]
          && (seg_count_q[c][splice_stripe_i[c]] >= SegCountW'(2));
      if (join_list[c]) begin
        join_addr = back_tail_q[c][splice_stripe_i[c]];
        join_bank = back_bank_q[c][splice_stripe_i[c]];
        join_data = splice_head_i[c];
      end
    end
  end

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      write_valid[p] = link_wr_valid_i[p];
      write_addr[p]  = link_wr_addr_i[p];
      write_data[p]  = link_wr_data_i[p];
    end
    write_valid[2] = (join_list != '0);
    write_addr[2]  = join_addr;
    write_data[2]  = join_data;
    for (int p = 0; p < 2; p++) write_bank[p] = link_wr_bank_i[p];
    write_bank[2] = join_bank;
    link_hold_o   = 1'b0;
    for (int k = 0; k < LinkBanks; k++) begin
      if (wbuf_count_q[k] > WriteCountW'(AppendLevel)) link_hold_o = 1'b1;
    end
  end

  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      for (int s = 0; s < Stripes; s++) begin
        stripe_free_o[c][s] = SegCountW'(SegDepth) - seg_count_q[c][s];
      end
    end
  end

  // CHASE READS
  // A stripe asks to read the link of its last known flow while that flow
  // is not the tail of the front list and a known place is free. Each lane
  // grants one stripe per cycle in rotation.
  logic [NumClasses-1:0][Stripes-1:0] chase_want;
  logic [ReadLanes-1:0] lane_valid;
  logic [ReadLanes-1:0][UserW-1:0] lane_user;
  logic [ReadLanes-1:0][Users-1:0] lane_grant;
  logic [ReadLanes-1:0][ClassW-1:0] lane_cls;
  logic [ReadLanes-1:0][StripeW-1:0] lane_stripe;
  logic [ReadLanes-1:0][FlowW-1:0] lane_flow;
  logic [ReadLanes-1:0][LinkBankW-1:0] lane_bank;

  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      for (int s = 0; s < Stripes; s++) begin
        chase_want[c][s] = (seg_count_q[c][s] != '0) && !chase_busy_q[c][s]
            && (known_count_q[c][s] != KnownCountW'(KnownDepth)) && !last_at_tail_q[c][s]
            && read_ok_q[last_link_bank_q[c][s]];
      end
    end
  end

  // The grant is one-hot, first from the users after the last grant and
  // else from the lowest, so no index sits between the wants and the RAM.
  for (genvar l = 0; l < ReadLanes; l++) begin : g_lane
    logic [Users-1:0] wants;
    logic [Users-1:0] after;
    logic [Users-1:0] grant;

    always_comb begin
      for (int u = 0; u < Users; u++) begin
        wants[u] = chase_want[u/Stripes][u%Stripes]
            && (32'(last_link_bank_q[u/Stripes][u%Stripes] & LinkBankW'(ReadLanes - 1)) == l);
      end
      after = wants & lane_after_q[l];
      grant = (after != '0) ? (after & (~after + 1'b1)) : (wants & (~wants + 1'b1));

      lane_flow[l] = '0;
      lane_bank[l] = '0;
      lane_user[l] = '0;
      for (int u = 0; u < Users; u++) begin
        lane_flow[l] = lane_flow[l] | (grant[u] ? last_flow_q[u/Stripes][u%Stripes] : '0);
        lane_bank[l] = lane_bank[l] | (grant[u] ? last_link_bank_q[u/Stripes][u%Stripes] : '0);
        lane_user[l] = lane_user[l] | (grant[u] ? UserW'(u) : '0);
      end
    end

    assign lane_valid[l] = (wants != '0);
    assign lane_grant[l] = grant;
    assign lane_cls[l] = ClassW'(lane_user[l] >> StripeW);
    assign lane_stripe[l] = StripeW'(lane_user[l]);
  end

  // Buffered writes drain, and the chase reads take the other banks. A
  // probe takes a bank that neither uses, and finds in the RAM every link
  // written before it.
  logic [LinkBankW-1:0] probe_bank;
  logic [LinkBanks-1:0] lane_reading;
  logic [ReadDelay-1:0][LinkBankW-1:0] probe_bank_q;

  assign probe_bank = link_bank(probe_flow_i);

  always_comb begin
    for (int k = 0; k < LinkBanks; k++) begin
      lane_reading[k] = 1'b0;
      for (int l = 0; l < ReadLanes; l++) begin
        if (lane_valid[l] && (lane_bank[l] == LinkBankW'(k))) lane_reading[k] = 1'b1;
      end
    end
    probe_grant_o = probe_valid_i && read_ok_q[probe_bank] && !lane_reading[probe_bank];
  end

  always_ff @(posedge clk) begin
    probe_bank_q[0] <= probe_bank;
    for (int j = 1; j < ReadDelay; j++) probe_bank_q[j] <= probe_bank_q[j-1];
  end

  assign probe_data_o = link_rdata[probe_bank_q[ReadDelay-1]];

  always_comb begin
    for (int k = 0; k < LinkBanks; k++) begin
      logic reading;
      logic [LinkRowW-1:0] read_row;
      reading  = 1'b0;
      read_row = '0;
      for (int l = 0; l < ReadLanes; l++) begin
        if (lane_valid[l] && (lane_bank[l] == LinkBankW'(k))) begin
          reading  = 1'b1;
          read_row = lane_flow[l][FlowW-1:LinkBankW];
        end
      end
      if (probe_grant_o && (probe_bank == LinkBankW'(k))) begin
        reading  = 1'b1;
        read_row = probe_flow_i[FlowW-1:LinkBankW];
      end
      drain[k] = (wbuf_count_q[k] != '0);
      link_req[k] = drain[k] || reading;
      link_we[k] = drain[k];
      link_addr[k] = drain[k] ? wbuf_addr_q[k][wbuf_front_q[k]][FlowW-1:LinkBankW] : read_row;
      link_wdata[k] = wbuf_data_q[k][wbuf_front_q[k]];
    end
  end

  // STATE UPDATES
  // Writes of one cycle to one bank enter in port order.
  logic [NumClasses-1:0][Stripes-1:0] stripe_popped;
  logic [NumClasses-1:0][Stripes-1:0] seg_popped;
  logic [NumClasses-1:0][Stripes-1:0] seg_pushed;
  logic [NumClasses-1:0][Stripes-1:0] chase_start;
  logic [LinkBanks-1:0][WriteCountW-1:0] wbuf_added;
  logic [LinkBanks-1:0][WriteCountW-1:0] wbuf_kept;  // count after this cycle's drain
  logic [LinkBanks-1:0][WriteCountW-1:0] wbuf_count_next;
  logic [LinkBanks-1:0] wbuf_empty_next;
  logic [LinkBanks-1:0][WriteDepth-1:0] back_entry;  // one-hot first free entry
  logic [WritePorts-1:0][LinkBanks-1:0] write_hit;
  logic [WritePorts-1:0][LinkBanks-1:0][WriteDepth-1:0] write_entry;  // one-hot

  always_comb begin
    chase_start = '0;
    for (int l = 0; l < ReadLanes; l++) begin
      if (lane_valid[l]) chase_start[lane_cls[l]][lane_stripe[l]] = 1'b1;
    end
    for (int c = 0; c < NumClasses; c++) begin
      for (int s = 0; s < Stripes; s++) begin
        stripe_popped[c][s] = pop_valid_i && (pop_cls_i == ClassW'(c)) && chosen[c][s];
        seg_popped[c][s] = stripe_popped[c][s] && last_in_segment[c][s];
        seg_pushed[c][s] = (splice_valid_i[c] && !join_list[c]
            && (splice_stripe_i[c] == StripeW'(s)))
            || (near_valid_i[c] && (near_stripe_i[c] == StripeW'(s)));
      end
    end

    // The entries are decoded from the free pointer alone and rotated by the
    // writes of earlier ports, so the bank fold only enables them.
    for (int k = 0; k < LinkBanks; k++) begin
      back_entry[k] = '0;
      back_entry[k][wbuf_back_q[k]] = 1'b1;
      wbuf_added[k] = '0;
      for (int p = 0; p < WritePorts; p++) begin
        write_hit[p][k]   = write_valid[p] && (write_bank[p] == LinkBankW'(k));
        write_entry[p][k] = '0;
        for (int n = 0; n <= p; n++) begin
          if (wbuf_added[k] == WriteCountW'(n)) begin
            for (int e = 0; e < WriteDepth; e++) begin
              write_entry[p][k][e] = write_hit[p][k] && back_entry[k][(e+WriteDepth-n)%WriteDepth];
            end
          end
        end
        wbuf_added[k] = wbuf_added[k] + WriteCountW'(write_hit[p][k]);
      end
    end

    // The next count is picked by the writes from sums formed on registers,
    // because the link writes of level 0 come late in the cycle.
    for (int k = 0; k < LinkBanks; k++) begin
      wbuf_kept[k] = wbuf_count_q[k] - WriteCountW'(drain[k]);
      wbuf_count_next[k] = wbuf_kept[k];
      wbuf_empty_next[k] = (wbuf_kept[k] == '0);
      for (int n = 1; n <= WritePorts; n++) begin
        if (wbuf_added[k] == WriteCountW'(n)) begin
          wbuf_count_next[k] = wbuf_kept[k] + WriteCountW'(n);
          wbuf_empty_next[k] = ((wbuf_kept[k] + WriteCountW'(n)) == '0);
        end
      end
    end
  end

  // SEQUENTIAL STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_front_q <= '0;
      for (int c = 0; c < NumClasses; c++) begin
        for (int s = 0; s < Stripes; s++) seg_front_hot_q[c][s] <= SegDepth'(1);
      end
      seg_count_q <= '0;
      rotate_q <= '0;
      known_count_q <= '0;
      chase_busy_q <= '0;
      head_wait_q <= '0;
      read_valid_q <= '0;
      lane_after_q <= '0;
      wbuf_front_q <= '0;
      wbuf_count_q <= '0;
      wbuf_back_q <= '0;
      read_ok_q <= '1;
    end else begin
      for (int c = 0; c < NumClasses; c++) begin
        for (int s = 0; s < Stripes; s++) begin
          if (seg_popped[c][s]) begin
            seg_front_q[c][s] <= seg_front_q[c][s] + 1'b1;
            seg_front_hot_q[c][s] <= {
              seg_front_hot_q[c][s][SegDepth-2:0], seg_front_hot_q[c][s][SegDepth-1]
            };
          end
          seg_count_q[c][s] <= seg_count_q[c][s] + SegCountW'(seg_pushed[c][s])
              - SegCountW'(seg_popped[c][s]);

          // A pop takes the oldest known flow as its head, and an arriving
          // link joins the known flows behind the rest, or is the head.
          if (stripe_popped[c][s] && pop_wait[c][s]) begin
            head_wait_q[c][s] <= !arriving[c][s];
          end else if (arriving[c][s]) begin
            head_wait_q[c][s] <= 1'b0;
          end
          known_count_q[c][s] <= known_count_q[c][s]
              + KnownCountW'(arriving[c][s] && !head_wait_q[c][s]
                             && !(stripe_popped[c][s] && pop_wait[c][s]))
              - KnownCountW'(stripe_popped[c][s] && pop_take[c][s]);
          if (chase_start[c][s]) begin
            chase_busy_q[c][s] <= 1'b1;
          end else if (arriving[c][s]) begin
            chase_busy_q[c][s] <= 1'b0;
          end
        end
      end
      if (pop_valid_i) rotate_q[pop_cls_i] <= pop_stripe + 1'b1;

      for (int l = 0; l < ReadLanes; l++) begin
        read_valid_q[l][0] <= lane_valid[l];
        for (int j = 1; j < ReadDelay; j++) read_valid_q[l][j] <= read_valid_q[l][j-1];
        if (lane_valid[l]) begin
          lane_after_q[l] <= ~(lane_grant[l] | (lane_grant[l] - 1'b1));
        end
      end

      for (int k = 0; k < LinkBanks; k++) begin
        if (drain[k]) wbuf_front_q[k] <= wbuf_front_q[k] + 1'b1;
        wbuf_back_q[k] <= wbuf_back_q[k] + WritePtrW'(wbuf_added[k]);
        wbuf_count_q[k] <= wbuf_count_next[k];
        read_ok_q[k] <= wbuf_empty_next[k];
      end
    end
  end

  // WRITES OF EACH STRIPE
  // Each write is formed from registers once for a pop of the stripe and
  // once without, and the pop picks between them last, because it arrives
  // from the arbiter late in the cycle.
  typedef struct packed {
    logic [FlowW-1:0] flow;
    logic [CtxBankW-1:0] ctx_bank;
    logic [LinkBankW-1:0] link_bank;
  } known_t;

  logic [NumClasses-1:0][Stripes-1:0] head_write_pop;
  logic [NumClasses-1:0][Stripes-1:0] head_write_stay;
  known_t [NumClasses-1:0][Stripes-1:0] head_new_pop;
  known_t [NumClasses-1:0][Stripes-1:0] arrived;
  logic [NumClasses-1:0][Stripes-1:0] last_write_pop;
  logic [NumClasses-1:0][Stripes-1:0] last_write_stay;
  known_t [NumClasses-1:0][Stripes-1:0] last_new_pop;
  known_t [NumClasses-1:0][Stripes-1:0] last_new_stay;
  logic [NumClasses-1:0][Stripes-1:0] last_tail_pop;
  logic [NumClasses-1:0][Stripes-1:0] last_tail_stay;
  logic [NumClasses-1:0][Stripes-1:0][KnownDepth-1:0] known_write_pop;
  logic [NumClasses-1:0][Stripes-1:0][KnownDepth-1:0] known_write_stay;
  known_t [NumClasses-1:0][Stripes-1:0][KnownDepth-1:0] known_new_pop;

  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      for (int s = 0; s < Stripes; s++) begin
        logic [SegPtrW-1:0] next_front;
        logic arrive_known;
        logic near_here;
        logic spliced_single;  // the pushed list holds one flow
        known_t spliced;
        known_t next_head;
        next_front = seg_front_q[c][s] + 1'b1;
        arrive_known = arriving[c][s] && !head_wait_q[c][s];
        arrived[c][s].flow = arriving_data[c][s];
        arrived[c][s].ctx_bank = ctx_bank(arriving_data[c][s]);
        arrived[c][s].link_bank = link_bank(arriving_data[c][s]);
        near_here = near_valid_i[c] && (near_stripe_i[c] == StripeW'(s));
        spliced.flow = near_here ? near_flow_i[c] : splice_head_i[c];
        spliced.ctx_bank = near_here ? ctx_bank(near_flow_i[c]) : ctx_bank(splice_head_i[c]);
        spliced.link_bank = near_here ? link_bank(near_flow_i[c]) : link_bank(splice_head_i[c]);
        spliced_single = near_here || (splice_head_i[c] == splice_tail_i[c]);
        next_head.flow = seg_head_q[c][s][next_front];
        next_head.ctx_bank = seg_ctx_bank_q[c][s][next_front];
        next_head.link_bank = seg_link_bank_q[c][s][next_front];

        // Head of the front list
        head_write_stay[c][s] = head_wait_q[c][s] && arriving[c][s];
        head_write_pop[c][s] = (pop_wait[c][s] && arriving[c][s]) || head_write_stay[c][s]
            || pop_take[c][s];
        head_new_pop[c][s] = arrived[c][s];
        if (!((pop_wait[c][s] && arriving[c][s]) || head_write_stay[c][s])) begin
          head_new_pop[c][s].flow = known_flow_q[c][s][0];
          head_new_pop[c][s].ctx_bank = known_ctx_bank_q[c][s][0];
          head_new_pop[c][s].link_bank = known_link_bank_q[c][s][0];
        end

        // Last known flow. The tail of the front list changes only with the
        // front itself, and a list joined in that cycle lands on the new front.
        // The pop here is one that ends the front list.
        last_write_stay[c][s] = arriving[c][s] || (seg_count_q[c][s] == '0);
        last_new_stay[c][s] = arriving[c][s] ? arrived[c][s] : spliced;
        last_tail_stay[c][s] = arriving[c][s] ? (arriving_data[c][s] == tail_now[c][s])
            : spliced_single;
        last_write_pop[c][s] = 1'b1;
        if (arriving[c][s]) begin
          last_new_pop[c][s]  = arrived[c][s];
          last_tail_pop[c][s] = (arriving_data[c][s] == tail_now[c][s]);
        end else if (seg_count_q[c][s] == SegCountW'(1)) begin
          last_new_pop[c][s]  = spliced;
          last_tail_pop[c][s] = spliced_single;
        end else begin
          last_new_pop[c][s] = next_head;
          if (join_list[c] && (splice_stripe_i[c] == StripeW'(s))
              && (join_back[c] == next_front)) begin
            last_tail_pop[c][s] = (next_head.flow == splice_tail_i[c]);
          end else begin
            last_tail_pop[c][s] = (next_head.flow == seg_tail_q[c][s][next_front]);
          end
        end

        // Known flows behind it. A pop that takes a known flow moves the rest
        // up, and an arriving link joins behind them.
        for (int j = 0; j < KnownDepth; j++) begin
          known_write_stay[c][s][j] = arrive_known && (known_count_q[c][s] == KnownCountW'(j));
          known_new_pop[c][s][j] = arrived[c][s];
          if (pop_take[c][s]) begin
            known_write_pop[c][s][j] = (j + 1 < KnownDepth)
                || (arrive_known && (known_count_q[c][s] == KnownCountW'(j + 1)));
            if (!(arrive_known && (known_count_q[c][s] == KnownCountW'(j + 1)))
                && (j + 1 < KnownDepth)) begin
              known_new_pop[c][s][j].flow = known_flow_q[c][s][(j+1)%KnownDepth];
              known_new_pop[c][s][j].ctx_bank = known_ctx_bank_q[c][s][(j+1)%KnownDepth];
              known_new_pop[c][s][j].link_bank = known_link_bank_q[c][s][(j+1)%KnownDepth];
            end
          end else begin
            known_write_pop[c][s][j] = known_write_stay[c][s][j] && !pop_wait[c][s];
          end
        end
      end
    end
  end

  // A push lands behind the front list and never on the head that a pop
  // rewrites, so the pop's writes come last and take the late select.
  // Each stripe forms its own free place from registers, and the stripe
  // of a push only enables it, because the stripe comes late from the wheel.
  always_ff @(posedge clk) begin
    for (int c = 0; c < NumClasses; c++) begin
      for (int s = 0; s < Stripes; s++) begin
        logic [SegPtrW-1:0] back;  // first free place
        logic splice_here;
        logic join_here;
        logic near_here;
        back = SegPtrW'(seg_front_q[c][s] + seg_count_q[c][s][SegPtrW-1:0]);
        splice_here = splice_valid_i[c] && (splice_stripe_i[c] == StripeW'(s));
        join_here = splice_here && splice_merge_i[c] && (seg_count_q[c][s] >= SegCountW'(2));
        near_here = near_valid_i[c] && (near_stripe_i[c] == StripeW'(s));
        if (splice_here) begin
          back_tail_q[c][s] <= splice_tail_i[c];
          back_bank_q[c][s] <= link_bank(splice_tail_i[c]);
        end
        if (join_here) begin
          seg_tail_q[c][s][SegPtrW'(back-1'b1)] <= splice_tail_i[c];
        end else if (splice_here) begin
          seg_head_q[c][s][back] <= splice_head_i[c];
          seg_ctx_bank_q[c][s][back] <= ctx_bank(splice_head_i[c]);
          seg_link_bank_q[c][s][back] <= link_bank(splice_head_i[c]);
          seg_tail_q[c][s][back] <= splice_tail_i[c];
        end
        if (near_here) begin
          back_tail_q[c][s] <= near_flow_i[c];
          back_bank_q[c][s] <= link_bank(near_flow_i[c]);
          seg_head_q[c][s][back] <= near_flow_i[c];
          seg_ctx_bank_q[c][s][back] <= ctx_bank(near_flow_i[c]);
          seg_link_bank_q[c][s][back] <= link_bank(near_flow_i[c]);
          seg_tail_q[c][s][back] <= near_flow_i[c];
        end
      end
    end

    for (int c = 0; c < NumClasses; c++) begin
      for (int s = 0; s < Stripes; s++) begin
        logic [SegPtrW-1:0] front;
        logic popped;
        logic ended;
        front  = seg_front_q[c][s];
        popped = stripe_popped[c][s];
        ended  = seg_popped[c][s];

        if (popped ? head_write_pop[c][s] : head_write_stay[c][s]) begin
          seg_head_q[c][s][front] <= popped ? head_new_pop[c][s].flow : arriving_data[c][s];
          seg_ctx_bank_q[c][s][front] <= popped ? head_new_pop[c][s].ctx_bank
              : arrived[c][s].ctx_bank;
          seg_link_bank_q[c][s][front] <= popped ? head_new_pop[c][s].link_bank
              : arrived[c][s].link_bank;
        end

        if (ended ? last_write_pop[c][s] : last_write_stay[c][s]) begin
          last_flow_q[c][s] <= ended ? last_new_pop[c][s].flow : last_new_stay[c][s].flow;
          last_link_bank_q[c][s] <= ended ? last_new_pop[c][s].link_bank
              : last_new_stay[c][s].link_bank;
          last_at_tail_q[c][s] <= ended ? last_tail_pop[c][s] : last_tail_stay[c][s];
        end

        for (int j = 0; j < KnownDepth; j++) begin
          if (popped ? known_write_pop[c][s][j] : known_write_stay[c][s][j]) begin
            known_flow_q[c][s][j] <= popped ? known_new_pop[c][s][j].flow : arriving_data[c][s];
            known_ctx_bank_q[c][s][j] <= popped ? known_new_pop[c][s][j].ctx_bank
                : arrived[c][s].ctx_bank;
            known_link_bank_q[c][s][j] <= popped ? known_new_pop[c][s][j].link_bank
                : arrived[c][s].link_bank;
          end
        end
      end
    end
    for (int l = 0; l < ReadLanes; l++) begin
      read_cls_q[l][0] <= lane_cls[l];
      read_stripe_q[l][0] <= lane_stripe[l];
      read_bank_q[l][0] <= lane_bank[l];
      for (int j = 1; j < ReadDelay; j++) begin
        read_cls_q[l][j] <= read_cls_q[l][j-1];
        read_stripe_q[l][j] <= read_stripe_q[l][j-1];
        read_bank_q[l][j] <= read_bank_q[l][j-1];
      end
    end

    for (int k = 0; k < LinkBanks; k++) begin
      for (int e = 0; e < WriteDepth; e++) begin
        for (int p = 0; p < WritePorts; p++) begin
          if (write_entry[p][k][e]) begin
            wbuf_addr_q[k][e] <= write_addr[p];
            wbuf_data_q[k][e] <= write_data[p];
          end
        end
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  property one_join_p;
    @(posedge clk) disable iff (!rst_n) $onehot0(
        join_list
    );
  endproperty
  assert property (one_join_p)
  else $error("rcc_ready_list: two lists joined in one cycle");

  for (genvar c = 0; c < Cfg.num_classes; c++) begin : g_front_checks
    for (genvar s = 0; s < Cfg.ready_stripes; s++) begin : g_stripe
      property front_hot_p;
        @(posedge clk) disable iff (!rst_n)
          seg_front_hot_q[c][s] == (SegDepth'(1) << seg_front_q[c][s]);
      endproperty
      assert property (front_hot_p)
      else $error("rcc_ready_list: one-hot front of class %0d stripe %0d off its pointer", c, s);
    end
  end

  // The stored banks are those of the head
  property pop_banks_p;
    @(posedge clk) disable iff (!rst_n) pop_valid_i |-> (head_link_bank[pop_cls_i][pop_stripe] == link_bank(
        pop_flow_o
    )) && (head_ctx_bank[pop_cls_i][pop_stripe] == ctx_bank(
        pop_flow_o
    ));
  endproperty
  assert property (pop_banks_p)
  else $error("rcc_ready_list: stored bank of a head differs from its flow");

  property pop_ready_p;
    @(posedge clk) disable iff (!rst_n) pop_valid_i |-> cls_ready_o[pop_cls_i];
  endproperty
  assert property (pop_ready_p)
  else $error("rcc_ready_list: pop of a class that is not ready");

  property ready_listed_p;
    @(posedge clk) disable iff (!rst_n) (cls_ready_o & ~cls_listed_o) == '0;
  endproperty
  assert property (ready_listed_p)
  else $error("rcc_ready_list: class ready with no flow listed");

  for (genvar c = 0; c < Cfg.num_classes; c++) begin : g_splice_checks
    property splice_room_p;
      @(posedge clk) disable iff (!rst_n)
        (splice_valid_i[c] && !join_list[c])
        |-> (seg_count_q[c][splice_stripe_i[c]] < SegCountW'(SegDepth));
    endproperty
    assert property (splice_room_p)
    else $error("rcc_ready_list: class %0d list spliced into a full stripe", c);

    // A push never lands on the head entry of its stripe while that head
    // may be rewritten
    property push_apart_p;
      @(posedge clk) disable iff (!rst_n)
        (splice_valid_i[c] && !join_list[c])
        |-> (seg_count_q[c][splice_stripe_i[c]] != '0)
            || !head_wait_q[c][splice_stripe_i[c]];
    endproperty
    assert property (push_apart_p)
    else $error("rcc_ready_list: class %0d list pushed onto a head that waits for its link", c);

    // A near list takes a stripe with room that no splice of the cycle takes
    property near_push_p;
      @(posedge clk) disable iff (!rst_n)
        near_valid_i[c]
        |-> (seg_count_q[c][near_stripe_i[c]] < SegCountW'(SegDepth))
            && ((seg_count_q[c][near_stripe_i[c]] != '0) || !head_wait_q[c][near_stripe_i[c]])
            && !(splice_valid_i[c] && (splice_stripe_i[c] == near_stripe_i[c]));
    endproperty
    assert property (near_push_p)
    else $error("rcc_ready_list: class %0d near list pushed where it has no place", c);

    // A join writes the link of the tail of the stripe's last list
    property join_tail_p;
      @(posedge clk) disable iff (!rst_n)
        join_list[c]
        |-> (join_addr == seg_tail_q[c][splice_stripe_i[c]][join_back[c]])
            && (join_bank == link_bank(
          join_addr
      ));
    endproperty
    assert property (join_tail_p)
    else $error("rcc_ready_list: class %0d join written to a link other than its last tail", c);
  end

  for (genvar c = 0; c < Cfg.num_classes; c++) begin : g_chase_checks
    for (genvar s = 0; s < Cfg.ready_stripes; s++) begin : g_stripe
      property arrive_busy_p;
        @(posedge clk) disable iff (!rst_n) arriving[c][s] |-> chase_busy_q[c][s];
      endproperty
      assert property (arrive_busy_p)
      else $error("rcc_ready_list: link arrived for a stripe with no read in flight");

      logic known_ok;
      assign known_ok = (32'(known_count_q[c][s]) <= KnownDepth)
          && (!head_wait_q[c][s] || (chase_busy_q[c][s] && (known_count_q[c][s] == '0)));
      property known_depth_p;
        @(posedge clk) disable iff (!rst_n) known_ok;
      endproperty
      assert property (known_depth_p)
      else $error("rcc_ready_list: known flows of a stripe out of order");

      // The chase follows the last known flow
      logic [FlowW-1:0] last_expected;
      logic last_ok;
      always_comb begin
        last_expected = head_now[c][s];
        for (int j = 0; j < KnownDepth; j++) begin
          if (known_count_q[c][s] == KnownCountW'(j + 1)) last_expected = known_flow_q[c][s][j];
        end
        last_ok = (last_flow_q[c][s] == last_expected) &&
            (last_link_bank_q[c][s] == link_bank(last_expected)) &&
            (last_at_tail_q[c][s] == (last_expected == tail_now[c][s]));
      end
      property last_flow_p;
        @(posedge clk) disable iff (!rst_n)
          (seg_count_q[c][s] != '0) && !head_wait_q[c][s] |-> last_ok;
      endproperty
      assert property (last_flow_p)
      else $error("rcc_ready_list: chase address differs from the last known flow");

      property head_last_p;
        @(posedge clk) disable iff (!rst_n)
          (seg_count_q[c][s] != '0) && !head_wait_q[c][s]
          |-> (last_in_segment[c][s] == (head_now[c][s] == tail_now[c][s]));
      endproperty
      assert property (head_last_p)
      else $error("rcc_ready_list: head taken as the end of its list wrongly");

      // The tail of a list has no link to follow
      property last_clear_p;
        @(posedge clk) disable iff (!rst_n)
          (seg_count_q[c][s] != '0) && last_in_segment[c][s]
          |-> (known_count_q[c][s] == '0) && !chase_busy_q[c][s];
      endproperty
      assert property (last_clear_p)
      else $error("rcc_ready_list: a read or a known flow beyond the tail of a list");
    end
  end

  // No link is written while a chase read of it is under way
  logic [ReadLanes-1:0][ReadDelay-1:0][FlowW-1:0] read_flow_q;
  always_ff @(posedge clk) begin
    for (int l = 0; l < ReadLanes; l++) begin
      read_flow_q[l][0] <= lane_flow[l];
      for (int j = 1; j < ReadDelay; j++) read_flow_q[l][j] <= read_flow_q[l][j-1];
    end
  end

  for (genvar l = 0; l < ReadLanes; l++) begin : g_lane_checks
    for (genvar p = 0; p < WritePorts; p++) begin : g_port
      logic hit;
      always_comb begin
        hit = lane_valid[l] && (write_addr[p] == lane_flow[l]);
        for (int j = 0; j < ReadDelay; j++) begin
          if (read_valid_q[l][j] && (write_addr[p] == read_flow_q[l][j])) hit = 1'b1;
        end
      end
      property read_settled_p;
        @(posedge clk) disable iff (!rst_n) !(write_valid[p] && hit);
      endproperty
      assert property (read_settled_p)
      else $error("rcc_ready_list: link written while a chase read of it is under way");
    end

    property read_after_drain_p;
      @(posedge clk) disable iff (!rst_n) lane_valid[l] |-> (wbuf_count_q[lane_bank[l]] == '0);
    endproperty
    assert property (read_after_drain_p)
    else $error("rcc_ready_list: link read from a bank with buffered writes");
  end

  // The wheel folds the bank of each append from the slot RAM's sources
  for (genvar p = 0; p < 2; p++) begin : g_append_checks
    property append_bank_p;
      @(posedge clk) disable iff (!rst_n) link_wr_valid_i[p] |-> (link_wr_bank_i[p] == link_bank(
          link_wr_addr_i[p]
      ));
    endproperty
    assert property (append_bank_p)
    else $error("rcc_ready_list: append %0d bank off its address", p);
  end

  property lanes_apart_p;
    @(posedge clk) disable iff (!rst_n) (lane_valid == '1) |-> (lane_bank[0] != lane_bank[1]);
  endproperty
  assert property (lanes_apart_p)
  else $error("rcc_ready_list: two link reads in one bank");

  for (genvar k = 0; k < LinkBanks; k++) begin : g_wbuf_checks
    logic [2:0] adding;
    always_comb begin
      adding = '0;
      for (int p = 0; p < WritePorts; p++) begin
        if (write_valid[p] && (write_bank[p] == LinkBankW'(k))) adding = adding + 1'b1;
      end
    end
    property wbuf_back_p;
      @(posedge clk) disable iff (!rst_n)
        wbuf_back_q[k] == WritePtrW'(wbuf_front_q[k] + wbuf_count_q[k][WritePtrW-1:0]);
    endproperty
    assert property (wbuf_back_p)
    else $error("rcc_ready_list: link write buffer %0d back pointer off its count", k);

    property wbuf_room_p;
      @(posedge clk) disable iff (!rst_n)
        (32'(wbuf_count_q[k]) + 32'(adding) - 32'(drain[k])) <= WriteDepth;
    endproperty
    assert property (wbuf_room_p)
    else $error("rcc_ready_list: link write buffer %0d overflow", k);

    property read_ok_p;
      @(posedge clk) disable iff (!rst_n) read_ok_q[k] == (wbuf_count_q[k] == '0);
    endproperty
    assert property (read_ok_p)
    else $error("rcc_ready_list: link write buffer %0d read flag off its count", k);
  end

  // LIST SHADOW
  // Simulation-only copy of every list, kept from the splices and the link
  // writes at the ports, and of the state of each link in the RAM. A flow's
  // link is stale from the cycle it is appended or popped until a write of
  // it reaches the RAM. A removal in level 0 writes a link again, so the
  // writes of a link not yet in the RAM are counted.
  localparam int unsigned Flows = Cfg.num_flows;

  logic [FlowW-1:0] shadow_next[Flows];  // link as last written at a port
  logic link_landed[Flows];
  logic [1:0] link_buffered[Flows];
  logic [NumClasses-1:0][Stripes-1:0][SegDepth-1:0][FlowW-1:0] shadow_first_q;
  logic [NumClasses-1:0][Stripes-1:0][SegDepth-1:0][FlowW-1:0] shadow_last_q;
  logic [NumClasses-1:0][Stripes-1:0][SegPtrW-1:0] shadow_front_q;
  logic [NumClasses-1:0][Stripes-1:0][SegCountW-1:0] shadow_count_q;
  logic [NumClasses-1:0][Stripes-1:0][FlowW-1:0] shadow_head_q;

  // A link write that reaches the RAM, with its flow rebuilt from bank and row
  logic [LinkBanks-1:0] landing;
  logic [LinkBanks-1:0][FlowW-1:0] landing_flow;

  always_comb begin
    for (int k = 0; k < LinkBanks; k++) begin
      logic [FlowW-1:0] upper;
      upper = {link_addr[k], LinkBankW'(0)};
      landing[k] = link_req[k] && link_we[k];
      landing_flow[k] = {link_addr[k], LinkBankW'(k) ^ link_bank(upper)};
    end
  end

  localparam int unsigned LinkEvents = LinkBanks + WritePorts;
  logic [LinkEvents-1:0] link_event_valid;
  logic [LinkEvents-1:0][FlowW-1:0] link_event_flow;
  logic [LinkEvents-1:0][1:0] link_event_count;

  always_comb begin
    for (int k = 0; k < LinkBanks; k++) begin
      link_event_valid[k] = landing[k];
      link_event_flow[k]  = landing_flow[k];
    end
    for (int p = 0; p < WritePorts; p++) begin
      link_event_valid[LinkBanks+p] = write_valid[p];
      link_event_flow[LinkBanks+p]  = write_addr[p];
    end
    for (int e = 0; e < LinkEvents; e++) begin
      logic [1:0] count;
      count = link_buffered[link_event_flow[e]];
      for (int f = 0; f < LinkEvents; f++) begin
        if (link_event_valid[f] && (link_event_flow[f] == link_event_flow[e])) begin
          count = (f < LinkBanks) ? count - 1'b1 : count + 1'b1;
        end
      end
      link_event_count[e] = count;
    end
  end

  // Joins as the shadow decides them
  logic [NumClasses-1:0] shadow_join;
  logic [NumClasses-1:0][FlowW-1:0] shadow_join_tail;

  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      logic [SegPtrW-1:0] back;
      back = SegPtrW'(shadow_front_q[c][splice_stripe_i[c]]
                      + SegPtrW'(shadow_count_q[c][splice_stripe_i[c]] - 1'b1));
      shadow_join[c] = splice_valid_i[c] && splice_merge_i[c]
          && (shadow_count_q[c][splice_stripe_i[c]] >= SegCountW'(2));
      shadow_join_tail[c] = shadow_last_q[c][splice_stripe_i[c]][back];
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < 2; p++) begin
      if (link_wr_valid_i[p]) shadow_next[link_wr_addr_i[p]] <= link_wr_data_i[p];
    end
    for (int c = 0; c < NumClasses; c++) begin
      if (shadow_join[c]) shadow_next[shadow_join_tail[c]] <= splice_head_i[c];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int f = 0; f < Flows; f++) begin
        link_landed[f]   <= 1'b0;
        link_buffered[f] <= '0;
      end
      shadow_front_q <= '0;
      shadow_count_q <= '0;
    end else begin
      // Link states
      for (int k = 0; k < LinkBanks; k++) begin
        if (landing[k]) link_landed[landing_flow[k]] <= 1'b1;
      end
      for (int e = 0; e < LinkEvents; e++) begin
        if (link_event_valid[e]) link_buffered[link_event_flow[e]] <= link_event_count[e];
      end
      for (int p = 0; p < 2; p++) begin
        if (link_wr_valid_i[p] && !link_wr_relink_i[p]) link_landed[link_wr_data_i[p]] <= 1'b0;
      end
      if (pop_valid_i) link_landed[pop_flow_o] <= 1'b0;
      for (int c = 0; c < NumClasses; c++) begin
        if (near_valid_i[c]) link_landed[near_flow_i[c]] <= 1'b0;
      end

      // Lists in order of their pushes
      for (int c = 0; c < NumClasses; c++) begin
        for (int s = 0; s < Stripes; s++) begin
          logic [SegPtrW-1:0] front;
          logic [SegCountW-1:0] count;
          logic [FlowW-1:0] head;
          logic pushed;
          logic near;
          front  = shadow_front_q[c][s];
          count  = shadow_count_q[c][s];
          head   = shadow_head_q[c][s];
          pushed = splice_valid_i[c] && !shadow_join[c] && (splice_stripe_i[c] == StripeW'(s));
          near   = near_valid_i[c] && (near_stripe_i[c] == StripeW'(s));

          if (shadow_join[c] && (splice_stripe_i[c] == StripeW'(s))) begin
            shadow_last_q[c][s][SegPtrW'(front+SegPtrW'(count-1'b1))] <= splice_tail_i[c];
          end
          if (pushed) begin
            shadow_first_q[c][s][SegPtrW'(front+count[SegPtrW-1:0])] <= splice_head_i[c];
            shadow_last_q[c][s][SegPtrW'(front+count[SegPtrW-1:0])]  <= splice_tail_i[c];
            if (count == '0) head = splice_head_i[c];
          end
          if (near) begin
            shadow_first_q[c][s][SegPtrW'(front+count[SegPtrW-1:0])] <= near_flow_i[c];
            shadow_last_q[c][s][SegPtrW'(front+count[SegPtrW-1:0])]  <= near_flow_i[c];
            if (count == '0) head = near_flow_i[c];
          end

          if (pop_valid_i && (pop_cls_i == ClassW'(c)) && (pop_stripe == StripeW'(s))) begin
            if (head == shadow_last_q[c][s][front]) begin
              if (pushed && (count == SegCountW'(1))) begin
                head = splice_head_i[c];
              end else if (near && (count == SegCountW'(1))) begin
                head = near_flow_i[c];
              end else begin
                head = shadow_first_q[c][s][SegPtrW'(front+1'b1)];
              end
              front = front + 1'b1;
              count = count - 1'b1;
            end else begin
              head = shadow_next[head];
            end
          end
          shadow_front_q[c][s] <= front;
          shadow_count_q[c][s] <= count + SegCountW'(pushed) + SegCountW'(near);
          shadow_head_q[c][s]  <= head;
        end
      end
    end
  end

  // Every chase read finds a link that reached the RAM after its flow last
  // joined a list, and returns the link written at the port.
  for (genvar l = 0; l < ReadLanes; l++) begin : g_shadow_reads
    property read_landed_p;
      @(posedge clk) disable iff (!rst_n)
        lane_valid[l] |-> link_landed[lane_flow[l]] && (link_buffered[lane_flow[l]] == '0);
    endproperty
    assert property (read_landed_p)
    else
      $error(
          "rcc_ready_list: chase read of flow %0d finds no link written since it was listed",
          lane_flow[l]
      );

    property read_data_p;
      @(posedge clk) disable iff (!rst_n)
        read_valid_q[l][ReadDelay-1] |-> (link_data[l] == shadow_next[read_flow_q[l][ReadDelay-1]]);
    endproperty
    assert property (read_data_p)
    else
      $error(
          "rcc_ready_list: chase read of flow %0d returned %0d, not its link",
          read_flow_q[l][ReadDelay-1],
          link_data[l]
      );
  end

  // The write buffers keep at most two writes of a link, and a popped flow
  // has none left in them.
  for (genvar p = 0; p < WritePorts; p++) begin : g_shadow_writes
    property write_count_p;
      @(posedge clk) disable iff (!rst_n) write_valid[p] |-> (link_buffered[write_addr[p]] < 2'd2);
    endproperty
    assert property (write_count_p)
    else
      $error(
          "rcc_ready_list: link of flow %0d written a third time before the others landed",
          write_addr[p]
      );
  end

  property pop_unbuffered_p;
    @(posedge clk) disable iff (!rst_n) pop_valid_i |-> (link_buffered[pop_flow_o] == '0);
  endproperty
  assert property (pop_unbuffered_p)
  else $error("rcc_ready_list: flow %0d popped with a link write still buffered", pop_flow_o);

  for (genvar c = 0; c < Cfg.num_classes; c++) begin : g_shadow_joins
    property join_shadow_p;
      @(posedge clk) disable iff (!rst_n)
        (join_list[c] == shadow_join[c])
        && (!join_list[c] || (join_addr == shadow_join_tail[c]));
    endproperty
    assert property (join_shadow_p)
    else $error("rcc_ready_list: class %0d join differs from the order of its lists", c);
  end

  // Pops follow the order of pushes, and the head and known flows of each
  // stripe are the front of its list.
  property pop_order_p;
    @(posedge clk) disable iff (!rst_n)
      pop_valid_i |-> (shadow_count_q[pop_cls_i][pop_stripe] != '0)
      && (pop_flow_o == shadow_head_q[pop_cls_i][pop_stripe]);
  endproperty
  assert property (pop_order_p)
  else $error("rcc_ready_list: pop of flow %0d, which is not at the head of its list", pop_flow_o);

  for (genvar c = 0; c < Cfg.num_classes; c++) begin : g_shadow_lists
    for (genvar s = 0; s < Cfg.ready_stripes; s++) begin : g_stripe
      logic known_match;
      always_comb begin
        logic [FlowW-1:0] flow;
        logic [FlowW-1:0] tail;
        tail = shadow_last_q[c][s][shadow_front_q[c][s]];
        flow = shadow_head_q[c][s];
        known_match = head_wait_q[c][s] || (head_now[c][s] == flow);
        known_match = known_match && (tail_now[c][s] == tail);
        for (int j = 0; j < KnownDepth; j++) begin
          if (known_count_q[c][s] > KnownCountW'(j)) begin
            if (flow == tail) known_match = 1'b0;
            flow = shadow_next[flow];
            if (known_flow_q[c][s][j] != flow) known_match = 1'b0;
          end
        end
      end

      property shadow_count_p;
        @(posedge clk) disable iff (!rst_n) seg_count_q[c][s] == shadow_count_q[c][s];
      endproperty
      assert property (shadow_count_p)
      else $error("rcc_ready_list: class %0d stripe %0d holds a list count off the pushes", c, s);

      property known_list_p;
        @(posedge clk) disable iff (!rst_n) (seg_count_q[c][s] != '0) |-> known_match;
      endproperty
      assert property (known_list_p)
      else
        $error(
            "rcc_ready_list: class %0d stripe %0d head or known flows differ from its list", c, s
        );
    end
  end
`endif

endmodule
