// Level-0 place store: one record per flow, banked, with a write stage and write buffers.
module rcc_wheel_l0_place
  import rcc_pkg::*;
#(
    parameter rcc_cfg_t Cfg = RccCfgFull,
    parameter int unsigned FlowW = $clog2(Cfg.num_flows),
    parameter int unsigned Width = 32,
    parameter int unsigned Ports = 4,
    parameter int unsigned Banks = 8,
    parameter int unsigned BankW = $clog2(Banks),
    parameter int unsigned InitW = $clog2(Cfg.num_flows / Banks)
) (
    input logic clk,
    input logic rst_n,

    // Clears one row of every bank per cycle after reset
    input logic             init_i,
    input logic [InitW-1:0] init_row_i,

    // Writes, never refused
    input logic [Ports-1:0]            wr_valid_i,
    input logic [Ports-1:0][FlowW-1:0] wr_flow_i,
    input logic [Ports-1:0][Width-1:0] wr_data_i,

    // Holds the writers while a bank has a backlog
    output logic hold_o,

    // Banks that can take a read in the next cycle
    output logic [Banks-1:0] open_o,

    // One read per cycle, of a bank that was open in the cycle before
    input  logic             rd_valid_i,
    input  logic [FlowW-1:0] rd_flow_i,
    input  logic [BankW-1:0] rd_bank_i,
    output logic [Width-1:0] rd_data_o
);

  // PARAMETERS
  localparam int unsigned Rows = Cfg.num_flows / Banks;
  localparam int unsigned RowW = FlowW - BankW;
  // The writers are held from the cycle after a bank's count passes this,
  // when it holds at most HoldLevel + Ports writes. Three more cycles of
  // writes, at most one per port and cycle, are then in the writers'
  // pipelines and the write stage, and the bank drains in each of those
  // cycles, because it is not open for reads.
  localparam int unsigned HoldLevel = 3;
  localparam int unsigned WriteDepth = 16;
  localparam int unsigned WritePtrW = $clog2(WriteDepth);
  localparam int unsigned WriteCountW = $clog2(WriteDepth + 1);
  localparam int unsigned ReadDelay = RamLatency;
  // A bank is open for a read while it will hold at most this many
  // buffered writes, so a read only looks at the front of the buffer and
  // the write stage, and reads never keep a backlog from draining.
  localparam int unsigned ReadLevel = 1;

  if (HoldLevel + 4 * Ports - 3 > WriteDepth) begin : g_depth_check
    $error("rcc_wheel_l0_place: write buffers too shallow for the hold level");
  end

  function automatic logic [BankW-1:0] place_bank(logic [FlowW-1:0] flow);
    logic [BankW-1:0] fold;
    fold = '0;
    for (int i = 0; i < FlowW; i += BankW) fold = fold ^ BankW'(flow >> i);
    return fold;
  endfunction

  // WRITE STAGE
  // Writes are registered with their bank and enter the buffers a cycle
  // later. A read meets them here and takes the data of its flow.
  logic [Ports-1:0] stage_valid_q;
  logic [Ports-1:0][FlowW-1:0] stage_flow_q;
  logic [Ports-1:0][Width-1:0] stage_data_q;
  logic [Ports-1:0][BankW-1:0] stage_bank_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) stage_valid_q <= '0;
    else stage_valid_q <= wr_valid_i;
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < Ports; p++) begin
      stage_flow_q[p] <= wr_flow_i[p];
      stage_data_q[p] <= wr_data_i[p];
      stage_bank_q[p] <= place_bank(wr_flow_i[p]);
    end
  end

  // STATE
  logic [Banks-1:0][WriteDepth-1:0][FlowW-1:0] wbuf_flow_q;
  logic [Banks-1:0][WriteDepth-1:0][Width-1:0] wbuf_data_q;
  logic [Banks-1:0][WritePtrW-1:0] wbuf_front_q;
  logic [Banks-1:0][WritePtrW-1:0] wbuf_back_q;
  logic [Banks-1:0][WriteCountW-1:0] wbuf_count_q;
  logic [ReadDelay-1:0][BankW-1:0] read_bank_q;
  logic [ReadDelay-1:0] forward_q;
  logic [ReadDelay-1:0][Width-1:0] forward_data_q;
  logic hold_q;

  // RAMS
  logic [Banks-1:0] ram_req;
  logic [Banks-1:0] ram_we;
  logic [Banks-1:0][RowW-1:0] ram_addr;
  logic [Banks-1:0][Width-1:0] ram_wdata;
  logic [Banks-1:0][Width-1:0] ram_rdata;

  for (genvar k = 0; k < Banks; k++) begin : g_bank_ram
    rcc_ram_sp #(
        .Depth(Rows),
        .Width(Width)
    ) u_place_ram (
        .clk    (clk),
        .req_i  (ram_req[k]),
        .we_i   (ram_we[k]),
        .addr_i (ram_addr[k]),
        .wdata_i(ram_wdata[k]),
        .rdata_o(ram_rdata[k])
    );
  end

  // BUFFER ENTRY
  // Stage writes of one bank enter in port order. The entry of each port is
  // picked from its offset among the bank's writes and the decoded back
  // pointer, rather than by adding the two, to keep the select shallow.
  logic [Ports-1:0][Banks-1:0] stage_hit;
  logic [Ports-1:0][Banks-1:0][WritePtrW-1:0] write_offset;
  logic [Banks-1:0][WriteDepth-1:0] back_at;
  logic [Banks-1:0][WriteDepth-1:0][Ports-1:0] write_select;
  logic [Banks-1:0][WriteCountW-1:0] added;
  logic [Banks-1:0] drain;
  logic [Banks-1:0] reading;

  always_comb begin
    for (int k = 0; k < Banks; k++) begin
      added[k] = '0;
      for (int e = 0; e < WriteDepth; e++) back_at[k][e] = (wbuf_back_q[k] == WritePtrW'(e));
      for (int p = 0; p < Ports; p++) begin
        stage_hit[p][k] = stage_valid_q[p] && (stage_bank_q[p] == BankW'(k));
        write_offset[p][k] = WritePtrW'(added[k]);
        added[k] = added[k] + WriteCountW'(stage_hit[p][k]);
      end
      for (int e = 0; e < WriteDepth; e++) begin
        for (int p = 0; p < Ports; p++) begin
          write_select[k][e][p] = 1'b0;
          for (int j = 0; j <= p; j++) begin
            if (stage_hit[p][k] && (write_offset[p][k] == WritePtrW'(j))
                && back_at[k][(e + WriteDepth - j) % WriteDepth]) begin
              write_select[k][e][p] = 1'b1;
            end
          end
        end
      end
    end
  end

  // A bank drains one buffered write per cycle in which it is not read.
  always_comb begin
    for (int k = 0; k < Banks; k++) begin
      reading[k] = rd_valid_i && (rd_bank_i == BankW'(k));
      drain[k] = (wbuf_count_q[k] != '0) && !reading[k];
      ram_req[k] = drain[k] || reading[k] || init_i;
      ram_we[k] = drain[k] || init_i;
      ram_addr[k] = init_i ? RowW'(init_row_i)
                  : drain[k] ? wbuf_flow_q[k][wbuf_front_q[k]][FlowW-1:BankW]
                  : rd_flow_i[FlowW-1:BankW];
      ram_wdata[k] = init_i ? '0 : wbuf_data_q[k][wbuf_front_q[k]];
    end
  end

  // OPEN BANKS
  // A bank is open when its count of the next cycle is at most ReadLevel.
  // The test is split by a bound on the stage writes of the bank and made
  // on the count register, so that it waits for no sum. A bound holds when
  // no more than that many ports hit the bank.
  logic [Banks-1:0][WriteCountW-1:0] count_next;
  logic [Banks-1:0][ReadLevel:0] added_within;

  always_comb begin
    for (int k = 0; k < Banks; k++) begin
      count_next[k] = wbuf_count_q[k] + added[k] - WriteCountW'(drain[k]);
      for (int a = 0; a <= ReadLevel; a++) begin
        if (a == 0) begin
          added_within[k][a] = 1'b1;
          for (int p = 0; p < Ports; p++) begin
            if (stage_hit[p][k]) added_within[k][a] = 1'b0;
          end
        end else if (a == 1) begin
          added_within[k][a] = 1'b1;
          for (int p = 0; p < Ports; p++) begin
            for (int q = p + 1; q < Ports; q++) begin
              if (stage_hit[p][k] && stage_hit[q][k]) added_within[k][a] = 1'b0;
            end
          end
        end else begin
          added_within[k][a] = (32'(added[k]) <= a);
        end
      end
      open_o[k] = 1'b0;
      for (int a = 0; a <= ReadLevel; a++) begin
        logic fits;
        fits = reading[k] ? (32'(wbuf_count_q[k]) <= ReadLevel - a)
                          : (32'(wbuf_count_q[k]) <= ReadLevel - a + 1);
        if (added_within[k][a] && fits) open_o[k] = 1'b1;
      end
    end
  end

  // READ FORWARDING
  // An open bank holds at most its front write, and a write in the stage is
  // newer than any buffered one. Stage writes of one cycle are of distinct
  // flows.
  logic forward;
  logic [Width-1:0] forward_data;

  always_comb begin
    forward = (wbuf_count_q[rd_bank_i] != '0)
        && (wbuf_flow_q[rd_bank_i][wbuf_front_q[rd_bank_i]] == rd_flow_i);
    forward_data = wbuf_data_q[rd_bank_i][wbuf_front_q[rd_bank_i]];
    for (int p = 0; p < Ports; p++) begin
      if (stage_valid_q[p] && (stage_flow_q[p] == rd_flow_i)) begin
        forward = 1'b1;
        forward_data = stage_data_q[p];
      end
    end
  end

  // At most one port lands on an entry, so its data is taken by an and-or.
  logic [Banks-1:0][WriteDepth-1:0][FlowW-1:0] write_flow;
  logic [Banks-1:0][WriteDepth-1:0][Width-1:0] write_data;

  always_comb begin
    for (int k = 0; k < Banks; k++) begin
      for (int e = 0; e < WriteDepth; e++) begin
        write_flow[k][e] = '0;
        write_data[k][e] = '0;
        for (int p = 0; p < Ports; p++) begin
          write_flow[k][e] = write_flow[k][e] | (stage_flow_q[p] & {FlowW{write_select[k][e][p]}});
          write_data[k][e] = write_data[k][e] | (stage_data_q[p] & {Width{write_select[k][e][p]}});
        end
      end
    end
  end

  assign rd_data_o = forward_q[ReadDelay-1] ? forward_data_q[ReadDelay-1]
                                             : ram_rdata[read_bank_q[ReadDelay-1]];
  assign hold_o = hold_q;

  // SEQUENTIAL STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wbuf_front_q <= '0;
      wbuf_back_q <= '0;
      wbuf_count_q <= '0;
      hold_q <= 1'b0;
    end else begin
      logic hold;
      hold = 1'b0;
      for (int k = 0; k < Banks; k++) begin
        if (drain[k]) wbuf_front_q[k] <= wbuf_front_q[k] + 1'b1;
        wbuf_back_q[k]  <= wbuf_back_q[k] + WritePtrW'(added[k]);
        wbuf_count_q[k] <= count_next[k];
        if (count_next[k] > WriteCountW'(HoldLevel)) hold = 1'b1;
      end
      hold_q <= hold;
    end
  end

  always_ff @(posedge clk) begin
    read_bank_q[0] <= rd_bank_i;
    forward_q[0] <= forward;
    forward_data_q[0] <= forward_data;
    for (int j = 1; j < ReadDelay; j++) begin
      read_bank_q[j] <= read_bank_q[j-1];
      forward_q[j] <= forward_q[j-1];
      forward_data_q[j] <= forward_data_q[j-1];
    end
    for (int k = 0; k < Banks; k++) begin
      for (int e = 0; e < WriteDepth; e++) begin
        if (write_select[k][e] != '0) begin
          wbuf_flow_q[k][e] <= write_flow[k][e];
          wbuf_data_q[k][e] <= write_data[k][e];
        end
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [Banks-1:0] open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) open_q <= '0;
    else open_q <= open_o;
  end

  for (genvar k = 0; k < Banks; k++) begin : g_bank_checks
    property wbuf_room_p;
      @(posedge clk) disable iff (!rst_n)
        (32'(wbuf_count_q[k]) + 32'(added[k]) - 32'(drain[k])) <= WriteDepth;
    endproperty
    assert property (wbuf_room_p)
    else $error("rcc_wheel_l0_place: write buffer %0d overflow", k);

    property wbuf_back_p;
      @(posedge clk) disable iff (!rst_n)
        wbuf_back_q[k] == WritePtrW'(wbuf_front_q[k] + WritePtrW'(wbuf_count_q[k]));
    endproperty
    assert property (wbuf_back_p)
    else $error("rcc_wheel_l0_place: write buffer %0d back pointer off its count", k);
  end

  property init_quiet_p;
    @(posedge clk) disable iff (!rst_n) init_i |-> !rd_valid_i && (wr_valid_i == '0);
  endproperty
  assert property (init_quiet_p)
  else $error("rcc_wheel_l0_place: access while the store is cleared");

  property read_open_p;
    @(posedge clk) disable iff (!rst_n)
      rd_valid_i |-> open_q[rd_bank_i] && (32'(wbuf_count_q[rd_bank_i]) <= ReadLevel);
  endproperty
  assert property (read_open_p)
  else $error("rcc_wheel_l0_place: read of bank %0d that was not open", rd_bank_i);

  property read_bank_p;
    @(posedge clk) disable iff (!rst_n) rd_valid_i |-> (rd_bank_i == place_bank(
        rd_flow_i
    ));
  endproperty
  assert property (read_bank_p)
  else $error("rcc_wheel_l0_place: read of flow %0d from another bank", rd_flow_i);

  // Two writes of one flow in a cycle would land in port order, which no
  // writer relies on and the read forwarding does not handle.
  for (genvar p = 0; p < Ports; p++) begin : g_port_checks
    for (genvar q = p + 1; q < Ports; q++) begin : g_pair
      property distinct_p;
        @(posedge clk) disable iff (!rst_n)
          wr_valid_i[p] && wr_valid_i[q] |-> (wr_flow_i[p] != wr_flow_i[q]);
      endproperty
      assert property (distinct_p)
      else $error("rcc_wheel_l0_place: one flow written twice in a cycle");
    end
  end
`endif

endmodule
