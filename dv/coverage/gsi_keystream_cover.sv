// Cover points of the key slots and the keystream pipeline

module gsi_keystream_cover (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic [1:0] i_loaded,
    input logic [1:0] i_zeroized,
    input logic [1:0] i_zeroize,
    input logic [1:0] i_size,
    input logic       i_issue_valid,
    input logic       i_issue_slot,
    input logic       i_in_valid,
    input logic       i_in_size,
    input logic       i_first_valid,
    input logic       i_first_size,
    input logic [1:0] i_in_flight
);

  c_slot0_loaded : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_loaded[0]);
  c_slot1_loaded : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_loaded[1]);
  c_slot0_zeroized_loaded : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_zeroize[0] && i_loaded[0]);
  c_slot1_zeroized_loaded : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_zeroize[1] && i_loaded[1]);
  c_slot0_zeroized_empty : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_zeroize[0] && !i_loaded[0] && !i_zeroized[0]);
  c_slot1_zeroized_empty : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_zeroize[1] && !i_loaded[1] && !i_zeroized[1]);
  c_slot0_issue : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_issue_valid && !i_issue_slot);
  c_slot1_issue : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_issue_valid && i_issue_slot);

  // 128-bit keys
  c_slot0_loaded_128 : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_loaded[0] && i_size[0]);
  c_slot1_loaded_128 : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_loaded[1] && i_size[1]);
  c_block_128_after_80 : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_in_valid && i_in_size && i_first_valid && !i_first_size);
  c_block_80_after_128 : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_in_valid && !i_in_size && i_first_valid && i_first_size);
  c_zeroize_128_in_flight : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_zeroize & i_size & i_in_flight) != '0);

endmodule
