// Merge rules of the demand table: the outcome of one operation on the entry it read.
module rcc_grant_merge
  import rcc_pkg::*;
  import rcc_grant_pkg::*;
#(
    parameter type op_t = logic,
    parameter type entry_t = logic
) (
    input logic clk,
    input logic rst_n,
    input logic valid_i,

    input op_t    op_i,
    input entry_t base_i,  // the entry with every older write

    output entry_t entry_o,
    output logic   write_o,
    output logic   drop_o,
    output logic   cmd_o,
    output logic   cmd_error_o,
    output logic   slot_upd_o,
    output logic   slot_load_o,
    output logic   slot_kill_o,
    output logic   unreserve_o,
    output logic   push_o,
    output logic   remove_o,
    output logic   demote_o
);

  entry_t entry;
  logic   write;
  logic   drop;
  logic   cmd;
  logic   cmd_error;
  logic   slot_upd;
  logic   slot_load;
  logic   slot_kill;
  logic   unreserve;
  logic   push;
  logic   remove;
  logic   demote;
  logic   gen_ok;
  logic   rem_nz;
  logic   ready_to_promote;

  always_comb begin
    entry = base_i;
    write = 1'b0;
    drop = 1'b0;
    cmd = 1'b0;
    cmd_error = 1'b0;
    slot_upd = 1'b0;
    slot_load = 1'b0;
    slot_kill = 1'b0;
    unreserve = 1'b0;
    push = 1'b0;
    remove = 1'b0;
    demote = 1'b0;
    gen_ok = !base_i.gen_known || (base_i.gen == op_i.gen);
    rem_nz = seq_gt(base_i.demand, base_i.received);
    ready_to_promote = base_i.valid && base_i.waiting && !base_i.active && rem_nz;

    unique case (op_i.kind)
      OpRts: begin
        if (!base_i.valid || !gen_ok) begin
          drop = 1'b1;
        end else begin
          write = 1'b1;
          entry.gen = op_i.gen;
          entry.gen_known = 1'b1;
          entry.demand = seq_max(op_i.offset, base_i.demand);
          rem_nz = rem_nz || seq_gt(op_i.offset, base_i.received);
          if (base_i.active) begin
            slot_upd = 1'b1;
          end else if (rem_nz) begin
            entry.waiting = 1'b1;
            demote = 1'b1;
            if (!base_i.linked) begin
              entry.linked = 1'b1;
              push = 1'b1;
            end
          end
        end
      end
      OpProg: begin
        if (!base_i.valid || !gen_ok) begin
          drop = 1'b1;
        end else begin
          write = 1'b1;
          entry.gen = op_i.gen;
          entry.gen_known = 1'b1;
          entry.received = seq_max(op_i.offset, base_i.received);
          slot_upd = base_i.active;
        end
      end
      OpSetup: begin
        cmd = 1'b1;
        if (base_i.valid) begin
          cmd_error = 1'b1;
        end else begin
          write = 1'b1;
          entry.valid = 1'b1;
          entry.gen_known = 1'b0;
          entry.cls = op_i.cls;
          entry.demand = '0;
          entry.received = '0;
          entry.waiting = 1'b0;
          entry.active = 1'b0;
        end
      end
      OpTeardown: begin
        cmd = 1'b1;
        if (!base_i.valid) begin
          cmd_error = 1'b1;
        end else begin
          write = 1'b1;
          entry.valid = 1'b0;
          entry.waiting = 1'b0;
          entry.linked = 1'b0;
          entry.active = 1'b0;
          slot_kill = base_i.active;
          remove = base_i.linked;
        end
      end
      OpPromote: begin
        write = 1'b1;
        entry.linked = 1'b0;
        if (ready_to_promote) begin
          entry.active = 1'b1;
          entry.slot = op_i.slot;
          entry.waiting = 1'b0;
          slot_load = 1'b1;
        end else begin
          entry.waiting = 1'b0;
          unreserve = 1'b1;
        end
      end
      OpRelease: begin
        if (base_i.valid && base_i.gen_known && base_i.gen == op_i.gen && base_i.active &&
            base_i.slot == op_i.slot && base_i.cls == op_i.cls) begin
          write = 1'b1;
          entry.active = 1'b0;
          if (op_i.writeoff || !rem_nz) begin
            entry.waiting = 1'b0;
          end else begin
            // An active entry is never listed (a_active_unlisted), so a
            // release with demand left always pushes
            entry.waiting = 1'b1;
            entry.linked  = 1'b1;
            push          = 1'b1;
          end
        end
      end
      default: begin
      end
    endcase
  end

  assign entry_o     = entry;
  assign write_o     = write;
  assign drop_o      = drop;
  assign cmd_o       = cmd;
  assign cmd_error_o = cmd_error;
  assign slot_upd_o  = slot_upd;
  assign slot_load_o = slot_load;
  assign slot_kill_o = slot_kill;
  assign unreserve_o = unreserve;
  assign push_o      = push;
  assign remove_o    = remove;
  assign demote_o    = demote;

  // The rules do not read the flow or the popped bucket
  logic unused_op;

  assign unused_op = ^{op_i.flow, op_i.bucket};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_drop_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_i && drop |-> !write && !cmd && !slot_upd && !push && !remove && !demote)
  else $error("rcc_grant_merge: dropped event with a write or a slot or list operation");

  a_one_slot_change :
  assert property (@(posedge clk) disable iff (!rst_n) valid_i |-> $onehot0(
      {slot_upd, slot_load, slot_kill, unreserve}
  ))
  else $error("rcc_grant_merge: more than one slot change for one operation");

  // A flow is listed only in the class of its entry, and leaves its list
  // before the entry is set up again.
  a_promote_listed :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_i && op_i.kind == OpPromote |-> base_i.linked && base_i.cls == op_i.cls)
  else $error("rcc_grant_merge: promotion of a flow not listed in that class");

  a_setup_unlisted :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_i && op_i.kind == OpSetup && !base_i.valid |-> !base_i.linked)
  else $error("rcc_grant_merge: RX_SETUP of a flow still listed");

  a_known_kind :
  assert property (@(posedge clk) disable iff (!rst_n) valid_i |-> op_i.kind != OpRelist)
  else $error("rcc_grant_merge: operation of an unused kind");

  a_active_unlisted :
  assert property (@(posedge clk) disable iff (!rst_n) valid_i && base_i.active |-> !base_i.linked)
  else $error("rcc_grant_merge: an active entry is listed");

  a_push_linked :
  assert property (@(posedge clk) disable iff (!rst_n) valid_i && push |-> entry.linked)
  else $error("rcc_grant_merge: list push of an entry not marked linked");
`endif

endmodule
