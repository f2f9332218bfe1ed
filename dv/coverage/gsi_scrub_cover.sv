// Cover points of the scrubber

module gsi_scrub_cover (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_write_due,
    input logic i_write_drop
);

  c_scrub_writeback_dropped : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_write_due && i_write_drop);

endmodule
