`include "eb_assert.svh"

module eb_ram_1r1w
  import eb_ram_pkg::*;
#(
    parameter  int unsigned Depth = 32,
    parameter  int unsigned Width = 64,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [Width-1:0] wdata_i,
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [Width-1:0] rdata_o
);

  localparam bit TwoPort = 1'b1;

  if (Depth * Width <= FlopBits) begin : g_flops

    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_q <= mem_q[raddr_i];
      end
    end

    assign rdata_o = rdata_q;

  end else begin : g_macros

    localparam int unsigned MacroDepth = plan_depth(TwoPort, Depth, Width);
    localparam int unsigned MacroAddrW = $clog2(MacroDepth);
    localparam int unsigned NumRows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned NumCols = num_cols(TwoPort, Width, MacroDepth);
    localparam int unsigned PadW = col_offset(TwoPort, Width, MacroDepth, NumCols);
    localparam int unsigned RowW = (NumRows > 1) ? $clog2(NumRows) : 1;
    localparam int unsigned FullAddrW = (NumRows > 1) ? MacroAddrW + RowW : MacroAddrW;

    logic [FullAddrW-1:0] waddr_full;
    logic [FullAddrW-1:0] raddr_full;
    logic [MacroAddrW-1:0] macro_waddr;
    logic [MacroAddrW-1:0] macro_raddr;
    logic [RowW-1:0] wrow;
    logic [RowW-1:0] rrow;
    logic [PadW-1:0] wdata_pad;
    // verilator lint_off UNUSEDSIGNAL
    // pad columns, pad rows and words beyond Depth are never read back
    logic [PadW-1:0] rdata_row[2**RowW];
    // verilator lint_on UNUSEDSIGNAL

    assign waddr_full  = FullAddrW'(waddr_i);
    assign raddr_full  = FullAddrW'(raddr_i);
    assign macro_waddr = waddr_full[MacroAddrW-1:0];
    assign macro_raddr = raddr_full[MacroAddrW-1:0];
    assign wdata_pad   = PadW'(wdata_i);

    if (NumRows > 1) begin : g_row
      assign wrow = waddr_full[FullAddrW-1:MacroAddrW];
      assign rrow = raddr_full[FullAddrW-1:MacroAddrW];
    end else begin : g_one_row
      assign wrow = '0;
      assign rrow = '0;
    end

    // read row select, none for a single row
    if (NumRows > 1) begin : g_row_mux
      logic [RowW-1:0] rrow_q;
      always_ff @(posedge clk_i) begin
        if (re_i) begin
          rrow_q <= rrow;
        end
      end
      assign rdata_o = rdata_row[rrow_q][Width-1:0];
    end else begin : g_row_one
      assign rdata_o = rdata_row[0][Width-1:0];
    end

    for (genvar r = NumRows; r < 2 ** RowW; r++) begin : g_pad_rows
      assign rdata_row[r] = '0;
    end

    for (genvar r = 0; r < NumRows; r++) begin : g_rows
      logic wen;
      logic ren;

      assign wen = we_i && (wrow == RowW'(r));
      assign ren = re_i && (rrow == RowW'(r));

      for (genvar c = 0; c < NumCols; c++) begin : g_cols
        localparam plan_t Plan = col_plan(TwoPort, Width, MacroDepth);
        localparam int unsigned Macro = 32'(Plan[c]);
        localparam int unsigned Offset = col_offset(TwoPort, Width, MacroDepth, c);
        localparam int unsigned MacroW = macro_width(Macro);

        logic [MacroW-1:0] wd;
        logic [MacroW-1:0] rd;

        assign wd = wdata_pad[Offset+:MacroW];
        assign rdata_row[r][Offset+:MacroW] = rd;

        case (Macro)
          Regfile_128x64: begin : g_m
            fakeregfile_128x64 u_macro (
                .rclk     (clk_i),
                .ren_in   (ren),
                .raddr_in (macro_raddr),
                .rdata_out(rd),
                .wclk     (clk_i),
                .wen_in   (wen),
                .waddr_in (macro_waddr),
                .wdata_in (wd),
                .wmask_in ({MacroW{1'b1}})
            );
          end
          Regfile_64x64: begin : g_m
            fakeregfile_64x64 u_macro (
                .rclk     (clk_i),
                .ren_in   (ren),
                .raddr_in (macro_raddr),
                .rdata_out(rd),
                .wclk     (clk_i),
                .wen_in   (wen),
                .waddr_in (macro_waddr),
                .wdata_in (wd),
                .wmask_in ({MacroW{1'b1}})
            );
          end
          default:
          begin : g_m
            fakeregfile_32x46 u_macro (
                .rclk     (clk_i),
                .ren_in   (ren),
                .raddr_in (macro_raddr),
                .rdata_out(rd),
                .wclk     (clk_i),
                .wen_in   (wen),
                .waddr_in (macro_waddr),
                .wdata_in (wd),
                .wmask_in ({MacroW{1'b1}})
            );
          end
        endcase
      end
    end

    `EB_ASSERT_INIT(MacroPlan_A, NumCols > 0 && PadW >= Width && NumCols <= MaxCols)

  end

  `EB_ASSERT_CLK(WriteKnown_A, we_i |-> !$isunknown(waddr_i), clk_i, 1'b1)
  `EB_ASSERT_CLK(ReadKnown_A, re_i |-> !$isunknown(raddr_i), clk_i, 1'b1)
  `EB_ASSERT_CLK(WriteRange_A, we_i |-> 32'(waddr_i) < Depth, clk_i, 1'b1)
  `EB_ASSERT_CLK(ReadRange_A, re_i |-> 32'(raddr_i) < Depth, clk_i, 1'b1)

endmodule
