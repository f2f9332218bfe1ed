// Cover points of loop control and the loop buffer

module gsi_loop_cover (
    input logic        i_clk,
    input logic        i_rst_n,
    input logic        i_valid,
    input logic        i_deliver_ok,
    input logic        i_setup_push,
    input logic [ 1:0] i_depth,
    input logic        i_setup_buffered,
    input logic [15:0] i_setup_count,
    input logic        i_lbuf_en,
    input logic [ 2:0] i_back,
    input logic [ 2:0] i_pops,
    input logic        i_replay,
    input logic        i_drop_capture,
    input logic        i_overflow,
    input logic        i_is_transfer,
    input logic        i_is_setup,
    input logic        i_capture_valid,
    input logic        i_config_drop,
    input logic        i_exe_redirect
);

  // loop setups by the level they push, how the loop runs and its count
  logic       buffered;
  logic       count_one;
  logic       loop_exit;

  assign buffered  = i_setup_buffered && i_lbuf_en;
  assign count_one = i_setup_count == 16'd1;
  assign loop_exit = i_deliver_ok && (i_pops != '0) && (i_back == '0);

  covergroup cg_loop_setup with function sample (logic [1:0] level, logic mode, logic one);
    cp_level: coverpoint level {bins level1 = {0}; bins level2 = {1}; bins level3 = {2};}
    cp_mode: coverpoint mode {bins fetched = {0}; bins buffered = {1};}
    cp_count: coverpoint one {bins above_one = {0}; bins one = {1};}
    x_level_mode_count: cross cp_level, cp_mode, cp_count;
  endgroup

  cg_loop_setup setup_cover = new();

  always_ff @(posedge i_clk) begin
    if (i_rst_n && i_setup_push) setup_cover.sample(i_depth, buffered, count_one);
  end

  // loop-backs at every level, from the buffer and from fetch (level 0 is the outermost)
  c_loop_back_level0_replay : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_deliver_ok && i_back[0] && i_replay);
  c_loop_back_level1_replay : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_deliver_ok && i_back[1] && i_replay);
  c_loop_back_level2_replay : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_deliver_ok && i_back[2] && i_replay);
  c_loop_back_level0_fetch : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_deliver_ok && i_back[0] && !i_replay);
  c_loop_back_level1_fetch : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_deliver_ok && i_back[1] && !i_replay);
  c_loop_back_level2_fetch : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_deliver_ok && i_back[2] && !i_replay);

  // capture dropped, for each reason
  c_capture_drop_overflow : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_drop_capture && i_overflow);
  c_capture_drop_transfer : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_drop_capture && i_is_transfer);
  c_capture_drop_unbuffered_setup : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_drop_capture && i_is_setup);
  c_capture_drop_redirect : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_exe_redirect && i_capture_valid);
  c_capture_drop_config_write : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_config_drop && i_capture_valid);

  // redirect in the cycle a loop with count one exits, and in the two cycles after its delivery
  c_exit_redirect_same_cycle : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && (i_pops != '0) && (i_back == '0) && i_exe_redirect);
  c_exit_redirect_next_cycle : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      loop_exit ##1 i_exe_redirect);
  c_exit_redirect_second_cycle : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      loop_exit ##2 i_exe_redirect);

endmodule
