// Unit test harness of rcc_ingress with flat ports and its own time base.
module tb_ingress
  import rcc_pkg::*;
#(
    parameter int unsigned RoomW = $clog2(RccCfgFull.fb_wbuf_depth + 1)
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              port_enable_i,
    output logic [                 TimeW-1:0] now_o,
    input  logic [  $bits(rcc_fb_desc_t)-1:0] s_axis_fb_tdata,
    input  logic                              s_axis_fb_tvalid,
    output logic                              s_axis_fb_tready,
    input  logic [ $bits(rcc_req_desc_t)-1:0] s_axis_req_tdata,
    input  logic                              s_axis_req_tvalid,
    output logic                              s_axis_req_tready,
    input  logic                              cmd_valid_i,
    output logic                              cmd_ready_o,
    input  logic [      $bits(rcc_cmd_t)-1:0] cmd_i,
    input  logic                              rto_valid_i,
    output logic                              rto_ready_o,
    input  logic [               FlowIdW-1:0] rto_flow_i,
    input  logic [                StampW-1:0] rto_deadline_i,
    input  logic [              CtxBanks-1:0] bank_block_i,
    input  logic [        CtxBanks*RoomW-1:0] fb_room_i,
    input  logic [              CtxBanks-1:0] drain_hold_i,
    input  logic                              pop_wait_i,
    output logic [              CtxBanks-1:0] tx_bank_hold_o,
    output logic                              issue_valid_o,
    output logic [   $bits(rcc_fb_evt_t)-1:0] issue_evt_o,
    output logic                              rx_valid_o,
    input  logic                              rx_ready_i,
    output logic [   $bits(rcc_rx_evt_t)-1:0] rx_evt_o,
    output logic                              probe_valid_o,
    input  logic                              probe_ready_i,
    output logic [$bits(rcc_probe_ack_t)-1:0] probe_o,
    output logic                              drop_valid_o,
    output logic [                       3:0] drop_reason_o
);

  // TIME BASE
  logic [TimeW-1:0] now_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + TimeW'(1);
    end
  end

  assign now_o = now_q;

  // UNIT
  rcc_fb_evt_t    issue_evt;
  rcc_rx_evt_t    rx_evt;
  rcc_probe_ack_t probe;
  rcc_drop_e      drop_reason;

  rcc_ingress #(
      .Cfg       (RccCfgFull),
      .fb_desc_t (rcc_fb_desc_t),
      .req_desc_t(rcc_req_desc_t),
      .evt_t     (rcc_fb_evt_t),
      .cmd_t     (rcc_cmd_t),
      .rx_evt_t  (rcc_rx_evt_t),
      .probe_t   (rcc_probe_ack_t)
  ) u_ingress (
      .clk              (clk),
      .rst_n            (rst_n),
      .port_enable_i    (port_enable_i),
      .now_i            (now_q),
      .s_axis_fb_tdata  (rcc_fb_desc_t'(s_axis_fb_tdata)),
      .s_axis_fb_tvalid (s_axis_fb_tvalid),
      .s_axis_fb_tready (s_axis_fb_tready),
      .s_axis_req_tdata (rcc_req_desc_t'(s_axis_req_tdata)),
      .s_axis_req_tvalid(s_axis_req_tvalid),
      .s_axis_req_tready(s_axis_req_tready),
      .cmd_valid_i      (cmd_valid_i),
      .cmd_ready_o      (cmd_ready_o),
      .cmd_i            (rcc_cmd_t'(cmd_i)),
      .rto_valid_i      (rto_valid_i),
      .rto_ready_o      (rto_ready_o),
      .rto_flow_i       (rto_flow_i),
      .rto_deadline_i   (rto_deadline_i),
      .bank_block_i     (bank_block_i),
      .fb_room_i        (fb_room_i),
      .restart_room_i   (1'b1),
      .drain_hold_i     (drain_hold_i),
      .pop_wait_i       (pop_wait_i),
      .tx_bank_hold_o   (tx_bank_hold_o),
      .issue_valid_o    (issue_valid_o),
      .issue_evt_o      (issue_evt),
      .issue_bank_o     (),
      .rx_valid_o       (rx_valid_o),
      .rx_ready_i       (rx_ready_i),
      .rx_evt_o         (rx_evt),
      .probe_valid_o    (probe_valid_o),
      .probe_ready_i    (probe_ready_i),
      .probe_o          (probe),
      .drop_valid_o     (drop_valid_o),
      .drop_reason_o    (drop_reason)
  );

  assign issue_evt_o   = issue_evt;
  assign rx_evt_o      = rx_evt;
  assign probe_o       = probe;
  assign drop_reason_o = drop_reason;

endmodule
