// Correction buffer: one entry a row, no entry for a row another unit writes, the right data, and
// replacement of the oldest entry only when every slot is taken
module ecc_cbuf
  import gsi_pkg::*;
  import gsi_ecc_pkg::*;
(
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic     [1:0]           i_alloc_valid,
    input ecc_loc_t [1:0]           i_alloc_loc,
    input ecc_row_t [1:0]           i_alloc_row,
    input logic     [1:0]           i_lookup_valid,
    input ecc_loc_t [1:0]           i_lookup_loc,
    input logic     [1:0]           i_l_way,
    input logic                     i_hold,
    input logic                     i_wb_grant,
    input logic                     i_tcm_write_valid,
    input ecc_loc_t                 i_tcm_write_loc,
    input logic                     i_tcm_init,
    input logic     [1:0][1:0]      i_cache_write_en,
    input logic     [1:0][1:0][6:0] i_cache_write_set,
    input logic     [2:0]           i_cache_clear_valid,
    input logic     [2:0]           i_cache_clear_way,
    input logic     [2:0][6:0]      i_cache_clear_set,
    input logic                     i_cache_clear_all,
    input ecc_loc_t                 i_probe_loc,
    input ecc_loc_t                 i_tracked,
    input ecc_loc_t                 i_other
);

  localparam int unsigned ENTRIES = 4;

  logic     [1:0] l_hit;
  ecc_row_t [1:0] l_row;
  logic           wb_valid;
  ecc_loc_t       wb_loc;
  ecc_row_t       wb_row;
  logic           probe_hit;
  ecc_notice_t    notice;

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

  gsi_correction_buffer u_dut (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_alloc_valid      (i_alloc_valid),
      .i_alloc_loc        (i_alloc_loc),
      .i_alloc_row        (i_alloc_row),
      .i_lookup_valid     (i_lookup_valid),
      .i_lookup_loc       (i_lookup_loc),
      .i_l_way            (i_l_way),
      .o_l_hit            (l_hit),
      .o_l_row            (l_row),
      .i_hold             (i_hold),
      .o_wb_valid         (wb_valid),
      .o_wb_loc           (wb_loc),
      .o_wb_row           (wb_row),
      .i_wb_grant         (i_wb_grant),
      .i_notice           (notice),
      .i_probe_loc        (i_probe_loc),
      .o_probe_hit        (probe_hit)
  );

  // reset in the first cycle, and two tracked rows throughout
  logic     init_r = 1'b1;
  ecc_loc_t tracked_r;
  ecc_loc_t other_r;
  ecc_loc_t tracked_past_r;
  ecc_loc_t other_past_r;

  assign tracked_r = i_tracked;
  assign other_r   = i_other;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    tracked_past_r <= i_tracked;
    other_past_r <= i_other;
  end

  always_comb begin
    if (!init_r) assume ((i_tracked == tracked_past_r) && (i_other == other_past_r));
    assume (i_tracked != i_other);
  end

  // inputs as fetch and the arrays drive them
  always_comb begin
    if (init_r) assume (!i_rst_n);
    assume (!(&i_alloc_valid && (i_alloc_loc[0] == i_alloc_loc[1])));
    assume (!(i_tcm_write_valid && i_tcm_write_loc.cache));
    assume (!(i_wb_grant && !wb_valid));
  end

  // other units' writes and clears of a row, written out from the port descriptions
  function automatic logic tcm_written(ecc_loc_t loc);
    return !loc.cache && (i_tcm_init || (i_tcm_write_valid && (i_tcm_write_loc == loc)));
  endfunction

  function automatic logic cache_written(ecc_loc_t loc);
    logic hit;
    hit = 1'b0;
    if (loc.cache) begin
      hit = i_cache_clear_all || (i_cache_write_en[loc.unit][loc.half] &&
                                  (i_cache_write_set[loc.unit][loc.half] == loc.row[6:0]));
      for (int port = 0; port < 3; port++) begin
        if (i_cache_clear_valid[port] && (i_cache_clear_way[port] == loc.unit) &&
            (i_cache_clear_set[port] == loc.row[6:0])) begin
          hit = 1'b1;
        end
      end
    end
    return hit;
  endfunction

  function automatic logic written(ecc_loc_t loc);
    return tcm_written(loc) || cache_written(loc);
  endfunction

  // Entries holding each tracked row, and the slots that the TCM writes leave taken. The cache's
  // writes and clears take no part in the choice of places, so a slot that they empty in this
  // cycle is still taken for the creations of the cycle.
  logic [ENTRIES-1:0] holds;
  logic [ENTRIES-1:0] other_holds;
  logic [ENTRIES-1:0] taken;
  logic               held;
  logic               other_held;

  for (genvar slot = 0; slot < ENTRIES; slot++) begin : g_holds
    assign holds[slot] = u_dut.valid_r[slot] && (u_dut.loc_r[slot] == tracked_r);
    assign other_holds[slot] = u_dut.valid_r[slot] && (u_dut.loc_r[slot] == other_r);
    assign taken[slot] = u_dut.valid_r[slot] && !tcm_written(u_dut.loc_r[slot]);
  end

  assign held       = |holds;
  assign other_held = |other_holds;

  // Creations and new entries. An allocation of a row that has an entry, or that the TCM writes
  // in the same cycle, is no creation. A creation for a row that the cache writes in the same
  // cycle still takes a place but leaves it empty, so it makes no new entry.
  logic [1:0] alloc_place;
  logic [1:0] alloc_new;
  logic [1:0] tracked_alloc;
  logic [1:0] other_alloc;
  logic       tracked_written;
  logic       other_kept;

  assign tracked_written = written(tracked_r);
  assign other_kept      = other_held && !tcm_written(other_r);

  for (genvar lane = 0; lane < 2; lane++) begin : g_new
    logic has_entry;
    always_comb begin
      has_entry = 1'b0;
      for (int slot = 0; slot < ENTRIES; slot++) begin
        if (u_dut.valid_r[slot] && (u_dut.loc_r[slot] == i_alloc_loc[lane])) has_entry = 1'b1;
      end
    end
    assign alloc_place[lane] = i_alloc_valid[lane] && !tcm_written(i_alloc_loc[lane]) && !has_entry;
    assign alloc_new[lane] = alloc_place[lane] && !cache_written(i_alloc_loc[lane]);
    assign tracked_alloc[lane] = alloc_new[lane] && (i_alloc_loc[lane] == tracked_r);
    assign other_alloc[lane] = alloc_new[lane] && (i_alloc_loc[lane] == other_r);
  end

  // Shadow of the tracked row: the row last allocated for it, and whether the other tracked row
  // was created before it.
  ecc_row_t data_r;
  logic     other_older_r;

  always_ff @(posedge i_clk) begin
    if (tracked_alloc[1]) data_r <= i_alloc_row[1];
    else if (tracked_alloc[0]) data_r <= i_alloc_row[0];

    if (tracked_alloc[1] || (tracked_alloc[0] && !other_alloc[1])) other_older_r <= 1'b1;
    else if (|other_alloc) other_older_r <= 1'b0;
  end

  // previous cycle, for the checks in L and after a write
  logic       live_r;
  logic       written_r;
  logic [1:0] looked_up_r;
  logic       any_alloc_r;
  logic       held_r;
  logic       new_r;
  logic       stays_r;
  logic [2:0] free_r;
  logic [1:0] place_count_r;
  logic       other_stays_older_r;
  logic       other_leaves;

  always_ff @(posedge i_clk) begin
    live_r <= i_rst_n && !init_r;
    written_r <= tracked_written;
    any_alloc_r <= |i_alloc_valid;
    held_r <= held && !tracked_written;
    new_r <= |tracked_alloc;
    stays_r <= held && !tracked_written;
    free_r <= 3'(ENTRIES - $countones(taken));
    place_count_r <= 2'(alloc_place[0]) + 2'(alloc_place[1]);
    other_stays_older_r <= other_kept && other_older_r && held && !tracked_written;
    // A cache lookup gives its way only in L.
    for (int lane = 0; lane < 2; lane++) begin
      looked_up_r[lane] <= i_lookup_valid[lane] &&
          (i_lookup_loc[lane].cache == tracked_r.cache) &&
          (i_lookup_loc[lane].half == tracked_r.half) &&
          (i_lookup_loc[lane].row == tracked_r.row) &&
          (tracked_r.cache || (i_lookup_loc[lane].unit == tracked_r.unit));
    end
  end

  assign other_leaves = !other_held;

  always_ff @(posedge i_clk) begin
    if (i_rst_n && !init_r) begin
      // ownership
      assert ($countones(holds) <= 1);
      if (live_r && written_r) assert (!held);
      if (live_r && new_r) assert (held);

      // An entry that stays through the writes is replaced only by a creation that found no
      // slot free after the TCM writes, and never while an older entry holds its slot.
      if (live_r && stays_r && !held) begin
        assert (3'(place_count_r) > free_r);
        if (other_stays_older_r) assert (other_leaves && (3'(place_count_r) >= free_r + 3'd2));
      end

      // data of every use of the entry
      for (int slot = 0; slot < ENTRIES; slot++) begin
        if (holds[slot]) assert (u_dut.row_r[slot] == data_r);
        if (u_dut.pending_r[slot]) assert (u_dut.valid_r[slot]);
      end
      for (int lane = 0; lane < 2; lane++) begin
        if (live_r && looked_up_r[lane] && !any_alloc_r &&
            (!tracked_r.cache || (i_l_way[lane] == tracked_r.unit))) begin
          assert (l_hit[lane] == held_r);
          if (l_hit[lane]) assert (l_row[lane] == data_r);
        end
      end
      if (wb_valid && (wb_loc == tracked_r)) assert (wb_row == data_r);
      if (i_probe_loc == tracked_r) assert (probe_hit == held);
      if (i_hold) assert (!wb_valid);
      if ((u_dut.valid_r & u_dut.pending_r) != '0) assert (wb_valid || i_hold);

      // The age order is a strict order of the entries held, and the shadow agrees with it,
      // which makes the checks above inductive.
      for (int first = 0; first < ENTRIES; first++) begin
        for (int second = 0; second < ENTRIES; second++) begin
          if (u_dut.valid_r[first] && u_dut.valid_r[second] && (first != second)) begin
            assert (u_dut.older_r[first][second] != u_dut.older_r[second][first]);
            for (int third = 0; third < ENTRIES; third++) begin
              if (u_dut.valid_r[third] && u_dut.older_r[first][second] &&
                  u_dut.older_r[second][third]) begin
                assert (u_dut.older_r[first][third]);
              end
            end
          end
          if (holds[second] && other_holds[first]) begin
            assert (u_dut.older_r[first][second] == other_older_r);
          end
        end
      end
    end
  end

endmodule
