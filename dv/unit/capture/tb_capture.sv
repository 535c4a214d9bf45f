module tb_capture;
  import eb_pkg::*;

  localparam int Watchdog = 400000;

  logic clk;
  bit main_done;
  bit chk_done;
  int main_errors;
  int chk_errors;
  longint cycles;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  tb_capture_env #(
      .Checker(1'b0)
  ) u_main (
      .clk   (clk),
      .done  (main_done),
      .errors(main_errors)
  );

  tb_capture_env #(
      .Checker(1'b1)
  ) u_chk (
      .clk   (clk),
      .done  (chk_done),
      .errors(chk_errors)
  );

  always @(posedge clk) begin
    cycles++;
    if (cycles > Watchdog) begin
      $error("watchdog: test hung");
      $fatal(1, "TEST FAILED");
    end
    if (main_done && chk_done) begin
      if (main_errors + chk_errors != 0) begin
        $error("%0d errors", main_errors + chk_errors);
        $fatal(1, "TEST FAILED");
      end
      $display("TEST PASSED");
      $finish;
    end
  end

  initial cycles = 0;

endmodule
