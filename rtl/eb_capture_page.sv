`include "eb_assert.svh"

module eb_capture_page
  import eb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic  take_i,
    input addr_t addr_i,
    input logic  atomic_i,
    input logic  burst_ok_i,

    input fw_table_t fw_i,
    input domain_t   domain_i,

    output logic cache_o
);

  localparam logic [2:0] FullSize = 3'($clog2(StrbW));

  typedef logic [AddrW-1:RegionGranW] page_t;

  typedef struct packed {
    logic      device;
    err_kind_e err;
  } verdict_t;

  page_t    page_q;
  page_t    page_next_q;
  logic     page_valid_q;
  logic     moved_q;
  logic     cache_q;
  logic     next_cache_q;
  verdict_t lookup;
  verdict_t lookup_next;
  logic     same_page;
  logic     next_page;
  logic     moved;

  assign same_page = page_valid_q && (addr_i[AddrW-1:RegionGranW] == page_q);
  assign next_page = page_valid_q && (addr_i[AddrW-1:RegionGranW] == page_next_q);
  assign moved = take_i && !same_page;

  // the page of the last aw and the one after it are both looked up, so a stream that walks into
  // the next page keeps a known page; the next page is counted in a register of its own, so its
  // verdict is ready two cycles after a move
  // verilator lint_off PINCONNECTEMPTY
  eb_capture_class u_page_class (
      .addr_i    ({page_q, RegionGranW'(0)}),
      .len_i     (8'd0),
      .size_i    (FullSize),
      .burst_i   (BurstIncr),
      .atomic_i  (1'b0),
      .fw_i      (fw_i),
      .domain_i  (domain_i),
      .cls_o     (),
      .err_o     (lookup.err),
      .resp_o    (),
      .burst_ok_o(),
      .device_o  (lookup.device),
      .shared_o  ()
  );

  eb_capture_class u_next_class (
      .addr_i    ({page_next_q, RegionGranW'(0)}),
      .len_i     (8'd0),
      .size_i    (FullSize),
      .burst_i   (BurstIncr),
      .atomic_i  (1'b0),
      .fw_i      (fw_i),
      .domain_i  (domain_i),
      .cls_o     (),
      .err_o     (lookup_next.err),
      .resp_o    (),
      .burst_ok_o(),
      .device_o  (lookup_next.device),
      .shared_o  ()
  );
  // verilator lint_on PINCONNECTEMPTY

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      page_q       <= '0;
      page_next_q  <= '0;
      page_valid_q <= 1'b0;
      moved_q      <= 1'b0;
      cache_q      <= 1'b0;
      next_cache_q <= 1'b0;
    end else begin
      if (take_i) begin
        page_q <= addr_i[AddrW-1:RegionGranW];
      end
      page_next_q <= page_q + 1'b1;
      page_valid_q <= page_valid_q || take_i;
      moved_q <= moved;
      cache_q <= page_valid_q && !moved && !lookup.device && (lookup.err == ErrNone);
      next_cache_q <= page_valid_q && !moved && !moved_q && !lookup_next.device &&
                      (lookup_next.err == ErrNone);
    end
  end

  // The arriving aw is a plain cacheable write in a known page. Both pages are classified into
  // registers, so the aw meets only the page compares and a few gates on its way to the head
  // request.
  assign cache_o = !atomic_i && burst_ok_i &&
                   ((same_page && cache_q) || (next_page && next_cache_q));

  // verilator lint_off UNUSEDSIGNAL
  // only the page bits of the address are compared
  logic [RegionGranW-1:0] offset_unused;
  // verilator lint_on UNUSEDSIGNAL

  assign offset_unused = addr_i[RegionGranW-1:0];

  `EB_ASSERT(a_page_known, page_valid_q |-> !$isunknown(page_q))
  `EB_ASSERT(a_pages_apart, next_cache_q |-> page_next_q != page_q)

endmodule
