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

  // one page and one pair, free but fixed for the whole run; the checks below cover every value
  logic [AddrW-1:RegionGranW] sym_page_q;
  pair_t sym_pair_q;
  logic sym_pass;

  always_ff @(posedge clk_i) begin
    sym_page_q <= sym_page_q;
    sym_pair_q <= sym_pair_q;
  end

  assign sym_pass = fw_pass(fw_i, {sym_page_q, RegionGranW'(0)}, pair_domain(cfg_i, sym_pair_q));

  function automatic logic is_sym(addr_t addr, pair_t pair);
    return (addr[AddrW-1:RegionGranW] == sym_page_q) && (pair == sym_pair_q);
  endfunction

  // issued writes and reads
  pair_t aw_pair;
  pair_t ar_pair;

  assign aw_pair = mgr_req_o.aw.id[MgrIdW-1:MgrTrkW];
  assign ar_pair = mgr_req_o.ar.id[MgrIdW-1:MgrTrkW];

  always_comb begin
    if (rst_ni && started_q) begin
      write_in_region : assert (!(mgr_req_o.aw_valid && is_sym(mgr_req_o.aw.addr, aw_pair)) ||
                                sym_pass);
      read_in_region : assert (!(mgr_req_o.ar_valid && is_sym(mgr_req_o.ar.addr, ar_pair)) ||
                               sym_pass);
    end
  end

  // induction aids: a pass decision kept in a pipeline stage matches the rule
  logic wr_stage_ok;
  logic rd_stage_ok;

  always_comb begin
    wr_stage_ok = 1'b1;
    if (eb_drain.chk_valid_q && is_sym(eb_drain.chk_q.addr, eb_drain.chk_q.pair) &&
        (eb_drain.chk_allowed_q != sym_pass)) begin
      wr_stage_ok = 1'b0;
    end
    if (eb_drain.chk_valid_q && (int'(eb_drain.chk_q.pair) >= NumPairs)) wr_stage_ok = 1'b0;
    if (eb_drain.aw_valid_q && is_sym(eb_drain.aw_q.addr, aw_pair) && !sym_pass) wr_stage_ok = 1'b0;
  end

  always_comb begin
    rd_stage_ok = 1'b1;
    if (eb_drain.u_rd.s2_valid_q && is_sym(eb_drain.u_rd.s2_q.req.addr, eb_drain.u_rd.s2_q.pair) &&
        (eb_drain.u_rd.s2_pass != sym_pass)) begin
      rd_stage_ok = 1'b0;
    end
    if (eb_drain.u_rd.s1_valid_q && (int'(eb_drain.u_rd.s1_q.pair) >= NumPairs)) rd_stage_ok = 1'b0;
    if (eb_drain.u_rd.s2_valid_q && (int'(eb_drain.u_rd.s2_q.pair) >= NumPairs)) rd_stage_ok = 1'b0;
  end

  logic cmd_ptr_ok;

  always_comb begin
    logic [5:0] rd;
    logic [5:0] wr;
    logic [5:0] cnt;
    rd  = 6'(eb_drain.u_cmd.rd_ptr_q);
    wr  = 6'(eb_drain.u_cmd.wr_ptr_q);
    cnt = 6'(eb_drain.u_cmd.count_q);
    cmd_ptr_ok = (rd < 6'(CmdDepth)) && (wr < 6'(CmdDepth)) && (cnt <= 6'(CmdDepth)) &&
        ((rd + cnt == wr) || (rd + cnt == wr + 6'(CmdDepth)));
  end

  always_comb begin
    if (rst_ni && started_q) begin
      queue_pointers : assert (cmd_ptr_ok);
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
