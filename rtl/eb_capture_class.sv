`include "eb_assert.svh"

module eb_capture_class
  import eb_pkg::*;
(
    input  addr_t            addr_i,
    input  logic       [7:0] len_i,
    input  logic       [2:0] size_i,
    input  axi_burst_e       burst_i,
    input  logic             atomic_i,
    input  fw_table_t        fw_i,
    input  domain_t          domain_i,
    output req_class_e       cls_o,
    output err_kind_e        err_o,
    output axi_resp_e        resp_o,
    output logic             burst_ok_o,
    output logic             device_o,
    output logic             shared_o
);

  localparam logic [2:0] FullSize = 3'($clog2(StrbW));

  logic       [NumRegions-1:0] hit;
  logic                        any_hit;
  // verilator lint_off UNUSEDSIGNAL
  // only the attributes of the winning region are used, and the page offset above the line
  // offset does not matter
  fw_region_t                  region;
  addr_t                       addr_unused;
  // verilator lint_on UNUSEDSIGNAL

  assign addr_unused = addr_i;
  logic burst_ok;

  // region lookup, the lowest index wins
  always_comb begin
    for (int r = 0; r < NumRegions; r++) begin
      hit[r] = fw_i[r].en && (addr_i[AddrW-1:RegionGranW] >= fw_i[r].base) &&
               (addr_i[AddrW-1:RegionGranW] <= fw_i[r].limit);
    end
  end

  always_comb begin
    region = '0;
    for (int r = NumRegions - 1; r >= 0; r--) begin
      if (hit[r]) begin
        region = fw_i[r];
      end
    end
  end

  assign any_hit = |hit;
  assign burst_ok_o = burst_ok;

  // bursts of up to four full beats inside one line, or one narrow beat; an exclusive access or
  // atomic has one beat
  always_comb begin
    logic [2:0] end_beat;
    end_beat = 3'(addr_i[LineOffW-1:BeatOffW]) + 3'(len_i[1:0]);
    burst_ok = (len_i < 8'(MaxCoreBeats)) && (size_i <= FullSize) &&
               ((len_i == '0) || (size_i == FullSize)) && (!atomic_i || (len_i == '0));
    case (burst_i)
      BurstIncr: burst_ok = burst_ok && (end_beat < 3'(BeatsPerLine));
      BurstWrap: begin
        burst_ok = burst_ok && ((len_i == 8'd1) || (len_i == 8'd3)) && (addr_i[BeatOffW-1:0] == '0);
      end
      default:   burst_ok = 1'b0;
    endcase
  end

  always_comb begin
    err_o  = ErrNone;
    resp_o = RespOkay;
    if (!any_hit) begin
      err_o  = ErrDecode;
      resp_o = RespDecErr;
    end else if (!region.allow[domain_i]) begin
      err_o  = ErrFirewall;
      resp_o = RespSlvErr;
    end else if (!burst_ok) begin
      err_o  = ErrBurst;
      resp_o = RespSlvErr;
    end
  end

  // an atomic in a device region is still an atomic
  always_comb begin
    if (atomic_i) begin
      cls_o = region.shared ? ClsAtomShared : ClsAtomPriv;
    end else if (region.device) begin
      cls_o = ClsDevice;
    end else begin
      cls_o = ClsCache;
    end
  end

  assign device_o = region.device;
  assign shared_o = region.shared;

endmodule
