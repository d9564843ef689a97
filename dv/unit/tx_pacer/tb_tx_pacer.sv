// Unit test harness of rcc_tx_pacer with flat ports.
module tb_tx_pacer
  import rcc_pkg::*;
#(
    parameter int unsigned CfgSel = 0  // 0 full size, 1 narrow stored time
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic [        TimeW-1:0] now_i,
    input  logic                     now_free_i,
    output logic [        TimeW-1:0] now_o,
    output logic                     init_done_o,
    output logic                     restart_room_o,
    input  logic                     wake_valid_i,
    input  logic [      FlowIdW-1:0] wake_flow_i,
    input  logic [       ClassW-1:0] wake_cls_i,
    input  logic                     wake_restart_i,
    input  logic                     wake_cmd_i,
    input  logic [     CtxBanks-1:0] bank_ok_i,
    output logic [NumClassesMax-1:0] cls_ready_o,
    input  logic                     pop_valid_i,
    input  logic [       ClassW-1:0] pop_cls_i,
    output logic [      FlowIdW-1:0] pop_flow_o,
    input  logic                     done_valid_i,
    input  logic [              1:0] done_action_i,
    input  logic [      FlowIdW-1:0] done_flow_i,
    input  logic [       ClassW-1:0] done_cls_i,
    input  logic [       StampW-1:0] done_time_i
);

  localparam rcc_cfg_t Cfg = (CfgSel == 1) ? RccCfgNarrow : RccCfgFull;

  // Free-running time, so long idle stretches run without the testbench
  logic [TimeW-1:0] now_free_q;

  assign now_o = now_free_i ? now_free_q : now_i;

  always_ff @(posedge clk) now_free_q <= now_o + 1'b1;

  rcc_wake_t    wake;
  rcc_tx_done_t done;

  assign wake.flow      = wake_flow_i;
  assign wake.cls       = wake_cls_i;
  assign wake.restart   = wake_restart_i;
  assign done.time_next = done_time_i;
  assign done.flow      = done_flow_i;
  assign done.cls       = done_cls_i;
  assign done.action    = rcc_done_action_e'(done_action_i);

  rcc_tx_pacer #(
      .Cfg   (Cfg),
      .wake_t(rcc_wake_t),
      .done_t(rcc_tx_done_t)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .now_i       (now_o),
      .init_done_o (init_done_o),
      .restart_room_o(restart_room_o),
      .wake_valid_i(wake_valid_i),
      .wake_i      (wake),
      .wake_cmd_i  (wake_cmd_i),
      .bank_ok_i   (bank_ok_i),
      .cls_ready_o (cls_ready_o),
      .pop_valid_i (pop_valid_i),
      .pop_cls_i   (pop_cls_i),
      .pop_flow_o  (pop_flow_o),
      .done_valid_i(done_valid_i),
      .done_i      (done)
  );

endmodule
