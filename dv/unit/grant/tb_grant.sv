// Grant scheduler, grant pacer and grant-slot timers at the test build size, for the unit testbench.
module tb_grant
  import rcc_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic            [        TimeW-1:0] now_i,
    input  rcc_glb_cfg_t                        glb_cfg_i,
    input  rcc_cls_cfg_t    [NumClassesMax-1:0] cls_cfg_i,
    input  rcc_rx_cfg_t                         rx_cfg_i,
    input  rcc_rx_cls_cfg_t [NumClassesMax-1:0] rx_cls_cfg_i,
    output logic                                init_done_o,
    input  logic                                rx_valid_i,
    output logic                                rx_ready_o,
    input  rcc_rx_evt_t                         rx_evt_i,
    output logic                                rx_cmd_done_o,
    output logic                                rx_cmd_error_o,
    output logic            [             63:0] m_axis_grant_tdata,
    output logic                                m_axis_grant_tvalid,
    input  logic                                m_axis_grant_tready,
    output rcc_grant_stat_t                     grant_stat_o
);

  localparam int unsigned GrantSlots = NumClassesMax * RccCfgNarrow.overcommit;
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
  logic [   GrantSlots-1:0]              timer_arm;
  logic [   GrantSlots-1:0]              timer_clear;
  logic                                  timer_expire_valid;
  logic [   GrantSlotW-1:0]              timer_expire_slot;
  logic [NumClassesMax-1:0][ StampW-1:0] grant_timeout;

  always_comb begin
    for (int c = 0; c < NumClassesMax; c++) grant_timeout[c] = rx_cls_cfg_i[c].grant_timeout;
  end

  // GRANT SCHEDULER
  rcc_grant_sched #(
      .Cfg     (RccCfgNarrow),
      .rx_evt_t(rcc_rx_evt_t)
  ) u_grant_sched (
      .clk                 (clk),
      .rst_n               (rst_n),
      .rx_cls_cfg_i        (rx_cls_cfg_i),
      .init_done_o         (init_done_o),
      .rx_valid_i          (rx_valid_i),
      .rx_ready_o          (rx_ready_o),
      .rx_evt_i            (rx_evt_i),
      .rx_cmd_done_o       (rx_cmd_done_o),
      .rx_cmd_error_o      (rx_cmd_error_o),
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
      .timer_arm_o         (timer_arm),
      .timer_clear_o       (timer_clear),
      .timer_expire_valid_i(timer_expire_valid),
      .timer_expire_slot_i (timer_expire_slot)
  );

  // GRANT-SLOT TIMERS
  rcc_timer_grant #(
      .Cfg(RccCfgNarrow)
  ) u_timer_grant (
      .clk           (clk),
      .rst_n         (rst_n),
      .now_i         (now_i),
      .timeout_i     (grant_timeout),
      .arm_i         (timer_arm),
      .clear_i       (timer_clear),
      .expire_valid_o(timer_expire_valid),
      .expire_slot_o (timer_expire_slot)
  );

  // GRANT PACER
  rcc_grant_pacer #(
      .Cfg         (RccCfgNarrow),
      .grant_desc_t(rcc_grant_desc_t),
      .grant_stat_t(rcc_grant_stat_t)
  ) u_grant_pacer (
      .clk                (clk),
      .rst_n              (rst_n),
      .now_i              (now_i),
      .glb_cfg_i          (glb_cfg_i),
      .cls_cfg_i          (cls_cfg_i),
      .rx_cfg_i           (rx_cfg_i),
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
      .grant_stat_o       (grant_stat_o)
  );

endmodule
