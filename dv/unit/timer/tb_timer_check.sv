// Unit test harness of the RTO check rules of the feedback pipeline, with flat fields.
module tb_timer_check
  import rcc_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  valid_i,
    input  logic [     ModeW-1:0] mode_i,
    input  logic [     ModeW-1:0] class_mode_i,
    input  logic [   OffsetW-1:0] snd_una_i,
    input  logic [   OffsetW-1:0] grant_end_i,
    input  logic [   OffsetW-1:0] post_end_i,
    input  logic [   OffsetW-1:0] window_i,
    input  logic [    StampW-1:0] rto_i,
    input  logic [    StampW-1:0] last_prog_i,
    input  logic [RewindCntW-1:0] rewind_cnt_i,
    input  logic [   RtsCntW-1:0] rts_cnt_i,
    input  logic                  tx_stale_i,
    input  logic [   OffsetW-1:0] snd_max_i,
    input  logic [    StampW-1:0] idle_elapsed_i,
    input  logic [    StampW-1:0] stamp_i,
    input  logic [    StampW-1:0] check_i,
    input  logic [    StampW-1:0] rto_min_i,
    input  logic [    StampW-1:0] rto_max_i,
    output logic                  request_o,
    output logic                  answer_o,
    output logic [           1:0] kind_o,
    output logic                  from_prog_o,
    output logic                  from_idle_o,
    output logic                  backoff_o,
    output logic                  rto_event_o,
    output logic                  rts_resend_o,
    output logic                  write_o,
    output logic                  wake_o,
    output logic [RewindCntW-1:0] rewind_cnt_o,
    output logic [   OffsetW-1:0] rewind_off_o,
    output logic [   RtsCntW-1:0] rts_cnt_o,
    output logic [    StampW-1:0] last_prog_o
);

  localparam logic [GenW-1:0] FlowGen = GenW'(5);

  rcc_cls_cfg_t  [NumClassesMax-1:0] cls_cfg;
  rcc_fb_ctx_t                       fb;
  rcc_tx_ctx_t                       tx;
  rcc_fb_ctx_t                       fb_out;
  rcc_fb_timer_t                     timer;

  // CONTEXT WORDS
  always_comb begin
    for (int c = 0; c < NumClassesMax; c++) begin
      cls_cfg[c]         = '0;
      cls_cfg[c].mode    = class_mode_i;
      cls_cfg[c].rto_min = rto_min_i;
      cls_cfg[c].rto_max = rto_max_i;
    end

    fb            = '0;
    fb.valid      = valid_i;
    fb.gen        = FlowGen;
    fb.mode       = mode_i;
    fb.snd_una    = snd_una_i;
    fb.grant_end  = grant_end_i;
    fb.post_end   = post_end_i;
    fb.window     = window_i;
    fb.rto        = rto_i;
    fb.last_prog  = last_prog_i;
    fb.rewind_cnt = rewind_cnt_i;
    fb.rts_cnt    = rts_cnt_i;

    tx            = '0;
    tx.gen        = tx_stale_i ? (FlowGen - GenW'(1)) : FlowGen;
    tx.snd_max    = snd_max_i;
    tx.snd_nxt    = snd_max_i;
  end

  rcc_fb_rules #(
      .Cfg(RccCfgFull)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .cls_cfg_i     (cls_cfg),
      .valid_i       (1'b1),
      .kind_i        (EvRtoCheck),
      .gen_i         (FlowGen),
      .offset_i      (check_i),
      .args_i        ('0),
      .stamp_i       (stamp_i),
      .ecn_i         (1'b0),
      .cnp_i         (1'b0),
      .fb_i          (fb),
      .una_bdp_i     (snd_una_i),
      .tx_i          (tx),
      .idle_elapsed_i(idle_elapsed_i),
      .rto_min_i     (rto_min_i),
      .rto_max_i     (rto_max_i),
      .rtt_ok_i      (1'b0),
      .rtt_above_i   ('0),
      .srtt_next_i   ('0),
      .fb_o          (fb_out),
      .una_bdp_o     (),
      .write_o       (write_o),
      .wake_o        (wake_o),
      .restart_o     (),
      .cls_o         (),
      .rsp_o         (),
      .rsp_error_o   (),
      .rsp_gen_o     (),
      .drop_o        (),
      .drop_reason_o (),
      .congestion_o  (),
      .increase_o    (),
      .set_rate_o    (),
      .set_window_o  (),
      .sample_o      (),
      .timer_o       (timer),
      .rto_cut_o     ()
  );

  // OUTCOME
  assign request_o    = timer.request;
  assign answer_o     = timer.answer;
  assign kind_o       = timer.kind;
  assign from_prog_o  = timer.from_prog;
  assign from_idle_o  = timer.from_idle;
  assign backoff_o    = timer.backoff;
  assign rto_event_o  = timer.rto_event;
  assign rts_resend_o = timer.rts_resend;
  assign rewind_cnt_o = fb_out.rewind_cnt;
  assign rewind_off_o = fb_out.rewind_off;
  assign rts_cnt_o    = fb_out.rts_cnt;
  assign last_prog_o  = fb_out.last_prog;

endmodule
