// Instruction cache, external port, keystream and Q-Channel tests

// one megabyte above the TCM, within reach of a direct transfer from TCM code
localparam logic [31:0] XIP_BASE = TCM_BASE + 32'h0010_0000;
localparam logic [31:0] XIP_PAGE = 32'h1000;
localparam logic [31:0] XIP_PARK = TCM_BASE + 32'h200;
localparam logic [31:0] XIP_WAY_STRIDE = 32'h1000;  // lines this far apart share a cache set

// test environment
code_image   xip_ext_images[$];
code_image   xip_tcm_images[$];
logic [31:0] xip_region_first[4];
logic [31:0] xip_region_last[4];
logic [3:0]  xip_region_attr[4];
logic [31:0] xip_region_nonce[4];
bit          xip_region_used[4];
logic [127:0] xip_key[2];
bit          xip_key_wide[2];
bit          xip_key_used[2];
bit          xip_static_all;
bit          xip_prefetch;

// External port monitor. It counts cycles exactly as the decode model does, so its cycle
// numbers can be compared with the delivery and presentation logs.
longint unsigned xip_cycle;
int unsigned     xip_outstanding;
bit              xip_ar_waiting;
longint unsigned xip_ar_cycle;
longint unsigned xip_ar_rise_cycle;
longint unsigned xip_last_beat_cycle;
longint unsigned xip_qreq_low_cycle;
longint unsigned xip_qaccept_fall_cycle;
longint unsigned xip_qaccept_rise_cycle;
longint unsigned xip_zeroize_cycle;
bit              xip_qreq_low;
bit              xip_qaccept_low;

// Reads in flight by line, and the last invalidate or zeroize. A second read of a line is legal
// only when one of these covered the read already in flight, that is came after its miss. The
// miss is not seen at the ports, and a deferred miss can wait for a free buffer or a Q-Channel
// exit for any time, but a redirect drops it. So we take the miss as no earlier than the last
// redirect, and no earlier than 12 cycles before the address channel last went busy otherwise.
int unsigned     xip_line_busy[int unsigned];
longint unsigned xip_line_issue[int unsigned];
int unsigned     xip_id_line[4];
longint unsigned xip_cover_cycle;
longint unsigned xip_alloc_bound;
longint unsigned xip_ar_busy_start;
longint unsigned xip_redirect_cycle;

// Checks against the model's regions and keys, on in tests that set them up through xip_setup
bit              xip_model_checks;
longint unsigned xip_encrypted_issue;
bit              xip_arvalid_before;
bit              xip_ar_waiting_before;
logic            xip_qactive_before;
logic            xip_qaccept_before;

always @(posedge clk) begin
  xip_cycle++;
  if (!rst_n) begin
    xip_outstanding = 0;
    xip_line_busy.delete();
    xip_line_issue.delete();
    xip_encrypted_issue = 0;
    xip_ar_waiting = 1'b0;
    xip_arvalid_before = 1'b0;
    xip_qreq_low = 1'b0;
    xip_qaccept_low = 1'b1;
  end else begin
    if (qdeny !== 1'b0) tb_fail("o_qdeny raised");

    // Q-Channel edges
    if (qaccept_n === 1'b0 && !xip_qaccept_low) xip_qaccept_fall_cycle = xip_cycle;
    if (qaccept_n === 1'b1 && xip_qaccept_low) xip_qaccept_rise_cycle = xip_cycle;
    xip_qaccept_low = qaccept_n === 1'b0;

    // a read presented once the synchronized request is low
    xip_ar_waiting_before = xip_ar_waiting;
    if (m_arvalid === 1'b1 && !xip_arvalid_before) xip_ar_busy_start = xip_cycle;
    xip_arvalid_before = m_arvalid === 1'b1;
    if (m_arvalid === 1'b1 && !xip_ar_waiting) begin
      xip_ar_rise_cycle = xip_cycle;
      if (xip_qreq_low && xip_cycle >= xip_qreq_low_cycle + 4) begin
        tb_fail($sformatf("cycle %0d: read at 0x%08h presented %0d cycles after i_qreq_n fell", xip_cycle,
                          m_araddr, xip_cycle - xip_qreq_low_cycle));
      end
    end
    xip_ar_waiting = m_arvalid === 1'b1 && m_arready !== 1'b1;

    if (exe_redirect === 1'b1) xip_redirect_cycle = xip_cycle;
    if (psel && penable && pwrite && (paddr == REG_CACHE_INV || paddr == REG_KEY_ZEROIZE)) begin
      xip_cover_cycle = xip_cycle;
    end
    // Encrypted reads issue at least four cycles apart, and a miss under an empty key slot reads
    // nothing. A read whose miss came before a zeroize may still be presented after it.
    xip_alloc_bound = xip_ar_busy_start - 12;
    if (xip_redirect_cycle < xip_alloc_bound) xip_alloc_bound = xip_redirect_cycle;
    if (xip_model_checks && m_arvalid === 1'b1 && !xip_ar_waiting_before && model.encrypted_at(m_araddr)
        && !model.key_ready_at(m_araddr) && xip_zeroize_cycle < xip_alloc_bound) begin
      tb_fail($sformatf("cycle %0d: read at 0x%08h presented under an empty key slot", xip_cycle, m_araddr));
    end
    if (xip_model_checks && m_arvalid === 1'b1 && m_arready === 1'b1 && model.encrypted_at(m_araddr)) begin
      if (xip_encrypted_issue != 0 && xip_cycle < xip_encrypted_issue + 4) begin
        tb_fail($sformatf("cycle %0d: encrypted read at 0x%08h issued %0d cycles after the one before", xip_cycle,
                          m_araddr, xip_cycle - xip_encrypted_issue));
      end
      xip_encrypted_issue = xip_cycle;
    end

    if (m_arvalid === 1'b1 && m_arready === 1'b1) begin
      xip_outstanding++;
      xip_ar_cycle = xip_cycle;
      if (xip_line_busy.exists(xip_line(m_araddr)) && xip_line_busy[xip_line(m_araddr)] != 0
          && xip_line_issue[xip_line(m_araddr)] > xip_cover_cycle) begin
        tb_fail($sformatf("cycle %0d: read ID %0d at 0x%08h while a read of its line, missed from cycle %0d on, is in flight",
                          xip_cycle, m_arid, m_araddr, xip_line_issue[xip_line(m_araddr)]));
      end
      xip_line_busy[xip_line(m_araddr)] = xip_line_busy.exists(xip_line(m_araddr))
                                          ? xip_line_busy[xip_line(m_araddr)] + 1 : 1;
      xip_alloc_bound = xip_ar_busy_start - 12;
      if (xip_redirect_cycle < xip_alloc_bound) xip_alloc_bound = xip_redirect_cycle;
      xip_line_issue[xip_line(m_araddr)] = xip_alloc_bound;
      xip_id_line[m_arid] = xip_line(m_araddr);
    end
    if (m_rvalid === 1'b1 && m_rready === 1'b1 && m_rlast === 1'b1) begin
      if (xip_outstanding == 0) tb_fail("last beat with no read outstanding");
      else xip_outstanding--;
      xip_last_beat_cycle = xip_cycle;
      if (xip_line_busy.exists(xip_id_line[m_rid]) && xip_line_busy[xip_id_line[m_rid]] != 0) begin
        xip_line_busy[xip_id_line[m_rid]]--;
      end
    end

    if (u_core.trace && (qactive !== xip_qactive_before || qaccept_n !== xip_qaccept_before)) begin
      $display("xip %0d: qreq_n %b qaccept_n %b qactive %b", xip_cycle, qreq_n, qaccept_n, qactive);
    end
    xip_qactive_before = qactive;
    xip_qaccept_before = qaccept_n;

    // QACTIVE means a miss waits for the master, which never happens in the run state
    if (qactive === 1'b1 && qreq_n === 1'b1 && qaccept_n === 1'b1 && xip_cycle > xip_qaccept_rise_cycle + 2
        && !xip_qreq_low) begin
      tb_fail($sformatf("cycle %0d: o_qactive high in the run state", xip_cycle));
    end
    if (qreq_n === 1'b0 && !xip_qreq_low) xip_qreq_low_cycle = xip_cycle;
    xip_qreq_low = qreq_n === 1'b0;

    if (psel && penable && pwrite && paddr == REG_KEY_ZEROIZE) xip_zeroize_cycle = xip_cycle;
  end
end

// No read is outstanding or presented while the Q-Channel is stopped. The count is sampled
// before this cycle's beats, so a last beat accepted while stopped fails too.
a_no_read_while_stopped: assert property (@(posedge clk) disable iff (!rst_n)
                                          qaccept_n === 1'b0 |-> xip_outstanding == 0 && m_arvalid !== 1'b1)
  else tb_fail($sformatf("cycle %0d: o_qaccept_n low with %0d reads outstanding, ARVALID %b", xip_cycle,
                         xip_outstanding, m_arvalid));

// helpers

function automatic logic [31:0] xip_line(input logic [31:0] addr);
  /* verilator no_inline_task */
  return {addr[31:5], 5'd0};
endfunction

function automatic void xip_clear_env();
  xip_ext_images.delete();
  xip_tcm_images.delete();
  foreach (xip_region_used[n]) xip_region_used[n] = 1'b0;
  foreach (xip_key_used[s]) begin
    xip_key_used[s] = 1'b0;
    xip_key_wide[s] = 1'b0;
  end
  xip_static_all = 1'b0;
  xip_prefetch = 1'b1;
endfunction

function automatic void xip_set_region(input int n, input logic [31:0] first, input logic [31:0] last,
                                       input bit enable, input bit static_mode, input bit encrypted,
                                       input bit slot, input logic [31:0] nonce);
  xip_region_first[n] = first;
  xip_region_last[n] = last;
  xip_region_attr[n] = {slot, encrypted, static_mode, enable};
  xip_region_nonce[n] = nonce;
  xip_region_used[n] = 1'b1;
endfunction

// a key of 80 bits in key[79:0], or of 128 bits when wide is set
function automatic void xip_set_key(input int slot, input logic [127:0] key, input bit wide = 1'b0);
  xip_key[slot] = key;
  xip_key_wide[slot] = wide;
  xip_key_used[slot] = 1'b1;
endfunction

function automatic logic [79:0] xip_random_key();
  return {16'(rng32()), rng32(), rng32()};
endfunction

function automatic logic [127:0] xip_random_key128();
  return {rng32(), rng32(), rng32(), rng32()};
endfunction

// a read of this address goes on the bus
function automatic bit xip_reads_expected(input logic [31:0] addr);
  return XIP_EN && model.parcel_fault(addr) != FAULT_CODE_REGION
         && (!model.encrypted_at(addr) || KEYSTREAM_EN);
endfunction

task automatic xip_write_region(input int n);
  logic [11:0] offset;
  offset = REG_REGION + 12'(16 * n);
  u_apb.write_expect(offset, xip_region_first[n] & 32'hFFFF_F000, 1'b0);
  u_apb.write_expect(offset + 12'h4, xip_region_last[n] & 32'hFFFF_F000, 1'b0);
  u_apb.write_expect(offset + 12'h8, {28'd0, xip_region_attr[n]}, 1'b0);
  u_apb.write_expect(offset + 12'hC, xip_region_nonce[n], 1'b0);
  model.set_region(n, xip_region_first[n][31:12], xip_region_last[n][31:12], xip_region_attr[n][0],
                   xip_region_attr[n][1], xip_region_attr[n][2], xip_region_attr[n][3], xip_region_nonce[n]);
endtask

// A key register write whose response the model predicts. Removed key registers take writes
// without an error.
task automatic xip_key_write(input logic [11:0] offset, input logic [31:0] data);
  u_apb.write_expect(offset, data, model.key_register_write(offset, data));
endtask

// The key words in order, the last one loads the slot. The slot's KEY_SIZE bit must be set first
// for a 128-bit key.
task automatic xip_write_key(input int slot, input logic [127:0] key, input bit wide = 1'b0);
  logic [11:0] offset;
  offset = (slot == 0) ? REG_KEY0 : REG_KEY1;
  xip_key_write(offset, key[31:0]);
  xip_key_write(offset + 12'h4, key[63:32]);
  xip_key_write(offset + 12'h8, wide ? key[95:64] : {16'd0, key[79:64]});
  if (wide) xip_key_write(offset + 12'hC, key[127:96]);
endtask

// KEY_SIZE when a slot takes 128 bits, then every key of the environment
task automatic xip_write_keys();
  if (xip_key_wide[0] || xip_key_wide[1]) xip_key_write(REG_KEY_SIZE, {30'd0, xip_key_wide[1], xip_key_wide[0]});
  foreach (xip_key_used[s]) if (xip_key_used[s]) xip_write_key(s, xip_key[s], xip_key_wide[s]);
endtask

task automatic xip_write_ctrl();
  u_apb.write_expect(REG_CTRL, {29'd0, 1'b1, xip_prefetch, xip_static_all}, 1'b0);
  model.set_static_all(xip_static_all);
endtask

task automatic xip_set_prefetch(input bit enable);
  xip_prefetch = enable;
  xip_write_ctrl();
endtask

// TCM bytes go through the loader, external bytes are encrypted with the keystream of their
// own address and slot and stored in the memory model
task automatic xip_load_image(input code_image p);
  logic [7:0]  tcm_bytes[int unsigned];
  int unsigned first;
  int unsigned last;
  first = '1;
  last = 0;
  foreach (p.image[a]) begin
    if (model.in_tcm(a)) begin
      tcm_bytes[a] = p.image[a];
      if (a < first) first = a;
      if (a > last) last = a;
    end else begin
      model.write_plain_byte(a, p.image[a]);
      u_xmem.write_byte(a, model.read_byte(a));
    end
  end
  if (tcm_bytes.size() != 0) loader_write_bytes(first, last, tcm_bytes, 1'b1);
endtask

function automatic code_image xip_make_park();
  code_image  p;
  bundle_desc b;
  p = new();
  b = new();
  b.addr = XIP_PARK;
  b.slots = 1;
  b.ctrl = CTRL_JUMP;
  b.hint = 1'b1;
  b.target_addr = XIP_PARK;
  p.base = XIP_PARK;
  p.entry = XIP_PARK;
  p.limit = XIP_PARK;
  p.add_placed(b);
  return p;
endfunction

// Reset, regions and keys while stopped and held, code, then the Q-Channel exit. Boots at entry,
// or in the TCM spin loop when entry is zero.
task automatic xip_setup(input code_image p, input int unsigned entry);
  bit done;
  u_core.active = 1'b0;
  u_core.watchdog_en = 1'b0;
  u_q.set_request(1'b0);
  u_xmem.release_all();
  reset_dut(8);
  new_model();
  model.xip_built = 1;
  xip_model_checks = 1'b1;
  xip_traffic_expected = XIP_EN;
  u_xmem.clear_stats();
  u_core.prog = p;
  u_core.fault_target = (entry != 0) ? entry : XIP_PARK;
  if (fill_en) fill_tcm_random();
  xip_tcm_images.push_back(xip_make_park());
  write_dictionary(p);
  xip_write_ctrl();
  if (scrub_fast) u_apb.write_expect(REG_ECC_CTRL, ECC_CTRL_FAST, 1'b0);
  foreach (xip_region_used[n]) if (xip_region_used[n]) xip_write_region(n);
  xip_write_keys();
  foreach (xip_tcm_images[i]) xip_load_image(xip_tcm_images[i]);
  foreach (xip_ext_images[i]) xip_load_image(xip_ext_images[i]);
  check_apb("external path configuration");
  u_q.exit(done);
  if (!done) tb_fail("Q-Channel exit not acknowledged");
  boot_at((entry != 0) ? entry : XIP_PARK);
endtask

task automatic xip_wait_quiet(input int unsigned quiet_cycles, input int unsigned limit = 5000);
  int unsigned quiet;
  int unsigned waited;
  quiet = 0;
  waited = 0;
  while (quiet < quiet_cycles) begin
    @(posedge clk);
    waited++;
    if (u_xmem.outstanding == 0 && m_arvalid !== 1'b1) quiet++;
    else quiet = 0;
    if (waited > limit) tb_fail($sformatf("external reads still outstanding after %0d cycles", limit));
  end
endtask

// spin in the TCM with no read left on the bus
task automatic xip_park();
  u_core.redirect(XIP_PARK);
  repeat (12) @(posedge clk);
  xip_wait_quiet(6);
endtask

task automatic xip_redirect(input logic [31:0] target);
  u_core.redirect(target);
endtask

task automatic xip_invalidate(input logic [31:0] value);
  logic [31:0] data;
  bit          slverr;
  int          polls;
  u_apb.write_expect(REG_CACHE_INV, value, 1'b0);
  polls = 0;
  do begin
    u_apb.read(REG_CACHE_STATUS, data, slverr);
    polls++;
  end while (data[0] === 1'b1 && polls < 400);
  if (data[0] !== 1'b0) tb_fail("CACHE_STATUS.INV_BUSY stays set");
endtask

task automatic xip_invalidate_all();
  xip_invalidate(32'h0000_0002);
endtask

task automatic xip_invalidate_line(input logic [31:0] addr);
  xip_invalidate({addr[31:5], 5'b00001});
endtask

// bundles delivered from now on
task automatic xip_run(input int unsigned bundles);
  run_until_checked(u_core.checked + bundles);
endtask

// a copy of a program moved by delta bytes; relative targets keep the bytes as they are
function automatic code_image xip_clone(input code_image p, input int unsigned delta);
  code_image  c;
  bundle_desc b;
  c = new();
  c.dict = p.dict;
  foreach (p.bundles[i]) begin
    b = new();
    b.addr = p.bundles[i].addr + delta;
    b.index = i;
    b.slots = p.bundles[i].slots;
    b.cmask = p.bundles[i].cmask;
    b.ctrl = p.bundles[i].ctrl;
    b.wait_kind = p.bundles[i].wait_kind;
    b.hint = p.bundles[i].hint;
    b.decode = p.bundles[i].decode;
    b.target_index = p.bundles[i].target_index;
    b.alt_index = p.bundles[i].alt_index;
    b.target_addr = p.bundles[i].target_addr + delta;
    b.behaviour = p.bundles[i].behaviour;
    b.pattern = p.bundles[i].pattern;
    b.pattern_len = p.bundles[i].pattern_len;
    c.bundles.push_back(b);
    c.at[b.addr] = b;
  end
  foreach (p.image[a]) c.image[a + delta] = p.image[a];
  c.base = p.base + delta;
  c.entry = p.entry + delta;
  c.limit = p.limit + delta;
  c.main_count = p.main_count;
  foreach (p.function_start[i]) c.function_start.push_back(p.function_start[i]);
  return c;
endfunction

// first plain bundle from index from on whose first parcel sits at a parcel offset of its line
function automatic int xip_find_offset(input code_image p, input int offset, input int from);
  /* verilator no_inline_task */
  for (int i = from; i < p.bundles.size(); i++) begin
    if (((p.bundles[i].addr >> 1) & 15) == offset && p.bundles[i].ctrl == CTRL_NONE) return i;
  end
  return -1;
endfunction

function automatic bit xip_straddles(input bundle_desc b);
  return xip_line(b.addr) != xip_line(b.addr + 2 * b.len() - 1);
endfunction

// The placement of a straight program is moved by one parcel at a time until a bundle
// straddles the given address.
function automatic void xip_place_straddling(input code_image p, input int unsigned start,
                                             input logic [31:0] boundary);
  for (int shift = 0; shift < 16; shift++) begin
    p.place(start + 2 * shift);
    foreach (p.bundles[i]) begin
      if (p.bundles[i].addr < boundary && p.bundles[i].addr + 2 * p.bundles[i].len() > boundary) return;
    end
  end
  tb_fail($sformatf("no placement gives a bundle across 0x%08h", boundary));
endfunction

// a straight run of bundles from start up to at least stop, then a hinted jump to target
function automatic int unsigned xip_segment(input code_image p, input int unsigned start,
                                            input int unsigned stop, input int unsigned target,
                                            input int max_len = 9);
  bundle_desc  b;
  int unsigned addr;
  addr = start;
  while (addr < stop) begin
    b = new();
    if (!p.shape(b, rng_range(2, max_len), 1'b0, DECOMP_EN)) void'(p.shape(b, 3, 1'b0, DECOMP_EN));
    b.addr = addr;
    b.decode = 2'(rng32());
    p.add_placed(b);
    addr += 2 * b.len();
  end
  b = new();
  b.slots = 1;
  b.ctrl = CTRL_JUMP;
  b.hint = 1'b1;
  b.addr = addr;
  b.target_addr = target;
  b.decode = 2'(rng32());
  p.add_placed(b);
  if (p.base == 0 || start < p.base) p.base = start;
  return addr + 2 * b.len();
endfunction

function automatic int xip_read_index(input logic [31:0] addr);
  foreach (u_xmem.log[i]) begin
    if (xip_line(u_xmem.log[i].addr) == xip_line(addr)) return i;
  end
  return -1;
endfunction

// every line of [first, last] read exactly expected times since the last clear, or at least
task automatic xip_check_line_reads(input string label, input logic [31:0] first, input logic [31:0] last,
                                    input int unsigned expected, input bit at_least = 1'b0);
  int unsigned reads;
  for (logic [31:0] line = xip_line(first); line <= xip_line(last); line += 32) begin
    reads = u_xmem.reads_of_line(line);
    if (!xip_reads_expected(line)) begin
      if (reads != 0) tb_fail($sformatf("%s: line 0x%08h read %0d times, expected no read", label, line, reads));
    end else if (at_least ? reads < expected : reads != expected) begin
      tb_fail($sformatf("%s: line 0x%08h read %0d times, expected %0d", label, line, reads, expected));
    end
  end
endtask

// Reads of a straight program start at beat 0, except the demand read of the line that holds a
// redirect target or the target of the program's closing jump, which starts at the beat that
// holds that target.
task automatic xip_check_critical_beats(input string label, input logic [31:0] target,
                                        input logic [31:0] jump_target);
  foreach (u_xmem.log[i]) begin
    if (u_xmem.log[i].id < 2 && u_xmem.log[i].addr == {jump_target[31:3], 3'b000}) continue;
    if (xip_line(u_xmem.log[i].addr) == xip_line(target) && u_xmem.log[i].id < 2) begin
      if (u_xmem.log[i].addr != {target[31:3], 3'b000}) begin
        tb_fail($sformatf("%s: read of the target line at 0x%08h, critical beat is 0x%08h", label,
                          u_xmem.log[i].addr, {target[31:3], 3'b000}));
      end
    end else if (u_xmem.log[i].addr[4:0] != 5'd0) begin
      tb_fail($sformatf("%s: read at 0x%08h does not start at beat 0", label, u_xmem.log[i].addr));
    end
  end
endtask

task automatic xip_expect_no_prefetch(input string label);
  if (u_xmem.id_reads[2] + u_xmem.id_reads[3] != 0) begin
    tb_fail($sformatf("%s: %0d prefetch reads with CTRL.PREFETCH_EN clear", label,
                      u_xmem.id_reads[2] + u_xmem.id_reads[3]));
  end
endtask

// hits, misses, blocks across two lines, bundles into a missing line

task automatic test_xip_fetch();
  gen_cfg      cfg;
  code_image   plain;
  code_image   enc;
  code_image   images[2];
  bundle_desc  b;
  int          idx;
  int          count;
  int          straddlers;
  logic [31:0] target;
  logic [31:0] next_line;
  string       label;

  cfg = default_cfg();
  plain = new();
  plain.build_straight(cfg, XIP_BASE + 32'h100 + 2 * rng_range(0, 15), 150);
  enc = new();
  enc.build_straight(cfg, XIP_BASE + XIP_PAGE + 32'h100 + 2 * rng_range(0, 15), 150);
  images = '{plain, enc};
  xip_clear_env();
  xip_set_region(0, XIP_BASE, XIP_BASE + XIP_PAGE - 1, 1'b1, 1'b0, 1'b0, 1'b0, 32'd0);
  xip_set_region(1, XIP_BASE + XIP_PAGE, XIP_BASE + 2 * XIP_PAGE - 1, 1'b1, 1'b0, 1'b1, 1'b0, rng32());
  xip_set_key(0, xip_random_key());
  xip_ext_images = {plain, enc};
  xip_prefetch = 1'b0;
  use_core_defaults();
  u_core.watchdog_limit = 1000;
  u_xmem.latency_min = 4;
  u_xmem.latency_max = 12;
  xip_setup(plain, 32'd0);

  // two laps of each program: every line is read once and then hits
  foreach (images[k]) begin
    label = (k == 0) ? "plain" : "encrypted";
    u_xmem.clear_stats();
    xip_redirect(images[k].entry);
    xip_run(2 * images[k].bundles.size());
    xip_park();
    xip_check_line_reads({label, " laps"}, images[k].base, images[k].limit - 1, 1);
    xip_expect_no_prefetch(label);
    tb_measure($sformatf("xip_fetch_%s_lap_reads", label), $sformatf("%0d", u_xmem.reads));
  end

  // a bundle that straddles into a missing line, with its first line cached
  straddlers = 0;
  foreach (images[k]) begin
    count = 0;
    for (int i = 0; i < images[k].bundles.size() - 1 && count < 20; i++) begin
      b = images[k].bundles[i];
      if (!xip_straddles(b) || b.ctrl != CTRL_NONE) continue;
      next_line = xip_line(b.addr) + 32;
      xip_invalidate_line(next_line);
      u_xmem.clear_stats();
      xip_redirect(b.addr);
      xip_run(4);
      xip_park();
      label = $sformatf("straddle from 0x%08h", b.addr);
      if (xip_reads_expected(b.addr)) begin
        if (u_xmem.reads_of_line(b.addr) != 0) tb_fail({label, ": the cached first line was read"});
        if (u_xmem.reads_of_line(next_line) != 1) tb_fail({label, ": the missing line was not read once"});
        xip_check_critical_beats(label, b.addr, images[k].entry);
      end
      count++;
      straddlers++;
    end
  end
  tb_measure("xip_fetch_straddling_bundles", $sformatf("%0d", straddlers));
  if (straddlers < 6) tb_fail("too few bundles straddle a line boundary");

  // redirects into cold lines at every parcel offset of a line
  foreach (images[k]) begin
    for (int offset = 0; offset < 16; offset++) begin
      idx = xip_find_offset(images[k], offset, rng_range(2, 100));
      if (idx < 0) idx = xip_find_offset(images[k], offset, 0);
      if (idx < 0) continue;
      target = images[k].bundles[idx].addr;
      xip_invalidate_all();
      u_xmem.clear_stats();
      xip_redirect(target);
      xip_run(6);
      xip_park();
      label = $sformatf("cold redirect to 0x%08h", target);
      if (xip_reads_expected(target)) begin
        if (u_xmem.reads_of_line(target) != 1) tb_fail({label, ": target line not read once"});
        // the block's second packet lies in the next line when the target is in a second packet
        if (offset >= 8 && u_xmem.reads_of_line(xip_line(target) + 32) != 1) begin
          tb_fail({label, ": next line of the block not read once"});
        end
        xip_check_critical_beats(label, target, images[k].entry);
        xip_expect_no_prefetch(label);
      end
    end
  end

  // both lines missing, then the first missing and the second cached
  foreach (images[k]) begin
    for (int i = 0; i < images[k].bundles.size() - 1; i++) begin
      b = images[k].bundles[i];
      if (!xip_straddles(b) || b.ctrl != CTRL_NONE) continue;
      xip_invalidate_all();
      u_xmem.clear_stats();
      xip_redirect(b.addr);
      xip_run(3);
      xip_park();
      if (xip_reads_expected(b.addr) && (u_xmem.reads_of_line(b.addr) != 1
                                         || u_xmem.reads_of_line(b.addr + 32) != 1)) begin
        tb_fail($sformatf("straddle from 0x%08h with both lines missing: wrong reads", b.addr));
      end
      xip_invalidate_line(b.addr);
      u_xmem.clear_stats();
      xip_redirect(b.addr);
      xip_run(3);
      xip_park();
      if (xip_reads_expected(b.addr) && (u_xmem.reads_of_line(b.addr) != 1
                                         || u_xmem.reads_of_line(b.addr + 32) != 0)) begin
        tb_fail($sformatf("straddle from 0x%08h with its second line cached: wrong reads", b.addr));
      end
      break;
    end
  end

  // prefetch on: a cold lap reads every line once, the next lap reads nothing
  xip_set_prefetch(1'b1);
  foreach (images[k]) begin
    label = (k == 0) ? "plain" : "encrypted";
    xip_invalidate_all();
    u_xmem.clear_stats();
    xip_redirect(images[k].entry);
    xip_run(images[k].bundles.size() + 2);
    xip_park();
    xip_check_line_reads({label, " prefetch lap"}, images[k].base, images[k].limit - 1, 1);
    tb_measure($sformatf("xip_fetch_%s_prefetch_reads", label),
               $sformatf("%0d", u_xmem.id_reads[2] + u_xmem.id_reads[3]));
    if (xip_reads_expected(images[k].entry) && u_xmem.id_reads[2] + u_xmem.id_reads[3] == 0) begin
      tb_fail({label, ": no prefetch read in a lap of sequential code"});
    end
    u_xmem.clear_stats();
    xip_redirect(images[k].entry);
    xip_run(images[k].bundles.size() - 4);
    xip_park();
    xip_check_line_reads({label, " warm lap"}, images[k].base, images[k].limit - 1, 0);
  end
  stop_core();
  tb_measure("xip_fetch_bundles", $sformatf("%0d", u_core.checked));
endtask

// random external memory timing: a latency sweep, then reordering with backpressure

// background invalidates while code runs; fills they cover may be read again while in flight
bit xip_background_stop;

task automatic xip_background_invalidates(input int unsigned min_gap, input int unsigned max_gap,
                                          input code_image p);
  bundle_desc b;
  while (!xip_background_stop) begin
    repeat (rng_range(int'(min_gap), int'(max_gap))) @(posedge clk);
    if (xip_background_stop) break;
    if (rng_chance(30)) begin
      u_apb.write_expect(REG_CACHE_INV, 32'h0000_0002, 1'b0);
    end else begin
      b = p.bundles[rng_range(0, p.bundles.size() - 1)];
      u_apb.write_expect(REG_CACHE_INV, {b.addr[31:5], 5'b00001}, 1'b0);
    end
  end
endtask

task automatic xip_two_page_regions(input bit first_encrypted, input bit first_slot, input bit second_slot);
  xip_set_region(0, XIP_BASE, XIP_BASE + XIP_PAGE - 1, 1'b1, 1'b0, first_encrypted, first_slot, rng32());
  xip_set_region(1, XIP_BASE + XIP_PAGE, XIP_BASE + 2 * XIP_PAGE - 1, 1'b1, 1'b0, 1'b1, second_slot, rng32());
  xip_set_key(0, xip_random_key());
  xip_set_key(1, xip_random_key());
endtask

task automatic test_xip_latency();
  gen_cfg          cfg;
  code_image       p;
  code_image       q;
  code_image       images[2];
  int unsigned     latencies[$];
  longint unsigned start;
  string           label;

  cfg = default_cfg();
  cfg.main_bundles = 220;
  p = new();
  p.build(cfg, XIP_BASE + 32'h80 + 2 * rng_range(0, 15));
  q = xip_clone(p, XIP_PAGE);
  images = '{p, q};
  xip_clear_env();
  xip_two_page_regions(1'b0, 1'b0, 1'b1);
  xip_ext_images = {p, q};
  use_core_defaults();
  u_core.watchdog_limit = 2000;
  xip_setup(p, 32'd0);

  // fixed latencies from a cold cache, plaintext and encrypted copies of one program
  latencies = '{1, 2, 3, 4, 6, 8, 12, 16, 24, 40};
  foreach (images[k]) begin
    label = (k == 0) ? "plain" : "encrypted";
    foreach (latencies[i]) begin
      xip_park();
      xip_invalidate_all();
      u_xmem.latency_min = latencies[i];
      u_xmem.latency_max = latencies[i];
      u_core.prog = images[k];
      start = u_core.cycle;
      xip_redirect(images[k].entry);
      xip_run(300);
      tb_measure($sformatf("xip_latency_%s_L%0d_cycles_300_bundles", label, latencies[i]),
                 $sformatf("%0d", u_core.cycle - start));
    end
  end

  // random latency, reordering and interleaving across IDs, AR and decode backpressure, and
  // invalidates in the background
  xip_park();
  u_xmem.latency_min = 1;
  u_xmem.latency_max = 40;
  u_xmem.reorder = 1'b1;
  u_xmem.interleave = 1'b1;
  u_xmem.gap_percent = 20;
  u_xmem.arready_percent = 60;
  u_core.ready_percent = 70;
  u_core.resolve_max = 6;
  foreach (images[k]) begin
    u_core.prog = images[k];
    xip_redirect(images[k].entry);
    xip_background_stop = 1'b0;
    fork
      xip_background_invalidates(100, 400, images[k]);
    join_none
    xip_run(1500);
    xip_background_stop = 1'b1;
    wait fork;
    xip_park();
  end
  stop_core();
  tb_measure("xip_latency_bundles", $sformatf("%0d", u_core.checked));
  tb_measure("xip_latency_mispredicts", $sformatf("%0d", u_core.mispredicts));
  tb_measure("xip_latency_max_outstanding", $sformatf("%0d", u_xmem.max_outstanding_seen));
endtask

// random programs across a plaintext or encrypted page and an encrypted page

// Q-Channel requests and exits at random times; each accept is checked against the reads
bit xip_quiesce_stop;
int unsigned xip_quiesce_rounds;

task automatic xip_background_quiesce();
  bit done;
  while (!xip_quiesce_stop) begin
    repeat (rng_range(100, 1200)) @(posedge clk);
    if (xip_quiesce_stop) break;
    u_q.request(done);
    if (!done) tb_fail("background Q-Channel request not accepted");
    xip_check_accept("xip_random_background");
    repeat (rng_range(1, 200)) @(posedge clk);
    xip_exit("background");
    xip_quiesce_rounds++;
  end
endtask

task automatic test_xip_random();
  gen_cfg      cfg;
  code_image   p;
  int unsigned start;

  cfg = default_cfg();
  cfg.main_bundles = rng_range(150, 300);
  cfg.pct_wait = rng_chance(50) ? 2 : 0;
  p = new();
  start = XIP_BASE + XIP_PAGE - 32'h400 - 32'(16 * rng_range(0, 40)) + 32'(2 * rng_range(0, 7));
  p.build(cfg, start);
  xip_clear_env();
  xip_two_page_regions(rng_chance(50), rng_chance(50), rng_chance(50));
  xip_ext_images = {p};
  xip_prefetch = rng_chance(75);
  use_core_defaults();
  u_core.ready_percent = rng_range(50, 100);
  u_core.resolve_max = rng_range(1, 10);
  u_core.interrupt_permille = rng_range(0, 3);
  u_core.again_permille = rng_range(0, 3);
  u_core.completed_redirect_permille = rng_range(0, 3);
  u_core.wake_max = 30;
  u_core.watchdog_limit = 3000;
  u_xmem.latency_min = rng_range(1, 10);
  u_xmem.latency_max = u_xmem.latency_min + rng_range(0, 30);
  u_xmem.reorder = rng_chance(70);
  u_xmem.interleave = rng_chance(50);
  u_xmem.gap_percent = rng_range(0, 30);
  u_xmem.arready_percent = rng_range(40, 100);
  xip_setup(p, p.entry);
  xip_background_stop = 1'b0;
  xip_quiesce_stop = !rng_chance(60);
  xip_quiesce_rounds = 0;
  fork
    xip_background_invalidates(200, 1500, p);
    xip_background_quiesce();
  join_none
  xip_run((XIP_EN && KEYSTREAM_EN) ? 2500 : 300);
  xip_background_stop = 1'b1;
  xip_quiesce_stop = 1'b1;
  wait fork;
  stop_core();
  tb_measure("xip_random_bundles", $sformatf("%0d", u_core.checked));
  tb_measure("xip_random_faults", $sformatf("%0d", u_core.faults));
  tb_measure("xip_random_mispredicts", $sformatf("%0d", u_core.mispredicts));
  tb_measure("xip_random_interrupts", $sformatf("%0d", u_core.interrupts));
  tb_measure("xip_random_reads", $sformatf("%0d", u_xmem.reads));
  tb_measure("xip_random_prefetch_reads", $sformatf("%0d", u_xmem.id_reads[2] + u_xmem.id_reads[3]));
  tb_measure("xip_random_max_outstanding", $sformatf("%0d", u_xmem.max_outstanding_seen));
  tb_measure("xip_random_quiesce_rounds", $sformatf("%0d", xip_quiesce_rounds));
endtask

// bus errors on demand lines: only bundles built from a faulted beat fault

task automatic xip_inject_errors(input code_image p, input int count, output logic [31:0] beats[$]);
  logic [31:0] addr;
  beats.delete();
  for (int i = 0; i < count; i++) begin
    addr = p.bundles[rng_range(2, p.bundles.size() - 3)].addr & ~32'h7;
    beats.push_back(addr);
    u_xmem.inject_error(addr, rng_chance(50) ? 2'b10 : 2'b11);
    model.set_bus_error(addr, 1'b1);
  end
endtask

task automatic test_xip_bus_error();
  gen_cfg      cfg;
  code_image   plain;
  code_image   enc;
  code_image   images[2];
  logic [31:0] beats[$];
  string       label;
  int unsigned faults;

  cfg = default_cfg();
  plain = new();
  plain.build_straight(cfg, XIP_BASE + 32'h100 + 2 * rng_range(0, 15), 160);
  enc = xip_clone(plain, XIP_PAGE);
  images = '{plain, enc};
  xip_clear_env();
  xip_two_page_regions(1'b0, 1'b0, 1'b0);
  xip_ext_images = {plain, enc};
  use_core_defaults();
  u_core.fault_resume_next = 1'b1;
  u_core.watchdog_limit = 1000;
  u_xmem.latency_min = 2;
  u_xmem.latency_max = 20;
  xip_setup(plain, 32'd0);

  foreach (images[k]) begin
    label = (k == 0) ? "plain" : "encrypted";
    for (int prefetch = 0; prefetch < 2; prefetch++) begin
      xip_park();
      xip_set_prefetch(prefetch);
      xip_invalidate_all();
      u_xmem.clear_errors();
      xip_inject_errors(images[k], 6, beats);
      u_core.prog = images[k];
      faults = u_core.faults;
      u_xmem.clear_stats();
      xip_redirect(images[k].entry);
      xip_run(2 * images[k].bundles.size());
      xip_park();
      tb_measure($sformatf("xip_bus_error_%s_prefetch%0d_faults", label, prefetch),
                 $sformatf("%0d", u_core.faults - faults));
      tb_measure($sformatf("xip_bus_error_%s_prefetch%0d_error_beats", label, prefetch),
                 $sformatf("%0d", u_xmem.error_beats));
      // a line with an error beat is not installed, so the second lap reads it again
      if (xip_reads_expected(images[k].entry)) begin
        foreach (beats[i]) begin
          if (u_xmem.reads_of_line(beats[i]) < 2) begin
            tb_fail($sformatf("%s: line 0x%08h with an error beat read %0d times in two laps", label,
                              xip_line(beats[i]), u_xmem.reads_of_line(beats[i])));
          end
        end
        if (u_core.faults == faults) tb_fail({label, ": no bus-error fault delivered"});
      end
      // clear the model's errors for the next round
      foreach (beats[i]) model.set_bus_error(beats[i], 1'b0);
    end
  end
  stop_core();
endtask

// bus errors on prefetched lines, never used and used

task automatic test_xip_prefetch_error();
  gen_cfg      cfg;
  code_image   loop;
  code_image   tail;
  logic [31:0] last_line;
  logic [31:0] beat;
  int unsigned error_reads;
  int unsigned faults;

  cfg = default_cfg();
  loop = new();
  loop.build_straight(cfg, XIP_BASE + 32'h100 + 2 * rng_range(0, 15), 40);
  last_line = xip_line(loop.limit - 1);
  tail = new();
  tail.build_straight(cfg, last_line + 32, 60);
  xip_clear_env();
  xip_set_region(0, XIP_BASE, XIP_BASE + XIP_PAGE - 1, 1'b1, 1'b0, KEYSTREAM_EN && rng_chance(50), 1'b0, rng32());
  xip_set_key(0, xip_random_key());
  xip_ext_images = {loop, tail};
  use_core_defaults();
  u_core.fault_resume_next = 1'b1;
  u_core.watchdog_limit = 1000;
  u_xmem.latency_min = 4;
  u_xmem.latency_max = 10;
  xip_setup(loop, 32'd0);

  // an error beat at a random position in each of the two lines after the loop
  for (int n = 1; n <= 2; n++) begin
    beat = last_line + 32 * n + 8 * rng_range(0, 3);
    u_xmem.inject_error(beat, rng_chance(50) ? 2'b10 : 2'b11);
    model.set_bus_error(beat, 1'b1);
    if (rng_chance(50)) begin
      beat = last_line + 32 * n + 8 * rng_range(0, 3);
      u_xmem.inject_error(beat, 2'b10);
      model.set_bus_error(beat, 1'b1);
    end
  end

  // the loop never reaches them, so no fault, but the prefetcher reads them
  u_core.prog = loop;
  u_xmem.clear_stats();
  faults = u_core.faults;
  xip_redirect(loop.entry);
  xip_run(4 * loop.bundles.size());
  xip_park();
  error_reads = 0;
  foreach (u_xmem.log[i]) if (u_xmem.log[i].errors != 0) error_reads++;
  tb_measure("xip_prefetch_error_unused_error_reads", $sformatf("%0d", error_reads));
  tb_measure("xip_prefetch_error_unused_faults", $sformatf("%0d", u_core.faults - faults));
  if (xip_reads_expected(loop.entry) && error_reads == 0) tb_fail("no prefetch read of the lines with errors");
  if (u_core.faults != faults) tb_fail("a fault from a prefetched line that is never used");

  // used: a cold run into the lines, slow enough that the fetch meets the prefetch reads in flight
  for (int round = 0; round < 2; round++) begin
    xip_invalidate_all();
    u_xmem.latency_min = (round == 0) ? 30 : 4;
    u_xmem.latency_max = (round == 0) ? 40 : 12;
    u_xmem.clear_stats();
    faults = u_core.faults;
    u_core.prog = tail;
    xip_redirect(tail.entry);
    xip_run(tail.bundles.size());
    xip_park();
    tb_measure($sformatf("xip_prefetch_error_used_round%0d_faults", round), $sformatf("%0d", u_core.faults - faults));
    if (xip_reads_expected(loop.entry) && u_core.faults == faults) tb_fail("no bus-error fault from a used line");
  end
  stop_core();
endtask

// DR-8: redirects and predicted taken transfers into cache hits

// a plain bundle of a random length at addr
function automatic bundle_desc xip_plain_bundle(input code_image p, input int unsigned addr);
  bundle_desc b;
  b = new();
  if (!p.shape(b, rng_range(2, 9), 1'b0, DECOMP_EN)) void'(p.shape(b, 3, 1'b0, DECOMP_EN));
  b.addr = addr;
  b.decode = 2'(rng32());
  return b;
endfunction

// A ring of segments, each some plain bundles and a taken transfer to the next segment. Every
// third segment lies in the TCM and the others in the external window from the fourth page on,
// so the ring has transfers from the TCM to the cache, within the cache and back. Some segments
// have a long straight run so the FTQ fills.
task automatic xip_build_ring(input int segments, output code_image p, output int unsigned first_start);
  bundle_desc  placed[$];
  bundle_desc  transfers[$];
  bundle_desc  b;
  int unsigned starts[$];
  int unsigned cursor[2];
  int unsigned addr;
  int          side;
  int          straight;
  int unsigned btb_exits[int unsigned];
  p = new();
  cursor[0] = TCM_BASE + 32'h1000;
  cursor[1] = XIP_BASE + 3 * XIP_PAGE + 32'h100;
  for (int s = 0; s < segments; s++) begin
    side = (s % 3 == 0) ? 0 : 1;
    addr = (cursor[side] & ~32'hF) + 16 + 2 * rng_range(0, 7);
    starts.push_back(addr);
    straight = rng_chance(30) ? rng_range(16, 24) : rng_range(0, 2);
    for (int i = 0; i < straight; i++) begin
      b = xip_plain_bundle(p, addr);
      placed.push_back(b);
      addr += 2 * b.len();
    end
    b = new();
    if (!p.shape(b, rng_range(3, 9), 1'b1, DECOMP_EN)) void'(p.shape(b, 3, 1'b1, DECOMP_EN));
    b.addr = addr;

    // The BTB holds two exits for each packet parity and set (address bits 10:4), so a segment
    // whose exit would be the third there moves on by one line with all its bundles.
    while (btb_exits.exists((addr + 2 * b.len() - 2) >> 4 & 32'h7F)
           && btb_exits[(addr + 2 * b.len() - 2) >> 4 & 32'h7F] >= 2) begin
      for (int i = placed.size() - straight; i < placed.size(); i++) placed[i].addr += 32;
      starts[s] += 32;
      addr += 32;
      b.addr = addr;
    end
    btb_exits[(addr + 2 * b.len() - 2) >> 4 & 32'h7F] =
        btb_exits.exists((addr + 2 * b.len() - 2) >> 4 & 32'h7F) ? btb_exits[(addr + 2 * b.len() - 2) >> 4 & 32'h7F] + 1 : 1;
    b.ctrl = rng_chance(50) ? CTRL_BRANCH : CTRL_JUMP;
    b.behaviour = BEH_ALWAYS;
    b.hint = 1'b1;
    b.decode = 2'(rng32());
    placed.push_back(b);
    transfers.push_back(b);
    cursor[side] = addr + 2 * b.len() + 16 * rng_range(1, 3);
  end
  foreach (transfers[s]) transfers[s].target_addr = starts[(s + 1) % segments];
  p.base = starts[0];
  p.limit = starts[0];
  foreach (placed[i]) p.add_placed(placed[i]);
  p.entry = starts[0];
  p.main_count = p.bundles.size();
  first_start = starts[0];
endtask

task automatic test_xip_cache_timing();
  gen_cfg          cfg;
  code_image       plain;
  code_image       ring;
  code_image       images[2];
  int unsigned     first_start;
  int              idx;
  int              first;
  int unsigned     latency;
  int unsigned     best;
  int unsigned     worst;
  int unsigned     gap;
  int unsigned     gap_best[3];
  int unsigned     gap_worst[3];
  int unsigned     gap_count[3];
  int unsigned     misses;
  int unsigned     addr;
  int              kind;
  longint unsigned at;
  longint unsigned measure_from;
  bundle_desc      b;
  string           label;

  cfg = default_cfg();
  plain = new();
  plain.build_straight(cfg, XIP_BASE + XIP_PAGE + 32'h100 + 2 * rng_range(0, 7), 200);
  images[0] = plain;
  images[1] = xip_clone(plain, XIP_PAGE);
  xip_build_ring(48, ring, first_start);
  xip_clear_env();
  xip_set_region(0, XIP_BASE, XIP_BASE + 2 * XIP_PAGE - 1, 1'b1, 1'b0, 1'b0, 1'b0, 32'd0);
  xip_set_region(1, XIP_BASE + 2 * XIP_PAGE, XIP_BASE + 3 * XIP_PAGE - 1, 1'b1, 1'b0, 1'b1, 1'b1, rng32());
  xip_set_region(2, XIP_BASE + 3 * XIP_PAGE, XIP_BASE + 5 * XIP_PAGE - 1, 1'b1, 1'b0, 1'b0, 1'b0, 32'd0);
  xip_set_key(1, xip_random_key());
  xip_ext_images = {images[0], images[1]};
  xip_tcm_images = {ring};
  use_core_defaults();
  u_core.watchdog_limit = 1000;
  xip_setup(images[0], 32'd0);

  // redirects into warm lines, at every parcel offset of a packet
  foreach (images[k]) begin
    label = (k == 0) ? "plain" : "encrypted";
    u_core.prog = images[k];
    xip_redirect(images[k].entry);
    xip_run(2 * images[k].bundles.size());
    xip_park();
    best = '1;
    worst = 0;
    for (int round = 0; round < 4; round++) begin
      for (int offset = 0; offset < 8; offset++) begin
        idx = images[k].find_offset(offset, rng_range(5, 150));
        if (idx < 0) idx = images[k].find_offset(offset, 0);
        if (idx < 0) tb_fail($sformatf("no bundle starts at parcel offset %0d", offset));
        u_xmem.clear_stats();
        xip_redirect(images[k].bundles[idx].addr);
        at = u_core.last_redirect;
        repeat (12) @(posedge clk);
        first = present_after(at);
        if (first < 0 || u_core.present_log[first].addr != images[k].bundles[idx].addr) begin
          tb_fail($sformatf("redirect to 0x%08h: wrong or no first bundle", images[k].bundles[idx].addr));
        end
        if (u_xmem.reads_of_line(images[k].bundles[idx].addr) != 0) begin
          tb_fail($sformatf("redirect to 0x%08h: a warm line was read", images[k].bundles[idx].addr));
        end
        latency = 32'(u_core.present_log[first].cycle - at);
        if (latency < best) best = latency;
        if (latency > worst) worst = latency;
        xip_park();
      end
    end
    tb_measure($sformatf("xip_cache_timing_redirect_%s_cycles", label), $sformatf("%0d..%0d", best, worst));
    if (XIP_EN && (k == 0 || KEYSTREAM_EN) && (best != 4 || worst != 4)) begin
      tb_fail($sformatf("redirect into a %s cache hit: first bundle %0d..%0d cycles later, not 4", label,
                        best, worst));
    end
  end

  // taken transfers between the TCM and cache hits, trained, then measured
  u_core.prog = ring;
  xip_redirect(first_start);
  xip_run(3 * ring.bundles.size());
  measure_from = u_core.cycle;
  misses = u_core.mispredicts;
  xip_run(2 * ring.bundles.size());
  misses = u_core.mispredicts - misses;
  foreach (gap_best[i]) begin
    gap_best[i] = '1;
    gap_worst[i] = 0;
    gap_count[i] = 0;
  end
  for (int i = deliver_at_or_after(measure_from); i >= 0 && i + 1 < u_core.deliver_log.size(); i++) begin
    addr = u_core.deliver_log[i].addr;
    if (!ring.at.exists(addr)) continue;
    b = ring.at[addr];
    if (b.ctrl == CTRL_NONE || u_core.deliver_log[i+1].addr != b.target_addr) continue;
    // 0: TCM to cache, 1: cache to cache, 2: cache to TCM
    if (model.in_tcm(addr) && model.in_tcm(b.target_addr)) continue;
    kind = model.in_tcm(addr) ? 0 : (model.in_tcm(b.target_addr) ? 2 : 1);
    gap = 32'(u_core.deliver_log[i+1].cycle - u_core.deliver_log[i].cycle);
    if (gap != 2) begin
      $display("xip_cache_timing: transfer at 0x%08h delivered in cycle %0d, target 0x%08h %0d cycles later",
               addr, u_core.deliver_log[i].cycle, b.target_addr, gap);
    end
    gap_count[kind]++;
    if (gap < gap_best[kind]) gap_best[kind] = gap;
    if (gap > gap_worst[kind]) gap_worst[kind] = gap;
  end
  foreach (gap_count[k]) begin
    label = (k == 0) ? "tcm_to_cache" : ((k == 1) ? "cache_to_cache" : "cache_to_tcm");
    tb_measure($sformatf("xip_cache_timing_%s_transfers", label), $sformatf("%0d", gap_count[k]));
    tb_measure($sformatf("xip_cache_timing_%s_bubbles", label),
               $sformatf("%0d..%0d", gap_best[k] - 1, gap_worst[k] - 1));
    if (XIP_EN && gap_count[k] == 0) tb_fail({label, ": no taken transfer measured"});
    if (XIP_EN && (gap_best[k] != 2 || gap_worst[k] != 2)) begin
      tb_fail($sformatf("%s: taken transfers cost %0d..%0d bubbles, not exactly one", label,
                        gap_best[k] - 1, gap_worst[k] - 1));
    end
  end
  tb_measure("xip_cache_timing_ring_mispredicts_after_training", $sformatf("%0d", misses));
  if (XIP_EN && misses != 0) tb_fail($sformatf("%0d mispredicts in the ring after training", misses));

  // FTQ empty: the first bundle after a redirect is a trained transfer into a cache hit
  best = '1;
  worst = 0;
  foreach (ring.bundles[i]) begin
    b = ring.bundles[i];
    if (b.ctrl == CTRL_NONE || model.in_tcm(b.target_addr)) continue;
    xip_redirect(b.addr);
    at = u_core.last_redirect;
    repeat (14) @(posedge clk);
    first = present_after(at);
    if (first < 0 || first + 1 >= u_core.present_log.size() || u_core.present_log[first].addr != b.addr
        || u_core.present_log[first + 1].addr != b.target_addr) begin
      tb_fail($sformatf("redirect to the transfer at 0x%08h: not presented with its target", b.addr));
    end
    gap = 32'(u_core.present_log[first + 1].cycle - u_core.present_log[first].cycle);
    if (gap < best) best = gap;
    if (gap > worst) worst = gap;
  end
  tb_measure("xip_cache_timing_ftq_empty_bubbles", $sformatf("%0d..%0d", best - 1, worst - 1));
  if (XIP_EN && (best != 2 || worst != 2)) begin
    tb_fail($sformatf("taken transfer into a cache hit with the FTQ empty: %0d..%0d bubbles, not one",
                      best - 1, worst - 1));
  end
  stop_core();
endtask

// decryption adds no cycle to sequential misses

task automatic xip_presentation_offsets(input logic [31:0] entry, input int count, output int unsigned offsets[$]);
  longint unsigned at;
  int              first;
  xip_redirect(entry);
  at = u_core.last_redirect;
  xip_run(count + 10);
  first = present_after(at);
  offsets.delete();
  for (int i = first; i >= 0 && i < first + count && i < u_core.present_log.size(); i++) begin
    offsets.push_back(32'(u_core.present_log[i].cycle - at));
  end
  xip_park();
endtask

// The encrypted copy runs under slot 0 with a key of 80 bits, or of 128 bits when wide is set.
task automatic xip_decrypt_latency_run(input bit wide);
  gen_cfg      cfg;
  code_image   plain;
  code_image   enc;
  int unsigned latencies[$];
  int unsigned plain_offsets[$];
  int unsigned enc_offsets[$];
  int          count;
  int          differ;
  int          worst_added;
  string       label;
  string       prefix;

  cfg = default_cfg();
  plain = new();
  plain.build_straight(cfg, XIP_BASE + 32'h100 + 2 * rng_range(0, 15), 160);
  enc = xip_clone(plain, XIP_PAGE);
  xip_clear_env();
  xip_two_page_regions(1'b0, 1'b0, 1'b0);
  if (wide) xip_set_key(0, xip_random_key128(), 1'b1);
  xip_ext_images = {plain, enc};
  use_core_defaults();
  u_core.watchdog_limit = 1000;
  xip_setup(plain, 32'd0);
  count = 100;
  prefix = wide ? "xip_decrypt_latency128" : "xip_decrypt_latency";
  latencies = '{8, 9, 10, 11, 12, 16, 20, 28};
  differ = 0;

  // the same code layout and bus timing in a plaintext and an encrypted region
  for (int mode = 0; mode < 3; mode++) begin
    xip_set_prefetch(mode != 0);
    u_xmem.youngest_first = mode == 2;
    foreach (latencies[i]) begin
      u_xmem.latency_min = latencies[i];
      u_xmem.latency_max = latencies[i];
      xip_invalidate_all();
      u_core.prog = plain;
      xip_presentation_offsets(plain.entry, count, plain_offsets);
      xip_invalidate_all();
      u_core.prog = enc;
      xip_presentation_offsets(enc.entry, count, enc_offsets);
      label = $sformatf("%s_L%0d", (mode == 0) ? "demand" : ((mode == 1) ? "prefetch" : "reordered"),
                        latencies[i]);
      if (plain_offsets.size() != count || enc_offsets.size() != count) tb_fail({label, ": too few bundles"});
      tb_measure($sformatf("%s_%s_plain_first_last", prefix, label),
                 $sformatf("%0d %0d", plain_offsets[0], plain_offsets[count - 1]));
      tb_measure($sformatf("%s_%s_encrypted_first_last", prefix, label),
                 $sformatf("%0d %0d", enc_offsets[0], enc_offsets[count - 1]));
      if (!XIP_EN || !KEYSTREAM_EN) continue;
      // Without prefetch the two runs see the same bus, so every bundle must match. With prefetch
      // in order, no bundle may come later. When the memory answers the youngest read first, the
      // four-cycle spacing of encrypted reads changes the order of the prefetch reads on the bus,
      // so there only the demand miss's first bundle is checked and the largest difference of the
      // others is reported.
      worst_added = 0;
      for (int n = 0; n < count; n++) begin
        if (int'(enc_offsets[n]) - int'(plain_offsets[n]) > worst_added) begin
          worst_added = int'(enc_offsets[n]) - int'(plain_offsets[n]);
        end
        if ((mode == 2) && (n != 0)) continue;
        if (enc_offsets[n] > plain_offsets[n] || (mode == 0 && enc_offsets[n] != plain_offsets[n])) begin
          $display("%s %s: bundle %0d presented %0d cycles after the redirect, plaintext %0d",
                   prefix, label, n, enc_offsets[n], plain_offsets[n]);
          differ++;
          break;
        end
      end
      if (mode == 2) begin
        tb_measure($sformatf("%s_%s_later_bundles_added_cycles_measured_only", prefix, label),
                   $sformatf("%0d", worst_added));
      end else begin
        tb_measure($sformatf("%s_%s_added_cycles_checked", prefix, label), $sformatf("%0d", worst_added));
      end
    end
  end
  stop_core();
  tb_measure({prefix, "_cases_with_added_cycles"}, $sformatf("%0d", differ));
  if (differ != 0) tb_fail($sformatf("decryption added cycles in %0d cases", differ));
endtask

task automatic test_xip_decrypt_latency();
  xip_decrypt_latency_run(1'b0);
endtask

// Q-Channel: no read outstanding at accept, misses wait while stopped

// o_qaccept_n falls three cycles after the request, or two after the last beat, whichever is later
task automatic xip_check_accept(input string label);
  longint unsigned expected;
  // the monitor samples the same clock edge that ended the request
  @(negedge clk);
  expected = xip_qreq_low_cycle + 3;
  if (xip_last_beat_cycle > xip_qreq_low_cycle && xip_last_beat_cycle + 2 > expected) begin
    expected = xip_last_beat_cycle + 2;
  end
  tb_measure($sformatf("%s_accept_after_request_cycles", label),
             $sformatf("%0d", xip_qaccept_fall_cycle - xip_qreq_low_cycle));
  if (xip_qaccept_fall_cycle != expected) begin
    tb_fail($sformatf("%s: o_qaccept_n fell in cycle %0d, expected %0d (request %0d, last beat %0d)", label,
                      xip_qaccept_fall_cycle, expected, xip_qreq_low_cycle, xip_last_beat_cycle));
  end
endtask

task automatic xip_exit(input string label);
  bit done;
  u_q.exit(done);
  @(negedge clk);
  if (!done) tb_fail({label, ": Q-Channel exit not acknowledged"});
  if (u_q.last_cycles - 1 != 3) begin
    tb_fail($sformatf("%s: o_qaccept_n rose %0d cycles after i_qreq_n, not 3", label, u_q.last_cycles - 1));
  end
endtask

task automatic test_xip_quiesce();
  gen_cfg          cfg;
  code_image       p;
  bit              done;
  int unsigned     delivered_before;
  int unsigned     outstanding;
  int unsigned     most;
  longint unsigned rise;
  string           label;

  cfg = default_cfg();
  p = new();
  p.build_straight(cfg, XIP_BASE + 32'h100 + 2 * rng_range(0, 15), 400);
  xip_clear_env();
  xip_set_region(0, XIP_BASE, XIP_BASE + 2 * XIP_PAGE - 1, 1'b1, 1'b0, KEYSTREAM_EN && rng_chance(50), 1'b0,
                 rng32());
  xip_set_key(0, xip_random_key());
  xip_ext_images = {p};
  use_core_defaults();
  u_core.watchdog_limit = 2000;
  u_xmem.latency_min = 20;
  u_xmem.latency_max = 40;
  xip_setup(p, 32'd0);

  // nothing outstanding: accepted three cycles after the request, TCM fetch goes on while stopped
  repeat (20) @(posedge clk);
  u_q.request(done);
  if (!done) tb_fail("request with no read outstanding not accepted");
  xip_check_accept("xip_quiesce_idle");
  delivered_before = u_core.checked;
  repeat (40) @(posedge clk);
  if (u_core.checked < delivered_before + 10) tb_fail("TCM fetch stopped while the Q-Channel is stopped");
  xip_exit("idle");

  // requests with reads in flight, all beats held until the request is seen
  most = 0;
  for (int round = 0; round < 8; round++) begin
    label = $sformatf("xip_quiesce_round%0d", round);
    xip_invalidate_all();
    u_xmem.r_block = round[0];
    xip_redirect(p.bundles[rng_range(0, 300)].addr);
    repeat (rng_range(3, 40)) @(posedge clk);
    outstanding = u_xmem.outstanding;
    if (outstanding > most) most = outstanding;
    fork
      u_q.request(done);
      begin
        repeat (rng_range(2, 12)) @(posedge clk);
        u_xmem.r_block = 1'b0;
      end
    join
    if (!done) tb_fail({label, ": request not accepted"});
    xip_check_accept(label);
    tb_measure({label, "_reads_outstanding_at_request"}, $sformatf("%0d", outstanding));

    // a line invalidated now must miss, and the miss waits with QACTIVE high
    xip_invalidate_all();
    repeat (40) @(posedge clk);
    tb_measure({label, "_qactive_after_wait"}, $sformatf("%0b", qactive));
    if (XIP_EN && qactive !== 1'b1) tb_fail({label, ": no QACTIVE while the fetch waits for a miss"});
    delivered_before = u_core.checked;
    xip_exit(label);
    rise = xip_qaccept_rise_cycle;
    run_until_checked(delivered_before + 20);
    if (XIP_EN && xip_ar_rise_cycle < rise) tb_fail({label, ": no read presented after the exit"});
    xip_park();
  end
  tb_measure("xip_quiesce_most_reads_at_request", $sformatf("%0d", most));
  if (XIP_EN && most < 2) tb_fail("never two or more reads outstanding at a request");

  // a request while a read waits for ARREADY
  xip_invalidate_all();
  u_xmem.arready_block = 1'b1;
  xip_redirect(p.bundles[rng_range(0, 300)].addr);
  repeat (12) @(posedge clk);
  if (XIP_EN && m_arvalid !== 1'b1) tb_fail("no read presented with ARREADY held low");
  fork
    u_q.request(done);
    begin
      repeat (20) @(posedge clk);
      if (XIP_EN && qaccept_n !== 1'b1) tb_fail("request accepted with a read waiting for ARREADY");
      u_xmem.arready_block = 1'b0;
    end
  join
  if (!done) tb_fail("request with a read waiting for ARREADY not accepted");
  xip_check_accept("xip_quiesce_ar_wait");
  xip_exit("ar_wait");
  xip_park();

  // a miss while stopped waits for the exit and then issues
  u_q.request(done);
  xip_invalidate_all();
  xip_redirect(p.entry);
  repeat (3) @(posedge clk);
  delivered_before = u_core.checked;
  repeat (50) @(posedge clk);
  if (XIP_EN && qactive !== 1'b1) tb_fail("miss while stopped: QACTIVE low");
  if (XIP_EN && u_core.checked != delivered_before) tb_fail("miss while stopped: bundle delivered");
  xip_exit("miss_while_stopped");
  rise = xip_qaccept_rise_cycle;
  run_until_checked(delivered_before + 30);
  if (XIP_EN && xip_ar_cycle < rise) tb_fail("miss while stopped: no read after the exit");
  stop_core();
endtask

// DR-9: wait, quiesce with fills outstanding, then wake in three cycles

task automatic test_xip_quiesce_wake();
  gen_cfg          cfg;
  code_image       ext;
  code_image       tcm;
  bundle_desc      b;
  int unsigned     addr;
  int unsigned     wait_addr;
  int unsigned     successor;
  logic [31:0]     last_line;
  bit              done;
  longint unsigned woke;
  int              first;
  int unsigned     latency;
  int unsigned     outstanding;

  cfg = default_cfg();
  ext = new();
  ext.build_straight(cfg, XIP_BASE + 32'h100 + 2 * rng_range(0, 15), 60);
  // the last bundle jumps into the TCM code, which holds a wait bundle and jumps back
  tcm = new();
  addr = TCM_BASE + 32'h2000 + 2 * rng_range(0, 7);
  ext.bundles[ext.bundles.size() - 1].target_index = -1;
  ext.bundles[ext.bundles.size() - 1].target_addr = addr;
  ext.encode_all();
  for (int i = 0; i < 10; i++) begin
    b = xip_plain_bundle(tcm, addr);
    if (i == 4) begin
      b.wait_kind = WAIT_FRAME;
      wait_addr = addr;
    end
    if (i == 5) successor = addr;
    tcm.add_placed(b);
    addr += 2 * b.len();
  end
  void'(xip_segment(tcm, addr, addr, ext.entry));
  last_line = xip_line(ext.limit - 1);
  xip_clear_env();
  xip_set_region(0, XIP_BASE, XIP_BASE + XIP_PAGE - 1, 1'b1, 1'b0, KEYSTREAM_EN && rng_chance(50), 1'b0, rng32());
  xip_set_key(0, xip_random_key());
  xip_ext_images = {ext};
  xip_tcm_images = {tcm};
  use_core_defaults();
  u_core.auto_wake = 1'b0;
  u_core.watchdog_limit = 3000;
  u_xmem.latency_min = 10;
  u_xmem.latency_max = 20;
  xip_setup(ext, 32'd0);

  // the prefetches of the lines after the external code stay on the bus
  u_xmem.gate_line(last_line + 32, 0);
  u_xmem.gate_line(last_line + 64, 0);
  u_core.prog = ext;
  xip_redirect(ext.entry);
  wait_delivered(wait_addr);
  repeat (6) @(posedge clk);
  outstanding = u_xmem.outstanding;
  tb_measure("xip_quiesce_wake_reads_outstanding", $sformatf("%0d", outstanding));
  if (XIP_EN && outstanding == 0) tb_fail("no read outstanding when parked");

  // request, wake while the request waits for the reads, then let them finish
  fork
    u_q.request(done);
    begin
      repeat (4) @(posedge clk);
      u_core.pulse_wake();
      woke = u_core.last_wake;
      repeat (8) @(posedge clk);
      if (XIP_EN && qaccept_n !== 1'b1) tb_fail("request accepted with reads outstanding");
      u_xmem.release_all();
    end
  join
  if (!done) tb_fail("request not accepted after the reads finished");
  xip_check_accept("xip_quiesce_wake_pending");
  first = present_after(woke);
  if (first < 0 || u_core.present_log[first].addr != successor) tb_fail("wrong bundle after the wake");
  latency = 32'(u_core.present_log[first].cycle - woke);
  tb_measure("xip_quiesce_wake_request_pending_wake_cycles", $sformatf("%0d", latency));
  if (latency != 3) tb_fail($sformatf("wake with the request pending: successor %0d cycles later, not 3", latency));

  // the next lap parks while stopped: the lines are cached, so the stream reaches the wait bundle
  xip_exit("pending");
  wait_delivered(wait_addr);
  repeat (4) @(posedge clk);
  u_q.request(done);
  if (!done) tb_fail("request while parked not accepted");
  xip_check_accept("xip_quiesce_wake_parked");
  u_core.pulse_wake();
  woke = u_core.last_wake;
  repeat (8) @(posedge clk);
  first = present_after(woke);
  if (first < 0 || u_core.present_log[first].addr != successor) tb_fail("wrong bundle after the wake");
  latency = 32'(u_core.present_log[first].cycle - woke);
  tb_measure("xip_quiesce_wake_stopped_wake_cycles", $sformatf("%0d", latency));
  if (latency != 3) tb_fail($sformatf("wake while stopped: successor %0d cycles later, not 3", latency));
  xip_exit("stopped");
  wait_delivered(wait_addr);
  u_core.pulse_wake();
  xip_run(20);
  stop_core();
endtask

// key zeroize against a fill in flight

function automatic logic [31:0] xip_key_status(input bit [1:0] loaded, input bit [1:0] zeroized);
  /* verilator no_inline_task */
  return KEYSTREAM_EN ? {26'd0, zeroized, 2'd0, loaded} : 32'd0;
endfunction

// Cases 0 to 3: that many beats of the target line accepted, the rest held. Case 4: the line is
// complete and the stream waits for the next one. Case 5: the read waits for ARREADY, which
// rises two cycles after the zeroize. Case 6: the read is accepted in the cycle of the zeroize.
// Case 7: the other slot is zeroized while a fill waits after one beat. With wide set the
// zeroized slot holds a 128-bit key and the other slot an 80-bit one.
task automatic xip_zeroize_case(input int kind, input bit wide = 1'b0);
  gen_cfg          cfg;
  code_image       p;
  logic [31:0]     line;
  int unsigned     faults;
  int unsigned     waited;
  int unsigned     zero_slot;
  bit              done;
  string           label;

  label = $sformatf("zeroize case %0d%s", kind, wide ? " (128-bit slot)" : "");
  cfg = default_cfg();
  p = new();
  p.build_straight(cfg, XIP_BASE + 32'h200 + 2 * rng_range(0, 3), 80);
  line = xip_line(p.entry);
  zero_slot = (kind == 7) ? 1 : 0;
  xip_clear_env();
  xip_set_region(0, XIP_BASE, XIP_BASE + XIP_PAGE - 1, 1'b1, 1'b0, 1'b1, 1'b0, rng32());
  xip_set_region(1, XIP_BASE + XIP_PAGE, XIP_BASE + 2 * XIP_PAGE - 1, 1'b1, 1'b0, 1'b1, 1'b1, rng32());
  xip_set_key(0, xip_random_key());
  xip_set_key(1, xip_random_key());
  if (wide) xip_set_key(zero_slot, xip_random_key128(), 1'b1);
  xip_ext_images = {p};
  xip_prefetch = rng_chance(50);
  use_core_defaults();
  u_core.watchdog_limit = 5000;
  u_xmem.latency_min = 8;
  u_xmem.latency_max = 14;
  xip_setup(p, 32'd0);
  u_core.prog = p;

  case (kind)
    0, 1, 2, 3: u_xmem.gate_line(line, kind);
    4: u_xmem.gate_line(line + 32, 0);
    5, 6: u_xmem.arready_block = 1'b1;
    default: u_xmem.gate_line(line, 1);
  endcase
  xip_redirect(p.entry);
  repeat (60) @(posedge clk);

  // the case is reached
  case (kind)
    0, 1, 2, 3, 7: begin
      if (u_xmem.beats_of_line(line) != ((kind == 7) ? 1 : kind)) begin
        tb_fail($sformatf("%s: the read of line 0x%08h is not held where planned", label, line));
      end
    end
    4: begin
      if (u_xmem.reads_of_line(line) != 1 || u_xmem.beats_of_line(line) != -1
          || u_xmem.beats_of_line(line + 32) != 0) begin
        tb_fail($sformatf("%s: line 0x%08h not complete with the next read held", label, line));
      end
    end
    default: begin
      if (m_arvalid !== 1'b1 || xip_line(m_araddr) != line) tb_fail({label, ": no read waits for ARREADY"});
    end
  endcase

  // zeroize
  faults = u_core.faults;
  if (kind == 6) begin
    // Called at a falling edge, the APB write starts its setup phase at the next one, so its access
    // phase ends three rising edges on. ARREADY is raised for exactly that cycle.
    @(negedge clk);
    u_xmem.arready_open_cycle = u_xmem.cycle + 2;
    u_apb.write_expect(REG_KEY_ZEROIZE, 32'h1, 1'b0);
    u_xmem.arready_block = 1'b0;
    @(negedge clk);
    tb_measure("xip_zeroize_issue_minus_zeroize_cycles", $sformatf("%0d", xip_ar_cycle - xip_zeroize_cycle));
    if (xip_ar_cycle != xip_zeroize_cycle) tb_fail({label, ": the read did not issue in the zeroize cycle"});
  end else begin
    u_apb.write_expect(REG_KEY_ZEROIZE, 32'(1 << zero_slot), 1'b0);
  end
  model.zeroize_key(zero_slot);
  if (kind == 5) begin
    repeat (2) @(posedge clk);
    u_xmem.arready_block = 1'b0;
  end
  repeat (3) @(posedge clk);
  u_xmem.release_all();

  // a killed fill delivers the key fault, a fill under the other slot goes on
  if (kind == 7) begin
    xip_run(30);
    if (u_core.faults != faults) tb_fail({label, ": fault after a zeroize of the other slot"});
  end else begin
    waited = 0;
    while (u_core.faults == faults && waited < 400) begin
      @(posedge clk);
      waited++;
    end
    if (u_core.faults == faults) tb_fail({label, ": no key fault after the zeroize"});
  end
  u_apb.read_expect(REG_KEY_STATUS, xip_key_status((kind == 7) ? 2'b01 : 2'b10, (kind == 7) ? 2'b10 : 2'b01),
                    1'b0);
  check_apb(label);

  // every read finishes on the bus and the Q-Channel accepts
  xip_park();
  u_q.request(done);
  if (!done) tb_fail({label, ": request after the zeroize not accepted"});
  xip_check_accept($sformatf("xip_zeroize%s_case%0d", wide ? "128" : "", kind));
  xip_exit(label);

  // the zeroized slot issues nothing and faults, cached lines included
  u_xmem.clear_stats();
  faults = u_core.faults;
  xip_redirect((kind == 7) ? XIP_BASE + XIP_PAGE + 32'h40 : p.entry);
  repeat (40) @(posedge clk);
  if (u_xmem.reads != 0) tb_fail({label, ": read issued under a zeroized slot"});
  if (u_core.faults == faults) tb_fail({label, ": no key fault after the zeroize"});
  xip_park();
  stop_core();
endtask

task automatic test_xip_zeroize();
  for (int kind = 0; kind < 8; kind++) xip_zeroize_case(kind);
endtask

task automatic test_xip_zeroize128();
  for (int kind = 0; kind < 8; kind++) xip_zeroize_case(kind, 1'b1);
endtask

// Zeroize while the second line of a block waits out the spacing of encrypted reads

localparam logic [31:0] SPACING_REGION = 32'h0082_0000;
localparam logic [31:0] SPACING_TARGET = 32'h0082_045A;
localparam logic [2:0]  SPACING_KEY_FAULT = 3'd2;

// first fault code delivered at each address while a trial watches, and the failed checks of
// all trials, which are reported together at the end so that every offset is seen
bit          spacing_watch;
logic [2:0]  spacing_fault[logic [31:0]];
int unsigned spacing_errors;

function automatic void spacing_error(input string reason);
  $display("xip_zeroize_spacing: %s", reason);
  spacing_errors++;
endfunction

always @(posedge clk) begin
  if (spacing_watch && bundle_valid === 1'b1 && bundle_ready === 1'b1 && exe_redirect !== 1'b1
      && !spacing_fault.exists(bundle_addr)) begin
    spacing_fault[bundle_addr] = bundle_fault;
  end
end

// The redirect in cycle r misses both lines of its block. The read of the first line is accepted
// in r+2 and the read of the second may not issue before r+6, so a zeroize in r+3 to r+5 finds
// it held back by the port, and it must never go on the bus. A zeroize in r+2 meets the first
// handshake and one in r+6 the second. ARREADY is always high, so a read is accepted in the
// cycle it is presented, and any handshake of the region after the zeroize is one too many.
task automatic xip_spacing_trial(input int offset, output int unsigned second_reads);
  code_image       p;
  bundle_desc      b;
  int unsigned     next_addr;
  logic [31:0]     first_line;
  logic [31:0]     second_line;
  longint unsigned r;
  longint unsigned z;
  longint          bus_shift;
  longint unsigned issued;
  int              first_reads;
  int              waited;
  int unsigned     faults;
  string           label;

  label = $sformatf("xip_zeroize_spacing r+%0d", offset);
  first_line = xip_line(SPACING_TARGET);
  second_line = first_line + 32;

  // a bundle from the last packet of its line into the next one, then straight code
  p = new();
  b = new();
  if (!p.shape(b, rng_range(5, 9), 1'b0, DECOMP_EN)) void'(p.shape(b, 5, 1'b0, DECOMP_EN));
  b.addr = SPACING_TARGET;
  b.decode = 2'(rng32());
  p.add_placed(b);
  void'(xip_segment(p, SPACING_TARGET + 2 * b.len(), SPACING_TARGET + 32'h60, SPACING_TARGET));
  p.base = SPACING_TARGET;
  p.entry = SPACING_TARGET;
  next_addr = p.bundles[1].addr;
  if (xip_line(next_addr) != second_line) tb_fail({label, ": the second bundle is not in the second line"});

  xip_clear_env();
  xip_set_region(0, SPACING_REGION, SPACING_REGION + 32'hFFFF, 1'b1, 1'b0, 1'b1, 1'b1, rng32());
  xip_set_key(1, xip_random_key());
  xip_ext_images = {p};
  xip_prefetch = 1'b0;
  use_core_defaults();
  u_core.watchdog_limit = 2000;
  u_xmem.latency_min = 20;
  u_xmem.latency_max = 20;
  xip_setup(p, 32'd0);
  u_core.prog = p;
  repeat (20) @(posedge clk);

  // The fault of the straddling bundle sends the core to the bundle after it, in the second line,
  // and that fault to the spin loop.
  u_core.fault_targets = {next_addr};
  u_xmem.clear_stats();
  spacing_fault.delete();
  spacing_watch = 1'b1;
  faults = u_core.faults;

  // redirect, then the zeroize with its access phase in r+offset
  u_core.redirect(SPACING_TARGET);
  #1;
  r = (exe_redirect === 1'b1) ? xip_cycle + 1 : xip_redirect_cycle;
  z = r + offset;
  if (xip_cycle + 2 > z) tb_fail($sformatf("%s: the write for cycle %0d is issued too late", label, z));
  while (xip_cycle + 2 < z) begin
    @(posedge clk);
    #1;
  end
  bus_shift = longint'(u_xmem.cycle) - longint'(xip_cycle);
  u_apb.write_expect(REG_KEY_ZEROIZE, 32'h2, 1'b0);
  // the model follows at the falling edge, after the monitors have seen this edge
  @(negedge clk);
  model.zeroize_key(1);
  if (xip_zeroize_cycle != z) begin
    tb_fail($sformatf("%s: the zeroize access phase is in cycle %0d, planned for %0d", label, xip_zeroize_cycle, z));
  end

  waited = 0;
  while (u_core.faults < faults + 2 && waited < 600) begin
    @(posedge clk);
    waited++;
  end
  xip_park();
  spacing_watch = 1'b0;
  u_core.fault_targets.delete();

  // the bus
  first_reads = 0;
  second_reads = 0;
  foreach (u_xmem.log[i]) begin
    issued = u_xmem.log[i].issued - bus_shift;
    if (xip_line(u_xmem.log[i].addr) == first_line) begin
      first_reads++;
      if (u_xmem.log[i].id != 0 || u_xmem.log[i].addr != {SPACING_TARGET[31:3], 3'b000} || issued != r + 2) begin
        spacing_error($sformatf("%s: first line read ID %0d at 0x%08h in cycle %0d, expected ID 0 at 0x%08h in cycle %0d",
                          label, u_xmem.log[i].id, u_xmem.log[i].addr, issued, {SPACING_TARGET[31:3], 3'b000},
                          r + 2));
      end
      if (!u_xmem.log[i].done) spacing_error({label, ": the read of the first line did not complete on the bus"});
    end else if (xip_line(u_xmem.log[i].addr) == second_line) begin
      second_reads++;
    end else begin
      spacing_error($sformatf("%s: read ID %0d at 0x%08h outside the block", label, u_xmem.log[i].id, u_xmem.log[i].addr));
    end
    if (issued > z) begin
      spacing_error($sformatf("%s: read ID %0d at 0x%08h accepted in cycle %0d, after the zeroize of its slot in cycle %0d (redirect in %0d)",
                        label, u_xmem.log[i].id, u_xmem.log[i].addr, issued, z, r));
    end
  end
  if (first_reads != 1) spacing_error($sformatf("%s: the first line was read %0d times", label, first_reads));
  if (offset <= 5 && second_reads != 0) spacing_error($sformatf("%s: the second line was read on the bus", label));

  // the bundles
  if (!spacing_fault.exists(SPACING_TARGET) || spacing_fault[SPACING_TARGET] !== SPACING_KEY_FAULT) begin
    spacing_error($sformatf("%s: bundle 0x%08h not delivered with the key fault", label, SPACING_TARGET));
  end
  if (!spacing_fault.exists(next_addr) || spacing_fault[next_addr] !== SPACING_KEY_FAULT) begin
    spacing_error($sformatf("%s: bundle 0x%08h not delivered with the key fault", label, next_addr));
  end
  foreach (spacing_fault[a]) begin
    if (!model.in_tcm(a) && a != SPACING_TARGET && a != next_addr) begin
      spacing_error($sformatf("%s: bundle 0x%08h delivered after the faults", label, a));
    end
  end
  u_apb.read_expect(REG_KEY_STATUS, xip_key_status(2'b00, 2'b10), 1'b0);
  check_apb(label);
  stop_core();
endtask

task automatic test_xip_zeroize_spacing();
  int unsigned second_reads;
  spacing_errors = 0;
  for (int offset = 2; offset <= 6; offset++) begin
    xip_spacing_trial(offset, second_reads);
    tb_measure($sformatf("xip_zeroize_spacing_r%0d_second_line_reads", offset), $sformatf("%0d", second_reads));
  end
  if (spacing_errors != 0) tb_fail($sformatf("%0d checks failed over the five zeroize offsets", spacing_errors));
endtask

// key slots through APB: lock, write-only words, zeroize, reset, the paper's keys

task automatic test_xip_keys();
  gen_cfg      cfg;
  code_image   p0;
  code_image   p1;
  logic [79:0] zero_key;
  logic [79:0] ones_key;
  int unsigned faults;

  cfg = default_cfg();
  p0 = new();
  p0.build_straight(cfg, XIP_BASE + 32'h100 + 2 * rng_range(0, 15), 100);
  p1 = xip_clone(p0, XIP_PAGE);
  // the all-zero and all-one keys of the paper's test vectors
  zero_key = 80'h0;
  ones_key = {80{1'b1}};
  xip_clear_env();
  xip_two_page_regions(1'b1, 1'b0, 1'b1);
  xip_key_used = '{1'b0, 1'b0};
  xip_ext_images = {p0, p1};
  use_core_defaults();
  u_core.watchdog_limit = 2000;

  // encrypt the bus image with the keys, then start with empty slots
  for (int round = 0; round < 2; round++) begin
    xip_setup(p0, 32'd0);
    model.set_key(0, zero_key);
    model.set_key(1, ones_key);
    xip_load_image(p0);
    xip_load_image(p1);
    model.reset_keys();
    u_apb.read_expect(REG_KEY_STATUS, 32'd0, 1'b0);
    for (int w = 0; w < 3; w++) begin
      u_apb.read_expect(REG_KEY0 + 12'(4 * w), 32'd0, 1'b0);
      u_apb.read_expect(REG_KEY1 + 12'(4 * w), 32'd0, 1'b0);
    end

    // empty slot: key fault and no read
    u_xmem.clear_stats();
    faults = u_core.faults;
    xip_redirect(p0.entry);
    repeat (40) @(posedge clk);
    if (u_core.faults == faults) tb_fail("no fault from an encrypted region with an empty slot");
    if (u_xmem.reads != 0) tb_fail("read issued into a region with an empty key slot");
    xip_park();

    // slot 0: a word written twice counts with its last value, and the slot loads at W2
    u_apb.write_expect(REG_KEY0, rng32(), 1'b0);
    u_apb.write_expect(REG_KEY0 + 12'h4, zero_key[63:32], 1'b0);
    u_apb.read_expect(REG_KEY_STATUS, 32'd0, 1'b0);
    u_apb.write_expect(REG_KEY0, zero_key[31:0], 1'b0);
    u_apb.write_expect(REG_KEY0 + 12'h8, {16'hFFFF, zero_key[79:64]}, 1'b0);
    model.set_key(0, zero_key);
    u_apb.read_expect(REG_KEY_STATUS, xip_key_status(2'b01, 2'b00), 1'b0);
    // slot 1 in another word order; bits 31:16 of W2 are ignored
    u_apb.write_expect(REG_KEY1 + 12'h8, {16'h0000, ones_key[79:64]}, 1'b0);
    u_apb.write_expect(REG_KEY1, ones_key[31:0], 1'b0);
    u_apb.read_expect(REG_KEY_STATUS, xip_key_status(2'b01, 2'b00), 1'b0);
    u_apb.write_expect(REG_KEY1 + 12'h4, ones_key[63:32], 1'b0);
    model.set_key(1, ones_key);
    u_apb.read_expect(REG_KEY_STATUS, xip_key_status(2'b11, 2'b00), 1'b0);

    // loaded slots are locked and read zero
    u_apb.write_expect(REG_KEY0 + 12'h4, rng32(), KEYSTREAM_EN);
    u_apb.write_expect(REG_KEY1, rng32(), KEYSTREAM_EN);
    for (int w = 0; w < 3; w++) u_apb.read_expect(REG_KEY0 + 12'(4 * w), 32'd0, 1'b0);
    check_apb("key words");

    // decrypted laps under both keys, expected plaintext from the model
    u_core.prog = p0;
    xip_redirect(p0.entry);
    xip_run(2 * p0.bundles.size());
    u_core.prog = p1;
    xip_redirect(p1.entry);
    xip_run(2 * p1.bundles.size());
    xip_park();

    // zeroize slot 1: locked until reset, a second zeroize changes nothing
    u_apb.write_expect(REG_KEY_ZEROIZE, 32'h2, 1'b0);
    model.zeroize_key(1);
    u_apb.read_expect(REG_KEY_STATUS, xip_key_status(2'b01, 2'b10), 1'b0);
    u_apb.write_expect(REG_KEY1, rng32(), KEYSTREAM_EN);
    u_apb.write_expect(REG_KEY_ZEROIZE, 32'h2, 1'b0);
    u_apb.read_expect(REG_KEY_STATUS, xip_key_status(2'b01, 2'b10), 1'b0);
    check_apb("zeroize");
    u_xmem.clear_stats();
    faults = u_core.faults;
    xip_redirect(p1.entry);
    repeat (40) @(posedge clk);
    if (u_core.faults == faults) tb_fail("no fault from the zeroized slot");
    if (u_xmem.reads != 0) tb_fail("read issued under the zeroized slot");
    u_core.prog = p0;
    xip_redirect(p0.entry);
    xip_run(p0.bundles.size());
    xip_park();
  end
  stop_core();
endtask

// lock and invalidate against fills in flight

task automatic xip_lap(input code_image p);
  u_core.prog = p;
  xip_redirect(p.entry);
  xip_run(p.bundles.size());
  xip_park();
endtask

task automatic test_xip_cache_invalidate();
  gen_cfg      cfg;
  code_image   p;
  code_image   q;
  bundle_desc  b;
  logic [31:0] line;
  int unsigned reads;
  string       label;

  cfg = default_cfg();
  p = new();
  p.build_straight(cfg, XIP_BASE + 32'h100 + 2 * rng_range(0, 15), 120);
  q = xip_clone(p, XIP_WAY_STRIDE);
  xip_clear_env();
  xip_set_region(0, XIP_BASE, XIP_BASE + 2 * XIP_PAGE - 1, 1'b1, 1'b0, 1'b0, 1'b0, 32'd0);
  xip_ext_images = {p, q};
  xip_prefetch = 1'b0;
  use_core_defaults();
  u_core.watchdog_limit = 3000;
  xip_setup(p, 32'd0);

  // invalidate by line and all against a fill in flight
  for (int kind = 0; kind < 2; kind++) begin
    label = (kind == 0) ? "line" : "all";
    b = p.bundles[rng_range(10, 100)];
    line = xip_line(b.addr);
    xip_invalidate_all();
    u_xmem.gate_line(line, rng_range(0, 3));
    u_xmem.clear_stats();
    u_core.prog = p;
    xip_redirect(b.addr);
    repeat (30) @(posedge clk);
    if (XIP_EN && u_xmem.beats_of_line(line) < 0) tb_fail({label, ": no fill in flight"});
    u_apb.write_expect(REG_CACHE_INV, (kind == 0) ? {line[31:5], 5'b00001} : 32'h2, 1'b0);
    u_apb.read_expect(REG_CACHE_STATUS, XIP_EN ? 32'h1 : 32'h0, 1'b0);
    // a second invalidate while busy is taken as well
    u_apb.write_expect(REG_CACHE_INV, {line[31:5], 5'b00001}, 1'b0);
    u_apb.read_expect(REG_CACHE_STATUS, XIP_EN ? 32'h1 : 32'h0, 1'b0);
    u_xmem.release_all();
    xip_run(6);
    xip_wait_quiet(4);
    u_apb.read_expect(REG_CACHE_STATUS, 32'h0, 1'b0);
    check_apb({label, " invalidate against a fill"});
    xip_park();
    // a lookup after the invalidate may have read the line again and installed it
    reads = u_xmem.reads_of_line(line);
    tb_measure($sformatf("xip_cache_invalidate_%s_reads_of_covered_line", label), $sformatf("%0d", reads));
    u_xmem.clear_stats();
    xip_redirect(b.addr);
    xip_run(3);
    xip_park();
    if (xip_reads_expected(b.addr) && u_xmem.reads_of_line(line) != ((reads == 1) ? 1 : 0)) begin
      tb_fail($sformatf("%s: line 0x%08h read %0d times in flight, then %0d times by the next miss", label,
                        line, reads, u_xmem.reads_of_line(line)));
    end
  end

  // both ways locked: cached lines still hit, new lines are forwarded but not installed
  xip_invalidate_all();
  xip_lap(p);
  u_apb.write_expect(REG_CACHE_LOCK, 32'h3, 1'b0);
  u_apb.read_expect(REG_CACHE_LOCK, XIP_EN ? 32'h3 : 32'h0, 1'b0);
  u_xmem.clear_stats();
  xip_lap(p);
  xip_check_line_reads("both locked, cached lines", p.base, p.limit - 1, 0);
  xip_lap(q);
  xip_lap(q);
  // a line that is not installed misses at every lookup, and a block can look it up twice
  xip_check_line_reads("both locked, new lines", q.base, q.limit - 1, 2, 1'b1);
  u_apb.write_expect(REG_CACHE_LOCK, 32'h0, 1'b0);
  u_xmem.clear_stats();
  xip_lap(q);
  xip_lap(q);
  xip_check_line_reads("unlocked", q.base, q.limit - 1, 1);

  // invalidate all clears locked lines too
  u_apb.write_expect(REG_CACHE_LOCK, 32'h3, 1'b0);
  xip_invalidate_all();
  u_xmem.clear_stats();
  xip_lap(q);
  xip_check_line_reads("locked after invalidate all", q.base, q.limit - 1, 1, 1'b1);

  // one way locked: two lines of one set no longer fit
  for (int lock = 0; lock < 3; lock++) begin
    u_apb.write_expect(REG_CACHE_LOCK, 32'h0, 1'b0);
    xip_invalidate_all();
    u_apb.write_expect(REG_CACHE_LOCK, 32'(lock), 1'b0);
    xip_lap(p);
    xip_lap(q);
    u_xmem.clear_stats();
    xip_lap(p);
    xip_check_line_reads($sformatf("lock %0d, third lap", lock), p.base, p.limit - 1, (lock == 0) ? 0 : 1);
  end
  u_apb.write_expect(REG_CACHE_LOCK, 32'h0, 1'b0);
  check_apb("locks");
  stop_core();
endtask

// DR-1: adjacent regions with different keys, nonces, modes and enables

task automatic test_xip_region_boundary();
  gen_cfg      cfg;
  code_image   progs[3];
  logic [31:0] pages[4];
  bundle_desc  b;
  int unsigned faults;
  int          redirects;

  foreach (pages[n]) pages[n] = XIP_BASE + 32'h4000 + XIP_PAGE * n;
  cfg = default_cfg();
  // one straight program across each of the three page boundaries
  foreach (progs[k]) begin
    progs[k] = new();
    progs[k].build_straight(cfg, pages[k + 1] - 32'h180, 60);
    xip_place_straddling(progs[k], pages[k + 1] - 32'h180, pages[k + 1]);
  end
  xip_clear_env();
  xip_set_region(0, pages[0], pages[0] + XIP_PAGE - 1, 1'b1, 1'b0, 1'b0, 1'b0, 32'd0);
  xip_set_region(1, pages[1], pages[1] + XIP_PAGE - 1, 1'b1, 1'b0, 1'b1, 1'b0, rng32());
  xip_set_region(2, pages[2], pages[2] + XIP_PAGE - 1, 1'b1, 1'b1, 1'b1, 1'b1, rng32());
  // Pages: plaintext, encrypted under slot 0, encrypted under slot 1 in static mode, and a last
  // page in a disabled region. Region 3 also overlaps the lower regions and loses to them.
  xip_set_region(3, pages[1], pages[3] + XIP_PAGE - 1, 1'b0, 1'b1, 1'b1, 1'b0, rng32());
  xip_set_key(0, xip_random_key());
  xip_set_key(1, xip_random_key());
  xip_ext_images = {progs[0], progs[1], progs[2]};
  xip_prefetch = rng_chance(50);
  use_core_defaults();
  u_core.watchdog_limit = 2000;
  u_xmem.latency_min = 2;
  u_xmem.latency_max = 16;
  xip_setup(progs[0], 32'd0);

  // laps across each boundary; the last one runs into the disabled page and faults there
  foreach (progs[k]) begin
    u_core.prog = progs[k];
    faults = u_core.faults;
    xip_redirect(progs[k].entry);
    xip_run(2 * progs[k].bundles.size());
    xip_park();
    if (k == 2 && u_core.faults == faults) tb_fail("no region fault from the disabled page");
  end

  // blocks that start in the last packet of a page, cold and warm
  redirects = 0;
  for (int warm = 0; warm < 2; warm++) begin
    if (!warm) xip_invalidate_all();
    foreach (progs[k]) begin
      u_core.prog = progs[k];
      foreach (progs[k].bundles[i]) begin
        b = progs[k].bundles[i];
        if (b.addr < pages[k + 1] - 16 || b.addr >= pages[k + 1]) continue;
        xip_redirect(b.addr);
        xip_run(4);
        xip_park();
        redirects++;
      end
    end
  end
  tb_measure("xip_region_boundary_last_packet_redirects", $sformatf("%0d", redirects));
  if (redirects == 0) tb_fail("no bundle starts in the last packet of a page");

  // zeroize slot 1: page 2 faults, page 1 runs until the bundle that reaches into page 2
  u_apb.write_expect(REG_KEY_ZEROIZE, 32'h2, 1'b0);
  model.zeroize_key(1);
  check_apb("zeroize");
  u_xmem.clear_stats();
  u_core.prog = progs[1];
  faults = u_core.faults;
  xip_redirect(progs[1].entry);
  repeat (300) @(posedge clk);
  xip_park();
  if (KEYSTREAM_EN && XIP_EN && u_core.faults == faults) tb_fail("no key fault at the zeroized page");
  for (logic [31:0] line = pages[2]; line < pages[3]; line += 32) begin
    if (u_xmem.reads_of_line(line) != 0) tb_fail($sformatf("line 0x%08h read under a zeroized slot", line));
  end
  stop_core();
endtask

// reset in mid-traffic on the external port

task automatic test_xip_reset();
  gen_cfg      cfg;
  code_image   p;
  bit          done;
  int unsigned outstanding;
  int unsigned waited;

  cfg = default_cfg();
  cfg.pct_wait = 0;
  p = new();
  p.build(cfg, XIP_BASE + XIP_PAGE - 32'h600 + 2 * rng_range(0, 7));
  xip_clear_env();
  xip_two_page_regions(rng_chance(50), 1'b0, 1'b1);
  xip_ext_images = {p};
  use_core_defaults();
  u_core.ready_percent = 80;
  u_core.resolve_max = 5;
  u_core.watchdog_limit = 3000;
  u_xmem.latency_min = 5;
  u_xmem.latency_max = 40;
  u_xmem.reorder = 1'b1;
  u_xmem.interleave = 1'b1;
  xip_setup(p, p.entry);

  for (int round = 0; round < 3; round++) begin
    xip_run(rng_range(50, 300));
    xip_invalidate_all();
    waited = 0;
    while (u_xmem.outstanding < 2 && waited < 400) begin
      @(posedge clk);
      waited++;
    end
    outstanding = u_xmem.outstanding;
    tb_measure($sformatf("xip_reset_round%0d_reads_outstanding", round), $sformatf("%0d", outstanding));
    if (XIP_EN && KEYSTREAM_EN && outstanding == 0) tb_fail("no read outstanding at the reset");

    // reset for a few cycles in mid-traffic
    @(negedge clk);
    rst_n = 1'b0;
    u_core.watchdog_en = 1'b0;
    u_apb.busy = 1'b0;
    u_apb.idle();
    u_q.set_request(1'b0);
    repeat (rng_range(1, 5)) @(posedge clk);
    rst_n <= 1'b1;

    // the first cycle after reset: registers answer, RREADY is high and nothing is presented
    u_apb.read_expect(REG_KEY_STATUS, 32'd0, 1'b0);
    u_apb.read_expect(REG_CACHE_STATUS, 32'd0, 1'b0);
    u_apb.read_expect(REG_STATUS, 32'h0000_0003, 1'b0, 32'h0000_0003);

    // Key slots and regions are empty again, the external memory keeps its bytes, and the TCM
    // is zero after its initialization, so its images are loaded again.
    model.reset_keys();
    model.ecc_reset();
    foreach (xip_tcm_images[i]) xip_load_image(xip_tcm_images[i]);
    model.clear_stacks();
    for (int n = 0; n < 4; n++) model.set_region(n, 20'd0, 20'd0, 1'b0, 1'b0, 1'b0, 1'b0, 32'd0);
    foreach (xip_region_used[n]) if (xip_region_used[n]) xip_write_region(n);
    xip_write_keys();
    xip_write_ctrl();
    check_apb("after reset");
    u_q.exit(done);
    if (!done) tb_fail("Q-Channel exit after reset not acknowledged");
    boot_at(p.entry);
  end
  xip_run(800);
  stop_core();
  tb_measure("xip_reset_bundles", $sformatf("%0d", u_core.checked));
endtask

// every beat decrypted with the keystream of its own address and slot, responses reordered

task automatic test_xip_keystream();
  gen_cfg    cfg;
  code_image p;
  code_image q;
  code_image images[2];

  cfg = default_cfg();
  cfg.pct_wait = 0;
  p = new();
  p.build(cfg, XIP_BASE + 32'h40 + 2 * rng_range(0, 15));
  q = xip_clone(p, XIP_PAGE);
  images = '{p, q};
  xip_clear_env();
  xip_two_page_regions(1'b1, rng_chance(50), rng_chance(50));
  xip_ext_images = {p, q};
  use_core_defaults();
  u_core.ready_percent = 80;
  u_core.interrupt_permille = 2;
  u_core.watchdog_limit = 3000;
  u_xmem.latency_min = 1;
  u_xmem.latency_max = 30;
  u_xmem.reorder = 1'b1;
  u_xmem.interleave = 1'b1;
  u_xmem.gap_percent = 15;
  u_xmem.arready_percent = 70;
  xip_setup(p, 32'd0);
  for (int lap = 0; lap < 4; lap++) begin
    foreach (images[k]) begin
      xip_invalidate_all();
      u_core.prog = images[k];
      xip_redirect(images[k].entry);
      xip_run(400);
      xip_park();
    end
  end
  stop_core();
  tb_measure("xip_keystream_bundles", $sformatf("%0d", u_core.checked));
  tb_measure("xip_keystream_reads", $sformatf("%0d", u_xmem.reads));
endtask

// protocol-model cases

// Case 1: a read whose beats all carry errors frees its ID, and the next read on that ID must
// be decrypted with its own keystream.
task automatic test_xip_xfetch_1();
  gen_cfg      cfg;
  code_image   p;
  bundle_desc  b;
  logic [31:0] error_line;
  int          trials;
  int          index;
  int          error_read;
  int          next_read;
  int unsigned target;

  cfg = default_cfg();
  p = new();
  p.build_straight(cfg, XIP_BASE + 32'h100 + 2 * rng_range(0, 15), 300);
  xip_clear_env();
  xip_set_region(0, XIP_BASE, XIP_BASE + XIP_PAGE - 1, 1'b1, 1'b0, 1'b1, 1'b0, rng32());
  xip_set_key(0, xip_random_key());
  xip_ext_images = {p};
  xip_prefetch = 1'b0;
  use_core_defaults();
  u_core.resolve_min = 1;
  u_core.resolve_max = 1;
  u_core.watchdog_limit = 2000;
  u_xmem.latency_min = 10;
  u_xmem.latency_max = 10;
  xip_setup(p, 32'd0);
  u_core.prog = p;

  trials = 0;
  for (int i = 20; i < p.bundles.size() - 40 && trials < 8; i += 30) begin
    // a target in the second packet of line A, so A and A+1 miss together and A+2 needs a freed ID
    b = p.bundles[i];
    while ((b.addr & 32'h1F) < 16 || xip_straddles(b)) b = p.bundles[++i];
    error_line = xip_line(b.addr);
    index = i;
    while (p.bundles[index].addr < error_line + 64) index++;
    target = p.bundles[index].addr;

    xip_invalidate_all();
    u_xmem.clear_errors();
    u_xmem.clear_stats();
    for (int beat = 0; beat < 4; beat++) begin
      u_xmem.inject_error(error_line + 8 * beat, 2'b10);
      model.set_bus_error(error_line + 8 * beat, 1'b1);
    end
    u_xmem.line_latency[error_line] = 1;
    u_xmem.line_latency[error_line + 32] = 14;
    u_xmem.line_latency[error_line + 64] = 10;
    u_core.fault_target = target;
    xip_redirect(b.addr);
    xip_run(12);
    xip_park();
    for (int beat = 0; beat < 4; beat++) model.set_bus_error(error_line + 8 * beat, 1'b0);

    error_read = xip_read_index(error_line);
    next_read = xip_read_index(error_line + 64);
    if (error_read < 0 || next_read < 0) tb_fail("xfetch_1: the planned reads did not happen");
    tb_measure($sformatf("xip_xfetch_1_trial%0d_ids", trials),
               $sformatf("%0d %0d", u_xmem.log[error_read].id, u_xmem.log[next_read].id));
    tb_measure($sformatf("xip_xfetch_1_trial%0d_reuse_cycles", trials),
               $sformatf("%0d", u_xmem.log[next_read].issued - u_xmem.log[error_read].issued));
    if (u_xmem.log[next_read].id == u_xmem.log[error_read].id
        && u_xmem.log[next_read].issued < u_xmem.log[error_read].issued + 11) begin
      tb_fail($sformatf("xfetch_1: ID %0d reused %0d cycles after issue, before cycle i+11",
                        u_xmem.log[error_read].id, u_xmem.log[next_read].issued - u_xmem.log[error_read].issued));
    end
    trials++;
  end
  u_xmem.clear_errors();
  stop_core();
endtask

// Case 2: zeroize while a read waits on the address channel
task automatic test_xip_xfetch_2();
  xip_zeroize_case(5);
  xip_zeroize_case(6);
endtask

// Case 3: a lookup and a prefetch of the same line decided in one cycle; every line is read once
task automatic test_xip_xfetch_3();
  gen_cfg     cfg;
  code_image  p;
  bundle_desc b;
  int         redirects;

  cfg = default_cfg();
  p = new();
  p.build_straight(cfg, XIP_BASE + 32'h100 + 2 * rng_range(0, 15), 500);
  xip_clear_env();
  xip_set_region(0, XIP_BASE, XIP_BASE + 2 * XIP_PAGE - 1, 1'b1, 1'b0, KEYSTREAM_EN && rng_chance(50), 1'b0,
                 rng32());
  xip_set_key(0, xip_random_key());
  xip_ext_images = {p};
  use_core_defaults();
  u_core.watchdog_limit = 2000;
  xip_setup(p, 32'd0);
  u_core.prog = p;

  // redirects to second packets of cold lines, at random latencies
  redirects = 0;
  for (int i = 0; i < p.bundles.size() - 10; i += rng_range(6, 14)) begin
    b = p.bundles[i];
    if ((b.addr & 32'h1F) < 16 || u_xmem.reads_of_line(b.addr) != 0
        || u_xmem.reads_of_line(b.addr + 32) != 0) continue;
    u_xmem.latency_min = rng_range(1, 12);
    u_xmem.latency_max = u_xmem.latency_min;
    xip_redirect(b.addr);
    xip_run(rng_range(2, 8));
    xip_park();
    redirects++;
  end
  // then a sequential run through everything
  u_xmem.latency_min = 1;
  u_xmem.latency_max = 12;
  xip_redirect(p.entry);
  xip_run(p.bundles.size());
  xip_park();
  xip_check_line_reads("xfetch_3", p.base, p.limit - 1, 1);
  tb_measure("xip_xfetch_3_redirects", $sformatf("%0d", redirects));
  tb_measure("xip_xfetch_3_prefetch_reads", $sformatf("%0d", u_xmem.id_reads[2] + u_xmem.id_reads[3]));
  stop_core();
endtask

// Case 4: lines of one set replace each other while the fetch keeps looking them up
task automatic test_xip_xfetch_4();
  code_image   p;
  int unsigned starts[4];
  int unsigned lines[4];
  int unsigned order[4];

  p = new();
  foreach (lines[k]) begin
    lines[k] = XIP_BASE + 32'h2A0 + XIP_WAY_STRIDE * k;
    starts[k] = lines[k] + 2 * rng_range(0, 3);
  end
  order = '{0, 2, 1, 3};
  // each segment stays inside its line and jumps to the next one
  foreach (order[k]) begin
    void'(xip_segment(p, starts[order[k]], starts[order[k]] + rng_range(0, 8), starts[order[(k + 1) % 4]], 4));
  end
  p.entry = starts[0];
  p.main_count = p.bundles.size();
  foreach (p.bundles[i]) begin
    if (xip_line(p.bundles[i].addr + 2 * p.bundles[i].len() - 1) != xip_line(p.bundles[i].addr)) begin
      tb_fail("xfetch_4: a segment leaves its line");
    end
  end
  xip_clear_env();
  xip_set_region(0, XIP_BASE, XIP_BASE + 4 * XIP_PAGE - 1, 1'b1, 1'b0, KEYSTREAM_EN && rng_chance(50), 1'b0,
                 rng32());
  xip_set_key(0, xip_random_key());
  xip_ext_images = {p};
  xip_prefetch = 1'b0;
  use_core_defaults();
  u_core.watchdog_limit = 2000;
  u_xmem.latency_min = 1;
  u_xmem.latency_max = 6;
  xip_setup(p, 32'd0);
  u_core.prog = p;
  for (int round = 0; round < 6; round++) begin
    u_xmem.gap_percent = 15 * round;
    u_xmem.latency_max = 1 + 2 * round;
    xip_redirect(p.entry);
    xip_run(300);
    xip_park();
  end
  tb_measure("xip_xfetch_4_reads", $sformatf("%0d", u_xmem.reads));
  if (XIP_EN && u_xmem.reads < 100) tb_fail("xfetch_4: the lines of one set did not replace each other");
  stop_core();
endtask

// Case 5: two fills of one set that end one cycle apart
task automatic test_xip_xfetch_5();
  code_image   p;
  int unsigned x_start;
  int unsigned w_start;
  int          together;
  int          waited;

  p = new();
  x_start = XIP_BASE + 32'h360;
  w_start = x_start + XIP_WAY_STRIDE;
  // X jumps to W from its first beats, W runs into its last beat and jumps back
  void'(xip_segment(p, x_start, x_start + 2, w_start, 4));
  void'(xip_segment(p, w_start, w_start + 26, x_start, 3));
  p.entry = x_start;
  p.main_count = p.bundles.size();
  xip_clear_env();
  xip_set_region(0, XIP_BASE, XIP_BASE + 2 * XIP_PAGE - 1, 1'b1, 1'b0, KEYSTREAM_EN && rng_chance(50), 1'b0,
                 rng32());
  xip_set_key(0, xip_random_key());
  xip_ext_images = {p};
  xip_prefetch = 1'b0;
  use_core_defaults();
  u_core.watchdog_limit = 2000;
  u_xmem.latency_min = 1;
  u_xmem.latency_max = 1;
  xip_setup(p, 32'd0);
  u_core.prog = p;

  together = 0;
  for (int trial = 0; trial < 12; trial++) begin
    xip_invalidate_all();
    u_xmem.gate_line(x_start, 3);
    u_xmem.gate_line(w_start, 3);
    xip_redirect(p.entry);
    waited = 0;
    while (waited < 80 && !(u_xmem.beats_of_line(x_start) == 3 && u_xmem.beats_of_line(w_start) == 3)) begin
      @(posedge clk);
      waited++;
    end
    if (u_xmem.beats_of_line(x_start) == 3 && u_xmem.beats_of_line(w_start) == 3) together++;
    // both last beats go out back to back, so the fills end one cycle apart
    u_xmem.release_all();
    xip_run(20);
    xip_park();
    u_xmem.clear_stats();
    xip_redirect(p.entry);
    xip_run(20);
    xip_park();
    if (XIP_EN && (u_xmem.reads_of_line(x_start) != 0 || u_xmem.reads_of_line(w_start) != 0)) begin
      tb_fail($sformatf("xfetch_5 trial %0d: a line of the two fills was not installed", trial));
    end
  end
  tb_measure("xip_xfetch_5_trials_with_both_fills", $sformatf("%0d", together));
  if (XIP_EN && together == 0) tb_fail("xfetch_5: the two fills were never in flight together");
  stop_core();
endtask

// code that runs from the end of the TCM into the external window

task automatic test_xip_tcm_boundary();
  gen_cfg      cfg;
  code_image   p;
  logic [31:0] tcm_end;
  bundle_desc  b;
  int          redirects;

  tcm_end = TCM_BASE + TCM_BYTES;
  cfg = default_cfg();
  p = new();
  p.build_straight(cfg, tcm_end - 32'h120, 80);
  xip_place_straddling(p, tcm_end - 32'h120, tcm_end);
  xip_clear_env();
  xip_set_region(0, tcm_end, tcm_end + XIP_PAGE - 1, 1'b1, rng_chance(30), KEYSTREAM_EN && rng_chance(50), 1'b0,
                 rng32());
  xip_set_key(0, xip_random_key());
  xip_ext_images = {p};
  use_core_defaults();
  u_core.watchdog_limit = 2000;
  u_xmem.latency_min = 2;
  u_xmem.latency_max = 20;
  xip_setup(p, 32'd0);
  u_core.prog = p;

  // laps from cold, then redirects to every bundle that starts in the last 32 bytes of the TCM
  for (int prefetch = 0; prefetch < 2; prefetch++) begin
    xip_set_prefetch(prefetch);
    xip_invalidate_all();
    u_xmem.clear_stats();
    xip_redirect(p.entry);
    xip_run(2 * p.bundles.size());
    xip_park();
    xip_check_line_reads($sformatf("prefetch %0d laps", prefetch), tcm_end, p.limit - 1, 1);
    redirects = 0;
    for (int cold = 0; cold < 2; cold++) begin
      foreach (p.bundles[i]) begin
        b = p.bundles[i];
        if (b.addr < tcm_end - 32 || b.addr >= tcm_end) continue;
        if (cold) xip_invalidate_all();
        xip_redirect(b.addr);
        xip_run(6);
        xip_park();
        redirects++;
      end
    end
    tb_measure($sformatf("xip_tcm_boundary_prefetch%0d_redirects", prefetch), $sformatf("%0d", redirects));
    if (redirects == 0) tb_fail("no bundle starts in the last 32 bytes of the TCM");
  end
  stop_core();
endtask

// dispatch
task automatic run_xip_test(input string test, output bit found);
  found = 1'b1;
  case (test)
    "xip_fetch":          fork test_xip_fetch(); join
    "xip_latency":        fork test_xip_latency(); join
    "xip_random":         fork test_xip_random(); join
    "xip_bus_error":      fork test_xip_bus_error(); join
    "xip_prefetch_error": fork test_xip_prefetch_error(); join
    "xip_cache_timing":   fork test_xip_cache_timing(); join
    "xip_decrypt_latency": fork test_xip_decrypt_latency(); join
    "xip_decrypt_latency128": fork xip_decrypt_latency_run(1'b1); join
    "xip_quiesce":        fork test_xip_quiesce(); join
    "xip_quiesce_wake":   fork test_xip_quiesce_wake(); join
    "xip_zeroize":        fork test_xip_zeroize(); join
    "xip_zeroize128":     fork test_xip_zeroize128(); join
    "xip_zeroize_spacing": fork test_xip_zeroize_spacing(); join
    "xip_keys":           fork test_xip_keys(); join
    "xip_cache_invalidate": fork test_xip_cache_invalidate(); join
    "xip_region_boundary": fork test_xip_region_boundary(); join
    "xip_reset":          fork test_xip_reset(); join
    "xip_keystream":      fork test_xip_keystream(); join
    "xip_xfetch_1":       fork test_xip_xfetch_1(); join
    "xip_xfetch_2":       fork test_xip_xfetch_2(); join
    "xip_xfetch_3":       fork test_xip_xfetch_3(); join
    "xip_xfetch_4":       fork test_xip_xfetch_4(); join
    "xip_xfetch_5":       fork test_xip_xfetch_5(); join
    "xip_tcm_boundary":   fork test_xip_tcm_boundary(); join
    "xip_straight_rate":  fork test_xip_straight_rate(); join
    default: found = 1'b0;
  endcase
endtask

// Straight external code from a cold cache, plaintext and encrypted, at first-beat latencies of 8
// and 16 cycles: demand reads per line and bundles per cycle, from the redirect to the delivery
// of the last bundle. The bus limit is 8 bytes a cycle.
task automatic test_xip_straight_rate();
  gen_cfg          cfg;
  code_image       plain;
  code_image       enc;
  code_image       images[2];
  int unsigned     latencies[$];
  longint unsigned start;
  longint unsigned finish;
  int unsigned     bundles;
  int unsigned     lines;
  int unsigned     demand;
  int unsigned     bytes;
  logic [31:0]     last;
  string           label;

  cfg = default_cfg();
  plain = new();
  plain.build_straight(cfg, XIP_BASE + 32'h100, 400);
  enc = new();
  enc.build_straight(cfg, XIP_BASE + 2 * XIP_PAGE + 32'h100, 400);
  images = '{plain, enc};
  xip_clear_env();
  xip_set_region(0, XIP_BASE, XIP_BASE + 2 * XIP_PAGE - 1, 1'b1, 1'b0, 1'b0, 1'b0, 32'd0);
  xip_set_region(1, XIP_BASE + 2 * XIP_PAGE, XIP_BASE + 4 * XIP_PAGE - 1, 1'b1, 1'b0, 1'b1, 1'b0,
                 rng32());
  xip_set_key(0, xip_random_key());
  xip_ext_images = {plain, enc};
  use_core_defaults();
  u_core.watchdog_limit = 2000;
  xip_setup(plain, 32'd0);

  latencies = '{8, 16};
  foreach (images[k]) begin
    label = (k == 0) ? "plain" : "encrypted";
    last = images[k].bundles[images[k].bundles.size() - 1].addr;
    foreach (latencies[i]) begin
      xip_park();
      xip_invalidate_all();
      u_xmem.latency_min = latencies[i];
      u_xmem.latency_max = latencies[i];
      u_core.prog = images[k];
      u_core.deliver_log.delete();
      u_xmem.clear_stats();
      start = u_core.cycle;
      xip_redirect(images[k].entry);

      // the first pass over the program, entry to last bundle
      finish = 0;
      for (int c = 0; (c < 20000) && (finish == 0); c++) begin
        @(posedge clk);
        if ((u_core.deliver_log.size() != 0) && (u_core.deliver_log[$].addr == last)) begin
          finish = u_core.deliver_log[$].cycle;
        end
      end
      if (finish == 0) tb_fail($sformatf("%s L%0d: last bundle not delivered", label, latencies[i]));
      bundles = 0;
      foreach (u_core.deliver_log[d]) begin
        if ((u_core.deliver_log[d].addr >= images[k].base) &&
            (u_core.deliver_log[d].addr < images[k].limit) && (u_core.deliver_log[d].cycle <= finish)) begin
          bundles++;
        end
      end
      xip_park();
      bytes = images[k].limit - images[k].base;
      lines = u_xmem.line_reads.size();
      demand = u_xmem.id_reads[0] + u_xmem.id_reads[1];
      if (u_xmem.reads != lines) tb_fail($sformatf("%s L%0d: %0d reads of %0d lines", label,
                                                   latencies[i], u_xmem.reads, lines));
      tb_measure($sformatf("xip_straight_%s_L%0d_demand_reads_per_line", label, latencies[i]),
                 $sformatf("%0d/%0d = %0.2f", demand, lines, real'(demand) / lines));
      tb_measure($sformatf("xip_straight_%s_L%0d_bundles_per_cycle", label, latencies[i]),
                 $sformatf("%0d/%0d = %0.3f", bundles, finish - start,
                           real'(bundles) / (finish - start)));
      tb_measure($sformatf("xip_straight_%s_L%0d_bytes_per_cycle", label, latencies[i]),
                 $sformatf("%0.2f", real'(bytes) / (finish - start)));
    end
  end
  stop_core();
endtask
