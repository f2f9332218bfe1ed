// ECC initialization, loader, register and scrubber tests

localparam int unsigned SCRUB_INIT_ROWS = TCM_BANK_BYTES / 32;
localparam int unsigned SCRUB_TCM_ROWS = 4 * SCRUB_INIT_ROWS;
localparam int unsigned SCRUB_CACHE_ROWS = 512;
localparam int unsigned SCRUB_CACHE_SETS = 128;

// ECC_STATUS fields
localparam int ECC_TCM_CE = 0;
localparam int ECC_TCM_UE = 1;
localparam int ECC_CACHE_CE = 2;
localparam int ECC_CACHE_UE = 3;
localparam int ECC_SCRUB_PASS = 4;
localparam int ECC_INIT_BUSY = 8;

// one flipped data bit, or check bit when check is set
function automatic void scrub_flip_tcm(input int unsigned addr, input int bit_index, input bit check);
  bd_tcm_flip(addr, check ? 64 + bit_index : bit_index);
endfunction

// two flipped data bits
function automatic void scrub_double_tcm(input int unsigned addr);
  int first;
  first = rng_range(0, 62);
  bd_tcm_flip(addr, first);
  bd_tcm_flip(addr, rng_range(first + 1, 63));
endfunction

// a TCM address in the given bank and half, at a row and word
function automatic int unsigned scrub_tcm_addr(input int bank, input int half, input int unsigned row, input int word);
  /* verilator no_inline_task */
  return TCM_BASE + bank * TCM_BANK_BYTES + 32 * row + 16 * half + 8 * word;
endfunction

// cycle counter for the port monitors below, and the first cycle after the last reset
longint          scrub_cycle;
longint          scrub_release;
longint unsigned scrub_release_core;

// ECC_STATUS reads seen at the port, by the cycle after the release of their setup phase,
// whose state a read returns
bit              scrub_status_log_en;
longint          scrub_busy_reads[$];
longint          scrub_idle_reads[$];
longint          scrub_setup_cycle;

// loader addresses taken, by cycle after the release
longint          scrub_first_aw = -1;
longint          scrub_first_ar = -1;

// access phase of the first ECC_CTRL write with INIT set
longint          scrub_init_write = -1;

always @(posedge clk) begin
  scrub_cycle++;
  if (psel && !penable) scrub_setup_cycle = scrub_cycle - scrub_release;
  if (rst_n === 1'b1 && psel && penable && pready === 1'b1 && !pwrite && paddr == REG_ECC_STATUS
      && scrub_status_log_en) begin
    if (prdata[ECC_INIT_BUSY]) scrub_busy_reads.push_back(scrub_setup_cycle);
    else scrub_idle_reads.push_back(scrub_setup_cycle);
  end
  if (rst_n === 1'b1 && psel && penable && pready === 1'b1 && pwrite && paddr == REG_ECC_CTRL && pwdata[2]
      && scrub_init_write < 0) begin
    scrub_init_write = scrub_cycle - scrub_release;
  end
  if (rst_n === 1'b1 && s_awvalid && s_awready === 1'b1 && scrub_first_aw < 0) scrub_first_aw = scrub_cycle - scrub_release;
  if (rst_n === 1'b1 && s_arvalid && s_arready === 1'b1 && scrub_first_ar < 0) scrub_first_ar = scrub_cycle - scrub_release;
end

// Hold reset, then release it right after a clock edge. scrub_release_now returns in the
// middle of the first cycle with the reset high (cycle 0), so accesses forked beside it are
// presented in cycle 0.
task automatic scrub_reset_hold(input int unsigned cycles);
  reg_reset_now(cycles);
  model.clear_stacks();
endtask

task automatic scrub_release_now();
  rst_n <= 1'b1;
  @(negedge clk);
  scrub_release = scrub_cycle + 1;
  scrub_release_core = u_core.cycle + 1;
  scrub_first_aw = -1;
  scrub_first_ar = -1;
endtask

// poll ECC_STATUS until INIT_BUSY clears
task automatic scrub_wait_init(input string label, input int unsigned limit = 0);
  logic [31:0] data;
  bit          slverr;
  int unsigned polls;
  if (limit == 0) limit = 2 * SCRUB_INIT_ROWS + 100;
  polls = 0;
  do begin
    u_apb.read(REG_ECC_STATUS, data, slverr);
    polls++;
  end while (data[ECC_INIT_BUSY] === 1'b1 && polls < limit);
  if (data[ECC_INIT_BUSY] !== 1'b0) tb_fail($sformatf("%s: ECC_STATUS.INIT_BUSY stays set", label));
endtask

// The initialization after a reset: INIT_BUSY in cycles 0 to R-1 and clear from R, in every
// read the monitor saw.
task automatic scrub_check_init_window(input string label);
  foreach (scrub_busy_reads[i]) begin
    if (scrub_busy_reads[i] < 0 || scrub_busy_reads[i] >= SCRUB_INIT_ROWS) begin
      tb_fail($sformatf("%s: INIT_BUSY read as set in cycle %0d after the release, rows %0d", label,
                        scrub_busy_reads[i], SCRUB_INIT_ROWS));
    end
  end
  foreach (scrub_idle_reads[i]) begin
    if (scrub_idle_reads[i] < SCRUB_INIT_ROWS) begin
      tb_fail($sformatf("%s: INIT_BUSY read as clear in cycle %0d after the release, rows %0d", label,
                        scrub_idle_reads[i], SCRUB_INIT_ROWS));
    end
  end
  if (scrub_busy_reads.size() == 0) tb_fail($sformatf("%s: INIT_BUSY never read as set", label));
  tb_measure($sformatf("%s_last_busy_read_cycle", label),
             $sformatf("%0d", scrub_busy_reads[scrub_busy_reads.size() - 1]));
endtask

// every TCM row holds zero with zero check bits, except the words listed
task automatic scrub_check_tcm_zero(input string label, input bit skip[int unsigned]);
  int unsigned bad;
  ecc_codeword_t word;
  bad = 0;
  for (int unsigned addr = TCM_BASE; addr < TCM_BASE + TCM_BYTES; addr += 8) begin
    if (skip.exists(addr)) continue;
    word = bd_tcm_peek(addr);
    if (word !== '0) begin
      bad++;
      if (bad < 5) $display("%s: TCM word 0x%08h holds 0x%018h after the initialization", label, addr, word);
    end
  end
  if (bad != 0) tb_fail($sformatf("%s: %0d TCM words not zero after the initialization", label, bad));
endtask

task automatic scrub_read(input logic [11:0] offset, output logic [31:0] data);
  bit slverr;
  u_apb.read(offset, data, slverr);
  if (slverr) tb_fail($sformatf("read of 0x%03h got PSLVERR", offset));
endtask

task automatic scrub_passes(output int unsigned passes);
  logic [31:0] data;
  scrub_read(REG_ECC_STATUS, data);
  passes = data[31:16];
endtask

// Wait until PASSES has moved on by the given count. Two completions after a planted error
// mean a whole pass ran after it, whatever row the scrubber was at.
task automatic scrub_wait_passes(input string label, input int unsigned count, input longint unsigned limit,
                                 output longint unsigned took);
  int unsigned     start;
  int unsigned     now;
  longint unsigned from;
  from = scrub_cycle;
  scrub_passes(start);
  do begin
    repeat (50) @(posedge clk);
    scrub_passes(now);
  end while (16'(now - start) < count && scrub_cycle - from < limit);
  took = scrub_cycle - from;
  if (16'(now - start) < count) begin
    tb_fail($sformatf("%s: %0d scrub passes in %0d cycles, expected %0d", label, 16'(now - start), took, count));
  end

  // the last row's write-back may follow the count
  repeat (20) @(posedge clk);
endtask

// A pass at interval 0 with nothing else using the macros: 8R cycles in the TCM, and 4 for
// each valid and 2 for each invalid cache line. A corrected row adds one cycle.
function automatic longint unsigned scrub_pass_cycles(input int valid_lines, input int corrected_rows);
  /* verilator no_inline_task */
  return 8 * SCRUB_INIT_ROWS + (XIP_EN ? 4 * valid_lines + 2 * (256 - valid_lines) : 0) + corrected_rows;
endfunction

// longest expected pass with nothing else using the macros
function automatic longint unsigned scrub_pass_bound(input int interval);
  /* verilator no_inline_task */
  return longint'(SCRUB_TCM_ROWS + SCRUB_CACHE_ROWS) * (longint'(1) << (interval + 1)) + 200;
endfunction

task automatic scrub_set_ctrl(input logic [31:0] value);
  ecc_write_ctrl(value);
endtask

// A loader burst, also given to the model, whose response must match.
task automatic scrub_loader_write(input logic [31:0] addr, input logic [63:0] data[$], input logic [7:0] strb[$],
                                  output logic [1:0] resp);
  bit [63:0]  model_data[$];
  bit [7:0]   model_strb[$];
  logic [1:0] expected;
  foreach (data[i]) begin
    model_data.push_back(data[i]);
    model_strb.push_back(strb[i]);
  end
  expected = model.loader_write_burst(addr, 1'b0, model_data, model_strb);
  u_loader.write_burst(addr, 1'b0, data, strb, resp);
  if (resp !== expected) tb_fail($sformatf("loader write at 0x%08h: BRESP %0d, the model gives %0d", addr, resp, expected));
endtask

// A loader read burst, each beat's data and response compared with the model.
task automatic scrub_loader_read(input logic [31:0] addr, input int beats, output logic [63:0] data[$]);
  logic [1:0] resp;
  bit [63:0]  expected;
  bit [1:0]   expected_resp;
  u_loader.read_burst(addr, beats, 1'b0, data, resp);
  if (u_loader.read_resps.size() != beats) tb_fail($sformatf("loader read at 0x%08h: %0d beats", addr, u_loader.read_resps.size()));
  for (int n = 0; n < beats; n++) begin
    model.loader_read_beat(addr + 8 * n, expected, expected_resp);
    if (u_loader.read_resps[n] !== expected_resp || data[n] !== expected) begin
      tb_fail($sformatf("loader read beat at 0x%08h: 0x%016h RRESP %0d, the model gives 0x%016h RRESP %0d", addr + 8 * n,
                        data[n], u_loader.read_resps[n], expected, expected_resp));
    end
  end
endtask

// ECC registers against the model
task automatic scrub_check_model_regs(input string label);
  u_apb.read_expect(REG_ECC_STATUS, {27'd0, model.ecc_status}, 1'b0, 32'h0000_001F);
  u_apb.read_expect(REG_ECC_CE_COUNT, model.ecc_ce_count, 1'b0);
  u_apb.read_expect(REG_ECC_UE_ADDR, model.ecc_ue_addr, 1'b0);
  check_apb(label);
endtask

function automatic logic [63:0] scrub_merge(input logic [63:0] old_data, input logic [63:0] new_data,
                                            input logic [7:0] strb);
  /* verilator no_inline_task */
  logic [63:0] merged;
  merged = old_data;
  for (int b = 0; b < 8; b++) if (strb[b]) merged[8*b +: 8] = new_data[8*b +: 8];
  return merged;
endfunction

// ecc_init_partial

// The image goes in with partial strobes only: every beat is written twice, with a random
// strobe set and then with the others, so each word is read, merged and encoded in rows that
// held random check bits before the reset.
task automatic scrub_partial_image(input code_image p, output int unsigned bursts);
  logic [7:0]  bytes[int unsigned];
  logic [63:0] data[$];
  logic [7:0]  strb[$];
  logic [7:0]  first_strb[$];
  logic [1:0]  resp;
  int unsigned first;
  int unsigned last;
  int unsigned addr;
  int unsigned beats;
  logic [63:0] word;
  first = (p.base & ~32'h1F) - 32;
  if (p.base < TCM_BASE + 32) first = TCM_BASE;
  last = ((p.limit + 32'h1F) & ~32'h1F) + 511;
  if (last >= TCM_BASE + TCM_BYTES) last = TCM_BASE + TCM_BYTES - 1;
  for (int unsigned a = first; a <= last; a++) bytes[a] = p.image.exists(a) ? p.image[a] : 8'h00;
  bursts = 0;
  addr = first;
  while (addr <= last) begin
    beats = rng_range(1, 8);
    if ((addr & 32'hFFF) + 8 * beats > 32'h1000) beats = (32'h1000 - (addr & 32'hFFF)) / 8;
    if (addr + 8 * beats > last + 1) beats = (last + 1 - addr) / 8;
    first_strb.delete();
    for (int pass = 0; pass < 2; pass++) begin
      data.delete();
      strb.delete();
      for (int n = 0; n < int'(beats); n++) begin
        word = '0;
        for (int b = 0; b < 8; b++) word[8*b +: 8] = bytes[addr + 8 * n + b];
        data.push_back(word);
        if (pass == 0) begin
          first_strb.push_back(8'(rng_range(1, 254)));
          strb.push_back(first_strb[n]);
        end else begin
          strb.push_back(~first_strb[n]);
        end
      end
      u_loader.write_burst(addr, 1'b0, data, strb, resp);
      bursts++;
      if (resp != 2'b00) tb_fail($sformatf("partial-strobe write at 0x%08h, pass %0d: response %0d", addr, pass, resp));
    end
    for (int unsigned a = addr; a < addr + 8 * beats; a++) begin
      model.write_byte(a, bytes[a]);
      loader_shadow[a] = bytes[a];
    end
    addr += 8 * beats;
  end
endtask

task automatic test_ecc_init_partial();
  gen_cfg      cfg;
  code_image   p;
  logic [63:0] data[$];
  logic [7:0]  strb[$];
  logic [1:0]  resp;
  int unsigned bursts;
  int unsigned scratch;
  bit          done;
  bit          skip[int unsigned];

  cfg = default_cfg();
  p = new();
  p.build_straight(cfg, TCM_BASE + TCM_BANK_BYTES - 32'h400 + 2 * rng_range(0, 7), 300);
  prog = p;
  use_core_defaults();
  loader_shadow.delete();
  u_core.active = 1'b0;
  u_core.watchdog_en = 1'b0;
  new_model();
  u_core.prog = p;
  u_core.fault_target = p.entry;

  // random macro contents, data and check bits, while in reset
  scrub_reset_hold(8);
  bd_tcm_scramble();
  scrub_status_log_en = 1'b1;
  scrub_busy_reads.delete();
  scrub_idle_reads.delete();

  // A partial-strobe burst presented in the release cycle. Its address must wait for the end
  // of the initialization, and it must still get OKAY.
  scratch = scrub_tcm_addr(1, 0, 8 * rng_range(0, 16), 0);
  data.delete();
  strb.delete();
  for (int n = 0; n < 4; n++) begin
    data.push_back({rng32(), rng32()});
    strb.push_back(8'(rng_range(1, 254)));
  end
  fork
    scrub_release_now();
    u_loader.write_burst(scratch, 1'b0, data, strb, resp);
    begin
      @(negedge clk);
      scrub_wait_init("ecc_init_partial");
    end
  join
  if (resp != 2'b00) tb_fail($sformatf("partial-strobe burst from the release cycle: response %0d", resp));
  tb_measure("ecc_init_partial_first_address_cycle", $sformatf("%0d", scrub_first_aw));
  if (scrub_first_aw != SCRUB_INIT_ROWS) begin
    tb_fail($sformatf("loader address presented from the release cycle taken in cycle %0d, expected %0d",
                      scrub_first_aw, SCRUB_INIT_ROWS));
  end
  for (int n = 0; n < 4; n++) begin
    for (int b = 0; b < 8; b++) begin
      loader_shadow[scratch + 8 * n + b] = strb[n][b] ? data[n][8*b +: 8] : 8'h00;
      model.write_byte(scratch + 8 * n + b, loader_shadow[scratch + 8 * n + b]);
    end
  end
  scrub_check_init_window("ecc_init_partial_init");
  scrub_status_log_en = 1'b0;

  // every row is zero with valid check bits, except the one burst
  for (int n = 0; n < 4; n++) skip[scratch + 8 * n] = 1'b1;
  scrub_check_tcm_zero("ecc_init_partial", skip);
  model.init_tcm();
  for (int unsigned a = scratch; a < scratch + 32; a++) model.write_byte(a, loader_shadow[a]);

  // the image, all in partial strobes, read back and run
  scrub_partial_image(p, bursts);
  tb_measure("ecc_init_partial_bursts", $sformatf("%0d", bursts));
  loader_check_shadow(TCM_BASE, TCM_BASE + TCM_BYTES - 1);
  u_apb.read_expect(REG_ECC_CE_COUNT, 32'd0, 1'b0);
  u_apb.read_expect(REG_ECC_STATUS, 32'd0, 1'b0, 32'h0000_001F);
  write_dictionary(p);
  set_static_all(1'b0);
  check_apb("configuration");
  u_q.exit(done);
  if (!done) tb_fail("Q-Channel exit not acknowledged");
  boot_at(p.entry);
  run_until_checked(900);
  stop_core();
  u_apb.read_expect(REG_ECC_CE_COUNT, 32'd0, 1'b0);
  tb_measure("ecc_init_partial_bundles", $sformatf("%0d", u_core.checked));
endtask

// ecc_loader

// one row written in full through the loader, with its words returned
task automatic scrub_write_row(input int unsigned addr, output logic [63:0] words[2]);
  logic [63:0] data[$];
  logic [7:0]  strb[$];
  logic [1:0]  resp;
  words[0] = {rng32(), rng32()};
  words[1] = {rng32(), rng32()};
  data = '{words[0], words[1]};
  strb = '{8'hFF, 8'hFF};
  scrub_loader_write(addr & ~32'hF, data, strb, resp);
  if (resp != 2'b00) tb_fail($sformatf("row write at 0x%08h: response %0d", addr, resp));
endtask

task automatic scrub_expect_word(input string label, input int unsigned addr, input ecc_codeword_t expected);
  ecc_codeword_t seen;
  seen = bd_tcm_peek(addr);
  if (seen !== expected) begin
    tb_fail($sformatf("%s: word 0x%08h holds 0x%018h, expected 0x%018h", label, addr, seen, expected));
  end
endtask

task automatic scrub_expect_count(input string label, input int unsigned expected);
  logic [31:0] data;
  scrub_read(REG_ECC_CE_COUNT, data);
  if (data != expected) tb_fail($sformatf("%s: ECC_CE_COUNT %0d, expected %0d", label, data, expected));
endtask

task automatic scrub_expect_status(input string label, input logic [4:0] sticky);
  logic [31:0] data;
  scrub_read(REG_ECC_STATUS, data);
  if (data[4:0] !== sticky) tb_fail($sformatf("%s: ECC_STATUS bits 4:0 %b, expected %b", label, data[4:0], sticky));
endtask

task automatic scrub_clear_status();
  u_apb.write_expect(REG_ECC_STATUS, 32'h0000_001F, 1'b0);
  u_apb.write_expect(REG_ECC_CE_COUNT, 32'd0, 1'b0);
  model.ecc_status_clear(32'h0000_001F);
  model.ecc_ce_count = 0;
endtask

task automatic test_ecc_loader();
  gen_cfg      cfg;
  logic [63:0] row[2];
  logic [63:0] data[$];
  logic [7:0]  strb[$];
  logic [1:0]  resp;
  logic [63:0] read_data[$];
  ecc_codeword_t saved[2];
  ecc_codeword_t bad;
  logic [63:0] merged;
  logic [63:0] fresh;
  logic [7:0]  mask;
  logic [15:0] inject;
  int unsigned addr;
  int unsigned count;
  int          w;

  cfg = default_cfg();
  prog = new();
  prog.build_straight(cfg, TCM_BASE + 32'h200, 40);
  use_core_defaults();
  bring_up(prog, 1'b0, 1'b0);
  scrub_set_ctrl(32'h0000_0901);
  scrub_clear_status();
  count = 0;

  // partial-strobe merge over a single error, data or check bit, in either word
  for (int k = 0; k < 8; k++) begin
    addr = scrub_tcm_addr(k % 2, (k / 2) % 2, 16 + 4 * k, 0);
    scrub_write_row(addr, row);
    w = rng_range(0, 1);
    scrub_flip_tcm(addr + 8 * w, rng_range(0, (k < 4) ? 63 : 7), k >= 4);
    saved[0] = bd_tcm_peek(addr);
    saved[1] = bd_tcm_peek(addr + 8);
    fresh = {rng32(), rng32()};
    mask = 8'(rng_range(1, 254));
    data = '{fresh};
    strb = '{mask};
    scrub_loader_write(addr + 8 * w, data, strb, resp);
    if (resp != 2'b00) tb_fail($sformatf("merge %0d over a single error: response %0d", k, resp));
    merged = scrub_merge(row[w], fresh, mask);
    scrub_expect_word($sformatf("merge %0d", k), addr + 8 * w, ecc_codeword(merged));
    scrub_expect_word($sformatf("merge %0d, other word", k), addr + 8 * (1 - w), saved[1 - w]);
    count++;
    scrub_expect_count($sformatf("merge %0d", k), count);
  end
  scrub_expect_status("merges", 5'b00001);
  u_apb.read_expect(REG_ECC_UE_ADDR, 32'd0, 1'b0);

  // A full-strobe beat with a single error in the other word: the other word is copied with
  // its error, and nothing is corrected or counted.
  addr = scrub_tcm_addr(0, 1, 90, 0);
  scrub_write_row(addr, row);
  scrub_flip_tcm(addr + 8, rng_range(0, 63), 1'b0);
  saved[1] = bd_tcm_peek(addr + 8);
  fresh = {rng32(), rng32()};
  data = '{fresh};
  strb = '{8'hFF};
  scrub_loader_write(addr, data, strb, resp);
  if (resp != 2'b00) tb_fail($sformatf("full-strobe beat beside a single error: response %0d", resp));
  scrub_expect_word("full-strobe beat", addr, ecc_codeword(fresh));
  scrub_expect_word("full-strobe beat, copied word", addr + 8, saved[1]);
  scrub_expect_count("full-strobe beat", count);

  // An uncorrectable word under a partial strobe is refused with SLVERR and recorded, and the
  // other word of the row is still written.
  scrub_clear_status();
  count = 0;
  addr = scrub_tcm_addr(1, 1, 120, 0);
  scrub_write_row(addr, row);
  w = rng_range(0, 1);
  scrub_double_tcm(addr + 8 * w);
  bad = bd_tcm_peek(addr + 8 * w);
  data = '{{rng32(), rng32()}, {rng32(), rng32()}};
  strb = '{8'hFF, 8'hFF};
  strb[w] = 8'(rng_range(1, 254));
  scrub_loader_write(addr, data, strb, resp);
  tb_measure("ecc_loader_refused_bresp", $sformatf("%0d", resp));
  if (resp != 2'b10) tb_fail($sformatf("partial strobe over an uncorrectable word: response %0d, expected SLVERR", resp));
  scrub_expect_word("refused word", addr + 8 * w, bad);
  scrub_expect_word("other word of the refused row", addr + 8 * (1 - w), ecc_codeword(data[1 - w]));
  scrub_expect_status("refused write", 5'b00010);
  u_apb.read_expect(REG_ECC_UE_ADDR, (addr + 8 * w) & ~32'h7, 1'b0);
  scrub_expect_count("refused write", 0);

  // the first uncorrectable error stays recorded until TCM_UE is cleared
  addr = scrub_tcm_addr(0, 0, 140, 0);
  scrub_write_row(addr, row);
  scrub_double_tcm(addr);
  data = '{{rng32(), rng32()}};
  strb = '{8'h0F};
  scrub_loader_write(addr, data, strb, resp);
  if (resp != 2'b10) tb_fail($sformatf("second refused write: response %0d, expected SLVERR", resp));
  u_apb.read_expect(REG_ECC_UE_ADDR, (scrub_tcm_addr(1, 1, 120, 0) + 8 * w) & ~32'h7, 1'b0);
  u_apb.write_expect(REG_ECC_STATUS, 32'h0000_0002, 1'b0);
  model.ecc_status_clear(32'h0000_0002);
  scrub_loader_write(addr, data, strb, resp);
  if (resp != 2'b10) tb_fail($sformatf("third refused write: response %0d, expected SLVERR", resp));
  u_apb.read_expect(REG_ECC_UE_ADDR, addr & ~32'h7, 1'b0);

  // a full-strobe write over an uncorrectable word encodes it afresh
  data = '{{rng32(), rng32()}};
  strb = '{8'hFF};
  scrub_loader_write(addr, data, strb, resp);
  if (resp != 2'b00) tb_fail($sformatf("full-strobe write over an uncorrectable word: response %0d", resp));
  scrub_expect_word("full-strobe write over an uncorrectable word", addr, ecc_codeword(data[0]));

  // Reads: clean, data-bit error, check-bit error and uncorrectable words in one burst, each
  // beat with its own response. A read corrects nothing in the macro.
  scrub_clear_status();
  addr = scrub_tcm_addr(1, 0, 200, 0);
  scrub_write_row(addr, row);
  data = '{row[0], row[1]};
  scrub_write_row(addr + 16, row);
  data.push_back(row[0]);
  data.push_back(row[1]);
  scrub_flip_tcm(addr + 8, rng_range(0, 63), 1'b0);
  scrub_flip_tcm(addr + 16, rng_range(0, 7), 1'b1);
  scrub_double_tcm(addr + 24);
  saved[0] = bd_tcm_peek(addr + 8);
  bad = bd_tcm_peek(addr + 24);
  scrub_loader_read(addr, 4, read_data);
  for (int n = 0; n < 3; n++) begin
    if (u_loader.read_resps[n] !== 2'b00) tb_fail($sformatf("loader read beat %0d: RRESP %0d, expected OKAY", n,
                                                               u_loader.read_resps[n]));
    if (read_data[n] !== data[n]) tb_fail($sformatf("loader read beat %0d: 0x%016h, expected 0x%016h", n,
                                                       read_data[n], data[n]));
  end
  if (u_loader.read_resps[3] !== 2'b10) tb_fail($sformatf("loader read of an uncorrectable word: RRESP %0d", u_loader.read_resps[3]));
  if (read_data[3] !== 64'd0) tb_fail($sformatf("loader read of an uncorrectable word: data 0x%016h, expected zero", read_data[3]));
  scrub_expect_count("loader read", 2);
  scrub_expect_status("loader read", 5'b00011);
  u_apb.read_expect(REG_ECC_UE_ADDR, addr + 24, 1'b0);
  scrub_expect_word("word after a corrected read", addr + 8, saved[0]);
  scrub_expect_word("word after an uncorrectable read", addr + 24, bad);

  // ECC_INJECT: a one-shot mask on the next row the loader writes
  scrub_clear_status();
  addr = scrub_tcm_addr(0, 1, 220, 0);
  inject = {8'h01 << rng_range(0, 7), 8'h01 << rng_range(0, 7)};
  u_apb.write_expect(REG_ECC_INJECT, {16'hFFFF, inject}, 1'b0);
  model.set_inject(inject);
  u_apb.read_expect(REG_ECC_INJECT, {16'd0, inject}, 1'b0);
  scrub_write_row(addr, row);
  u_apb.read_expect(REG_ECC_INJECT, 32'd0, 1'b0);
  scrub_expect_word("injected word 0", addr, {ecc_encode(row[0]) ^ inject[7:0], row[0]});
  scrub_expect_word("injected word 1", addr + 8, {ecc_encode(row[1]) ^ inject[15:8], row[1]});
  scrub_write_row(addr + 16, row);
  scrub_expect_word("row after the injection", addr + 16, ecc_codeword(row[0]));
  scrub_loader_read(addr, 2, read_data);
  if (u_loader.read_resps[0] != 2'b00 || u_loader.read_resps[1] != 2'b00) tb_fail("read of injected single errors not OKAY");
  scrub_expect_count("read of injected single errors", 2);

  // two bits in one word make it uncorrectable
  inject = 16'h0003 << (8 * rng_range(0, 1));
  u_apb.write_expect(REG_ECC_INJECT, {16'd0, inject}, 1'b0);
  model.set_inject(inject);
  scrub_write_row(addr, row);
  scrub_loader_read(addr, 2, read_data);
  if (u_loader.read_resps[inject[0] ? 0 : 1] !== 2'b10) tb_fail("read of an injected double error: not SLVERR");
  if (u_loader.read_resps[inject[0] ? 1 : 0] !== 2'b00) tb_fail("read beside an injected double error: not OKAY");

  // every TCM word and the registers against the model
  bd_tcm_check(TCM_BASE, TCM_BASE + TCM_BYTES - 1);
  scrub_check_model_regs("ecc_loader");
endtask

// ecc_regs

task automatic scrub_regs_reset_values(input string label);
  u_apb.read_expect(REG_ECC_CTRL, ECC_CTRL_RESET, 1'b0);
  u_apb.read_expect(REG_ECC_STATUS, 32'd0, 1'b0);
  u_apb.read_expect(REG_ECC_CE_COUNT, 32'd0, 1'b0);
  u_apb.read_expect(REG_ECC_UE_ADDR, 32'd0, 1'b0);
  u_apb.read_expect(REG_ECC_INJECT, 32'd0, 1'b0);
  u_apb.read_expect(REG_IRQ_ENABLE, 32'd0, 1'b0);
  if (irq !== 1'b0) tb_fail($sformatf("%s: o_irq high after reset", label));
  check_apb(label);
endtask

// o_irq follows the selected status bits, one cycle after a register write at most
task automatic scrub_check_irq(input string label, input logic [4:0] status, input logic [4:0] enable);
  u_apb.write_expect(REG_IRQ_ENABLE, {27'd0, enable}, 1'b0);
  @(posedge clk);
  if (irq !== |(status & enable)) begin
    tb_fail($sformatf("%s: o_irq %b with status %b and IRQ_ENABLE %b", label, irq, status, enable));
  end
endtask

task automatic test_ecc_regs();
  gen_cfg          cfg;
  logic [31:0]     data;
  logic [4:0]      status;
  logic [63:0]     row[2];
  logic [63:0]     beat[$];
  logic [7:0]      strb[$];
  logic [1:0]      resp;
  logic [63:0]     read_data[$];
  ecc_codeword_t     flipped;
  ecc_codeword_t     raw;
  logic [31:0]     ue_addr;
  logic [11:0]     offsets[6];
  longint unsigned init_write;
  int unsigned     addr;
  int unsigned     scratch;
  int unsigned     passes;
  longint unsigned took;
  longint          core_offset;
  longint          init_end;
  longint          presented;
  longint          expected;
  int              first;
  bit              done;
  bit              skip[int unsigned];

  // no compressed slots, because the dictionary is not written after power-up here
  cfg = default_cfg();
  cfg.decomp_en = 1'b0;
  prog = new();
  prog.build_straight(cfg, TCM_BASE + 32'h300 + 2 * rng_range(0, 7), 200);
  use_core_defaults();
  new_model();
  u_core.prog = prog;
  u_core.fault_target = prog.entry;

  // After reset: INIT_BUSY in cycles 0 to R-1, a loader write and a redirect from cycle 0
  // that wait for the end, and the zeroed TCM fetched as it is.
  scrub_reset_hold(8);
  bd_tcm_scramble();
  scrub_status_log_en = 1'b1;
  scrub_busy_reads.delete();
  scrub_idle_reads.delete();
  scratch = scrub_tcm_addr(1, 1, 3, 0);
  beat = '{{rng32(), rng32()}};
  strb = '{8'hFF};
  u_core.active = 1'b1;
  fork
    begin
      scrub_release_now();
      u_core.force_redirect(TCM_BASE + 32'h40);
    end
    u_loader.write_burst(scratch, 1'b0, beat, strb, resp);
    begin
      @(negedge clk);
      scrub_wait_init("ecc_regs reset");
    end
  join
  scrub_status_log_en = 1'b0;
  scrub_check_init_window("ecc_regs_reset_init");
  if (resp != 2'b00) tb_fail($sformatf("loader write from the release cycle: response %0d", resp));
  if (scrub_first_aw != SCRUB_INIT_ROWS) begin
    tb_fail($sformatf("loader address presented from the release cycle taken in cycle %0d, expected %0d", scrub_first_aw,
                      SCRUB_INIT_ROWS));
  end
  tb_measure("ecc_regs_first_address_cycle", $sformatf("%0d", scrub_first_aw));
  repeat (20) @(posedge clk);
  first = present_after(u_core.last_redirect - 1);
  if (first < 0) tb_fail("nothing presented after the redirect in the release cycle");
  tb_measure("ecc_regs_redirect_at_release_latency", $sformatf("%0d", u_core.present_log[first].cycle - u_core.last_redirect));
  if (u_core.present_log[first].cycle - u_core.last_redirect != SCRUB_INIT_ROWS + 3) begin
    tb_fail($sformatf("redirect in the release cycle: first bundle %0d cycles later, expected %0d",
                      u_core.present_log[first].cycle - u_core.last_redirect, SCRUB_INIT_ROWS + 3));
  end
  stop_core();
  skip[scratch] = 1'b1;
  scrub_check_tcm_zero("ecc_regs", skip);
  scrub_expect_word("write from the release cycle", scratch, ecc_codeword(beat[0]));
  scrub_regs_reset_values("ecc_regs reset values");

  // load and configure as bring_up does, without its reset
  model.init_tcm();
  for (int b = 0; b < 8; b++) model.write_byte(scratch + b, beat[0][8*b +: 8]);
  load_program(prog);
  set_static_all(1'b0);
  u_q.exit(done);
  if (!done) tb_fail("Q-Channel exit not acknowledged");

  // access rules
  offsets = '{REG_ECC_CTRL, REG_ECC_STATUS, REG_ECC_CE_COUNT, REG_ECC_UE_ADDR, REG_ECC_INJECT, REG_IRQ_ENABLE};
  foreach (offsets[i]) begin
    u_apb.write_expect(offsets[i], 32'hFFFF_FFFF, 1'b1, 4'b0111);
    u_apb.write_expect(offsets[i], 32'hFFFF_FFFF, 1'b1, 4'b1000);
    u_apb.read_expect(offsets[i] | 12'h2, 32'd0, 1'b1);
  end
  u_apb.write_expect(REG_ECC_UE_ADDR, 32'h0000_0000, 1'b1);
  scrub_regs_reset_values("ecc_regs after refused writes");
  scrub_set_ctrl(32'hFFFF_FFFB);
  u_apb.read_expect(REG_ECC_CTRL, 32'h0000_0F03, 1'b0);
  scrub_set_ctrl(32'h0000_0000);
  u_apb.read_expect(REG_ECC_CTRL, 32'h0000_0000, 1'b0);
  scrub_set_ctrl(ECC_CTRL_RESET);
  u_apb.write_expect(REG_ECC_INJECT, 32'hFFFF_FFFF, 1'b0);
  u_apb.read_expect(REG_ECC_INJECT, 32'h0000_FFFF, 1'b0);
  u_apb.write_expect(REG_ECC_INJECT, 32'h0000_0000, 1'b0);
  u_apb.read_expect(REG_ECC_INJECT, 32'h0000_0000, 1'b0);
  u_apb.write_expect(REG_IRQ_ENABLE, 32'hFFFF_FFFF, 1'b0);
  u_apb.read_expect(REG_IRQ_ENABLE, 32'h0000_001F, 1'b0);
  if (irq !== 1'b0) tb_fail("o_irq high with every status bit clear");
  u_apb.write_expect(REG_IRQ_ENABLE, 32'h0000_0000, 1'b0);
  u_apb.write_expect(REG_ECC_STATUS, 32'hFFFF_FFFF, 1'b0);
  u_apb.read_expect(REG_ECC_STATUS, 32'd0, 1'b0);
  check_apb("ECC access rules");

  // each status bit set by its own event
  addr = scrub_tcm_addr(0, 0, 200, 0);
  scrub_write_row(addr, row);
  scrub_flip_tcm(addr, rng_range(0, 63), 1'b0);
  u_loader.read_burst(addr, 1, 1'b0, read_data, resp);
  scrub_expect_status("TCM corrected", 5'b00001);
  scrub_write_row(addr + 32, row);
  scrub_double_tcm(addr + 40);
  beat = '{{rng32(), rng32()}};
  strb = '{8'h3C};
  scrub_loader_write(addr + 40, beat, strb, resp);
  if (resp != 2'b10) tb_fail("partial write over an uncorrectable word not refused");
  scrub_expect_status("TCM uncorrectable", 5'b00011);

  // W1C: a zero leaves a bit, a one clears it
  u_apb.write_expect(REG_ECC_STATUS, 32'h0000_0000, 1'b0);
  scrub_expect_status("W1C of zero", 5'b00011);
  u_apb.write_expect(REG_ECC_STATUS, 32'h0000_0001, 1'b0);
  scrub_expect_status("W1C of TCM_CE", 5'b00010);

  // the CE count: any full write clears it
  u_loader.read_burst(addr, 1, 1'b0, read_data, resp);
  u_loader.read_burst(addr, 1, 1'b0, read_data, resp);
  scrub_read(REG_ECC_CE_COUNT, data);
  if (data != 3) tb_fail($sformatf("ECC_CE_COUNT %0d after three corrected reads", data));
  u_apb.write_expect(REG_ECC_CE_COUNT, 32'h0000_0100, 1'b1, 4'b0010);
  scrub_expect_count("CE count after a refused write", 3);
  u_apb.write_expect(REG_ECC_CE_COUNT, rng32(), 1'b0);
  scrub_expect_count("CE count after a write", 0);

  // the scrub pass bit, at the shortest interval with fetch idle
  scrub_set_ctrl(ECC_CTRL_FAST);
  scrub_wait_passes("ecc_regs", 1, scrub_pass_bound(0), took);
  scrub_set_ctrl(ECC_CTRL_RESET);
  scrub_read(REG_ECC_STATUS, data);
  status = data[4:0];
  if (!status[ECC_SCRUB_PASS]) tb_fail("ECC_STATUS.SCRUB_PASS clear after a pass");
  if (!XIP_EN && status[3:2] != 2'b00) tb_fail("cache status bits set in a build without the cache");

  // o_irq for every enable bit alone, all together, and after the clear
  for (int b = 0; b < 5; b++) scrub_check_irq($sformatf("enable bit %0d", b), status, 5'(1 << b));
  scrub_check_irq("every enable bit", status, 5'h1F);
  for (int b = 0; b < 5; b++) begin
    if (!status[b]) continue;
    u_apb.write_expect(REG_ECC_STATUS, 32'(1 << b), 1'b0);
    status[b] = 1'b0;
    scrub_check_irq($sformatf("after clearing bit %0d", b), status, 5'h1F);
  end
  u_apb.write_expect(REG_IRQ_ENABLE, 32'd0, 1'b0);

  // CHECK = 0: nothing is corrected, refused or recorded, and writes still encode
  scrub_clear_status();
  scrub_set_ctrl(32'h0000_0900);
  addr = scrub_tcm_addr(1, 0, 210, 0);
  scrub_write_row(addr, row);
  scrub_flip_tcm(addr, rng_range(0, 63), 1'b0);
  flipped = bd_tcm_peek(addr);
  scrub_double_tcm(addr + 8);
  raw = bd_tcm_peek(addr + 8);
  scrub_read(REG_ECC_UE_ADDR, ue_addr);
  u_loader.read_burst(addr, 2, 1'b0, read_data, resp);
  if (resp != 2'b00) tb_fail($sformatf("read with checking off: response %0d", resp));
  if (read_data[0] !== flipped[63:0]) tb_fail("read with checking off corrected the data");
  if (read_data[1] !== raw[63:0]) tb_fail("read of an uncorrectable word with checking off changed the data");
  beat = '{{rng32(), rng32()}};
  strb = '{8'h0F};
  scrub_loader_write(addr + 8, beat, strb, resp);
  if (resp != 2'b00) tb_fail($sformatf("partial write over an uncorrectable word with checking off: response %0d", resp));
  scrub_expect_word("merge with checking off", addr + 8, ecc_codeword(scrub_merge(raw[63:0], beat[0], 8'h0F)));
  scrub_expect_count("checking off", 0);
  scrub_expect_status("checking off", 5'b00000);
  u_apb.read_expect(REG_ECC_UE_ADDR, ue_addr, 1'b0);

  // the scrubber holds while checking is off, so the error stays where it is
  scrub_passes(passes);
  scrub_set_ctrl(32'h0000_0002);
  repeat (2 * scrub_pass_bound(0)) @(posedge clk);
  scrub_read(REG_ECC_STATUS, data);
  if (data[31:16] != 16'(passes)) tb_fail($sformatf("PASSES moved from %0d to %0d with checking off", passes, data[31:16]));
  scrub_expect_word("row with checking off", addr, flipped);
  scrub_expect_count("scrubber with checking off", 0);
  scrub_set_ctrl(ECC_CTRL_RESET);

  // Initialization on demand, written in cycle t with the loader idle: INIT_BUSY from t+1 to
  // t+R, a loader write and a redirect that wait for cycle t+1+R, a second INIT write that
  // is ignored, and every row zero after it.
  scrub_clear_status();
  boot_at(prog.entry);
  run_until_checked(100);
  stop_core();
  repeat (30) @(posedge clk);
  @(negedge clk);
  core_offset = longint'(u_core.cycle) - scrub_cycle;
  scrub_status_log_en = 1'b1;
  scrub_busy_reads.delete();
  scrub_idle_reads.delete();
  scrub_release = 0;
  scrub_init_write = -1;
  scrub_set_ctrl(ECC_CTRL_RESET | 32'h4);
  u_apb.read_expect(REG_ECC_CTRL, ECC_CTRL_RESET, 1'b0);
  beat = '{{rng32(), rng32()}};
  strb = '{8'hFF};
  scratch = scrub_tcm_addr(1, 1, 5, 1);
  u_core.watchdog_en = 1'b0;
  scrub_first_aw = -1;

  // The bundle held in D since the stop was fetched before the initialization, so decode
  // takes nothing until the redirect has dropped it.
  fork
    u_loader.write_burst(scratch, 1'b0, beat, strb, resp);
    begin
      scrub_set_ctrl(ECC_CTRL_RESET | 32'h4);
      u_core.redirect(TCM_BASE + 32'h80);
      u_core.active = 1'b1;
      scrub_wait_init("ecc_regs on demand");
    end
  join
  scrub_status_log_en = 1'b0;
  init_end = scrub_init_write + 1 + SCRUB_INIT_ROWS;
  tb_measure("ecc_regs_demand_init_write_cycle", $sformatf("%0d", scrub_init_write));
  foreach (scrub_busy_reads[i]) begin
    if (scrub_busy_reads[i] <= scrub_init_write || scrub_busy_reads[i] >= init_end) begin
      tb_fail($sformatf("INIT_BUSY read as set %0d cycles after the INIT write", scrub_busy_reads[i] - scrub_init_write));
    end
  end
  foreach (scrub_idle_reads[i]) begin
    if (scrub_idle_reads[i] > scrub_init_write && scrub_idle_reads[i] < init_end) begin
      tb_fail($sformatf("INIT_BUSY read as clear %0d cycles after the INIT write", scrub_idle_reads[i] - scrub_init_write));
    end
  end
  if (scrub_busy_reads.size() == 0) tb_fail("INIT_BUSY never read as set after an INIT write");
  if (resp != 2'b00) tb_fail($sformatf("loader write during the initialization: response %0d", resp));
  tb_measure("ecc_regs_demand_address_cycle", $sformatf("%0d", scrub_first_aw - scrub_init_write));
  if (scrub_first_aw != init_end) begin
    tb_fail($sformatf("loader address taken %0d cycles after the INIT write, expected %0d", scrub_first_aw - scrub_init_write,
                      1 + SCRUB_INIT_ROWS));
  end
  repeat (20) @(posedge clk);
  first = present_after(u_core.last_redirect - 1);
  if (first < 0) tb_fail("nothing presented after a redirect during the initialization");
  presented = longint'(u_core.present_log[first].cycle) - core_offset;
  expected = init_end + 3;
  if (longint'(u_core.last_redirect) - core_offset + 4 > expected) expected = longint'(u_core.last_redirect) - core_offset + 4;
  tb_measure("ecc_regs_demand_first_bundle_cycle", $sformatf("%0d", presented - scrub_init_write));
  if (presented != expected) begin
    tb_fail($sformatf("redirect during the initialization: first bundle %0d cycles after the INIT write, expected %0d",
                      presented - scrub_init_write, expected - scrub_init_write));
  end
  stop_core();
  for (int b = 0; b < 8; b++) model.write_byte(scratch + b, beat[0][8*b +: 8]);
  skip.delete();
  skip[scratch] = 1'b1;
  scrub_check_tcm_zero("ecc_regs on demand", skip);
  scrub_expect_word("write during the initialization", scratch, ecc_codeword(beat[0]));
  check_apb("ecc_regs");
endtask

// ecc_reset

task automatic test_ecc_reset();
  gen_cfg          cfg;
  logic [63:0]     beat[$];
  logic [7:0]      strb[$];
  logic [1:0]      resp;
  logic [63:0]     read_data[$];
  logic [1:0]      read_resp;
  logic [63:0]     merged;
  int unsigned     addr;
  int unsigned     scratch;
  int              first;
  bit              skip[int unsigned];
  string           label;
  longint unsigned took;

  cfg = default_cfg();
  prog = new();
  prog.build_straight(cfg, TCM_BASE + 32'h300 + 2 * rng_range(0, 7), 200);
  use_core_defaults();
  scrub_fast = 1'b1;
  bring_up(prog);
  run_until_checked(200);

  for (int round = 0; round < 2; round++) begin
    label = (round == 0) ? "mid-scrub" : "mid-init";
    if (round == 0) begin
      // a pass under way at the shortest interval with an error planted, and fetch running
      @(negedge clk);
      addr = scrub_tcm_addr(1, rng_range(0, 1), rng_range(0, SCRUB_INIT_ROWS - 1), rng_range(0, 1));
      scrub_flip_tcm(addr, rng_range(0, 63), 1'b0);
      repeat (rng_range(200, 2 * SCRUB_INIT_ROWS)) @(posedge clk);
    end else begin
      // random contents, a reset, and a second reset in the middle of the initialization
      stop_core();
      scrub_reset_hold(4);
      bd_tcm_scramble();
      rst_n <= 1'b1;
      repeat (rng_range(10, SCRUB_INIT_ROWS - 10)) @(posedge clk);
    end
    scrub_reset_hold(rng_range(1, 4));
    if (round == 0) bd_tcm_scramble();

    // APB, loader write and read and a redirect in the first cycle after the reset
    new_model();
    u_core.prog = prog;
    u_core.fault_target = prog.entry;
    scratch = scrub_tcm_addr(1, 0, rng_range(8, SCRUB_INIT_ROWS - 1), 0);
    beat = '{{rng32(), rng32()}, {rng32(), rng32()}};
    strb = '{8'(rng_range(1, 254)), 8'hFF};
    scrub_status_log_en = 1'b1;
    scrub_busy_reads.delete();
    scrub_idle_reads.delete();
    u_core.active = 1'b1;
    fork
      begin
        scrub_release_now();
        u_core.force_redirect(TCM_BASE + 32'h40);
      end
      u_apb.read_expect(REG_ECC_STATUS, 32'h0000_0100, 1'b0);
      u_loader.write_burst(scratch, 1'b0, beat, strb, resp);
      u_loader.read_burst(scratch + 16, 2, 1'b0, read_data, read_resp);
    join
    scrub_wait_init({"ecc_reset ", label});
    scrub_status_log_en = 1'b0;
    scrub_check_init_window($sformatf("ecc_reset_round%0d_init", round));
    if (resp != 2'b00) tb_fail($sformatf("%s: loader write in the first cycle: response %0d", label, resp));
    if (read_resp != 2'b00) tb_fail($sformatf("%s: loader read in the first cycle: response %0d", label, read_resp));
    if (read_data[0] !== 64'd0 || read_data[1] !== 64'd0) tb_fail($sformatf("%s: loader read in the first cycle not zero", label));
    if (scrub_first_aw != SCRUB_INIT_ROWS || scrub_first_ar != SCRUB_INIT_ROWS) begin
      tb_fail($sformatf("%s: loader addresses presented from the first cycle taken in cycles %0d and %0d, expected %0d",
                        label, scrub_first_aw, scrub_first_ar, SCRUB_INIT_ROWS));
    end
    repeat (20) @(posedge clk);
    first = present_after(u_core.last_redirect - 1);
    if (first < 0) tb_fail($sformatf("%s: nothing presented after the redirect in the first cycle", label));
    tb_measure($sformatf("ecc_reset_round%0d_redirect_latency", round),
               $sformatf("%0d", u_core.present_log[first].cycle - u_core.last_redirect));
    if (u_core.present_log[first].cycle - u_core.last_redirect != SCRUB_INIT_ROWS + 3) begin
      tb_fail($sformatf("%s: redirect in the first cycle: first bundle %0d cycles later, expected %0d", label,
                        u_core.present_log[first].cycle - u_core.last_redirect, SCRUB_INIT_ROWS + 3));
    end
    stop_core();
    u_apb.read_expect(REG_ECC_CTRL, ECC_CTRL_RESET, 1'b0);
    u_apb.read_expect(REG_ECC_CE_COUNT, 32'd0, 1'b0);
    u_apb.read_expect(REG_ECC_UE_ADDR, 32'd0, 1'b0);
    u_apb.read_expect(REG_ECC_STATUS, 32'd0, 1'b0);

    // A write-back that the scrubber held at the reset must not land: every row is zero but
    // the two words written, also a pass later.
    skip.delete();
    skip[scratch] = 1'b1;
    skip[scratch + 8] = 1'b1;
    scrub_check_tcm_zero({"ecc_reset ", label}, skip);
    scrub_expect_word({label, ": partial write from the first cycle"}, scratch,
                      ecc_codeword(scrub_merge(64'd0, beat[0], strb[0])));
    scrub_expect_word({label, ": full write from the first cycle"}, scratch + 8, ecc_codeword(beat[1]));
    scrub_set_ctrl(ECC_CTRL_FAST);
    scrub_wait_passes({"ecc_reset after ", label}, 1, 2 * scrub_pass_bound(0), took);
    scrub_check_tcm_zero({"ecc_reset a pass after ", label}, skip);
    scrub_expect_count({"pass after ", label}, 0);

    // load again and run
    merged = scrub_merge(64'd0, beat[0], strb[0]);
    for (int b = 0; b < 8; b++) begin
      model.write_byte(scratch + b, merged[8*b +: 8]);
      model.write_byte(scratch + 8 + b, beat[1][8*b +: 8]);
    end
    load_program(prog);
    for (int i = 0; i < int'(DICT_ENTRIES); i++) model.write_dict(i, prog.dict[i]);
    boot_at(prog.entry);
    run_until_checked(u_core.checked + 200);
    check_apb({"ecc_reset ", label});
  end
  stop_core();
  scrub_fast = 1'b0;
endtask

// scrub_find

typedef struct {
  bit          cache;
  int          way;
  int unsigned addr;
  ecc_codeword_t clean;
  ecc_codeword_t planted;
  bit          uncorrectable;
} scrub_plant_t;

scrub_plant_t scrub_plants[$];

function automatic void scrub_plant_tcm(input int unsigned addr, input bit uncorrectable, input bit check);
  scrub_plant_t p;
  p.cache = 1'b0;
  p.way = 0;
  p.addr = addr;
  p.clean = bd_tcm_peek(addr);
  if (uncorrectable) scrub_double_tcm(addr);
  else scrub_flip_tcm(addr, rng_range(0, check ? 7 : 63), check);
  p.planted = bd_tcm_peek(addr);
  p.uncorrectable = uncorrectable;
  scrub_plants.push_back(p);
endfunction

task automatic scrub_plant_cache(input int way, input int unsigned addr, input bit uncorrectable, input bit check);
  scrub_plant_t p;
  p.cache = 1'b1;
  p.way = way;
  p.addr = addr;
  bd_cache_peek(way, addr, p.clean);
  if (uncorrectable) begin
    bd_cache_flip(way, addr, 3);
    bd_cache_flip(way, addr, 40);
  end else begin
    bd_cache_flip(way, addr, check ? 64 + rng_range(0, 7) : rng_range(0, 63));
  end
  bd_cache_peek(way, addr, p.planted);
  p.uncorrectable = uncorrectable;
  scrub_plants.push_back(p);
endtask

// the way that holds a line, found from its data: -1 if neither
task automatic scrub_way_of(input int unsigned line_addr, output int way);
  logic [63:0]   expected;
  ecc_codeword_t word;
  for (int b = 0; b < 8; b++) expected[8*b +: 8] = model.read_byte(line_addr + b);
  way = -1;
  for (int w = 0; w < 2; w++) begin
    bd_cache_peek(w, line_addr, word);
    if (word === ecc_codeword(expected)) way = w;
  end
endtask

task automatic test_scrub_find();
  gen_cfg          cfg;
  code_image       rings[2];
  longint unsigned took;
  logic [31:0]     data;
  logic [31:0]     ue_addr;
  logic [4:0]      status;
  int unsigned     tcm_ce;
  int unsigned     cache_ce;
  int unsigned     line;
  int unsigned     reads;
  int              way;
  int              index;
  int              wanted;
  int              done_ce[2][2];
  bit              done_ue[2][2];
  bit              ue_match;
  ecc_codeword_t   word;

  cfg = default_cfg();
  scrub_plants.delete();
  if (XIP_EN) begin
    // Two straight rings a way stride apart, so every set they use has a line in each way.
    // Both run in plaintext, so a line's data is its bytes in the model.
    rings[0] = new();
    rings[0].build_straight(cfg, XIP_BASE + 32'h100, 120);
    rings[1] = new();
    rings[1].build_straight(cfg, XIP_BASE + XIP_WAY_STRIDE + 32'h100, 120);
    xip_clear_env();
    xip_set_region(0, XIP_BASE, XIP_BASE + 2 * XIP_PAGE - 1, 1'b1, 1'b0, 1'b0, 1'b0, 32'd0);
    xip_ext_images = {rings[0], rings[1]};
    xip_prefetch = 1'b0;
    use_core_defaults();
    u_core.watchdog_limit = 1000;
    xip_setup(rings[0], 32'd0);
    foreach (rings[k]) begin
      xip_redirect(rings[k].entry);
      xip_run(rings[k].bundles.size() + 10);
    end
    xip_park();
    stop_core();
  end else begin
    prog = new();
    prog.build_straight(cfg, TCM_BASE + 32'h200, 40);
    use_core_defaults();
    bring_up(prog);
    run_until_checked(60);
    stop_core();
  end
  scrub_set_ctrl(32'h0000_0901);
  repeat (20) @(posedge clk);
  scrub_clear_status();

  // a data-bit, a check-bit and an uncorrectable error in every bank and half, in the upper
  // half of each bank, away from the code that runs meanwhile
  tcm_ce = 0;
  @(negedge clk);
  for (int bank = 0; bank < 2; bank++) begin
    for (int half = 0; half < 2; half++) begin
      for (int k = 0; k < 3; k++) begin
        scrub_plant_tcm(scrub_tcm_addr(bank, half, SCRUB_INIT_ROWS / 2 + k * (SCRUB_INIT_ROWS / 8)
                                       + rng_range(0, SCRUB_INIT_ROWS / 16), rng_range(0, 1)), k == 2, k == 1);
      end
      tcm_ce += 2;
    end
  end

  // the same in every way and half of the cache, one error a line
  cache_ce = 0;
  if (XIP_EN) begin
    done_ce = '{default: 0};
    done_ue = '{default: 0};
    for (line = xip_line(rings[0].base) + 32; line + 64 < rings[0].limit; line += 32) begin
      for (int k = 0; k < 2; k++) begin
        scrub_way_of(line + k * XIP_WAY_STRIDE, way);
        if (way < 0) continue;
        wanted = -1;
        for (int half = 1; half >= 0; half--) if (done_ce[way][half] < 2 || !done_ue[way][half]) wanted = half;
        if (wanted < 0) continue;
        if (done_ce[way][wanted] < 2) begin
          scrub_plant_cache(way, line + k * XIP_WAY_STRIDE + 16 * wanted + 8 * rng_range(0, 1), 1'b0,
                            done_ce[way][wanted] == 1);
          done_ce[way][wanted]++;
          cache_ce++;
        end else begin
          scrub_plant_cache(way, line + k * XIP_WAY_STRIDE + 16 * wanted + 8 * rng_range(0, 1), 1'b1, 1'b0);
          done_ue[way][wanted] = 1'b1;
        end
      end
    end
    for (int w = 0; w < 2; w++) begin
      for (int half = 0; half < 2; half++) begin
        if (done_ce[w][half] < 2 || !done_ue[w][half]) begin
          tb_fail($sformatf("no cached line left to plant errors in way %0d half %0d", w, half));
        end
      end
    end
  end

  // two completed passes at the shortest interval
  scrub_set_ctrl(ECC_CTRL_FAST);
  scrub_wait_passes("scrub_find", 2, 3 * scrub_pass_bound(0), took);
  tb_measure("scrub_find_two_passes_cycles", $sformatf("%0d", took));
  scrub_set_ctrl(32'h0000_0901);

  // corrected rows hold the clean word, uncorrectable TCM rows are left as they are
  foreach (scrub_plants[i]) begin
    if (scrub_plants[i].cache) begin
      bd_cache_peek(scrub_plants[i].way, scrub_plants[i].addr, word);
      if (!scrub_plants[i].uncorrectable && word !== scrub_plants[i].clean) begin
        tb_fail($sformatf("cache word 0x%08h in way %0d not corrected", scrub_plants[i].addr, scrub_plants[i].way));
      end
    end else if (scrub_plants[i].uncorrectable) begin
      scrub_expect_word("TCM uncorrectable row", scrub_plants[i].addr, scrub_plants[i].planted);
    end else begin
      scrub_expect_word("TCM corrected row", scrub_plants[i].addr, scrub_plants[i].clean);
    end
  end

  // counts and records
  scrub_read(REG_ECC_CE_COUNT, data);
  tb_measure("scrub_find_ce_count", $sformatf("%0d", data));
  if (data != tcm_ce + cache_ce) tb_fail($sformatf("ECC_CE_COUNT %0d after the scrub, %0d correctable words planted", data,
                                                     tcm_ce + cache_ce));
  scrub_read(REG_ECC_STATUS, data);
  status = data[4:0];
  if (status[3:0] !== (XIP_EN ? 4'b1111 : 4'b0011)) tb_fail($sformatf("ECC_STATUS bits 3:0 %b after the scrub", status[3:0]));
  scrub_read(REG_ECC_UE_ADDR, ue_addr);
  tb_measure("scrub_find_ue_addr", $sformatf("0x%08h", ue_addr));
  ue_match = 1'b0;
  foreach (scrub_plants[i]) begin
    if (scrub_plants[i].uncorrectable && ue_addr == ((scrub_plants[i].addr & ~32'h7) | {30'd0, 1'b1, scrub_plants[i].cache})) begin
      ue_match = 1'b1;
    end
  end
  if (!ue_match) tb_fail($sformatf("ECC_UE_ADDR 0x%08h names no planted uncorrectable word", ue_addr));

  // o_irq for each enable bit with the four error bits set
  for (int b = 0; b < 5; b++) scrub_check_irq($sformatf("scrub_find enable bit %0d", b), status, 5'(1 << b));
  u_apb.write_expect(REG_IRQ_ENABLE, 32'd0, 1'b0);

  // An uncorrectable cache line was invalidated, so its next fetch misses, and a corrected
  // line still hits. Fetch ahead of a visit can read a later line first, so an invalidated
  // line must be read at least once.
  if (XIP_EN) begin
    u_xmem.clear_stats();
    u_core.active = 1'b1;
    foreach (scrub_plants[i]) begin
      if (!scrub_plants[i].cache) continue;
      line = xip_line(scrub_plants[i].addr);
      index = -1;
      foreach (rings[k]) begin
        foreach (rings[k].bundles[b]) begin
          if (index < 0 && xip_line(rings[k].bundles[b].addr) == line) begin
            index = b;
            xip_redirect(rings[k].bundles[b].addr);
            xip_run(1);
            xip_park();
          end
        end
      end
      if (index < 0) tb_fail($sformatf("no bundle starts in line 0x%08h", line));
    end
    foreach (scrub_plants[i]) begin
      if (!scrub_plants[i].cache) continue;
      line = xip_line(scrub_plants[i].addr);
      reads = u_xmem.reads_of_line(line);
      if (scrub_plants[i].uncorrectable && reads == 0) begin
        tb_fail($sformatf("line 0x%08h with an uncorrectable word still hit after the scrub", line));
      end
      if (!scrub_plants[i].uncorrectable && reads != 0) begin
        tb_fail($sformatf("corrected line 0x%08h read %0d times after the scrub, expected hits", line, reads));
      end
    end
  end
  check_apb("scrub_find");
endtask

// scrub_counts

task automatic test_scrub_counts();
  gen_cfg          cfg;
  logic [31:0]     data;
  longint unsigned took;
  longint unsigned lengths[$];
  int unsigned     addr;
  int unsigned     start;
  logic [143:0]    clean[6];

  cfg = default_cfg();
  prog = new();
  prog.build_straight(cfg, TCM_BASE + 32'h200, 40);
  use_core_defaults();
  bring_up(prog, 1'b0, 1'b0);
  scrub_clear_status();
  scrub_read(REG_ECC_STATUS, data);
  start = data[31:16];

  // passes at two intervals with fetch idle, each within its bound
  for (int interval = 0; interval < 2; interval++) begin
    scrub_set_ctrl({20'd0, 4'(interval), 8'h03});
    scrub_wait_passes($sformatf("interval %0d, first", interval), 1, 2 * scrub_pass_bound(interval), took);
    scrub_wait_passes($sformatf("interval %0d, second", interval), 1, scrub_pass_bound(interval), took);
    lengths.push_back(took);
    tb_measure($sformatf("scrub_counts_pass_cycles_interval%0d", interval), $sformatf("%0d", took));
  end
  if (lengths[0] + 100 < scrub_pass_cycles(0, 0) || lengths[0] > scrub_pass_cycles(0, 0) + 100) begin
    tb_fail($sformatf("a clean pass at interval 0 took %0d cycles between two reads of PASSES, expected %0d", lengths[0],
                      scrub_pass_cycles(0, 0)));
  end
  if (lengths[1] < lengths[0] + lengths[0] / 2) begin
    tb_fail($sformatf("a pass took %0d cycles at interval 0 and %0d at interval 1", lengths[0], lengths[1]));
  end

  // scrub off: no pass
  scrub_set_ctrl(32'h0000_0001);
  scrub_read(REG_ECC_STATUS, data);
  if (!data[ECC_SCRUB_PASS]) tb_fail("SCRUB_PASS clear after passes");
  if (16'(data[31:16] - start) < 4) tb_fail($sformatf("PASSES moved from %0d to %0d over four passes", start, data[31:16]));
  start = data[31:16];
  u_apb.write_expect(REG_ECC_STATUS, 32'h0000_0010, 1'b0);
  repeat (2 * scrub_pass_bound(0)) @(posedge clk);
  scrub_read(REG_ECC_STATUS, data);
  if (data[31:16] != start || data[ECC_SCRUB_PASS]) tb_fail("the scrubber completed a pass while ECC_CTRL.SCRUB was clear");

  // SCRUB_PASS is sticky and W1C, a write of zero keeps it, and PASSES is read-only
  scrub_set_ctrl(ECC_CTRL_FAST);
  scrub_wait_passes("SCRUB_PASS again", 1, 2 * scrub_pass_bound(0), took);
  scrub_set_ctrl(32'h0000_0001);
  scrub_read(REG_ECC_STATUS, data);
  start = data[31:16];
  u_apb.write_expect(REG_ECC_STATUS, 32'hFFFF_FFEF, 1'b0);
  scrub_expect_status("write of zero to SCRUB_PASS", 5'b10000);
  u_apb.write_expect(REG_ECC_STATUS, 32'h0000_0010, 1'b0);
  scrub_expect_status("SCRUB_PASS cleared", 5'b00000);
  scrub_read(REG_ECC_STATUS, data);
  if (data[31:16] != start) tb_fail("a write of ECC_STATUS changed PASSES");

  // The CE count: one for each word that the scrubber corrects, two for a row with an error
  // in each word, then cleared by any write.
  @(negedge clk);
  for (int k = 0; k < 6; k++) begin
    addr = scrub_tcm_addr(k % 2, (k / 2) % 2, SCRUB_INIT_ROWS / 4 + 7 * k, 0);
    clean[k] = {bd_tcm_peek(addr + 8), bd_tcm_peek(addr)};
    scrub_flip_tcm(addr, rng_range(0, 63), 1'b0);
    if (k >= 4) scrub_flip_tcm(addr + 8, rng_range(0, 7), 1'b1);
  end
  u_apb.write_expect(REG_ECC_CE_COUNT, 32'd0, 1'b0);
  scrub_set_ctrl(ECC_CTRL_FAST);
  scrub_wait_passes("CE count", 2, 3 * scrub_pass_bound(0), took);
  for (int k = 0; k < 6; k++) begin
    addr = scrub_tcm_addr(k % 2, (k / 2) % 2, SCRUB_INIT_ROWS / 4 + 7 * k, 0);
    scrub_expect_word($sformatf("scrubbed row %0d, word 0", k), addr, clean[k][71:0]);
    scrub_expect_word($sformatf("scrubbed row %0d, word 1", k), addr + 8, clean[k][143:72]);
  end
  scrub_expect_count("scrubbed words", 8);
  scrub_expect_status("scrubbed words", 5'b10001);
  u_apb.read_expect(REG_ECC_UE_ADDR, 32'd0, 1'b0);
  u_apb.write_expect(REG_ECC_CE_COUNT, 32'hFFFF_FFFF, 1'b0);
  scrub_expect_count("CE count written", 0);
  scrub_wait_passes("clean pass", 1, 2 * scrub_pass_bound(0), took);
  scrub_expect_count("clean pass", 0);
  check_apb("scrub_counts");
endtask

// scrub_busy

task automatic test_scrub_busy();
  gen_cfg          cfg;
  int              pairs;
  longint unsigned cycles;
  longint unsigned took;
  int unsigned     worst;
  int unsigned     addr;
  ecc_codeword_t     clean;

  cfg = default_cfg();
  prog = new();
  prog.build_straight(cfg, BANK1 - 32'h300 + 2 * rng_range(0, 7), 150);
  use_core_defaults();
  scrub_fast = 1'b1;
  bring_up(prog);
  run_until_checked(50);

  // An error in a bank that fetch reads, then two passes while a ring across both banks runs
  // at one bundle a cycle.
  @(negedge clk);
  addr = scrub_tcm_addr(0, rng_range(0, 1), rng_range(0, SCRUB_INIT_ROWS / 2), rng_range(0, 1));
  clean = bd_tcm_peek(addr);
  scrub_flip_tcm(addr, rng_range(0, 63), 1'b0);
  u_core.clear_logs();
  scrub_wait_passes("scrub_busy", 2, 10 * scrub_pass_bound(0), took);
  tb_measure("scrub_busy_two_passes_cycles", $sformatf("%0d", took));
  stop_core();
  sequential_rate(1, u_core.deliver_log.size() - 1, pairs, cycles, worst);
  tb_measure("scrub_busy_throughput", ratio(pairs, cycles));
  if (pairs < 1000) tb_fail($sformatf("only %0d sequential pairs while the scrubber ran", pairs));
  if (cycles != longint'(pairs)) tb_fail($sformatf("%0d sequential bundles took %0d cycles while the scrubber ran", pairs, cycles));
  scrub_expect_word("scrub_busy corrected row", addr, clean);
  scrub_expect_count("scrub_busy", 1);
  scrub_fast = 1'b0;
endtask

// scrub_targets

task automatic test_scrub_targets();
  logic [31:0] data;
  scrub_fast = 1'b1;

  // The wake phase goes first, because it expects the decode model as a new run leaves it.
  test_wake();
  test_throughput();
  scrub_read(REG_ECC_STATUS, data);
  tb_measure("scrub_targets_passes_after_throughput", $sformatf("%0d", data[31:16]));
  test_redirect_latency();
  test_btb_bubble();
  test_loop_zero_overhead();
  scrub_read(REG_ECC_CTRL, data);
  if (data != ECC_CTRL_FAST) tb_fail($sformatf("ECC_CTRL 0x%08h at the end, not the shortest interval", data));
  scrub_fast = 1'b0;
endtask

// scrub_replay

longint unsigned scrub_enable_log[longint unsigned];
bit              scrub_enable_log_en;
bit              scrub_replay_before;

// Macro enables counted over the cycles the loop buffer replays. The first and last cycle of a
// replay are left out, because the fall-through fetch may start in the last one.
always @(posedge clk) begin
  int unsigned tcm_enables;
  int unsigned cache_enables;
  if (scrub_enable_log_en) begin
    if (bd_replaying() && scrub_replay_before) begin
      bd_enables(tcm_enables, cache_enables);
      scrub_enable_log[scrub_cycle] = tcm_enables + cache_enables;
    end
    scrub_replay_before = bd_replaying();
  end
end

task automatic test_scrub_replay();
  gen_cfg          cfg;
  loop_shape       shapes[$];
  longint unsigned worst;
  longint unsigned spans[$];
  longint unsigned took;
  longint unsigned sampled;
  longint unsigned during;
  int              failures;
  int unsigned     passes_start;
  int unsigned     passes_end;
  int unsigned     count;
  int unsigned     addr;
  ecc_codeword_t     clean;

  cfg = default_cfg();

  // a 64-bundle body whose replay lasts two passes at the shortest interval
  count = 2 * scrub_pass_bound(0) / 64 + 2;
  shapes.push_back(make_loop(count, 64));
  build_loop_program(cfg, shapes, TCM_BASE + 32'h400 + 2 * rng_range(0, 7));
  use_core_defaults();
  u_core.watchdog_limit = 400;
  scrub_fast = 1'b1;
  loop_bring_up(1'b0, 1'b1, 1'b0);

  // an error that the pass after the loop must correct
  @(negedge clk);
  addr = scrub_tcm_addr(1, rng_range(0, 1), rng_range(0, SCRUB_INIT_ROWS - 1), rng_range(0, 1));
  clean = bd_tcm_peek(addr);
  scrub_flip_tcm(addr, rng_range(0, 63), 1'b0);
  scrub_enable_log.delete();
  scrub_enable_log_en = 1'b1;
  boot_at(prog.entry);
  fork
    run_loop_cases("scrub_replay", shapes, 1'b0, worst, failures, spans);
    begin
      // PASSES read early and late in the replay, through APB, which uses no macro
      while (!bd_replaying()) @(posedge clk);
      repeat (20) @(posedge clk);
      scrub_passes(passes_start);
      repeat ((count - 2) * 64 - 100) @(posedge clk);
      if (!bd_replaying()) tb_fail("the replay ended before the loop count says");
      scrub_passes(passes_end);
    end
  join
  scrub_enable_log_en = 1'b0;
  if (failures != 0) tb_fail($sformatf("the loop took %0d cycles more than N x M with the scrubber running", worst));
  if (passes_end != passes_start) tb_fail($sformatf("PASSES moved from %0d to %0d during the replay", passes_start, passes_end));

  // no macro enable in a replay cycle, leaving out the first and the last
  during = 0;
  sampled = 0;
  foreach (scrub_enable_log[c]) begin
    if (!scrub_enable_log.exists(c - 1) || !scrub_enable_log.exists(c + 1)) continue;
    sampled++;
    if (scrub_enable_log[c] != scrub_enable_log[c - 1]) during++;
  end
  tb_measure("scrub_replay_cycles_sampled", $sformatf("%0d", sampled));
  tb_measure("scrub_replay_cycles_with_enables", $sformatf("%0d", during));
  if (sampled < longint'(count - 2) * 64) tb_fail($sformatf("replay seen in only %0d cycles", sampled));
  if (during != 0) tb_fail($sformatf("a TCM or cache macro was enabled in %0d replay cycles", during));

  // the scrubber goes on after the loop
  stop_core();
  scrub_wait_passes("scrub_replay after the loop", 2, 3 * scrub_pass_bound(0), took);
  scrub_expect_word("scrub_replay corrected row", addr, clean);
  scrub_fast = 1'b0;
endtask

// scrub_drop

// The cycle in which a TCM word changes in the macro, or 0 if it stays for the given cycles
task automatic scrub_watch_word(input int unsigned addr, input longint unsigned limit, output longint unsigned changed);
  ecc_codeword_t initial_word;
  initial_word = bd_tcm_peek(addr);
  changed = 0;
  for (longint unsigned n = 0; n < limit; n++) begin
    @(posedge clk);
    #1;
    if (bd_tcm_peek(addr) !== initial_word) begin
      changed = scrub_cycle;
      return;
    end
  end
endtask

// One trial: an error planted in word w of a row, and a full-strobe loader beat to the other
// word timed to reach the macro at a chosen cycle around the scrubber's write-back. The
// loader's data must survive whatever the scrubber does, and word w must decode to its clean
// data. The write-back is seen as the change of word w.
task automatic scrub_drop_trial(input int unsigned row_addr, input int w, input longint unsigned land_at,
                                input longint unsigned loader_latency, output longint unsigned landed,
                                output longint unsigned written_back);
  ecc_codeword_t clean;
  ecc_codeword_t planted;
  ecc_codeword_t word;
  logic [63:0] beat[$];
  logic [7:0]  strb[$];
  ecc_result_t result;
  logic [1:0]  resp;
  clean = bd_tcm_peek(row_addr + 8 * w);
  scrub_flip_tcm(row_addr + 8 * w, rng_range(0, 63), 1'b0);
  planted = bd_tcm_peek(row_addr + 8 * w);
  beat = '{{rng32(), rng32()}};
  strb = '{8'hFF};
  fork
    scrub_watch_word(row_addr + 8 * w, land_at + 60 - scrub_cycle, written_back);
    begin
      while (scrub_cycle + loader_latency < land_at) @(posedge clk);
      fork
        u_loader.write_burst(row_addr + 8 * (1 - w), 1'b0, beat, strb, resp);
        scrub_watch_word(row_addr + 8 * (1 - w), loader_latency + 20, landed);
      join
      if (resp != 2'b00) tb_fail($sformatf("loader beat to 0x%08h: response %0d", row_addr + 8 * (1 - w), resp));
    end
  join
  scrub_expect_word("loader word beside a scrubbed error", row_addr + 8 * (1 - w), ecc_codeword(beat[0]));
  word = bd_tcm_peek(row_addr + 8 * w);
  result = ecc_decode(word);
  if (result.status == ECC_UNCORRECTABLE || result.data !== clean[63:0]) begin
    tb_fail($sformatf("scrubbed word 0x%08h holds 0x%018h, clean 0x%018h", row_addr + 8 * w, word, clean));
  end
  // A write-back between the loader's read and write of the row is undone by that write.
  if (word !== clean && word !== planted) begin
    tb_fail($sformatf("word 0x%08h holds 0x%018h, neither clean 0x%018h nor as planted", row_addr + 8 * w, word, clean));
  end
  if (written_back == 0 && word !== planted) tb_fail($sformatf("word 0x%08h changed without a write-back seen", row_addr + 8 * w));
endtask

task automatic test_scrub_drop();
  gen_cfg          cfg;
  int unsigned     row_addr;
  int              w;
  logic [63:0]     beat[$];
  logic [7:0]      strb[$];
  logic [1:0]      resp;
  longint unsigned first;
  longint unsigned second;
  longint unsigned period;
  longint unsigned latency;
  longint unsigned issued;
  longint unsigned landed;
  longint unsigned writeback;
  longint unsigned written_back;
  int unsigned     drops;
  int unsigned     kept;

  cfg = default_cfg();
  prog = new();
  prog.build_straight(cfg, TCM_BASE + 32'h200, 40);
  use_core_defaults();
  bring_up(prog, 1'b0, 1'b0);
  row_addr = scrub_tcm_addr(1, rng_range(0, 1), rng_range(16, SCRUB_INIT_ROWS - 1), 0);
  w = rng_range(0, 1);

  // the loader's latency from the call to its row write, with the scrubber off
  beat = '{{rng32(), rng32()}};
  strb = '{8'hFF};
  scrub_set_ctrl(32'h0000_0901);
  repeat (10) @(posedge clk);
  issued = scrub_cycle;
  fork
    u_loader.write_burst(row_addr + 8 * (1 - w), 1'b0, beat, strb, resp);
    scrub_watch_word(row_addr + 8 * (1 - w), 40, landed);
  join
  if (landed == 0) tb_fail("loader beat never reached the macro");
  latency = landed - issued;
  tb_measure("scrub_drop_loader_latency", $sformatf("%0d", latency));

  // The pass length with fetch idle, from two write-backs of the same planted row. The
  // scrubber comes back to the row one pass after each write-back.
  scrub_set_ctrl(ECC_CTRL_FAST);
  @(negedge clk);
  scrub_flip_tcm(row_addr + 8 * w, rng_range(0, 63), 1'b0);
  scrub_watch_word(row_addr + 8 * w, 3 * scrub_pass_bound(0), first);
  @(negedge clk);
  scrub_flip_tcm(row_addr + 8 * w, rng_range(0, 63), 1'b0);
  scrub_watch_word(row_addr + 8 * w, 3 * scrub_pass_bound(0), second);
  if (first == 0 || second == 0) tb_fail("the scrubber did not write the planted row back");
  period = second - first;
  tb_measure("scrub_drop_pass_cycles", $sformatf("%0d", period));
  if (period != scrub_pass_cycles(0, 1)) begin
    tb_fail($sformatf("a pass with one corrected row and no cached line took %0d cycles, expected %0d", period,
                      scrub_pass_cycles(0, 1)));
  end
  writeback = second;

  // Loader writes that reach the row from six cycles before the expected write-back to four
  // after it. Those after the scrub read must drop the write-back, and a dropped one leaves
  // the error for the next pass.
  drops = 0;
  kept = 0;
  for (longint offset = -6; offset <= 4; offset++) begin
    writeback += period;
    @(negedge clk);
    scrub_drop_trial(row_addr, w, longint'(writeback) + offset, latency, landed, written_back);
    if (landed == 0) tb_fail($sformatf("loader beat %0d cycles from the write-back not seen in the macro", offset));
    $display("scrub_drop: loader write %0d cycles from the expected write-back, write-back %s",
             longint'(landed) - longint'(writeback),
             written_back ? $sformatf("%0d cycles from it", longint'(written_back) - longint'(writeback)) : "dropped");
    if (written_back != 0) kept++;
    else drops++;
    if (written_back != 0) writeback = written_back;

    // an error left in the row is corrected a pass later, which sets the next schedule
    if (ecc_decode(bd_tcm_peek(row_addr + 8 * w)).status != ECC_CLEAN) begin
      scrub_watch_word(row_addr + 8 * w, 2 * period, writeback);
      if (writeback == 0) tb_fail("the scrubber never corrected the row after a dropped write-back");
      if (ecc_decode(bd_tcm_peek(row_addr + 8 * w)).status != ECC_CLEAN) tb_fail("row not clean a pass after a dropped write-back");
    end
  end
  tb_measure("scrub_drop_dropped_write_backs", $sformatf("%0d", drops));
  tb_measure("scrub_drop_kept_write_backs", $sformatf("%0d", kept));
  if (drops == 0) tb_fail("no loader write met the scrubber between its read and its write-back");
  if (kept == 0) tb_fail("every loader write dropped the write-back, so the sweep missed the window's ends");
  check_apb("scrub_drop");
endtask

// scrub_drop_fill

// Changes of a cache word in the macro, cycle and value, over the given cycles
task automatic scrub_watch_cache(input int way, input int unsigned addr, input longint unsigned cycles,
                                 output longint unsigned at[$], output ecc_codeword_t values[$]);
  ecc_codeword_t last;
  ecc_codeword_t now;
  at.delete();
  values.delete();
  bd_cache_peek(way, addr, last);
  for (longint unsigned n = 0; n < cycles; n++) begin
    @(posedge clk);
    #1;
    bd_cache_peek(way, addr, now);
    if (now !== last) begin
      at.push_back(scrub_cycle);
      values.push_back(now);
      last = now;
    end
  end
endtask

// the first write-back of a planted error in a cache word, or 0
task automatic scrub_cache_writeback(input int way, input int unsigned addr, input longint unsigned limit,
                                     output longint unsigned at);
  ecc_codeword_t planted;
  ecc_codeword_t now;
  bd_cache_peek(way, addr, planted);
  at = 0;
  for (longint unsigned n = 0; n < limit && at == 0; n++) begin
    @(posedge clk);
    #1;
    bd_cache_peek(way, addr, now);
    if (now !== planted) at = scrub_cycle;
  end
endtask

function automatic ecc_codeword_t scrub_image_word(input int unsigned addr);
  logic [63:0] data;
  for (int b = 0; b < 8; b++) data[8*b +: 8] = model.read_byte((addr & ~32'h7) + b);
  return ecc_codeword(data);
endfunction

// fetch a little of one of the two programs, then park and stop, so fetch leaves the macros
task automatic scrub_fill_visit(input code_image p);
  u_core.active = 1'b1;
  xip_redirect(p.entry);
  xip_run(2);
  xip_park();
  stop_core();
  repeat (10) @(posedge clk);
endtask

// Two lines of one set, each holding a two-bundle ring, with way 1 locked, so every fill of
// the set goes into way 0. Line X is cached with an error planted in one word, and a miss on
// line Y is timed so that its fill writes the word's row from four cycles before the
// scrubber's expected write-back to six after it. The victim is cleared a few cycles before
// the row write, so the sweep reaches further after the write-back than before it. Whatever the order, the row must end with
// line Y's data, and fetch of line Y must deliver its own bundles.
task automatic test_scrub_drop_fill();
  gen_cfg          cfg;
  code_image       progs[2];
  int unsigned     lines[2];
  int unsigned     addr;
  int unsigned     target;
  int              way;
  longint unsigned first;
  longint unsigned second;
  longint unsigned period;
  longint unsigned latency;
  longint unsigned issued;
  longint unsigned writeback;
  longint unsigned at[$];
  ecc_codeword_t   values[$];
  ecc_codeword_t   word;
  int unsigned     direct;
  int unsigned     kept;

  if (!XIP_EN) tb_fail("scrub_drop_fill needs the cache");
  cfg = default_cfg();
  cfg.max_slots = 2;
  lines[0] = XIP_BASE + 32 * rng_range(8, 120);
  lines[1] = lines[0] + XIP_WAY_STRIDE;
  foreach (progs[k]) begin
    do begin
      progs[k] = new();
      progs[k].build_straight(cfg, lines[k], 2);
    end while (progs[k].limit > lines[k] + 32);
  end
  xip_clear_env();
  xip_set_region(0, XIP_BASE, XIP_BASE + 2 * XIP_PAGE - 1, 1'b1, 1'b0, 1'b0, 1'b0, 32'd0);
  xip_ext_images = {progs[0], progs[1]};
  xip_prefetch = 1'b0;
  use_core_defaults();
  u_core.watchdog_limit = 1000;
  u_xmem.latency_min = 8;
  u_xmem.latency_max = 8;
  xip_setup(progs[0], 32'd0);
  xip_park();
  stop_core();
  u_apb.write_expect(REG_CACHE_LOCK, 32'h0000_0002, 1'b0);
  scrub_set_ctrl(ECC_CTRL_FAST);
  addr = lines[0] + 16 * rng_range(0, 1) + 8 * rng_range(0, 1);
  target = lines[1] + (addr & 32'h1F);
  scrub_fill_visit(progs[0]);
  scrub_way_of(addr, way);
  if (way != 0) tb_fail($sformatf("line 0x%08h cached in way %0d with way 1 locked", lines[0], way));

  // the pass length, from two write-backs of the planted word
  @(negedge clk);
  bd_cache_flip(0, addr, rng_range(0, 63));
  scrub_cache_writeback(0, addr, 3 * scrub_pass_bound(0), first);
  @(negedge clk);
  bd_cache_flip(0, addr, rng_range(0, 63));
  scrub_cache_writeback(0, addr, 3 * scrub_pass_bound(0), second);
  if (first == 0 || second == 0) tb_fail("the scrubber did not write the planted cache word back");
  period = second - first;
  tb_measure("scrub_drop_fill_pass_cycles", $sformatf("%0d", period));
  // fetch ahead of the ring may have cached more lines, each of which adds two cycles
  if (period < scrub_pass_cycles(1, 1) || (period - scrub_pass_cycles(0, 1)) % 2 != 0) begin
    tb_fail($sformatf("a pass with one corrected row took %0d cycles, not %0d plus two for each cached line", period,
                      scrub_pass_cycles(0, 1)));
  end
  tb_measure("scrub_drop_fill_cached_lines", $sformatf("%0d", (period - scrub_pass_cycles(0, 1)) / 2));

  // the latency from a redirect to line Y to the fill's write of the row
  u_core.active = 1'b1;
  issued = scrub_cycle;
  fork
    u_core.redirect(progs[1].entry);
    scrub_watch_cache(0, addr, 60, at, values);
  join
  if (at.size() == 0) tb_fail("the fill of line Y never wrote the row");
  latency = at[0] - issued;
  tb_measure("scrub_drop_fill_latency", $sformatf("%0d", latency));
  xip_run(2);
  xip_park();
  stop_core();

  // the sweep
  direct = 0;
  kept = 0;
  for (longint offset = -4; offset <= 6; offset++) begin
    scrub_fill_visit(progs[0]);
    scrub_way_of(addr, way);
    if (way != 0) tb_fail($sformatf("line 0x%08h cached again in way %0d", lines[0], way));
    @(negedge clk);
    bd_cache_flip(0, addr, rng_range(0, 63));
    scrub_cache_writeback(0, addr, 3 * scrub_pass_bound(0), writeback);
    if (writeback == 0) tb_fail("the scrubber did not write the planted cache word back");
    @(negedge clk);
    bd_cache_flip(0, addr, rng_range(0, 63));
    writeback += period;
    while (scrub_cycle + longint'(latency) < longint'(writeback) + offset) @(posedge clk);
    u_core.active = 1'b1;
    fork
      u_core.redirect(progs[1].entry);
      scrub_watch_cache(0, addr, latency + 40, at, values);
    join
    if (at.size() == 0) tb_fail($sformatf("fill %0d cycles from the write-back never wrote the row", offset));
    if (values[values.size() - 1] !== scrub_image_word(target)) begin
      tb_fail($sformatf("fill %0d cycles from the write-back: row holds 0x%018h, line Y's word 0x%018h", offset,
                        values[values.size() - 1], scrub_image_word(target)));
    end
    if (at.size() == 1) direct++;
    else kept++;
    $display("scrub_drop_fill: fill %0d cycles from the expected write-back, %0d changes of the word", 
             longint'(at[at.size() - 1]) - longint'(writeback), at.size());
    xip_run(4);
    xip_park();
    stop_core();
    bd_cache_peek(0, target, word);
    if (word !== scrub_image_word(target)) tb_fail($sformatf("word 0x%08h of line Y changed after its fill", target));
  end
  tb_measure("scrub_drop_fill_direct_fills", $sformatf("%0d", direct));
  tb_measure("scrub_drop_fill_after_write_back", $sformatf("%0d", kept));
  if (direct == 0 || kept == 0) tb_fail("the sweep did not reach both sides of the scrubber's write-back");
  check_apb("scrub_drop_fill");
endtask

// dispatch

task automatic run_scrub_test(input string test, output bit found);
  found = 1'b1;
  case (test)
    "ecc_init_partial": fork test_ecc_init_partial(); join
    "ecc_loader":       fork test_ecc_loader(); join
    "ecc_regs":         fork test_ecc_regs(); join
    "ecc_reset":        fork test_ecc_reset(); join
    "scrub_find":       fork test_scrub_find(); join
    "scrub_drop":       fork test_scrub_drop(); join
    "scrub_drop_fill":  fork test_scrub_drop_fill(); join
    "scrub_counts":     fork test_scrub_counts(); join
    "scrub_busy":       fork test_scrub_busy(); join
    "scrub_targets":    fork test_scrub_targets(); join
    "scrub_replay":     fork test_scrub_replay(); join
    default: found = 1'b0;
  endcase
endtask
