// Unit testbench of the dictionary swap: the register block and the decompressor together

module tb_decomp;
  import gsi_pkg::*;
  import gsi_ecc_pkg::*;

  localparam int HALF_PERIOD = 5;
  localparam int RUN_CYCLES = 30000;
  localparam int WATCHDOG_CYCLES = 200000;

  localparam logic [APB_ADDR_W-1:0] DICT_CTRL = 12'h0C8;
  localparam logic [APB_ADDR_W-1:0] DICT_STATUS = 12'h0CC;
  localparam logic [APB_ADDR_W-1:0] DICT = 12'h400;
  localparam logic [APB_ADDR_W-1:0] DICT_ALT = 12'h800;

  // clock, reset and cycle count; cycle n ends at the rising edge where cycle becomes n
  logic clk;
  logic rst_n;
  int   cycle;
  int   errors;

  initial begin
    clk = 1'b0;
    forever #HALF_PERIOD clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: no end after %0d cycles", cycle);
  end

  // APB, redirect and state inputs, driven at the falling edge
  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [          31:0] pwdata;
  logic [           3:0] pstrb;
  logic [          31:0] prdata;
  logic                  pready;
  logic                  pslverr;
  logic                  exe_redirect;
  logic                  cfg_write_ok;
  ecc_event_t            no_event;

  // register block to decompressor
  region_cfg_t [REGIONS-1:0] region_cfg;
  logic                      static_all;
  logic                      prefetch_en;
  logic                      lbuf_en;
  logic                      cfg_write;
  logic                      dict_we;
  logic                      dict_alt;
  logic [DICT_IDX_W-1:0]     dict_addr;
  logic [31:0]               dict_wdata;
  logic [31:0]               dict_rdata;
  logic                      dict_swap;
  logic [IC_WAYS-1:0]        cache_lock;
  logic                      cache_inv_valid;
  cache_inv_t                cache_inv;
  logic                      key_write_valid;
  key_write_t                key_write;
  logic [KEY_SLOTS-1:0]      zeroize;
  logic [KEY_SLOTS-1:0]      key_size;
  logic                      ecc_check;
  logic                      scrub_en;
  logic [3:0]                scrub_interval;
  logic                      init_start;
  logic                      inject_valid;
  ecc_row_check_t            inject_mask;
  logic                      irq;

  // bundle stream
  logic        flush;
  logic        raw_valid;
  raw_bundle_t raw;
  logic        raw_ready;
  logic        out_valid;
  bundle_t     out_bundle;
  logic        ready;
  logic        hold;
  logic        load;
  bundle_t     load_bundle;

  assign no_event = '0;

  gsi_regs u_regs (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_psel           (psel),
      .i_penable        (penable),
      .i_pwrite         (pwrite),
      .i_paddr          (paddr),
      .i_pwdata         (pwdata),
      .i_pstrb          (pstrb),
      .i_pprot          (3'b000),
      .o_prdata         (prdata),
      .o_pready         (pready),
      .o_pslverr        (pslverr),
      .o_region_cfg     (region_cfg),
      .o_static_all     (static_all),
      .o_prefetch_en    (prefetch_en),
      .o_lbuf_en        (lbuf_en),
      .o_cfg_write      (cfg_write),
      .o_dict_we        (dict_we),
      .o_dict_alt       (dict_alt),
      .o_dict_addr      (dict_addr),
      .o_dict_wdata     (dict_wdata),
      .i_dict_rdata     (dict_rdata),
      .o_dict_swap      (dict_swap),
      .i_exe_redirect   (exe_redirect),
      .o_cache_lock     (cache_lock),
      .o_cache_inv_valid(cache_inv_valid),
      .o_cache_inv      (cache_inv),
      .i_inv_busy       (1'b0),
      .o_key_write_valid(key_write_valid),
      .o_key_write      (key_write),
      .o_zeroize        (zeroize),
      .o_key_size       (key_size),
      .i_key_started    ('0),
      .i_key_loaded     ('0),
      .i_key_zeroized   ('0),
      .i_cfg_write_ok   (cfg_write_ok),
      .i_held           (cfg_write_ok),
      .i_parked         (1'b0),
      .i_qstopped       (cfg_write_ok),
      .i_fault_valid    (1'b0),
      .i_fault_pc       ('0),
      .i_fault_code     (FAULT_NONE),
      .o_ecc_check      (ecc_check),
      .o_scrub_en       (scrub_en),
      .o_scrub_interval (scrub_interval),
      .o_init_start     (init_start),
      .i_init_busy      (1'b0),
      .o_inject_valid   (inject_valid),
      .o_inject_mask    (inject_mask),
      .i_inject_taken   (1'b0),
      .i_fetch_event    (no_event),
      .i_tcm_write_event(no_event),
      .i_tcm_read_event (no_event),
      .i_scrub_event    (no_event),
      .i_scrub_pass_done(1'b0),
      .o_irq            (irq)
  );

  gsi_decomp u_decomp (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_flush      (flush),
      .i_raw_valid  (raw_valid),
      .i_raw        (raw),
      .o_raw_ready  (raw_ready),
      .o_valid      (out_valid),
      .o_bundle     (out_bundle),
      .i_ready      (ready),
      .i_hold       (hold),
      .o_load       (load),
      .o_load_bundle(load_bundle),
      .i_dict_we    (dict_we),
      .i_dict_alt   (dict_alt),
      .i_dict_addr  (dict_addr),
      .i_dict_wdata (dict_wdata),
      .o_dict_rdata (dict_rdata),
      .i_dict_swap  (dict_swap)
  );

  // Array model: both banks as they are during the current cycle, PENDING, and the registered
  // redirect, all updated at the end of each cycle from what the ports show in it
  logic [31:0] active_bank[DICT_ENTRIES];
  logic [31:0] alt_bank   [DICT_ENTRIES];
  bit          active_known[DICT_ENTRIES];
  bit          alt_known   [DICT_ENTRIES];
  bit          pending;
  bit          redirect_r;
  bit          pending_before;   // PENDING in the cycle before, for a read's setup phase
  bit          exchanged_before; // the banks were exchanged at the end of the cycle before

  // counts
  int          arms;
  int          exchanges;
  int          exchange_resets;
  int          refused[string];
  int          arm_cycle_redirects;
  int          new_word_slots;
  int          delivered;
  int          reads_checked;

  function automatic void count(input string kind);
    refused[kind] = refused.exists(kind) ? refused[kind] + 1 : 1;
  endfunction

  // The bank word a read returns: the one held in its setup phase, which is the other bank when
  // the exchange was at the end of that cycle.
  function automatic void read_expect(input logic [APB_ADDR_W-1:0] addr, output logic [31:0] value,
                                      output bit known);
    int  index;
    bit  alt;
    index = int'(addr[9:2]);
    alt = addr >= DICT_ALT;
    if (exchanged_before) alt = !alt;
    value = alt ? alt_bank[index] : active_bank[index];
    known = alt ? alt_known[index] : active_known[index];
  endfunction

  // bundle expansion with the active bank of this cycle
  function automatic bundle_t expand(raw_bundle_t r, output bit known, output int compressed);
    bundle_t e;
    header_t h;
    int position;
    logic [15:0] parcel;
    e = '0;
    known = 1'b1;
    compressed = 0;
    h = header_t'(r.parcels[0]);
    e.pc = r.pc;
    e.len = r.len;
    e.header = h;
    e.fault = r.fault;
    e.pred_next = r.pred_next;
    e.pred_taken = r.pred_taken;
    e.static_mode = r.static_mode;
    e.lbuf_en = r.lbuf_en;
    e.btb_hit = r.btb_hit;
    e.btb_way = r.btb_way;
    e.ckpt = r.ckpt;
    position = 1;
    for (int s = 0; s <= int'(h.slots_m1); s++) begin
      e.slot_valid[s] = 1'b1;
      if (h.cmask[s]) begin
        parcel = r.parcels[position];
        e.slot[s] = active_bank[parcel[15:8]] ^ {24'h0, parcel[7:0]};
        if (!active_known[parcel[15:8]]) known = 1'b0;
        compressed++;
        position += 1;
      end else begin
        e.slot[s] = {r.parcels[position+1], r.parcels[position]};
        position += 2;
      end
    end
    return e;
  endfunction

  function automatic bit bundle_matches(bundle_t seen_bundle, bundle_t expected);
    if (expected.fault != FAULT_NONE) begin
      return (seen_bundle.pc === expected.pc) && (seen_bundle.fault === expected.fault);
    end
    return seen_bundle === expected;
  endfunction

  // the D register's bundles as loaded, and whether each was expanded from known words
  bundle_t expected_d[$];
  bit      expected_known[$];
  int      since_exchange;
  bit      first_after_exchange;
  int      first_gap[int];
  int      checked_slots;

  always @(posedge clk) begin
    bit          apb_access;
    bit          write_error;
    bit          arm;
    bit          swap_now;
    bit          known;
    int          compressed;
    int          index;
    logic [31:0] value;
    bundle_t     e;

    if (!rst_n) begin
      if (pending && redirect_r) exchange_resets++;
      since_exchange++;
      pending_before = pending;
      exchanged_before = 1'b0;
      pending = 1'b0;
      redirect_r = 1'b0;
      expected_d.delete();
      expected_known.delete();
    end else begin
      // the stream in this cycle, with this cycle's active bank
      if (out_valid && ready && !flush) begin
        if (expected_d.size() == 0) begin
          $error("cycle %0d: bundle taken from D with none expected", cycle);
          errors++;
        end else begin
          if (expected_known[0] && !bundle_matches(out_bundle, expected_d[0])) begin
            $error("cycle %0d: D bundle at 0x%08h: seen %p, expected %p", cycle, {expected_d[0].pc, 1'b0},
                   out_bundle, expected_d[0]);
            errors++;
          end
          void'(expected_d.pop_front());
          void'(expected_known.pop_front());
          delivered++;
        end
      end
      if (flush) begin
        expected_d.delete();
        expected_known.delete();
      end
      if (load) begin
        e = expand(raw, known, compressed);
        if (known && !bundle_matches(load_bundle, e)) begin
          $error("cycle %0d: bundle at 0x%08h expanded %p, expected %p", cycle, {raw.pc, 1'b0}, load_bundle, e);
          errors++;
        end
        if (first_after_exchange) begin
          if (raw.fault == FAULT_NONE) new_word_slots += compressed;
          first_gap[since_exchange] = first_gap.exists(since_exchange) ? first_gap[since_exchange] + 1 : 1;
          first_after_exchange = 1'b0;
        end
        if (known && raw.fault == FAULT_NONE) checked_slots += compressed;
        if (!flush) begin
          expected_d.push_back(e);
          expected_known.push_back(known);
        end
      end

      // the APB access phase in this cycle
      apb_access = psel && penable;
      arm = 1'b0;
      if (apb_access && pready !== 1'b1) begin
        $error("cycle %0d: PREADY %b in an access phase", cycle, pready);
        errors++;
      end
      if (apb_access && pwrite) begin
        index = int'(paddr[9:2]);
        if (pstrb != 4'hF || paddr == DICT_STATUS) write_error = 1'b1;
        else if (paddr == DICT_CTRL) write_error = pwdata[0] && pending;
        else if (paddr >= DICT_ALT) write_error = pending;
        else write_error = pending || !cfg_write_ok;
        if (pslverr !== write_error) begin
          $error("cycle %0d: write 0x%08h strobes %b to 0x%03h: PSLVERR %b, expected %b (pending %b)", cycle, pwdata,
                 pstrb, paddr, pslverr, write_error, pending);
          errors++;
        end
        if (write_error && pending && pstrb == 4'hF) begin
          if (paddr == DICT_CTRL) count("swap");
          else if (paddr >= DICT_ALT) count("dict_alt");
          else if (paddr >= DICT) count("dict");
        end
        if (!write_error) begin
          if (paddr == DICT_CTRL) arm = pwdata[0];
          else if (paddr >= DICT_ALT) begin
            alt_bank[index] = pwdata;
            alt_known[index] = 1'b1;
          end else if (paddr >= DICT) begin
            active_bank[index] = pwdata;
            active_known[index] = 1'b1;
          end
        end
      end else if (apb_access) begin
        if (paddr == DICT_STATUS) begin
          value = {31'd0, pending_before};
          known = 1'b1;
        end else if (paddr == DICT_CTRL) begin
          value = 32'd0;
          known = 1'b1;
        end else begin
          read_expect(paddr, value, known);
        end
        if (pslverr !== 1'b0 || (known && prdata !== value)) begin
          $error("cycle %0d: read of 0x%03h: 0x%08h PSLVERR %b, expected 0x%08h", cycle, paddr, prdata, pslverr,
                 value);
          errors++;
        end
        if (known) reads_checked++;
      end

      // Exchange at the end of the cycle after the redirect. The first redirect from the arming
      // cycle on triggers it, and PENDING stays set up to the exchange. The register block gives
      // the decompressor a one-cycle exchange strobe in that cycle.
      swap_now = redirect_r;
      if (dict_swap !== swap_now) begin
        $error("cycle %0d: exchange strobe %b, expected %b", cycle, dict_swap, swap_now);
        errors++;
      end
      if (arm) arms++;
      if (arm && exe_redirect) arm_cycle_redirects++;
      pending_before = pending;
      exchanged_before = swap_now;
      redirect_r = exe_redirect && ((pending && !redirect_r) || arm);
      pending = (pending && !swap_now) || arm;
      if (swap_now) begin
        for (int i = 0; i < int'(DICT_ENTRIES); i++) begin
          value = active_bank[i];
          known = active_known[i];
          active_bank[i] = alt_bank[i];
          active_known[i] = alt_known[i];
          alt_bank[i] = value;
          alt_known[i] = known;
        end
        exchanges++;
        since_exchange = 0;
        first_after_exchange = 1'b1;
      end else begin
        since_exchange++;
      end
    end
  end

  // APB master: one transfer from the falling edge, setup then access phase

  task automatic apb_transfer(input bit write, input logic [APB_ADDR_W-1:0] addr, input logic [31:0] data,
                              input logic [3:0] strobes = 4'hF);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = write ? data : 32'd0;
    pstrb   = write ? strobes : 4'h0;
    @(negedge clk);
    penable = 1'b1;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
  endtask

  task automatic reset_for(input int cycles);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // random bundles with compressed slots, with backpressure and flushes, until stopped
  bit stream_on;
  int stalled_cycles;

  function automatic raw_bundle_t random_raw();
    logic [$bits(raw_bundle_t)-1:0] bits;
    raw_bundle_t r;
    header_t     h;
    logic [3:0]  present;
    int          parcels;
    for (int i = 0; i < $bits(raw_bundle_t); i++) bits[i] = 1'($urandom);
    r = raw_bundle_t'(bits);
    h = header_t'(r.parcels[0]);
    h.slots_m1 = 2'($urandom);
    present = 4'b1111 >> (3 - h.slots_m1);
    h.cmask = ($urandom_range(0, 2) == 0) ? present : 4'($urandom) & present;
    r.parcels[0] = h;
    parcels = 1;
    for (int s = 0; s <= int'(h.slots_m1); s++) parcels += h.cmask[s] ? 1 : 2;
    r.len = bundle_len_t'(parcels);
    r.fault = ($urandom_range(0, 19) == 0) ? fault_e'($urandom_range(1, 5)) : FAULT_NONE;
    return r;
  endfunction

  // As at the top level, a redirect in cycle t drops D and the offer at the end of t, and X stays
  // empty in t+1 and t+2. The stream reads the redirect just after the falling edge that drives it.
  task automatic run_stream();
    bit offering;
    int ready_percent;
    int blank;
    offering = 1'b0;
    ready_percent = 100;
    blank = 0;
    while (stream_on) begin
      #2;
      if ($urandom_range(0, 199) == 0) ready_percent = $urandom_range(0, 3) * 33 + 1;
      ready = $urandom_range(0, 99) < ready_percent;
      hold  = $urandom_range(0, 99) < 5;
      flush = exe_redirect || ($urandom_range(0, 99) < 2);
      if (!offering && blank == 0 && $urandom_range(0, 99) < 85) begin
        raw = random_raw();
        offering = 1'b1;
      end
      raw_valid = offering && blank == 0;
      if (blank > 0) blank--;
      if (exe_redirect) blank = 2;
      #1;
      if (out_valid && !ready) stalled_cycles++;
      if (flush || (raw_valid && raw_ready)) offering = 1'b0;
      @(negedge clk);
    end
    raw_valid = 1'b0;
    flush = 1'b0;
  endtask

  // redirects in random cycles, at a rate that changes now and then
  bit redirects_on;
  int redirect_percent;

  task automatic run_redirects();
    while (redirects_on) begin
      if ($urandom_range(0, 299) == 0) redirect_percent = ($urandom_range(0, 2) == 0) ? 30 : $urandom_range(0, 6);
      exe_redirect = $urandom_range(0, 99) < redirect_percent;
      @(negedge clk);
    end
    exe_redirect = 1'b0;
  endtask

  // fills both banks while stopped and held, so every word is known
  task automatic load_banks();
    cfg_write_ok = 1'b1;
    for (int i = 0; i < int'(DICT_ENTRIES); i++) apb_transfer(1'b1, DICT + 12'(4 * i), $urandom);
    for (int i = 0; i < int'(DICT_ENTRIES); i++) apb_transfer(1'b1, DICT_ALT + 12'(4 * i), $urandom);
    cfg_write_ok = 1'b0;
  endtask

  task automatic random_access();
    logic [APB_ADDR_W-1:0] word;
    word = 12'(4 * $urandom_range(0, 255));
    case ($urandom_range(0, 19))
      0, 1, 2, 3, 4, 5, 6: apb_transfer(1'b1, DICT_ALT + word, $urandom);
      7, 8: apb_transfer(1'b1, DICT_CTRL, 32'd1);
      9: apb_transfer(1'b1, DICT_CTRL, {$urandom} & ~32'd1);
      10: apb_transfer(1'b1, DICT + word, $urandom);
      11: apb_transfer(1'b1, (($urandom_range(0, 1) == 0) ? DICT : DICT_ALT) + word, $urandom, 4'($urandom));
      12: apb_transfer(1'b1, DICT_STATUS, $urandom);
      13, 14: apb_transfer(1'b0, DICT_STATUS, '0);
      15: apb_transfer(1'b0, DICT_CTRL, '0);
      16, 17: apb_transfer(1'b0, DICT + word, '0);
      default: apb_transfer(1'b0, DICT_ALT + word, '0);
    endcase
    if ($urandom_range(0, 3) == 0) @(negedge clk);
  endtask

  // Swaps with the redirect in a chosen cycle from the arming write on, each kind of write in the
  // cycles around the exchange, and a reset in the exchange cycle. Each round starts at a falling
  // edge in cycle s, so the arming write completes in c = s+1, the redirect is in t = c + gap and
  // the write completes in t + offset, or in c+2 if that is later.
  task automatic directed_swaps();
    int gap;
    int offset;
    int write_at;
    for (int k = 0; k < 72; k++) begin
      gap = k % 6;
      offset = (k / 6) % 4 - 1;
      write_at = (gap + offset < 2) ? 2 : gap + offset;
      repeat ($urandom_range(2, 6)) @(negedge clk);
      cfg_write_ok = (k % 3 == 0);
      fork
        begin
          apb_transfer(1'b1, DICT_CTRL, 32'd1);
          repeat (write_at - 2) @(negedge clk);
          case (k % 3)
            0: apb_transfer(1'b1, DICT + 12'(4 * $urandom_range(0, 255)), $urandom);
            1: apb_transfer(1'b1, DICT_ALT + 12'(4 * $urandom_range(0, 255)), $urandom);
            default: apb_transfer(1'b1, DICT_CTRL, 32'd1);
          endcase
        end
        begin
          repeat (gap + 1) @(negedge clk);
          exe_redirect = 1'b1;
          @(negedge clk);
          exe_redirect = 1'b0;
        end
      join
      apb_transfer(1'b0, DICT_STATUS, '0);
      apb_transfer(1'b0, DICT + 12'(4 * $urandom_range(0, 255)), '0);
      apb_transfer(1'b0, DICT_ALT + 12'(4 * $urandom_range(0, 255)), '0);

      // a swap armed by the last write gets its redirect here
      exe_redirect = 1'b1;
      @(negedge clk);
      exe_redirect = 1'b0;
      repeat (3) @(negedge clk);
    end
    cfg_write_ok = 1'b0;

    // reset in the exchange cycle and in the cycle before it
    for (int k = 0; k < 4; k++) begin
      apb_transfer(1'b1, DICT_CTRL, 32'd1);
      exe_redirect = 1'b1;
      @(negedge clk);
      exe_redirect = 1'b0;
      if (k % 2 == 1) @(negedge clk);
      reset_for(2);
      apb_transfer(1'b0, DICT_STATUS, '0);
      apb_transfer(1'b0, DICT + 12'(4 * $urandom_range(0, 255)), '0);
      apb_transfer(1'b0, DICT_ALT + 12'(4 * $urandom_range(0, 255)), '0);
    end
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    exe_redirect = 1'b0;
    cfg_write_ok = 1'b1;
    flush = 1'b0;
    raw_valid = 1'b0;
    raw = '0;
    ready = 1'b1;
    hold = 1'b0;
    pending = 1'b0;
    redirect_r = 1'b0;
    since_exchange = 1000;
    redirect_percent = 3;
    foreach (active_known[i]) begin
      active_known[i] = 1'b0;
      alt_known[i] = 1'b0;
    end
    rst_n = 1'b0;
    @(negedge clk);
    reset_for(4);
    load_banks();

    stream_on = 1'b1;
    fork
      run_stream();
    join_none
    directed_swaps();

    redirects_on = 1'b1;
    fork
      run_redirects();
    join_none
    for (int n = 0; n < RUN_CYCLES / 3; n++) begin
      cfg_write_ok = ($urandom_range(0, 99) < 20);
      random_access();
      if ($urandom_range(0, 999) == 0) begin
        @(negedge clk);
        reset_for($urandom_range(1, 3));
      end
    end
    redirects_on = 1'b0;
    stream_on = 1'b0;
    repeat (4) @(negedge clk);

    $display("tb_decomp: %0d swaps armed, %0d exchanges, %0d resets in an exchange cycle", arms, exchanges,
             exchange_resets);
    $display("tb_decomp: %0d redirects in the arming cycle, %0d reads checked, %0d bundles delivered",
             arm_cycle_redirects, reads_checked, delivered);
    $display("tb_decomp: %0d compressed slots checked, %0d of them in the first bundle after an exchange",
             checked_slots, new_word_slots);
    foreach (first_gap[g]) begin
      $display("tb_decomp: %0d first bundles after an exchange loaded %0d cycles after it", first_gap[g], g + 1);
      if (g < 1) begin
        $error("tb_decomp: a bundle was loaded in X in the cycle after the exchange");
        errors++;
      end
    end
    $display("tb_decomp: %0d stalled cycles", stalled_cycles);
    foreach (refused[k]) $display("tb_decomp: %0d %s writes refused while pending", refused[k], k);
    if (exchanges == 0 || exchange_resets == 0 || arm_cycle_redirects == 0 || new_word_slots == 0
        || refused.size() != 3) begin
      $error("tb_decomp: a case of the swap was not reached");
      errors++;
    end
    if (errors != 0) $fatal(1, "tb_decomp: FAIL with %0d errors", errors);
    $display("PASSED");
    $finish;
  end

endmodule
