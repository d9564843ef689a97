// Ready lists of the transmit pacer: striped segment queues, pops and the link store.
module rcc_ready_list
  import rcc_pkg::*;
#(
    parameter rcc_cfg_t Cfg = RccCfgFull,
    parameter int unsigned FlowW = $clog2(Cfg.num_flows),
    parameter int unsigned StripeW = $clog2(Cfg.ready_stripes),
    parameter int unsigned SegCountW = 3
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

    // Appends from the wheel, never refused
    output logic                  link_hold_o,
    input  logic [1:0]            link_wr_valid_i,
    input  logic [1:0][FlowW-1:0] link_wr_addr_i,
    input  logic [1:0][FlowW-1:0] link_wr_data_i,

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
  // Per cycle the link store takes one pop read, two appends and one join.
  localparam int unsigned LinkBanks = 8;
  localparam int unsigned LinkBankW = $clog2(LinkBanks);
  localparam int unsigned LinkRows = Cfg.num_flows / LinkBanks;
  localparam int unsigned LinkRowW = FlowW - LinkBankW;
  localparam int unsigned WritePorts = 3;  // two appends, then a join
  localparam int unsigned WriteDepth = 8;  // buffered link writes per bank
  localparam int unsigned WritePtrW = $clog2(WriteDepth);
  localparam int unsigned WriteCountW = $clog2(WriteDepth + 1);
  // A bank at ReadHoldLevel buffered writes takes no pop reads, so it drains.
  // Appends and joins start only while every bank is at most AppendLevel,
  // which leaves room for those already in the wheel's pipelines.
  localparam int unsigned ReadHoldLevel = 2;
  localparam int unsigned AppendLevel = 1;
  // A RAM request made in a cycle has its data RamLatency cycles later.
  localparam int unsigned ReadDelay = RamLatency;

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
  logic [NumClasses-1:0][Stripes-1:0][SegCountW-1:0] seg_count_q;
  logic [NumClasses-1:0][StripeW-1:0] rotate_q;

  // Link read pipeline, tagged with the stripe waiting for its next head
  logic [ReadDelay-1:0] read_valid_q;
  logic [ReadDelay-1:0][ClassW-1:0] read_cls_q;
  logic [ReadDelay-1:0][StripeW-1:0] read_stripe_q;
  logic [ReadDelay-1:0][LinkBankW-1:0] read_bank_q;
  logic [ReadDelay-1:0] read_hit_q;
  logic [ReadDelay-1:0][FlowW-1:0] read_data_q;

  // Link write buffers
  logic [LinkBanks-1:0][WriteDepth-1:0][FlowW-1:0] wbuf_addr_q;
  logic [LinkBanks-1:0][WriteDepth-1:0][FlowW-1:0] wbuf_data_q;
  logic [LinkBanks-1:0][WritePtrW-1:0] wbuf_front_q;
  logic [LinkBanks-1:0][WriteCountW-1:0] wbuf_count_q;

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
  // A head read from the link store is written into its segment first, and
  // its stripe can pop again the cycle after, so readiness starts at flops.
  logic [FlowW-1:0] link_data;
  logic [NumClasses-1:0][Stripes-1:0][FlowW-1:0] head_now;
  logic [NumClasses-1:0][Stripes-1:0][FlowW-1:0] tail_now;
  logic [NumClasses-1:0][Stripes-1:0][CtxBankW-1:0] head_ctx_bank;
  logic [NumClasses-1:0][Stripes-1:0][LinkBankW-1:0] head_link_bank;
  logic [NumClasses-1:0][Stripes-1:0] arriving;
  logic [NumClasses-1:0][Stripes-1:0] waiting;
  logic [NumClasses-1:0][Stripes-1:0] last_in_segment;
  logic [NumClasses-1:0][Stripes-1:0] available;
  logic [NumClasses-1:0][StripeW-1:0] chosen;
  logic [LinkBanks-1:0] link_read_ok;

  assign link_data = read_hit_q[ReadDelay-1] ? read_data_q[ReadDelay-1]
                                              : link_rdata[read_bank_q[ReadDelay-1]];

  always_comb begin
    for (int k = 0; k < LinkBanks; k++) begin
      link_read_ok[k] = (wbuf_count_q[k] < WriteCountW'(ReadHoldLevel));
    end
    cls_ready_o  = '0;
    cls_listed_o = '0;
    for (int c = 0; c < NumClasses; c++) begin
      for (int s = 0; s < Stripes; s++) begin
        arriving[c][s] = read_valid_q[ReadDelay-1] && (read_cls_q[ReadDelay-1] == ClassW'(c))
            && (read_stripe_q[ReadDelay-1] == StripeW'(s));
        waiting[c][s] = 1'b0;
        for (int j = 0; j < ReadDelay; j++) begin
          if (read_valid_q[j] && (read_cls_q[j] == ClassW'(c))
              && (read_stripe_q[j] == StripeW'(s))) begin
            waiting[c][s] = 1'b1;
          end
        end
        head_now[c][s] = seg_head_q[c][s][seg_front_q[c][s]];
        tail_now[c][s] = seg_tail_q[c][s][seg_front_q[c][s]];
        head_ctx_bank[c][s] = seg_ctx_bank_q[c][s][seg_front_q[c][s]];
        head_link_bank[c][s] = seg_link_bank_q[c][s][seg_front_q[c][s]];
        last_in_segment[c][s] = (head_now[c][s] == tail_now[c][s]);
        available[c][s] = (seg_count_q[c][s] != '0) && !waiting[c][s] && !hold_i
            && bank_ok_i[head_ctx_bank[c][s]] &&
            (last_in_segment[c][s] || link_read_ok[head_link_bank[c][s]]);
      end
      cls_ready_o[c] = (available[c] != '0);
      for (int s = 0; s < Stripes; s++) begin
        if (seg_count_q[c][s] != '0) cls_listed_o[c] = 1'b1;
      end
    end

    // Rotating choice of stripe per class
    for (int c = 0; c < NumClasses; c++) begin
      chosen[c] = rotate_q[c];
      for (int k = Stripes - 1; k >= 0; k--) begin
        if (available[c][StripeW'(rotate_q[c]+StripeW'(k))]) begin
          chosen[c] = StripeW'(rotate_q[c] + StripeW'(k));
        end
      end
    end
  end

  // POP
  logic [StripeW-1:0] pop_stripe;
  logic pop_last;
  logic pop_read;
  logic [LinkBankW-1:0] pop_bank;
  logic forward_hit;
  logic [FlowW-1:0] forward_data;

  assign pop_stripe = chosen[pop_cls_i];
  assign pop_flow_o = head_now[pop_cls_i][pop_stripe];
  assign pop_last   = last_in_segment[pop_cls_i][pop_stripe];
  assign pop_read   = pop_valid_i && !pop_last;
  assign pop_bank   = head_link_bank[pop_cls_i][pop_stripe];

  // A link still in the write buffer is taken from there, the newest first.
  always_comb begin
    logic [WritePtrW-1:0] index;
    forward_hit  = 1'b0;
    forward_data = '0;
    for (int j = 0; j < WriteDepth; j++) begin
      index = WritePtrW'(wbuf_front_q[pop_bank] + WritePtrW'(j));
      if ((WriteCountW'(j) < wbuf_count_q[pop_bank])
          && (wbuf_addr_q[pop_bank][index] == pop_flow_o)) begin
        forward_hit  = 1'b1;
        forward_data = wbuf_data_q[pop_bank][index];
      end
    end
  end

  // LINK WRITES AND READS
  logic [WritePorts-1:0] write_valid;
  logic [WritePorts-1:0][FlowW-1:0] write_addr;
  logic [WritePorts-1:0][FlowW-1:0] write_data;
  logic [WritePorts-1:0][LinkBankW-1:0] write_bank;
  logic [LinkBanks-1:0] drain;

  // A list for a full stripe is joined onto the stripe's last list: the
  // link of that list's tail points at the new head. The last list is never
  // the one being popped while the stripe holds two or more.
  logic [NumClasses-1:0] join_list;
  logic [NumClasses-1:0][SegPtrW-1:0] join_back;
  logic [FlowW-1:0] join_addr;
  logic [FlowW-1:0] join_data;

  always_comb begin
    join_addr = '0;
    join_data = '0;
    for (int c = 0; c < NumClasses; c++) begin
      join_back[c] = SegPtrW'(seg_front_q[c][splice_stripe_i[c]]
                              + SegPtrW'(seg_count_q[c][splice_stripe_i[c]] - 1'b1));
      join_list[c] = splice_valid_i[c] && splice_merge_i[c]
          && (seg_count_q[c][splice_stripe_i[c]] >= SegCountW'(2));
      if (join_list[c]) begin
        join_addr = seg_tail_q[c][splice_stripe_i[c]][join_back[c]];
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
    for (int p = 0; p < WritePorts; p++) write_bank[p] = link_bank(write_addr[p]);
    link_hold_o = 1'b0;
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

  // The pop's read has the bank, and buffered writes drain in other cycles.
  always_comb begin
    for (int k = 0; k < LinkBanks; k++) begin
      drain[k] = (wbuf_count_q[k] != '0) && !(pop_read && (pop_bank == LinkBankW'(k)));
      link_req[k] = drain[k] || (pop_read && (pop_bank == LinkBankW'(k)));
      link_we[k] = drain[k];
      link_addr[k] = drain[k] ? wbuf_addr_q[k][wbuf_front_q[k]][FlowW-1:LinkBankW]
                              : pop_flow_o[FlowW-1:LinkBankW];
      link_wdata[k] = wbuf_data_q[k][wbuf_front_q[k]];
    end
  end

  // STATE UPDATES
  // Writes of one cycle to one bank enter in port order.
  logic [NumClasses-1:0][Stripes-1:0] seg_popped;
  logic [NumClasses-1:0][Stripes-1:0] seg_pushed;
  logic [LinkBanks-1:0][WriteCountW-1:0] wbuf_added;
  logic [WritePorts-1:0][WritePtrW-1:0] write_slot;

  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      for (int s = 0; s < Stripes; s++) begin
        seg_popped[c][s] = pop_valid_i && (pop_cls_i == ClassW'(c))
            && (pop_stripe == StripeW'(s)) && pop_last;
        seg_pushed[c][s] = splice_valid_i[c] && !join_list[c]
            && (splice_stripe_i[c] == StripeW'(s));
      end
    end
    wbuf_added = '0;
    for (int p = 0; p < WritePorts; p++) begin
      write_slot[p] = WritePtrW'(wbuf_front_q[write_bank[p]]
                                 + wbuf_count_q[write_bank[p]][WritePtrW-1:0]
                                 + wbuf_added[write_bank[p]][WritePtrW-1:0]);
      if (write_valid[p]) wbuf_added[write_bank[p]] = wbuf_added[write_bank[p]] + 1'b1;
    end
  end

  // SEQUENTIAL STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_front_q <= '0;
      seg_count_q <= '0;
      rotate_q <= '0;
      read_valid_q <= '0;
      wbuf_front_q <= '0;
      wbuf_count_q <= '0;
    end else begin
      for (int c = 0; c < NumClasses; c++) begin
        for (int s = 0; s < Stripes; s++) begin
          if (seg_popped[c][s]) seg_front_q[c][s] <= seg_front_q[c][s] + 1'b1;
          seg_count_q[c][s] <= seg_count_q[c][s] + SegCountW'(seg_pushed[c][s])
              - SegCountW'(seg_popped[c][s]);
        end
      end
      if (pop_valid_i) rotate_q[pop_cls_i] <= pop_stripe + 1'b1;

      read_valid_q[0] <= pop_read;
      for (int j = 1; j < ReadDelay; j++) read_valid_q[j] <= read_valid_q[j-1];

      for (int k = 0; k < LinkBanks; k++) begin
        if (drain[k]) wbuf_front_q[k] <= wbuf_front_q[k] + 1'b1;
        wbuf_count_q[k] <= wbuf_count_q[k] + wbuf_added[k] - WriteCountW'(drain[k]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < NumClasses; c++) begin
      for (int s = 0; s < Stripes; s++) begin
        if (arriving[c][s]) begin
          seg_head_q[c][s][seg_front_q[c][s]] <= link_data;
          seg_ctx_bank_q[c][s][seg_front_q[c][s]] <= ctx_bank(link_data);
          seg_link_bank_q[c][s][seg_front_q[c][s]] <= link_bank(link_data);
        end
      end
    end
    for (int c = 0; c < NumClasses; c++) begin
      if (join_list[c]) begin
        seg_tail_q[c][splice_stripe_i[c]][join_back[c]] <= splice_tail_i[c];
      end else if (splice_valid_i[c]) begin
        seg_head_q[c][splice_stripe_i[c]][SegPtrW'(seg_front_q[c][splice_stripe_i[c]]
            + seg_count_q[c][splice_stripe_i[c]][SegPtrW-1:0])] <= splice_head_i[c];
        seg_ctx_bank_q[c][splice_stripe_i[c]][SegPtrW'(seg_front_q[c][splice_stripe_i[c]]
            + seg_count_q[c][splice_stripe_i[c]][SegPtrW-1:0])] <= ctx_bank(
            splice_head_i[c]
        );
        seg_link_bank_q[c][splice_stripe_i[c]][SegPtrW'(seg_front_q[c][splice_stripe_i[c]]
            + seg_count_q[c][splice_stripe_i[c]][SegPtrW-1:0])] <= link_bank(
            splice_head_i[c]
        );
        seg_tail_q[c][splice_stripe_i[c]][SegPtrW'(seg_front_q[c][splice_stripe_i[c]]
            + seg_count_q[c][splice_stripe_i[c]][SegPtrW-1:0])] <= splice_tail_i[c];
      end
    end

    read_cls_q[0] <= pop_cls_i;
    read_stripe_q[0] <= pop_stripe;
    read_bank_q[0] <= pop_bank;
    read_hit_q[0] <= forward_hit;
    read_data_q[0] <= forward_data;
    for (int j = 1; j < ReadDelay; j++) begin
      read_cls_q[j] <= read_cls_q[j-1];
      read_stripe_q[j] <= read_stripe_q[j-1];
      read_bank_q[j] <= read_bank_q[j-1];
      read_hit_q[j] <= read_hit_q[j-1];
      read_data_q[j] <= read_data_q[j-1];
    end

    for (int p = 0; p < WritePorts; p++) begin
      if (write_valid[p]) begin
        wbuf_addr_q[write_bank[p]][write_slot[p]] <= write_addr[p];
        wbuf_data_q[write_bank[p]][write_slot[p]] <= write_data[p];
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

  // The stored banks are those of the head
  property pop_banks_p;
    @(posedge clk) disable iff (!rst_n) pop_valid_i |-> (pop_bank == link_bank(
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
  end

  for (genvar k = 0; k < LinkBanks; k++) begin : g_wbuf_checks
    logic [2:0] adding;
    always_comb begin
      adding = '0;
      for (int p = 0; p < WritePorts; p++) begin
        if (write_valid[p] && (write_bank[p] == LinkBankW'(k))) adding = adding + 1'b1;
      end
    end
    property wbuf_room_p;
      @(posedge clk) disable iff (!rst_n)
        (32'(wbuf_count_q[k]) + 32'(adding) - 32'(drain[k])) <= WriteDepth;
    endproperty
    assert property (wbuf_room_p)
    else $error("rcc_ready_list: link write buffer %0d overflow", k);
  end
`endif

endmodule
