// Cover points of the key size rules of the register block

module gsi_regs_cover (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_size_write,
    input logic [1:0] i_size_change,
    input logic [1:0] i_started,
    input logic [1:0] i_zeroized,
    input logic       i_long_word_write,
    input logic       i_word_slot,
    input logic [1:0] i_size
);

  logic short_slot;

  assign short_slot = !i_size[i_word_slot];

  c_key_size_changed : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_size_write && (i_size_change != '0) && ((i_size_change & (i_started | i_zeroized)) == '0));
  c_key_size_refused_started : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_size_write && ((i_size_change & i_started & ~i_zeroized) != '0));
  c_key_size_refused_zeroized : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_size_write && ((i_size_change & i_zeroized) != '0));
  c_key0_w3_refused : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_long_word_write && !i_word_slot && short_slot);
  c_key1_w3_refused : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_long_word_write && i_word_slot && short_slot);

endmodule
