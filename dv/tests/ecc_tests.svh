// ECC tests of the fetch path, included in tb_top

localparam logic [31:0] ECC_STATUS_TCM_CE = 32'h01;
localparam logic [31:0] ECC_STATUS_TCM_UE = 32'h02;
localparam logic [31:0] ECC_STATUS_CACHE_CE = 32'h04;
localparam logic [31:0] ECC_STATUS_CACHE_UE = 32'h08;
localparam logic [31:0] ECC_STATUS_STICKY = 32'h1F;

localparam int unsigned ECC_RETRY_COST = 3;
localparam logic [2:0] ECC_FAULT = 3'd6;

// The scrubber is off in these tests. A scrub read of a row that holds a planted error would
// correct it before fetch uses it, so a case would lose its retry.
localparam logic [31:0] ECC_CTRL_NO_SCRUB = 32'h0000_0901;

// one timed run: the bundles presented after a redirect and their cycles from it
class ecc_run;
  int unsigned addr[$];
  int unsigned rel[$];
endclass

int unsigned     ecc_park_addr;
int unsigned     ecc_cases_run;

// What the sweeps reached, checked at the end of each test, since a sweep can skip a case
int unsigned     ecc_cover_word[3][2][2];  // word of the bundle x data/check x TCM/cache
int unsigned     ecc_cover_straddle_row;
int unsigned     ecc_cover_straddle_block;
int unsigned     ecc_cover_stuck[2][2][2];  // unit x half x data/check, TCM
int unsigned     ecc_cover_stuck_cache[2][2][2];

// place of a word in its array

function automatic int unsigned ecc_tcm_bank(int unsigned addr);
  /* verilator no_inline_task */
  return ((addr - TCM_BASE) / TCM_BANK_BYTES) & 1;
endfunction

function automatic int unsigned ecc_half(int unsigned addr);
  /* verilator no_inline_task */
  return (addr >> 4) & 1;
endfunction

function automatic int unsigned ecc_tcm_row(int unsigned addr);
  /* verilator no_inline_task */
  return ((addr - TCM_BASE) % TCM_BANK_BYTES) >> 5;
endfunction

function automatic int unsigned ecc_cache_set(int unsigned addr);
  /* verilator no_inline_task */
  return (addr >> 5) & 127;
endfunction

function automatic int unsigned ecc_word_of(int unsigned addr);
  /* verilator no_inline_task */
  return addr & ~32'd7;
endfunction

// register access

task automatic ecc_read(input logic [11:0] offset, output logic [31:0] data);
  bit slverr;
  u_apb.read(offset, data, slverr);
  if (slverr) tb_fail($sformatf("ECC register 0x%03h read with an error response", offset));
endtask

task automatic ecc_write(input logic [11:0] offset, input logic [31:0] data);
  u_apb.write_expect(offset, data, 1'b0);
  check_apb($sformatf("ECC register 0x%03h", offset));
endtask

task automatic ecc_registers_quiet();
  ecc_write_ctrl(ECC_CTRL_NO_SCRUB);
  ecc_write(REG_ECC_STATUS, ECC_STATUS_STICKY);
  ecc_write(REG_ECC_CE_COUNT, 32'd0);
  model.ecc_status_clear(ECC_STATUS_STICKY);
  model.ecc_ce_count = 0;
endtask

task automatic ecc_ce_count(output int unsigned count);
  logic [31:0] data;
  ecc_read(REG_ECC_CE_COUNT, data);
  count = data;
endtask

// Checks the sticky status bits against the expected set and clears them
task automatic ecc_expect_status(input string label, input logic [31:0] expected);
  logic [31:0] data;
  ecc_read(REG_ECC_STATUS, data);
  if ((data & ECC_STATUS_STICKY & ~32'h10) !== expected) begin
    tb_fail($sformatf("%s: ECC_STATUS 0x%08h, expected error bits 0x%02h", label, data, expected));
  end
  ecc_write(REG_ECC_STATUS, ECC_STATUS_STICKY);
endtask

// programs

function automatic bundle_desc ecc_add_plain(code_image p, int unsigned addr, int len);
  bundle_desc b;
  b = new();
  if (!p.shape(b, len, 1'b0, DECOMP_EN)) void'(p.shape(b, (len < 3) ? 3 : len - 1, 1'b0, DECOMP_EN));
  b.addr = addr;
  b.decode = 2'(rng32());
  p.add_placed(b);
  return b;
endfunction

function automatic bundle_desc ecc_add_jump(code_image p, int unsigned addr, int unsigned target);
  bundle_desc b;
  b = new();
  b.slots = 1;
  b.ctrl = CTRL_JUMP;
  b.hint = 1'b1;
  b.addr = addr;
  b.target_addr = target;
  b.decode = 2'(rng32());
  p.add_placed(b);
  return b;
endfunction

// Straight code with a bundle of every length at every parcel offset of a packet, each after
// fillers that move it there, then a jump back to the start. Bundle indices of the swept
// bundles go to cases.
function automatic code_image ecc_sweep_program(input int unsigned start, output int cases[$]);
  code_image   p;
  bundle_desc  b;
  bundle_desc  probe;
  int unsigned addr;
  int          offset;
  int          delta;
  int          order[$];
  p = new();
  p.base = start;
  p.entry = start;
  p.limit = start;
  addr = start;
  cases.delete();
  repeat (3) begin
    b = ecc_add_plain(p, addr, rng_range(2, 9));
    addr += 2 * b.len();
  end
  for (int n = 0; n < 64; n++) order.push_back(n);
  ecc_shuffle(order);
  foreach (order[i]) begin
    probe = new();
    if (!p.shape(probe, 2 + order[i] / 8, 1'b0, DECOMP_EN)) continue;
    offset = order[i] % 8;
    delta = (offset - int'(packet_offset(addr)) + 8) % 8;
    if (delta == 1) delta = 9;
    if (delta != 0) begin
      b = ecc_add_plain(p, addr, delta);
      addr += 2 * b.len();
      if (packet_offset(addr) != offset) begin
        b = ecc_add_plain(p, addr, (offset - int'(packet_offset(addr)) + 8) % 8 + 8);
        addr += 2 * b.len();
      end
    end
    b = ecc_add_plain(p, addr, 2 + order[i] / 8);
    if (packet_offset(addr) == offset && b.len() == 2 + order[i] / 8) cases.push_back(b.index);
    addr += 2 * b.len();
  end
  repeat (6) begin
    b = ecc_add_plain(p, addr, rng_range(2, 9));
    addr += 2 * b.len();
  end
  void'(ecc_add_jump(p, addr, start));
  p.main_count = p.bundles.size();
  return p;
endfunction

// A spin loop (a jump to itself) to wait in between runs. Fetch reads its bank in every cycle
// there, so the loader, which yields to fetch, reaches only the other bank.
function automatic code_image ecc_spin_program(input int unsigned addr);
  code_image p;
  p = new();
  p.base = addr;
  p.entry = addr;
  p.limit = addr;
  void'(ecc_add_jump(p, addr, addr));
  return p;
endfunction

task automatic ecc_load_spin(input int unsigned addr);
  xip_load_image(ecc_spin_program(addr));
  ecc_park_addr = addr;
endtask

// Shuffled from the testbench's own random source, so every simulator builds the same program
function automatic void ecc_shuffle(ref int items[$]);
  int j;
  int swap;
  for (int i = items.size() - 1; i > 0; i--) begin
    j = rng_range(0, i);
    swap = items[i];
    items[i] = items[j];
    items[j] = swap;
  end
endfunction

// a bundle uses the bytes from its address to its end
function automatic bit ecc_uses(bundle_desc b, int unsigned word);
  return b.addr < word + 8 && b.addr + 2 * b.len() > word;
endfunction

function automatic int ecc_first_word(bundle_desc b);
  /* verilator no_inline_task */
  return ecc_word_of(b.addr);
endfunction

function automatic int ecc_last_word(bundle_desc b);
  return ecc_word_of(b.addr + 2 * b.len() - 1);
endfunction

// the last bundle starting in the packet before the given bundle's first packet, or -1
function automatic int ecc_block_lead(code_image p, int index);
  /* verilator no_inline_task */
  int unsigned packet;
  int          found;
  packet = p.bundles[index].addr >> 4;
  found = -1;
  for (int i = index - 1; i >= 0 && i >= index - 12; i--) begin
    if ((p.bundles[i].addr >> 4) == packet - 1) begin
      found = i;
      break;
    end
    if ((p.bundles[i].addr >> 4) < packet - 1) break;
  end
  return found;
endfunction

// timed runs

task automatic ecc_park();
  u_core.redirect(ecc_park_addr);
  repeat (12) @(posedge clk);
endtask

// Redirects to target and takes the first count presentations after the redirect cycle. The
// decode model's logs are emptied first, because the spin loop fills them between runs.
task automatic ecc_timed_run(input string label, input int unsigned target, input int count, output ecc_run run);
  longint unsigned at;
  int              first;
  int              waited;
  run = new();
  u_core.clear_logs();
  u_core.redirect(target);
  at = u_core.last_redirect;
  waited = 0;
  forever begin
    @(posedge clk);
    waited++;
    first = present_after(at);
    if (first >= 0 && u_core.present_log.size() - first >= count) break;
    if (waited > 40 + 8 * count) tb_fail($sformatf("%s: %0d bundles not presented after the redirect to 0x%08h",
                                                    label, count, target));
  end
  for (int i = first; i < first + count; i++) begin
    run.addr.push_back(u_core.present_log[i].addr);
    run.rel.push_back(32'(u_core.present_log[i].cycle - at));
  end
  ecc_park();
endtask

// The run with an error must present the same bundles, each before the first user of the word
// in the cycle of the reference run and each from it on exactly shift cycles later
function automatic void ecc_compare_runs(input string label, input ecc_run reference, input ecc_run seen,
                                         input int first_user, input int unsigned shift);
  int unsigned expected;
  if (reference.addr.size() != seen.addr.size()) tb_fail($sformatf("%s: run lengths differ", label));
  foreach (reference.addr[i]) begin
    expected = reference.rel[i] + ((first_user >= 0 && i >= first_user) ? shift : 0);
    if (seen.addr[i] != reference.addr[i]) begin
      tb_fail($sformatf("%s: bundle %0d of the run is 0x%08h, expected 0x%08h", label, i, seen.addr[i],
                        reference.addr[i]));
    end
    if (seen.rel[i] != expected) begin
      tb_fail($sformatf("%s: bundle 0x%08h presented %0d cycles after the redirect, expected %0d (%0d without the error)",
                        label, seen.addr[i], seen.rel[i], expected, reference.rel[i]));
    end
  end
endfunction

// index into a run of the first bundle that uses the word, or -1
function automatic int ecc_first_user(code_image p, int start_index, int count, int unsigned word);
  for (int i = 0; i < count && start_index + i < p.bundles.size(); i++) begin
    if (ecc_uses(p.bundles[start_index + i], word)) return i;
  end
  return -1;
endfunction

// One loader burst, in the design and in the model
task automatic ecc_loader_burst(input string label, input logic [31:0] addr, input logic [63:0] data[$],
                                input logic [7:0] strb[$], input logic [1:0] expected = 2'b00);
  bit [63:0]  model_data[$];
  bit [7:0]   model_strb[$];
  logic [1:0] resp;
  logic [1:0] model_resp;
  foreach (data[i]) begin
    model_data.push_back(data[i]);
    model_strb.push_back(strb[i]);
  end
  u_loader.write_burst(addr, 1'b0, data, strb, resp);
  model_resp = model.loader_write_burst(addr, 1'b0, model_data, model_strb);
  if (resp !== expected || model_resp !== expected) begin
    tb_fail($sformatf("%s: loader write at 0x%08h answered %0d, model %0d, expected %0d", label, addr, resp,
                      model_resp, expected));
  end
endtask

// The row holding a word is written again with the image's bytes, both beats in full, which
// clears planted flips and removes the row's correction-buffer entry.
task automatic ecc_restore_row(input code_image p, input int unsigned word);
  logic [63:0] data[$];
  logic [7:0]  strb[$];
  logic [31:0] first;
  first = word & ~32'hF;
  data = {model.image_word(first), model.image_word(first + 8)};
  strb = {8'hFF, 8'hFF};
  ecc_loader_burst("row restore", first, data, strb);
endtask

// test programs placed in the TCM and the external window

localparam logic [31:0] ECC_TCM_CODE = TCM_BASE + 32'h1000;
localparam logic [31:0] ECC_SPIN_OFFSET = 32'h0000_0200;
localparam logic [31:0] ECC_EXT_CODE = TCM_BASE + 32'h0010_0000 + 32'h200;

// Errors through the RAM backdoor. A bit index of 0 to 63 is a data bit of the word at addr, 64
// to 71 one of its check bits. TCM errors go into the model too.

task automatic ecc_flip(input bit cache, input int unsigned way, input int unsigned addr, input int bit_index);
  if (cache) bd_cache_flip(way, addr, bit_index);
  else bd_tcm_flip(addr, bit_index);
endtask

task automatic ecc_peek(input bit cache, input int unsigned way, input int unsigned addr, output logic [63:0] data,
                        output logic [7:0] check);
  ecc_codeword_t word;
  if (cache) bd_cache_peek(way, addr, word);
  else word = bd_tcm_peek(addr);
  data = word[63:0];
  check = word[71:64];
endtask

// A stuck bit reads as the inverse of what the word holds now, so it is an error at once.
task automatic ecc_stick(input bit cache, input int unsigned way, input int unsigned addr, input int bit_index);
  ecc_codeword_t word;
  if (cache) begin
    bd_cache_peek(way, addr, word);
    bd_cache_stick(way, addr, bit_index, !word[bit_index]);
  end else begin
    word = bd_tcm_peek(addr);
    bd_tcm_stick(addr, bit_index, !word[bit_index]);
  end
endtask

task automatic ecc_unstick(input bit cache);
  if (cache) bd_cache_unstick_all();
  else bd_tcm_unstick_all();
endtask

// the way of the cache that holds the word of addr with the model's bytes, or -1
task automatic ecc_cache_way(input int unsigned addr, output int found);
  logic [63:0] data;
  logic [7:0]  check;
  found = -1;
  for (int way = 0; way < 2; way++) begin
    ecc_peek(1'b1, way, addr, data, check);
    if (data === model.image_word(addr)) found = (found < 0) ? way : -2;
  end
endtask

// Reads and writes of one watched row, by cycle of the testbench's clock count. The enables are
// the RAM wrapper's ports.
bit              ecc_watch_en;
bit              ecc_watch_cache;
int unsigned     ecc_watch_unit;
int unsigned     ecc_watch_half;
int unsigned     ecc_watch_row;
longint unsigned ecc_watch_reads[$];
longint unsigned ecc_watch_writes[$];
logic [143:0]    ecc_watch_data[$];  // row written, check bits above the data

// The decode model's cycle number of the current clock edge, free of the order in which the
// processes of one edge run
function automatic longint unsigned ecc_now();
  /* verilator no_inline_task */
  return longint'(($time + 5) / 10);
endfunction

function automatic void ecc_watch(bit cache, int unsigned unit, int unsigned addr);
  ecc_watch_cache = cache;
  ecc_watch_unit = unit;
  ecc_watch_half = ecc_half(addr);
  ecc_watch_row = cache ? ecc_cache_set(addr) : ecc_tcm_row(addr);
  ecc_watch_reads.delete();
  ecc_watch_writes.delete();
  ecc_watch_data.delete();
  ecc_watch_en = 1'b1;
endfunction

function automatic void ecc_note_access(bit cache, int unsigned unit, int unsigned half, int unsigned row,
                                        logic write, logic [143:0] data);
  if (!ecc_watch_en || cache != ecc_watch_cache || unit != ecc_watch_unit || half != ecc_watch_half
      || row != ecc_watch_row) begin
    return;
  end
  if (write) begin
    ecc_watch_writes.push_back(ecc_now());
    ecc_watch_data.push_back(data);
  end else begin
    ecc_watch_reads.push_back(ecc_now());
  end
endfunction

// The netlist has no RAM models to watch.
`ifndef GSI_NETLIST
for (genvar bank = 0; bank < 2; bank++) begin : g_ecc_tcm_watch
  for (genvar half = 0; half < 2; half++) begin : g_half
    always @(posedge clk) begin
      if (rst_n && u_dut.u_tcm.g_bank[bank].g_half[half].u_ram.i_en === 1'b1) begin
        ecc_note_access(1'b0, bank, half, u_dut.u_tcm.g_bank[bank].g_half[half].u_ram.i_addr,
                        u_dut.u_tcm.g_bank[bank].g_half[half].u_ram.i_we,
                        u_dut.u_tcm.g_bank[bank].g_half[half].u_ram.i_wdata);
      end
    end
  end
end

if (XIP_EN) begin : g_ecc_cache_watch
  for (genvar way = 0; way < 2; way++) begin : g_way
    for (genvar half = 0; half < 2; half++) begin : g_half
      always @(posedge clk) begin
        if (rst_n && u_dut.g_xip.u_xip.u_icache.u_writer.g_way_ram[way].g_half_ram[half].u_data.i_en === 1'b1) begin
          ecc_note_access(1'b1, way, half, u_dut.g_xip.u_xip.u_icache.u_writer.g_way_ram[way].g_half_ram[half].u_data.i_addr,
                          u_dut.g_xip.u_xip.u_icache.u_writer.g_way_ram[way].g_half_ram[half].u_data.i_we,
                          u_dut.g_xip.u_xip.u_icache.u_writer.g_way_ram[way].g_half_ram[half].u_data.i_wdata);
        end
      end
    end
  end
end
`endif

// single-bit errors

// Reference run, run with one flipped bit, run again with the row in the correction buffer
task automatic ecc_single_case(input string label, input code_image p, input bit cache, input int target_index,
                               input int unsigned word, input int bit_index);
  ecc_run      reference;
  ecc_run      seen;
  ecc_run      after;
  int          first_user;
  int          count;
  int          way;
  int unsigned target;
  int unsigned count_before;
  int unsigned now;
  target = p.bundles[target_index].addr;
  first_user = ecc_first_user(p, target_index, 16, word);
  if (first_user < 0) tb_fail($sformatf("%s: no bundle after 0x%08h uses word 0x%08h", label, target, word));
  count = first_user + 4;

  way = 0;
  if (cache) begin
    ecc_timed_run(label, target, count, reference);
    ecc_cache_way(word, way);
    if (way < 0) tb_fail($sformatf("%s: word 0x%08h not found in exactly one way", label, word));
  end
  ecc_timed_run(label, target, count, reference);
  if (reference.rel[0] != 4) begin
    tb_fail($sformatf("%s: redirect to 0x%08h without an error presented it after %0d cycles", label, target,
                      reference.rel[0]));
  end

  ecc_ce_count(count_before);
  ecc_flip(cache, way, word, bit_index);
  ecc_timed_run(label, target, count, seen);
  ecc_compare_runs(label, reference, seen, first_user, ECC_RETRY_COST);
  ecc_ce_count(now);
  if (now != count_before + 1) begin
    tb_fail($sformatf("%s: ECC_CE_COUNT went from %0d to %0d for one corrected word", label, count_before, now));
  end
  ecc_expect_status(label, cache ? ECC_STATUS_CACHE_CE : ECC_STATUS_TCM_CE);

  ecc_timed_run(label, target, count, after);
  ecc_compare_runs({label, ", fetched again"}, reference, after, -1, 0);
  ecc_ce_count(now);
  if (now != count_before + 1) tb_fail($sformatf("%s: ECC_CE_COUNT moved on the second fetch of the row", label));
  ecc_expect_status({label, ", fetched again"}, 32'd0);
  ecc_cases_run++;

  if (cache) ecc_invalidate_line(word);
  else ecc_restore_row(p, word);
endtask

// Every word of every swept bundle, a data bit and a check bit each. A bundle across two packets
// is reached once from its own packet and once from the packet before, where it also runs across
// two fetch blocks.
task automatic ecc_single_sweep(input string label, input code_image p, input int cases[$], input bit cache);
  bundle_desc b;
  int         lead;
  int         targets[$];
  int         word_index;
  string      name;
  foreach (cases[k]) begin
    b = p.bundles[cases[k]];
    targets = {cases[k]};
    lead = ecc_block_lead(p, cases[k]);
    if ((b.addr >> 4) != ((b.addr + 2 * b.len() - 1) >> 4)) begin
      ecc_cover_straddle_row++;
      if (lead >= 0) targets.push_back(lead);
    end
    foreach (targets[t]) begin
      word_index = 0;
      for (int unsigned word = ecc_first_word(b); word <= ecc_last_word(b); word += 8) begin
        for (int kind = 0; kind < 2; kind++) begin
          name = $sformatf("%s bundle 0x%08h len %0d word %0d %s%s", label, b.addr, b.len(), word_index,
                           kind ? "check bit" : "data bit", (t != 0) ? " from the packet before" : "");
          ecc_single_case(name, p, cache, targets[t], word, kind ? rng_range(64, 71) : rng_range(0, 63));
          ecc_cover_word[word_index][kind][cache]++;
          if (t != 0) ecc_cover_straddle_block++;
        end
        word_index++;
      end
    end
  end
endtask

task automatic test_ecc_single();
  code_image p;
  code_image moved;
  int        cases[$];

  p = ecc_sweep_program(ECC_TCM_CODE + 2 * rng_range(0, 7), cases);
  prog = p;
  use_core_defaults();
  bring_up(p, 1'b0, 1'b0);
  ecc_registers_quiet();
  ecc_load_spin(BANK1 + ECC_SPIN_OFFSET);
  boot_at(ecc_park_addr);
  repeat (20) @(posedge clk);
  ecc_single_sweep("TCM bank 0", p, cases, 1'b0);

  // the same code in the other bank
  ecc_load_spin(TCM_BASE + ECC_SPIN_OFFSET);
  ecc_park();
  moved = xip_clone(p, TCM_BANK_BYTES);
  xip_load_image(moved);
  prog = moved;
  u_core.prog = moved;
  ecc_single_sweep("TCM bank 1", moved, cases, 1'b0);
  tb_measure("ecc_single_tcm_cases", $sformatf("%0d", ecc_cases_run));

  if (XIP_EN) begin
    ecc_single_cache(cases);
  end
  stop_core();
  tb_measure("ecc_single_cases", $sformatf("%0d", ecc_cases_run));
  for (int array = 0; array < (XIP_EN ? 2 : 1); array++) begin
    for (int word = 0; word < 3; word++) begin
      for (int kind = 0; kind < 2; kind++) begin
        if (ecc_cover_word[word][kind][array] == 0) begin
          tb_fail($sformatf("no %s bit error in word %0d of a bundle in the %s", kind ? "check" : "data", word,
                            array ? "cache" : "TCM"));
        end
      end
    end
  end
  if (ecc_cover_straddle_row == 0 || ecc_cover_straddle_block == 0) tb_fail("no bundle across two rows or two blocks");
endtask

// external code run from the cache, the spin loop in the TCM
task automatic ecc_single_cache(output int cases[$]);
  code_image p;
  p = ecc_sweep_program(ECC_EXT_CODE + 2 * rng_range(0, 7), cases);
  ecc_xip_bring_up(p);
  ecc_single_sweep("cache", p, cases, 1'b1);
endtask

task automatic ecc_xip_bring_up(input code_image p);
  xip_clear_env();
  xip_set_region(0, p.base & ~32'hFFF, (p.limit | 32'hFFF) + 32'h1000, 1'b1, 1'b0, 1'b0, 1'b0, 32'd0);
  xip_ext_images = {p};
  use_core_defaults();
  u_core.watchdog_limit = 1000;
  xip_setup(p, 32'd0);
  u_core.prog = p;
  prog = p;
  ecc_park_addr = XIP_PARK;
  ecc_registers_quiet();
  ecc_park();
endtask

// stuck bits

// The line of addr is installed in the given way, the other way locked meanwhile
task automatic ecc_install_in_way(input string label, input int unsigned target, input int count, input int way,
                                  input int unsigned word);
  ecc_run run;
  int     found;
  u_apb.write_expect(REG_CACHE_LOCK, 32'(1 << (1 - way)), 1'b0);
  ecc_invalidate_line(word);
  ecc_timed_run(label, target, count, run);
  u_apb.write_expect(REG_CACHE_LOCK, 32'd0, 1'b0);
  check_apb("cache lock");
  ecc_cache_way(word, found);
  if (found != way) begin
    tb_fail($sformatf("%s: line of 0x%08h not installed in way %0d with the other way locked", label, word, way));
  end
endtask

// A stuck bit is read wrong on every read. The bundle is retried once and later fetches of the
// row cost nothing, before and after the entry's write-back.
task automatic ecc_stuck_case(input string label, input code_image p, input bit cache, input int way,
                              input int target_index, input int unsigned word, input int bit_index);
  ecc_run      reference;
  ecc_run      seen;
  int          first_user;
  int          count;
  int unsigned target;
  int unsigned count_before;
  int unsigned now;
  target = p.bundles[target_index].addr;
  first_user = ecc_first_user(p, target_index, 16, word);
  if (first_user < 0) tb_fail($sformatf("%s: no bundle after 0x%08h uses word 0x%08h", label, target, word));
  count = first_user + 4;
  if (cache) ecc_install_in_way(label, target, count, way, word);
  ecc_timed_run(label, target, count, reference);
  if (reference.rel[0] != 4) tb_fail($sformatf("%s: redirect without an error took %0d cycles", label, reference.rel[0]));

  ecc_ce_count(count_before);
  ecc_stick(cache, way, word, bit_index);
  ecc_timed_run(label, target, count, seen);
  ecc_compare_runs(label, reference, seen, first_user, ECC_RETRY_COST);
  for (int round = 0; round < 3; round++) begin
    ecc_timed_run(label, target, count, seen);
    ecc_compare_runs($sformatf("%s, fetch %0d after the retry", label, round + 1), reference, seen, -1, 0);
  end

  // the spin loop leaves the row's macro free, so the write-back is done by now
  repeat (300) @(posedge clk);
  for (int round = 0; round < 3; round++) begin
    ecc_timed_run(label, target, count, seen);
    ecc_compare_runs($sformatf("%s, fetch %0d after the write-back", label, round + 1), reference, seen, -1, 0);
  end
  ecc_ce_count(now);
  if (now != count_before + 1) begin
    tb_fail($sformatf("%s: ECC_CE_COUNT went from %0d to %0d for one stuck bit", label, count_before, now));
  end
  ecc_expect_status(label, cache ? ECC_STATUS_CACHE_CE : ECC_STATUS_TCM_CE);
  ecc_unstick(cache);
  if (cache) begin
    ecc_cover_stuck_cache[way][ecc_half(word)][bit_index >= 64]++;
    ecc_invalidate_line(word);
  end else begin
    ecc_cover_stuck[ecc_tcm_bank(word)][ecc_half(word)][bit_index >= 64]++;
    ecc_restore_row(p, word);
  end
  ecc_cases_run++;
endtask

// one swept bundle whose first word lies in the given half, from the n-th on
function automatic int ecc_case_in_half(code_image p, int cases[$], int half, int n);
  /* verilator no_inline_task */
  int seen;
  seen = 0;
  foreach (cases[k]) begin
    if (ecc_half(p.bundles[cases[k]].addr) == half) begin
      if (seen == n) return cases[k];
      seen++;
    end
  end
  return -1;
endfunction

task automatic ecc_stuck_units(input string label, input code_image p, input int cases[$], input bit cache,
                               input int unit);
  int index;
  for (int half = 0; half < 2; half++) begin
    for (int kind = 0; kind < 2; kind++) begin
      index = ecc_case_in_half(p, cases, half, 3 * kind + rng_range(0, 2));
      if (index < 0) tb_fail($sformatf("%s: no swept bundle in half %0d", label, half));
      ecc_stuck_case($sformatf("%s half %0d stuck %s bit, bundle 0x%08h", label, half, kind ? "check" : "data",
                               p.bundles[index].addr),
                     p, cache, unit, index, ecc_word_of(p.bundles[index].addr),
                     kind ? rng_range(64, 71) : rng_range(0, 63));
    end
  end
endtask

task automatic test_ecc_stuck();
  code_image p;
  code_image moved;
  int        cases[$];

  p = ecc_sweep_program(ECC_TCM_CODE + 2 * rng_range(0, 7), cases);
  prog = p;
  use_core_defaults();
  bring_up(p, 1'b0, 1'b0);
  ecc_registers_quiet();
  ecc_load_spin(BANK1 + ECC_SPIN_OFFSET);
  boot_at(ecc_park_addr);
  repeat (20) @(posedge clk);
  ecc_stuck_units("TCM bank 0", p, cases, 1'b0, 0);

  ecc_load_spin(TCM_BASE + ECC_SPIN_OFFSET);
  ecc_park();
  moved = xip_clone(p, TCM_BANK_BYTES);
  xip_load_image(moved);
  prog = moved;
  u_core.prog = moved;
  ecc_stuck_units("TCM bank 1", moved, cases, 1'b0, 1);

  if (XIP_EN) begin
    p = ecc_sweep_program(ECC_EXT_CODE + 2 * rng_range(0, 7), cases);
    ecc_xip_bring_up(p);
    ecc_stuck_units("cache way 0", p, cases, 1'b1, 0);
    ecc_stuck_units("cache way 1", p, cases, 1'b1, 1);
  end
  stop_core();
  tb_measure("ecc_stuck_cases", $sformatf("%0d", ecc_cases_run));
  for (int unit = 0; unit < 2; unit++) begin
    for (int half = 0; half < 2; half++) begin
      for (int kind = 0; kind < 2; kind++) begin
        if (ecc_cover_stuck[unit][half][kind] == 0 || (XIP_EN && ecc_cover_stuck_cache[unit][half][kind] == 0)) begin
          tb_fail($sformatf("no stuck %s bit in unit %0d half %0d", kind ? "check" : "data", unit, half));
        end
      end
    end
  end
endtask

// double-bit errors

int unsigned ecc_cover_ue_tcm;
int unsigned ecc_cover_ue_cache;
int unsigned ecc_cover_ue_locked;
int unsigned ecc_cover_ue_stuck_pair;
int unsigned ecc_cover_ue_unused;
int unsigned ecc_cover_ue_dropped[5];

// two distinct bits of a word, data or check
function automatic void ecc_two_bits(output int first, output int second);
  first = rng_range(0, 71);
  do second = rng_range(0, 71); while (second == first);
endfunction

task automatic ecc_expect_ue_addr(input string label, input logic [31:0] expected);
  logic [31:0] data;
  ecc_read(REG_ECC_UE_ADDR, data);
  if (data !== expected) tb_fail($sformatf("%s: ECC_UE_ADDR 0x%08h, expected 0x%08h", label, data, expected));
endtask

task automatic ecc_expect_fault(input string label, input logic [31:0] addr);
  logic [31:0] data;
  ecc_read(REG_FAULT_ADDR, data);
  if (data !== addr) tb_fail($sformatf("%s: FAULT_ADDR 0x%08h, expected 0x%08h", label, data, addr));
  ecc_read(REG_FAULT_INFO, data);
  if (data[2:0] !== ECC_FAULT || data[31] !== 1'b1) begin
    tb_fail($sformatf("%s: FAULT_INFO 0x%08h, expected code 6 and VALID", label, data));
  end
  ecc_write(REG_FAULT_INFO, 32'h8000_0000);
endtask

// Nothing recorded since the last check: no fault, no status bit, no count
task automatic ecc_expect_nothing(input string label, input int unsigned faults_before, input int unsigned ce_before);
  logic [31:0] data;
  int unsigned now;
  if (u_core.faults != faults_before) tb_fail($sformatf("%s: a faulted bundle was delivered", label));
  ecc_read(REG_FAULT_INFO, data);
  if (data[31] !== 1'b0) tb_fail($sformatf("%s: FAULT_INFO 0x%08h is valid", label, data));
  ecc_expect_status(label, 32'd0);
  ecc_ce_count(now);
  if (now != ce_before) tb_fail($sformatf("%s: ECC_CE_COUNT moved from %0d to %0d", label, ce_before, now));
endtask

// An uncorrectable word in a TCM bundle delivers it with fault 6, in its own cycle
task automatic ecc_double_tcm_case(input string label, input code_image p, input int index, input int unsigned word);
  ecc_run      reference;
  ecc_run      seen;
  int          first;
  int          second;
  int unsigned faults_before;
  int unsigned ce_before;
  int unsigned ce_now;
  ecc_timed_run(label, p.bundles[index].addr, 2, reference);
  ecc_two_bits(first, second);
  faults_before = u_core.faults;
  ecc_ce_count(ce_before);
  ecc_flip(1'b0, 0, word, first);
  ecc_flip(1'b0, 0, word, second);
  ecc_timed_run(label, p.bundles[index].addr, 1, seen);
  if (seen.rel[0] != reference.rel[0]) begin
    tb_fail($sformatf("%s: faulted bundle presented after %0d cycles, expected %0d", label, seen.rel[0],
                      reference.rel[0]));
  end
  if (u_core.faults != faults_before + 1) tb_fail($sformatf("%s: no faulted bundle delivered", label));
  ecc_expect_fault(label, p.bundles[index].addr);
  ecc_expect_ue_addr(label, {p.bundles[index].addr[31:3], 3'b000});
  ecc_expect_status(label, ECC_STATUS_TCM_UE);
  ecc_ce_count(ce_now);
  if (ce_now != ce_before) tb_fail($sformatf("%s: ECC_CE_COUNT moved for an uncorrectable word", label));
  ecc_restore_row(p, word);
  ecc_cover_ue_tcm++;
  ecc_cases_run++;
endtask

// A word read with the block of a taken jump but used by no bundle
task automatic ecc_double_unused(input string label, input int unsigned base);
  code_image   p;
  bundle_desc  jump;
  bundle_desc  b;
  int unsigned target;
  int unsigned word;
  int unsigned faults_before;
  int unsigned ce_before;
  int          first;
  int          second;
  ecc_run      run;
  p = new();
  p.base = base;
  p.entry = base;
  p.limit = base;
  target = base + 32'h40;
  jump = ecc_add_jump(p, base, target);
  b = ecc_add_plain(p, target, 5);
  b = ecc_add_plain(p, b.addr + 2 * b.len(), 7);
  void'(ecc_add_jump(p, b.addr + 2 * b.len(), base));
  p.main_count = p.bundles.size();
  xip_load_image(p);

  // trained first, so the jump is a predicted taken exit
  ecc_timed_run(label, base, 12, run);
  faults_before = u_core.faults;
  ecc_ce_count(ce_before);
  for (int n = 0; n < 3; n++) begin
    word = (n == 0) ? base + 8 : base + 16 + 8 * (n - 1);
    ecc_two_bits(first, second);
    ecc_flip(1'b0, 0, word, first);
    ecc_flip(1'b0, 0, word, second);
    ecc_timed_run($sformatf("%s word 0x%08h", label, word), base, 12, run);
    ecc_restore_row(p, word);
    ecc_cover_ue_unused++;
  end
  ecc_expect_nothing(label, faults_before, ce_before);
endtask

// A redirect k cycles after the one into the bundle drops it before it is delivered
task automatic ecc_double_dropped(input string label, input code_image p, input int index, input int unsigned word);
  longint unsigned at;
  int unsigned     faults_before;
  int unsigned     ce_before;
  int              first;
  int              second;
  ecc_two_bits(first, second);
  ecc_flip(1'b0, 0, word, first);
  ecc_flip(1'b0, 0, word, second);
  faults_before = u_core.faults;
  ecc_ce_count(ce_before);
  for (int k = 1; k <= 4; k++) begin
    u_core.redirect(p.bundles[index].addr);
    at = u_core.last_redirect;
    while (ecc_now() < at + k - 1) @(posedge clk);
    u_core.redirect(ecc_park_addr);
    if (u_core.last_redirect != at + k) begin
      tb_fail($sformatf("%s: second redirect %0d cycles after the first, not %0d", label, u_core.last_redirect - at, k));
    end
    repeat (12) @(posedge clk);
    ecc_cover_ue_dropped[k]++;
  end
  ecc_expect_nothing(label, faults_before, ce_before);
  ecc_restore_row(p, word);
endtask

// An uncorrectable cache word invalidates its line, which is read again, and the bundle is
// delivered clean. A line of a locked way comes back into the same way. With both bits stuck
// the refilled row is uncorrectable again, but the retried bundle takes its words from the line
// buffer, which count as clean, so it is delivered without a fault and the front end goes on.
task automatic ecc_double_cache_case(input string label, input code_image p, input int index, input int way,
                                     input bit locked, input bit stuck);
  ecc_run      reference;
  ecc_run      seen;
  int unsigned word;
  int unsigned line;
  int          first;
  int          second;
  int unsigned faults_before;
  int unsigned ce_before;
  logic [63:0] data;
  logic [7:0]  check;
  int          found;
  word = ecc_word_of(p.bundles[index].addr);
  line = xip_line(word);
  ecc_install_in_way(label, p.bundles[index].addr, 2, way, word);
  if (locked) u_apb.write_expect(REG_CACHE_LOCK, 32'(1 << way), 1'b0);
  if (stuck) u_apb.write_expect(REG_CACHE_LOCK, 32'(1 << (1 - way)), 1'b0);
  ecc_timed_run(label, p.bundles[index].addr, 2, reference);
  if (reference.rel[0] != 4) tb_fail($sformatf("%s: line not warm", label));

  faults_before = u_core.faults;
  ecc_ce_count(ce_before);
  ecc_two_bits(first, second);
  if (stuck) begin
    ecc_stick(1'b1, way, word, first);
    ecc_stick(1'b1, way, word, second);
  end else begin
    ecc_flip(1'b1, way, word, first);
    ecc_flip(1'b1, way, word, second);
  end
  u_xmem.clear_stats();
  ecc_timed_run(label, p.bundles[index].addr, 2, seen);
  if (u_xmem.reads_of_line(line) != 1) begin
    tb_fail($sformatf("%s: line 0x%08h read %0d times after its uncorrectable word, expected once", label, line,
                      u_xmem.reads_of_line(line)));
  end
  if (u_core.faults != faults_before) begin
    tb_fail($sformatf("%s: faulted bundle delivered for a cache line that was read again", label));
  end
  if (stuck) ecc_cover_ue_stuck_pair++;
  ecc_expect_ue_addr(label, {word[31:3], 3'b001});
  ecc_expect_status(label, ECC_STATUS_CACHE_UE);
  ecc_ce_count(ce_before);

  if (stuck) bd_cache_unstick_all();
  // The specification leaves open whether a line found uncorrectable again after its refetch
  // stays valid, so only the locked way is looked at.
  if (locked) begin
    ecc_cache_way(word, found);
    if (found != way) tb_fail($sformatf("%s: line not refilled into way %0d", label, way));
    ecc_peek(1'b1, way, word, data, check);
    if (check !== ecc_encode(data)) tb_fail($sformatf("%s: refilled word has check bits 0x%02h", label, check));
    ecc_cover_ue_locked++;
  end
  u_apb.write_expect(REG_CACHE_LOCK, 32'd0, 1'b0);
  check_apb("cache lock");
  ecc_invalidate_line(word);
  ecc_cover_ue_cache++;
  ecc_cases_run++;
endtask

task automatic test_ecc_double();
  code_image p;
  int        cases[$];
  bundle_desc b;

  p = ecc_sweep_program(ECC_TCM_CODE + 2 * rng_range(0, 7), cases);
  prog = p;
  use_core_defaults();
  bring_up(p, 1'b0, 1'b0);
  ecc_registers_quiet();
  ecc_load_spin(BANK1 + ECC_SPIN_OFFSET);
  u_core.fault_target = ecc_park_addr;
  boot_at(ecc_park_addr);
  repeat (20) @(posedge clk);

  // every word of a bundle of each length, at a random offset
  ecc_shuffle(cases);
  for (int k = 0; k < cases.size() && k < 16; k++) begin
    b = p.bundles[cases[k]];
    for (int unsigned word = ecc_first_word(b); word <= ecc_last_word(b); word += 8) begin
      ecc_double_tcm_case($sformatf("TCM bundle 0x%08h len %0d word 0x%08h", b.addr, b.len(), word), p, cases[k],
                          word);
    end
  end
  ecc_double_unused("TCM unused word", ECC_TCM_CODE + 32'h3000);
  for (int k = 16; k < cases.size() && k < 20; k++) begin
    b = p.bundles[cases[k]];
    ecc_double_dropped($sformatf("TCM bundle 0x%08h dropped", b.addr), p, cases[k], ecc_last_word(b));
  end

  if (XIP_EN) begin
    p = ecc_sweep_program(ECC_EXT_CODE + 2 * rng_range(0, 7), cases);
    ecc_xip_bring_up(p);
    u_core.fault_target = ecc_park_addr;
    ecc_shuffle(cases);
    for (int k = 0; k < 8; k++) begin
      ecc_double_cache_case($sformatf("cache way %0d bundle 0x%08h", k % 2, p.bundles[cases[k]].addr), p, cases[k],
                            k % 2, 1'b0, 1'b0);
    end
    for (int k = 8; k < 12; k++) begin
      ecc_double_cache_case($sformatf("locked way %0d bundle 0x%08h", k % 2, p.bundles[cases[k]].addr), p, cases[k],
                            k % 2, 1'b1, 1'b0);
    end
    for (int k = 12; k < 14; k++) begin
      ecc_double_cache_case($sformatf("stuck pair way %0d bundle 0x%08h", k % 2, p.bundles[cases[k]].addr), p,
                            cases[k], k % 2, 1'b0, 1'b1);
    end
  end
  stop_core();
  tb_measure("ecc_double_cases", $sformatf("%0d", ecc_cases_run));
  if (ecc_cover_ue_tcm == 0 || ecc_cover_ue_unused == 0) tb_fail("no uncorrectable TCM word used or left unused");
  for (int k = 1; k <= 4; k++) if (ecc_cover_ue_dropped[k] == 0) tb_fail($sformatf("no redirect %0d cycles in", k));
  if (XIP_EN && (ecc_cover_ue_cache == 0 || ecc_cover_ue_locked == 0 || ecc_cover_ue_stuck_pair == 0)) begin
    tb_fail("a cache case of the double errors did not run");
  end
endtask

// rows under test of the other-word and stale tests: a jump at the start of a packet, with the
// rest of its row unused

// Jumps at the first parcel of packets stride bytes apart, each to the spin loop
function automatic code_image ecc_jump_rows(input int unsigned base, input int count, input int unsigned stride,
                                           input int unsigned target);
  code_image p;
  p = new();
  p.base = base;
  p.entry = base;
  p.limit = base;
  for (int i = 0; i < count; i++) void'(ecc_add_jump(p, base + stride * i, target));
  p.main_count = p.bundles.size();
  return p;
endfunction

// first write of the watched row at or after a cycle whose given word holds data, or 0
function automatic longint unsigned ecc_write_with(longint unsigned after, int unsigned word, logic [63:0] data);
  foreach (ecc_watch_writes[i]) begin
    if (ecc_watch_writes[i] >= after && ecc_watch_data[i][64*word[3] +: 64] === data) return ecc_watch_writes[i];
  end
  return 0;
endfunction

// The row after the race: the written word holds the new data with its own check bits, and the
// word with the error still decodes to the image
task automatic ecc_check_row(input string label, input int unsigned word, input int unsigned other,
                             input logic [63:0] other_data);
  ecc_codeword_t stored;
  ecc_result_t   result;
  stored = bd_tcm_peek(other);
  if (stored !== ecc_codeword(other_data)) begin
    tb_fail($sformatf("%s: word 0x%08h holds 0x%018h after the loader wrote 0x%016h", label, other, stored,
                      other_data));
  end
  stored = bd_tcm_peek(word);
  result = ecc_decode(stored);
  if (result.status == ECC_UNCORRECTABLE || result.data !== model.image_word(word)) begin
    tb_fail($sformatf("%s: word 0x%08h holds 0x%018h, which does not decode to 0x%016h", label, word, stored,
                      model.image_word(word)));
  end
endtask

// One beat of the loader into the other word of the row, k cycles after start
task automatic ecc_beat_at(input longint unsigned start, input int k, input int unsigned other,
                           input logic [63:0] data);
  logic [63:0] beat[$];
  logic [7:0]  strb[$];
  beat = {data};
  strb = {8'hFF};
  while (ecc_now() < start + k) @(posedge clk);
  ecc_loader_burst("beat into the other word", other, beat, strb);
endtask

// other word of a row

// A correctable error in the jump's word, and a loader beat into the other word of the row, from
// a few cycles before the entry's write-back to a few after it
task automatic ecc_other_word_row(input string label, input code_image p, input int index);
  int unsigned     word;
  int unsigned     other;
  longint unsigned start;
  longint unsigned at;
  longint unsigned writeback;
  longint unsigned landed;
  int              writeback_rel;
  int              latency;
  int              offset;
  logic [63:0]     data;
  logic [63:0]     old_data;
  bit              seen_offsets[int];
  int              writeback_first;
  int              loader_first;
  ecc_run          run;
  word = p.bundles[index].addr;
  other = word + 8;
  writeback_first = 0;
  loader_first = 0;

  // the entry's write-back with no loader traffic
  ecc_watch(1'b0, ecc_tcm_bank(word), word);
  ecc_flip(1'b0, 0, word, rng_range(0, 71));
  start = ecc_now();
  u_core.redirect(word);
  at = u_core.last_redirect;
  repeat (40) @(posedge clk);
  writeback = ecc_write_with(at, other, model.image_word(other));
  if (writeback == 0) tb_fail($sformatf("%s: no write-back of the row after its retry", label));
  writeback_rel = int'(writeback - start);
  ecc_restore_row(p, word);

  // the loader beat alone, the spin loop in the other bank
  ecc_watch(1'b0, ecc_tcm_bank(word), word);
  data = {rng32(), rng32()};
  start = ecc_now();
  ecc_beat_at(start, 0, other, data);
  landed = ecc_write_with(start, other, data);
  if (landed == 0) tb_fail($sformatf("%s: loader beat not seen at the row", label));
  latency = int'(landed - start);
  ecc_restore_row(p, word);

  for (int k = writeback_rel - latency - 6; k <= writeback_rel - latency + 6; k++) begin
    if (k < 0) continue;
    ecc_watch(1'b0, ecc_tcm_bank(word), word);
    ecc_flip(1'b0, 0, word, rng_range(0, 71));
    old_data = model.image_word(other);
    data = {rng32(), rng32()};
    start = ecc_now();
    fork
      u_core.redirect(word);
      ecc_beat_at(start, k, other, data);
    join
    repeat (30) @(posedge clk);
    landed = ecc_write_with(start, other, data);
    if (landed == 0) tb_fail($sformatf("%s: loader beat not seen at the row", label));
    offset = int'(landed) - int'(start) - writeback_rel;
    seen_offsets[offset] = 1'b1;

    // a write-back before the loader's write, or none because the write removed the entry
    writeback = ecc_write_with(start, other, old_data);
    foreach (ecc_watch_writes[i]) begin
      if (ecc_watch_writes[i] > landed && ecc_watch_data[i][127:64] !== data) begin
        tb_fail($sformatf("%s: row written with the old word 0x%08h in cycle %0d, after the loader's write in %0d",
                          label, other, ecc_watch_writes[i], landed));
      end
    end
    if (writeback != 0 && writeback < landed) writeback_first++;
    else loader_first++;
    ecc_check_row($sformatf("%s, loader write %0d cycles from the write-back", label, offset), word, other, data);

    // fetched again, the jump is delivered, with a retry or without
    ecc_timed_run(label, word, 1, run);
    if (run.rel[0] != 4 && run.rel[0] != 4 + ECC_RETRY_COST) begin
      tb_fail($sformatf("%s: jump presented %0d cycles after the redirect", label, run.rel[0]));
    end
    ecc_restore_row(p, word);
    ecc_write(REG_ECC_STATUS, ECC_STATUS_STICKY);
  end
  ecc_watch_en = 1'b0;

  begin
    string covered;
    covered = "";
    foreach (seen_offsets[o]) covered = {covered, $sformatf(" %0d", o)};
    tb_measure($sformatf("ecc_other_word_offsets_0x%08h", word), covered);
    tb_measure($sformatf("ecc_other_word_writeback_first_0x%08h", word), $sformatf("%0d", writeback_first));
    tb_measure($sformatf("ecc_other_word_loader_first_0x%08h", word), $sformatf("%0d", loader_first));
    if (writeback_first == 0 || loader_first == 0) begin
      tb_fail($sformatf("%s: the loader's write came %s the write-back in every run, at%s cycles from it", label,
                        (writeback_first == 0) ? "before" : "after", covered));
    end
  end
endtask

task automatic test_ecc_other_word();
  code_image p;
  p = ecc_jump_rows(ECC_TCM_CODE + 32'h2000, 8, 48, BANK1 + ECC_SPIN_OFFSET);
  prog = p;
  use_core_defaults();
  bring_up(p, 1'b0, 1'b0);
  ecc_registers_quiet();
  ecc_load_spin(BANK1 + ECC_SPIN_OFFSET);
  boot_at(ecc_park_addr);
  repeat (20) @(posedge clk);

  // trained, so each jump is a predicted taken exit
  foreach (p.bundles[i]) begin
    u_core.redirect(p.bundles[i].addr);
    repeat (12) @(posedge clk);
  end
  for (int i = 0; i < 4; i++) ecc_other_word_row($sformatf("row of 0x%08h", p.bundles[i].addr), p, i);
  stop_core();
endtask

// stale reads

// Two plain bundles or a branch and a plain bundle fill the packet before the jump's, so both
// packets are read in the redirect's block and the jump waits behind them
function automatic code_image ecc_stale_rows(input int unsigned base, input int count, input bit wrong_path,
                                             input int unsigned target);
  code_image  p;
  bundle_desc b;
  p = new();
  p.base = base;
  p.entry = base;
  p.limit = base;
  for (int i = 0; i < count; i++) begin
    if (wrong_path) begin
      b = new();
      b.slots = 2;
      b.cmask = 4'b0001;
      b.ctrl = CTRL_BRANCH;
      b.behaviour = BEH_ALWAYS;
      b.hint = 1'b0;
      b.addr = base + 64 * i;
      b.target_addr = target;
      b.decode = 2'(rng32());
      p.add_placed(b);
    end else begin
      void'(ecc_add_plain(p, base + 64 * i, 4));
    end
    void'(ecc_add_plain(p, base + 64 * i + 8, 4));
    void'(ecc_add_jump(p, base + 64 * i + 16, target));
  end
  p.main_count = p.bundles.size();
  return p;
endfunction

// Redirect to the first bundle of a row group, which decode holds for hold cycles once presented
task automatic ecc_held_redirect(input int unsigned first, input int hold, output longint unsigned at);
  int index;
  u_core.clear_logs();
  if (hold != 0) begin
    @(negedge clk);
    u_core.hold_addr <= first;
    u_core.hold_en <= 1'b1;
  end
  u_core.redirect(first);
  at = u_core.last_redirect;
  if (hold != 0) begin
    do begin
      @(posedge clk);
      index = present_after(at);
    end while (index < 0);
    repeat (hold) @(posedge clk);
    u_core.hold_en <= 1'b0;
  end
endtask

// A loader write of the whole row of the jump, its own word unchanged and the other word new,
// in every cycle from the row's read in A to the jump's first cycle in X and a little beyond
task automatic ecc_stale_case(input string label, input code_image p, input int group, input int hold,
                              input int latency, input bit wrong_path);
  int unsigned     first;
  int unsigned     word;
  int unsigned     other;
  longint unsigned start;
  longint unsigned at;
  longint unsigned landed;
  int              read_rel;
  int              x_rel;
  int              landed_rel;
  int              index;
  int              in_window;
  logic [63:0]     data;
  logic [63:0]     beat[$];
  logic [7:0]      strb[$];
  ecc_run          run;
  string           covered;
  first = p.bundles[3 * group].addr;
  word = p.bundles[3 * group + 2].addr;
  other = word + 8;

  // read and X cycles without an error or a write, from the start of the run
  ecc_watch(1'b0, ecc_tcm_bank(word), word);
  start = ecc_now();
  ecc_held_redirect(first, hold, at);
  repeat (30) @(posedge clk);
  if (ecc_watch_reads.size() == 0) tb_fail($sformatf("%s: row of 0x%08h not read", label, word));
  read_rel = int'(ecc_watch_reads[0] - start);
  index = -1;
  for (int i = present_after(at); i >= 0 && i < u_core.present_log.size(); i++) begin
    if (u_core.present_log[i].addr == word) begin
      index = i;
      break;
    end
  end
  if (index < 0) tb_fail($sformatf("%s: jump at 0x%08h not presented", label, word));
  x_rel = int'(u_core.present_log[index].cycle - 1 - start);
  ecc_park();

  in_window = 0;
  covered = "";
  for (int k = read_rel - latency - 1; k <= x_rel - latency + 2; k++) begin
    if (k < 0) continue;
    ecc_watch(1'b0, ecc_tcm_bank(word), word);
    ecc_flip(1'b0, 0, word, rng_range(0, 71));
    data = {rng32(), rng32()};
    beat = {model.image_word(word), data};
    strb = {8'hFF, 8'hFF};
    start = ecc_now();
    fork
      ecc_held_redirect(first, hold, at);
      begin
        while (ecc_now() < start + k) @(posedge clk);
        ecc_loader_burst("row write", word, beat, strb);
      end
    join
    repeat (30) @(posedge clk);
    ecc_park();
    landed = ecc_write_with(start, other, data);
    if (landed == 0) tb_fail($sformatf("%s: loader write not seen at the row", label));
    landed_rel = int'(landed - start);
    covered = {covered, $sformatf(" %0d", landed_rel - read_rel)};
    if (landed_rel > read_rel && landed_rel <= x_rel) in_window++;
    if (bd_tcm_peek(word) !== ecc_codeword(model.image_word(word)) || bd_tcm_peek(other) !== ecc_codeword(data)) begin
      tb_fail($sformatf("%s: row holds 0x%018h 0x%018h after a loader write %0d cycles after its read, the jump in X %0d cycles after it",
                        label, bd_tcm_peek(word), bd_tcm_peek(other), landed_rel - read_rel, x_rel - read_rel));
    end

    // the row as written, no error left and no entry
    ecc_timed_run(label, word, 1, run);
    if (run.rel[0] != 4) tb_fail($sformatf("%s: jump presented %0d cycles after a redirect to it", label, run.rel[0]));
  end
  tb_measure($sformatf("ecc_stale_%s_hold%0d_landed", wrong_path ? "wrong" : "right", hold), covered);
  ecc_watch_en = 1'b0;
  ecc_write(REG_ECC_STATUS, ECC_STATUS_STICKY);
  tb_measure($sformatf("ecc_stale_%s_hold%0d_inside", wrong_path ? "wrong" : "right", hold), $sformatf("%0d", in_window));
  if (in_window == 0) tb_fail($sformatf("%s: no loader write landed between the row's read and the jump's X cycle", label));
endtask

// In the cache the jump's target lies 4 KiB on, in the same set, and is absent, so its demand
// miss fills the jump's way, the other way locked, while the jump waits behind the held bundle.
// The fill evicts the jump's line, whose word had a correctable error, so the jump must be
// retried and read again from the external memory. The row afterwards holds one of the two
// lines with valid check bits, and both bundles are delivered as the image holds them.
task automatic ecc_stale_cache_case(input string label, input code_image p, input int group, input int hold,
                                    inout int in_window);
  int unsigned     lead;
  int unsigned     first;
  int unsigned     word;
  int unsigned     target;
  int              way;
  longint unsigned start;
  longint unsigned at;
  int              read_rel;
  int              x_rel;
  int              index;
  int              fill_rel;
  logic [63:0]     data;
  logic [7:0]      check;
  ecc_run          run;
  lead = p.bundles[5 * group].addr;
  first = p.bundles[5 * group + 1].addr;
  word = p.bundles[5 * group + 3].addr;
  target = p.bundles[5 * group + 4].addr;
  way = group % 2;

  // trained, so the jump is a predicted taken exit
  ecc_timed_run(label, first, 3, run);
  u_apb.write_expect(REG_CACHE_LOCK, 32'(1 << (1 - way)), 1'b0);

  // read and X cycles without an error
  ecc_stale_cache_prepare(label, lead, word, target, way);
  ecc_watch(1'b1, way, word);
  start = ecc_now();
  ecc_held_redirect(first, hold, at);
  repeat (60) @(posedge clk);
  if (ecc_watch_reads.size() == 0) tb_fail($sformatf("%s: row of 0x%08h not read", label, word));
  read_rel = int'(ecc_watch_reads[0] - start);
  index = -1;
  for (int i = present_after(at); i >= 0 && i < u_core.present_log.size(); i++) begin
    if (u_core.present_log[i].addr == word) begin
      index = i;
      break;
    end
  end
  if (index < 0) tb_fail($sformatf("%s: jump at 0x%08h not presented", label, word));
  x_rel = int'(u_core.present_log[index].cycle - 1 - start);
  ecc_park();
  xip_wait_quiet(4);

  // again with an error in the jump's word
  ecc_stale_cache_prepare(label, lead, word, target, way);
  ecc_watch(1'b1, way, word);
  ecc_flip(1'b1, way, word, rng_range(0, 71));
  start = ecc_now();
  ecc_held_redirect(first, hold, at);
  repeat (80) @(posedge clk);
  ecc_park();
  xip_wait_quiet(4);
  fill_rel = -1;
  foreach (ecc_watch_writes[i]) begin
    if (fill_rel < 0 && int'(ecc_watch_writes[i] - start) > read_rel) fill_rel = int'(ecc_watch_writes[i] - start);
  end
  tb_measure($sformatf("ecc_stale_cache_group%0d_hold%0d", group, hold),
             $sformatf("read %0d x %0d fill %0d", read_rel, x_rel, fill_rel));
  if (fill_rel > read_rel && fill_rel <= x_rel) in_window++;
  ecc_peek(1'b1, way, word, data, check);
  if ((data !== model.image_word(word) && data !== model.image_word(target)) || check !== ecc_encode(data)) begin
    tb_fail($sformatf("%s: row of the refilled way holds 0x%02h 0x%016h", label, check, data));
  end
  u_apb.write_expect(REG_CACHE_LOCK, 32'd0, 1'b0);
  check_apb("cache lock");

  // both lines fetched again and delivered as the image holds them
  ecc_timed_run(label, word, 2, run);
  ecc_timed_run(label, target, 1, run);
  ecc_write(REG_ECC_STATUS, ECC_STATUS_STICKY);
endtask

// The jump's line in its way and its target's line absent. A redirect to the jump at the start
// of the line before lets the prefetcher bring the jump's line without a fetch of the target.
task automatic ecc_stale_cache_prepare(input string label, input int unsigned lead, input int unsigned word,
                                       input int unsigned target, input int way);
  ecc_run run;
  int     found;
  ecc_invalidate_line(word);
  ecc_invalidate_line(target);
  ecc_timed_run(label, lead, 1, run);
  xip_wait_quiet(4);
  ecc_cache_way(word, found);
  if (found != way) tb_fail($sformatf("%s: line of 0x%08h not prefetched into way %0d", label, word, way));
  ecc_cache_way(target, found);
  if (found >= 0) tb_fail($sformatf("%s: line of 0x%08h present", label, target));
endtask

// A line invalidated through CACHE_INV keeps its data in the macro. A stale copy of the line's
// word is changed there, so that the data tell which way holds the line afterwards.
task automatic ecc_invalidate_line(input int unsigned addr);
  logic [63:0] data;
  logic [7:0]  check;
  xip_invalidate_line(addr);
  for (int way = 0; way < 2; way++) begin
    ecc_peek(1'b1, way, addr, data, check);
    if (data === model.image_word(addr)) bd_cache_flip(way, addr, 0);
  end
endtask

// Rows of the cache case: a jump to the spin loop at the start of a line, two bundles in the
// packet before the next line, at whose start a jump goes to the same place one way stride on,
// and there a jump to the spin loop
function automatic code_image ecc_stale_cache_rows(input int unsigned base, input int count);
  code_image p;
  p = new();
  p.base = base;
  p.entry = base;
  p.limit = base;
  for (int i = 0; i < count; i++) begin
    void'(ecc_add_jump(p, base + 128 * i, XIP_PARK));
    void'(ecc_add_plain(p, base + 128 * i + 16, 4));
    void'(ecc_add_plain(p, base + 128 * i + 24, 4));
    void'(ecc_add_jump(p, base + 128 * i + 32, base + 128 * i + 32 + XIP_WAY_STRIDE));
    void'(ecc_add_jump(p, base + 128 * i + 32 + XIP_WAY_STRIDE, XIP_PARK));
  end
  p.main_count = p.bundles.size();
  return p;
endfunction

task automatic ecc_stale_cache();
  code_image p;
  int        in_window;
  int        holds[$];
  p = ecc_stale_cache_rows((ECC_EXT_CODE + 32'h400) & ~32'h1F, 4);
  ecc_xip_bring_up(p);
  in_window = 0;
  holds = {12, 20, 30, 40};
  foreach (holds[i]) ecc_stale_cache_case($sformatf("cache, hold %0d", holds[i]), p, i, holds[i], in_window);
  ecc_watch_en = 1'b0;
  tb_measure("ecc_stale_cache_in_window", $sformatf("%0d", in_window));
  if (in_window == 0) tb_fail("no fill of a waiting cache row landed between its read and the jump's X cycle");
endtask

task automatic test_ecc_stale();
  code_image       right;
  code_image       wrong;
  int              latency;
  longint unsigned start;
  logic [63:0]     beat[$];
  logic [7:0]      strb[$];
  int unsigned     word;
  int              holds[$];

  right = ecc_stale_rows(ECC_TCM_CODE + 32'h2000, 4, 1'b0, BANK1 + ECC_SPIN_OFFSET);
  wrong = ecc_stale_rows(ECC_TCM_CODE + 32'h2800, 4, 1'b1, BANK1 + ECC_SPIN_OFFSET);
  prog = right;
  use_core_defaults();
  bring_up(right, 1'b0, 1'b0);
  xip_load_image(wrong);
  ecc_registers_quiet();
  ecc_load_spin(BANK1 + ECC_SPIN_OFFSET);
  boot_at(ecc_park_addr);
  repeat (20) @(posedge clk);

  // the loader's own latency to the row, with the bank quiet
  word = right.bundles[2].addr;
  ecc_watch(1'b0, ecc_tcm_bank(word), word);
  beat = {model.image_word(word), model.image_word(word + 8) ^ 64'h1};
  strb = {8'hFF, 8'hFF};
  start = ecc_now();
  ecc_loader_burst("latency", word, beat, strb);
  if (ecc_watch_writes.size() == 0) tb_fail("loader row write not seen");
  latency = int'(ecc_watch_writes[0] - start);
  tb_measure("ecc_stale_loader_latency", $sformatf("%0d", latency));

  holds = {0, 2, 5, 12};
  foreach (holds[i]) begin
    ecc_stale_case($sformatf("right path, hold %0d", holds[i]), right, i, holds[i], latency, 1'b0);
  end

  // The branch before the jump is not trained, so it is predicted not taken, and resolved late,
  // so the jump is decided on the wrong path.
  u_core.prog = wrong;
  prog = wrong;
  u_core.train = 1'b0;
  u_core.resolve_min = 10;
  u_core.resolve_max = 10;
  foreach (holds[i]) begin
    ecc_stale_case($sformatf("wrong path, hold %0d", holds[i]), wrong, i, holds[i], latency, 1'b1);
  end
  if (XIP_EN) ecc_stale_cache();
  stop_core();
endtask

// special bundles

int unsigned ecc_cover_special[5];  // wait, loop setup, loop end, captured body bundle, under a redirect

// A correctable error in the first word of a bundle. The bundles chosen are at least four
// bundles apart, so their first words lie in different rows.
task automatic ecc_plant(input string label, input int unsigned addr, inout int unsigned rows[$], input int item);
  rows.push_back(addr >> 4);
  ecc_flip(1'b0, 0, ecc_word_of(addr), rng_range(0, 71));
  ecc_cover_special[item]++;
  $display("ecc_special: %s at 0x%08h", label, addr);
endtask

// Static code with a wait bundle, a buffered loop and a loop run from fetch. Errors sit on the
// wait bundle, the buffered loop's setup, the last bundle of its body, which is captured on the
// first iteration, and the last bundle of the other loop, whose loop end is fetched on every
// iteration. The timing model follows every bundle, retries included, and every later fetch of
// those rows comes from the correction buffer.
task automatic ecc_special_loops();
  gen_cfg      cfg;
  loop_shape   shapes[$];
  int unsigned start;
  int unsigned rows[$];
  int unsigned count;
  cfg = default_cfg();
  shapes.push_back(make_loop(rng_range(3, 5), 5, 1'b1));
  shapes.push_back(make_loop(rng_range(3, 5), 6, 1'b0));
  start = ECC_TCM_CODE + 2 * rng_range(0, 7);
  build_loop_program(cfg, shapes, start);
  prog.bundles[0].wait_kind = WAIT_FRAME;
  prog.place(start);
  use_core_defaults();
  u_core.wake_max = 6;
  loop_bring_up(1'b1, 1'b1, 1'b0);
  ecc_registers_quiet();
  ecc_plant("wait bundle", prog.bundles[0].addr, rows, 0);
  ecc_plant("loop setup", prog.bundles[shapes[0].setup_index].addr, rows, 1);
  ecc_plant("captured body bundle", prog.bundles[shapes[0].last_index].addr, rows, 3);
  ecc_plant("loop end from fetch", prog.bundles[shapes[1].last_index].addr, rows, 2);
  boot_at(prog.entry);
  run_until_checked(3 * (4 + loop_bundles(shapes[0]) + loop_bundles(shapes[1]) + 8));
  stop_core();
  repeat (4) @(posedge clk);
  u_core.timing_check = 1'b0;
  ecc_ce_count(count);
  tb_measure("ecc_special_loops_retries", $sformatf("%0d", timing.retries));
  tb_measure("ecc_special_loops_corrected", $sformatf("%0d", count));
  if (timing.retries < rows.size()) tb_fail($sformatf("timing model counts %0d retries for %0d rows", timing.retries, rows.size()));
  if (count != model.ecc_ce_count) begin
    tb_fail($sformatf("ECC_CE_COUNT %0d after the loops, the model counts %0d", count, model.ecc_ce_count));
  end
endtask

// A redirect in the cycles from the one before the bundle's first X cycle x to x+3. Up to x
// nothing is counted, because a decision in the cycle of a redirect is dropped with the
// bundle, and from x+1 on the row was entered once. The stream follows the redirect.
task automatic ecc_special_redirects();
  gen_cfg          cfg;
  int              index;
  int unsigned     target;
  int unsigned     count_before;
  int unsigned     count_now;
  longint unsigned at;
  ecc_run          run;
  cfg = default_cfg();
  prog = new();
  prog.build_straight(cfg, ECC_TCM_CODE + 2 * rng_range(0, 7), 120);
  use_core_defaults();
  bring_up(prog, 1'b1, 1'b0);
  ecc_registers_quiet();
  ecc_load_spin(BANK1 + ECC_SPIN_OFFSET);
  u_core.timing_check = 1'b1;
  boot_at(ecc_park_addr);
  repeat (20) @(posedge clk);
  for (int k = 2; k <= 6; k++) begin
    for (int round = 0; round < 4; round++) begin
      index = rng_range(2, 100);
      target = prog.bundles[index].addr;
      ecc_ce_count(count_before);
      ecc_flip(1'b0, 0, ecc_word_of(target), rng_range(0, 71));
      u_core.redirect(target);
      at = u_core.last_redirect;
      while (ecc_now() < at + k - 1) @(posedge clk);
      u_core.redirect(ecc_park_addr);
      if (u_core.last_redirect != at + k) tb_fail($sformatf("second redirect %0d cycles after the first, not %0d",
                                                            u_core.last_redirect - at, k));
      repeat (12) @(posedge clk);
      ecc_ce_count(count_now);
      if ((k <= 3 && count_now != count_before) || (k > 3 && count_now != count_before + 1)) begin
        tb_fail($sformatf("redirect %0d cycles after the one into 0x%08h: ECC_CE_COUNT went from %0d to %0d", k,
                          target, count_before, count_now));
      end
      ecc_cover_special[4]++;

      // loaded afresh, so the next fetch of the row does not depend on the entry
      ecc_restore_row(prog, target);
      ecc_timed_run("after the redirect", target, 1, run);
      if (run.rel[0] != 4) tb_fail($sformatf("redirect to 0x%08h after its row was loaded again took %0d cycles",
                                             target, run.rel[0]));
    end
  end
  stop_core();
  repeat (4) @(posedge clk);
  u_core.timing_check = 1'b0;
endtask

task automatic test_ecc_special();
  ecc_special_loops();
  ecc_special_redirects();
  foreach (ecc_cover_special[i]) if (ecc_cover_special[i] == 0) tb_fail($sformatf("special bundle kind %0d not reached", i));
endtask

// two rows entered by one retry

// A bundle that runs from one row into the next, with a correctable error in both words of each
// row. The retry enters both rows and counts all four words, the unused ones included, and the
// timing model follows the retry.
task automatic test_ecc_two_rows();
  gen_cfg      cfg;
  int          index;
  int unsigned target;
  int unsigned first_row;
  int unsigned count;
  cfg = default_cfg();
  prog = new();
  prog.build_straight(cfg, ECC_TCM_CODE + 2 * rng_range(0, 7), 120);
  index = -1;
  for (int i = 2; i < 100 && index < 0; i++) begin
    target = prog.bundles[i].addr;
    if ((target >> 4) != ((target + 2 * prog.bundles[i].len() - 1) >> 4)) index = i;
  end
  if (index < 0) tb_fail("no bundle of the program runs into a second row");
  first_row = target & ~32'hF;

  use_core_defaults();
  bring_up(prog, 1'b1, 1'b0);
  ecc_registers_quiet();
  ecc_load_spin(BANK1 + ECC_SPIN_OFFSET);
  u_core.timing_check = 1'b1;
  boot_at(ecc_park_addr);
  repeat (20) @(posedge clk);

  for (int unsigned word = first_row; word < first_row + 32; word += 8) begin
    ecc_flip(1'b0, 0, word, rng_range(0, 71));
  end
  $display("ecc_two_rows: bundle 0x%08h len %0d, rows 0x%08h and 0x%08h", target, prog.bundles[index].len(),
           first_row, first_row + 16);
  u_core.redirect(target);
  repeat (40) @(posedge clk);
  ecc_park();
  repeat (12) @(posedge clk);
  stop_core();
  repeat (4) @(posedge clk);
  u_core.timing_check = 1'b0;

  ecc_ce_count(count);
  tb_measure("ecc_two_rows_retries", $sformatf("%0d", timing.retries));
  tb_measure("ecc_two_rows_corrected", $sformatf("%0d", count));
  if (timing.retries != 1) tb_fail($sformatf("timing model counts %0d retries, not one", timing.retries));
  if (model.ecc_ce_count != 4) tb_fail($sformatf("the model counts %0d corrected words, not 4", model.ecc_ce_count));
  if (count != model.ecc_ce_count) begin
    tb_fail($sformatf("ECC_CE_COUNT %0d after one retry over two rows, the model counts %0d", count,
                      model.ecc_ce_count));
  end
  ecc_expect_status("two rows", ECC_STATUS_TCM_CE);
endtask

// a corrected header that changes the bundle's length

// Four bundles of a header and one full slot from 0x7F0, then a bundle B of three full slots at
// 0x808 across rows 0x800 and 0x810. Bit 1 of slots_m1 is stored clear in B's header word with
// check bits that correct it, so the header as read gives one slot, and check bit 0 of the word
// at 0x810 is flipped. The retry must enter both rows and count both words, and B comes 3 cycles
// late, with no second retry.
localparam logic [31:0] ECC_LENGTH_CODE = TCM_BASE + 32'h7F0;

task automatic test_ecc_header_length();
  code_image       p;
  bundle_desc      b;
  int unsigned     addr;
  int unsigned     header_word;
  int unsigned     count;
  int unsigned     expected_rel[7];
  int              first;
  int              waited;
  longint unsigned t;
  bd_word_t        stored;
  logic [63:0]     data[$];
  logic [7:0]      strb[$];

  p = new();
  addr = ECC_LENGTH_CODE;
  for (int i = 0; i < 7; i++) begin
    b = new();
    b.slots = (i == 4) ? 3 : 1;
    b.addr = addr;
    b.decode = 2'(rng32());
    p.add_placed(b);
    addr += 2 * b.len();
  end
  void'(ecc_add_jump(p, addr, BANK1 + ECC_SPIN_OFFSET));
  p.base = ECC_LENGTH_CODE;
  p.entry = ECC_LENGTH_CODE;
  header_word = p.bundles[4].addr;
  if (header_word != TCM_BASE + 32'h808) tb_fail("ecc_header_length: B is not at 0x808");
  prog = p;

  use_core_defaults();
  bring_up(p, 1'b1, 1'b0);
  ecc_registers_quiet();
  ecc_load_spin(BANK1 + ECC_SPIN_OFFSET);
  u_core.timing_check = 1'b1;
  boot_at(ecc_park_addr);
  repeat (20) @(posedge clk);

  // row 0x810 written again as it is, with check bit 0 of its low word inverted
  ecc_write_inject(16'h0001);
  data = {model.image_word(header_word + 8), model.image_word(header_word + 16)};
  strb = {8'hFF, 8'hFF};
  ecc_loader_burst("row 0x810", header_word + 8, data, strb);

  // slots_m1 bit 1, data bit 1 of the header word, stored inverted
  @(negedge clk);
  bd_tcm_flip(header_word, 1);
  stored = bd_tcm_peek(header_word);
  if (stored[1] !== 1'b0 || stored[71:64] !== ecc_encode(model.image_word(header_word))) begin
    tb_fail("ecc_header_length: B's header word is not stored with slots_m1 bit 1 clear under its own check bits");
  end
  $display("ecc_header_length: B at 0x%08h header 0x%04h, stored as 0x%04h", header_word,
           p.bundles[4].header(), stored[15:0]);
  stored = bd_tcm_peek(header_word + 8);
  if (stored[63:0] !== model.image_word(header_word + 8) || stored[71:64] !== (ecc_encode(stored[63:0]) ^ 8'h01)) begin
    tb_fail("ecc_header_length: the word at 0x810 does not hold the planted check-bit error");
  end

  // t is the redirect cycle, and B comes in t+11 instead of t+8
  expected_rel = '{4, 5, 6, 7, 11, 12, 13};
  u_core.clear_logs();
  u_core.redirect(p.entry);
  t = u_core.last_redirect;
  waited = 0;
  do begin
    @(posedge clk);
    waited++;
    first = present_after(t);
  end while ((first < 0 || u_core.present_log.size() - first < 7) && waited < 80);
  if (first < 0 || u_core.present_log.size() - first < 7) tb_fail("ecc_header_length: fewer than 7 bundles presented");
  for (int i = 0; i < 7; i++) begin
    if (u_core.present_log[first + i].addr != p.bundles[i].addr
        || u_core.present_log[first + i].cycle - t != expected_rel[i]) begin
      tb_fail($sformatf("ecc_header_length: bundle 0x%08h presented in t+%0d, expected 0x%08h in t+%0d",
                        u_core.present_log[first + i].addr, u_core.present_log[first + i].cycle - t,
                        p.bundles[i].addr, expected_rel[i]));
    end
  end
  repeat (20) @(posedge clk);
  ecc_park();
  repeat (12) @(posedge clk);
  stop_core();
  repeat (4) @(posedge clk);
  u_core.timing_check = 1'b0;

  ecc_ce_count(count);
  tb_measure("ecc_header_length_retries", $sformatf("%0d", timing.retries));
  tb_measure("ecc_header_length_corrected", $sformatf("%0d", count));
  if (timing.retries != 1) tb_fail($sformatf("ecc_header_length: the timing model counts %0d retries, not one", timing.retries));
  if (model.ecc_ce_count != 2) tb_fail($sformatf("ecc_header_length: the model counts %0d corrected words, not 2", model.ecc_ce_count));
  if (count != 2) tb_fail($sformatf("ecc_header_length: ECC_CE_COUNT %0d, expected 2", count));
  ecc_expect_status("header length", ECC_STATUS_TCM_CE);
endtask

// a retried fall-through of a buffered loop

// Four copies of one loop, 256 bytes apart from 0x400: three plain bundles of 7, 7 and 5
// parcels, a buffered setup at +0x26 with a count of 12 over the one-bundle body at +0x2C (the
// loop end), the fall-through F at +0x32 with three full slots and the bundle after it at
// +0x40, then plain bundles and a jump to the spin loop. The copies differ in the body, plain
// or wait-for-frame, and in the bundle after F, four full slots that run into the packet at
// +0x50 or two that stay inside F's block.
localparam logic [31:0] ECC_FALL_CODE = TCM_BASE + 32'h0400;
localparam int unsigned ECC_FALL_COUNT = 12;

function automatic bundle_desc ecc_fall_bundle(code_image p, int unsigned addr, int slots,
                                               wait_kind_e wait_kind = WAIT_NONE);
  bundle_desc b;
  b = new();
  b.slots = slots;
  b.wait_kind = wait_kind;
  b.addr = addr;
  b.decode = 2'(rng32());
  p.add_placed(b);
  return b;
endfunction

function automatic void ecc_fall_layout(code_image p, int unsigned base, bit wait_body, bit outside);
  bundle_desc  b;
  int unsigned addr;
  int          slots[3];
  addr = base;
  slots = '{3, 3, 2};
  foreach (slots[i]) begin
    b = ecc_fall_bundle(p, addr, slots[i]);
    addr += 2 * b.len();
  end

  b = new();
  b.slots = 1;
  b.ctrl = CTRL_LOOP;
  b.loop_count = 16'(ECC_FALL_COUNT);
  b.loop_buffered = 1'b1;
  b.loop_length = 10'd3;
  b.addr = addr;
  b.decode = 2'(rng32());
  p.add_placed(b);
  addr += 2 * b.len();

  b = ecc_fall_bundle(p, addr, 1, wait_body ? WAIT_FRAME : WAIT_NONE);
  addr += 2 * b.len();
  b = ecc_fall_bundle(p, addr, 3);
  addr += 2 * b.len();
  b = ecc_fall_bundle(p, addr, outside ? 4 : 2);
  addr += 2 * b.len();
  for (int i = 0; i < 4; i++) begin
    b = ecc_fall_bundle(p, addr, 2);
    addr += 2 * b.len();
  end
  void'(ecc_add_jump(p, addr, BANK1 + ECC_SPIN_OFFSET));

  if (!p.at.exists(base + 32'h2C) || !p.at.exists(base + 32'h32) || !p.at.exists(base + 32'h40)) begin
    tb_fail($sformatf("ecc_loop_fall_retry: layout at 0x%08h misplaced", base));
  end
endfunction

function automatic int ecc_fall_presented(int unsigned addr);
  int n;
  n = 0;
  foreach (u_core.present_log[i]) if (u_core.present_log[i].addr == addr) n++;
  return n;
endfunction

// One run of a layout. Decode holds the loop end at its first presentation so that it is
// accepted held cycles after F's first X cycle x. In the plain layout x is that first
// presentation. In the wait layout the loop end parks the front end on F, so F is cut in w+1 for
// the wake w that releases it, and x is w+2. Every replayed wait bundle gets a wake two cycles
// after it is presented. Decode can also hold the last replayed bundle for late cycles, which
// for a wait bundle (late of 5) makes its acceptance decide F's cycle instead of the wake.
task automatic ecc_fall_case(input code_image p, input int unsigned base, input bit wait_body, input bit outside,
                             input int held, input int late, input bit error);
  string           label;
  int unsigned     loop_end;
  int unsigned     fall;
  int unsigned     after;
  int unsigned     count_before;
  int unsigned     count_after;
  int unsigned     model_before;
  int unsigned     retries_before;
  int              index;
  int              deliveries;
  longint unsigned x;
  longint unsigned wake;
  longint unsigned first_accept;
  longint unsigned r;
  longint unsigned last_shown;
  longint unsigned fall_expected;
  longint unsigned after_expected;
  longint unsigned fall_seen;
  longint unsigned after_seen;

  label = $sformatf("ecc_loop_fall_retry %s body, %s successor, loop end accepted in x+%0d, last held %0d, %s",
                    wait_body ? "wait" : "plain", outside ? "outside" : "inside", held, late,
                    error ? "error" : "no error");
  loop_end = base + 32'h2C;
  fall = base + 32'h32;
  after = base + 32'h40;
  ecc_ce_count(count_before);
  model_before = model.ecc_ce_count;
  retries_before = timing.retries;

  ecc_restore_row(p, fall + 6);
  @(negedge clk);
  if (error) bd_tcm_flip(fall + 6, rng_range(64, 71));
  u_core.clear_logs();
  u_core.hold_addr <= loop_end;
  u_core.hold_en <= wait_body || (held > 0);
  u_core.redirect(base);

  // loop end and the release of decode
  restart_wait_presented(loop_end, 0, index);
  x = u_core.present_log[index].cycle;
  if (wait_body) begin
    restart_wake_in(u_core.cycle + 2, wake);
    x = wake + 2;
  end
  if (wait_body || (held > 0)) begin
    restart_wait_until(x + held - 1);
    u_core.hold_en <= 1'b0;
  end

  // replays, their wakes and the hold of the last one
  for (int n = 2; n <= ECC_FALL_COUNT; n++) begin
    if ((n == ECC_FALL_COUNT) && (late > 0)) begin
      while (reg_delivered_count(loop_end) < n - 1) @(negedge clk);
      u_core.hold_en <= 1'b1;
    end
    if (wait_body || ((n == ECC_FALL_COUNT) && (late > 0))) begin
      while (ecc_fall_presented(loop_end) < n) @(negedge clk);
      last_shown = u_core.cycle;
    end
    if (wait_body) restart_wake_in(u_core.cycle + 2, wake);
  end
  if (late > 0) begin
    restart_wait_until(last_shown + late - 1);
    u_core.hold_en <= 1'b0;
  end
  restart_wait_presented(after, 0, index);
  after_seen = u_core.present_log[index].cycle;
  fall_seen = u_core.present_log[present_index(fall, 0)].cycle;

  deliveries = 0;
  foreach (u_core.deliver_log[i]) begin
    if (u_core.deliver_log[i].addr != loop_end) continue;
    if (deliveries == 0) first_accept = u_core.deliver_log[i].cycle;
    r = u_core.deliver_log[i].cycle;
    deliveries++;
  end
  if (deliveries != ECC_FALL_COUNT) tb_fail($sformatf("%s: loop end delivered %0d times", label, deliveries));
  if (first_accept != x + held) begin
    tb_fail($sformatf("%s: loop end first accepted in x+%0d, x in cycle %0d", label, first_accept - x, x));
  end
  if ((late > 0) && (r != last_shown + late)) begin
    tb_fail($sformatf("%s: last replayed bundle accepted %0d cycles after its presentation", label, r - last_shown));
  end

  // F without the error comes in r+1, or for a last replayed wait bundle in w+3 or r+1,
  // whichever is later. A retry adds 3 cycles when the loop end is accepted in x, and 1 when it
  // is accepted in x+1, and then a successor outside F's block is cut no earlier than the cycle
  // in which F is presented.
  fall_expected = r + 1;
  if (wait_body && (wake + 3 > fall_expected)) fall_expected = wake + 3;
  if (error && (held == 0)) fall_expected += 3;
  if (error && (held == 1)) fall_expected += 1;
  after_expected = fall_expected + ((error && (held == 1) && outside) ? 2 : 1);
  $display("%s: x %0d, r x+%0d, last wake x+%0d, F in r+%0d, after it in r+%0d", label, x, r - x,
           wait_body ? wake - x : 0, fall_seen - r, after_seen - r);
  if (fall_seen != fall_expected || after_seen != after_expected) begin
    tb_fail($sformatf("%s: F presented in r+%0d and the bundle after it in r+%0d, expected r+%0d and r+%0d",
                      label, fall_seen - r, after_seen - r, fall_expected - r, after_expected - r));
  end

  repeat (8) @(posedge clk);
  ecc_park();
  ecc_ce_count(count_after);
  if (count_after != count_before + error || model.ecc_ce_count != model_before + error) begin
    tb_fail($sformatf("%s: ECC_CE_COUNT went from %0d to %0d and the model's count from %0d to %0d", label,
                      count_before, count_after, model_before, model.ecc_ce_count));
  end
  if (timing.retries != retries_before + error) begin
    tb_fail($sformatf("%s: the timing model counts %0d retries", label, timing.retries - retries_before));
  end
endtask

task automatic test_ecc_loop_fall_retry();
  code_image   p;
  int unsigned base;

  p = new();
  for (int layout = 0; layout < 4; layout++) begin
    ecc_fall_layout(p, ECC_FALL_CODE + 256 * layout, layout >= 2, layout % 2 == 0);
  end
  p.base = ECC_FALL_CODE;
  p.entry = ECC_FALL_CODE;
  prog = p;

  use_core_defaults();
  bring_up(p, 1'b1, 1'b0);
  model.loops_enabled = 1'b1;
  ecc_registers_quiet();
  ecc_load_spin(BANK1 + ECC_SPIN_OFFSET);
  u_core.auto_wake = 1'b0;
  u_core.timing_check = 1'b1;
  boot_at(ecc_park_addr);
  repeat (20) @(posedge clk);

  for (int layout = 0; layout < 4; layout++) begin
    base = ECC_FALL_CODE + 256 * layout;
    for (int held = 0; held <= 3; held++) begin
      for (int late = 0; late < 2; late++) begin
        for (int error = 0; error < 2; error++) begin
          ecc_fall_case(p, base, layout >= 2, layout % 2 == 0, held, late * ((layout >= 2) ? 5 : 2), error);
        end
      end
    end
  end

  stop_core();
  repeat (4) @(posedge clk);
  u_core.timing_check = 1'b0;
  tb_measure("ecc_loop_fall_retry_retries", $sformatf("%0d", timing.retries));
  ecc_expect_status("loop fall-through", ECC_STATUS_TCM_CE);
endtask

// dispatch

task automatic run_ecc_test(input string test, output bit found);
  found = 1'b1;
  case (test)
    "ecc_single": fork test_ecc_single(); join
    "ecc_stuck":  fork test_ecc_stuck(); join
    "ecc_double": fork test_ecc_double(); join
    "ecc_other_word": fork test_ecc_other_word(); join
    "ecc_stale": fork test_ecc_stale(); join
    "ecc_special": fork test_ecc_special(); join
    "ecc_two_rows": fork test_ecc_two_rows(); join
    "ecc_header_length": fork test_ecc_header_length(); join
    "ecc_loop_fall_retry": fork test_ecc_loop_fall_retry(); join
    default: found = 1'b0;
  endcase
endtask
