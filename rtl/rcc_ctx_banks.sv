// Context banks: FB and TX tables in single-port RAMs, their write buffers and read ports.
module rcc_ctx_banks
  import rcc_pkg::*;
#(
    parameter rcc_cfg_t Cfg = RccCfgFull,
    parameter type fb_ctx_t = rcc_fb_ctx_t,
    parameter type tx_ctx_t = rcc_tx_ctx_t,
    parameter int unsigned PinW = 4,
    parameter int unsigned RoomW = $clog2(Cfg.fb_wbuf_depth + 1),
    parameter int unsigned HoldCycles = 9  // stage 1 to the FB write of an event
) (
    input  logic clk,
    input  logic rst_n,
    output logic init_done_o,

    // Feedback read, at issue
    input  logic                              fb_rd_valid_i,
    input  logic    [ FlowIdW-1:0]            fb_rd_flow_i,
    input  logic    [CtxBanks-1:0]            fb_rd_bank_i,        // one-hot
    output logic    [CtxBanks-1:0]            bank_block_o,
    output logic    [CtxBanks-1:0]            drain_hold_o,
    output logic    [CtxBanks-1:0][RoomW-1:0] fb_room_o,
    output logic                              fb_rd_data_valid_o,
    output fb_ctx_t                           fb_rd_fb_o,
    output tx_ctx_t                           fb_rd_tx_o,

    // Stage 1 of the feedback pipeline: whether the event's flow already
    // has an older event in flight
    input logic               room_valid_i,
    input logic [FlowIdW-1:0] room_flow_i,
    input logic               room_older_i,

    // FB write stage: every event, with whether it writes, and the cycles
    // until the youngest younger event of its flow writes
    input logic                  fb_wr_valid_i,
    input logic                  fb_wr_write_i,
    input logic    [FlowIdW-1:0] fb_wr_flow_i,
    input fb_ctx_t               fb_wr_data_i,
    input logic    [   PinW-1:0] fb_wr_pin_i,

    // Transmit read
    input  logic                  tx_rd_valid_i,
    input  logic    [FlowIdW-1:0] tx_rd_flow_i,
    output logic                  tx_rd_data_valid_o,
    output fb_ctx_t               tx_rd_fb_o,
    output tx_ctx_t               tx_rd_tx_o,

    // Transmit write
    input  logic                        tx_wr_valid_i,
    input  logic    [ FlowIdW-1:0]      tx_wr_flow_i,
    input  tx_ctx_t                     tx_wr_data_i,
    output logic    [CtxBanks-1:0][2:0] tx_wbuf_free_o
);

  // SIZES
  localparam int unsigned Rows = Cfg.num_flows / CtxBanks;
  localparam int unsigned RowW = $clog2(Rows);
  localparam int unsigned WbufDepth = Cfg.wbuf_depth;
  localparam int unsigned FbDepth = Cfg.fb_wbuf_depth;
  localparam int unsigned CountW = $clog2(WbufDepth + 1);
  localparam int unsigned FbCountW = $clog2(FbDepth + 1);
  localparam int unsigned FbDrainLevel = 4;  // buffered FB writes that hold off transmit reads
  localparam int unsigned FreeW = 3;

  // Read request to data, which every read port takes from the RAM data
  // flops, so the RAM's latency is the transmit read latency
  localparam int unsigned StageData = TxReadLatency;

  localparam int unsigned NumPorts = 2;
  localparam int unsigned PortTx = 0;
  localparam int unsigned PortFb = 1;

  if (Rows < 2 || Rows * CtxBanks != Cfg.num_flows) begin : g_rows_check
    $error(
        "rcc_ctx_banks: num_flows must be a multiple of %0d and at least %0d",
        CtxBanks,
        2 * CtxBanks
    );
  end
  if (WbufDepth < 2 || WbufDepth >= (1 << FreeW)) begin : g_wbuf_check
    $error("rcc_ctx_banks: wbuf_depth %0d does not fit the free-entry port", WbufDepth);
  end
  if (FbDepth < HoldCycles + 2) begin : g_fb_room_check
    $error("rcc_ctx_banks: fb_wbuf_depth %0d does not cover the pipeline to the FB write", FbDepth);
  end
  if (HoldCycles >= (1 << PinW)) begin : g_pin_check
    $error("rcc_ctx_banks: pin count does not fit PinW");
  end

  typedef logic [RowW-1:0] row_t;

  function automatic row_t row_of(logic [FlowIdW-1:0] flow);
    return row_t'(flow >> CtxBankW);
  endfunction

  // INIT
  logic init_active_q;
  row_t init_row_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_active_q <= 1'b1;
      init_row_q    <= '0;
    end else if (init_active_q) begin
      init_row_q <= init_row_q + row_t'(1);
      if (init_row_q == row_t'(Rows - 1)) begin
        init_active_q <= 1'b0;
      end
    end
  end

  assign init_done_o = !init_active_q;

  // REQUESTS
  // Requests before init ends are ignored.
  logic                             tx_rd_fire;
  logic                             fb_rd_fire;
  logic                             tx_wr_fire;
  logic [CtxBankW-1:0]              tx_rd_bank;
  logic [CtxBankW-1:0]              fb_rd_bank;
  logic [CtxBankW-1:0]              tx_wr_bank;
  logic [NumPorts-1:0]              rd_fire;
  logic [NumPorts-1:0][FlowIdW-1:0] rd_flow;

  assign tx_rd_fire = tx_rd_valid_i && init_done_o;
  assign fb_rd_fire = fb_rd_valid_i && init_done_o;
  assign tx_wr_fire = tx_wr_valid_i && init_done_o;
  assign tx_rd_bank = bank_of(tx_rd_flow_i);
  assign fb_rd_bank = bank_of(fb_rd_flow_i);
  assign tx_wr_bank = bank_of(tx_wr_flow_i);

  row_t tx_rd_row;
  row_t fb_rd_row;

  assign tx_rd_row = row_of(tx_rd_flow_i);
  assign fb_rd_row = row_of(fb_rd_flow_i);

  assign rd_fire[PortTx] = tx_rd_fire;
  assign rd_flow[PortTx] = tx_rd_flow_i;
  assign rd_fire[PortFb] = fb_rd_fire;
  assign rd_flow[PortFb] = fb_rd_flow_i;

  // FB WRITE
  logic                fb_wr_fire;
  logic [CtxBankW-1:0] fb_wr_bank;
  logic                fb_wr_younger;

  assign fb_wr_fire    = fb_wr_valid_i && fb_wr_write_i;
  assign fb_wr_bank    = bank_of(fb_wr_flow_i);
  assign fb_wr_younger = fb_wr_pin_i != '0;

  // WRITE-BUFFER ROOM
  // An event of a flow that already holds room, by an older event in flight
  // or a buffered write, gives back the room it took at issue. A buffered
  // write that it found stays pinned until it has written.
  logic [CtxBanks-1:0] fb_follow;
  logic [CtxBanks-1:0] fb_hold;
  logic [CtxBanks-1:0] fb_push_hit;
  logic [CtxBankW-1:0] room_bank;

  assign room_bank = bank_of(room_flow_i);

  // BANKS
  logic    [CtxBanks-1:0]               bank_tx_rd;
  logic    [CtxBanks-1:0]               bank_fb_rd;
  logic    [CtxBanks-1:0]               bank_read;
  logic    [CtxBanks-1:0]               fb_drain;
  logic    [CtxBanks-1:0]               tx_drain;
  logic    [CtxBanks-1:0]               fb_full;
  logic    [CtxBanks-1:0][FbCountW-1:0] fb_resv_q;  // in flight plus buffered
  logic    [CtxBanks-1:0]               fb_search_hit;
  fb_ctx_t [CtxBanks-1:0]               fb_search_data;
  logic    [CtxBanks-1:0]               tx_search_hit;
  tx_ctx_t [CtxBanks-1:0]               tx_search_data;
  fb_ctx_t [CtxBanks-1:0]               fb_rdata;
  tx_ctx_t [CtxBanks-1:0]               tx_rdata;

  for (genvar bank = 0; bank < CtxBanks; bank++) begin : g_bank
    row_t                   read_row;
    row_t                   search_row_q;
    logic                   fb_empty;
    logic                   fb_head_pinned;
    logic                   fb_drainable;
    row_t                   fb_head_row;
    fb_ctx_t                fb_head_data;
    logic    [FbCountW-1:0] fb_count;
    logic                   tx_empty;
    logic                   tx_push_hit;  // TX writes do not coalesce
    logic                   tx_head_pinned;
    logic                   unused_tx_pins;
    row_t                   tx_head_row;
    tx_ctx_t                tx_head_data;
    logic    [  CountW-1:0] tx_count;
    logic                   fb_ram_req;
    logic                   fb_ram_we;
    row_t                   fb_ram_addr;
    fb_ctx_t                fb_ram_wdata;
    logic                   tx_ram_req;
    logic                   tx_ram_we;
    row_t                   tx_ram_addr;
    tx_ctx_t                tx_ram_wdata;
    logic                   fb_issue;
    logic                   fb_release;
    logic                   fb_idle_drain;
    logic    [FbCountW-1:0] fb_resv_base;
    logic    [FbCountW-1:0] fb_resv_read;
    logic    [FbCountW-1:0] fb_resv_drain;
    row_t                   fb_base_addr;
    row_t                   tx_base_addr;

    assign bank_tx_rd[bank] = tx_rd_fire && (tx_rd_bank == CtxBankW'(bank));
    assign bank_fb_rd[bank] = fb_rd_fire && fb_rd_bank_i[bank];
    assign bank_read[bank]  = bank_tx_rd[bank] || bank_fb_rd[bank];
    assign read_row         = bank_tx_rd[bank] ? tx_rd_row : fb_rd_row;

    // Write buffers drain in cycles without a read. Pinned FB entries wait,
    // and so does every FB entry while an event in stage 1 is about to pin
    // one.
    assign fb_drainable     = !fb_empty && !fb_head_pinned && !fb_hold[bank];
    assign fb_drain[bank]   = init_done_o && !bank_read[bank] && fb_drainable;
    assign tx_drain[bank]   = init_done_o && !bank_read[bank] && !tx_empty;

    rcc_ctx_wbuf #(
        .Depth   (FbDepth),
        .RowW    (RowW),
        .data_t  (fb_ctx_t),
        .Coalesce(1'b1),
        .PinW    (PinW)
    ) u_fb_wbuf (
        .clk                (clk),
        .rst_n              (rst_n),
        .push_i             (fb_wr_fire && (fb_wr_bank == CtxBankW'(bank))),
        .push_row_i         (row_of(fb_wr_flow_i)),
        .push_data_i        (fb_wr_data_i),
        .push_pin_i         (fb_wr_pin_i),
        .push_hit_o         (fb_push_hit[bank]),
        .pop_i              (fb_drain[bank]),
        .empty_o            (fb_empty),
        .head_pinned_o      (fb_head_pinned),
        .head_row_o         (fb_head_row),
        .head_data_o        (fb_head_data),
        .count_o            (fb_count),
        .search_row_i       (search_row_q),
        .search_hit_o       (fb_search_hit[bank]),
        .search_data_o      (fb_search_data[bank]),
        .search_pin_i       (fb_hold[bank]),
        .search_pin_cycles_i(PinW'(HoldCycles))
    );

    rcc_ctx_wbuf #(
        .Depth (WbufDepth),
        .RowW  (RowW),
        .data_t(tx_ctx_t)
    ) u_tx_wbuf (
        .clk                (clk),
        .rst_n              (rst_n),
        .push_i             (tx_wr_fire && (tx_wr_bank == CtxBankW'(bank))),
        .push_row_i         (row_of(tx_wr_flow_i)),
        .push_data_i        (tx_wr_data_i),
        .push_pin_i         ('0),
        .push_hit_o         (tx_push_hit),
        .pop_i              (tx_drain[bank]),
        .empty_o            (tx_empty),
        .head_pinned_o      (tx_head_pinned),
        .head_row_o         (tx_head_row),
        .head_data_o        (tx_head_data),
        .count_o            (tx_count),
        .search_row_i       (search_row_q),
        .search_hit_o       (tx_search_hit[bank]),
        .search_data_o      (tx_search_data[bank]),
        .search_pin_i       (1'b0),
        .search_pin_cycles_i('0)
    );

    // The buffers are searched the cycle after the read, when every write
    // issued up to the read cycle is in them. The row loads in every cycle
    // because its search is only used after a read of the bank, and the
    // read decision is late.
    always_ff @(posedge clk) begin
      search_row_q <= read_row;
    end

    assign tx_wbuf_free_o[bank] = FreeW'(WbufDepth) - FreeW'(tx_count);
    assign unused_tx_pins = ^{tx_push_hit, tx_head_pinned};

    // Room for the FB write of every flow with events in flight or a
    // buffered write in this bank. An event takes room at issue and gives it
    // back in stage 1 when its flow already holds some.
    assign fb_issue = bank_fb_rd[bank];
    assign fb_release = fb_wr_valid_i && !fb_wr_write_i && !fb_wr_younger &&
        !fb_push_hit[bank] && (fb_wr_bank == CtxBankW'(bank));

    // Every outcome of the reads is summed ahead of them, because both
    // reads are decided late in the cycle.
    assign fb_idle_drain = init_done_o && !bank_tx_rd[bank] && fb_drainable;
    assign fb_resv_base = fb_resv_q[bank] - FbCountW'(fb_release) - FbCountW'(fb_follow[bank]);
    assign fb_resv_read = fb_resv_base + FbCountW'(1);
    assign fb_resv_drain = fb_resv_base - FbCountW'(1);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fb_resv_q[bank] <= '0;
      end else if (fb_issue) begin
        fb_resv_q[bank] <= fb_resv_read;
      end else if (fb_idle_drain) begin
        fb_resv_q[bank] <= fb_resv_drain;
      end else begin
        fb_resv_q[bank] <= fb_resv_base;
      end
    end

    assign fb_full[bank] = fb_resv_q[bank] >= FbCountW'(FbDepth);
    assign fb_room_o[bank] = RoomW'(FbDepth) - RoomW'(fb_resv_q[bank]);

    // A bank whose FB buffer fills is kept from the transmit pops, so that
    // its writes drain in the cycles that the feedback reads leave free.
    // Transmit reads have no latency bound, and feedback writes do.
    assign drain_hold_o[bank] = fb_count >= FbCountW'(FbDrainLevel);
    assign bank_block_o[bank] = !init_done_o || fb_full[bank] ||
        (tx_rd_valid_i && (tx_rd_bank == CtxBankW'(bank)));

    // RAM access: init, then a read, else a drain. Both reads are decided
    // late in the cycle, so the address is an AND-OR of the three sources,
    // and each RAM's write enable is its own drain, which needs no mux.
    // The write enable only matters with the request, and a read always
    // leaves it low.
    assign fb_base_addr = init_active_q ? init_row_q : fb_head_row;
    assign tx_base_addr = init_active_q ? init_row_q : tx_head_row;

    assign fb_ram_req = init_active_q || bank_read[bank] || fb_drainable;
    assign fb_ram_we = init_active_q || fb_drain[bank];
    assign fb_ram_addr = ({RowW{bank_fb_rd[bank]}} & fb_rd_row) |
        ({RowW{bank_tx_rd[bank]}} & tx_rd_row) | ({RowW{!bank_read[bank]}} & fb_base_addr);
    assign fb_ram_wdata = init_active_q ? '0 : fb_head_data;
    assign tx_ram_req = init_active_q || bank_read[bank] || !tx_empty;
    assign tx_ram_we = init_active_q || tx_drain[bank];
    assign tx_ram_addr = ({RowW{bank_fb_rd[bank]}} & fb_rd_row) |
        ({RowW{bank_tx_rd[bank]}} & tx_rd_row) | ({RowW{!bank_read[bank]}} & tx_base_addr);
    assign tx_ram_wdata = init_active_q ? '0 : tx_head_data;

    rcc_ram_sp #(
        .Depth(Rows),
        .Width($bits(fb_ctx_t))
    ) u_fb_ram (
        .clk    (clk),
        .req_i  (fb_ram_req),
        .we_i   (fb_ram_we),
        .addr_i (fb_ram_addr),
        .wdata_i(fb_ram_wdata),
        .rdata_o(fb_rdata[bank])
    );

    rcc_ram_sp #(
        .Depth(Rows),
        .Width($bits(tx_ctx_t))
    ) u_tx_ram (
        .clk    (clk),
        .req_i  (tx_ram_req),
        .we_i   (tx_ram_we),
        .addr_i (tx_ram_addr),
        .wdata_i(tx_ram_wdata),
        .rdata_o(tx_rdata[bank])
    );
  end

  for (genvar bank = 0; bank < CtxBanks; bank++) begin : g_follow
    assign fb_hold[bank] = room_valid_i && (room_bank == CtxBankW'(bank)) && fb_search_hit[bank];
    assign fb_follow[bank] = room_valid_i && (room_bank == CtxBankW'(bank)) &&
        (room_older_i || fb_search_hit[bank]);
  end

  // READ PORTS
  // Port 0 serves the transmit pipeline and port 1 the feedback pipeline.
  // Stage 1 takes the write-buffer search, and every stage up to the data
  // takes the writes issued in its cycle, so a read reflects every write
  // issued up to the cycle before its data.
  logic    [NumPorts-1:0] port_valid;
  fb_ctx_t [NumPorts-1:0] port_fb;
  tx_ctx_t [NumPorts-1:0] port_tx;

  for (genvar port = 0; port < NumPorts; port++) begin : g_port
    logic    [  StageData:1]               valid_q;
    logic    [  StageData:1][ FlowIdW-1:0] flow_q;
    logic    [  StageData:1][CtxBankW-1:0] bank_q;
    logic    [  StageData:2]               fb_hit_q;
    fb_ctx_t [  StageData:2]               fb_q;
    logic    [  StageData:2]               tx_hit_q;
    tx_ctx_t [  StageData:2]               tx_q;
    logic    [StageData-1:1]               fb_hit;
    fb_ctx_t [StageData-1:1]               fb_word;
    logic    [StageData-1:1]               tx_hit;
    tx_ctx_t [StageData-1:1]               tx_word;

    always_comb begin
      fb_hit[1]  = fb_search_hit[bank_q[1]];
      fb_word[1] = fb_search_data[bank_q[1]];
      tx_hit[1]  = tx_search_hit[bank_q[1]];
      tx_word[1] = tx_search_data[bank_q[1]];
      for (int unsigned stage = 2; stage < StageData; stage++) begin
        fb_hit[stage]  = fb_hit_q[stage];
        fb_word[stage] = fb_q[stage];
        tx_hit[stage]  = tx_hit_q[stage];
        tx_word[stage] = tx_q[stage];
      end
      for (int unsigned stage = 1; stage < StageData; stage++) begin
        if (fb_wr_fire && (fb_wr_flow_i == flow_q[stage])) begin
          fb_hit[stage]  = 1'b1;
          fb_word[stage] = fb_wr_data_i;
        end
        if (tx_wr_fire && (tx_wr_flow_i == flow_q[stage])) begin
          tx_hit[stage]  = 1'b1;
          tx_word[stage] = tx_wr_data_i;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q <= '0;
      end else begin
        valid_q <= {valid_q[StageData-1:1], rd_fire[port]};
      end
    end

    always_ff @(posedge clk) begin
      if (rd_fire[port]) begin
        flow_q[1] <= rd_flow[port];
        bank_q[1] <= bank_of(rd_flow[port]);
      end
      for (int unsigned stage = 2; stage <= StageData; stage++) begin
        if (valid_q[stage-1]) begin
          flow_q[stage]   <= flow_q[stage-1];
          bank_q[stage]   <= bank_q[stage-1];
          fb_hit_q[stage] <= fb_hit[stage-1];
          fb_q[stage]     <= fb_word[stage-1];
          tx_hit_q[stage] <= tx_hit[stage-1];
          tx_q[stage]     <= tx_word[stage-1];
        end
      end
    end

    assign port_valid[port] = valid_q[StageData];
    assign port_fb[port] = fb_hit_q[StageData] ? fb_q[StageData] : fb_rdata[bank_q[StageData]];
    assign port_tx[port] = tx_hit_q[StageData] ? tx_q[StageData] : tx_rdata[bank_q[StageData]];
  end

  assign tx_rd_data_valid_o = port_valid[PortTx];
  assign tx_rd_fb_o         = port_fb[PortTx];
  assign tx_rd_tx_o         = port_tx[PortTx];
  assign fb_rd_data_valid_o = port_valid[PortFb];
  assign fb_rd_fb_o         = port_fb[PortFb];
  assign fb_rd_tx_o         = port_tx[PortFb];


  // ASSERTIONS
`ifndef SYNTHESIS
  a_tx_after_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      (tx_rd_valid_i || tx_wr_valid_i) |-> init_done_o)
  else $error("rcc_ctx_banks: transmit access before init ended");

  a_issue_not_tx_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      fb_rd_valid_i && tx_rd_valid_i |-> fb_rd_bank != tx_rd_bank)
  else $error("rcc_ctx_banks: event issued to the bank the transmit side reads");

  a_issue_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      fb_rd_valid_i |-> fb_rd_bank_i == CtxBanks'(1) << fb_rd_bank)
  else $error("rcc_ctx_banks: one-hot bank of the event does not match its flow");

  a_issue_not_blocked :
  assert property (@(posedge clk) disable iff (!rst_n) fb_rd_valid_i |-> !bank_block_o[fb_rd_bank])
  else $error("rcc_ctx_banks: event issued to a blocked bank");

  a_tx_wr_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_wr_valid_i |-> tx_wbuf_free_o[tx_wr_bank] != '0)
  else $error("rcc_ctx_banks: transmit write without write-buffer room");

  a_flow_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!fb_rd_valid_i || 32'(fb_rd_flow_i) < Cfg.num_flows) &&
      (!tx_rd_valid_i || 32'(tx_rd_flow_i) < Cfg.num_flows) &&
      (!tx_wr_valid_i || 32'(tx_wr_flow_i) < Cfg.num_flows))
  else $error("rcc_ctx_banks: flow beyond num_flows");

  for (genvar bank = 0; bank < CtxBanks; bank++) begin : g_bank_check
    a_resv_bound :
    assert property (@(posedge clk) disable iff (!rst_n) fb_resv_q[bank] <= FbCountW'(FbDepth))
    else $error("rcc_ctx_banks: FB write-buffer reservations beyond its depth");

    a_resv_covers_buffer :
    assert property (@(posedge clk) disable iff (!rst_n) g_bank[bank].fb_count <= fb_resv_q[bank])
    else $error("rcc_ctx_banks: FB write buffer holds more than its reservations");
  end

  // Room is never given up while an event of the flow is in stage 1
  a_room_release_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      fb_wr_valid_i && !fb_wr_write_i && !fb_wr_younger && !fb_push_hit[fb_wr_bank] |->
      !(room_valid_i && room_flow_i == fb_wr_flow_i))
  else $error("rcc_ctx_banks: room of flow %0h released under an event in stage 1", fb_wr_flow_i);

  // Every read returns the newest word written up to the cycle before its
  // data. The shadow tables hold every write as it is issued.
  localparam int unsigned FlowIndexW = $clog2(Cfg.num_flows);

  fb_ctx_t shadow_fb        [Cfg.num_flows];
  tx_ctx_t shadow_tx        [Cfg.num_flows];
  logic    shadow_fb_written[Cfg.num_flows];
  logic    shadow_tx_written[Cfg.num_flows];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned flow = 0; flow < Cfg.num_flows; flow ++) begin
        shadow_fb_written[flow] <= 1'b0;
        shadow_tx_written[flow] <= 1'b0;
      end
    end else begin
      if (fb_wr_fire) begin
        shadow_fb_written[fb_wr_flow_i[FlowIndexW-1:0]] <= 1'b1;
      end
      if (tx_wr_fire) begin
        shadow_tx_written[tx_wr_flow_i[FlowIndexW-1:0]] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fb_wr_fire) begin
      shadow_fb[fb_wr_flow_i[FlowIndexW-1:0]] <= fb_wr_data_i;
    end
    if (tx_wr_fire) begin
      shadow_tx[tx_wr_flow_i[FlowIndexW-1:0]] <= tx_wr_data_i;
    end
  end

  for (genvar port = 0; port < NumPorts; port++) begin : g_port_check
    logic    [FlowIndexW-1:0] flow;
    fb_ctx_t                  want_fb;
    tx_ctx_t                  want_tx;

    assign flow    = g_port[port].flow_q[StageData][FlowIndexW-1:0];
    assign want_fb = shadow_fb_written[flow] ? shadow_fb[flow] : '0;
    assign want_tx = shadow_tx_written[flow] ? shadow_tx[flow] : '0;

    a_read_fb_current :
    assert property (@(posedge clk) disable iff (!rst_n)
        port_valid[port] |-> port_fb[port] == want_fb)
    else $error("rcc_ctx_banks: port %0d read of flow %0h returned a stale FB word", port, flow);

    a_read_tx_current :
    assert property (@(posedge clk) disable iff (!rst_n)
        port_valid[port] |-> port_tx[port] == want_tx)
    else $error("rcc_ctx_banks: port %0d read of flow %0h returned a stale TX word", port, flow);
  end

  // Every accepted TX write lands in the TX RAM exactly once, in the order its
  // bank took it, so a newer write of a row is never overwritten by an older
  // one. A shadow FIFO per bank holds the accepted writes that have not
  // landed yet.
  localparam int unsigned LandSlots = WbufDepth + 1;
  localparam int unsigned LandPtrW = $clog2(LandSlots);
  localparam int unsigned LandCountW = $clog2(LandSlots + 1);

  typedef struct packed {
    row_t    row;
    tx_ctx_t data;
  } tx_land_t;

  function automatic logic [LandPtrW-1:0] land_next(logic [LandPtrW-1:0] ptr);
    return (ptr == LandPtrW'(LandSlots - 1)) ? '0 : ptr + LandPtrW'(1);
  endfunction

  for (genvar bank = 0; bank < CtxBanks; bank++) begin : g_tx_land_check
    tx_land_t [ LandSlots-1:0] pending_q;
    logic     [  LandPtrW-1:0] head_q;
    logic     [  LandPtrW-1:0] tail_q;
    logic     [LandCountW-1:0] count_q;
    logic                      accept;
    logic                      land;
    tx_land_t                  head;
    tx_land_t                  entry;
    logic                      row_found;
    tx_ctx_t                   row_oldest;

    assign accept = tx_wr_fire && (tx_wr_bank == CtxBankW'(bank));
    assign land   = !init_active_q && g_bank[bank].tx_ram_req && g_bank[bank].tx_ram_we;
    assign head   = pending_q[head_q];

    always_comb begin
      entry.row  = row_of(tx_wr_flow_i);
      entry.data = tx_wr_data_i;
    end

    // Oldest pending write of the row that the RAM writes
    always_comb begin
      logic [LandPtrW-1:0] index;
      row_found  = 1'b0;
      row_oldest = '0;
      index      = head_q;
      for (int unsigned age = 0; age < LandSlots; age++) begin
        if (!row_found && age < count_q && pending_q[index].row == g_bank[bank].tx_ram_addr) begin
          row_found  = 1'b1;
          row_oldest = pending_q[index].data;
        end
        index = land_next(index);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_q  <= '0;
        tail_q  <= '0;
        count_q <= '0;
      end else begin
        if (land && count_q != '0) begin
          head_q <= land_next(head_q);
        end
        if (accept) begin
          pending_q[tail_q] <= entry;
          tail_q            <= land_next(tail_q);
        end
        count_q <= count_q + LandCountW'(accept) - LandCountW'(land && count_q != '0);
      end
    end

    a_tx_land_expected :
    assert property (@(posedge clk) disable iff (!rst_n) land |-> count_q != '0)
    else $error("rcc_ctx_banks: bank %0d TX RAM written with no accepted write pending", bank);

    a_tx_land_row_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        land |-> row_found && g_bank[bank].tx_ram_wdata == row_oldest)
    else
      $error(
          "rcc_ctx_banks: bank %0d TX RAM row %0h written with other than its oldest write",
          bank,
          g_bank[bank].tx_ram_addr
      );

    a_tx_land_oldest :
    assert property (@(posedge clk) disable iff (!rst_n)
        land && count_q != '0 |->
        g_bank[bank].tx_ram_addr == head.row && g_bank[bank].tx_ram_wdata == head.data)
    else $error("rcc_ctx_banks: bank %0d TX RAM write is not the oldest accepted write", bank);

    a_tx_none_dropped :
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(count_q) == 32'(g_bank[bank].tx_count) && 32'(count_q) <= WbufDepth)
    else
      $error(
          "rcc_ctx_banks: bank %0d holds %0d TX writes, %0d accepted and not landed",
          bank,
          g_bank[bank].tx_count,
          count_q
      );
  end
`endif

endmodule
