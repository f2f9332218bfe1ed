// Single-port RAM wrapper for a 128-bit data array with 16 check bits a row
module gsi_ram_ecc
  import gsi_pkg::*;
  import gsi_ecc_pkg::*;
#(
    parameter  int unsigned DEPTH  = 256,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  ecc_row_t          i_wdata,
    output ecc_row_t          o_rdata
);
  // Synthesis tiles the data like gsi_ram_sp and puts a 256 x 32 macro beside every data
  // macro for the check bits. The check tile follows the data tile and is not sized on its
  // own, because 16 bits of a cache way or a small bank fall under the flop limit.
  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam bit MACRO_SIZED = DEPTH * PACKET_BITS > FLOP_MAX_BITS;
`ifdef SYNTHESIS
  localparam bit USE_MACRO = MACRO_SIZED;
  localparam bit DROP_READ_DATA = 1'b0;
`else
  localparam bit USE_MACRO = 1'b0;
  localparam bit DROP_READ_DATA = MACRO_SIZED;
`endif

  if (!USE_MACRO) begin : g_model
    ecc_row_t mem[DEPTH];

`ifndef SYNTHESIS
    // Testbench backdoor. A set bit of stuck_mask forces the row's bit to stuck_value on
    // every read, while writes still store. Flips are written into mem directly.
    ecc_row_t stuck_mask[DEPTH];
    ecc_row_t stuck_value[DEPTH];
    int unsigned enables;

    initial begin
      for (int row = 0; row < DEPTH; row++) begin
        stuck_mask[row]  = '0;
        stuck_value[row] = '0;
      end
    end

    // Enables counted for checks that an array stays idle, which compare two samples.
    always @(posedge i_clk) begin
      if (i_en) enables <= enables + 1;
    end

    always_ff @(posedge i_clk) begin
      if (i_en && i_we) begin
        mem[i_addr] <= i_wdata;
      end

      if (i_en && !i_we) begin
        o_rdata <= (mem[i_addr] & ~stuck_mask[i_addr]) |
            (stuck_value[i_addr] & stuck_mask[i_addr]);
      end else if (DROP_READ_DATA) begin
        o_rdata <= 'x;
      end
    end
`else
    always_ff @(posedge i_clk) begin
      if (i_en && i_we) begin
        mem[i_addr] <= i_wdata;
      end

      if (i_en && !i_we) begin
        o_rdata <= mem[i_addr];
      end
    end
`endif
  end else begin : g_macro
    localparam int unsigned MACRO_DEPTH = 256;
    localparam int unsigned MACRO_ADDR_W = 8;
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [ROW_W-1:0] row_sel;
    logic [ROW_W-1:0] row_sel_r;
    logic [(1<<ROW_W)-1:0][PACKET_BITS-1:0] data_rows;
    logic [(1<<ROW_W)-1:0][31:0] check_rows;
    logic [31:0] check_pad;
    logic unused_check;

    // tile select
    if (ROWS > 1) begin : g_rows
      assign macro_addr = i_addr[MACRO_ADDR_W-1:0];
      assign row_sel = ROW_W'(i_addr >> MACRO_ADDR_W);
    end else begin : g_one_row
      assign macro_addr = MACRO_ADDR_W'(i_addr);
      assign row_sel = '0;
    end

    always_ff @(posedge i_clk) begin
      if (i_en && !i_we) begin
        row_sel_r <= row_sel;
      end
    end

    assign check_pad = {16'h0000, i_wdata.check};
    assign o_rdata.data = data_rows[row_sel_r];
    assign o_rdata.check = check_rows[row_sel_r][ECC_ROW_CHECK_W-1:0];
    assign unused_check = ^check_rows[row_sel_r][31:ECC_ROW_CHECK_W];

    for (genvar row = ROWS; row < (1 << ROW_W); row++) begin : g_no_row
      assign data_rows[row]  = '0;
      assign check_rows[row] = '0;
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic ce;
      assign ce = i_en && (row_sel == ROW_W'(row));

      fakeram_256x128 u_data (
          .clk    (i_clk),
          .ce_in  (ce),
          .we_in  (i_we),
          .addr_in(macro_addr),
          .wd_in  (i_wdata.data),
          .rd_out (data_rows[row])
      );

      fakeram7_256x32 u_check (
          .clk    (i_clk),
          .ce_in  (ce),
          .we_in  (i_we),
          .addr_in(macro_addr),
          .wd_in  (check_pad),
          .rd_out (check_rows[row])
      );
    end
  end

  // assertions
`ifndef SYNTHESIS
  a_addr_range :
  assert property (@(posedge i_clk) i_en |-> (int'(i_addr) < DEPTH))
  else $error("gsi_ram_ecc: address %0d past depth %0d", i_addr, DEPTH);
  a_ctrl_known :
  assert property (@(posedge i_clk) i_en |-> !$isunknown({i_we, i_addr}))
  else $error("gsi_ram_ecc: unknown write or address");
`endif
endmodule
