// SRPT bucket lists of the grant scheduler, one FIFO list per class and bucket.
module rcc_grant_buckets
  import rcc_pkg::*;
#(
    parameter int unsigned NumFlows = 16384,
    parameter int unsigned NumBuckets = 32,
    localparam int unsigned FlowW = $clog2(NumFlows),
    localparam int unsigned BucketW = $clog2(NumBuckets)
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    // Push of a flow at the tail, or pop of the head, never both
    input  logic                                  push_i,
    input  logic                                  pop_i,
    input  logic [       ClassW-1:0]              cls_i,
    input  logic [      BucketW-1:0]              bucket_i,
    input  logic [        FlowW-1:0]              flow_i,
    // Best bucket of each class and its head
    output logic [NumClassesMax-1:0]              class_any_o,
    output logic [NumClassesMax-1:0][BucketW-1:0] class_best_o,
    output logic [NumClassesMax-1:0][  FlowW-1:0] class_head_o,
    // The head of a popped list is current from this cycle
    output logic                                  pop_done_o,
    output logic [       ClassW-1:0]              pop_done_cls_o
);

  // STATE
  logic [NumClassesMax-1:0][NumBuckets-1:0]            nonempty_q;
  logic [NumClassesMax-1:0][NumBuckets-1:0][FlowW-1:0] head_q;
  logic [NumClassesMax-1:0][NumBuckets-1:0][FlowW-1:0] tail_q;

  // LINK RAM
  // An append writes the old tail's next pointer. A pop reads the head's,
  // which becomes the new head two cycles later.
  logic                                                append;
  logic                                                pop_last;
  logic                                                link_req;
  logic                                                link_we;
  logic [        FlowW-1:0]                            link_addr;
  logic [        FlowW-1:0]                            link_rdata;
  logic                                                p1_pop_q;
  logic                                                p2_pop_q;
  logic                                                p3_pop_q;
  logic                                                p1_next_q;
  logic                                                p2_next_q;
  logic [       ClassW-1:0]                            p1_cls_q;
  logic [       ClassW-1:0]                            p2_cls_q;
  logic [       ClassW-1:0]                            p3_cls_q;
  logic [      BucketW-1:0]                            p1_bucket_q;
  logic [      BucketW-1:0]                            p2_bucket_q;

  assign append   = push_i && nonempty_q[cls_i][bucket_i];
  assign pop_last = tail_q[cls_i][bucket_i] == flow_i;

  always_comb begin
    link_req  = append || (pop_i && !pop_last);
    link_we   = append;
    link_addr = append ? tail_q[cls_i][bucket_i] : flow_i;
  end

  rcc_ram_sp #(
      .Depth(NumFlows),
      .Width(FlowW)
  ) u_link_ram (
      .clk    (clk),
      .req_i  (link_req),
      .we_i   (link_we),
      .addr_i (link_addr),
      .wdata_i(flow_i),
      .rdata_o(link_rdata)
  );

  // LIST UPDATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nonempty_q <= '0;
      p1_pop_q   <= 1'b0;
      p2_pop_q   <= 1'b0;
      p3_pop_q   <= 1'b0;
      p1_next_q  <= 1'b0;
      p2_next_q  <= 1'b0;
    end else begin
      p1_pop_q  <= pop_i;
      p2_pop_q  <= p1_pop_q;
      p3_pop_q  <= p2_pop_q;
      p1_next_q <= pop_i && !pop_last;
      p2_next_q <= p1_next_q;
      if (pop_i && pop_last) nonempty_q[cls_i][bucket_i] <= 1'b0;
      if (push_i) nonempty_q[cls_i][bucket_i] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    p1_cls_q    <= cls_i;
    p2_cls_q    <= p1_cls_q;
    p3_cls_q    <= p2_cls_q;
    p1_bucket_q <= bucket_i;
    p2_bucket_q <= p1_bucket_q;
    if (push_i) begin
      tail_q[cls_i][bucket_i] <= flow_i;
      if (!nonempty_q[cls_i][bucket_i]) begin
        head_q[cls_i][bucket_i] <= flow_i;
      end
    end
    if (p2_next_q) head_q[p2_cls_q][p2_bucket_q] <= link_rdata;
  end

  assign pop_done_o     = p3_pop_q;
  assign pop_done_cls_o = p3_cls_q;

  // BEST BUCKET
  always_comb begin
    for (int c = 0; c < NumClassesMax; c++) begin
      class_any_o[c]  = (nonempty_q[c] != '0);
      class_best_o[c] = '0;
      for (int k = NumBuckets - 1; k >= 0; k--) begin
        if (nonempty_q[c][k]) class_best_o[c] = BucketW'(k);
      end
      class_head_o[c] = head_q[c][class_best_o[c]];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_push_or_pop :
  assert property (@(posedge clk) disable iff (!rst_n) !(push_i && pop_i))
  else $error("rcc_grant_buckets: push and pop in one cycle");

  a_pop_is_head :
  assert property (@(posedge clk) disable iff (!rst_n) pop_i |->
                   nonempty_q[cls_i][bucket_i] && head_q[cls_i][bucket_i] == flow_i)
  else $error("rcc_grant_buckets: popped node is not the bucket head");

  // A second pop of one list must wait for the head that the first one reads.
  a_pop_after_head :
  assert property (@(posedge clk) disable iff (!rst_n) pop_i && (p1_next_q || p2_next_q) |->
                   !(p1_next_q && p1_cls_q == cls_i && p1_bucket_q == bucket_i) &&
                   !(p2_next_q && p2_cls_q == cls_i && p2_bucket_q == bucket_i))
  else $error("rcc_grant_buckets: pop before the list head was updated");
`endif

endmodule
