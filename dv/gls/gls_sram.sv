// Behavioural single-port SRAM for gate-level simulation
module gls_sram #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 128,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_ce,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);
  logic [WIDTH-1:0] mem      [DEPTH];
  bit               reported;

  // Read data is registered on the clock and holds in every cycle that does not read, writes
  // included, like the flop array of the RAM wrapper. A cycle with an unknown enable, write or
  // address may have written any row, so the whole array goes unknown.
  always @(posedge i_clk) begin
    if ($isunknown(i_ce) || (i_ce && $isunknown({i_we, i_addr}))) begin
      if (i_we !== 1'b0) begin
        for (int row = 0; row < int'(DEPTH); row++) mem[row] <= 'x;
      end
      o_rdata <= 'x;
      if (!reported) $display("%m: unknown enable, write or address at %0t", $time);
      reported = 1'b1;
    end else if (i_ce) begin
      if (i_we) begin
        mem[i_addr] <= i_wdata;
      end else begin
        o_rdata <= mem[i_addr];
      end
    end
  end
endmodule
