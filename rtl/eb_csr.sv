`include "eb_assert.svh"

module eb_csr
  import eb_pkg::*;
  import eb_csr_pkg::*;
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

  localparam csr_word_t IdValue = 32'h4542_0100;

  typedef enum logic [1:0] {
    RasIdle,
    RasRequest,
    RasAnswer
  } ras_state_e;

  apb_req_t                req_q;
  logic                    ended_q;
  logic                    armed_q;
  logic                    armed_d;
  logic                    pready_q;
  csr_word_t               rdata_q;
  logic                    err_q;
  ras_state_e              ras_state_d;
  ras_state_e              ras_state_q;
  csr_reg_e                kind;
  logic       [IndexW-1:0] index;
  logic                    sel;
  logic                    setup;
  logic                    access;
  logic                    write_en;
  logic                    read_only;
  logic                    err;
  csr_word_t               cur;
  csr_word_t               cfg_rdata;
  csr_word_t               stat_rdata;
  logic                    cfg_write_err;

  // The request is registered as it arrives and decoded from the register, so every transfer
  // takes one wait state. The register still shows the access that completed in the cycle
  // after its PREADY, and ended_q hides it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q   <= '0;
      ended_q <= 1'b0;
    end else begin
      req_q   <= apb_req_i;
      ended_q <= access && pready_q;
    end
  end

  assign sel = req_q.psel && !ended_q;

  // address map
  always_comb begin
    logic [MapW-1:0] offset;
    offset = req_q.paddr[MapW-1:0];
    kind   = RegNone;
    index  = '0;
    if (req_q.paddr[ApbAddrW-1:MapW] == '0 && req_q.paddr[1:0] == 2'b00) begin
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

  // protection attributes are not checked
  logic unused_pprot;

  assign unused_pprot = ^req_q.pprot;

  // read value
  always_comb begin
    cur       = cfg_rdata | stat_rdata;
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
      RegPairStatus, RegPairCommits, RegPairRollbacks, RegPairDrainedLo, RegPairDrainedHi: begin
        read_only = 1'b1;
      end
      default: begin
        read_only = 1'b0;
      end
    endcase
  end

  assign err = (kind == RegNone) || (req_q.pwrite && (read_only || cfg_write_err));

  // an access phase whose setup fell in reset is taken as a late setup and answered a cycle later
  assign setup = sel && (!req_q.penable || !armed_q);
  assign access = sel && req_q.penable && armed_q;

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

  assign write_en = access && req_q.pwrite && !err_q && (kind != RegRas);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rdata_q <= '0;
      err_q   <= 1'b0;
    end else if (setup) begin
      rdata_q <= req_q.pwrite ? '0 : cur;
      err_q   <= err;
    end else if (ras_state_q == RasRequest) begin
      rdata_q <= ras_rsp_i.rdata;
      err_q   <= ras_rsp_i.err;
    end
  end

  // ras window, one wait state more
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

  // the request leaves in the first access cycle, and eb_ras registers it to act in the second,
  // whose answer is registered here
  always_comb begin
    ras_req_o       = '0;
    ras_req_o.valid = setup && (kind == RegRas);
    if (ras_req_o.valid) begin
      ras_req_o.write = req_q.pwrite;
      ras_req_o.addr  = req_q.paddr[RegWinW-1:0];
      ras_req_o.wdata = req_q.pwdata;
      ras_req_o.strb  = req_q.pstrb;
    end
  end

  assign apb_rsp_o.pready  = pready_q;
  assign apb_rsp_o.prdata  = rdata_q;
  assign apb_rsp_o.pslverr = err_q;

  // configuration registers
  eb_csr_cfg u_cfg (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .kind_i            (kind),
      .index_i           (index),
      .wdata_i           (req_q.pwdata),
      .strb_i            (req_q.pstrb),
      .write_en_i        (write_en),
      .rdata_o           (cfg_rdata),
      .write_err_o       (cfg_write_err),
      .pair_cfg_o        (pair_cfg_o),
      .fence_clear_o     (fence_clear_o),
      .enable_next_o     (enable_next_o),
      .fence_clear_next_o(fence_clear_next_o),
      .fw_o              (fw_o),
      .irq_route_o       (irq_route_o),
      .locked_o          (locked_o),
      .inj_o             (inj_o),
      .inj_done_i        (inj_done_i)
  );

  // event counters
  eb_csr_stat u_stat (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .pair_stat_i(pair_stat_i),
      .kind_i     (kind),
      .pair_i     (pair_t'(index)),
      .setup_i    (setup),
      .access_i   (access),
      .write_i    (req_q.pwrite),
      .rdata_o    (stat_rdata)
  );

  // apb protocol
  `EB_ASSERT(apb_access_follows_setup, apb_req_i.psel && apb_req_i.penable |-> $past(apb_req_i.psel
                                                                                        ))
  `EB_ASSERT(apb_addr_stable, apb_req_i.psel && apb_req_i.penable && !$past(apb_req_i.penable)
                              |-> $stable(apb_req_i.paddr) && $stable(apb_req_i.pwrite))
  `EB_ASSERT(ras_request_in_access, ras_req_o.valid |-> apb_req_i.psel && apb_req_i.penable)
  `EB_ASSERT(no_ready_outside_access, pready_q |-> apb_req_i.psel && apb_req_i.penable)
  `EB_ASSERT_KNOWN(pready_known, apb_rsp_o.pready)

endmodule
