`include "eb_assert.svh"

module eb_ram_1rw #(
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

  localparam int unsigned FlopBits = 4096;
  localparam int unsigned MaxCols = 32;

  // macro catalogue
  typedef enum int unsigned {
    Ram7_256x256,
    Ram7_64x256,
    Ram7_2048x39,
    Ram7_256x32,
    Ram7_256x34,
    Ram7_128x64,
    Ram7_64x21,
    Ram7_64x25,
    Ram7_64x28,
    Ram_256x128,
    Ram_256x64,
    Ram_32x46,
    Ram_512x8,
    Ram_64x20,
    Ram_64x22,
    NumMacros
  } macro_e;

  function automatic int unsigned macro_depth(int unsigned m);
    case (m)
      Ram7_256x256, Ram7_256x32, Ram7_256x34, Ram_256x128, Ram_256x64: return 256;
      Ram7_2048x39: return 2048;
      Ram7_128x64: return 128;
      Ram_32x46: return 32;
      Ram_512x8: return 512;
      default: return 64;
    endcase
  endfunction

  function automatic int unsigned macro_width(int unsigned m);
    case (m)
      Ram7_256x256, Ram7_64x256: return 256;
      Ram7_2048x39: return 39;
      Ram7_256x32: return 32;
      Ram7_256x34: return 34;
      Ram7_128x64, Ram_256x64: return 64;
      Ram7_64x21: return 21;
      Ram7_64x25: return 25;
      Ram7_64x28: return 28;
      Ram_256x128: return 128;
      Ram_32x46: return 46;
      Ram_512x8: return 8;
      Ram_64x20: return 20;
      default: return 22;
    endcase
  endfunction

  // footprint in units of 10 nm, from the macro abstracts
  function automatic longint unsigned macro_cost(int unsigned m);
    longint unsigned x;
    longint unsigned y;
    case (m)
      Ram7_256x256: begin
        x = 3325;
        y = 8400;
      end
      Ram7_64x256: begin
        x = 3325;
        y = 4680;
      end
      Ram7_2048x39: begin
        x = 2033;
        y = 16660;
      end
      Ram7_256x32: begin
        x = 836;
        y = 4200;
      end
      Ram7_256x34: begin
        x = 893;
        y = 4200;
      end
      Ram7_128x64: begin
        x = 1672;
        y = 2160;
      end
      Ram7_64x21: begin
        x = 551;
        y = 1120;
      end
      Ram7_64x25: begin
        x = 1311;
        y = 600;
      end
      Ram7_64x28: begin
        x = 1463;
        y = 600;
      end
      Ram_256x128: begin
        x = 1672;
        y = 8400;
      end
      Ram_256x64: begin
        x = 1672;
        y = 4200;
      end
      Ram_32x46: begin
        x = 608;
        y = 1120;
      end
      Ram_512x8: begin
        x = 418;
        y = 4200;
      end
      Ram_64x20: begin
        x = 532;
        y = 1120;
      end
      default: begin
        x = 589;
        y = 1120;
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

    localparam int unsigned MacroDepth = plan_depth();
    localparam int unsigned MacroAddrW = $clog2(MacroDepth);
    localparam int unsigned NumRows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned NumCols = num_cols(MacroDepth);
    localparam int unsigned PadW = col_offset(MacroDepth, NumCols);
    localparam int unsigned RowW = (NumRows > 1) ? $clog2(NumRows) : 1;
    localparam int unsigned FullAddrW = (NumRows > 1) ? MacroAddrW + RowW : MacroAddrW;

    logic [FullAddrW-1:0] addr_full;
    logic [MacroAddrW-1:0] macro_addr;
    logic [RowW-1:0] row;
    logic [RowW-1:0] row_q;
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

    // read row select
    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        row_q <= row;
      end
    end

    assign rdata_o = rdata_row[row_q][Width-1:0];

    for (genvar r = NumRows; r < 2 ** RowW; r++) begin : g_pad_rows
      assign rdata_row[r] = '0;
    end

    for (genvar r = 0; r < NumRows; r++) begin : g_rows
      logic ce;

      assign ce = req_i && (row == RowW'(r));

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
