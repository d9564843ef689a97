// Rate arithmetic of the feedback pipeline: rate to interval reciprocal.
module rcc_rate_unit
  import rcc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Reciprocal, one per cycle, RecipLatency cycles
    input  logic                 recip_valid_i,
    input  logic [    RateW-1:0] recip_rate_i,
    output logic                 recip_valid_o,
    output logic [IntervalW-1:0] recip_interval_o
);

  // FORMATS
  // The rate is normalised to m = 1.f in [1, 2) with its leading one at bit
  // RateW-1. The seed x0 ~ 1/m is Q0.12 and the Newton result x1 is Q1.26.
  localparam int unsigned SeedIndexW = 10;
  localparam int unsigned NumSeeds = 2 ** SeedIndexW;
  localparam int unsigned SeedW = 12;
  localparam int unsigned ShiftW = $clog2(RateW);
  localparam int unsigned MantFracW = 21;
  localparam int unsigned MantW = MantFracW + 1;
  localparam int unsigned ProdFracW = MantFracW + SeedW;
  localparam int unsigned ProdW = ProdFracW + 1;  // m x0, Q1.33
  localparam int unsigned ErrTopW = 10;  // |1 - m x0| < 2^-10
  localparam int unsigned ErrFracW = 24;  // 1 - m x0 kept to 2^-24
  localparam int unsigned ErrW = ErrFracW - ErrTopW + 1;
  localparam int unsigned CorrW = SeedW + 1 + ErrW;  // x0 (1 - m x0), scale 2^-36
  localparam int unsigned NewtonFracW = 26;
  localparam int unsigned NewtonW = NewtonFracW + 1;
  localparam int unsigned CorrDropW = SeedW + ErrFracW - NewtonFracW;
  localparam int unsigned WideW = IntervalW + 1;
  localparam int unsigned MinRateLog = 8;  // rates below 2^-16 saturate
  // interval = x1 * 2^(48 - p) for a leading one at p. With x1 in Q1.26
  // that is a shift left by 22 - p, or right by p - 22 above it.
  localparam int unsigned ShiftZero = RateFracW + IntervalFracW - NewtonFracW;

  if (NewtonW + ShiftZero - MinRateLog > WideW || RateW - 1 - ShiftZero > NewtonFracW)
  begin : g_format_check
    $error("rcc_rate_unit: interval shift range does not fit the Newton format");
  end

  typedef logic [SeedW-1:0] seed_t;

  // SEED TABLE
  // Entry i is the reciprocal of the middle of m in [1 + i/1024, 1 + (i+1)/1024),
  // rounded to Q0.12. The middle minimises the largest |1 - m x0| over the
  // interval, which the Newton step squares.
  function automatic seed_t [NumSeeds-1:0] seed_table();
    seed_t           [NumSeeds-1:0] table_out;
    longint unsigned                numerator;
    longint unsigned                denominator;
    numerator = 64'd1 << (SeedW + SeedIndexW + 1);
    for (int unsigned index = 0; index < NumSeeds; index++) begin
      denominator = (64'd1 << (SeedIndexW + 1)) + 64'(2 * index + 1);
      table_out[index] = seed_t'((numerator + denominator / 2) / denominator);
    end
    return table_out;
  endfunction

  localparam seed_t [NumSeeds-1:0] SeedTable = seed_table();

  // STAGE 1: NORMALISE AND SEED
  logic [ShiftW-1:0] lead_pos;
  logic [ShiftW-1:0] norm_shift;
  logic [ RateW-1:0] norm_rate;
  logic              too_slow;

  always_comb begin
    lead_pos = '0;
    for (int unsigned bit_index = 0; bit_index < RateW; bit_index++) begin
      if (recip_rate_i[bit_index]) begin
        lead_pos = ShiftW'(bit_index);
      end
    end
  end

  assign norm_shift = ShiftW'(RateW - 1) - lead_pos;
  assign norm_rate  = recip_rate_i << norm_shift;
  assign too_slow   = recip_rate_i[RateW-1:MinRateLog] == '0;

  logic [ MantW-1:0] mant1_q;
  logic [ SeedW-1:0] seed1_q;
  logic [ShiftW-1:0] lead1_q;
  logic              sat1_q;

  // Rate bits below 2^-21 of the mantissa are dropped, an error of 2^-21.
  always_ff @(posedge clk) begin
    mant1_q <= norm_rate[RateW-1-:MantW];
    seed1_q <= SeedTable[norm_rate[RateW-2-:SeedIndexW]];
    lead1_q <= lead_pos;
    sat1_q  <= too_slow;
  end

  // STAGE 2: m x0
  logic [ProdW-1:0] product;

  assign product = ProdW'(mant1_q) * ProdW'(seed1_q);

  // m x0 - 1 is within +-2^-10, so its bits from 2^-10 down to 2^-24 hold
  // it as a signed number.
  logic [  ErrW-1:0] err2_q;
  logic [ SeedW-1:0] seed2_q;
  logic [ShiftW-1:0] lead2_q;
  logic              sat2_q;

  always_ff @(posedge clk) begin
    err2_q  <= product[ProdFracW-ErrTopW-:ErrW];
    seed2_q <= seed1_q;
    lead2_q <= lead1_q;
    sat2_q  <= sat1_q;
  end

  // STAGE 3: x0 (1 - m x0)
  // The complement stands in for the negation. It costs one unit of 2^-24.
  logic signed [CorrW-1:0] correction;

  assign correction = $signed({1'b0, seed2_q}) * $signed(~err2_q);

  // Half of the interval's last bit, for the rates whose interval drops bits
  // of x1, is added with x1 so that the last stage only shifts.
  logic signed [  CorrW-1:0] corr3_q;
  logic        [  SeedW-1:0] seed3_q;
  logic        [NewtonW-1:0] round3_q;
  logic        [ ShiftW-1:0] lead3_q;
  logic                      sat3_q;

  always_ff @(posedge clk) begin
    corr3_q  <= correction;
    seed3_q  <= seed2_q;
    round3_q <= '0;
    if (lead2_q > ShiftW'(ShiftZero)) begin
      round3_q <= NewtonW'(1) << (lead2_q - ShiftW'(ShiftZero + 1));
    end
    lead3_q <= lead2_q;
    sat3_q  <= sat2_q;
  end

  // STAGE 4: x1 = x0 + x0 (1 - m x0), ROUNDED
  logic signed [NewtonW:0] seed_term;
  logic signed [NewtonW:0] corr_term;
  logic signed [NewtonW:0] round_term;
  logic signed [NewtonW:0] newton;

  assign seed_term  = {2'b00, seed3_q, (NewtonFracW - SeedW)'(0)};
  assign corr_term  = (NewtonW + 1)'($signed(corr3_q[CorrW-1:CorrDropW]));
  assign round_term = {1'b0, round3_q};
  assign newton     = seed_term + corr_term + round_term;

  logic [NewtonW-1:0] x1_4_q;
  logic [ ShiftW-1:0] lead4_q;
  logic               sat4_q;

  always_ff @(posedge clk) begin
    x1_4_q  <= newton[NewtonW-1:0];
    lead4_q <= lead3_q;
    sat4_q  <= sat3_q;
  end

  // STAGE 5: DENORMALISE, SATURATE
  logic [WideW-1:0] scaled;

  always_comb begin
    if (lead4_q > ShiftW'(ShiftZero)) begin
      scaled = WideW'(x1_4_q >> (lead4_q - ShiftW'(ShiftZero)));
    end else begin
      scaled = WideW'(x1_4_q) << (ShiftW'(ShiftZero) - lead4_q);
    end
  end

  always_ff @(posedge clk) begin
    if (sat4_q || scaled[WideW-1]) begin
      recip_interval_o <= '1;
    end else begin
      recip_interval_o <= scaled[IntervalW-1:0];
    end
  end

  // VALID
  logic [RecipLatency-1:0] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[RecipLatency-2:0], recip_valid_i};
    end
  end

  assign recip_valid_o = valid_q[RecipLatency-1];

  // Product bits above 2^-10 and below 2^-24, the correction below 2^-26,
  // and the carry of x1 are dropped
  logic unused_bits;

  assign unused_bits = ^{
    norm_rate[RateW-MantW-1:0],
    product[ProdW-1:ProdFracW-ErrTopW+1],
    product[ProdFracW-ErrFracW-1:0],
    corr3_q[CorrDropW-1:0],
    newton[NewtonW]
  };

  // ASSERTIONS
`ifndef SYNTHESIS
  a_rate_known :
  assert property (@(posedge clk) disable iff (!rst_n) recip_valid_i |-> !$isunknown(recip_rate_i))
  else $error("rcc_rate_unit: unknown rate");

  a_interval_known :
  assert property (@(posedge clk) disable iff (!rst_n) recip_valid_o |-> !$isunknown(
      recip_interval_o
  ))
  else $error("rcc_rate_unit: unknown interval");

  // The error term must fit its signed field, or the Newton step is wrong
  a_error_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_q[0] && !sat1_q |->
      {~product[ProdW-1], product[ProdW-2:ProdFracW-ErrTopW]} inside {'0, '1})
  else $error("rcc_rate_unit: seed error beyond 2^-10");

  // A legal rate gives an interval between 2^16 and 2^40 raw
  a_interval_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      recip_valid_o |-> (recip_interval_o[IntervalW-1:IntervalFracW-8] != '0))
  else $error("rcc_rate_unit: interval below the reciprocal of the largest rate");
`endif

endmodule
