// Correction buffer: one entry a row, no entry for a row another unit writes, and the right data
module ecc_cbuf
  import gsi_pkg::*;
  import gsi_ecc_pkg::*;
(
    input logic                       i_clk,
    input logic                       i_rst_n,
    input logic     [1:0]             i_alloc_valid,
    input ecc_loc_t [1:0]             i_alloc_loc,
    input ecc_row_t [1:0]             i_alloc_row,
    input logic     [1:0]             i_lookup_valid,
    input ecc_loc_t [1:0]             i_lookup_loc,
    input logic     [1:0]             i_l_way,
    input logic                       i_hold,
    input logic                       i_wb_grant,
    input logic                       i_tcm_write_valid,
    input ecc_loc_t                   i_tcm_write_loc,
    input logic                       i_tcm_init,
    input logic     [1:0][1:0]        i_cache_write_en,
    input logic     [1:0][1:0][6:0]   i_cache_write_set,
    input logic     [2:0]             i_cache_clear_valid,
    input logic     [2:0]             i_cache_clear_way,
    input logic     [2:0][6:0]        i_cache_clear_set,
    input logic                       i_cache_clear_all,
    input ecc_loc_t                   i_probe_loc,
    input ecc_loc_t                   i_tracked
);

  localparam int unsigned ENTRIES = 4;

  logic     [1:0] l_hit;
  ecc_row_t [1:0] l_row;
  logic           wb_valid;
  ecc_loc_t       wb_loc;
  ecc_row_t       wb_row;
  logic           probe_hit;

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
      .i_tcm_write_valid  (i_tcm_write_valid),
      .i_tcm_write_loc    (i_tcm_write_loc),
      .i_tcm_init         (i_tcm_init),
      .i_cache_write_en   (i_cache_write_en),
      .i_cache_write_set  (i_cache_write_set),
      .i_cache_clear_valid(i_cache_clear_valid),
      .i_cache_clear_way  (i_cache_clear_way),
      .i_cache_clear_set  (i_cache_clear_set),
      .i_cache_clear_all  (i_cache_clear_all),
      .i_probe_loc        (i_probe_loc),
      .o_probe_hit        (probe_hit)
  );

  // reset in the first cycle, and one tracked row throughout
  logic     init_r = 1'b1;
  ecc_loc_t tracked_r;
  ecc_loc_t tracked_past_r;

  assign tracked_r = i_tracked;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    tracked_past_r <= i_tracked;
  end

  always_comb begin
    if (!init_r) assume (i_tracked == tracked_past_r);
  end

  // inputs as fetch and the arrays drive them
  always_comb begin
    if (init_r) assume (!i_rst_n);
    assume (!(&i_alloc_valid && (i_alloc_loc[0] == i_alloc_loc[1])));
    assume (!(i_tcm_write_valid && i_tcm_write_loc.cache));
    assume (!(i_wb_grant && !wb_valid));
  end

  // other units' writes and clears of the tracked row, written out from the port descriptions
  logic tracked_written;

  always_comb begin
    tracked_written = 1'b0;
    if (!tracked_r.cache) begin
      tracked_written = i_tcm_init || (i_tcm_write_valid && (i_tcm_write_loc == tracked_r));
    end else begin
      tracked_written = i_cache_clear_all ||
          (i_cache_write_en[tracked_r.unit][tracked_r.half] &&
           (i_cache_write_set[tracked_r.unit][tracked_r.half] == tracked_r.row[6:0]));
      for (int port = 0; port < 3; port++) begin
        if (i_cache_clear_valid[port] && (i_cache_clear_way[port] == tracked_r.unit) &&
            (i_cache_clear_set[port] == tracked_r.row[6:0])) begin
          tracked_written = 1'b1;
        end
      end
    end
  end

  // Kept allocations of any row. A row another unit writes in the same cycle gets none.
  logic [1:0] alloc_kept;

  for (genvar lane = 0; lane < 2; lane++) begin : g_kept
    logic written;
    always_comb begin
      written = 1'b0;
      if (!i_alloc_loc[lane].cache) begin
        written = i_tcm_init || (i_tcm_write_valid && (i_tcm_write_loc == i_alloc_loc[lane]));
      end else begin
        written = i_cache_clear_all ||
            (i_cache_write_en[i_alloc_loc[lane].unit][i_alloc_loc[lane].half] &&
             (i_cache_write_set[i_alloc_loc[lane].unit][i_alloc_loc[lane].half] ==
              i_alloc_loc[lane].row[6:0]));
        for (int port = 0; port < 3; port++) begin
          if (i_cache_clear_valid[port] && (i_cache_clear_way[port] == i_alloc_loc[lane].unit) &&
              (i_cache_clear_set[port] == i_alloc_loc[lane].row[6:0])) begin
            written = 1'b1;
          end
        end
      end
    end
    assign alloc_kept[lane] = i_alloc_valid[lane] && !written;
  end

  // Shadow of the tracked row: whether it has an entry, the row last allocated for it, and how
  // many kept allocations came after it. The fourth one replaces it.
  logic     [1:0] tracked_alloc;
  logic           has_r;
  ecc_row_t       data_r;
  logic     [2:0] after_r;
  logic     [2:0] after_count;

  for (genvar lane = 0; lane < 2; lane++) begin : g_tracked
    assign tracked_alloc[lane] = alloc_kept[lane] && (i_alloc_loc[lane] == tracked_r);
  end

  always_comb begin
    if (tracked_alloc[0]) after_count = 3'(alloc_kept[1]);
    else if (tracked_alloc[1]) after_count = '0;
    else after_count = after_r + 3'(alloc_kept[0]) + 3'(alloc_kept[1]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      has_r   <= 1'b0;
      after_r <= '0;
    end else begin
      if (tracked_written) begin
        has_r <= 1'b0;
      end else if (|tracked_alloc) begin
        has_r <= 1'b1;
      end else if (after_count >= 3'd4) begin
        has_r <= 1'b0;
      end
      after_r <= (after_count >= 3'd4) ? 3'd4 : after_count;
    end
    if (tracked_alloc[1]) data_r <= i_alloc_row[1];
    else if (tracked_alloc[0]) data_r <= i_alloc_row[0];
  end

  // entries holding the tracked row
  logic [ENTRIES-1:0] holds;
  logic               held;

  for (genvar slot = 0; slot < ENTRIES; slot++) begin : g_holds
    assign holds[slot] = u_dut.valid_r[slot] && (u_dut.loc_r[slot] == tracked_r);
  end

  assign held = |holds;

  // slots allocated after each one, in the replacement order
  logic [ENTRIES-1:0][1:0] distance;

  for (genvar slot = 0; slot < ENTRIES; slot++) begin : g_distance
    assign distance[slot] = u_dut.oldest_r - 2'(slot) - 2'd1;
  end

  // previous cycle, for the checks in L and after a write
  logic       written_r;
  logic [1:0] looked_up_r;
  logic       any_alloc_r;
  logic       held_r;
  logic       live_r;

  always_ff @(posedge i_clk) begin
    live_r <= i_rst_n && !init_r;
    written_r <= tracked_written;
    any_alloc_r <= |i_alloc_valid;
    held_r <= held && !tracked_written;
    // A cache lookup gives its way only in L.
    for (int lane = 0; lane < 2; lane++) begin
      looked_up_r[lane] <= i_lookup_valid[lane] && (i_lookup_loc[lane].cache == tracked_r.cache) &&
          (i_lookup_loc[lane].half == tracked_r.half) && (i_lookup_loc[lane].row == tracked_r.row) &&
          (tracked_r.cache || (i_lookup_loc[lane].unit == tracked_r.unit));
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n && !init_r) begin
      // ownership
      assert ($countones(holds) <= 1);
      if (live_r && written_r) assert (!held);
      assert (held == has_r);

      // data of every use of the entry
      for (int slot = 0; slot < ENTRIES; slot++) begin
        if (holds[slot]) assert (u_dut.row_r[slot] == data_r);
        // the replacement pointer has moved on by the allocations since the tracked one
        if (holds[slot]) assert (after_r < 3'd4);
        if (holds[slot]) assert ({1'b0, distance[slot]} == after_r);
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
    end
  end

endmodule
