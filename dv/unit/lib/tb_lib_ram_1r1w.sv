module tb_lib_ram_1r1w #(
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

  logic we;
  logic [AddrW-1:0] waddr;
  logic [Width-1:0] wdata;
  logic re;
  logic [AddrW-1:0] raddr;
  logic [Width-1:0] rdata;

  eb_ram_1r1w #(
      .Depth(Depth),
      .Width(Width)
  ) u_dut (
      .clk_i  (clk_i),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata),
      .re_i   (re),
      .raddr_i(raddr),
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
    int unsigned collisions;
    int unsigned reads;
    errors_o = 0;
    done_o = 1'b0;
    we = 1'b0;
    re = 1'b0;
    waddr = '0;
    raddr = '0;
    wdata = '0;
    held_known = 0;
    collisions = 0;
    reads = 0;
    wait (run_i);

    // fill every word once, then random traffic with same-address collisions
    for (int unsigned op = 0; op < Depth + Ops; op++) begin
      @(negedge clk_i);
      we = (op < Depth) || ($urandom_range(2) != 0);
      re = (op >= Depth) && ($urandom_range(3) != 0);
      waddr = (op < Depth) ? AddrW'(op) : AddrW'($urandom_range(Depth - 1));
      raddr = ($urandom_range(3) == 0) ? waddr : AddrW'($urandom_range(Depth - 1));
      wdata = random_word();
      @(posedge clk_i);
      #1;
      // the read sees the array before this cycle's write
      if (re) begin
        reads++;
        held = model[raddr];
        held_known = written[raddr];
        if (we && waddr == raddr) begin
          collisions++;
        end
      end
      if (we) begin
        model[waddr]   = wdata;
        written[waddr] = 1;
      end
      if (held_known && rdata !== held) begin
        $error("ram_1r1w %0dx%0d: raddr %0d read %h, expected %h", Depth, Width, raddr, rdata,
               held);
        errors_o++;
      end
    end
    @(negedge clk_i);
    we = 1'b0;
    re = 1'b0;
    if (collisions == 0 || reads < Ops / 4) begin
      $error("ram_1r1w %0dx%0d: %0d reads, %0d collisions", Depth, Width, reads, collisions);
      errors_o++;
    end
    done_o = 1'b1;
  end

endmodule
