// Single-port RAM with a two-cycle read, on ASAP7 macros or flops.
module rcc_ram_sp #(
    parameter int unsigned Depth = 1024,
    parameter int unsigned Width = 32
) (
    input  logic                     clk,
    input  logic                     req_i,
    input  logic                     we_i,
    input  logic [$clog2(Depth)-1:0] addr_i,
    input  logic [        Width-1:0] wdata_i,
    output logic [        Width-1:0] rdata_o
);

  localparam int unsigned AddrW = $clog2(Depth);
  localparam int unsigned FlopMaxBits = 4096;
  localparam bit UseMacro = (Depth * Width) > FlopMaxBits;

  // MACRO SHAPES
  // Area in um^2 includes the placement halo. Every macro is also charged a
  // fixed sum for its straps and pin access, so a few wide macros win over
  // many narrow ones of the same total area.
  localparam int unsigned NumShapes = 12;
  localparam int unsigned MacroOverhead = 600;

  function automatic int unsigned shape_depth(int unsigned shape);
    case (shape)
      0: return 2048;
      1: return 256;
      2: return 256;
      3: return 256;
      4: return 256;
      5: return 256;
      6: return 512;
      7: return 128;
      8: return 64;
      9: return 64;
      10: return 64;
      default: return 64;
    endcase
  endfunction

  function automatic int unsigned shape_width(int unsigned shape);
    case (shape)
      0: return 39;
      1: return 256;
      2: return 128;
      3: return 64;
      4: return 34;
      5: return 32;
      6: return 8;
      7: return 64;
      8: return 256;
      9: return 28;
      10: return 25;
      default: return 21;
    endcase
  endfunction

  function automatic int unsigned shape_area(int unsigned shape);
    case (shape)
      0: return 4151;
      1: return 3278;
      2: return 1823;
      3: return 953;
      4: return 595;
      5: return 569;
      6: return 376;
      7: return 530;
      8: return 1892;
      9: return 186;
      10: return 171;
      default: return 145;
    endcase
  endfunction

  function automatic int unsigned ceil_div(int unsigned num, int unsigned den);
    return (num + den - 1) / den;
  endfunction

  function automatic int unsigned pick_shape(int unsigned depth, int unsigned width);
    int unsigned best;
    int unsigned best_cost;
    int unsigned cost;
    best = 0;
    best_cost = 32'hFFFF_FFFF;
    for (int unsigned shape = 0; shape < NumShapes; shape++) begin
      cost = ceil_div(depth, shape_depth(shape)) * ceil_div(width, shape_width(shape)) *
          (shape_area(shape) + MacroOverhead);
      if (cost < best_cost) begin
        best = shape;
        best_cost = cost;
      end
    end
    return best;
  endfunction

  localparam int unsigned Shape = pick_shape(Depth, Width);
  localparam int unsigned MacroDepth = shape_depth(Shape);
  localparam int unsigned MacroWidth = shape_width(Shape);
  localparam int unsigned MacroAddrW = $clog2(MacroDepth);
  localparam int unsigned Rows = ceil_div(Depth, MacroDepth);
  localparam int unsigned Cols = ceil_div(Width, MacroWidth);
  localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned RowSlots = 1 << RowW;  // row reads padded to a power of two
  localparam int unsigned PadW = Cols * MacroWidth;

  if (Depth < 2) begin : g_depth_check
    $error("rcc_ram_sp: Depth %0d is below 2", Depth);
  end

  // READ PIPELINE
  // The macro or flop array takes the request in the cycle it is offered and
  // holds its read in its output register, so rdata_o loads one cycle later.
  logic             read;
  logic             read_q;
  logic [Width-1:0] array_rdata;  // valid the cycle after a read request

  assign read = req_i && !we_i;

  always_ff @(posedge clk) begin
    read_q <= read;
  end

  if (UseMacro) begin : g_macro
    logic [MacroAddrW-1:0] macro_addr;
    logic [      PadW-1:0] macro_wdata;
    logic [      RowW-1:0] row;
    logic [      RowW-1:0] row_q;
    logic [      PadW-1:0] row_rdata   [RowSlots];

    assign macro_addr  = MacroAddrW'(addr_i);
    assign macro_wdata = PadW'(wdata_i);

    if (Rows > 1) begin : g_rows
      assign row = RowW'(addr_i >> MacroAddrW);
    end else begin : g_one_row
      assign row = '0;
    end

    always_ff @(posedge clk) begin
      if (read) begin
        row_q <= row;
      end
    end

    assign array_rdata = row_rdata[row_q][Width-1:0];

    for (genvar r = Rows; r < RowSlots; r++) begin : g_row_pad
      assign row_rdata[r] = '0;
    end

    // Tiles
    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic row_ce;

      assign row_ce = req_i && (row == RowW'(r));

      for (genvar c = 0; c < Cols; c++) begin : g_col
        logic [MacroWidth-1:0] tile_wdata;
        logic [MacroWidth-1:0] tile_rdata;

        assign tile_wdata = macro_wdata[c*MacroWidth+:MacroWidth];
        assign row_rdata[r][c*MacroWidth+:MacroWidth] = tile_rdata;

        case (Shape)
          0: begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (row_ce),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          1: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (row_ce),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          2: begin : g_256x128
            fakeram_256x128 u_macro (
                .clk    (clk),
                .ce_in  (row_ce),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          3: begin : g_256x64
            fakeram_256x64 u_macro (
                .clk    (clk),
                .ce_in  (row_ce),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          4: begin : g_256x34
            fakeram7_256x34 u_macro (
                .clk    (clk),
                .ce_in  (row_ce),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          5: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (row_ce),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          6: begin : g_512x8
            fakeram_512x8 u_macro (
                .clk    (clk),
                .ce_in  (row_ce),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          7: begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (row_ce),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          8: begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk),
                .ce_in  (row_ce),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          9: begin : g_64x28
            fakeram7_64x28 u_macro (
                .clk    (clk),
                .ce_in  (row_ce),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          10: begin : g_64x25
            fakeram7_64x25 u_macro (
                .clk    (clk),
                .ce_in  (row_ce),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          default:
          begin : g_64x21
            fakeram7_64x21 u_macro (
                .clk    (clk),
                .ce_in  (row_ce),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
        endcase
      end
    end
  end else begin : g_flops
    logic [Width-1:0] mem[Depth];
    logic [Width-1:0] mem_rdata_q;

    always_ff @(posedge clk) begin
      if (req_i && we_i) begin
        mem[addr_i] <= wdata_i;
      end
      if (read) begin
        mem_rdata_q <= mem[addr_i];
      end
    end

    assign array_rdata = mem_rdata_q;
  end

  // READ DATA
  always_ff @(posedge clk) begin
    if (read_q) begin
      rdata_o <= array_rdata;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  if (Depth != (1 << AddrW)) begin : g_addr_check
    a_addr_range :
    assert property (@(posedge clk) req_i |-> (32'(addr_i) < Depth))
    else $error("rcc_ram_sp: address %0d beyond depth %0d", addr_i, Depth);
  end

  a_req_known :
  assert property (@(posedge clk) req_i |-> !$isunknown({we_i, addr_i}))
  else $error("rcc_ram_sp: request with unknown write enable or address");
`endif

endmodule
