// Ingress stream ports: skid buffers that keep the transfer time, and descriptor checks.
module rcc_ingress_decode
  import rcc_pkg::*;
#(
    parameter rcc_cfg_t Cfg        = RccCfgFull,
    parameter type      fb_desc_t  = rcc_fb_desc_t,
    parameter type      req_desc_t = rcc_req_desc_t,
    parameter type      evt_t      = rcc_fb_evt_t,
    parameter type      rx_evt_t   = rcc_rx_evt_t,
    parameter type      probe_t    = rcc_probe_ack_t
) (
    input logic             clk,
    input logic             rst_n,
    input logic             port_enable_i,
    input logic [TimeW-1:0] now_i,
    input logic             fb_accept_i,
    input logic             req_accept_i,

    // Feedback events
    input  fb_desc_t s_axis_fb_tdata,
    input  logic     s_axis_fb_tvalid,
    output logic     s_axis_fb_tready,

    // Transmit requests
    input  req_desc_t s_axis_req_tdata,
    input  logic      s_axis_req_tvalid,
    output logic      s_axis_req_tready,

    // Transfers and buffered beats
    output logic       fb_in_fire_o,
    output logic       req_in_fire_o,
    output logic [1:0] fb_entries_o,
    output logic [1:0] req_entries_o,

    // Receive and probe kinds, before the checks
    output logic fb_in_rx_o,
    output logic fb_in_probe_o,
    output logic fb_head_rx_o,
    output logic fb_head_probe_o,

    // Feedback head
    output logic                     fb_head_valid_o,
    input  logic                     fb_head_ready_i,
    output logic      [CtxBanks-1:0] fb_head_bank_o,
    output logic                     fb_to_queue_o,
    output logic                     fb_to_rx_o,
    output logic                     fb_to_probe_o,
    output rcc_drop_e                fb_reason_o,
    output evt_t                     fb_evt_o,
    output rx_evt_t                  fb_rx_evt_o,
    output probe_t                   fb_probe_o,

    // Request head
    output logic                     req_head_valid_o,
    input  logic                     req_head_ready_i,
    output logic      [CtxBanks-1:0] req_head_bank_o,
    output logic                     req_to_queue_o,
    output rcc_drop_e                req_reason_o,
    output evt_t                     req_evt_o
);

  // Beats keep their transfer cycle
  typedef struct packed {
    logic [TimeW-1:0] t_in;
    fb_desc_t         desc;
  } fb_beat_t;

  typedef struct packed {
    logic [TimeW-1:0] t_in;
    req_desc_t        desc;
  } req_beat_t;

  // FEEDBACK PORT
  logic           fb_in_valid;
  logic           fb_skid_ready;
  fb_beat_t       fb_in_beat;
  fb_beat_t       fb_head_beat;
  fb_desc_t       fb_head;
  logic           fb_head_fire;
  logic     [1:0] fb_entries_q;

  assign fb_in_valid      = s_axis_fb_tvalid && port_enable_i;
  assign s_axis_fb_tready = fb_skid_ready && fb_accept_i && port_enable_i;
  assign fb_in_fire_o     = s_axis_fb_tvalid && s_axis_fb_tready;

  always_comb begin
    fb_in_beat      = '0;
    fb_in_beat.t_in = now_i;
    fb_in_beat.desc = s_axis_fb_tdata;
  end

  rcc_axis_skid #(
      .T(fb_beat_t)
  ) u_fb_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .s_valid_i(fb_in_valid && fb_accept_i),
      .s_ready_o(fb_skid_ready),
      .s_data_i (fb_in_beat),
      .m_valid_o(fb_head_valid_o),
      .m_ready_i(fb_head_ready_i),
      .m_data_o (fb_head_beat)
  );

  assign fb_head        = fb_head_beat.desc;
  assign fb_head_bank_o = CtxBanks'(1) << bank_of(fb_head.flow);
  assign fb_head_fire   = fb_head_valid_o && fb_head_ready_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fb_entries_q <= '0;
    end else begin
      fb_entries_q <= fb_entries_q + 2'(fb_in_fire_o) - 2'(fb_head_fire);
    end
  end

  assign fb_entries_o = fb_entries_q;

  // Kinds that leave for the grant scheduler or the path selector
  assign fb_in_rx_o = s_axis_fb_tdata.kind == FbRts || s_axis_fb_tdata.kind == FbRxProg;
  assign fb_in_probe_o = s_axis_fb_tdata.kind == FbProbeAck;
  assign fb_head_rx_o = fb_head.kind == FbRts || fb_head.kind == FbRxProg;
  assign fb_head_probe_o = fb_head.kind == FbProbeAck;

  // Feedback decode and checks
  rcc_drop_e fb_reason;

  always_comb begin
    fb_to_queue_o      = 1'b0;
    fb_to_rx_o         = 1'b0;
    fb_to_probe_o      = 1'b0;
    fb_reason          = DropNone;

    fb_evt_o           = '0;
    fb_evt_o.t_in      = fb_head_beat.t_in;
    fb_evt_o.qdepth    = fb_head.qdepth;
    fb_evt_o.ts_echo   = fb_head.ts_echo;
    fb_evt_o.offset    = fb_head.offset;
    fb_evt_o.flow      = fb_head.flow;
    fb_evt_o.gen       = fb_head.gen;
    fb_evt_o.path      = fb_head.path;
    fb_evt_o.ecn       = fb_head.ecn;
    fb_evt_o.cnp       = fb_head.cnp;

    fb_rx_evt_o        = '0;
    fb_rx_evt_o.offset = fb_head.offset;
    fb_rx_evt_o.flow   = fb_head.flow;
    fb_rx_evt_o.gen    = fb_head.gen;

    fb_probe_o         = '0;
    fb_probe_o.dest    = fb_head.dest;
    fb_probe_o.path    = fb_head.path;

    case (fb_head.kind)
      FbAck: begin
        fb_to_queue_o = 1'b1;
        fb_evt_o.kind = EvAck;
      end
      FbNack: begin
        fb_to_queue_o = 1'b1;
        fb_evt_o.kind = EvNack;
      end
      FbGrant: begin
        fb_to_queue_o = 1'b1;
        fb_evt_o.kind = EvGrant;
      end
      FbCnp: begin
        fb_to_queue_o = 1'b1;
        fb_evt_o.kind = EvCnp;
      end
      FbRts: begin
        fb_to_rx_o       = 1'b1;
        fb_rx_evt_o.kind = RxRts;
      end
      FbRxProg: begin
        fb_to_rx_o       = 1'b1;
        fb_rx_evt_o.kind = RxProg;
      end
      FbProbeAck: begin
        fb_to_probe_o = 1'b1;
      end
      default: begin
        fb_reason = DropBadType;
      end
    endcase

    // A probe acknowledgment names a destination, not a flow
    if (fb_reason == DropNone) begin
      if (fb_head.rsvd != '0) begin
        fb_reason = DropReserved;
      end else if (!fb_to_probe_o && 32'(fb_head.flow) >= Cfg.num_flows) begin
        fb_reason = DropFlowRange;
      end else if (fb_to_probe_o && 32'(fb_head.dest) >= Cfg.num_dests) begin
        fb_reason = DropDestRange;
      end
    end
    if (fb_reason != DropNone) begin
      fb_to_queue_o = 1'b0;
      fb_to_rx_o    = 1'b0;
      fb_to_probe_o = 1'b0;
    end
  end

  assign fb_reason_o = fb_reason;

  // REQUEST PORT
  logic            req_in_valid;
  logic            req_skid_ready;
  req_beat_t       req_in_beat;
  req_beat_t       req_head_beat;
  req_desc_t       req_head;
  logic            req_head_fire;
  logic      [1:0] req_entries_q;

  assign req_in_valid      = s_axis_req_tvalid && port_enable_i;
  assign s_axis_req_tready = req_skid_ready && req_accept_i && port_enable_i;
  assign req_in_fire_o     = s_axis_req_tvalid && s_axis_req_tready;

  always_comb begin
    req_in_beat      = '0;
    req_in_beat.t_in = now_i;
    req_in_beat.desc = s_axis_req_tdata;
  end

  rcc_axis_skid #(
      .T(req_beat_t)
  ) u_req_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .s_valid_i(req_in_valid && req_accept_i),
      .s_ready_o(req_skid_ready),
      .s_data_i (req_in_beat),
      .m_valid_o(req_head_valid_o),
      .m_ready_i(req_head_ready_i),
      .m_data_o (req_head_beat)
  );

  assign req_head        = req_head_beat.desc;
  assign req_head_bank_o = CtxBanks'(1) << bank_of(req_head.flow);
  assign req_head_fire   = req_head_valid_o && req_head_ready_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_entries_q <= '0;
    end else begin
      req_entries_q <= req_entries_q + 2'(req_in_fire_o) - 2'(req_head_fire);
    end
  end

  assign req_entries_o = req_entries_q;

  // Request decode and checks
  always_comb begin
    req_evt_o        = '0;
    req_evt_o.t_in   = req_head_beat.t_in;
    req_evt_o.kind   = EvPost;
    req_evt_o.offset = req_head.post_end;
    req_evt_o.flow   = req_head.flow;
    req_evt_o.gen    = req_head.gen;

    req_reason_o     = DropNone;
    if (req_head.kind != ReqPost) begin
      req_reason_o = DropBadType;
    end else if (req_head.rsvd != '0) begin
      req_reason_o = DropReserved;
    end else if (32'(req_head.flow) >= Cfg.num_flows) begin
      req_reason_o = DropFlowRange;
    end
    req_to_queue_o = req_reason_o == DropNone;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Stream handshakes
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_fb_tvalid && !s_axis_fb_tready |=> s_axis_fb_tvalid && $stable(
      s_axis_fb_tdata
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_req_tvalid && !s_axis_req_tready |=> s_axis_req_tvalid && $stable(
      s_axis_req_tdata
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      !port_enable_i |-> !s_axis_fb_tready && !s_axis_req_tready);

  // Beat counts against the skid buffers
  assert property (@(posedge clk) disable iff (!rst_n)
      fb_entries_q <= 2'd2 && fb_head_valid_o == (fb_entries_q != '0) &&
      fb_skid_ready == (fb_entries_q != 2'd2));
  assert property (@(posedge clk) disable iff (!rst_n)
      req_entries_q <= 2'd2 && req_head_valid_o == (req_entries_q != '0) &&
      req_skid_ready == (req_entries_q != 2'd2));

  // Transfer time kept with the beat
  assert property (@(posedge clk) disable iff (!rst_n)
      fb_in_fire_o && !fb_head_valid_o |=> fb_head_valid_o && fb_head_beat.t_in == $past(
      now_i
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      req_in_fire_o && !req_head_valid_o |=> req_head_valid_o &&
      req_head_beat.t_in == $past(
      now_i
  ));
`endif

endmodule
