// Cover points of the ECC decision and the stale marks on the fetch side

module gsi_fetch_ecc_cover
  import gsi_ecc_pkg::*;
(
    input logic                       i_clk,
    input logic                       i_rst_n,
    input logic                       i_flush,
    input logic                       i_tcm_write_valid,
    input ecc_loc_t                   i_tcm_write_loc,
    input logic                       i_tcm_init,
    input logic       [1:0][1:0]      i_cache_write_en,
    input logic       [1:0][1:0][6:0] i_cache_write_set,
    input logic       [2:0]           i_cache_clear_valid,
    input logic       [2:0]           i_cache_clear_way,
    input logic       [2:0][6:0]      i_cache_clear_set,
    input logic                       i_cache_clear_all,
    input logic       [1:0]           i_live,
    input ecc_loc_t   [1:0]           i_lane_loc,
    input logic       [1:0]           i_head,
    input logic       [2:0]           i_occ,
    input ecc_loc_t   [3:0]           i_ring_loc,
    input logic                       i_x_first,
    input ecc_loc_t   [1:0]           i_x_loc,
    input logic       [3:0]           i_x_used,
    input logic                       i_retry,
    input logic       [3:0]           i_beat_ce,
    input logic       [3:0]           i_beat_ue,
    input logic       [3:0]           i_beat_stale
);

  typedef struct packed {
    logic                 tcm_valid;
    ecc_loc_t             tcm_loc;
    logic                 tcm_init;
    logic [1:0][1:0]      write_en;
    logic [1:0][1:0][6:0] write_set;
    logic [2:0]           clear_valid;
    logic [2:0]           clear_way;
    logic [2:0][6:0]      clear_set;
    logic                 clear_all;
  } writes_t;

  // a row write or line clear of this row, as the arrays report them
  function automatic logic written(ecc_loc_t loc, writes_t seen);
    logic hit;
    if (!loc.cache) return seen.tcm_init || (seen.tcm_valid && (seen.tcm_loc == loc));
    hit = seen.clear_all ||
          (seen.write_en[loc.unit][loc.half] && (seen.write_set[loc.unit][loc.half] == loc.row[6:0]));
    for (int port = 0; port < 3; port++) begin
      if (seen.clear_valid[port] && (seen.clear_way[port] == loc.unit) &&
          (seen.clear_set[port] == loc.row[6:0])) begin
        hit = 1'b1;
      end
    end
    return hit;
  endfunction

  writes_t    writes;
  writes_t    writes_r;
  logic [1:0] stale_in_a;
  logic [1:0] stale_in_l;
  logic [3:0] stale_in_buffer;
  logic [1:0] stale_in_x;

  assign writes = '{
      tcm_valid: i_tcm_write_valid,
      tcm_loc: i_tcm_write_loc,
      tcm_init: i_tcm_init,
      write_en: i_cache_write_en,
      write_set: i_cache_write_set,
      clear_valid: i_cache_clear_valid,
      clear_way: i_cache_clear_way,
      clear_set: i_cache_clear_set,
      clear_all: i_cache_clear_all
  };

  always_ff @(posedge i_clk) writes_r <= writes;

  // A lane landing in L was in A in the cycle before.
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      stale_in_a[lane] = (lane < int'(i_live)) && written(i_lane_loc[lane], writes_r);
      stale_in_l[lane] = (lane < int'(i_live)) && written(i_lane_loc[lane], writes);
      stale_in_x[lane] = i_x_first && (i_x_used[2*lane+:2] != '0) &&
                         written(i_x_loc[lane], writes);
    end
    for (int slot = 0; slot < 4; slot++) begin
      stale_in_buffer[slot] = (2'(slot - int'(i_head)) < i_occ) &&
                              written(i_ring_loc[slot], writes);
    end
  end

  // retries
  c_retry_correctable : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_retry && !i_flush && ((i_beat_ce & ~i_beat_stale) != '0));
  c_retry_stale : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_retry && !i_flush && (((i_beat_ce | i_beat_ue) & i_beat_stale) != '0));

  // stale marks where packets wait
  c_stale_in_a : cover property (@(posedge i_clk) disable iff (!i_rst_n) stale_in_a != '0);
  c_stale_in_l : cover property (@(posedge i_clk) disable iff (!i_rst_n) stale_in_l != '0);
  c_stale_in_fetch_buffer : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      stale_in_buffer != '0);
  c_stale_in_x : cover property (@(posedge i_clk) disable iff (!i_rst_n) stale_in_x != '0);

endmodule
