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
  localparam cfe_ram_pkg::shape_table_t Shapes = cfe_ram_pkg::ram_table();
  localparam int unsigned Shape = cfe_ram_pkg::best_shape(Shapes, Depth, Width);
  localparam bit UseMacro = cfe_ram_pkg::use_macro(Depth, Width);
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (UseMacro) begin : g_macro
`ifdef SYNTHESIS
    // TILING
    localparam int unsigned MacroDepth = cfe_ram_pkg::shape_depth(Shapes, Shape);
    localparam int unsigned MacroWidth = cfe_ram_pkg::shape_width(Shapes, Shape);
    localparam int unsigned MacroAddrW = $clog2(MacroDepth);
    localparam int unsigned Rows = cfe_ram_pkg::tile_rows(Depth, MacroDepth);
    localparam int unsigned Cols = cfe_ram_pkg::tile_cols(Width, MacroWidth);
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

        if (Shape == cfe_ram_pkg::Ram256x256) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk_i),
              .ce_in  (row_en),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (Shape == cfe_ram_pkg::Ram64x256) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk_i),
              .ce_in  (row_en),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (Shape == cfe_ram_pkg::Ram128x64) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk_i),
              .ce_in  (row_en),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (Shape == cfe_ram_pkg::Ram2048x39) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk_i),
              .ce_in  (row_en),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (Shape == cfe_ram_pkg::Ram256x32) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk_i),
              .ce_in  (row_en),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (Shape == cfe_ram_pkg::Ram256x34) begin : g_256x34
          fakeram7_256x34 u_macro (
              .clk    (clk_i),
              .ce_in  (row_en),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (Shape == cfe_ram_pkg::Ram64x21) begin : g_64x21
          fakeram7_64x21 u_macro (
              .clk    (clk_i),
              .ce_in  (row_en),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (Shape == cfe_ram_pkg::Ram64x25) begin : g_64x25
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
