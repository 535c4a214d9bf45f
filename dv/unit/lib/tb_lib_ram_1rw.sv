module tb_lib_ram_1rw #(
    parameter  int unsigned Depth = 16,
    parameter  int unsigned Width = 40,
    parameter  int unsigned Ops   = 4000,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic clk_i,
    input  logic run_i,
    output logic done_o,
    output int   errors_o
);

  logic req;
  logic we;
  logic [AddrW-1:0] addr;
  logic [Width-1:0] wdata;
  logic [Width-1:0] rdata;

  eb_ram_1rw #(
      .Depth(Depth),
      .Width(Width)
  ) u_dut (
      .clk_i  (clk_i),
      .req_i  (req),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(rdata)
  );

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] word;
    word = '0;
    for (int unsigned i = 0; i < Width; i += 32) begin
      word = (word << 32) | Width'($urandom());
    end
    return word;
  endfunction

  // reference array with a written flag per word
  logic [Width-1:0] model[Depth];
  bit written[Depth];
  logic [Width-1:0] held;
  bit held_known;

  initial begin
    int unsigned reads;
    int unsigned hold_checks;
    errors_o = 0;
    done_o = 1'b0;
    req = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    held_known = 0;
    reads = 0;
    hold_checks = 0;
    wait (run_i);

    // fill every word once, then random traffic
    for (int unsigned op = 0; op < Depth + Ops; op++) begin
      int unsigned kind;
      bit expect_read;
      @(negedge clk_i);
      kind = $urandom_range(9);
      req = (op < Depth) || (kind != 0);
      we = (op < Depth) || (kind < 5);
      addr = (op < Depth) ? AddrW'(op) : ($urandom_range(3) == 0) ? AddrW'($urandom_range(3)) :
          AddrW'($urandom_range(Depth - 1));
      wdata = random_word();
      expect_read = req && !we;
      @(posedge clk_i);
      #1;
      if (expect_read) begin
        reads++;
        held = model[addr];
        held_known = written[addr];
      end else if (req && we) begin
        model[addr]   = wdata;
        written[addr] = 1;
      end
      if (held_known) begin
        if (!expect_read) begin
          hold_checks++;
        end
        if (rdata !== held) begin
          $error("ram_1rw %0dx%0d: addr %0d read %h, expected %h", Depth, Width, addr, rdata, held);
          errors_o++;
        end
      end
    end
    @(negedge clk_i);
    req = 1'b0;
    if (reads < Ops / 4 || hold_checks == 0) begin
      $error("ram_1rw %0dx%0d: only %0d reads and %0d hold checks", Depth, Width, reads,
             hold_checks);
      errors_o++;
    end
    done_o = 1'b1;
  end

endmodule
