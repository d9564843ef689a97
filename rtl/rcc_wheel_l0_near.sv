// Near store of level 0: one flow per class due within a few cycles, spliced without a slot.
module rcc_wheel_l0_near
  import rcc_pkg::*;
#(
    parameter rcc_cfg_t Cfg = RccCfgFull,
    parameter int unsigned FlowW = $clog2(Cfg.num_flows),
    parameter int unsigned StripeW = $clog2(Cfg.ready_stripes),
    parameter int unsigned SegCountW = 3,
    parameter int unsigned WaitW = 4,
    parameter int unsigned ReadDelay = RamLatency
) (
    input logic clk,
    input logic rst_n,

    // A flow taken from a done, due once its wait has run out
    input  logic                       take_valid_i,
    input  logic [          FlowW-1:0] take_flow_i,
    input  logic [         ClassW-1:0] take_cls_i,
    input  logic [          WaitW-1:0] take_wait_i,
    output logic [Cfg.num_classes-1:0] open_o,

    // Lists the wheel has in flight to the ready lists, and their room
    input logic [Cfg.num_classes-1:0][        ReadDelay-1:0]                inflight_valid_i,
    input logic [Cfg.num_classes-1:0][        ReadDelay-1:0][  StripeW-1:0] inflight_stripe_i,
    input logic [Cfg.num_classes-1:0][Cfg.ready_stripes-1:0][SegCountW-1:0] stripe_free_i,

    // The wheel issues no splice of a class while its near flow is due
    output logic [Cfg.num_classes-1:0] claim_o,

    // One-flow lists pushed beside the wheel's splices
    output logic [Cfg.num_classes-1:0]              push_valid_o,
    output logic [Cfg.num_classes-1:0][StripeW-1:0] push_stripe_o,
    output logic [Cfg.num_classes-1:0][  FlowW-1:0] push_flow_o
);

  // PARAMETERS
  localparam int unsigned NumClasses = Cfg.num_classes;
  localparam int unsigned Stripes = Cfg.ready_stripes;

  // STATE
  logic [NumClasses-1:0] valid_q;
  logic [NumClasses-1:0][FlowW-1:0] flow_q;
  logic [NumClasses-1:0][WaitW-1:0] wait_q;
  logic [NumClasses-1:0] claim_q;
  logic [NumClasses-1:0] light_q;

  assign claim_o = claim_q;

  // A flow is taken only while every stripe of its class holds at most two
  // lists. A class with fuller stripes is backlogged, so its flows wait for
  // pops anyway, and a near flow that found no room would hold the class's
  // expiry with its claim until a stripe empties.
  logic [NumClasses-1:0] light;

  assign open_o = ~valid_q & light_q;

  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      light[c] = 1'b1;
      for (int s = 0; s < Stripes; s++) begin
        if (stripe_free_i[c][s] < SegCountW'(2)) light[c] = 1'b0;
      end
    end
  end

  // STRIPE CHOICE
  // The wheel chose the stripes of its lists in flight from the room it saw
  // then, so a near list takes only room that those leave, and never the
  // stripe of the list that lands in this cycle. The claim keeps the wheel
  // from issuing another list of the class meanwhile.
  logic [NumClasses-1:0] due;
  logic [NumClasses-1:0][Stripes-1:0] stripe_ok;

  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      logic [  StripeW-1:0] base;
      logic [2*Stripes-1:0] doubled;
      logic [  Stripes-1:0] rotated;
      logic [  StripeW-1:0] first;
      due[c] = valid_q[c] && (wait_q[c] == '0);
      for (int s = 0; s < Stripes; s++) begin
        logic [SegCountW-1:0] inflight;
        logic landing;
        inflight = '0;
        for (int j = 0; j < ReadDelay; j++) begin
          if (inflight_valid_i[c][j] && (inflight_stripe_i[c][j] == StripeW'(s))) begin
            inflight = inflight + 1'b1;
          end
        end
        landing = inflight_valid_i[c][ReadDelay-1]
            && (inflight_stripe_i[c][ReadDelay-1] == StripeW'(s));
        stripe_ok[c][s] = (stripe_free_i[c][s] > inflight) && !landing;
      end

      // First stripe with room from the flow's own
      base = flow_q[c][StripeW-1:0];
      doubled = {stripe_ok[c], stripe_ok[c]};
      rotated = Stripes'(doubled >> base);
      first = '0;
      for (int k = Stripes - 1; k >= 0; k--) begin
        if (rotated[k]) first = StripeW'(k);
      end
      push_valid_o[c]  = due[c] && claim_q[c] && (stripe_ok[c] != '0);
      push_stripe_o[c] = base + first;
      push_flow_o[c]   = flow_q[c];
    end
  end

  // UPDATES
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      claim_q <= '0;
      light_q <= '0;
    end else begin
      light_q <= light;
      for (int c = 0; c < NumClasses; c++) begin
        if (take_valid_i && (take_cls_i == ClassW'(c))) begin
          valid_q[c] <= 1'b1;
          claim_q[c] <= (take_wait_i == '0);
        end else if (push_valid_o[c]) begin
          valid_q[c] <= 1'b0;
          claim_q[c] <= 1'b0;
        end else begin
          claim_q[c] <= valid_q[c] && (wait_q[c] <= WaitW'(1));
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < NumClasses; c++) begin
      if (take_valid_i && (take_cls_i == ClassW'(c))) begin
        flow_q[c] <= take_flow_i;
        wait_q[c] <= take_wait_i;
      end else if (wait_q[c] != '0) begin
        wait_q[c] <= wait_q[c] - 1'b1;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  property take_open_p;
    @(posedge clk) disable iff (!rst_n) take_valid_i |-> open_o[take_cls_i];
  endproperty
  assert property (take_open_p)
  else $error("rcc_wheel_l0_near: flow taken into an occupied near entry");

  for (genvar c = 0; c < Cfg.num_classes; c++) begin : g_class_checks
    // A due flow always holds the claim, so the wheel leaves it room.
    property due_claimed_p;
      @(posedge clk) disable iff (!rst_n) due[c] |-> claim_q[c];
    endproperty
    assert property (due_claimed_p)
    else $error("rcc_wheel_l0_near: class %0d near flow due without its claim", c);

    property push_room_p;
      @(posedge clk) disable iff (!rst_n)
        push_valid_o[c] |-> (stripe_free_i[c][push_stripe_o[c]] != '0);
    endproperty
    assert property (push_room_p)
    else $error("rcc_wheel_l0_near: class %0d near list pushed into a full stripe", c);
  end
`endif

endmodule
