// Rate stage of the feedback pipeline: rate, window and last_dec of the event.
module rcc_fb_rate
  import rcc_pkg::*;
#(
    parameter rcc_cfg_t Cfg      = RccCfgFull,
    parameter type      fb_ctx_t = rcc_fb_ctx_t
) (
    input logic                             clk,
    input logic                             rst_n,
    input rcc_cls_cfg_t [NumClassesMax-1:0] cls_cfg_i,
    input logic         [         LenW-1:0] mtu_i,

    // Result of the rules, one cycle before this stage
    input logic                        valid_i,
    input fb_ctx_t                     fb_i,
    input logic          [OffsetW-1:0] una_bdp_i,
    input logic                        write_i,
    input logic                        wake_i,
    input logic                        restart_i,
    input logic          [ ClassW-1:0] cls_i,
    input logic                        rsp_i,
    input logic                        rsp_error_i,
    input logic          [   GenW-1:0] rsp_gen_i,
    input logic                        drop_i,
    input rcc_drop_e                   drop_reason_i,
    input logic                        congestion_i,
    input logic                        increase_i,
    input logic                        set_rate_i,
    input logic                        set_window_i,
    input logic                        sample_i,
    input rcc_fb_timer_t               timer_i,
    input logic                        rto_cut_i,      // an RTO: R = min(R, RATE_MIN), W = MTU
    input logic          [ StampW-1:0] stamp_i,
    input logic          [ StampW-1:0] srtt_i,         // srtt before the event
    input logic                        chain_i,        // the event in this stage is of the flow
    input logic                        chain2_i,       // the event a stage past it is

    // Rate, window and last_dec of the event a stage past this one
    input logic [  RateW-1:0] settled_rate_i,
    input logic [OffsetW-1:0] settled_window_i,
    input logic [ StampW-1:0] settled_last_dec_i,

    // The words of the event a stage past the rules, before and after this stage
    output fb_ctx_t                     base_fb_o,
    output fb_ctx_t                     fb_o,
    output logic          [OffsetW-1:0] una_bdp_o,
    output logic                        write_o,
    output logic                        recip_o,
    output logic                        wake_o,
    output logic                        restart_o,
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

  localparam logic [StampW-1:0] StampMask =
      (Cfg.stamp_w >= StampW) ? '1 : StampW'((64'd1 << Cfg.stamp_w) - 64'd1);
  localparam int unsigned GateW = StampW + 3;
  localparam logic [GateW-1:0] StampWrap = GateW'(64'd1 << Cfg.stamp_w);
  localparam int unsigned WideW = RateW + 2;

  // REGISTERS
  // SETUP sets rate, window and last_dec, and MODIFY sets the rate. Every
  // other event of a flow right behind another takes those fields from the
  // result of this stage in the same cycle, and one two events behind from
  // the stage past it. Earlier events reach them with the word.
  typedef struct packed {
    fb_ctx_t            fb;
    logic [OffsetW-1:0] una_bdp;
    logic               write;
    logic               wake;
    logic               restart;
    logic [ClassW-1:0]  cls;
    logic               rsp;
    logic               rsp_error;
    logic [GenW-1:0]    rsp_gen;
    logic               drop;
    rcc_drop_e          drop_reason;
    rcc_fb_timer_t      timer;
  } base_t;

  typedef struct packed {
    logic [RateW-1:0]   rate_min;
    logic [RateW-1:0]   rate_max;
    logic [RateW-1:0]   ai_rate;
    logic [OffsetW-1:0] window_max;
    logic [15:0]        ai_window;
    logic [3:0]         md_shift;
  } limits_t;

  base_t                 base;
  limits_t               limits;
  logic                  valid_q;
  base_t                 base_q;
  limits_t               limits_q;
  logic                  congestion_q;
  logic                  increase_q;
  logic                  rto_cut_q;
  logic                  sample_q;
  logic                  first_q;
  logic    [ StampW-1:0] stamp_q;
  logic    [ StampW-1:0] srtt_q;
  logic    [OffsetW-1:0] mtu_q;
  logic    [  RateW-1:0] rate_q;
  logic    [OffsetW-1:0] window_q;
  logic    [ StampW-1:0] last_dec_q;
  logic    [  RateW-1:0] rate_new;
  logic    [OffsetW-1:0] window_new;
  logic    [ StampW-1:0] last_dec_new;

  always_comb begin
    base.fb           = fb_i;
    base.una_bdp      = una_bdp_i;
    base.write        = write_i;
    base.wake         = wake_i;
    base.restart      = restart_i;
    base.cls          = cls_i;
    base.rsp          = rsp_i;
    base.rsp_error    = rsp_error_i;
    base.rsp_gen      = rsp_gen_i;
    base.drop         = drop_i;
    base.drop_reason  = drop_reason_i;
    base.timer        = timer_i;
    limits.rate_min   = cls_cfg_i[fb_i.cls].rate_min;
    limits.rate_max   = cls_cfg_i[fb_i.cls].rate_max;
    limits.ai_rate    = cls_cfg_i[fb_i.cls].ai_rate;
    limits.window_max = cls_cfg_i[fb_i.cls].window_max;
    limits.ai_window  = cls_cfg_i[fb_i.cls].ai_window;
    limits.md_shift   = cls_cfg_i[fb_i.cls].md_shift;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_i) begin
      base_q       <= base;
      limits_q     <= limits;
      congestion_q <= congestion_i;
      increase_q   <= increase_i;
      rto_cut_q    <= rto_cut_i;
      sample_q     <= sample_i;
      first_q      <= srtt_i == '0;
      stamp_q      <= stamp_i;
      srtt_q       <= srtt_i;
      mtu_q        <= OffsetW'(mtu_i);
      if (set_rate_i || !(chain_i || chain2_i)) begin
        rate_q <= fb_i.rate;
      end else begin
        rate_q <= chain_i ? rate_new : settled_rate_i;
      end
      if (set_window_i || !(chain_i || chain2_i)) begin
        window_q <= fb_i.window;
      end else begin
        window_q <= chain_i ? window_new : settled_window_i;
      end
      if (set_window_i || !(chain_i || chain2_i)) begin
        last_dec_q <= fb_i.last_dec;
      end else begin
        last_dec_q <= chain_i ? last_dec_new : settled_last_dec_i;
      end
    end
  end

  // RATE STAGE
  logic               gate_open;
  logic               decrease;
  logic               stamp_borrow;
  logic [  GateW-1:0] gate_near;
  logic [  GateW-1:0] gate_wrap;
  logic [ StampW-1:0] last_dec;
  logic [ StampW-1:0] dec_bound;
  logic [  RateW-1:0] rate_shift;
  logic [  WideW-1:0] rate_dec_min;
  logic [  WideW-1:0] rate_sum;
  logic [  WideW-1:0] rate_sum_max;
  logic [  RateW-1:0] rate_dec;
  logic [  RateW-1:0] rate_inc;
  logic [OffsetW-1:0] window_shift;
  logic [  WideW-1:0] window_dec_min;
  logic [  WideW-1:0] window_sum;
  logic [  WideW-1:0] window_sum_max;
  logic [OffsetW-1:0] window_dec;
  logic [OffsetW-1:0] window_inc;

  // elapsed(t, last_dec) >= srtt / 8, with the sum formed for both cases of
  // the stored-time wrap and picked by the borrow
  assign last_dec = last_dec_q & StampMask;
  assign dec_bound = srtt_q >> 3;
  assign stamp_borrow = stamp_q < last_dec;
  assign gate_near = GateW'(stamp_q) - GateW'(last_dec) - GateW'(dec_bound);
  assign gate_wrap = GateW'(stamp_q) + StampWrap - GateW'(last_dec) - GateW'(dec_bound);
  assign gate_open = (srtt_q == '0) || (stamp_borrow ? !gate_wrap[GateW-1] : !gate_near[GateW-1]);
  assign decrease = congestion_q && gate_open;

  // R = min(R, max(R - (R >> s), RATE_MIN)) and R = max(R, min(R + AI, RATE_MAX))
  assign rate_shift = rate_q >> limits_q.md_shift;
  assign rate_dec_min = WideW'(rate_q) - WideW'(rate_shift) - WideW'(limits_q.rate_min);
  assign rate_sum = WideW'(rate_q) + WideW'(limits_q.ai_rate);
  assign rate_sum_max = WideW'(limits_q.rate_max) - WideW'(rate_q) - WideW'(limits_q.ai_rate);

  always_comb begin
    if (!rate_dec_min[WideW-1]) begin
      rate_dec = rate_q - rate_shift;
    end else if (rate_q < limits_q.rate_min) begin
      rate_dec = rate_q;
    end else begin
      rate_dec = limits_q.rate_min;
    end
    if (!rate_sum_max[WideW-1]) begin
      rate_inc = rate_sum[RateW-1:0];
    end else if (rate_q > limits_q.rate_max) begin
      rate_inc = rate_q;
    end else begin
      rate_inc = limits_q.rate_max;
    end
  end

  // The same for W, with MTU and WINDOW_MAX as limits
  assign window_shift = window_q >> limits_q.md_shift;
  assign window_dec_min = WideW'(window_q) - WideW'(window_shift) - WideW'(mtu_q);
  assign window_sum = WideW'(window_q) + WideW'(limits_q.ai_window);
  assign window_sum_max = WideW'(limits_q.window_max) - WideW'(window_q) -
      WideW'(limits_q.ai_window);

  always_comb begin
    if (!window_dec_min[WideW-1]) begin
      window_dec = window_q - window_shift;
    end else if (window_q < mtu_q) begin
      window_dec = window_q;
    end else begin
      window_dec = mtu_q;
    end
    if (!window_sum_max[WideW-1]) begin
      window_inc = window_sum[OffsetW-1:0];
    end else if (window_q > limits_q.window_max) begin
      window_inc = window_q;
    end else begin
      window_inc = limits_q.window_max;
    end
  end

  // Whether the new rate is zero, from each candidate's terms, so the test
  // does not wait for the selects. R - (R >> s) is zero only for R = 0 or
  // s = 0, and an unclamped R + AI does not wrap.
  logic rate_zero;
  logic dec_zero;
  logic inc_zero;

  always_comb begin
    if (!rate_dec_min[WideW-1]) begin
      dec_zero = (rate_q == '0) || (limits_q.md_shift == '0);
    end else if (rate_q < limits_q.rate_min) begin
      dec_zero = rate_q == '0;
    end else begin
      dec_zero = limits_q.rate_min == '0;
    end
    if (!rate_sum_max[WideW-1]) begin
      inc_zero = (rate_q == '0) && (limits_q.ai_rate == '0);
    end else if (rate_q > limits_q.rate_max) begin
      inc_zero = rate_q == '0;
    end else begin
      inc_zero = limits_q.rate_max == '0;
    end
    rate_zero = rate_q == '0;
    if (decrease) begin
      rate_zero = dec_zero;
    end
    if (increase_q) begin
      rate_zero = inc_zero;
    end
    if (rto_cut_q) begin
      rate_zero = (rate_q < limits_q.rate_min) ? (rate_q == '0) : (limits_q.rate_min == '0);
    end
  end

  always_comb begin
    rate_new     = rate_q;
    window_new   = window_q;
    last_dec_new = last_dec_q;
    if (decrease) begin
      rate_new     = rate_dec;
      window_new   = window_dec;
      last_dec_new = stamp_q;
    end
    if (increase_q) begin
      rate_new   = rate_inc;
      window_new = window_inc;
    end
    if (rto_cut_q) begin
      rate_new     = (rate_q < limits_q.rate_min) ? rate_q : limits_q.rate_min;
      window_new   = mtu_q;
      last_dec_new = stamp_q;
    end
  end

  // The interval is never forwarded. Every write and every response takes a
  // fresh reciprocal of the rate it carries, so a word that passes a rate
  // change on its way to the write stage still lands with the new interval.
  // Only a flow never set up has rate 0, and it keeps interval 0.
  always_comb begin
    fb_o          = base_q.fb;
    fb_o.rate     = rate_new;
    fb_o.window   = window_new;
    fb_o.last_dec = last_dec_new;
  end

  assign base_fb_o     = base_q.fb;
  assign una_bdp_o     = base_q.una_bdp;
  assign write_o       = base_q.write || decrease;
  assign recip_o       = !rate_zero;
  assign wake_o        = base_q.wake;
  assign restart_o     = base_q.restart;
  assign cls_o         = base_q.cls;
  assign rsp_o         = base_q.rsp;
  assign rsp_error_o   = base_q.rsp_error;
  assign rsp_gen_o     = base_q.rsp_gen;
  assign drop_o        = base_q.drop;
  assign drop_reason_o = base_q.drop_reason;
  assign sample_o      = sample_q;
  assign first_o       = first_q;
  assign timer_o       = base_q.timer;
  // The sums are clamped below their carry
  logic unused_bits;

  assign unused_bits = ^{rate_sum[WideW-1:RateW], window_sum[WideW-1:OffsetW]};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_chain_valid :
  assert property (@(posedge clk) disable iff (!rst_n) valid_i && chain_i |-> valid_q)
  else $error("rcc_fb_rate: chained to an empty rate stage");

  a_recip_zero :
  assert property (@(posedge clk) disable iff (!rst_n) valid_q |-> recip_o == (rate_new != '0))
  else $error("rcc_fb_rate: reciprocal request out of step with the new rate");

  a_rate_known :
  assert property (@(posedge clk) disable iff (!rst_n) valid_q |-> !$isunknown(
      {decrease, increase_q, write_o}
  ))
  else $error("rcc_fb_rate: unknown rate stage outcome");

  a_one_direction :
  assert property (@(posedge clk) disable iff (!rst_n) valid_q |-> !(congestion_q && increase_q))
  else $error("rcc_fb_rate: congestion and increase on one event");

  a_cut_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_q && rto_cut_q |-> !congestion_q && !increase_q && base_q.write)
  else $error("rcc_fb_rate: RTO cut on an event that also changes the rate");
`endif

endmodule
