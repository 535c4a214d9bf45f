`include "eb_assert.svh"

module eb_drain_fw
  import eb_pkg::*;
(
    input  fw_table_t                       fw_i,
    input  logic      [AddrW-1:RegionGranW] page_i,
    input  domain_t                         domain_i,
    output logic      [     NumRegions-1:0] hit_o,
    output logic      [     NumRegions-1:0] allow_o
);

  `EB_ASSERT_INIT(domain_index_fits, NumDomains == (1 << DomainW))

  // region compares
  always_comb begin
    for (int r = 0; r < NumRegions; r++) begin
      hit_o[r]   = fw_i[r].en && (page_i >= fw_i[r].base) && (page_i <= fw_i[r].limit);
      allow_o[r] = fw_i[r].allow[domain_i];
    end
  end

endmodule
