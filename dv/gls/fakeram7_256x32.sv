// Simulation model of the PDK's 256 x 32 single-port SRAM macro
module fakeram7_256x32 (
    input  logic        clk,
    output logic [31:0] rd_out,
    input  logic        we_in,
    input  logic        ce_in,
    input  logic [ 7:0] addr_in,
    input  logic [31:0] wd_in
);
  gls_sram #(
      .DEPTH(256),
      .WIDTH(32)
  ) u_array (
      .i_clk  (clk),
      .i_ce   (ce_in),
      .i_we   (we_in),
      .i_addr (addr_in),
      .i_wdata(wd_in),
      .o_rdata(rd_out)
  );
endmodule
