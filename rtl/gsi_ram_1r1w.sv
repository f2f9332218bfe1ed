// One-read one-write RAM wrapper in flops
module gsi_ram_1r1w #(
    parameter  int unsigned DEPTH    = 64,
    parameter  int unsigned WIDTH    = 32,
    parameter  bit          REG_READ = 1'b1,
    localparam int unsigned ADDR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata
);
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge i_clk) begin
    if (i_we) begin
      mem[i_waddr] <= i_wdata;
    end
  end

  // A read of the address written in the same cycle returns the old contents.
  if (REG_READ) begin : g_reg_read
    always_ff @(posedge i_clk) begin
      if (i_re) begin
        o_rdata <= mem[i_raddr];
      end
    end
  end else begin : g_comb_read
    logic unused_re;
    assign unused_re = i_re;
    assign o_rdata   = mem[i_raddr];
  end

  // assertions
`ifndef SYNTHESIS
  a_waddr_range :
  assert property (@(posedge i_clk) i_we |-> (int'(i_waddr) < DEPTH))
  else $error("gsi_ram_1r1w: write address %0d past depth %0d", i_waddr, DEPTH);
  a_raddr_range :
  assert property (@(posedge i_clk) i_re |-> (int'(i_raddr) < DEPTH))
  else $error("gsi_ram_1r1w: read address %0d past depth %0d", i_raddr, DEPTH);
`endif
endmodule
