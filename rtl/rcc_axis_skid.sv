// Two-entry skid buffer with a registered ready.
module rcc_axis_skid #(
    parameter type T = logic
) (
    input  logic clk,
    input  logic rst_n,
    input  logic s_valid_i,
    output logic s_ready_o,
    input  T     s_data_i,
    output logic m_valid_o,
    input  logic m_ready_i,
    output T     m_data_o
);

  // STATE
  logic main_valid_q;
  logic skid_valid_q;
  T     main_data_q;
  T     skid_data_q;
  logic s_fire;
  logic main_free;  // main register empty or emptied this cycle

  assign s_fire    = s_valid_i && s_ready_o;
  assign main_free = !main_valid_q || m_ready_i;

  // VALID BITS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      main_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      if (main_free) begin
        main_valid_q <= skid_valid_q || s_fire;
      end
      if (skid_valid_q) begin
        skid_valid_q <= !main_free;
      end else begin
        skid_valid_q <= s_fire && !main_free;
      end
    end
  end

  // DATA
  always_ff @(posedge clk) begin
    if (main_free) begin
      if (skid_valid_q) begin
        main_data_q <= skid_data_q;
      end else if (s_fire) begin
        main_data_q <= s_data_i;
      end
    end
    if (s_fire && !main_free) begin
      skid_data_q <= s_data_i;
    end
  end

  assign s_ready_o = !skid_valid_q;
  assign m_valid_o = main_valid_q;
  assign m_data_o  = main_data_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_valid_o && !m_ready_i |=> m_valid_o && (m_data_o === $past(
      m_data_o
  )))
  else $error("rcc_axis_skid: output changed while stalled");

  a_skid_needs_main :
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid_q |-> main_valid_q)
  else $error("rcc_axis_skid: skid entry without a main entry");

  a_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({s_valid_i, m_ready_i}))
  else $error("rcc_axis_skid: unknown valid or ready");
`endif

endmodule
