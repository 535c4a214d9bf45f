`include "eb_assert.svh"

module eb_ram_1rw
  import eb_ram_pkg::*;
#(
    parameter  int unsigned Depth = 256,
    parameter  int unsigned Width = 64,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             req_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

  localparam bit TwoPort = 1'b0;

  if (Depth * Width <= FlopBits) begin : g_flops

    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end else begin
          rdata_q <= mem_q[addr_i];
        end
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

    logic [FullAddrW-1:0] addr_full;
    logic [MacroAddrW-1:0] macro_addr;
    logic [RowW-1:0] row;
    logic [PadW-1:0] wdata_pad;
    // verilator lint_off UNUSEDSIGNAL
    // pad columns, pad rows and words beyond Depth are never read back
    logic [PadW-1:0] rdata_row[2**RowW];
    // verilator lint_on UNUSEDSIGNAL

    assign addr_full  = FullAddrW'(addr_i);
    assign macro_addr = addr_full[MacroAddrW-1:0];
    assign wdata_pad  = PadW'(wdata_i);

    if (NumRows > 1) begin : g_row
      assign row = addr_full[FullAddrW-1:MacroAddrW];
    end else begin : g_one_row
      assign row = '0;
    end

    // read row select, none for a single row
    if (NumRows > 1) begin : g_row_mux
      logic [RowW-1:0] row_q;
      always_ff @(posedge clk_i) begin
        if (req_i && !we_i) begin
          row_q <= row;
        end
      end
      assign rdata_o = rdata_row[row_q][Width-1:0];
    end else begin : g_row_one
      assign rdata_o = rdata_row[0][Width-1:0];
    end

    for (genvar r = NumRows; r < 2 ** RowW; r++) begin : g_pad_rows
      assign rdata_row[r] = '0;
    end

    for (genvar r = 0; r < NumRows; r++) begin : g_rows
      logic ce;

      assign ce = req_i && (row == RowW'(r));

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
          Ram7_256x256: begin : g_m
            fakeram7_256x256 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          Ram7_64x256: begin : g_m
            fakeram7_64x256 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          Ram7_2048x39: begin : g_m
            fakeram7_2048x39 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          Ram7_256x32: begin : g_m
            fakeram7_256x32 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          Ram7_256x34: begin : g_m
            fakeram7_256x34 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          Ram7_128x64: begin : g_m
            fakeram7_128x64 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          Ram7_64x21: begin : g_m
            fakeram7_64x21 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          Ram7_64x25: begin : g_m
            fakeram7_64x25 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          Ram7_64x28: begin : g_m
            fakeram7_64x28 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          Ram_256x128: begin : g_m
            fakeram_256x128 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          Ram_256x64: begin : g_m
            fakeram_256x64 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          Ram_32x46: begin : g_m
            fakeram_32x46 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          Ram_512x8: begin : g_m
            fakeram_512x8 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          Ram_64x20: begin : g_m
            fakeram_64x20 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          default:
          begin : g_m
            fakeram_64x22 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
        endcase
      end
    end

    `EB_ASSERT_INIT(MacroPlan_A, NumCols > 0 && PadW >= Width && NumCols <= MaxCols)

  end

  `EB_ASSERT_CLK(AccessKnown_A, req_i |-> !$isunknown({we_i, addr_i}), clk_i, 1'b1)
  `EB_ASSERT_CLK(AddrRange_A, req_i |-> 32'(addr_i) < Depth, clk_i, 1'b1)

endmodule
