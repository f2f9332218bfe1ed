// In-flight queue of delivered, unresolved bundles
module gsi_inflight
  import gsi_pkg::*;
(
  input  logic        i_clk,
  input  logic        i_rst_n,
  input  logic        i_deliver,
  input  bundle_t     i_deliver_bundle,
  input  loop_stack_t i_deliver_lstack,
  output logic        o_full,
  input  logic        i_exe_valid,
  input  logic        i_exe_redirect,
  input  logic [31:0] i_exe_target,
  input  logic        i_exe_taken,
  input  logic        i_exe_train,
  input  logic        i_exe_again,
  output logic        o_restart_valid,
  output restart_t    o_restart,
  output logic        o_train_valid,
  output train_t      o_train
);
  assign o_full = 1'b0;
  assign o_restart_valid = 1'b0;
  assign o_restart = '0;
  assign o_train_valid = 1'b0;
  assign o_train = '0;
endmodule
