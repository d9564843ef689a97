// Event rules of the feedback pipeline, applied to the forwarded word over two stages.
module rcc_fb_modify
  import rcc_pkg::*;
#(
    parameter rcc_cfg_t Cfg      = RccCfgFull,
    parameter type      fb_ctx_t = rcc_fb_ctx_t,
    parameter type      tx_ctx_t = rcc_tx_ctx_t
) (
    input logic                             clk,
    input logic                             rst_n,
    input rcc_cls_cfg_t [NumClassesMax-1:0] cls_cfg_i,
    input logic         [         LenW-1:0] mtu_i,

    // Event, and the flow's words as of every older event
    input logic valid_i,
    input rcc_ev_kind_e kind_i,
    input logic [GenW-1:0] gen_i,
    input logic [OffsetW-1:0] offset_i,
    input rcc_cmd_args_t args_i,
    input logic [StampW-1:0] stamp_i,
    input logic ecn_i,
    input logic cnp_i,
    input fb_ctx_t fb_i,
    input logic [OffsetW-1:0] una_bdp_i,  // fb_i.snd_una plus the class BDP
    input tx_ctx_t tx_i,
    input logic [StampW-1:0] idle_elapsed_i,  // elapsed(event time, TX.idle_since)
    input logic [StampW-1:0] rto_min_i,  // RTO limits of the class as read
    input logic [StampW-1:0] rto_max_i,
    input logic chain_i,  // the event in the rate stage is of this flow
    input logic chain2_i,  // the event a stage past it is

    // Rate, window and last_dec of the event a stage past the rate stage
    input logic [  RateW-1:0] settled_rate_i,
    input logic [OffsetW-1:0] settled_window_i,
    input logic [ StampW-1:0] settled_last_dec_i,

    // RTT sample of the event, and srtt after it
    input logic                     rtt_ok_i,
    input logic [NumClassesMax-1:0] rtt_above_i,  // sample above each class target
    input logic [       StampW-1:0] srtt_next_i,

    // Check stage result, every field but rate, window and last_dec
    output fb_ctx_t               early_fb_o,
    output logic    [OffsetW-1:0] early_una_bdp_o,

    // Result, one cycle after the event, and the same word before its rate
    // stage, whose rate, window and last_dec are not yet settled
    output fb_ctx_t                     base_fb_o,
    output fb_ctx_t                     fb_o,
    output logic          [OffsetW-1:0] una_bdp_o,
    output logic                        write_o,
    output logic                        recip_o,
    output logic                        wake_o,
    output logic                        restart_o,
    output logic                        raised_o,       // the rate rose
    output logic          [ ClassW-1:0] cls_o,
    output logic                        rsp_o,
    output logic                        rsp_error_o,
    output logic          [   GenW-1:0] rsp_gen_o,
    output logic                        drop_o,
    output rcc_drop_e                   drop_reason_o,
    output logic                        sample_o,       // srtt took a sample
    output logic                        first_o,        // and it was the first
    output rcc_fb_timer_t               timer_o
);

  // RULES
  fb_ctx_t                     rules_fb;
  logic          [OffsetW-1:0] rules_una_bdp;
  logic                        rules_write;
  logic                        rules_wake;
  logic                        rules_restart;
  logic          [ ClassW-1:0] rules_cls;
  logic                        rules_rsp;
  logic                        rules_rsp_error;
  logic          [   GenW-1:0] rules_rsp_gen;
  logic                        rules_drop;
  rcc_drop_e                   rules_drop_reason;
  logic                        congestion;
  logic                        increase;
  logic                        set_rate;
  logic                        set_window;
  logic                        sample;
  rcc_fb_timer_t               rules_timer;
  logic                        rto_cut;

  rcc_fb_rules #(
      .Cfg     (Cfg),
      .fb_ctx_t(fb_ctx_t),
      .tx_ctx_t(tx_ctx_t)
  ) u_rules (
      .clk           (clk),
      .rst_n         (rst_n),
      .cls_cfg_i     (cls_cfg_i),
      .valid_i       (valid_i),
      .kind_i        (kind_i),
      .gen_i         (gen_i),
      .offset_i      (offset_i),
      .args_i        (args_i),
      .stamp_i       (stamp_i),
      .ecn_i         (ecn_i),
      .cnp_i         (cnp_i),
      .fb_i          (fb_i),
      .una_bdp_i     (una_bdp_i),
      .tx_i          (tx_i),
      .idle_elapsed_i(idle_elapsed_i),
      .rto_min_i     (rto_min_i),
      .rto_max_i     (rto_max_i),
      .rtt_ok_i      (rtt_ok_i),
      .rtt_above_i   (rtt_above_i),
      .srtt_next_i   (srtt_next_i),
      .fb_o          (rules_fb),
      .una_bdp_o     (rules_una_bdp),
      .write_o       (rules_write),
      .wake_o        (rules_wake),
      .restart_o     (rules_restart),
      .cls_o         (rules_cls),
      .rsp_o         (rules_rsp),
      .rsp_error_o   (rules_rsp_error),
      .rsp_gen_o     (rules_rsp_gen),
      .drop_o        (rules_drop),
      .drop_reason_o (rules_drop_reason),
      .congestion_o  (congestion),
      .increase_o    (increase),
      .set_rate_o    (set_rate),
      .set_window_o  (set_window),
      .sample_o      (sample),
      .timer_o       (rules_timer),
      .rto_cut_o     (rto_cut)
  );

  assign early_fb_o      = rules_fb;
  assign early_una_bdp_o = rules_una_bdp;

  // RATE STAGE
  rcc_fb_rate #(
      .Cfg     (Cfg),
      .fb_ctx_t(fb_ctx_t)
  ) u_rate (
      .clk               (clk),
      .rst_n             (rst_n),
      .cls_cfg_i         (cls_cfg_i),
      .mtu_i             (mtu_i),
      .valid_i           (valid_i),
      .fb_i              (rules_fb),
      .una_bdp_i         (rules_una_bdp),
      .write_i           (rules_write),
      .wake_i            (rules_wake),
      .restart_i         (rules_restart),
      .cls_i             (rules_cls),
      .rsp_i             (rules_rsp),
      .rsp_error_i       (rules_rsp_error),
      .rsp_gen_i         (rules_rsp_gen),
      .drop_i            (rules_drop),
      .drop_reason_i     (rules_drop_reason),
      .congestion_i      (congestion),
      .increase_i        (increase),
      .set_rate_i        (set_rate),
      .set_window_i      (set_window),
      .sample_i          (sample),
      .timer_i           (rules_timer),
      .rto_cut_i         (rto_cut),
      .stamp_i           (stamp_i),
      .srtt_i            (fb_i.srtt),
      .chain_i           (chain_i),
      .chain2_i          (chain2_i),
      .settled_rate_i    (settled_rate_i),
      .settled_window_i  (settled_window_i),
      .settled_last_dec_i(settled_last_dec_i),
      .base_fb_o         (base_fb_o),
      .fb_o              (fb_o),
      .una_bdp_o         (una_bdp_o),
      .write_o           (write_o),
      .recip_o           (recip_o),
      .wake_o            (wake_o),
      .restart_o         (restart_o),
      .raised_o          (raised_o),
      .cls_o             (cls_o),
      .rsp_o             (rsp_o),
      .rsp_error_o       (rsp_error_o),
      .rsp_gen_o         (rsp_gen_o),
      .drop_o            (drop_o),
      .drop_reason_o     (drop_reason_o),
      .sample_o          (sample_o),
      .first_o           (first_o),
      .timer_o           (timer_o)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  logic valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= valid_i;
    end
  end

  a_base_follows_rules :
  assert property (@(posedge clk) disable iff (!rst_n) valid_q |-> base_fb_o == $past(
      rules_fb
  ) && drop_o == $past(
      rules_drop
  ))
  else $error("rcc_fb_modify: rate stage lost the result of the rules");
`endif

endmodule
