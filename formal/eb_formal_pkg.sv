package eb_formal_pkg;

  import eb_pkg::*;

  // firewall rule of the specification: the lowest-numbered enabled region holding the page
  // decides, and its allow bit of the domain passes the access
  function automatic logic fw_pass(fw_table_t fw, addr_t addr, domain_t domain);
    logic found;
    logic pass;
    found = 1'b0;
    pass  = 1'b0;
    for (int r = 0; r < NumRegions; r++) begin
      if (!found && fw[r].en && (addr[AddrW-1:RegionGranW] >= fw[r].base) &&
          (addr[AddrW-1:RegionGranW] <= fw[r].limit)) begin
        found = 1'b1;
        pass  = fw[r].allow[domain];
      end
    end
    return pass;
  endfunction

  // domain of a pair number, zero for a number beyond the build
  function automatic domain_t pair_domain(pair_cfg_t [NumPairs-1:0] cfg, pair_t pair);
    domain_t domain;
    domain = '0;
    for (int p = 0; p < NumPairs; p++) begin
      if (pair_t'(p) == pair) domain = cfg[p].domain;
    end
    return domain;
  endfunction

endpackage
