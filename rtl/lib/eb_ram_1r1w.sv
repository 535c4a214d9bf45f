`include "eb_assert.svh"

module eb_ram_1r1w #(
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

  localparam int unsigned FlopBits = 4096;
  localparam int unsigned MaxCols = 32;

  // macro catalogue
  typedef enum int unsigned {
    Regfile_128x64,
    Regfile_64x64,
    Regfile_32x46,
    NumMacros
  } macro_e;

  function automatic int unsigned macro_depth(int unsigned m);
    case (m)
      Regfile_128x64: return 128;
      Regfile_64x64: return 64;
      default: return 32;
    endcase
  endfunction

  function automatic int unsigned macro_width(int unsigned m);
    case (m)
      Regfile_128x64, Regfile_64x64: return 64;
      default: return 46;
    endcase
  endfunction

  // footprint in units of 10 nm, from the macro abstracts
  function automatic longint unsigned macro_cost(int unsigned m);
    longint unsigned x;
    longint unsigned y;
    case (m)
      Regfile_128x64: begin
        x = 836;
        y = 3360;
      end
      Regfile_64x64: begin
        x = 836;
        y = 2800;
      end
      default: begin
        x = 608;
        y = 1680;
      end
    endcase
    // a 2 um placement halo on every side counts as macro area
    return (x + 400) * (y + 400);
  endfunction

  // widest macro of the depth that fits the rest, else the narrowest that covers it
  function automatic int unsigned next_macro(int unsigned depth, int unsigned rest);
    int unsigned fit;
    int unsigned covering;
    fit = NumMacros;
    covering = NumMacros;
    for (int unsigned m = 0; m < NumMacros; m++) begin
      if (macro_depth(m) == depth) begin
        if (macro_width(m) <= rest && (fit == NumMacros || macro_width(m) > macro_width(fit))) begin
          fit = m;
        end
        if (macro_width(
                m
            ) >= rest && (covering == NumMacros || macro_width(
                m
            ) < macro_width(
                covering
            ))) begin
          covering = m;
        end
      end
    end
    return (fit != NumMacros) ? fit : covering;
  endfunction

  // macro of every column, NumMacros past the last one
  typedef logic [MaxCols-1:0][7:0] plan_t;

  function automatic plan_t col_plan(int unsigned depth);
    plan_t plan;
    int unsigned rest;
    int unsigned m;
    rest = Width;
    for (int unsigned c = 0; c < MaxCols; c++) begin
      m = (rest > 0) ? next_macro(depth, rest) : NumMacros;
      rest = (m == NumMacros || macro_width(m) >= rest) ? 0 : rest - macro_width(m);
      plan[c] = 8'(m);
    end
    return plan;
  endfunction

  function automatic int unsigned num_cols(int unsigned depth);
    plan_t plan;
    int unsigned n;
    plan = col_plan(depth);
    n = 0;
    for (int unsigned c = 0; c < MaxCols; c++) begin
      if (plan[c] != 8'(NumMacros)) begin
        n = c + 1;
      end
    end
    return n;
  endfunction

  function automatic longint unsigned plan_cost(int unsigned depth);
    plan_t plan;
    longint unsigned cost;
    int unsigned rows;
    plan = col_plan(depth);
    cost = 0;
    rows = (Depth + depth - 1) / depth;
    for (int unsigned c = 0; c < MaxCols; c++) begin
      if (plan[c] != 8'(NumMacros)) begin
        cost += macro_cost(32'(plan[c]));
      end
    end
    return cost * 64'(rows);
  endfunction

  // the cheapest depth that holds the array in one row, else the cheapest of all
  function automatic int unsigned plan_depth();
    int unsigned best;
    int unsigned best_tall;
    best = 0;
    best_tall = 0;
    for (int unsigned m = 0; m < NumMacros; m++) begin
      if (best == 0 || plan_cost(macro_depth(m)) < plan_cost(best)) begin
        best = macro_depth(m);
      end
      if (macro_depth(
              m
          ) >= Depth && (best_tall == 0 || plan_cost(
              macro_depth(m)
          ) < plan_cost(
              best_tall
          ))) begin
        best_tall = macro_depth(m);
      end
    end
    return (best_tall != 0) ? best_tall : best;
  endfunction

  function automatic int unsigned col_offset(int unsigned depth, int unsigned col);
    plan_t plan;
    int unsigned offset;
    plan   = col_plan(depth);
    offset = 0;
    for (int unsigned c = 0; c < MaxCols; c++) begin
      if (c < col) begin
        offset += macro_width(32'(plan[c]));
      end
    end
    return offset;
  endfunction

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

    localparam int unsigned MacroDepth = plan_depth();
    localparam int unsigned MacroAddrW = $clog2(MacroDepth);
    localparam int unsigned NumRows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned NumCols = num_cols(MacroDepth);
    localparam int unsigned PadW = col_offset(MacroDepth, NumCols);
    localparam int unsigned RowW = (NumRows > 1) ? $clog2(NumRows) : 1;
    localparam int unsigned FullAddrW = (NumRows > 1) ? MacroAddrW + RowW : MacroAddrW;

    logic [FullAddrW-1:0] waddr_full;
    logic [FullAddrW-1:0] raddr_full;
    logic [MacroAddrW-1:0] macro_waddr;
    logic [MacroAddrW-1:0] macro_raddr;
    logic [RowW-1:0] wrow;
    logic [RowW-1:0] rrow;
    logic [RowW-1:0] rrow_q;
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

    // read row select
    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rrow_q <= rrow;
      end
    end

    assign rdata_o = rdata_row[rrow_q][Width-1:0];

    for (genvar r = NumRows; r < 2 ** RowW; r++) begin : g_pad_rows
      assign rdata_row[r] = '0;
    end

    for (genvar r = 0; r < NumRows; r++) begin : g_rows
      logic wen;
      logic ren;

      assign wen = we_i && (wrow == RowW'(r));
      assign ren = re_i && (rrow == RowW'(r));

      for (genvar c = 0; c < NumCols; c++) begin : g_cols
        localparam plan_t Plan = col_plan(MacroDepth);
        localparam int unsigned Macro = 32'(Plan[c]);
        localparam int unsigned Offset = col_offset(MacroDepth, c);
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
