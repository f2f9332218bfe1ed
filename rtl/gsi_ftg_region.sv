// FTG region lookup
// The attributes of both packets of the block in T and of the packet before it, from the TCM
// window and the region table. The lowest-numbered enabled region that holds a page wins.
module gsi_ftg_region
  import gsi_pkg::*;
#(
    parameter int unsigned        TCM_BANK_BYTES = 65536,
    parameter logic        [31:0] TCM_BASE       = 32'h0000_0000
) (
    input  region_cfg_t [REGIONS-1:0] i_region_cfg,
    input  logic                      i_static_all,
    input  pkt_addr_t                 i_pkt,
    output pkt_attr_t   [        1:0] o_attr,
    output pkt_attr_t                 o_before_attr
);

  // byte address bit above the TCM
  localparam int unsigned TCM_LSB = $clog2(2 * TCM_BANK_BYTES);
  localparam int unsigned PAGE_LSB = 8;
  localparam int unsigned PAGE_W = PKT_W - PAGE_LSB;

  typedef logic [PAGE_W-1:0] page_t;

  // region attributes of one packet
  function automatic pkt_attr_t region_attr(page_t page, region_cfg_t [REGIONS-1:0] cfg,
                                            logic static_all);
    pkt_attr_t attr;
    attr = '0;
    attr.in_tcm = (page[PAGE_W-1:TCM_LSB-12] == TCM_BASE[XLEN-1:TCM_LSB]);
    for (int r = REGIONS - 1; r >= 0; r--) begin
      if (cfg[r].enable && (page >= cfg[r].base) && (page <= cfg[r].limit)) begin
        attr.hit         = 1'b1;
        attr.region      = REGION_IDX_W'(r);
        attr.static_mode = cfg[r].static_mode;
        attr.encrypted   = cfg[r].encrypted;
        attr.key_slot    = cfg[r].key_slot;
      end
    end
    attr.static_mode = attr.static_mode || static_all;
    return attr;
  endfunction

  // page of the first or second packet of a block
  function automatic page_t page_of(pkt_addr_t pkt, logic second);
    return pkt[PKT_W-1:PAGE_LSB] + PAGE_W'(second && (pkt[PAGE_LSB-1:0] == '1));
  endfunction

  // page of the packet before a block
  function automatic page_t page_before(pkt_addr_t pkt);
    return pkt[PKT_W-1:PAGE_LSB] - PAGE_W'(pkt[PAGE_LSB-1:0] == '0);
  endfunction

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      o_attr[p] = region_attr(page_of(i_pkt, p[0]), i_region_cfg, i_static_all);
    end
    o_before_attr = region_attr(page_before(i_pkt), i_region_cfg, i_static_all);
  end

endmodule
