`include "eb_assert.svh"

module eb_csr_cfg
  import eb_pkg::*;
  import eb_csr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // decoded access
    input  csr_reg_e                   kind_i,
    input  logic      [    IndexW-1:0] index_i,
    input  csr_word_t                  wdata_i,
    input  logic      [ApbDataW/8-1:0] strb_i,
    input  logic                       write_en_i,
    output csr_word_t                  rdata_o,
    output logic                       write_err_o,

    // configuration
    output pair_cfg_t  [NumPairs-1:0] pair_cfg_o,
    output logic       [NumPairs-1:0] fence_clear_o,
    output logic       [NumPairs-1:0] enable_next_o,
    output logic       [NumPairs-1:0] fence_clear_next_o,
    output fw_table_t                 fw_o,
    output irq_route_t [ NumIrqs-1:0] irq_route_o,
    output logic                      locked_o,

    // error injection
    output inj_cfg_t inj_o,
    input  logic     inj_done_i
);

  localparam int unsigned PageW = AddrW - RegionGranW;
  localparam int unsigned DefaultBudget = 1024;
  localparam int unsigned DefaultWeight = 1;
  localparam int unsigned DefaultLineLimit = NumLines / (2 * NumPairs);
  localparam int unsigned DefaultHeadroom = 24;

  // registers
  logic                                       lock_q;
  logic       [  NumPairs-1:0]                enable_q;
  domain_t    [  NumPairs-1:0]                domain_q;
  logic       [  NumPairs-1:0][  BudgetW-1:0] budget_q;
  logic       [  NumPairs-1:0][  WeightW-1:0] weight_q;
  logic       [  NumPairs-1:0][  CreditW-1:0] credits_q;
  line_cnt_t  [  NumPairs-1:0]                line_limit_q;
  line_cnt_t  [  NumPairs-1:0]                borrow_limit_q;
  logic       [  NumPairs-1:0]                borrow_en_q;
  logic       [  NumPairs-1:0][HeadroomW-1:0] headroom_q;
  logic       [  NumPairs-1:0][ TimeoutW-1:0] timeout_q;
  logic       [  NumPairs-1:0]                fence_clear_q;
  fw_table_t                                  fw_q;
  irq_route_t [   NumIrqs-1:0]                irq_q;
  inj_cfg_t                                   inj_q;

  // written values
  logic                                       wr_lock;
  csr_word_t  [  NumPairs-1:0]                wr_ctrl;
  csr_word_t  [  NumPairs-1:0]                wr_budget;
  csr_word_t  [  NumPairs-1:0]                wr_weight;
  csr_word_t  [  NumPairs-1:0]                wr_credits;
  csr_word_t  [  NumPairs-1:0]                wr_line;
  csr_word_t  [  NumPairs-1:0]                wr_borrow;
  csr_word_t  [  NumPairs-1:0]                wr_headroom;
  csr_word_t  [  NumPairs-1:0]                wr_timeout;
  csr_word_t  [NumRegions-1:0]                wr_base;
  csr_word_t  [NumRegions-1:0]                wr_limit;
  csr_word_t  [NumRegions-1:0]                wr_allow;
  csr_word_t  [NumRegions-1:0]                wr_attr;
  csr_word_t  [   NumIrqs-1:0]                wr_route;
  csr_word_t                                  wr_inject;

  // access
  pair_t                                      pair_idx;
  logic       [RegionIdxW-1:0]                region_idx;
  irq_id_t                                    irq_idx;
  csr_word_t                                  bytes;
  logic                                       bad_value;

  // registers of the addressed pair
  logic                                       sel_enable;
  domain_t                                    sel_domain;
  logic       [   BudgetW-1:0]                sel_budget;
  logic       [   WeightW-1:0]                sel_weight;
  logic       [   CreditW-1:0]                sel_credits;
  line_cnt_t                                  sel_line_limit;
  line_cnt_t                                  sel_borrow_limit;
  logic                                       sel_borrow_en;
  logic       [ HeadroomW-1:0]                sel_headroom;
  logic       [  TimeoutW-1:0]                sel_timeout;

  // the injection register has reserved bits
  logic                                       unused_inject;

  assign unused_inject = ^{wr_inject[31:23], wr_inject[15:14], wr_inject[11:10], wr_inject[3:1],
                           wr_inject[9]};

  assign pair_idx = pair_t'(index_i);
  assign region_idx = index_i[RegionIdxW-1:0];
  assign irq_idx = irq_id_t'(index_i);

  // selected by comparison so that no build reads past its pairs
  always_comb begin
    sel_enable       = 1'b0;
    sel_domain       = '0;
    sel_budget       = '0;
    sel_weight       = '0;
    sel_credits      = '0;
    sel_line_limit   = '0;
    sel_borrow_limit = '0;
    sel_borrow_en    = 1'b0;
    sel_headroom     = '0;
    sel_timeout      = '0;
    for (int p = 0; p < NumPairs; p++) begin
      if (pair_idx == pair_t'(p)) begin
        sel_enable       = enable_q[p];
        sel_domain       = domain_q[p];
        sel_budget       = budget_q[p];
        sel_weight       = weight_q[p];
        sel_credits      = credits_q[p];
        sel_line_limit   = line_limit_q[p];
        sel_borrow_limit = borrow_limit_q[p];
        sel_borrow_en    = borrow_en_q[p];
        sel_headroom     = headroom_q[p];
        sel_timeout      = timeout_q[p];
      end
    end
  end

  // read value
  always_comb begin
    rdata_o = '0;
    unique case (kind_i)
      RegLock: begin
        rdata_o[0] = lock_q;
      end
      RegPairCtrl: begin
        rdata_o[0]   = sel_enable;
        rdata_o[7:4] = sel_domain;
      end
      RegPairBudget: begin
        rdata_o[BudgetW-1:0] = sel_budget;
      end
      RegPairWeight: begin
        rdata_o[WeightW-1:0] = sel_weight;
      end
      RegPairCredits: begin
        rdata_o[CreditW-1:0] = sel_credits;
      end
      RegPairLineLimit: begin
        rdata_o[LineCntW-1:0] = sel_line_limit;
      end
      RegPairBorrow: begin
        rdata_o[LineCntW-1:0] = sel_borrow_limit;
        rdata_o[16]           = sel_borrow_en;
      end
      RegPairHeadroom: begin
        rdata_o[HeadroomW-1:0] = sel_headroom;
      end
      RegPairTimeout: begin
        rdata_o[TimeoutW-1:0] = sel_timeout;
      end
      RegFwBase: begin
        rdata_o[PageW-1:0] = fw_q[region_idx].base;
      end
      RegFwLimit: begin
        rdata_o[PageW-1:0] = fw_q[region_idx].limit;
      end
      RegFwAllow: begin
        rdata_o[NumDomains-1:0] = fw_q[region_idx].allow;
      end
      RegFwAttr: begin
        rdata_o[0] = fw_q[region_idx].en;
        rdata_o[1] = fw_q[region_idx].device;
        rdata_o[2] = fw_q[region_idx].shared;
      end
      RegIrqRoute: begin
        rdata_o[0]                 = irq_q[irq_idx].en;
        rdata_o[IrqPairLsb+:PairW] = irq_q[irq_idx].pair;
      end
      RegInject: begin
        rdata_o[0]        = inj_q.arm;
        rdata_o[7:4]      = inj_q.target;
        rdata_o[8+:PairW] = inj_q.pair;
        rdata_o[12]       = inj_q.core;
        rdata_o[13]       = inj_q.double_bit;
        rdata_o[22:16]    = inj_q.bit_pos;
      end
      default: begin
        rdata_o = '0;
      end
    endcase
  end

  // write value and its checks
  always_comb begin
    for (int b = 0; b < ApbDataW / 8; b++) begin
      bytes[8*b+:8] = {8{strb_i[b]}};
    end
  end

  // a byte whose strobe is low keeps the old value of the field
  function automatic csr_word_t merge(csr_word_t old, csr_word_t wdata, csr_word_t keep);
    return (old & ~keep) | (wdata & keep);
  endfunction


  // a stored pair number is always valid, so only written bytes can hold a bad one
  always_comb begin
    bad_value = 1'b0;
    if (kind_i == RegIrqRoute) begin
      bad_value = strb_i[1] && (32'(wdata_i[IrqPairLsb+:2]) >= NumPairs);
    end else if (kind_i == RegInject) begin
      bad_value = strb_i[1] && (32'(wdata_i[9:8]) >= NumPairs);
    end
  end

  // locked fields that the write would change, found for every register in parallel so that
  // the address selects only the result
  function automatic logic differs(csr_word_t value, csr_word_t wdata, csr_word_t keep,
                                   csr_word_t field);
    return ((value ^ wdata) & keep & field) != '0;
  endfunction

  logic [  NumPairs-1:0] chg_ctrl;
  logic [  NumPairs-1:0] chg_weight;
  logic [  NumPairs-1:0] chg_credits;
  logic [  NumPairs-1:0] chg_line;
  logic [  NumPairs-1:0] chg_borrow;
  logic [NumRegions-1:0] chg_base;
  logic [NumRegions-1:0] chg_limit;
  logic [NumRegions-1:0] chg_allow;
  logic [NumRegions-1:0] chg_attr;
  logic                  chg_pair;
  logic                  chg_region;
  logic                  lock_change;

  always_comb begin
    csr_word_t wdata;
    wdata = wdata_i;
    for (int p = 0; p < NumPairs; p++) begin
      chg_ctrl[p] = differs(csr_word_t'(domain_q[p]) << 4, wdata, bytes, 32'hf0);
      chg_weight[p] = differs(csr_word_t'(weight_q[p]), wdata, bytes, csr_word_t'({WeightW{1'b1}}));
      chg_credits[p] =
          differs(csr_word_t'(credits_q[p]), wdata, bytes, csr_word_t'({CreditW{1'b1}}));
      chg_line[p] =
          differs(csr_word_t'(line_limit_q[p]), wdata, bytes, csr_word_t'({LineCntW{1'b1}}));
      chg_borrow[p] = differs(
        csr_word_t'(borrow_limit_q[p]) | (csr_word_t'(borrow_en_q[p]) << 16),
        wdata,
        bytes,
        csr_word_t'({LineCntW{1'b1}}) | 32'h1_0000
      );
    end
    for (int r = 0; r < NumRegions; r++) begin
      chg_base[r] = differs(csr_word_t'(fw_q[r].base), wdata, bytes, csr_word_t'({PageW{1'b1}}));
      chg_limit[r] = differs(csr_word_t'(fw_q[r].limit), wdata, bytes, csr_word_t'({PageW{1'b1}}));
      chg_allow[r] =
          differs(csr_word_t'(fw_q[r].allow), wdata, bytes, csr_word_t'({NumDomains{1'b1}}));
      chg_attr[r] =
          differs({29'b0, fw_q[r].shared, fw_q[r].device, fw_q[r].en}, wdata, bytes, 32'h7);
    end

    chg_pair = 1'b0;
    for (int p = 0; p < NumPairs; p++) begin
      if (pair_idx == pair_t'(p)) begin
        unique case (kind_i)
          RegPairCtrl:      chg_pair = chg_ctrl[p];
          RegPairWeight:    chg_pair = chg_weight[p];
          RegPairCredits:   chg_pair = chg_credits[p];
          RegPairLineLimit: chg_pair = chg_line[p];
          RegPairBorrow:    chg_pair = chg_borrow[p];
          default:          chg_pair = 1'b0;
        endcase
      end
    end
    unique case (kind_i)
      RegFwBase:  chg_region = chg_base[region_idx];
      RegFwLimit: chg_region = chg_limit[region_idx];
      RegFwAllow: chg_region = chg_allow[region_idx];
      RegFwAttr:  chg_region = chg_attr[region_idx];
      default:    chg_region = 1'b0;
    endcase
    lock_change = chg_pair || chg_region;
  end

  // the lock bit itself never errs, writing it as zero is ignored
  assign write_err_o = bad_value || (lock_q && lock_change);

  // written values, each merged with the bytes of its own register rather than the read value

  always_comb begin
    csr_word_t wdata;
    wdata   = wdata_i;
    wr_lock = strb_i[0] ? wdata[0] : lock_q;
    for (int p = 0; p < NumPairs; p++) begin
      wr_ctrl[p] = merge((csr_word_t'(domain_q[p]) << 4) | csr_word_t'(enable_q[p]), wdata, bytes);
      wr_budget[p] = merge(csr_word_t'(budget_q[p]), wdata, bytes);
      wr_weight[p] = merge(csr_word_t'(weight_q[p]), wdata, bytes);
      wr_credits[p] = merge(csr_word_t'(credits_q[p]), wdata, bytes);
      wr_line[p] = merge(csr_word_t'(line_limit_q[p]), wdata, bytes);
      wr_borrow[p] =
          merge(csr_word_t'(borrow_limit_q[p]) | (csr_word_t'(borrow_en_q[p]) << 16), wdata, bytes);
      wr_headroom[p] = merge(csr_word_t'(headroom_q[p]), wdata, bytes);
      wr_timeout[p] = merge(csr_word_t'(timeout_q[p]), wdata, bytes);
    end
    for (int r = 0; r < NumRegions; r++) begin
      wr_base[r]  = merge(csr_word_t'(fw_q[r].base), wdata, bytes);
      wr_limit[r] = merge(csr_word_t'(fw_q[r].limit), wdata, bytes);
      wr_allow[r] = merge(csr_word_t'(fw_q[r].allow), wdata, bytes);
      wr_attr[r]  = merge({29'b0, fw_q[r].shared, fw_q[r].device, fw_q[r].en}, wdata, bytes);
    end
    for (int i = 0; i < NumIrqs; i++) begin
      wr_route[i] = merge((csr_word_t'(irq_q[i].pair) << IrqPairLsb) | csr_word_t'(irq_q[i].en),
                          wdata, bytes);
    end
    wr_inject = merge(
      (csr_word_t'(inj_q.bit_pos) << 16) | (csr_word_t'(inj_q.double_bit) << 13) |
                      (csr_word_t'(inj_q.core) << 12) | (csr_word_t'(inj_q.pair) << 8) |
                      (csr_word_t'(inj_q.target) << 4) | csr_word_t'(inj_q.arm),
      wdata,
      bytes
    );
  end

  // configuration registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_q         <= 1'b0;
      enable_q       <= '0;
      budget_q       <= '0;
      weight_q       <= '0;
      credits_q      <= '0;
      line_limit_q   <= '0;
      borrow_limit_q <= '0;
      borrow_en_q    <= '0;
      headroom_q     <= '0;
      timeout_q      <= '0;
      fence_clear_q  <= '0;
      for (int p = 0; p < NumPairs; p++) begin
        domain_q[p]     <= domain_t'(p);
        budget_q[p]     <= BudgetW'(DefaultBudget);
        weight_q[p]     <= WeightW'(DefaultWeight);
        credits_q[p]    <= CreditW'(DefaultRdCredits);
        line_limit_q[p] <= LineCntW'(DefaultLineLimit);
        headroom_q[p]   <= HeadroomW'(DefaultHeadroom);
        timeout_q[p]    <= TimeoutW'(DefaultStallTimeout);
      end
    end else begin
      fence_clear_q <= '0;
      if (write_en_i) begin
        if (kind_i == RegLock) begin
          lock_q <= lock_q || wr_lock;
        end
        for (int p = 0; p < NumPairs; p++) begin
          if (pair_idx == pair_t'(p)) begin
            unique case (kind_i)
              RegPairCtrl: begin
                enable_q[p]      <= wr_ctrl[p][0];
                fence_clear_q[p] <= wr_ctrl[p][1];
                domain_q[p]      <= wr_ctrl[p][7:4];
              end
              RegPairBudget: begin
                budget_q[p] <= wr_budget[p][BudgetW-1:0];
              end
              RegPairWeight: begin
                weight_q[p] <= wr_weight[p][WeightW-1:0];
              end
              RegPairCredits: begin
                credits_q[p] <= wr_credits[p][CreditW-1:0];
              end
              RegPairLineLimit: begin
                line_limit_q[p] <= wr_line[p][LineCntW-1:0];
              end
              RegPairBorrow: begin
                borrow_limit_q[p] <= wr_borrow[p][LineCntW-1:0];
                borrow_en_q[p]    <= wr_borrow[p][16];
              end
              RegPairHeadroom: begin
                headroom_q[p] <= wr_headroom[p][HeadroomW-1:0];
              end
              RegPairTimeout: begin
                timeout_q[p] <= wr_timeout[p][TimeoutW-1:0];
              end
              default: begin
              end
            endcase
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fw_q  <= '0;
      irq_q <= '0;
    end else if (write_en_i) begin
      unique case (kind_i)
        RegFwBase: begin
          for (int r = 0; r < NumRegions; r++) begin
            if (region_idx == RegionIdxW'(r)) begin
              fw_q[r].base <= wr_base[r][PageW-1:0];
            end
          end
        end
        RegFwLimit: begin
          for (int r = 0; r < NumRegions; r++) begin
            if (region_idx == RegionIdxW'(r)) begin
              fw_q[r].limit <= wr_limit[r][PageW-1:0];
            end
          end
        end
        RegFwAllow: begin
          for (int r = 0; r < NumRegions; r++) begin
            if (region_idx == RegionIdxW'(r)) begin
              fw_q[r].allow <= wr_allow[r][NumDomains-1:0];
            end
          end
        end
        RegFwAttr: begin
          for (int r = 0; r < NumRegions; r++) begin
            if (region_idx == RegionIdxW'(r)) begin
              fw_q[r].en     <= wr_attr[r][0];
              fw_q[r].device <= wr_attr[r][1];
              fw_q[r].shared <= wr_attr[r][2];
            end
          end
        end
        RegIrqRoute: begin
          for (int i = 0; i < NumIrqs; i++) begin
            if (irq_idx == IrqIdW'(i)) begin
              irq_q[i].en   <= wr_route[i][0];
              irq_q[i].pair <= wr_route[i][IrqPairLsb+:PairW];
            end
          end
        end
        default: begin
        end
      endcase
    end
  end

  // injection, the arm bit clears once the injection has happened
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inj_q <= '0;
    end else if (write_en_i && kind_i == RegInject) begin
      inj_q.arm        <= wr_inject[0];
      inj_q.target     <= inj_target_e'(wr_inject[7:4]);
      inj_q.pair       <= wr_inject[8+:PairW];
      inj_q.core       <= wr_inject[12];
      inj_q.double_bit <= wr_inject[13];
      inj_q.bit_pos    <= wr_inject[22:16];
    end else if (inj_done_i) begin
      inj_q.arm <= 1'b0;
    end
  end

  // outputs
  always_comb begin
    for (int p = 0; p < NumPairs; p++) begin
      pair_cfg_o[p].enable        = enable_q[p];
      pair_cfg_o[p].budget        = budget_q[p];
      pair_cfg_o[p].domain        = domain_q[p];
      pair_cfg_o[p].weight        = weight_q[p];
      pair_cfg_o[p].rd_credits    = credits_q[p];
      pair_cfg_o[p].line_limit    = line_limit_q[p];
      pair_cfg_o[p].borrow_limit  = borrow_limit_q[p];
      pair_cfg_o[p].borrow_en     = borrow_en_q[p];
      pair_cfg_o[p].headroom      = headroom_q[p];
      pair_cfg_o[p].stall_timeout = timeout_q[p];
    end
  end

  assign fence_clear_o = fence_clear_q;

  // enable and fence_clear of the next cycle, for the registered readies of the core ports
  always_comb begin
    for (int p = 0; p < NumPairs; p++) begin
      enable_next_o[p] = enable_q[p];
      fence_clear_next_o[p] = 1'b0;
      if (write_en_i && (kind_i == RegPairCtrl) && (pair_idx == pair_t'(p))) begin
        enable_next_o[p] = wr_ctrl[p][0];
        fence_clear_next_o[p] = wr_ctrl[p][1];
      end
    end
  end
  assign fw_o        = fw_q;
  assign irq_route_o = irq_q;
  assign locked_o    = lock_q;
  assign inj_o       = inj_q;

  `EB_ASSERT(lock_sticky, lock_q |=> lock_q)
  `EB_ASSERT(fence_clear_pulse, fence_clear_q != '0 |=> fence_clear_q == '0 || !$stable
                                (fence_clear_q))

endmodule
