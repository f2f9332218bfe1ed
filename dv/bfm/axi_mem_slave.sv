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
  int unsigned latency_min = 8;    // AR handshake to first beat, in cycles
  int unsigned latency_max = 8;
  int unsigned gap_percent = 0;    // chance of an idle R cycle before a beat
  int unsigned arready_percent = 100;
  bit          arready_block;
  longint unsigned arready_open_cycle;  // ARREADY high in the cycle after this one, even when blocked
  bit          r_block;
  bit          reorder;            // answer any ready read, not the oldest
  bit          youngest_first;     // answer the newest ready read, a fixed reordering
  bit          interleave;         // pick again after every beat, not after every burst
  int unsigned max_outstanding = 8;
  bit          unique_line_check;  // off: the testbench monitor checks this with invalidates in view
  bit          trace;

  initial trace = $test$plusargs("TRACE");

  // memory, errors by beat address, and per-line overrides
  logic [7:0]  mem[int unsigned];
  logic [1:0]  beat_error[int unsigned];
  int unsigned line_gate[int unsigned];     // beats a read of the line sends before it holds
  int unsigned line_latency[int unsigned];  // first-beat latency of the next read of the line

  // statistics (clear_stats() restarts the counts of reads and beats and the log)
  int unsigned reads;
  int unsigned beats_sent;
  int unsigned error_beats;
  int unsigned outstanding;
  int unsigned max_outstanding_seen;
  int unsigned protocol_errors;
  int unsigned line_reads[int unsigned];
  int unsigned id_reads[IDS];

  typedef struct {
    int unsigned     id;
    logic [31:0]     addr;
    longint unsigned issued;
    longint unsigned first_beat;
    longint unsigned last_beat;
    int unsigned     errors;
    bit              done;
  } read_record_t;

  read_record_t log[$];

  class read_req;
    logic [ID_W-1:0] id;
    logic [31:0]     addr;
    int              beats;
    longint unsigned ready_cycle;
    int              sent;
    int              record;
  endclass

  read_req         pending[$];
  read_req         active;
  longint unsigned cycle;
  int unsigned     reset_cycles;

  // address channel held from the cycle before, for the stability check
  logic            ar_wait;
  logic [ID_W-1:0] ar_id;
  logic [31:0]     ar_addr;
  logic [7:0]      ar_len;

  function automatic void protocol_error(string what);
    protocol_errors++;
    $display("axi_mem: cycle %0d: %s", cycle, what);
    gen_pkg::tb_fail($sformatf("external read protocol: %s", what));
  endfunction

  function automatic void write_byte(input int unsigned addr, input logic [7:0] data);
    mem[addr] = data;
  endfunction

  function automatic logic [7:0] read_byte(input int unsigned addr);
    return mem.exists(addr) ? mem[addr] : 8'h00;
  endfunction

  function automatic void inject_error(input int unsigned addr, input logic [1:0] resp);
    beat_error[{addr[31:3], 3'b000}] = resp;
  endfunction

  function automatic void clear_errors();
    beat_error.delete();
  endfunction

  function automatic int unsigned line_of(input logic [31:0] addr);
    return {addr[31:5], 5'd0};
  endfunction

  function automatic void gate_line(input int unsigned addr, input int unsigned beats);
    line_gate[line_of(addr)] = beats;
  endfunction

  function automatic void release_line(input int unsigned addr);
    line_gate.delete(line_of(addr));
  endfunction

  function automatic void release_all();
    line_gate.delete();
    r_block = 1'b0;
    arready_block = 1'b0;
  endfunction

  function automatic void clear_stats();
    reads = 0;
    beats_sent = 0;
    error_beats = 0;
    max_outstanding_seen = outstanding;
    line_reads.delete();
    foreach (id_reads[i]) id_reads[i] = 0;
    log.delete();
  endfunction

  function automatic int unsigned reads_of_line(input int unsigned addr);
    return line_reads.exists(line_of(addr)) ? line_reads[line_of(addr)] : 0;
  endfunction

  // beats sent so far by the outstanding read of a line, or -1
  function automatic int beats_of_line(input int unsigned addr);
    foreach (pending[i]) begin
      if (line_of(pending[i].addr) == line_of(addr)) return pending[i].sent;
    end
    return -1;
  endfunction

  // WRAP burst of four 8-byte beats from the critical beat
  function automatic logic [31:0] beat_addr(read_req request, int n);
    return {request.addr[31:5], 5'd0} | ((request.addr[4:0] + 5'(8 * n)) & 5'h18);
  endfunction

  function automatic logic [63:0] beat_data(logic [31:0] addr);
    logic [63:0] data;
    for (int i = 0; i < 8; i++) data[8*i +: 8] = read_byte(addr + 32'(i));
    return data;
  endfunction

  function automatic bit eligible(read_req request);
    int unsigned line;
    if (request.ready_cycle > cycle + 1) return 1'b0;
    line = line_of(request.addr);
    if (line_gate.exists(line) && request.sent >= int'(line_gate[line])) return 1'b0;
    return 1'b1;
  endfunction

  // the read that sends the next beat, or null
  function automatic read_req pick();
    read_req choice;
    int      count;
    if (active != null && !interleave && eligible(active)) return active;
    choice = null;
    count = 0;
    if (youngest_first) begin
      for (int i = pending.size() - 1; i >= 0; i--) begin
        if (eligible(pending[i])) return pending[i];
      end
      return null;
    end
    foreach (pending[i]) begin
      if (!eligible(pending[i])) continue;
      if (!reorder) return pending[i];
      count++;
      if (gen_pkg::rng_range(1, count) == 1) choice = pending[i];
    end
    return choice;
  endfunction

  // address channel checks and acceptance
  task automatic take_address();
    read_req     request;
    int unsigned latency;
    int unsigned line;
    if ($isunknown(i_arvalid)) protocol_error("ARVALID unknown out of reset");
    if (ar_wait) begin
      if (!i_arvalid) protocol_error("ARVALID dropped before ARREADY");
      else if (i_arid !== ar_id || i_araddr !== ar_addr || i_arlen !== ar_len) begin
        protocol_error("AR payload changed before ARREADY");
      end
    end
    ar_wait = i_arvalid && !o_arready;
    ar_id = i_arid;
    ar_addr = i_araddr;
    ar_len = i_arlen;
    if (!(i_arvalid && o_arready)) return;

    if (i_arlen !== 8'd3) protocol_error($sformatf("ARLEN %0d, not 3", i_arlen));
    if (i_arsize !== 3'd3) protocol_error($sformatf("ARSIZE %0d, not 3", i_arsize));
    if (i_arburst !== 2'b10) protocol_error($sformatf("ARBURST %0d, not WRAP", i_arburst));
    if (i_arcache !== 4'b0010) protocol_error($sformatf("ARCACHE %b, not 0010", i_arcache));
    if (i_arprot !== 3'b100) protocol_error($sformatf("ARPROT %b, not 100", i_arprot));
    if (i_araddr[2:0] !== 3'd0) protocol_error($sformatf("ARADDR 0x%08h not 8-byte aligned", i_araddr));
    foreach (pending[i]) begin
      if (pending[i].id == i_arid) protocol_error($sformatf("second read on ID %0d", i_arid));
      if (unique_line_check && line_of(pending[i].addr) == line_of(i_araddr)) begin
        protocol_error($sformatf("second read of line 0x%08h in flight", line_of(i_araddr)));
      end
    end

    line = line_of(i_araddr);
    latency = gen_pkg::rng_range(int'(latency_min), int'(latency_max));
    if (line_latency.exists(line)) begin
      latency = line_latency[line];
      line_latency.delete(line);
    end
    if (latency < 1) latency = 1;
    request = new();
    request.id = i_arid;
    request.addr = i_araddr;
    request.beats = 4;
    request.ready_cycle = cycle + latency;
    request.sent = 0;
    request.record = log.size();
    log.push_back('{id: i_arid, addr: i_araddr, issued: cycle, first_beat: 0, last_beat: 0, errors: 0,
                    done: 1'b0});
    pending.push_back(request);
    if (trace) $display("axi_mem %0d: read ID %0d at 0x%08h, first beat in %0d cycles", cycle, i_arid, i_araddr,
                        latency);
    outstanding++;
    if (outstanding > max_outstanding_seen) max_outstanding_seen = outstanding;
    reads++;
    id_reads[i_arid]++;
    line_reads[line] = reads_of_line(line) + 1;
  endtask

  always @(posedge i_clk) begin
    read_req     request;
    logic [31:0] addr;
    cycle++;
    if (!i_rst_n) begin
      reset_cycles++;
      if (reset_cycles > 1 && i_rready !== 1'b0) protocol_error("RREADY not low in reset");
      pending.delete();
      active = null;
      outstanding = 0;
      ar_wait = 1'b0;
      o_arready <= 1'b0;
      o_rvalid <= 1'b0;
      o_rlast <= 1'b0;
      o_rid <= '0;
      o_rdata <= '0;
      o_rresp <= '0;
    end else begin
      reset_cycles = 0;
      if (i_rready !== 1'b1) protocol_error("RREADY low out of reset");
      take_address();
      o_arready <= (!arready_block || cycle == arready_open_cycle) && (outstanding < max_outstanding)
                   && gen_pkg::rng_chance(int'(arready_percent));

      // data channel
      if (o_rvalid && i_rready) begin
        if (trace) $display("axi_mem %0d: beat ID %0d resp %0d%s", cycle, o_rid, o_rresp, o_rlast ? " last" : "");
        beats_sent++;
        if (o_rresp[1]) error_beats++;
        if (active.sent == 1) log[active.record].first_beat = cycle;
        if (o_rresp[1]) log[active.record].errors++;
        if (o_rlast) begin
          log[active.record].last_beat = cycle;
          log[active.record].done = 1'b1;
          foreach (pending[i]) begin
            if (pending[i] == active) begin
              pending.delete(i);
              break;
            end
          end
          outstanding--;
          active = null;
        end
      end
      if (!o_rvalid || i_rready) begin
        request = (r_block || gen_pkg::rng_chance(int'(gap_percent))) ? null : pick();
        if (request != null) begin
          active = request;
          addr = beat_addr(request, request.sent);
          o_rvalid <= 1'b1;
          o_rid <= request.id;
          o_rdata <= beat_data(addr);
          o_rresp <= beat_error.exists(addr) ? beat_error[addr] : 2'b00;
          o_rlast <= (request.sent == request.beats - 1);
          request.sent++;
        end else begin
          o_rvalid <= 1'b0;
          o_rlast <= 1'b0;
        end
      end
    end
  end

endmodule
