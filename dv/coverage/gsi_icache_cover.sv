// Cover points of the instruction cache

module gsi_icache_cover (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic [1:0] i_lookup,
    input logic [1:0] i_lane_fault,
    input logic [1:0] i_lane_hit,
    input logic [1:0] i_lane_join,
    input logic [1:0] i_lane_join_prefetch,
    input logic [1:0] i_lane_new,
    input logic [1:0] i_lane_alloc,
    input logic [1:0] i_lane_defer,
    input logic [1:0] i_lane_key_missing,
    input logic [1:0] i_lane_key_slot,
    input logic [3:0] i_buffer_busy,
    input logic       i_inv_valid,
    input logic       i_inv_line,
    input logic       i_inv_all,
    input logic [1:0] i_lock,
    input logic       i_install,
    input logic       i_victim_way
);

  logic [1:0] looked_up;
  logic [1:0] hit;
  logic [1:0] join_demand;
  logic [1:0] join_prefetch;
  logic       fill_in_flight;

  assign looked_up      = i_lookup & ~i_lane_fault;
  assign hit            = looked_up & i_lane_hit;
  assign join_demand    = looked_up & ~i_lane_hit & i_lane_join & ~i_lane_join_prefetch;
  assign join_prefetch  = looked_up & ~i_lane_hit & i_lane_join & i_lane_join_prefetch;
  assign fill_in_flight = i_buffer_busy != '0;

  c_lookup_hit : cover property (@(posedge i_clk) disable iff (!i_rst_n) hit != '0);
  c_lookup_join_demand : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      join_demand != '0);
  c_lookup_join_prefetch : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      join_prefetch != '0);
  c_lookup_miss : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_lane_new & i_lane_alloc) != '0);
  c_lookup_deferred_miss : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_lane_defer != '0);
  c_both_demand_buffers_busy : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_buffer_busy[1:0] == 2'b11);
  c_all_buffers_busy : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_buffer_busy == 4'b1111);
  c_key_missing_slot0 : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      ((i_lookup & i_lane_key_missing & ~i_lane_key_slot) != '0));
  c_key_missing_slot1 : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      ((i_lookup & i_lane_key_missing & i_lane_key_slot) != '0));

  // maintenance against fills
  c_invalidate_line_during_fill : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_inv_valid && i_inv_line && fill_in_flight);
  c_invalidate_all_during_fill : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_inv_valid && i_inv_all && fill_in_flight);
  c_install_way0_locked : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_install && (i_lock == 2'b01));
  c_install_way1_locked : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_install && (i_lock == 2'b10));
  c_miss_both_ways_locked : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      ((i_lane_new & i_lane_alloc) != '0) && (i_lock == 2'b11));

  // Only a line pinned by an ECC invalidate is written into a locked way.
  c_refill_locked_way : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_install && i_lock[i_victim_way]);

endmodule
