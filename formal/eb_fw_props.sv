// bound into eb_drain: every manager address issue lies in a region that allows the domain of
// the pair in its id
module eb_fw_props
  import eb_pkg::*;
  import eb_formal_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input mgr_req_t                 mgr_req_o,
    input pair_cfg_t [NumPairs-1:0] cfg_i,
    input fw_table_t                fw_i,
    input logic                     line_valid_i,
    input drain_line_t              line_i
);

  localparam int unsigned CmdDepth = 12;

  // reset in the first cycle
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // the region table and the pair domains are locked while traffic runs
  fw_table_t fw_q;
  pair_cfg_t [NumPairs-1:0] cfg_q;

  always_ff @(posedge clk_i) begin
    fw_q  <= fw_i;
    cfg_q <= cfg_i;
  end

  always_comb begin
    if (started_q) begin
      assume (fw_i == fw_q);
      assume (cfg_i == cfg_q);
    end
  end

  // lines come from the pairs of the build
  always_comb begin
    if (line_valid_i) assume (int'(line_i.pair) < NumPairs);
  end

  // issued writes and reads
  pair_t aw_pair;
  pair_t ar_pair;

  assign aw_pair = mgr_req_o.aw.id[MgrIdW-1:MgrTrkW];
  assign ar_pair = mgr_req_o.ar.id[MgrIdW-1:MgrTrkW];

  always_comb begin
    if (rst_ni && started_q) begin
      write_in_region : assert (!mgr_req_o.aw_valid ||
                                fw_pass(fw_i, mgr_req_o.aw.addr, pair_domain(cfg_i, aw_pair)));
      read_in_region : assert (!mgr_req_o.ar_valid ||
                               fw_pass(fw_i, mgr_req_o.ar.addr, pair_domain(cfg_i, ar_pair)));
    end
  end

  // induction aids: a pass decision kept in a pipeline stage or queue entry matches the rule
  logic cmd_ok;
  logic wr_stage_ok;
  logic rd_stage_ok;

  // the command word of eb_drain, pass bit over the write's metadata
  typedef struct packed {
    logic       pass;
    logic       dev;
    pair_t      pair;
    line_idx_t  line;
    trk_t       tag;
    addr_t      addr;
    beat_idx_t  len;
    logic [2:0] size;
    axi_burst_e burst;
  } cmd_t;

  always_comb begin
    cmd_ok = 1'b1;
    for (int i = 0; i < CmdDepth; i++) begin
      int unsigned ahead;
      cmd_t        cmd;
      ahead = (i + CmdDepth - 32'(eb_drain.u_cmd.rd_ptr_q)) % CmdDepth;
      cmd   = cmd_t'(eb_drain.u_cmd.mem_q[i]);
      if ((ahead < 32'(eb_drain.u_cmd.count_q)) && cmd.pass &&
          !fw_pass(fw_i, cmd.addr, pair_domain(cfg_i, cmd.pair))) begin
        cmd_ok = 1'b0;
      end
    end
  end

  always_comb begin
    wr_stage_ok = 1'b1;
    if (eb_drain.f2_valid_q &&
        ((eb_drain.first_valid && eb_drain.f2_allow_q[eb_drain.first_idx]) !=
         fw_pass(fw_i, eb_drain.f2_q.addr, pair_domain(cfg_i, eb_drain.f2_q.pair)))) begin
      wr_stage_ok = 1'b0;
    end
    if (eb_drain.f1_valid_q && (int'(eb_drain.f1_q.pair) >= NumPairs)) wr_stage_ok = 1'b0;
    if (eb_drain.f2_valid_q && (int'(eb_drain.f2_q.pair) >= NumPairs)) wr_stage_ok = 1'b0;
    if (eb_drain.aw_valid_q && (eb_drain.aw_pair_q != aw_pair)) wr_stage_ok = 1'b0;
  end

  always_comb begin
    rd_stage_ok = 1'b1;
    if (eb_drain.u_rd.s2_valid_q &&
        (eb_drain.u_rd.s2_pass != fw_pass(fw_i, eb_drain.u_rd.s2_q.req.addr, pair_domain(
            cfg_i, eb_drain.u_rd.s2_q.pair
        )))) begin
      rd_stage_ok = 1'b0;
    end
    if (eb_drain.u_rd.s1_valid_q && (int'(eb_drain.u_rd.s1_q.pair) >= NumPairs)) rd_stage_ok = 1'b0;
    if (eb_drain.u_rd.s2_valid_q && (int'(eb_drain.u_rd.s2_q.pair) >= NumPairs)) rd_stage_ok = 1'b0;
  end

  logic cmd_ptr_ok;

  assign cmd_ptr_ok = (32'(eb_drain.u_cmd.rd_ptr_q) < CmdDepth) &&
      (32'(eb_drain.u_cmd.wr_ptr_q) < CmdDepth) && (32'(eb_drain.u_cmd.count_q) <= CmdDepth) &&
      ((32'(eb_drain.u_cmd.wr_ptr_q) + CmdDepth - 32'(eb_drain.u_cmd.rd_ptr_q)) % CmdDepth ==
       32'(eb_drain.u_cmd.count_q) % CmdDepth);

  always_comb begin
    if (rst_ni && started_q) begin
      queue_pointers : assert (cmd_ptr_ok);
      queued_writes_pass : assert (cmd_ok);
      write_stage_pass : assert (wr_stage_ok);
      read_stage_pass : assert (rd_stage_ok);
    end
  end

endmodule

bind eb_drain eb_fw_props u_fw_props (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .mgr_req_o   (mgr_req_o),
    .cfg_i       (cfg_i),
    .fw_i        (fw_i),
    .line_valid_i(line_valid_i),
    .line_i      (line_i)
);
