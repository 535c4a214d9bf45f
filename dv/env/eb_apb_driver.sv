module eb_apb_driver
  import eb_pkg::*;
  import eb_env_pkg::*;
(
    input  logic     clk_i,
    input  logic     rst_ni,
    output apb_req_t apb_req_o,
    input  apb_rsp_t apb_rsp_i
);

  localparam int unsigned WaitLimit = 64;

  apb_req_t req_q;
  int unsigned last_wait;

  // byte strobes of the next access, back to all four after it
  logic [3:0] pstrb_next = 4'hf;

  assign apb_req_o = req_q;

  initial req_q = '0;

  task automatic access (input logic [ApbAddrW-1:0] addr, input bit write,
                         input logic [ApbDataW-1:0] wdata, output logic [ApbDataW-1:0] rdata,
                         output bit err);
    int unsigned waited;

    // drive the setup at the falling edge when a transfer ended in this time step, because
    // in Verilator that transfer's pending deassertion won over the new setup in a loop of
    // accesses, which left PSEL low
    if (req_q.psel) @(negedge clk_i);

    // setup then access phase
    req_q.paddr <= addr;
    req_q.pwrite <= write;
    req_q.pwdata <= wdata;
    req_q.pstrb <= pstrb_next;
    pstrb_next = 4'hf;
    req_q.pprot <= 3'b000;
    req_q.psel <= 1'b1;
    req_q.penable <= 1'b0;
    @(posedge clk_i);
    req_q.penable <= 1'b1;
    @(posedge clk_i);
    waited = 0;
    while (!apb_rsp_i.pready && waited < WaitLimit) begin
      @(posedge clk_i);
      waited++;
    end
    last_wait = waited;
    if (!apb_rsp_i.pready) fail($sformatf("APB access to 0x%0h never completed", addr));
    rdata = apb_rsp_i.prdata;
    err   = apb_rsp_i.pslverr;
    req_q.psel <= 1'b0;
    req_q.penable <= 1'b0;
  endtask

  task automatic write(input logic [ApbAddrW-1:0] addr, input logic [ApbDataW-1:0] data,
                       input bit expect_err = 0);
    logic [ApbDataW-1:0] rdata;
    bit err;
    access (addr, 1'b1, data, rdata, err);
    if (err != expect_err)
      fail($sformatf(
           "APB write 0x%0h to 0x%0h: PSLVERR %0d, expected %0d", data, addr, err, expect_err));
  endtask

  task automatic read(input logic [ApbAddrW-1:0] addr, output logic [ApbDataW-1:0] data,
                      input bit expect_err = 0);
    bit err;
    access (addr, 1'b0, '0, data, err);
    if (err != expect_err)
      fail($sformatf("APB read of 0x%0h: PSLVERR %0d, expected %0d", addr, err, expect_err));
  endtask

  a_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_q.psel && !apb_rsp_i.pready |=> req_q.psel && $stable(
      req_q.paddr
  ))
  else fail("APB request changed while waiting");

endmodule
