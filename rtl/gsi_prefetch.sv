// Next-two-line prefetcher
//
// We follow the line of the latest demand lookup in the external window and offer lines L+1 and
// L+2 to the cache, one a cycle, until the cache reports each one present or requested. The
// lookup is registered first and both candidates are checked against the regions when L changes,
// so an offer only muxes registered state. Nothing is offered while parked on a wait bundle, while
// the Q-Channel is not in run or with the key slot of an encrypted region empty. The park is
// registered into a stop that the cache uses to drop prefetch reads not yet presented, and both
// the park and the Q-Channel stop make us forget L.
module gsi_prefetch
  import gsi_pkg::*;
#(
    parameter int unsigned        TCM_BANK_BYTES = 65536,
    parameter logic        [31:0] TCM_BASE       = 32'h0000_0000
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  region_cfg_t [  REGIONS-1:0] i_region_cfg,
    input  logic                        i_enable,
    input  logic                        i_run,
    input  logic        [KEY_SLOTS-1:0] i_key_loaded,
    input  logic                        i_flush,
    input  logic                        i_park,
    input  logic                        i_parked,
    input  logic                        i_wake,
    input  logic        [          1:0] i_lookup,
    input  pkt_addr_t                   i_lookup_pkt,
    input  pkt_addr_t                   i_lookup_next,
    input  pkt_attr_t   [          1:0] i_lookup_attr,
    output logic                        o_pf_valid,
    output xread_t                      o_pf,
    input  logic                        i_pf_done,
    output logic                        o_stop
);

  localparam int unsigned TCM_LSB = $clog2(2 * TCM_BANK_BYTES);
  localparam int unsigned PAGE_LSB = 12;
  localparam int unsigned LINE_LSB = 5;

  // demand line, registered
  logic                          demand_valid;
  line_addr_t                    demand_line;
  logic       [REGION_IDX_W-1:0] demand_region;
  logic                          demand_valid_r;
  line_addr_t                    demand_line_r;
  logic       [REGION_IDX_W-1:0] demand_region_r;

  // tracked line and its two candidates
  logic                          new_line;
  logic                          cur_valid_r;
  line_addr_t                    cur_line_r;
  logic       [             1:0] cand_ok;
  xread_t     [             1:0] cand;
  logic       [             1:0] cand_ok_r;
  xread_t     [             1:0] cand_r;
  logic                          step_r;
  logic                          step_nxt;
  logic                          done_r;
  logic                          done_nxt;

  // sleep stop
  logic                          stop_r;
  logic                          stop_nxt;
  logic                          forget;

  // latest external line looked up, lane 1 being the later one
  always_comb begin
    demand_valid  = 1'b0;
    demand_line   = i_lookup_pkt[PKT_W-1:1];
    demand_region = i_lookup_attr[0].region;
    if (i_lookup[0] && i_lookup_attr[0].hit) begin
      demand_valid = 1'b1;
    end
    if (i_lookup[1] && i_lookup_attr[1].hit) begin
      demand_valid  = 1'b1;
      demand_line   = i_lookup_next[PKT_W-1:1];
      demand_region = i_lookup_attr[1].region;
    end
  end

  // only lines matter here
  logic unused_halves;
  assign unused_halves = i_lookup_pkt[0] ^ i_lookup_next[0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      demand_valid_r <= 1'b0;
    end else begin
      demand_valid_r <= demand_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    demand_line_r   <= demand_line;
    demand_region_r <= demand_region;
  end

  // candidates L+1 and L+2: the lowest enabled region that holds the page must be L's
  always_comb begin
    for (int step = 0; step < 2; step++) begin
      addr_t                    addr;
      logic                     match;
      logic  [REGION_IDX_W-1:0] region;
      cand[step]      = '0;
      cand[step].line = demand_line_r + line_addr_t'(step + 1);
      addr            = {cand[step].line, {LINE_LSB{1'b0}}};
      match           = 1'b0;
      region          = '0;
      for (int index = REGIONS - 1; index >= 0; index--) begin
        if (i_region_cfg[index].enable &&
            (addr[XLEN-1:PAGE_LSB] >= i_region_cfg[index].base) &&
            (addr[XLEN-1:PAGE_LSB] <= i_region_cfg[index].limit)) begin
          match  = 1'b1;
          region = REGION_IDX_W'(index);
        end
      end
      cand[step].encrypted = i_region_cfg[region].encrypted;
      cand[step].key_slot = i_region_cfg[region].key_slot;
      cand[step].nonce = i_region_cfg[region].nonce;
      cand_ok[step] = match && (region == demand_region_r) &&
                      ((addr >> TCM_LSB) != (TCM_BASE >> TCM_LSB)) &&
                      (cand[step].line > demand_line_r);
    end
  end

  // A new L restarts at L+1, and each offer the cache takes moves on to the next.
  assign new_line = demand_valid_r && (!cur_valid_r || (demand_line_r != cur_line_r)) && !forget;

  always_comb begin
    step_nxt = step_r;
    done_nxt = done_r;
    if (i_pf_done) begin
      step_nxt = 1'b1;
      done_nxt = step_r;
    end
    if (new_line) begin
      step_nxt = 1'b0;
      done_nxt = 1'b0;
    end
  end

  // The stop starts with the park correction and ends once the front end has left the park.
  assign stop_nxt = !i_flush && (i_park || (stop_r && i_parked && !i_wake));

  // Regions and keys can change while stopped, so the candidates are taken again afterwards.
  assign forget   = stop_r || !i_run;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_valid_r <= 1'b0;
      cand_ok_r   <= '0;
      step_r      <= 1'b0;
      done_r      <= 1'b1;
      stop_r      <= 1'b0;
    end else begin
      if (forget) begin
        cur_valid_r <= 1'b0;
      end else if (new_line) begin
        cur_valid_r <= 1'b1;
        cand_ok_r   <= cand_ok;
      end
      step_r <= step_nxt;
      done_r <= done_nxt;
      stop_r <= stop_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (new_line) begin
      cur_line_r <= demand_line_r;
      cand_r     <= cand;
    end
  end

  // offer
  assign o_pf = cand_r[step_r];
  assign o_pf_valid = cur_valid_r && !done_r && cand_ok_r[step_r] && i_enable && i_run &&
                      !stop_r && !i_park && (!o_pf.encrypted || i_key_loaded[o_pf.key_slot]);

  assign o_stop = stop_r;

  // assertions
`ifndef SYNTHESIS
  a_done_needs_offer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pf_done |-> o_pf_valid);
  // The window is checked as a line difference, because cur_line_r + 2 wraps to line 0 when L is
  // one of the last lines of the address space. No offer wraps, because the top of the address
  // space ends the region of L.
  a_offer_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pf_valid |-> ((o_pf.line > cur_line_r) &&
                    ((o_pf.line - cur_line_r) <= line_addr_t'(2))));
  a_no_offer_while_parked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stop_r |-> !o_pf_valid);
  a_no_offer_from_park :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_park |-> !o_pf_valid);
  a_stop_forgets_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) forget |=> !cur_valid_r);
`endif

endmodule
