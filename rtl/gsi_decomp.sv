// Dictionary decompressor and bundle output register
//
// The bundle in X is split into its slots from the header's slot count and compressed mask, and
// every compressed slot is looked up in the 256-word dictionary through its own read port, so a
// bundle with four compressed slots still takes one cycle. The expanded bundle is registered in D,
// which drives the bundle port and holds until decode takes it. An execute redirect empties D and
// drops the bundle in X. A second bank of words sits beside the dictionary, and a swap exchanges the
// contents of the two banks in one cycle, so the read ports always read the same flops.
module gsi_decomp
  import gsi_pkg::*;
#(
    parameter  bit          DECOMP_EN  = 1'b1,
    parameter  int unsigned DICT_DEPTH = DICT_ENTRIES,
    localparam int unsigned DICT_W     = $clog2(DICT_DEPTH)
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_flush,
    input  logic                         i_raw_valid,
    input  raw_bundle_t                  i_raw,
    output logic                         o_raw_ready,
    output logic                         o_valid,
    output bundle_t                      o_bundle,
    input  logic                         i_ready,
    input  logic                         i_hold,
    output logic                         o_load,
    output bundle_t                      o_load_bundle,
    input  logic                         i_dict_we,
    input  logic                         i_dict_alt,
    input  logic        [DICT_IDX_W-1:0] i_dict_addr,
    input  logic        [          31:0] i_dict_wdata,
    output logic        [          31:0] o_dict_rdata,
    input  logic                         i_dict_swap
);

  header_t                 header;
  logic    [MAX_SLOTS-1:0] present;
  logic    [MAX_SLOTS-1:0] compressed;
  parcel_t [MAX_SLOTS-1:0] slot_low;
  parcel_t [MAX_SLOTS-1:0] slot_high;
  slot_t   [MAX_SLOTS-1:0] expanded;
  slot_t   [MAX_SLOTS-1:0] slot_value;
  bundle_t                 bundle_nxt;
  bundle_t                 bundle_r;
  logic                    valid_nxt;
  logic                    valid_r;
  logic                    load;

  assign header  = header_t'(i_raw.parcels[0]);
  assign present = 4'b1111 >> (2'd3 - header.slots_m1);

  // slot location
  // Slot n starts at parcel 2n+1 less one parcel for each compressed slot before it.
  always_comb begin
    for (int slot = 0; slot < MAX_SLOTS; slot++) begin
      logic [2:0] earlier;
      logic [3:0] start;
      earlier = 3'd0;
      for (int prior = 0; prior < slot; prior++) begin
        earlier = earlier + {2'b0, compressed[prior]};
      end
      start = 4'(2 * slot + 1) - {1'b0, earlier};
      slot_low[slot] = i_raw.parcels[start];
      slot_high[slot] = i_raw.parcels[start+4'd1];
    end
  end

  // dictionary
  if (DECOMP_EN) begin : g_dict
    // Both banks are packed arrays of flops, so that they are never mapped to a single-port macro.
    // They are not reset, and their contents are undefined until software writes them.
    slot_t [DICT_DEPTH-1:0] dict_r;
    slot_t [DICT_DEPTH-1:0] alt_r;
    logic                   dict_write;
    logic                   alt_write;
    logic  [    DICT_W-1:0] index;

    assign dict_write = i_dict_we && !i_dict_alt;
    assign alt_write  = i_dict_we && i_dict_alt;
    assign index      = i_dict_addr[DICT_W-1:0];

    // active bank
    always_ff @(posedge i_clk) begin
      if (i_dict_swap) begin
        dict_r <= alt_r;
      end else if (dict_write) begin
        dict_r[index] <= i_dict_wdata;
      end
    end

    // alternate bank
    always_ff @(posedge i_clk) begin
      if (i_dict_swap) begin
        alt_r <= dict_r;
      end else if (alt_write) begin
        alt_r[index] <= i_dict_wdata;
      end
    end

    always_comb begin
      for (int slot = 0; slot < MAX_SLOTS; slot++) begin
        cslot_t cslot;
        cslot = cslot_t'(slot_low[slot]);
        expanded[slot] = dict_r[cslot.index[DICT_W-1:0]] ^ {24'b0, cslot.operand};
      end
    end

    assign compressed   = header.cmask;
    assign o_dict_rdata = i_dict_alt ? alt_r[index] : dict_r[index];

  end else begin : g_no_dict
    // The aligner faults every compressed slot in this build, so slots are located as full ones.
    assign compressed   = '0;
    assign expanded     = '0;
    assign o_dict_rdata = '0;

    logic unused_dict;
    assign unused_dict = ^{i_dict_we, i_dict_alt, i_dict_addr, i_dict_wdata, i_dict_swap};
  end

  // slot select
  always_comb begin
    for (int slot = 0; slot < MAX_SLOTS; slot++) begin
      if (!present[slot]) begin
        slot_value[slot] = '0;
      end else if (compressed[slot]) begin
        slot_value[slot] = expanded[slot];
      end else begin
        slot_value[slot] = {slot_high[slot], slot_low[slot]};
      end
    end
  end

  // next D content
  always_comb begin
    bundle_nxt             = '0;
    bundle_nxt.pc          = i_raw.pc;
    bundle_nxt.len         = i_raw.len;
    bundle_nxt.header      = header;
    bundle_nxt.slot        = slot_value;
    bundle_nxt.slot_valid  = present;
    bundle_nxt.fault       = i_raw.fault;
    bundle_nxt.pred_next   = i_raw.pred_next;
    bundle_nxt.pred_taken  = i_raw.pred_taken;
    bundle_nxt.static_mode = i_raw.static_mode;
    bundle_nxt.lbuf_en     = i_raw.lbuf_en;
    bundle_nxt.btb_hit     = i_raw.btb_hit;
    bundle_nxt.btb_way     = i_raw.btb_way;
    bundle_nxt.ckpt        = i_raw.ckpt;
  end

  // D register
  // The X register holds while the loop buffer delivers, so the decompressor stays idle.
  assign o_raw_ready = !i_hold && (!valid_r || i_ready);
  assign load        = i_raw_valid && o_raw_ready;
  assign valid_nxt   = !i_flush && (load || (valid_r && !i_ready));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      bundle_r <= bundle_nxt;
    end
  end

  assign o_valid       = valid_r;
  assign o_bundle      = bundle_r;
  assign o_load        = load && !i_flush;
  assign o_load_bundle = bundle_nxt;

  logic unused_raw;
  assign unused_raw = ^i_raw.ftq;

  // assertions
`ifndef SYNTHESIS
  // verilog_format: off
  a_valid_known : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !$isunknown(o_valid));

  a_hold_until_taken : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_rst_n && o_valid && !i_ready && !i_flush) |=> (!i_rst_n || (o_valid &&
      (o_bundle === $past(o_bundle)))));

  a_hold_no_move : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_hold |-> !load);

  a_flush_empties : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_flush |=> !o_valid);

  a_swap_no_write : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_dict_swap |-> !i_dict_we);

  // The exchange must fall where no deliverable bundle is expanded, so X is empty in the cycle of
  // the exchange and in the cycle after it.
  a_swap_x_empty : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_dict_swap |-> !i_raw_valid);

  a_swap_x_empty_next : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_dict_swap |=> !i_raw_valid);

  a_raw_len : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_raw_valid && (i_raw.fault == FAULT_NONE)) |-> (i_raw.len == bundle_len(header)));

  if (DECOMP_EN) begin : g_dict_check
    a_swap_exchanges : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dict_swap |=> ((g_dict.dict_r === $past(g_dict.alt_r))
                       && (g_dict.alt_r === $past(g_dict.dict_r))));

    a_active_held : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!i_dict_swap && !g_dict.dict_write) |=> $stable(g_dict.dict_r));

    a_alt_held : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!i_dict_swap && !g_dict.alt_write) |=> $stable(g_dict.alt_r));
  end

  if (!DECOMP_EN) begin : g_no_dict_check
    a_no_compressed : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_raw_valid && (i_raw.fault == FAULT_NONE)) |-> (header.cmask == 4'd0));

    a_no_swap : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_dict_swap);
  end
  // verilog_format: on
`endif

endmodule
