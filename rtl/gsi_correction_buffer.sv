// Correction buffer of the fetch path
// Four whole-row entries hold corrected rows that a retried bundle used. Fetch compares both lanes
// with the entries in A and takes the selected entry's row in L. Every entry is written back once
// as a full row when its array grants it. It stays until another unit writes or clears its row,
// or until a new entry finds the buffer full and replaces the oldest.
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
    input  ecc_notice_t              i_notice,
    input  ecc_loc_t                 i_probe_loc,
    output logic                     o_probe_hit
);

  localparam int unsigned ENTRIES = 4;
  localparam int unsigned SLOT_W = $clog2(ENTRIES);

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [ENTRIES-1:0] slots_t;

  logic     [        1:0] alloc_keep;
  slots_t                 valid_r;
  slots_t                 pending_r;
  ecc_loc_t [ENTRIES-1:0] loc_r;
  ecc_row_t [ENTRIES-1:0] row_r;
  slot_t                  wb_slot_r;
  logic                   wb_taken;

  // allocation
  // A row that another unit writes in this cycle gets no entry, because its corrected data is
  // already old, and a row that has an entry keeps it. A kept allocation takes a free slot, the
  // lowest first, and replaces the oldest entry only when none is free. Lane 0 goes first.
  typedef logic [ENTRIES-1:0][ENTRIES-1:0] order_t;

  // the lowest set slot, one-hot
  function automatic slots_t lowest(slots_t slots);
    slots_t pick;
    pick = '0;
    for (int slot = ENTRIES - 1; slot >= 0; slot--) begin
      if (slots[slot]) pick = slots_t'(1) << slot;
    end
    return pick;
  endfunction

  // the candidate that no other candidate is older than, one-hot
  function automatic slots_t oldest(slots_t among, order_t older);
    slots_t pick;
    pick = among;
    for (int slot = 0; slot < ENTRIES; slot++) begin
      for (int other = 0; other < ENTRIES; other++) begin
        if ((other != slot) && among[other] && older[other][slot]) pick[slot] = 1'b0;
      end
    end
    return pick;
  endfunction

  // the slots of both lanes, given the entries that stay and whether lane 0 allocates
  function automatic slots_t [1:0] pick_slots(slots_t kept, logic keep_first, order_t older);
    slots_t [1:0] take;
    slots_t       left;
    take[0] = (~kept != '0) ? lowest(~kept) : oldest(kept, older);
    left    = keep_first ? take[0] : '0;
    take[1] = ((~kept & ~left) != '0) ? lowest(~kept & ~left) : oldest(kept & ~left, older);
    return take;
  endfunction

  slots_t [1:0] held_match;
  slots_t [1:0] alloc_take;
  order_t       older_r;

  for (genvar lane = 0; lane < 2; lane++) begin : g_held
    for (genvar slot = 0; slot < ENTRIES; slot++) begin : g_held_slot
      assign held_match[lane][slot] = valid_r[slot] && (loc_r[slot] == i_alloc_loc[lane]);
    end
  end

  // The TCM row-write notice comes late from the TCM arbiter, so the entries that stay and the
  // allocation are worked out for both of its values and the notice only picks one. The cache
  // writes and clears come later still, from the fill, so they take no part in the choice of
  // slots. A slot chosen for a row that the cache writes in the same cycle is left empty, and an
  // entry that the cache clears in that cycle frees its slot only from the next cycle.
  ecc_notice_t           tcm_notice;
  ecc_notice_t           cache_notice;
  slots_t                stay;
  slots_t                cache_gone;
  logic   [1:0]          cache_refused;
  logic   [1:0]          victim;
  slots_t [3:0]          gone_if;
  logic   [3:0][1:0]     refused_if;
  logic   [1:0]          alloc_chosen;
  slots_t [1:0]          stay_if;
  logic   [1:0][1:0]     keep_if;
  slots_t [1:0][1:0]     take_if;

  always_comb begin
    tcm_notice              = '0;
    tcm_notice.tcm_valid    = i_notice.tcm_valid;
    tcm_notice.tcm_loc      = i_notice.tcm_loc;
    tcm_notice.tcm_init     = i_notice.tcm_init;
    cache_notice            = i_notice;
    cache_notice.tcm_valid  = 1'b0;
    cache_notice.tcm_init   = 1'b0;
  end

  // The victim clear of a starting fill (clear port 0) comes last of all, because the cache picks
  // the victim way from its tag store in that cycle. The cache removals are worked out for every
  // value of its valid and way bits, and the clear only picks one.
  for (genvar clear = 0; clear < 4; clear++) begin : g_victim
    ecc_notice_t seen;

    always_comb begin
      seen                = cache_notice;
      seen.clear_valid[0] = 1'(clear >> 1);
      seen.clear_way[0]   = 1'(clear);
      for (int slot = 0; slot < ENTRIES; slot++) begin
        gone_if[clear][slot] = ecc_row_written(loc_r[slot], seen);
      end
      for (int lane = 0; lane < 2; lane++) begin
        refused_if[clear][lane] = ecc_row_written(i_alloc_loc[lane], seen);
      end
    end
  end

  assign victim        = {i_notice.clear_valid[0], i_notice.clear_way[0]};
  assign cache_gone    = gone_if[victim];
  assign cache_refused = refused_if[victim];

  for (genvar tcm_write = 0; tcm_write < 2; tcm_write++) begin : g_notice
    ecc_notice_t seen;

    always_comb begin
      seen           = tcm_notice;
      seen.tcm_valid = 1'(tcm_write);
      for (int slot = 0; slot < ENTRIES; slot++) begin
        stay_if[tcm_write][slot] = valid_r[slot] && !ecc_row_written(loc_r[slot], seen);
      end
      for (int lane = 0; lane < 2; lane++) begin
        keep_if[tcm_write][lane] = i_alloc_valid[lane] && !ecc_row_written(i_alloc_loc[lane], seen) &&
                                   !(|held_match[lane]);
      end
      take_if[tcm_write] = pick_slots(stay_if[tcm_write], keep_if[tcm_write][0], older_r);
    end
  end

  assign stay         = stay_if[i_notice.tcm_valid] & ~cache_gone;
  assign alloc_chosen = keep_if[i_notice.tcm_valid];
  assign alloc_keep   = alloc_chosen & ~cache_refused;
  assign alloc_take   = take_if[i_notice.tcm_valid];

  assign wb_taken = o_wb_valid && i_wb_grant;

  // age order
  // A new entry is younger than every other one, and lane 1 is younger than lane 0. The one-hot
  // slot picks the row and column directly, which keeps the index encoder off this late path.
  order_t older_nxt;

  always_comb begin
    older_nxt = older_r;
    for (int lane = 0; lane < 2; lane++) begin
      for (int slot = 0; slot < ENTRIES; slot++) begin
        for (int other = 0; other < ENTRIES; other++) begin
          if (alloc_keep[lane] && alloc_take[lane][other]) begin
            older_nxt[slot][other] = (slot != other);
          end
        end
      end
      for (int slot = 0; slot < ENTRIES; slot++) begin
        if (alloc_keep[lane] && alloc_take[lane][slot]) older_nxt[slot] = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      older_r <= '0;
    end else begin
      older_r <= older_nxt;
    end
  end

  // entries
  slots_t valid_nxt;
  slots_t pending_nxt;

  for (genvar slot = 0; slot < ENTRIES; slot++) begin : g_entry
    logic [1:0] take;
    logic [1:0] load;

    for (genvar lane = 0; lane < 2; lane++) begin : g_lane
      assign take[lane] = alloc_keep[lane] && alloc_take[lane][slot];
      assign load[lane] = alloc_chosen[lane] && alloc_take[lane][slot];
    end

    // A loaded slot holds the new entry, or nothing when the cache wrote its row.
    assign valid_nxt[slot] = (|load) ? (|take) : stay[slot];
    assign pending_nxt[slot] = (|load) ? (|take) :
        (pending_r[slot] && stay[slot] && !(wb_taken && (wb_slot_r == SLOT_W'(slot))));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        valid_r[slot]   <= 1'b0;
        pending_r[slot] <= 1'b0;
      end else begin
        valid_r[slot]   <= valid_nxt[slot];
        pending_r[slot] <= pending_nxt[slot];
      end
    end

    always_ff @(posedge i_clk) begin
      if (load[1]) begin
        loc_r[slot] <= i_alloc_loc[1];
        row_r[slot] <= i_alloc_row[1];
      end else if (load[0]) begin
        loc_r[slot] <= i_alloc_loc[0];
        row_r[slot] <= i_alloc_row[0];
      end
    end
  end

  // lookup in A, select in L
  // A retry drops A and L, so a lookup in the cycle of an allocation selects nothing. The entry's
  // contents then never change between its compare and its use.
  // The way of a cache read is known only in L. A therefore registers one select for each way,
  // with the entries that this cycle's writes remove left out, and the registered way of the hit
  // picks one in L with a single mux. An entry of a way holds the line that the way holds,
  // because every clear of the line removes it.
  for (genvar lane = 0; lane < 2; lane++) begin : g_lookup
    slots_t          match;
    slots_t [1:0]    way_fits;
    slots_t [1:0]    select_nxt;
    slots_t [1:0]    select_r;
    logic   [1:0]    hit_r;
    slots_t          use_slot;

    for (genvar slot = 0; slot < ENTRIES; slot++) begin : g_match
      assign match[slot] = i_lookup_valid[lane] && valid_r[slot] &&
          (loc_r[slot].cache == i_lookup_loc[lane].cache) &&
          (loc_r[slot].half == i_lookup_loc[lane].half) &&
          (loc_r[slot].row == i_lookup_loc[lane].row) &&
          (loc_r[slot].cache || (loc_r[slot].unit == i_lookup_loc[lane].unit));
      for (genvar way = 0; way < 2; way++) begin : g_way
        assign way_fits[way][slot] = !loc_r[slot].cache || (loc_r[slot].unit == 1'(way));
      end
    end

    for (genvar way = 0; way < 2; way++) begin : g_select
      assign select_nxt[way] = (|i_alloc_valid) ? '0 : (match & stay & way_fits[way]);
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        select_r <= '0;
        hit_r    <= '0;
      end else begin
        select_r <= select_nxt;
        hit_r    <= {|select_nxt[1], |select_nxt[0]};
      end
    end

    assign use_slot      = select_r[i_l_way[lane]];
    assign o_l_hit[lane] = hit_r[i_l_way[lane]];

    always_comb begin
      o_l_row[lane] = '0;
      for (int slot = 0; slot < ENTRIES; slot++) begin
        o_l_row[lane] |= {$bits(ecc_row_t) {use_slot[slot]}} & row_r[slot];
      end
    end
  end

  // write-back
  // The offer moves on every cycle to the next entry that will be pending, granted or not, so an
  // entry whose half fetch keeps busy holds up no other, and a new entry is offered in the cycle
  // after its creation when no other one waits. The offered row comes from flops only. The search
  // looks at the offered entry last, and the offer stays there when no other one is found, so the
  // grant has no part in it. The TCM row-write notice and the victim clear come late, so the next
  // offer is found for every value of both and they only pick one.
  slot_t                wb_slot_nxt;
  slot_t  [1:0][3:0]    wb_slot_next;
  slots_t               waiting;

  assign waiting = valid_r & pending_r;

  always_comb begin
    for (int tcm_write = 0; tcm_write < 2; tcm_write++) begin
      for (int clear = 0; clear < 4; clear++) begin
        slots_t loaded;
        slots_t fresh;
        slots_t pending_after;
        loaded = '0;
        fresh = '0;
        for (int lane = 0; lane < 2; lane++) begin
          if (keep_if[tcm_write][lane]) loaded = loaded | take_if[tcm_write][lane];
          if (keep_if[tcm_write][lane] && !refused_if[clear][lane]) begin
            fresh = fresh | take_if[tcm_write][lane];
          end
        end
        pending_after = fresh | (pending_r & stay_if[tcm_write] & ~gone_if[clear] & ~loaded);
        wb_slot_next[tcm_write][clear] = wb_slot_r;
        for (int step = ENTRIES - 1; step >= 1; step--) begin
          if (pending_after[wb_slot_r+SLOT_W'(step)]) begin
            wb_slot_next[tcm_write][clear] = wb_slot_r + SLOT_W'(step);
          end
        end
      end
    end
  end

  assign wb_slot_nxt = wb_slot_next[i_notice.tcm_valid][victim];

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
  ecc_notice_t notice_r;
  logic        started_r;

  always_ff @(posedge i_clk) begin
    notice_r  <= i_notice;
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
      (started_r && valid_r[slot]) |-> !ecc_row_written(
        loc_r[slot], notice_r
    ));
    for (genvar other = 0; other < ENTRIES; other++) begin : g_order
      if (other != slot) begin : g_pair_order
        a_cbuf_age_order :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
          (valid_r[slot] && valid_r[other]) |-> (older_r[slot][other] != older_r[other][slot]));
      end
    end

    a_cbuf_pending_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_r[slot] |-> valid_r[slot]);
  end

  for (genvar lane = 0; lane < 2; lane++) begin : g_one_hit
    a_cbuf_one_hit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(g_lookup[lane].use_slot));
  end

  // a kept allocation always finds a slot
  a_cbuf_alloc_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc_keep[0] |-> $onehot(
      alloc_take[0]
  ));
  a_cbuf_alloc_slot_second :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc_keep[1] |-> $onehot(
      alloc_take[1]
  ) && !(alloc_keep[0] && (alloc_take[0] == alloc_take[1])));

  a_cbuf_alloc_rows_differ :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (&i_alloc_valid) |-> (i_alloc_loc[0] != i_alloc_loc[1]));
  a_cbuf_tcm_write_loc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_notice.tcm_valid |-> !i_notice.tcm_loc.cache);
  a_cbuf_idle_in_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_hold |-> !o_wb_valid);
  a_cbuf_offer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((waiting != '0) && !i_hold) |-> o_wb_valid);
  a_cbuf_grant_needs_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wb_grant |-> o_wb_valid);

  // A write-back granted together with another write of its row would be a second write of one half
  // in a cycle.
  a_cbuf_wb_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wb_taken |-> !(i_notice.tcm_valid && (i_notice.tcm_loc == o_wb_loc)) &&
      !(o_wb_loc.cache && i_notice.cache_en[o_wb_loc.unit][o_wb_loc.half] &&
        (i_notice.cache_set[o_wb_loc.unit][o_wb_loc.half] == o_wb_loc.row[IC_SET_W-1:0])));
  a_cbuf_lookup_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_l_hit, o_wb_valid, o_probe_hit}
  ));
`endif

endmodule
