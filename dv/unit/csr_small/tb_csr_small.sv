`timescale 1ns / 1ps

module tb_csr_small;

  tb_csr u_tb ();

endmodule
