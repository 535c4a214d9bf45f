module tb_lib_fifo #(
    parameter  int unsigned Depth = 5,
    parameter  int unsigned Width = 16,
    parameter  int unsigned Ops   = 6000,
    localparam int unsigned CntW  = $clog2(Depth + 1)
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic run_i,
    output logic done_o,
    output int   errors_o
);

  logic flush;
  logic push_valid;
  logic [Width-1:0] push_data;
  logic push_ready;
  logic pop_valid;
  logic [Width-1:0] pop_data;
  logic pop_ready;
  logic [CntW-1:0] count;

  eb_fifo #(
      .Width(Width),
      .Depth(Depth)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush),
      .push_valid_i(push_valid),
      .push_data_i (push_data),
      .push_ready_o(push_ready),
      .pop_valid_o (pop_valid),
      .pop_data_o  (pop_data),
      .pop_ready_i (pop_ready),
      .count_o     (count)
  );

  logic [Width-1:0] model[$];

  task automatic check(string what, bit ok);
    if (!ok) begin
      $error("fifo depth %0d: %s (model holds %0d, count %0d)", Depth, what, model.size(), count);
      errors_o++;
    end
  endtask

  initial begin
    int unsigned fulls;
    int unsigned empties;
    int unsigned flushes;
    int unsigned pops;
    errors_o = 0;
    done_o = 1'b0;
    flush = 1'b0;
    push_valid = 1'b0;
    push_data = '0;
    pop_ready = 1'b0;
    fulls = 0;
    empties = 0;
    flushes = 0;
    pops = 0;

    // nothing is accepted in reset
    @(negedge clk_i);
    push_valid = 1'b1;
    #1;
    check("ready in reset", rst_ni || !push_ready);
    push_valid = 1'b0;
    wait (run_i);

    for (int unsigned op = 0; op < Ops; op++) begin
      int unsigned phase;
      bit push;
      bit pop;
      @(negedge clk_i);
      // alternate fill-biased and drain-biased phases so both ends are reached
      phase = (op / 64) % 2;
      push_valid = $urandom_range(9) < (phase ? 8 : 2);
      pop_ready = $urandom_range(9) < (phase ? 2 : 8);
      push_data = Width'($urandom());
      flush = ($urandom_range(199) == 0);
      #1;

      check("count", count == CntW'(model.size()));
      check("pop_valid", pop_valid == (model.size() != 0));
      check("push_ready", push_ready == (!flush && model.size() < Depth));
      if (model.size() != 0) begin
        check("pop_data", pop_data == model[0]);
      end
      fulls += (model.size() == Depth);
      empties += (model.size() == 0);

      push = push_valid && push_ready;
      pop  = pop_valid && pop_ready;
      @(posedge clk_i);
      if (flush) begin
        model.delete();
        flushes++;
      end else begin
        if (pop) begin
          void'(model.pop_front());
          pops++;
        end
        if (push) begin
          model.push_back(push_data);
        end
      end
    end
    @(negedge clk_i);
    push_valid = 1'b0;
    pop_ready = 1'b0;
    flush = 1'b0;
    check("full, empty and flush all reached", fulls > 0 && empties > 0 && flushes > 0 && pops > 0);
    done_o = 1'b1;
  end

endmodule
