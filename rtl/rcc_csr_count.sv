// Statistics counters with the shared high-word holding register.
module rcc_csr_count
  import rcc_pkg::*;
#(
    parameter rcc_cfg_t Cfg = RccCfgFull
) (
    input logic clk,
    input logic rst_n,

    // Register access
    input  logic        rd_valid_i,
    input  logic [15:0] rd_addr_i,
    output logic [31:0] rd_data_o,

    // Event pulses
    input  logic                         ingress_drop_valid_i,
    input  rcc_drop_e                    ingress_drop_reason_i,
    input  logic                         pipe_drop_valid_i,
    input  rcc_drop_e                    pipe_drop_reason_i,
    input  logic            [ClassW-1:0] pipe_drop_cls_i,
    input  rcc_dec_stat_t                dec_stat_i,
    input  rcc_grant_stat_t              grant_stat_i,
    input  logic                         unreach_i,
    output logic                         ingress_drop_o
);

  // CONSTANTS
  localparam int unsigned DataW = 32;
  localparam int unsigned CounterW = 64;
  localparam int unsigned NumClasses = Cfg.num_classes;
  localparam int unsigned NumPaths = Cfg.num_paths;
  localparam int unsigned ReasonFirst = 1;  // DropBadType
  localparam int unsigned ReasonLast = 9;  // DropUnsupported
  localparam int unsigned ReasonIndexW = 4;
  localparam int unsigned NumEvents = 7;
  localparam int unsigned EventIndexW = 3;
  localparam int unsigned CountClassShift = 5;  // 0x20 per class
  localparam int unsigned CountWordShift = 3;  // 8 bytes per counter
  localparam int unsigned PathShift = 4;  // 0x10 per path

  // Global event counters, in address order
  localparam logic [EventIndexW-1:0] EventRto = 3'd0;
  localparam logic [EventIndexW-1:0] EventRtsResent = 3'd1;
  localparam logic [EventIndexW-1:0] EventGrants = 3'd2;
  localparam logic [EventIndexW-1:0] EventWriteoff = 3'd3;
  localparam logic [EventIndexW-1:0] EventUnreach = 3'd4;
  localparam logic [EventIndexW-1:0] EventProbes = 3'd5;
  localparam logic [EventIndexW-1:0] EventRxDrops = 3'd6;

  localparam logic [15:0] ClassEnd = RegCountBase + 16'(NumClasses << CountClassShift);
  localparam logic [15:0] ReasonStart = RegDropBase + 16'(ReasonFirst << CountWordShift);
  localparam logic [15:0] ReasonEnd = RegDropBase + 16'((ReasonLast + 1) << CountWordShift);
  localparam logic [15:0] EventEnd = RegEventBase + 16'(NumEvents << CountWordShift);
  localparam logic [15:0] PathEnd = RegPathBase + 16'(NumPaths << PathShift);

  if (NumClasses < 1 || NumClasses > NumClassesMax) begin : g_bad_classes
    $error("rcc_csr_count: num_classes out of range");
  end

  if (NumPaths < 1 || NumPaths > NumPathsMax) begin : g_bad_paths
    $error("rcc_csr_count: num_paths out of range");
  end

  // INPUT REGISTERS
  rcc_dec_stat_t                dec_q;
  logic                         idrop_valid_q;
  rcc_drop_e                    idrop_reason_q;
  logic                         pdrop_valid_q;
  rcc_drop_e                    pdrop_reason_q;
  logic            [ClassW-1:0] pdrop_cls_q;
  rcc_grant_stat_t              grant_q;
  logic                         unreach_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_q          <= '0;
      idrop_valid_q  <= 1'b0;
      idrop_reason_q <= DropNone;
      pdrop_valid_q  <= 1'b0;
      pdrop_reason_q <= DropNone;
      pdrop_cls_q    <= '0;
      grant_q        <= '0;
      unreach_q      <= 1'b0;
    end else begin
      dec_q          <= dec_stat_i;
      idrop_valid_q  <= ingress_drop_valid_i;
      idrop_reason_q <= ingress_drop_reason_i;
      pdrop_valid_q  <= pipe_drop_valid_i;
      pdrop_reason_q <= pipe_drop_reason_i;
      pdrop_cls_q    <= pipe_drop_cls_i;
      grant_q        <= grant_stat_i;
      unreach_q      <= unreach_i;
    end
  end

  assign ingress_drop_o = idrop_valid_q;

  // COUNTERS
  // A pipeline drop counts against its class as a duplicate or a drop, and
  // against its reason. RTO events and resent RTS have
  // no source in this build and read 0. Probes count apart from the
  // classes.
  logic [CounterW-1:0] count_dec_q      [            NumClasses];
  logic [CounterW-1:0] count_bytes_q    [            NumClasses];
  logic [CounterW-1:0] count_pdrop_q    [            NumClasses];
  logic [CounterW-1:0] count_dup_q      [            NumClasses];
  logic [CounterW-1:0] count_reason_q   [ReasonFirst:ReasonLast];
  logic [CounterW-1:0] count_grants_q;
  logic [CounterW-1:0] count_writeoff_q;
  logic [CounterW-1:0] count_probes_q;
  logic [CounterW-1:0] count_rx_drops_q;
  logic [CounterW-1:0] count_unreach_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < NumClasses; c++) begin
        count_dec_q[c]   <= '0;
        count_bytes_q[c] <= '0;
        count_pdrop_q[c] <= '0;
        count_dup_q[c]   <= '0;
      end
      for (int r = ReasonFirst; r <= ReasonLast; r++) begin
        count_reason_q[r] <= '0;
      end
      count_grants_q   <= '0;
      count_writeoff_q <= '0;
      count_probes_q   <= '0;
      count_rx_drops_q <= '0;
      count_unreach_q  <= '0;
    end else begin
      for (int c = 0; c < NumClasses; c++) begin
        if (dec_q.valid && dec_q.kind != DecProbe && dec_q.cls == ClassW'(c)) begin
          count_dec_q[c]   <= count_dec_q[c] + CounterW'(1);
          count_bytes_q[c] <= count_bytes_q[c] + CounterW'(dec_q.len);
        end
        if (pdrop_valid_q && pdrop_cls_q == ClassW'(c)) begin
          if (pdrop_reason_q == DropDuplicate) begin
            count_dup_q[c] <= count_dup_q[c] + CounterW'(1);
          end else begin
            count_pdrop_q[c] <= count_pdrop_q[c] + CounterW'(1);
          end
        end
      end

      for (int r = ReasonFirst; r <= ReasonLast; r++) begin
        count_reason_q[r] <= count_reason_q[r]
            + CounterW'(idrop_valid_q && idrop_reason_q == rcc_drop_e'(r))
            + CounterW'(pdrop_valid_q && pdrop_reason_q == rcc_drop_e'(r));
      end

      if (grant_q.grant_valid) begin
        count_grants_q <= count_grants_q + CounterW'(1);
      end
      if (grant_q.writeoff_valid) begin
        count_writeoff_q <= count_writeoff_q + CounterW'(grant_q.writeoff_bytes);
      end
      if (dec_q.valid && dec_q.kind == DecProbe) begin
        count_probes_q <= count_probes_q + CounterW'(1);
      end
      if (grant_q.drop_valid) begin
        count_rx_drops_q <= count_rx_drops_q + CounterW'(1);
      end
      if (unreach_q) begin
        count_unreach_q <= count_unreach_q + CounterW'(1);
      end
    end
  end

  // READ DECODE
  // Reading a low word keeps the high word of the same cycle, and every
  // high-word address returns it. Path counters read 0 until the path
  // selector exists, but their low words still load the holding register.
  logic [            15:0] class_offset;
  logic [      ClassW-1:0] rd_class;
  logic [             1:0] rd_kind;
  logic [            15:0] drop_offset;
  logic [ReasonIndexW-1:0] rd_reason;
  logic [            15:0] event_offset;
  logic [ EventIndexW-1:0] rd_event;
  logic                    hit;
  logic [    CounterW-1:0] rd_count;
  logic [       DataW-1:0] hold_q;

  assign class_offset = rd_addr_i - RegCountBase;
  assign rd_class     = class_offset[CountClassShift+:ClassW];
  assign rd_kind      = class_offset[CountWordShift+:2];
  assign drop_offset  = rd_addr_i - RegDropBase;
  assign rd_reason    = drop_offset[CountWordShift+:ReasonIndexW];
  assign event_offset = rd_addr_i - RegEventBase;
  assign rd_event     = event_offset[CountWordShift+:EventIndexW];

  always_comb begin
    hit      = 1'b1;
    rd_count = '0;
    if (rd_addr_i >= RegCountBase && rd_addr_i < ClassEnd) begin
      for (int c = 0; c < NumClasses; c++) begin
        if (rd_class == ClassW'(c)) begin
          case (rd_kind)
            2'd0:    rd_count = count_dec_q[c];
            2'd1:    rd_count = count_bytes_q[c];
            2'd2:    rd_count = count_pdrop_q[c];
            default: rd_count = count_dup_q[c];
          endcase
        end
      end
    end else if (rd_addr_i >= ReasonStart && rd_addr_i < ReasonEnd) begin
      for (int r = ReasonFirst; r <= ReasonLast; r++) begin
        if (rd_reason == ReasonIndexW'(r)) begin
          rd_count = count_reason_q[r];
        end
      end
    end else if (rd_addr_i >= RegEventBase && rd_addr_i < EventEnd) begin
      case (rd_event)
        EventGrants:   rd_count = count_grants_q;
        EventWriteoff: rd_count = count_writeoff_q;
        EventProbes:   rd_count = count_probes_q;
        EventRxDrops:  rd_count = count_rx_drops_q;
        EventUnreach:  rd_count = count_unreach_q;
        default:       rd_count = '0;
      endcase
    end else if (rd_addr_i >= RegPathBase && rd_addr_i < PathEnd) begin
      rd_count = '0;
    end else begin
      hit = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= '0;
    end else if (rd_valid_i && hit && !rd_addr_i[2]) begin
      hold_q <= rd_count[CounterW-1:DataW];
    end
  end

  assign rd_data_o = !hit ? '0 : rd_addr_i[2] ? hold_q : rd_count[DataW-1:0];

  logic unused_count;
  assign unused_count = ^{
    class_offset,
    drop_offset,
    event_offset,
    grant_q.cls,
    grant_q.len,
    EventRto,
    EventRtsResent
  };

  // ASSERTIONS
`ifndef SYNTHESIS
  a_ingress_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_drop_valid_i |-> ingress_drop_reason_i inside {[DropBadType:DropDestRange]})
  else $error("rcc_csr_count: ingress drop with a reason ingress does not report");

  a_pipe_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
      pipe_drop_valid_i |-> pipe_drop_reason_i inside {[DropInvalid:DropUnsupported]})
  else $error("rcc_csr_count: pipeline drop with a reason the pipeline does not report");

  a_pipe_class :
  assert property (@(posedge clk) disable iff (!rst_n)
      pipe_drop_valid_i |-> 32'(pipe_drop_cls_i) < NumClasses)
  else $error("rcc_csr_count: pipeline drop of a class outside the build");

  a_dec_class :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_stat_i.valid |-> 32'(dec_stat_i.cls) < NumClasses)
  else $error("rcc_csr_count: decision of a class outside the build");
`endif

endmodule
