// Context store at the test build size, for the unit testbench.
module tb_ctx_store
  import rcc_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  rcc_cls_cfg_t [NumClassesMax-1:0]      cls_cfg_i,
    input  logic         [         LenW-1:0]      mtu_i,
    input  logic         [        TimeW-1:0]      now_i,
    output logic                                  init_done_o,
    input  logic                                  issue_valid_i,
    input  rcc_fb_evt_t                           issue_evt_i,
    output logic         [     CtxBanks-1:0]      bank_block_o,
    output logic         [     CtxBanks-1:0]      drain_hold_o,
    output logic         [     CtxBanks-1:0][4:0] fb_room_o,
    output logic         [                  4:0]  fb_wbuf_used_o,
    output logic         [                  3:0]  tx_wbuf_used_o,
    input  logic                                  tx_rd_valid_i,
    input  logic         [      FlowIdW-1:0]      tx_rd_flow_i,
    output logic                                  tx_rd_data_valid_o,
    output rcc_fb_ctx_t                           tx_rd_fb_o,
    output rcc_tx_ctx_t                           tx_rd_tx_o,
    input  logic                                  tx_wr_valid_i,
    input  logic         [      FlowIdW-1:0]      tx_wr_flow_i,
    input  rcc_tx_ctx_t                           tx_wr_data_i,
    output logic         [     CtxBanks-1:0][2:0] tx_wbuf_free_o,
    output logic                                  wake_valid_o,
    output rcc_wake_t                             wake_o,
    output logic                                  cmd_rsp_valid_o,
    output rcc_cmd_rsp_t                          cmd_rsp_o,
    output logic                                  drop_valid_o,
    output rcc_drop_e                             drop_reason_o,
    output logic         [       ClassW-1:0]      drop_cls_o,
    output logic                                  fb_lat_valid_o,
    output logic         [       FbLatW-1:0]      fb_lat_o,
    output logic                                  timer_req_valid_o,
    output logic         [                  1:0]  timer_req_kind_o,
    output logic         [      FlowIdW-1:0]      timer_req_flow_o,
    output logic         [       StampW-1:0]      timer_req_deadline_o,
    output logic         [       StampW-1:0]      timer_req_check_o,
    output logic                                  rto_event_o,
    output logic                                  rts_resend_o,
    output logic                                  fail_valid_o,
    output logic         [      DestIdW-1:0]      fail_dest_o,
    output logic         [        PathW-1:0]      fail_path_o,
    output logic                                  fb_wr_valid_o,
    output logic         [      FlowIdW-1:0]      fb_wr_flow_o,
    output rcc_fb_ctx_t                           fb_wr_data_o
);

  // The store is held in reset from time zero until the testbench has held
  // rst_n low, so a random start state never reaches its assertions unreset.
  // A low level at a clock edge counts as well as a falling edge, because a
  // two-state simulator starts rst_n at 0 and sees no edge when it is driven
  // low.
  logic reset_seen = 1'b0;
  logic store_rst_n;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  assign store_rst_n = rst_n && reset_seen;

  rcc_timer_kind_e timer_kind;

  // The store reads only the MTU of the global registers
  rcc_glb_cfg_t glb_cfg;

  always_comb begin
    glb_cfg     = '0;
    glb_cfg.mtu = mtu_i;
  end

  rcc_ctx_store #(
      .Cfg      (RccCfgNarrow),
      .evt_t    (rcc_fb_evt_t),
      .fb_ctx_t (rcc_fb_ctx_t),
      .tx_ctx_t (rcc_tx_ctx_t),
      .wake_t   (rcc_wake_t),
      .cmd_rsp_t(rcc_cmd_rsp_t),
      // Checks here are counted at issue, up to one a cycle, and the timer
      // takes every request, so the queue covers the pipeline depth.
      .TimerQueueDepth(16)
  ) u_dut (
      .clk               (clk),
      .rst_n             (store_rst_n),
      .glb_cfg_i         (glb_cfg),
      .cls_cfg_i         (cls_cfg_i),
      .now_i             (now_i),
      .init_done_o       (init_done_o),
      .issue_valid_i     (issue_valid_i),
      .issue_evt_i       (issue_evt_i),
      .issue_bank_i      (CtxBanks'(1) << bank_of(issue_evt_i.flow)),
      .bank_block_o      (bank_block_o),
      .drain_hold_o      (drain_hold_o),
      .fb_room_o         (fb_room_o),
      .tx_rd_valid_i     (tx_rd_valid_i),
      .tx_rd_flow_i      (tx_rd_flow_i),
      .tx_rd_data_valid_o(tx_rd_data_valid_o),
      .tx_rd_fb_o        (tx_rd_fb_o),
      .tx_rd_tx_o        (tx_rd_tx_o),
      .tx_wr_valid_i     (tx_wr_valid_i),
      .tx_wr_flow_i      (tx_wr_flow_i),
      .tx_wr_data_i      (tx_wr_data_i),
      .tx_wbuf_free_o    (tx_wbuf_free_o),
      .wake_valid_o      (wake_valid_o),
      .wake_o            (wake_o),
      .cmd_rsp_valid_o   (cmd_rsp_valid_o),
      .cmd_rsp_o         (cmd_rsp_o),
      .drop_valid_o      (drop_valid_o),
      .drop_reason_o     (drop_reason_o),
      .drop_cls_o        (drop_cls_o),
      .timer_req_valid_o   (timer_req_valid_o),
      .timer_req_ready_i   (1'b1),
      .timer_req_kind_o    (timer_kind),
      .timer_req_flow_o    (timer_req_flow_o),
      .timer_req_deadline_o(timer_req_deadline_o),
      .timer_req_check_o   (timer_req_check_o),
      .rto_event_o         (rto_event_o),
      .rts_resend_o        (rts_resend_o),
      .rto_cls_o           (),
      .check_take_i        (issue_valid_i && (issue_evt_i.kind == EvRtoCheck)),
      .check_room_o        (),
      .sample_valid_o      (),
      .sample_dest_o       (),
      .sample_path_o       (),
      .sample_qdepth_o     (),
      .sample_ack_o        (),
      .fail_valid_o        (fail_valid_o),
      .fail_dest_o         (fail_dest_o),
      .fail_path_o         (fail_path_o),
      .fb_lat_valid_o    (fb_lat_valid_o),
      .fb_lat_o          (fb_lat_o)
  );

  assign timer_req_kind_o = timer_kind;

  // Every FB write as it enters its write buffer, for the model to check
  assign fb_wr_valid_o = u_dut.u_banks.fb_wr_fire;
  assign fb_wr_flow_o  = u_dut.write_result.flow;
  assign fb_wr_data_o  = u_dut.write_fb;

  // Writes waiting in the shared write buffers
  assign fb_wbuf_used_o = u_dut.u_banks.fb_total;
  assign tx_wbuf_used_o = u_dut.u_banks.tx_total;

endmodule
