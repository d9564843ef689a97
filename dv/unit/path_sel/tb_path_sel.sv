// Unit test harness of rcc_path_sel with flat ports.
module tb_path_sel
  import rcc_pkg::*;
#(
    parameter int unsigned CfgSel = 0  // 0 full size, 1 narrow
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic [  TimeW-1:0] now_i,
    input  logic [        3:0] ewma_shift_i,
    input  logic [       19:0] hysteresis_i,
    input  logic [        3:0] fail_threshold_i,
    input  logic [ StampW-1:0] probe_interval_i,
    output logic               init_done_o,
    input  logic               choose_valid_i,
    input  logic [DestIdW-1:0] choose_dest_i,
    input  logic [  PathW-1:0] choose_cur_i,
    input  logic [        1:0] choose_policy_i,
    input  logic               choose_gap_i,
    output logic               choose_valid_o,
    output logic [  PathW-1:0] choose_path_o,
    output logic               choose_none_o,
    input  logic               sample_valid_i,
    input  logic [DestIdW-1:0] sample_dest_i,
    input  logic [  PathW-1:0] sample_path_i,
    input  logic [ DepthW-1:0] sample_qdepth_i,
    input  logic               sample_ack_i,
    input  logic               fail_valid_i,
    input  logic [DestIdW-1:0] fail_dest_i,
    input  logic [  PathW-1:0] fail_path_i,
    input  logic               probe_valid_i,
    output logic               probe_ready_o,
    input  logic [DestIdW-1:0] probe_dest_i,
    input  logic [  PathW-1:0] probe_path_i,
    output logic               probe_dec_valid_o,
    input  logic               probe_dec_ready_i,
    output logic [DestIdW-1:0] probe_dec_dest_o,
    output logic [  PathW-1:0] probe_dec_path_o,
    output logic               path_fail_o,
    output logic [  PathW-1:0] path_fail_path_o
);

  localparam rcc_cfg_t Cfg = (CfgSel == 1) ? RccCfgNarrow : RccCfgFull;

  rcc_glb_cfg_t   glb_cfg;
  rcc_probe_ack_t probe;

  always_comb begin
    glb_cfg                = '0;
    glb_cfg.ewma_shift     = ewma_shift_i;
    glb_cfg.hysteresis     = hysteresis_i;
    glb_cfg.fail_threshold = fail_threshold_i;
    glb_cfg.probe_interval = probe_interval_i;
  end

  assign probe.dest = probe_dest_i;
  assign probe.path = probe_path_i;

  rcc_path_sel #(
      .Cfg        (Cfg),
      .glb_cfg_t  (rcc_glb_cfg_t),
      .probe_ack_t(rcc_probe_ack_t)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .glb_cfg_i        (glb_cfg),
      .now_i            (now_i),
      .init_done_o      (init_done_o),
      .choose_valid_i   (choose_valid_i),
      .choose_dest_i    (choose_dest_i),
      .choose_cur_i     (choose_cur_i),
      .choose_policy_i  (rcc_policy_e'(choose_policy_i)),
      .choose_gap_i     (choose_gap_i),
      .choose_valid_o   (choose_valid_o),
      .choose_path_o    (choose_path_o),
      .choose_none_o    (choose_none_o),
      .sample_valid_i   (sample_valid_i),
      .sample_dest_i    (sample_dest_i),
      .sample_path_i    (sample_path_i),
      .sample_qdepth_i  (sample_qdepth_i),
      .sample_ack_i     (sample_ack_i),
      .fail_valid_i     (fail_valid_i),
      .fail_dest_i      (fail_dest_i),
      .fail_path_i      (fail_path_i),
      .probe_valid_i    (probe_valid_i),
      .probe_ready_o    (probe_ready_o),
      .probe_i          (probe),
      .probe_dec_valid_o(probe_dec_valid_o),
      .probe_dec_ready_i(probe_dec_ready_i),
      .probe_dec_dest_o (probe_dec_dest_o),
      .probe_dec_path_o (probe_dec_path_o),
      .path_fail_o      (path_fail_o),
      .path_fail_path_o (path_fail_path_o)
  );

endmodule
