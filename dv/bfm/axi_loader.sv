// Loader DMA: AXI4 master on the TCM slave port
module axi_loader (
  input  logic        i_clk,
  input  logic        i_rst_n,
  output logic [3:0]  o_awid,
  output logic [31:0] o_awaddr,
  output logic [7:0]  o_awlen,
  output logic [2:0]  o_awsize,
  output logic [1:0]  o_awburst,
  output logic        o_awvalid,
  input  logic        i_awready,
  output logic [63:0] o_wdata,
  output logic [7:0]  o_wstrb,
  output logic        o_wlast,
  output logic        o_wvalid,
  input  logic        i_wready,
  input  logic [3:0]  i_bid,
  input  logic [1:0]  i_bresp,
  input  logic        i_bvalid,
  output logic        o_bready,
  output logic [3:0]  o_arid,
  output logic [31:0] o_araddr,
  output logic [7:0]  o_arlen,
  output logic [2:0]  o_arsize,
  output logic [1:0]  o_arburst,
  output logic        o_arvalid,
  input  logic        i_arready,
  input  logic [3:0]  i_rid,
  input  logic [63:0] i_rdata,
  input  logic [1:0]  i_rresp,
  input  logic        i_rlast,
  input  logic        i_rvalid,
  output logic        o_rready
);

  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [1:0] BURST_WRAP = 2'b10;

  // pacing: chance in percent of an idle cycle before a beat, and of a low ready
  int unsigned gap_percent = 0;
  int unsigned stall_percent = 0;
  int unsigned timeout_cycles = 100000;
  int unsigned errors;

  // statistics of the last burst
  int unsigned last_cycles;
  int unsigned total_write_cycles;
  int unsigned total_write_beats;

  logic [3:0] next_id = 4'd0;
  logic [1:0] read_resps[$];
  bit         write_busy;
  bit         read_busy;

  // Outputs change only at the falling edge, with blocking assignments, as in the APB master.
  // Each channel group goes idle at the first falling edge where no burst holds it.
  task automatic idle_write();
    o_awid    = '0;
    o_awaddr  = '0;
    o_awlen   = '0;
    o_awsize  = '0;
    o_awburst = '0;
    o_awvalid = 1'b0;
    o_wdata   = '0;
    o_wstrb   = '0;
    o_wlast   = 1'b0;
    o_wvalid  = 1'b0;
    o_bready  = 1'b0;
  endtask

  task automatic idle_read();
    o_arid    = '0;
    o_araddr  = '0;
    o_arlen   = '0;
    o_arsize  = '0;
    o_arburst = '0;
    o_arvalid = 1'b0;
    o_rready  = 1'b0;
  endtask

  task automatic idle();
    write_busy = 1'b0;
    read_busy = 1'b0;
    idle_write();
    idle_read();
  endtask

  initial idle();

  always @(negedge i_clk) begin
    if (!write_busy) idle_write();
    if (!read_busy) idle_read();
  end

  function automatic bit pace(int unsigned percent);
    return percent != 0 && gen_pkg::rng_chance(int'(percent));
  endfunction

  // address of beat n of a 64-bit burst
  function automatic logic [31:0] beat_addr(logic [31:0] addr, int beats, bit wrap, int n);
    /* verilator no_inline_task */
    logic [31:0] aligned;
    logic [31:0] span;
    logic [31:0] low;
    aligned = {addr[31:3], 3'b000};
    if (!wrap) return aligned + 32'(8 * n);
    span = 32'(8 * beats);
    low = aligned & ~(span - 1);
    return low + ((aligned - low + 32'(8 * n)) & (span - 1));
  endfunction

  task automatic write_burst(input logic [31:0] addr, input bit wrap, input logic [63:0] data[$],
                             input logic [7:0] strb[$], output logic [1:0] resp);
    write_burst_ext(addr, 3'd3, wrap ? BURST_WRAP : BURST_INCR, data, strb, resp);
  endtask

  // any size and burst type, for the error cases
  task automatic write_burst_ext(input logic [31:0] addr, input logic [2:0] size,
                                 input logic [1:0] burst, input logic [63:0] data[$],
                                 input logic [7:0] strb[$], output logic [1:0] resp);
    int          beats;
    int unsigned waited;
    bit          aw_done;
    bit          w_done;
    bit          b_done;
    logic [3:0]  id;
    id = next_id;
    next_id = next_id + 4'd1;
    beats = data.size();
    waited = 0;
    resp = 2'b00;
    write_busy = 1'b1;

    // address and data beats, AW and W overlapping
    while (pace(gap_percent)) @(posedge i_clk);
    @(negedge i_clk);
    o_awid    = id;
    o_awaddr  = addr;
    o_awlen   = 8'(beats - 1);
    o_awsize  = size;
    o_awburst = burst;
    o_awvalid = 1'b1;
    aw_done = 1'b0;
    for (int n = 0; n < beats && waited <= timeout_cycles; n++) begin
      while (pace(gap_percent)) begin
        o_wvalid = 1'b0;
        @(posedge i_clk);
        waited++;
        if (o_awvalid && i_awready && i_rst_n) aw_done = 1'b1;
        @(negedge i_clk);
        if (aw_done) o_awvalid = 1'b0;
      end
      o_wdata  = data[n];
      o_wstrb  = strb[n];
      o_wlast  = (n == beats - 1);
      o_wvalid = 1'b1;
      w_done = 1'b0;
      while (!w_done && waited <= timeout_cycles) begin
        @(posedge i_clk);
        waited++;
        if (o_awvalid && i_awready && i_rst_n) aw_done = 1'b1;
        w_done = i_wready && i_rst_n;
        @(negedge i_clk);
        if (aw_done) o_awvalid = 1'b0;
      end
    end
    o_wvalid = 1'b0;
    o_wlast  = 1'b0;
    while (!aw_done && waited <= timeout_cycles) begin
      @(posedge i_clk);
      waited++;
      if (i_awready && i_rst_n) aw_done = 1'b1;
      @(negedge i_clk);
      if (aw_done) o_awvalid = 1'b0;
    end

    // response
    b_done = 1'b0;
    o_bready = !pace(stall_percent);
    while (!b_done && waited <= timeout_cycles) begin
      @(posedge i_clk);
      waited++;
      if (o_bready && i_bvalid && i_rst_n) begin
        b_done = 1'b1;
        resp = i_bresp;
        if (i_bid !== id) begin
          errors++;
          $display("loader: BID %0d, expected %0d", i_bid, id);
        end
      end else begin
        @(negedge i_clk);
        o_bready = !pace(stall_percent);
      end
    end
    if (!b_done) begin
      errors++;
      resp = 2'b10;
      $display("loader: write burst at 0x%08h timed out", addr);
    end
    write_busy = 1'b0;
    last_cycles = waited;
    total_write_cycles += waited;
    total_write_beats += beats;
  endtask

  task automatic read_burst(input logic [31:0] addr, input int beats, input bit wrap,
                            output logic [63:0] data[$], output logic [1:0] resp);
    read_burst_ext(addr, beats, 3'd3, wrap ? BURST_WRAP : BURST_INCR, data, resp);
  endtask

  task automatic read_burst_ext(input logic [31:0] addr, input int beats, input logic [2:0] size,
                                input logic [1:0] burst, output logic [63:0] data[$],
                                output logic [1:0] resp);
    int unsigned waited;
    int          received;
    logic [3:0]  id;
    id = next_id;
    next_id = next_id + 4'd1;
    data.delete();
    read_resps.delete();
    resp = 2'b00;
    waited = 0;
    read_busy = 1'b1;
    while (pace(gap_percent)) @(posedge i_clk);
    @(negedge i_clk);
    o_arid    = id;
    o_araddr  = addr;
    o_arlen   = 8'(beats - 1);
    o_arsize  = size;
    o_arburst = burst;
    o_arvalid = 1'b1;
    o_rready  = !pace(stall_percent);
    received = 0;
    while (received < beats && waited <= timeout_cycles) begin
      bit ar_done;
      @(posedge i_clk);
      waited++;
      ar_done = o_arvalid && i_arready && i_rst_n;
      if (o_rready && i_rvalid && i_rst_n) begin
        data.push_back(i_rdata);
        read_resps.push_back(i_rresp);
        if (i_rresp != 2'b00) resp = i_rresp;
        if (i_rid !== id) begin
          errors++;
          $display("loader: RID %0d, expected %0d", i_rid, id);
        end
        received++;
        if (i_rlast !== (received == beats)) begin
          errors++;
          $display("loader: RLAST %0b on beat %0d of %0d", i_rlast, received, beats);
        end
      end
      if (received < beats) begin
        @(negedge i_clk);
        if (ar_done) o_arvalid = 1'b0;
        o_rready = !pace(stall_percent);
      end
    end
    if (received < beats) begin
      errors++;
      resp = 2'b10;
      $display("loader: read burst at 0x%08h timed out", addr);
    end
    read_busy = 1'b0;
    last_cycles = waited;
  endtask

endmodule
