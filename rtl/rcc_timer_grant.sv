// Grant-slot timers: the last activity of every grant slot, scanned against its class timeout.
module rcc_timer_grant
  import rcc_pkg::*;
#(
    parameter rcc_cfg_t Cfg = RccCfgFull,
    localparam int unsigned NumSlots = NumClassesMax * Cfg.overcommit,
    localparam int unsigned SlotW = $clog2(NumSlots)
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic [        TimeW-1:0]             now_i,
    input  logic [NumClassesMax-1:0][StampW-1:0] timeout_i,
    input  logic [     NumSlots-1:0]             arm_i,           // arm or refresh
    input  logic [     NumSlots-1:0]             clear_i,
    output logic                                 expire_valid_o,
    output logic [        SlotW-1:0]             expire_slot_o
);

  // PARAMETERS
  localparam int unsigned SlotIdxW = $clog2(Cfg.overcommit);
  localparam logic [StampW-1:0] StampMask =
      (Cfg.stamp_w >= StampW) ? '1 : StampW'((64'd1 << Cfg.stamp_w) - 64'd1);

  // Activity times and timeout tests both use the registered time, so the
  // offset of one cycle cancels.
  logic [StampW-1:0] now_stamp;
  logic [StampW-1:0] now_after;  // now_stamp + 1

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_stamp <= '0;
      now_after <= '0;
    end else begin
      now_stamp <= now_i[StampW-1:0] & StampMask;
      now_after <= (now_i[StampW-1:0] + StampW'(1)) & StampMask;
    end
  end

  // SLOT TIMERS
  logic [NumSlots-1:0]             armed_q;
  logic [NumSlots-1:0][StampW-1:0] activity_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= '0;
    end else begin
      armed_q <= (armed_q | arm_i) & ~clear_i;
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < NumSlots; s++) begin
      if (arm_i[s]) activity_q[s] <= now_stamp;
    end
  end

  // TIMEOUT SCAN
  // One slot per cycle. The elapsed time is formed a cycle ahead of its test,
  // for the time of the test, so the extra stage moves only the scan's phase.
  // A timeout found for an activity time that has moved on since the scan
  // read it, or whose slot is refreshed in the cycle of the report, is
  // discarded.
  logic [ SlotW-1:0] scan_index_q;
  logic              t1_valid_q;
  logic [ SlotW-1:0] t1_index_q;
  logic [StampW-1:0] t1_activity_q;
  logic [StampW-1:0] t1_timeout_q;
  logic              t2_valid_q;
  logic [ SlotW-1:0] t2_index_q;
  logic [StampW-1:0] t2_activity_q;
  logic [StampW-1:0] t2_elapsed_q;
  logic [StampW-1:0] t2_timeout_q;
  logic              t3_expire_q;
  logic [ SlotW-1:0] t3_index_q;
  logic [StampW-1:0] t3_activity_q;
  logic              report;

  assign report = t3_expire_q && armed_q[t3_index_q] && !arm_i[t3_index_q] && !clear_i[t3_index_q]
      && (activity_q[t3_index_q] == t3_activity_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_index_q   <= '0;
      t1_valid_q     <= 1'b0;
      t2_valid_q     <= 1'b0;
      t3_expire_q    <= 1'b0;
      expire_valid_o <= 1'b0;
    end else begin
      scan_index_q   <= scan_index_q + 1'b1;
      t1_valid_q     <= armed_q[scan_index_q];
      t2_valid_q     <= t1_valid_q;
      t3_expire_q    <= t2_valid_q && (t2_elapsed_q >= t2_timeout_q);
      expire_valid_o <= report;
    end
  end

  always_ff @(posedge clk) begin
    t1_index_q    <= scan_index_q;
    t1_activity_q <= activity_q[scan_index_q];
    t1_timeout_q  <= timeout_i[scan_index_q>>SlotIdxW];
    t2_index_q    <= t1_index_q;
    t2_activity_q <= t1_activity_q;
    t2_elapsed_q  <= (now_after - t1_activity_q) & StampMask;
    t2_timeout_q  <= t1_timeout_q;
    t3_index_q    <= t2_index_q;
    t3_activity_q <= t2_activity_q;
    expire_slot_o <= t3_index_q;
  end

  logic unused_grant_timer;
  assign unused_grant_timer = ^now_i[TimeW-1:StampW];

  // ASSERTIONS
`ifndef SYNTHESIS
  // A slot is armed, refreshed and cleared by the scheduler, never armed and
  // cleared in one cycle
  a_arm_clear :
  assert property (@(posedge clk) disable iff (!rst_n) (arm_i & clear_i) == '0)
  else $error("rcc_timer_grant: slot armed and cleared in one cycle");
`endif

endmodule
