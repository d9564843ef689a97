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
  // A failure leaves the feedback pipeline 6 cycles after the sample slot
  // of its own RTO check, so behind a run of checks every later cycle can
  // carry a sample. At most 6 failures then wait, and 8 entries cover them.
  localparam int unsigned FailQueueDepth = 8;
  localparam logic [RowAddrW-1:0] LastDest = RowAddrW'(NumDests - 1);

  // Request to response, in cycles: request register, table read 2, then
  // two compute stages and the answer from the last of them
  localparam int unsigned ChooseLatency = PathChooseLatency;

  if (Cfg.num_paths != NumPaths) begin : g_paths_check
    $error("rcc_path_sel: the path table is built for %0d paths", NumPaths);
  end
  if (NumDests != (1 << RowAddrW)) begin : g_dests_check
    $error("rcc_path_sel: num_dests %0d must be a power of two", NumDests);
  end

  // TYPES
  typedef rcc_path_entry_t [NumPaths-1:0] row_t;
  typedef rcc_path_choice_t [NumPaths-1:0] choice_row_t;

  typedef struct packed {
    logic [RowAddrW-1:0] dest;
    logic [PathW-1:0]    path;
  } fail_t;

  localparam rcc_path_entry_t ResetEntry = '{ewma: '0, up: 1'b1, count: '0};
  localparam row_t ResetRow = {NumPaths{ResetEntry}};
  localparam rcc_path_choice_t ResetChoiceEntry = '{ewma: '0, up: 1'b1};
  localparam choice_row_t ResetChoiceRow = {NumPaths{ResetChoiceEntry}};

  function automatic choice_row_t choice_of(row_t row);
    choice_row_t result;
    for (int p = 0; p < NumPaths; p++) begin
      result[p].ewma = row[p].ewma;
      result[p].up   = row[p].up;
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
  fail_t                                           fail_in;
  fail_t                                           fail_head;
  logic                                            fail_full;
  logic                                            fail_empty;
  logic             [$clog2(FailQueueDepth+1)-1:0] fail_count;
  logic                                            fail_direct;
  logic                                            fail_push;
  logic                                            fail_pop;
  logic                                            probe_slot_free;
  logic                                            probe_head_valid;
  probe_ack_t                                      probe_head;
  logic                                            probe_take;
  rcc_path_update_t                                slot;
  logic                                            slot_valid;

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
      slot.kind   = PathOpSample;
      slot.dest   = sample_dest_i;
      slot.path   = sample_path_i;
      slot.qdepth = sample_qdepth_i;
      slot.ack    = sample_ack_i;
    end else if (fail_pop) begin
      slot.kind = PathOpFail;
      slot.dest = DestIdW'(fail_head.dest);
      slot.path = fail_head.path;
    end else if (fail_direct) begin
      slot.kind = PathOpFail;
      slot.dest = DestIdW'(fail_in.dest);
      slot.path = fail_in.path;
    end else begin
      slot.kind = PathOpProbe;
      slot.dest = probe_head.dest;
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
  logic             [NumDests-1:0] update_newest_q;
  logic             [NumDests-1:0] choice_newest_q;
  logic                            update_write_copy;
  logic                            choose_read;
  logic                            choice_write_copy;
  row_t                            update_rdata      [2];
  choice_row_t                     choice_rdata      [2];

  // Row write from the update pipeline (U3), and the one of the next cycle
  logic                            write_valid;
  logic             [RowAddrW-1:0] write_dest;
  row_t                            write_row;
  logic                            u2_valid;
  logic             [RowAddrW-1:0] u2_dest;

  // REQUEST REGISTERS
  // Both requests are registered with the copy that holds their row. The
  // copy bit written in the same cycle is taken over the stored one.
  logic                            read_valid_q;
  rcc_path_update_t                read_slot_q;
  logic                            read_copy_q;
  logic                            read_copy;
  logic                            choose_read_q;
  logic             [RowAddrW-1:0] choose_dest_q;
  logic             [   PathW-1:0] choose_cur_q;
  logic                            choose_spray_q;
  logic                            choose_gap_q;
  logic                            choose_copy_q;
  logic                            choose_copy;
  logic             [RowAddrW-1:0] choose_dest;
  logic             [RowAddrW-1:0] slot_dest;

  assign update_write_copy = read_valid_q ? !read_copy_q : 1'b1;
  assign choose_read       = choose_valid_i && table_ready;
  assign choice_write_copy = choose_read_q ? !choose_copy_q : 1'b1;
  assign choose_dest       = choose_dest_i[RowAddrW-1:0];
  assign slot_dest         = slot.dest[RowAddrW-1:0];

  always_comb begin
    if (write_valid && (write_dest == slot_dest)) begin
      read_copy = update_write_copy;
    end else begin
      read_copy = update_newest_q[slot_dest];
    end
    if (write_valid && (write_dest == choose_dest)) begin
      choose_copy = choice_write_copy;
    end else begin
      choose_copy = choice_newest_q[choose_dest];
    end
  end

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
    read_copy_q    <= read_copy;
    choose_dest_q  <= choose_dest;
    choose_cur_q   <= choose_cur_i;
    choose_spray_q <= choose_policy_i == PolicySpray;
    choose_gap_q   <= choose_gap_i;
    choose_copy_q  <= choose_copy;
  end

  // TABLE PINS
  // Address, request and write enable of every copy are set a cycle ahead
  // from the requests, the next write (U2) and the next init row, so the
  // macro pins are driven straight from flops.
  logic                init_next;
  logic [RowAddrW-1:0] init_row_next;
  logic                update_write_copy_next;
  logic                choice_write_copy_next;

  assign init_next              = init_active_q && (init_row_q != LastDest);
  assign init_row_next          = init_row_q + RowAddrW'(1);
  assign update_write_copy_next = slot_valid ? !read_copy : 1'b1;
  assign choice_write_copy_next = choose_read ? !choose_copy : 1'b1;

  for (genvar k = 0; k < 2; k++) begin : g_copy
    logic                       update_rd_next;
    logic                       update_wr_next;
    logic                       update_wr_q;
    logic                       update_req_q;
    logic                       update_we_q;
    logic        [RowAddrW-1:0] update_addr_q;
    row_t                       update_wdata;
    logic                       choice_rd_next;
    logic                       choice_wr_next;
    logic                       choice_wr_q;
    logic                       choice_req_q;
    logic                       choice_we_q;
    logic        [RowAddrW-1:0] choice_addr_q;
    choice_row_t                choice_wdata;

    assign update_rd_next = slot_valid && (read_copy == 1'(k));
    assign update_wr_next = init_next || (u2_valid && (update_write_copy_next == 1'(k)));
    assign choice_rd_next = choose_read && (choose_copy == 1'(k));
    assign choice_wr_next = init_next || (u2_valid && (choice_write_copy_next == 1'(k)));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        update_wr_q   <= 1'b1;
        update_req_q  <= 1'b1;
        update_we_q   <= 1'b1;
        update_addr_q <= '0;
        choice_wr_q   <= 1'b1;
        choice_req_q  <= 1'b1;
        choice_we_q   <= 1'b1;
        choice_addr_q <= '0;
      end else begin
        update_wr_q   <= update_wr_next;
        update_req_q  <= update_rd_next || update_wr_next;
        update_we_q   <= !update_rd_next;
        update_addr_q <= update_rd_next ? slot_dest : (init_next ? init_row_next : u2_dest);
        choice_wr_q   <= choice_wr_next;
        choice_req_q  <= choice_rd_next || choice_wr_next;
        choice_we_q   <= !choice_rd_next;
        choice_addr_q <= choice_rd_next ? choose_dest : (init_next ? init_row_next : u2_dest);
      end
    end

    assign update_wdata = init_active_q ? ResetRow : write_row;
    assign choice_wdata = init_active_q ? ResetChoiceRow : choice_of(write_row);

    rcc_ram_sp #(
        .Depth(NumDests),
        .Width($bits(row_t))
    ) u_update_ram (
        .clk    (clk),
        .req_i  (update_req_q),
        .we_i   (update_we_q),
        .addr_i (update_addr_q),
        .wdata_i(update_wdata),
        .rdata_o(update_rdata[k])
    );

    rcc_ram_sp #(
        .Depth(NumDests),
        .Width($bits(choice_row_t))
    ) u_choice_ram (
        .clk    (clk),
        .req_i  (choice_req_q),
        .we_i   (choice_we_q),
        .addr_i (choice_addr_q),
        .wdata_i(choice_wdata),
        .rdata_o(choice_rdata[k])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_newest_q <= '0;
      choice_newest_q <= '0;
    end else if (write_valid) begin
      update_newest_q[write_dest] <= update_write_copy;
      choice_newest_q[write_dest] <= choice_write_copy;
    end
  end

  // UPDATE PIPELINE
  logic                u4_valid;
  logic [RowAddrW-1:0] u4_dest;
  row_t                u4_row;
  row_t                u5_row;
  logic                change_valid;
  logic [NumPaths-1:0] change_down;

  rcc_path_update #(
      .Cfg     (Cfg),
      .entry_t (rcc_path_entry_t),
      .update_t(rcc_path_update_t)
  ) u_update (
      .clk             (clk),
      .rst_n           (rst_n),
      .ewma_shift_i    (glb_cfg_i.ewma_shift),
      .fail_threshold_i(glb_cfg_i.fail_threshold),
      .read_valid_i    (read_valid_q),
      .read_slot_i     (read_slot_q),
      .read_copy_i     (read_copy_q),
      .read_data_i     (update_rdata),
      .write_valid_o   (write_valid),
      .write_dest_o    (write_dest),
      .write_row_o     (write_row),
      .u2_valid_o      (u2_valid),
      .u2_dest_o       (u2_dest),
      .u4_valid_o      (u4_valid),
      .u4_dest_o       (u4_dest),
      .u4_row_o        (u4_row),
      .u5_row_o        (u5_row),
      .change_valid_o  (change_valid),
      .change_down_o   (change_down),
      .path_fail_o     (path_fail_o),
      .path_fail_path_o(path_fail_path_o)
  );

  // FAILED-PATH PROBES
  rcc_path_probe #(
      .Cfg(Cfg)
  ) u_probe (
      .clk              (clk),
      .rst_n            (rst_n),
      .now_i            (now_i),
      .probe_interval_i (glb_cfg_i.probe_interval),
      .init_done_o      (probe_init_done),
      .change_valid_i   (change_valid),
      .change_dest_i    (write_dest),
      .change_down_i    (change_down),
      .probe_dec_valid_o(probe_dec_valid_o),
      .probe_dec_ready_i(probe_dec_ready_i),
      .probe_dec_dest_o (probe_dec_dest_o),
      .probe_dec_path_o (probe_dec_path_o)
  );

  // CHOICE PIPELINE
  rcc_path_choose #(
      .Cfg     (Cfg),
      .entry_t (rcc_path_entry_t),
      .choice_t(rcc_path_choice_t)
  ) u_choose (
      .clk           (clk),
      .rst_n         (rst_n),
      .hysteresis_i  (glb_cfg_i.hysteresis),
      .read_valid_i  (choose_read_q),
      .read_dest_i   (choose_dest_q),
      .read_cur_i    (choose_cur_q),
      .read_spray_i  (choose_spray_q),
      .read_gap_i    (choose_gap_q),
      .read_copy_i   (choose_copy_q),
      .read_data_i   (choice_rdata),
      .u2_valid_i    (u2_valid),
      .u2_dest_i     (u2_dest),
      .u3_valid_i    (write_valid),
      .u3_dest_i     (write_dest),
      .u3_row_i      (write_row),
      .u4_valid_i    (u4_valid),
      .u4_dest_i     (u4_dest),
      .u4_row_i      (u4_row),
      .u5_row_i      (u5_row),
      .choose_valid_o(choose_valid_o),
      .choose_path_o (choose_path_o),
      .choose_none_o (choose_none_o)
  );

  // Registers used by the transmit pipeline, and the queue count
  logic unused_inputs;
  assign unused_inputs = ^{
    glb_cfg_i.flowlet_gap, glb_cfg_i.unreach_retry, glb_cfg_i.mtu, fail_count
  };

  // ASSERTIONS
`ifndef SYNTHESIS
  a_choose_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
                   choose_read |-> ##ChooseLatency choose_valid_o)
  else $error("rcc_path_sel: choice response missing");

  a_choose_no_extra :
  assert property (@(posedge clk) disable iff (!rst_n) choose_valid_o |-> $past(
      choose_read, ChooseLatency
  ))
  else $error("rcc_path_sel: choice response without a request");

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

  a_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {choose_valid_i, sample_valid_i, fail_valid_i, probe_valid_i, probe_dec_ready_i}
  ))
  else $error("rcc_path_sel: unknown valid or ready");
  // A copy is never read and written in one cycle, and every pin matches
  // what the requests of this cycle ask for
  logic [1:0] update_rd_q;  // copy of the update table read in this cycle
  logic [1:0] choice_rd_q;  // copy of the choice table read in this cycle

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_rd_q <= '0;
      choice_rd_q <= '0;
    end else begin
      update_rd_q <= {slot_valid && read_copy, slot_valid && !read_copy};
      choice_rd_q <= {choose_read && choose_copy, choose_read && !choose_copy};
    end
  end

  for (genvar k = 0; k < 2; k++) begin : g_copy_check
    a_copy_one_access :
    assert property (@(posedge clk) disable iff (!rst_n)
                     !(update_rd_q[k] && g_copy[k].update_wr_q) &&
                     !(choice_rd_q[k] && g_copy[k].choice_wr_q))
    else $error("rcc_path_sel: copy %0d read and written at once", k);

    a_update_pins :
    assert property (@(posedge clk) disable iff (!rst_n)
                     (g_copy[k].update_wr_q ==
                      (init_active_q || (write_valid && (update_write_copy == 1'(k))))) &&
                     (!(update_rd_q[k] || g_copy[k].update_wr_q) ||
                      (g_copy[k].update_addr_q == (update_rd_q[k] ? read_slot_q.dest[RowAddrW-1:0] :
                       (init_active_q ? init_row_q : write_dest)))))
    else $error("rcc_path_sel: update table pins of copy %0d out of step", k);

    a_choice_pins :
    assert property (@(posedge clk) disable iff (!rst_n)
                     (g_copy[k].choice_wr_q ==
                      (init_active_q || (write_valid && (choice_write_copy == 1'(k))))) &&
                     (!(choice_rd_q[k] || g_copy[k].choice_wr_q) ||
                      (g_copy[k].choice_addr_q == (choice_rd_q[k] ? choose_dest_q :
                       (init_active_q ? init_row_q : write_dest)))))
    else $error("rcc_path_sel: choice table pins of copy %0d out of step", k);

    a_request_pins :
    assert property (@(posedge clk) disable iff (!rst_n)
                     (g_copy[k].update_req_q == (update_rd_q[k] || g_copy[k].update_wr_q)) &&
                     (g_copy[k].update_we_q == !update_rd_q[k]) &&
                     (g_copy[k].choice_req_q == (choice_rd_q[k] || g_copy[k].choice_wr_q)) &&
                     (g_copy[k].choice_we_q == !choice_rd_q[k]))
    else $error("rcc_path_sel: table request pins of copy %0d out of step", k);
  end
`endif

endmodule
