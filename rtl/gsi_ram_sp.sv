// Single-port RAM wrapper
module gsi_ram_sp #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 128,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);
  // Synthesis tiles an array over 4,096 bits from the PDK's SRAM macros. Simulation always runs
  // the array below, because the macros' own models are not part of the project.
  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam bit MACRO_SIZED = DEPTH * WIDTH > FLOP_MAX_BITS;
`ifdef SYNTHESIS
  localparam bit USE_MACRO = MACRO_SIZED;
  localparam bit DROP_READ_DATA = 1'b0;
`else
  localparam bit USE_MACRO = 1'b0;
  // The macros give no read data after a cycle without a read, so neither does the simulation
  // of an array that will be one. A unit that uses the data late then sees unknown values.
  localparam bit DROP_READ_DATA = MACRO_SIZED;
`endif

  if (!USE_MACRO) begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge i_clk) begin
      if (i_en && i_we) begin
        mem[i_addr] <= i_wdata;
      end

      if (i_en && !i_we) begin
        o_rdata <= mem[i_addr];
      end else if (DROP_READ_DATA) begin
        o_rdata <= 'x;
      end
    end
  end else begin : g_macro
    // 64 x 256 macros for shallow arrays, else 256 x 128
    localparam bit SHALLOW = DEPTH <= 64;
    localparam int unsigned MACRO_DEPTH = SHALLOW ? 64 : 256;
    localparam int unsigned MACRO_WIDTH = SHALLOW ? 256 : 128;
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned PAD_WIDTH = COLS * MACRO_WIDTH;

    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [ROW_W-1:0] row_sel;
    logic [ROW_W-1:0] row_sel_r;
    logic [PAD_WIDTH-1:0] wdata_pad;
    logic [(1<<ROW_W)-1:0][PAD_WIDTH-1:0] rdata_rows;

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

    assign wdata_pad = PAD_WIDTH'(i_wdata);
    assign o_rdata   = rdata_rows[row_sel_r][WIDTH-1:0];

    // Unused tile slots read zero, so the output mux never indexes past the array.
    for (genvar row = ROWS; row < (1 << ROW_W); row++) begin : g_no_row
      assign rdata_rows[row] = '0;
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar col = 0; col < COLS; col++) begin : g_col
        logic ce;
        assign ce = i_en && (row_sel == ROW_W'(row));

        if (SHALLOW) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (i_clk),
              .ce_in  (ce),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (rdata_rows[row][col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_256x128
          fakeram_256x128 u_macro (
              .clk    (i_clk),
              .ce_in  (ce),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (rdata_rows[row][col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end
  end

  // assertions
`ifndef SYNTHESIS
  a_addr_range :
  assert property (@(posedge i_clk) i_en |-> (int'(i_addr) < DEPTH))
  else $error("gsi_ram_sp: address %0d past depth %0d", i_addr, DEPTH);
  a_ctrl_known :
  assert property (@(posedge i_clk) i_en |-> !$isunknown({i_we, i_addr}))
  else $error("gsi_ram_sp: unknown write or address");
`endif
endmodule
