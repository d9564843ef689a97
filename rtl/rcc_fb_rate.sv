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

  // The increase limits are RATE_MAX - AI and WINDOW_MAX - AI_WINDOW, taken
  // here from the limits alone, so that the rate stage compares one term
  // against them.
  typedef struct packed {
    logic [RateW-1:0]   rate_min;
    logic [RateW-1:0]   rate_max;
    logic [RateW-1:0]   ai_rate;
    logic [WideW-1:0]   rate_inc_limit;
    logic [OffsetW-1:0] window_max;
    logic [15:0]        ai_window;
    logic [WideW-1:0]   window_inc_limit;
    logic [3:0]         rate_shift_fine;    // one-hot of MD_SHIFT[1:0]
    logic [3:0]         rate_shift_coarse;  // one-hot of MD_SHIFT[3:2]
    logic [3:0]         window_shift_ends;  // one-hot of MD_SHIFT[3] and MD_SHIFT[0]
    logic [3:0]         window_shift_mid;   // one-hot of MD_SHIFT[2:1]
  } limits_t;

  base_t                 base;
  limits_t               limits;
  logic    [        3:0] md_shift;
  logic    [  GateW-1:0] gate_base;
  logic                  valid_q;
  base_t                 base_q;
  limits_t               limits_q;
  logic                  congestion_q;
  logic                  increase_q;
  logic                  rto_cut_q;
  logic                  sample_q;
  logic                  first_q;
  logic    [ StampW-1:0] stamp_q;
  logic    [  GateW-1:0] gate_base_q;  // event time less srtt / 8
  logic    [OffsetW-1:0] mtu_q;
  logic    [  RateW-1:0] rate_q;
  logic    [OffsetW-1:0] window_q;
  logic    [ StampW-1:0] last_dec_q;
  logic                  take_chain;
  logic    [  RateW-1:0] rate_load;
  logic    [OffsetW-1:0] window_load;
  logic    [ StampW-1:0] last_dec_load;
  logic    [  RateW-1:0] rate_new;
  logic    [OffsetW-1:0] window_new;
  logic    [ StampW-1:0] last_dec_new;

  always_comb begin
    base.fb = fb_i;
    base.una_bdp = una_bdp_i;
    base.write = write_i;
    base.wake = wake_i;
    base.restart = restart_i;
    base.cls = cls_i;
    base.rsp = rsp_i;
    base.rsp_error = rsp_error_i;
    base.rsp_gen = rsp_gen_i;
    base.drop = drop_i;
    base.drop_reason = drop_reason_i;
    base.timer = timer_i;
    limits.rate_min = cls_cfg_i[fb_i.cls].rate_min;
    limits.rate_max = cls_cfg_i[fb_i.cls].rate_max;
    limits.ai_rate = cls_cfg_i[fb_i.cls].ai_rate;
    limits.rate_inc_limit = WideW'(difference(AddW'(limits.rate_max), AddW'(limits.ai_rate)));
    limits.window_max = cls_cfg_i[fb_i.cls].window_max;
    limits.ai_window = cls_cfg_i[fb_i.cls].ai_window;
    limits.window_inc_limit = WideW'(difference(AddW'(limits.window_max), AddW'(limits.ai_window)));
    md_shift = cls_cfg_i[fb_i.cls].md_shift;
    limits.rate_shift_fine = 4'b0001 << md_shift[1:0];
    limits.rate_shift_coarse = 4'b0001 << md_shift[3:2];
    limits.window_shift_ends = 4'b0001 << {md_shift[3], md_shift[0]};
    limits.window_shift_mid = 4'b0001 << md_shift[2:1];
  end

  assign gate_base = difference(AddW'(stamp_i), AddW'(srtt_i >> 3));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= valid_i;
    end
  end

  // The chained result is the latest input, so it takes the last select and
  // every other source is picked before it.
  always_comb begin
    take_chain    = valid_i && chain_i;
    rate_load     = rate_q;
    window_load   = window_q;
    last_dec_load = last_dec_q;
    if (valid_i) begin
      rate_load     = (set_rate_i || !chain2_i) ? fb_i.rate : settled_rate_i;
      window_load   = (set_window_i || !chain2_i) ? fb_i.window : settled_window_i;
      last_dec_load = (set_window_i || !chain2_i) ? fb_i.last_dec : settled_last_dec_i;
    end
  end

  always_ff @(posedge clk) begin
    rate_q     <= (take_chain && !set_rate_i) ? rate_new : rate_load;
    window_q   <= (take_chain && !set_window_i) ? window_new : window_load;
    last_dec_q <= (take_chain && !set_window_i) ? last_dec_new : last_dec_load;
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
      gate_base_q  <= gate_base;
      mtu_q        <= OffsetW'(mtu_i);
    end
  end

  // RATE STAGE
  logic               gate_open;
  logic               decrease;
  logic               stamp_borrow;
  logic [  GateW-1:0] gate_near;
  logic [  GateW-1:0] gate_wrap;
  logic [ StampW-1:0] last_dec;
  logic               take_cut;
  logic               take_inc;
  logic               dec_armed;
  logic               take_hold;
  logic               take_dec;
  logic [  RateW-1:0] rate_shift;
  logic [  WideW-1:0] rate_dec_min;
  logic [  WideW-1:0] rate_sum;
  logic [  WideW-1:0] rate_sum_max;
  logic [  RateW-1:0] rate_diff;
  logic               rate_below_min;
  logic               rate_above_max;
  logic               rate_pick_same;
  logic               rate_pick_diff;
  logic               rate_pick_sum;
  logic               rate_pick_floor;
  logic               rate_pick_min;
  logic               rate_pick_max;
  logic [OffsetW-1:0] window_shift;
  logic [  WideW-1:0] window_dec_min;
  logic [  WideW-1:0] window_sum;
  logic [  WideW-1:0] window_sum_max;
  logic [OffsetW-1:0] window_diff;
  logic               window_below_min;
  logic               window_above_max;
  logic               window_pick_same;
  logic               window_pick_diff;
  logic               window_pick_sum;
  logic               window_pick_mtu;
  logic               window_pick_max;

  // elapsed(t, last_dec) >= srtt / 8, with the difference formed for both
  // cases of the stored-time wrap and picked by the borrow. srtt = 0 opens
  // the gate, and first_q holds that test.
  assign last_dec = last_dec_q & StampMask;
  assign stamp_borrow = difference(AddW'(stamp_q), AddW'(last_dec)) [AddW-1];
  assign gate_near = difference(gate_base_q, AddW'(last_dec));
  assign gate_wrap = gate_near + StampWrap;
  assign gate_open = first_q || (stamp_borrow ? !gate_wrap[GateW-1] : !gate_near[GateW-1]);
  assign decrease = congestion_q && gate_open;

  // An RTO cut wins over an increase, and an increase over a decrease. Only
  // the decrease waits for the gate.
  assign take_cut = rto_cut_q;
  assign take_inc = increase_q && !rto_cut_q;
  assign dec_armed = congestion_q && !increase_q && !rto_cut_q;
  assign take_hold = !congestion_q && !increase_q && !rto_cut_q;
  assign take_dec = dec_armed && gate_open;

  // Each shift is two steps of four, picked by one-hot forms of MD_SHIFT
  // taken in the apply stage. The rate and the window take different forms,
  // so that each register drives one shifter, because synthesis merges two
  // registers that hold the same form.
  always_comb begin
    logic [RateW-1:0] fine;
    fine = '0;
    for (int unsigned step = 0; step < 4; step++) begin
      fine = fine | ({RateW{limits_q.rate_shift_fine[step]}} & (rate_q >> step));
    end
    rate_shift = '0;
    for (int unsigned step = 0; step < 4; step++) begin
      rate_shift = rate_shift | ({RateW{limits_q.rate_shift_coarse[step]}} & (fine >> (4 * step)));
    end
  end

  // R = min(R, max(R - (R >> s), RATE_MIN)) and R = max(R, min(R + AI, RATE_MAX)).
  // Both clamps below R give min(R, RATE_MIN), which is also the RTO cut.
  assign rate_dec_min = WideW'(difference3(
      AddW'(rate_q), AddW'(rate_shift), AddW'(limits_q.rate_min)
  ));
  assign rate_diff = RateW'(difference(AddW'(rate_q), AddW'(rate_shift)));
  assign rate_sum = WideW'(sum_select(AddW'(rate_q), AddW'(limits_q.ai_rate), 1'b0));
  assign rate_sum_max = WideW'(difference(AddW'(limits_q.rate_inc_limit), AddW'(rate_q)));
  assign rate_below_min = difference(AddW'(rate_q), AddW'(limits_q.rate_min)) [AddW-1];
  assign rate_above_max = difference(AddW'(limits_q.rate_max), AddW'(rate_q)) [AddW-1];

  // The result is one of R, R - (R >> s), R + AI, RATE_MIN and RATE_MAX,
  // each picked by a select formed from the late compares and the gate, so
  // that every bit waits for one level of selects.
  assign rate_pick_floor = take_cut || (take_dec && rate_dec_min[WideW-1]);
  assign rate_pick_diff = take_dec && !rate_dec_min[WideW-1];
  assign rate_pick_sum = take_inc && !rate_sum_max[WideW-1];
  assign rate_pick_max = take_inc && rate_sum_max[WideW-1] && !rate_above_max;
  assign rate_pick_min = rate_pick_floor && !rate_below_min;
  assign rate_pick_same = take_hold || (dec_armed && !gate_open) ||
      (take_inc && rate_sum_max[WideW-1] && rate_above_max) || (rate_pick_floor && rate_below_min);
  assign rate_new = ({RateW{rate_pick_same}} & rate_q) | ({RateW{rate_pick_diff}} & rate_diff) |
      ({RateW{rate_pick_sum}} & rate_sum[RateW-1:0]) | ({RateW{rate_pick_min}} & limits_q.rate_min) |
      ({RateW{rate_pick_max}} & limits_q.rate_max);

  // The rate rose. It is taken from the increase terms, beside the selects
  // and not from their result, so the rate loop does not grow.
  logic rate_raised;

  assign rate_raised = (rate_pick_sum && (limits_q.ai_rate != '0)) ||
      (rate_pick_max && (rate_q != limits_q.rate_max));

  // The same for W, with MTU and WINDOW_MAX as limits, and MTU as the cut
  always_comb begin
    logic [OffsetW-1:0] mid;
    mid = '0;
    for (int unsigned step = 0; step < 4; step++) begin
      mid = mid | ({OffsetW{limits_q.window_shift_mid[step]}} & (window_q >> (2 * step)));
    end
    window_shift = '0;
    for (int unsigned step = 0; step < 4; step++) begin
      window_shift = window_shift |
          ({OffsetW{limits_q.window_shift_ends[step]}} & (mid >> (8 * (step / 2) + step % 2)));
    end
  end

  assign window_dec_min = WideW'(difference3(AddW'(window_q), AddW'(window_shift), AddW'(mtu_q)));
  assign window_diff = OffsetW'(difference(AddW'(window_q), AddW'(window_shift)));
  assign window_sum = WideW'(sum_select(AddW'(window_q), AddW'(limits_q.ai_window), 1'b0));
  assign window_sum_max = WideW'(difference(AddW'(limits_q.window_inc_limit), AddW'(window_q)));
  assign window_below_min = difference(AddW'(window_q), AddW'(mtu_q)) [AddW-1];
  assign window_above_max = difference(AddW'(limits_q.window_max), AddW'(window_q)) [AddW-1];

  assign window_pick_diff = take_dec && !window_dec_min[WideW-1];
  assign window_pick_sum = take_inc && !window_sum_max[WideW-1];
  assign window_pick_max = take_inc && window_sum_max[WideW-1] && !window_above_max;
  assign window_pick_mtu = take_cut || (take_dec && window_dec_min[WideW-1] && !window_below_min);
  assign window_pick_same = take_hold || (dec_armed && !gate_open) ||
      (take_inc && window_sum_max[WideW-1] && window_above_max) ||
      (take_dec && window_dec_min[WideW-1] && window_below_min);
  assign window_new = ({OffsetW{window_pick_same}} & window_q) |
      ({OffsetW{window_pick_diff}} & window_diff) |
      ({OffsetW{window_pick_sum}} & window_sum[OffsetW-1:0]) |
      ({OffsetW{window_pick_mtu}} & mtu_q) | ({OffsetW{window_pick_max}} & limits_q.window_max);

  assign last_dec_new = (decrease || rto_cut_q) ? stamp_q : last_dec_q;

  // Whether the new rate is zero, from each candidate's terms, so the test
  // does not wait for the selects. R - (R >> s) is zero only for R = 0 or
  // s = 0, and an unclamped R + AI does not wrap.
  logic rate_zero;
  logic floor_zero;
  logic dec_zero;
  logic inc_zero;

  always_comb begin
    floor_zero = rate_below_min ? (rate_q == '0) : (limits_q.rate_min == '0);
    if (!rate_dec_min[WideW-1]) begin
      dec_zero = (rate_q == '0) || (limits_q.rate_shift_fine[0] && limits_q.rate_shift_coarse[0]);
    end else begin
      dec_zero = floor_zero;
    end
    if (!rate_sum_max[WideW-1]) begin
      inc_zero = (rate_q == '0) && (limits_q.ai_rate == '0);
    end else if (rate_above_max) begin
      inc_zero = rate_q == '0;
    end else begin
      inc_zero = limits_q.rate_max == '0;
    end
    rate_zero = rate_q == '0;
    if (take_inc) begin
      rate_zero = inc_zero;
    end
    if (take_cut) begin
      rate_zero = floor_zero;
    end
    if (take_dec) begin
      rate_zero = dec_zero;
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
  assign raised_o      = rate_raised;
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

  a_raised_rate :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_q |-> rate_raised == (increase_q && !rto_cut_q && (rate_new > rate_q)))
  else $error("rcc_fb_rate: raised flag differs from the rate change");

  a_cut_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_q && rto_cut_q |-> !congestion_q && !increase_q && base_q.write)
  else $error("rcc_fb_rate: RTO cut on an event that also changes the rate");
`endif

endmodule
