`include "eb_assert.svh"

module eb_capture_page
  import eb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // the incoming aw, taken as the new page when accepted
    input logic  take_i,
    input addr_t addr_i,
    input logic  atomic_i,
    input logic  burst_ok_i,

    input fw_table_t fw_i,
    input domain_t   domain_i,

    // the aw lies in the last page, and its classification from that page
    output logic       hit_o,
    output req_class_e cls_o,
    output err_kind_e  err_o,
    output axi_resp_e  resp_o,
    output logic       region_err_o
);

  // a write beat is taken with its aw only when the aw stays in the page of the core's previous
  // aw; the region of that page is looked up from the register and the result registered, so a
  // new page waits two cycles for its result and a change of the region table reaches the result
  // one cycle late
  localparam logic [2:0] FullSize = 3'($clog2(StrbW));

  logic      [AddrW-1:RegionGranW] page_q;
  logic                            page_valid_q;
  logic                            ready_q;
  logic                            same_page;
  logic                            lookup_device;
  logic                            lookup_shared;
  err_kind_e                       lookup_err;
  axi_resp_e                       lookup_resp;
  logic                            device_q;
  logic                            shared_q;
  err_kind_e                       region_err_q;
  axi_resp_e                       region_resp_q;

  assign same_page = page_valid_q && (addr_i[AddrW-1:RegionGranW] == page_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      page_q       <= '0;
      page_valid_q <= 1'b0;
      ready_q      <= 1'b0;
    end else begin
      if (take_i) begin
        page_q       <= addr_i[AddrW-1:RegionGranW];
        page_valid_q <= 1'b1;
      end
      ready_q <= page_valid_q && !(take_i && !same_page);
    end
  end

  // verilator lint_off PINCONNECTEMPTY
  // the lookup takes a legal shape and gives the region's attributes; the burst check and the
  // atomic flag are the incoming aw's own
  eb_capture_class u_page_class (
      .addr_i    ({page_q, RegionGranW'(0)}),
      .len_i     (8'd0),
      .size_i    (FullSize),
      .burst_i   (BurstIncr),
      .atomic_i  (1'b0),
      .fw_i      (fw_i),
      .domain_i  (domain_i),
      .cls_o     (),
      .err_o     (lookup_err),
      .resp_o    (lookup_resp),
      .burst_ok_o(),
      .device_o  (lookup_device),
      .shared_o  (lookup_shared)
  );
  // verilator lint_on PINCONNECTEMPTY

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      device_q      <= 1'b0;
      shared_q      <= 1'b0;
      region_err_q  <= ErrNone;
      region_resp_q <= RespOkay;
    end else begin
      device_q      <= lookup_device;
      shared_q      <= lookup_shared;
      region_err_q  <= lookup_err;
      region_resp_q <= lookup_resp;
    end
  end

  assign hit_o = ready_q && same_page;
  assign region_err_o = region_err_q != ErrNone;

  always_comb begin
    if (atomic_i) begin
      cls_o = shared_q ? ClsAtomShared : ClsAtomPriv;
    end else if (device_q) begin
      cls_o = ClsDevice;
    end else begin
      cls_o = ClsCache;
    end
    err_o  = region_err_q;
    resp_o = region_resp_q;
    if ((region_err_q == ErrNone) && !burst_ok_i) begin
      err_o  = ErrBurst;
      resp_o = RespSlvErr;
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  // only the page bits of the address are compared
  logic [RegionGranW-1:0] offset_unused;
  // verilator lint_on UNUSEDSIGNAL

  assign offset_unused = addr_i[RegionGranW-1:0];

  `EB_ASSERT(a_page_known, page_valid_q |-> !$isunknown(page_q))

endmodule
