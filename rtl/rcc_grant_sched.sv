// Grant scheduler: receive demand table, SRPT buckets and the active slots.
module rcc_grant_sched
  import rcc_pkg::*;
#(
    parameter rcc_cfg_t Cfg = RccCfgFull,
    parameter type rx_evt_t = rcc_rx_evt_t,
    localparam int unsigned NumSlots = NumClassesMax * Cfg.overcommit,
    localparam int unsigned SlotW = $clog2(NumSlots)
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic            [        TimeW-1:0]              now_i,
    input  rcc_rx_cls_cfg_t [NumClassesMax-1:0]              rx_cls_cfg_i,
    output logic                                             init_done_o,
    input  logic                                             rx_valid_i,
    output logic                                             rx_ready_o,
    input  rx_evt_t                                          rx_evt_i,
    output logic                                             rx_cmd_done_o,
    output logic                                             rx_cmd_error_o,
    output logic            [     NumSlots-1:0]              slot_live_o,
    output logic            [     NumSlots-1:0]              slot_grantable_o,
    output logic            [     NumSlots-1:0][OffsetW-1:0] slot_remaining_o,
    output logic            [     NumSlots-1:0][OffsetW-1:0] slot_granted_o,
    output logic            [     NumSlots-1:0][FlowIdW-1:0] slot_flow_o,
    output logic            [     NumSlots-1:0][   GenW-1:0] slot_gen_o,
    output logic            [     NumSlots-1:0]              slot_kill_o,
    input  logic                                             grant_valid_i,
    input  logic            [        SlotW-1:0]              grant_slot_i,
    input  logic            [      OffsetW-1:0]              grant_end_i,
    output logic                                             writeoff_valid_o,
    output logic            [      OffsetW-1:0]              writeoff_bytes_o,
    output logic                                             drop_valid_o
);

  // PARAMETERS
  localparam int unsigned NumFlows = Cfg.num_flows;
  localparam int unsigned FlowW = $clog2(NumFlows);
  localparam int unsigned PerClass = Cfg.overcommit;
  localparam int unsigned SlotIdxW = $clog2(PerClass);
  localparam int unsigned Banks = 4;
  localparam int unsigned BankW = $clog2(Banks);
  localparam int unsigned Rows = NumFlows / Banks;
  localparam int unsigned RowW = FlowW - BankW;
  // Each bank holds its pending writes here until a cycle without a read.
  localparam int unsigned WbufDepth = 6;
  localparam int unsigned WbufCountW = $clog2(WbufDepth + 1);
  localparam int unsigned NumBuckets = 32;
  localparam int unsigned BucketW = $clog2(NumBuckets);
  localparam int unsigned SideDepth = 8;
  localparam logic [StampW-1:0] StampMask =
      (Cfg.stamp_w >= StampW) ? '1 : StampW'((64'd1 << Cfg.stamp_w) - 64'd1);

  // TYPES
  typedef enum logic [2:0] {
    OpRts      = 3'd0,
    OpProg     = 3'd1,
    OpSetup    = 3'd2,
    OpTeardown = 3'd3,
    OpPromote  = 3'd4,
    OpRelease  = 3'd5,
    OpRelist   = 3'd6
  } op_kind_e;

  typedef struct packed {
    op_kind_e               kind;
    logic [FlowW-1:0] flow;
    logic [GenW-1:0]        gen;
    logic [OffsetW-1:0]     offset;
    logic [ClassW-1:0]      cls;
    logic [BucketW-1:0]     bucket;    // promote: bucket popped
    logic [SlotIdxW-1:0]    slot;      // promote: slot reserved, release: slot freed
    logic                   writeoff;
  } op_t;

  // Outside a slot every granted byte is received or written off, so the
  // table keeps no granted_end: it equals received_end there.
  typedef struct packed {
    logic [OffsetW-1:0]  demand;
    logic [OffsetW-1:0]  received;
    logic [SlotIdxW-1:0] slot;
    logic [ClassW-1:0]   cls;
    logic [GenW-1:0]     gen;
    logic                gen_known;
    logic                waiting;    // wants a slot
    logic                linked;     // has a node in a bucket list
    logic                active;     // holds a slot
    logic                valid;
  } entry_t;

  localparam int unsigned EntryW = $bits(entry_t);

  typedef struct packed {
    logic [FlowW-1:0] flow;
    logic [GenW-1:0]        gen;
    logic [ClassW-1:0]      cls;
    logic [SlotIdxW-1:0]    slot;
    logic                   writeoff;
  } release_t;

  // HELPERS
  function automatic logic [BankW-1:0] bank_of_flow(logic [FlowW-1:0] flow);
    logic [BankW-1:0] fold;
    fold = '0;
    for (int i = 0; i < FlowW; i += BankW) fold = fold ^ BankW'(flow >> i);
    return fold;
  endfunction

  function automatic logic [BucketW-1:0] floor_log2(logic [OffsetW-1:0] value);
    logic [BucketW-1:0] index;
    index = '0;
    for (int i = 0; i < OffsetW; i++) begin
      if (value[i]) index = BucketW'(i);
    end
    return index;
  endfunction

  function automatic logic [SlotW-1:0] slot_num(logic [ClassW-1:0] cls, logic [SlotIdxW-1:0] index);
    return SlotW'({cls, index});
  endfunction

  // Every stored time and every timeout test use the registered time, so
  // the offset of one cycle cancels.
  logic [StampW-1:0] now_stamp;
  logic [StampW-1:0] now_after;  // now_stamp + 1

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_stamp <= '0;
      now_after <= '0;
    end else begin
      now_stamp <= now_i[StampW-1:0] & StampMask;
      now_after <= (now_i[StampW-1:0] + StampW'(1)) & StampMask;
    end
  end

  // INIT
  logic init_done_q;
  logic [RowW-1:0] init_row_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
      init_row_q  <= '0;
    end else if (!init_done_q) begin
      init_row_q <= init_row_q + 1'b1;
      if (init_row_q == RowW'(Rows - 1)) init_done_q <= 1'b1;
    end
  end

  assign init_done_o = init_done_q;

  // PIPELINE REGISTERS
  // S0 issues and reads, S1 searches the write buffer, S2 merges with the
  // read data, S3 writes back and updates slots, S4 links buckets, S6 takes
  // the next pointer of a popped node.
  logic s1_valid_q;
  op_t s1_op_q;
  logic s2_valid_q;
  op_t s2_op_q;
  logic s2_fwd3_q;
  logic s2_fwd4_q;
  logic s2_buf_hit_q;
  entry_t s2_buf_data_q;
  logic s3_valid_q;
  op_t s3_op_q;
  entry_t s3_entry_q;
  logic s3_write_q;
  logic s3_drop_q;
  logic s3_cmd_q;
  logic s3_cmd_error_q;
  logic s3_slot_upd_q;
  logic s3_slot_load_q;
  logic s3_slot_kill_q;
  logic s3_unreserve_q;
  logic s3_relist_q;
  logic s3_push_q;
  logic s3_demote_q;
  logic s4_valid_q;
  op_t s4_op_q;
  entry_t s4_entry_q;
  logic s4_push_q;
  logic s4_demote_q;
  logic [BucketW-1:0] s4_bucket_q;

  // SIDE QUEUES
  logic relist_push;
  logic relist_pop;
  logic relist_full;
  logic relist_empty;
  logic [FlowW-1:0] relist_head;
  logic [$clog2(SideDepth+1)-1:0] relist_count;

  rcc_fifo #(
      .T    (logic [FlowW-1:0]),
      .Depth(SideDepth)
  ) u_relist_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .push_i (relist_push),
      .data_i (s3_op_q.flow),
      .full_o (relist_full),
      .pop_i  (relist_pop),
      .data_o (relist_head),
      .empty_o(relist_empty),
      .count_o(relist_count)
  );

  logic release_push;
  logic release_pop;
  logic release_full;
  logic release_empty;
  release_t release_data;
  release_t release_head;
  logic [$clog2(SideDepth+1)-1:0] release_count;

  rcc_fifo #(
      .T    (release_t),
      .Depth(SideDepth)
  ) u_release_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .push_i (release_push),
      .data_i (release_data),
      .full_o (release_full),
      .pop_i  (release_pop),
      .data_o (release_head),
      .empty_o(release_empty),
      .count_o(release_count)
  );

  // SLOT STATE
  logic [NumSlots-1:0] slot_valid_q;
  logic [NumSlots-1:0] slot_reserved_q;
  logic [NumSlots-1:0] slot_demoted_q;
  logic [NumSlots-1:0] slot_expire_q;
  logic [NumSlots-1:0][1:0] slot_fresh_q;  // derived values not yet caught up
  logic [NumSlots-1:0][FlowW-1:0] slot_flow_q;
  logic [NumSlots-1:0][GenW-1:0] slot_gen_q;
  logic [NumSlots-1:0][OffsetW-1:0] slot_demand_q;
  logic [NumSlots-1:0][OffsetW-1:0] slot_granted_q;
  logic [NumSlots-1:0][OffsetW-1:0] slot_received_q;
  logic [NumSlots-1:0][StampW-1:0] slot_activity_q;

  // Derived, one cycle behind the state
  logic [NumSlots-1:0][OffsetW-1:0] slot_rem_q;
  logic [NumSlots-1:0][OffsetW-1:0] slot_out_q;
  logic [NumSlots-1:0][OffsetW-1:0] slot_gnt_snap_q;
  logic [NumSlots-1:0] slot_rem_nz_q;
  logic [NumSlots-1:0] slot_out_nz_q;
  // Two cycles behind
  logic [NumSlots-1:0] slot_limit_ok_q;
  logic [NumSlots-1:0][BucketW-1:0] slot_bucket_q;
  logic [NumSlots-1:0] slot_free_req_q;

  // PROMOTION CANDIDATES
  logic [NumClassesMax-1:0] promote_busy_q;
  logic [NumClassesMax-1:0] cand_valid_q;
  logic [NumClassesMax-1:0][FlowW-1:0] cand_flow_q;
  logic [NumClassesMax-1:0][BankW-1:0] cand_bank_q;
  logic [NumClassesMax-1:0][BucketW-1:0] cand_bucket_q;
  logic [NumClassesMax-1:0][SlotIdxW-1:0] cand_slot_q;
  logic [ClassW-1:0] promote_rr_q;

  // WRITE BUFFERS
  logic [Banks-1:0][WbufDepth-1:0] wb_valid_q;
  logic [Banks-1:0][WbufDepth-1:0][RowW-1:0] wb_row_q;
  entry_t [Banks-1:0][WbufDepth-1:0] wb_data_q;
  logic [Banks-1:0][WbufCountW-1:0] wb_count;
  logic [Banks-1:0][2:0] inflight;
  logic [Banks-1:0] room_ok;

  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      wb_count[b] = '0;
      for (int e = 0; e < WbufDepth; e++) wb_count[b] = wb_count[b] + WbufCountW'(wb_valid_q[b][e]);
      inflight[b] = 3'((s1_valid_q && bank_of_flow(s1_op_q.flow) == BankW'(b)) ? 1 : 0) +
          3'((s2_valid_q && bank_of_flow(s2_op_q.flow) == BankW'(b)) ? 1 : 0) +
          3'((s3_valid_q && bank_of_flow(s3_op_q.flow) == BankW'(b)) ? 1 : 0);
    end
  end

  // Room is judged a cycle ahead, off the issue path. The operation issued
  // this cycle may go to any bank, so each bank keeps a place for it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      room_ok <= '0;
    end else begin
      for (int b = 0; b < Banks; b++) begin
        room_ok[b] <= (32'(wb_count[b]) + 32'(inflight[b]) + 2) <= WbufDepth;
      end
    end
  end

  // ISSUE (S0)
  // Internal operations go first: they are few, bounded by the slots, and
  // external events must not starve promotion.
  logic relist_room;
  logic release_room;
  logic [NumClassesMax-1:0] promote_ok;
  logic promote_any;
  logic [ClassW-1:0] promote_cls;
  logic ext_room;
  logic issue;
  op_t issue_op;
  logic issue_promote;
  logic issue_ext;
  logic [BankW-1:0] relist_bank;
  logic [BankW-1:0] release_bank;
  logic [BankW-1:0] ext_bank;
  logic [BankW-1:0] issue_bank;

  // Each source's bank is found before the choice, so the choice selects a
  // bank instead of folding the chosen flow again.
  assign relist_bank  = bank_of_flow(relist_head);
  assign release_bank = bank_of_flow(release_head.flow);
  assign ext_bank     = bank_of_flow(rx_evt_i.flow[FlowW-1:0]);

  always_comb begin
    for (int c = 0; c < NumClassesMax; c++) begin
      promote_ok[c] = cand_valid_q[c] && !promote_busy_q[c] && room_ok[cand_bank_q[c]];
    end
    promote_any = (promote_ok != '0);
    promote_cls = promote_rr_q;
    for (int k = NumClassesMax - 1; k >= 0; k--) begin
      if (promote_ok[ClassW'(promote_rr_q+ClassW'(k))])
        promote_cls = ClassW'(promote_rr_q + ClassW'(k));
    end

    relist_room   = !relist_empty && room_ok[relist_bank];
    release_room  = !release_empty && room_ok[release_bank];
    ext_room      = rx_valid_i && room_ok[ext_bank];

    issue_op      = '0;
    issue_bank    = ext_bank;
    issue         = init_done_q;
    issue_promote = 1'b0;
    issue_ext     = 1'b0;
    relist_pop    = 1'b0;
    release_pop   = 1'b0;
    if (relist_room) begin
      relist_pop    = init_done_q;
      issue_op.kind = OpRelist;
      issue_op.flow = relist_head;
      issue_bank    = relist_bank;
    end else if (release_room) begin
      release_pop       = init_done_q;
      issue_op.kind     = OpRelease;
      issue_op.flow     = release_head.flow;
      issue_op.gen      = release_head.gen;
      issue_op.cls      = release_head.cls;
      issue_op.slot     = release_head.slot;
      issue_op.writeoff = release_head.writeoff;
      issue_bank        = release_bank;
    end else if (promote_any) begin
      issue_promote   = init_done_q;
      issue_op.kind   = OpPromote;
      issue_op.flow   = cand_flow_q[promote_cls];
      issue_op.cls    = promote_cls;
      issue_op.bucket = cand_bucket_q[promote_cls];
      issue_op.slot   = cand_slot_q[promote_cls];
      issue_bank      = cand_bank_q[promote_cls];
    end else if (ext_room) begin
      issue_ext       = init_done_q;
      issue_op.flow   = rx_evt_i.flow[FlowW-1:0];
      issue_op.gen    = rx_evt_i.gen;
      issue_op.offset = rx_evt_i.offset;
      issue_op.cls    = rx_evt_i.cls;
      unique case (rx_evt_i.kind)
        RxRts:   issue_op.kind = OpRts;
        RxProg:  issue_op.kind = OpProg;
        RxSetup: issue_op.kind = OpSetup;
        default: issue_op.kind = OpTeardown;
      endcase
    end else begin
      issue = 1'b0;
    end
  end

  assign rx_ready_o = issue_ext;

  // DEMAND TABLE BANKS
  logic [Banks-1:0] bank_req;
  logic [Banks-1:0] bank_we;
  logic [Banks-1:0][RowW-1:0] bank_addr;
  entry_t [Banks-1:0] bank_wdata;
  entry_t [Banks-1:0] bank_rdata;
  logic [Banks-1:0] drain;
  logic [Banks-1:0][$clog2(WbufDepth)-1:0] drain_index;


  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      drain_index[b] = '0;
      for (int e = WbufDepth - 1; e >= 0; e--) begin
        if (wb_valid_q[b][e]) drain_index[b] = ($clog2(WbufDepth))'(e);
      end
      drain[b] = init_done_q && (wb_valid_q[b] != '0) && !(issue && issue_bank == BankW'(b));
      bank_req[b] = !init_done_q || drain[b] || (issue && issue_bank == BankW'(b));
      bank_we[b] = !init_done_q || drain[b];
      if (!init_done_q) bank_addr[b] = init_row_q;
      else if (drain[b]) bank_addr[b] = wb_row_q[b][drain_index[b]];
      else bank_addr[b] = issue_op.flow[FlowW-1:BankW];
      bank_wdata[b] = init_done_q ? wb_data_q[b][drain_index[b]] : '0;
    end
  end

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    rcc_ram_sp #(
        .Depth(Rows),
        .Width(EntryW)
    ) u_demand_ram (
        .clk    (clk),
        .req_i  (bank_req[b]),
        .we_i   (bank_we[b]),
        .addr_i (bank_addr[b]),
        .wdata_i(bank_wdata[b]),
        .rdata_o(bank_rdata[b])
    );
  end

  // S1: WRITE BUFFER SEARCH
  // The buffer as it stands in S1 holds every write that the read of S0
  // misses, apart from those of the two operations ahead, which S2 takes
  // from their stage registers.
  logic [BankW-1:0] s1_bank;
  logic s1_buf_hit;
  entry_t s1_buf_data;

  assign s1_bank = bank_of_flow(s1_op_q.flow);

  always_comb begin
    s1_buf_hit  = 1'b0;
    s1_buf_data = wb_data_q[s1_bank][0];
    for (int e = 0; e < WbufDepth; e++) begin
      if (wb_valid_q[s1_bank][e] && wb_row_q[s1_bank][e] == s1_op_q.flow[FlowW-1:BankW]) begin
        s1_buf_hit  = 1'b1;
        s1_buf_data = wb_data_q[s1_bank][e];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= issue;
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    s1_op_q <= issue_op;
    s2_op_q <= s1_op_q;
    s2_fwd3_q <= s2_valid_q && (s2_op_q.flow == s1_op_q.flow);
    s2_fwd4_q <= s3_valid_q && (s3_op_q.flow == s1_op_q.flow);
    s2_buf_hit_q <= s1_buf_hit;
    s2_buf_data_q <= s1_buf_data;
  end

  // S2: MERGE
  entry_t s2_base;
  entry_t s2_new;
  logic   s2_write;
  logic   s2_drop;
  logic   s2_cmd;
  logic   s2_cmd_error;
  logic   s2_slot_upd;
  logic   s2_slot_load;
  logic   s2_slot_kill;
  logic   s2_unreserve;
  logic   s2_relist;
  logic   s2_push;
  logic   s2_demote;
  logic   s2_gen_ok;
  logic   s2_rem_nz;
  logic   s2_ready_to_promote;

  always_comb begin
    if (s2_fwd3_q) s2_base = s3_entry_q;
    else if (s2_fwd4_q) s2_base = s4_entry_q;
    else if (s2_buf_hit_q) s2_base = s2_buf_data_q;
    else s2_base = bank_rdata[bank_of_flow(s2_op_q.flow)];

    s2_new = s2_base;
    s2_write = 1'b0;
    s2_drop = 1'b0;
    s2_cmd = 1'b0;
    s2_cmd_error = 1'b0;
    s2_slot_upd = 1'b0;
    s2_slot_load = 1'b0;
    s2_slot_kill = 1'b0;
    s2_unreserve = 1'b0;
    s2_relist = 1'b0;
    s2_push = 1'b0;
    s2_demote = 1'b0;
    s2_gen_ok = !s2_base.gen_known || (s2_base.gen == s2_op_q.gen);
    s2_rem_nz = seq_gt(s2_base.demand, s2_base.received);
    s2_ready_to_promote = s2_base.valid && s2_base.waiting && !s2_base.active && s2_rem_nz;

    unique case (s2_op_q.kind)
      OpRts: begin
        if (!s2_base.valid || !s2_gen_ok) begin
          s2_drop = 1'b1;
        end else begin
          s2_write = 1'b1;
          s2_new.gen = s2_op_q.gen;
          s2_new.gen_known = 1'b1;
          s2_new.demand = seq_max(s2_op_q.offset, s2_base.demand);
          s2_rem_nz = s2_rem_nz || seq_gt(s2_op_q.offset, s2_base.received);
          if (s2_base.active) begin
            s2_slot_upd = 1'b1;
          end else if (s2_rem_nz) begin
            s2_new.waiting = 1'b1;
            s2_demote = 1'b1;
            if (!s2_base.linked) begin
              s2_new.linked = 1'b1;
              s2_push = 1'b1;
            end
          end
        end
      end
      OpProg: begin
        if (!s2_base.valid || !s2_gen_ok) begin
          s2_drop = 1'b1;
        end else begin
          s2_write = 1'b1;
          s2_new.gen = s2_op_q.gen;
          s2_new.gen_known = 1'b1;
          s2_new.received = seq_max(s2_op_q.offset, s2_base.received);
          s2_slot_upd = s2_base.active;
        end
      end
      OpSetup: begin
        s2_cmd = 1'b1;
        if (s2_base.valid) begin
          s2_cmd_error = 1'b1;
        end else begin
          s2_write = 1'b1;
          s2_new.valid = 1'b1;
          s2_new.gen_known = 1'b0;
          s2_new.cls = s2_op_q.cls;
          s2_new.demand = '0;
          s2_new.received = '0;
          s2_new.waiting = 1'b0;
          s2_new.active = 1'b0;
        end
      end
      OpTeardown: begin
        s2_cmd = 1'b1;
        if (!s2_base.valid) begin
          s2_cmd_error = 1'b1;
        end else begin
          s2_write = 1'b1;
          s2_new.valid = 1'b0;
          s2_new.waiting = 1'b0;
          s2_new.active = 1'b0;
          s2_slot_kill = s2_base.active;
        end
      end
      OpPromote: begin
        s2_write = 1'b1;
        s2_new.linked = 1'b0;
        if (s2_ready_to_promote && s2_base.cls == s2_op_q.cls) begin
          s2_new.active = 1'b1;
          s2_new.slot = s2_op_q.slot;
          s2_new.waiting = 1'b0;
          s2_slot_load = 1'b1;
        end else if (s2_ready_to_promote) begin
          // Set up again in another class while listed: list it there.
          s2_new.linked = 1'b1;
          s2_relist = 1'b1;
          s2_unreserve = 1'b1;
        end else begin
          s2_new.waiting = 1'b0;
          s2_unreserve   = 1'b1;
        end
      end
      OpRelease: begin
        if (s2_base.valid && s2_base.gen_known && s2_base.gen == s2_op_q.gen && s2_base.active &&
            s2_base.slot == s2_op_q.slot && s2_base.cls == s2_op_q.cls) begin
          s2_write = 1'b1;
          s2_new.active = 1'b0;
          if (s2_op_q.writeoff || !s2_rem_nz) begin
            s2_new.waiting = 1'b0;
          end else begin
            s2_new.waiting = 1'b1;
            if (!s2_base.linked) begin
              s2_new.linked = 1'b1;
              s2_push = 1'b1;
            end
          end
        end
      end
      default: begin
        s2_write = 1'b1;
        if (s2_ready_to_promote && s2_base.linked) begin
          s2_push = 1'b1;
        end else begin
          s2_new.linked  = 1'b0;
          s2_new.waiting = 1'b0;
        end
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid_q <= 1'b0;
      s3_write_q <= 1'b0;
      s3_drop_q <= 1'b0;
      s3_cmd_q <= 1'b0;
      s3_cmd_error_q <= 1'b0;
      s3_slot_upd_q <= 1'b0;
      s3_slot_load_q <= 1'b0;
      s3_slot_kill_q <= 1'b0;
      s3_unreserve_q <= 1'b0;
      s3_relist_q <= 1'b0;
      s3_push_q <= 1'b0;
      s3_demote_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
      s3_write_q <= s2_valid_q && s2_write;
      s3_drop_q <= s2_valid_q && s2_drop;
      s3_cmd_q <= s2_valid_q && s2_cmd;
      s3_cmd_error_q <= s2_valid_q && s2_cmd_error;
      s3_slot_upd_q <= s2_valid_q && s2_slot_upd;
      s3_slot_load_q <= s2_valid_q && s2_slot_load;
      s3_slot_kill_q <= s2_valid_q && s2_slot_kill;
      s3_unreserve_q <= s2_valid_q && s2_unreserve;
      s3_relist_q <= s2_valid_q && s2_relist;
      s3_push_q <= s2_valid_q && s2_push;
      s3_demote_q <= s2_valid_q && s2_demote;
    end
  end

  always_ff @(posedge clk) begin
    s3_op_q <= s2_op_q;
    s3_entry_q <= s2_new;
  end

  // S3: WRITE BACK
  logic [BankW-1:0] s3_bank;
  logic [RowW-1:0] s3_row;
  logic [WbufDepth-1:0] s3_wb_match;
  logic [$clog2(WbufDepth)-1:0] s3_wb_index;
  logic [OffsetW-1:0] s3_remaining;

  assign s3_bank = bank_of_flow(s3_op_q.flow);
  assign s3_row = s3_op_q.flow[FlowW-1:BankW];
  assign s3_remaining = s3_entry_q.demand - s3_entry_q.received;

  always_comb begin
    s3_wb_index = '0;
    for (int e = WbufDepth - 1; e >= 0; e--) begin
      if (!wb_valid_q[s3_bank][e]) s3_wb_index = ($clog2(WbufDepth))'(e);
    end
    for (int e = 0; e < WbufDepth; e++) begin
      s3_wb_match[e] = wb_valid_q[s3_bank][e] && (wb_row_q[s3_bank][e] == s3_row);
      if (s3_wb_match[e]) s3_wb_index = ($clog2(WbufDepth))'(e);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_valid_q <= '0;
    end else begin
      for (int b = 0; b < Banks; b++) begin
        if (drain[b]) wb_valid_q[b][drain_index[b]] <= 1'b0;
      end
      // A write that meets the drain of its own entry keeps the entry valid
      // with the newer data.
      if (s3_write_q) wb_valid_q[s3_bank][s3_wb_index] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (s3_write_q) begin
      wb_row_q[s3_bank][s3_wb_index]  <= s3_row;
      wb_data_q[s3_bank][s3_wb_index] <= s3_entry_q;
    end
  end

  assign relist_push = s3_relist_q;

  // Command completion and drops
  always_comb begin
    rx_cmd_done_o  = s3_cmd_q;
    rx_cmd_error_o = s3_cmd_q && s3_cmd_error_q;
  end

  // S3 -> S4
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_valid_q  <= 1'b0;
      s4_push_q   <= 1'b0;
      s4_demote_q <= 1'b0;
    end else begin
      s4_valid_q  <= s3_valid_q;

      s4_push_q   <= s3_push_q;
      s4_demote_q <= s3_demote_q;
    end
  end

  always_ff @(posedge clk) begin
    s4_op_q <= s3_op_q;
    s4_entry_q <= s3_entry_q;
    s4_bucket_q <= floor_log2(s3_remaining);
  end

  // S4: BUCKET LISTS AND DEMOTION
  // Each operation either pushes its flow or, as a promotion, pops it.
  logic s4_pop;
  logic [NumClassesMax-1:0] class_any;
  logic [NumClassesMax-1:0][BucketW-1:0] class_best;
  logic [NumClassesMax-1:0][FlowW-1:0] class_head;
  logic pop_done;
  logic [ClassW-1:0] pop_done_cls;

  assign s4_pop = s4_valid_q && (s4_op_q.kind == OpPromote);

  rcc_grant_buckets #(
      .NumFlows  (NumFlows),
      .NumBuckets(NumBuckets)
  ) u_buckets (
      .clk           (clk),
      .rst_n         (rst_n),
      .push_i        (s4_push_q),
      .pop_i         (s4_pop),
      .cls_i         (s4_pop ? s4_op_q.cls : s4_entry_q.cls),
      .bucket_i      (s4_pop ? s4_op_q.bucket : s4_bucket_q),
      .flow_i        (s4_op_q.flow),
      .class_any_o   (class_any),
      .class_best_o  (class_best),
      .class_head_o  (class_head),
      .pop_done_o    (pop_done),
      .pop_done_cls_o(pop_done_cls)
  );

  // Worst live sender per class, highest slot index on a tie
  logic [NumClassesMax-1:0] worst_valid_q;
  logic [NumClassesMax-1:0][SlotIdxW-1:0] worst_index_q;
  logic [NumClassesMax-1:0][BucketW-1:0] worst_bucket_q;
  logic [NumSlots-1:0] demote_cand;

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      demote_cand[s] = slot_valid_q[s] && !slot_demoted_q[s] && slot_rem_nz_q[s] &&
          (slot_fresh_q[s] == '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      worst_valid_q <= '0;
    end else begin
      for (int c = 0; c < NumClassesMax; c++) begin
        worst_valid_q[c] <= (demote_cand[c*PerClass+:PerClass] != '0);
      end
    end
  end

  logic [NumSlots-1:0] worst_wins;

  always_comb begin
    for (int c = 0; c < NumClassesMax; c++) begin
      for (int i = 0; i < PerClass; i++) begin
        worst_wins[c*PerClass+i] = demote_cand[c*PerClass+i];
        for (int j = 0; j < PerClass; j++) begin
          if (j < i && demote_cand[c*PerClass+j] &&
              slot_bucket_q[c*PerClass+i] < slot_bucket_q[c*PerClass+j]) begin
            worst_wins[c*PerClass+i] = 1'b0;
          end
          if (j > i && demote_cand[c*PerClass+j] &&
              slot_bucket_q[c*PerClass+i] <= slot_bucket_q[c*PerClass+j]) begin
            worst_wins[c*PerClass+i] = 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < NumClassesMax; c++) begin
      for (int i = 0; i < PerClass; i++) begin
        if (worst_wins[c*PerClass+i]) begin
          worst_index_q[c]  <= SlotIdxW'(i);
          worst_bucket_q[c] <= slot_bucket_q[c*PerClass+i];
        end
      end
    end
  end

  logic s4_class_full;
  logic s4_demote;
  logic [SlotW-1:0] s4_demote_slot;

  assign s4_class_full = ((slot_valid_q[s4_entry_q.cls*PerClass+:PerClass] |
                           slot_reserved_q[s4_entry_q.cls*PerClass+:PerClass]) == '1);
  assign s4_demote_slot = slot_num(s4_entry_q.cls, worst_index_q[s4_entry_q.cls]);
  assign s4_demote = s4_demote_q && s4_class_full && worst_valid_q[s4_entry_q.cls] &&
      (s4_bucket_q < worst_bucket_q[s4_entry_q.cls]);

  // PROMOTION CANDIDATES
  logic [NumClassesMax-1:0] class_free_any;
  logic [NumClassesMax-1:0][SlotIdxW-1:0] class_free_index;

  always_comb begin
    for (int c = 0; c < NumClassesMax; c++) begin
      class_free_any[c]   = 1'b0;
      class_free_index[c] = '0;
      for (int i = PerClass - 1; i >= 0; i--) begin
        if (!slot_valid_q[c*PerClass+i] && !slot_reserved_q[c*PerClass+i]) begin
          class_free_any[c]   = 1'b1;
          class_free_index[c] = SlotIdxW'(i);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      promote_busy_q <= '0;
      cand_valid_q   <= '0;
      promote_rr_q   <= '0;
    end else begin
      for (int c = 0; c < NumClassesMax; c++) begin
        cand_valid_q[c] <= class_free_any[c] && class_any[c];
      end
      // A class stays busy one cycle past its head update, so the next
      // candidate is taken from the updated head.
      if (issue_promote) begin
        promote_busy_q[promote_cls] <= 1'b1;
        promote_rr_q <= promote_cls + 1'b1;
      end
      if (pop_done) promote_busy_q[pop_done_cls] <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < NumClassesMax; c++) begin
      cand_bucket_q[c] <= class_best[c];
      cand_flow_q[c]   <= class_head[c];
      cand_bank_q[c]   <= bank_of_flow(class_head[c]);
      cand_slot_q[c]   <= class_free_index[c];
    end
  end

  // SLOT RELEASE
  logic [NumSlots-1:0] release_cand;
  logic release_any;
  logic [SlotW-1:0] release_slot;

  always_comb begin
    release_cand = slot_free_req_q & slot_valid_q;
    release_any  = (release_cand != '0) && !release_full;
    release_slot = '0;
    for (int s = NumSlots - 1; s >= 0; s--) begin
      if (release_cand[s]) release_slot = SlotW'(s);
    end
    release_push = release_any;
    release_data.flow = slot_flow_q[release_slot];
    release_data.gen = slot_gen_q[release_slot];
    release_data.cls = ClassW'(release_slot >> SlotIdxW);
    release_data.slot = SlotIdxW'(release_slot);
    release_data.writeoff = slot_expire_q[release_slot];
  end

  // SLOT UPDATES
  // Every slot tests the commit and the pipeline's update against its own
  // state, so no update path reads through the 64-way slot multiplexer.
  logic [SlotW-1:0] upd_slot;
  logic [SlotW-1:0] load_slot;
  logic [NumSlots-1:0] upd_match;
  logic [NumSlots-1:0] upd_hit;
  logic [NumSlots-1:0] upd_advance;
  logic [NumSlots-1:0] commit_hit;
  logic [NumSlots-1:0][OffsetW-1:0] next_granted;
  logic kill_match;
  logic received_beyond_end;
  logic [NumSlots-1:0] kill_next;
  logic [NumSlots-1:0] expire_set;

  assign upd_slot = slot_num(s3_entry_q.cls, s3_entry_q.slot);
  assign load_slot = slot_num(s3_op_q.cls, s3_op_q.slot);
  assign received_beyond_end = seq_gt(s3_entry_q.received, grant_end_i);

  // granted_end rises to the largest of its value, the commit and the
  // update's received_end, tested pairwise in parallel.
  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      logic end_ahead;
      logic received_ahead;
      logic commit_in;
      logic received_wins;
      upd_match[s] = (upd_slot == SlotW'(s)) && slot_valid_q[s] &&
          (slot_flow_q[s] == s3_op_q.flow) && (slot_gen_q[s] == s3_entry_q.gen);
      upd_hit[s] = s3_slot_upd_q && upd_match[s];
      upd_advance[s] = (s3_entry_q.received != slot_received_q[s]);
      commit_hit[s] = grant_valid_i && (grant_slot_i == SlotW'(s)) && slot_valid_q[s];
      commit_in = grant_valid_i && (grant_slot_i == SlotW'(s));
      end_ahead = commit_in && seq_gt(grant_end_i, slot_granted_q[s]);
      received_ahead = upd_hit[s] && seq_gt(s3_entry_q.received, slot_granted_q[s]);
      received_wins = commit_in ? (upd_hit[s] && received_beyond_end) : received_ahead;
      if (!end_ahead && !received_ahead) next_granted[s] = slot_granted_q[s];
      else if (!received_wins) next_granted[s] = grant_end_i;
      else next_granted[s] = s3_entry_q.received;
    end
  end

  assign kill_match = upd_match[upd_slot];

  always_comb begin
    kill_next = '0;
    if (s3_slot_kill_q && kill_match) kill_next[upd_slot] = 1'b1;
    if (release_any) kill_next[release_slot] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= '0;
      slot_reserved_q <= '0;
      slot_demoted_q <= '0;
      slot_expire_q <= '0;
      slot_fresh_q <= '0;
      slot_kill_o <= '0;
    end else begin
      for (int s = 0; s < NumSlots; s++) begin
        slot_fresh_q[s] <= {slot_fresh_q[s][0], 1'b0};
        if (expire_set[s]) slot_expire_q[s] <= 1'b1;
      end

      for (int s = 0; s < NumSlots; s++) begin
        if (commit_hit[s] || (upd_hit[s] && upd_advance[s])) slot_expire_q[s] <= 1'b0;
      end

      if (s4_demote && slot_valid_q[s4_demote_slot]) slot_demoted_q[s4_demote_slot] <= 1'b1;

      if (issue_promote) begin
        slot_reserved_q[slot_num(promote_cls, cand_slot_q[promote_cls])] <= 1'b1;
      end

      if (s3_unreserve_q) slot_reserved_q[load_slot] <= 1'b0;

      if (s3_slot_load_q) begin
        slot_reserved_q[load_slot] <= 1'b0;
        slot_valid_q[load_slot] <= 1'b1;
        slot_demoted_q[load_slot] <= 1'b0;
        slot_expire_q[load_slot] <= 1'b0;
        slot_fresh_q[load_slot] <= 2'b11;
      end

      if (s3_slot_kill_q && kill_match) begin
        slot_valid_q[upd_slot]  <= 1'b0;
        slot_expire_q[upd_slot] <= 1'b0;
      end

      if (release_any) begin
        slot_valid_q[release_slot]  <= 1'b0;
        slot_expire_q[release_slot] <= 1'b0;
      end

      slot_kill_o <= kill_next;
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < NumSlots; s++) begin
      if (commit_hit[s] || upd_hit[s]) slot_granted_q[s] <= next_granted[s];
      if (commit_hit[s] || (upd_hit[s] && upd_advance[s])) slot_activity_q[s] <= now_stamp;
      if (upd_hit[s]) begin
        slot_demand_q[s]   <= s3_entry_q.demand;
        slot_received_q[s] <= s3_entry_q.received;
      end
    end

    if (s3_slot_load_q) begin
      slot_flow_q[load_slot] <= s3_op_q.flow;
      slot_gen_q[load_slot] <= s3_entry_q.gen;
      slot_demand_q[load_slot] <= s3_entry_q.demand;
      slot_received_q[load_slot] <= s3_entry_q.received;
      slot_granted_q[load_slot] <= s3_entry_q.received;
      slot_activity_q[load_slot] <= now_stamp;
    end
  end

  // Derived values
  // One subtract gives both the remaining and its sign. A difference of 2^31
  // or more is demand behind granted_end and leaves nothing remaining.
  logic [NumSlots-1:0][OffsetW-1:0] slot_ahead;

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      slot_ahead[s] = slot_demand_q[s] - slot_granted_q[s];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_rem_nz_q   <= '0;
      slot_out_nz_q   <= '0;
      slot_limit_ok_q <= '0;
      slot_free_req_q <= '0;
    end else begin
      for (int s = 0; s < NumSlots; s++) begin
        slot_rem_nz_q[s] <= (slot_demand_q[s] != slot_granted_q[s]) && !slot_ahead[s][OffsetW-1];
        slot_out_nz_q[s] <= (slot_granted_q[s] != slot_received_q[s]);
        slot_limit_ok_q[s] <= slot_out_q[s] < rx_cls_cfg_i[s/PerClass].grant_limit;
        slot_free_req_q[s] <= slot_valid_q[s] && (slot_fresh_q[s] == '0) &&
            (slot_expire_q[s] || (!slot_out_nz_q[s] && (slot_demoted_q[s] || !slot_rem_nz_q[s])));
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < NumSlots; s++) begin
      slot_rem_q[s] <= slot_ahead[s][OffsetW-1] ? '0 : slot_ahead[s];
      slot_out_q[s] <= slot_granted_q[s] - slot_received_q[s];
      slot_gnt_snap_q[s] <= slot_granted_q[s];
      slot_bucket_q[s] <= floor_log2(slot_rem_q[s]);
    end
  end

  // GRANT TIMEOUT SCAN
  // One slot per cycle. The elapsed time is formed a cycle ahead of its test,
  // for the time of the test, so the extra stage moves only the scan's phase.
  // A timeout found for an activity time that has moved on since the scan
  // read it is discarded.
  logic [SlotW-1:0] scan_index_q;
  logic t1_valid_q;
  logic [SlotW-1:0] t1_index_q;
  logic [StampW-1:0] t1_activity_q;
  logic [StampW-1:0] t1_timeout_q;
  logic t2_valid_q;
  logic [SlotW-1:0] t2_index_q;
  logic [StampW-1:0] t2_activity_q;
  logic [StampW-1:0] t2_elapsed_q;
  logic [StampW-1:0] t2_timeout_q;
  logic t3_expire_q;
  logic [SlotW-1:0] t3_index_q;
  logic [StampW-1:0] t3_activity_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_index_q <= '0;
      t1_valid_q   <= 1'b0;
      t2_valid_q   <= 1'b0;
      t3_expire_q  <= 1'b0;
    end else begin
      scan_index_q <= scan_index_q + 1'b1;
      t1_valid_q <= slot_valid_q[scan_index_q] && slot_out_nz_q[scan_index_q] &&
          (slot_fresh_q[scan_index_q] == '0);
      t2_valid_q <= t1_valid_q;
      t3_expire_q <= t2_valid_q && (t2_elapsed_q >= t2_timeout_q);
    end
  end

  always_ff @(posedge clk) begin
    t1_index_q <= scan_index_q;
    t1_activity_q <= slot_activity_q[scan_index_q];
    t1_timeout_q <= rx_cls_cfg_i[scan_index_q>>SlotIdxW].grant_timeout;
    t2_index_q <= t1_index_q;
    t2_activity_q <= t1_activity_q;
    t2_elapsed_q <= (now_after - t1_activity_q) & StampMask;
    t2_timeout_q <= t1_timeout_q;
    t3_index_q <= t2_index_q;
    t3_activity_q <= t2_activity_q;
  end

  always_comb begin
    expire_set = '0;
    if (t3_expire_q && slot_valid_q[t3_index_q] &&
        slot_activity_q[t3_index_q] == t3_activity_q) begin
      expire_set[t3_index_q] = 1'b1;
    end
  end

  // STATISTICS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writeoff_valid_o <= 1'b0;
      drop_valid_o <= 1'b0;
    end else begin
      writeoff_valid_o <= release_any && slot_expire_q[release_slot];
      drop_valid_o <= s3_drop_q;
    end
  end

  always_ff @(posedge clk) begin
    writeoff_bytes_o <= slot_out_q[release_slot];
  end

  // SLOT VIEW
  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      slot_live_o[s] = slot_valid_q[s] && !slot_demoted_q[s];
      slot_grantable_o[s] = slot_valid_q[s] && !slot_demoted_q[s] && (slot_fresh_q[s] == '0) &&
          slot_rem_nz_q[s] && slot_limit_ok_q[s];
      slot_remaining_o[s] = slot_rem_q[s];
      slot_granted_o[s] = slot_gnt_snap_q[s];
      slot_flow_o[s] = FlowIdW'(slot_flow_q[s]);
      slot_gen_o[s] = slot_gen_q[s];
    end
  end

  logic unused_sched;
  assign unused_sched = ^{now_i[TimeW-1:StampW], relist_count, release_count, rx_evt_i.flow,
                          s4_op_q.gen, s4_op_q.offset, s4_op_q.slot, s4_op_q.writeoff,
                          s4_entry_q.valid, s4_entry_q.gen_known};

  // ASSERTIONS
`ifndef SYNTHESIS
  // The relist queue takes at most one entry per class in promotion.
  a_relist_room :
  assert property (@(posedge clk) disable iff (!rst_n) relist_push |-> !relist_full)
  else $error("rcc_grant_sched: relist queue overflow");

  a_rx_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rx_valid_i && !rx_ready_o |=> rx_valid_i &&
                   $stable(
      rx_evt_i
  ))
  else $error("rcc_grant_sched: receive event changed while waiting");

  a_wbuf_room :
  assert property (@(posedge clk) disable iff (!rst_n) s3_write_q |->
                   (s3_wb_match != '0) || !(&wb_valid_q[s3_bank]))
  else $error("rcc_grant_sched: write buffer overflow");

  // Every class keeps at most PerClass senders with unreceived grants: only
  // slots receive grants, and a slot leaves only with nothing outstanding or
  // written off.
  for (genvar c = 0; c < NumClassesMax; c++) begin : g_class_checks
    a_slots_per_class :
    assert property (@(posedge clk) disable iff (!rst_n) $countones(
        slot_valid_q[c*PerClass+:PerClass]
    ) <= PerClass)
    else $error("rcc_grant_sched: class %0d above its slots", c);
  end

  logic [NumSlots-1:0] load_duplicate;

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      load_duplicate[s] = s3_slot_load_q && slot_valid_q[s] && (slot_flow_q[s] == s3_op_q.flow);
    end
  end

  a_slot_flow_unique :
  assert property (@(posedge clk) disable iff (!rst_n) load_duplicate == '0)
  else $error("rcc_grant_sched: flow loaded into a second slot");

  a_grant_within_demand :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid_i &&
                   slot_valid_q[grant_slot_i] |-> !seq_gt(
      grant_end_i, slot_demand_q[grant_slot_i]
  ))
  else $error("rcc_grant_sched: grant beyond demand");

  a_load_into_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) s3_slot_load_q |->
                   slot_reserved_q[load_slot] && !slot_valid_q[load_slot])
  else $error("rcc_grant_sched: promotion into a slot not reserved");
`endif

endmodule
