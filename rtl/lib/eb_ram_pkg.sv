package eb_ram_pkg;

  localparam int unsigned FlopBits = 4096;
  localparam int unsigned MaxCols = 32;

  // macro catalogue, single-port macros first, then the 1r1w register files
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
    Regfile_128x64,
    Regfile_64x64,
    Regfile_32x46,
    NumMacros
  } macro_e;

  // macro of every column, NumMacros past the last one
  typedef logic [MaxCols-1:0][7:0] plan_t;

  function automatic bit macro_two_port(int unsigned m);
    return m >= Regfile_128x64;
  endfunction

  function automatic int unsigned macro_depth(int unsigned m);
    case (m)
      Ram7_256x256, Ram7_256x32, Ram7_256x34, Ram_256x128, Ram_256x64: return 256;
      Ram7_2048x39: return 2048;
      Ram7_128x64, Regfile_128x64: return 128;
      Ram_32x46, Regfile_32x46: return 32;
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
      Ram7_128x64, Ram_256x64, Regfile_128x64, Regfile_64x64: return 64;
      Ram7_64x21: return 21;
      Ram7_64x25: return 25;
      Ram7_64x28: return 28;
      Ram_256x128: return 128;
      Ram_32x46, Regfile_32x46: return 46;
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
      Ram_64x22: begin
        x = 589;
        y = 1120;
      end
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
  function automatic int unsigned next_macro(bit two_port, int unsigned depth, int unsigned rest);
    int unsigned fit;
    int unsigned covering;
    fit = NumMacros;
    covering = NumMacros;
    for (int unsigned m = 0; m < NumMacros; m++) begin
      if (macro_two_port(m) == two_port && macro_depth(m) == depth) begin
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

  function automatic plan_t col_plan(bit two_port, int unsigned width, int unsigned depth);
    plan_t plan;
    int unsigned rest;
    int unsigned m;
    rest = width;
    for (int unsigned c = 0; c < MaxCols; c++) begin
      m = (rest > 0) ? next_macro(two_port, depth, rest) : NumMacros;
      rest = (m == NumMacros || macro_width(m) >= rest) ? 0 : rest - macro_width(m);
      plan[c] = 8'(m);
    end
    return plan;
  endfunction

  function automatic int unsigned num_cols(bit two_port, int unsigned width, int unsigned depth);
    plan_t plan;
    int unsigned n;
    plan = col_plan(two_port, width, depth);
    n = 0;
    for (int unsigned c = 0; c < MaxCols; c++) begin
      if (plan[c] != 8'(NumMacros)) begin
        n = c + 1;
      end
    end
    return n;
  endfunction

  function automatic longint unsigned plan_cost(bit two_port, int unsigned words,
                                                int unsigned width, int unsigned depth);
    plan_t plan;
    longint unsigned cost;
    int unsigned rows;
    plan = col_plan(two_port, width, depth);
    cost = 0;
    rows = (words + depth - 1) / depth;
    for (int unsigned c = 0; c < MaxCols; c++) begin
      if (plan[c] != 8'(NumMacros)) begin
        cost += macro_cost(32'(plan[c]));
      end
    end
    return cost * 64'(rows);
  endfunction

  // the cheapest depth that holds the array in one row, else the cheapest of all
  function automatic int unsigned plan_depth(bit two_port, int unsigned words, int unsigned width);
    int unsigned best;
    int unsigned best_tall;
    best = 0;
    best_tall = 0;
    for (int unsigned m = 0; m < NumMacros; m++) begin
      if (macro_two_port(m) == two_port) begin
        if (best == 0 || plan_cost(
                two_port, words, width, macro_depth(m)
            ) < plan_cost(
                two_port, words, width, best
            )) begin
          best = macro_depth(m);
        end
        if (macro_depth(
                m
            ) >= words && (best_tall == 0 || plan_cost(
                two_port, words, width, macro_depth(m)
            ) < plan_cost(
                two_port, words, width, best_tall
            ))) begin
          best_tall = macro_depth(m);
        end
      end
    end
    return (best_tall != 0) ? best_tall : best;
  endfunction

  function automatic int unsigned col_offset(bit two_port, int unsigned width, int unsigned depth,
                                             int unsigned col);
    plan_t plan;
    int unsigned offset;
    plan   = col_plan(two_port, width, depth);
    offset = 0;
    for (int unsigned c = 0; c < MaxCols; c++) begin
      if (c < col) begin
        offset += macro_width(32'(plan[c]));
      end
    end
    return offset;
  endfunction

endpackage
