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

  // Read data is registered on the clock and is unknown after every cycle that does not read,
  // writes included, as the wrapper's simulation gives it for a macro-sized array. A cycle with an
  // unknown enable, write or address may have written any row, so the whole array goes unknown.
  always @(posedge i_clk) begin
    if ($isunknown(i_ce) || (i_ce && $isunknown({i_we, i_addr}))) begin
      if (i_we !== 1'b0) begin
        for (int row = 0; row < int'(DEPTH); row++) mem[row] <= 'x;
      end
      o_rdata <= 'x;
      if (!reported) $display("%m: unknown enable, write or address at %0t", $time);
      reported = 1'b1;
    end else if (i_ce && !i_we) begin
      o_rdata <= mem[i_addr];
    end else begin
      if (i_ce) mem[i_addr] <= i_wdata;
      o_rdata <= 'x;
    end
  end
endmodule
