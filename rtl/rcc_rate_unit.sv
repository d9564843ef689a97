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
  // RateW-1. The seed x0 ~ 1/m is Q0.12, the Newton result x1 is Q1.40.
  localparam int unsigned SeedIndexW = 8;
  localparam int unsigned NumSeeds = 2 ** SeedIndexW;
  localparam int unsigned SeedW = 12;
  localparam int unsigned ShiftW = $clog2(RateW);
  localparam int unsigned MantFracW = 24;
  localparam int unsigned MantW = MantFracW + 1;
  localparam int unsigned ProdFracW = MantFracW + SeedW;
  localparam int unsigned ProdW = ProdFracW + 1;  // m x0, Q1.36
  localparam int unsigned ErrFracW = 30;  // 1 - m x0 kept to 2^-30
  localparam int unsigned ErrTopW = 8;  // |1 - m x0| < 2^-8
  localparam int unsigned ErrW = ErrFracW - ErrTopW + 1;
  localparam int unsigned CorrW = SeedW + 1 + ErrW;  // x0 (1 - m x0)
  localparam int unsigned NewtonFracW = SeedW + ErrFracW;  // x1, Q1.42
  localparam int unsigned NewtonW = NewtonFracW + 2;
  localparam int unsigned ResultFracW = IntervalW;  // x1 as Q1.40
  localparam int unsigned ResultW = ResultFracW + 1;
  localparam int unsigned MinRateLog = 8;  // rates below 2^-16 saturate
  // interval = x1 * 2^(48 - p) for a leading one at p, so the shift right of
  // x1 in Q1.40 is p - 8.
  localparam int unsigned DenormBase = RateFracW + IntervalFracW - ResultFracW;
  // Half of the interval's last bit, in Q1.42 at a shift of zero
  localparam int unsigned RoundPos = NewtonFracW - ResultFracW - 1;

  typedef logic [SeedW-1:0] seed_t;

  // SEED TABLE
  // Entry i is the reciprocal of the middle of m in [1 + i/256, 1 + (i+1)/256),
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

  // STAGE 1: NORMALISE
  logic [ShiftW-1:0] lead_pos;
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

  assign norm_rate = recip_rate_i << (ShiftW'(RateW - 1) - lead_pos);
  assign too_slow  = recip_rate_i[RateW-1:MinRateLog] == '0;

  logic [ShiftW-1:0] shift1_q;
  logic [ MantW-1:0] mant1_q;
  logic              sat1_q;

  // Rate bits below 2^-24 of the mantissa are dropped, an error of 2^-24.
  always_ff @(posedge clk) begin
    mant1_q  <= norm_rate[RateW-1-:MantW];
    shift1_q <= lead_pos - ShiftW'(DenormBase);
    sat1_q   <= too_slow;
  end

  // STAGE 2: SEED
  logic [ SeedW-1:0] seed2_q;
  logic [ MantW-1:0] mant2_q;
  logic [ShiftW-1:0] shift2_q;
  logic              sat2_q;

  always_ff @(posedge clk) begin
    seed2_q  <= SeedTable[mant1_q[MantFracW-1-:SeedIndexW]];
    mant2_q  <= mant1_q;
    shift2_q <= shift1_q;
    sat2_q   <= sat1_q;
  end

  // STAGE 3: m x0
  logic [ProdW-1:0] product;

  assign product = ProdW'(mant2_q) * ProdW'(seed2_q);

  // m x0 - 1 is within +-2^-8, so its low bits down to 2^-30 hold it as a
  // signed number.
  logic [  ErrW-1:0] err3_q;
  logic [ SeedW-1:0] seed3_q;
  logic [ShiftW-1:0] shift3_q;
  logic              sat3_q;

  always_ff @(posedge clk) begin
    err3_q   <= product[ProdFracW-ErrTopW-:ErrW];
    seed3_q  <= seed2_q;
    shift3_q <= shift2_q;
    sat3_q   <= sat2_q;
  end

  // STAGE 4: x0 (1 - m x0)
  // The complement stands in for the negation. It costs one unit of 2^-30.
  logic signed [CorrW-1:0] correction;

  assign correction = $signed({1'b0, seed3_q}) * $signed(~err3_q);

  // Rounding to the interval's last bit is added with x1, so the last stage
  // is only a shift. The shift right of x1 in Q1.42 is p - 6.
  logic signed [  CorrW-1:0] corr4_q;
  logic        [  SeedW-1:0] seed4_q;
  logic        [NewtonW-1:0] round4_q;
  logic        [ ShiftW-1:0] shift4_q;
  logic                      sat4_q;

  always_ff @(posedge clk) begin
    corr4_q  <= correction;
    seed4_q  <= seed3_q;
    round4_q <= NewtonW'(1) << (shift3_q + ShiftW'(RoundPos));
    shift4_q <= shift3_q;
    sat4_q   <= sat3_q;
  end

  // STAGE 5: x1 = x0 + x0 (1 - m x0), ROUNDED
  logic signed [NewtonW-1:0] newton;

  assign newton = $signed({2'b00, seed4_q, ErrFracW'(0)}) + NewtonW'(corr4_q) + $signed(round4_q);

  logic [NewtonW-2:0] x1_5_q;
  logic [ ShiftW-1:0] shift5_q;
  logic               sat5_q;

  always_ff @(posedge clk) begin
    x1_5_q   <= newton[NewtonW-2:0];
    shift5_q <= shift4_q;
    sat5_q   <= sat4_q;
  end

  // STAGE 6: DENORMALISE, SATURATE
  logic [NewtonW-2:0] scaled;
  logic [ResultW-1:0] result;

  assign scaled = x1_5_q >> shift5_q;
  assign result = scaled[NewtonFracW-ResultFracW+:ResultW];

  always_ff @(posedge clk) begin
    if (sat5_q || result[ResultW-1]) begin
      recip_interval_o <= '1;
    end else begin
      recip_interval_o <= result[IntervalW-1:0];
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

  // Product bits above 2^-8 and below 2^-30, and x1 below the interval's
  // last bit, are dropped
  logic unused_bits;

  assign unused_bits = ^{
    norm_rate[RateW-MantW-1:0],
    product[ProdW-1:ProdFracW-ErrTopW+1],
    product[ProdFracW-ErrFracW-1:0],
    newton[NewtonW-1],
    scaled[NewtonFracW-ResultFracW-1:0]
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

  // A legal rate gives an interval between 2^16 and 2^40 raw
  a_interval_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      recip_valid_o |-> (recip_interval_o[IntervalW-1:IntervalFracW-8] != '0))
  else $error("rcc_rate_unit: interval below the reciprocal of the largest rate");
`endif

endmodule
