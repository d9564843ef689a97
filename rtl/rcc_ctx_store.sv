// Flow context store: banked FB and TX tables and the feedback pipeline.
module rcc_ctx_store
  import rcc_pkg::*;
#(
    parameter rcc_cfg_t Cfg       = RccCfgFull,
    parameter type      evt_t     = rcc_fb_evt_t,
    parameter type      fb_ctx_t  = rcc_fb_ctx_t,
    parameter type      tx_ctx_t  = rcc_tx_ctx_t,
    parameter type      wake_t    = rcc_wake_t,
    parameter type      cmd_rsp_t = rcc_cmd_rsp_t
) (
    input logic clk,
    input logic rst_n,

    // Configuration and time
    input  rcc_glb_cfg_t                     glb_cfg_i,
    input  rcc_cls_cfg_t [NumClassesMax-1:0] cls_cfg_i,
    input  logic         [        TimeW-1:0] now_i,
    output logic                             init_done_o,

    // Feedback events from ingress
    input  logic                issue_valid_i,
    input  evt_t                issue_evt_i,
    output logic [CtxBanks-1:0] bank_block_o,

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
    output logic    [CtxBanks-1:0][2:0] tx_wbuf_free_o,

    // Side effects
    output logic                   wake_valid_o,
    output wake_t                  wake_o,
    output logic                   cmd_rsp_valid_o,
    output cmd_rsp_t               cmd_rsp_o,
    output logic                   drop_valid_o,
    output rcc_drop_e              drop_reason_o,
    output logic      [ClassW-1:0] drop_cls_o
);

  // SIZES
  localparam int unsigned Rows = Cfg.num_flows / CtxBanks;
  localparam int unsigned RowW = $clog2(Rows);
  localparam int unsigned WbufDepth = Cfg.wbuf_depth;
  localparam int unsigned CountW = $clog2(WbufDepth + 1);
  localparam int unsigned FreeW = 3;
  localparam logic [StampW-1:0] StampMask =
      (Cfg.stamp_w >= StampW) ? '1 : StampW'((64'd1 << Cfg.stamp_w) - 64'd1);

  // PIPELINE STAGES
  // Stage 0 is the issue cycle, which sends the RAM read. Read data, merged
  // with the write buffers, is on hand in StageData, where the result of
  // every older event of the flow still in the pipeline replaces it. The
  // checks and the offset fields apply in StageApply, and the rate, window
  // and last_dec in StageRate. An event of the same flow one cycle behind
  // takes each stage's result straight back into its own register of that
  // stage. The reciprocal takes the rate from StageRecip, and the FB
  // write enters the write buffer in StageWrite. Two fields close later:
  // rttvar in StageVar and rto in StageRto. Each takes its input from the
  // newest older event of the flow further down the pipeline, if any.
  // Transmit read data comes straight from the RAM data flops, so the RAM's
  // request-to-data time is the transmit read latency.
  localparam int unsigned RamReadCycles = TxReadLatency;
  localparam int unsigned StageData = RamReadCycles;
  localparam int unsigned StageApply = StageData + 1;
  localparam int unsigned StageRate = StageApply + 1;
  localparam int unsigned StageRecip = StageRate + 1;
  localparam int unsigned StageWrite = StageRecip + RecipLatency;
  localparam int unsigned StageDev = StageRecip;
  localparam int unsigned StageVar = StageDev + 1;
  localparam int unsigned StageRto = StageVar + 1;
  localparam int unsigned SampleStages = 3;  // issue to the sample in rcc_delay_est
  localparam int unsigned SampleW = 24;

  localparam int unsigned NumPorts = 2;
  localparam int unsigned PortTx = 0;
  localparam int unsigned PortFb = 1;

  if (Rows < 2 || Rows * CtxBanks != Cfg.num_flows) begin : g_rows_check
    $error(
        "rcc_ctx_store: num_flows must be a multiple of %0d and at least %0d",
        CtxBanks,
        2 * CtxBanks
    );
  end
  if (StageApply != SampleStages || StageRto >= StageWrite ||
      StageRto - StageData > StageWrite + 1 - StageRto) begin : g_stage_check
    $error("rcc_ctx_store: RTT sample or rto stage out of step with the pipeline");
  end
  if (WbufDepth < 2 || WbufDepth >= (1 << FreeW)) begin : g_wbuf_check
    $error("rcc_ctx_store: wbuf_depth %0d does not fit the free-entry port", WbufDepth);
  end

  typedef logic [RowW-1:0] row_t;

  // Event fields the pipeline keeps
  typedef struct packed {
    rcc_cmd_args_t            args;
    logic [OffsetW-1:0]       offset;
    logic [FlowIdW-1:0] flow;
    logic [GenW-1:0]          gen;
    rcc_ev_kind_e             kind;
    logic                     ecn;
    logic                     cnp;
    logic [StampW-1:0]        stamp;   // event time
  } ev_rec_t;

  // Result of the event, carried to the write stage
  typedef struct packed {
    fb_ctx_t                  fb;
    logic [OffsetW-1:0]       una_bdp;
    logic sample;                           // RTT sample taken
    logic                     first;
    logic [SampleW-1:0]       rtt;
    logic [StampW-1:0]        dev;          // |M - srtt / 8| after the sample
    logic [FlowIdW-1:0] flow;
    logic                     write;
    logic                     recip;
    logic                     wake;
    logic                     restart;
    logic [ClassW-1:0]        cls;
    logic                     rsp;
    logic                     rsp_error;
    logic [GenW-1:0]          rsp_gen;
    logic                     drop;
    rcc_drop_e                drop_reason;
  } result_t;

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
  logic                             issue_fire;
  logic                             tx_wr_fire;
  logic [CtxBankW-1:0]              tx_rd_bank;
  logic [CtxBankW-1:0]              issue_bank;
  logic [CtxBankW-1:0]              tx_wr_bank;
  logic [NumPorts-1:0]              rd_fire;
  logic [NumPorts-1:0][FlowIdW-1:0] rd_flow;

  assign tx_rd_fire = tx_rd_valid_i && init_done_o;
  assign issue_fire = issue_valid_i && init_done_o;
  assign tx_wr_fire = tx_wr_valid_i && init_done_o;
  assign tx_rd_bank = bank_of(tx_rd_flow_i);
  assign issue_bank = bank_of(issue_evt_i.flow);
  assign tx_wr_bank = bank_of(tx_wr_flow_i);

  assign rd_fire[PortTx] = tx_rd_fire;
  assign rd_flow[PortTx] = tx_rd_flow_i;
  assign rd_fire[PortFb] = issue_fire;
  assign rd_flow[PortFb] = issue_evt_i.flow;

  // WRITE STAGE
  logic    [StageWrite:StageRecip] result_valid_q;
  result_t [StageWrite:StageRecip] result_q;
  logic                            recip_valid;
  logic    [        IntervalW-1:0] recip_interval;
  result_t                         write_result;
  fb_ctx_t                         write_fb;
  logic                            write_valid;
  logic                            write_fire;
  logic    [         CtxBankW-1:0] write_bank;

  always_comb begin
    write_result = result_q[StageWrite];
    write_fb     = write_result.fb;
    if (write_result.recip) begin
      write_fb.interval = recip_interval;
    end
  end

  assign write_valid = result_valid_q[StageWrite];
  assign write_fire  = write_valid && write_result.write;
  assign write_bank  = bank_of(write_result.flow);

  // BANKS
  logic    [CtxBanks-1:0]             bank_tx_rd;
  logic    [CtxBanks-1:0]             bank_fb_rd;
  logic    [CtxBanks-1:0]             bank_read;
  logic    [CtxBanks-1:0]             fb_drain;
  logic    [CtxBanks-1:0]             tx_drain;
  logic    [CtxBanks-1:0]             fb_full;
  logic    [CtxBanks-1:0][CountW-1:0] fb_resv_q;  // in flight plus buffered
  logic    [CtxBanks-1:0]             fb_search_hit;
  fb_ctx_t [CtxBanks-1:0]             fb_search_data;
  logic    [CtxBanks-1:0]             tx_search_hit;
  tx_ctx_t [CtxBanks-1:0]             tx_search_data;
  fb_ctx_t [CtxBanks-1:0]             fb_rdata;
  tx_ctx_t [CtxBanks-1:0]             tx_rdata;

  for (genvar bank = 0; bank < CtxBanks; bank++) begin : g_bank
    row_t                 read_row;
    row_t                 search_row_q;
    logic                 fb_empty;
    row_t                 fb_head_row;
    fb_ctx_t              fb_head_data;
    logic    [CountW-1:0] fb_count;
    logic                 tx_empty;
    row_t                 tx_head_row;
    tx_ctx_t              tx_head_data;
    logic    [CountW-1:0] tx_count;
    logic                 fb_ram_req;
    logic                 fb_ram_we;
    row_t                 fb_ram_addr;
    fb_ctx_t              fb_ram_wdata;
    logic                 tx_ram_req;
    logic                 tx_ram_we;
    row_t                 tx_ram_addr;
    tx_ctx_t              tx_ram_wdata;
    logic                 fb_issue;
    logic                 fb_release;
    logic                 fb_idle_drain;
    logic [CountW-1:0]    fb_resv_read;
    logic [CountW-1:0]    fb_resv_idle;
    logic                 fb_base_req;
    logic                 fb_base_we;
    row_t                 fb_base_addr;
    logic                 tx_base_req;
    logic                 tx_base_we;
    row_t                 tx_base_addr;

    assign bank_tx_rd[bank] = tx_rd_fire && (tx_rd_bank == CtxBankW'(bank));
    assign bank_fb_rd[bank] = issue_fire && (issue_bank == CtxBankW'(bank));
    assign bank_read[bank]  = bank_tx_rd[bank] || bank_fb_rd[bank];
    assign read_row         = bank_tx_rd[bank] ? row_of(tx_rd_flow_i) : row_of(issue_evt_i.flow);

    // Write buffers drain in cycles without a read
    assign fb_drain[bank]   = init_done_o && !bank_read[bank] && !fb_empty;
    assign tx_drain[bank]   = init_done_o && !bank_read[bank] && !tx_empty;

    rcc_ctx_wbuf #(
        .Depth (WbufDepth),
        .RowW  (RowW),
        .data_t(fb_ctx_t)
    ) u_fb_wbuf (
        .clk          (clk),
        .rst_n        (rst_n),
        .push_i       (write_fire && (write_bank == CtxBankW'(bank))),
        .push_row_i   (row_of(write_result.flow)),
        .push_data_i  (write_fb),
        .pop_i        (fb_drain[bank]),
        .empty_o      (fb_empty),
        .head_row_o   (fb_head_row),
        .head_data_o  (fb_head_data),
        .count_o      (fb_count),
        .search_row_i (search_row_q),
        .search_hit_o (fb_search_hit[bank]),
        .search_data_o(fb_search_data[bank])
    );

    rcc_ctx_wbuf #(
        .Depth (WbufDepth),
        .RowW  (RowW),
        .data_t(tx_ctx_t)
    ) u_tx_wbuf (
        .clk          (clk),
        .rst_n        (rst_n),
        .push_i       (tx_wr_fire && (tx_wr_bank == CtxBankW'(bank))),
        .push_row_i   (row_of(tx_wr_flow_i)),
        .push_data_i  (tx_wr_data_i),
        .pop_i        (tx_drain[bank]),
        .empty_o      (tx_empty),
        .head_row_o   (tx_head_row),
        .head_data_o  (tx_head_data),
        .count_o      (tx_count),
        .search_row_i (search_row_q),
        .search_hit_o (tx_search_hit[bank]),
        .search_data_o(tx_search_data[bank])
    );

    // The buffers are searched the cycle after the read, when every write
    // issued up to the read cycle is in them.
    always_ff @(posedge clk) begin
      if (bank_read[bank]) begin
        search_row_q <= read_row;
      end
    end

    assign tx_wbuf_free_o[bank] = FreeW'(WbufDepth) - FreeW'(tx_count);

    // Room for the FB writes of every event in flight to this bank
    assign fb_issue = bank_fb_rd[bank];
    assign fb_release = write_valid && !write_result.write && (write_bank == CtxBankW'(bank));

    // Both outcomes of the feedback read are summed ahead of it, because
    // the read is decided late in the cycle.
    assign fb_idle_drain = init_done_o && !bank_tx_rd[bank] && !fb_empty;
    assign fb_resv_read = fb_resv_q[bank] + CountW'(1) - CountW'(fb_release);
    assign fb_resv_idle = fb_resv_q[bank] - CountW'(fb_release) - CountW'(fb_idle_drain);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fb_resv_q[bank] <= '0;
      end else begin
        fb_resv_q[bank] <= fb_issue ? fb_resv_read : fb_resv_idle;
      end
    end

    assign fb_full[bank] = fb_resv_q[bank] >= CountW'(WbufDepth);
    assign bank_block_o[bank] = !init_done_o || fb_full[bank] ||
        (tx_rd_valid_i && (tx_rd_bank == CtxBankW'(bank)));

    // RAM access: init, then a read, else a drain. The pins are formed
    // without the feedback read first, which then takes one mux, because
    // it comes from the issue choice late in the cycle.
    assign fb_base_req = init_active_q || bank_tx_rd[bank] || !fb_empty;
    assign fb_base_we = init_active_q || !bank_tx_rd[bank];
    assign fb_base_addr = init_active_q ? init_row_q :
        (bank_tx_rd[bank] ? row_of(tx_rd_flow_i) : fb_head_row);
    assign tx_base_req = init_active_q || bank_tx_rd[bank] || !tx_empty;
    assign tx_base_we = init_active_q || !bank_tx_rd[bank];
    assign tx_base_addr = init_active_q ? init_row_q :
        (bank_tx_rd[bank] ? row_of(tx_rd_flow_i) : tx_head_row);

    assign fb_ram_req = fb_base_req || bank_fb_rd[bank];
    assign fb_ram_we = fb_base_we && !bank_fb_rd[bank];
    assign fb_ram_addr = bank_fb_rd[bank] ? row_of(issue_evt_i.flow) : fb_base_addr;
    assign fb_ram_wdata = init_active_q ? '0 : fb_head_data;
    assign tx_ram_req = tx_base_req || bank_fb_rd[bank];
    assign tx_ram_we = tx_base_we && !bank_fb_rd[bank];
    assign tx_ram_addr = bank_fb_rd[bank] ? row_of(issue_evt_i.flow) : tx_base_addr;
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
        if (write_fire && (write_result.flow == flow_q[stage])) begin
          fb_hit[stage]  = 1'b1;
          fb_word[stage] = write_fb;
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

  // FEEDBACK PIPELINE: ISSUE AND READ
  logic    [StageRate:1] ev_valid_q;
  ev_rec_t [StageRate:1] ev_q;
  ev_rec_t                issue_rec;

  always_comb begin
    issue_rec.args   = issue_evt_i.args;
    issue_rec.offset = issue_evt_i.offset;
    issue_rec.flow   = issue_evt_i.flow;
    issue_rec.gen    = issue_evt_i.gen;
    issue_rec.kind   = issue_evt_i.kind;
    issue_rec.ecn    = issue_evt_i.ecn;
    issue_rec.cnp    = issue_evt_i.cnp;
    issue_rec.stamp  = issue_evt_i.t_in[StampW-1:0] & StampMask;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_valid_q <= '0;
    end else begin
      ev_valid_q <= {ev_valid_q[StageRate-1:1], issue_fire};
    end
  end

  always_ff @(posedge clk) begin
    if (issue_fire) begin
      ev_q[1] <= issue_rec;
    end
    for (int unsigned stage = 2; stage <= StageRate; stage++) begin
      if (ev_valid_q[stage-1]) begin
        ev_q[stage] <= ev_q[stage-1];
      end
    end
  end

  // FORWARDING
  // The newest older event of the flow wins: the one in the check stage,
  // then the one in the rate stage, then the results on their way to the
  // write, oldest stage first in the loop so that a later match overrides.
  // A match in the check or rate stage leaves rate, window and last_dec to
  // the rate stage, which takes them when the event gets there. The window
  // end is summed here only for a word read from the tables.
  result_t               result;
  fb_ctx_t               early_fb;
  logic    [OffsetW-1:0] early_una_bdp;
  fb_ctx_t               base_fb;
  logic                  fwd_chain2;
  fb_ctx_t               fwd_fb;
  logic    [OffsetW-1:0] fwd_una_bdp;
  logic                  fwd_chain;
  logic    [FlowIdW-1:0] data_flow;

  assign data_flow = ev_q[StageData].flow;

  always_comb begin
    fwd_fb      = port_fb[PortFb];
    fwd_una_bdp = port_fb[PortFb].snd_una + cls_cfg_i[port_fb[PortFb].cls].bdp;
    for (int stage = StageWrite; stage >= int'(StageRecip); stage--) begin
      if (result_valid_q[stage] && (result_q[stage].flow == data_flow)) begin
        fwd_fb      = (stage == int'(StageWrite)) ? write_fb : result_q[stage].fb;
        fwd_una_bdp = result_q[stage].una_bdp;
      end
    end
    fwd_chain2 = ev_valid_q[StageRate] && (ev_q[StageRate].flow == data_flow);
    if (fwd_chain2) begin
      fwd_fb      = base_fb;
      fwd_una_bdp = result.una_bdp;
    end
    fwd_chain = ev_valid_q[StageApply] && (ev_q[StageApply].flow == data_flow);
    if (fwd_chain) begin
      fwd_fb      = early_fb;
      fwd_una_bdp = early_una_bdp;
    end
  end

  // Words at the apply stage
  fb_ctx_t               apply_fb_q;
  logic    [OffsetW-1:0] apply_una_bdp_q;
  tx_ctx_t               apply_tx_q;
  logic                  apply_chain_q;
  logic                  apply_chain2_q;

  always_ff @(posedge clk) begin
    if (port_valid[PortFb]) begin
      apply_fb_q      <= fwd_fb;
      apply_una_bdp_q <= fwd_una_bdp;
      apply_tx_q      <= port_tx[PortFb];
      apply_chain_q   <= fwd_chain;
      apply_chain2_q  <= fwd_chain2;
    end
  end

  // RTT SAMPLE
  logic                     rtt_ok;
  logic [      SampleW-1:0] rtt_sample;
  logic [NumClassesMax-1:0] rtt_above;
  logic [       StampW-1:0] srtt_next;
  logic [       StampW-1:0] dev;
  logic [       StampW-1:0] var_in;
  logic [       StampW-1:0] var_next;
  logic [       StampW-1:0] rto_in;
  logic [       StampW-1:0] rto_next;

  rcc_delay_est u_delay_est (
      .clk           (clk),
      .rst_n         (rst_n),
      .cls_cfg_i     (cls_cfg_i),
      .issue_valid_i (issue_fire),
      .time_i        (issue_evt_i.t_in),
      .ts_echo_i     (issue_evt_i.ts_echo),
      .sample_ok_o   (rtt_ok),
      .sample_o      (rtt_sample),
      .above_target_o(rtt_above),
      .srtt_i        (apply_fb_q.srtt),
      .srtt_o        (srtt_next),
      .dev_sample_i  (result_q[StageDev].rtt),
      .dev_srtt_i    (result_q[StageDev].fb.srtt),
      .dev_o         (dev),
      .var_first_i   (result_q[StageVar].first),
      .var_sample_i  (result_q[StageVar].rtt),
      .var_dev_i     (result_q[StageVar].dev),
      .var_rttvar_i  (var_in),
      .var_rttvar_o  (var_next),
      .rto_cls_i     (result_q[StageRto].fb.cls),
      .rto_srtt_i    (result_q[StageRto].fb.srtt),
      .rto_rttvar_i  (result_q[StageRto].fb.rttvar),
      .rto_o         (rto_next)
  );

  // The newest older event of the flow past StageVar or StageRto holds the
  // current rttvar or rto, unless this event is a SETUP, which clears both
  // (its restart flag marks it). An event forwarded to this one before its
  // rto closed may have left the pipeline since, so the last write's rto
  // is kept one cycle more.
  logic                 last_valid_q;
  logic [FlowIdW-1:0]   last_flow_q;
  logic [ StampW-1:0]   last_rto_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid_q <= 1'b0;
    end else begin
      last_valid_q <= result_valid_q[StageWrite];
    end
  end

  always_ff @(posedge clk) begin
    last_flow_q <= result_q[StageWrite].flow;
    last_rto_q  <= result_q[StageWrite].fb.rto;
  end

  always_comb begin
    var_in = result_q[StageVar].fb.rttvar;
    if (!result_q[StageVar].restart) begin
      for (int stage = StageWrite; stage > int'(StageVar); stage--) begin
        if (result_valid_q[stage] && (result_q[stage].flow == result_q[StageVar].flow)) begin
          var_in = result_q[stage].fb.rttvar;
        end
      end
    end
    rto_in = result_q[StageRto].fb.rto;
    if (!result_q[StageRto].restart) begin
      if (last_valid_q && (last_flow_q == result_q[StageRto].flow)) begin
        rto_in = last_rto_q;
      end
      for (int stage = StageWrite; stage > int'(StageRto); stage--) begin
        if (result_valid_q[stage] && (result_q[stage].flow == result_q[StageRto].flow)) begin
          rto_in = result_q[stage].fb.rto;
        end
      end
    end
  end

  // APPLY STAGE
  rcc_fb_modify #(
      .Cfg     (Cfg),
      .fb_ctx_t(fb_ctx_t),
      .tx_ctx_t(tx_ctx_t)
  ) u_modify (
      .clk          (clk),
      .rst_n        (rst_n),
      .cls_cfg_i    (cls_cfg_i),
      .mtu_i        (glb_cfg_i.mtu),
      .valid_i      (ev_valid_q[StageApply]),
      .kind_i       (ev_q[StageApply].kind),
      .gen_i        (ev_q[StageApply].gen),
      .offset_i     (ev_q[StageApply].offset),
      .args_i       (ev_q[StageApply].args),
      .stamp_i      (ev_q[StageApply].stamp),
      .ecn_i        (ev_q[StageApply].ecn),
      .cnp_i        (ev_q[StageApply].cnp),
      .fb_i         (apply_fb_q),
      .una_bdp_i    (apply_una_bdp_q),
      .tx_i         (apply_tx_q),
      .chain_i      (apply_chain_q),
      .chain2_i     (apply_chain2_q),
      .settled_rate_i    (result_q[StageRecip].fb.rate),
      .settled_window_i  (result_q[StageRecip].fb.window),
      .settled_last_dec_i(result_q[StageRecip].fb.last_dec),
      .rtt_ok_i     (rtt_ok),
      .rtt_above_i  (rtt_above),
      .srtt_next_i    (srtt_next),
      .early_fb_o     (early_fb),
      .early_una_bdp_o(early_una_bdp),
      .base_fb_o      (base_fb),
      .fb_o         (result.fb),
      .una_bdp_o    (result.una_bdp),
      .write_o      (result.write),
      .recip_o      (result.recip),
      .wake_o       (result.wake),
      .restart_o    (result.restart),
      .cls_o        (result.cls),
      .rsp_o        (result.rsp),
      .rsp_error_o  (result.rsp_error),
      .rsp_gen_o    (result.rsp_gen),
      .drop_o       (result.drop),
      .drop_reason_o(result.drop_reason),
      .sample_o     (result.sample),
      .first_o      (result.first)
  );

  // The sample waits a cycle for the rate stage
  logic [SampleW-1:0] rtt_sample_q;

  always_ff @(posedge clk) begin
    if (ev_valid_q[StageApply]) begin
      rtt_sample_q <= rtt_sample;
    end
  end

  assign result.flow = ev_q[StageRate].flow;
  assign result.rtt  = rtt_sample_q;
  assign result.dev  = '0;

  // A command response carries the TX word. Commands are one at a time, so
  // one register holds it until the response.
  tx_ctx_t cmd_tx_q;

  always_ff @(posedge clk) begin
    if (ev_valid_q[StageApply] &&
        (ev_q[StageApply].kind inside {EvSetup, EvTeardown, EvModify, EvRead})) begin
      cmd_tx_q <= apply_tx_q;
    end
  end

  // RECIPROCAL STAGES
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid_q <= '0;
    end else begin
      result_valid_q <= {result_valid_q[StageWrite-1:StageRecip], ev_valid_q[StageRate]};
    end
  end

  always_ff @(posedge clk) begin
    if (ev_valid_q[StageRate]) begin
      result_q[StageRecip] <= result;
    end
    for (int unsigned stage = StageRecip + 1; stage <= StageWrite; stage++) begin
      if (result_valid_q[stage-1]) begin
        result_q[stage] <= result_q[stage-1];
        if (stage == StageDev + 1) begin
          result_q[stage].dev <= dev;
        end
        if (stage == StageVar + 1) begin
          result_q[stage].fb.rttvar <= result_q[stage-1].sample ? var_next : var_in;
        end
        if (stage == StageRto + 1) begin
          result_q[stage].fb.rto <= result_q[stage-1].sample ? rto_next : rto_in;
        end
      end
    end
  end

  rcc_rate_unit u_rate_unit (
      .clk             (clk),
      .rst_n           (rst_n),
      .recip_valid_i   (result_valid_q[StageRecip] && result_q[StageRecip].recip),
      .recip_rate_i    (result_q[StageRecip].fb.rate),
      .recip_valid_o   (recip_valid),
      .recip_interval_o(recip_interval)
  );

  // SIDE EFFECTS
  // Sent the cycle after the FB write enters its write buffer, where every
  // transmit read already finds it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wake_valid_o    <= 1'b0;
      cmd_rsp_valid_o <= 1'b0;
      drop_valid_o    <= 1'b0;
    end else begin
      wake_valid_o    <= write_valid && write_result.wake;
      cmd_rsp_valid_o <= write_valid && write_result.rsp;
      drop_valid_o    <= write_valid && write_result.drop;
    end
  end

  always_ff @(posedge clk) begin
    wake_o.flow     <= write_result.flow;
    wake_o.cls      <= write_result.cls;
    wake_o.restart  <= write_result.restart;
    cmd_rsp_o.tx    <= cmd_tx_q;
    cmd_rsp_o.fb    <= write_fb;
    cmd_rsp_o.gen   <= write_result.rsp_gen;
    cmd_rsp_o.error <= write_result.rsp_error;
    drop_reason_o   <= write_result.drop_reason;
    drop_cls_o      <= write_result.cls;
  end

  // Global registers other than MTU, and event fields for the path
  // selector, are read by units that are not built.
  logic unused_inputs;

  assign unused_inputs = ^{now_i, glb_cfg_i, issue_evt_i.qdepth, issue_evt_i.path, recip_valid,
                           write_result.una_bdp, write_result.sample, write_result.first,
                           write_result.rtt, write_result.dev};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_issue_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) issue_valid_i |-> init_done_o)
  else $error("rcc_ctx_store: event issued before init ended");

  a_tx_after_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      (tx_rd_valid_i || tx_wr_valid_i) |-> init_done_o)
  else $error("rcc_ctx_store: transmit access before init ended");

  a_issue_not_tx_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_valid_i && tx_rd_valid_i |-> issue_bank != tx_rd_bank)
  else $error("rcc_ctx_store: event issued to the bank the transmit side reads");

  a_issue_not_blocked :
  assert property (@(posedge clk) disable iff (!rst_n) issue_valid_i |-> !bank_block_o[issue_bank])
  else $error("rcc_ctx_store: event issued to a blocked bank");

  a_tx_wr_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_wr_valid_i |-> tx_wbuf_free_o[tx_wr_bank] != '0)
  else $error("rcc_ctx_store: transmit write without write-buffer room");

  a_flow_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!issue_valid_i || 32'(issue_evt_i.flow) < Cfg.num_flows) &&
      (!tx_rd_valid_i || 32'(tx_rd_flow_i) < Cfg.num_flows) &&
      (!tx_wr_valid_i || 32'(tx_wr_flow_i) < Cfg.num_flows))
  else $error("rcc_ctx_store: flow beyond num_flows");

  a_known_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_valid_i |-> issue_evt_i.kind inside {EvAck, EvNack, EvGrant, EvCnp, EvPost, EvSetup,
                                                 EvTeardown, EvModify, EvRead, EvRtoCheck})
  else $error("rcc_ctx_store: unknown event kind");

  a_recip_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      recip_valid == (write_valid && write_result.recip))
  else $error("rcc_ctx_store: reciprocal out of step with the write stage");

  // One command at a time
  logic cmd_in_flight;

  always_comb begin
    cmd_in_flight = 1'b0;
    for (int unsigned stage = 1; stage <= StageRate; stage++) begin
      if (ev_valid_q[stage] && ev_q[stage].kind inside {EvSetup, EvTeardown, EvModify, EvRead})
      begin
        cmd_in_flight = 1'b1;
      end
    end
    for (int unsigned stage = StageRecip; stage <= StageWrite; stage++) begin
      if (result_valid_q[stage] && result_q[stage].rsp) begin
        cmd_in_flight = 1'b1;
      end
    end
  end

  a_one_command :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_valid_i && (issue_evt_i.kind inside {EvSetup, EvTeardown, EvModify, EvRead})
      |-> !cmd_in_flight)
  else $error("rcc_ctx_store: second command in the pipeline");

  for (genvar bank = 0; bank < CtxBanks; bank++) begin : g_bank_check
    a_resv_bound :
    assert property (@(posedge clk) disable iff (!rst_n) fb_resv_q[bank] <= CountW'(WbufDepth))
    else $error("rcc_ctx_store: FB write-buffer reservations beyond its depth");

    a_resv_covers_buffer :
    assert property (@(posedge clk) disable iff (!rst_n) g_bank[bank].fb_count <= fb_resv_q[bank])
    else $error("rcc_ctx_store: FB write buffer holds more than its reservations");
  end

  // Every read returns the newest word written up to the cycle before its
  // data. The shadow tables hold every write as it is issued. A second
  // shadow of FB takes each result as it is applied, and the apply stage
  // must see exactly it, apart from the fields that close in later stages.
  localparam int unsigned FlowIndexW = $clog2(Cfg.num_flows);

  fb_ctx_t shadow_fb        [Cfg.num_flows];
  fb_ctx_t shadow_early     [Cfg.num_flows];
  fb_ctx_t shadow_applied   [Cfg.num_flows];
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
      if (write_fire) begin
        shadow_fb_written[write_result.flow[FlowIndexW-1:0]] <= 1'b1;
      end
      if (tx_wr_fire) begin
        shadow_tx_written[tx_wr_flow_i[FlowIndexW-1:0]] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (write_fire) begin
      shadow_fb[write_result.flow[FlowIndexW-1:0]] <= write_fb;
    end
    if (ev_valid_q[StageApply]) begin
      shadow_early[ev_q[StageApply].flow[FlowIndexW-1:0]] <= early_fb;
    end
    if (ev_valid_q[StageRate]) begin
      shadow_applied[result.flow[FlowIndexW-1:0]] <= result.fb;
    end
    if (tx_wr_fire) begin
      shadow_tx[tx_wr_flow_i[FlowIndexW-1:0]] <= tx_wr_data_i;
    end
  end

  // The check stage must see the checked fields of every older event, and
  // the rate stage the rate, window and last_dec.
  logic    [FlowIndexW-1:0] apply_flow;
  fb_ctx_t                  apply_want;
  fb_ctx_t                  apply_got;
  logic    [FlowIndexW-1:0] rate_flow;
  logic    [   RateW-1:0]   rate_want;
  logic    [ OffsetW-1:0]   window_want;
  logic    [  StampW-1:0]   last_dec_want;

  // A flow with no applied event yet reads as after init
  logic                     shadow_early_seen  [Cfg.num_flows];
  logic                     shadow_applied_seen[Cfg.num_flows];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned flow = 0; flow < Cfg.num_flows; flow ++) begin
        shadow_early_seen[flow]   <= 1'b0;
        shadow_applied_seen[flow] <= 1'b0;
      end
    end else begin
      if (ev_valid_q[StageApply]) begin
        shadow_early_seen[ev_q[StageApply].flow[FlowIndexW-1:0]] <= 1'b1;
      end
      if (ev_valid_q[StageRate]) begin
        shadow_applied_seen[result.flow[FlowIndexW-1:0]] <= 1'b1;
      end
    end
  end

  always_comb begin
    apply_flow          = ev_q[StageApply].flow[FlowIndexW-1:0];
    apply_want          = shadow_early_seen[apply_flow] ? shadow_early[apply_flow] : '0;
    apply_got           = apply_fb_q;
    apply_want.interval = '0;
    apply_got.interval  = '0;
    apply_want.rttvar   = '0;
    apply_got.rttvar    = '0;
    apply_want.rto      = '0;
    apply_got.rto       = '0;
    apply_want.rate     = '0;
    apply_got.rate      = '0;
    apply_want.window   = '0;
    apply_got.window    = '0;
    apply_want.last_dec = '0;
    apply_got.last_dec  = '0;
    rate_flow           = ev_q[StageRate].flow[FlowIndexW-1:0];
    rate_want           = '0;
    window_want         = '0;
    last_dec_want       = '0;
    if (shadow_applied_seen[rate_flow]) begin
      rate_want     = shadow_applied[rate_flow].rate;
      window_want   = shadow_applied[rate_flow].window;
      last_dec_want = shadow_applied[rate_flow].last_dec;
    end
  end

  a_apply_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      ev_valid_q[StageApply] |-> apply_got == apply_want)
  else $error("rcc_ctx_store: event of flow %0h applied to a stale FB word", apply_flow);

  // An event that sets a field itself is checked only on the others
  logic rate_set;
  logic window_set;
  logic last_dec_set;

  assign rate_set     = u_modify.base_q.write && (ev_q[StageRate].kind inside {EvSetup, EvModify});
  assign window_set   = u_modify.base_q.write && (ev_q[StageRate].kind == EvSetup);
  assign last_dec_set = window_set;

  a_rate_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      ev_valid_q[StageRate] |->
      (rate_set || u_modify.rate_q == rate_want) &&
      (window_set || u_modify.window_q == window_want) &&
      (last_dec_set || u_modify.last_dec_q == last_dec_want))
  else $error("rcc_ctx_store: event of flow %0h applied to a stale rate or window", rate_flow);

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
    else $error("rcc_ctx_store: port %0d read of flow %0h returned a stale FB word", port, flow);

    a_read_tx_current :
    assert property (@(posedge clk) disable iff (!rst_n)
        port_valid[port] |-> port_tx[port] == want_tx)
    else $error("rcc_ctx_store: port %0d read of flow %0h returned a stale TX word", port, flow);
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
    else $error("rcc_ctx_store: bank %0d TX RAM written with no accepted write pending", bank);

    a_tx_land_row_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        land |-> row_found && g_bank[bank].tx_ram_wdata == row_oldest)
    else
      $error(
          "rcc_ctx_store: bank %0d TX RAM row %0h written with other than its oldest write",
          bank,
          g_bank[bank].tx_ram_addr
      );

    a_tx_land_oldest :
    assert property (@(posedge clk) disable iff (!rst_n)
        land && count_q != '0 |->
        g_bank[bank].tx_ram_addr == head.row && g_bank[bank].tx_ram_wdata == head.data)
    else $error("rcc_ctx_store: bank %0d TX RAM write is not the oldest accepted write", bank);

    a_tx_none_dropped :
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(count_q) == 32'(g_bank[bank].tx_count) && 32'(count_q) <= WbufDepth)
    else
      $error(
          "rcc_ctx_store: bank %0d holds %0d TX writes, %0d accepted and not landed",
          bank,
          g_bank[bank].tx_count,
          count_q
      );
  end
`endif

endmodule
