// Port lists of the PDK's single-port SRAM macros, for checks that read them as black boxes
module fakeram_256x128 (
  input  logic         clk,
  output logic [127:0] rd_out,
  input  logic         we_in,
  input  logic         ce_in,
  input  logic [7:0]   addr_in,
  input  logic [127:0] wd_in
);
endmodule

module fakeram7_64x256 (
  input  logic         clk,
  output logic [255:0] rd_out,
  input  logic         we_in,
  input  logic         ce_in,
  input  logic [5:0]   addr_in,
  input  logic [255:0] wd_in
);
endmodule

module fakeram7_256x32 (
  input  logic        clk,
  output logic [31:0] rd_out,
  input  logic        we_in,
  input  logic        ce_in,
  input  logic [7:0]  addr_in,
  input  logic [31:0] wd_in
);
endmodule
