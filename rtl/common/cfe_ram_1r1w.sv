// Two-port RAM wrapper, one read and one write port, registered read, contents not reset.
module cfe_ram_1r1w #(
    parameter int unsigned Depth      = 64,
    parameter int unsigned Width      = 64,
    parameter bit          WriteFirst = 1'b0
) (
    input  logic                     clk_i,
    input  logic                     re_i,
    input  logic [$clog2(Depth)-1:0] raddr_i,
    output logic [        Width-1:0] rdata_o,
    input  logic                     we_i,
    input  logic [$clog2(Depth)-1:0] waddr_i,
    input  logic [        Width-1:0] wdata_i
);

  logic [Width-1:0] array_rdata;

`ifdef SYNTHESIS
  localparam int unsigned AddrW = $clog2(Depth);
  localparam cfe_ram_pkg::shape_table_t Shapes = cfe_ram_pkg::rf_table();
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
    logic [     MacroAddrW-1:0]                      macro_raddr;
    logic [     MacroAddrW-1:0]                      macro_waddr;
    logic [           RowW-1:0]                      read_row;
    logic [           RowW-1:0]                      write_row;
    logic [           RowW-1:0]                      read_row_q;

    assign wdata_pad = (Cols * MacroWidth)'(wdata_i);

    if (AddrW >= MacroAddrW) begin : g_addr_split
      assign macro_raddr = raddr_i[MacroAddrW-1:0];
      assign macro_waddr = waddr_i[MacroAddrW-1:0];
      if (Rows > 1) begin : g_row
        assign read_row  = raddr_i[AddrW-1:MacroAddrW];
        assign write_row = waddr_i[AddrW-1:MacroAddrW];
      end else begin : g_single_row
        assign read_row  = '0;
        assign write_row = '0;
      end
    end else begin : g_addr_pad
      assign macro_raddr = MacroAddrW'(raddr_i);
      assign macro_waddr = MacroAddrW'(waddr_i);
      assign read_row    = '0;
      assign write_row   = '0;
    end

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        read_row_q <= read_row;
      end
    end

    assign read_word   = row_rdata[read_row_q];
    assign array_rdata = read_word[Width-1:0];

    for (genvar r = 0; r < Rows; r++) begin : g_row_tile
      logic row_re;
      logic row_we;
      assign row_re = re_i && (read_row == RowW'(r));
      assign row_we = we_i && (write_row == RowW'(r));

      for (genvar c = 0; c < Cols; c++) begin : g_col_tile
        logic [MacroWidth-1:0] tile_wdata;
        logic [MacroWidth-1:0] tile_rdata;

        assign tile_wdata = wdata_pad[c*MacroWidth+:MacroWidth];
        assign row_rdata[r][c*MacroWidth+:MacroWidth] = tile_rdata;

        if (Shape == cfe_ram_pkg::Rf128x64) begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk_i),
              .ren_in   (row_re),
              .raddr_in (macro_raddr),
              .rdata_out(tile_rdata),
              .wclk     (clk_i),
              .wen_in   (row_we),
              .waddr_in (macro_waddr),
              .wdata_in (tile_wdata),
              .wmask_in ('1)
          );
        end else if (Shape == cfe_ram_pkg::Rf64x64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk_i),
              .ren_in   (row_re),
              .raddr_in (macro_raddr),
              .rdata_out(tile_rdata),
              .wclk     (clk_i),
              .wen_in   (row_we),
              .waddr_in (macro_waddr),
              .wdata_in (tile_wdata),
              .wmask_in ('1)
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk_i),
              .ren_in   (row_re),
              .raddr_in (macro_raddr),
              .rdata_out(tile_rdata),
              .wclk     (clk_i),
              .wen_in   (row_we),
              .waddr_in (macro_waddr),
              .wdata_in (tile_wdata),
              .wmask_in ('1)
          );
        end
      end
    end
`endif
  end else begin : g_flops
    // STORAGE
    // A read of the address written in the same cycle returns the old contents.
    logic [Width-1:0] mem_q[Depth];

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
      if (re_i) begin
        array_rdata <= mem_q[raddr_i];
      end
    end
  end

  // WRITE-FIRST BYPASS
  // The array returns the old contents on a read of the row written in the same
  // cycle. With WriteFirst set, the written word is kept and returned instead.
  // The copy loads on every write under a read, because the address compare
  // comes too late to enable the whole word.
  if (WriteFirst) begin : g_write_first
    logic             bypass_q;
    logic [Width-1:0] wdata_q;

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        bypass_q <= we_i && (waddr_i == raddr_i);
      end
      if (re_i && we_i) begin
        wdata_q <= wdata_i;
      end
    end

    assign rdata_o = bypass_q ? wdata_q : array_rdata;
  end else begin : g_read_first
    assign rdata_o = array_rdata;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial assert (Depth >= 2);
`endif

endmodule
