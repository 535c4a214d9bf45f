`include "eb_assert.svh"

// atomic operations of the i/o head, bound in the i/o unit build
module eb_cover_io
  import eb_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input logic [      4:0] state_i,
    input logic [AtopW-1:0] atop_i,
    input logic [      2:0] size_i
);

  // head states as eb_io_head numbers them
  localparam logic [4:0] HCalc = 5'd7;
  localparam logic [4:0] HShCalc = 5'd16;

  logic calc;
  logic store;

  assign calc  = (state_i == HCalc) || (state_i == HShCalc);
  assign store = calc && (atop_i[5:4] == 2'b01);

  `EB_COVER(AtomicStore_C, store)
  `EB_COVER(AtomicStoreAdd_C, calc && (atop_i == 6'b010000))
  `EB_COVER(AtomicStoreClr_C, calc && (atop_i == 6'b010001))
  `EB_COVER(AtomicStoreEor_C, calc && (atop_i == 6'b010010))
  `EB_COVER(AtomicStoreSet_C, calc && (atop_i == 6'b010011))
  `EB_COVER(AtomicStoreSmax_C, calc && (atop_i == 6'b010100))
  `EB_COVER(AtomicStoreSmin_C, calc && (atop_i == 6'b010101))
  `EB_COVER(AtomicStoreUmax_C, calc && (atop_i == 6'b010110))
  `EB_COVER(AtomicStoreUmin_C, calc && (atop_i == 6'b010111))
  `EB_COVER(AtomicSwap_C, calc && (atop_i == 6'b110000))
  `EB_COVER(AtomicCompare_C, calc && (atop_i == 6'b110001))
  `EB_COVER(AtomicCompareShared_C, (state_i == HShCalc) && (atop_i == 6'b110001))
  `EB_COVER(AtomicWord_C, calc && (atop_i != '0) && (size_i == 3'd2))
  `EB_COVER(AtomicDouble_C, calc && (atop_i != '0) && (size_i == 3'd3))

endmodule

bind eb_io eb_cover_io u_cover_io (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .state_i(u_head.state_q),
    .atop_i (u_head.atop_q),
    .size_i (u_head.size_q)
);
