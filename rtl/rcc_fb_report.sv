// Depth samples and event statistics from the feedback pipeline.
module rcc_fb_report
  import rcc_pkg::*;
#(
    parameter type ev_stat_t = rcc_ev_stat_t
) (
    input logic clk,
    input logic rst_n,

    // An event at the stage that knows its drop, with its outcome
    input logic                       stage_valid_i,
    input logic         [  PathW-1:0] stage_path_i,
    input logic         [ DepthW-1:0] stage_qdepth_i,
    input rcc_ev_kind_e               stage_kind_i,
    input logic                       stage_ecn_i,
    input logic                       stage_cnp_i,
    input logic                       stage_drop_i,
    input logic         [ ClassW-1:0] stage_cls_i,
    input logic         [DestIdW-1:0] stage_dest_i,

    // Path selector sample
    output logic               sample_valid_o,
    output logic [DestIdW-1:0] sample_dest_o,
    output logic [  PathW-1:0] sample_path_o,
    output logic [ DepthW-1:0] sample_qdepth_o,
    output logic               sample_ack_o,

    // Counters
    output ev_stat_t ev_stat_o
);

  // OUTCOME
  logic                      taken;
  logic                      sample;
  logic                      stat_valid_q;
  logic         [ClassW-1:0] stat_cls_q;
  rcc_ev_kind_e              stat_kind_q;
  logic                      stat_mark_q;

  assign taken  = stage_valid_i && !stage_drop_i &&
                  (stage_kind_i inside {EvAck, EvNack, EvGrant, EvCnp, EvPost});
  assign sample = taken && (stage_kind_i inside {EvAck, EvNack});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_valid_o <= 1'b0;
      stat_valid_q   <= 1'b0;
    end else begin
      sample_valid_o <= sample;
      stat_valid_q   <= taken;
    end
  end

  always_ff @(posedge clk) begin
    sample_dest_o   <= stage_dest_i;
    sample_path_o   <= stage_path_i;
    sample_qdepth_o <= stage_qdepth_i;
    sample_ack_o    <= stage_kind_i == EvAck;
    stat_cls_q      <= stage_cls_i;
    stat_kind_q     <= stage_kind_i;
    stat_mark_q     <= (stage_kind_i == EvCnp) || stage_ecn_i || stage_cnp_i;
  end

  always_comb begin
    ev_stat_o       = '0;
    ev_stat_o.valid = stat_valid_q;
    ev_stat_o.cls   = stat_cls_q;
    ev_stat_o.kind  = stat_kind_q;
    ev_stat_o.mark  = stat_mark_q;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_sample_is_event :
  assert property (@(posedge clk) disable iff (!rst_n) sample_valid_o |-> stat_valid_q)
  else $error("rcc_fb_report: sample without a taken event");

  a_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({sample_valid_o, stat_valid_q}))
  else $error("rcc_fb_report: unknown valid");
`endif

endmodule
