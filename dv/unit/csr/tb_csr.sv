// Unit test harness of rcc_csr with flat statistics ports.
module tb_csr
  import rcc_pkg::*;
(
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

    // Statistics pulses
    input logic               ev_valid_i,
    input logic [ ClassW-1:0] ev_cls_i,
    input logic [        3:0] ev_kind_i,
    input logic               ev_mark_i,
    input logic               dec_valid_i,
    input logic [ ClassW-1:0] dec_cls_i,
    input logic [  PathW-1:0] dec_path_i,
    input logic [   LenW-1:0] dec_len_i,
    input logic [        1:0] dec_kind_i,
    input logic               grant_valid_i,
    input logic [ ClassW-1:0] grant_cls_i,
    input logic [   LenW-1:0] grant_len_i,
    input logic               writeoff_valid_i,
    input logic [OffsetW-1:0] writeoff_bytes_i,
    input logic               rx_drop_valid_i,
    input logic               ingress_drop_valid_i,
    input logic [        3:0] ingress_drop_reason_i,
    input logic               pipe_drop_valid_i,
    input logic [        3:0] pipe_drop_reason_i,
    input logic [ ClassW-1:0] pipe_drop_cls_i,
    input logic               unreach_i,
    input logic               rto_event_i,
    input logic [ ClassW-1:0] rto_cls_i,
    input logic               rts_resend_i,
    input logic               timeout_valid_i,
    input logic [  PathW-1:0] timeout_path_i,
    input logic               path_fail_i,
    input logic [  PathW-1:0] path_fail_path_i,
    input logic               cmd_error_i,

    output logic irq_o
);

  localparam rcc_cfg_t Cfg = RccCfgFull;

  rcc_glb_cfg_t                        glb_cfg;
  rcc_cls_cfg_t    [NumClassesMax-1:0] cls_cfg;
  rcc_rx_cfg_t                         rx_cfg;
  rcc_rx_cls_cfg_t [NumClassesMax-1:0] rx_cls_cfg;
  logic            [        TimeW-1:0] now;
  logic                                cmd_valid;
  rcc_cmd_t                            cmd;
  rcc_ev_stat_t                        ev_stat;
  rcc_dec_stat_t                       dec_stat;
  rcc_grant_stat_t                     grant_stat;

  always_comb begin
    ev_stat                   = '0;
    ev_stat.valid             = ev_valid_i;
    ev_stat.cls               = ev_cls_i;
    ev_stat.kind              = rcc_ev_kind_e'(ev_kind_i);
    ev_stat.mark              = ev_mark_i;

    dec_stat                  = '0;
    dec_stat.valid            = dec_valid_i;
    dec_stat.cls              = dec_cls_i;
    dec_stat.path             = dec_path_i;
    dec_stat.len              = dec_len_i;
    dec_stat.kind             = dec_kind_i;

    grant_stat                = '0;
    grant_stat.grant_valid    = grant_valid_i;
    grant_stat.cls            = grant_cls_i;
    grant_stat.len            = grant_len_i;
    grant_stat.writeoff_valid = writeoff_valid_i;
    grant_stat.writeoff_bytes = writeoff_bytes_i;
    grant_stat.drop_valid     = rx_drop_valid_i;
  end

  // Every command completes at once, with the error that the test asks for
  rcc_cmd_rsp_t cmd_rsp;
  logic         cmd_rsp_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_rsp_valid_q <= 1'b0;
    end else begin
      cmd_rsp_valid_q <= cmd_valid && (cmd.op inside {CmdSetup, CmdTeardown, CmdModify, CmdRead});
    end
  end

  always_comb begin
    cmd_rsp       = '0;
    cmd_rsp.error = cmd_error_i;
  end

  rcc_csr #(
      .Cfg(Cfg)
  ) u_csr (
      .clk                  (clk),
      .rst_n                (rst_n),
      .s_axil_awaddr        (s_axil_awaddr),
      .s_axil_awprot        (s_axil_awprot),
      .s_axil_awvalid       (s_axil_awvalid),
      .s_axil_awready       (s_axil_awready),
      .s_axil_wdata         (s_axil_wdata),
      .s_axil_wstrb         (s_axil_wstrb),
      .s_axil_wvalid        (s_axil_wvalid),
      .s_axil_wready        (s_axil_wready),
      .s_axil_bresp         (s_axil_bresp),
      .s_axil_bvalid        (s_axil_bvalid),
      .s_axil_bready        (s_axil_bready),
      .s_axil_araddr        (s_axil_araddr),
      .s_axil_arprot        (s_axil_arprot),
      .s_axil_arvalid       (s_axil_arvalid),
      .s_axil_arready       (s_axil_arready),
      .s_axil_rdata         (s_axil_rdata),
      .s_axil_rresp         (s_axil_rresp),
      .s_axil_rvalid        (s_axil_rvalid),
      .s_axil_rready        (s_axil_rready),
      .init_done_i          (1'b1),
      .now_o                (now),
      .glb_cfg_o            (glb_cfg),
      .cls_cfg_o            (cls_cfg),
      .rx_cfg_o             (rx_cfg),
      .rx_cls_cfg_o         (rx_cls_cfg),
      .cmd_valid_o          (cmd_valid),
      .cmd_ready_i          (1'b1),
      .cmd_o                (cmd),
      .cmd_rsp_valid_i      (cmd_rsp_valid_q),
      .cmd_rsp_i            (cmd_rsp),
      .rx_cmd_done_i        (1'b0),
      .rx_cmd_error_i       (1'b0),
      .ingress_drop_valid_i (ingress_drop_valid_i),
      .ingress_drop_reason_i(rcc_drop_e'(ingress_drop_reason_i)),
      .pipe_drop_valid_i    (pipe_drop_valid_i),
      .pipe_drop_reason_i   (rcc_drop_e'(pipe_drop_reason_i)),
      .pipe_drop_cls_i      (pipe_drop_cls_i),
      .ev_stat_i            (ev_stat),
      .dec_stat_i           (dec_stat),
      .unreach_i            (unreach_i),
      .grant_stat_i         (grant_stat),
      .rto_event_i          (rto_event_i),
      .rto_cls_i            (rto_cls_i),
      .rts_resend_i         (rts_resend_i),
      .timeout_valid_i      (timeout_valid_i),
      .timeout_path_i       (timeout_path_i),
      .path_fail_i          (path_fail_i),
      .path_fail_path_i     (path_fail_path_i),
      .fb_lat_valid_i       (1'b0),
      .fb_lat_i             ('0),
      .irq_o                (irq_o)
  );

  logic unused_tb;
  assign unused_tb = ^{glb_cfg, cls_cfg, rx_cfg, rx_cls_cfg, now, cmd};

endmodule
