// Cover points of the key slots

module gsi_keystream_cover (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic [1:0] i_loaded,
    input logic [1:0] i_zeroized,
    input logic [1:0] i_zeroize,
    input logic       i_issue_valid,
    input logic       i_issue_slot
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

endmodule
