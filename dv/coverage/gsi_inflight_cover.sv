// Cover points of the in-flight queue

module gsi_inflight_cover (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_full,
    input logic i_exe_redirect
);

  c_inflight_full : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_full);
  c_inflight_full_redirect : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_full && i_exe_redirect);

endmodule
