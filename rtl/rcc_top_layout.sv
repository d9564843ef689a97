// Resia-CC at the layout size of 1,024 flows and 256 destinations.
module rcc_top_layout
  import rcc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // AXI4-Lite registers
    input  logic [AxilAddrW-1:0] s_axil_awaddr,
    input  logic [AxilProtW-1:0] s_axil_awprot,
    input  logic                 s_axil_awvalid,
    output logic                 s_axil_awready,
    input  logic [AxilDataW-1:0] s_axil_wdata,
    input  logic [AxilStrbW-1:0] s_axil_wstrb,
    input  logic                 s_axil_wvalid,
    output logic                 s_axil_wready,
    output logic [AxilRespW-1:0] s_axil_bresp,
    output logic                 s_axil_bvalid,
    input  logic                 s_axil_bready,
    input  logic [AxilAddrW-1:0] s_axil_araddr,
    input  logic [AxilProtW-1:0] s_axil_arprot,
    input  logic                 s_axil_arvalid,
    output logic                 s_axil_arready,
    output logic [AxilDataW-1:0] s_axil_rdata,
    output logic [AxilRespW-1:0] s_axil_rresp,
    output logic                 s_axil_rvalid,
    input  logic                 s_axil_rready,

    // Feedback events
    input  logic [FbDescW-1:0] s_axis_fb_tdata,
    input  logic               s_axis_fb_tvalid,
    output logic               s_axis_fb_tready,

    // Transmit requests
    input  logic [ReqDescW-1:0] s_axis_req_tdata,
    input  logic                s_axis_req_tvalid,
    output logic                s_axis_req_tready,

    // Transmit decisions
    output logic [TxBeatW-1:0] m_axis_tx_tdata,
    output logic               m_axis_tx_tvalid,
    input  logic               m_axis_tx_tready,

    // Grants
    output logic [GrantDescW-1:0] m_axis_grant_tdata,
    output logic                  m_axis_grant_tvalid,
    input  logic                  m_axis_grant_tready,

    output logic irq
);

  rcc_top #(
      .Cfg(RccCfgLayout)
  ) u_rcc_top (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_axil_awaddr      (s_axil_awaddr),
      .s_axil_awprot      (s_axil_awprot),
      .s_axil_awvalid     (s_axil_awvalid),
      .s_axil_awready     (s_axil_awready),
      .s_axil_wdata       (s_axil_wdata),
      .s_axil_wstrb       (s_axil_wstrb),
      .s_axil_wvalid      (s_axil_wvalid),
      .s_axil_wready      (s_axil_wready),
      .s_axil_bresp       (s_axil_bresp),
      .s_axil_bvalid      (s_axil_bvalid),
      .s_axil_bready      (s_axil_bready),
      .s_axil_araddr      (s_axil_araddr),
      .s_axil_arprot      (s_axil_arprot),
      .s_axil_arvalid     (s_axil_arvalid),
      .s_axil_arready     (s_axil_arready),
      .s_axil_rdata       (s_axil_rdata),
      .s_axil_rresp       (s_axil_rresp),
      .s_axil_rvalid      (s_axil_rvalid),
      .s_axil_rready      (s_axil_rready),
      .s_axis_fb_tdata    (s_axis_fb_tdata),
      .s_axis_fb_tvalid   (s_axis_fb_tvalid),
      .s_axis_fb_tready   (s_axis_fb_tready),
      .s_axis_req_tdata   (s_axis_req_tdata),
      .s_axis_req_tvalid  (s_axis_req_tvalid),
      .s_axis_req_tready  (s_axis_req_tready),
      .m_axis_tx_tdata    (m_axis_tx_tdata),
      .m_axis_tx_tvalid   (m_axis_tx_tvalid),
      .m_axis_tx_tready   (m_axis_tx_tready),
      .m_axis_grant_tdata (m_axis_grant_tdata),
      .m_axis_grant_tvalid(m_axis_grant_tvalid),
      .m_axis_grant_tready(m_axis_grant_tready),
      .irq                (irq)
  );

endmodule
