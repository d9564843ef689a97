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
  // classes. Four counters per class come first (decisions, bytes, drops,
  // duplicates), then the reasons, then the global events.
  localparam int unsigned HalfW = 32;
  localparam int unsigned IncW = 32;
  localparam int unsigned NumReasons = ReasonLast - ReasonFirst + 1;
  localparam int unsigned ReasonBase = 4 * NumClasses;
  localparam int unsigned EventBase = ReasonBase + NumReasons;
  localparam int unsigned IndexGrants = EventBase;
  localparam int unsigned IndexWriteoff = EventBase + 1;
  localparam int unsigned IndexProbes = EventBase + 2;
  localparam int unsigned IndexRxDrops = EventBase + 3;
  localparam int unsigned IndexUnreach = EventBase + 4;
  localparam int unsigned NumCounters = EventBase + 5;
  localparam int unsigned CounterIndexW = $clog2(NumCounters);

  logic [NumCounters-1:0][IncW-1:0] inc;
  logic [NumCounters-1:0][IncW-1:0] inc_q;
  logic [NumCounters-1:0]           carry_q;  // owed to the high half
  logic [      HalfW-1:0]           low_q     [NumCounters];
  logic [      HalfW-1:0]           high_q    [NumCounters];

  // Increments, decoded from the input registers
  always_comb begin
    inc = '0;
    for (int c = 0; c < NumClasses; c++) begin
      if (dec_q.valid && dec_q.kind != DecProbe && dec_q.cls == ClassW'(c)) begin
        inc[4*c]   = IncW'(1);
        inc[4*c+1] = IncW'(dec_q.len);
      end
      if (pdrop_valid_q && pdrop_cls_q == ClassW'(c)) begin
        if (pdrop_reason_q == DropDuplicate) begin
          inc[4*c+3] = IncW'(1);
        end else begin
          inc[4*c+2] = IncW'(1);
        end
      end
    end
    for (int r = ReasonFirst; r <= ReasonLast; r++) begin
      inc[ReasonBase+r-ReasonFirst] = IncW'(idrop_valid_q && idrop_reason_q == rcc_drop_e'(r)) +
          IncW'(pdrop_valid_q && pdrop_reason_q == rcc_drop_e'(r));
    end
    inc[IndexGrants]   = IncW'(grant_q.grant_valid);
    inc[IndexWriteoff] = grant_q.writeoff_valid ? IncW'(grant_q.writeoff_bytes) : '0;
    inc[IndexProbes]   = IncW'(dec_q.valid && dec_q.kind == DecProbe);
    inc[IndexRxDrops]  = IncW'(grant_q.drop_valid);
    inc[IndexUnreach]  = IncW'(unreach_q);
  end

  // Each counter adds its low half, and the carry reaches the high half a
  // cycle later.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inc_q   <= '0;
      carry_q <= '0;
      for (int i = 0; i < NumCounters; i++) begin
        low_q[i]  <= '0;
        high_q[i] <= '0;
      end
    end else begin
      inc_q <= inc;
      for (int i = 0; i < NumCounters; i++) begin
        {carry_q[i], low_q[i]} <= {1'b0, low_q[i]} + {1'b0, inc_q[i]};
        high_q[i] <= high_q[i] + HalfW'(carry_q[i]);
      end
    end
  end

  // READ DECODE
  // Reading a low word keeps the high word of the same cycle and the carry
  // still owed to it, and every high-word address returns their sum. Path
  // counters read 0 until the path selector exists, but their low words
  // still load the holding register.
  logic [             15:0] class_offset;
  logic [       ClassW-1:0] rd_class;
  logic [              1:0] rd_kind;
  logic [             15:0] drop_offset;
  logic [ ReasonIndexW-1:0] rd_reason;
  logic [             15:0] event_offset;
  logic [  EventIndexW-1:0] rd_event;
  logic                     hit;
  logic                     rd_counter;
  logic [CounterIndexW-1:0] rd_index;
  logic [        HalfW-1:0] rd_low;
  logic [        HalfW-1:0] rd_high;
  logic                     rd_carry;
  logic [        DataW-1:0] hold_q;
  logic                     hold_carry_q;

  assign class_offset = rd_addr_i - RegCountBase;
  assign rd_class     = class_offset[CountClassShift+:ClassW];
  assign rd_kind      = class_offset[CountWordShift+:2];
  assign drop_offset  = rd_addr_i - RegDropBase;
  assign rd_reason    = drop_offset[CountWordShift+:ReasonIndexW];
  assign event_offset = rd_addr_i - RegEventBase;
  assign rd_event     = event_offset[CountWordShift+:EventIndexW];

  always_comb begin
    hit        = 1'b1;
    rd_counter = 1'b0;
    rd_index   = '0;
    if (rd_addr_i >= RegCountBase && rd_addr_i < ClassEnd) begin
      for (int c = 0; c < NumClasses; c++) begin
        if (rd_class == ClassW'(c)) begin
          rd_counter = 1'b1;
          rd_index   = CounterIndexW'(4 * c) + CounterIndexW'(rd_kind);
        end
      end
    end else if (rd_addr_i >= ReasonStart && rd_addr_i < ReasonEnd) begin
      for (int r = ReasonFirst; r <= ReasonLast; r++) begin
        if (rd_reason == ReasonIndexW'(r)) begin
          rd_counter = 1'b1;
          rd_index   = CounterIndexW'(ReasonBase + r - ReasonFirst);
        end
      end
    end else if (rd_addr_i >= RegEventBase && rd_addr_i < EventEnd) begin
      rd_counter = 1'b1;
      case (rd_event)
        EventGrants:   rd_index = CounterIndexW'(IndexGrants);
        EventWriteoff: rd_index = CounterIndexW'(IndexWriteoff);
        EventProbes:   rd_index = CounterIndexW'(IndexProbes);
        EventRxDrops:  rd_index = CounterIndexW'(IndexRxDrops);
        EventUnreach:  rd_index = CounterIndexW'(IndexUnreach);
        default:       rd_counter = 1'b0;
      endcase
    end else if (rd_addr_i >= RegPathBase && rd_addr_i < PathEnd) begin
      rd_counter = 1'b0;
    end else begin
      hit = 1'b0;
    end
  end

  assign rd_low  = rd_counter ? low_q[rd_index] : '0;
  assign rd_high = rd_counter ? high_q[rd_index] : '0;
  assign rd_carry = rd_counter && carry_q[rd_index];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q       <= '0;
      hold_carry_q <= 1'b0;
    end else if (rd_valid_i && hit && !rd_addr_i[2]) begin
      hold_q       <= rd_high;
      hold_carry_q <= rd_carry;
    end
  end

  assign rd_data_o = !hit ? '0 : rd_addr_i[2] ? hold_q + DataW'(hold_carry_q) : rd_low;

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
