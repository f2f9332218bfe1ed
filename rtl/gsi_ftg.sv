// Fetch target generator
module gsi_ftg
  import gsi_pkg::*;
#(
  parameter bit          XIP_EN         = 1'b1,
  parameter int unsigned TCM_BANK_BYTES = 65536,
  parameter logic [31:0] TCM_BASE       = 32'h0000_0000
) (
  input  logic                      i_clk,
  input  logic                      i_rst_n,
  input  region_cfg_t [REGIONS-1:0] i_region_cfg,
  input  logic                      i_static_all,
  input  logic                      i_exe_restart_valid,
  input  restart_t                  i_exe_restart,
  input  logic                      i_fix_restart_valid,
  input  restart_t                  i_fix_restart,
  input  logic                      i_train_valid,
  input  train_t                    i_train,
  input  logic                      i_btb_inval_valid,
  input  pkt_addr_t                 i_btb_inval_pkt,
  input  logic                      i_btb_inval_way,
  input  logic                      i_wake,
  output logic                      o_held,
  output logic                      o_t_valid,
  output block_t                    o_t_block,
  output logic                      o_t_kill,
  input  logic                      i_t_ready,
  output logic                      o_pred_valid,
  output block_pred_t               o_pred
);
  assign o_held = 1'b1;
  assign o_t_valid = 1'b0;
  assign o_t_block = '0;
  assign o_t_kill = 1'b0;
  assign o_pred_valid = 1'b0;
  assign o_pred = '0;
endmodule
