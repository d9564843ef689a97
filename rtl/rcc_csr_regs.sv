// Global, receive-side and per-class configuration registers with their range checks.
module rcc_csr_regs
  import rcc_pkg::*;
#(
    parameter rcc_cfg_t Cfg = RccCfgFull
) (
    input logic clk,
    input logic rst_n,

    // Register access. The write address is decoded when it is taken.
    input  logic        addr_take_i,
    input  logic [15:0] addr_next_i,
    input  logic        wr_valid_i,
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

  // WRITE ADDRESS DECODE
  // The address is decoded into one-hot selects in the cycle it is taken,
  // so the checks of the write cycle are parallel compares and not a chain
  // of address matches.
  localparam int unsigned NumGlb = 10;
  localparam int unsigned NumCls = 15;

  localparam int unsigned GlbMtu = 0;
  localparam int unsigned GlbUnreach = 1;
  localparam int unsigned GlbFlowletGap = 2;
  localparam int unsigned GlbEwmaShift = 3;
  localparam int unsigned GlbHysteresis = 4;
  localparam int unsigned GlbFailThresh = 5;
  localparam int unsigned GlbProbeIntvl = 6;
  localparam int unsigned GlbDlRate = 7;
  localparam int unsigned GlbDlBurst = 8;
  localparam int unsigned GlbGrantIntvl = 9;

  localparam int unsigned SelMode = 0;
  localparam int unsigned SelQuantum = 1;
  localparam int unsigned SelBdp = 2;
  localparam int unsigned SelMaxLag = 3;
  localparam int unsigned SelTargetDly = 4;
  localparam int unsigned SelMdShift = 5;
  localparam int unsigned SelAiRate = 6;
  localparam int unsigned SelAiWindow = 7;
  localparam int unsigned SelRateMin = 8;
  localparam int unsigned SelRateMax = 9;
  localparam int unsigned SelWindowMax = 10;
  localparam int unsigned SelRtoMin = 11;
  localparam int unsigned SelRtoMax = 12;
  localparam int unsigned SelGrantLimit = 13;
  localparam int unsigned SelGrantTmo = 14;

  localparam logic [NumGlb-1:0][15:0] GlbAddr = {
    RegGrantIntvl,
    RegDlBurst,
    RegDlRate,
    RegProbeIntvl,
    RegFailThresh,
    RegHysteresis,
    RegEwmaShift,
    RegFlowletGap,
    RegUnreach,
    RegMtu
  };

  localparam logic [NumCls-1:0][15:0] ClsAddr = {
    ClsGrantTmo,
    ClsGrantLimit,
    ClsRtoMax,
    ClsRtoMin,
    ClsWindowMax,
    ClsRateMax,
    ClsRateMin,
    ClsAiWindow,
    ClsAiRate,
    ClsMdShift,
    ClsTargetDly,
    ClsMaxLag,
    ClsBdp,
    ClsQuantum,
    ClsMode
  };

  logic [      15:0] next_class_offset;
  logic [      15:0] next_class_reg;
  logic              next_cls_hit;
  logic [NumGlb-1:0] glb_sel_q;
  logic [NumCls-1:0] cls_sel_q;
  logic [ClassW-1:0] wr_class_q;

  assign next_class_offset = addr_next_i - RegClassBase;
  assign next_class_reg    = next_class_offset & (ClassStride - 16'd1);
  assign next_cls_hit      = (addr_next_i >= RegClassBase) && (addr_next_i < ClassEnd);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      glb_sel_q  <= '0;
      cls_sel_q  <= '0;
      wr_class_q <= '0;
    end else if (addr_take_i) begin
      for (int k = 0; k < NumGlb; k++) begin
        glb_sel_q[k] <= addr_next_i == GlbAddr[k];
      end
      for (int k = 0; k < NumCls; k++) begin
        cls_sel_q[k] <= next_cls_hit && (next_class_reg == ClsAddr[k]);
      end
      wr_class_q <= next_class_offset[ClassShift+:ClassW];
    end
  end

  // WRITE CHECKS
  // A value outside the legal range or with a reserved bit set is refused.
  // Bounds that name another register (MTU, RATE_MIN and RATE_MAX, RTO_MIN
  // and RTO_MAX) use its value at the time of the write.
  logic [ DataW-1:0] wr_mtu;
  logic [ RateW-1:0] wr_rate_min;
  logic [ RateW-1:0] wr_rate_max;
  logic [StampW-1:0] wr_rto_min;
  logic [StampW-1:0] wr_rto_max;
  logic [NumGlb-1:0] glb_legal;
  logic [NumCls-1:0] cls_legal;
  logic [NumGlb-1:0] we_glb;
  logic [NumCls-1:0] we_cls;

  assign wr_mtu      = DataW'(glb_q.mtu);
  assign wr_rate_min = cls_q[wr_class_q].rate_min;
  assign wr_rate_max = cls_q[wr_class_q].rate_max;
  assign wr_rto_min  = cls_q[wr_class_q].rto_min;
  assign wr_rto_max  = cls_q[wr_class_q].rto_max;

  always_comb begin
    glb_legal                = '1;
    glb_legal[GlbMtu]        = in_range(wr_data_i, MtuMin, MtuMax);
    glb_legal[GlbUnreach]    = in_range(wr_data_i, CyclesMin, TimeBound);
    glb_legal[GlbFlowletGap] = in_range(wr_data_i, CyclesMin, TimeBound);
    glb_legal[GlbEwmaShift]  = in_range(wr_data_i, ShiftMin, ShiftMax);
    glb_legal[GlbHysteresis] = wr_data_i[DataW-1:HysteresisW] == '0;
    glb_legal[GlbFailThresh] = in_range(wr_data_i, CyclesMin, FailMax);
    glb_legal[GlbProbeIntvl] = in_range(wr_data_i, CyclesMin, TimeBound);
    glb_legal[GlbDlRate]     = wr_data_i >= RateLow;
    glb_legal[GlbDlBurst]    = in_range(wr_data_i, wr_mtu, BurstMax);

    cls_legal                = '1;
    cls_legal[SelMode]       = wr_data_i[DataW-1:ModeW+PolicyW] == '0;
    cls_legal[SelQuantum]    = in_range(wr_data_i, wr_mtu, QuantumMax);
    cls_legal[SelBdp]        = wr_data_i <= ByteBound;
    cls_legal[SelMaxLag]     = wr_data_i <= TimeBound;
    cls_legal[SelTargetDly]  = in_range(wr_data_i, CyclesMin, TargetDelayMax);
    cls_legal[SelMdShift]    = in_range(wr_data_i, ShiftMin, ShiftMax);
    cls_legal[SelAiWindow]   = wr_data_i <= AiWindowMax;
    cls_legal[SelRateMin]    = in_range(wr_data_i, RateLow, wr_rate_max);
    cls_legal[SelRateMax]    = wr_data_i >= wr_rate_min;
    cls_legal[SelWindowMax]  = in_range(wr_data_i, wr_mtu, ByteBound);
    cls_legal[SelRtoMin]     = in_range(wr_data_i, CyclesMin, wr_rto_max);
    cls_legal[SelRtoMax]     = in_range(wr_data_i, wr_rto_min, TimeBound);
    cls_legal[SelGrantLimit] = in_range(wr_data_i, wr_mtu, ByteBound);
    cls_legal[SelGrantTmo]   = in_range(wr_data_i, CyclesMin, TimeBound);
  end

  assign wr_refuse_o = |(glb_sel_q & ~glb_legal) || |(cls_sel_q & ~cls_legal);
  assign we_glb      = {NumGlb{wr_valid_i}} & glb_sel_q & glb_legal;
  assign we_cls      = {NumCls{wr_valid_i}} & cls_sel_q & cls_legal;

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
      if (we_glb[GlbMtu]) glb_q.mtu <= wr_data_i[LenW-1:0];
      if (we_glb[GlbUnreach]) glb_q.unreach_retry <= wr_data_i;
      if (we_glb[GlbFlowletGap]) glb_q.flowlet_gap <= wr_data_i;
      if (we_glb[GlbEwmaShift]) glb_q.ewma_shift <= wr_data_i[ShiftW-1:0];
      if (we_glb[GlbHysteresis]) glb_q.hysteresis <= wr_data_i[HysteresisW-1:0];
      if (we_glb[GlbFailThresh]) glb_q.fail_threshold <= wr_data_i[ShiftW-1:0];
      if (we_glb[GlbProbeIntvl]) glb_q.probe_interval <= wr_data_i;
      if (we_glb[GlbDlRate]) rx_q.downlink_rate <= wr_data_i;
      if (we_glb[GlbDlBurst]) rx_q.downlink_burst <= wr_data_i;
      if (we_glb[GlbGrantIntvl]) rx_q.grant_interval <= wr_data_i;

      if (we_cls[SelMode]) begin
        cls_q[wr_class_q].mode <= (wr_data_i[ModeW-1:0] == ModeClass) ? ClsReset.mode :
            wr_data_i[ModeW-1:0];
        cls_q[wr_class_q].policy <= (wr_data_i[ModeW+:PolicyW] == PolicyClass) ?
            ClsReset.policy : wr_data_i[ModeW+:PolicyW];
      end
      if (we_cls[SelQuantum]) cls_q[wr_class_q].quantum <= wr_data_i[QuantumW-1:0];
      if (we_cls[SelBdp]) cls_q[wr_class_q].bdp <= wr_data_i;
      if (we_cls[SelMaxLag]) cls_q[wr_class_q].max_lag <= wr_data_i;
      if (we_cls[SelTargetDly]) cls_q[wr_class_q].target_delay <= wr_data_i;
      if (we_cls[SelMdShift]) cls_q[wr_class_q].md_shift <= wr_data_i[ShiftW-1:0];
      if (we_cls[SelAiRate]) cls_q[wr_class_q].ai_rate <= wr_data_i;
      if (we_cls[SelAiWindow]) cls_q[wr_class_q].ai_window <= wr_data_i[AiWindowW-1:0];
      if (we_cls[SelRateMin]) cls_q[wr_class_q].rate_min <= wr_data_i;
      if (we_cls[SelRateMax]) cls_q[wr_class_q].rate_max <= wr_data_i;
      if (we_cls[SelWindowMax]) cls_q[wr_class_q].window_max <= wr_data_i;
      if (we_cls[SelRtoMin]) cls_q[wr_class_q].rto_min <= wr_data_i;
      if (we_cls[SelRtoMax]) cls_q[wr_class_q].rto_max <= wr_data_i;
      if (we_cls[SelGrantLimit]) rx_cls_q[wr_class_q].grant_limit <= wr_data_i;
      if (we_cls[SelGrantTmo]) rx_cls_q[wr_class_q].grant_timeout <= wr_data_i;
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
  assign unused_regs = ^{next_class_offset, rd_class_offset};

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
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({glb_sel_q, cls_sel_q}))
  else $error("rcc_csr_regs: address decoded twice");
`endif

endmodule
