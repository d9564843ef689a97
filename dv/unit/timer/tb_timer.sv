// Unit test harness of rcc_timer with a build selector.
module tb_timer
  import rcc_pkg::*;
#(
    parameter int unsigned CfgSel = 0  // 0 full size, 1 narrow stored time
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic [  TimeW-1:0] now_i,
    output logic               init_done_o,
    input  logic               tx_req_valid_i,
    output logic               tx_req_ready_o,
    input  logic [FlowIdW-1:0] tx_req_flow_i,
    input  logic [ StampW-1:0] tx_req_deadline_i,
    input  logic               fb_req_valid_i,
    output logic               fb_req_ready_o,
    input  logic [        1:0] fb_req_kind_i,
    input  logic [FlowIdW-1:0] fb_req_flow_i,
    input  logic [ StampW-1:0] fb_req_deadline_i,
    input  logic [ StampW-1:0] fb_req_check_i,
    output logic               rto_valid_o,
    input  logic               rto_ready_i,
    output logic [FlowIdW-1:0] rto_flow_o,
    output logic [ StampW-1:0] rto_deadline_o
);

  localparam rcc_cfg_t Cfg = (CfgSel == 1) ? RccCfgNarrow : RccCfgFull;

  rcc_timer #(
      .Cfg(Cfg)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .now_i            (now_i),
      .init_done_o      (init_done_o),
      .tx_req_valid_i   (tx_req_valid_i),
      .tx_req_ready_o   (tx_req_ready_o),
      .tx_req_flow_i    (tx_req_flow_i),
      .tx_req_deadline_i(tx_req_deadline_i),
      .fb_req_valid_i   (fb_req_valid_i),
      .fb_req_ready_o   (fb_req_ready_o),
      .fb_req_kind_i    (fb_req_kind_i),
      .fb_req_flow_i    (fb_req_flow_i),
      .fb_req_deadline_i(fb_req_deadline_i),
      .fb_req_check_i   (fb_req_check_i),
      .rto_valid_o      (rto_valid_o),
      .check_room_i     (1'b1),
      .stream_wait_i    (1'b0),
      .rto_ready_i      (rto_ready_i),
      .rto_flow_o       (rto_flow_o),
      .rto_deadline_o   (rto_deadline_o),

      .grant_timeout_i     ('0),
      .grant_arm_i         ('0),
      .grant_clear_i       ('0),
      .grant_expire_valid_o(),
      .grant_expire_slot_o ()
  );

endmodule
