// Backdoor into the simulation models of the TCM and cache data RAMs
//
// Addresses are byte addresses, and a bit index names a bit of the 8-byte word that holds the
// address: 0 to 63 are data bits, 64 to 71 check bits 0 to 7. A change takes effect at once, so
// call these between clock edges, away from an edge that writes the same row. TCM changes go
// into the model too. The model keeps no cache contents, and a cache way is given by the test.
//
//   bd_tcm_flip(addr, bit_index)             flip a stored bit of a TCM word (model too)
//   bd_tcm_stick(addr, bit_index, value)     force a bit on every read of a TCM word (model too)
//   bd_tcm_unstick_all()                     release every stuck TCM bit (model too)
//   bd_tcm_peek(addr) -> bd_word_t           stored TCM word {check, data}, without stuck bits
//   bd_tcm_peek_row(addr) -> bd_row_t        stored TCM row of the address
//   bd_tcm_fill_random()                     random data with valid check bits in every TCM row,
//                                            drawn from rng32 like the loader fill (model too)
//   bd_tcm_scramble()                        random data and check bits in every TCM row, as
//                                            after power-up (the model is not changed)
//   bd_tcm_check(first, last)                fail unless every stored TCM word in the range
//                                            matches the model (words the model marks unknown
//                                            are skipped and counted in bd_unknown_words)
//   bd_sync_writebacks()                     tell the model which correction-buffer entries
//                                            have been written back, from the stored rows
//   bd_sync_tcm()                            the same, and take every TCM word that the model
//                                            holds with an error or unknown from its macro,
//                                            failing unless it is the model's word or that word
//                                            corrected (write-backs of the scrubber)
//   bd_sync_each_cycle                       set it to run bd_sync_tcm at every falling edge,
//                                            for timing checks with errors in many rows
//   bd_cache_flip(way, addr, bit_index)      flip a stored bit of a cache word
//   bd_cache_stick(way, addr, bit_index, v)  force a bit on every read of a cache word
//   bd_cache_unstick_all()                   release every stuck cache bit
//   bd_cache_peek(way, addr, word)           stored cache word {check, data}
//   bd_enables(tcm, cache)                   enable counts summed over the TCM macros and the
//                                            cache data macros; compare two samples
//   bd_replaying()                           the loop buffer replays in this cycle
//
// In tb_top beside these: scramble_at_reset (set it before bring_up or reset_dut for random TCM
// contents while in reset), loader_fill (bring_up fills through the loader), ecc_write_ctrl(value)
// and ecc_write_inject(mask) (register and model together), and release_cycles (cycles since the
// reset ended). The model's side: model.tcm_fetch_status(addr), model.image_word(addr),
// model.tcm_stored(addr), model.loader_write_burst(), model.loader_read_beat(), model.ecc_status,
// model.ecc_ce_count, model.ecc_ue_addr, model.init_tcm(), timing.retries and
// timing.start_init(cycle).
//
// The cache tasks need time zero only, but they are tasks, because the cache instances exist
// only in builds with the external path. In the gate-level run there are no models, and every
// call fails the test.

// A word as peeked, {check, data}, unknown bits kept
typedef logic [71:0] bd_word_t;

// a macro row as the RAM wrapper stores it, check bits 7:0 for data bits 63:0
typedef struct packed {
  logic [15:0]  check;
  logic [127:0] data;
} bd_row_t;

localparam int unsigned BD_TCM_ROWS = TCM_BANK_BYTES / 32;
localparam int unsigned BD_BIT_NONE = 72;

int unsigned bd_unknown_words;

// bit of a row for a word bit index
function automatic int unsigned bd_row_bit(bit [31:0] addr, int unsigned bit_index);
  /* verilator no_inline_task */
  if (bit_index < 64) return 64 * addr[3] + bit_index;
  return 128 + 8 * addr[3] + (bit_index - 64);
endfunction

function automatic bd_word_t bd_row_word(bd_row_t row, bit [31:0] addr);
  /* verilator no_inline_task */
  return {row.check[8*addr[3]+:8], row.data[64*addr[3]+:64]};
endfunction

// place of a TCM address: bank, half and row
function automatic void bd_tcm_place(bit [31:0] addr, output int bank, output int half, output int row);
  int unsigned offset;
  if (addr < TCM_BASE || addr >= TCM_BASE + TCM_BYTES) tb_fail($sformatf("backdoor: 0x%08h is not in the TCM", addr));
  offset = addr - TCM_BASE;
  bank = offset / TCM_BANK_BYTES;
  half = offset[4];
  row = (offset % TCM_BANK_BYTES) / 32;
endfunction

`ifndef GSI_NETLIST

`define GSI_BD_TCM(BANK, HALF) u_dut.u_tcm.g_bank[BANK].g_half[HALF].u_ram.g_model
`define GSI_BD_CACHE(WAY, HALF) u_dut.g_xip.u_xip.u_icache.u_writer.g_way_ram[WAY].g_half_ram[HALF].u_data.g_model

typedef enum int {
  BD_READ,
  BD_WRITE,
  BD_STICK,
  BD_ENABLES
} bd_op_e;

// One access to one TCM macro row: read or write the stored row, or set its stuck bits.
function automatic void bd_tcm_access(int bank, int half, int row, bd_op_e op, inout bd_row_t value,
                                      input bd_row_t mask = '0);
  case ({bank[0], half[0]})
    2'b00: begin
      if (op == BD_READ) value = `GSI_BD_TCM(0, 0).mem[row];
      if (op == BD_WRITE) `GSI_BD_TCM(0, 0).mem[row] = value;
      if (op == BD_STICK) begin
        `GSI_BD_TCM(0, 0).stuck_mask[row] = mask;
        `GSI_BD_TCM(0, 0).stuck_value[row] = value;
      end
    end
    2'b01: begin
      if (op == BD_READ) value = `GSI_BD_TCM(0, 1).mem[row];
      if (op == BD_WRITE) `GSI_BD_TCM(0, 1).mem[row] = value;
      if (op == BD_STICK) begin
        `GSI_BD_TCM(0, 1).stuck_mask[row] = mask;
        `GSI_BD_TCM(0, 1).stuck_value[row] = value;
      end
    end
    2'b10: begin
      if (op == BD_READ) value = `GSI_BD_TCM(1, 0).mem[row];
      if (op == BD_WRITE) `GSI_BD_TCM(1, 0).mem[row] = value;
      if (op == BD_STICK) begin
        `GSI_BD_TCM(1, 0).stuck_mask[row] = mask;
        `GSI_BD_TCM(1, 0).stuck_value[row] = value;
      end
    end
    default: begin
      if (op == BD_READ) value = `GSI_BD_TCM(1, 1).mem[row];
      if (op == BD_WRITE) `GSI_BD_TCM(1, 1).mem[row] = value;
      if (op == BD_STICK) begin
        `GSI_BD_TCM(1, 1).stuck_mask[row] = mask;
        `GSI_BD_TCM(1, 1).stuck_value[row] = value;
      end
    end
  endcase
endfunction

function automatic void bd_tcm_stuck(int bank, int half, int row, output bd_row_t mask, output bd_row_t value);
  case ({bank[0], half[0]})
    2'b00: begin
      mask = `GSI_BD_TCM(0, 0).stuck_mask[row];
      value = `GSI_BD_TCM(0, 0).stuck_value[row];
    end
    2'b01: begin
      mask = `GSI_BD_TCM(0, 1).stuck_mask[row];
      value = `GSI_BD_TCM(0, 1).stuck_value[row];
    end
    2'b10: begin
      mask = `GSI_BD_TCM(1, 0).stuck_mask[row];
      value = `GSI_BD_TCM(1, 0).stuck_value[row];
    end
    default: begin
      mask = `GSI_BD_TCM(1, 1).stuck_mask[row];
      value = `GSI_BD_TCM(1, 1).stuck_value[row];
    end
  endcase
endfunction

function automatic int unsigned bd_tcm_enables();
  return `GSI_BD_TCM(0, 0).enables + `GSI_BD_TCM(0, 1).enables + `GSI_BD_TCM(1, 0).enables
         + `GSI_BD_TCM(1, 1).enables;
endfunction

// The cache instances are reached from a process inside a block that only builds with the
// external path. A request is a level, so it cannot be missed.
bit          bd_cache_request;
bd_op_e      bd_cache_op;
int          bd_cache_way;
int          bd_cache_half;
int          bd_cache_set;
bd_row_t    bd_cache_value;
bd_row_t    bd_cache_mask;
int unsigned bd_cache_count;

`define GSI_BD_CACHE_CASE(WAY, HALF) \
  if (bd_cache_op == BD_ENABLES) bd_cache_count += `GSI_BD_CACHE(WAY, HALF).enables; \
  else if (bd_cache_way == WAY && bd_cache_half == HALF) begin \
    case (bd_cache_op) \
      BD_READ: begin \
        bd_cache_value = `GSI_BD_CACHE(WAY, HALF).mem[bd_cache_set]; \
        bd_cache_mask = `GSI_BD_CACHE(WAY, HALF).stuck_mask[bd_cache_set]; \
      end \
      BD_WRITE: `GSI_BD_CACHE(WAY, HALF).mem[bd_cache_set] = bd_cache_value; \
      default: begin \
        `GSI_BD_CACHE(WAY, HALF).stuck_mask[bd_cache_set] = bd_cache_mask; \
        `GSI_BD_CACHE(WAY, HALF).stuck_value[bd_cache_set] = bd_cache_value; \
      end \
    endcase \
  end

if (XIP_EN) begin : g_cache_backdoor
  always begin
    wait (bd_cache_request);
    bd_cache_count = 0;
    `GSI_BD_CACHE_CASE(0, 0)
    `GSI_BD_CACHE_CASE(0, 1)
    `GSI_BD_CACHE_CASE(1, 0)
    `GSI_BD_CACHE_CASE(1, 1)
    bd_cache_request = 1'b0;
  end
end

`undef GSI_BD_CACHE_CASE

task automatic bd_cache_access(int way, bit [31:0] addr, bd_op_e op);
  if (!XIP_EN) tb_fail("backdoor: this build has no cache");
  bd_cache_op = op;
  bd_cache_way = way;
  bd_cache_half = addr[4];
  bd_cache_set = addr[11:5];
  bd_cache_request = 1'b1;
  wait (!bd_cache_request);
endtask

// loop buffer replaying, as the replay sequencer holds it
function automatic bit bd_replaying();
  return u_dut.u_loop.u_replay.rep_r === 1'b1;
endfunction

`else

function automatic void bd_netlist_fail();
  tb_fail("backdoor: the gate-level run has no RAM models");
endfunction

function automatic bit bd_replaying();
  bd_netlist_fail();
  return 1'b0;
endfunction

function automatic void bd_tcm_access(int bank, int half, int row, int op, inout bd_row_t value,
                                      input bd_row_t mask = '0);
  bd_netlist_fail();
endfunction

function automatic void bd_tcm_stuck(int bank, int half, int row, output bd_row_t mask, output bd_row_t value);
  mask = '0;
  value = '0;
  bd_netlist_fail();
endfunction

function automatic int unsigned bd_tcm_enables();
  bd_netlist_fail();
  return 0;
endfunction

int          bd_cache_count;
bd_row_t    bd_cache_value;
bd_row_t    bd_cache_mask;

typedef enum int {
  BD_READ,
  BD_WRITE,
  BD_STICK,
  BD_ENABLES
} bd_op_e;

task automatic bd_cache_access(int way, bit [31:0] addr, bd_op_e op);
  bd_netlist_fail();
endtask

`endif

// TCM

function automatic bd_row_t bd_tcm_peek_row(bit [31:0] addr);
  int bank;
  int half;
  int row;
  bd_row_t value;
  bd_tcm_place(addr, bank, half, row);
  bd_tcm_access(bank, half, row, BD_READ, value);
  return value;
endfunction

function automatic bd_word_t bd_tcm_peek(bit [31:0] addr);
  return bd_row_word(bd_tcm_peek_row(addr), addr);
endfunction

function automatic void bd_tcm_flip(bit [31:0] addr, int unsigned bit_index);
  int bank;
  int half;
  int row;
  bd_row_t value;
  bd_tcm_place(addr, bank, half, row);
  bd_tcm_access(bank, half, row, BD_READ, value);
  value[bd_row_bit(addr, bit_index)] = !value[bd_row_bit(addr, bit_index)];
  bd_tcm_access(bank, half, row, BD_WRITE, value);
  model.tcm_flip(addr, bit_index);
endfunction

function automatic void bd_tcm_stick(bit [31:0] addr, int unsigned bit_index, bit level);
  int bank;
  int half;
  int row;
  bd_row_t mask;
  bd_row_t value;
  bd_tcm_place(addr, bank, half, row);
  bd_tcm_stuck(bank, half, row, mask, value);
  mask[bd_row_bit(addr, bit_index)] = 1'b1;
  value[bd_row_bit(addr, bit_index)] = level;
  bd_tcm_access(bank, half, row, BD_STICK, value, mask);
  model.tcm_stick(addr, bit_index, level);
endfunction

function automatic void bd_tcm_unstick_all();
  bd_row_t none;
  none = '0;
  for (int bank = 0; bank < 2; bank++) begin
    for (int half = 0; half < 2; half++) begin
      for (int row = 0; row < int'(BD_TCM_ROWS); row++) bd_tcm_access(bank, half, row, BD_STICK, none, none);
    end
  end
  model.tcm_unstick_all();
endfunction

// Rows are written in address order from rng32, two draws a word, as the loader fill draws them.
function automatic void bd_tcm_fill_random();
  bd_row_t value;
  bit [63:0] word;
  int bank;
  int half;
  int row;
  for (int unsigned addr = TCM_BASE; addr < TCM_BASE + TCM_BYTES; addr += 8) begin
    word = {rng32(), rng32()};
    value.data[64*addr[3]+:64] = word;
    value.check[8*addr[3]+:8] = ecc_encode(word);
    model.tcm_write_clean(addr, word);
    if (addr[3]) begin
      bd_tcm_place(addr, bank, half, row);
      bd_tcm_access(bank, half, row, BD_WRITE, value);
    end
  end
endfunction

function automatic void bd_tcm_scramble();
  bd_row_t value;
  for (int bank = 0; bank < 2; bank++) begin
    for (int half = 0; half < 2; half++) begin
      for (int row = 0; row < int'(BD_TCM_ROWS); row++) begin
        value.data = {rng32(), rng32(), rng32(), rng32()};
        value.check = 16'(rng32());
        bd_tcm_access(bank, half, row, BD_WRITE, value);
      end
    end
  end
endfunction

function automatic void bd_tcm_check(bit [31:0] first, bit [31:0] last);
  bd_word_t      seen;
  ecc_codeword_t expected;
  for (bit [31:0] addr = first & ~32'd7; addr <= last; addr += 8) begin
    if (model.tcm_is_unknown(addr)) begin
      bd_unknown_words++;
      continue;
    end
    seen = bd_tcm_peek(addr);
    expected = model.tcm_stored(addr);
    if (seen !== expected) begin
      tb_fail($sformatf("backdoor: TCM word 0x%08h holds %018h, the model %018h", addr, seen, expected));
    end
  end
endfunction

function automatic void bd_sync_writebacks();
  bit [31:0] rows[$];
  bit pending[$];
  model.cbuf_entries(rows, pending);
  foreach (rows[i]) begin
    if (pending[i] && bd_tcm_peek(rows[i]) === model.cbuf_entry_word(rows[i])
        && bd_tcm_peek(rows[i] + 8) === model.cbuf_entry_word(rows[i] + 8)) begin
      model.cbuf_written_back(rows[i]);
    end
  end
endfunction

function automatic void bd_sync_tcm();
  bit [31:0] addrs[$];
  bd_word_t  seen;
  bd_sync_writebacks();
  model.tcm_error_words(addrs);
  foreach (addrs[i]) begin
    seen = bd_tcm_peek(addrs[i]);
    if ($isunknown(seen) || !model.tcm_found(addrs[i], seen)) begin
      tb_fail($sformatf("backdoor: TCM word 0x%08h holds %018h, the model %018h", addrs[i], seen,
                        model.tcm_stored(addrs[i])));
    end
  end
endfunction

// The model cannot tell when a correction-buffer entry wins a free cycle for its write-back,
// so a timing check with errors in more rows than the buffer holds reads the rows back.
bit bd_sync_each_cycle;

always @(negedge clk) if (bd_sync_each_cycle) bd_sync_tcm();

// Cache

task automatic bd_cache_peek(int way, bit [31:0] addr, output bd_word_t word);
  bd_cache_access(way, addr, BD_READ);
  word = bd_row_word(bd_cache_value, addr);
endtask

task automatic bd_cache_flip(int way, bit [31:0] addr, int unsigned bit_index);
  bd_cache_access(way, addr, BD_READ);
  bd_cache_value[bd_row_bit(addr, bit_index)] = !bd_cache_value[bd_row_bit(addr, bit_index)];
  bd_cache_access(way, addr, BD_WRITE);
endtask

// The stuck values are not read back, so a row's other stuck bits are given again here.
bd_row_t bd_cache_stuck_mask[int];
bd_row_t bd_cache_stuck_value[int];

task automatic bd_cache_stick(int way, bit [31:0] addr, int unsigned bit_index, bit level);
  int key;
  key = 256 * way + 2 * addr[11:5] + addr[4];
  if (!bd_cache_stuck_mask.exists(key)) begin
    bd_cache_stuck_mask[key] = '0;
    bd_cache_stuck_value[key] = '0;
  end
  bd_cache_stuck_mask[key][bd_row_bit(addr, bit_index)] = 1'b1;
  bd_cache_stuck_value[key][bd_row_bit(addr, bit_index)] = level;
  bd_cache_mask = bd_cache_stuck_mask[key];
  bd_cache_value = bd_cache_stuck_value[key];
  bd_cache_access(way, addr, BD_STICK);
endtask

task automatic bd_cache_unstick_all();
  if (!XIP_EN) return;
  bd_cache_mask = '0;
  bd_cache_value = '0;
  for (int way = 0; way < 2; way++) begin
    for (int unsigned line = 0; line < 128 * 32; line += 16) bd_cache_access(way, line, BD_STICK);
  end
  bd_cache_stuck_mask.delete();
  bd_cache_stuck_value.delete();
endtask

task automatic bd_enables(output int unsigned tcm, output int unsigned cache);
  tcm = bd_tcm_enables();
  cache = 0;
  if (XIP_EN) begin
    bd_cache_access(0, 0, BD_ENABLES);
    cache = bd_cache_count;
  end
endtask
