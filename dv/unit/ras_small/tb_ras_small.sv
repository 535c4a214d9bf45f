`timescale 1ns / 1ps

module tb_ras_small;

  tb_ras u_tb ();

endmodule
