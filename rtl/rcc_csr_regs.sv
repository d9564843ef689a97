// Global, receive-side and per-class configuration registers with their range checks.
module rcc_csr_regs
  import rcc_pkg::*;
#(
    parameter rcc_cfg_t Cfg = RccCfgFull
) (
    input logic clk,
    input logic rst_n,

    // Register access
    input  logic        wr_valid_i,
    input  logic [15:0] wr_addr_i,
    input  logic [31:0] wr_data_i,
    output logic        wr_refuse_o,
    input  logic [15:0] rd_addr_i,
    output logic [31:0] rd_data_o,

    // Settings
    output rcc_glb_cfg_t                        glb_cfg_o,
    output rcc_cls_cfg_t    [NumClassesMax-1:0] cls_cfg_o,
    output rcc_rx_cfg_t                         rx_cfg_o,
    output rcc_rx_cls_cfg_t [NumClassesMax-1:0] rx_cls_cfg_o
);

  // CONSTANTS
  localparam int unsigned DataW = 32;
  localparam int unsigned NumClasses = Cfg.num_classes;
  localparam int unsigned ClassShift = 6;  // ClassStride
  localparam int unsigned HysteresisW = 20;
  localparam int unsigned ShiftW = 4;
  localparam int unsigned AiWindowW = 16;
  localparam int unsigned QuantumW = 16;

  localparam logic [15:0] ClassEnd = RegClassBase + 16'(NumClasses << ClassShift);

  // Legal ranges
  localparam logic [DataW-1:0] TimeBound = DataW'(1) << (Cfg.stamp_w - 2);
  localparam logic [DataW-1:0] ByteBound = 32'h4000_0000;  // 2^30 bytes
  localparam logic [DataW-1:0] BurstMax = 32'h0010_0000;  // 2^20 bytes
  localparam logic [DataW-1:0] MtuMin = 32'd64;
  localparam logic [DataW-1:0] MtuMax = 32'd9216;
  localparam logic [DataW-1:0] ShiftMin = 32'd1;
  localparam logic [DataW-1:0] ShiftMax = 32'd8;
  localparam logic [DataW-1:0] FailMax = 32'd15;
  localparam logic [DataW-1:0] RateLow = 32'd256;  // 2^-16 bytes per cycle
  localparam logic [DataW-1:0] QuantumMax = 32'd65535;
  localparam logic [DataW-1:0] AiWindowMax = 32'd65535;
  localparam logic [DataW-1:0] TargetDelayMax = 32'h00FF_FFFF;
  localparam logic [DataW-1:0] CyclesMin = 32'd1;

  // Reset values
  localparam logic [DataW-1:0] RtoMaxNominal = 32'd4500000;
  localparam logic [DataW-1:0] RtoMaxReset = (RtoMaxNominal > TimeBound) ? TimeBound :
      RtoMaxNominal;

  localparam rcc_glb_cfg_t GlbReset = '{
      probe_interval: StampW'(4500),
      hysteresis: HysteresisW'(16),
      fail_threshold: ShiftW'(3),
      ewma_shift: ShiftW'(3),
      flowlet_gap: StampW'(2048),
      unreach_retry: StampW'(4096),
      mtu: LenW'(4096)
  };

  localparam rcc_rx_cfg_t RxReset = '{
      grant_interval: 32'h0001_2735,
      downlink_burst: 32'd8192,
      downlink_rate: RateW'(32'hDE00_0000)
  };

  localparam rcc_cls_cfg_t ClsReset = '{
      rto_max: StampW'(RtoMaxReset),
      rto_min: StampW'(45000),
      window_max: OffsetW'(2097152),
      rate_max: RateW'(32'hDE00_0000),
      rate_min: RateW'(32'h0001_0000),
      ai_window: AiWindowW'(64),
      ai_rate: RateW'(32'h0001_0000),
      md_shift: ShiftW'(2),
      target_delay: StampW'(6750),
      max_lag: StampW'(65536),
      bdp: OffsetW'(1048576),
      quantum: QuantumW'(4096),
      policy: PolicyFixed,
      mode: ModePull
  };

  localparam rcc_rx_cls_cfg_t RxClsReset = '{
      grant_timeout: StampW'(90000),
      grant_limit: OffsetW'(1048576)
  };

  // Every reset value of a time register must lie below the time bound
  if (Cfg.stamp_w < 19 || Cfg.stamp_w > StampW) begin : g_bad_stamp
    $error("rcc_csr_regs: stamp_w out of range");
  end

  if (NumClasses < 1 || NumClasses > NumClassesMax) begin : g_bad_classes
    $error("rcc_csr_regs: num_classes out of range");
  end

  function automatic logic in_range(logic [DataW-1:0] value, logic [DataW-1:0] low,
                                    logic [DataW-1:0] high);
    return (value >= low) && (value <= high);
  endfunction

  // REGISTER STATE
  rcc_glb_cfg_t                        glb_q;
  rcc_rx_cfg_t                         rx_q;
  rcc_cls_cfg_t    [NumClassesMax-1:0] cls_q;
  rcc_rx_cls_cfg_t [NumClassesMax-1:0] rx_cls_q;

  // WRITE DECODE
  // A value outside the legal range or with a reserved bit set is refused.
  // Bounds that name another register (MTU, RATE_MIN and RATE_MAX, RTO_MIN
  // and RTO_MAX) use its value at the time of the write.
  logic            [             15:0] wr_class_offset;
  logic            [             15:0] wr_class_reg;
  logic            [       ClassW-1:0] wr_class;
  logic            [        DataW-1:0] wr_mtu;
  logic            [        RateW-1:0] wr_rate_min;
  logic            [        RateW-1:0] wr_rate_max;
  logic            [       StampW-1:0] wr_rto_min;
  logic            [       StampW-1:0] wr_rto_max;
  logic                                glb_hit;
  logic                                glb_legal;
  logic                                cls_hit;
  logic                                cls_known;
  logic                                cls_legal;
  logic                                we_glb;
  logic                                we_cls;

  assign wr_class_offset = wr_addr_i - RegClassBase;
  assign wr_class_reg    = wr_class_offset & (ClassStride - 16'd1);
  assign wr_class        = wr_class_offset[ClassShift+:ClassW];
  assign wr_mtu          = DataW'(glb_q.mtu);
  assign wr_rate_min     = cls_q[wr_class].rate_min;
  assign wr_rate_max     = cls_q[wr_class].rate_max;
  assign wr_rto_min      = cls_q[wr_class].rto_min;
  assign wr_rto_max      = cls_q[wr_class].rto_max;

  // Global registers
  always_comb begin
    glb_hit   = 1'b1;
    glb_legal = 1'b1;
    case (wr_addr_i)
      RegMtu:        glb_legal = in_range(wr_data_i, MtuMin, MtuMax);
      RegUnreach:    glb_legal = in_range(wr_data_i, CyclesMin, TimeBound);
      RegFlowletGap: glb_legal = in_range(wr_data_i, CyclesMin, TimeBound);
      RegEwmaShift:  glb_legal = in_range(wr_data_i, ShiftMin, ShiftMax);
      RegHysteresis: glb_legal = (wr_data_i[DataW-1:HysteresisW] == '0);
      RegFailThresh: glb_legal = in_range(wr_data_i, CyclesMin, FailMax);
      RegProbeIntvl: glb_legal = in_range(wr_data_i, CyclesMin, TimeBound);
      RegDlRate:     glb_legal = (wr_data_i >= RateLow);
      RegDlBurst:    glb_legal = in_range(wr_data_i, wr_mtu, BurstMax);
      RegGrantIntvl: glb_legal = 1'b1;
      default:       glb_hit = 1'b0;
    endcase
  end

  // Class registers
  always_comb begin
    cls_hit   = (wr_addr_i >= RegClassBase) && (wr_addr_i < ClassEnd);
    cls_known = 1'b1;
    cls_legal = 1'b1;
    case (wr_class_reg)
      ClsMode:       cls_legal = (wr_data_i[DataW-1:ModeW+PolicyW] == '0);
      ClsQuantum:    cls_legal = in_range(wr_data_i, wr_mtu, QuantumMax);
      ClsBdp:        cls_legal = (wr_data_i <= ByteBound);
      ClsMaxLag:     cls_legal = (wr_data_i <= TimeBound);
      ClsTargetDly:  cls_legal = in_range(wr_data_i, CyclesMin, TargetDelayMax);
      ClsMdShift:    cls_legal = in_range(wr_data_i, ShiftMin, ShiftMax);
      ClsAiRate:     cls_legal = 1'b1;
      ClsAiWindow:   cls_legal = (wr_data_i <= AiWindowMax);
      ClsRateMin:    cls_legal = in_range(wr_data_i, RateLow, wr_rate_max);
      ClsRateMax:    cls_legal = (wr_data_i >= wr_rate_min);
      ClsWindowMax:  cls_legal = in_range(wr_data_i, wr_mtu, ByteBound);
      ClsRtoMin:     cls_legal = in_range(wr_data_i, CyclesMin, wr_rto_max);
      ClsRtoMax:     cls_legal = in_range(wr_data_i, wr_rto_min, TimeBound);
      ClsGrantLimit: cls_legal = in_range(wr_data_i, wr_mtu, ByteBound);
      ClsGrantTmo:   cls_legal = in_range(wr_data_i, CyclesMin, TimeBound);
      default:       cls_known = 1'b0;
    endcase
  end

  assign wr_refuse_o = (glb_hit && !glb_legal) || (cls_hit && cls_known && !cls_legal);
  assign we_glb      = wr_valid_i && glb_hit && glb_legal;
  assign we_cls      = wr_valid_i && cls_hit && cls_known && cls_legal;

  // REGISTER UPDATE
  // A class default of ModeClass or PolicyClass has no meaning, so a 0 in
  // either MODE field stores the reset value of that field.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      glb_q <= GlbReset;
      rx_q  <= RxReset;
      for (int c = 0; c < NumClassesMax; c++) begin
        cls_q[c]    <= ClsReset;
        rx_cls_q[c] <= RxClsReset;
      end
    end else begin
      if (we_glb) begin
        case (wr_addr_i)
          RegMtu:        glb_q.mtu <= wr_data_i[LenW-1:0];
          RegUnreach:    glb_q.unreach_retry <= wr_data_i;
          RegFlowletGap: glb_q.flowlet_gap <= wr_data_i;
          RegEwmaShift:  glb_q.ewma_shift <= wr_data_i[ShiftW-1:0];
          RegHysteresis: glb_q.hysteresis <= wr_data_i[HysteresisW-1:0];
          RegFailThresh: glb_q.fail_threshold <= wr_data_i[ShiftW-1:0];
          RegProbeIntvl: glb_q.probe_interval <= wr_data_i;
          RegDlRate:     rx_q.downlink_rate <= wr_data_i;
          RegDlBurst:    rx_q.downlink_burst <= wr_data_i;
          RegGrantIntvl: rx_q.grant_interval <= wr_data_i;
          default:       ;
        endcase
      end

      if (we_cls) begin
        case (wr_class_reg)
          ClsMode: begin
            cls_q[wr_class].mode <= (wr_data_i[ModeW-1:0] == ModeClass) ? ClsReset.mode :
                wr_data_i[ModeW-1:0];
            cls_q[wr_class].policy <= (wr_data_i[ModeW+:PolicyW] == PolicyClass) ?
                ClsReset.policy : wr_data_i[ModeW+:PolicyW];
          end
          ClsQuantum:    cls_q[wr_class].quantum <= wr_data_i[QuantumW-1:0];
          ClsBdp:        cls_q[wr_class].bdp <= wr_data_i;
          ClsMaxLag:     cls_q[wr_class].max_lag <= wr_data_i;
          ClsTargetDly:  cls_q[wr_class].target_delay <= wr_data_i;
          ClsMdShift:    cls_q[wr_class].md_shift <= wr_data_i[ShiftW-1:0];
          ClsAiRate:     cls_q[wr_class].ai_rate <= wr_data_i;
          ClsAiWindow:   cls_q[wr_class].ai_window <= wr_data_i[AiWindowW-1:0];
          ClsRateMin:    cls_q[wr_class].rate_min <= wr_data_i;
          ClsRateMax:    cls_q[wr_class].rate_max <= wr_data_i;
          ClsWindowMax:  cls_q[wr_class].window_max <= wr_data_i;
          ClsRtoMin:     cls_q[wr_class].rto_min <= wr_data_i;
          ClsRtoMax:     cls_q[wr_class].rto_max <= wr_data_i;
          ClsGrantLimit: rx_cls_q[wr_class].grant_limit <= wr_data_i;
          ClsGrantTmo:   rx_cls_q[wr_class].grant_timeout <= wr_data_i;
          default:       ;
        endcase
      end
    end
  end

  assign glb_cfg_o    = glb_q;
  assign cls_cfg_o    = cls_q;
  assign rx_cfg_o     = rx_q;
  assign rx_cls_cfg_o = rx_cls_q;

  // READ DECODE
  // Addresses outside this block read 0, so the caller ORs the blocks.
  logic            [      15:0] rd_class_offset;
  logic            [      15:0] rd_class_reg;
  logic            [ClassW-1:0] rd_class;
  logic                         rd_cls_hit;
  rcc_cls_cfg_t                 rd_cls;
  rcc_rx_cls_cfg_t              rd_rx_cls;

  assign rd_class_offset = rd_addr_i - RegClassBase;
  assign rd_class_reg    = rd_class_offset & (ClassStride - 16'd1);
  assign rd_class        = rd_class_offset[ClassShift+:ClassW];
  assign rd_cls_hit      = (rd_addr_i >= RegClassBase) && (rd_addr_i < ClassEnd);
  assign rd_cls          = cls_q[rd_class];
  assign rd_rx_cls       = rx_cls_q[rd_class];

  always_comb begin
    rd_data_o = '0;
    case (rd_addr_i)
      RegMtu:        rd_data_o = DataW'(glb_q.mtu);
      RegUnreach:    rd_data_o = glb_q.unreach_retry;
      RegFlowletGap: rd_data_o = glb_q.flowlet_gap;
      RegEwmaShift:  rd_data_o = DataW'(glb_q.ewma_shift);
      RegHysteresis: rd_data_o = DataW'(glb_q.hysteresis);
      RegFailThresh: rd_data_o = DataW'(glb_q.fail_threshold);
      RegProbeIntvl: rd_data_o = glb_q.probe_interval;
      RegDlRate:     rd_data_o = rx_q.downlink_rate;
      RegDlBurst:    rd_data_o = rx_q.downlink_burst;
      RegGrantIntvl: rd_data_o = rx_q.grant_interval;
      default: begin
        if (rd_cls_hit) begin
          case (rd_class_reg)
            ClsMode:       rd_data_o = DataW'({rd_cls.policy, rd_cls.mode});
            ClsQuantum:    rd_data_o = DataW'(rd_cls.quantum);
            ClsBdp:        rd_data_o = rd_cls.bdp;
            ClsMaxLag:     rd_data_o = rd_cls.max_lag;
            ClsTargetDly:  rd_data_o = rd_cls.target_delay;
            ClsMdShift:    rd_data_o = DataW'(rd_cls.md_shift);
            ClsAiRate:     rd_data_o = rd_cls.ai_rate;
            ClsAiWindow:   rd_data_o = DataW'(rd_cls.ai_window);
            ClsRateMin:    rd_data_o = rd_cls.rate_min;
            ClsRateMax:    rd_data_o = rd_cls.rate_max;
            ClsWindowMax:  rd_data_o = rd_cls.window_max;
            ClsRtoMin:     rd_data_o = rd_cls.rto_min;
            ClsRtoMax:     rd_data_o = rd_cls.rto_max;
            ClsGrantLimit: rd_data_o = rd_rx_cls.grant_limit;
            ClsGrantTmo:   rd_data_o = rd_rx_cls.grant_timeout;
            default:       rd_data_o = '0;
          endcase
        end
      end
    endcase
  end

  logic unused_regs;
  assign unused_regs = ^{wr_class_offset, rd_class_offset};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_mtu_range :
  assert property (@(posedge clk) disable iff (!rst_n) in_range(DataW'(glb_q.mtu), MtuMin, MtuMax))
  else $error("rcc_csr_regs: MTU out of range");

  for (genvar c = 0; c < NumClassesMax; c++) begin : g_cls_assert
    a_rate_order :
    assert property (@(posedge clk) disable iff (!rst_n) cls_q[c].rate_min <= cls_q[c].rate_max)
    else $error("rcc_csr_regs: RATE_MIN above RATE_MAX");

    a_rto_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        (cls_q[c].rto_min != '0) && (cls_q[c].rto_min <= cls_q[c].rto_max) &&
        (cls_q[c].rto_max <= TimeBound))
    else $error("rcc_csr_regs: RTO bounds out of order");

    a_mode_set :
    assert property (@(posedge clk) disable iff (!rst_n)
        (cls_q[c].mode != ModeClass) && (cls_q[c].policy != PolicyClass))
    else $error("rcc_csr_regs: class default left at ModeClass or PolicyClass");
  end

  a_one_block :
  assert property (@(posedge clk) disable iff (!rst_n) !(glb_hit && cls_hit))
  else $error("rcc_csr_regs: address decoded twice");
`endif

endmodule
