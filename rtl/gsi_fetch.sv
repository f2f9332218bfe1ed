// Fetch side: fetch target queue, fetch buffer and aligner
module gsi_fetch
  import gsi_pkg::*;
#(
  parameter bit          DECOMP_EN      = 1'b1,
  parameter bit          XIP_EN         = 1'b1,
  parameter int unsigned TCM_BANK_BYTES = 65536,
  parameter logic [31:0] TCM_BASE       = 32'h0000_0000
) (
  input  logic          i_clk,
  input  logic          i_rst_n,
  input  logic          i_flush,
  input  logic          i_t_valid,
  input  block_t        i_t_block,
  input  logic          i_t_kill,
  output logic          o_t_ready,
  input  logic          i_pred_valid,
  input  block_pred_t   i_pred,
  output logic          o_fix_valid,
  output restart_t      o_fix,
  output logic          o_btb_inval_valid,
  output pkt_addr_t     o_btb_inval_pkt,
  output logic          o_btb_inval_way,
  output logic          o_tcm_en,
  output pkt_addr_t     o_tcm_pkt,
  output logic          o_tcm_two,
  input  packet_t [1:0] i_tcm_data,
  output logic          o_raw_valid,
  output raw_bundle_t   o_raw,
  input  logic          i_raw_ready
);
  assign o_t_ready = 1'b0;
  assign o_fix_valid = 1'b0;
  assign o_fix = '0;
  assign o_btb_inval_valid = 1'b0;
  assign o_btb_inval_pkt = '0;
  assign o_btb_inval_way = 1'b0;
  assign o_tcm_en = 1'b0;
  assign o_tcm_pkt = '0;
  assign o_tcm_two = 1'b0;
  assign o_raw_valid = 1'b0;
  assign o_raw = '0;
endmodule
