`include "eb_assert.svh"

module eb_drain_rd
  import eb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    // reset of the r ready register, released a cycle before rst_ni
    input logic early_rst_ni,

    input pair_cfg_t [NumPairs-1:0] cfg_i,
    input fw_table_t                fw_i,

    // manager read channels
    output logic    ar_valid_o,
    output mgr_ax_t ar_o,
    input  logic    ar_ready_i,
    input  logic    r_valid_i,
    input  mgr_r_t  r_i,
    output logic    r_ready_o,

    // cacheable reads for fwd
    input  logic     [NumPairs-1:0] frd_valid_i,
    input  mrd_req_t [NumPairs-1:0] frd_i,
    output logic     [NumPairs-1:0] frd_ready_o,
    output logic                    frd_rsp_valid_o,
    output pair_t                   frd_rsp_pair_o,
    output mrd_rsp_t                frd_rsp_o,
    output logic                    frd_rsp_deny_o,

    // device reads for eb_io
    input  logic     [NumPairs-1:0] ird_valid_i,
    input  mrd_req_t [NumPairs-1:0] ird_i,
    output logic     [NumPairs-1:0] ird_ready_o,
    output logic                    ird_rsp_valid_o,
    output pair_t                   ird_rsp_pair_o,
    output mrd_rsp_t                ird_rsp_o,
    output logic                    ird_rsp_deny_o,

    // firewall record, granted when the error port is free
    output logic     err_req_o,
    output err_evt_t err_o,
    input  logic     err_gnt_i
);

  localparam int unsigned CreditCntW = CreditW;

  // memory attributes: normal non-cacheable bufferable for lines, device non-bufferable for eb_io
  localparam logic [3:0] CacheNormal = 4'b0011;
  localparam logic [3:0] CacheDevice = 4'b0000;
  localparam logic [2:0] ProtData = 3'b000;

  typedef struct packed {
    logic     dev;
    pair_t    pair;
    mrd_req_t req;
  } rd_entry_t;

  // request selection
  logic      [  NumPairs-1:0]                 credit_ok;
  logic      [  NumPairs-1:0]                 credit_ok_q;
  logic      [  NumPairs-1:0]                 pair_req;
  logic                                       sel_valid;
  pair_t                                      sel;
  pair_t                                      last_d;
  pair_t                                      last_q;
  logic                                       accept;

  // pipeline
  logic                                       s1_valid_q;
  logic                                       s2_valid_q;
  rd_entry_t                                  s1_q;
  rd_entry_t                                  s2_q;
  logic      [NumRegions-1:0]                 hit;
  logic      [NumRegions-1:0]                 allow;
  logic      [NumRegions-1:0]                 wait_hit;
  logic      [NumRegions-1:0]                 wait_allow;
  logic      [NumRegions-1:0]                 s2_hit_q;
  logic      [NumRegions-1:0]                 s2_allow_q;
  logic                                       first_valid;
  logic      [RegionIdxW-1:0]                 first_idx;
  logic                                       s2_pass;
  logic                                       s1_move;
  logic                                       s2_move;

  // issue
  logic                                       ar_valid_q;
  mgr_ax_t                                    ar_q;
  logic                                       ar_load;
  logic                                       ar_free;

  // trackers
  logic      [  MgrReads-1:0]                 busy_d;
  logic      [  MgrReads-1:0]                 busy_q;
  logic      [  MgrReads-1:0]                 trk_dev_q;
  pair_t     [  MgrReads-1:0]                 trk_pair_q;
  trk_t      [  MgrReads-1:0]                 trk_tag_q;
  logic                                       free_valid;
  logic      [   MgrTrkW-1:0]                 free_idx;
  trk_t                                       r_trk;

  // firewall answers
  logic                                       fail_start;
  logic                                       fail_active_q;
  logic                                       r_ready_q;
  logic                                       fail_dev_q;
  pair_t                                      fail_pair_q;
  trk_t                                       fail_tag_q;
  logic      [           7:0]                 fail_left_q;

  // responses
  logic                                       r_valid_q;
  mgr_r_t                                     r_q;
  logic                                       fail_send;
  logic                                       fail_end;
  logic                                       rsp_valid_q;
  logic                                       rsp_dev_q;
  logic                                       rsp_deny_q;
  pair_t                                      rsp_pair_q;
  mrd_rsp_t                                   rsp_q;

  // credits
  logic      [  NumPairs-1:0][CreditCntW-1:0] out_d;
  logic      [  NumPairs-1:0][CreditCntW-1:0] out_q;
  logic      [  NumPairs-1:0]                 out_inc;
  logic      [  NumPairs-1:0]                 out_dec;

  // a pair number past the build reads entry 0
  function automatic pair_t in_build(pair_t pair);
    return (32'(pair) < NumPairs) ? pair : pair_t'(0);
  endfunction

  // round robin among pairs holding a credit
  always_comb begin
    for (int p = 0; p < NumPairs; p++) begin
      credit_ok[p] = credit_ok_q[p] && (cfg_i[p].rd_credits != '0);
      pair_req[p]  = (frd_valid_i[p] || ird_valid_i[p]) && credit_ok[p];
    end
    sel_valid = 1'b0;
    sel       = last_q;
    for (int k = NumPairs; k >= 1; k--) begin
      if (pair_req[PairW'((32'(last_q)+k)%NumPairs)]) begin
        sel_valid = 1'b1;
        sel       = PairW'((32'(last_q) + k) % NumPairs);
      end
    end
  end

  assign accept = sel_valid && (!s1_valid_q || s1_move);
  assign last_d = accept ? sel : last_q;

  // device reads go first within a pair
  always_comb begin
    frd_ready_o = '0;
    ird_ready_o = '0;
    if (accept && rst_ni) begin
      if (ird_valid_i[in_build(sel)]) begin
        ird_ready_o[sel] = 1'b1;
      end else begin
        frd_ready_o[sel] = 1'b1;
      end
    end
  end

  // firewall compare, registered ahead of issue
  eb_drain_fw u_fw (
      .fw_i    (fw_i),
      .page_i  (s1_q.req.addr[AddrW-1:RegionGranW]),
      .domain_i(cfg_i[in_build(s1_q.pair)].domain),
      .hit_o   (hit),
      .allow_o (allow)
  );

  // the read waiting in the issue stage is checked again every cycle, so that a firewall change
  // reaches it before its ar is offered
  eb_drain_fw u_fw_wait (
      .fw_i    (fw_i),
      .page_i  (s2_q.req.addr[AddrW-1:RegionGranW]),
      .domain_i(cfg_i[in_build(s2_q.pair)].domain),
      .hit_o   (wait_hit),
      .allow_o (wait_allow)
  );

  eb_find_first #(
      .Width(NumRegions)
  ) u_region_first (
      .vec_i  (s2_hit_q),
      .valid_o(first_valid),
      .idx_o  (first_idx)
  );

  assign s2_pass = first_valid && s2_allow_q[first_idx];

  // tracker allocation
  eb_find_first #(
      .Width(MgrReads)
  ) u_trk_first (
      .vec_i  (~busy_q),
      .valid_o(free_valid),
      .idx_o  (free_idx)
  );

  assign ar_free          = !ar_valid_q;
  assign ar_load          = s2_valid_q && s2_pass && ar_free && free_valid;
  assign fail_start       = s2_valid_q && !s2_pass && !fail_active_q && err_gnt_i;
  assign s2_move          = ar_load || fail_start;
  assign s1_move          = s1_valid_q && (!s2_valid_q || s2_move);

  assign err_req_o        = s2_valid_q && !s2_pass && !fail_active_q;
  assign err_o.valid      = err_req_o;
  assign err_o.kind       = ErrFirewall;
  assign err_o.pair       = s2_q.pair;
  assign err_o.addr       = s2_q.req.addr;
  assign err_o.syndrome   = '0;
  assign err_o.corrected  = 1'b0;
  assign err_o.multi      = 1'b0;
  assign err_o.corr_extra = '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      last_q     <= '0;
    end else begin
      last_q <= last_d;
      if (accept) begin
        s1_valid_q <= 1'b1;
      end else if (s1_move) begin
        s1_valid_q <= 1'b0;
      end
      if (s1_move) begin
        s2_valid_q <= 1'b1;
      end else if (s2_move) begin
        s2_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      s1_q.dev  <= ird_valid_i[in_build(sel)];
      s1_q.pair <= sel;
      s1_q.req  <= ird_valid_i[in_build(sel)] ? ird_i[in_build(sel)] : frd_i[in_build(sel)];
    end
    if (s1_move) begin
      s2_q       <= s1_q;
      s2_hit_q   <= hit;
      s2_allow_q <= allow;
    end else begin
      s2_hit_q   <= wait_hit;
      s2_allow_q <= wait_allow;
    end
  end

  // address channel
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      ar_q       <= '0;
    end else begin
      if (ar_load) begin
        ar_valid_q <= 1'b1;
        ar_q.id    <= {s2_q.pair, free_idx};
        ar_q.addr  <= s2_q.req.addr;
        ar_q.len   <= s2_q.req.len;
        ar_q.size  <= s2_q.req.size;
        ar_q.burst <= s2_q.req.burst;
        ar_q.lock  <= 1'b0;
        ar_q.cache <= s2_q.dev ? CacheDevice : CacheNormal;
        ar_q.prot  <= ProtData;
      end else if (ar_ready_i) begin
        ar_valid_q <= 1'b0;
      end
    end
  end

  assign ar_valid_o = ar_valid_q;
  assign ar_o       = ar_q;

  // R is registered as it arrives, and every decision is taken from the register
  assign r_ready_o  = r_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
      r_q    <= '0;
    end else begin
      r_valid_q <= r_valid_i && r_ready_q;
      r_q    <= r_i;
    end
  end

  assign r_trk = r_q.id[MgrTrkW-1:0];

  // trackers
  always_comb begin
    busy_d = busy_q;
    if (r_valid_q && r_q.last) begin
      busy_d[r_trk] = 1'b0;
    end
    if (ar_load) begin
      busy_d[free_idx] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
    end else begin
      busy_q <= busy_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_load) begin
      trk_dev_q[free_idx]  <= s2_q.dev;
      trk_pair_q[free_idx] <= s2_q.pair;
      trk_tag_q[free_idx]  <= s2_q.req.tag;
    end
  end

  // r ready leaves from a register, low while refused beats are answered locally
  always_ff @(posedge clk_i or negedge early_rst_ni) begin
    if (!early_rst_ni) begin
      r_ready_q <= 1'b0;
    end else if (fail_start) begin
      r_ready_q <= 1'b0;
    end else begin
      r_ready_q <= !fail_active_q || fail_end;
    end
  end

  `EB_ASSERT(RReadyRetimed, $past(rst_ni) |-> r_ready_q == !fail_active_q)

  // Slverr beats for a read the firewall refused. A beat taken in the cycle of fail_start leaves
  // the R register in the first cycle of the answer, which then waits a cycle.
  assign fail_send = fail_active_q && !r_valid_q;
  assign fail_end  = fail_send && (fail_left_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fail_active_q <= 1'b0;
      fail_dev_q    <= 1'b0;
      fail_pair_q   <= '0;
      fail_tag_q    <= '0;
      fail_left_q   <= '0;
    end else if (fail_start) begin
      fail_active_q <= 1'b1;
      fail_dev_q    <= s2_q.dev;
      fail_pair_q   <= s2_q.pair;
      fail_tag_q    <= s2_q.req.tag;
      fail_left_q   <= s2_q.req.len;
    end else if (fail_send) begin
      fail_left_q <= fail_left_q - 8'd1;
      if (fail_end) begin
        fail_active_q <= 1'b0;
      end
    end
  end

  // response routing
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      rsp_dev_q   <= 1'b0;
      rsp_deny_q  <= 1'b0;
      rsp_pair_q  <= '0;
      rsp_q       <= '0;
    end else begin
      rsp_valid_q <= r_valid_q || fail_send;
      rsp_deny_q  <= fail_send;
      if (r_valid_q) begin
        rsp_dev_q  <= trk_dev_q[r_trk];
        rsp_pair_q <= trk_pair_q[r_trk];
        rsp_q.tag  <= trk_tag_q[r_trk];
        rsp_q.data <= r_q.data;
        rsp_q.resp <= r_q.resp;
        rsp_q.last <= r_q.last;
      end else if (fail_send) begin
        rsp_dev_q  <= fail_dev_q;
        rsp_pair_q <= fail_pair_q;
        rsp_q.tag  <= fail_tag_q;
        rsp_q.data <= '0;
        rsp_q.resp <= RespSlvErr;
        rsp_q.last <= fail_left_q == '0;
      end
    end
  end

  assign frd_rsp_valid_o = rsp_valid_q && !rsp_dev_q;
  assign frd_rsp_pair_o  = rsp_pair_q;
  assign frd_rsp_o       = rsp_q;
  assign frd_rsp_deny_o  = rsp_deny_q;
  assign ird_rsp_valid_o = rsp_valid_q && rsp_dev_q;
  assign ird_rsp_pair_o  = rsp_pair_q;
  assign ird_rsp_o       = rsp_q;
  assign ird_rsp_deny_o  = rsp_deny_q;

  // outstanding reads per pair
  always_comb begin
    for (int p = 0; p < NumPairs; p++) begin
      out_inc[p] = accept && (sel == PairW'(p));
      out_dec[p] = (r_valid_q && r_q.last && (trk_pair_q[r_trk] == PairW'(p))) ||
                   (fail_end && (fail_pair_q == PairW'(p)));
      out_d[p] = out_q[p] + CreditCntW'(out_inc[p]) - CreditCntW'(out_dec[p]);
    end
  end

  // the credit compare is registered to keep it off the request to ready path
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q       <= '0;
      credit_ok_q <= '1;
    end else begin
      out_q <= out_d;
      for (int p = 0; p < NumPairs; p++) begin
        credit_ok_q[p] <= out_d[p] < cfg_i[p].rd_credits;
      end
    end
  end

  // axi and tracker checks
  `EB_ASSERT(ar_stable, ar_valid_o && !ar_ready_i |=> ar_valid_o && $stable(ar_o))
  `EB_ASSERT(ar_tracker_busy, ar_valid_o |-> busy_q[ar_o.id[MgrTrkW-1:0]])
  `EB_ASSERT(r_id_outstanding,
             r_valid_q |-> busy_q[r_trk] && (r_q.id[MgrIdW-1:MgrTrkW] == trk_pair_q[r_trk]))
  `EB_ASSERT(tracker_alloc_free, ar_load |-> !busy_q[free_idx])
  `EB_ASSERT(credit_no_wrap, accept |-> out_q[sel] != '1)
  `EB_ASSERT(rsp_one_port, !(frd_rsp_valid_o && ird_rsp_valid_o))

endmodule
