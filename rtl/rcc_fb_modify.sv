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
    input logic                        valid_i,
    input rcc_ev_kind_e                kind_i,
    input logic          [   GenW-1:0] gen_i,
    input logic          [OffsetW-1:0] offset_i,
    input rcc_cmd_args_t               args_i,
    input logic          [ StampW-1:0] stamp_i,
    input logic                        ecn_i,
    input logic                        cnp_i,
    input fb_ctx_t                     fb_i,
    input logic          [OffsetW-1:0] una_bdp_i,  // fb_i.snd_una plus the class BDP
    input tx_ctx_t                     tx_i,
    input logic                        chain_i,    // the event in the rate stage is of this flow
    input logic                        chain2_i,   // the event a stage past it is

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
    output fb_ctx_t                 base_fb_o,
    output fb_ctx_t                 fb_o,
    output logic      [OffsetW-1:0] una_bdp_o,
    output logic                    write_o,
    output logic                    recip_o,
    output logic                    wake_o,
    output logic                    restart_o,
    output logic      [ ClassW-1:0] cls_o,
    output logic                    rsp_o,
    output logic                    rsp_error_o,
    output logic      [   GenW-1:0] rsp_gen_o,
    output logic                    drop_o,
    output rcc_drop_e               drop_reason_o,
    output logic                    sample_o,       // srtt took a sample
    output logic                    first_o         // and it was the first
);

  localparam logic [OffsetW-1:0] GrantReach = OffsetW'(1) << 30;
  localparam logic [StampW-1:0] StampMask =
      (Cfg.stamp_w >= StampW) ? '1 : StampW'((64'd1 << Cfg.stamp_w) - 64'd1);
  localparam int unsigned GateW = StampW + 3;
  localparam logic [GateW-1:0] StampWrap = GateW'(64'd1 << Cfg.stamp_w);
  localparam int unsigned WideW = RateW + 2;

  // Result of the event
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
  } result_t;

  function automatic logic [ModeW-1:0] effective_mode(logic [ModeW-1:0] mode,
                                                      logic [ModeW-1:0] class_mode);
    if (mode != ModeClass) begin
      return mode;
    end
    return (class_mode == ModeClass) ? ModePull : class_mode;
  endfunction

  function automatic logic credit_mode(logic [ModeW-1:0] mode);
    return (mode == ModePull) || (mode == ModeHybrid);
  endfunction

  // Serial order of offsets as seq_gt, with the inequality taken beside the
  // subtraction rather than from its result
  function automatic logic later(logic [OffsetW-1:0] a, logic [OffsetW-1:0] b);
    logic [OffsetW-1:0] diff;
    diff = a - b;
    return (a != b) && !diff[OffsetW-1];
  endfunction

  // COMPARE
  // Every test is one subtraction of the event offset, a TX offset or the
  // window end summed a stage earlier against one forwarded field. A TX word of an
  // older generation reads as initialised from snd_una.
  logic                    checks_pass;
  rcc_drop_e               check_reason;
  logic                    tx_stale;
  logic                    off_gt_una;
  logic                    una_gt_off;
  logic                    off_gt_max;
  logic                    off_gt_reach;
  logic                    off_gt_grant;
  logic                    off_gt_unsched;
  logic                    off_gt_post;
  logic                    nxt_gt_una;
  logic                    una_eq_post;
  logic                    bdp_gt_grant;
  logic      [  ModeW-1:0] mode_now;
  logic      [  ModeW-1:0] mode_new;
  logic      [OffsetW-1:0] off_bdp;
  logic      [OffsetW-1:0] una_bdp;
  logic      [OffsetW-1:0] window_grant;

  assign checks_pass    = fb_i.valid && (gen_i == fb_i.gen);
  assign check_reason   = fb_i.valid ? DropGen : DropInvalid;
  assign tx_stale       = tx_i.gen != fb_i.gen;
  assign off_gt_una     = later(offset_i, fb_i.snd_una);
  assign una_gt_off     = later(fb_i.snd_una, offset_i);
  assign off_gt_max     = tx_stale ? off_gt_una : later(offset_i, tx_i.snd_max);
  assign off_gt_reach   = later(offset_i, fb_i.snd_una + GrantReach);
  assign off_gt_grant   = later(offset_i, fb_i.grant_end);
  assign off_gt_unsched = later(offset_i, fb_i.unsched_end);
  assign off_gt_post    = later(offset_i, fb_i.post_end);
  assign nxt_gt_una     = !tx_stale && later(tx_i.snd_nxt, fb_i.snd_una);
  assign una_eq_post    = fb_i.snd_una == fb_i.post_end;
  assign bdp_gt_grant   = later(una_bdp_i, fb_i.grant_end);
  assign mode_now       = effective_mode(fb_i.mode, cls_cfg_i[fb_i.cls].mode);
  assign mode_new       = effective_mode(args_i.mode, cls_cfg_i[fb_i.cls].mode);
  assign off_bdp        = offset_i + cls_cfg_i[fb_i.cls].bdp;
  assign una_bdp        = fb_i.snd_una + cls_cfg_i[fb_i.cls].bdp;
  assign window_grant   = bdp_gt_grant ? una_bdp_i : fb_i.grant_end;

  // CONGESTION
  // The congestion and increase decisions need only the checks. The rate,
  // window and last_dec change in the next stage, where their own
  // recurrence closes.
  logic cc_mode;
  logic ack_advance;
  logic nack_accept;
  logic congestion;
  logic increase;
  logic sample;

  assign cc_mode = (mode_now == ModeSender) || (mode_now == ModeHybrid);
  assign ack_advance = (kind_i == EvAck) && checks_pass && !off_gt_max && off_gt_una;
  assign nack_accept = (kind_i == EvNack) && checks_pass && !una_gt_off && !off_gt_max;
  assign sample = ack_advance && rtt_ok_i;
  assign congestion  = cc_mode && (((kind_i == EvCnp) && checks_pass) || nack_accept ||
      (ack_advance && (ecn_i || cnp_i || (rtt_ok_i && rtt_above_i[fb_i.cls]))));
  assign increase = cc_mode && ack_advance && !congestion;

  // APPLY
  result_t result;
  logic    window_open;
  logic    set_window;

  always_comb begin
    window_open        = 1'b0;
    set_window         = 1'b0;
    result             = '0;
    result.fb          = fb_i;
    // The window end is summed afresh for every event, so a changed BDP
    // reaches the flow within the pipeline depth.
    result.una_bdp     = una_bdp;
    result.cls         = fb_i.cls;
    result.rsp_gen     = fb_i.gen;
    result.drop_reason = DropNone;

    unique case (kind_i)
      EvAck: begin
        if (!checks_pass) begin
          result.drop        = 1'b1;
          result.drop_reason = check_reason;
        end else if (off_gt_max) begin
          result.drop        = 1'b1;
          result.drop_reason = DropRange;
        end else if (!off_gt_una) begin
          result.drop        = 1'b1;
          result.drop_reason = DropDuplicate;
        end else begin
          result.fb.snd_una   = offset_i;
          result.fb.last_prog = stamp_i;
          result.una_bdp      = off_bdp;
          if (off_gt_grant) begin
            result.fb.grant_end = offset_i;
          end
          if (off_gt_unsched) begin
            result.fb.unsched_end = offset_i;
          end
          result.write = 1'b1;
          result.wake  = 1'b1;
        end
      end

      // A NACK in range is never behind snd_una, so snd_una moves to it.
      EvNack: begin
        if (!checks_pass) begin
          result.drop        = 1'b1;
          result.drop_reason = check_reason;
        end else if (una_gt_off || off_gt_max) begin
          result.drop        = 1'b1;
          result.drop_reason = DropRange;
        end else begin
          result.fb.snd_una    = offset_i;
          result.fb.rewind_off = offset_i;
          result.fb.rewind_cnt = fb_i.rewind_cnt + RewindCntW'(1);
          result.una_bdp       = off_bdp;
          if (off_gt_una) begin
            result.fb.last_prog = stamp_i;
          end
          if (off_gt_grant) begin
            result.fb.grant_end = offset_i;
          end
          if (off_gt_unsched) begin
            result.fb.unsched_end = offset_i;
          end
          result.write = 1'b1;
          result.wake  = 1'b1;
        end
      end

      EvGrant: begin
        if (!checks_pass) begin
          result.drop        = 1'b1;
          result.drop_reason = check_reason;
        end else if (off_gt_reach) begin
          result.drop        = 1'b1;
          result.drop_reason = DropRange;
        end else if (!off_gt_grant) begin
          result.drop        = 1'b1;
          result.drop_reason = DropDuplicate;
        end else begin
          result.fb.grant_end = offset_i;
          result.write        = 1'b1;
          result.wake         = 1'b1;
        end
      end

      EvPost: begin
        if (!checks_pass) begin
          result.drop        = 1'b1;
          result.drop_reason = check_reason;
        end else if (!off_gt_post) begin
          result.drop        = 1'b1;
          result.drop_reason = DropDuplicate;
        end else begin
          window_open = !nxt_gt_una && una_eq_post && credit_mode(mode_now);
          result.fb.post_end = offset_i;
          if (window_open) begin
            result.fb.grant_end   = window_grant;
            result.fb.unsched_end = una_bdp_i;
          end
          result.write = 1'b1;
          result.wake  = 1'b1;
        end
      end

      // In sender and hybrid mode a CNP only decreases, below. A CNP held
      // off by the once-per-srtt rule changes nothing and is not a drop.
      EvCnp: begin
        if (!checks_pass) begin
          result.drop        = 1'b1;
          result.drop_reason = check_reason;
        end else if (!cc_mode) begin
          result.drop        = 1'b1;
          result.drop_reason = DropUnsupported;
        end
      end

      EvSetup: begin
        result.rsp = 1'b1;
        if (fb_i.valid) begin
          result.rsp_error = 1'b1;
        end else begin
          result.fb           = '0;
          result.fb.valid     = 1'b1;
          result.fb.gen       = fb_i.gen + GenW'(1);
          result.fb.mode      = args_i.mode;
          result.fb.cls       = args_i.cls;
          result.fb.dest      = args_i.dest;
          result.fb.policy    = args_i.policy;
          result.fb.path      = args_i.path;
          result.fb.rate      = args_i.rate;
          result.fb.window    = cls_cfg_i[args_i.cls].bdp;
          set_window          = 1'b1;
          result.fb.last_prog = stamp_i;
          result.fb.last_dec  = stamp_i;
          result.una_bdp      = cls_cfg_i[args_i.cls].bdp;
          result.rsp_gen      = fb_i.gen + GenW'(1);
          result.cls          = args_i.cls;
          result.write        = 1'b1;
          result.wake         = 1'b1;
          result.restart      = 1'b1;
        end
      end

      EvTeardown: begin
        result.rsp = 1'b1;
        if (!fb_i.valid) begin
          result.rsp_error = 1'b1;
        end else begin
          result.fb.valid = 1'b0;
          result.write    = 1'b1;
        end
      end

      // Leaving sender mode for pull or hybrid opens an unscheduled window
      EvModify: begin
        result.rsp = 1'b1;
        if (!fb_i.valid) begin
          result.rsp_error = 1'b1;
        end else begin
          window_open = (mode_now == ModeSender) && credit_mode(mode_new);
          result.fb.mode = args_i.mode;
          result.fb.policy = args_i.policy;
          result.fb.path = args_i.path;
          result.fb.rate = args_i.rate;
          if (window_open) begin
            result.fb.grant_end   = window_grant;
            result.fb.unsched_end = una_bdp_i;
          end
          result.write = 1'b1;
          result.wake  = 1'b1;
        end
      end

      EvRead: begin
        result.rsp = 1'b1;
      end

      default: begin
        result.drop        = 1'b1;
        result.drop_reason = DropUnsupported;
      end
    endcase

    if (sample) begin
      result.fb.srtt = srtt_next_i;
    end
  end

  assign early_fb_o      = result.fb;
  assign early_una_bdp_o = result.una_bdp;

  // RATE STAGE REGISTERS
  // SETUP sets rate, window and last_dec, and MODIFY sets the rate. Every
  // other event of a flow right behind another takes those fields from the
  // result of the rate stage in the same cycle, and one two events behind
  // from the stage past it. Earlier events reach them with the word.
  typedef struct packed {
    logic [RateW-1:0]   rate_min;
    logic [RateW-1:0]   rate_max;
    logic [RateW-1:0]   ai_rate;
    logic [OffsetW-1:0] window_max;
    logic [15:0]        ai_window;
    logic [3:0]         md_shift;
  } limits_t;

  logic                  set_rate;
  logic                  set_last_dec;
  limits_t               limits;
  logic                  valid_q;
  result_t               base_q;
  limits_t               limits_q;
  logic                  congestion_q;
  logic                  increase_q;
  logic                  sample_q;
  logic                  first_q;
  logic    [StampW-1:0]  stamp_q;
  logic    [StampW-1:0]  srtt_q;           // srtt before the event
  logic    [OffsetW-1:0] mtu_q;
  logic    [RateW-1:0]   rate_q;
  logic    [OffsetW-1:0] window_q;
  logic    [StampW-1:0]  last_dec_q;
  logic    [RateW-1:0]   rate_new;
  logic    [OffsetW-1:0] window_new;
  logic    [StampW-1:0]  last_dec_new;

  assign set_rate = (kind_i == EvSetup || kind_i == EvModify) && result.write;
  assign set_last_dec = (kind_i == EvSetup) && result.write;

  always_comb begin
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
      base_q       <= result;
      limits_q     <= limits;
      congestion_q <= congestion;
      increase_q   <= increase;
      sample_q     <= sample;
      first_q      <= fb_i.srtt == '0;
      stamp_q      <= stamp_i;
      srtt_q       <= fb_i.srtt;
      mtu_q        <= OffsetW'(mtu_i);
      if (set_rate || !(chain_i || chain2_i)) begin
        rate_q <= result.fb.rate;
      end else begin
        rate_q <= chain_i ? rate_new : settled_rate_i;
      end
      if (set_window || !(chain_i || chain2_i)) begin
        window_q <= result.fb.window;
      end else begin
        window_q <= chain_i ? window_new : settled_window_i;
      end
      if (set_last_dec || !(chain_i || chain2_i)) begin
        last_dec_q <= result.fb.last_dec;
      end else begin
        last_dec_q <= chain_i ? last_dec_new : settled_last_dec_i;
      end
    end
  end

  // RATE STAGE
  logic                gate_open;
  logic                decrease;
  logic                stamp_borrow;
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
  assign gate_open    = (srtt_q == '0) ||
      (stamp_borrow ? !gate_wrap[GateW-1] : !gate_near[GateW-1]);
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

  // The rules read only the offsets and generation of the TX word, and the
  // CC limits of the class. The sums are clamped below their carry.
  logic unused_bits;

  assign unused_bits = ^{tx_i, rate_sum[WideW-1:RateW], window_sum[WideW-1:OffsetW]};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_i |-> !(result.drop && (result.write || result.wake || result.rsp)))
  else $error("rcc_fb_modify: dropped event with a write, wake or response");

  a_congestion_accepted :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_i && (congestion || increase) |-> !result.drop && cc_mode)
  else $error("rcc_fb_modify: rate change on a dropped event or outside sender mode");

  a_chain_valid :
  assert property (@(posedge clk) disable iff (!rst_n) valid_i && chain_i |-> valid_q)
  else $error("rcc_fb_modify: chained to an empty rate stage");

  a_known_result :
  assert property (@(posedge clk) disable iff (!rst_n) valid_i |-> !$isunknown(
      {result.write, result.wake, result.rsp, result.drop}
  ))
  else $error("rcc_fb_modify: unknown outcome");

  a_recip_zero :
  assert property (@(posedge clk) disable iff (!rst_n) valid_q |-> recip_o == (rate_new != '0))
  else $error("rcc_fb_modify: reciprocal request out of step with the new rate");

  a_rate_known :
  assert property (@(posedge clk) disable iff (!rst_n) valid_q |-> !$isunknown(
      {decrease, increase_q, write_o}
  ))
  else $error("rcc_fb_modify: unknown rate stage outcome");
`endif

endmodule
