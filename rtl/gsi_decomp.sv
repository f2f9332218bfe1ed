// Dictionary decompressor and bundle output register
module gsi_decomp
  import gsi_pkg::*;
#(
  parameter bit DECOMP_EN = 1'b1
) (
  input  logic                  i_clk,
  input  logic                  i_rst_n,
  input  logic                  i_flush,
  input  logic                  i_raw_valid,
  input  raw_bundle_t           i_raw,
  output logic                  o_raw_ready,
  output logic                  o_valid,
  output bundle_t               o_bundle,
  input  logic                  i_ready,
  input  logic                  i_dict_we,
  input  logic [DICT_IDX_W-1:0] i_dict_addr,
  input  logic [31:0]           i_dict_wdata,
  output logic [31:0]           o_dict_rdata
);
  assign o_raw_ready = 1'b1;
  assign o_valid = 1'b0;
  assign o_bundle = '0;
  assign o_dict_rdata = '0;
endmodule
