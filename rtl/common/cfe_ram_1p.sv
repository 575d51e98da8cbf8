// One-port RAM wrapper with a registered read and no reset of its contents.
module cfe_ram_1p #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 64
) (
    input  logic                     clk_i,
    input  logic                     en_i,
    input  logic                     we_i,
    input  logic [$clog2(Depth)-1:0] addr_i,
    input  logic [        Width-1:0] wdata_i,
    output logic [        Width-1:0] rdata_o
);

`ifdef SYNTHESIS
  localparam int unsigned AddrW = $clog2(Depth);
  localparam int unsigned MaxFlopBits = 4096;

  // MACRO SHAPES
  // Cost is the footprint with its 2 um halo plus a fixed 400 um2 per macro
  // for power straps and pin access, which keeps wide arrays off the 64-deep
  // slivers.
  localparam int unsigned Ram256x256 = 0;
  localparam int unsigned Ram64x256 = 1;
  localparam int unsigned Ram128x64 = 2;
  localparam int unsigned Ram2048x39 = 3;
  localparam int unsigned Ram256x32 = 4;
  localparam int unsigned Ram256x34 = 5;
  localparam int unsigned Ram64x21 = 6;
  localparam int unsigned Ram64x25 = 7;
  localparam int unsigned Ram64x28 = 8;
  localparam int unsigned NumShapes = Ram64x28 + 1;

  function automatic int unsigned shape_depth(int unsigned shape);
    case (shape)
      Ram256x256: return 256;
      Ram64x256: return 64;
      Ram128x64: return 128;
      Ram2048x39: return 2048;
      Ram256x32: return 256;
      Ram256x34: return 256;
      Ram64x21: return 64;
      Ram64x25: return 64;
      default: return 64;
    endcase
  endfunction

  function automatic int unsigned shape_width(int unsigned shape);
    case (shape)
      Ram256x256: return 256;
      Ram64x256: return 256;
      Ram128x64: return 64;
      Ram2048x39: return 39;
      Ram256x32: return 32;
      Ram256x34: return 34;
      Ram64x21: return 21;
      Ram64x25: return 25;
      default: return 28;
    endcase
  endfunction

  function automatic int unsigned shape_cost(int unsigned shape);
    case (shape)
      Ram256x256: return 3678;
      Ram64x256: return 2292;
      Ram128x64: return 930;
      Ram2048x39: return 4551;
      Ram256x32: return 969;
      Ram256x34: return 995;
      Ram64x21: return 545;
      Ram64x25: return 571;
      default: return 586;
    endcase
  endfunction

  function automatic int unsigned tile_count(int unsigned shape);
    return ((Depth + shape_depth(shape) - 1) / shape_depth(shape)) *
        ((Width + shape_width(shape) - 1) / shape_width(shape));
  endfunction

  function automatic int unsigned best_shape();
    int unsigned best = 0;
    for (int unsigned shape = 1; shape < NumShapes; shape++) begin
      if (tile_count(shape) * shape_cost(shape) < tile_count(best) * shape_cost(best)) begin
        best = shape;
      end
    end
    return best;
  endfunction

  localparam int unsigned Shape = best_shape();
  localparam bit UseMacro = Depth * Width > MaxFlopBits;
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (UseMacro) begin : g_macro
`ifdef SYNTHESIS
    // TILING
    localparam int unsigned MacroDepth = shape_depth(Shape);
    localparam int unsigned MacroWidth = shape_width(Shape);
    localparam int unsigned MacroAddrW = $clog2(MacroDepth);
    localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Cols = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned RowW = Rows > 1 ? $clog2(Rows) : 1;

    logic [Cols*MacroWidth-1:0]                      wdata_pad;
    // The pad bits of the last column are never read.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [Cols*MacroWidth-1:0]                      read_word;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [           Rows-1:0][Cols*MacroWidth-1:0] row_rdata;
    logic [     MacroAddrW-1:0]                      macro_addr;
    logic [           RowW-1:0]                      row;
    logic [           RowW-1:0]                      row_q;

    assign wdata_pad = (Cols * MacroWidth)'(wdata_i);

    // Depth below one macro pads the address with zeros.
    if (AddrW >= MacroAddrW) begin : g_addr_split
      assign macro_addr = addr_i[MacroAddrW-1:0];
      if (Rows > 1) begin : g_row
        assign row = addr_i[AddrW-1:MacroAddrW];
      end else begin : g_single_row
        assign row = '0;
      end
    end else begin : g_addr_pad
      assign macro_addr = MacroAddrW'(addr_i);
      assign row = '0;
    end

    // The read row is kept until the next read, so the output holds through
    // writes and idle cycles like the behavioural model.
    always_ff @(posedge clk_i) begin
      if (en_i && !we_i) begin
        row_q <= row;
      end
    end

    assign read_word = row_rdata[row_q];
    assign rdata_o   = read_word[Width-1:0];

    for (genvar r = 0; r < Rows; r++) begin : g_row_tile
      logic row_en;
      assign row_en = en_i && (row == RowW'(r));

      for (genvar c = 0; c < Cols; c++) begin : g_col_tile
        logic [MacroWidth-1:0] tile_wdata;
        logic [MacroWidth-1:0] tile_rdata;

        assign tile_wdata = wdata_pad[c*MacroWidth+:MacroWidth];
        assign row_rdata[r][c*MacroWidth+:MacroWidth] = tile_rdata;

        if (Shape == Ram256x256) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk_i),
              .ce_in  (row_en),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (Shape == Ram64x256) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk_i),
              .ce_in  (row_en),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (Shape == Ram128x64) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk_i),
              .ce_in  (row_en),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (Shape == Ram2048x39) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk_i),
              .ce_in  (row_en),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (Shape == Ram256x32) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk_i),
              .ce_in  (row_en),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (Shape == Ram256x34) begin : g_256x34
          fakeram7_256x34 u_macro (
              .clk    (clk_i),
              .ce_in  (row_en),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (Shape == Ram64x21) begin : g_64x21
          fakeram7_64x21 u_macro (
              .clk    (clk_i),
              .ce_in  (row_en),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (Shape == Ram64x25) begin : g_64x25
          fakeram7_64x25 u_macro (
              .clk    (clk_i),
              .ce_in  (row_en),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else begin : g_64x28
          fakeram7_64x28 u_macro (
              .clk    (clk_i),
              .ce_in  (row_en),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end
      end
    end
`endif
  end else begin : g_flops
    // STORAGE
    logic [Width-1:0] mem_q[Depth];

    always_ff @(posedge clk_i) begin
      if (en_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end else begin
          rdata_o <= mem_q[addr_i];
        end
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial assert (Depth >= 2);
`endif

endmodule
