// Flow command staging, checks, issue and completion, with the command registers.
module rcc_csr_cmd
  import rcc_pkg::*;
#(
    parameter rcc_cfg_t Cfg       = RccCfgFull,
    parameter type      cmd_t     = rcc_cmd_t,
    parameter type      cmd_rsp_t = rcc_cmd_rsp_t
) (
    input logic clk,
    input logic rst_n,
    input logic init_done_i,

    // Register writes that passed their checks, and reads
    input  logic        we_cmd_flow_i,
    input  logic        we_cmd_args_i,
    input  logic        we_cmd_dest_i,
    input  logic        we_cmd_rate_i,
    input  logic        we_cmd_op_i,
    input  logic [31:0] wr_data_i,
    input  logic [15:0] rd_addr_i,
    output logic [31:0] rd_data_o,
    output logic        busy_o,

    // Commands to the feedback pipeline and the grant scheduler
    output logic     cmd_valid_o,
    input  logic     cmd_ready_i,
    output cmd_t     cmd_o,
    input  logic     cmd_rsp_valid_i,
    input  cmd_rsp_t cmd_rsp_i,
    input  logic     rx_cmd_done_i,
    input  logic     rx_cmd_error_i,

    // Interrupt event: a command completed with an error
    output logic error_o
);

  // CONSTANTS
  localparam int unsigned DataW = 32;
  localparam int unsigned CmdArgsW = 11;
  localparam int unsigned CmdOpW = 3;
  localparam int unsigned CmdDataWords = 32;
  localparam int unsigned CmdWordW = $clog2(CmdDataWords);

  localparam logic [15:0] CmdDataEnd = RegCmdData + 16'(CmdDataWords * 4);
  localparam logic [RateW-1:0] RateMin = 32'd256;  // 2^-16 bytes per cycle

  logic [ FlowIdW-1:0] stage_flow_q;
  logic [CmdArgsW-1:0] stage_args_q;
  logic [ DestIdW-1:0] stage_dest_q;
  logic [   RateW-1:0] stage_rate_q;

  // FLOW COMMANDS
  // CMD_OP starts a command only when init is done and none is in flight,
  // and op 0 starts nothing. A command that fails the field checks ends at
  // once with an error and never leaves this block.
  localparam int unsigned RspDataW = $bits(cmd_rsp_i.tx) + $bits(cmd_rsp_i.fb);

  if (RspDataW > CmdDataWords * DataW) begin : g_bad_rsp
    $error("rcc_csr_cmd: READ data wider than CMD_DATA");
  end

  rcc_cmd_op_e                start_op;
  logic                       op_known;
  logic                       flow_bad;
  logic                       dest_bad;
  logic                       rate_bad;
  logic                       cmd_start;
  logic                       cmd_reject;
  logic                       cmd_issue;
  cmd_t                       cmd_next;
  logic                       cmd_busy_q;
  logic                       cmd_error_q;
  logic        [    GenW-1:0] cmd_gen_q;
  logic                       cmd_valid_q;
  cmd_t                       cmd_q;
  logic                       cmd_rx_q;
  logic                       cmd_read_q;
  logic                       cmd_sent;
  logic                       done_fb;
  logic                       done_rx;
  logic                       done_error;
  logic        [RspDataW-1:0] cmd_data_q;
  logic                       busy_view;

  assign start_op = rcc_cmd_op_e'(wr_data_i[CmdOpW-1:0]);
  assign op_known = start_op inside {CmdSetup, CmdTeardown, CmdModify, CmdRead, CmdRxSetup,
                                     CmdRxTeardown};
  assign flow_bad = 32'(stage_flow_q) >= Cfg.num_flows;
  assign dest_bad = (start_op == CmdSetup) && (32'(stage_dest_q) >= Cfg.num_dests);
  assign rate_bad = (start_op == CmdSetup || start_op == CmdModify) && (stage_rate_q < RateMin);

  assign cmd_start = we_cmd_op_i && init_done_i && !cmd_busy_q && start_op != CmdNop;
  assign cmd_reject = cmd_start && (!op_known || flow_bad || dest_bad || rate_bad);
  assign cmd_issue = cmd_start && !cmd_reject;

  always_comb begin
    cmd_next             = '0;
    cmd_next.op          = start_op;
    cmd_next.flow        = stage_flow_q;
    cmd_next.args.mode   = stage_args_q[1:0];
    cmd_next.args.cls    = stage_args_q[4:2];
    cmd_next.args.policy = stage_args_q[6:5];
    cmd_next.args.path   = stage_args_q[10:7];
    cmd_next.args.dest   = stage_dest_q;
    cmd_next.args.rate   = stage_rate_q;
  end

  // Completion comes from the feedback pipeline, or for receive-side
  // commands from the receive event port.
  assign cmd_sent   = cmd_busy_q && (!cmd_valid_q || cmd_ready_i);
  assign done_fb    = cmd_sent && !cmd_rx_q && cmd_rsp_valid_i;
  assign done_rx    = cmd_sent && cmd_rx_q && rx_cmd_done_i;
  assign done_error = cmd_rx_q ? rx_cmd_error_i : cmd_rsp_i.error;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_flow_q <= '0;
      stage_args_q <= '0;
      stage_dest_q <= '0;
      stage_rate_q <= '0;
      cmd_busy_q   <= 1'b0;
      cmd_error_q  <= 1'b0;
      cmd_gen_q    <= '0;
      cmd_valid_q  <= 1'b0;
      cmd_q        <= '0;
      cmd_rx_q     <= 1'b0;
      cmd_read_q   <= 1'b0;
      cmd_data_q   <= '0;
    end else begin
      if (we_cmd_flow_i) begin
        stage_flow_q <= wr_data_i[FlowIdW-1:0];
      end
      if (we_cmd_args_i) begin
        stage_args_q <= wr_data_i[CmdArgsW-1:0];
      end
      if (we_cmd_dest_i) begin
        stage_dest_q <= wr_data_i[DestIdW-1:0];
      end
      if (we_cmd_rate_i) begin
        stage_rate_q <= wr_data_i;
      end

      if (cmd_issue) begin
        cmd_busy_q  <= 1'b1;
        cmd_error_q <= 1'b0;
        cmd_valid_q <= 1'b1;
        cmd_q       <= cmd_next;
        cmd_rx_q    <= start_op == CmdRxSetup || start_op == CmdRxTeardown;
        cmd_read_q  <= start_op == CmdRead;
      end else if (cmd_reject) begin
        cmd_error_q <= 1'b1;
      end

      if (cmd_valid_q && cmd_ready_i) begin
        cmd_valid_q <= 1'b0;
      end

      if (done_fb || done_rx) begin
        cmd_busy_q  <= 1'b0;
        cmd_error_q <= done_error;
      end
      if (done_fb) begin
        cmd_gen_q <= cmd_rsp_i.gen;
      end
      if (done_fb && cmd_read_q) begin
        cmd_data_q <= {cmd_rsp_i.tx, cmd_rsp_i.fb};
      end
    end
  end

  assign cmd_valid_o = cmd_valid_q;
  assign cmd_o       = cmd_q;
  assign busy_view   = cmd_busy_q || !init_done_i;

  assign busy_o      = busy_view;
  assign error_o     = cmd_reject || ((done_fb || done_rx) && done_error);

  // READ DECODE
  // Addresses outside the command registers read 0
  logic [          CmdWordW-1:0] rd_word;
  logic [CmdDataWords*DataW-1:0] cmd_data_words;

  assign rd_word        = rd_addr_i[2+:CmdWordW];
  assign cmd_data_words = (CmdDataWords * DataW)'(cmd_data_q);

  always_comb begin
    rd_data_o = '0;
    case (rd_addr_i)
      RegCmdFlow:   rd_data_o = DataW'(stage_flow_q);
      RegCmdArgs:   rd_data_o = DataW'(stage_args_q);
      RegCmdDest:   rd_data_o = DataW'(stage_dest_q);
      RegCmdRate:   rd_data_o = stage_rate_q;
      RegCmdStatus: rd_data_o = {16'd0, cmd_gen_q, 6'd0, cmd_error_q, busy_view};
      default: begin
        if (rd_addr_i >= RegCmdData && rd_addr_i < CmdDataEnd) begin
          rd_data_o = cmd_data_words[rd_word*DataW+:DataW];
        end
      end
    endcase
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_cmd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid_o && !cmd_ready_i |=> cmd_valid_o && $stable(
      cmd_o
  ))
  else $error("rcc_csr_cmd: command changed while stalled");

  a_cmd_one :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid_o |-> cmd_busy_q)
  else $error("rcc_csr_cmd: command sent outside a busy period");

  a_cmd_single :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid_o && cmd_ready_i |=> !cmd_valid_o)
  else $error("rcc_csr_cmd: second command in flight");

  a_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_rsp_valid_i |-> cmd_sent && !cmd_rx_q)
  else $error("rcc_csr_cmd: command response with no command waiting");

  a_rx_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n) rx_cmd_done_i |-> cmd_sent && cmd_rx_q)
  else $error("rcc_csr_cmd: receive-side completion with no command waiting");

  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {we_cmd_flow_i, we_cmd_args_i, we_cmd_dest_i, we_cmd_rate_i, we_cmd_op_i}
  ))
  else $error("rcc_csr_cmd: two command registers written at once");
`endif

endmodule
