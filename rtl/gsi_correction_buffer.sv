// Correction buffer of the fetch path
// Four whole-row entries hold corrected rows that a retried bundle used. Fetch compares both lanes
// with the entries in A and takes the selected entry's row in L. Every entry is written back once as a
// full row when its array grants it, and stays until it is replaced in creation order or another
// unit writes or invalidates its row.
module gsi_correction_buffer
  import gsi_pkg::*;
  import gsi_ecc_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic     [1:0]           i_alloc_valid,
    input  ecc_loc_t [1:0]           i_alloc_loc,
    input  ecc_row_t [1:0]           i_alloc_row,
    input  logic     [1:0]           i_lookup_valid,
    input  ecc_loc_t [1:0]           i_lookup_loc,
    input  logic     [1:0]           i_l_way,
    output logic     [1:0]           o_l_hit,
    output ecc_row_t [1:0]           o_l_row,
    input  logic                     i_hold,
    output logic                     o_wb_valid,
    output ecc_loc_t                 o_wb_loc,
    output ecc_row_t                 o_wb_row,
    input  logic                     i_wb_grant,
    input  logic                     i_tcm_write_valid,
    input  ecc_loc_t                 i_tcm_write_loc,
    input  logic                     i_tcm_init,
    input  logic     [1:0][1:0]      i_cache_write_en,
    input  logic     [1:0][1:0][6:0] i_cache_write_set,
    input  logic     [2:0]           i_cache_clear_valid,
    input  logic     [2:0]           i_cache_clear_way,
    input  logic     [2:0][6:0]      i_cache_clear_set,
    input  logic                     i_cache_clear_all,
    input  ecc_loc_t                 i_probe_loc,
    output logic                     o_probe_hit
);

  localparam int unsigned ENTRIES = 4;
  localparam int unsigned SLOT_W = $clog2(ENTRIES);
  localparam int unsigned SET_W = 7;

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [ENTRIES-1:0] slots_t;

  // row writes and line clears of other units in this cycle
  typedef struct packed {
    logic                       tcm_valid;
    ecc_loc_t                   tcm_loc;
    logic                       tcm_init;
    logic [1:0][1:0]            cache_en;
    logic [1:0][1:0][SET_W-1:0] cache_set;
    logic [2:0]                 clear_valid;
    logic [2:0]                 clear_way;
    logic [2:0][SET_W-1:0]      clear_set;
    logic                       clear_all;
  } notice_t;

  function automatic logic row_written(ecc_loc_t loc, notice_t writes);
    logic written;
    written = 1'b0;
    if (!loc.cache) begin
      written = writes.tcm_init || (writes.tcm_valid && (writes.tcm_loc == loc));
    end else begin
      written = writes.clear_all;
      for (int way = 0; way < 2; way++) begin
        for (int half = 0; half < 2; half++) begin
          if (writes.cache_en[way][half] && (loc.unit == 1'(way)) && (loc.half == 1'(half)) &&
              (loc.row[SET_W-1:0] == writes.cache_set[way][half])) begin
            written = 1'b1;
          end
        end
      end
      for (int port = 0; port < 3; port++) begin
        if (writes.clear_valid[port] && (loc.unit == writes.clear_way[port]) &&
            (loc.row[SET_W-1:0] == writes.clear_set[port])) begin
          written = 1'b1;
        end
      end
    end
    return written;
  endfunction

  notice_t                notice;
  logic     [        1:0] alloc_keep;
  slot_t    [        1:0] alloc_slot;
  slots_t                 valid_r;
  slots_t                 pending_r;
  ecc_loc_t [ENTRIES-1:0] loc_r;
  ecc_row_t [ENTRIES-1:0] row_r;
  slot_t                  oldest_r;
  slot_t                  wb_slot_r;
  slots_t   [        1:0] select_r;
  logic                   wb_taken;

  always_comb begin
    notice.tcm_valid   = i_tcm_write_valid;
    notice.tcm_loc     = i_tcm_write_loc;
    notice.tcm_init    = i_tcm_init;
    notice.cache_en    = i_cache_write_en;
    notice.cache_set   = i_cache_write_set;
    notice.clear_valid = i_cache_clear_valid;
    notice.clear_way   = i_cache_clear_way;
    notice.clear_set   = i_cache_clear_set;
    notice.clear_all   = i_cache_clear_all;
  end

  // allocation
  // A row that another unit writes in this cycle gets no entry, because its corrected data is
  // already old. The kept allocations take the oldest slots in lane order.
  for (genvar lane = 0; lane < 2; lane++) begin : g_keep
    assign alloc_keep[lane] = i_alloc_valid[lane] && !row_written(i_alloc_loc[lane], notice);
  end

  assign alloc_slot[0] = oldest_r;
  assign alloc_slot[1] = alloc_keep[0] ? oldest_r + 1'b1 : oldest_r;
  assign wb_taken      = o_wb_valid && i_wb_grant;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      oldest_r <= '0;
    end else begin
      oldest_r <= oldest_r + SLOT_W'(alloc_keep[0]) + SLOT_W'(alloc_keep[1]);
    end
  end

  // entries
  // An allocation of a row that already has an entry takes a new slot and drops the old one, so the
  // row counts as the youngest.
  for (genvar slot = 0; slot < ENTRIES; slot++) begin : g_entry
    logic [1:0] take;
    logic [1:0] same_row;
    logic       removed;

    for (genvar lane = 0; lane < 2; lane++) begin : g_lane
      assign take[lane]     = alloc_keep[lane] && (alloc_slot[lane] == SLOT_W'(slot));
      assign same_row[lane] = alloc_keep[lane] && (i_alloc_loc[lane] == loc_r[slot]);
    end

    assign removed = row_written(loc_r[slot], notice) || (|same_row);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        valid_r[slot]   <= 1'b0;
        pending_r[slot] <= 1'b0;
      end else if (|take) begin
        valid_r[slot]   <= 1'b1;
        pending_r[slot] <= 1'b1;
      end else begin
        valid_r[slot] <= valid_r[slot] && !removed;
        pending_r[slot] <= pending_r[slot] && !removed &&
            !(wb_taken && (wb_slot_r == SLOT_W'(slot)));
      end
    end

    always_ff @(posedge i_clk) begin
      if (take[1]) begin
        loc_r[slot] <= i_alloc_loc[1];
        row_r[slot] <= i_alloc_row[1];
      end else if (take[0]) begin
        loc_r[slot] <= i_alloc_loc[0];
        row_r[slot] <= i_alloc_row[0];
      end
    end
  end

  // lookup in A, select in L
  // A retry drops A and L, so a lookup in the cycle of an allocation selects nothing. The entry's
  // contents then never change between its compare and its use.
  // The way of a cache read is known only in L, so A selects the entries of both ways and the
  // registered way of the hit picks one in L. An entry of a way holds the line that the way holds,
  // because every clear of the line removes it.
  for (genvar lane = 0; lane < 2; lane++) begin : g_lookup
    slots_t match;
    slots_t way_ok;
    slots_t use_slot;

    for (genvar slot = 0; slot < ENTRIES; slot++) begin : g_match
      assign match[slot] = i_lookup_valid[lane] && valid_r[slot] &&
          (loc_r[slot].cache == i_lookup_loc[lane].cache) &&
          (loc_r[slot].half == i_lookup_loc[lane].half) &&
          (loc_r[slot].row == i_lookup_loc[lane].row) &&
          (loc_r[slot].cache || (loc_r[slot].unit == i_lookup_loc[lane].unit));
      assign way_ok[slot] = !loc_r[slot].cache || (loc_r[slot].unit == i_l_way[lane]);
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        select_r[lane] <= '0;
      end else begin
        select_r[lane] <= (|i_alloc_valid) ? '0 : match;
      end
    end

    // An entry removed in A is not used in L, and fetch has marked the packet stale.
    assign use_slot = select_r[lane] & valid_r & way_ok;
    assign o_l_hit[lane] = |use_slot;

    always_comb begin
      o_l_row[lane] = '0;
      for (int slot = 0; slot < ENTRIES; slot++) begin
        o_l_row[lane] |= {$bits(ecc_row_t) {use_slot[slot]}} & row_r[slot];
      end
    end
  end

  // write-back
  // The offer moves on every cycle to the next pending entry, granted or not, so an entry whose
  // half fetch keeps busy holds up no other. The offered row comes from flops only.
  slot_t  wb_slot_nxt;
  slots_t waiting;

  assign waiting = valid_r & pending_r;

  always_comb begin
    wb_slot_nxt = wb_slot_r;
    for (int step = ENTRIES - 1; step >= 1; step--) begin
      if (waiting[wb_slot_r+SLOT_W'(step)]) wb_slot_nxt = wb_slot_r + SLOT_W'(step);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wb_slot_r <= '0;
    end else begin
      wb_slot_r <= wb_slot_nxt;
    end
  end

  assign o_wb_valid = waiting[wb_slot_r] && !i_hold;
  assign o_wb_loc   = loc_r[wb_slot_r];
  assign o_wb_row   = row_r[wb_slot_r];

  // scrubber probe
  always_comb begin
    o_probe_hit = 1'b0;
    for (int slot = 0; slot < ENTRIES; slot++) begin
      if (valid_r[slot] && (loc_r[slot] == i_probe_loc)) o_probe_hit = 1'b1;
    end
  end

`ifndef SYNTHESIS
  notice_t notice_r;
  logic    started_r;

  always_ff @(posedge i_clk) begin
    notice_r  <= notice;
    started_r <= i_rst_n;
  end

  for (genvar slot = 0; slot < ENTRIES; slot++) begin : g_check
    for (genvar other = slot + 1; other < ENTRIES; other++) begin : g_pair
      a_cbuf_one_per_row :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(valid_r[slot] && valid_r[other] && (loc_r[slot] == loc_r[other])));
    end

    a_cbuf_write_clears :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (started_r && valid_r[slot]) |-> !row_written(
        loc_r[slot], notice_r
    ));
    a_cbuf_pending_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_r[slot] |-> valid_r[slot]);
  end

  for (genvar lane = 0; lane < 2; lane++) begin : g_one_hit
    a_cbuf_one_hit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(g_lookup[lane].use_slot));
  end

  a_cbuf_alloc_rows_differ :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (&i_alloc_valid) |-> (i_alloc_loc[0] != i_alloc_loc[1]));
  a_cbuf_tcm_write_loc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_tcm_write_valid |-> !i_tcm_write_loc.cache);
  a_cbuf_idle_in_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_hold |-> !o_wb_valid);
  a_cbuf_grant_needs_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wb_grant |-> o_wb_valid);

  // A write-back granted together with another write of its row would be a second write of one half
  // in a cycle.
  a_cbuf_wb_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wb_taken |-> !(i_tcm_write_valid && (i_tcm_write_loc == o_wb_loc)) &&
      !(o_wb_loc.cache && i_cache_write_en[o_wb_loc.unit][o_wb_loc.half] &&
        (i_cache_write_set[o_wb_loc.unit][o_wb_loc.half] == o_wb_loc.row[SET_W-1:0])));
  a_cbuf_lookup_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_l_hit, o_wb_valid, o_probe_hit}
  ));
`endif

endmodule
