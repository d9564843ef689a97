// Register block with flow commands, counters, interrupts and the time base.
module rcc_csr
  import rcc_pkg::*;
#(
    parameter rcc_cfg_t Cfg          = RccCfgFull,
    parameter type      cmd_t        = rcc_cmd_t,
    parameter type      cmd_rsp_t    = rcc_cmd_rsp_t,
    parameter type      dec_stat_t   = rcc_dec_stat_t,
    parameter type      ev_stat_t    = rcc_ev_stat_t,
    parameter type      grant_stat_t = rcc_grant_stat_t
) (
    input logic clk,
    input logic rst_n,

    // AXI4-Lite registers
    input  logic [15:0] s_axil_awaddr,
    input  logic [ 2:0] s_axil_awprot,
    input  logic        s_axil_awvalid,
    output logic        s_axil_awready,
    input  logic [31:0] s_axil_wdata,
    input  logic [ 3:0] s_axil_wstrb,
    input  logic        s_axil_wvalid,
    output logic        s_axil_wready,
    output logic [ 1:0] s_axil_bresp,
    output logic        s_axil_bvalid,
    input  logic        s_axil_bready,
    input  logic [15:0] s_axil_araddr,
    input  logic [ 2:0] s_axil_arprot,
    input  logic        s_axil_arvalid,
    output logic        s_axil_arready,
    output logic [31:0] s_axil_rdata,
    output logic [ 1:0] s_axil_rresp,
    output logic        s_axil_rvalid,
    input  logic        s_axil_rready,

    // Configuration and time
    input  logic                                init_done_i,
    output logic            [        TimeW-1:0] now_o,
    output rcc_glb_cfg_t                        glb_cfg_o,
    output rcc_cls_cfg_t    [NumClassesMax-1:0] cls_cfg_o,
    output rcc_rx_cfg_t                         rx_cfg_o,
    output rcc_rx_cls_cfg_t [NumClassesMax-1:0] rx_cls_cfg_o,

    // Flow commands
    output logic     cmd_valid_o,
    input  logic     cmd_ready_i,
    output cmd_t     cmd_o,
    input  logic     cmd_rsp_valid_i,
    input  cmd_rsp_t cmd_rsp_i,
    input  logic     rx_cmd_done_i,
    input  logic     rx_cmd_error_i,

    // Statistics
    input logic                     ingress_drop_valid_i,
    input rcc_drop_e                ingress_drop_reason_i,
    input logic                     pipe_drop_valid_i,
    input rcc_drop_e                pipe_drop_reason_i,
    input logic        [ClassW-1:0] pipe_drop_cls_i,
    input ev_stat_t                 ev_stat_i,
    input dec_stat_t                dec_stat_i,
    input logic                     unreach_i,
    input grant_stat_t              grant_stat_i,
    input logic                     rto_event_i,
    input logic        [ClassW-1:0] rto_cls_i,
    input logic                     rts_resend_i,
    input logic                     timeout_valid_i,
    input logic        [ PathW-1:0] timeout_path_i,
    input logic                     path_fail_i,
    input logic        [ PathW-1:0] path_fail_path_i,
    input logic                     fb_lat_valid_i,
    input logic        [FbLatW-1:0] fb_lat_i,

    output logic irq_o
);

  // CONSTANTS
  localparam int unsigned DataW = 32;
  localparam int unsigned IrqW = 3;
  localparam int unsigned IrqBadDesc = 0;
  localparam int unsigned IrqCmdError = 1;
  localparam int unsigned IrqUnreach = 2;
  localparam int unsigned CmdArgsW = 11;
  localparam int unsigned CmdOpW = 3;

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;
  localparam logic [3:0] StrobeAll = 4'hF;

  // AXI4-LITE CHANNELS
  // One write and one read at a time. Address and data are held in flops,
  // the access runs in the cycle after both are present, and the response
  // follows in the next one.
  logic             live_q;
  logic             aw_held_q;
  logic [     15:0] aw_addr_q;
  logic             w_held_q;
  logic [DataW-1:0] w_data_q;
  logic [      3:0] w_strb_q;
  logic             bvalid_q;
  logic [      1:0] bresp_q;
  logic             ar_held_q;
  logic [     15:0] ar_addr_q;
  logic             rvalid_q;
  logic [DataW-1:0] rdata_q;
  logic             aw_fire;
  logic             w_fire;
  logic             ar_fire;
  logic             wr_exec;
  logic             rd_exec;
  logic             wr_ok;
  logic [DataW-1:0] rd_value;

  assign s_axil_awready = live_q && !aw_held_q && !bvalid_q;
  assign s_axil_wready = live_q && !w_held_q && !bvalid_q;
  assign s_axil_arready = live_q && !ar_held_q && !rvalid_q;
  assign s_axil_bvalid = bvalid_q;
  assign s_axil_bresp = bresp_q;
  assign s_axil_rvalid = rvalid_q;
  assign s_axil_rdata = rdata_q;
  assign s_axil_rresp = RespOkay;

  assign aw_fire = s_axil_awvalid && s_axil_awready;
  assign w_fire = s_axil_wvalid && s_axil_wready;
  assign ar_fire = s_axil_arvalid && s_axil_arready;
  assign wr_exec = aw_held_q && w_held_q;
  assign rd_exec = ar_held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q    <= 1'b0;
      aw_held_q <= 1'b0;
      aw_addr_q <= '0;
      w_held_q  <= 1'b0;
      w_data_q  <= '0;
      w_strb_q  <= '0;
      bvalid_q  <= 1'b0;
      bresp_q   <= RespOkay;
      ar_held_q <= 1'b0;
      ar_addr_q <= '0;
      rvalid_q  <= 1'b0;
      rdata_q   <= '0;
    end else begin
      live_q <= 1'b1;

      // Write
      if (aw_fire) begin
        aw_held_q <= 1'b1;
        aw_addr_q <= s_axil_awaddr;
      end
      if (w_fire) begin
        w_held_q <= 1'b1;
        w_data_q <= s_axil_wdata;
        w_strb_q <= s_axil_wstrb;
      end
      if (wr_exec) begin
        aw_held_q <= 1'b0;
        w_held_q  <= 1'b0;
        bvalid_q  <= 1'b1;
        bresp_q   <= wr_ok ? RespOkay : RespSlvErr;
      end else if (s_axil_bready) begin
        bvalid_q <= 1'b0;
      end

      // Read
      if (ar_fire) begin
        ar_held_q <= 1'b1;
        ar_addr_q <= s_axil_araddr;
      end
      if (rd_exec) begin
        ar_held_q <= 1'b0;
        rvalid_q  <= 1'b1;
        rdata_q   <= rd_value;
      end else if (s_axil_rready) begin
        rvalid_q <= 1'b0;
      end
    end
  end

  // REGISTER STATE
  logic [ IrqW-1:0] irq_status_q;
  logic [ IrqW-1:0] irq_enable_q;
  logic             irq_q;
  logic [TimeW-1:0] now_q;
  logic [DataW-1:0] time_lo_stage_q;
  logic [DataW-1:0] time_hi_latch_q;

  // WRITE DECODE
  // A write without all four strobes, or one that the settings block
  // refuses, or one that sets a reserved bit of a command register, returns
  // SLVERR and changes nothing. Writes to read-only and unmapped addresses
  // (CTRL among them) answer OKAY.
  logic [     15:0] wr_addr;
  logic             wr_whole;
  logic             regs_refuse;
  logic             we_time_lo;
  logic             we_time_hi;
  logic             we_irq_status;
  logic             we_irq_enable;
  logic             we_cmd_flow;
  logic             we_cmd_args;
  logic             we_cmd_dest;
  logic             we_cmd_rate;
  logic             we_cmd_op;
  logic             we_fb_lat;

  assign wr_addr  = {aw_addr_q[15:2], 2'b00};
  assign wr_whole = wr_exec && (w_strb_q == StrobeAll);

  always_comb begin
    wr_ok         = 1'b1;
    we_time_lo    = 1'b0;
    we_time_hi    = 1'b0;
    we_irq_status = 1'b0;
    we_cmd_rate   = 1'b0;
    we_fb_lat     = 1'b0;

    if (wr_exec) begin
      if (w_strb_q != StrobeAll) begin
        wr_ok = 1'b0;
      end else begin
        case (wr_addr)
          RegTimeLo:    we_time_lo = 1'b1;
          RegTimeHi:    we_time_hi = 1'b1;
          RegIrqStatus: we_irq_status = 1'b1;
          RegIrqEnable: wr_ok = (w_data_q[DataW-1:IrqW] == '0);
          RegCmdFlow:   wr_ok = (w_data_q[DataW-1:FlowIdW] == '0);
          RegCmdArgs:   wr_ok = (w_data_q[DataW-1:CmdArgsW] == '0);
          RegCmdDest:   wr_ok = (w_data_q[DataW-1:DestIdW] == '0);
          RegCmdRate:   we_cmd_rate = 1'b1;
          RegCmdOp:     wr_ok = (w_data_q[DataW-1:CmdOpW] == '0);
          RegFbLatMax:  we_fb_lat = 1'b1;
          default:      wr_ok = !regs_refuse;
        endcase
      end
    end
  end

  // The enables repeat the reserved-bit checks instead of using wr_ok, so
  // they do not wait for the range checks of the settings block.
  assign we_irq_enable = wr_whole && (wr_addr == RegIrqEnable) && (w_data_q[DataW-1:IrqW] == '0);
  assign we_cmd_flow = wr_whole && (wr_addr == RegCmdFlow) && (w_data_q[DataW-1:FlowIdW] == '0);
  assign we_cmd_args = wr_whole && (wr_addr == RegCmdArgs) && (w_data_q[DataW-1:CmdArgsW] == '0);
  assign we_cmd_dest = wr_whole && (wr_addr == RegCmdDest) && (w_data_q[DataW-1:DestIdW] == '0);
  assign we_cmd_op = wr_whole && (wr_addr == RegCmdOp) && (w_data_q[DataW-1:CmdOpW] == '0);

  // SETTINGS AND COUNTERS
  logic [15:0] rd_addr;
  logic [DataW-1:0] regs_rd_data;
  logic [DataW-1:0] count_rd_data;
  logic ingress_drop;

  assign rd_addr = {ar_addr_q[15:2], 2'b00};

  rcc_csr_regs #(
      .Cfg(Cfg)
  ) u_regs (
      .clk         (clk),
      .rst_n       (rst_n),
      .addr_take_i (aw_fire),
      .addr_next_i ({s_axil_awaddr[15:2], 2'b00}),
      .wr_valid_i  (wr_whole),
      .wr_data_i   (w_data_q),
      .wr_refuse_o (regs_refuse),
      .rd_addr_i   (rd_addr),
      .rd_data_o   (regs_rd_data),
      .glb_cfg_o   (glb_cfg_o),
      .cls_cfg_o   (cls_cfg_o),
      .rx_cfg_o    (rx_cfg_o),
      .rx_cls_cfg_o(rx_cls_cfg_o)
  );

  rcc_csr_count #(
      .Cfg         (Cfg),
      .dec_stat_t  (dec_stat_t),
      .ev_stat_t   (ev_stat_t),
      .grant_stat_t(grant_stat_t)
  ) u_count (
      .clk                  (clk),
      .rst_n                (rst_n),
      .rd_valid_i           (rd_exec),
      .rd_addr_i            (rd_addr),
      .rd_data_o            (count_rd_data),
      .ingress_drop_valid_i (ingress_drop_valid_i),
      .ingress_drop_reason_i(ingress_drop_reason_i),
      .pipe_drop_valid_i    (pipe_drop_valid_i),
      .pipe_drop_reason_i   (pipe_drop_reason_i),
      .pipe_drop_cls_i      (pipe_drop_cls_i),
      .ev_stat_i            (ev_stat_i),
      .dec_stat_i           (dec_stat_i),
      .grant_stat_i         (grant_stat_i),
      .unreach_i            (unreach_i),
      .rto_event_i          (rto_event_i),
      .rto_cls_i            (rto_cls_i),
      .rts_resend_i         (rts_resend_i),
      .timeout_valid_i      (timeout_valid_i),
      .timeout_path_i       (timeout_path_i),
      .path_fail_i          (path_fail_i),
      .path_fail_path_i     (path_fail_path_i),
      .ingress_drop_o       (ingress_drop)
  );

  // TIME BASE
  // TIME_LO is staged and TIME_HI loads both halves. Reading TIME_LO keeps
  // the high half of that instant for the next TIME_HI read. The high half
  // counts on a carry flop that is set in the cycle before the low half
  // wraps, so no 64-bit carry chain sits behind the widely loaded time.
  logic rd_time_lo;
  logic now_carry_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q           <= '0;
      now_carry_q     <= 1'b0;
      time_lo_stage_q <= '0;
      time_hi_latch_q <= '0;
    end else begin
      if (we_time_hi) begin
        now_q       <= {w_data_q, time_lo_stage_q};
        now_carry_q <= time_lo_stage_q == '1;
      end else begin
        now_q[DataW-1:0]     <= now_q[DataW-1:0] + DataW'(1);
        now_q[TimeW-1:DataW] <= now_q[TimeW-1:DataW] + (TimeW - DataW)'(now_carry_q);
        now_carry_q          <= now_q[DataW-1:0] == {{(DataW - 1) {1'b1}}, 1'b0};
      end
      if (we_time_lo) begin
        time_lo_stage_q <= w_data_q;
      end
      if (rd_time_lo) begin
        time_hi_latch_q <= now_q[TimeW-1:DataW];
      end
    end
  end

  assign now_o = now_q;

  // WORST FEEDBACK LATENCY
  // Any whole write clears the maximum, reserved bits included. A latency
  // reported in the cycle of the clear is dropped.
  logic [FbLatW-1:0] fb_lat_max_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fb_lat_max_q <= '0;
    end else if (we_fb_lat) begin
      fb_lat_max_q <= '0;
    end else if (fb_lat_valid_i && (fb_lat_i > fb_lat_max_q)) begin
      fb_lat_max_q <= fb_lat_i;
    end
  end

  // FLOW COMMANDS
  logic [DataW-1:0] cmd_rd_data;
  logic             busy_view;
  logic             cmd_error_event;

  rcc_csr_cmd #(
      .Cfg      (Cfg),
      .cmd_t    (cmd_t),
      .cmd_rsp_t(cmd_rsp_t)
  ) u_cmd (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_done_i    (init_done_i),
      .we_cmd_flow_i  (we_cmd_flow),
      .we_cmd_args_i  (we_cmd_args),
      .we_cmd_dest_i  (we_cmd_dest),
      .we_cmd_rate_i  (we_cmd_rate),
      .we_cmd_op_i    (we_cmd_op),
      .wr_data_i      (w_data_q),
      .rd_addr_i      (rd_addr),
      .rd_data_o      (cmd_rd_data),
      .busy_o         (busy_view),
      .cmd_valid_o    (cmd_valid_o),
      .cmd_ready_i    (cmd_ready_i),
      .cmd_o          (cmd_o),
      .cmd_rsp_valid_i(cmd_rsp_valid_i),
      .cmd_rsp_i      (cmd_rsp_i),
      .rx_cmd_done_i  (rx_cmd_done_i),
      .rx_cmd_error_i (rx_cmd_error_i),
      .error_o        (cmd_error_event)
  );

  // INTERRUPTS
  // A new event wins over a clear in the same cycle
  logic [IrqW-1:0] irq_set;
  logic [IrqW-1:0] irq_clear;
  logic [IrqW-1:0] irq_status_next;
  logic [IrqW-1:0] irq_enable_next;

  always_comb begin
    irq_set              = '0;
    irq_set[IrqBadDesc]  = ingress_drop;
    irq_set[IrqCmdError] = cmd_error_event;
    irq_set[IrqUnreach]  = unreach_i;
    irq_clear            = we_irq_status ? w_data_q[IrqW-1:0] : '0;
    irq_status_next      = (irq_status_q & ~irq_clear) | irq_set;
    irq_enable_next      = we_irq_enable ? w_data_q[IrqW-1:0] : irq_enable_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      irq_status_q <= irq_status_next;
      irq_enable_q <= irq_enable_next;
      irq_q        <= |(irq_status_next & irq_enable_next);
    end
  end

  assign irq_o = irq_q;

  // READ DECODE
  // Unmapped addresses read zero. The settings, command and counter blocks
  // read zero outside their own addresses, so the four sources are ORed.
  logic [DataW-1:0] local_rd_data;

  always_comb begin
    local_rd_data = '0;
    rd_time_lo    = 1'b0;

    case (rd_addr)
      RegId:        local_rd_data = RccIdValue;
      RegVersion:   local_rd_data = RccVersionValue;
      RegStatus:    local_rd_data = {30'd0, busy_view, init_done_i};
      RegTimeLo: begin
        local_rd_data = now_q[DataW-1:0];
        rd_time_lo    = rd_exec;
      end
      RegTimeHi:    local_rd_data = time_hi_latch_q;
      RegIrqStatus: local_rd_data = DataW'(irq_status_q);
      RegIrqEnable: local_rd_data = DataW'(irq_enable_q);
      RegFbLatMax:  local_rd_data = DataW'(fb_lat_max_q);
      default:      local_rd_data = '0;
    endcase
  end

  assign rd_value = local_rd_data | regs_rd_data | cmd_rd_data | count_rd_data;

  logic unused_csr;
  assign unused_csr = ^{s_axil_awprot, s_axil_arprot, aw_addr_q[1:0], ar_addr_q[1:0]};

  // ASSERTIONS
`ifndef SYNTHESIS
  // Slave side of every channel
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ))
  else $error("rcc_csr: write response changed while stalled");

  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ))
  else $error("rcc_csr: read data changed while stalled");

  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid |-> !s_axil_awready && !s_axil_wready)
  else $error("rcc_csr: write accepted with a response pending");

  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> !s_axil_arready)
  else $error("rcc_csr: read accepted with data pending");

  // Sampled on the falling edge, so that a reset which begins without an
  // edge of its own has had a rising clock edge to clear the flops
  a_ready_in_reset :
  assert property (@(negedge clk) !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready)
  else $error("rcc_csr: ready during reset");

  // Master side of every channel
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ))
  else $error("rcc_csr: write address changed while stalled");

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
      s_axil_wdata
  ) && $stable(
      s_axil_wstrb
  ))
  else $error("rcc_csr: write data changed while stalled");

  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ))
  else $error("rcc_csr: read address changed while stalled");

  a_now_steps :
  assert property (@(posedge clk) disable iff (!rst_n) live_q && !$past(
      we_time_hi
  ) |-> now_q == $past(
      now_q
  ) + TimeW'(1))
  else $error("rcc_csr: time base skipped");

  a_fb_lat_clear :
  assert property (@(posedge clk) disable iff (!rst_n) we_fb_lat |=> fb_lat_max_q == '0)
  else $error("rcc_csr: FB_LAT_MAX not cleared by its write");

  a_fb_lat_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(fb_lat_valid_i))
  else $error("rcc_csr: unknown feedback latency valid");
`endif

endmodule
