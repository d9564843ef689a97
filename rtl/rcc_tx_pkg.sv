// Stage words and fixed-point helpers of the transmit pipeline.
package rcc_tx_pkg;
  import rcc_pkg::*;

  // Fixed-point widths: length times interval is Q30.24 cycles
  localparam int unsigned SplitW = 20;
  localparam int unsigned PartW = LenW + SplitW;
  localparam int unsigned ProdW = LenW + IntervalW;
  localparam int unsigned ProdIntW = ProdW - IntervalFracW;
  localparam int unsigned WideW = StampW + EligFracW;
  localparam int unsigned GapW = WideW + 2;
  localparam int unsigned LagW = StampW + 2;

  localparam logic [EligFracW-1:0] FracOnes = '1;

  // A length times an interval is built from eight products of 7 x 10 bits,
  // which the next stage sums into the two partial products, so no stage
  // holds a whole 14 x 20 multiplier and its adder
  localparam int unsigned LenHalfW = LenW / 2;
  localparam int unsigned PieceW = SplitW / 2;
  localparam int unsigned EighthW = LenHalfW + PieceW;

  typedef struct packed {
    logic [3:0][EighthW-1:0] hi;  // len[13:7] x interval[10k+9:10k]
    logic [3:0][EighthW-1:0] lo;  // len[6:0] x interval[10k+9:10k]
  } rcc_tx_eighths_t;

  typedef enum logic [2:0] {
    PassDiscard,
    PassWait,
    PassSleep,
    PassRts,
    PassData,
    PassUnreach
  } rcc_tx_pass_e;

  // Spacing: the two partial products summed and clamped to span_clamp cycles
  function automatic logic [ProdW-1:0] spacing(logic [PartW-1:0] part_lo, logic [PartW-1:0] part_hi,
                                               logic [StampW-1:0] span_clamp);
    logic [ProdW-1:0]    sum;
    logic [ProdIntW-1:0] above;
    sum   = {part_hi + PartW'(part_lo[PartW-1:SplitW]), part_lo[SplitW-1:0]};
    above = sum[ProdW-1:IntervalFracW] & ~ProdIntW'(span_clamp - StampW'(1));
    if (|above) begin
      sum = {ProdIntW'(span_clamp), {IntervalFracW{1'b0}}};
    end
    return sum;
  endfunction

  function automatic rcc_tx_eighths_t eighths(logic [LenW-1:0] len, logic [IntervalW-1:0] interval);
    rcc_tx_eighths_t result;
    for (int k = 0; k < 4; k++) begin
      result.hi[k] = EighthW'(len[LenW-1:LenHalfW]) * EighthW'(interval[k*PieceW+:PieceW]);
      result.lo[k] = EighthW'(len[LenHalfW-1:0]) * EighthW'(interval[k*PieceW+:PieceW]);
    end
    return result;
  endfunction

  // The two partial products of spacing(), {high, low}: length times the
  // high and the low part of the interval
  function automatic logic [2*PartW-1:0] parts_of(rcc_tx_eighths_t e);
    logic [PartW-1:0] part_lo;
    logic [PartW-1:0] part_hi;
    part_lo = PartW'(e.lo[0]) + (PartW'(e.lo[1]) << PieceW) + (PartW'(e.hi[0]) << LenHalfW)
        + (PartW'(e.hi[1]) << (LenHalfW + PieceW));
    part_hi = PartW'(e.lo[2]) + (PartW'(e.lo[3]) << PieceW) + (PartW'(e.hi[2]) << LenHalfW)
        + (PartW'(e.hi[3]) << (LenHalfW + PieceW));
    return {part_hi, part_lo};
  endfunction

  // Credit test: limit - end is the unused room, and the end fits when it is
  // not later than the limit in serial order
  function automatic logic fits(logic [OffsetW-1:0] room);
    return !seq_gt('0, room);
  endfunction

  // STAGE WORDS
  typedef struct packed {
    logic [FlowIdW-1:0] flow;
    logic [ClassW-1:0]        pop_cls;
    logic [LenW-1:0]          debit;
    logic [CtxBankW-1:0]      bank;
  } rcc_tx_slot_t;

  // Context as read, a fresh TX word already substituted
  typedef struct packed {
    rcc_tx_slot_t          slot;
    logic [TimeW-1:0]      now;
    logic                  fb_valid;
    logic [GenW-1:0]       gen;
    logic [ClassW-1:0]     cls;
    logic [DestIdW-1:0]    dest;
    logic [PathW-1:0]      path;
    logic [ModeW-1:0]      mode;
    logic [PolicyW-1:0]    policy;
    logic [StampW-1:0]     rto;
    logic [OffsetW-1:0]    snd_una;
    logic [OffsetW-1:0]    grant_end;
    logic [OffsetW-1:0]    post_end;
    logic [OffsetW-1:0]    unsched_end;
    logic [OffsetW-1:0]    window;
    logic [IntervalW-1:0]  interval;
    logic [RewindCntW-1:0] rewind_cnt;
    logic [RtsCntW-1:0]    rts_cnt;
    logic                  rts_resend;   // FB.rts_cnt differs from TX
    logic [OffsetW-1:0]    nxt_sel;
    logic [OffsetW-1:0]    snd_max;
    logic [OffsetW-1:0]    demand_sent;
    logic [StampW-1:0]     elig;
    logic [EligFracW-1:0]  elig_frac;
    logic [LenW-1:0]       last_len;
    logic [PathW-1:0]      tx_path;
    logic [StampW-1:0]     last_send;
    logic [StampW-1:0]     idle_since;
    logic                  tx_stale;     // TX.gen differs from FB.gen
  } rcc_tx_ctx_word_t;

  // After step 1: modes, elapsed times and the credit tests of post_end
  typedef struct packed {
    rcc_tx_slot_t          slot;
    logic [TimeW-1:0]      now;
    logic                  fb_valid;
    logic [GenW-1:0]       gen;
    logic [ClassW-1:0]     cls;
    logic [DestIdW-1:0]    dest;
    logic [PathW-1:0]      path;
    logic                  use_grant;
    logic                  use_window;
    logic [PolicyW-1:0]    policy;
    logic                  gap;
    logic [StampW-1:0]     span;                // stored RTO clamped to the class limits
    logic [OffsetW-1:0]    snd_nxt;
    logic                  idle;
    logic [OffsetW-1:0]    post_end;
    logic [OffsetW-1:0]    grant_end;
    logic [OffsetW-1:0]    window_end;
    logic [OffsetW-1:0]    unsched_end;
    logic [IntervalW-1:0]  interval;
    logic [RewindCntW-1:0] rewind_cnt;
    logic [RtsCntW-1:0]    rts_cnt;
    logic [StampW-1:0]     since_elig;
    logic [StampW-1:0]     lag_limit;
    rcc_tx_eighths_t       products;            // last_len x interval
    logic                  rts_want;
    logic                  post_above_max;
    logic                  fits_grant_post;
    logic                  fits_window_post;
    logic                  fits_unsched_post;
    logic                  fits_window_grant;
    logic                  fits_unsched_grant;
    logic                  grant_above_max;
    logic [OffsetW-1:0]    snd_max;
    logic [StampW-1:0]     elig;
    logic [EligFracW-1:0]  elig_frac;
    logic [LenW-1:0]       last_len;
    logic [PathW-1:0]      tx_path;
    logic [StampW-1:0]     last_send;
    logic [StampW-1:0]     idle_since;
    logic                  tx_stale;
  } rcc_tx_diff_word_t;

  // After step 2: length, the credit tests of one and two MTUs, and the
  // partial products of the last spacing
  typedef struct packed {
    rcc_tx_slot_t          slot;
    logic [TimeW-1:0]      now;
    logic                  fb_valid;
    logic [GenW-1:0]       gen;
    logic [ClassW-1:0]     cls;
    logic [DestIdW-1:0]    dest;
    logic [PathW-1:0]      path;
    logic                  use_grant;
    logic                  use_window;
    logic [PolicyW-1:0]    policy;
    logic                  gap;
    logic [StampW-1:0]     deadline;
    logic [OffsetW-1:0]    snd_nxt;
    logic                  idle;
    logic [OffsetW-1:0]    post_end;
    logic [OffsetW-1:0]    grant_end;
    logic [OffsetW-1:0]    window_end;          // credit assertion only
    logic [IntervalW-1:0]  interval;
    logic [RewindCntW-1:0] rewind_cnt;
    logic [RtsCntW-1:0]    rts_cnt;
    logic [StampW-1:0]     since_elig;
    logic [LagW-1:0]       lag_edge;
    logic [PartW-1:0]      part_lo;
    logic [PartW-1:0]      part_hi;
    logic [LenW-1:0]       len;
    logic                  has_backlog;
    logic                  full;
    logic                  more;
    logic                  full_two;
    logic                  rts_want;
    logic                  fits_grant_one;
    logic                  fits_grant_post;
    logic                  fits_window_one;
    logic                  fits_window_two;
    logic                  fits_window_post;
    logic                  fits_unsched_one;
    logic                  fits_unsched_post;
    logic                  fits_window_grant;
    logic                  fits_unsched_grant;
    logic                  grant_above_max;
    logic                  grant_beyond_one;    // grant_end beyond snd_nxt + MTU
    logic                  grant_cut;           // length cut to grant_end
    logic [OffsetW-1:0]    end_one;
    logic                  one_above_max;
    logic                  post_above_max;
    logic [OffsetW-1:0]    snd_max;
    logic [StampW-1:0]     elig;
    logic [EligFracW-1:0]  elig_frac;
    logic [LenW-1:0]       last_len;
    logic [PathW-1:0]      tx_path;
    logic [StampW-1:0]     last_send;
    logic [StampW-1:0]     idle_since;
    logic                  tx_stale;
  } rcc_tx_space_word_t;

  // After step 3: the last spacing, the time differences short of it, and
  // the partial products of this packet's spacing
  typedef struct packed {
    rcc_tx_slot_t          slot;
    logic [TimeW-1:0]      now;
    logic                  fb_valid;
    logic [GenW-1:0]       gen;
    logic [ClassW-1:0]     cls;
    logic [DestIdW-1:0]    dest;
    logic [PathW-1:0]      path;
    logic                  use_grant;
    logic                  use_window;
    logic [PolicyW-1:0]    policy;
    logic                  gap;
    logic [StampW-1:0]     deadline;
    logic [OffsetW-1:0]    snd_nxt;
    logic                  idle;
    logic [OffsetW-1:0]    post_end;
    logic [OffsetW-1:0]    grant_end;
    logic [OffsetW-1:0]    window_end;          // credit assertion only
    logic [RewindCntW-1:0] rewind_cnt;
    logic [RtsCntW-1:0]    rts_cnt;
    logic [ProdW-1:0]      prod;
    logic [GapW-1:0]       since_frac;          // since_elig - elig_frac
    logic [GapW-1:0]       lag_frac;            // lag edge - elig_frac
    logic [WideW-1:0]      elig_wide;
    logic [WideW-1:0]      elig_round;          // elig_wide rounded up to a cycle
    logic [WideW-1:0]      ahead_base;          // elig_wide - pass time
    rcc_tx_eighths_t       next_products;       // len x interval
    logic [LenW-1:0]       len;
    logic                  has_backlog;
    logic                  full;
    logic                  more;
    logic                  full_two;
    logic                  rts_want;
    logic                  fits_grant_one;
    logic                  fits_grant_post;
    logic                  fits_window_one;
    logic                  fits_window_two;
    logic                  fits_window_post;
    logic                  fits_unsched_one;
    logic                  fits_unsched_post;
    logic                  fits_window_grant;
    logic                  fits_unsched_grant;
    logic                  grant_above_max;
    logic                  grant_beyond_one;    // grant_end beyond snd_nxt + MTU
    logic                  grant_cut;           // length cut to grant_end
    logic [OffsetW-1:0]    end_one;
    logic                  one_above_max;
    logic                  post_above_max;
    logic [OffsetW-1:0]    snd_max;
    logic [StampW-1:0]     elig;
    logic [EligFracW-1:0]  elig_frac;
    logic [LenW-1:0]       last_len;
    logic [PathW-1:0]      tx_path;
    logic [StampW-1:0]     last_send;
    logic [StampW-1:0]     idle_since;
    logic                  tx_stale;
  } rcc_tx_elig_word_t;

  // After step 4: the pass outcome
  typedef struct packed {
    rcc_tx_slot_t          slot;
    logic [TimeW-1:0]      now;
    rcc_tx_pass_e          pass;
    logic [LenW-1:0]       refund;
    logic                  another;
    logic [PolicyW-1:0]    policy;
    logic                  gap;
    logic [StampW-1:0]     deadline;
    logic                  arm_wait;
    logic [GenW-1:0]       gen;
    logic [ClassW-1:0]     cls;
    logic [DestIdW-1:0]    dest;
    logic [PathW-1:0]      path;
    logic [OffsetW-1:0]    post_end;
    logic [RewindCntW-1:0] rewind_cnt;
    logic [RtsCntW-1:0]    rts_cnt;
    logic                  lag;
    logic [ProdW-1:0]      last_prod;    // spacing of the last packet
    logic [WideW-1:0]      elig_wide;
    logic [WideW-1:0]      elig_round;
    logic [WideW-1:0]      ahead_base;
    logic [PartW-1:0]      part_lo;
    logic [PartW-1:0]      part_hi;
    logic [OffsetW-1:0]    seq;
    logic [OffsetW-1:0]    snd_nxt_new;
    logic [OffsetW-1:0]    snd_max_new;
    logic [LenW-1:0]       len;
    logic                  unsched;
    logic                  idle;
    logic [StampW-1:0]     elig;
    logic [EligFracW-1:0]  elig_frac;
    logic [LenW-1:0]       last_len;
    logic [PathW-1:0]      tx_path;
    logic [StampW-1:0]     last_send;
    logic [StampW-1:0]     idle_since;
    logic                  tx_stale;
  } rcc_tx_make_word_t;

endpackage
