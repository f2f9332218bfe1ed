// Cover points of the fetch target queue

module gsi_ftq_cover (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_flush,
    input logic       i_fix_valid,
    input logic [3:0] i_count
);

  covergroup cg_ftq_at_flush with function sample (logic [3:0] count);
    cp_count: coverpoint count {bins empty = {0}; bins partial = {[1 : 7]}; bins full = {8};}
  endgroup

  // A correction comes from a bundle whose block the FTQ still holds, so it never meets an empty
  // queue.
  covergroup cg_ftq_at_fix with function sample (logic [3:0] count);
    cp_count: coverpoint count {bins partial = {[1 : 7]}; bins full = {8};}
  endgroup

  cg_ftq_at_flush flush_cover = new();
  cg_ftq_at_fix   fix_cover = new();

  always_ff @(posedge i_clk) begin
    if (i_rst_n && i_flush) flush_cover.sample(i_count);
    if (i_rst_n && i_fix_valid && !i_flush) fix_cover.sample(i_count);
  end

  c_flush_ftq_full : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_flush && (i_count == 4'd8));

endmodule
