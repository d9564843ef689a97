// Event rules of the feedback pipeline, over its two modify stages.
module rcc_fb_modify
  import rcc_pkg::*;
#(
    parameter type fb_ctx_t = rcc_fb_ctx_t,
    parameter type tx_ctx_t = rcc_tx_ctx_t
) (
    input logic                             clk,
    input logic                             rst_n,
    input rcc_cls_cfg_t [NumClassesMax-1:0] cls_cfg_i,

    // Event and words as read, first modify stage
    input logic                        valid_i,
    input rcc_ev_kind_e                kind_i,
    input logic          [   GenW-1:0] gen_i,
    input logic          [OffsetW-1:0] offset_i,
    input rcc_cmd_args_t               args_i,
    input logic          [ StampW-1:0] stamp_i,
    input fb_ctx_t                     fb_i,
    input tx_ctx_t                     tx_i,

    // Result, second modify stage
    output fb_ctx_t                fb_o,
    output logic                   write_o,
    output logic                   recip_o,
    output logic                   wake_o,
    output logic                   restart_o,
    output logic      [ClassW-1:0] cls_o,
    output logic                   rsp_o,
    output logic                   rsp_error_o,
    output logic      [  GenW-1:0] rsp_gen_o,
    output logic                   drop_o,
    output rcc_drop_e              drop_reason_o
);

  localparam logic [OffsetW-1:0] GrantReach = OffsetW'(1) << 30;

  // Comparisons of the first modify stage
  typedef struct packed {
    logic               gen_match;
    logic               off_gt_una;
    logic               una_gt_off;
    logic               off_gt_max;
    logic               off_gt_reach;
    logic               off_gt_grant;
    logic               off_gt_post;
    logic               una_gt_grant;
    logic               nxt_gt_una;
    logic               una_eq_post;
    logic [ModeW-1:0]   mode_now;
    logic [ModeW-1:0]   mode_new;
    logic [OffsetW-1:0] bdp;
    logic [OffsetW-1:0] una_bdp;
  } cmp_t;

  // Result of the event
  typedef struct packed {
    fb_ctx_t           fb;
    logic              write;
    logic              recip;
    logic              wake;
    logic              restart;
    logic [ClassW-1:0] cls;
    logic              rsp;
    logic              rsp_error;
    logic [GenW-1:0]   rsp_gen;
    logic              drop;
    rcc_drop_e         drop_reason;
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

  // SECOND MODIFY STAGE INPUTS
  logic                        valid_q;
  rcc_ev_kind_e                kind_q;
  logic          [OffsetW-1:0] offset_q;
  rcc_cmd_args_t               args_q;
  logic          [ StampW-1:0] stamp_q;
  fb_ctx_t                     fb_q;

  // FIRST MODIFY STAGE: COMPARE
  // Every offset test is one serial subtraction. A TX word of an older
  // generation reads as initialised from snd_una.
  cmp_t                        cmp;
  cmp_t                        cmp_q;
  logic                        tx_stale;
  logic          [OffsetW-1:0] snd_nxt;
  logic          [OffsetW-1:0] snd_max;
  logic          [ ClassW-1:0] cfg_cls;

  assign tx_stale = tx_i.gen != fb_i.gen;
  assign snd_nxt  = tx_stale ? fb_i.snd_una : tx_i.snd_nxt;
  assign snd_max  = tx_stale ? fb_i.snd_una : tx_i.snd_max;
  assign cfg_cls  = (kind_i == EvSetup) ? args_i.cls : fb_i.cls;

  always_comb begin
    cmp.gen_match    = gen_i == fb_i.gen;
    cmp.off_gt_una   = later(offset_i, fb_i.snd_una);
    cmp.una_gt_off   = later(fb_i.snd_una, offset_i);
    cmp.off_gt_max   = later(offset_i, snd_max);
    cmp.off_gt_reach = later(offset_i, fb_i.snd_una + GrantReach);
    cmp.off_gt_grant = later(offset_i, fb_i.grant_end);
    cmp.off_gt_post  = later(offset_i, fb_i.post_end);
    cmp.una_gt_grant = later(fb_i.snd_una, fb_i.grant_end);
    cmp.nxt_gt_una   = later(snd_nxt, fb_i.snd_una);
    cmp.una_eq_post  = fb_i.snd_una == fb_i.post_end;
    cmp.mode_now     = effective_mode(fb_i.mode, cls_cfg_i[fb_i.cls].mode);
    cmp.mode_new     = effective_mode(args_i.mode, cls_cfg_i[fb_i.cls].mode);
    cmp.bdp          = cls_cfg_i[cfg_cls].bdp;
    cmp.una_bdp      = fb_i.snd_una + cls_cfg_i[cfg_cls].bdp;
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
      cmp_q    <= cmp;
      kind_q   <= kind_i;
      offset_q <= offset_i;
      args_q   <= args_i;
      stamp_q  <= stamp_i;
      fb_q     <= fb_i;
    end
  end

  // SECOND MODIFY STAGE: APPLY
  result_t                 result;
  logic                    checks_pass;
  rcc_drop_e               check_reason;
  logic                    window_open;
  logic      [OffsetW-1:0] window_grant;
  logic      [OffsetW-1:0] nack_una;
  logic                    nack_grant_up;

  assign checks_pass   = fb_q.valid && cmp_q.gen_match;
  assign check_reason  = fb_q.valid ? DropGen : DropInvalid;
  assign window_grant  = later(cmp_q.una_bdp, fb_q.grant_end) ? cmp_q.una_bdp : fb_q.grant_end;
  assign nack_una      = cmp_q.off_gt_una ? offset_q : fb_q.snd_una;
  assign nack_grant_up = cmp_q.off_gt_una ? cmp_q.off_gt_grant : cmp_q.una_gt_grant;

  always_comb begin
    window_open        = 1'b0;
    result             = '0;
    result.fb          = fb_q;
    result.cls         = fb_q.cls;
    result.rsp_gen     = fb_q.gen;
    result.drop_reason = DropNone;

    unique case (kind_q)
      EvAck: begin
        if (!checks_pass) begin
          result.drop        = 1'b1;
          result.drop_reason = check_reason;
        end else if (cmp_q.off_gt_max) begin
          result.drop        = 1'b1;
          result.drop_reason = DropRange;
        end else if (!cmp_q.off_gt_una) begin
          result.drop        = 1'b1;
          result.drop_reason = DropDuplicate;
        end else begin
          result.fb.snd_una   = offset_q;
          result.fb.last_prog = stamp_q;
          if (cmp_q.off_gt_grant) begin
            result.fb.grant_end = offset_q;
          end
          result.write = 1'b1;
          result.wake  = 1'b1;
        end
      end

      EvNack: begin
        if (!checks_pass) begin
          result.drop        = 1'b1;
          result.drop_reason = check_reason;
        end else if (cmp_q.una_gt_off || cmp_q.off_gt_max) begin
          result.drop        = 1'b1;
          result.drop_reason = DropRange;
        end else begin
          result.fb.snd_una    = nack_una;
          result.fb.rewind_off = offset_q;
          result.fb.rewind_cnt = fb_q.rewind_cnt + RewindCntW'(1);
          if (nack_grant_up) begin
            result.fb.grant_end = nack_una;
          end
          result.write = 1'b1;
          result.wake  = 1'b1;
        end
      end

      EvGrant: begin
        if (!checks_pass) begin
          result.drop        = 1'b1;
          result.drop_reason = check_reason;
        end else if (cmp_q.off_gt_reach) begin
          result.drop        = 1'b1;
          result.drop_reason = DropRange;
        end else if (!cmp_q.off_gt_grant) begin
          result.drop        = 1'b1;
          result.drop_reason = DropDuplicate;
        end else begin
          result.fb.grant_end = offset_q;
          result.write        = 1'b1;
          result.wake         = 1'b1;
        end
      end

      EvPost: begin
        if (!checks_pass) begin
          result.drop        = 1'b1;
          result.drop_reason = check_reason;
        end else if (!cmp_q.off_gt_post) begin
          result.drop        = 1'b1;
          result.drop_reason = DropDuplicate;
        end else begin
          window_open = !cmp_q.nxt_gt_una && cmp_q.una_eq_post && credit_mode(cmp_q.mode_now);
          result.fb.post_end = offset_q;
          if (window_open) begin
            result.fb.grant_end   = window_grant;
            result.fb.unsched_end = cmp_q.una_bdp;
          end
          result.write = 1'b1;
          result.wake  = 1'b1;
        end
      end

      // Congestion response is not built: a CNP changes nothing.
      EvCnp: begin
        result.drop        = 1'b1;
        result.drop_reason = checks_pass ? DropUnsupported : check_reason;
      end

      EvSetup: begin
        result.rsp = 1'b1;
        if (fb_q.valid) begin
          result.rsp_error = 1'b1;
        end else begin
          result.fb           = '0;
          result.fb.valid     = 1'b1;
          result.fb.gen       = fb_q.gen + GenW'(1);
          result.fb.mode      = args_q.mode;
          result.fb.cls       = args_q.cls;
          result.fb.dest      = args_q.dest;
          result.fb.policy    = args_q.policy;
          result.fb.path      = args_q.path;
          result.fb.rate      = args_q.rate;
          result.fb.window    = cmp_q.bdp;
          result.fb.last_prog = stamp_q;
          result.fb.last_dec  = stamp_q;
          result.rsp_gen      = fb_q.gen + GenW'(1);
          result.cls          = args_q.cls;
          result.write        = 1'b1;
          result.recip        = 1'b1;
          result.wake         = 1'b1;
          result.restart      = 1'b1;
        end
      end

      EvTeardown: begin
        result.rsp = 1'b1;
        if (!fb_q.valid) begin
          result.rsp_error = 1'b1;
        end else begin
          result.fb.valid = 1'b0;
          result.write    = 1'b1;
        end
      end

      // Leaving sender mode for pull or hybrid opens an unscheduled window
      EvModify: begin
        result.rsp = 1'b1;
        if (!fb_q.valid) begin
          result.rsp_error = 1'b1;
        end else begin
          window_open = (cmp_q.mode_now == ModeSender) && credit_mode(cmp_q.mode_new);
          result.fb.mode = args_q.mode;
          result.fb.policy = args_q.policy;
          result.fb.path = args_q.path;
          result.fb.rate = args_q.rate;
          if (window_open) begin
            result.fb.grant_end   = window_grant;
            result.fb.unsched_end = cmp_q.una_bdp;
          end
          result.write = 1'b1;
          result.recip = 1'b1;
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
  end

  assign fb_o          = result.fb;
  assign write_o       = result.write;
  assign recip_o       = result.recip;
  assign wake_o        = result.wake;
  assign restart_o     = result.restart;
  assign cls_o         = result.cls;
  assign rsp_o         = result.rsp;
  assign rsp_error_o   = result.rsp_error;
  assign rsp_gen_o     = result.rsp_gen;
  assign drop_o        = result.drop;
  assign drop_reason_o = result.drop_reason;

  // The rules read only the offsets and generation of the TX word
  logic unused_tx;

  assign unused_tx = ^tx_i;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_q |-> !(result.drop && (result.write || result.wake || result.rsp)))
  else $error("rcc_fb_modify: dropped event with a write, wake or response");

  a_recip_on_write :
  assert property (@(posedge clk) disable iff (!rst_n) valid_q && result.recip |-> result.write)
  else $error("rcc_fb_modify: reciprocal without a write");

  a_known_result :
  assert property (@(posedge clk) disable iff (!rst_n) valid_q |-> !$isunknown(
      {result.write, result.wake, result.rsp, result.drop}
  ))
  else $error("rcc_fb_modify: unknown outcome");
`endif

endmodule
