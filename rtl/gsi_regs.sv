// Register block (APB4 slave)
module gsi_regs
  import gsi_pkg::*;
#(
  parameter bit          KEYSTREAM_EN   = 1'b1,
  parameter bit          DECOMP_EN      = 1'b1,
  parameter bit          XIP_EN         = 1'b1,
  parameter int unsigned TCM_BANK_BYTES = 65536,
  parameter logic [31:0] TCM_BASE       = 32'h0000_0000
) (
  input  logic                      i_clk,
  input  logic                      i_rst_n,
  input  logic                      i_psel,
  input  logic                      i_penable,
  input  logic                      i_pwrite,
  input  logic [APB_ADDR_W-1:0]     i_paddr,
  input  logic [31:0]               i_pwdata,
  input  logic [3:0]                i_pstrb,
  input  logic [2:0]                i_pprot,
  output logic [31:0]               o_prdata,
  output logic                      o_pready,
  output logic                      o_pslverr,
  output region_cfg_t [REGIONS-1:0] o_region_cfg,
  output logic                      o_static_all,
  output logic                      o_dict_we,
  output logic [DICT_IDX_W-1:0]     o_dict_addr,
  output logic [31:0]               o_dict_wdata,
  input  logic [31:0]               i_dict_rdata,
  input  logic                      i_cfg_write_ok,
  input  logic                      i_held,
  input  logic                      i_qstopped,
  input  logic                      i_fault_valid,
  input  pc_t                       i_fault_pc,
  input  fault_e                    i_fault_code
);
  assign o_prdata = '0;
  assign o_pready = 1'b0;
  assign o_pslverr = 1'b0;
  assign o_region_cfg = '0;
  assign o_static_all = 1'b0;
  assign o_dict_we = 1'b0;
  assign o_dict_addr = '0;
  assign o_dict_wdata = '0;
endmodule
