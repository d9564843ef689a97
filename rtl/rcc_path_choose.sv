// Path choice pipeline: up paths, LFSR candidates and the EWMA comparison.
module rcc_path_choose
  import rcc_pkg::*;
#(
    parameter rcc_cfg_t Cfg = RccCfgFull,
    parameter type entry_t = rcc_path_entry_t,
    parameter type choice_t = rcc_path_choice_t,
    localparam int unsigned NumPaths = NumPathsMax,
    localparam int unsigned RowAddrW = $clog2(Cfg.num_dests),
    localparam type row_t = entry_t[NumPaths-1:0],
    localparam type choice_row_t = choice_t[NumPaths-1:0]
) (
    input logic             clk,
    input logic             rst_n,
    input logic [EwmaW-1:0] hysteresis_i,

    // C0: the choice row read, with the request
    input logic                       read_valid_i,
    input logic        [RowAddrW-1:0] read_dest_i,
    input logic        [   PathW-1:0] read_cur_i,
    input logic                       read_spray_i,
    input logic                       read_gap_i,
    input logic                       read_copy_i,
    input choice_row_t                read_data_i [2],

    // Rows of the update pipeline that the table does not show yet
    input logic                u2_valid_i,
    input logic [RowAddrW-1:0] u2_dest_i,
    input logic                u3_valid_i,
    input logic [RowAddrW-1:0] u3_dest_i,
    input row_t                u3_row_i,
    input logic                u4_valid_i,
    input logic [RowAddrW-1:0] u4_dest_i,
    input row_t                u4_row_i,
    input row_t                u5_row_i,

    // C4: the answer, from the C4 flops through the comparison
    output logic             choose_valid_o,
    output logic [PathW-1:0] choose_path_o,
    output logic             choose_none_o
);

  localparam int unsigned PathCountW = $clog2(NumPaths + 1);
  localparam int unsigned LfsrW = 16;
  localparam logic [LfsrW-1:0] LfsrSeed = 16'd1;

  typedef enum logic [2:0] {
    CaseKeep,
    CaseNone,
    CaseSingle,
    CaseCurUp,
    CaseCurDown
  } choice_case_e;

  function automatic choice_row_t choice_of(row_t row);
    choice_row_t result;
    for (int p = 0; p < NumPaths; p++) begin
      result[p].ewma = row[p].ewma;
      result[p].up   = row[p].up;
    end
    return result;
  endfunction

  function automatic logic [PathW-1:0] encode_path(logic [NumPaths-1:0] onehot);
    logic [PathW-1:0] result;
    result = '0;
    for (int p = 0; p < NumPaths; p++) begin
      if (onehot[p]) begin
        result = result | PathW'(p);
      end
    end
    return result;
  endfunction

  function automatic logic [EwmaW-1:0] pick_ewma(logic [NumPaths-1:0][EwmaW-1:0] ewma,
                                                 logic [NumPaths-1:0] onehot);
    logic [EwmaW-1:0] result;
    result = '0;
    for (int p = 0; p < NumPaths; p++) begin
      result = result | (ewma[p] & {EwmaW{onehot[p]}});
    end
    return result;
  endfunction

  // C1
  // C0 reads the choice row. C2 merges forwarded rows, counts the up paths
  // and steps the LFSR, so the LFSR advances once per choice in request
  // order. C3 finds the candidate paths and C4 compares their EWMAs.
  logic                c1_valid_q;
  logic [RowAddrW-1:0] c1_dest_q;
  logic [   PathW-1:0] c1_cur_q;
  logic                c1_spray_q;
  logic                c1_gap_q;
  logic                c1_copy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c1_valid_q <= 1'b0;
    end else begin
      c1_valid_q <= read_valid_i;
    end
  end

  always_ff @(posedge clk) begin
    c1_dest_q  <= read_dest_i;
    c1_cur_q   <= read_cur_i;
    c1_spray_q <= read_spray_i;
    c1_gap_q   <= read_gap_i;
    c1_copy_q  <= read_copy_i;
  end

  // C2
  logic                                         c2_valid_q;
  logic        [     PathW-1:0]                 c2_cur_q;
  logic                                         c2_spray_q;
  logic                                         c2_gap_q;
  logic                                         c2_copy_q;
  logic        [           2:0]                 c2_fwd_q;  // newest row is in U3, U4, U5
  choice_row_t                                  c2_row;
  logic        [  NumPaths-1:0]                 c2_up;
  logic        [  NumPaths-1:0][     EwmaW-1:0] c2_ewma;
  logic        [  NumPaths-1:0][PathCountW-1:0] c2_pre;  // up paths below each path
  logic        [PathCountW-1:0]                 c2_n;
  logic                                         c2_choosing;
  logic        [    NumPaths:0][PathCountW-1:0] c2_low_table;  // (r[7:0] x m) >> 8
  logic        [  NumPaths-1:0][PathCountW-1:0] c2_high_table;  // (r[15:8] x m) >> 8
  logic        [     LfsrW-1:0]                 lfsr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c2_valid_q <= 1'b0;
    end else begin
      c2_valid_q <= c1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    c2_cur_q <= c1_cur_q;
    c2_spray_q <= c1_spray_q;
    c2_gap_q <= c1_gap_q;
    c2_copy_q <= c1_copy_q;
    c2_fwd_q <= {
      u4_valid_i && (u4_dest_i == c1_dest_q),
      u3_valid_i && (u3_dest_i == c1_dest_q),
      u2_valid_i && (u2_dest_i == c1_dest_q)
    };
  end

  always_comb begin
    if (c2_fwd_q[0]) begin
      c2_row = choice_of(u3_row_i);
    end else if (c2_fwd_q[1]) begin
      c2_row = choice_of(u4_row_i);
    end else if (c2_fwd_q[2]) begin
      c2_row = choice_of(u5_row_i);
    end else begin
      c2_row = read_data_i[c2_copy_q];
    end

    for (int p = 0; p < NumPaths; p++) begin
      c2_up[p]   = c2_row[p].up;
      c2_ewma[p] = c2_row[p].ewma;
    end
    for (int p = 0; p < NumPaths; p++) begin
      c2_pre[p] = PathCountW'($countones(c2_up & ((NumPaths'(1) << p) - NumPaths'(1))));
    end
    c2_n        = PathCountW'($countones(c2_up));
    c2_choosing = c2_spray_q || c2_gap_q || !c2_up[c2_cur_q];

    for (int m = 0; m <= NumPaths; m++) begin
      c2_low_table[m] = PathCountW'((16'(lfsr_q[7:0]) * 16'(m)) >> 8);
    end
    for (int m = 0; m < NumPaths; m++) begin
      c2_high_table[m] = PathCountW'((16'(lfsr_q[15:8]) * 16'(m)) >> 8);
    end
  end

  // One step per real choice
  rcc_lfsr #(
      .Width(LfsrW),
      .Seed (LfsrSeed)
  ) u_lfsr (
      .clk    (clk),
      .rst_n  (rst_n),
      .en_i   (c2_valid_q && c2_choosing),
      .value_o(lfsr_q)
  );

  // C3
  logic                                          c3_valid_q;
  logic                                          c3_choosing_q;
  logic         [     PathW-1:0]                 c3_cur_q;
  logic         [  NumPaths-1:0]                 c3_up_q;
  logic         [  NumPaths-1:0][     EwmaW-1:0] c3_ewma_q;
  logic         [  NumPaths-1:0][PathCountW-1:0] c3_pre_q;
  logic         [PathCountW-1:0]                 c3_n_q;
  logic         [    NumPaths:0][PathCountW-1:0] c3_low_table_q;
  logic         [  NumPaths-1:0][PathCountW-1:0] c3_high_table_q;
  logic         [     EwmaW-1:0]                 c3_ewma_cur_q;
  logic         [     PathW-1:0]                 c3_n_less;
  logic         [PathCountW-1:0]                 c3_k;
  logic         [PathCountW-1:0]                 c3_i;
  logic         [PathCountW-1:0]                 c3_offset;
  logic         [PathCountW-1:0]                 c3_sum;
  logic         [PathCountW-1:0]                 c3_j;
  logic         [  NumPaths-1:0]                 c3_sel_b;
  logic         [  NumPaths-1:0]                 c3_sel_i;
  logic         [  NumPaths-1:0]                 c3_sel_j;
  choice_case_e                                  c3_case;
  logic signed  [       EwmaW:0]                 c3_limit;  // ewma[c] - HYSTERESIS

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c3_valid_q <= 1'b0;
    end else begin
      c3_valid_q <= c2_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    c3_choosing_q   <= c2_choosing;
    c3_cur_q        <= c2_cur_q;
    c3_up_q         <= c2_up;
    c3_ewma_q       <= c2_ewma;
    c3_pre_q        <= c2_pre;
    c3_n_q          <= c2_n;
    c3_low_table_q  <= c2_low_table;
    c3_high_table_q <= c2_high_table;
    c3_ewma_cur_q   <= c2_ewma[c2_cur_q];
  end

  // HYSTERESIS is copied into a flop, so a register write reaches the
  // choices a cycle later.
  logic [EwmaW-1:0] hysteresis_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hysteresis_q <= '0;
    end else begin
      hysteresis_q <= hysteresis_i;
    end
  end

  // The count is at most NumPaths, but its flops hold any value before the
  // first choice. Only the low PathW bits index the tables, and a count with
  // its top bit set takes the last entry, so every read stays in range.
  always_comb begin
    c3_n_less = (c3_n_q == '0) ? '0 : PathW'(c3_n_q - PathCountW'(1));
    c3_k      = c3_low_table_q[c3_n_less];
    c3_i      = c3_n_q[PathW] ? c3_low_table_q[NumPaths] : c3_low_table_q[c3_n_q[PathW-1:0]];
    c3_offset = c3_high_table_q[c3_n_less];
    c3_sum    = c3_i + PathCountW'(1) + c3_offset;
    c3_j      = (c3_sum >= c3_n_q) ? c3_sum - c3_n_q : c3_sum;

    for (int p = 0; p < NumPaths; p++) begin
      if (PathW'(p) < c3_cur_q) begin
        c3_sel_b[p] = c3_up_q[p] && (c3_pre_q[p] == c3_k);
      end else begin
        c3_sel_b[p] = c3_up_q[p] && (PathW'(p) != c3_cur_q) &&
            (c3_pre_q[p] == c3_k + PathCountW'(1));
      end
      c3_sel_i[p] = c3_up_q[p] && (c3_pre_q[p] == c3_i);
      c3_sel_j[p] = c3_up_q[p] && (c3_pre_q[p] == c3_j);
    end

    if (!c3_choosing_q) begin
      c3_case = CaseKeep;
    end else if (c3_n_q == '0) begin
      c3_case = CaseNone;
    end else if (c3_n_q == PathCountW'(1)) begin
      c3_case = CaseSingle;
    end else if (c3_up_q[c3_cur_q]) begin
      c3_case = CaseCurUp;
    end else begin
      c3_case = CaseCurDown;
    end

    c3_limit = $signed({1'b0, c3_ewma_cur_q}) - $signed({1'b0, hysteresis_q});
  end

  // C4
  logic                                   c4_valid_q;
  choice_case_e                           c4_case_q;
  logic         [   PathW-1:0]            c4_cur_q;
  logic         [NumPaths-1:0]            c4_up_q;
  logic         [NumPaths-1:0][EwmaW-1:0] c4_ewma_q;
  logic         [NumPaths-1:0]            c4_sel_b_q;
  logic         [NumPaths-1:0]            c4_sel_i_q;
  logic         [NumPaths-1:0]            c4_sel_j_q;
  logic signed  [     EwmaW:0]            c4_limit_q;
  logic         [   EwmaW-1:0]            c4_ewma_b;
  logic         [   EwmaW-1:0]            c4_ewma_i;
  logic         [   EwmaW-1:0]            c4_ewma_j;
  logic                                   c4_switch;
  logic         [   PathW-1:0]            c4_path;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c4_valid_q <= 1'b0;
    end else begin
      c4_valid_q <= c3_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    c4_case_q  <= c3_case;
    c4_cur_q   <= c3_cur_q;
    c4_up_q    <= c3_up_q;
    c4_ewma_q  <= c3_ewma_q;
    c4_sel_b_q <= c3_sel_b;
    c4_sel_i_q <= c3_sel_i;
    c4_sel_j_q <= c3_sel_j;
    c4_limit_q <= c3_limit;
  end

  always_comb begin
    c4_ewma_b = pick_ewma(c4_ewma_q, c4_sel_b_q);
    c4_ewma_i = pick_ewma(c4_ewma_q, c4_sel_i_q);
    c4_ewma_j = pick_ewma(c4_ewma_q, c4_sel_j_q);
    c4_switch = !c4_limit_q[EwmaW] && ({1'b0, c4_ewma_b} < c4_limit_q);

    unique case (c4_case_q)
      CaseSingle: c4_path = encode_path(c4_sel_i_q);
      CaseCurUp: c4_path = c4_switch ? encode_path(c4_sel_b_q) : c4_cur_q;
      CaseCurDown:
      c4_path = (c4_ewma_j < c4_ewma_i) ? encode_path(c4_sel_j_q) : encode_path(c4_sel_i_q);
      default: c4_path = c4_cur_q;
    endcase
  end

  // The answer leaves without a register. The transmit pipeline takes it
  // into its write stage through a select only.
  assign choose_valid_o = c4_valid_q;
  assign choose_path_o  = c4_path;
  assign choose_none_o  = c4_valid_q && (c4_case_q == CaseNone);

  // ASSERTIONS
`ifndef SYNTHESIS
  a_choose_up :
  assert property (@(posedge clk) disable iff (!rst_n)
                   choose_valid_o && !choose_none_o |-> c4_up_q[choose_path_o])
  else $error("rcc_path_choose: chose path %0d, which is down", choose_path_o);

  a_none_all_down :
  assert property (@(posedge clk) disable iff (!rst_n)
                   choose_valid_o && choose_none_o |-> c4_up_q == '0)
  else $error("rcc_path_choose: no path reported while a path is up");

  a_one_hot_b :
  assert property (@(posedge clk) disable iff (!rst_n)
                   c4_valid_q && c4_case_q == CaseCurUp |-> $onehot(
      c4_sel_b_q
  ))
  else $error("rcc_path_choose: candidate path not unique");

  a_one_hot_ij :
  assert property (@(posedge clk) disable iff (!rst_n)
                   c4_valid_q && (c4_case_q == CaseCurDown || c4_case_q == CaseSingle)
                   |-> $onehot(
      c4_sel_i_q
  ) && (c4_case_q == CaseSingle || $onehot(
      c4_sel_j_q
  )))
  else $error("rcc_path_choose: candidate paths not unique");

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) c3_valid_q |-> 32'(c3_n_q) <= NumPaths)
  else $error("rcc_path_choose: up path count out of range");
`endif

endmodule
