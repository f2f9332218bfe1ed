// Cover points of the fetch target queue

module gsi_ftq_cover (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_flush,
    input logic       i_fix_valid,
    input logic [3:0] i_count
);

  covergroup cg_ftq_at_flush @(posedge i_clk);
    cp_full_flush: coverpoint i_count iff (i_rst_n && i_flush) {
      bins empty = {0}; bins partial = {[1 : 7]}; bins full = {8};
    }
    cp_partial_flush: coverpoint i_count iff (i_rst_n && i_fix_valid && !i_flush) {
      bins empty = {0}; bins partial = {[1 : 7]}; bins full = {8};
    }
  endgroup

  cg_ftq_at_flush ftq_cover = new();

endmodule
