// Unit testbench of the TCM controller and its loader slave
module tb_tcm;
  import gsi_pkg::*;
  import gsi_ecc_pkg::ecc_row_t, gsi_ecc_pkg::ecc_loc_t, gsi_ecc_pkg::ecc_event_t;
  import gsi_ecc_pkg::ecc_row_check_t;

  parameter int unsigned TCM_BANK_BYTES = 8192;
  parameter logic [31:0] TCM_BASE = 32'h1000_0000;

  localparam int unsigned TCM_BYTES = 2 * TCM_BANK_BYTES;
  localparam int unsigned TCM_PKTS = TCM_BYTES / 16;
  localparam int unsigned BANK_PKTS = TCM_BANK_BYTES / 16;
  localparam int unsigned ROWS = TCM_BANK_BYTES / 32;
  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;

  localparam logic [1:0] FIXED = 2'b00;
  localparam logic [1:0] INCR = 2'b01;
  localparam logic [1:0] WRAP = 2'b10;
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;

  // DUT ports
  logic                              clk = 1'b0;
  logic                              rst_n = 1'b0;
  logic                              fetch_en = 1'b0;
  pkt_addr_t                         fetch_pkt = '0;
  logic                              fetch_two = 1'b0;
  packet_t        [             1:0] fetch_data;
  logic           [AXI_SLV_ID_W-1:0] awid = '0;
  logic           [            31:0] awaddr = '0;
  logic           [             7:0] awlen = '0;
  logic           [             2:0] awsize = '0;
  logic           [             1:0] awburst = '0;
  logic                              awvalid = 1'b0;
  logic                              awready;
  logic           [            63:0] wdata = '0;
  logic           [             7:0] wstrb = '0;
  logic                              wlast = 1'b0;
  logic                              wvalid = 1'b0;
  logic                              wready;
  logic           [AXI_SLV_ID_W-1:0] bid;
  logic           [             1:0] bresp;
  logic                              bvalid;
  logic                              bready = 1'b0;
  logic           [AXI_SLV_ID_W-1:0] arid = '0;
  logic           [            31:0] araddr = '0;
  logic           [             7:0] arlen = '0;
  logic           [             2:0] arsize = '0;
  logic           [             1:0] arburst = '0;
  logic                              arvalid = 1'b0;
  logic                              arready;
  logic           [AXI_SLV_ID_W-1:0] rid;
  logic           [            63:0] rdata;
  logic           [             1:0] rresp;
  logic                              rlast;
  logic                              rvalid;
  logic                              rready = 1'b0;
  ecc_row_check_t [             1:0] fetch_check;
  logic                              ecc_check = 1'b1;
  logic                              init_start = 1'b0;
  logic                              init_busy;
  logic                              inject_valid = 1'b0;
  ecc_row_check_t                    inject_mask = '0;
  logic                              inject_taken;
  ecc_event_t                        event_write;
  ecc_event_t                        event_read;
  logic                              cbuf_valid = 1'b0;
  ecc_loc_t                          cbuf_loc = '0;
  ecc_row_t                          cbuf_row = '0;
  logic                              cbuf_grant;
  logic                              scrub_valid = 1'b0;
  logic                              scrub_write = 1'b0;
  ecc_loc_t                          scrub_loc = '0;
  ecc_row_t                          scrub_row = '0;
  logic                              scrub_grant;
  ecc_row_t                          scrub_rdata;
  logic                              write_valid;
  ecc_loc_t                          write_loc;

  gsi_tcm #(
      .TCM_BANK_BYTES(TCM_BANK_BYTES),
      .TCM_BASE      (TCM_BASE)
  ) u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_fetch_en     (fetch_en),
      .i_fetch_pkt    (fetch_pkt),
      .i_fetch_two    (fetch_two),
      .o_fetch_data   (fetch_data),
      .i_awid         (awid),
      .i_awaddr       (awaddr),
      .i_awlen        (awlen),
      .i_awsize       (awsize),
      .i_awburst      (awburst),
      .i_awvalid      (awvalid),
      .o_awready      (awready),
      .i_wdata        (wdata),
      .i_wstrb        (wstrb),
      .i_wlast        (wlast),
      .i_wvalid       (wvalid),
      .o_wready       (wready),
      .o_bid          (bid),
      .o_bresp        (bresp),
      .o_bvalid       (bvalid),
      .i_bready       (bready),
      .i_arid         (arid),
      .i_araddr       (araddr),
      .i_arlen        (arlen),
      .i_arsize       (arsize),
      .i_arburst      (arburst),
      .i_arvalid      (arvalid),
      .o_arready      (arready),
      .o_rid          (rid),
      .o_rdata        (rdata),
      .o_rresp        (rresp),
      .o_rlast        (rlast),
      .o_rvalid       (rvalid),
      .i_rready       (rready),
      .o_fetch_check  (fetch_check),
      .i_ecc_check    (ecc_check),
      .i_init_start   (init_start),
      .o_init_busy    (init_busy),
      .i_inject_valid (inject_valid),
      .i_inject_mask  (inject_mask),
      .o_inject_taken (inject_taken),
      .o_event_write  (event_write),
      .o_event_read   (event_read),
      .i_cbuf_wb_valid(cbuf_valid),
      .i_cbuf_wb_loc  (cbuf_loc),
      .i_cbuf_wb_row  (cbuf_row),
      .o_cbuf_wb_grant(cbuf_grant),
      .i_scrub_valid  (scrub_valid),
      .i_scrub_write  (scrub_write),
      .i_scrub_loc    (scrub_loc),
      .i_scrub_row    (scrub_row),
      .o_scrub_grant  (scrub_grant),
      .o_scrub_rdata  (scrub_rdata),
      .o_write_valid  (write_valid),
      .o_write_loc    (write_loc)
  );

  always #5 clk = ~clk;

  // Every input changes just after a falling edge and every handshake is decided there too,
  // because nothing the DUT drives changes between a falling edge and the next rising edge.
  int unsigned cycle = 0;
  int unsigned errors = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("tb_tcm: watchdog after %0d cycles", cycle);
      $fatal(1);
    end
  end

  task automatic settle();
    @(negedge clk);
    #1;
  endtask

  task automatic fail(string text);
    errors++;
    $error("tb_tcm: cycle %0d: %s", cycle, text);
  endtask

  // Independent SECDED encoder, built from the code's rule: check bit i has the column 1 << i,
  // data bits 0 to 55 take the weight-three bytes in increasing order, and data bits 56 to 63
  // take 0x1F rotated left by 0 to 7.
  logic [7:0] code_column[64];

  initial begin
    int n;
    n = 0;
    for (int value = 0; value < 256; value++) begin
      if ($countones(value) == 3) begin
        code_column[n] = 8'(value);
        n++;
      end
    end
    for (int j = 0; j < 8; j++) code_column[56+j] = 8'(16'h1F1F >> (8 - j));
  end

  function automatic logic [7:0] encode(logic [63:0] data);
    logic [7:0] check;
    check = '0;
    for (int i = 0; i < 64; i++) if (data[i]) check ^= code_column[i];
    return check;
  endfunction

  // backdoor into the RAM models, by byte address
  function automatic int half_of(logic [31:0] addr);
    return 2 * int'((addr - TCM_BASE) / TCM_BANK_BYTES) + int'((addr >> 4) & 1);
  endfunction

  function automatic int row_of(logic [31:0] addr);
    return int'(((addr - TCM_BASE) % TCM_BANK_BYTES) >> 5);
  endfunction

  function automatic ecc_row_t peek(logic [31:0] addr);
    int row;
    row = row_of(addr);
    case (half_of(
        addr
    ))
      0: return u_dut.g_bank[0].g_half[0].u_ram.g_model.mem[row];
      1: return u_dut.g_bank[0].g_half[1].u_ram.g_model.mem[row];
      2: return u_dut.g_bank[1].g_half[0].u_ram.g_model.mem[row];
      default: return u_dut.g_bank[1].g_half[1].u_ram.g_model.mem[row];
    endcase
  endfunction

  function automatic void poke(logic [31:0] addr, ecc_row_t value);
    int row;
    row = row_of(addr);
    case (half_of(
        addr
    ))
      0: u_dut.g_bank[0].g_half[0].u_ram.g_model.mem[row] = value;
      1: u_dut.g_bank[0].g_half[1].u_ram.g_model.mem[row] = value;
      2: u_dut.g_bank[1].g_half[0].u_ram.g_model.mem[row] = value;
      default: u_dut.g_bank[1].g_half[1].u_ram.g_model.mem[row] = value;
    endcase
  endfunction

  // flip data and check bits of the 8-byte word at addr
  function automatic void flip(logic [31:0] addr, logic [63:0] data_mask, logic [7:0] check_mask);
    ecc_row_t row;
    row = peek(addr);
    if (addr[3]) begin
      row.data[127:64] ^= data_mask;
      row.check[15:8] ^= check_mask;
    end else begin
      row.data[63:0] ^= data_mask;
      row.check[7:0] ^= check_mask;
    end
    poke(addr, row);
  endfunction

  function automatic ecc_loc_t loc_at(logic [31:0] addr);
    ecc_loc_t loc;
    loc.cache = 1'b0;
    loc.unit  = 1'((addr - TCM_BASE) / TCM_BANK_BYTES);
    loc.half  = addr[4];
    loc.row   = 11'(row_of(addr));
    return loc;
  endfunction

  // Events and row-write broadcasts as the registers and the correction buffer see them,
  // sampled after every driver has set the cycle's inputs.
  ecc_event_t write_events[$];
  ecc_event_t read_events[$];
  int unsigned inject_count = 0;
  ecc_loc_t write_locs[$];

  always @(negedge clk) begin
    #4;
    if (rst_n) begin
      if (event_write.ce != 0 || event_write.ue) write_events.push_back(event_write);
      if (event_read.ce != 0 || event_read.ue) read_events.push_back(event_read);
      if (inject_taken) inject_count++;
      if (write_valid) write_locs.push_back(write_loc);
    end
  end

  // reference contents
  logic [7:0] model  [TCM_BYTES];
  bit         known  [TCM_BYTES];
  int         pending[TCM_BYTES];

  function automatic bit in_tcm(logic [31:0] addr);
    return addr >= TCM_BASE && addr < TCM_BASE + TCM_BYTES;
  endfunction

  // one burst as the master sees it, with addresses from the protocol's own formulas
  class burst_c;
    logic [AXI_SLV_ID_W-1:0] id;
    logic [31:0] addr;
    int beats;
    int size;
    logic [1:0] kind;
    logic [31:0] beat_addr[$];
    logic [63:0] data[$];
    logic [7:0] strb[$];
    bit bad;
    bit any_out;
    bit refused[logic [31:0]];  // words left as they were
    bit ue_beat[int];  // read beats answered with SLVERR

    function new(logic [31:0] start, int count, int beat_size, logic [1:0] burst_kind);
      int bytes;
      logic [31:0] aligned;
      logic [31:0] low;
      int window;
      this.id = 4'($urandom);
      this.addr = start;
      this.beats = count;
      this.size = beat_size;
      this.kind = burst_kind;
      bytes = 1 << (size > 3 ? 3 : size);
      aligned = (addr / bytes) * bytes;
      window = bytes * beats;
      low = (addr / window) * window;
      bad = kind == FIXED || kind == 2'b11 || size > 3 ||
          (kind == WRAP && (!(beats inside {2, 4, 8, 16}) || addr != aligned));
      any_out = 1'b0;
      for (int n = 0; n < beats; n++) begin
        logic [31:0] a;
        if (kind == WRAP && !bad) begin
          a = addr + n * bytes;
          if (a >= low + window) a -= window;
        end else if (kind == FIXED) begin
          a = addr;
        end else begin
          a = (n == 0) ? addr : aligned + n * bytes;
        end
        beat_addr.push_back(a);
        if (!in_tcm(a)) any_out = 1'b1;
      end
    endfunction

    // byte lanes of beat n on the 64-bit bus
    function logic [7:0] lanes(int n);
      logic [31:0] a;
      int bytes;
      int lower;
      int upper;
      logic [7:0] mask;
      a = beat_addr[n];
      bytes = 1 << (size > 3 ? 3 : size);
      lower = a % 8;
      upper = ((a / bytes) * bytes) % 8 + bytes - 1;
      mask = '0;
      for (int i = lower; i <= upper; i++) mask[i] = 1'b1;
      return mask;
    endfunction

    function void fill(int strobe_percent);
      data.delete();
      strb.delete();
      for (int n = 0; n < beats; n++) begin
        logic [7:0] mask;
        mask = lanes(n);
        if (strobe_percent < 100) begin
          for (int i = 0; i < 8; i++) begin
            if ($urandom_range(99) >= strobe_percent) mask[i] = 1'b0;
          end
        end
        data.push_back({$urandom, $urandom});
        strb.push_back(mask);
      end
    endfunction

    function logic [1:0] resp();
      return (bad || any_out || refused.size() != 0) ? SLVERR : OKAY;
    endfunction

    // same shape and strobes, new data
    function burst_c again();
      burst_c copy;
      copy = new(addr, beats, size, kind);
      copy.strb = strb;
      foreach (strb[n]) copy.data.push_back({$urandom, $urandom});
      return copy;
    endfunction
  endclass

  // mark or clear the bytes a write may change
  function automatic void mark_pending(burst_c burst, int delta);
    if (burst.bad) return;
    for (int n = 0; n < burst.beats; n++) begin
      if (in_tcm(burst.beat_addr[n])) begin
        for (int i = 0; i < 8; i++) begin
          if (burst.strb[n][i]) begin
            int offset;
            offset = int'(((burst.beat_addr[n] & ~32'd7) + i) - TCM_BASE);
            pending[offset] += delta;
          end
        end
      end
    end
  endfunction

  function automatic void apply_write(burst_c burst);
    if (burst.bad) return;
    for (int n = 0; n < burst.beats; n++) begin
      if (in_tcm(burst.beat_addr[n]) && !burst.refused.exists(burst.beat_addr[n] & ~32'd7)) begin
        for (int i = 0; i < 8; i++) begin
          if (burst.strb[n][i]) begin
            int offset;
            offset = int'(((burst.beat_addr[n] & ~32'd7) + i) - TCM_BASE);
            model[offset] = burst.data[n][8*i+:8];
            known[offset] = 1'b1;
          end
        end
      end
    end
  endfunction

  // master pacing
  int unsigned w_gap_percent = 0;
  int unsigned b_stall_percent = 0;
  int unsigned r_stall_percent = 0;

  // write side, with a sender of AW and W and a collector checking B in order
  burst_c b_expect[$];
  burst_c r_expect[$];
  int unsigned aw_cycle;
  int unsigned ar_cycle;
  int unsigned b_cycle;
  int unsigned r_last_cycle;
  int unsigned writes_done = 0;
  int unsigned reads_done = 0;
  int unsigned writes_sent = 0;
  int unsigned reads_sent = 0;

  task automatic send_aw(burst_c burst);
    awid = burst.id;
    awaddr = burst.addr;
    awlen = 8'(burst.beats - 1);
    awsize = 3'(burst.size);
    awburst = burst.kind;
    awvalid = 1'b1;
    #1;
    while (!awready) settle();
    aw_cycle = cycle;
    settle();
    awvalid = 1'b0;
  endtask

  task automatic send_w(burst_c burst);
    for (int n = 0; n < burst.beats; n++) begin
      while (w_gap_percent != 0 && $urandom_range(
          99
      ) < w_gap_percent) begin
        wvalid = 1'b0;
        settle();
      end
      wdata  = burst.data[n];
      wstrb  = burst.strb[n];
      wlast  = n == burst.beats - 1;
      wvalid = 1'b1;
      #1;
      while (!wready) settle();
      settle();
    end
    wvalid = 1'b0;
  endtask

  // called just after a falling edge
  task automatic write_burst(burst_c burst);
    mark_pending(burst, 1);
    b_expect.push_back(burst);
    writes_sent++;
    fork
      send_aw(burst);
      send_w(burst);
    join
  endtask

  task automatic read_burst(burst_c burst);
    r_expect.push_back(burst);
    reads_sent++;
    arid = burst.id;
    araddr = burst.addr;
    arlen = 8'(burst.beats - 1);
    arsize = 3'(burst.size);
    arburst = burst.kind;
    arvalid = 1'b1;
    #1;
    while (!arready) settle();
    ar_cycle = cycle;
    settle();
    arvalid = 1'b0;
  endtask

  int r_beat = 0;
  bit collect_on = 1'b1;

  always @(negedge clk) begin
    bready = b_stall_percent == 0 || $urandom_range(99) >= b_stall_percent;
    rready = r_stall_percent == 0 || $urandom_range(99) >= r_stall_percent;
    #1;
    if (rst_n && collect_on && bvalid && bready) begin
      if (b_expect.size() == 0) begin
        fail("B without a write");
      end else begin
        burst_c burst;
        burst = b_expect.pop_front();
        if (bid !== burst.id || bresp !== burst.resp()) begin
          fail($sformatf(
               "B id %0h resp %0d, expected id %0h resp %0d (addr %h)",
               bid,
               bresp,
               burst.id,
               burst.resp(),
               burst.addr
               ));
        end
        apply_write(burst);
        mark_pending(burst, -1);
        writes_done++;
        b_cycle = cycle;
      end
    end
    if (rst_n && collect_on && rvalid && rready) begin
      if (r_expect.size() == 0) begin
        fail("R without a read");
      end else begin
        burst_c burst;
        logic [31:0] a;
        bit out;
        burst = r_expect[0];
        a = burst.beat_addr[r_beat];
        out = burst.bad || !in_tcm(a) || burst.ue_beat.exists(r_beat);
        if (rid !== burst.id || rlast !== (r_beat == burst.beats - 1) ||
            rresp !== (out ? SLVERR : OKAY)) begin
          fail($sformatf(
               "R beat %0d of %h: id %0h last %0d resp %0d", r_beat, burst.addr, rid, rlast, rresp
               ));
        end
        if (out && rdata !== '0) fail($sformatf("R error beat at %h with data %h", a, rdata));
        if (!out) begin
          logic [7:0] lanes;
          lanes = burst.lanes(r_beat);
          for (int i = 0; i < 8; i++) begin
            int offset;
            offset = int'(((a & ~32'd7) + i) - TCM_BASE);
            if (lanes[i] && known[offset] && pending[offset] == 0 &&
                rdata[8*i+:8] !== model[offset]) begin
              fail($sformatf(
                   "R byte %h: %h, expected %h", TCM_BASE + offset, rdata[8*i+:8], model[offset]));
            end
          end
        end
        r_beat++;
        if (r_beat == burst.beats) begin
          void'(r_expect.pop_front());
          r_beat = 0;
          reads_done++;
          r_last_cycle = cycle;
        end
      end
    end
  end

  task automatic wait_writes();
    while (writes_done != writes_sent) settle();
  endtask

  task automatic wait_reads();
    while (reads_done != reads_sent) settle();
  endtask

  // fetch port
  typedef enum {
    FETCH_OFF,
    FETCH_RANDOM,
    FETCH_BANK,
    FETCH_SWEEP,
    FETCH_FIXED
  } fetch_mode_e;

  fetch_mode_e       fetch_mode = FETCH_OFF;
  int                fetch_bank_sel = 0;
  int                fetch_fixed_pkt = 0;
  bit                fetch_fixed_two = 1'b0;
  bit                fetch_even_only = 1'b0;
  int                sweep_pkt = 0;
  int unsigned       fetch_count = 0;
  int unsigned       fetch_checked_bytes = 0;

  // expected bytes of the previous cycle's read, snapshot when it was issued
  bit                expect_valid = 1'b0;
  bit                expect_two;
  logic        [7:0] expect_byte             [32];
  bit                expect_known            [32];
  int                expect_pkt;

  always @(negedge clk) begin
    #1;
    if (expect_valid) begin
      for (int lane = 0; lane < (expect_two ? 2 : 1); lane++) begin
        bit all_known;
        logic [127:0] bytes;
        all_known = 1'b1;
        for (int i = 0; i < 16; i++) begin
          all_known &= expect_known[16*lane+i];
          bytes[8*i+:8] = expect_byte[16*lane+i];
        end
        if (all_known && fetch_check[lane] !== {encode(bytes[127:64]), encode(bytes[63:0])}) begin
          fail($sformatf(
               "fetch packet %0d lane %0d: check bits %h", expect_pkt, lane, fetch_check[lane]));
        end
      end
      for (int i = 0; i < (expect_two ? 32 : 16); i++) begin
        logic [7:0] seen;
        seen = fetch_data[i/16][8*(i%16)+:8];
        if (expect_known[i]) begin
          fetch_checked_bytes++;
          if (seen !== expect_byte[i]) begin
            fail($sformatf(
                 "fetch packet %0d byte %0d: %h, expected %h", expect_pkt, i, seen, expect_byte[i]
                 ));
          end
        end
      end
    end
    expect_valid = 1'b0;
    if (!rst_n || fetch_mode == FETCH_OFF || init_busy) begin
      fetch_en = 1'b0;
    end else begin
      int pkt;
      bit two;
      case (fetch_mode)
        FETCH_BANK: begin
          // stay inside the bank so the loader's bank is never touched
          pkt = fetch_bank_sel * BANK_PKTS + $urandom_range(BANK_PKTS - 2);
          two = 1'b1;
          if (fetch_even_only) begin
            pkt = pkt & ~1;
            two = 1'b0;
          end
        end
        FETCH_SWEEP: begin
          pkt = sweep_pkt;
          two = 1'b1;
          sweep_pkt = (sweep_pkt + 1) % TCM_PKTS;
        end
        FETCH_FIXED: begin
          pkt = fetch_fixed_pkt;
          two = fetch_fixed_two;
        end
        default: begin
          pkt = $urandom_range(TCM_PKTS - 1);
          two = 1'($urandom_range(1));
        end
      endcase
      if (pkt == TCM_PKTS - 1) two = 1'b0;
      fetch_en  = 1'b1;
      fetch_pkt = pkt_addr_t'((TCM_BASE >> 4) + pkt);
      fetch_two = two;
      fetch_count++;
      expect_valid = 1'b1;
      expect_two   = two;
      expect_pkt   = pkt;
      for (int i = 0; i < 32; i++) begin
        int offset;
        offset = pkt * 16 + i;
        expect_known[i] = offset < TCM_BYTES && known[offset] && pending[offset] == 0;
        expect_byte[i] = offset < TCM_BYTES ? model[offset] : 8'h00;
      end
    end
  end

  // random bursts inside [low, high), never across a 4 KiB page
  function automatic burst_c random_burst(logic [31:0] low, logic [31:0] high, bit narrow,
                                          bit wrap_ok);
    int size;
    int beats;
    int bytes;
    logic [1:0] kind;
    logic [31:0] addr;
    size  = narrow ? $urandom_range(3) : 3;
    bytes = 1 << size;
    kind  = (wrap_ok && $urandom_range(3) == 0) ? WRAP : INCR;
    if (kind == WRAP) begin
      beats = 2 << $urandom_range(3);
      addr  = low + ($urandom_range((high - low) / (beats * bytes) - 1) * beats * bytes);
      addr += bytes * $urandom_range(beats - 1);
    end else begin
      int span;
      beats = ($urandom_range(9) == 0) ? $urandom_range(64, 17) : $urandom_range(16, 1);
      span  = beats * bytes;
      if (span > 4096) span = 4096;
      do begin
        addr = low + $urandom_range(high - low - span);
        if ($urandom_range(1) == 1) addr = (addr / bytes) * bytes;
      end while ((addr % 4096) + span > 4096);
    end
    begin
      burst_c burst;
      burst = new(addr, beats, size, kind);
      return burst;
    end
  endfunction

  // reset, checking that no channel offers or accepts anything while it lasts
  // Initialization clears every row before the loader takes a transfer, so the reference
  // contents are zero from then on.
  task automatic do_reset(int cycles);
    rst_n = 1'b0;
    repeat (cycles) begin
      settle();
      if (awready || wready || arready || bvalid || rvalid) begin
        fail("a channel is active during reset");
      end
      if (init_busy !== 1'b1) fail("init busy low during reset");
    end
    rst_n = 1'b1;
    collect_on = 1'b1;
    for (int i = 0; i < TCM_BYTES; i++) begin
      model[i]   = '0;
      known[i]   = 1'b1;
      pending[i] = 0;
    end
  endtask

  task automatic wait_init();
    while (init_busy) settle();
  endtask

  // every row against the reference, with consistent check bits
  task automatic check_backdoor(string when);
    int bad_rows;
    bad_rows = 0;
    for (logic [31:0] a = TCM_BASE; a < TCM_BASE + TCM_BYTES; a += 16) begin
      ecc_row_t row;
      bit bad;
      row = peek(a);
      bad = row.check !== {encode(row.data[127:64]), encode(row.data[63:0])};
      for (int i = 0; i < 16; i++) begin
        int offset;
        offset = int'(a - TCM_BASE) + i;
        if (known[offset] && pending[offset] == 0 && row.data[8*i+:8] !== model[offset]) bad = 1;
      end
      if (bad) begin
        if (bad_rows < 4) fail($sformatf("%s: row at %h is %h", when, a, row));
        bad_rows++;
      end
    end
    if (bad_rows != 0) fail($sformatf("%s: %0d rows differ", when, bad_rows));
  endtask

  // cycles from AW to B of one burst, with nothing else going on
  task automatic timed_write(burst_c burst, output int unsigned cycles);
    int unsigned start;
    start = cycle;
    write_burst(burst);
    wait_writes();
    cycles = b_cycle - start;
  endtask

  task automatic timed_read(burst_c burst, output int unsigned cycles);
    int unsigned start;
    start = cycle;
    read_burst(burst);
    wait_reads();
    cycles = r_last_cycle - start;
  endtask

  task automatic read_back(logic [31:0] low, logic [31:0] high);
    for (logic [31:0] a = low; a < high; a += 128) begin
      burst_c burst;
      burst = new(a, 16, 3, INCR);
      read_burst(burst);
    end
    wait_reads();
  endtask

  task automatic fill_all();
    for (logic [31:0] a = TCM_BASE; a < TCM_BASE + TCM_BYTES; a += 128) begin
      burst_c burst;
      burst = new(a, 16, 3, INCR);
      burst.fill(100);
      write_burst(burst);
    end
    wait_writes();
  endtask

  // tests
  task automatic test_first_cycle();
    burst_c write;
    burst_c read;
    int unsigned release_cycle;
    $display("tb_tcm: reset, initialization, and partial writes in the first cycle after it");
    // Partial strobes into rows that held random contents before the reset: every row is
    // merged, so none may be refused.
    write = new(TCM_BASE + 32'h40, 4, 3, INCR);
    write.fill(100);
    write.strb[0] = 8'h5A;
    write.strb[3] = 8'h0F;
    read = new(TCM_BASE + 32'h800, 4, 3, INCR);
    awvalid = 1'b1;
    arvalid = 1'b1;
    do_reset(4);
    release_cycle = cycle;
    fork
      write_burst(write);
      read_burst(read);
      for (int k = 0; k <= int'(ROWS); k++) begin
        if (init_busy !== (k < int'(ROWS)))
          fail($sformatf("init busy %b %0d cycles after reset", init_busy, k));
        settle();
      end
    join
    if (aw_cycle != release_cycle + ROWS || ar_cycle != release_cycle + ROWS) begin
      fail($sformatf(
           "AW at %0d, AR at %0d, reset released at %0d", aw_cycle, ar_cycle, release_cycle));
    end
    wait_writes();
    wait_reads();
    check_backdoor("after initialization");
  endtask

  task automatic test_fill_and_sweep();
    $display("tb_tcm: full-strobe fill, read back through the slave and through fetch");
    fill_all();
    read_back(TCM_BASE, TCM_BASE + TCM_BYTES);
    sweep_pkt  = 0;
    fetch_mode = FETCH_SWEEP;
    repeat (TCM_PKTS) settle();
    fetch_mode = FETCH_OFF;
    settle();
    fetch_mode = FETCH_RANDOM;
    repeat (2000) settle();
    fetch_mode = FETCH_OFF;
    settle();
  endtask

  task automatic test_partial();
    $display("tb_tcm: partial strobes, narrow sizes, INCR and WRAP");
    for (int k = 0; k < 400; k++) begin
      burst_c burst;
      burst = random_burst(TCM_BASE, TCM_BASE + TCM_BYTES, 1'b1, 1'b1);
      burst.fill(($urandom_range(1) == 1) ? 100 : $urandom_range(90, 10));
      write_burst(burst);
      if ($urandom_range(3) == 0) begin
        // read right behind the write's B
        wait_writes();
        burst = new(burst.addr, burst.beats, burst.size, burst.kind);
        read_burst(burst);
      end
    end
    wait_writes();
    read_back(TCM_BASE, TCM_BASE + TCM_BYTES);
    for (int k = 0; k < 200; k++) begin
      burst_c burst;
      burst = random_burst(TCM_BASE, TCM_BASE + TCM_BYTES, 1'b1, 1'b1);
      read_burst(burst);
    end
    wait_reads();
  endtask

  task automatic test_other_bank();
    int unsigned quiet;
    int unsigned busy;
    $display("tb_tcm: fetch on the other bank never stalls the loader");
    for (int bank = 0; bank < 2; bank++) begin
      logic [31:0] base;
      burst_c burst;
      base = TCM_BASE + bank * TCM_BANK_BYTES + 32'h200;
      for (int pass = 0; pass < 3; pass++) begin
        case (pass)
          0: burst = new(base, 32, 3, INCR);
          1: burst = new(base + 8, 32, 3, INCR);
          default: burst = new(base + 4, 32, 2, INCR);
        endcase
        burst.fill(pass == 1 ? 60 : 100);
        timed_write(burst, quiet);
        fetch_bank_sel = 1 - bank;
        fetch_mode = FETCH_BANK;
        settle();
        burst = burst.again();
        timed_write(burst, busy);
        fetch_mode = FETCH_OFF;
        settle();
        if (busy != quiet) begin
          fail($sformatf(
               "write to bank %0d took %0d cycles with fetch on the other bank, %0d without",
               bank,
               busy,
               quiet
               ));
        end
        burst = new(burst.addr, burst.beats, burst.size, burst.kind);
        timed_read(burst, quiet);
        fetch_mode = FETCH_BANK;
        settle();
        burst = new(burst.addr, burst.beats, burst.size, burst.kind);
        timed_read(burst, busy);
        fetch_mode = FETCH_OFF;
        settle();
        if (busy != quiet) begin
          fail($sformatf(
               "read of bank %0d took %0d cycles with fetch on the other bank, %0d without",
               bank,
               busy,
               quiet
               ));
        end
      end
    end

    // fetch of even packets alone leaves the odd half of the same bank to the loader
    begin
      burst_c burst;
      burst = new(TCM_BASE + 32'h310, 2, 3, INCR);
      burst.fill(100);
      timed_write(burst, quiet);
      fetch_bank_sel = 0;
      fetch_even_only = 1'b1;
      fetch_mode = FETCH_BANK;
      settle();
      burst = burst.again();
      timed_write(burst, busy);
      fetch_mode = FETCH_OFF;
      fetch_even_only = 1'b0;
      settle();
      if (busy != quiet) begin
        fail($sformatf("odd-half write took %0d cycles beside even fetch, %0d without", busy, quiet
             ));
      end
    end
  endtask

  task automatic test_combine();
    burst_c burst;
    int unsigned incr_cycles;
    int unsigned wrap_cycles;
    int unsigned partial_cycles;
    $display("tb_tcm: two full beats of one row make one write, anything else a read-modify-write");
    burst = new(TCM_BASE + 32'h3a0, 2, 3, INCR);
    burst.fill(100);
    timed_write(burst, incr_cycles);
    burst = new(TCM_BASE + 32'h3b8, 2, 3, WRAP);
    burst.fill(100);
    timed_write(burst, wrap_cycles);
    burst = new(TCM_BASE + 32'h3c0, 2, 3, INCR);
    burst.fill(100);
    burst.strb[1] = 8'h7f;
    timed_write(burst, partial_cycles);
    if (wrap_cycles != incr_cycles) begin
      fail($sformatf("wrapped row write took %0d cycles, aligned one %0d", wrap_cycles, incr_cycles
           ));
    end
    if (partial_cycles != incr_cycles + 2) begin
      fail($sformatf(
           "read-modify-write took %0d cycles, full row write %0d", partial_cycles, incr_cycles));
    end
    read_back(TCM_BASE + 32'h380, TCM_BASE + 32'h400);
  endtask

  task automatic test_same_bank();
    burst_c burst;
    int unsigned start;
    logic [7:0] old_row[16];
    int pkt;
    $display("tb_tcm: fetch on the same bank stalls the loader, and fetch meets it on one row");

    // fetch holds bank 0 while a write and a read wait for it
    fetch_bank_sel = 0;
    fetch_mode = FETCH_BANK;
    settle();
    burst = new(TCM_BASE + 32'h400, 8, 3, INCR);
    burst.fill(100);
    start = writes_done;
    fork
      write_burst(burst);
    join_none
    settle();
    burst = new(TCM_BASE + 32'h800, 8, 3, INCR);
    read_burst(burst);
    repeat (200) begin
      settle();
      if (writes_done != start || reads_done != reads_sent - 1) begin
        fail("loader finished on a bank that fetch holds");
      end
    end
    fetch_mode = FETCH_OFF;
    wait_writes();
    wait_reads();

    // fetch rereads one row while the loader writes it, and sees old data until it lets go
    pkt = 70;
    for (int i = 0; i < 16; i++) old_row[i] = model[pkt*16+i];
    fetch_fixed_pkt = pkt;
    fetch_fixed_two = 1'b1;
    fetch_mode = FETCH_FIXED;
    settle();
    burst = new(TCM_BASE + pkt * 16, 2, 3, INCR);
    burst.fill(100);
    start = writes_done;
    write_burst(burst);
    repeat (50) begin
      settle();
      for (int i = 0; i < 16; i++) begin
        if (fetch_data[0][8*i+:8] !== old_row[i])
          fail("fetch saw a row the loader had not written");
      end
    end
    if (writes_done != start) fail("loader wrote a row that fetch holds");
    fetch_mode = FETCH_OFF;
    wait_writes();
    fetch_mode = FETCH_FIXED;
    repeat (3) settle();
    fetch_mode = FETCH_OFF;
    settle();

    // the same with a read-modify-write at the bank boundary
    pkt = BANK_PKTS - 1;
    fetch_fixed_pkt = pkt;
    fetch_mode = FETCH_FIXED;
    settle();
    burst = new(TCM_BASE + TCM_BANK_BYTES, 2, 2, INCR);
    burst.fill(100);
    start = writes_done;
    write_burst(burst);
    repeat (30) settle();
    if (writes_done != start) fail("loader wrote the next bank's first row while fetch read it");
    fetch_mode = FETCH_OFF;
    wait_writes();
    fetch_mode = FETCH_FIXED;
    repeat (3) settle();
    fetch_mode = FETCH_OFF;
    settle();
  endtask

  task automatic test_errors();
    burst_c burst;
    logic [31:0] top;
    $display("tb_tcm: SLVERR outside the TCM and on FIXED and malformed bursts");
    top   = TCM_BASE + TCM_BYTES;

    // straddling the top end, inside written and outside dropped
    burst = new(top - 32, 8, 3, INCR);
    burst.fill(100);
    write_burst(burst);
    burst = new(top - 24, 6, 3, INCR);
    burst.fill(40);
    write_burst(burst);
    burst = new(TCM_BASE - 16, 4, 3, INCR);
    burst.fill(100);
    write_burst(burst);
    burst = new(32'h0000_1000, 4, 3, INCR);
    burst.fill(100);
    write_burst(burst);

    // FIXED, reserved, too wide, malformed WRAP
    burst = new(TCM_BASE + 32'h100, 4, 3, FIXED);
    burst.fill(100);
    write_burst(burst);
    burst = new(TCM_BASE + 32'h100, 2, 3, 2'b11);
    burst.fill(100);
    write_burst(burst);
    burst = new(TCM_BASE + 32'h100, 2, 4, INCR);
    burst.fill(100);
    write_burst(burst);
    burst = new(TCM_BASE + 32'h100, 3, 3, WRAP);
    burst.fill(100);
    write_burst(burst);
    burst = new(TCM_BASE + 32'h104, 4, 3, WRAP);
    burst.fill(100);
    write_burst(burst);
    wait_writes();

    // the rows at the TCM start must not have been hit by a wrapped address
    read_back(TCM_BASE, TCM_BASE + 256);
    read_back(top - 256, top);
    burst = new(top - 16, 4, 3, INCR);
    read_burst(burst);
    burst = new(TCM_BASE - 8, 3, 3, INCR);
    read_burst(burst);
    burst = new(TCM_BASE + 32'h100, 4, 3, FIXED);
    read_burst(burst);
    burst = new(TCM_BASE + 32'h100, 3, 2, WRAP);
    read_burst(burst);
    burst = new(TCM_BASE + 32'h100, 2, 5, INCR);
    read_burst(burst);
    wait_reads();
  endtask

  task automatic test_reset_mid_burst();
    burst_c burst;
    $display("tb_tcm: reset in the middle of a write and of a read burst");
    burst = new(TCM_BASE + 32'h1000, 16, 3, INCR);
    burst.fill(70);
    w_gap_percent   = 0;
    r_stall_percent = 90;
    fork
      begin : mid_traffic
        fork
          write_burst(burst);
          begin
            burst_c read;
            read = new(TCM_BASE + 32'h2000, 16, 3, INCR);
            read_burst(read);
          end
        join
      end
      begin
        repeat (6) settle();
      end
    join_any
    collect_on = 1'b0;
    disable mid_traffic;
    r_stall_percent = 0;

    // the write may have reached any of its rows
    for (int n = 0; n < burst.beats; n++) begin
      for (int i = 0; i < 8; i++) begin
        known[(burst.beat_addr[n]&~32'd7)-TCM_BASE+i] = 1'b0;
      end
    end
    for (int i = 0; i < TCM_BYTES; i++) pending[i] = 0;
    b_expect.delete();
    r_expect.delete();
    r_beat = 0;
    writes_done = writes_sent;
    reads_done = reads_sent;
    wvalid = 1'b0;
    arvalid = 1'b0;
    awvalid = 1'b0;
    test_first_cycle();
    burst = new(TCM_BASE + 32'h1000, 16, 3, INCR);
    burst.fill(100);
    write_burst(burst);
    wait_writes();
    read_back(TCM_BASE + 32'h1000, TCM_BASE + 32'h1080);
  endtask

  // ECC tests

  // one row written in full with the burst's own random data
  task automatic write_row(logic [31:0] addr);
    burst_c burst;
    burst = new(addr, 2, 3, INCR);
    burst.fill(100);
    write_burst(burst);
    wait_writes();
  endtask

  function automatic void model_flip(logic [31:0] addr, logic [63:0] data_mask);
    for (int i = 0; i < 8; i++) model[int'(addr-TCM_BASE)+i] ^= data_mask[8*i+:8];
  endfunction

  task automatic expect_event(string what, ecc_event_t seen[$], int ce, bit ue, logic [31:0] addr);
    if (seen.size() != 1) begin
      fail($sformatf("%s: %0d events", what, seen.size()));
    end else if (seen[0].ce != 2'(ce) || seen[0].ue != ue || seen[0].cache || seen[0].scrub ||
                 (ue && seen[0].word != addr[31:3])) begin
      fail($sformatf(
           "%s: event ce %0d ue %0d word %h", what, seen[0].ce, seen[0].ue, {seen[0].word, 3'b000}
           ));
    end
  endtask

  task automatic test_merge();
    burst_c burst;
    logic [31:0] row_addr;
    ecc_row_t stored;
    ecc_row_t written;
    $display("tb_tcm: partial writes correct their word, copy an untouched word, refuse a bad one");
    row_addr = TCM_BASE + 32'h1200;

    // data bit error in word 0, check bit error in word 1, partial writes into both
    write_row(row_addr);
    flip(row_addr, 64'h1 << 17, 8'h00);
    flip(row_addr + 8, 64'h0, 8'h10);
    write_events.delete();
    write_locs.delete();
    burst = new(row_addr, 2, 3, INCR);
    burst.fill(100);
    burst.strb[0] = 8'h0F;
    burst.strb[1] = 8'hF0;
    write_burst(burst);
    wait_writes();
    settle();
    expect_event("merge of two corrected words", write_events, 2, 1'b0, row_addr);
    if (write_locs.size() != 1 || write_locs[0] != loc_at(row_addr)) begin
      fail($sformatf("merge: %0d row-write broadcasts", write_locs.size()));
    end
    check_backdoor("after a corrected merge");

    // an untouched word keeps its error and its stored check bits
    flip(row_addr + 8, 64'h1 << 40, 8'h00);
    stored = peek(row_addr);
    write_events.delete();
    burst = new(row_addr, 1, 3, INCR);
    burst.fill(100);
    burst.strb[0] = 8'hC3;
    write_burst(burst);
    wait_writes();
    settle();
    written = peek(row_addr);
    if (written.data[127:64] !== stored.data[127:64] ||
        written.check[15:8] !== stored.check[15:8]) begin
      fail("untouched word not copied as stored");
    end
    if (write_events.size() != 0) fail("event for a merge without an error in its word");
    flip(row_addr + 8, 64'h1 << 40, 8'h00);
    check_backdoor("after a merge beside an untouched word");

    // a double error in a partly written word: that word stays, the full word is written
    flip(row_addr, (64'h1 << 3) | (64'h1 << 50), 8'h00);
    stored = peek(row_addr);
    write_events.delete();
    burst = new(row_addr, 2, 3, INCR);
    burst.fill(100);
    burst.strb[0] = 8'h3C;
    burst.refused[row_addr] = 1'b1;
    write_burst(burst);
    wait_writes();
    settle();
    written = peek(row_addr);
    if (written.data[63:0] !== stored.data[63:0] || written.check[7:0] !== stored.check[7:0]) begin
      fail("refused word changed");
    end
    expect_event("refused merge", write_events, 0, 1'b1, row_addr);
    flip(row_addr, (64'h1 << 3) | (64'h1 << 50), 8'h00);
    check_backdoor("after a refused merge");

    // the same in the first row of a two-row burst, whose response is given after the second
    flip(row_addr + 8, (64'h1 << 9) | (64'h1 << 10), 8'h00);
    write_events.delete();
    burst = new(row_addr, 4, 3, INCR);
    burst.fill(100);
    burst.strb[1] = 8'h01;
    burst.refused[row_addr+8] = 1'b1;
    write_burst(burst);
    wait_writes();
    settle();
    expect_event("refused merge in a burst's first row", write_events, 0, 1'b1, row_addr + 8);
    flip(row_addr + 8, (64'h1 << 9) | (64'h1 << 10), 8'h00);
    check_backdoor("after a refused merge in a longer burst");

    // with checking off the raw word is merged and encoded afresh, with no event
    ecc_check = 1'b0;
    flip(row_addr, (64'h1 << 3) | (64'h1 << 50), 8'h00);
    model_flip(row_addr, (64'h1 << 3) | (64'h1 << 50));
    write_events.delete();
    burst = new(row_addr, 1, 3, INCR);
    burst.fill(100);
    burst.strb[0] = 8'h3C;
    write_burst(burst);
    wait_writes();
    settle();
    if (write_events.size() != 0) fail("event with checking off");
    check_backdoor("after a merge with checking off");
    ecc_check = 1'b1;
  endtask

  task automatic test_read_correct();
    burst_c burst;
    logic [31:0] row_addr;
    $display("tb_tcm: loader reads correct single errors and answer SLVERR on double ones");
    row_addr = TCM_BASE + 32'h1300;
    write_row(row_addr);
    flip(row_addr, 64'h1 << 9, 8'h00);
    flip(row_addr + 8, (64'h1 << 1) | (64'h1 << 2), 8'h00);
    read_events.delete();
    burst = new(row_addr, 2, 3, INCR);
    burst.ue_beat[1] = 1'b1;
    read_burst(burst);
    wait_reads();
    settle();
    if (read_events.size() != 2 || read_events[0].ce != 2'd1 || read_events[0].ue ||
        read_events[1].ce != 2'd0 || !read_events[1].ue ||
        read_events[1].word != row_addr[31:3] + 29'd1) begin
      fail($sformatf("read events: %0d", read_events.size()));
    end

    // narrow beats of the corrected word
    read_events.delete();
    burst = new(row_addr + 2, 3, 1, INCR);
    read_burst(burst);
    wait_reads();
    settle();
    if (read_events.size() != 3) fail($sformatf("narrow reads: %0d events", read_events.size()));

    // checking off: raw data, no SLVERR, no event
    ecc_check = 1'b0;
    model_flip(row_addr, 64'h1 << 9);
    model_flip(row_addr + 8, (64'h1 << 1) | (64'h1 << 2));
    read_events.delete();
    burst = new(row_addr, 2, 3, INCR);
    read_burst(burst);
    wait_reads();
    settle();
    if (read_events.size() != 0) fail("read event with checking off");
    ecc_check = 1'b1;
    model_flip(row_addr, 64'h1 << 9);
    model_flip(row_addr + 8, (64'h1 << 1) | (64'h1 << 2));
    flip(row_addr, 64'h1 << 9, 8'h00);
    flip(row_addr + 8, (64'h1 << 1) | (64'h1 << 2), 8'h00);
    check_backdoor("after the read tests");
  endtask

  task automatic test_inject();
    burst_c burst;
    logic [31:0] row_addr;
    ecc_row_t row;
    $display("tb_tcm: an injection mask goes into the next loader row write only");
    row_addr = TCM_BASE + 32'h1340;
    inject_count = 0;
    inject_mask = 16'h0201;
    inject_valid = 1'b1;
    fork
      begin
        burst = new(row_addr, 4, 3, INCR);
        burst.fill(100);
        write_burst(burst);
        wait_writes();
      end
      begin
        while (!inject_taken) settle();
        settle();
        inject_valid = 1'b0;
      end
    join
    if (inject_count != 1) fail($sformatf("injection taken %0d times", inject_count));
    row = peek(row_addr);
    if (row.check !== ({encode(row.data[127:64]), encode(row.data[63:0])} ^ 16'h0201)) begin
      fail($sformatf("injected row check bits %h", row.check));
    end
    row = peek(row_addr + 16);
    if (row.check !== {encode(row.data[127:64]), encode(row.data[63:0])}) begin
      fail("injection reached a second row");
    end

    // both words read back corrected
    read_events.delete();
    burst = new(row_addr, 2, 3, INCR);
    read_burst(burst);
    wait_reads();
    settle();
    if (read_events.size() != 2)
      fail($sformatf("%0d events on injected words", read_events.size()));

    // a two-bit mask makes the word uncorrectable
    inject_mask  = 16'h0300;
    inject_valid = 1'b1;
    fork
      write_row(row_addr);
      begin
        while (!inject_taken) settle();
        settle();
        inject_valid = 1'b0;
      end
    join
    burst = new(row_addr, 2, 3, INCR);
    burst.ue_beat[1] = 1'b1;
    read_burst(burst);
    wait_reads();
    write_row(row_addr);
    if (inject_count != 2) fail($sformatf("injection taken %0d times", inject_count));
    check_backdoor("after injection");
  endtask

  task automatic test_init_demand();
    burst_c burst;
    burst_c late;
    int unsigned base;
    int unsigned response_cycle;
    int unsigned end_cycle;
    int unsigned start;
    $display("tb_tcm: initialization on request waits for a pending row and holds the loader");
    base = writes_done;

    // the second burst's row waits for the first burst's response, which is held
    b_stall_percent = 100;
    burst = new(TCM_BASE + 32'h1400, 2, 3, INCR);
    burst.fill(100);
    write_burst(burst);
    burst = new(TCM_BASE + 32'h1420, 2, 3, INCR);
    burst.fill(100);
    write_burst(burst);
    settle();
    init_start = 1'b1;
    settle();
    init_start = 1'b0;
    cbuf_valid = 1'b1;
    cbuf_loc = loc_at(TCM_BASE + 32'h1500);
    cbuf_row.data = '1;
    cbuf_row.check = {encode('1), encode('1)};
    scrub_valid = 1'b1;
    scrub_write = 1'b0;
    scrub_loc = loc_at(TCM_BASE + 32'h1510);
    late = new(TCM_BASE + 32'h1460, 2, 3, INCR);
    late.fill(100);
    repeat (20) begin
      if (!init_busy || awready || arready || cbuf_grant || scrub_grant) begin
        fail("loader or maintenance served while initialization waits");
      end
      settle();
    end
    fork
      write_burst(late);
      begin
        b_stall_percent = 0;
        while (writes_done != base + 2) settle();
        response_cycle = b_cycle;
        while (init_busy) begin
          if (cbuf_grant || scrub_grant) fail("maintenance granted during initialization");
          settle();
        end
        end_cycle = cycle;
        if (!cbuf_grant || !scrub_grant) fail("maintenance not granted after initialization");
        settle();
        cbuf_valid  = 1'b0;
        scrub_valid = 1'b0;
        for (int i = 0; i < TCM_BYTES; i++) model[i] = '0;
      end
    join
    for (int i = 0; i < 16; i++) model[32'h1500+i] = 8'hFF;
    wait_writes();
    if (end_cycle != response_cycle + ROWS || aw_cycle != end_cycle) begin
      fail($sformatf(
           "initialization ended %0d cycles after the last row, AW %0d after",
           end_cycle - response_cycle,
           aw_cycle - response_cycle
           ));
    end
    check_backdoor("after initialization on request");
    poke(TCM_BASE + 32'h1500, '0);
    for (int i = 0; i < 16; i++) model[32'h1500+i] = 8'h00;

    // a beat gathered before the request and one held until the end
    burst = new(TCM_BASE + 32'h1480, 2, 3, INCR);
    burst.fill(100);
    burst.strb[1] = 8'h0F;
    mark_pending(burst, 1);
    b_expect.push_back(burst);
    writes_sent++;
    send_aw(burst);
    wdata  = burst.data[0];
    wstrb  = burst.strb[0];
    wlast  = 1'b0;
    wvalid = 1'b1;
    #1;
    while (!wready) settle();
    settle();
    wvalid = 1'b0;
    init_start = 1'b1;
    settle();
    init_start = 1'b0;
    start = cycle;
    wdata = burst.data[1];
    wstrb = burst.strb[1];
    wlast = 1'b1;
    wvalid = 1'b1;
    #1;
    while (!wready) settle();
    if (cycle != start + ROWS) fail($sformatf("held beat taken %0d cycles after", cycle - start));
    for (int i = 0; i < TCM_BYTES; i++) model[i] = '0;
    settle();
    wvalid = 1'b0;
    wait_writes();
    check_backdoor("after a burst held across initialization");

    // reset in the middle of an initialization
    init_start = 1'b1;
    settle();
    init_start = 1'b0;
    repeat (37) settle();
    test_first_cycle();
  endtask

  // Correction write-back and scrubber: each request is held until its grant.
  task automatic check_port_write(logic [31:0] addr, ecc_row_t row);
    ecc_row_t seen;
    seen = peek(addr);
    if (seen !== row) fail($sformatf("row at %h is %h after its write-back", addr, seen));
  endtask

  task automatic test_grants();
    logic [31:0] a;
    logic [31:0] b;
    ecc_row_t row;
    int unsigned request;
    int unsigned grant;
    int unsigned quiet;
    int unsigned busy;
    int unsigned cbuf_grants;
    int unsigned scrub_grants;
    bit churn;
    $display("tb_tcm: correction write-backs and scrub requests yield to fetch and the loader");
    a = TCM_BASE + 32'h1600;  // bank 0, even half
    b = TCM_BASE + 32'h1610;  // bank 0, odd half

    // write-back alone, granted at once and not broadcast
    write_locs.delete();
    row.data   = {$urandom, $urandom, $urandom, $urandom};
    row.check  = {encode(row.data[127:64]), encode(row.data[63:0])};
    cbuf_valid = 1'b1;
    cbuf_loc   = loc_at(a);
    cbuf_row   = row;
    #1;
    if (!cbuf_grant) fail("write-back not granted on an idle TCM");
    settle();
    cbuf_valid = 1'b0;
    check_port_write(a, row);
    for (int i = 0; i < 16; i++) model[int'(a-TCM_BASE)+i] = row.data[8*i+:8];
    if (write_locs.size() != 0) fail("correction write-back broadcast");

    // scrub read returns the raw row, error included, in the next cycle
    flip(b, 64'h1 << 33, 8'h00);
    scrub_valid = 1'b1;
    scrub_write = 1'b0;
    scrub_loc   = loc_at(b);
    #1;
    if (!scrub_grant) fail("scrub read not granted on an idle TCM");
    settle();
    scrub_valid = 1'b0;
    if (scrub_rdata !== peek(b)) fail($sformatf("scrub read %h, row %h", scrub_rdata, peek(b)));

    // scrub write-back, broadcast
    row = peek(b);
    row.data[33] = ~row.data[33];
    scrub_valid = 1'b1;
    scrub_write = 1'b1;
    scrub_row = row;
    #1;
    if (!scrub_grant) fail("scrub write not granted on an idle TCM");
    settle();
    scrub_valid = 1'b0;
    check_port_write(b, row);
    if (write_locs.size() != 1 || write_locs[0] != loc_at(b)) fail("scrub write not broadcast");
    check_backdoor("after write-backs");

    // fetch holds the half: no grant until it lets go; fetch of the other half does not matter
    fetch_fixed_pkt = int'((a - TCM_BASE) >> 4);
    fetch_fixed_two = 1'b0;
    fetch_mode = FETCH_FIXED;
    settle();
    cbuf_valid = 1'b1;
    cbuf_loc = loc_at(a);
    cbuf_row = peek(a);
    scrub_valid = 1'b1;
    scrub_write = 1'b0;
    scrub_loc = loc_at(a);
    repeat (10) begin
      #1;
      if (cbuf_grant || scrub_grant) fail("maintenance granted on a half that fetch reads");
      settle();
    end
    cbuf_valid = 1'b0;
    scrub_valid = 1'b0;
    fetch_fixed_pkt = int'((b - TCM_BASE) >> 4);
    repeat (2) settle();
    cbuf_valid  = 1'b1;
    scrub_valid = 1'b1;
    #1;
    if (!cbuf_grant) fail("write-back not granted beside fetch of the other half");
    if (scrub_grant) fail("scrub granted on the half of a write-back");
    settle();
    cbuf_valid = 1'b0;
    #1;
    if (!scrub_grant) fail("scrub not granted after the write-back");
    settle();
    scrub_valid = 1'b0;
    fetch_mode  = FETCH_OFF;
    settle();

    // a scrub read beside a write-back of the other half goes in the same cycle, a scrub write
    // does not
    cbuf_valid = 1'b1;
    cbuf_loc = loc_at(a);
    cbuf_row = peek(a);
    scrub_valid = 1'b1;
    scrub_write = 1'b0;
    scrub_loc = loc_at(b);
    #1;
    if (!cbuf_grant || !scrub_grant) fail("scrub read and write-back of two halves not together");
    settle();
    scrub_write = 1'b1;
    scrub_row   = peek(b);
    #1;
    if (!cbuf_grant || scrub_grant) fail("scrub write granted beside a write-back");
    settle();
    cbuf_valid = 1'b0;
    #1;
    if (!scrub_grant) fail("scrub write not granted after the write-back");
    settle();
    scrub_valid = 1'b0;
    check_backdoor("after the grant cases");

    // a loader row write held by fetch on one half keeps write-backs off every half, while a
    // scrub read of another half still goes
    fetch_fixed_pkt = int'((a - TCM_BASE) >> 4);
    fetch_fixed_two = 1'b0;
    fetch_mode = FETCH_FIXED;
    settle();
    begin
      burst_c burst;
      int unsigned start;
      burst = new(a + 32'h40, 2, 3, INCR);
      burst.fill(100);
      start = writes_done;
      write_burst(burst);
      cbuf_valid = 1'b1;
      cbuf_loc = loc_at(b);
      cbuf_row = peek(b);
      scrub_valid = 1'b1;
      scrub_write = 1'b0;
      scrub_loc = loc_at(a + TCM_BANK_BYTES);
      write_locs.delete();
      repeat (5) begin
        #1;
        if (cbuf_grant) fail("write-back granted while a loader row write waits");
        if (!scrub_grant) fail("scrub read of a free half refused beside a waiting row write");
        settle();
      end
      scrub_valid = 1'b0;
      fetch_mode  = FETCH_OFF;
      settle();
      #1;
      while (!cbuf_grant) begin
        settle();
        #1;
      end
      if (write_locs.size() != 1 || write_locs[0] != loc_at(a + 32'h40)) begin
        fail("write-back granted before the waiting loader row write");
      end
      settle();
      cbuf_valid = 1'b0;
      wait_writes();
      if (writes_done != start + 1) fail("loader write lost beside a write-back");
    end
    check_backdoor("after a write-back behind a loader row write");

    // The loader is never delayed by requests on its own halves, which are kept up all the time
    // on rows it does not touch, and they are still served in its free cycles.
    for (int pass = 0; pass < 3; pass++) begin
      burst_c burst;
      burst = new(TCM_BASE + 32'h1700, 16, 3, INCR);
      burst.fill(pass == 1 ? 60 : 100);
      if (pass == 2) begin
        burst = new(TCM_BASE + 32'h1700, 16, 3, INCR);
        timed_read(burst, quiet);
      end else begin
        timed_write(burst, quiet);
      end
      churn = 1'b1;
      cbuf_grants = 0;
      scrub_grants = 0;
      fork
        begin
          burst = burst.again();
          if (pass == 2) begin
            burst = new(TCM_BASE + 32'h1700, 16, 3, INCR);
            timed_read(burst, busy);
          end else begin
            timed_write(burst, busy);
          end
          churn = 1'b0;
        end
        while (churn) begin
          int k;
          k = $urandom_range(3);
          cbuf_valid = 1'b1;
          cbuf_loc = loc_at(a + 16 * k);
          cbuf_row = peek(a + 16 * k);
          scrub_valid = 1'b1;
          scrub_write = 1'($urandom_range(1));
          scrub_loc = loc_at(a + 16 * (3 - k));
          scrub_row = peek(a + 16 * (3 - k));
          #1;
          if (cbuf_grant) cbuf_grants++;
          if (scrub_grant) scrub_grants++;
          settle();
        end
      join
      cbuf_valid  = 1'b0;
      scrub_valid = 1'b0;
      if (busy != quiet) begin
        fail($sformatf(
             "loader pass %0d took %0d cycles beside maintenance, %0d without", pass, busy, quiet));
      end
      if (cbuf_grants == 0 || scrub_grants == 0) begin
        fail($sformatf(
             "pass %0d: %0d write-backs, %0d scrubs granted", pass, cbuf_grants, scrub_grants));
      end
    end
    check_backdoor("after maintenance beside the loader");
  endtask

  // Background correction write-backs and scrub accesses on random rows. Like the correction
  // buffer and the scrubber, a request holds the row as it was when it was made and is dropped
  // after a broadcast write to that row.
  bit maintenance_on = 1'b0;
  int unsigned background_cbuf = 0;
  int unsigned background_scrub = 0;
  bit scrub_read_check = 1'b0;
  ecc_row_t scrub_read_expect;
  bit cbuf_drop = 1'b0;
  bit scrub_drop = 1'b0;

  function automatic logic [31:0] random_row();
    return TCM_BASE + 16 * $urandom_range(TCM_PKTS - 1);
  endfunction

  always @(negedge clk) begin
    #2;
    if (maintenance_on) begin
      if (!cbuf_valid || cbuf_drop) begin
        logic [31:0] a;
        a = random_row();
        cbuf_valid = $urandom_range(2) == 0;
        cbuf_loc = loc_at(a);
        cbuf_row = peek(a);
      end
      if (!scrub_valid || scrub_drop) begin
        logic [31:0] a;
        a = random_row();
        scrub_valid = $urandom_range(2) == 0;
        scrub_write = 1'($urandom_range(1));
        scrub_loc = loc_at(a);
        scrub_row = peek(a);
      end
      cbuf_drop  = 1'b0;
      scrub_drop = 1'b0;
      #1;
      if (scrub_read_check && scrub_rdata !== scrub_read_expect) begin
        fail($sformatf("background scrub read %h, expected %h", scrub_rdata, scrub_read_expect));
      end
      scrub_read_check = 1'b0;
      if (cbuf_grant) begin
        background_cbuf++;
        cbuf_drop = 1'b1;
      end
      if (scrub_grant) begin
        background_scrub++;
        scrub_drop = 1'b1;
        if (!scrub_write) begin
          scrub_read_check  = 1'b1;
          scrub_read_expect = peek(scrub_row_addr(scrub_loc));
        end
      end
      if (write_valid && write_loc == cbuf_loc) cbuf_drop = 1'b1;
      if (write_valid && write_loc == scrub_loc) scrub_drop = 1'b1;
    end
  end

  function automatic logic [31:0] scrub_row_addr(ecc_loc_t loc);
    return TCM_BASE + loc.unit * TCM_BANK_BYTES + 32 * loc.row + 16 * loc.half;
  endfunction

  task automatic test_random();
    $display("tb_tcm: random traffic with backpressure and fetch on both banks");
    w_gap_percent = 20;
    b_stall_percent = 30;
    r_stall_percent = 30;
    fetch_mode = FETCH_RANDOM;
    maintenance_on = 1'b1;
    for (int round = 0; round < 4; round++) begin
      logic [31:0] write_low;
      logic [31:0] read_low;
      write_low = TCM_BASE + ((round % 2 == 1) ? TCM_BANK_BYTES : 0);
      read_low  = TCM_BASE + ((round % 2 == 1) ? 0 : TCM_BANK_BYTES);
      fork
        for (int k = 0; k < 150; k++) begin
          burst_c burst;
          burst = random_burst(write_low, write_low + TCM_BANK_BYTES, round >= 2, 1'b1);
          burst.fill($urandom_range(2) == 0 ? $urandom_range(90, 10) : 100);
          write_burst(burst);
        end
        for (int k = 0; k < 150; k++) begin
          burst_c burst;
          burst = random_burst(read_low, read_low + TCM_BANK_BYTES, round >= 2, 1'b1);
          read_burst(burst);
        end
      join
      wait_writes();
      wait_reads();
    end
    fetch_mode = FETCH_OFF;
    w_gap_percent = 0;
    b_stall_percent = 0;
    r_stall_percent = 0;
    settle();
    maintenance_on = 1'b0;
    settle();
    settle();
    cbuf_valid  = 1'b0;
    scrub_valid = 1'b0;
    if (background_cbuf == 0 || background_scrub == 0) begin
      fail($sformatf("%0d background write-backs, %0d scrubs", background_cbuf, background_scrub));
    end
    check_backdoor("after random traffic");
    read_back(TCM_BASE, TCM_BASE + TCM_BYTES);
    sweep_pkt  = 0;
    fetch_mode = FETCH_SWEEP;
    repeat (TCM_PKTS) settle();
    fetch_mode = FETCH_OFF;
    settle();
  endtask

  initial begin
    for (int i = 0; i < TCM_BYTES; i++) begin
      known[i]   = 1'b0;
      pending[i] = 0;
      model[i]   = '0;
    end
    @(negedge clk);
    test_first_cycle();
    test_fill_and_sweep();
    test_partial();
    test_combine();
    test_other_bank();
    test_same_bank();
    test_errors();
    test_merge();
    test_read_correct();
    test_inject();
    test_grants();
    test_init_demand();
    test_reset_mid_burst();
    test_random();
    repeat (5) settle();
    $display("tb_tcm: %0d writes, %0d reads, %0d fetches, %0d fetched bytes checked", writes_sent,
             reads_sent, fetch_count, fetch_checked_bytes);
    $display("tb_tcm: %0d background write-backs and %0d scrub accesses granted", background_cbuf,
             background_scrub);
    if (errors == 0 && b_expect.size() == 0 && r_expect.size() == 0) begin
      $display("PASSED");
    end else begin
      $display("FAILED with %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end
endmodule
