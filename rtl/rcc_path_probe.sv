// Failed-path walker of the path selector: probe decisions at the probe interval.
module rcc_path_probe
  import rcc_pkg::*;
#(
    parameter rcc_cfg_t Cfg = RccCfgFull,
    localparam int unsigned NumPaths = NumPathsMax,
    localparam int unsigned RowAddrW = $clog2(Cfg.num_dests)
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic [   TimeW-1:0] now_i,
    input  logic [  StampW-1:0] probe_interval_i,
    output logic                init_done_o,
    // Up bits of a destination changed: its new down mask
    input  logic                change_valid_i,
    input  logic [RowAddrW-1:0] change_dest_i,
    input  logic [NumPaths-1:0] change_down_i,
    output logic                probe_dec_valid_o,
    input  logic                probe_dec_ready_i,
    output logic [ DestIdW-1:0] probe_dec_dest_o,
    output logic [   PathW-1:0] probe_dec_path_o
);

  // PARAMETERS
  localparam int unsigned NumDests = Cfg.num_dests;
  localparam int unsigned GroupW = (NumDests < 64) ? NumDests : 64;
  localparam int unsigned GroupBitW = $clog2(GroupW);
  localparam int unsigned NumGroups = NumDests / GroupW;
  localparam int unsigned GroupIdxW = (NumGroups > 1) ? $clog2(NumGroups) : 1;
  localparam logic [StampW-1:0] StampMask =
      (Cfg.stamp_w >= StampW) ? '1 : StampW'((64'd1 << Cfg.stamp_w) - 64'd1);
  localparam logic [RowAddrW-1:0] LastDest = RowAddrW'(NumDests - 1);

  if (NumDests != (1 << RowAddrW) || NumDests < 2) begin : g_dests_check
    $error("rcc_path_probe: num_dests %0d must be a power of two", NumDests);
  end

  typedef enum logic [2:0] {
    WalkSeek,
    WalkFind,
    WalkRead,
    WalkWait,
    WalkLoad,
    WalkHold
  } walk_state_e;

  // LOWEST SET BIT
  // The bits below each position are ORed in log steps, and the index of the
  // one-hot result is a reduction per index bit, so neither search is a
  // chain through every position.
  function automatic logic [GroupW-1:0] lowest_in_group(logic [GroupW-1:0] bits);
    logic [GroupW-1:0] below;
    below = bits << 1;
    for (int span = 1; span < GroupW; span = span * 2) begin
      below = below | (below << span);
    end
    return bits & ~below;
  endfunction

  function automatic logic [GroupBitW-1:0] bit_of(logic [GroupW-1:0] one_hot);
    logic [GroupBitW-1:0] result;
    logic [   GroupW-1:0] mask;
    for (int k = 0; k < GroupBitW; k++) begin
      for (int b = 0; b < GroupW; b++) begin
        mask[b] = ((b >> k) & 1) != 0;
      end
      result[k] = |(one_hot & mask);
    end
    return result;
  endfunction

  function automatic logic [NumGroups-1:0] lowest_group(logic [NumGroups-1:0] bits);
    logic [NumGroups-1:0] below;
    below = bits << 1;
    for (int span = 1; span < NumGroups; span = span * 2) begin
      below = below | (below << span);
    end
    return bits & ~below;
  endfunction

  function automatic logic [GroupIdxW-1:0] group_of(logic [NumGroups-1:0] one_hot);
    logic [GroupIdxW-1:0] result;
    logic [NumGroups-1:0] mask;
    for (int k = 0; k < GroupIdxW; k++) begin
      for (int g = 0; g < NumGroups; g++) begin
        mask[g] = ((g >> k) & 1) != 0;
      end
      result[k] = |(one_hot & mask);
    end
    return result;
  endfunction

  // Failed bits of the one group that a one-hot vector selects
  function automatic logic [GroupW-1:0] bits_of(logic [NumGroups-1:0][GroupW-1:0] failed,
                                                logic [NumGroups-1:0] one_hot);
    logic [GroupW-1:0] result;
    result = '0;
    for (int g = 0; g < NumGroups; g++) begin
      result = result | (failed[g] & {GroupW{one_hot[g]}});
    end
    return result;
  endfunction

  function automatic logic [PathW-1:0] first_path(logic [NumPaths-1:0] bits);
    logic [PathW-1:0] result;
    result = '0;
    for (int b = NumPaths - 1; b >= 0; b--) begin
      if (bits[b]) begin
        result = PathW'(b);
      end
    end
    return result;
  endfunction

  // INIT
  logic                init_active_q;
  logic [RowAddrW-1:0] init_row_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_active_q <= 1'b1;
      init_row_q    <= '0;
    end else if (init_active_q) begin
      init_row_q <= init_row_q + RowAddrW'(1);
      if (init_row_q == LastDest) begin
        init_active_q <= 1'b0;
      end
    end
  end

  assign init_done_o = !init_active_q;

  // FAILED DESTINATIONS
  // One bit per destination in flops, so the walk finds the next failed
  // destination with priority encoders instead of reading the table.
  logic [NumGroups-1:0][GroupW-1:0] failed_q;
  logic [NumGroups-1:0]             group_any;
  logic [GroupIdxW-1:0]             change_group;

  if (NumGroups > 1) begin : g_change_group
    assign change_group = change_dest_i[RowAddrW-1:GroupBitW];
  end else begin : g_change_one_group
    assign change_group = '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      failed_q <= '0;
    end else if (change_valid_i) begin
      failed_q[change_group][change_dest_i[GroupBitW-1:0]] <= |change_down_i;
    end
  end

  always_comb begin
    for (int g = 0; g < NumGroups; g++) begin
      group_any[g] = |failed_q[g];
    end
  end

  // DOWN MASK TABLE
  // Writes come from the path table and take priority. The walk reads only
  // in a cycle without a write.
  logic                walk_read;
  logic                mask_req;
  logic                mask_we;
  logic [RowAddrW-1:0] mask_addr;
  logic [NumPaths-1:0] mask_wdata;
  logic [NumPaths-1:0] mask_rdata;
  logic [RowAddrW-1:0] cur_dest_q;

  assign mask_req   = init_active_q || change_valid_i || walk_read;
  assign mask_we    = init_active_q || change_valid_i;
  assign mask_addr  = init_active_q ? init_row_q : (change_valid_i ? change_dest_i : cur_dest_q);
  assign mask_wdata = init_active_q ? '0 : change_down_i;

  rcc_ram_sp #(
      .Depth(NumDests),
      .Width(NumPaths)
  ) u_mask_ram (
      .clk    (clk),
      .req_i  (mask_req),
      .we_i   (mask_we),
      .addr_i (mask_addr),
      .wdata_i(mask_wdata),
      .rdata_o(mask_rdata)
  );

  // PROBE TIMER
  // The deadline is the last cycle before the next probe may leave, no more
  // than the probe interval ahead, so the top bit of now - deadline tells
  // whether it has passed. due_q takes that result a cycle later, which
  // keeps the subtraction off the emit path, and holds it, so a long wait
  // cannot alias it away. An interval of 1 is due at once. The deadline of
  // an emit in this cycle (now + interval - 1) is summed over the two cycles
  // before from now two cycles old, low half first, which keeps the adder
  // off the emit enable, off the load of the time base and off the register
  // port. Both halves take the interval of the same cycle. A write of the
  // time base can move the next probe by the size of the jump.
  localparam int unsigned HalfW = StampW / 2;
  localparam int unsigned HighW = StampW - HalfW;

  logic [StampW-1:0] now_stamp;
  logic [StampW-1:0] deadline_q;
  logic [StampW-1:0] deadline_ahead_q;  // deadline of an emit in this cycle
  logic [StampW-1:0] since_deadline;
  logic [StampW-1:0] interval_q;
  logic [ HalfW-1:0] interval_low;
  logic [   HalfW:0] low_sum;  // low half of the deadline, with its carry
  logic [   HalfW:0] low_sum_q;
  logic [ HighW-1:0] high_sum;
  logic [ HighW-1:0] now_high_q;
  logic [ HighW-1:0] interval_high_q;
  logic              interval_one_q;
  logic              due_q;
  logic              emit;

  assign now_stamp = now_i[StampW-1:0] & StampMask;

  logic unused_now;
  assign unused_now     = ^now_i[TimeW-1:StampW];
  assign since_deadline = (now_stamp - deadline_q) & StampMask;
  assign interval_low   = interval_q[HalfW-1:0];
  assign low_sum        = {1'b0, now_stamp[HalfW-1:0]} + {1'b0, interval_low} + (HalfW + 1)'(1);
  assign high_sum       = now_high_q + interval_high_q + HighW'(low_sum_q[HalfW]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      interval_q       <= '0;
      interval_one_q   <= 1'b0;
      low_sum_q        <= '0;
      now_high_q       <= '0;
      interval_high_q  <= '0;
      deadline_ahead_q <= '0;
    end else begin
      interval_q       <= probe_interval_i;
      interval_one_q   <= probe_interval_i == StampW'(1);
      low_sum_q        <= low_sum;
      now_high_q       <= now_stamp[StampW-1:HalfW];
      interval_high_q  <= interval_q[StampW-1:HalfW];
      deadline_ahead_q <= {high_sum, low_sum_q[HalfW-1:0]} & StampMask;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deadline_q <= '0;
      due_q      <= 1'b1;
    end else if (emit) begin
      deadline_q <= deadline_ahead_q;
      due_q      <= interval_one_q;
    end else begin
      due_q <= due_q || !since_deadline[Cfg.stamp_w-1];
    end
  end

  // WALK
  walk_state_e                 state_q;
  logic        [ RowAddrW-1:0] next_dest;
  logic                        next_found;
  logic        [ NumPaths-1:0] down_q;  // down paths of cur_dest_q
  logic        [ NumPaths-1:0] eligible_q;  // paths after the last probe of cur_dest_q
  logic        [ NumPaths-1:0] pending;
  logic        [    PathW-1:0] pending_path;
  logic                        snoop;
  logic                        snoop_valid_q;
  logic        [ NumPaths-1:0] snoop_down_q;
  logic        [ NumPaths-1:0] load_down;
  logic                        out_free;

  // Seek results, one cycle after the search starts, with the failed bits
  // of both candidate groups, so Find only encodes within one group
  logic                        in_group_found_q;
  logic        [GroupBitW-1:0] in_group_bit_q;
  logic                        later_found_q;
  logic        [GroupIdxW-1:0] later_group_q;
  logic        [   GroupW-1:0] later_bits_q;
  logic                        wrap_found_q;
  logic        [GroupIdxW-1:0] wrap_group_q;
  logic        [   GroupW-1:0] wrap_bits_q;

  // The walk position is decoded into flops a cycle after it moves. A move in
  // Find passes Read, Wait, Load and Hold before the next Seek, so the decode
  // is current there, and the compares stay off the search.
  logic        [NumGroups-1:0] cur_group_hot_q;
  logic        [NumGroups-1:0] above_group_q;
  logic        [   GroupW-1:0] above_bit_q;

  logic        [GroupIdxW-1:0] cur_group;
  logic        [GroupBitW-1:0] cur_bit;
  logic        [NumGroups-1:0] cur_group_hot;
  logic        [NumGroups-1:0] above_group;
  logic        [   GroupW-1:0] above_bit;
  logic        [   GroupW-1:0] in_group_left;
  logic        [NumGroups-1:0] later_left;
  logic        [   GroupW-1:0] in_group_hot;
  logic        [NumGroups-1:0] later_hot;
  logic        [NumGroups-1:0] wrap_hot;
  logic        [   GroupW-1:0] later_find_hot;
  logic        [   GroupW-1:0] wrap_find_hot;
  logic        [GroupIdxW-1:0] find_group;
  logic                        find_found;
  logic        [GroupBitW-1:0] find_bit;

  if (NumGroups > 1) begin : g_groups
    assign cur_group = cur_dest_q[RowAddrW-1:GroupBitW];
  end else begin : g_one_group
    assign cur_group = '0;
  end
  assign cur_bit = cur_dest_q[GroupBitW-1:0];

  always_comb begin
    for (int b = 0; b < GroupW; b++) begin
      above_bit[b] = GroupBitW'(b) > cur_bit;
    end
    for (int g = 0; g < NumGroups; g++) begin
      above_group[g]   = GroupIdxW'(g) > cur_group;
      cur_group_hot[g] = GroupIdxW'(g) == cur_group;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_group_hot_q <= NumGroups'(1) << (NumGroups - 1);
      above_group_q   <= '0;
      above_bit_q     <= '0;
    end else begin
      cur_group_hot_q <= cur_group_hot;
      above_group_q   <= above_group;
      above_bit_q     <= above_bit;
    end
  end

  assign in_group_left = bits_of(failed_q, cur_group_hot_q) & above_bit_q;
  assign later_left    = group_any & above_group_q;
  assign in_group_hot  = lowest_in_group(in_group_left);
  assign later_hot     = lowest_group(later_left);
  assign wrap_hot      = lowest_group(group_any);

  always_ff @(posedge clk) begin
    if (state_q == WalkSeek) begin
      in_group_found_q <= in_group_left != '0;
      in_group_bit_q   <= bit_of(in_group_hot);
      later_found_q    <= later_left != '0;
      later_group_q    <= group_of(later_hot);
      later_bits_q     <= bits_of(failed_q, later_hot);
      wrap_found_q     <= group_any != '0;
      wrap_group_q     <= group_of(wrap_hot);
      wrap_bits_q      <= bits_of(failed_q, wrap_hot);
    end
  end

  // Find: the destination inside the chosen group, searched in both
  // candidates before the choice
  assign later_find_hot = lowest_in_group(later_bits_q);
  assign wrap_find_hot  = lowest_in_group(wrap_bits_q);
  assign find_group     = later_found_q ? later_group_q : wrap_group_q;
  assign find_found     = later_found_q ? (later_bits_q != '0) : (wrap_bits_q != '0);
  assign find_bit       = later_found_q ? bit_of(later_find_hot) : bit_of(wrap_find_hot);

  always_comb begin
    next_found = 1'b0;
    next_dest  = cur_dest_q;
    if (in_group_found_q) begin
      next_found = 1'b1;
      next_dest  = RowAddrW'({cur_group, in_group_bit_q});
    end else if ((later_found_q || wrap_found_q) && find_found) begin
      next_found = 1'b1;
      next_dest  = RowAddrW'({find_group, find_bit});
    end
  end

  // Held destination
  assign snoop        = change_valid_i && (change_dest_i == cur_dest_q);
  assign load_down    = snoop ? change_down_i : (snoop_valid_q ? snoop_down_q : mask_rdata);
  assign pending      = down_q & eligible_q;
  assign pending_path = first_path(pending);
  assign out_free     = !probe_dec_valid_o || probe_dec_ready_i;
  assign walk_read    = (state_q == WalkRead) && !change_valid_i && !init_active_q;
  assign emit         = (state_q == WalkHold) && (pending != '0) && due_q && out_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= WalkSeek;
      cur_dest_q    <= LastDest;
      down_q        <= '0;
      eligible_q    <= '0;
      snoop_valid_q <= 1'b0;
      snoop_down_q  <= '0;
    end else begin
      unique case (state_q)
        WalkSeek: begin
          if (!init_active_q) begin
            state_q <= WalkFind;
          end
        end
        WalkFind: begin
          if (next_found) begin
            state_q       <= WalkRead;
            cur_dest_q    <= next_dest;
            snoop_valid_q <= 1'b0;
          end else begin
            state_q <= WalkSeek;
          end
        end
        WalkRead: begin
          if (walk_read) begin
            state_q <= WalkWait;
          end
          if (snoop) begin
            snoop_valid_q <= 1'b1;
            snoop_down_q  <= change_down_i;
          end
        end
        WalkWait: begin
          state_q <= WalkLoad;
          if (snoop) begin
            snoop_valid_q <= 1'b1;
            snoop_down_q  <= change_down_i;
          end
        end
        WalkLoad: begin
          state_q    <= WalkHold;
          down_q     <= load_down;
          eligible_q <= '1;
        end
        WalkHold: begin
          if (snoop) begin
            down_q <= change_down_i;
          end
          if (emit) begin
            for (int p = 0; p < NumPaths; p++) begin
              eligible_q[p] <= PathW'(p) > pending_path;
            end
          end
          // A path that fails after the walk passed it waits for the next round
          if (pending == '0 && !(snoop && ((change_down_i & eligible_q) != '0))) begin
            state_q <= WalkSeek;
          end
        end
        default: state_q <= WalkSeek;
      endcase
    end
  end

  // PROBE DECISION OUTPUT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      probe_dec_valid_o <= 1'b0;
      probe_dec_dest_o  <= '0;
      probe_dec_path_o  <= '0;
    end else if (out_free) begin
      probe_dec_valid_o <= emit;
      if (emit) begin
        probe_dec_dest_o <= DestIdW'(cur_dest_q);
        probe_dec_path_o <= pending_path;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_dec_stable :
  assert property (@(posedge clk) disable iff (!rst_n) probe_dec_valid_o && !probe_dec_ready_i
                   |=> probe_dec_valid_o && $stable(
      {probe_dec_dest_o, probe_dec_path_o}
  ))
  else $error("rcc_path_probe: probe decision changed while offered");

  a_probe_down :
  assert property (@(posedge clk) disable iff (!rst_n) emit |-> down_q[pending_path])
  else $error("rcc_path_probe: probe of a path that is up");

  a_emit_due :
  assert property (@(posedge clk) disable iff (!rst_n) emit |=> due_q == $past(interval_one_q))
  else $error("rcc_path_probe: probe timer not restarted");

  a_seek_decode :
  assert property (@(posedge clk) disable iff (!rst_n) state_q == WalkSeek |->
      above_bit_q == above_bit && above_group_q == above_group && cur_group_hot_q == cur_group_hot)
  else $error("rcc_path_probe: walk position decode out of date");

  a_no_change_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) init_active_q |-> !change_valid_i)
  else $error("rcc_path_probe: table change during init");

  a_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {change_valid_i, probe_dec_ready_i}
  ))
  else $error("rcc_path_probe: unknown control input");
`endif

endmodule
