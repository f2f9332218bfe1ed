// AXI4 read-only memory for the external fetch master
module axi_mem_slave #(
  parameter int unsigned ID_W = 2
) (
  input  logic            i_clk,
  input  logic            i_rst_n,
  input  logic [ID_W-1:0] i_arid,
  input  logic [31:0]     i_araddr,
  input  logic [7:0]      i_arlen,
  input  logic [2:0]      i_arsize,
  input  logic [1:0]      i_arburst,
  input  logic [3:0]      i_arcache,
  input  logic [2:0]      i_arprot,
  input  logic            i_arvalid,
  output logic            o_arready,
  output logic [ID_W-1:0] o_rid,
  output logic [63:0]     o_rdata,
  output logic [1:0]      o_rresp,
  output logic            o_rlast,
  output logic            o_rvalid,
  input  logic            i_rready
);

  localparam int unsigned IDS = 1 << ID_W;

  // settings
  int unsigned latency_min = 8;
  int unsigned latency_max = 8;
  int unsigned arready_percent = 100;
  bit          reorder = 1'b0;
  int unsigned max_outstanding = 8;

  // memory and injected errors, by byte address and by 8-byte beat address
  logic [7:0]  mem[int unsigned];
  logic [1:0]  beat_error[int unsigned];

  // statistics
  int unsigned reads;
  int unsigned beats_sent;
  int unsigned outstanding;
  int unsigned protocol_errors;

  class read_req;
    logic [ID_W-1:0] id;
    logic [31:0]     addr;
    int              beats;
    bit              wrap;
    int unsigned     ready_cycle;
    int              sent;
  endclass

  read_req     pending[IDS][$];
  read_req     active;
  int unsigned cycle;

  task automatic write_byte(input int unsigned addr, input logic [7:0] data);
    mem[addr] = data;
  endtask

  task automatic inject_error(input int unsigned addr, input logic [1:0] resp);
    beat_error[{addr[31:3], 3'b000}] = resp;
  endtask

  task automatic clear_errors();
    beat_error.delete();
  endtask

  function automatic logic [31:0] beat_addr(read_req request, int n);
    logic [31:0] aligned;
    logic [31:0] span;
    logic [31:0] low;
    aligned = {request.addr[31:3], 3'b000};
    if (!request.wrap) return aligned + 32'(8 * n);
    span = 32'(8 * request.beats);
    low = aligned & ~(span - 1);
    return low + ((aligned - low + 32'(8 * n)) & (span - 1));
  endfunction

  function automatic logic [63:0] beat_data(logic [31:0] addr);
    logic [63:0] data;
    for (int i = 0; i < 8; i++) begin
      data[8*i +: 8] = mem.exists(addr + 32'(i)) ? mem[addr + 32'(i)] : 8'h00;
    end
    return data;
  endfunction

  // pick the next read to answer: the oldest ready one, or any ready ID when reordering
  function automatic int pick_id();
    int          choice;
    int          count;
    int unsigned oldest;
    choice = -1;
    count = 0;
    oldest = '1;
    for (int id = 0; id < int'(IDS); id++) begin
      if (pending[id].size() != 0 && pending[id][0].ready_cycle <= cycle) begin
        if (reorder) begin
          count++;
          if (gen_pkg::rng_range(1, count) == 1) choice = id;
        end else if (pending[id][0].ready_cycle < oldest) begin
          oldest = pending[id][0].ready_cycle;
          choice = id;
        end
      end
    end
    return choice;
  endfunction

  always @(posedge i_clk) begin
    read_req     request;
    int          id;
    logic [31:0] addr;
    if (!i_rst_n) begin
      for (int i = 0; i < int'(IDS); i++) pending[i].delete();
      active = null;
      outstanding = 0;
      o_arready <= 1'b0;
      o_rvalid <= 1'b0;
      o_rlast <= 1'b0;
      o_rid <= '0;
      o_rdata <= '0;
      o_rresp <= '0;
    end else begin
      cycle++;

      // address channel
      if (i_arvalid && o_arready) begin
        request = new();
        request.id = i_arid;
        request.addr = i_araddr;
        request.beats = int'(i_arlen) + 1;
        request.wrap = (i_arburst == 2'b10);
        request.ready_cycle = cycle + int'(gen_pkg::rng_range(int'(latency_min), int'(latency_max)));
        request.sent = 0;
        if (i_arsize != 3'd3 || i_arburst == 2'b00 || i_arburst == 2'b11) begin
          protocol_errors++;
          $display("axi_mem: read at 0x%08h with size %0d burst %0d", i_araddr, i_arsize,
                   i_arburst);
        end
        pending[i_arid].push_back(request);
        outstanding++;
        reads++;
      end
      o_arready <= (outstanding < max_outstanding) && gen_pkg::rng_chance(int'(arready_percent));

      // data channel, one burst at a time, beats back to back
      if (o_rvalid && i_rready) begin
        beats_sent++;
        if (o_rlast) begin
          void'(pending[active.id].pop_front());
          outstanding--;
          active = null;
        end
      end
      if (!o_rvalid || i_rready) begin
        if (active == null) begin
          id = pick_id();
          if (id >= 0) active = pending[id][0];
        end
        if (active != null) begin
          addr = beat_addr(active, active.sent);
          o_rvalid <= 1'b1;
          o_rid <= active.id;
          o_rdata <= beat_data(addr);
          o_rresp <= beat_error.exists(addr) ? beat_error[addr] : 2'b00;
          o_rlast <= (active.sent == active.beats - 1);
          active.sent++;
        end else begin
          o_rvalid <= 1'b0;
          o_rlast <= 1'b0;
        end
      end
    end
  end

endmodule
