// Cover points of the correction buffer

module gsi_correction_buffer_cover
  import gsi_ecc_pkg::*;
(
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic     [1:0]       i_alloc_valid,
    input logic     [1:0]       i_lookup_valid,
    input ecc_loc_t [1:0]       i_lookup_loc,
    input logic     [3:0]       i_valid,
    input ecc_loc_t [3:0]       i_loc,
    input logic     [3:0]       i_stay,
    input logic     [3:0]       i_pending,
    input logic     [3:0]       i_replaced,
    input logic                 i_wb_taken,
    input logic     [1:0]       i_wb_slot
);

  // hits in A, as the lookup registers them: a TCM entry, or an entry of cache way 0 or 1
  logic [1:0][2:0] hit;
  logic [3:0]      lost;

  always_comb begin
    hit = '0;
    for (int lane = 0; lane < 2; lane++) begin
      for (int slot = 0; slot < 4; slot++) begin
        if (i_lookup_valid[lane] && (i_alloc_valid == '0) && i_valid[slot] && i_stay[slot] &&
            (i_loc[slot].cache == i_lookup_loc[lane].cache) &&
            (i_loc[slot].half == i_lookup_loc[lane].half) &&
            (i_loc[slot].row == i_lookup_loc[lane].row) &&
            (i_loc[slot].cache || (i_loc[slot].unit == i_lookup_loc[lane].unit))) begin
          if (!i_loc[slot].cache) hit[lane][0] = 1'b1;
          else hit[lane][1+int'(i_loc[slot].unit)] = 1'b1;
        end
      end
    end
  end

  // a pending entry that leaves without its write-back
  always_comb begin
    for (int slot = 0; slot < 4; slot++) begin
      lost[slot] = i_pending[slot] && (!i_stay[slot] || i_replaced[slot]) &&
                   !(i_wb_taken && (i_wb_slot == 2'(slot)));
    end
  end

  c_cbuf_hit_lane0_tcm : cover property (@(posedge i_clk) disable iff (!i_rst_n) hit[0][0]);
  c_cbuf_hit_lane0_way0 : cover property (@(posedge i_clk) disable iff (!i_rst_n) hit[0][1]);
  c_cbuf_hit_lane0_way1 : cover property (@(posedge i_clk) disable iff (!i_rst_n) hit[0][2]);
  c_cbuf_hit_lane1_tcm : cover property (@(posedge i_clk) disable iff (!i_rst_n) hit[1][0]);
  c_cbuf_hit_lane1_way0 : cover property (@(posedge i_clk) disable iff (!i_rst_n) hit[1][1]);
  c_cbuf_hit_lane1_way1 : cover property (@(posedge i_clk) disable iff (!i_rst_n) hit[1][2]);

  c_cbuf_writeback_dropped : cover property (@(posedge i_clk) disable iff (!i_rst_n) lost != '0);

endmodule
