// TCM controller with the loader AXI4 slave
module gsi_tcm
  import gsi_pkg::*;
#(
  parameter int unsigned TCM_BANK_BYTES = 65536,
  parameter logic [31:0] TCM_BASE       = 32'h0000_0000
) (
  input  logic                    i_clk,
  input  logic                    i_rst_n,
  input  logic                    i_fetch_en,
  input  pkt_addr_t               i_fetch_pkt,
  input  logic                    i_fetch_two,
  output packet_t [1:0]           o_fetch_data,
  input  logic [AXI_SLV_ID_W-1:0] i_awid,
  input  logic [31:0]             i_awaddr,
  input  logic [7:0]              i_awlen,
  input  logic [2:0]              i_awsize,
  input  logic [1:0]              i_awburst,
  input  logic                    i_awvalid,
  output logic                    o_awready,
  input  logic [63:0]             i_wdata,
  input  logic [7:0]              i_wstrb,
  input  logic                    i_wlast,
  input  logic                    i_wvalid,
  output logic                    o_wready,
  output logic [AXI_SLV_ID_W-1:0] o_bid,
  output logic [1:0]              o_bresp,
  output logic                    o_bvalid,
  input  logic                    i_bready,
  input  logic [AXI_SLV_ID_W-1:0] i_arid,
  input  logic [31:0]             i_araddr,
  input  logic [7:0]              i_arlen,
  input  logic [2:0]              i_arsize,
  input  logic [1:0]              i_arburst,
  input  logic                    i_arvalid,
  output logic                    o_arready,
  output logic [AXI_SLV_ID_W-1:0] o_rid,
  output logic [63:0]             o_rdata,
  output logic [1:0]              o_rresp,
  output logic                    o_rlast,
  output logic                    o_rvalid,
  input  logic                    i_rready
);
  assign o_fetch_data = '0;
  assign o_awready = 1'b0;
  assign o_wready = 1'b0;
  assign o_bid = '0;
  assign o_bresp = '0;
  assign o_bvalid = 1'b0;
  assign o_arready = 1'b0;
  assign o_rid = '0;
  assign o_rdata = '0;
  assign o_rresp = '0;
  assign o_rlast = 1'b0;
  assign o_rvalid = 1'b0;
endmodule
