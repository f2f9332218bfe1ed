// Simulation model of the PDK's 64 x 256 single-port SRAM macro
module fakeram7_64x256 (
    input  logic         clk,
    output logic [255:0] rd_out,
    input  logic         we_in,
    input  logic         ce_in,
    input  logic [  5:0] addr_in,
    input  logic [255:0] wd_in
);
  gls_sram #(
      .DEPTH(64),
      .WIDTH(256)
  ) u_array (
      .i_clk  (clk),
      .i_ce   (ce_in),
      .i_we   (we_in),
      .i_addr (addr_in),
      .i_wdata(wd_in),
      .o_rdata(rd_out)
  );
endmodule
