// Resia-CC congestion-control and pacing engine, top level.
module rcc_top
  import rcc_pkg::*;
#(
    parameter rcc_cfg_t Cfg = RccCfgFull
) (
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

    // Transmit decisions, two slots per beat
    output logic [TxBeatW-1:0] m_axis_tx_tdata,
    output logic               m_axis_tx_tvalid,
    input  logic               m_axis_tx_tready,

    // Grants
    output logic [GrantDescW-1:0] m_axis_grant_tdata,
    output logic                  m_axis_grant_tvalid,
    input  logic                  m_axis_grant_tready,

    output logic irq
);

  // CONFIGURATION AND TIME
  rcc_glb_cfg_t                        glb_cfg;
  rcc_cls_cfg_t    [NumClassesMax-1:0] cls_cfg;
  rcc_rx_cfg_t                         rx_cfg;
  rcc_rx_cls_cfg_t [NumClassesMax-1:0] rx_cls_cfg;
  logic            [        TimeW-1:0] now;
  logic                                init_done;
  logic                                ctx_init_done;
  logic                                pacer_init_done;
  logic                                grant_init_done;
  logic                                path_init_done;
  logic                                timer_init_done;

  assign init_done = ctx_init_done & pacer_init_done & grant_init_done & path_init_done &
                     timer_init_done;

  // INTER-UNIT SIGNALS
  localparam int unsigned FbRoomW = $clog2(Cfg.fb_wbuf_depth + 1);

  logic                                             cmd_valid;
  logic                                             cmd_ready;
  rcc_cmd_t                                         cmd;
  logic                                             cmd_rsp_valid;
  rcc_cmd_rsp_t                                     cmd_rsp;
  logic                                             rx_cmd_done;
  logic                                             rx_cmd_error;

  logic                                             rto_valid;
  logic                                             rto_ready;
  logic            [      FlowIdW-1:0]              rto_flow;
  logic            [       StampW-1:0]              rto_deadline;
  logic                                             timer_req_valid;
  logic                                             timer_req_ready;
  rcc_timer_kind_e                                  timer_req_kind;
  logic            [      FlowIdW-1:0]              timer_req_flow;
  logic            [       StampW-1:0]              timer_req_deadline;
  logic            [       StampW-1:0]              timer_req_check;
  logic                                             rto_event;
  logic            [       ClassW-1:0]              rto_cls;
  logic                                             rts_resend;
  logic                                             check_room;

  logic                                             sample_valid;
  logic            [      DestIdW-1:0]              sample_dest;
  logic            [        PathW-1:0]              sample_path;
  logic            [       DepthW-1:0]              sample_qdepth;
  logic                                             sample_ack;
  logic                                             fail_valid;
  logic            [      DestIdW-1:0]              fail_dest;
  logic            [        PathW-1:0]              fail_path;
  rcc_ev_stat_t                                     ev_stat;

  logic                                             issue_valid;
  rcc_fb_evt_t                                      issue_evt;
  logic            [     CtxBanks-1:0]              issue_bank;
  logic            [     CtxBanks-1:0]              bank_block;
  logic            [     CtxBanks-1:0]              drain_hold;
  logic            [     CtxBanks-1:0][FbRoomW-1:0] fb_room;
  logic                                             restart_room;
  logic            [     CtxBanks-1:0]              tx_bank_hold;
  logic                                             pop_wait;

  logic                                             rx_valid;
  logic                                             rx_ready;
  rcc_rx_evt_t                                      rx_evt;
  logic                                             probe_valid;
  logic                                             probe_ready;
  rcc_probe_ack_t                                   probe_ack;

  logic                                             ingress_drop_valid;
  rcc_drop_e                                        ingress_drop_reason;
  logic                                             pipe_drop_valid;
  rcc_drop_e                                        pipe_drop_reason;
  logic            [       ClassW-1:0]              pipe_drop_cls;
  logic                                             fb_lat_valid;
  logic            [       FbLatW-1:0]              fb_lat;

  logic                                             wake_valid;
  rcc_wake_t                                        wake;

  logic                                             tx_rd_valid;
  logic            [      FlowIdW-1:0]              tx_rd_flow;
  logic                                             tx_rd_data_valid;
  rcc_fb_ctx_t                                      tx_rd_fb;
  rcc_tx_ctx_t                                      tx_rd_tx;
  logic                                             tx_wr_valid;
  logic            [      FlowIdW-1:0]              tx_wr_flow;
  rcc_tx_ctx_t                                      tx_wr_data;
  logic            [     CtxBanks-1:0][        2:0] tx_wbuf_free;

  logic            [NumClassesMax-1:0]              cls_ready;
  logic            [NumClassesMax-1:0]              cls_listed;
  logic            [     CtxBanks-1:0]              bank_ok;
  logic                                             pop_valid;
  logic            [       ClassW-1:0]              pop_cls;
  logic            [      FlowIdW-1:0]              pop_flow;
  logic                                             done_valid;
  rcc_tx_done_t                                     done;

  rcc_dec_stat_t                                    dec_stat;

  // Path selection, probes and timer arms
  logic                                             choose_req_valid;
  logic            [      DestIdW-1:0]              choose_req_dest;
  logic            [        PathW-1:0]              choose_req_cur;
  rcc_policy_e                                      choose_req_policy;
  logic                                             choose_req_gap;
  logic                                             choose_rsp_valid;
  logic            [        PathW-1:0]              choose_rsp_path;
  logic                                             choose_rsp_none;
  logic                                             probe_dec_valid;
  logic                                             probe_dec_ready;
  logic            [      DestIdW-1:0]              probe_dec_dest;
  logic            [        PathW-1:0]              probe_dec_path;
  logic                                             timer_arm_valid;
  logic                                             timer_arm_ready;
  logic            [      FlowIdW-1:0]              timer_arm_flow;
  logic            [       StampW-1:0]              timer_arm_deadline;
  logic                                             tx_unreach;

  logic                                             path_fail;
  logic            [        PathW-1:0]              path_fail_path;
  rcc_grant_stat_t                                  grant_stat;

  // Receive side
  localparam int unsigned GrantSlots = NumClassesMax * Cfg.overcommit;
  localparam int unsigned GrantSlotW = $clog2(GrantSlots);

  logic [   GrantSlots-1:0]              slot_live;
  logic [   GrantSlots-1:0]              slot_grantable;
  logic [   GrantSlots-1:0][OffsetW-1:0] slot_remaining;
  logic [   GrantSlots-1:0][OffsetW-1:0] slot_granted;
  logic [   GrantSlots-1:0][FlowIdW-1:0] slot_flow;
  logic [   GrantSlots-1:0][   GenW-1:0] slot_gen;
  logic [   GrantSlots-1:0]              slot_kill;
  logic [   GrantSlots-1:0]              slot_busy;
  logic                                  slot_grant_valid;
  logic [   GrantSlotW-1:0]              slot_grant_slot;
  logic [      OffsetW-1:0]              slot_grant_end;
  logic                                  sched_writeoff_valid;
  logic [      OffsetW-1:0]              sched_writeoff_bytes;
  logic                                  sched_drop_valid;
  logic [   GrantSlots-1:0]              grant_timer_arm;
  logic [   GrantSlots-1:0]              grant_timer_clear;
  logic                                  grant_timer_expire_valid;
  logic [   GrantSlotW-1:0]              grant_timer_expire_slot;
  logic [NumClassesMax-1:0][ StampW-1:0] grant_timeout;

  always_comb begin
    for (int c = 0; c < NumClassesMax; c++) grant_timeout[c] = rx_cls_cfg[c].grant_timeout;
  end


  // CONTROL AND STATISTICS
  rcc_csr #(
      .Cfg         (Cfg),
      .cmd_t       (rcc_cmd_t),
      .cmd_rsp_t   (rcc_cmd_rsp_t),
      .dec_stat_t  (rcc_dec_stat_t),
      .ev_stat_t   (rcc_ev_stat_t),
      .grant_stat_t(rcc_grant_stat_t)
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
      .init_done_i          (init_done),
      .now_o                (now),
      .glb_cfg_o            (glb_cfg),
      .cls_cfg_o            (cls_cfg),
      .rx_cfg_o             (rx_cfg),
      .rx_cls_cfg_o         (rx_cls_cfg),
      .cmd_valid_o          (cmd_valid),
      .cmd_ready_i          (cmd_ready),
      .cmd_o                (cmd),
      .cmd_rsp_valid_i      (cmd_rsp_valid),
      .cmd_rsp_i            (cmd_rsp),
      .rx_cmd_done_i        (rx_cmd_done),
      .rx_cmd_error_i       (rx_cmd_error),
      .ingress_drop_valid_i (ingress_drop_valid),
      .ingress_drop_reason_i(ingress_drop_reason),
      .pipe_drop_valid_i    (pipe_drop_valid),
      .pipe_drop_reason_i   (pipe_drop_reason),
      .pipe_drop_cls_i      (pipe_drop_cls),
      .ev_stat_i            (ev_stat),
      .dec_stat_i           (dec_stat),
      .unreach_i            (tx_unreach),
      .grant_stat_i         (grant_stat),
      .rto_event_i          (rto_event),
      .rto_cls_i            (rto_cls),
      .rts_resend_i         (rts_resend),
      .timeout_valid_i      (fail_valid),
      .timeout_path_i       (fail_path),
      .path_fail_i          (path_fail),
      .path_fail_path_i     (path_fail_path),
      .fb_lat_valid_i       (fb_lat_valid),
      .fb_lat_i             (fb_lat),
      .irq_o                (irq)
  );

  // EVENT INGRESS
  rcc_ingress #(
      .Cfg       (Cfg),
      .fb_desc_t (rcc_fb_desc_t),
      .req_desc_t(rcc_req_desc_t),
      .evt_t     (rcc_fb_evt_t),
      .cmd_t     (rcc_cmd_t),
      .rx_evt_t  (rcc_rx_evt_t),
      .probe_t   (rcc_probe_ack_t)
  ) u_ingress (
      .clk              (clk),
      .rst_n            (rst_n),
      .port_enable_i    (init_done),
      .now_i            (now),
      .s_axis_fb_tdata  (s_axis_fb_tdata),
      .s_axis_fb_tvalid (s_axis_fb_tvalid),
      .s_axis_fb_tready (s_axis_fb_tready),
      .s_axis_req_tdata (s_axis_req_tdata),
      .s_axis_req_tvalid(s_axis_req_tvalid),
      .s_axis_req_tready(s_axis_req_tready),
      .cmd_valid_i      (cmd_valid),
      .cmd_ready_o      (cmd_ready),
      .cmd_i            (cmd),
      .rto_valid_i      (rto_valid),
      .rto_ready_o      (rto_ready),
      .rto_flow_i       (rto_flow),
      .rto_deadline_i   (rto_deadline),
      .bank_block_i     (bank_block),
      .fb_room_i        (fb_room),
      .restart_room_i   (restart_room),
      .drain_hold_i     (drain_hold),
      .pop_wait_i       (pop_wait),
      .tx_bank_hold_o   (tx_bank_hold),
      .issue_valid_o    (issue_valid),
      .issue_evt_o      (issue_evt),
      .issue_bank_o     (issue_bank),
      .rx_valid_o       (rx_valid),
      .rx_ready_i       (rx_ready),
      .rx_evt_o         (rx_evt),
      .probe_valid_o    (probe_valid),
      .probe_ready_i    (probe_ready),
      .probe_o          (probe_ack),
      .drop_valid_o     (ingress_drop_valid),
      .drop_reason_o    (ingress_drop_reason)
  );

  // FLOW CONTEXT STORE AND FEEDBACK PIPELINE
  rcc_ctx_store #(
      .Cfg      (Cfg),
      .evt_t    (rcc_fb_evt_t),
      .fb_ctx_t (rcc_fb_ctx_t),
      .tx_ctx_t (rcc_tx_ctx_t),
      .wake_t   (rcc_wake_t),
      .cmd_rsp_t(rcc_cmd_rsp_t),
      .ev_stat_t(rcc_ev_stat_t)
  ) u_ctx_store (
      .clk                 (clk),
      .rst_n               (rst_n),
      .glb_cfg_i           (glb_cfg),
      .cls_cfg_i           (cls_cfg),
      .now_i               (now),
      .init_done_o         (ctx_init_done),
      .issue_valid_i       (issue_valid),
      .issue_evt_i         (issue_evt),
      .issue_bank_i        (issue_bank),
      .bank_block_o        (bank_block),
      .drain_hold_o        (drain_hold),
      .fb_room_o           (fb_room),
      .tx_rd_valid_i       (tx_rd_valid),
      .tx_rd_flow_i        (tx_rd_flow),
      .tx_rd_data_valid_o  (tx_rd_data_valid),
      .tx_rd_fb_o          (tx_rd_fb),
      .tx_rd_tx_o          (tx_rd_tx),
      .tx_wr_valid_i       (tx_wr_valid),
      .tx_wr_flow_i        (tx_wr_flow),
      .tx_wr_data_i        (tx_wr_data),
      .tx_wbuf_free_o      (tx_wbuf_free),
      .wake_valid_o        (wake_valid),
      .wake_o              (wake),
      .cmd_rsp_valid_o     (cmd_rsp_valid),
      .cmd_rsp_o           (cmd_rsp),
      .drop_valid_o        (pipe_drop_valid),
      .drop_reason_o       (pipe_drop_reason),
      .drop_cls_o          (pipe_drop_cls),
      .timer_req_valid_o   (timer_req_valid),
      .timer_req_ready_i   (timer_req_ready),
      .timer_req_kind_o    (timer_req_kind),
      .timer_req_flow_o    (timer_req_flow),
      .timer_req_deadline_o(timer_req_deadline),
      .timer_req_check_o   (timer_req_check),
      .rto_event_o         (rto_event),
      .rts_resend_o        (rts_resend),
      .rto_cls_o           (rto_cls),
      .check_take_i        (rto_ready),
      .check_room_o        (check_room),
      .sample_valid_o      (sample_valid),
      .sample_dest_o       (sample_dest),
      .sample_path_o       (sample_path),
      .sample_qdepth_o     (sample_qdepth),
      .sample_ack_o        (sample_ack),
      .fail_valid_o        (fail_valid),
      .fail_dest_o         (fail_dest),
      .fail_path_o         (fail_path),
      .ev_stat_o           (ev_stat),
      .fb_lat_valid_o      (fb_lat_valid),
      .fb_lat_o            (fb_lat)
  );

  // TRANSMIT PACER
  rcc_tx_pacer #(
      .Cfg   (Cfg),
      .wake_t(rcc_wake_t),
      .done_t(rcc_tx_done_t)
  ) u_tx_pacer (
      .clk           (clk),
      .rst_n         (rst_n),
      .now_i         (now),
      .init_done_o   (pacer_init_done),
      .restart_room_o(restart_room),
      .wake_valid_i  (wake_valid),
      .wake_i        (wake),
      .wake_cmd_i    (cmd_rsp_valid),
      .bank_ok_i     (bank_ok),
      .cls_ready_o   (cls_ready),
      .cls_listed_o  (cls_listed),
      .pop_valid_i   (pop_valid),
      .pop_cls_i     (pop_cls),
      .pop_flow_o    (pop_flow),
      .done_valid_i  (done_valid),
      .done_i        (done)
  );

  // TRANSMIT ARBITER
  rcc_tx_arbiter #(
      .Cfg          (Cfg),
      .ChooseLatency(PathChooseLatency),
      .fb_ctx_t     (rcc_fb_ctx_t),
      .tx_ctx_t     (rcc_tx_ctx_t),
      .done_t       (rcc_tx_done_t),
      .beat_t       (rcc_tx_beat_t)
  ) u_tx_arbiter (
      .clk                 (clk),
      .rst_n               (rst_n),
      .glb_cfg_i           (glb_cfg),
      .cls_cfg_i           (cls_cfg),
      .now_i               (now),
      .cls_ready_i         (cls_ready),
      .cls_listed_i        (cls_listed),
      .bank_ok_o           (bank_ok),
      .pop_wait_o          (pop_wait),
      .pop_valid_o         (pop_valid),
      .pop_cls_o           (pop_cls),
      .pop_flow_i          (pop_flow),
      .done_valid_o        (done_valid),
      .done_o              (done),
      .fb_bank_hold_i      (tx_bank_hold),
      .tx_rd_valid_o       (tx_rd_valid),
      .tx_rd_flow_o        (tx_rd_flow),
      .tx_rd_data_valid_i  (tx_rd_data_valid),
      .tx_rd_fb_i          (tx_rd_fb),
      .tx_rd_tx_i          (tx_rd_tx),
      .tx_wr_valid_o       (tx_wr_valid),
      .tx_wr_flow_o        (tx_wr_flow),
      .tx_wr_data_o        (tx_wr_data),
      .tx_wbuf_free_i      (tx_wbuf_free),
      .choose_valid_o      (choose_req_valid),
      .choose_dest_o       (choose_req_dest),
      .choose_cur_o        (choose_req_cur),
      .choose_policy_o     (choose_req_policy),
      .choose_gap_o        (choose_req_gap),
      .choose_valid_i      (choose_rsp_valid),
      .choose_path_i       (choose_rsp_path),
      .choose_none_i       (choose_rsp_none),
      .probe_dec_valid_i   (probe_dec_valid),
      .probe_dec_ready_o   (probe_dec_ready),
      .probe_dec_dest_i    (probe_dec_dest),
      .probe_dec_path_i    (probe_dec_path),
      .timer_req_valid_o   (timer_arm_valid),
      .timer_req_ready_i   (timer_arm_ready),
      .timer_req_flow_o    (timer_arm_flow),
      .timer_req_deadline_o(timer_arm_deadline),
      .m_axis_tx_tdata     (m_axis_tx_tdata),
      .m_axis_tx_tvalid    (m_axis_tx_tvalid),
      .m_axis_tx_tready    (m_axis_tx_tready),
      .unreach_o           (tx_unreach),
      .dec_stat_o          (dec_stat)
  );

  // GRANT SCHEDULER
  rcc_grant_sched #(
      .Cfg     (Cfg),
      .rx_evt_t(rcc_rx_evt_t)
  ) u_grant_sched (
      .clk                 (clk),
      .rst_n               (rst_n),
      .rx_cls_cfg_i        (rx_cls_cfg),
      .init_done_o         (grant_init_done),
      .rx_valid_i          (rx_valid),
      .rx_ready_o          (rx_ready),
      .rx_evt_i            (rx_evt),
      .rx_cmd_done_o       (rx_cmd_done),
      .rx_cmd_error_o      (rx_cmd_error),
      .slot_live_o         (slot_live),
      .slot_grantable_o    (slot_grantable),
      .slot_remaining_o    (slot_remaining),
      .slot_granted_o      (slot_granted),
      .slot_flow_o         (slot_flow),
      .slot_gen_o          (slot_gen),
      .slot_kill_o         (slot_kill),
      .slot_busy_i         (slot_busy),
      .grant_valid_i       (slot_grant_valid),
      .grant_slot_i        (slot_grant_slot),
      .grant_end_i         (slot_grant_end),
      .writeoff_valid_o    (sched_writeoff_valid),
      .writeoff_bytes_o    (sched_writeoff_bytes),
      .drop_valid_o        (sched_drop_valid),
      .timer_arm_o         (grant_timer_arm),
      .timer_clear_o       (grant_timer_clear),
      .timer_expire_valid_i(grant_timer_expire_valid),
      .timer_expire_slot_i (grant_timer_expire_slot)
  );

  // GRANT PACER
  rcc_grant_pacer #(
      .Cfg         (Cfg),
      .grant_desc_t(rcc_grant_desc_t),
      .grant_stat_t(rcc_grant_stat_t)
  ) u_grant_pacer (
      .clk                (clk),
      .rst_n              (rst_n),
      .now_i              (now),
      .glb_cfg_i          (glb_cfg),
      .cls_cfg_i          (cls_cfg),
      .rx_cfg_i           (rx_cfg),
      .slot_live_i        (slot_live),
      .slot_grantable_i   (slot_grantable),
      .slot_remaining_i   (slot_remaining),
      .slot_granted_i     (slot_granted),
      .slot_flow_i        (slot_flow),
      .slot_gen_i         (slot_gen),
      .slot_kill_i        (slot_kill),
      .grant_valid_o      (slot_grant_valid),
      .grant_slot_o       (slot_grant_slot),
      .grant_end_o        (slot_grant_end),
      .slot_busy_o        (slot_busy),
      .writeoff_valid_i   (sched_writeoff_valid),
      .writeoff_bytes_i   (sched_writeoff_bytes),
      .drop_valid_i       (sched_drop_valid),
      .m_axis_grant_tdata (m_axis_grant_tdata),
      .m_axis_grant_tvalid(m_axis_grant_tvalid),
      .m_axis_grant_tready(m_axis_grant_tready),
      .grant_stat_o       (grant_stat)
  );

  // PATH SELECTOR
  rcc_path_sel #(
      .Cfg        (Cfg),
      .glb_cfg_t  (rcc_glb_cfg_t),
      .probe_ack_t(rcc_probe_ack_t)
  ) u_path_sel (
      .clk              (clk),
      .rst_n            (rst_n),
      .glb_cfg_i        (glb_cfg),
      .now_i            (now),
      .init_done_o      (path_init_done),
      .choose_valid_i   (choose_req_valid),
      .choose_dest_i    (choose_req_dest),
      .choose_cur_i     (choose_req_cur),
      .choose_policy_i  (choose_req_policy),
      .choose_gap_i     (choose_req_gap),
      .choose_valid_o   (choose_rsp_valid),
      .choose_path_o    (choose_rsp_path),
      .choose_none_o    (choose_rsp_none),
      .sample_valid_i   (sample_valid),
      .sample_dest_i    (sample_dest),
      .sample_path_i    (sample_path),
      .sample_qdepth_i  (sample_qdepth),
      .sample_ack_i     (sample_ack),
      .fail_valid_i     (fail_valid),
      .fail_dest_i      (fail_dest),
      .fail_path_i      (fail_path),
      .probe_valid_i    (probe_valid),
      .probe_ready_o    (probe_ready),
      .probe_i          (probe_ack),
      .probe_dec_valid_o(probe_dec_valid),
      .probe_dec_ready_i(probe_dec_ready),
      .probe_dec_dest_o (probe_dec_dest),
      .probe_dec_path_o (probe_dec_path),
      .path_fail_o      (path_fail),
      .path_fail_path_o (path_fail_path)
  );

  // TIMER UNIT
  rcc_timer #(
      .Cfg(Cfg)
  ) u_timer (
      .clk                 (clk),
      .rst_n               (rst_n),
      .now_i               (now),
      .init_done_o         (timer_init_done),
      .tx_req_valid_i      (timer_arm_valid),
      .tx_req_ready_o      (timer_arm_ready),
      .tx_req_flow_i       (timer_arm_flow),
      .tx_req_deadline_i   (timer_arm_deadline),
      .fb_req_valid_i      (timer_req_valid),
      .fb_req_ready_o      (timer_req_ready),
      .fb_req_kind_i       (timer_req_kind),
      .fb_req_flow_i       (timer_req_flow),
      .fb_req_deadline_i   (timer_req_deadline),
      .fb_req_check_i      (timer_req_check),
      .check_room_i        (check_room),
      .stream_wait_i       (s_axis_fb_tvalid || s_axis_req_tvalid),
      .rto_valid_o         (rto_valid),
      .rto_ready_i         (rto_ready),
      .rto_flow_o          (rto_flow),
      .rto_deadline_o      (rto_deadline),
      .grant_timeout_i     (grant_timeout),
      .grant_arm_i         (grant_timer_arm),
      .grant_clear_i       (grant_timer_clear),
      .grant_expire_valid_o(grant_timer_expire_valid),
      .grant_expire_slot_o (grant_timer_expire_slot)
  );

endmodule
