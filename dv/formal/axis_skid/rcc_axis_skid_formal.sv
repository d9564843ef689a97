// Proof harness of rcc_axis_skid, with one tracked transfer of arbitrary value and position.
module rcc_axis_skid_formal #(
    parameter int unsigned DataW = 3
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             s_valid_i,
    output logic             s_ready_o,
    input  logic [DataW-1:0] s_data_i,
    input  logic             mark_i,     // track the transfer taken this cycle
    output logic             m_valid_o,
    input  logic             m_ready_i,
    output logic [DataW-1:0] m_data_o
);

  localparam int unsigned Entries = 2;
  localparam int unsigned CountW = 2;

  typedef logic [DataW-1:0] data_t;

  rcc_axis_skid #(
      .T(data_t)
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .s_valid_i(s_valid_i),
      .s_ready_o(s_ready_o),
      .s_data_i (s_data_i),
      .m_valid_o(m_valid_o),
      .m_ready_i(m_ready_i),
      .m_data_o (m_data_o)
  );

  // TRANSFERS
  logic s_fire;
  logic m_fire;

  assign s_fire = s_valid_i && s_ready_o;
  assign m_fire = m_valid_o && m_ready_i;

  // REFERENCE COUNT
  logic [CountW-1:0] held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + CountW'(s_fire) - CountW'(m_fire);
    end
  end

  // TRACKED TRANSFER
  logic              track_q;
  logic [ DataW-1:0] watch_q;
  logic [CountW-1:0] ahead_q;
  logic              track_out;

  assign track_out = track_q && m_fire && (ahead_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_q <= 1'b0;
      watch_q <= '0;
      ahead_q <= '0;
    end else if (!track_q) begin
      if (s_fire && mark_i) begin
        track_q <= 1'b1;
        watch_q <= s_data_i;
        ahead_q <= held_q - CountW'(m_fire);
      end
    end else if (track_out) begin
      track_q <= 1'b0;
    end else if (m_fire) begin
      ahead_q <= ahead_q - CountW'(1);
    end
  end

  // PROOF FORM
`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  // The previous cycle is kept in registers rather than $past, so that a
  // reset clears it.
  logic             stall_q;  // output offered and not taken
  logic [DataW-1:0] last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall_q <= 1'b0;
      last_q  <= '0;
    end else begin
      stall_q <= m_valid_o && !m_ready_i;
      last_q  <= m_data_o;
    end
  end

  m_reset_first :
  assume property (@(posedge clk) started_q || !rst_n);

  f_no_overrun :
  assert property (@(posedge clk) !rst_n || held_q <= CountW'(Entries));
  f_ready :
  assert property (@(posedge clk) !rst_n || s_ready_o == (held_q < CountW'(Entries)));
  f_valid :
  assert property (@(posedge clk) !rst_n || m_valid_o == (held_q != '0));
  f_order :
  assert property (@(posedge clk) !rst_n || !track_out || m_data_o == watch_q);
  f_hold :
  assert property (@(posedge clk) !rst_n || !stall_q || (m_valid_o && m_data_o == last_q));

  f_cover_skid :
  cover property (@(posedge clk) rst_n && track_out && ahead_q == '0 && held_q == 2'd2);
`endif

  // SIMULATION FORM
`ifndef FORMAL
  s_no_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) held_q <= CountW'(Entries))
  else $error("rcc_axis_skid_formal: more than two entries accepted");

  s_ready :
  assert property (@(posedge clk) disable iff (!rst_n) s_ready_o == (held_q < CountW'(Entries)))
  else $error("rcc_axis_skid_formal: ready does not match the free entries");

  s_valid :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid_o == (held_q != '0))
  else $error("rcc_axis_skid_formal: valid does not match the entries held");

  s_order :
  assert property (@(posedge clk) disable iff (!rst_n) track_out |-> m_data_o == watch_q)
  else $error("rcc_axis_skid_formal: tracked transfer left with the wrong data or position");

  s_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_valid_o && !m_ready_i |=> m_valid_o && m_data_o == $past(
      m_data_o
  ))
  else $error("rcc_axis_skid_formal: output changed before its transfer");
`endif

endmodule
