module eb_ckpt_miter
  import eb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic       [NumCores-1:0] ckpt_valid_i,
    input logic       [NumCores-1:0] ckpt_held_i,
    input ckpt_word_t [NumCores-1:0] ckpt_data_i,
    input logic       [NumPairs-1:0] commit_i,
    input logic       [NumPairs-1:0] discard_i,
    input logic       [NumPairs-1:0] restore_start_i,
    input logic       [NumPairs-1:0] restore_next_i,
    input inj_cfg_t                  inj_i
);

  typedef struct packed {
    logic [NumCores-1:0]       ckpt_ready;
    logic [NumCores-1:0]       free;
    logic [NumPairs-1:0]       done;
    logic [NumCores-1:0]       restore_valid;
    ckpt_word_t [NumCores-1:0] restore_data;
    logic [NumPairs-1:0]       restore_done;
    logic [NumPairs-1:0]       restore_err;
    logic                      inj_done;
    err_evt_t [NumPairs-1:0]   ecc;
  } ckpt_out_t;

  ckpt_out_t design_out;
  ckpt_out_t mutant_out;

  eb_ckpt u_design (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .early_rst_ni   (rst_ni),
      .ckpt_valid_i   (ckpt_valid_i),
      .ckpt_held_i    (ckpt_held_i),
      .ckpt_data_i    (ckpt_data_i),
      .ckpt_ready_o   (design_out.ckpt_ready),
      .free_o         (design_out.free),
      .done_o         (design_out.done),
      .commit_i       (commit_i),
      .discard_i      (discard_i),
      .restore_start_i(restore_start_i),
      .restore_next_i (restore_next_i),
      .restore_valid_o(design_out.restore_valid),
      .restore_data_o (design_out.restore_data),
      .restore_done_o (design_out.restore_done),
      .restore_err_o  (design_out.restore_err),
      .inj_i          (inj_i),
      .inj_done_o     (design_out.inj_done),
      .ecc_o          (design_out.ecc)
  );

  eb_ckpt_mutant u_mutant (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .early_rst_ni   (rst_ni),
      .ckpt_valid_i   (ckpt_valid_i),
      .ckpt_held_i    (ckpt_held_i),
      .ckpt_data_i    (ckpt_data_i),
      .ckpt_ready_o   (mutant_out.ckpt_ready),
      .free_o         (mutant_out.free),
      .done_o         (mutant_out.done),
      .commit_i       (commit_i),
      .discard_i      (discard_i),
      .restore_start_i(restore_start_i),
      .restore_next_i (restore_next_i),
      .restore_valid_o(mutant_out.restore_valid),
      .restore_data_o (mutant_out.restore_data),
      .restore_done_o (mutant_out.restore_done),
      .restore_err_o  (mutant_out.restore_err),
      .inj_i          (inj_i),
      .inj_done_o     (mutant_out.inj_done),
      .ecc_o          (mutant_out.ecc)
  );

  // both copies start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // restore data is only defined while restore_valid is high
  logic outputs_equal;

  assign outputs_equal = (design_out.ckpt_ready == mutant_out.ckpt_ready) &&
      (design_out.free == mutant_out.free) && (design_out.done == mutant_out.done) &&
      (design_out.restore_valid == mutant_out.restore_valid) &&
      (design_out.restore_done == mutant_out.restore_done) &&
      (design_out.restore_err == mutant_out.restore_err) &&
      (design_out.inj_done == mutant_out.inj_done) && (design_out.ecc == mutant_out.ecc) &&
      ((design_out.restore_valid & ~mutant_out.restore_valid) == '0);

  logic data_equal;

  always_comb begin
    data_equal = 1'b1;
    for (int c = 0; c < NumCores; c++) begin
      if (design_out.restore_valid[c] && design_out.restore_data[c] != mutant_out.restore_data[c]) begin
        data_equal = 1'b0;
      end
    end
  end

  outputs_match :
  assert property (@(posedge clk_i) outputs_equal);
  data_match :
  assert property (@(posedge clk_i) data_equal);

  // the copies hold the same state, except the restore index and what it feeds while no restore
  // reads; these make the proof inductive
  logic state_equal;

  assign state_equal = (u_design.rd_busy_q == u_mutant.rd_busy_q) &&
      (u_design.rd_valid_q == u_mutant.rd_valid_q) && (u_design.out_last_q == u_mutant.out_last_q) &&
      (u_design.restore_done_q == u_mutant.restore_done_q) &&
      (u_design.restore_err_q == u_mutant.restore_err_q) && (u_design.cur_q == u_mutant.cur_q) &&
      (u_design.spare_q == u_mutant.spare_q) && (u_design.wr_idx_q == u_mutant.wr_idx_q) &&
      (u_design.drop_q == u_mutant.drop_q) && (u_design.wr_valid_q == u_mutant.wr_valid_q) &&
      (u_design.wr_addr_q == u_mutant.wr_addr_q) && (u_design.wr_data_q == u_mutant.wr_data_q) &&
      (u_design.restore_valid_q == u_mutant.restore_valid_q) &&
      (u_design.restore_data_q == u_mutant.restore_data_q) &&
      (u_design.inj_used_q == u_mutant.inj_used_q) && (u_design.inj_done_q == u_mutant.inj_done_q) &&
      (u_design.ecc_double_q == u_mutant.ecc_double_q) &&
      (u_design.ecc_single_q == u_mutant.ecc_single_q) &&
      (u_design.ecc_syndrome_q[0] == u_mutant.ecc_syndrome_q[0]) &&
      (u_design.ecc_syndrome_q[1] == u_mutant.ecc_syndrome_q[1]) &&
      ((u_design.ecc_double_q | u_design.ecc_single_q) == '0 ||
       u_design.ecc_word_q == u_mutant.ecc_word_q);

  logic index_equal;

  always_comb begin
    index_equal = 1'b1;
    for (int p = 0; p < NumPairs; p++) begin
      if (u_design.rd_busy_q[p] && u_design.rd_idx_q[p] != u_mutant.rd_idx_q[p]) begin
        index_equal = 1'b0;
      end
      if (u_design.rd_valid_q[p] && (u_design.rd_last_q[p] != u_mutant.rd_last_q[p] ||
                                     u_design.rd_word_q[p] != u_mutant.rd_word_q[p])) begin
        index_equal = 1'b0;
      end
    end
  end

  logic ram_equal;

  always_comb begin
    ram_equal = (u_design.g_core[0].u_ram.g_flops.mem_q == u_mutant.g_core[0].u_ram.g_flops.mem_q) &&
        (u_design.g_core[1].u_ram.g_flops.mem_q == u_mutant.g_core[1].u_ram.g_flops.mem_q) &&
        (u_design.g_core[0].u_ram.g_flops.rdata_q == u_mutant.g_core[0].u_ram.g_flops.rdata_q) &&
        (u_design.g_core[1].u_ram.g_flops.rdata_q == u_mutant.g_core[1].u_ram.g_flops.rdata_q);
  end

  state_match :
  assert property (@(posedge clk_i) state_equal);
  index_match :
  assert property (@(posedge clk_i) index_equal);
  ram_match :
  assert property (@(posedge clk_i) ram_equal);

endmodule
