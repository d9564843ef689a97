// Path table update pipeline: samples, failures and probe acks applied to the newest row.
module rcc_path_update
  import rcc_pkg::*;
#(
    parameter rcc_cfg_t Cfg = RccCfgFull,
    parameter type entry_t = rcc_path_entry_t,
    parameter type update_t = rcc_path_update_t,
    localparam int unsigned NumPaths = NumPathsMax,
    localparam int unsigned RowAddrW = $clog2(Cfg.num_dests),
    localparam type row_t = entry_t[NumPaths-1:0]
) (
    input logic       clk,
    input logic       rst_n,
    input logic [3:0] ewma_shift_i,
    input logic [3:0] fail_threshold_i,

    // U0: the row read, from the copy that holds the newest row
    input logic    read_valid_i,
    input update_t read_slot_i,
    input logic    read_copy_i,
    input row_t    read_data_i [2],

    // U3: the row write
    output logic                write_valid_o,
    output logic [RowAddrW-1:0] write_dest_o,
    output row_t                write_row_o,

    // Rows written in the last three cycles, newest first, and U2's target
    output logic                u2_valid_o,
    output logic [RowAddrW-1:0] u2_dest_o,
    output logic                u4_valid_o,
    output logic [RowAddrW-1:0] u4_dest_o,
    output row_t                u4_row_o,
    output row_t                u5_row_o,

    // Up bits of a destination changed
    output logic                change_valid_o,
    output logic [NumPaths-1:0] change_down_o,
    output logic                path_fail_o,
    output logic [   PathW-1:0] path_fail_path_o
);

  // New EWMA: ewma + sign(d) x (|d| >> shift) with d = 16 x qdepth - ewma,
  // computed as an arithmetic shift rounded toward zero.
  function automatic logic [EwmaW-1:0] ewma_step(logic [EwmaW-1:0] ewma, logic [DepthW-1:0] qdepth,
                                                 logic [3:0] shift);
    logic signed [EwmaW:0] diff;
    logic signed [EwmaW:0] step;
    logic        [EwmaW:0] low_mask;
    logic                  round_up;
    diff     = $signed({1'b0, qdepth, 4'b0000}) - $signed({1'b0, ewma});
    step     = diff >>> shift;
    low_mask = ~({(EwmaW + 1) {1'b1}} << shift);
    round_up = diff[EwmaW] && ((diff & low_mask) != '0);
    return EwmaW'(ewma + step + {{EwmaW{1'b0}}, round_up});
  endfunction

  // STAGES
  // U0 reads the row, U2 applies the update to the newest row and U3 writes
  // it to both tables. A read does not see the writes of the three cycles
  // after it, so U2 takes the row from U3, U4 or U5 when one of them holds
  // the same destination. Back-to-back updates of one entry chain through U3
  // in one cycle, which makes the EWMA step (subtract, shift, add) the
  // longest path of the unit.
  logic                   u1_valid_q;
  update_t                u1_q;
  logic                   u1_copy_q;
  logic                   u2_valid_q;
  update_t                u2_q;
  logic                   u2_copy_q;
  logic    [         2:0] u2_fwd_q;  // newest row is in U3, U4, U5
  logic    [NumPaths-1:0] u2_path_hot_q;  // u2_q.path, one-hot
  logic                   u3_valid_q;
  logic    [RowAddrW-1:0] u3_dest_q;
  row_t                   u3_row_q;
  logic                   u3_up_changed_q;
  logic                   u3_went_down_q;
  logic    [   PathW-1:0] u3_path_q;
  logic                   u4_valid_q;
  logic    [RowAddrW-1:0] u4_dest_q;
  row_t                   u4_row_q;
  row_t                   u5_row_q;
  logic    [RowAddrW-1:0] u1_dest;
  logic    [RowAddrW-1:0] u2_dest;

  assign u1_dest = u1_q.dest[RowAddrW-1:0];
  assign u2_dest = u2_q.dest[RowAddrW-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      u1_valid_q <= 1'b0;
      u2_valid_q <= 1'b0;
      u3_valid_q <= 1'b0;
      u4_valid_q <= 1'b0;
    end else begin
      u1_valid_q <= read_valid_i;
      u2_valid_q <= u1_valid_q;
      u3_valid_q <= u2_valid_q;
      u4_valid_q <= u3_valid_q;
    end
  end

  // U1: forward selects for U2
  always_ff @(posedge clk) begin
    u1_q <= read_slot_i;
    u1_copy_q <= read_copy_i;
    u2_q <= u1_q;
    u2_copy_q <= u1_copy_q;
    u2_fwd_q <= {
      u4_valid_q && (u4_dest_q == u1_dest),
      u3_valid_q && (u3_dest_q == u1_dest),
      u2_valid_q && (u2_dest == u1_dest)
    };
    u2_path_hot_q <= NumPaths'(1) << u1_q.path;
  end

  // U2: apply the update
  row_t                    u2_src_row;
  entry_t                  u2_old;
  entry_t                  u2_new;
  row_t                    u2_new_row;
  logic   [FailCountW-1:0] u2_count_inc;
  logic                    u2_reach;
  logic                    u2_went_down;
  logic                    u2_up_changed;

  // The entry is picked from each source by the one-hot path before the
  // forward select, so that select and the decode of the path stay off the
  // EWMA step.
  function automatic entry_t entry_of(row_t row, logic [NumPaths-1:0] hot);
    entry_t result;
    result = '0;
    for (int p = 0; p < NumPaths; p++) begin
      result = result | (row[p] & {$bits(entry_t) {hot[p]}});
    end
    return result;
  endfunction

  always_comb begin
    if (u2_fwd_q[0]) begin
      u2_src_row = u3_row_q;
      u2_old     = entry_of(u3_row_q, u2_path_hot_q);
    end else if (u2_fwd_q[1]) begin
      u2_src_row = u4_row_q;
      u2_old     = entry_of(u4_row_q, u2_path_hot_q);
    end else if (u2_fwd_q[2]) begin
      u2_src_row = u5_row_q;
      u2_old     = entry_of(u5_row_q, u2_path_hot_q);
    end else begin
      u2_src_row = read_data_i[u2_copy_q];
      u2_old     = entry_of(read_data_i[u2_copy_q], u2_path_hot_q);
    end

    u2_new        = u2_old;
    u2_count_inc  = (u2_old.count == '1) ? u2_old.count : u2_old.count + FailCountW'(1);
    u2_reach      = u2_count_inc >= fail_threshold_i;
    u2_went_down  = 1'b0;
    u2_up_changed = 1'b0;

    unique case (u2_q.kind)
      PathOpSample: begin
        u2_new.ewma = ewma_step(u2_old.ewma, u2_q.qdepth, ewma_shift_i);
        if (u2_q.ack) begin
          u2_new.count = '0;
        end
      end
      PathOpFail: begin
        u2_new.count  = u2_count_inc;
        u2_went_down  = u2_old.up && u2_reach;
        u2_up_changed = u2_went_down;
        if (u2_reach) begin
          u2_new.up = 1'b0;
        end
      end
      default: begin
        u2_new.up     = 1'b1;
        u2_new.count  = '0;
        u2_up_changed = !u2_old.up;
      end
    endcase

    for (int p = 0; p < NumPaths; p++) begin
      u2_new_row[p] = u2_path_hot_q[p] ? u2_new : u2_src_row[p];
    end
  end

  // U3 to U5: write stage and forwarding history
  always_ff @(posedge clk) begin
    u3_dest_q       <= u2_dest;
    u3_row_q        <= u2_new_row;
    u3_path_q       <= u2_q.path;
    u3_went_down_q  <= u2_valid_q && u2_went_down;
    u3_up_changed_q <= u2_valid_q && u2_up_changed;
    u4_dest_q       <= u3_dest_q;
    u4_row_q        <= u3_row_q;
    u5_row_q        <= u4_row_q;
  end

  assign write_valid_o = u3_valid_q;
  assign write_dest_o  = u3_dest_q;
  assign write_row_o   = u3_row_q;
  assign u2_valid_o    = u2_valid_q;
  assign u2_dest_o     = u2_dest;
  assign u4_valid_o    = u4_valid_q;
  assign u4_dest_o     = u4_dest_q;
  assign u4_row_o      = u4_row_q;
  assign u5_row_o      = u5_row_q;

  always_comb begin
    for (int p = 0; p < NumPaths; p++) begin
      change_down_o[p] = !u3_row_q[p].up;
    end
  end

  assign change_valid_o   = u3_valid_q && u3_up_changed_q;
  assign path_fail_o      = u3_valid_q && u3_went_down_q;
  assign path_fail_path_o = u3_path_q;

  logic unused_dest;
  assign unused_dest = ^{u1_q.dest, u2_q.dest};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_kind_known :
  assert property (@(posedge clk) disable iff (!rst_n)
                   u2_valid_q |-> u2_q.kind inside {PathOpSample, PathOpFail, PathOpProbe})
  else $error("rcc_path_update: update of unknown kind");

  a_fail_down :
  assert property (@(posedge clk) disable iff (!rst_n) path_fail_o |-> change_down_o[u3_path_q])
  else $error("rcc_path_update: failed path still up");

  a_path_hot :
  assert property (@(posedge clk) disable iff (!rst_n)
                   u2_valid_q |-> u2_path_hot_q == NumPaths'(1) << u2_q.path)
  else $error("rcc_path_update: path decode out of step");

  a_dest_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   u2_valid_q |-> 32'(u2_q.dest) < Cfg.num_dests)
  else $error("rcc_path_update: destination beyond num_dests");
`endif

endmodule
