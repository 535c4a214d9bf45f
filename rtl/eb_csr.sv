`include "eb_assert.svh"

module eb_csr
  import eb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // apb4
    input  apb_req_t apb_req_i,
    output apb_rsp_t apb_rsp_o,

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
    input  logic     inj_done_i,

    // ras register window
    output regwin_req_t ras_req_o,
    input  regwin_rsp_t ras_rsp_i,

    // pair state and events
    input pair_stat_t [NumPairs-1:0] pair_stat_i
);

  localparam logic [ApbDataW-1:0] IdValue = 32'h4542_0100;
  localparam int unsigned MapW = 12;
  localparam int unsigned IndexW = IrqIdW;
  localparam int unsigned PageW = AddrW - RegionGranW;
  localparam int unsigned IrqPairLsb = 8;
  localparam int unsigned DefaultBudget = 1024;
  localparam int unsigned DefaultWeight = 1;
  localparam int unsigned DefaultLineLimit = NumLines / (2 * NumPairs);
  localparam int unsigned DefaultHeadroom = 24;
  localparam int unsigned LowW = 8;

  typedef enum logic [4:0] {
    RegNone,
    RegId,
    RegConfig,
    RegLock,
    RegPairCtrl,
    RegPairBudget,
    RegPairWeight,
    RegPairCredits,
    RegPairLineLimit,
    RegPairBorrow,
    RegPairHeadroom,
    RegPairTimeout,
    RegPairStatus,
    RegPairCommits,
    RegPairRollbacks,
    RegPairDrainedLo,
    RegPairDrainedHi,
    RegFwBase,
    RegFwLimit,
    RegFwAllow,
    RegFwAttr,
    RegIrqRoute,
    RegInject,
    RegRas
  } reg_e;

  typedef enum logic [1:0] {
    RasIdle,
    RasRequest,
    RasAnswer
  } ras_state_e;

  typedef logic [ApbDataW-1:0] word_t;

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

  // counters
  logic       [  NumPairs-1:0][ StatCntW-1:0] commits_q;
  logic       [  NumPairs-1:0][ StatCntW-1:0] rollbacks_q;
  logic       [  NumPairs-1:0][ StatCntW-1:0] drained_lo_q;
  logic       [  NumPairs-1:0][ StatCntW-1:0] drained_hi_q;
  logic       [  NumPairs-1:0]                drained_carry_q;
  logic       [  NumPairs-1:0][ StatCntW-1:0] drained_latch_q;
  logic                                       lo_read_q;
  pair_t                                      lo_pair_q;
  logic       [  StatCntW-1:0]                hi_snap_q;
  logic                                       hi_carry_q;
  logic       [  NumPairs-1:0]                commits_c_q;
  logic       [  NumPairs-1:0]                rollbacks_c_q;
  logic       [  NumPairs-1:0]                drained_c_q;
  logic       [  NumPairs-1:0][ StatCntW-1:0] commits_now;
  logic       [  NumPairs-1:0][ StatCntW-1:0] rollbacks_now;
  logic       [  NumPairs-1:0][ StatCntW-1:0] drained_lo_now;
  logic       [  NumPairs-1:0]                drained_hi_carry;

  // written values
  logic                                       wr_lock;
  word_t      [  NumPairs-1:0]                wr_ctrl;
  word_t      [  NumPairs-1:0]                wr_budget;
  word_t      [  NumPairs-1:0]                wr_weight;
  word_t      [  NumPairs-1:0]                wr_credits;
  word_t      [  NumPairs-1:0]                wr_line;
  word_t      [  NumPairs-1:0]                wr_borrow;
  word_t      [  NumPairs-1:0]                wr_headroom;
  word_t      [  NumPairs-1:0]                wr_timeout;
  word_t      [NumRegions-1:0]                wr_base;
  word_t      [NumRegions-1:0]                wr_limit;
  word_t      [NumRegions-1:0]                wr_allow;
  word_t      [NumRegions-1:0]                wr_attr;
  word_t      [   NumIrqs-1:0]                wr_route;
  word_t                                      wr_inject;

  // access decode
  reg_e                                       kind;
  logic       [    IndexW-1:0]                index;
  pair_t                                      pair_idx;
  logic       [RegionIdxW-1:0]                region_idx;
  irq_id_t                                    irq_idx;
  word_t                                      cur;
  word_t                                      bytes;
  logic                                       read_only;
  logic                                       bad_value;
  logic                                       err;
  logic                                       setup;
  logic                                       access;
  logic                                       write_en;
  word_t                                      rdata_q;
  logic                                       err_q;
  ras_state_e                                 ras_state_d;
  ras_state_e                                 ras_state_q;

  // registers of the addressed pair, selected by comparison so that no build reads past its pairs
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
  pair_stat_t                                 sel_stat;
  logic       [  StatCntW-1:0]                sel_commits;
  logic       [  StatCntW-1:0]                sel_rollbacks;
  logic       [  StatCntW-1:0]                sel_drained_lo;
  logic       [  StatCntW-1:0]                sel_drained_hi;
  logic                                       sel_hi_carry;
  logic       [  StatCntW-1:0]                sel_latch;

  // address map
  always_comb begin
    logic [MapW-1:0] offset;
    offset = apb_req_i.paddr[MapW-1:0];
    kind   = RegNone;
    index  = '0;
    if (apb_req_i.paddr[ApbAddrW-1:MapW] == '0 && apb_req_i.paddr[1:0] == 2'b00) begin
      unique case (offset[11:8])
        4'h0: begin
          unique case (offset[7:0])
            8'h00:   kind = RegId;
            8'h04:   kind = RegConfig;
            8'h08:   kind = RegLock;
            default: kind = RegNone;
          endcase
        end
        4'h1: begin
          index = IndexW'(offset[7:6]);
          if (32'(offset[7:6]) < NumPairs) begin
            unique case (offset[5:0])
              6'h00:   kind = RegPairCtrl;
              6'h04:   kind = RegPairBudget;
              6'h08:   kind = RegPairWeight;
              6'h0c:   kind = RegPairCredits;
              6'h10:   kind = RegPairLineLimit;
              6'h14:   kind = RegPairBorrow;
              6'h18:   kind = RegPairHeadroom;
              6'h1c:   kind = RegPairTimeout;
              6'h20:   kind = RegPairStatus;
              6'h24:   kind = RegPairCommits;
              6'h28:   kind = RegPairRollbacks;
              6'h2c:   kind = RegPairDrainedLo;
              6'h30:   kind = RegPairDrainedHi;
              default: kind = RegNone;
            endcase
          end
        end
        4'h4: begin
          index = IndexW'(offset[7:4]);
          unique case (offset[3:0])
            4'h0:    kind = RegFwBase;
            4'h4:    kind = RegFwLimit;
            4'h8:    kind = RegFwAllow;
            4'hc:    kind = RegFwAttr;
            default: kind = RegNone;
          endcase
        end
        4'h8: begin
          index = offset[7:2];
          kind  = RegIrqRoute;
        end
        4'ha: begin
          kind = (offset[7:0] == 8'h00) ? RegInject : RegNone;
        end
        4'hc, 4'hd, 4'he, 4'hf: begin
          kind = RegRas;
        end
        default: kind = RegNone;
      endcase
    end
  end

  // protection attributes are not checked, the pair events only feed the counters, and the
  // injection register has reserved bits
  logic unused_pprot;

  assign unused_pprot = ^{apb_req_i.pprot, sel_stat.commit, sel_stat.rollback, sel_stat.drained,
                          wr_inject[31:23], wr_inject[15:14], wr_inject[11:10],
                          wr_inject[3:1], wr_inject[9]};

  assign pair_idx = pair_t'(index);
  assign region_idx = index[RegionIdxW-1:0];
  assign irq_idx = irq_id_t'(index);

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
    sel_stat         = '0;
    sel_commits      = '0;
    sel_rollbacks    = '0;
    sel_drained_lo   = '0;
    sel_drained_hi   = '0;
    sel_hi_carry     = 1'b0;
    sel_latch        = '0;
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
        sel_stat         = pair_stat_i[p];
        sel_commits      = commits_now[p];
        sel_rollbacks    = rollbacks_now[p];
        sel_drained_lo   = drained_lo_now[p];
        sel_drained_hi   = drained_hi_q[p];
        sel_hi_carry     = drained_hi_carry[p];
        sel_latch        = drained_latch_q[p];
      end
    end
  end

  // current value
  always_comb begin
    cur       = '0;
    read_only = 1'b0;
    unique case (kind)
      RegId: begin
        cur       = IdValue;
        read_only = 1'b1;
      end
      RegConfig: begin
        cur[3:0]   = 4'(NumPairs);
        cur[15:4]  = 12'(NumSets);
        cur[19:16] = 4'(NumWays);
        read_only  = 1'b1;
      end
      RegLock: begin
        cur[0] = lock_q;
      end
      RegPairCtrl: begin
        cur[0]   = sel_enable;
        cur[7:4] = sel_domain;
      end
      RegPairBudget: begin
        cur[BudgetW-1:0] = sel_budget;
      end
      RegPairWeight: begin
        cur[WeightW-1:0] = sel_weight;
      end
      RegPairCredits: begin
        cur[CreditW-1:0] = sel_credits;
      end
      RegPairLineLimit: begin
        cur[LineCntW-1:0] = sel_line_limit;
      end
      RegPairBorrow: begin
        cur[LineCntW-1:0] = sel_borrow_limit;
        cur[16]           = sel_borrow_en;
      end
      RegPairHeadroom: begin
        cur[HeadroomW-1:0] = sel_headroom;
      end
      RegPairTimeout: begin
        cur[TimeoutW-1:0] = sel_timeout;
      end
      RegPairStatus: begin
        cur[0]            = sel_stat.enabled;
        cur[1]            = sel_stat.fenced;
        cur[2]            = sel_stat.halted;
        cur[3]            = sel_stat.restoring;
        cur[7:4]          = sel_stat.epoch;
        cur[9:8]          = sel_stat.retries;
        cur[16+:LineCntW] = sel_stat.lines;
        read_only         = 1'b1;
      end
      RegPairCommits: begin
        cur       = sel_commits;
        read_only = 1'b1;
      end
      RegPairRollbacks: begin
        cur       = sel_rollbacks;
        read_only = 1'b1;
      end
      RegPairDrainedLo: begin
        cur       = sel_drained_lo;
        read_only = 1'b1;
      end
      RegPairDrainedHi: begin
        cur       = sel_latch;
        read_only = 1'b1;
      end
      RegFwBase: begin
        cur[PageW-1:0] = fw_q[region_idx].base;
      end
      RegFwLimit: begin
        cur[PageW-1:0] = fw_q[region_idx].limit;
      end
      RegFwAllow: begin
        cur[NumDomains-1:0] = fw_q[region_idx].allow;
      end
      RegFwAttr: begin
        cur[0] = fw_q[region_idx].en;
        cur[1] = fw_q[region_idx].device;
        cur[2] = fw_q[region_idx].shared;
      end
      RegIrqRoute: begin
        cur[0]                 = irq_q[irq_idx].en;
        cur[IrqPairLsb+:PairW] = irq_q[irq_idx].pair;
      end
      RegInject: begin
        cur[0]        = inj_q.arm;
        cur[7:4]      = inj_q.target;
        cur[8+:PairW] = inj_q.pair;
        cur[12]       = inj_q.core;
        cur[13]       = inj_q.double_bit;
        cur[22:16]    = inj_q.bit_pos;
      end
      default: begin
        cur = '0;
      end
    endcase
  end

  // write value and its checks
  always_comb begin
    for (int b = 0; b < ApbDataW / 8; b++) begin
      bytes[8*b+:8] = {8{apb_req_i.pstrb[b]}};
    end
  end

  // a byte whose strobe is low keeps the old value of the field
  function automatic word_t merge(word_t old, word_t wdata, word_t keep);
    return (old & ~keep) | (wdata & keep);
  endfunction


  // a stored pair number is always valid, so only written bytes can hold a bad one
  always_comb begin
    bad_value = 1'b0;
    if (kind == RegIrqRoute) begin
      bad_value = apb_req_i.pstrb[1] && (32'(apb_req_i.pwdata[IrqPairLsb+:2]) >= NumPairs);
    end else if (kind == RegInject) begin
      bad_value = apb_req_i.pstrb[1] && (32'(apb_req_i.pwdata[9:8]) >= NumPairs);
    end
  end

  // locked fields that the write would change, found for every register in parallel so that
  // the address selects only the result
  function automatic logic differs(word_t value, word_t wdata, word_t keep, word_t field);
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
    word_t wdata;
    wdata = apb_req_i.pwdata;
    for (int p = 0; p < NumPairs; p++) begin
      chg_ctrl[p] = differs(word_t'(domain_q[p]) << 4, wdata, bytes, 32'hf0);
      chg_weight[p] = differs(word_t'(weight_q[p]), wdata, bytes, word_t'({WeightW{1'b1}}));
      chg_credits[p] = differs(word_t'(credits_q[p]), wdata, bytes, word_t'({CreditW{1'b1}}));
      chg_line[p] = differs(word_t'(line_limit_q[p]), wdata, bytes, word_t'({LineCntW{1'b1}}));
      chg_borrow[p] = differs(
        word_t'(borrow_limit_q[p]) | (word_t'(borrow_en_q[p]) << 16),
        wdata,
        bytes,
        word_t'({LineCntW{1'b1}}) | 32'h1_0000
      );
    end
    for (int r = 0; r < NumRegions; r++) begin
      chg_base[r] = differs(word_t'(fw_q[r].base), wdata, bytes, word_t'({PageW{1'b1}}));
      chg_limit[r] = differs(word_t'(fw_q[r].limit), wdata, bytes, word_t'({PageW{1'b1}}));
      chg_allow[r] = differs(word_t'(fw_q[r].allow), wdata, bytes, word_t'({NumDomains{1'b1}}));
      chg_attr[r] =
          differs({29'b0, fw_q[r].shared, fw_q[r].device, fw_q[r].en}, wdata, bytes, 32'h7);
    end

    chg_pair = 1'b0;
    for (int p = 0; p < NumPairs; p++) begin
      if (pair_idx == pair_t'(p)) begin
        unique case (kind)
          RegPairCtrl:      chg_pair = chg_ctrl[p];
          RegPairWeight:    chg_pair = chg_weight[p];
          RegPairCredits:   chg_pair = chg_credits[p];
          RegPairLineLimit: chg_pair = chg_line[p];
          RegPairBorrow:    chg_pair = chg_borrow[p];
          default:          chg_pair = 1'b0;
        endcase
      end
    end
    unique case (kind)
      RegFwBase:  chg_region = chg_base[region_idx];
      RegFwLimit: chg_region = chg_limit[region_idx];
      RegFwAllow: chg_region = chg_allow[region_idx];
      RegFwAttr:  chg_region = chg_attr[region_idx];
      default:    chg_region = 1'b0;
    endcase
    lock_change = chg_pair || chg_region;
  end

  // the lock bit itself never errs, writing it as zero is ignored
  assign err = (kind == RegNone) ||
               (apb_req_i.pwrite && (read_only || bad_value || (lock_q && lock_change)));

  // an access phase whose setup fell in reset is taken as a late setup and answered a cycle later
  logic armed_q;

  assign setup  = apb_req_i.psel && (!apb_req_i.penable || !armed_q);
  assign access = apb_req_i.psel && apb_req_i.penable && armed_q;

  logic armed_d;
  logic pready_q;

  always_comb begin
    armed_d = armed_q;
    if (setup) begin
      armed_d = 1'b1;
    end else if (access && pready_q) begin
      armed_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q  <= 1'b0;
      pready_q <= 1'b0;
    end else begin
      armed_q  <= armed_d;
      pready_q <= armed_d && (ras_state_d != RasRequest);
    end
  end
  assign write_en = access && apb_req_i.pwrite && !err_q && (kind != RegRas);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rdata_q <= '0;
      err_q   <= 1'b0;
    end else if (setup) begin
      rdata_q <= apb_req_i.pwrite ? '0 : cur;
      err_q   <= err;
    end else if (ras_state_q == RasRequest) begin
      rdata_q <= ras_rsp_i.rdata;
      err_q   <= ras_rsp_i.err;
    end
  end

  // ras window, one wait state
  always_comb begin
    ras_state_d = ras_state_q;
    unique case (ras_state_q)
      RasIdle: begin
        if (setup && kind == RegRas) begin
          ras_state_d = RasRequest;
        end
      end
      RasRequest: begin
        ras_state_d = RasAnswer;
      end
      RasAnswer: begin
        ras_state_d = RasIdle;
      end
      default: begin
        ras_state_d = RasIdle;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ras_state_q <= RasIdle;
    end else begin
      ras_state_q <= ras_state_d;
    end
  end

  // the request leaves in the setup cycle, and eb_ras registers it to act in the first access
  // cycle, whose answer is registered here
  always_comb begin
    ras_req_o       = '0;
    ras_req_o.valid = setup && (kind == RegRas);
    if (ras_req_o.valid) begin
      ras_req_o.write = apb_req_i.pwrite;
      ras_req_o.addr  = apb_req_i.paddr[RegWinW-1:0];
      ras_req_o.wdata = apb_req_i.pwdata;
      ras_req_o.strb  = apb_req_i.pstrb;
    end
  end

  always_comb begin
    apb_rsp_o.pready  = pready_q;
    apb_rsp_o.prdata  = rdata_q;
    apb_rsp_o.pslverr = err_q;
  end

  // written values, each merged with the bytes of its own register rather than the read value

  always_comb begin
    word_t wdata;
    wdata   = apb_req_i.pwdata;
    wr_lock = apb_req_i.pstrb[0] ? wdata[0] : lock_q;
    for (int p = 0; p < NumPairs; p++) begin
      wr_ctrl[p] = merge((word_t'(domain_q[p]) << 4) | word_t'(enable_q[p]), wdata, bytes);
      wr_budget[p] = merge(word_t'(budget_q[p]), wdata, bytes);
      wr_weight[p] = merge(word_t'(weight_q[p]), wdata, bytes);
      wr_credits[p] = merge(word_t'(credits_q[p]), wdata, bytes);
      wr_line[p] = merge(word_t'(line_limit_q[p]), wdata, bytes);
      wr_borrow[p] =
          merge(word_t'(borrow_limit_q[p]) | (word_t'(borrow_en_q[p]) << 16), wdata, bytes);
      wr_headroom[p] = merge(word_t'(headroom_q[p]), wdata, bytes);
      wr_timeout[p] = merge(word_t'(timeout_q[p]), wdata, bytes);
    end
    for (int r = 0; r < NumRegions; r++) begin
      wr_base[r]  = merge(word_t'(fw_q[r].base), wdata, bytes);
      wr_limit[r] = merge(word_t'(fw_q[r].limit), wdata, bytes);
      wr_allow[r] = merge(word_t'(fw_q[r].allow), wdata, bytes);
      wr_attr[r]  = merge({29'b0, fw_q[r].shared, fw_q[r].device, fw_q[r].en}, wdata, bytes);
    end
    for (int i = 0; i < NumIrqs; i++) begin
      wr_route[i] =
          merge((word_t'(irq_q[i].pair) << IrqPairLsb) | word_t'(irq_q[i].en), wdata, bytes);
    end
    wr_inject = merge(
      (word_t'(inj_q.bit_pos) << 16) | (word_t'(inj_q.double_bit) << 13) |
                      (word_t'(inj_q.core) << 12) | (word_t'(inj_q.pair) << 8) |
                      (word_t'(inj_q.target) << 4) | word_t'(inj_q.arm),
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
      if (write_en) begin
        if (kind == RegLock) begin
          lock_q <= lock_q || wr_lock;
        end
        for (int p = 0; p < NumPairs; p++) begin
          if (pair_idx == pair_t'(p)) begin
            unique case (kind)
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
    end else if (write_en) begin
      unique case (kind)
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
    end else if (write_en && kind == RegInject) begin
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

  // event counters; the low byte takes the event, and its carry reaches the bits above in the
  // next cycle, so no carry runs from an input through a whole word. A read adds the carry
  // still on its way

  always_comb begin
    for (int p = 0; p < NumPairs; p++) begin
      commits_now[p] = {
        commits_q[p][StatCntW-1:LowW] + (StatCntW - LowW)'(commits_c_q[p]), commits_q[p][LowW-1:0]
      };
      rollbacks_now[p] = {
        rollbacks_q[p][StatCntW-1:LowW] + (StatCntW - LowW)'(rollbacks_c_q[p]),
        rollbacks_q[p][LowW-1:0]
      };
      drained_lo_now[p] = {
        drained_lo_q[p][StatCntW-1:LowW] + (StatCntW - LowW)'(drained_c_q[p]),
        drained_lo_q[p][LowW-1:0]
      };
      drained_hi_carry[p] = drained_carry_q[p] ||
                            (drained_c_q[p] && (&drained_lo_q[p][StatCntW-1:LowW]));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commits_q       <= '0;
      rollbacks_q     <= '0;
      drained_lo_q    <= '0;
      drained_hi_q    <= '0;
      commits_c_q     <= '0;
      rollbacks_c_q   <= '0;
      drained_c_q     <= '0;
      drained_carry_q <= '0;
      drained_latch_q <= '0;
    end else begin
      for (int p = 0; p < NumPairs; p++) begin
        {commits_c_q[p], commits_q[p][LowW-1:0]} <=
            (LowW + 1)'(commits_q[p][LowW-1:0]) + (LowW + 1)'(pair_stat_i[p].commit);
        commits_q[p][StatCntW-1:LowW] <=
            commits_q[p][StatCntW-1:LowW] + (StatCntW - LowW)'(commits_c_q[p]);
        {rollbacks_c_q[p], rollbacks_q[p][LowW-1:0]} <=
            (LowW + 1)'(rollbacks_q[p][LowW-1:0]) + (LowW + 1)'(pair_stat_i[p].rollback);
        rollbacks_q[p][StatCntW-1:LowW] <=
            rollbacks_q[p][StatCntW-1:LowW] + (StatCntW - LowW)'(rollbacks_c_q[p]);
        {drained_c_q[p], drained_lo_q[p][LowW-1:0]} <=
            (LowW + 1)'(drained_lo_q[p][LowW-1:0]) + (LowW + 1)'(pair_stat_i[p].drained);
        drained_lo_q[p][StatCntW-1:LowW] <=
            drained_lo_q[p][StatCntW-1:LowW] + (StatCntW - LowW)'(drained_c_q[p]);
        drained_carry_q[p] <= drained_c_q[p] && (&drained_lo_q[p][StatCntW-1:LowW]);
        drained_hi_q[p] <= drained_hi_q[p] + StatCntW'(drained_carry_q[p]);
      end
      for (int p = 0; p < NumPairs; p++) begin
        if (access && lo_read_q && (lo_pair_q == pair_t'(p))) begin
          drained_latch_q[p] <= hi_snap_q + StatCntW'(hi_carry_q);
        end
      end
    end
  end

  // high word taken with the low read at setup and latched in the access phase, to keep the
  // address decode off the latch enables
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lo_read_q  <= 1'b0;
      lo_pair_q  <= '0;
      hi_snap_q  <= '0;
      hi_carry_q <= 1'b0;
    end else if (setup) begin
      lo_read_q  <= !apb_req_i.pwrite && (kind == RegPairDrainedLo);
      lo_pair_q  <= pair_idx;
      hi_snap_q  <= sel_drained_hi;
      hi_carry_q <= sel_hi_carry;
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
      if (write_en && (kind == RegPairCtrl) && (pair_idx == pair_t'(p))) begin
        enable_next_o[p] = wr_ctrl[p][0];
        fence_clear_next_o[p] = wr_ctrl[p][1];
      end
    end
  end
  assign fw_o        = fw_q;
  assign irq_route_o = irq_q;
  assign locked_o    = lock_q;
  assign inj_o       = inj_q;

  // apb protocol and register invariants
  `EB_ASSERT(apb_access_follows_setup, apb_req_i.psel && apb_req_i.penable |-> $past(apb_req_i.psel
                                                                                        ))
  `EB_ASSERT(apb_addr_stable, apb_req_i.psel && apb_req_i.penable && !$past(apb_req_i.penable)
                              |-> $stable(apb_req_i.paddr) && $stable(apb_req_i.pwrite))
  `EB_ASSERT(lock_sticky, lock_q |=> lock_q)
  `EB_ASSERT(fence_clear_pulse, fence_clear_q != '0 |=> fence_clear_q == '0 || !$stable
                                (fence_clear_q))
  `EB_ASSERT(ras_request_in_setup, ras_req_o.valid |=> apb_req_i.psel && apb_req_i.penable)
  `EB_ASSERT_KNOWN(pready_known, apb_rsp_o.pready)

endmodule
