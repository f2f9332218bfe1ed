// APB4 master
module apb_master (
  input  logic        i_clk,
  input  logic        i_rst_n,
  output logic        o_psel,
  output logic        o_penable,
  output logic        o_pwrite,
  output logic [11:0] o_paddr,
  output logic [31:0] o_pwdata,
  output logic [3:0]  o_pstrb,
  output logic [2:0]  o_pprot,
  input  logic [31:0] i_prdata,
  input  logic        i_pready,
  input  logic        i_pslverr
);

  int unsigned timeout_cycles = 64;
  int unsigned errors;
  bit          busy;

  // Outputs change only at the falling edge, with blocking assignments. A transfer marks the
  // port busy before that edge, and the port goes idle at the first falling edge without one.
  // This keeps two nonblocking writes of one signal out of a single time step, which one of our
  // simulators orders wrongly inside loops.
  task automatic idle();
    o_psel    = 1'b0;
    o_penable = 1'b0;
    o_pwrite  = 1'b0;
    o_paddr   = '0;
    o_pwdata  = '0;
    o_pstrb   = '0;
    o_pprot   = '0;
  endtask

  initial idle();

  always @(negedge i_clk) if (!busy) idle();

  // one transfer, its setup phase starting at the next falling edge
  task automatic transfer(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                          input logic [3:0] strb, output logic [31:0] rdata, output bit slverr,
                          output bit timed_out);
    int unsigned waited;
    // Test processes share the port, so a transfer waits for the one under way.
    while (busy) @(posedge i_clk);
    busy = 1'b1;
    @(negedge i_clk);
    o_psel    = 1'b1;
    o_penable = 1'b0;
    o_pwrite  = write;
    o_paddr   = addr;
    o_pwdata  = write ? wdata : 32'd0;
    o_pstrb   = write ? strb : 4'd0;
    o_pprot   = 3'b000;
    @(negedge i_clk);
    o_penable = 1'b1;
    waited = 0;
    timed_out = 1'b0;
    do begin
      @(posedge i_clk);
      waited++;
      if (waited > timeout_cycles) timed_out = 1'b1;
    end while (!(i_pready && i_rst_n) && !timed_out);
    rdata  = i_prdata;
    slverr = i_pslverr;
    busy = 1'b0;
  endtask

  task automatic write(input logic [11:0] addr, input logic [31:0] data, output bit slverr);
    logic [31:0] unused;
    bit          timed_out;
    transfer(1'b1, addr, data, 4'hF, unused, slverr, timed_out);
    if (timed_out) begin
      slverr = 1'b1;
      errors++;
      $display("apb: write to 0x%03h got no PREADY in %0d cycles", addr, timeout_cycles);
    end
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data, output bit slverr);
    bit timed_out;
    transfer(1'b0, addr, 32'd0, 4'h0, data, slverr, timed_out);
    if (timed_out) begin
      slverr = 1'b1;
      errors++;
      $display("apb: read of 0x%03h got no PREADY in %0d cycles", addr, timeout_cycles);
    end
  endtask

  // checked forms count mismatches in errors
  task automatic write_expect(input logic [11:0] addr, input logic [31:0] data, input bit exp_err,
                              input logic [3:0] strb = 4'hF);
    logic [31:0] unused;
    bit          slverr;
    bit          timed_out;
    transfer(1'b1, addr, data, strb, unused, slverr, timed_out);
    if (timed_out || slverr !== exp_err) begin
      errors++;
      $display("apb: write 0x%08h strb %b to 0x%03h: PSLVERR %0b, expected %0b%s", data, strb,
               addr, slverr, exp_err, timed_out ? " (no PREADY)" : "");
    end
  endtask

  task automatic read_expect(input logic [11:0] addr, input logic [31:0] exp_data,
                             input bit exp_err, input logic [31:0] mask = 32'hFFFF_FFFF);
    logic [31:0] data;
    bit          slverr;
    bit          timed_out;
    transfer(1'b0, addr, 32'd0, 4'h0, data, slverr, timed_out);
    if (timed_out || slverr !== exp_err || (data & mask) !== (exp_data & mask)) begin
      errors++;
      $display("apb: read 0x%03h: 0x%08h PSLVERR %0b, expected 0x%08h (mask 0x%08h) PSLVERR %0b%s",
               addr, data, slverr, exp_data, mask, exp_err, timed_out ? " (no PREADY)" : "");
    end
  endtask

endmodule
