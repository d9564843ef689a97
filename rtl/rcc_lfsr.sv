// Maximal-length Fibonacci LFSR.
module rcc_lfsr #(
    parameter int unsigned             Width = 16,
    parameter logic        [Width-1:0] Seed  = 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             en_i,
    output logic [Width-1:0] value_o
);

  // FEEDBACK TAPS
  // Bit k-1 set for tap k of a primitive polynomial; zero for an unlisted width
  function automatic logic [63:0] tap_mask(int unsigned width);
    case (width)
      2: return 64'h3;
      3: return 64'h6;
      4: return 64'hC;
      5: return 64'h14;
      6: return 64'h30;
      7: return 64'h60;
      8: return 64'hB8;
      9: return 64'h110;
      10: return 64'h240;
      11: return 64'h500;
      12: return 64'h829;
      13: return 64'h100D;
      14: return 64'h2015;
      15: return 64'h6000;
      16: return 64'hB400;  // taps 16, 14, 13, 11, the path choice polynomial
      17: return 64'h12000;
      18: return 64'h20400;
      19: return 64'h40023;
      20: return 64'h90000;
      21: return 64'h140000;
      22: return 64'h300000;
      23: return 64'h420000;
      24: return 64'hE10000;
      25: return 64'h1200000;
      26: return 64'h2000023;
      27: return 64'h4000013;
      28: return 64'h9000000;
      29: return 64'h14000000;
      30: return 64'h20000029;
      31: return 64'h48000000;
      32: return 64'h80200003;
      48: return 64'hC00000180000;
      64: return 64'hD800000000000000;
      default: return 64'h0;
    endcase
  endfunction

  localparam logic [63:0] TapsFull = tap_mask(Width);
  localparam logic [Width-1:0] Taps = TapsFull[Width-1:0];

  if (Width < 2 || Width > 64 || TapsFull == 64'h0) begin : g_width_check
    $error("rcc_lfsr: no tap table for width %0d", Width);
  end
  if (Seed == '0) begin : g_seed_check
    $error("rcc_lfsr: the seed must not be zero");
  end

  // SHIFT REGISTER
  logic [Width-1:0] state_q;
  logic             feedback;

  assign feedback = ^(state_q & Taps);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= Seed;
    end else if (en_i) begin
      state_q <= {state_q[Width-2:0], feedback};
    end
  end

  assign value_o = state_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_never_zero :
  assert property (@(posedge clk) disable iff (!rst_n) state_q != '0)
  else $error("rcc_lfsr: state reached zero");

  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !en_i |=> $stable(state_q))
  else $error("rcc_lfsr: state moved without enable");
`endif

endmodule
