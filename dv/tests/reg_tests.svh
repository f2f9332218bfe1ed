// Registers, predictor restore and region boundaries tests

localparam logic [31:0] REG_ID_VALUE = 32'h4753_4901;
localparam logic [31:0] REG_CTRL_RESET = 32'h0000_0006;
localparam int unsigned REG_EXT_CODE = TCM_BASE + 32'h0010_0000;

function automatic logic [31:0] reg_build_value();
  /* verilator no_inline_task */
  return {16'(TCM_BANK_BYTES / 1024), 13'd0, XIP_EN, DECOMP_EN, KEYSTREAM_EN};
endfunction

// helpers

task automatic reg_wait_presented(input int unsigned addr);
  do @(posedge clk); while (!(rst_n && bundle_valid === 1'b1 && bundle_addr === addr));
endtask

// A reset that starts at a falling edge, so it can cut any transfer, with every master idled at
// once as the buses require.
task automatic reg_reset_now(input int unsigned cycles);
  @(negedge clk);
  reset_check_first = 1'b1;
  rst_n = 1'b0;
  $display("%s: reset at time %0t for %0d cycles", name, $time, cycles);
  u_core.watchdog_en = 1'b0;
  u_core.active = 1'b0;
  u_q.o_qreq_n = 1'b0;
  u_loader.idle();
  u_apb.busy = 1'b0;
  u_apb.idle();
  repeat (cycles) @(posedge clk);
endtask

task automatic reg_write_key(input int slot, input logic [79:0] key, input bit exp_err = 1'b0);
  logic [11:0] base;
  base = (slot == 0) ? REG_KEY0 : REG_KEY1;
  u_apb.write_expect(base, key[31:0], exp_err);
  u_apb.write_expect(base + 12'h4, key[63:32], exp_err);
  u_apb.write_expect(base + 12'h8, {16'(rng32()), key[79:64]}, exp_err);
endtask

task automatic reg_set_region_all(input int n, input logic [31:0] base, input logic [31:0] limit,
                                  input logic [3:0] attr, input logic [31:0] nonce);
  logic [11:0] offset;
  offset = REG_REGION + 12'(16 * n);
  u_apb.write_expect(offset, base & 32'hFFFF_F000, 1'b0);
  u_apb.write_expect(offset + 12'h4, limit & 32'hFFFF_F000, 1'b0);
  u_apb.write_expect(offset + 12'h8, {28'd0, attr}, 1'b0);
  u_apb.write_expect(offset + 12'hC, nonce, 1'b0);
  model.set_region(n, base[31:12], limit[31:12], attr[0], attr[1], attr[2], attr[3], nonce);
endtask

// every register but the dictionary at its reset value, CTRL aside
task automatic reg_check_reset_values(input logic [31:0] ctrl);
  u_apb.read_expect(REG_ID, REG_ID_VALUE, 1'b0);
  u_apb.read_expect(REG_BUILD, reg_build_value(), 1'b0);
  u_apb.read_expect(REG_CTRL, ctrl, 1'b0);
  u_apb.read_expect(REG_STATUS, 32'h0000_0003, 1'b0);
  u_apb.read_expect(REG_FAULT_ADDR, 32'd0, 1'b0);
  u_apb.read_expect(REG_FAULT_INFO, 32'd0, 1'b0);
  for (int n = 0; n < 16; n++) u_apb.read_expect(REG_REGION + 12'(4 * n), 32'd0, 1'b0);
  u_apb.read_expect(REG_CACHE_LOCK, 32'd0, 1'b0);
  u_apb.read_expect(REG_CACHE_INV, 32'd0, 1'b0);
  u_apb.read_expect(REG_CACHE_STATUS, 32'd0, 1'b0);
  u_apb.read_expect(REG_KEY_STATUS, 32'd0, 1'b0);
  u_apb.read_expect(REG_KEY_ZEROIZE, 32'd0, 1'b0);
  for (int w = 0; w < 3; w++) begin
    u_apb.read_expect(REG_KEY0 + 12'(4 * w), 32'd0, 1'b0);
    u_apb.read_expect(REG_KEY1 + 12'(4 * w), 32'd0, 1'b0);
  end
  check_ecc_reset();
endtask

// cache and key registers as the build has them, for the regs test
task automatic reg_unit_regs_quick();
  u_apb.write_expect(REG_CACHE_LOCK, 32'h3, 1'b0);
  u_apb.read_expect(REG_CACHE_LOCK, XIP_EN ? 32'h3 : 32'h0, 1'b0);
  u_apb.write_expect(REG_CACHE_LOCK, 32'h0, 1'b0);
  u_apb.read_expect(REG_CACHE_LOCK, 32'd0, 1'b0);
  u_apb.write_expect(REG_CACHE_INV, 32'h2, 1'b0);
  u_apb.read_expect(REG_CACHE_INV, 32'd0, 1'b0);
  u_apb.write_expect(REG_KEY0, 32'h1234_5678, 1'b0);
  u_apb.read_expect(REG_KEY0, 32'd0, 1'b0);
  u_apb.read_expect(REG_KEY_STATUS, 32'd0, 1'b0);
endtask

// key slots after a reset: empty and unlocked
task automatic reg_key_checks();
  logic [79:0] key;
  key = {16'(rng32()), rng32(), rng32()};
  if (!KEYSTREAM_EN) begin
    reg_write_key(0, key);
    reg_write_key(1, key);
    u_apb.write_expect(REG_KEY_ZEROIZE, 32'h3, 1'b0);
    u_apb.read_expect(REG_KEY_STATUS, 32'd0, 1'b0);
    for (int w = 0; w < 3; w++) u_apb.read_expect(REG_KEY0 + 12'(4 * w), 32'd0, 1'b0);
    return;
  end

  // words in any order, the last write of a word counts
  u_apb.write_expect(REG_KEY0 + 12'h4, key[63:32] ^ 32'h1, 1'b0);
  u_apb.read_expect(REG_KEY_STATUS, 32'd0, 1'b0);
  u_apb.write_expect(REG_KEY0 + 12'h4, key[63:32], 1'b0);
  u_apb.write_expect(REG_KEY0 + 12'h8, {16'hFFFF, key[79:64]}, 1'b0);
  u_apb.read_expect(REG_KEY_STATUS, 32'd0, 1'b0);
  u_apb.write_expect(REG_KEY0, key[31:0], 1'b0);
  u_apb.read_expect(REG_KEY_STATUS, 32'h0000_0001, 1'b0);
  for (int w = 0; w < 3; w++) u_apb.read_expect(REG_KEY0 + 12'(4 * w), 32'd0, 1'b0);

  // a loaded slot is locked
  for (int w = 0; w < 3; w++) u_apb.write_expect(REG_KEY0 + 12'(4 * w), rng32(), 1'b1);
  u_apb.read_expect(REG_KEY_STATUS, 32'h0000_0001, 1'b0);

  // zeroize of a partial slot clears its words and locks it
  u_apb.write_expect(REG_KEY1, key[31:0], 1'b0);
  u_apb.write_expect(REG_KEY1 + 12'h8, {16'd0, key[79:64]}, 1'b0);
  u_apb.read_expect(REG_KEY_STATUS, 32'h0000_0001, 1'b0);
  u_apb.write_expect(REG_KEY_ZEROIZE, 32'h2, 1'b0);
  u_apb.read_expect(REG_KEY_STATUS, 32'h0000_0021, 1'b0);
  u_apb.write_expect(REG_KEY1 + 12'h4, key[63:32], 1'b1);
  u_apb.read_expect(REG_KEY_STATUS, 32'h0000_0021, 1'b0);
  u_apb.write_expect(REG_KEY_ZEROIZE, 32'h2, 1'b0);
  u_apb.read_expect(REG_KEY_STATUS, 32'h0000_0021, 1'b0);
  u_apb.write_expect(REG_KEY_ZEROIZE, 32'h0, 1'b0);
  u_apb.read_expect(REG_KEY_STATUS, 32'h0000_0021, 1'b0);

  // zeroize of a loaded slot
  u_apb.write_expect(REG_KEY_ZEROIZE, 32'h1, 1'b0);
  u_apb.read_expect(REG_KEY_STATUS, 32'h0000_0030, 1'b0);
  u_apb.write_expect(REG_KEY0, key[31:0], 1'b1);
  u_apb.read_expect(REG_KEY_ZEROIZE, 32'd0, 1'b0);
  u_apb.read_expect(REG_KEY_STATUS, 32'h0000_0030, 1'b0);
endtask

// every register: reset values, access types and error cases

task automatic test_regs_access();
  logic [11:0] misaligned[$];
  logic [11:0] unmapped[$];
  logic [3:0]  strobes[$];
  logic [31:0] word;
  logic [31:0] dict_before;
  bit          slverr;
  bit          done;

  use_core_defaults();
  u_core.active = 1'b0;
  u_q.set_request(1'b0);
  reset_dut(8);
  new_model();
  reg_check_reset_values(REG_CTRL_RESET);
  check_apb("reset values");

  // read-only registers, also those of a removed unit
  u_apb.write_expect(REG_ID, 32'hFFFF_FFFF, 1'b1);
  u_apb.write_expect(REG_BUILD, 32'hFFFF_FFFF, 1'b1);
  u_apb.write_expect(REG_STATUS, 32'hFFFF_FFFF, 1'b1);
  u_apb.write_expect(REG_FAULT_ADDR, 32'hFFFF_FFFF, 1'b1);
  u_apb.write_expect(REG_CACHE_STATUS, 32'hFFFF_FFFF, 1'b1);
  u_apb.write_expect(REG_KEY_STATUS, 32'hFFFF_FFFF, 1'b1);
  reg_check_reset_values(REG_CTRL_RESET);
  check_apb("read-only registers");

  // offsets with bits 1:0 set, and unmapped offsets
  misaligned = '{12'h001, 12'h006, 12'h00B, 12'h015, 12'h022, 12'h062, 12'h071, 12'h083, 12'h401, 12'h7FE};
  unmapped = '{12'h018, 12'h01C, 12'h06C, 12'h07C, 12'h0A0, 12'h0F0,
               12'h200, 12'h3FC, 12'hC00, 12'hFFC};
  foreach (misaligned[i]) begin
    u_apb.read_expect(misaligned[i], 32'd0, 1'b1);
    u_apb.write_expect(misaligned[i], 32'hFFFF_FFFF, 1'b1);
  end
  foreach (unmapped[i]) begin
    u_apb.read_expect(unmapped[i], 32'd0, 1'b1);
    u_apb.write_expect(unmapped[i], 32'hFFFF_FFFF, 1'b1);
  end
  reg_check_reset_values(REG_CTRL_RESET);
  check_apb("misaligned and unmapped offsets");

  // partial strobes are refused and change nothing, also on the registers of a removed unit
  strobes = '{4'b0000, 4'b0001, 4'b0111, 4'b1000, 4'b1110};
  u_apb.read(REG_DICT + 12'h3FC, dict_before, slverr);
  foreach (strobes[i]) begin
    u_apb.write_expect(REG_CTRL, 32'h0000_0001, 1'b1, strobes[i]);
    u_apb.write_expect(REG_FAULT_INFO, 32'h8000_0000, 1'b1, strobes[i]);
    u_apb.write_expect(REG_REGION + 12'h8, 32'h0000_0003, 1'b1, strobes[i]);
    u_apb.write_expect(REG_CACHE_LOCK, 32'h3, 1'b1, strobes[i]);
    u_apb.write_expect(REG_CACHE_INV, 32'h2, 1'b1, strobes[i]);
    u_apb.write_expect(REG_KEY_ZEROIZE, 32'h3, 1'b1, strobes[i]);
    u_apb.write_expect(REG_KEY0 + 12'h8, 32'h0000_1234, 1'b1, strobes[i]);
    u_apb.write_expect(REG_DICT + 12'h3FC, ~dict_before, 1'b1, strobes[i]);
  end
  reg_check_reset_values(REG_CTRL_RESET);
  if (DECOMP_EN) u_apb.read_expect(REG_DICT + 12'h3FC, dict_before, 1'b0);

  // the refused KEY0_W2 did not count: two more words leave the slot empty
  if (KEYSTREAM_EN) begin
    u_apb.write_expect(REG_KEY0, 32'h1111_2222, 1'b0);
    u_apb.write_expect(REG_KEY0 + 12'h4, 32'h3333_4444, 1'b0);
    u_apb.read_expect(REG_KEY_STATUS, 32'd0, 1'b0);
  end
  check_apb("partial strobes");

  // CTRL and CACHE_LOCK
  u_apb.write_expect(REG_CTRL, 32'hFFFF_FFFF, 1'b0);
  u_apb.read_expect(REG_CTRL, 32'h0000_0007, 1'b0);
  u_apb.write_expect(REG_CTRL, 32'h0000_0000, 1'b0);
  u_apb.read_expect(REG_CTRL, 32'h0000_0000, 1'b0);
  u_apb.write_expect(REG_CTRL, 32'hFFFF_FFFA, 1'b0);
  u_apb.read_expect(REG_CTRL, 32'h0000_0002, 1'b0);
  u_apb.write_expect(REG_CTRL, REG_CTRL_RESET, 1'b0);
  for (int value = 0; value < 4; value++) begin
    u_apb.write_expect(REG_CACHE_LOCK, 32'hFFFF_FFFC | 32'(value), 1'b0);
    u_apb.read_expect(REG_CACHE_LOCK, XIP_EN ? 32'(value) : 32'd0, 1'b0);
  end
  u_apb.write_expect(REG_CACHE_LOCK, 32'd0, 1'b0);

  // ECC registers: INIT written as 0 here, because a 1 would zero the TCM
  u_apb.write_expect(REG_ECC_CTRL, 32'hFFFF_FFFB, 1'b0);
  u_apb.read_expect(REG_ECC_CTRL, 32'h0000_0F03, 1'b0);
  u_apb.write_expect(REG_ECC_CTRL, 32'h0000_0903, 1'b0);
  u_apb.write_expect(REG_ECC_STATUS, 32'hFFFF_FFFF, 1'b0);
  u_apb.read_expect(REG_ECC_STATUS, 32'd0, 1'b0, 32'h0000_000F);
  u_apb.write_expect(REG_ECC_CE_COUNT, 32'hFFFF_FFFF, 1'b0);
  u_apb.read_expect(REG_ECC_CE_COUNT, 32'd0, 1'b0);
  u_apb.write_expect(REG_ECC_UE_ADDR, 32'hFFFF_FFFF, 1'b1);
  u_apb.read_expect(REG_ECC_UE_ADDR, 32'd0, 1'b0);
  u_apb.write_expect(REG_ECC_INJECT, 32'hFFFF_FFFF, 1'b0);
  u_apb.read_expect(REG_ECC_INJECT, 32'h0000_FFFF, 1'b0);
  u_apb.write_expect(REG_ECC_INJECT, 32'd0, 1'b0);
  u_apb.write_expect(REG_IRQ_ENABLE, 32'hFFFF_FFFF, 1'b0);
  u_apb.read_expect(REG_IRQ_ENABLE, 32'h0000_001F, 1'b0);
  if (irq !== 1'b0) tb_fail("o_irq high with no ECC status bit set");
  u_apb.write_expect(REG_IRQ_ENABLE, 32'd0, 1'b0);
  foreach (strobes[i]) begin
    u_apb.write_expect(REG_ECC_CTRL, 32'h0000_0000, 1'b1, strobes[i]);
    u_apb.write_expect(REG_ECC_INJECT, 32'h0000_00FF, 1'b1, strobes[i]);
    u_apb.write_expect(REG_IRQ_ENABLE, 32'h0000_001F, 1'b1, strobes[i]);
  end
  check_ecc_reset();
  check_apb("ECC registers");

  // invalidates with nothing cached or in flight
  u_apb.write_expect(REG_CACHE_INV, 32'h8000_0001, 1'b0);
  u_apb.read_expect(REG_CACHE_INV, 32'd0, 1'b0);
  u_apb.read_expect(REG_CACHE_STATUS, 32'd0, 1'b0);
  u_apb.write_expect(REG_CACHE_INV, 32'h0000_0003, 1'b0);
  u_apb.read_expect(REG_CACHE_STATUS, 32'd0, 1'b0);
  check_apb("CTRL and cache registers");

  // FAULT_INFO with nothing to clear
  u_apb.write_expect(REG_FAULT_INFO, 32'hFFFF_FFFF, 1'b0);
  u_apb.read_expect(REG_FAULT_INFO, 32'd0, 1'b0);
  u_apb.read_expect(REG_FAULT_ADDR, 32'd0, 1'b0);

  // region fields and reserved bits, while stopped and held after reset
  for (int n = 0; n < 4; n++) begin
    for (int w = 0; w < 4; w++) u_apb.write_expect(REG_REGION + 12'(16 * n + 4 * w), 32'hFFFF_FFFF, 1'b0);
    u_apb.read_expect(REG_REGION + 12'(16 * n), 32'hFFFF_F000, 1'b0);
    u_apb.read_expect(REG_REGION + 12'(16 * n + 4), 32'hFFFF_F000, 1'b0);
    u_apb.read_expect(REG_REGION + 12'(16 * n + 8), 32'h0000_000F, 1'b0);
    u_apb.read_expect(REG_REGION + 12'(16 * n + 12), 32'hFFFF_FFFF, 1'b0);
  end

  // the dictionary, or zeros where it is removed
  for (int i = 0; i < 12; i++) begin
    int index;
    index = (i < 2) ? 255 * i : rng_range(0, 255);
    word = rng32();
    u_apb.write_expect(REG_DICT + 12'(4 * index), word, 1'b0);
    u_apb.read_expect(REG_DICT + 12'(4 * index), DECOMP_EN ? word : 32'd0, 1'b0);
  end
  check_apb("regions and dictionary");

  // keys, after a reset that empties the slots
  reg_reset_now(3);
  rst_n <= 1'b1;
  @(posedge clk);
  reg_key_checks();
  check_apb("keys");

  // Every register set away from its reset value, then a reset. The first transfer after it has
  // its setup phase in the first cycle with the reset high.
  u_apb.write_expect(REG_CTRL, 32'h0000_0001, 1'b0);
  u_apb.write_expect(REG_CACHE_LOCK, 32'h3, 1'b0);
  for (int n = 0; n < 16; n++) u_apb.write_expect(REG_REGION + 12'(4 * n), 32'hFFFF_FFFF, 1'b0);
  u_q.exit(done);
  if (!done) tb_fail("Q-Channel exit not acknowledged");
  reg_reset_now(rng_range(1, 4));
  rst_n <= 1'b1;
  u_apb.write_expect(REG_CTRL, 32'h0000_0003, 1'b0);
  reg_check_reset_values(32'h0000_0003);
  check_apb("reset, then CTRL written in the first cycle");

  // a key word in the first cycle, then the slot loads as usual
  u_apb.write_expect(REG_KEY_ZEROIZE, 32'h3, 1'b0);
  reg_reset_now(rng_range(1, 4));
  rst_n <= 1'b1;
  u_apb.write_expect(REG_KEY0 + 12'h8, 32'h0000_ABCD, 1'b0);
  u_apb.read_expect(REG_KEY_STATUS, 32'd0, 1'b0);
  u_apb.write_expect(REG_KEY0, 32'h0123_4567, 1'b0);
  u_apb.write_expect(REG_KEY0 + 12'h4, 32'h89AB_CDEF, 1'b0);
  u_apb.read_expect(REG_KEY_STATUS, KEYSTREAM_EN ? 32'h1 : 32'h0, 1'b0);
  u_apb.write_expect(REG_KEY_ZEROIZE, 32'h3, 1'b0);
  u_apb.read_expect(REG_KEY_STATUS, KEYSTREAM_EN ? 32'h30 : 32'h0, 1'b0);
  check_apb("key word in the first cycle");

  // words written before a reset do not count after it
  reg_reset_now(rng_range(1, 4));
  rst_n <= 1'b1;
  u_apb.write_expect(REG_KEY1, 32'h0246_8ACE, 1'b0);
  u_apb.write_expect(REG_KEY1 + 12'h4, 32'h1357_9BDF, 1'b0);
  reg_reset_now(rng_range(1, 4));
  rst_n <= 1'b1;
  u_apb.write_expect(REG_KEY1 + 12'h8, 32'h0000_5555, 1'b0);
  u_apb.read_expect(REG_KEY_STATUS, 32'd0, 1'b0);
  u_apb.write_expect(REG_KEY1, 32'h0246_8ACE, 1'b0);
  u_apb.read_expect(REG_KEY_STATUS, 32'd0, 1'b0);
  u_apb.write_expect(REG_KEY1 + 12'h4, 32'h1357_9BDF, 1'b0);
  u_apb.read_expect(REG_KEY_STATUS, KEYSTREAM_EN ? 32'h2 : 32'h0, 1'b0);
  check_apb("key words across a reset");
endtask

// FAULT_INFO: load, clear, and a clear that meets a fault

task automatic test_regs_fault_info();
  gen_cfg          cfg;
  bundle_desc      illegal;
  bundle_desc      jump;
  int unsigned     external;
  int              offset;
  int              log_start;
  int              found;
  longint unsigned write_cycle;
  longint signed   distance;
  int              same_cycle;
  int              fault_first;
  int              clear_first;
  logic [31:0]     info;

  // one illegal bundle, then a jump to an external address that no region covers
  external = TCM_BASE + 32'h0040_0000 + 2 * rng_range(0, 7);
  cfg = default_cfg();
  prog = new();
  prog.build_straight(cfg, TCM_BASE + 32'h300 + 2 * rng_range(0, 7), 80);
  jump = prog.bundles[50];
  jump.cmask[jump.slots - 1] = 1'b0;
  jump.ctrl = CTRL_JUMP;
  jump.hint = 1'b1;
  jump.target_index = -1;
  jump.target_addr = external;
  prog.place(prog.base);
  illegal = prog.bundles[20];
  illegal.raw_header_valid = 1'b1;
  illegal.raw_header = make_header(illegal.slots, illegal.cmask, CTRL_RSVD, WAIT_NONE, 1'b0, 2'd0, illegal.decode);
  prog.encode_all();

  use_core_defaults();
  u_core.fault_resume_next = 1'b1;
  u_core.resolve_max = 2;
  u_core.watchdog_limit = 2000;
  bring_up(prog, 1'b0, 1'b0);
  model.xip_built = XIP_EN;
  u_core.hold_addr <= illegal.addr;
  u_core.hold_en <= 1'b1;
  boot_at(prog.entry);
  reg_wait_presented(illegal.addr);
  u_apb.read_expect(REG_FAULT_INFO, 32'd0, 1'b0);
  u_apb.read_expect(REG_FAULT_ADDR, 32'd0, 1'b0);

  same_cycle = 0;
  fault_first = 0;
  clear_first = 0;
  for (int round = 0; round < 16; round++) begin
    // the region fault of the last lap, then a plain clear that keeps ADDR and CODE
    if (round > 0) begin
      u_apb.read_expect(REG_FAULT_INFO, 32'h8000_0003, 1'b0);
      u_apb.read_expect(REG_FAULT_ADDR, external, 1'b0);
      u_apb.write_expect(REG_FAULT_INFO, 32'h8000_0000, 1'b0);
      u_apb.read_expect(REG_FAULT_INFO, 32'h0000_0003, 1'b0);
      u_apb.write_expect(REG_FAULT_INFO, 32'h7FFF_FFFF, 1'b0);
      u_apb.read_expect(REG_FAULT_INFO, 32'h0000_0003, 1'b0);
      u_apb.read_expect(REG_FAULT_ADDR, external, 1'b0);
    end
    if (bundle_valid !== 1'b1 || bundle_addr !== illegal.addr) tb_fail("illegal bundle not held at the port");

    // The clearing write ends at the second rising edge after we start, and the held bundle is
    // delivered at the rising edge after its ready is released: offset -1, 0, +1 or +2 from it.
    offset = (round % 4) - 1;
    log_start = u_core.deliver_log.size();
    @(posedge clk);
    fork
      begin
        u_apb.write_expect(REG_FAULT_INFO, 32'h8000_0000, 1'b0);
        @(negedge clk);
        write_cycle = u_core.cycle;
      end
      begin
        repeat (2 + offset) @(negedge clk);
        u_core.hold_en = 1'b0;
      end
    join
    found = -1;
    for (int wait_cycles = 0; found < 0 && wait_cycles < 20; wait_cycles++) begin
      for (int i = log_start; i < u_core.deliver_log.size(); i++) begin
        if (u_core.deliver_log[i].addr == illegal.addr) found = i;
      end
      if (found < 0) @(posedge clk);
    end
    u_core.hold_en <= 1'b1;
    if (found < 0) tb_fail($sformatf("round %0d: illegal bundle not delivered after its release", round));
    distance = longint'(u_core.deliver_log[found].cycle) - longint'(write_cycle);
    if (distance == 0) same_cycle++;
    if (distance < 0) fault_first++;
    if (distance > 0) clear_first++;

    // the fault wins in the cycle of the clear
    info = {distance >= 0, 28'd0, 3'd5};
    u_apb.read_expect(REG_FAULT_INFO, info, 1'b0);
    u_apb.read_expect(REG_FAULT_ADDR, illegal.addr, 1'b0);
    check_apb($sformatf("round %0d, fault %0d cycles after the clear", round, distance));
    reg_wait_presented(illegal.addr);
  end
  stop_core();
  tb_measure("regs_fault_info_same_cycle", $sformatf("%0d", same_cycle));
  tb_measure("regs_fault_info_fault_first", $sformatf("%0d", fault_first));
  tb_measure("regs_fault_info_clear_first", $sformatf("%0d", clear_first));
  if (same_cycle == 0 || fault_first == 0 || clear_first == 0) tb_fail("the three orders were not all reached");
endtask

// returns after interrupts taken with nothing unresolved

// BTB replay

// Every trained resolve goes through the BTB's replacement rule, so we know which entries a
// return can find. Its lookup falls between the last redirect and its delivery, and is not seen at
// the ports, so an entry counts as gone when the replay lacked it at any point in that window.
// The program runs in dynamic mode from the TCM, far below the partial tag's reach, so no entry
// aliases and no front-end correction removes one.
localparam int REG_BTB_SETS = 64;

typedef struct {
  bit          valid;
  int unsigned exit_addr;
} reg_btb_way_t;

typedef struct {
  int unsigned exit_addr;
  logic [2:0]  ctrl;
  bit          predicted_taken;
} reg_btb_bundle_t;

typedef struct {
  longint unsigned cycle;
  int unsigned     exit_addr;
  bit              remove;
} reg_btb_training_t;

bit                reg_btb_replay_en;
longint unsigned   reg_btb_cycle;
reg_btb_way_t      reg_btb_ways[2][REG_BTB_SETS][2];
bit                reg_btb_victim[2][REG_BTB_SETS];
reg_btb_bundle_t   reg_btb_unresolved[$];
reg_btb_training_t reg_btb_trainings[$];
bit                reg_btb_gone[int unsigned];

function automatic bit reg_btb_same_entry(input int unsigned a, input int unsigned b);
  /* verilator no_inline_task */
  return a[22:1] == b[22:1];
endfunction

function automatic int reg_btb_find(input int unsigned exit_addr);
  for (int way = 0; way < 2; way++) begin
    if (reg_btb_ways[exit_addr[4]][exit_addr[10:5]][way].valid
        && reg_btb_same_entry(reg_btb_ways[exit_addr[4]][exit_addr[10:5]][way].exit_addr, exit_addr)) begin
      return way;
    end
  end
  return -1;
endfunction

function automatic void reg_btb_apply(input reg_btb_training_t training);
  int unsigned bank;
  int unsigned set;
  int          way;
  bank = training.exit_addr[4];
  set = training.exit_addr[10:5];
  way = reg_btb_find(training.exit_addr);

  if (training.remove) begin
    if (way >= 0) begin
      reg_btb_ways[bank][set][way].valid = 1'b0;
      reg_btb_gone[training.exit_addr] = 1'b1;
    end
    return;
  end

  // update, else the lowest invalid way, else the victim
  if (way < 0) begin
    if (!reg_btb_ways[bank][set][0].valid) way = 0;
    else if (!reg_btb_ways[bank][set][1].valid) way = 1;
    else way = reg_btb_victim[bank][set];
    if (reg_btb_ways[bank][set][way].valid) reg_btb_gone[reg_btb_ways[bank][set][way].exit_addr] = 1'b1;
  end
  reg_btb_ways[bank][set][way].valid = 1'b1;
  reg_btb_ways[bank][set][way].exit_addr = training.exit_addr;
  reg_btb_victim[bank][set] = (way == 0);
  if (!reg_btb_gone.exists(training.exit_addr)) reg_btb_gone[training.exit_addr] = 1'b0;
endfunction

function automatic bit reg_btb_entry_gone(input int unsigned exit_addr);
  if (reg_btb_gone.exists(exit_addr)) return reg_btb_gone[exit_addr];
  return reg_btb_find(exit_addr) < 0;
endfunction

// Sampled at the edge like the core model: the resolve first, then a redirect's drop, then a
// delivery, which a redirect in the same cycle cancels.
always @(posedge clk) begin
  reg_btb_bundle_t   head;
  reg_btb_training_t training;
  header_t           header;
  if (reg_btb_replay_en) begin
    reg_btb_cycle++;
    if (!rst_n) begin
      foreach (reg_btb_ways[bank, set, way]) reg_btb_ways[bank][set][way].valid = 1'b0;
      reg_btb_unresolved.delete();
      reg_btb_trainings.delete();
      reg_btb_gone.delete();
    end else begin
      if (exe_valid === 1'b1 && reg_btb_unresolved.size() != 0) begin
        head = reg_btb_unresolved.pop_front();
        training.cycle = reg_btb_cycle;
        training.exit_addr = head.exit_addr;
        training.remove = exe_taken !== 1'b1;
        if (exe_train === 1'b1 && head.ctrl inside {[CTRL_BRANCH : CTRL_INDIRECT]}
            && (!training.remove || (head.ctrl != CTRL_BRANCH && head.predicted_taken))) begin
          reg_btb_trainings.push_back(training);
        end
      end
      if (exe_redirect === 1'b1) begin
        reg_btb_unresolved.delete();
      end else if (bundle_valid === 1'b1 && bundle_ready === 1'b1) begin
        header = bundle_header;
        head.exit_addr = bundle_addr + 2 * bundle_len - 2;
        head.ctrl = (bundle_fault == 3'd0) ? header.ctrl : CTRL_NONE;
        head.predicted_taken = bundle_pred_next !== bundle_addr + 2 * bundle_len;
        reg_btb_unresolved.push_back(head);
      end

      // a lookup sees a training from the third cycle after its resolve
      while (reg_btb_trainings.size() != 0 && reg_btb_trainings[0].cycle + 2 <= reg_btb_cycle) begin
        reg_btb_apply(reg_btb_trainings.pop_front());
      end

      // the window of the next lookup starts after a redirect
      if (exe_redirect === 1'b1) begin
        foreach (reg_btb_gone[exit_addr]) reg_btb_gone[exit_addr] = reg_btb_find(exit_addr) < 0;
      end
    end
  end
end

// return monitor

bit          reg_return_monitor_en;
int unsigned reg_return_checked;
int unsigned reg_return_missed;
int unsigned reg_return_unpredicted;
int unsigned reg_return_not_excused;
int unsigned reg_return_seen[int unsigned];
string       reg_return_first_miss;
string       reg_return_first_not_excused;
int unsigned reg_return_after_fix;
bit          reg_call_return[int unsigned];

// A front-end correction restores only the pointer and the top entry of the return stack, so an
// entry below the top that the FTG overwrote while it ran ahead stays wrong until the next
// execute redirect copies the resolved stack back. The correction is an internal signal of the
// design, read here only to tell that case apart.
bit          reg_front_fixed;

// The netlist keeps no such name, and the gate-level run checks no returns.
`ifndef GSI_NETLIST
always @(posedge clk) begin
  if (!rst_n || exe_redirect === 1'b1) reg_front_fixed = 1'b0;
  else if (u_dut.fix_restart_valid === 1'b1) reg_front_fixed = 1'b1;
end
`endif

// Sampled at the falling edge before the edge that delivers, while the core model still holds the
// call stack from before the bundle.
always @(negedge clk) begin
  header_t     header;
  int unsigned expected;
  int unsigned depth;
  if (reg_return_monitor_en && rst_n && bundle_valid === 1'b1 && bundle_ready === 1'b1 && exe_redirect === 1'b0
      && !u_core.wrong_path && !u_core.after_fault && bundle_fault === 3'd0) begin
    header = bundle_header;
    depth = u_core.calls.size();
    if (header.ctrl == CTRL_RETURN && depth != 0 && depth <= RAS_DEPTH) begin
      expected = u_core.calls[depth - 1];
      if (reg_return_seen.exists(bundle_addr)) begin
        reg_return_checked++;
        if (bundle_pred_next === bundle_addr + 2 * bundle_len) begin
          // not predicted at all, which the replay must explain by a lost BTB entry
          if (reg_btb_entry_gone(bundle_addr + 2 * bundle_len - 2)) begin
            reg_return_unpredicted++;
          end else begin
            reg_return_not_excused++;
            if (reg_return_first_not_excused == "") begin
              reg_return_first_not_excused = $sformatf("return 0x%08h in cycle %0d", bundle_addr, u_core.cycle + 1);
            end
          end
        end else if (bundle_pred_next !== expected && reg_front_fixed
                     && reg_call_return.exists(bundle_pred_next)) begin
          // the address after a call that the FTG pushed while it ran ahead
          reg_return_after_fix++;
        end else if (bundle_pred_next !== expected) begin
          reg_return_missed++;
          if (reg_return_first_miss == "") begin
            reg_return_first_miss = $sformatf("return 0x%08h at depth %0d in cycle %0d predicted 0x%08h, returns to 0x%08h",
                                          bundle_addr, depth, u_core.cycle + 1, bundle_pred_next, expected);
          end
        end
      end
      reg_return_seen[bundle_addr] = 1;
    end
  end
end

task automatic reg_quiet_front_end();
  u_core.ready_percent = 0;
  repeat (rng_range(2, 14)) @(posedge clk);
  while (u_core.pending.size() != 0 || u_core.wrong_path) @(posedge clk);
endtask

task automatic test_interrupt_returns();
  gen_cfg      cfg;
  bundle_desc  b;
  int unsigned handler;
  int unsigned spin;
  int unsigned resume;
  int unsigned missed_before;
  int          interrupts;
  int          handled;
  int          back_to_back;
  int          missed_after_interrupt;
  bit          stall_only;

  // calls nest at most six deep in the program and one more in the handler, so every return
  // stays within the stack
  cfg = default_cfg();
  cfg.main_bundles = 150;
  cfg.functions = 6;
  cfg.function_bundles = 8;
  cfg.pct_call = 25;
  cfg.pct_branch = 0;
  cfg.pct_jump = 3;
  cfg.pct_indirect = 0;
  prog = new();
  prog.build(cfg, TCM_BASE + 32'h600 + 2 * rng_range(0, 7));

  // interrupt handler: a call to the last function, which calls nothing, then a jump to itself
  handler = (prog.limit + 32'h41) & ~32'h1;
  spin = handler;
  for (int i = 0; i < 7; i++) begin
    b = new();
    b.addr = spin;
    b.slots = rng_range(1, 4);
    b.decode = 2'(rng32());
    if (i == 3 || i == 6) b.cmask = 4'd0;
    if (i == 3) begin
      b.ctrl = CTRL_CALL;
      b.hint = 1'b1;
      b.target_index = prog.function_start[cfg.functions - 1];
    end
    if (i == 6) begin
      b.ctrl = CTRL_JUMP;
      b.hint = 1'b1;
      b.target_addr = spin;
    end
    prog.add_placed(b);
    if (i < 6) spin += 2 * b.len();
  end

  // return addresses of every call, for the returns mispredicted after a front-end correction
  reg_call_return.delete();
  foreach (prog.bundles[i]) begin
    if (prog.bundles[i].ctrl == CTRL_CALL) begin
      reg_call_return[prog.bundles[i].addr + 2 * prog.bundles[i].len()] = 1'b1;
    end
  end

  use_core_defaults();
  u_core.resolve_max = 3;
  reg_btb_replay_en = 1'b1;
  bring_up(prog);

  // every call and return trained first
  reg_return_monitor_en = 1'b1;
  run_until_checked(800);
  reg_return_checked = 0;
  reg_return_missed = 0;
  reg_return_after_fix = 0;
  reg_return_unpredicted = 0;
  reg_return_not_excused = 0;
  reg_return_first_miss = "";
  reg_return_first_not_excused = "";

  // Decode stalls, so the front end fills up with predicted blocks, and the core resolves every
  // bundle it has. The interrupt then resumes at the next architectural bundle, or runs the
  // handler first, which returns the same way. +STALL_ONLY keeps the stalls and leaves out the
  // interrupts, to compare.
  stall_only = $test$plusargs("STALL_ONLY");
  handled = 0;
  back_to_back = 0;
  missed_after_interrupt = 0;
  for (interrupts = 0; interrupts < 150; interrupts++) begin
    run_until_checked(u_core.checked + rng_range(2, 40));
    reg_quiet_front_end();
    resume = model.pc();
    missed_before = reg_return_missed;
    if (!stall_only && rng_chance(30)) begin
      handled++;
      u_core.redirect(handler);
      u_core.ready_percent = 100;
      wait_delivered(spin);
      reg_quiet_front_end();
    end
    if (!stall_only) u_core.redirect(resume);

    // sometimes a second interrupt before anything is delivered, while the front end holds blocks
    // that are not yet in the fetch buffer
    if (!stall_only && rng_chance(20)) begin
      back_to_back++;
      repeat (rng_range(0, 3)) @(posedge clk);
      u_core.redirect(resume);
    end
    u_core.ready_percent = rng_chance(70) ? 100 : rng_range(50, 99);
    run_until_checked(u_core.checked + 30);
    if (reg_return_missed != missed_before) missed_after_interrupt++;
  end
  run_until_checked(u_core.checked + 300);
  stop_core();
  reg_return_monitor_en = 1'b0;
  reg_btb_replay_en = 1'b0;

  tb_measure("interrupt_returns_interrupts", $sformatf("%0d", interrupts));
  tb_measure("interrupt_returns_through_handler", $sformatf("%0d", handled));
  tb_measure("interrupt_returns_back_to_back", $sformatf("%0d", back_to_back));
  tb_measure("interrupt_returns_returns_checked", $sformatf("%0d", reg_return_checked));
  tb_measure("interrupt_returns_returns_mispredicted", $sformatf("%0d", reg_return_missed));
  tb_measure("interrupt_returns_returns_mispredicted_after_a_correction", $sformatf("%0d",
                                                                                 reg_return_after_fix));
  tb_measure("interrupt_returns_returns_evicted_from_btb", $sformatf("%0d", reg_return_unpredicted));
  tb_measure("interrupt_returns_returns_not_predicted_with_btb_entry", $sformatf("%0d", reg_return_not_excused));
  tb_measure("interrupt_returns_interrupts_followed_by_a_miss", $sformatf("%0d", missed_after_interrupt));
  if (reg_return_checked < 200) tb_fail($sformatf("only %0d returns checked", reg_return_checked));
  if (reg_return_not_excused != 0) begin
    tb_fail($sformatf("%0d returns not predicted while the BTB replay holds their entry, first: %s",
                      reg_return_not_excused, reg_return_first_not_excused));
  end
  if (reg_return_missed != 0) begin
    tb_fail($sformatf("%0d returns mispredicted, first: %s", reg_return_missed, reg_return_first_miss));
  end
endtask

// reset in mid-traffic on every port, with register writes in flight

task automatic test_regs_reset();
  gen_cfg      cfg;
  bit          done;
  bit          slverr;
  logic [31:0] data;
  logic [63:0] write_data[$];
  logic [7:0]  write_strb[$];
  logic [63:0] read_data[$];
  logic [1:0]  write_resp;
  logic [1:0]  read_resp;
  int unsigned scratch;
  int unsigned faults_before;
  int          reset_cycles_wanted;

  cfg = default_cfg();
  cfg.main_bundles = 200;
  cfg.pct_wait = 0;
  cfg.pct_illegal = 2;
  prog = new();
  prog.build(cfg, TCM_BASE + 32'h200 + 2 * rng_range(0, 7));
  use_core_defaults();
  u_core.ready_percent = 70;
  u_core.resolve_max = 6;
  u_core.interrupt_permille = 2;
  u_core.fault_resume_next = 1'b1;
  bring_up(prog, 1'b0, 1'b0);
  reg_write_key(0, {16'(rng32()), rng32(), rng32()});
  u_apb.write_expect(REG_CACHE_LOCK, 32'h1, 1'b0);
  check_apb("setup");
  boot_at(prog.entry);
  run_until_checked(300);
  faults_before = u_core.faults;

  // register writes, loader bursts into the other bank and fetch, then a reset at a falling edge
  loader_shadow.delete();
  fork
    loader_traffic(BANK1, BANK1 + TCM_BANK_BYTES / 2 - 1, 1000, 30);
    forever begin
      case (rng_range(0, 4))
        0: u_apb.write(REG_CTRL, 32'(rng_range(0, 3)) << 1, slverr);
        1: u_apb.write(REG_FAULT_INFO, 32'h8000_0000, slverr);
        2: u_apb.write(REG_KEY1 + 12'(4 * rng_range(0, 2)), rng32(), slverr);
        3: u_apb.write(REG_CACHE_LOCK, 32'(rng_range(0, 3)), slverr);
        default: u_apb.read(REG_STATUS, data, slverr);
      endcase
    end
  join_none
  repeat (rng_range(50, 400)) @(posedge clk);
  @(negedge clk);
  reset_check_first = 1'b1;
  rst_n = 1'b0;
  disable fork;
  reset_cycles_wanted = rng_range(1, 5);
  $display("regs_reset: reset from cycle %0d for %0d cycles", u_core.cycle + 1, reset_cycles_wanted);
  u_core.watchdog_en = 1'b0;
  u_core.active = 1'b0;
  u_q.o_qreq_n = 1'b0;
  u_loader.idle();
  u_apb.busy = 1'b0;
  u_apb.idle();
  repeat (reset_cycles_wanted) @(posedge clk);

  // a register write and a loader write in the first cycle after the reset
  rst_n <= 1'b1;
  scratch = BANK1 + TCM_BANK_BYTES / 2 + 8 * rng_range(0, 64);
  write_data.delete();
  write_strb.delete();
  write_data.push_back({rng32(), rng32()});
  write_strb.push_back(8'hFF);
  fork
    u_apb.write_expect(REG_CTRL, 32'h0000_0002, 1'b0);
    u_loader.write_burst(scratch, 1'b0, write_data, write_strb, write_resp);
  join
  if (write_resp != 2'b00) tb_fail("loader write in the first cycle after reset failed");
  reg_check_reset_values(32'h0000_0002);
  check_apb("registers after the reset");
  tb_measure("regs_reset_faults_before_reset", $sformatf("%0d", u_core.faults));

  // nothing fetched before the first redirect
  repeat (20) begin
    @(posedge clk);
    if (bundle_valid !== 1'b0) tb_fail("bundle presented after reset before any redirect");
  end

  // key slots unlocked again
  reg_write_key(0, {16'(rng32()), rng32(), rng32()});
  u_apb.read_expect(REG_KEY_STATUS, KEYSTREAM_EN ? 32'h1 : 32'h0, 1'b0);
  check_apb("keys after the reset");

  // The dictionary keeps its words, and the TCM is zero after its initialization, so the same
  // program is loaded again and runs again.
  model.ecc_reset();
  load_program(prog);
  u_q.exit(done);
  if (!done) tb_fail("Q-Channel exit not acknowledged");
  u_core.calls.delete();
  model.clear_stacks();
  boot_at(prog.entry);
  run_until_checked(u_core.checked + 400);
  stop_core();
  u_loader.read_burst(scratch, 1, 1'b0, read_data, read_resp);
  if (read_resp != 2'b00 || read_data[0] !== write_data[0]) tb_fail("loader write in the first cycle after reset lost");
  tb_measure("regs_reset_bundles", $sformatf("%0d", u_core.checked));
endtask

// CTRL.STATIC_ALL switched while parked

task automatic reg_wait_parked(input int unsigned limit);
  logic [31:0] status;
  bit          slverr;
  for (int n = 0; n < int'(limit); n++) begin
    u_apb.read(REG_STATUS, status, slverr);
    if (status[2]) return;
  end
  tb_fail("front end never parked");
endtask

// Parks on the next wait bundle with nothing unresolved: no wake, interrupt or redirect follows.
task automatic reg_park_quietly();
  logic [31:0] status;
  bit          slverr;
  u_core.auto_wake = 1'b0;
  u_core.wake_at.delete();
  u_core.spurious_wake_permille = 0;
  u_core.interrupt_permille = 0;
  u_core.again_permille = 0;
  u_core.completed_redirect_permille = 0;
  for (int tries = 0; tries < 50; tries++) begin
    reg_wait_parked(4000);
    u_core.drain();
    u_apb.read(REG_STATUS, status, slverr);
    if (status[2]) return;
  end
  tb_fail("could not park with nothing unresolved");
endtask

task automatic test_regs_ctrl();
  gen_cfg          cfg;
  bit              static_all;
  int unsigned     checked_at;
  int unsigned     missed_at;
  int unsigned     bundles[2];
  int unsigned     missed[2];
  int              switches;

  // unhinted jumps and calls: static mode predicts each of them not taken, dynamic mode from the BTB
  cfg = default_cfg();
  cfg.main_bundles = 240;
  cfg.functions = 3;
  cfg.pct_wait = 0;
  cfg.pct_jump = 8;
  cfg.pct_call = 6;
  prog = new();
  prog.build(cfg, TCM_BASE + 32'h500 + 2 * rng_range(0, 7));
  foreach (prog.bundles[i]) begin
    if (prog.bundles[i].ctrl == CTRL_JUMP || prog.bundles[i].ctrl == CTRL_CALL) prog.bundles[i].hint = 1'b0;
  end
  // every lap starts with a sleep bundle
  prog.bundles[0].ctrl = CTRL_NONE;
  prog.bundles[0].hint = 1'b0;
  prog.bundles[0].wait_kind = WAIT_SLEEP;
  prog.encode_all();

  use_core_defaults();
  u_core.auto_wake = 1'b0;
  u_core.watchdog_limit = 4000;
  bring_up(prog);
  static_all = 1'b0;
  bundles = '{0, 0};
  missed = '{0, 0};
  checked_at = 0;
  missed_at = 0;
  switches = 0;
  while (switches < 8 && u_core.checked < 20000) begin
    reg_wait_parked(2000);
    if (u_core.checked - checked_at >= 300) begin
      bundles[static_all] += u_core.checked - checked_at;
      missed[static_all] += u_core.mispredicts - missed_at;
      checked_at = u_core.checked;
      missed_at = u_core.mispredicts;
      static_all = !static_all;
      set_static_all(static_all);
      switches++;
    end
    u_core.pulse_wake();
    repeat (4) @(posedge clk);
  end
  stop_core();
  check_apb("CTRL writes");
  tb_measure("regs_ctrl_switches", $sformatf("%0d", switches));
  tb_measure("regs_ctrl_dynamic_bundles", $sformatf("%0d", bundles[0]));
  tb_measure("regs_ctrl_dynamic_mispredicts", $sformatf("%0d", missed[0]));
  tb_measure("regs_ctrl_static_bundles", $sformatf("%0d", bundles[1]));
  tb_measure("regs_ctrl_static_mispredicts", $sformatf("%0d", missed[1]));
  if (switches < 8) tb_fail($sformatf("only %0d mode switches", switches));
  if (missed[1] * bundles[0] <= missed[0] * bundles[1]) begin
    tb_fail("static mode mispredicted no more often than dynamic mode");
  end
endtask

// external reads seen on the master

int unsigned reg_ar_ids[4];
int unsigned reg_ar_lines[int unsigned];
int unsigned reg_ar_total;

always @(posedge clk) begin
  if (rst_n && m_arvalid === 1'b1 && m_arready === 1'b1) begin
    reg_ar_ids[m_arid]++;
    reg_ar_total++;
    if (reg_ar_lines.exists({m_araddr[31:5], 5'd0})) reg_ar_lines[{m_araddr[31:5], 5'd0}]++;
    else reg_ar_lines[{m_araddr[31:5], 5'd0}] = 1;
  end
end

function automatic void reg_clear_reads();
  reg_ar_ids = '{0, 0, 0, 0};
  reg_ar_lines.delete();
  reg_ar_total = 0;
endfunction

// code image into the external memory, encrypted as the model's regions and keys say
task automatic reg_load_external(input code_image p, input int unsigned first, input int unsigned last);
  logic [7:0] plain;
  for (int unsigned a = first; a <= last; a++) begin
    plain = p.image.exists(a) ? p.image[a] : 8'h00;
    model.write_plain_byte(a, plain);
    u_xmem.write_byte(a, model.read_byte(a));
  end
endtask

// reset, regions and keys while stopped and held, then leave the stopped state
task automatic reg_ext_bring_up(input code_image p, input logic [31:0] ctrl);
  bit done;
  u_core.active = 1'b0;
  u_core.watchdog_en = 1'b0;
  u_q.set_request(1'b0);
  reset_dut(8);
  new_model();
  model.xip_built = XIP_EN;
  xip_traffic_expected = XIP_EN;
  u_core.prog = p;
  u_core.fault_target = p.entry;
  write_dictionary(p);
  u_apb.write_expect(REG_CTRL, ctrl, 1'b0);
  reg_set_region_all(0, REG_EXT_CODE, REG_EXT_CODE + 32'h1FFF, 4'b0001, 32'd0);
  reg_load_external(p, REG_EXT_CODE, REG_EXT_CODE + 32'h1FFF);
  check_apb("configuration");
  u_q.exit(done);
  if (!done) tb_fail("Q-Channel exit not acknowledged");
  reg_clear_reads();
endtask

// reads between two bundle counts
task automatic reg_reads_over(input int unsigned bundles, output int unsigned reads, output int unsigned lines);
  reg_clear_reads();
  run_until_checked(u_core.checked + bundles);
  reads = reg_ar_total;
  lines = reg_ar_lines.size();
endtask

// lines of the code read since the last clear
function automatic int unsigned reg_code_lines_read(input code_image p);
  int unsigned count;
  count = 0;
  for (int unsigned line = p.base & ~32'h1F; line < p.limit; line += 32) count += reg_ar_lines.exists(line);
  return count;
endfunction

// CACHE_LOCK, CACHE_INV, CACHE_STATUS and CTRL.PREFETCH_EN on code in the external window. Fetch
// can read a line or two past the closing jump before it is predicted, so the checks count the
// code's own lines.

task automatic test_regs_cache();
  gen_cfg      cfg;
  int          lap;
  int unsigned code_lines;
  int unsigned reads;
  int unsigned lines;
  int unsigned line;
  logic [31:0] status;
  bit          slverr;
  bit          busy_seen;

  if (!XIP_EN) tb_fail("regs_cache needs the external path");
  cfg = default_cfg();
  prog = new();
  lap = 60;
  prog.build_straight(cfg, REG_EXT_CODE + 2 * rng_range(0, 7), lap);
  code_lines = ((prog.limit - 1) >> 5) - (prog.base >> 5) + 1;
  use_core_defaults();
  u_core.watchdog_limit = 2000;
  reg_ext_bring_up(prog, 32'h0000_0004);
  boot_at(prog.entry);

  // prefetch off: the first lap reads every line once, the next laps hit
  reg_reads_over(2 * lap, reads, lines);
  tb_measure("regs_cache_code_lines", $sformatf("%0d", code_lines));
  tb_measure("regs_cache_first_laps_lines", $sformatf("%0d", lines));
  if (reg_code_lines_read(prog) != code_lines) begin
    tb_fail($sformatf("first two laps read %0d of the %0d code lines", reg_code_lines_read(prog), code_lines));
  end
  if (reg_ar_ids[2] + reg_ar_ids[3] != 0) tb_fail("prefetch read with CTRL.PREFETCH_EN clear");
  reg_reads_over(2 * lap, reads, lines);
  if (reads != 0) tb_fail($sformatf("%0d reads once every line was cached", reads));

  // invalidate one line
  line = (prog.base & ~32'h1F) + 32 * rng_range(1, int'(code_lines) - 2);
  u_apb.write_expect(REG_CACHE_INV, line | 32'h1, 1'b0);
  reg_reads_over(2 * lap, reads, lines);
  if (reads != 1 || !reg_ar_lines.exists(line)) begin
    tb_fail($sformatf("after invalidating line 0x%08h: %0d reads of %0d lines", line, reads, lines));
  end

  // invalidate all, which wins over the line bit
  u_apb.write_expect(REG_CACHE_INV, (line + 32'h20) | 32'h3, 1'b0);
  reg_reads_over(2 * lap, reads, lines);
  if (reg_code_lines_read(prog) != code_lines) begin
    tb_fail($sformatf("after invalidate all: %0d of the %0d code lines read", reg_code_lines_read(prog), code_lines));
  end
  reg_reads_over(2 * lap, reads, lines);
  if (reads != 0) tb_fail($sformatf("%0d reads after the lines were cached again", reads));

  // both ways locked: nothing is installed, so every lap reads again
  u_apb.write_expect(REG_CACHE_LOCK, 32'h3, 1'b0);
  u_apb.write_expect(REG_CACHE_INV, 32'h2, 1'b0);
  reg_reads_over(lap, reads, lines);
  reg_reads_over(2 * lap, reads, lines);
  tb_measure("regs_cache_locked_reads_two_laps", $sformatf("%0d", reads));
  if (reg_code_lines_read(prog) != code_lines) begin
    tb_fail($sformatf("with both ways locked, %0d of the %0d code lines read again", reg_code_lines_read(prog), code_lines));
  end

  // way 1 alone locked: lines go to way 0 and stay
  u_apb.write_expect(REG_CACHE_LOCK, 32'h2, 1'b0);
  reg_reads_over(2 * lap, reads, lines);
  reg_reads_over(2 * lap, reads, lines);
  if (reads != 0) tb_fail($sformatf("%0d reads with way 0 free", reads));
  u_apb.write_expect(REG_CACHE_LOCK, 32'h0, 1'b0);

  // prefetch on: prefetch IDs are used after an invalidate
  u_apb.write_expect(REG_CTRL, 32'h0000_0006, 1'b0);
  u_apb.write_expect(REG_CACHE_INV, 32'h2, 1'b0);
  reg_reads_over(2 * lap, reads, lines);
  tb_measure("regs_cache_prefetch_reads", $sformatf("%0d", reg_ar_ids[2] + reg_ar_ids[3]));
  if (reg_ar_ids[2] + reg_ar_ids[3] == 0) tb_fail("no prefetch read with CTRL.PREFETCH_EN set");

  // INV_BUSY while a covered fill is in flight. A new miss to the line may read it again while the
  // covered read is still out, so the memory model must allow two reads of one line.
  u_xmem.unique_line_check = 1'b0;
  u_xmem.latency_min = 40;
  u_xmem.latency_max = 40;
  u_apb.write_expect(REG_CTRL, 32'h0000_0004, 1'b0);
  u_apb.write_expect(REG_CACHE_INV, 32'h2, 1'b0);
  reg_clear_reads();
  while (reg_ar_total == 0) @(posedge clk);
  u_apb.write_expect(REG_CACHE_INV, 32'h2, 1'b0);
  busy_seen = 1'b0;
  for (int n = 0; n < 100; n++) begin
    u_apb.read(REG_CACHE_STATUS, status, slverr);
    if (status[0]) busy_seen = 1'b1;
    else if (busy_seen) break;
  end
  if (!busy_seen) tb_fail("CACHE_STATUS.INV_BUSY never set with a fill in flight");
  if (status[0]) tb_fail("CACHE_STATUS.INV_BUSY still set after the fills completed");
  u_xmem.latency_min = 8;
  u_xmem.latency_max = 8;
  run_until_checked(u_core.checked + lap);
  stop_core();
  check_apb("cache registers");
endtask

// faults of the features a build removes

task automatic test_build_faults();
  gen_cfg      cfg;
  code_image   p;
  int          starts[4];
  int unsigned ext_plain;
  int unsigned ext_enc;
  int unsigned ext_none;
  logic [79:0] key;
  logic [31:0] nonce;
  bundle_desc  b;
  int          n;
  int unsigned last;
  logic [2:0]  code;

  // four cases in the TCM, each ending in a jump to the next: a compressed slot, a jump into a plain
  // external region, a jump into an encrypted one and a jump outside every region
  ext_plain = REG_EXT_CODE + 2 * rng_range(0, 7);
  ext_enc = REG_EXT_CODE + 32'h1000 + 2 * rng_range(0, 7);
  ext_none = REG_EXT_CODE + 32'h3000 + 2 * rng_range(0, 7);
  key = {16'(rng32()), rng32(), rng32()};
  nonce = rng32();
  cfg = default_cfg();
  cfg.pct_compress = 0;
  p = new();
  p.build_straight(cfg, TCM_BASE + 32'h400 + 2 * rng_range(0, 7), 40);
  for (int c = 0; c < 4; c++) starts[c] = 10 * c;
  foreach (p.bundles[i]) p.bundles[i].cmask = 4'd0;
  b = p.bundles[3];
  b.slots = 3;
  b.cmask = 4'b0010;
  for (int c = 0; c < 4; c++) begin
    b = p.bundles[starts[c] + 9];
    b.ctrl = CTRL_JUMP;
    b.hint = 1'b1;
    b.target_index = -1;
    case (c)
      0: b.target_index = starts[1];
      1: b.target_addr = ext_plain;
      2: b.target_addr = ext_enc;
      default: b.target_addr = ext_none;
    endcase
  end
  p.place(p.base);

  // external code, each piece ending in a jump back to the next case
  for (int piece = 0; piece < 2; piece++) begin
    int unsigned addr;
    addr = piece ? ext_enc : ext_plain;
    for (int i = 0; i < 8; i++) begin
      b = new();
      b.addr = addr;
      b.slots = rng_range(1, 4);
      b.decode = 2'(rng32());
      if (i == 7) begin
        b.ctrl = CTRL_JUMP;
        b.hint = 1'b1;
        b.target_addr = p.bundles[starts[piece ? 3 : 2]].addr;
      end
      p.add_placed(b);
      addr += 2 * b.len();
    end
  end
  prog = p;

  use_core_defaults();
  u_core.resolve_max = 2;
  u_core.watchdog_limit = 2000;
  u_core.active = 1'b0;
  u_core.watchdog_en = 1'b0;
  u_q.set_request(1'b0);
  reset_dut(8);
  new_model();
  model.xip_built = XIP_EN;
  xip_traffic_expected = XIP_EN;
  u_core.prog = p;
  load_program(p);
  write_dictionary(p);
  reg_write_key(0, key);
  if (KEYSTREAM_EN) model.set_key(0, key);
  reg_set_region_all(0, ext_plain, ext_plain, 4'b0001, rng32());
  reg_set_region_all(1, ext_enc, ext_enc, 4'b0101, nonce);
  reg_load_external(p, ext_plain & ~32'hFFF, (ext_plain & ~32'hFFF) + 32'h1FFF);
  check_apb("configuration");
  begin
    bit done;
    u_q.exit(done);
    if (!done) tb_fail("Q-Channel exit not acknowledged");
  end

  // where the core goes after each fault, lap after lap
  u_core.fault_resume_next = 1'b0;
  for (int lap = 0; lap < 30; lap++) begin
    if (!DECOMP_EN) u_core.fault_targets.push_back(p.bundles[4].addr);
    if (!XIP_EN) u_core.fault_targets.push_back(p.bundles[starts[2]].addr);
    if (!XIP_EN || !KEYSTREAM_EN) u_core.fault_targets.push_back(p.bundles[starts[3]].addr);
    u_core.fault_targets.push_back(p.bundles[starts[0]].addr);
  end
  boot_at(p.bundles[starts[0]].addr);
  run_until_checked(400);
  stop_core();
  n = u_core.faults;
  tb_measure("build_faults_faults", $sformatf("%0d", n));
  tb_measure("build_faults_external_reads", $sformatf("%0d", reg_ar_total));

  // the fault registers hold the last fault delivered
  last = u_core.fault_log[u_core.fault_log.size() - 1].addr;
  code = 3'd3;
  if (last == p.bundles[3].addr) code = 3'd5;
  if (last == ext_enc && XIP_EN) code = 3'd2;
  u_apb.read_expect(REG_FAULT_ADDR, last, 1'b0);
  u_apb.read_expect(REG_FAULT_INFO, {1'b1, 28'd0, code}, 1'b0);
  check_apb("fault registers");
endtask

// bundles that straddle a page boundary between static and dynamic mode

// A static-mode ring whose closing hinted jump starts in a static page and ends in the dynamic page
// after it, so the timing model keeps every bundle in scope.
task automatic reg_static_boundary_phase(input string label, input int ready_percent, input int interrupt_permille,
                                     input int bundles);
  gen_cfg      cfg;
  int unsigned page;
  int unsigned offset;
  int          last;
  bundle_desc  jump;
  bit          done;

  cfg = default_cfg();
  cfg.main_bundles = 160;
  cfg.functions = 0;
  cfg.pct_wait = 2;
  cfg.pct_indirect = 2;
  cfg.pct_illegal = (interrupt_permille != 0) ? 1 : 0;
  prog = new();
  page = TCM_BASE + 32'h1000;
  prog.build(cfg, page);
  last = cfg.main_bundles - 1;
  jump = prog.bundles[last];
  offset = jump.addr - prog.base;
  prog.place(page + 32'h1000 - 2 * rng_range(1, jump.len() - 1) - offset);
  if (jump.addr >= page + 32'h1000 || jump.addr + 2 * jump.len() <= page + 32'h1000) begin
    tb_fail("closing jump does not straddle the page boundary");
  end

  use_core_defaults();
  u_core.ready_percent = ready_percent;
  u_core.resolve_max = (ready_percent < 100) ? 6 : 2;
  u_core.interrupt_permille = interrupt_permille;
  u_core.wake_max = 6;
  if (interrupt_permille != 0) begin
    u_core.fault_resume_next = 1'b1;
    u_core.again_permille = 4;
    u_core.completed_redirect_permille = 4;
    u_core.interrupt_anywhere_percent = 30;
    u_core.spurious_wake_permille = 2;
  end
  // The ring first runs in dynamic mode, which trains the BTB on the straddling jump, and parks on
  // a sleep bundle at its start. The page then turns static, and a redirect starts the timed run.
  prog.bundles[0].ctrl = CTRL_NONE;
  prog.bundles[0].hint = 1'b0;
  prog.bundles[0].raw_header_valid = 1'b0;
  prog.bundles[0].wait_kind = WAIT_SLEEP;
  prog.encode_all();
  bring_up(prog, 1'b0, 1'b0);
  boot_at(prog.entry);
  run_until_checked(3 * cfg.main_bundles);
  reg_park_quietly();
  stop_core();
  u_q.request(done);
  write_region(rng_range(0, 3), page, page, 1'b1, 1'b1);
  check_apb("static region");
  u_q.exit(done);
  if (!done) tb_fail("Q-Channel exit not acknowledged");
  u_core.auto_wake = 1'b1;
  u_core.interrupt_permille = interrupt_permille;
  if (interrupt_permille != 0) begin
    u_core.again_permille = 4;
    u_core.completed_redirect_permille = 4;
    u_core.spurious_wake_permille = 2;
  end
  timing = new(model);
  timing.start_parked();
  u_core.timing = timing;
  u_core.clear_logs();
  u_core.clear_counts();
  u_core.calls.delete();

  // The drain's last redirect can leave a bundle presented and never delivered while the sleep
  // bundle behind it parks, so the timed run starts with the boot redirect. The front end is
  // still parked then, so a wake in the redirect cycle releases that park and is not latched.
  @(negedge clk);
  u_core.timing_from_redirect = 1'b1;
  u_core.timing_check = 1'b1;
  boot_at(prog.entry);
  run_until_checked(bundles);
  stop_core();
  repeat (4) @(posedge clk);
  u_core.timing_check = 1'b0;
  tb_measure($sformatf("static_timing_%s_bundles", label), $sformatf("%0d", u_core.checked));
  tb_measure($sformatf("static_timing_%s_straddling_jump", label), $sformatf("0x%08h", jump.addr));
  tb_measure($sformatf("static_timing_%s_straddling_jumps_delivered", label),
             $sformatf("%0d", reg_delivered_count(jump.addr)));
endtask

function automatic int reg_delivered_count(input int unsigned addr);
  int count;
  count = 0;
  foreach (u_core.deliver_log[i]) if (u_core.deliver_log[i].addr == addr) count++;
  return count;
endfunction

// straddling branches on the architectural path: how often each was predicted taken
bit          reg_straddle_monitor_en;
int unsigned reg_straddle_target[int unsigned];
int unsigned reg_straddle_seen[int unsigned];
int unsigned reg_straddle_hits[int unsigned];

always @(negedge clk) begin
  if (reg_straddle_monitor_en && rst_n && bundle_valid === 1'b1 && bundle_ready === 1'b1 && exe_redirect === 1'b0
      && !u_core.wrong_path && !u_core.after_fault && bundle_fault === 3'd0
      && reg_straddle_target.exists(bundle_addr)) begin
    if (reg_straddle_seen.exists(bundle_addr)) begin
      reg_straddle_seen[bundle_addr]++;
      if (bundle_pred_next === reg_straddle_target[bundle_addr]) reg_straddle_hits[bundle_addr]++;
    end else begin
      reg_straddle_seen[bundle_addr] = 0;
      reg_straddle_hits[bundle_addr] = 0;
    end
  end
end

// Makes the bundle that holds the last parcel before a page boundary an unhinted forward branch,
// always taken, that crosses the boundary, resizing bundles at or after it until one does. Predecode
// corrects no branch, so only the BTB can predict it taken.
function automatic int reg_make_straddler(input code_image p, input int unsigned boundary);
  int         j;
  bundle_desc b;
  for (int attempt = 0; attempt < 8; attempt++) begin
    j = -1;
    foreach (p.bundles[i]) begin
      if (i < p.main_count - 8 && p.bundles[i].addr < boundary && p.bundles[i].addr + 2 * p.bundles[i].len() > boundary - 2) j = i;
    end
    if (j < 0) return -1;
    b = p.bundles[j];
    if (b.ctrl != CTRL_BRANCH || b.hint || b.behaviour != BEH_ALWAYS) begin
      b.ctrl = CTRL_BRANCH;
      b.behaviour = BEH_ALWAYS;
      b.hint = 1'b0;
      b.wait_kind = WAIT_NONE;
      b.raw_header_valid = 1'b0;
      b.cmask[b.slots - 1] = 1'b0;
      b.target_index = j + rng_range(2, 6);
      p.place(p.base);
    end
    if (b.addr + 2 * b.len() > boundary) begin
      // transfers just before it land on it instead of jumping over it
      for (int i = (j > 24) ? j - 24 : 0; i < j; i++) begin
        if (p.bundles[i].target_index > j) p.bundles[i].target_index = j;
        if (p.bundles[i].alt_index > j) p.bundles[i].alt_index = j;
      end
      p.encode_all();
      return j;
    end

    // it ends exactly at the boundary: grow it, or shrink it and try the next bundle
    if (b.slots < 4) begin
      b.slots++;
      b.cmask[b.slots - 1] = 1'b0;
    end else if (p.bundles[j].cmask[0] == 1'b0 && DECOMP_EN) begin
      b.cmask[0] = 1'b1;
    end else begin
      b.slots--;
      b.ctrl = CTRL_NONE;
      b.cmask[b.slots - 1] = 1'b0;
    end
    p.place(p.base);
  end
  return -1;
endfunction

// Code over three pages, dynamic, static and dynamic, with an unhinted taken branch across each of
// the two boundaries. It first runs with every page dynamic, so the BTB knows both branches, and
// parks. Then the middle page turns static. The static branch must be predicted not taken (the core
// model checks it), and the dynamic one taken from the BTB. Few transfers keep the BTB free of
// evictions. +BOUNDARY_ALL_DYNAMIC leaves every page dynamic, to compare.
task automatic reg_dynamic_boundary_phase();
  gen_cfg      cfg;
  int unsigned static_page;
  int          index;
  int          seen;
  int          hits;
  bit          done;
  string       report;

  cfg = default_cfg();
  cfg.main_bundles = 620;
  cfg.functions = 3;
  cfg.pct_branch = 4;
  cfg.pct_jump = 2;
  cfg.pct_call = 3;
  cfg.pct_indirect = 1;
  cfg.pct_wait = 1;
  prog = new();
  static_page = TCM_BASE + 32'h1000;
  prog.build(cfg, static_page - 32'h0600 + 2 * rng_range(0, 7));
  reg_straddle_target.delete();
  for (int k = 0; k < 2; k++) begin
    index = reg_make_straddler(prog, static_page + 32'h1000 * k);
    if (index < 0) tb_fail($sformatf("no bundle made to straddle boundary %0d", k));
  end
  for (int k = 0; k < 2; k++) begin
    foreach (prog.bundles[i]) begin
      if (prog.bundles[i].addr < static_page + 32'h1000 * k && prog.bundles[i].addr + 2 * prog.bundles[i].len() > static_page + 32'h1000 * k) begin
        reg_straddle_target[prog.bundles[i].addr] = prog.target_of(prog.bundles[i]);
      end
    end
  end
  if (reg_straddle_target.size() != 2) tb_fail($sformatf("%0d straddling bundles, not 2", reg_straddle_target.size()));
  if (prog.limit + 512 > TCM_BASE + TCM_BYTES) tb_fail("boundary program does not fit the TCM");
  prog.bundles[0].ctrl = CTRL_NONE;
  prog.bundles[0].hint = 1'b0;
  prog.bundles[0].raw_header_valid = 1'b0;
  prog.bundles[0].wait_kind = WAIT_SLEEP;
  prog.encode_all();

  use_core_defaults();
  u_core.ready_percent = rng_chance(20) ? rng_range(5, 30) : rng_range(40, 100);
  u_core.resolve_max = rng_range(2, 12);
  u_core.wake_max = 20;
  u_core.fault_resume_next = 1'b1;
  u_core.interrupt_anywhere_percent = 30;
  bring_up(prog, 1'b0, 1'b0);
  boot_at(prog.entry);
  run_until_checked(2000);
  reg_park_quietly();
  u_q.request(done);
  if (!$test$plusargs("BOUNDARY_ALL_DYNAMIC")) write_region(1, static_page, static_page, 1'b1, 1'b1);
  check_apb("boundary region");
  u_q.exit(done);
  if (!done) tb_fail("Q-Channel exit not acknowledged");
  reg_straddle_seen.delete();
  reg_straddle_hits.delete();
  reg_straddle_monitor_en = 1'b1;
  u_core.auto_wake = 1'b1;
  u_core.interrupt_permille = 3;
  u_core.again_permille = 6;
  u_core.completed_redirect_permille = 6;
  u_core.pulse_wake();
  run_until_checked(u_core.checked + 6000);
  stop_core();
  reg_straddle_monitor_en = 1'b0;

  report = "";
  foreach (reg_straddle_target[a]) begin
    seen = reg_straddle_seen.exists(a) ? reg_straddle_seen[a] : 0;
    hits = reg_straddle_hits.exists(a) ? reg_straddle_hits[a] : 0;
    report = {report, $sformatf(" 0x%08h:%s:%0d/%0d", a, model.static_at(a) ? "static" : "dynamic", hits, seen)};
    if (seen < 3) tb_fail($sformatf("branch 0x%08h across a page boundary seen only %0d times", a, seen));
    if (!model.static_at(a) && hits == 0) begin
      tb_fail($sformatf("dynamic branch 0x%08h across a page boundary never predicted taken in %0d runs", a, seen));
    end
    if (model.static_at(a) && hits != 0) tb_fail($sformatf("static branch 0x%08h predicted taken", a));
  end
  tb_measure("random_dynamic_boundary_branches_predicted", report);
  tb_measure("random_dynamic_boundary_bundles", $sformatf("%0d", u_core.checked));
endtask

// dispatch
task automatic run_reg_test(input string test, output bit found);
  found = 1'b1;
  case (test)
    "regs_access":       fork test_regs_access(); join
    "regs_fault_info":   fork test_regs_fault_info(); join
    "interrupt_returns": fork test_interrupt_returns(); join
    "regs_reset":        fork test_regs_reset(); join
    "regs_ctrl":         fork test_regs_ctrl(); join
    "regs_cache":        fork test_regs_cache(); join
    "build_faults":      fork test_build_faults(); join
    default: found = 1'b0;
  endcase
endtask
