// Path selector: per-destination path table, path choice, failures and probes.
module rcc_path_sel
  import rcc_pkg::*;
#(
    parameter rcc_cfg_t Cfg = RccCfgFull,
    parameter type glb_cfg_t = rcc_glb_cfg_t,
    parameter type probe_ack_t = rcc_probe_ack_t
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  glb_cfg_t                  glb_cfg_i,
    input  logic        [  TimeW-1:0] now_i,
    output logic                      init_done_o,
    // Choice requests from the transmit pipeline
    input  logic                      choose_valid_i,
    input  logic        [DestIdW-1:0] choose_dest_i,
    input  logic        [  PathW-1:0] choose_cur_i,
    input  rcc_policy_e               choose_policy_i,
    input  logic                      choose_gap_i,
    output logic                      choose_valid_o,
    output logic        [  PathW-1:0] choose_path_o,
    output logic                      choose_none_o,
    // Depth samples from accepted ACK and NACK events
    input  logic                      sample_valid_i,
    input  logic        [DestIdW-1:0] sample_dest_i,
    input  logic        [  PathW-1:0] sample_path_i,
    input  logic        [ DepthW-1:0] sample_qdepth_i,
    input  logic                      sample_ack_i,
    // Failures from RTO checks
    input  logic                      fail_valid_i,
    input  logic        [DestIdW-1:0] fail_dest_i,
    input  logic        [  PathW-1:0] fail_path_i,
    // PROBE_ACK events from ingress
    input  logic                      probe_valid_i,
    output logic                      probe_ready_o,
    input  probe_ack_t                probe_i,
    // Probe decisions to the transmit arbiter
    output logic                      probe_dec_valid_o,
    input  logic                      probe_dec_ready_i,
    output logic        [DestIdW-1:0] probe_dec_dest_o,
    output logic        [  PathW-1:0] probe_dec_path_o,
    // Statistics
    output logic                      path_fail_o,
    output logic        [  PathW-1:0] path_fail_path_o
);

  // PARAMETERS
  localparam int unsigned NumDests = Cfg.num_dests;
  localparam int unsigned NumPaths = NumPathsMax;
  localparam int unsigned RowAddrW = $clog2(NumDests);
  localparam int unsigned EwmaW = 20;  // Q16.4 depth
  localparam int unsigned FailCountW = 4;
  localparam int unsigned PathCountW = $clog2(NumPaths + 1);
  localparam int unsigned FailQueueDepth = 4;
  localparam int unsigned LfsrW = 16;
  localparam logic [LfsrW-1:0] LfsrSeed = 16'd1;
  localparam logic [RowAddrW-1:0] LastDest = RowAddrW'(NumDests - 1);

  // Request to response, in cycles: request register, table read 2, then
  // three compute stages
  localparam int unsigned ChooseLatency = PathChooseLatency;

  if (Cfg.num_paths != NumPaths) begin : g_paths_check
    $error("rcc_path_sel: the path table is built for %0d paths", NumPaths);
  end
  if (NumDests != (1 << RowAddrW)) begin : g_dests_check
    $error("rcc_path_sel: num_dests %0d must be a power of two", NumDests);
  end

  // TYPES
  typedef struct packed {
    logic [EwmaW-1:0]      ewma;
    logic                  up;
    logic [FailCountW-1:0] count;
  } entry_t;

  typedef struct packed {
    logic [EwmaW-1:0] ewma;
    logic             up;
  } choice_entry_t;

  typedef entry_t [NumPaths-1:0] row_t;
  typedef choice_entry_t [NumPaths-1:0] choice_row_t;

  typedef enum logic [1:0] {
    OpSample = 2'd0,
    OpFail   = 2'd1,
    OpProbe  = 2'd2
  } op_kind_e;

  typedef struct packed {
    op_kind_e            kind;
    logic [RowAddrW-1:0] dest;
    logic [PathW-1:0]    path;
    logic [DepthW-1:0]   qdepth;
    logic                ack;
  } update_t;

  typedef struct packed {
    logic [RowAddrW-1:0] dest;
    logic [PathW-1:0]    path;
  } fail_t;

  typedef enum logic [2:0] {
    CaseKeep,
    CaseNone,
    CaseSingle,
    CaseCurUp,
    CaseCurDown
  } choice_case_e;

  localparam entry_t ResetEntry = '{ewma: '0, up: 1'b1, count: '0};
  localparam row_t ResetRow = {NumPaths{ResetEntry}};
  localparam choice_entry_t ResetChoiceEntry = '{ewma: '0, up: 1'b1};
  localparam choice_row_t ResetChoiceRow = {NumPaths{ResetChoiceEntry}};

  function automatic choice_row_t choice_of(row_t row);
    choice_row_t result;
    for (int p = 0; p < NumPaths; p++) begin
      result[p].ewma = row[p].ewma;
      result[p].up   = row[p].up;
    end
    return result;
  endfunction

  // New EWMA: ewma + sign(d) x (|d| >> shift) with d = 16 x qdepth - ewma,
  // computed as an arithmetic shift rounded toward zero.
  function automatic logic [EwmaW-1:0] ewma_step(logic [EwmaW-1:0] ewma, logic [DepthW-1:0] qdepth,
                                                 logic [3:0] shift);
    logic signed [EwmaW:0] diff;
    logic signed [EwmaW:0] step;
    logic        [EwmaW:0] low_mask;
    logic                  round_up;
    diff     = $signed({1'b0, qdepth, 4'b0000}) - $signed({1'b0, ewma});
    step     = diff >>> shift;
    low_mask = ~({(EwmaW + 1) {1'b1}} << shift);
    round_up = diff[EwmaW] && ((diff & low_mask) != '0);
    return EwmaW'(ewma + step + {{EwmaW{1'b0}}, round_up});
  endfunction

  function automatic logic [PathW-1:0] encode_path(logic [NumPaths-1:0] onehot);
    logic [PathW-1:0] result;
    result = '0;
    for (int p = 0; p < NumPaths; p++) begin
      if (onehot[p]) begin
        result = result | PathW'(p);
      end
    end
    return result;
  endfunction

  function automatic logic [EwmaW-1:0] pick_ewma(logic [NumPaths-1:0][EwmaW-1:0] ewma,
                                                 logic [NumPaths-1:0] onehot);
    logic [EwmaW-1:0] result;
    result = '0;
    for (int p = 0; p < NumPaths; p++) begin
      result = result | (ewma[p] & {EwmaW{onehot[p]}});
    end
    return result;
  endfunction

  // INIT
  // Every copy of every row is written with the reset entry before the
  // first request.
  logic                init_active_q;
  logic [RowAddrW-1:0] init_row_q;
  logic                table_ready;
  logic                probe_init_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_active_q <= 1'b1;
      init_row_q    <= '0;
    end else if (init_active_q) begin
      init_row_q <= init_row_q + RowAddrW'(1);
      if (init_row_q == LastDest) begin
        init_active_q <= 1'b0;
      end
    end
  end

  assign table_ready = !init_active_q;
  assign init_done_o = table_ready && probe_init_done;

  // UPDATE SLOT
  // One table update per cycle. A sample always takes the slot, a failure
  // that meets a sample waits in a short queue, and a probe ack waits in its
  // skid buffer until the slot is free.
  fail_t                                     fail_in;
  fail_t                                     fail_head;
  logic                                      fail_full;
  logic                                      fail_empty;
  logic       [$clog2(FailQueueDepth+1)-1:0] fail_count;
  logic                                      fail_direct;
  logic                                      fail_push;
  logic                                      fail_pop;
  logic                                      probe_slot_free;
  logic                                      probe_head_valid;
  probe_ack_t                                probe_head;
  logic                                      probe_take;
  update_t                                   slot;
  logic                                      slot_valid;

  assign fail_in.dest    = fail_dest_i[RowAddrW-1:0];
  assign fail_in.path    = fail_path_i;
  assign fail_direct     = table_ready && fail_valid_i && !sample_valid_i && fail_empty;
  assign fail_push       = fail_valid_i && !fail_direct;
  assign fail_pop        = table_ready && !sample_valid_i && !fail_empty;
  assign probe_slot_free = table_ready && !sample_valid_i && !fail_valid_i && fail_empty;
  assign probe_take      = probe_head_valid && probe_slot_free;

  rcc_fifo #(
      .T    (fail_t),
      .Depth(FailQueueDepth)
  ) u_fail_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .push_i (fail_push),
      .data_i (fail_in),
      .full_o (fail_full),
      .pop_i  (fail_pop),
      .data_o (fail_head),
      .empty_o(fail_empty),
      .count_o(fail_count)
  );

  rcc_axis_skid #(
      .T(probe_ack_t)
  ) u_probe_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .s_valid_i(probe_valid_i),
      .s_ready_o(probe_ready_o),
      .s_data_i (probe_i),
      .m_valid_o(probe_head_valid),
      .m_ready_i(probe_slot_free),
      .m_data_o (probe_head)
  );

  always_comb begin
    slot = '0;
    if (sample_valid_i) begin
      slot.kind   = OpSample;
      slot.dest   = sample_dest_i[RowAddrW-1:0];
      slot.path   = sample_path_i;
      slot.qdepth = sample_qdepth_i;
      slot.ack    = sample_ack_i;
    end else if (fail_pop) begin
      slot.kind = OpFail;
      slot.dest = fail_head.dest;
      slot.path = fail_head.path;
    end else if (fail_direct) begin
      slot.kind = OpFail;
      slot.dest = fail_in.dest;
      slot.path = fail_in.path;
    end else begin
      slot.kind = OpProbe;
      slot.dest = probe_head.dest[RowAddrW-1:0];
      slot.path = probe_head.path;
    end
  end

  assign slot_valid = table_ready && (sample_valid_i || fail_pop || fail_direct || probe_take);

  // PATH TABLE
  // Two tables, each held twice. The update table (EWMA, up bit, failure
  // count) serves the read-modify-write of the update slot and the choice
  // table (EWMA, up bit) serves choices. A single-port copy cannot read and
  // write in one cycle, so every row write goes to the copy that is not
  // being read, and a bit per destination in flops records which copy holds
  // the newest row.
  logic        [NumDests-1:0] update_newest_q;
  logic        [NumDests-1:0] choice_newest_q;
  logic                       update_write_copy;
  logic                       choose_read;
  logic                       choice_write_copy;
  row_t                       update_rdata      [2];
  choice_row_t                choice_rdata      [2];

  // Write stage (U3) of the update pipeline, declared here for the ports
  logic                       u3_valid_q;
  logic        [RowAddrW-1:0] u3_dest_q;
  row_t                       u3_row_q;

  // REQUEST REGISTERS
  // Both requests are registered with the copy that holds their row, so
  // the table pins are driven from flops. The copy bit written in the same
  // cycle is taken over the stored one.
  logic                       read_valid_q;
  update_t                    read_slot_q;
  logic                       read_copy_q;
  logic                       choose_read_q;
  logic        [RowAddrW-1:0] choose_dest_q;
  logic        [   PathW-1:0] choose_cur_q;
  logic                       choose_spray_q;
  logic                       choose_gap_q;
  logic                       choose_copy_q;
  logic        [RowAddrW-1:0] choose_dest;

  assign update_write_copy = read_valid_q ? !read_copy_q : 1'b1;
  assign choose_read       = choose_valid_i && table_ready;
  assign choice_write_copy = choose_read_q ? !choose_copy_q : 1'b1;
  assign choose_dest       = choose_dest_i[RowAddrW-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q  <= 1'b0;
      choose_read_q <= 1'b0;
    end else begin
      read_valid_q  <= slot_valid;
      choose_read_q <= choose_read;
    end
  end

  always_ff @(posedge clk) begin
    read_slot_q    <= slot;
    choose_dest_q  <= choose_dest;
    choose_cur_q   <= choose_cur_i;
    choose_spray_q <= choose_policy_i == PolicySpray;
    choose_gap_q   <= choose_gap_i;
    if (u3_valid_q && (u3_dest_q == slot.dest)) begin
      read_copy_q <= update_write_copy;
    end else begin
      read_copy_q <= update_newest_q[slot.dest];
    end
    if (u3_valid_q && (u3_dest_q == choose_dest)) begin
      choose_copy_q <= choice_write_copy;
    end else begin
      choose_copy_q <= choice_newest_q[choose_dest];
    end
  end

  for (genvar k = 0; k < 2; k++) begin : g_copy
    logic                       update_rd;
    logic                       update_wr;
    logic        [RowAddrW-1:0] update_addr;
    row_t                       update_wdata;
    logic                       choice_rd;
    logic                       choice_wr;
    logic        [RowAddrW-1:0] choice_addr;
    choice_row_t                choice_wdata;

    assign update_rd = read_valid_q && (read_copy_q == 1'(k));
    assign update_wr = init_active_q || (u3_valid_q && (update_write_copy == 1'(k)));
    assign update_addr = update_rd ? read_slot_q.dest : (init_active_q ? init_row_q : u3_dest_q);
    assign update_wdata = init_active_q ? ResetRow : u3_row_q;

    assign choice_rd = choose_read_q && (choose_copy_q == 1'(k));
    assign choice_wr = init_active_q || (u3_valid_q && (choice_write_copy == 1'(k)));
    assign choice_addr  = choice_rd ? choose_dest_q :
        (init_active_q ? init_row_q : u3_dest_q);
    assign choice_wdata = init_active_q ? ResetChoiceRow : choice_of(u3_row_q);

    rcc_ram_sp #(
        .Depth(NumDests),
        .Width($bits(row_t))
    ) u_update_ram (
        .clk    (clk),
        .req_i  (update_rd || update_wr),
        .we_i   (!update_rd),
        .addr_i (update_addr),
        .wdata_i(update_wdata),
        .rdata_o(update_rdata[k])
    );

    rcc_ram_sp #(
        .Depth(NumDests),
        .Width($bits(choice_row_t))
    ) u_choice_ram (
        .clk    (clk),
        .req_i  (choice_rd || choice_wr),
        .we_i   (!choice_rd),
        .addr_i (choice_addr),
        .wdata_i(choice_wdata),
        .rdata_o(choice_rdata[k])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_newest_q <= '0;
      choice_newest_q <= '0;
    end else if (u3_valid_q) begin
      update_newest_q[u3_dest_q] <= update_write_copy;
      choice_newest_q[u3_dest_q] <= choice_write_copy;
    end
  end

  // UPDATE PIPELINE
  // U0 reads the row, U2 applies the update to the newest row and U3 writes
  // it to both tables. A read does not see the writes of the three cycles
  // after it, so U2 and the choice pipeline take the row from U3, U4 or U5
  // when one of them holds the same destination. Back-to-back updates of one
  // entry chain through U3 in one cycle, which makes the EWMA step (subtract,
  // shift, add) the longest path of the unit.
  logic                   u1_valid_q;
  update_t                u1_q;
  logic                   u1_copy_q;
  logic                   u2_valid_q;
  update_t                u2_q;
  logic                   u2_copy_q;
  logic    [         2:0] u2_fwd_q;  // newest row is in U3, U4, U5
  logic                   u4_valid_q;
  logic    [RowAddrW-1:0] u4_dest_q;
  row_t                   u4_row_q;
  row_t                   u5_row_q;
  logic                   u3_up_changed_q;
  logic                   u3_went_down_q;
  logic    [   PathW-1:0] u3_path_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      u1_valid_q <= 1'b0;
      u2_valid_q <= 1'b0;
      u3_valid_q <= 1'b0;
      u4_valid_q <= 1'b0;
    end else begin
      u1_valid_q <= read_valid_q;
      u2_valid_q <= u1_valid_q;
      u3_valid_q <= u2_valid_q;
      u4_valid_q <= u3_valid_q;
    end
  end

  // U1: forward selects for U2
  always_ff @(posedge clk) begin
    u1_q <= read_slot_q;
    u1_copy_q <= read_copy_q;
    u2_q <= u1_q;
    u2_copy_q <= u1_copy_q;
    u2_fwd_q <= {
      u4_valid_q && (u4_dest_q == u1_q.dest),
      u3_valid_q && (u3_dest_q == u1_q.dest),
      u2_valid_q && (u2_q.dest == u1_q.dest)
    };
  end

  // U2: apply the update
  row_t                    u2_src_row;
  entry_t                  u2_old;
  entry_t                  u2_new;
  row_t                    u2_new_row;
  logic   [FailCountW-1:0] u2_count_inc;
  logic                    u2_reach;
  logic                    u2_went_down;
  logic                    u2_up_changed;

  always_comb begin
    if (u2_fwd_q[0]) begin
      u2_src_row = u3_row_q;
    end else if (u2_fwd_q[1]) begin
      u2_src_row = u4_row_q;
    end else if (u2_fwd_q[2]) begin
      u2_src_row = u5_row_q;
    end else begin
      u2_src_row = update_rdata[u2_copy_q];
    end

    u2_old        = u2_src_row[u2_q.path];
    u2_new        = u2_old;
    u2_count_inc  = (u2_old.count == '1) ? u2_old.count : u2_old.count + FailCountW'(1);
    u2_reach      = u2_count_inc >= glb_cfg_i.fail_threshold;
    u2_went_down  = 1'b0;
    u2_up_changed = 1'b0;

    unique case (u2_q.kind)
      OpSample: begin
        u2_new.ewma = ewma_step(u2_old.ewma, u2_q.qdepth, glb_cfg_i.ewma_shift);
        if (u2_q.ack) begin
          u2_new.count = '0;
        end
      end
      OpFail: begin
        u2_new.count  = u2_count_inc;
        u2_went_down  = u2_old.up && u2_reach;
        u2_up_changed = u2_went_down;
        if (u2_reach) begin
          u2_new.up = 1'b0;
        end
      end
      default: begin
        u2_new.up     = 1'b1;
        u2_new.count  = '0;
        u2_up_changed = !u2_old.up;
      end
    endcase

    u2_new_row            = u2_src_row;
    u2_new_row[u2_q.path] = u2_new;
  end

  // U3 to U5: write stage and forwarding history
  always_ff @(posedge clk) begin
    u3_dest_q       <= u2_q.dest;
    u3_row_q        <= u2_new_row;
    u3_path_q       <= u2_q.path;
    u3_went_down_q  <= u2_valid_q && u2_went_down;
    u3_up_changed_q <= u2_valid_q && u2_up_changed;
    u4_dest_q       <= u3_dest_q;
    u4_row_q        <= u3_row_q;
    u5_row_q        <= u4_row_q;
  end

  assign path_fail_o      = u3_valid_q && u3_went_down_q;
  assign path_fail_path_o = u3_path_q;

  // FAILED-PATH PROBES
  logic [NumPaths-1:0] u3_down;

  always_comb begin
    for (int p = 0; p < NumPaths; p++) begin
      u3_down[p] = !u3_row_q[p].up;
    end
  end

  rcc_path_probe #(
      .Cfg(Cfg)
  ) u_probe (
      .clk              (clk),
      .rst_n            (rst_n),
      .now_i            (now_i),
      .probe_interval_i (glb_cfg_i.probe_interval),
      .init_done_o      (probe_init_done),
      .change_valid_i   (u3_valid_q && u3_up_changed_q),
      .change_dest_i    (u3_dest_q),
      .change_down_i    (u3_down),
      .probe_dec_valid_o(probe_dec_valid_o),
      .probe_dec_ready_i(probe_dec_ready_i),
      .probe_dec_dest_o (probe_dec_dest_o),
      .probe_dec_path_o (probe_dec_path_o)
  );

  // CHOICE PIPELINE
  // C0 reads the choice row. C2 merges forwarded rows, counts the up paths
  // and steps the LFSR, so the LFSR advances once per choice in request
  // order. C3 finds the candidate paths and C4 compares their EWMAs.
  logic                c1_valid_q;
  logic [RowAddrW-1:0] c1_dest_q;
  logic [   PathW-1:0] c1_cur_q;
  logic                c1_spray_q;
  logic                c1_gap_q;
  logic                c1_copy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c1_valid_q <= 1'b0;
    end else begin
      c1_valid_q <= choose_read_q;
    end
  end

  always_ff @(posedge clk) begin
    c1_dest_q  <= choose_dest_q;
    c1_cur_q   <= choose_cur_q;
    c1_spray_q <= choose_spray_q;
    c1_gap_q   <= choose_gap_q;
    c1_copy_q  <= choose_copy_q;
  end

  // C2
  logic                                         c2_valid_q;
  logic        [     PathW-1:0]                 c2_cur_q;
  logic                                         c2_spray_q;
  logic                                         c2_gap_q;
  logic                                         c2_copy_q;
  logic        [           2:0]                 c2_fwd_q;
  choice_row_t                                  c2_row;
  logic        [  NumPaths-1:0]                 c2_up;
  logic        [  NumPaths-1:0][     EwmaW-1:0] c2_ewma;
  logic        [  NumPaths-1:0][PathCountW-1:0] c2_pre;  // up paths below each path
  logic        [PathCountW-1:0]                 c2_n;
  logic                                         c2_choosing;
  logic        [    NumPaths:0][PathCountW-1:0] c2_low_table;  // (r[7:0] x m) >> 8
  logic        [  NumPaths-1:0][PathCountW-1:0] c2_high_table;  // (r[15:8] x m) >> 8
  logic        [     LfsrW-1:0]                 lfsr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c2_valid_q <= 1'b0;
    end else begin
      c2_valid_q <= c1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    c2_cur_q <= c1_cur_q;
    c2_spray_q <= c1_spray_q;
    c2_gap_q <= c1_gap_q;
    c2_copy_q <= c1_copy_q;
    c2_fwd_q <= {
      u4_valid_q && (u4_dest_q == c1_dest_q),
      u3_valid_q && (u3_dest_q == c1_dest_q),
      u2_valid_q && (u2_q.dest == c1_dest_q)
    };
  end

  always_comb begin
    if (c2_fwd_q[0]) begin
      c2_row = choice_of(u3_row_q);
    end else if (c2_fwd_q[1]) begin
      c2_row = choice_of(u4_row_q);
    end else if (c2_fwd_q[2]) begin
      c2_row = choice_of(u5_row_q);
    end else begin
      c2_row = choice_rdata[c2_copy_q];
    end

    for (int p = 0; p < NumPaths; p++) begin
      c2_up[p]   = c2_row[p].up;
      c2_ewma[p] = c2_row[p].ewma;
    end
    for (int p = 0; p < NumPaths; p++) begin
      c2_pre[p] = PathCountW'($countones(c2_up & ((NumPaths'(1) << p) - NumPaths'(1))));
    end
    c2_n        = PathCountW'($countones(c2_up));
    c2_choosing = c2_spray_q || c2_gap_q || !c2_up[c2_cur_q];

    for (int m = 0; m <= NumPaths; m++) begin
      c2_low_table[m] = PathCountW'((16'(lfsr_q[7:0]) * 16'(m)) >> 8);
    end
    for (int m = 0; m < NumPaths; m++) begin
      c2_high_table[m] = PathCountW'((16'(lfsr_q[15:8]) * 16'(m)) >> 8);
    end
  end

  // One step per real choice
  rcc_lfsr #(
      .Width(LfsrW),
      .Seed (LfsrSeed)
  ) u_lfsr (
      .clk    (clk),
      .rst_n  (rst_n),
      .en_i   (c2_valid_q && c2_choosing),
      .value_o(lfsr_q)
  );

  // C3
  logic                                          c3_valid_q;
  logic                                          c3_choosing_q;
  logic         [     PathW-1:0]                 c3_cur_q;
  logic         [  NumPaths-1:0]                 c3_up_q;
  logic         [  NumPaths-1:0][     EwmaW-1:0] c3_ewma_q;
  logic         [  NumPaths-1:0][PathCountW-1:0] c3_pre_q;
  logic         [PathCountW-1:0]                 c3_n_q;
  logic         [    NumPaths:0][PathCountW-1:0] c3_low_table_q;
  logic         [  NumPaths-1:0][PathCountW-1:0] c3_high_table_q;
  logic         [     EwmaW-1:0]                 c3_ewma_cur_q;
  logic         [PathCountW-1:0]                 c3_n_less;
  logic         [PathCountW-1:0]                 c3_k;
  logic         [PathCountW-1:0]                 c3_i;
  logic         [PathCountW-1:0]                 c3_offset;
  logic         [PathCountW-1:0]                 c3_sum;
  logic         [PathCountW-1:0]                 c3_j;
  logic         [  NumPaths-1:0]                 c3_sel_b;
  logic         [  NumPaths-1:0]                 c3_sel_i;
  logic         [  NumPaths-1:0]                 c3_sel_j;
  choice_case_e                                  c3_case;
  logic signed  [       EwmaW:0]                 c3_limit;  // ewma[c] - HYSTERESIS

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c3_valid_q <= 1'b0;
    end else begin
      c3_valid_q <= c2_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    c3_choosing_q   <= c2_choosing;
    c3_cur_q        <= c2_cur_q;
    c3_up_q         <= c2_up;
    c3_ewma_q       <= c2_ewma;
    c3_pre_q        <= c2_pre;
    c3_n_q          <= c2_n;
    c3_low_table_q  <= c2_low_table;
    c3_high_table_q <= c2_high_table;
    c3_ewma_cur_q   <= c2_ewma[c2_cur_q];
  end

  always_comb begin
    c3_n_less = (c3_n_q == '0) ? '0 : c3_n_q - PathCountW'(1);
    c3_k      = c3_low_table_q[c3_n_less];
    c3_i      = c3_low_table_q[c3_n_q];
    c3_offset = c3_high_table_q[c3_n_less[PathW-1:0]];
    c3_sum    = c3_i + PathCountW'(1) + c3_offset;
    c3_j      = (c3_sum >= c3_n_q) ? c3_sum - c3_n_q : c3_sum;

    for (int p = 0; p < NumPaths; p++) begin
      if (PathW'(p) < c3_cur_q) begin
        c3_sel_b[p] = c3_up_q[p] && (c3_pre_q[p] == c3_k);
      end else begin
        c3_sel_b[p] = c3_up_q[p] && (PathW'(p) != c3_cur_q) &&
            (c3_pre_q[p] == c3_k + PathCountW'(1));
      end
      c3_sel_i[p] = c3_up_q[p] && (c3_pre_q[p] == c3_i);
      c3_sel_j[p] = c3_up_q[p] && (c3_pre_q[p] == c3_j);
    end

    if (!c3_choosing_q) begin
      c3_case = CaseKeep;
    end else if (c3_n_q == '0) begin
      c3_case = CaseNone;
    end else if (c3_n_q == PathCountW'(1)) begin
      c3_case = CaseSingle;
    end else if (c3_up_q[c3_cur_q]) begin
      c3_case = CaseCurUp;
    end else begin
      c3_case = CaseCurDown;
    end

    c3_limit = $signed({1'b0, c3_ewma_cur_q}) - $signed({1'b0, glb_cfg_i.hysteresis});
  end

  // C4
  logic                                   c4_valid_q;
  choice_case_e                           c4_case_q;
  logic         [   PathW-1:0]            c4_cur_q;
  logic         [NumPaths-1:0]            c4_up_q;
  logic         [NumPaths-1:0][EwmaW-1:0] c4_ewma_q;
  logic         [NumPaths-1:0]            c4_sel_b_q;
  logic         [NumPaths-1:0]            c4_sel_i_q;
  logic         [NumPaths-1:0]            c4_sel_j_q;
  logic signed  [     EwmaW:0]            c4_limit_q;
  logic         [   EwmaW-1:0]            c4_ewma_b;
  logic         [   EwmaW-1:0]            c4_ewma_i;
  logic         [   EwmaW-1:0]            c4_ewma_j;
  logic                                   c4_switch;
  logic         [   PathW-1:0]            c4_path;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c4_valid_q <= 1'b0;
    end else begin
      c4_valid_q <= c3_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    c4_case_q  <= c3_case;
    c4_cur_q   <= c3_cur_q;
    c4_up_q    <= c3_up_q;
    c4_ewma_q  <= c3_ewma_q;
    c4_sel_b_q <= c3_sel_b;
    c4_sel_i_q <= c3_sel_i;
    c4_sel_j_q <= c3_sel_j;
    c4_limit_q <= c3_limit;
  end

  always_comb begin
    c4_ewma_b = pick_ewma(c4_ewma_q, c4_sel_b_q);
    c4_ewma_i = pick_ewma(c4_ewma_q, c4_sel_i_q);
    c4_ewma_j = pick_ewma(c4_ewma_q, c4_sel_j_q);
    c4_switch = !c4_limit_q[EwmaW] && ({1'b0, c4_ewma_b} < c4_limit_q);

    unique case (c4_case_q)
      CaseSingle: c4_path = encode_path(c4_sel_i_q);
      CaseCurUp: c4_path = c4_switch ? encode_path(c4_sel_b_q) : c4_cur_q;
      CaseCurDown:
      c4_path = (c4_ewma_j < c4_ewma_i) ? encode_path(c4_sel_j_q) : encode_path(c4_sel_i_q);
      default: c4_path = c4_cur_q;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      choose_valid_o <= 1'b0;
      choose_path_o  <= '0;
      choose_none_o  <= 1'b0;
    end else begin
      choose_valid_o <= c4_valid_q;
      choose_path_o  <= c4_path;
      choose_none_o  <= c4_valid_q && (c4_case_q == CaseNone);
    end
  end

  // Registers used by the transmit pipeline, and the queue count
  logic unused_inputs;
  assign unused_inputs = ^{
    glb_cfg_i.flowlet_gap, glb_cfg_i.unreach_retry, glb_cfg_i.mtu, fail_count
  };

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [NumPaths-1:0] out_up_q;  // up paths of the row the last choice used

  always_ff @(posedge clk) begin
    out_up_q <= c4_up_q;
  end

  a_choose_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
                   choose_read |-> ##ChooseLatency choose_valid_o)
  else $error("rcc_path_sel: choice response missing");

  a_choose_no_extra :
  assert property (@(posedge clk) disable iff (!rst_n) choose_valid_o |-> $past(
      choose_read, ChooseLatency
  ))
  else $error("rcc_path_sel: choice response without a request");

  a_choose_up :
  assert property (@(posedge clk) disable iff (!rst_n)
                   choose_valid_o && !choose_none_o |-> out_up_q[choose_path_o])
  else $error("rcc_path_sel: chose path %0d, which is down", choose_path_o);

  a_none_all_down :
  assert property (@(posedge clk) disable iff (!rst_n)
                   choose_valid_o && choose_none_o |-> out_up_q == '0)
  else $error("rcc_path_sel: no path reported while a path is up");

  a_choose_policy :
  assert property (@(posedge clk) disable iff (!rst_n) choose_valid_i |->
                   (choose_policy_i == PolicySpray || choose_policy_i == PolicyFlowlet))
  else $error("rcc_path_sel: choice request with policy %0d", choose_policy_i);

  a_requests_after_init :
  assert property (@(posedge clk) disable iff (!rst_n)
                   choose_valid_i || sample_valid_i || fail_valid_i |-> init_done_o)
  else $error("rcc_path_sel: request before init done");

  a_dest_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (!choose_valid_i || 32'(choose_dest_i) < NumDests) &&
                   (!sample_valid_i || 32'(sample_dest_i) < NumDests) &&
                   (!fail_valid_i || 32'(fail_dest_i) < NumDests) &&
                   (!probe_valid_i || 32'(probe_i.dest) < NumDests))
  else $error("rcc_path_sel: destination beyond num_dests");

  a_fail_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) fail_push |-> !fail_full)
  else $error("rcc_path_sel: failure queue overflow");

  a_probe_ack_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   probe_valid_i && !probe_ready_o |=> probe_valid_i && $stable(
      probe_i
  ))
  else $error("rcc_path_sel: probe ack withdrawn before its transfer");

  a_one_hot_b :
  assert property (@(posedge clk) disable iff (!rst_n)
                   c4_valid_q && c4_case_q == CaseCurUp |-> $onehot(
      c4_sel_b_q
  ))
  else $error("rcc_path_sel: candidate path not unique");

  a_one_hot_ij :
  assert property (@(posedge clk) disable iff (!rst_n)
                   c4_valid_q && (c4_case_q == CaseCurDown || c4_case_q == CaseSingle)
                   |-> $onehot(
      c4_sel_i_q
  ) && (c4_case_q == CaseSingle || $onehot(
      c4_sel_j_q
  )))
  else $error("rcc_path_sel: candidate paths not unique");

  a_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {choose_valid_i, sample_valid_i, fail_valid_i, probe_valid_i, probe_dec_ready_i}
  ))
  else $error("rcc_path_sel: unknown valid or ready");
`endif

endmodule
