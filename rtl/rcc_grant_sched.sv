// Grant scheduler: receive demand table, SRPT buckets and the active slots.
module rcc_grant_sched
  import rcc_pkg::*;
#(
    parameter rcc_cfg_t Cfg = RccCfgFull,
    parameter type rx_evt_t = rcc_rx_evt_t,
    localparam int unsigned NumSlots = NumClassesMax * Cfg.overcommit,
    localparam int unsigned SlotW = $clog2(NumSlots)
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  rcc_rx_cls_cfg_t [NumClassesMax-1:0]              rx_cls_cfg_i,
    output logic                                             init_done_o,
    input  logic                                             rx_valid_i,
    output logic                                             rx_ready_o,
    input  rx_evt_t                                          rx_evt_i,
    output logic                                             rx_cmd_done_o,
    output logic                                             rx_cmd_error_o,
    output logic            [     NumSlots-1:0]              slot_live_o,
    output logic            [     NumSlots-1:0]              slot_grantable_o,
    output logic            [     NumSlots-1:0][OffsetW-1:0] slot_remaining_o,
    output logic            [     NumSlots-1:0][OffsetW-1:0] slot_granted_o,
    output logic            [     NumSlots-1:0][FlowIdW-1:0] slot_flow_o,
    output logic            [     NumSlots-1:0][   GenW-1:0] slot_gen_o,
    output logic            [     NumSlots-1:0]              slot_kill_o,
    input  logic            [     NumSlots-1:0]              slot_busy_i,
    input  logic                                             grant_valid_i,
    input  logic            [        SlotW-1:0]              grant_slot_i,
    input  logic            [      OffsetW-1:0]              grant_end_i,
    output logic                                             writeoff_valid_o,
    output logic            [      OffsetW-1:0]              writeoff_bytes_o,
    output logic                                             drop_valid_o,
    // Grant-slot timers in the timer unit
    output logic            [     NumSlots-1:0]              timer_arm_o,
    output logic            [     NumSlots-1:0]              timer_clear_o,
    input  logic                                             timer_expire_valid_i,
    input  logic            [        SlotW-1:0]              timer_expire_slot_i
);

  // PARAMETERS
  localparam int unsigned FlowW = $clog2(Cfg.num_flows);
  localparam int unsigned SlotIdxW = $clog2(Cfg.overcommit);
  localparam int unsigned BankW = 2;  // the demand table's four banks
  localparam int unsigned NumBuckets = 32;
  localparam int unsigned BucketW = $clog2(NumBuckets);

  // TYPES
  // Outside a slot every granted byte is received or written off, so the
  // table keeps no granted_end: it equals received_end there.
  typedef struct packed {
    logic [OffsetW-1:0]  demand;
    logic [OffsetW-1:0]  received;
    logic [SlotIdxW-1:0] slot;
    logic [ClassW-1:0]   cls;
    logic [GenW-1:0]     gen;
    logic                gen_known;
    logic                waiting;    // wants a slot
    logic                linked;     // has a node in a bucket list
    logic                active;     // holds a slot
    logic                valid;
  } entry_t;

  typedef struct packed {
    logic [FlowW-1:0] flow;
    logic [GenW-1:0]        gen;
    logic [ClassW-1:0]      cls;
    logic [SlotIdxW-1:0]    slot;
    logic                   writeoff;
  } release_t;

  // HELPERS
  function automatic logic [BankW-1:0] bank_of_flow(logic [FlowW-1:0] flow);
    logic [BankW-1:0] fold;
    fold = '0;
    for (int i = 0; i < FlowW; i += BankW) fold = fold ^ BankW'(flow >> i);
    return fold;
  endfunction

  // DEMAND TABLE
  logic [NumClassesMax-1:0] promote_ready;
  logic [NumClassesMax-1:0][FlowW-1:0] cand_flow_q;
  logic [NumClassesMax-1:0][BankW-1:0] cand_bank_q;
  logic [NumClassesMax-1:0][BucketW-1:0] cand_bucket_q;
  logic [NumClassesMax-1:0][SlotIdxW-1:0] cand_slot_q;
  logic issue_promote;
  logic [ClassW-1:0] promote_cls;
  logic release_push;
  release_t release_data;
  logic release_full;
  logic upd;
  logic load;
  logic kill;
  logic unreserve;
  logic [FlowW-1:0] result_flow;
  logic [ClassW-1:0] result_cls;
  logic [SlotIdxW-1:0] result_slot;
  entry_t result_entry;
  logic list_push;
  logic list_pop;
  logic list_remove;
  logic [ClassW-1:0] list_cls;
  logic [BucketW-1:0] list_bucket;
  logic [FlowW-1:0] list_flow;
  logic demote;
  logic [ClassW-1:0] demote_cls;
  logic [BucketW-1:0] demote_bucket;

  rcc_grant_demand #(
      .Cfg      (Cfg),
      .rx_evt_t (rx_evt_t),
      .entry_t  (entry_t),
      .release_t(release_t),
      .BucketW  (BucketW)
  ) u_demand (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_done_o    (init_done_o),
      .rx_valid_i     (rx_valid_i),
      .rx_ready_o     (rx_ready_o),
      .rx_evt_i       (rx_evt_i),
      .rx_cmd_done_o  (rx_cmd_done_o),
      .rx_cmd_error_o (rx_cmd_error_o),
      .drop_valid_o   (drop_valid_o),
      .promote_ready_i(promote_ready),
      .cand_flow_i    (cand_flow_q),
      .cand_bank_i    (cand_bank_q),
      .cand_bucket_i  (cand_bucket_q),
      .cand_slot_i    (cand_slot_q),
      .issue_promote_o(issue_promote),
      .promote_cls_o  (promote_cls),
      .release_push_i (release_push),
      .release_i      (release_data),
      .release_full_o (release_full),
      .upd_o          (upd),
      .load_o         (load),
      .kill_o         (kill),
      .unreserve_o    (unreserve),
      .flow_o         (result_flow),
      .op_cls_o       (result_cls),
      .op_slot_o      (result_slot),
      .entry_o        (result_entry),
      .push_o         (list_push),
      .pop_o          (list_pop),
      .remove_o       (list_remove),
      .list_cls_o     (list_cls),
      .list_bucket_o  (list_bucket),
      .list_flow_o    (list_flow),
      .demote_o       (demote),
      .demote_cls_o   (demote_cls),
      .demote_bucket_o(demote_bucket)
  );

  // SRPT BUCKETS
  logic [NumClassesMax-1:0] class_any;
  logic [NumClassesMax-1:0][BucketW-1:0] class_best;
  logic [NumClassesMax-1:0][FlowW-1:0] class_head;
  logic pop_done;
  logic [ClassW-1:0] pop_done_cls;

  rcc_grant_buckets #(
      .NumFlows  (Cfg.num_flows),
      .NumBuckets(NumBuckets)
  ) u_buckets (
      .clk           (clk),
      .rst_n         (rst_n),
      .push_i        (list_push),
      .pop_i         (list_pop),
      .remove_i      (list_remove),
      .cls_i         (list_cls),
      .bucket_i      (list_bucket),
      .flow_i        (list_flow),
      .class_any_o   (class_any),
      .class_best_o  (class_best),
      .class_head_o  (class_head),
      .pop_done_o    (pop_done),
      .pop_done_cls_o(pop_done_cls)
  );

  // ACTIVE SET
  logic [NumClassesMax-1:0] class_free_any;
  logic [NumClassesMax-1:0][SlotIdxW-1:0] class_free_index;

  rcc_grant_slots #(
      .Cfg      (Cfg),
      .entry_t  (entry_t),
      .release_t(release_t),
      .BucketW  (BucketW)
  ) u_slots (
      .clk                 (clk),
      .rst_n               (rst_n),
      .rx_cls_cfg_i        (rx_cls_cfg_i),
      .upd_i               (upd),
      .load_i              (load),
      .kill_i              (kill),
      .unreserve_i         (unreserve),
      .flow_i              (result_flow),
      .op_cls_i            (result_cls),
      .op_slot_i           (result_slot),
      .entry_i             (result_entry),
      .demote_i            (demote),
      .demote_cls_i        (demote_cls),
      .demote_bucket_i     (demote_bucket),
      .reserve_i           (issue_promote),
      .reserve_slot_i      (SlotW'({promote_cls, cand_slot_q[promote_cls]})),
      .class_free_any_o    (class_free_any),
      .class_free_index_o  (class_free_index),
      .release_push_o      (release_push),
      .release_o           (release_data),
      .release_full_i      (release_full),
      .slot_live_o         (slot_live_o),
      .slot_grantable_o    (slot_grantable_o),
      .slot_remaining_o    (slot_remaining_o),
      .slot_granted_o      (slot_granted_o),
      .slot_flow_o         (slot_flow_o),
      .slot_gen_o          (slot_gen_o),
      .slot_kill_o         (slot_kill_o),
      .slot_busy_i         (slot_busy_i),
      .grant_valid_i       (grant_valid_i),
      .grant_slot_i        (grant_slot_i),
      .grant_end_i         (grant_end_i),
      .writeoff_valid_o    (writeoff_valid_o),
      .writeoff_bytes_o    (writeoff_bytes_o),
      .timer_arm_o         (timer_arm_o),
      .timer_clear_o       (timer_clear_o),
      .timer_expire_valid_i(timer_expire_valid_i),
      .timer_expire_slot_i (timer_expire_slot_i)
  );

  // PROMOTION CANDIDATES
  // Each class offers the head of its best bucket and its lowest free slot.
  // A class stays busy one cycle past its head update, so the next
  // candidate is taken from the updated head.
  logic [NumClassesMax-1:0] promote_busy_q;
  logic [NumClassesMax-1:0] cand_valid_q;

  assign promote_ready = cand_valid_q & ~promote_busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      promote_busy_q <= '0;
      cand_valid_q   <= '0;
    end else begin
      for (int c = 0; c < NumClassesMax; c++) begin
        cand_valid_q[c] <= class_free_any[c] && class_any[c];
      end
      if (issue_promote) promote_busy_q[promote_cls] <= 1'b1;
      if (pop_done) promote_busy_q[pop_done_cls] <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < NumClassesMax; c++) begin
      cand_bucket_q[c] <= class_best[c];
      cand_flow_q[c]   <= class_head[c];
      cand_bank_q[c]   <= bank_of_flow(class_head[c]);
      cand_slot_q[c]   <= class_free_index[c];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_pop_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) pop_done |-> promote_busy_q[pop_done_cls])
  else $error("rcc_grant_sched: list head updated for a class not in promotion");

  a_promote_once :
  assert property (@(posedge clk) disable iff (!rst_n) issue_promote |-> !promote_busy_q[promote_cls])
  else $error("rcc_grant_sched: second promotion of a class before its head update");
`endif

endmodule
