module tb_lib
  import eb_pkg::*;
;

  localparam int unsigned ArbN = 5;
  localparam int unsigned ArbIdxW = $clog2(ArbN);
  localparam int unsigned NumHelpers = 16;
  localparam int unsigned WatchdogCycles = 400000;

  logic clk;
  logic rst_n;
  logic run;
  int unsigned seed;
  int errors;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // secded
  logic [EccDataW-1:0] ecc_data;
  logic [EccCodeW-1:0] ecc_code;
  logic [EccCodeW-1:0] ecc_flip;
  logic [EccDataW-1:0] dec_data;
  logic [EccSynW-1:0] dec_syndrome;
  logic dec_single;
  logic dec_double;

  eb_secded_enc u_enc (
      .data_i(ecc_data),
      .code_o(ecc_code)
  );

  eb_secded_dec u_dec (
      .code_i    (ecc_code ^ ecc_flip),
      .data_o    (dec_data),
      .syndrome_o(dec_syndrome),
      .single_o  (dec_single),
      .double_o  (dec_double)
  );

  task automatic check_ecc(string what, bit exp_single, bit exp_double, bit exp_data);
    #1;
    if (dec_single !== exp_single || dec_double !== exp_double ||
        (exp_data && dec_data !== ecc_data) || (ecc_flip == '0 && dec_syndrome !== '0)) begin
      $error("secded %s: data %h flip %h gave single %b double %b data %h syndrome %h", what,
             ecc_data, ecc_flip, dec_single, dec_double, dec_data, dec_syndrome);
      errors++;
    end
  endtask

  task automatic test_secded();
    int unsigned words;
    for (int unsigned w = 0; w < 40; w++) begin
      ecc_data = (w == 0) ? '0 : (w == 1) ? '1 : {$urandom(), $urandom()};
      ecc_flip = '0;
      check_ecc("clean", 0, 0, 1);
      if (ecc_code[EccDataW-1:0] !== ecc_data) begin
        $error("secded: code %h does not carry data %h in its low bits", ecc_code, ecc_data);
        errors++;
      end
      for (int unsigned i = 0; i < EccCodeW; i++) begin
        ecc_flip = '0;
        ecc_flip[i] = 1'b1;
        check_ecc("single", 1, 0, 1);
      end
      // every pair on a few words, random pairs on the rest
      for (int unsigned i = 0; i < EccCodeW; i++) begin
        for (int unsigned j = i + 1; j < EccCodeW; j++) begin
          if (w < 4 || $urandom_range(15) == 0) begin
            ecc_flip = '0;
            ecc_flip[i] = 1'b1;
            ecc_flip[j] = 1'b1;
            check_ecc("double", 0, 1, 0);
          end
        end
      end
      words++;
    end
  endtask

  // round-robin arbiter
  logic [ArbN-1:0] arb_req;
  logic arb_advance;
  logic arb_valid;
  logic [ArbN-1:0] arb_gnt;
  logic [ArbIdxW-1:0] arb_idx;

  eb_rr_arb #(
      .N(ArbN)
  ) u_arb (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .req_i    (arb_req),
      .advance_i(arb_advance),
      .valid_o  (arb_valid),
      .gnt_o    (arb_gnt),
      .idx_o    (arb_idx)
  );

  task automatic test_arb();
    int last;
    int expected;
    int waits[ArbN];
    int grants[ArbN];
    last = ArbN - 1;
    foreach (waits[i]) begin
      waits[i]  = 0;
      grants[i] = 0;
    end
    for (int unsigned cycle = 0; cycle < 6000; cycle++) begin
      bit persistent;
      @(negedge clk);
      // first half random, second half every request held until granted
      persistent = cycle >= 3000;
      for (int unsigned i = 0; i < ArbN; i++) begin
        if (!persistent || !arb_req[i]) begin
          arb_req[i] = $urandom_range(2) == 0;
        end
      end
      arb_advance = persistent || $urandom_range(3) != 0;
      #1;
      // reference: first requester after the last advanced grant
      expected = -1;
      for (int k = 1; k <= ArbN; k++) begin
        if (expected < 0 && arb_req[(last+k)%ArbN]) begin
          expected = (last + k) % ArbN;
        end
      end
      if (arb_valid !== (expected >= 0) ||
          (expected >= 0 && (arb_idx !== ArbIdxW'(expected) || arb_gnt !== ArbN'(1) << expected)) ||
          (expected < 0 && arb_gnt !== '0)) begin
        $error("rr_arb: req %b after %0d gave valid %b gnt %b idx %0d, expected %0d", arb_req,
               last, arb_valid, arb_gnt, arb_idx, expected);
        errors++;
      end
      @(posedge clk);
      if (expected >= 0 && arb_advance) begin
        last = expected;
        grants[expected]++;
        if (persistent) begin
          for (int unsigned i = 0; i < ArbN; i++) begin
            waits[i] = (i == expected) ? 0 : waits[i] + int'(arb_req[i]);
            if (waits[i] >= ArbN) begin
              $error("rr_arb: requester %0d passed over %0d times", i, waits[i]);
              errors++;
            end
          end
          #1 arb_req[expected] = 1'b0;
        end
      end
    end
    foreach (grants[i]) begin
      if (grants[i] < 300) begin
        $error("rr_arb: requester %0d granted only %0d times", i, grants[i]);
        errors++;
      end
    end
    @(negedge clk);
    arb_req = '0;
  endtask

  // wrappers, fifos and vectors
  logic [NumHelpers-1:0] done;
  int helper_errors[NumHelpers];

  tb_lib_ram_1rw #(
      .Depth(256),
      .Width(648)
  ) u_ram_bank (
      .clk_i   (clk),
      .run_i   (run),
      .done_o  (done[0]),
      .errors_o(helper_errors[0])
  );

  tb_lib_ram_1rw #(
      .Depth(64),
      .Width(648)
  ) u_ram_bank_small (
      .clk_i   (clk),
      .run_i   (run),
      .done_o  (done[1]),
      .errors_o(helper_errors[1])
  );

  tb_lib_ram_1rw #(
      .Depth(160),
      .Width(72)
  ) u_ram_ckpt (
      .clk_i   (clk),
      .run_i   (run),
      .done_o  (done[2]),
      .errors_o(helper_errors[2])
  );

  tb_lib_ram_1rw #(
      .Depth(3000),
      .Width(8)
  ) u_ram_rows (
      .clk_i   (clk),
      .run_i   (run),
      .done_o  (done[3]),
      .errors_o(helper_errors[3])
  );

  tb_lib_ram_1rw #(
      .Depth(20),
      .Width(72)
  ) u_ram_flops (
      .clk_i   (clk),
      .run_i   (run),
      .done_o  (done[4]),
      .errors_o(helper_errors[4])
  );

  tb_lib_ram_1r1w #(
      .Depth(32),
      .Width(288)
  ) u_rf_skew (
      .clk_i   (clk),
      .run_i   (run),
      .done_o  (done[5]),
      .errors_o(helper_errors[5])
  );

  tb_lib_ram_1r1w #(
      .Depth(128),
      .Width(144)
  ) u_rf_repl (
      .clk_i   (clk),
      .run_i   (run),
      .done_o  (done[6]),
      .errors_o(helper_errors[6])
  );

  tb_lib_ram_1r1w #(
      .Depth(300),
      .Width(50)
  ) u_rf_rows (
      .clk_i   (clk),
      .run_i   (run),
      .done_o  (done[7]),
      .errors_o(helper_errors[7])
  );

  tb_lib_ram_1r1w #(
      .Depth(12),
      .Width(30)
  ) u_rf_flops (
      .clk_i   (clk),
      .run_i   (run),
      .done_o  (done[8]),
      .errors_o(helper_errors[8])
  );

  tb_lib_fifo #(
      .Depth(5),
      .Width(16)
  ) u_fifo5 (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .run_i   (run),
      .done_o  (done[9]),
      .errors_o(helper_errors[9])
  );

  tb_lib_fifo #(
      .Depth(8),
      .Width(33)
  ) u_fifo8 (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .run_i   (run),
      .done_o  (done[10]),
      .errors_o(helper_errors[10])
  );

  tb_lib_fifo #(
      .Depth(1),
      .Width(4)
  ) u_fifo1 (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .run_i   (run),
      .done_o  (done[11]),
      .errors_o(helper_errors[11])
  );

  tb_lib_vec #(
      .Width(1)
  ) u_vec1 (
      .clk_i   (clk),
      .run_i   (run),
      .done_o  (done[12]),
      .errors_o(helper_errors[12])
  );

  tb_lib_vec #(
      .Width(13)
  ) u_vec13 (
      .clk_i   (clk),
      .run_i   (run),
      .done_o  (done[13]),
      .errors_o(helper_errors[13])
  );

  tb_lib_vec #(
      .Width(64)
  ) u_vec64 (
      .clk_i   (clk),
      .run_i   (run),
      .done_o  (done[14]),
      .errors_o(helper_errors[14])
  );

  tb_lib_vec #(
      .Width(1024)
  ) u_vec1024 (
      .clk_i   (clk),
      .run_i   (run),
      .done_o  (done[15]),
      .errors_o(helper_errors[15])
  );

  // reset synchronizer
  logic rst_raw_n;
  logic rst_sync_n;

  logic rst_early_n;

  eb_rst_sync u_rst_sync (
      .clk_i       (clk),
      .rst_ni      (rst_raw_n),
      .rst_no      (rst_sync_n),
      .early_rst_no(rst_early_n)
  );

  task automatic test_rst_sync();
    // assertion is immediate, the release takes three edges and the early release two
    @(negedge clk);
    rst_raw_n = 1'b0;
    #1;
    if (rst_sync_n !== 1'b0 || rst_early_n !== 1'b0) begin
      $error("rst_sync: outputs %b %b while the input is asserted", rst_sync_n, rst_early_n);
      errors++;
    end
    @(negedge clk);
    rst_raw_n = 1'b1;
    for (int unsigned edges = 1; edges <= 4; edges++) begin
      @(posedge clk);
      #1;
      if (rst_sync_n !== (edges >= 3)) begin
        $error("rst_sync: output %b after %0d edges of release", rst_sync_n, edges);
        errors++;
      end
      if (rst_early_n !== (edges >= 2)) begin
        $error("rst_sync: early output %b after %0d edges of release", rst_early_n, edges);
        errors++;
      end
    end
    // a short pulse between edges still resets
    @(posedge clk);
    #2 rst_raw_n = 1'b0;
    #2 rst_raw_n = 1'b1;
    #1;
    if (rst_sync_n !== 1'b0) begin
      $error("rst_sync: a reset pulse between edges was missed");
      errors++;
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    errors = 0;
    run = 1'b0;
    rst_n = 1'b0;
    rst_raw_n = 1'b1;
    arb_req = '0;
    arb_advance = 1'b0;
    ecc_data = '0;
    ecc_flip = '0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    test_rst_sync();
    test_secded();
    test_arb();
    run = 1'b1;
    wait (&done);
    foreach (helper_errors[i]) begin
      errors += helper_errors[i];
    end
    if (errors != 0) begin
      $fatal(1, "TEST FAILED: %0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "TEST FAILED: watchdog after %0d cycles", WatchdogCycles);
  end

endmodule
