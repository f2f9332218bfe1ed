// Reference model of the instruction fetch unit: bundle stream and static-mode timing
/* verilator lint_off DECLFILENAME */
// The API takes whole integers and words and uses only the fields it needs
/* verilator lint_off UNUSEDSIGNAL */
package gsi_model_pkg;

  typedef struct {
    bit [31:0] addr;
    bit [3:0]  len;
    bit [15:0] header;
    bit [31:0] slot[4];
    bit [3:0]  slot_valid;
    bit [2:0]  fault;
    bit [2:0]  kind;
    bit        hint;
    bit [1:0]  wait_kind;
    bit [1:0]  loop_pop;
    bit [31:0] seq_next;
    bit [31:0] direct_target;
    bit        static_mode;
  } exp_bundle_t;

  // fault codes
  localparam bit [2:0] FAULT_CODE_NONE = 3'd0;
  localparam bit [2:0] FAULT_CODE_BUS = 3'd1;
  localparam bit [2:0] FAULT_CODE_KEY = 3'd2;
  localparam bit [2:0] FAULT_CODE_REGION = 3'd3;
  localparam bit [2:0] FAULT_CODE_LOOP = 3'd4;
  localparam bit [2:0] FAULT_CODE_ILLEGAL = 3'd5;
  localparam bit [2:0] FAULT_CODE_ECC = 3'd6;

  // control kinds
  localparam bit [2:0] KIND_NONE = 3'd0;
  localparam bit [2:0] KIND_BRANCH = 3'd1;
  localparam bit [2:0] KIND_JUMP = 3'd2;
  localparam bit [2:0] KIND_CALL = 3'd3;
  localparam bit [2:0] KIND_RETURN = 3'd4;
  localparam bit [2:0] KIND_INDIRECT = 3'd5;
  localparam bit [2:0] KIND_LOOP = 3'd6;
  localparam bit [2:0] KIND_RESERVED = 3'd7;

  // wait kinds
  localparam bit [1:0] WAIT_KIND_NONE = 2'd0;
  localparam bit [1:0] WAIT_KIND_SLEEP = 2'd1;
  localparam bit [1:0] WAIT_KIND_FRAME = 2'd2;
  localparam bit [1:0] WAIT_KIND_RESERVED = 2'd3;

  localparam int unsigned LOOP_LEVEL_LIMIT = 3;
  localparam int unsigned LOOP_BUFFER_BUNDLES = 64;
  localparam int unsigned INFLIGHT_LIMIT = 16;

  // PRESENT

  // S-box as printed in PRESENT: An Ultra-Lightweight Block Cipher, section 3 (sBoxLayer),
  // input 0 first
  localparam bit [63:0] PRESENT_SBOX_TABLE = 64'hC56B_90AD_3EF8_4712;

  function automatic bit [3:0] present_sbox(bit [3:0] x);
    return PRESENT_SBOX_TABLE[60 - 4 * int'(x) +: 4];
  endfunction

  // pLayer of the same section: bit i moves to 16*i mod 63, bit 63 stays
  function automatic int unsigned present_permutation(int unsigned i);
    return (i == 63) ? 63 : (16 * i) % 63;
  endfunction

  function automatic bit [63:0] present_sbox_layer(bit [63:0] state);
    bit [63:0] result;
    for (int nibble = 0; nibble < 16; nibble++) begin
      result[4*nibble+:4] = present_sbox(state[4*nibble+:4]);
    end
    return result;
  endfunction

  function automatic bit [63:0] present_p_layer(bit [63:0] state);
    bit [63:0] result;
    for (int i = 0; i < 64; i++) begin
      result[present_permutation(i)] = state[i];
    end
    return result;
  endfunction

  function automatic bit [63:0] present80_encrypt(bit [63:0] plaintext, bit [79:0] key);
    bit [63:0] state;
    bit [79:0] key_register;
    state = plaintext;
    key_register = key;
    for (int round = 1; round <= 31; round++) begin
      state = state ^ key_register[79:16];
      state = present_sbox_layer(state);
      state = present_p_layer(state);

      // key schedule: rotate left by 61, S-box on the top nibble, round counter into 19:15
      key_register = {key_register[18:0], key_register[79:19]};
      key_register[79:76] = present_sbox(key_register[79:76]);
      key_register[19:15] = key_register[19:15] ^ 5'(round);
    end
    return state ^ key_register[79:16];
  endfunction

  // The 128-bit schedule of the paper's appendix: the round key is k127..k64, the register turns
  // left by 61, two S-boxes on the top byte, round counter into k66..k62
  function automatic bit [63:0] present128_encrypt(bit [63:0] plaintext, bit [127:0] key);
    bit [63:0] state;
    bit [127:0] key_register;
    state = plaintext;
    key_register = key;
    for (int round = 1; round <= 31; round++) begin
      state = state ^ key_register[127:64];
      state = present_sbox_layer(state);
      state = present_p_layer(state);

      key_register = {key_register[66:0], key_register[127:67]};
      key_register[127:124] = present_sbox(key_register[127:124]);
      key_register[123:120] = present_sbox(key_register[123:120]);
      key_register[66:62] = key_register[66:62] ^ 5'(round);
    end
    return state ^ key_register[127:64];
  endfunction

  // k79..k0 of an 80-bit key sit in bits 79:0 of key, and bits 127:80 are ignored
  function automatic bit [63:0] present_encrypt(bit [63:0] plaintext, bit [127:0] key, bit wide);
    return wide ? present128_encrypt(plaintext, key) : present80_encrypt(plaintext, key[79:0]);
  endfunction

  function automatic bit [63:0] ctr_keystream(bit [31:0] nonce, bit [31:0] byte_addr, bit [127:0] key,
                                              bit wide = 1'b0);
    return present_encrypt({nonce, byte_addr >> 3}, key, wide);
  endfunction

  // SECDED code

  typedef enum int {
    ECC_CLEAN,
    ECC_CORRECTED,
    ECC_UNCORRECTABLE
  } ecc_status_e;

  // A word as stored: check bits in 71:64, data in 63:0. A bit index names a bit of this vector.
  typedef bit [71:0] ecc_codeword_t;

  typedef struct {
    ecc_status_e status;
    bit [63:0]   data;     // corrected where correctable, as read otherwise
    bit [7:0]    check;
    int          flipped;  // bit index of a corrected error, -1 otherwise
  } ecc_result_t;

  // Data bits 0 to 55 take the bytes of weight three in increasing order, bits 56 to 63 take
  // 0x1F rotated left by 0 to 7.
  function automatic bit [7:0] ecc_column(int unsigned data_bit);
    /* verilator no_inline_task */
    bit [7:0] rotated;
    int unsigned found;
    if (data_bit >= 56) begin
      rotated = 8'h1F;
      repeat (data_bit - 56) rotated = {rotated[6:0], rotated[7]};
      return rotated;
    end
    found = 0;
    for (int value = 0; value < 256; value++) begin
      if ($countones(value) == 3) begin
        if (found == data_bit) return 8'(value);
        found++;
      end
    end
    return 8'h00;
  endfunction

  // columns and the data bits covered by each check bit, built once
  bit [7:0]  ecc_columns[64];
  bit [63:0] ecc_cover[8];
  bit        ecc_tables_ready;

  function automatic void ecc_build_tables();
    bit [7:0] column;
    for (int i = 0; i < 8; i++) ecc_cover[i] = '0;
    for (int j = 0; j < 64; j++) begin
      column = ecc_column(j);
      ecc_columns[j] = column;
      for (int i = 0; i < 8; i++) ecc_cover[i][j] = column[i];
    end
    ecc_tables_ready = 1;
  endfunction

  function automatic bit [7:0] ecc_encode(bit [63:0] data);
    bit [7:0] check;
    if (!ecc_tables_ready) ecc_build_tables();
    for (int i = 0; i < 8; i++) check[i] = ^(data & ecc_cover[i]);
    return check;
  endfunction

  function automatic ecc_codeword_t ecc_codeword(bit [63:0] data);
    return {ecc_encode(data), data};
  endfunction

  function automatic bit [7:0] ecc_syndrome(bit [63:0] data, bit [7:0] check);
    return ecc_encode(data) ^ check;
  endfunction

  function automatic ecc_result_t ecc_decode(ecc_codeword_t word);
    ecc_result_t result;
    bit [7:0] syndrome;
    result.data = word[63:0];
    result.check = word[71:64];
    result.flipped = -1;
    syndrome = ecc_syndrome(word[63:0], word[71:64]);
    if (syndrome == 0) begin
      result.status = ECC_CLEAN;
      return result;
    end
    for (int i = 0; i < 8; i++) begin
      if (syndrome == (8'h01 << i)) begin
        result.status = ECC_CORRECTED;
        result.check[i] = !result.check[i];
        result.flipped = 64 + i;
        return result;
      end
    end
    for (int j = 0; j < 64; j++) begin
      if (syndrome == ecc_columns[j]) begin
        result.status = ECC_CORRECTED;
        result.data[j] = !result.data[j];
        result.flipped = j;
        return result;
      end
    end
    result.status = ECC_UNCORRECTABLE;
    return result;
  endfunction

  function automatic bit kind_is_direct(bit [2:0] kind);
    return (kind == KIND_BRANCH) || (kind == KIND_JUMP) || (kind == KIND_CALL);
  endfunction

  function automatic bit kind_is_transfer(bit [2:0] kind);
    return (kind >= KIND_BRANCH) && (kind <= KIND_INDIRECT);
  endfunction

  typedef struct {
    bit [19:0] base_page;
    bit [19:0] limit_page;
    bit        enable;
    bit        static_mode;
    bit        encrypted;
    bit        key_slot;
    bit [31:0] nonce;
  } model_region_t;

  typedef struct {
    bit [31:0]   start;
    bit [31:0]   loop_end;
    int unsigned count;
    bit          buffered;
    bit          from_fetch;  // unbuffered, or CTRL.LBUF_EN clear when the level was set up
  } model_loop_level_t;

  typedef model_loop_level_t model_loop_stack_t[$];

  // loop stack port layout: level 0 (outermost) in bits 79:0
  localparam int unsigned LOOP_LEVEL_BITS = 80;

  function automatic bit [3*LOOP_LEVEL_BITS-1:0] loop_stack_to_port(model_loop_stack_t levels);
    bit [3*LOOP_LEVEL_BITS-1:0] bits;
    bits = '0;
    foreach (levels[level]) begin
      if (level >= int'(LOOP_LEVEL_LIMIT)) break;
      bits[LOOP_LEVEL_BITS*level+:LOOP_LEVEL_BITS] = {1'b1, levels[level].buffered, levels[level].start[31:1],
                                                      levels[level].loop_end[31:1], 16'(levels[level].count)};
    end
    return bits;
  endfunction

  function automatic model_loop_stack_t loop_stack_from_port(bit [3*LOOP_LEVEL_BITS-1:0] bits, bit lbuf_en);
    model_loop_stack_t levels;
    model_loop_level_t level;
    bit [LOOP_LEVEL_BITS-1:0] field;
    for (int n = 0; n < int'(LOOP_LEVEL_LIMIT); n++) begin
      field = bits[LOOP_LEVEL_BITS*n+:LOOP_LEVEL_BITS];
      if (!field[79]) break;
      level.buffered = field[78];
      level.start = {field[77:47], 1'b0};
      level.loop_end = {field[46:16], 1'b0};
      level.count = int'(field[15:0]);
      level.from_fetch = !level.buffered || !lbuf_en;
      levels.push_back(level);
    end
    return levels;
  endfunction

  // Port values that differ from the model's stack, ignoring the fields of invalid levels
  function automatic string loop_stack_diff(bit [3*LOOP_LEVEL_BITS-1:0] seen, model_loop_stack_t expected);
    bit [3*LOOP_LEVEL_BITS-1:0] want;
    bit [LOOP_LEVEL_BITS-1:0] mask;
    string diff;
    want = loop_stack_to_port(expected);
    diff = "";
    for (int n = 0; n < int'(LOOP_LEVEL_LIMIT); n++) begin
      mask = want[LOOP_LEVEL_BITS*n+79] ? '1 : {1'b1, 79'd0};
      if (((seen[LOOP_LEVEL_BITS*n+:LOOP_LEVEL_BITS] ^ want[LOOP_LEVEL_BITS*n+:LOOP_LEVEL_BITS]) & mask) != 0) begin
        diff = {diff, $sformatf(" level%0d %020h/%020h", n, seen[LOOP_LEVEL_BITS*n+:LOOP_LEVEL_BITS],
                                want[LOOP_LEVEL_BITS*n+:LOOP_LEVEL_BITS])};
      end
    end
    return diff;
  endfunction

  class gsi_model;
    // build
    bit has_keystream;
    bit has_decomp;
    bit has_xip;
    int unsigned bank_bytes;
    bit [31:0] tcm_start;

    // Switches for an RTL without loop control or the external path. With loops_enabled
    // clear a loop setup is a plain bundle, and with xip_built clear every fetch outside the
    // TCM is a region fault.
    bit loops_enabled = 0;
    bit xip_built = 0;

    // CTRL.LBUF_EN as seen by the next loop setup
    bit lbuf_en = 1;

    // memory image and configuration
    protected bit [7:0] memory[bit [31:0]];
    protected bit [31:0] dictionary[256];

    // The alternate bank, the armed swap and the last exchange, with cycles numbered as the
    // testbench numbers them
    protected bit [31:0] dictionary_alt[256];
    protected bit swap_armed;
    protected bit swap_ever_armed;
    protected longint unsigned swap_arm_cycle;
    protected bit swap_redirect_seen;
    protected longint unsigned swap_last_redirect;
    protected longint unsigned swap_redirect_cycle;
    protected longint unsigned swap_exchange_cycle;
    protected bit swap_exchange_undone;
    int unsigned swap_arms;
    int unsigned swap_exchanges;
    int unsigned swap_exchanges_undone;
    protected model_region_t regions[4];
    protected bit static_all;
    protected bit [127:0] keys[2];
    protected bit key_wide[2];
    protected bit key_loaded[2];
    protected bit key_zeroized[2];

    // key registers as firmware sees them: words written since reset, and the KEY_SIZE bits
    protected bit [127:0] key_words[2];
    protected bit [3:0] key_written[2];
    protected bit bus_error_beat[bit [31:0]];

    // architectural state
    protected bit [31:0] arch_pc;
    protected bit stream_ended;
    protected bit [31:0] return_stack[$];
    protected model_loop_level_t loop_stack[$];  // last entry is the innermost level

    function new(bit keystream_en = 1, bit decomp_en = 1, bit xip_en = 1,
                 int unsigned tcm_bank_bytes = 65536, bit [31:0] tcm_base = 32'h0);
      has_keystream = keystream_en;
      has_decomp = decomp_en;
      has_xip = xip_en;
      bank_bytes = tcm_bank_bytes;
      tcm_start = tcm_base;
      foreach (dictionary[i]) dictionary[i] = 32'h0;
      foreach (dictionary_alt[i]) dictionary_alt[i] = 32'h0;
      foreach (regions[n]) regions[n] = '{default: 0};
      static_all = 0;
      reset_keys();
      arch_pc = 32'h0;
      stream_ended = 0;
    endfunction

    // Memory image

    function void write_byte(bit [31:0] addr, bit [7:0] data);
      memory[addr] = data;
    endfunction

    function bit [7:0] read_byte(bit [31:0] addr);
      return memory.exists(addr) ? memory[addr] : 8'h00;
    endfunction

    function void write_parcel(bit [31:0] addr, bit [15:0] parcel);
      write_byte(addr, parcel[7:0]);
      write_byte(addr + 1, parcel[15:8]);
    endfunction

    function void clear_memory();
      memory.delete();
    endfunction

    // TCM ECC

    // The image in memory is what a correct read returns. A TCM word as stored is the image's
    // codeword XOR its error pattern, and a read forces the stuck bits on top.
    bit ecc_check_en = 1;  // ECC_CTRL.CHECK
    protected ecc_codeword_t tcm_error[int unsigned];  // by word address (byte address >> 3)
    protected ecc_codeword_t tcm_stuck_mask[int unsigned];
    protected ecc_codeword_t tcm_stuck_value[int unsigned];

    // A word whose content depends on whether a correction-buffer write-back was made before
    // its entry left. Reading one sets ecc_unknown.
    protected bit tcm_unknown[int unsigned];
    bit ecc_unknown;

    // Correction buffer, oldest first. A row is the byte address >> 4, and an entry holds both
    // words as the fetch takes them.
    protected bit [27:0] cbuf_row[$];
    protected bit [143:0] cbuf_data[$];  // word 1 in 143:72, word 0 in 71:0
    protected bit cbuf_written[$];

    protected bit [15:0] inject_mask;

    // ECC registers
    bit [4:0] ecc_status;  // TCM_CE, TCM_UE, CACHE_CE, CACHE_UE, SCRUB_PASS
    bit [31:0] ecc_ce_count;
    bit [31:0] ecc_ue_addr;

    function int unsigned tcm_rows();
      return bank_bytes / 32;
    endfunction

    function bit [63:0] image_word(bit [31:0] addr);
      bit [63:0] word;
      for (int b = 0; b < 8; b++) word[8*b+:8] = read_byte({addr[31:3], 3'b000} + b);
      return word;
    endfunction

    function ecc_codeword_t tcm_stored(bit [31:0] addr);
      ecc_codeword_t word;
      word = ecc_codeword(image_word(addr));
      if (tcm_error.exists(addr >> 3)) word = word ^ tcm_error[addr >> 3];
      return word;
    endfunction

    // the word as the macro returns it
    function ecc_codeword_t tcm_raw_read(bit [31:0] addr);
      ecc_codeword_t word;
      word = tcm_stored(addr);
      if (tcm_stuck_mask.exists(addr >> 3)) begin
        word = (word & ~tcm_stuck_mask[addr >> 3]) | (tcm_stuck_value[addr >> 3] & tcm_stuck_mask[addr >> 3]);
      end
      return word;
    endfunction

    // a read whose outcome the test relies on
    protected function void tcm_observe(bit [31:0] addr);
      if (tcm_unknown.exists(addr >> 3)) ecc_unknown = 1;
    endfunction

    protected function int cbuf_find(bit [31:0] addr);
      foreach (cbuf_row[i]) begin
        if (cbuf_row[i] == addr[31:4]) return i;
      end
      return -1;
    endfunction

    function bit cbuf_holds(bit [31:0] addr);
      return cbuf_find(addr) >= 0;
    endfunction

    // the word as a fetch takes it, from the correction buffer where the row has an entry
    function ecc_codeword_t tcm_fetch_read(bit [31:0] addr);
      int n;
      n = cbuf_find(addr);
      if (n >= 0) return cbuf_data[n][72*addr[3]+:72];
      tcm_observe(addr);
      return tcm_raw_read(addr);
    endfunction

    function ecc_status_e tcm_fetch_status(bit [31:0] addr);
      if (!ecc_check_en) return ECC_CLEAN;
      if ((tcm_error.size() == 0) && (tcm_stuck_mask.size() == 0)) return ECC_CLEAN;
      return ecc_decode(tcm_fetch_read(addr)).status;
    endfunction

    // backdoor errors, as the testbench puts them into the macros
    function void tcm_flip(bit [31:0] addr, int unsigned bit_index);
      ecc_codeword_t error;
      error = tcm_error.exists(addr >> 3) ? tcm_error[addr >> 3] : '0;
      error[bit_index] = !error[bit_index];
      if (error == 0) tcm_error.delete(addr >> 3);
      else tcm_error[addr >> 3] = error;
    endfunction

    function void tcm_stick(bit [31:0] addr, int unsigned bit_index, bit value);
      if (!tcm_stuck_mask.exists(addr >> 3)) begin
        tcm_stuck_mask[addr >> 3] = '0;
        tcm_stuck_value[addr >> 3] = '0;
      end
      tcm_stuck_mask[addr >> 3][bit_index] = 1'b1;
      tcm_stuck_value[addr >> 3][bit_index] = value;
    endfunction

    function void tcm_unstick_all();
      tcm_stuck_mask.delete();
      tcm_stuck_value.delete();
    endfunction

    // a word written with fresh check bits, as the backdoor fill writes it
    function void tcm_write_clean(bit [31:0] addr, bit [63:0] data);
      for (int b = 0; b < 8; b++) memory[{addr[31:3], 3'b000} + b] = data[8*b+:8];
      tcm_error.delete(addr >> 3);
      tcm_unknown.delete(addr >> 3);
    endfunction

    // Words with an error or an unknown content, for a testbench that reads them back.
    function void tcm_error_words(output bit [31:0] addrs[$]);
      bit seen[int unsigned];
      addrs.delete();
      foreach (tcm_error[word]) seen[word] = 1;
      foreach (tcm_unknown[word]) seen[word] = 1;
      foreach (seen[word]) addrs.push_back(word << 3);
    endfunction

    // A word as the testbench found it in its macro after a write-back that the model cannot
    // time, by the correction buffer or the scrubber. Only the word as the model has it and the
    // word corrected are accepted.
    function bit tcm_found(bit [31:0] addr, ecc_codeword_t stored);
      ecc_result_t result;
      result = ecc_decode(tcm_stored(addr));
      if ((stored != tcm_stored(addr)) && !tcm_unknown.exists(addr >> 3)
          && !((result.status == ECC_CORRECTED) && (stored == ecc_codeword(result.data)))) begin
        return 0;
      end
      tcm_store(addr, stored, image_word(addr));
      tcm_unknown.delete(addr >> 3);
      return 1;
    endfunction

    function bit tcm_is_unknown(bit [31:0] addr);
      return tcm_unknown.exists(addr >> 3);
    endfunction

    // a word stored as given, image and error pattern both
    protected function void tcm_store(bit [31:0] addr, ecc_codeword_t stored, bit [63:0] image);
      ecc_codeword_t error;
      for (int b = 0; b < 8; b++) memory[{addr[31:3], 3'b000} + b] = image[8*b+:8];
      error = stored ^ ecc_codeword(image);
      if (error == 0) tcm_error.delete(addr >> 3);
      else tcm_error[addr >> 3] = error;
    endfunction

    // The initialization after a reset or ECC_CTRL.INIT: every row zero with valid check bits.
    function void init_tcm();
      for (int unsigned addr = tcm_start; addr < tcm_start + 2 * bank_bytes; addr++) memory.delete(addr);
      tcm_error.delete();
      tcm_unknown.delete();
      cbuf_row.delete();
      cbuf_data.delete();
      cbuf_written.delete();
    endfunction

    // A reset clears the registers and the correction buffer and starts the initialization.
    function void ecc_reset();
      ecc_check_en = 1;
      inject_mask = '0;
      ecc_status = '0;
      ecc_ce_count = '0;
      ecc_ue_addr = '0;
      init_tcm();
    endfunction

    function void count_ce(int unsigned words, bit cache);
      if (words == 0) return;
      ecc_status[cache ? 2 : 0] = 1'b1;
      if (ecc_ce_count > 32'hFFFF_FFFF - words) ecc_ce_count = 32'hFFFF_FFFF;
      else ecc_ce_count = ecc_ce_count + words;
    endfunction

    function void record_ue(bit [31:0] addr, bit cache, bit scrub);
      if (!ecc_status[1] && !ecc_status[3]) ecc_ue_addr = {addr[31:3], 1'b0, scrub, cache};
      ecc_status[cache ? 3 : 1] = 1'b1;
    endfunction

    function void set_inject(bit [15:0] mask);
      inject_mask = mask;
    endfunction

    function bit [15:0] inject_read();
      return inject_mask;
    endfunction

    // ECC_STATUS as read, the pass count and busy bit aside
    function bit [31:0] ecc_status_read();
      return {27'd0, ecc_status};
    endfunction

    function void ecc_status_clear(bit [31:0] mask);
      ecc_status = ecc_status & ~mask[4:0];
    endfunction

    // Correction buffer

    // An entry leaves. Words whose write-back may or may not have been made become unknown.
    protected function void cbuf_remove(int n);
      bit [31:0] addr;
      if (!cbuf_written[n]) begin
        for (int w = 0; w < 2; w++) begin
          addr = {cbuf_row[n], 4'h0} + 8 * w;
          if (tcm_stored(addr) != cbuf_data[n][72*w+:72]) tcm_unknown[addr >> 3] = 1;
        end
      end
      cbuf_row.delete(n);
      cbuf_data.delete(n);
      cbuf_written.delete(n);
    endfunction

    // Enters the row of a corrected word, both words corrected where correctable and as read
    // otherwise, and returns the number of words corrected.
    function int unsigned cbuf_enter(bit [31:0] addr);
      ecc_codeword_t words[2];
      ecc_result_t result;
      int unsigned corrected;
      if (cbuf_find(addr) >= 0) return 0;
      corrected = 0;
      for (int w = 0; w < 2; w++) begin
        words[w] = tcm_raw_read({addr[31:4], 4'h0} + 8 * w);
        result = ecc_decode(words[w]);
        if (result.status == ECC_CORRECTED) begin
          words[w] = ecc_codeword(result.data);
          corrected++;
        end
      end
      if (cbuf_row.size() == 4) cbuf_remove(0);
      cbuf_row.push_back(addr[31:4]);
      cbuf_data.push_back({words[1], words[0]});
      cbuf_written.push_back(0);
      return corrected;
    endfunction

    // The entry of this row was written back into its macro.
    function void cbuf_written_back(bit [31:0] addr);
      int n;
      n = cbuf_find(addr);
      if ((n < 0) || cbuf_written[n]) return;
      for (int w = 0; w < 2; w++) begin
        tcm_store({addr[31:4], 4'h0} + 8 * w, cbuf_data[n][72*w+:72], image_word({addr[31:4], 4'h0} + 8 * w));
        tcm_unknown.delete(({addr[31:4], 4'h0} + 8 * w) >> 3);
      end
      cbuf_written[n] = 1;
    endfunction

    // rows of the entries, oldest first, and their corrected words as a macro row holds them
    function void cbuf_entries(output bit [31:0] rows[$], output bit pending[$]);
      rows.delete();
      pending.delete();
      foreach (cbuf_row[i]) begin
        rows.push_back({cbuf_row[i], 4'h0});
        pending.push_back(!cbuf_written[i]);
      end
    endfunction

    function ecc_codeword_t cbuf_entry_word(bit [31:0] addr);
      int n;
      n = cbuf_find(addr);
      return (n >= 0) ? cbuf_data[n][72*addr[3]+:72] : tcm_raw_read(addr);
    endfunction

    function void cbuf_clear_row(bit [31:0] addr);
      int n;
      n = cbuf_find(addr);
      if (n >= 0) cbuf_remove(n);
    endfunction

    function int unsigned bundle_parcels(bit [15:0] header);
      int unsigned parcels;
      parcels = 1;
      for (int slot = 0; slot <= int'(header[1:0]); slot++) parcels += header[2+slot] ? 1 : 2;
      return parcels;
    endfunction

    // The decision for a TCM bundle first in X: 1 when it is retried. The rows of its corrected
    // words are returned, for the correction buffer. An uncorrectable header word delivers the
    // fault instead, and a corrected word wins over an uncorrectable one elsewhere.
    function bit tcm_retry(bit [31:0] addr, output bit [31:0] rows[$]);
      int unsigned parcels;
      bit retry;
      bit [31:0] word_addr;
      rows.delete();
      if (!ecc_check_en || !in_tcm(addr)) return 0;
      if ((tcm_error.size() == 0) && (tcm_stuck_mask.size() == 0)) return 0;
      if (tcm_fetch_status(addr) == ECC_UNCORRECTABLE) return 0;
      parcels = bundle_parcels(parcel_at(addr));
      retry = 0;
      for (bit [31:0] word = addr >> 3; word <= (addr + 2 * parcels - 1) >> 3; word++) begin
        word_addr = word << 3;
        if (!in_tcm(word_addr)) continue;
        if (tcm_fetch_status(word_addr) == ECC_CORRECTED) begin
          retry = 1;
          if ((rows.size() == 0) || (rows[rows.size()-1] != {word_addr[31:4], 4'h0})) begin
            rows.push_back({word_addr[31:4], 4'h0});
          end
        end
      end
      return retry;
    endfunction

    // Entries for the rows of a retried bundle, made in its first X cycle. The correctable
    // words of those rows are counted, used or not, up to four for two rows.
    function void tcm_retry_enter(bit [31:0] rows[$]);
      int unsigned corrected;
      corrected = 0;
      foreach (rows[i]) corrected += cbuf_enter(rows[i]);
      count_ce(corrected, 0);
    endfunction

    // Loader

    // One write burst of 8-byte beats. Two full-strobe beats that fill one row are written
    // together, and every other beat is a row write of its own. Returns the response.
    function bit [1:0] loader_write_burst(bit [31:0] addr, bit wrap, bit [63:0] data[$], bit [7:0] strb[$]);
      bit [31:0] beat[$];
      bit slverr;
      int n;
      slverr = 0;
      for (int i = 0; i < data.size(); i++) begin
        bit [31:0] span;
        span = 8 * data.size();
        if (wrap) beat.push_back((addr & ~(span - 1)) | ((addr + 8 * i) & (span - 1)));
        else beat.push_back(addr + 8 * i);
      end
      n = 0;
      while (n < data.size()) begin
        if (!in_tcm(beat[n])) begin
          slverr = 1;
          n++;
          continue;
        end
        if ((n + 1 < data.size()) && (strb[n] == 8'hFF) && (strb[n+1] == 8'hFF)
            && (beat[n+1][31:4] == beat[n][31:4]) && (beat[n+1][3] != beat[n][3]) && in_tcm(beat[n+1])) begin
          bit [63:0] words[2];
          bit [7:0] strobes[2];
          words[beat[n][3]] = data[n];
          words[beat[n+1][3]] = data[n+1];
          strobes = '{8'hFF, 8'hFF};
          if (loader_row_write(beat[n], words, strobes)) slverr = 1;
          n += 2;
        end else begin
          bit [63:0] words[2];
          bit [7:0] strobes[2];
          words = '{64'd0, 64'd0};
          strobes = '{8'h00, 8'h00};
          words[beat[n][3]] = data[n];
          strobes[beat[n][3]] = strb[n];
          if (loader_row_write(beat[n], words, strobes)) slverr = 1;
          n++;
        end
      end
      return slverr ? 2'b10 : 2'b00;
    endfunction

    // One row write by the loader. Returns 1 when a word was refused.
    function bit loader_row_write(bit [31:0] addr, bit [63:0] data[2], bit [7:0] strb[2]);
      bit refused;
      bit [31:0] word_addr;
      ecc_codeword_t stored[2];
      bit [63:0] image[2];
      bit unknown[2];
      bit kept[2];
      ecc_result_t result;
      int n;
      refused = 0;
      kept = '{0, 0};
      n = cbuf_find(addr);
      for (int w = 0; w < 2; w++) begin
        word_addr = {addr[31:4], 4'h0} + 8 * w;
        image[w] = image_word(word_addr);
        unknown[w] = 0;
        if (strb[w] == 8'hFF) begin
          image[w] = data[w];
          stored[w] = ecc_codeword(data[w]);
          continue;
        end

        // The row is read. A word that an entry still has to write back may be read either way.
        stored[w] = tcm_raw_read(word_addr);
        unknown[w] = tcm_unknown.exists(word_addr >> 3)
            || ((n >= 0) && !cbuf_written[n] && (tcm_stored(word_addr) != cbuf_data[n][72*w+:72]));
        if (strb[w] == 8'h00) continue;
        if (unknown[w]) ecc_unknown = 1;

        result = ecc_decode(stored[w]);
        if (!ecc_check_en) begin
          result.status = ECC_CLEAN;
          result.data = stored[w][63:0];
        end
        if (result.status == ECC_UNCORRECTABLE) begin
          refused = 1;
          kept[w] = 1;
          record_ue(word_addr, 0, 0);
          continue;
        end
        if (result.status == ECC_CORRECTED) count_ce(1, 0);
        image[w] = result.data;
        for (int b = 0; b < 8; b++) begin
          if (strb[w][b]) image[w][8*b+:8] = data[w][8*b+:8];
        end
        stored[w] = ecc_codeword(image[w]);
        unknown[w] = 0;
      end

      cbuf_clear_row(addr);
      // a refused word is left exactly as it was, so the mask does not reach it
      if (inject_mask != 0) begin
        if (!kept[0]) stored[0][71:64] ^= inject_mask[7:0];
        if (!kept[1]) stored[1][71:64] ^= inject_mask[15:8];
        inject_mask = '0;
      end
      for (int w = 0; w < 2; w++) begin
        word_addr = {addr[31:4], 4'h0} + 8 * w;
        tcm_store(word_addr, stored[w], image[w]);
        if (unknown[w]) tcm_unknown[word_addr >> 3] = 1;
        else tcm_unknown.delete(word_addr >> 3);
      end
      return refused;
    endfunction

    // One loader read beat: corrected data, or zero and SLVERR for an uncorrectable word.
    function void loader_read_beat(bit [31:0] addr, output bit [63:0] data, output bit [1:0] resp);
      ecc_result_t result;
      if (!in_tcm(addr)) begin
        data = '0;
        resp = 2'b10;
        return;
      end
      tcm_observe(addr);
      result = ecc_decode(tcm_raw_read(addr));
      if (!ecc_check_en) begin
        data = tcm_raw_read(addr);
        resp = 2'b00;
        return;
      end
      case (result.status)
        ECC_UNCORRECTABLE: begin
          record_ue(addr, 0, 0);
          data = '0;
          resp = 2'b10;
        end
        ECC_CORRECTED: begin
          count_ce(1, 0);
          data = result.data;
          resp = 2'b00;
        end
        default: begin
          data = result.data;
          resp = 2'b00;
        end
      endcase
    endfunction

    // Stores the bus image of plaintext code: the byte is encrypted with the keystream of its
    // own address under the region and key that apply now.
    function void write_plain_byte(bit [31:0] addr, bit [7:0] data);
      write_byte(addr, data ^ keystream_byte(addr));
    endfunction

    function void write_dict(int unsigned index, bit [31:0] word);
      dictionary[index[7:0]] = word;
    endfunction

    function bit [31:0] read_dict(int unsigned index);
      return dictionary[index[7:0]];
    endfunction

    // Dictionary swap

    function void write_dict_alt(int unsigned index, bit [31:0] word);
      dictionary_alt[index[7:0]] = word;
    endfunction

    function bit [31:0] read_dict_alt(int unsigned index);
      return dictionary_alt[index[7:0]];
    endfunction

    // SWAP and PENDING in cycle n. The exchange is made in the arrays as soon as both events
    // are known, which is before any bundle of the new path is expanded, so a read from before
    // the exchange takes the other array.
    function bit swap_pending(longint unsigned n);
      if (!has_decomp || !swap_ever_armed || n <= swap_arm_cycle) return 0;
      return swap_armed || (n <= swap_exchange_cycle);
    endfunction

    function bit [31:0] dict_word_at(int unsigned index, bit alt, longint unsigned n);
      bit pre;
      if (!has_decomp) return 0;
      pre = swap_exchanges != 0 && !swap_exchange_undone && n <= swap_exchange_cycle;
      return (alt != pre) ? dictionary_alt[index[7:0]] : dictionary[index[7:0]];
    endfunction

    // The arming write completed in cycle c. The testbench reports it after that cycle's clock
    // edge, so a redirect sampled in the same cycle can be known already.
    function void swap_arm(longint unsigned c);
      swap_armed = 1;
      swap_ever_armed = 1;
      swap_arm_cycle = c;
      swap_arms++;
      if (swap_redirect_seen && swap_last_redirect >= c) swap_exchange(swap_last_redirect);
    endfunction

    // an execute redirect sampled in cycle t outside reset
    function void note_redirect(longint unsigned t);
      swap_redirect_seen = 1;
      swap_last_redirect = t;
      if (swap_armed && t >= swap_arm_cycle) swap_exchange(t);
    endfunction

    protected function void swap_exchange(longint unsigned t);
      bit [31:0] word;
      foreach (dictionary[i]) begin
        word = dictionary[i];
        dictionary[i] = dictionary_alt[i];
        dictionary_alt[i] = word;
      end
      swap_armed = 0;
      swap_redirect_cycle = t;
      swap_exchange_cycle = t + 1;
      swap_exchange_undone = 0;
      swap_exchanges++;
    endfunction

    function bit swap_is_armed();
      return swap_armed;
    endfunction

    // cycles of the arming write and of the redirect of the last exchange
    function longint unsigned swap_armed_in();
      return swap_arm_cycle;
    endfunction

    function longint unsigned swap_redirect_in();
      return swap_redirect_cycle;
    endfunction

    // A reset disarms a pending swap. One that starts in the exchange cycle, or before it, comes
    // before the exchange, so that exchange is undone here.
    function void swap_reset(longint unsigned first_cycle);
      bit [31:0] word;
      if (swap_exchanges != 0 && first_cycle <= swap_exchange_cycle && !swap_exchange_undone) begin
        foreach (dictionary[i]) begin
          word = dictionary[i];
          dictionary[i] = dictionary_alt[i];
          dictionary_alt[i] = word;
        end
        swap_exchange_undone = 1;
        swap_exchanges_undone++;
      end
      swap_armed = 0;
      swap_ever_armed = 0;
      swap_redirect_seen = 0;
    endfunction

    // APB writes of the dictionary registers in their access cycle n. Each returns the expected
    // error response and applies the write when there is none. stopped_held is the state that
    // DICT needs.
    function bit dict_write(int unsigned index, bit [31:0] word, bit [3:0] strobes, bit stopped_held,
                            longint unsigned n);
      if (strobes != 4'hF) return 1;
      if (!has_decomp) return 0;
      if (!stopped_held || swap_pending(n)) return 1;
      dictionary[index[7:0]] = word;
      return 0;
    endfunction

    function bit dict_alt_write(int unsigned index, bit [31:0] word, bit [3:0] strobes, longint unsigned n);
      if (strobes != 4'hF) return 1;
      if (!has_decomp) return 0;
      if (swap_pending(n)) return 1;
      dictionary_alt[index[7:0]] = word;
      return 0;
    endfunction

    function bit dict_ctrl_write(bit [31:0] data, bit [3:0] strobes, longint unsigned n);
      if (strobes != 4'hF) return 1;
      if (!has_decomp || !data[0]) return 0;
      if (swap_pending(n)) return 1;
      swap_arm(n);
      return 0;
    endfunction

    // A read returns what the register held in its setup cycle, one before the access.
    function bit [31:0] dict_status_read(longint unsigned n);
      return {31'd0, swap_pending(n - 1)};
    endfunction

    function void set_region(int unsigned n, bit [19:0] base_page, bit [19:0] limit_page, bit enable,
                             bit static_mode, bit encrypted, bit key_slot, bit [31:0] nonce);
      regions[n].base_page = base_page;
      regions[n].limit_page = limit_page;
      regions[n].enable = enable;
      regions[n].static_mode = static_mode;
      regions[n].encrypted = encrypted;
      regions[n].key_slot = key_slot;
      regions[n].nonce = nonce;
    endfunction

    function void set_static_all(bit value);
      static_all = value;
    endfunction

    // A key loaded as a whole, as if its size and every word had been written. Bits 127:80 of an
    // 80-bit key are ignored.
    function void set_key(int unsigned slot, bit [127:0] key, bit wide = 1'b0);
      key_wide[slot] = wide;
      keys[slot] = wide ? key : {48'h0, key[79:0]};
      key_words[slot] = keys[slot];
      key_written[slot] = wide ? 4'b1111 : 4'b0111;
      key_loaded[slot] = 1;
    endfunction

    function void zeroize_key(int unsigned slot);
      keys[slot] = '0;
      key_words[slot] = '0;
      key_written[slot] = '0;
      key_loaded[slot] = 0;
      key_zeroized[slot] = 1;
    endfunction

    function bit key_size(int unsigned slot);
      return key_wide[slot];
    endfunction

    // Key registers

    // KEY_STATUS as read now
    function bit [31:0] key_status();
      if (!has_keystream) return 32'h0;
      return {26'h0, key_zeroized[1], key_zeroized[0], 2'b00, key_loaded[1], key_loaded[0]};
    endfunction

    // KEY_SIZE as read now
    function bit [31:0] key_size_register();
      if (!has_keystream) return 32'h0;
      return {30'h0, key_wide[1], key_wide[0]};
    endfunction

    // Expected read of a key register offset: KEY_STATUS and KEY_SIZE, zero for the write-only ones
    function bit [31:0] key_register_read(bit [11:0] offset);
      case (offset)
        12'h070: return key_status();
        12'h078: return key_size_register();
        default: return 32'h0;
      endcase
    endfunction

    function bit is_key_register(bit [11:0] offset);
      return (offset == 12'h074) || (offset == 12'h078) || ((offset >= 12'h080) && (offset <= 12'h09C)
                                                            && (offset[1:0] == 2'b00));
    endfunction

    // Applies a write to KEY_ZEROIZE, KEY_SIZE or a key word as the register block takes it, and
    // returns whether it gets an error response. A slot is loaded in the cycle after its last word,
    // which is before the next transfer can sample KEY_STATUS, so the model loads it at once.
    function bit key_register_write(bit [11:0] offset, bit [31:0] data, bit [3:0] strobes = 4'hF);
      int unsigned slot;
      int unsigned word;
      bit [3:0] needed;
      if (strobes != 4'hF) return 1'b1;
      if (!has_keystream) return 1'b0;

      // KEY_ZEROIZE
      if (offset == 12'h074) begin
        for (int n = 0; n < 2; n++) begin
          if (data[n] && !key_zeroized[n]) zeroize_key(n);
        end
        return 1'b0;
      end

      // KEY_SIZE: the whole write is refused when it would change a slot that has started
      if (offset == 12'h078) begin
        for (int n = 0; n < 2; n++) begin
          if ((data[n] != key_wide[n]) && ((key_written[n] != 0) || key_loaded[n] || key_zeroized[n])) begin
            return 1'b1;
          end
        end
        key_wide[0] = data[0];
        key_wide[1] = data[1];
        return 1'b0;
      end

      // key words
      slot = offset[4];
      word = offset[3:2];
      if (key_loaded[slot] || key_zeroized[slot]) return 1'b1;
      if ((word == 3) && !key_wide[slot]) return 1'b1;
      case (word)
        0: key_words[slot][31:0] = data;
        1: key_words[slot][63:32] = data;
        2: key_words[slot][95:64] = key_wide[slot] ? data : {16'h0, data[15:0]};
        default: key_words[slot][127:96] = data;
      endcase
      key_written[slot][word] = 1'b1;
      needed = key_wide[slot] ? 4'b1111 : 4'b0111;
      if ((key_written[slot] & needed) == needed) begin
        keys[slot] = key_words[slot];
        key_loaded[slot] = 1;
      end
      return 1'b0;
    endfunction

    // a bus error on the 8-byte beat that holds addr
    function void set_bus_error(bit [31:0] addr, bit value);
      bus_error_beat[addr >> 3] = value;
    endfunction

    // Address map

    function bit in_tcm(bit [31:0] addr);
      bit [32:0] offset;
      offset = {1'b0, addr} - {1'b0, tcm_start};
      return (addr >= tcm_start) && (offset < 33'(2 * longint'(bank_bytes)));
    endfunction

    // lowest-numbered enabled region holding addr, or -1
    function int region_of(bit [31:0] addr);
      for (int n = 0; n < 4; n++) begin
        if (regions[n].enable && (addr[31:12] >= regions[n].base_page)
            && (addr[31:12] <= regions[n].limit_page)) begin
          return n;
        end
      end
      return -1;
    endfunction

    function bit static_at(bit [31:0] addr);
      int n;
      n = region_of(addr);
      return static_all || ((n >= 0) && regions[n].static_mode);
    endfunction

    // external path begin

    function bit key_usable(bit slot);
      return has_keystream && key_loaded[slot] && !key_zeroized[slot];
    endfunction

    // Keystream blocks are kept by key, nonce and block index, because every byte of a bundle
    // asks for its block and a PRESENT run in the simulator is slow.
    protected bit [63:0] keystream_blocks[bit [192:0]];

    function bit [63:0] keystream_block(bit [31:0] nonce, bit [31:0] addr, bit [127:0] key, bit wide = 1'b0);
      bit [192:0] index;
      index = {wide, key, nonce, 3'b000, addr[31:3]};
      if (!keystream_blocks.exists(index)) keystream_blocks[index] = ctr_keystream(nonce, addr, key, wide);
      return keystream_blocks[index];
    endfunction

    function bit [7:0] keystream_byte(bit [31:0] addr);
      int n;
      bit [63:0] beat;
      n = region_of(addr);
      if (in_tcm(addr) || (n < 0) || !regions[n].encrypted || !key_usable(regions[n].key_slot)) begin
        return 8'h00;
      end
      beat = keystream_block(regions[n].nonce, addr, keys[regions[n].key_slot], key_wide[regions[n].key_slot]);
      return beat[8*addr[2:0]+:8];
    endfunction

    // true when the byte at addr is fetched through the cache from an encrypted region
    function bit encrypted_at(bit [31:0] addr);
      int n;
      n = region_of(addr);
      return !in_tcm(addr) && (n >= 0) && regions[n].encrypted;
    endfunction

    function bit key_loaded_now(bit slot);
      return key_loaded[slot] && !key_zeroized[slot];
    endfunction

    // the key slot of the encrypted region that holds addr can decrypt now
    function bit key_ready_at(bit [31:0] addr);
      int n;
      n = region_of(addr);
      return (n >= 0) && regions[n].encrypted && key_usable(regions[n].key_slot);
    endfunction

    // a reset of the IFU leaves both key slots empty, unlocked and 80 bits wide
    function void reset_keys();
      foreach (keys[slot]) begin
        keys[slot] = '0;
        key_wide[slot] = 0;
        key_words[slot] = '0;
        key_written[slot] = '0;
        key_loaded[slot] = 0;
        key_zeroized[slot] = 0;
      end
    endfunction

    // external path end

    // fetch fault of the parcel at addr
    function bit [2:0] parcel_fault(bit [31:0] addr);
      int n;
      if (in_tcm(addr)) begin
        return (tcm_fetch_status(addr) == ECC_UNCORRECTABLE) ? FAULT_CODE_ECC : FAULT_CODE_NONE;
      end
      if (!xip_built || !has_xip) return FAULT_CODE_REGION;
      n = region_of(addr);
      if (n < 0) return FAULT_CODE_REGION;
      if (regions[n].encrypted && !key_usable(regions[n].key_slot)) return FAULT_CODE_KEY;
      if (bus_error_beat.exists(addr >> 3) && bus_error_beat[addr >> 3]) return FAULT_CODE_BUS;
      if (cache_ue_word.exists(addr >> 3)) return FAULT_CODE_ECC;
      return FAULT_CODE_NONE;
    endfunction

    // A cache word that stays uncorrectable after its refetch (a stuck double error) delivers
    // fault 6. The test names such words, because the model keeps no cache contents.
    protected bit cache_ue_word[bit [31:0]];

    function void set_cache_ue(bit [31:0] addr, bit value);
      if (value) cache_ue_word[addr >> 3] = 1;
      else cache_ue_word.delete(addr >> 3);
    endfunction

    // parcel as the aligner sees it, after decryption
    function bit [15:0] parcel_at(bit [31:0] addr);
      bit [7:0] low;
      bit [7:0] high;
      ecc_codeword_t word;
      // A TCM word with an error is used as read with checking off, and as decoded otherwise,
      // which for three or more flipped bits can be a wrong correction.
      if (in_tcm(addr) && ((tcm_error.size() != 0) || (tcm_stuck_mask.size() != 0))) begin
        word = tcm_fetch_read(addr);
        if (ecc_check_en) word[63:0] = ecc_decode(word).data;
        return word[16*addr[2:1]+:16];
      end
      low = read_byte(addr) ^ keystream_byte(addr);
      high = read_byte(addr + 1) ^ keystream_byte(addr + 1);
      return {high, low};
    endfunction

    // Bundle decode

    function exp_bundle_t faulted_bundle(bit [31:0] addr, bit [2:0] fault);
      exp_bundle_t bundle;
      bundle = '{default: 0};
      bundle.addr = addr;
      bundle.fault = fault;
      return bundle;
    endfunction

    function bit header_illegal(bit [15:0] header);
      bit [1:0] slots_m1;
      bit [3:0] cmask;
      bit [2:0] kind;
      bit [3:0] present;
      slots_m1 = header[1:0];
      cmask = header[5:2];
      kind = header[8:6];
      present = 4'b1111 >> (3 - slots_m1);
      if (kind == KIND_RESERVED) return 1;
      if (header[11:10] == WAIT_KIND_RESERVED) return 1;
      if ((cmask & ~present) != 0) return 1;
      if (!has_decomp && (cmask != 0)) return 1;
      if ((kind != KIND_NONE) && cmask[slots_m1]) return 1;
      if ((kind != KIND_NONE) && (header[11:10] != WAIT_KIND_NONE)) return 1;
      if (header[9] && !kind_is_direct(kind)) return 1;
      if ((header[13:12] != 0) && !kind_is_transfer(kind)) return 1;
      return 0;
    endfunction

    // The bundle at addr from the memory image alone. Loop faults need the loop stack and are
    // added by peek().
    function exp_bundle_t decode(bit [31:0] addr);
      exp_bundle_t bundle;
      bit [15:0] header;
      bit [2:0] fault;
      int parcel;
      bit [31:0] last_slot;

      fault = parcel_fault(addr);
      if (fault != FAULT_CODE_NONE) return faulted_bundle(addr, fault);
      header = parcel_at(addr);

      bundle = '{default: 0};
      bundle.addr = addr;
      bundle.header = header;
      bundle.kind = header[8:6];
      bundle.hint = header[9];
      bundle.wait_kind = header[11:10];
      bundle.loop_pop = header[13:12];
      bundle.static_mode = static_at(addr);

      // slots
      parcel = 1;
      for (int slot = 0; slot <= int'(header[1:0]); slot++) begin
        bit [15:0] low;
        bit [15:0] high;
        bundle.slot_valid[slot] = 1;
        low = parcel_at(addr + 2 * parcel);
        if (header[2+slot]) begin
          bundle.slot[slot] = dictionary[low[15:8]] ^ {24'h0, low[7:0]};
          parcel = parcel + 1;
        end else begin
          high = parcel_at(addr + 2 * (parcel + 1));
          bundle.slot[slot] = {high, low};
          parcel = parcel + 2;
        end
      end
      bundle.len = 4'(parcel);
      bundle.seq_next = addr + 2 * parcel;

      // fetch faults, first faulted parcel in address order
      for (int i = 1; i < parcel; i++) begin
        fault = parcel_fault(addr + 2 * i);
        if (fault != FAULT_CODE_NONE) return faulted_bundle(addr, fault);
      end

      if (header_illegal(header)) return faulted_bundle(addr, FAULT_CODE_ILLEGAL);
      last_slot = bundle.slot[header[1:0]];
      if ((bundle.kind == KIND_LOOP) && (last_slot[31:27] != 0)) begin
        return faulted_bundle(addr, FAULT_CODE_ILLEGAL);
      end

      if (kind_is_direct(bundle.kind)) begin
        bundle.direct_target = addr + {{7{last_slot[23]}}, last_slot[23:0], 1'b0};
      end
      return bundle;
    endfunction

    // Loops

    function int unsigned loop_depth();
      return loop_stack.size();
    endfunction

    function model_loop_level_t loop_level(int unsigned level);
      return loop_stack[level];
    endfunction

    // interrupt entry takes the loop stack away, interrupt return puts one back
    function model_loop_stack_t save_loop_stack();
      model_loop_stack_t saved;
      saved = loop_stack;
      loop_stack.delete();
      return saved;
    endfunction

    function void load_loop_stack(model_loop_stack_t saved);
      loop_stack = saved;
    endfunction

    function model_loop_stack_t get_loop_stack();
      return loop_stack;
    endfunction

    function void set_lbuf_en(bit value);
      lbuf_en = value;
    endfunction

    function void clear_stacks();
      return_stack.delete();
      loop_stack.delete();
    endfunction

    // The core hands every return target to retire(), so with loops on only the return stack goes.
    function void clear_return_stack();
      return_stack.delete();
    endfunction

    function bit [2:0] loop_fault(exp_bundle_t bundle);
      return loop_fault_in(bundle, loop_stack);
    endfunction

    // loop fault of a bundle against a given stack, for the live stack and for fetch order
    function bit [2:0] loop_fault_in(exp_bundle_t bundle, model_loop_stack_t levels);
      bit [31:0] last_slot;
      if (!loops_enabled || (bundle.fault != FAULT_CODE_NONE)) return FAULT_CODE_NONE;
      last_slot = bundle.slot[bundle.header[1:0]];
      if (bundle.kind == KIND_LOOP) begin
        if (last_slot[15:0] == 0) return FAULT_CODE_LOOP;
        if (last_slot[25:16] == 0) return FAULT_CODE_LOOP;
        if (levels.size() >= LOOP_LEVEL_LIMIT) return FAULT_CODE_LOOP;
      end
      if (kind_is_transfer(bundle.kind) && (int'(bundle.loop_pop) > levels.size())) begin
        return FAULT_CODE_LOOP;
      end
      if (bundle.kind != KIND_NONE) begin
        foreach (levels[level]) begin
          if (levels[level].loop_end == bundle.seq_next) return FAULT_CODE_LOOP;
        end
      end
      return FAULT_CODE_NONE;
    endfunction

    // Where a bundle that falls through to seq_next goes: the innermost matching level above
    // count one loops back, matching levels at count one are left. The walk stops at the first
    // level that does not match, so a stack never loses an inner level under an outer one.
    function bit [31:0] loop_end_next(bit [31:0] seq_next, bit update);
      int level;
      level = loop_stack.size() - 1;
      while ((level >= 0) && (loop_stack[level].loop_end == seq_next)) begin
        if (loop_stack[level].count > 1) begin
          if (update) loop_stack[level].count = loop_stack[level].count - 1;
          return loop_stack[level].start;
        end
        if (update) void'(loop_stack.pop_back());
        level = level - 1;
      end
      return seq_next;
    endfunction

    // Architectural stream

    function void restart(bit [31:0] target);
      arch_pc = target;
      stream_ended = 0;
    endfunction

    function bit [31:0] pc();
      return arch_pc;
    endfunction

    // a faulted bundle was retired: nothing follows until restart()
    function bit ended();
      return stream_ended;
    endfunction

    function exp_bundle_t peek();
      exp_bundle_t bundle;
      bit [2:0] fault;
      bundle = decode(arch_pc);
      fault = loop_fault(bundle);
      if (fault != FAULT_CODE_NONE) return faulted_bundle(arch_pc, fault);
      return bundle;
    endfunction

    function void retire(bit taken, bit [31:0] indirect_target);
      exp_bundle_t bundle;
      bit [31:0] next;
      bit transfer_taken;
      bundle = peek();
      if (bundle.fault != FAULT_CODE_NONE) begin
        if ((bundle.fault == FAULT_CODE_ECC) && in_tcm(bundle.addr)) record_ue(bundle.addr, 0, 0);
        stream_ended = 1;
        return;
      end

      next = bundle.seq_next;
      transfer_taken = 0;
      case (bundle.kind)
        KIND_BRANCH: begin
          if (taken) next = bundle.direct_target;
          transfer_taken = taken;
        end
        KIND_JUMP: begin
          next = bundle.direct_target;
          transfer_taken = 1;
        end
        KIND_CALL: begin
          return_stack.push_back(bundle.seq_next);
          next = bundle.direct_target;
          transfer_taken = 1;
        end
        KIND_RETURN: begin
          next = (return_stack.size() > 0) ? return_stack.pop_back() : indirect_target;
          transfer_taken = 1;
        end
        KIND_INDIRECT: begin
          next = indirect_target;
          transfer_taken = 1;
        end
        KIND_LOOP: begin
          if (loops_enabled) begin
            bit [31:0] last_slot;
            model_loop_level_t level;
            last_slot = bundle.slot[bundle.header[1:0]];
            level.start = bundle.seq_next;
            level.loop_end = bundle.seq_next + 2 * last_slot[25:16];
            level.count = int'(last_slot[15:0]);
            level.buffered = last_slot[26];
            level.from_fetch = !last_slot[26] || !lbuf_en;
            loop_stack.push_back(level);
          end
        end
        default: ;
      endcase

      if (loops_enabled) begin
        if (transfer_taken) begin
          repeat (int'(bundle.loop_pop)) void'(loop_stack.pop_back());
        end else begin
          next = loop_end_next(next, 1);
        end
      end
      arch_pc = next;
    endfunction

    // Static mode predicts a direct transfer taken exactly when its hint is set. Loop ends
    // follow the loop stack, which is exact for the bundle at pc().
    function bit [31:0] static_pred_next(exp_bundle_t b);
      if (b.fault != FAULT_CODE_NONE) return b.seq_next;
      if (kind_is_direct(b.kind) && b.hint) return b.direct_target;
      if (loops_enabled && (b.addr == arch_pc) && !kind_is_transfer(b.kind)) begin
        return loop_end_next(b.seq_next, 0);
      end
      return b.seq_next;
    endfunction
  endclass

  // Static-mode timing

  typedef struct {
    bit        rst_n;
    bit        bundle_ready;
    bit        exe_valid;
    bit        exe_redirect;
    bit [31:0] exe_target;
    bit        wake;
    bit        exe_again;
  } timing_inputs_t;

  typedef struct {
    bit [31:0]       addr;
    longint unsigned cycle;
  } timing_record_t;

  // How a level's loop-backs reach the fetch stream
  typedef enum int {
    LOOP_FROM_FETCH,  // FTG loop predictor, one bubble
    LOOP_CAPTURED,    // loop buffer capture or replay, no cost
    LOOP_RESTART,     // buffered level without a capture, restarted from delivery
    LOOP_DROPPED      // capture dropped for its content, one restart and then from fetch
  } loop_mode_e;

  typedef struct {
    bit [31:0]   start;
    bit [31:0]   loop_end;
    int unsigned count;
    bit          buffered;
    loop_mode_e  mode;
    bit          looped;  // has looped back since its capture began
  } timing_loop_level_t;

  typedef timing_loop_level_t timing_loop_stack_t[$];

  // Cycle-exact model of the cut, X and D stages for TCM code in static mode. The testbench
  // calls expect_valid() and expect_bundle() for the port values of the current cycle, then
  // step() once with the inputs of that cycle.
  class gsi_timing_model;
    protected gsi_model model;
    protected longint unsigned cycle;

    // fetch side
    protected bit fetch_on;
    protected bit [31:0] fetch_pc;
    protected longint unsigned earliest_cut;
    protected bit fetch_ended;
    protected bit parked;
    protected longint unsigned park_start;
    protected bit wake_latch;

    // Every cut bundle gets a serial number. We keep the serials of the wait bundles whose
    // park has been released, by the latch or by a wake in a parked cycle, until they complete.
    // A redirect that drops any of them sets the latch again, and several can be in flight.
    protected int unsigned next_serial;
    protected int unsigned park_serial;
    protected int unsigned latch_parks[$];

    // stages and the in-flight queue
    protected bit x_valid;
    protected exp_bundle_t x_bundle;
    protected int unsigned x_serial;
    protected bit d_valid;
    protected exp_bundle_t d_bundle;
    protected int unsigned d_serial;
    protected bit d_logged;
    protected bit shown_valid;
    protected int unsigned shown_serial;
    protected longint unsigned shown_cycle;
    protected int unsigned inflight[$];

    // The fall-through bundle of a replay is fetched before the replay starts. It reads
    // CTRL.LBUF_EN there, in the cycle the first replayed bundle is cut here, and a wait bundle
    // there parks only from its first presentation.
    protected bit ft_sample_pending;
    protected bit ft_lbuf_en;
    protected bit ft_next;
    protected bit park_at_present;

    // The bundles after that fall-through bundle follow the cut rules as if it had been cut two
    // cycles before it is presented, which backpressure can make later than its cut here.
    protected bit x_fall_through;
    protected int unsigned x_fall_through_gap;

    // Loops in fetch order. A bundle that needs a loop restart carries the stack to resume with.
    protected timing_loop_level_t fstack[$];
    protected int unsigned capture_bundles;
    protected bit x_restart;
    protected bit [31:0] x_restart_target;
    protected timing_loop_level_t x_restart_stack[$];
    protected bit d_restart;
    protected bit [31:0] d_restart_target;
    protected timing_loop_level_t d_restart_stack[$];

    // Delivery of a loop end to the loop start presented, for a loop-back the front end did not
    // predict. The loop start is presented in cycle d+4 for a delivery in cycle d.
    int unsigned loop_restart_cycles = 4;
    protected longint unsigned restart_floor;
    int unsigned loop_restarts;
    int unsigned captures_dropped;
    int unsigned replay_loop_backs;
    int unsigned fetch_loop_backs;

    // A bundle retried for a correctable error sits in X for one cycle and is dropped there.
    protected bit x_retry;
    protected bit [31:0] x_retry_rows[$];
    int unsigned retries;

    // A retried fall-through of a replay is decided in its real first X cycle, the cycle after the
    // first replayed bundle is cut here. What it costs depends on when decode accepts the loop
    // end that starts the replay, so we keep that bundle's serial and acceptance cycle.
    protected bit ft_loop_end_valid;
    protected int unsigned ft_loop_end_serial;
    protected bit ft_loop_end_taken;
    protected longint unsigned ft_loop_end_accept;
    protected longint unsigned ft_first_x;
    protected bit ft_retry_wait;
    protected int unsigned ft_retry_serial;
    protected int unsigned ft_retry_gap;

    // The fall-through's retry is decided in its first X cycle, so its rows are entered and counted
    // there, before the replay, and a redirect or loop restart in that cycle drops the decision.
    protected bit [31:0] ft_pc;
    protected bit ft_decided;
    protected bit ft_decision_pending;
    protected bit ft_retried;
    protected bit [31:0] ft_rows[$];
    int unsigned fall_through_retries[3];  // by case, loop end accepted in x or earlier, x+1, later

    // After a retry that read the fall-through's block before the replay, a successor that needs
    // a packet outside that block is cut two cycles after the fall-through at the earliest.
    protected bit ft_block_check;
    protected bit [31:0] ft_block_base;

    // No TCM read is made while the initialization runs, so nothing is cut before this cycle.
    protected longint unsigned tcm_ready_cycle;
    protected bit init_at_release;

    // a cut bundle that is outside the static TCM timing rules
    bit out_of_scope;
    bit trace;
    timing_record_t presented_log[$];

    function new(gsi_model source_model);
      model = source_model;
      reset();
      cycle = 0;
    endfunction

    function void reset();
      fetch_on = 0;
      fetch_pc = 32'h0;
      earliest_cut = 0;
      fetch_ended = 0;
      parked = 0;
      park_start = 0;
      wake_latch = 0;
      next_serial = 0;
      shown_valid = 0;
      park_serial = 0;
      latch_parks.delete();
      x_valid = 0;
      x_serial = 0;
      d_valid = 0;
      d_serial = 0;
      d_logged = 0;
      inflight.delete();
      out_of_scope = 0;
      fstack.delete();
      capture_bundles = 0;
      restart_floor = 0;
      x_restart = 0;
      d_restart = 0;
      ft_sample_pending = 0;
      ft_lbuf_en = 1;
      ft_next = 0;
      park_at_present = 0;
      x_fall_through = 0;
      x_fall_through_gap = 0;
      loop_restarts = 0;
      captures_dropped = 0;
      replay_loop_backs = 0;
      fetch_loop_backs = 0;
      x_retry = 0;
      x_retry_rows.delete();
      retries = 0;
      ft_loop_end_valid = 0;
      ft_loop_end_taken = 0;
      ft_retry_wait = 0;
      ft_block_check = 0;
      ft_decided = 0;
      ft_decision_pending = 0;
      ft_retried = 0;
      ft_rows.delete();
      fall_through_retries = '{0, 0, 0};
      tcm_ready_cycle = 0;
    endfunction

    // An initialization whose rows are written from the given cycle on: cycle 0 after a reset,
    // and after ECC_CTRL.INIT written in cycle t with the loader idle, cycle t+1.
    function void start_init(longint unsigned first_cycle);
      tcm_ready_cycle = first_cycle + model.tcm_rows() + 1;
    endfunction

    // X is emptied by a redirect or a loop restart. A retry decided in the cycle of either is
    // dropped with its bundle and makes no entry, and so is a fall-through's decision.
    protected function void drop_x();
      x_valid = 0;
      x_retry = 0;
      ft_retry_wait = 0;
      ft_decided = 0;
      ft_decision_pending = 0;
      ft_loop_end_valid = 0;
      ft_block_check = 0;
    endfunction

    // The front end is parked on a wait bundle that was delivered and has resolved, so a wake
    // before the next redirect, or in its cycle, releases that park and is not latched.
    function void start_parked();
      parked = 1;
      park_start = cycle;
      park_at_present = 0;
      park_serial = next_serial;
      next_serial = next_serial + 1;
    endfunction

    function longint unsigned now();
      return cycle;
    endfunction

    function bit expect_valid();
      return d_valid && (inflight.size() < INFLIGHT_LIMIT);
    endfunction

    function exp_bundle_t expect_bundle();
      return d_bundle;
    endfunction

    function bit expect_parked();
      return parked;
    endfunction

    // after reset before the first redirect, or parked
    function bit expect_held();
      return !fetch_on || parked;
    endfunction

    function bit expect_wake_latch();
      return wake_latch;
    endfunction

    function int unsigned expect_unresolved();
      return inflight.size();
    endfunction

    // loops

    function timing_loop_stack_t fetch_loop_stack();
      return fstack;
    endfunction

    protected function model_loop_stack_t fstack_as_model();
      model_loop_stack_t levels;
      model_loop_level_t level;
      foreach (fstack[i]) begin
        level.start = fstack[i].start;
        level.loop_end = fstack[i].loop_end;
        level.count = fstack[i].count;
        level.buffered = fstack[i].buffered;
        level.from_fetch = fstack[i].mode == LOOP_FROM_FETCH;
        levels.push_back(level);
      end
      return levels;
    endfunction

    // After a redirect the stack is the architectural one, and every buffered level has lost
    // its capture. The redirect reads CTRL.LBUF_EN for each level, in its own cycle.
    protected function void fstack_from_model();
      model_loop_stack_t levels;
      timing_loop_level_t level;
      levels = model.get_loop_stack();
      fstack.delete();
      foreach (levels[i]) begin
        level.start = levels[i].start;
        level.loop_end = levels[i].loop_end;
        level.count = levels[i].count;
        level.buffered = levels[i].buffered;
        level.mode = (levels[i].buffered && model.lbuf_en) ? LOOP_RESTART : LOOP_FROM_FETCH;
        level.looped = 0;
        fstack.push_back(level);
      end
      capture_bundles = 0;
    endfunction

    protected function bit capture_active();
      foreach (fstack[i]) begin
        if (fstack[i].mode == LOOP_CAPTURED) return 1;
      end
      return 0;
    endfunction

    protected function bit replaying();
      foreach (fstack[i]) begin
        if ((fstack[i].mode == LOOP_CAPTURED) && fstack[i].looped) return 1;
      end
      return 0;
    endfunction

    // A dropped capture leaves its levels waiting for a restart at their next loop-back. After a
    // dictionary or region write they are captured again there, and after an overflow, a control
    // transfer or an unbuffered setup in the body they run from fetch.
    function void drop_capture(bit for_content = 0);
      foreach (fstack[i]) begin
        if (fstack[i].mode == LOOP_CAPTURED) begin
          fstack[i].mode = for_content ? LOOP_DROPPED : LOOP_RESTART;
          fstack[i].looped = 0;
        end
      end
      capture_bundles = 0;
      captures_dropped = captures_dropped + 1;
    endfunction

    // Loop rules at the cut of a bundle that is not faulted. Returns the next fetch address and
    // sets the gap to its earliest cut.
    protected function bit [31:0] cut_loops(exp_bundle_t bundle, bit predicted_taken, bit fall_through,
                                            output int unsigned gap);
      bit replayed;
      bit lbuf_en;
      bit [31:0] next;
      gap = 1;
      replayed = replaying();
      lbuf_en = fall_through ? ft_lbuf_en : model.lbuf_en;
      next = cut_levels(bundle, predicted_taken, replayed, lbuf_en, gap);
      if (replayed && !replaying()) ft_next = 1;
      return next;
    endfunction

    protected function bit [31:0] cut_levels(exp_bundle_t bundle, bit predicted_taken, bit replayed, bit lbuf_en,
                                             inout int unsigned gap);
      bit [31:0] last_slot;
      int level;
      timing_loop_level_t pushed;

      // capture size and content
      if (capture_active() && !replayed) begin
        capture_bundles = capture_bundles + 1;
        if (kind_is_transfer(bundle.kind) || (capture_bundles > LOOP_BUFFER_BUNDLES)) drop_capture(1);
      end

      if (bundle.kind == KIND_LOOP) begin
        last_slot = bundle.slot[bundle.header[1:0]];
        pushed.start = bundle.seq_next;
        pushed.loop_end = bundle.seq_next + 2 * last_slot[25:16];
        pushed.count = int'(last_slot[15:0]);
        pushed.buffered = last_slot[26];
        pushed.looped = 0;
        // a setup that runs from fetch drops a capture in progress, not a replay
        if (capture_active() && !(last_slot[26] && lbuf_en) && !replaying()) begin
          drop_capture(1);
        end
        if (capture_active()) begin
          pushed.mode = LOOP_CAPTURED;
        end else if (last_slot[26] && lbuf_en) begin
          pushed.mode = LOOP_CAPTURED;
          capture_bundles = 0;
        end else begin
          // a from-fetch setup that loops corrects the front end to its start from X
          pushed.mode = LOOP_FROM_FETCH;
          if (pushed.count > 1) gap = 3;
        end
        fstack.push_back(pushed);
        return bundle.seq_next;
      end

      if (predicted_taken) begin
        repeat (int'(bundle.loop_pop)) void'(fstack.pop_back());
        return bundle.seq_next;
      end

      level = fstack.size() - 1;
      while ((level >= 0) && (fstack[level].loop_end == bundle.seq_next)) begin
        if (fstack[level].count > 1) break;
        void'(fstack.pop_back());
        level = level - 1;
      end
      if ((level < 0) || (fstack[level].loop_end != bundle.seq_next)) return bundle.seq_next;

      // loop-back of fstack[level]
      fstack[level].count = fstack[level].count - 1;
      case (fstack[level].mode)
        LOOP_CAPTURED: begin
          if (!replayed) begin
            ft_sample_pending = 1;
            ft_loop_end_valid = 1;
            ft_loop_end_serial = x_serial;
            ft_loop_end_taken = 0;
            ft_pc = bundle.seq_next;
          end
          fstack[level].looped = 1;
          replay_loop_backs = replay_loop_backs + 1;
          return fstack[level].start;
        end
        LOOP_FROM_FETCH: begin
          fetch_loop_backs = fetch_loop_backs + 1;
          // the end of a replay hands over to fetch with the successor already fetched
          gap = replayed ? 1 : 2;
          return fstack[level].start;
        end
        default: begin
          // The front end runs on past the end, and the delivery of this bundle restarts it at
          // the loop start with a new capture of the level.
          x_restart = 1;
          x_restart_target = fstack[level].start;
          x_restart_stack = fstack;
          x_restart_stack[level].mode = (fstack[level].mode == LOOP_DROPPED) ? LOOP_FROM_FETCH : LOOP_CAPTURED;
          x_restart_stack[level].looped = 0;
          void'(fstack.pop_back());
          return bundle.seq_next;
        end
      endcase
    endfunction

    protected function void cut();
      exp_bundle_t bundle;
      exp_bundle_t successor;
      bit [31:0] next;
      int unsigned gap;
      bit fall_through;
      bit replayed;
      bit retry;
      if (ft_sample_pending) begin
        ft_lbuf_en = model.lbuf_en;
        ft_sample_pending = 0;
        ft_first_x = cycle + 1;
        ft_decided = 0;
        ft_retried = model.tcm_retry(ft_pc, ft_rows);
        ft_decision_pending = 1;
      end
      fall_through = ft_next;
      ft_next = 0;
      bundle = model.decode(fetch_pc);
      if (model.loops_enabled && (model.loop_fault_in(bundle, fstack_as_model()) != FAULT_CODE_NONE)) begin
        bundle = model.faulted_bundle(fetch_pc, FAULT_CODE_LOOP);
      end
      if (trace) begin
        $display("timing %0d: cut 0x%08h%s, stack depth %0d, capture %0d, replay %0d", cycle, fetch_pc,
                 fall_through ? " (fall-through of a replay)" : "", fstack.size(), capture_active(), replaying());
      end
      replayed = model.loops_enabled && replaying();

      // A fall-through was decided before the replay. With the loop end accepted in x+1 its retry
      // read the block then, so it is cut when the last replayed bundle is accepted, or in the
      // next cycle if that already was.
      if (fall_through && ft_decided && (fetch_pc != ft_pc)) out_of_scope = 1;
      if (fall_through && ft_decided && ft_retried) begin
        if (trace) $display("timing %0d: fall-through 0x%08h retried, case %0d", cycle, fetch_pc, ft_retry_case());
        fall_through_retries[ft_retry_case() - 1] = fall_through_retries[ft_retry_case() - 1] + 1;
      end
      if (fall_through && ft_decided && ft_retried && (ft_retry_case() == 2)) begin
        ft_decided = 0;
        ft_next = 1;
        ft_block_check = 1;
        ft_block_base = {fetch_pc[31:4], 4'h0};
        if (d_valid && (d_serial == next_serial - 1)) begin
          ft_retry_wait = 1;
          ft_retry_serial = d_serial;
          ft_retry_gap = 0;
          earliest_cut = '1;
        end else begin
          earliest_cut = cycle + 1;
        end
        return;
      end

      x_bundle = bundle;
      x_valid = 1;
      x_serial = next_serial;
      x_restart = 0;
      next_serial = next_serial + 1;
      if (!model.in_tcm(fetch_pc)) out_of_scope = 1;

      // A retried bundle changes no state and is cut again two cycles after its X cycle. A
      // replayed bundle comes from the loop buffer, which has no check bits. A fall-through
      // retried with the loop end accepted in x or earlier made its entries before the replay.
      if (fall_through && ft_decided) begin
        retry = ft_retried && (ft_retry_case() == 1);
        x_retry_rows.delete();
        ft_decided = 0;
      end else begin
        retry = !replayed && model.tcm_retry(fetch_pc, x_retry_rows);
        if (retry) retries = retries + 1;
      end
      if (retry) begin
        if (trace) $display("timing %0d: 0x%08h retried for a corrected error", cycle, fetch_pc);
        x_retry = 1;
        ft_next = fall_through;
        earliest_cut = cycle + 3;
        // A fall-through whose last replayed bundle is still in D is cut two cycles after its
        // acceptance. A replayed wait bundle can be accepted before this cut.
        if (fall_through && d_valid && (d_serial == x_serial - 1)) begin
          ft_retry_wait = 1;
          ft_retry_serial = d_serial;
          ft_retry_gap = 2;
          earliest_cut = '1;
        end
        x_fall_through = 0;
        if (model.ecc_unknown) out_of_scope = 1;
        return;
      end
      if (model.ecc_unknown) out_of_scope = 1;

      next = bundle.seq_next;
      gap = 1;
      if (model.loops_enabled && (bundle.fault == FAULT_CODE_NONE) && bundle.static_mode) begin
        next = cut_loops(bundle, kind_is_direct(bundle.kind) && bundle.hint, fall_through, gap);
      end

      if (bundle.fault != FAULT_CODE_NONE) begin
        fetch_ended = 1;
      end else if (!bundle.static_mode) begin
        out_of_scope = 1;
        fetch_pc = bundle.seq_next;
        earliest_cut = cycle + 1;
      end else if ((bundle.wait_kind == WAIT_KIND_SLEEP) || (bundle.wait_kind == WAIT_KIND_FRAME)) begin
        // The correction with park is raised in X (cycle + 1), parked from the cycle after, on
        // the predicted successor. A replayed wait bundle parks the replay in the same cycle.
        fetch_pc = next;
        parked = 1;
        park_start = fall_through ? '1 : cycle + 2;
        park_at_present = fall_through;
        park_serial = x_serial;
        earliest_cut = cycle + 3;
        // A replayed wait bundle parks one cycle after the bundle before it is first presented.
        // Under backpressure that can be before its cut here, and a wake latched since then has
        // released it already.
        if (replayed && shown_valid && (shown_serial + 1 == x_serial) && (shown_cycle + 1 < park_start)) begin
          park_start = shown_cycle + 1;
          if ((park_start <= cycle) && wake_latch) begin
            latch_parks.push_back(x_serial);
            wake_latch = 0;
            parked = 0;
            earliest_cut = (cycle + 1 > restart_floor) ? cycle + 1 : restart_floor;
          end
        end
      end else if (kind_is_direct(bundle.kind) && bundle.hint) begin
        fetch_pc = bundle.direct_target;
        earliest_cut = cycle + 3;
      end else begin
        fetch_pc = next;
        earliest_cut = cycle + gap;
      end
      if (fall_through && ft_block_check) begin
        ft_block_check = 0;
        successor = model.decode(fetch_pc);
        if (!fetch_ended && ((fetch_pc < ft_block_base) || (successor.seq_next > ft_block_base + 32))
            && (earliest_cut < cycle + 2)) begin
          earliest_cut = cycle + 2;
        end
      end
      x_fall_through = fall_through;
      x_fall_through_gap = 32'(earliest_cut - cycle);
    endfunction

    // loop end accepted in x or before (1), in x+1 (2), later (3)
    protected function int unsigned ft_retry_case();
      if (!ft_loop_end_valid || !ft_loop_end_taken || (ft_loop_end_accept <= ft_first_x)) return 1;
      if (ft_loop_end_accept == ft_first_x + 1) return 2;
      return 3;
    endfunction

    protected function bit holds(int unsigned serial);
      if (x_valid && (x_serial == serial)) return 1;
      if (d_valid && (d_serial == serial)) return 1;
      foreach (inflight[i]) begin
        if (inflight[i] == serial) return 1;
      end
      return 0;
    endfunction

    protected function void complete(int unsigned serial);
      foreach (latch_parks[i]) begin
        if (latch_parks[i] == serial) begin
          latch_parks.delete(i);
          return;
        end
      end
    endfunction

    protected function bit dropped_by_redirect(int unsigned serial, timing_inputs_t in);
      if (x_valid && (x_serial == serial)) return 1;
      if (d_valid && (d_serial == serial)) return 1;
      foreach (inflight[i]) begin
        // the resolved bundle itself is dropped only when it runs again
        if ((inflight[i] == serial) && ((i != 0) || !in.exe_valid || in.exe_again)) return 1;
      end
      return 0;
    endfunction

    // A loop restart flushes the front end like a redirect, in the cycle of the delivery. A wait
    // bundle that still waits for its wake parks the restart on the loop start.
    protected function void loop_restart();
      bit still_parked;
      still_parked = parked && (park_serial == d_serial);
      foreach (latch_parks[i]) begin
        if (x_valid && (latch_parks[i] == x_serial)) wake_latch = 1;
      end
      drop_x();
      x_restart = 0;
      d_restart = 0;
      ft_sample_pending = 0;
      ft_next = 0;
      park_at_present = 0;
      x_fall_through = 0;
      parked = still_parked;
      fetch_ended = 0;
      fetch_pc = d_restart_target;
      earliest_cut = cycle + loop_restart_cycles - 2;
      restart_floor = earliest_cut;
      fstack = d_restart_stack;
      capture_bundles = 0;
      loop_restarts = loop_restarts + 1;
    endfunction

    protected function void wake(bit event_now);
      if (parked && (cycle >= park_start) && (event_now || wake_latch)) begin
        if (holds(park_serial)) latch_parks.push_back(park_serial);
        wake_latch = 0;
        parked = 0;
        earliest_cut = (cycle + 1 > restart_floor) ? cycle + 1 : restart_floor;
      end else if (event_now) begin
        wake_latch = 1;
      end
    endfunction

    function void step(timing_inputs_t in);
      bit presented;
      bit accepted;

      if (!in.rst_n) begin
        reset();
        init_at_release = 1;
        cycle = cycle + 1;
        return;
      end
      if (init_at_release) begin
        start_init(cycle);
        init_at_release = 0;
      end

      presented = expect_valid();
      if (presented && !d_logged) begin
        presented_log.push_back('{addr: d_bundle.addr, cycle: cycle});
        d_logged = 1;
        shown_valid = 1;
        shown_serial = d_serial;
        shown_cycle = cycle;
        if (park_at_present && parked && (d_serial == park_serial)) begin
          park_start = cycle;
          park_at_present = 0;
        end
      end

      // A wake in a redirect cycle is taken first. The redirect then drops every stage,
      // including the bundle presented now.
      if (in.exe_redirect) begin
        wake(in.wake);
        foreach (latch_parks[i]) begin
          if (dropped_by_redirect(latch_parks[i], in)) wake_latch = 1;
        end
        latch_parks.delete();
        drop_x();
        d_valid = 0;
        d_logged = 0;
        x_restart = 0;
        d_restart = 0;
        ft_sample_pending = 0;
        ft_next = 0;
        park_at_present = 0;
        x_fall_through = 0;
        inflight.delete();
        parked = 0;
        fetch_ended = 0;
        fetch_on = 1;
        fetch_pc = in.exe_target;
        earliest_cut = cycle + 2;
        if (model.loops_enabled) fstack_from_model();
        cycle = cycle + 1;
        return;
      end

      // delivery and resolve
      accepted = presented && in.bundle_ready;
      if (in.exe_valid && (inflight.size() > 0)) complete(inflight.pop_front());
      if (accepted) begin
        inflight.push_back(d_serial);
        d_valid = 0;
        d_logged = 0;
        if (ft_loop_end_valid && (d_serial == ft_loop_end_serial)) begin
          ft_loop_end_taken = 1;
          ft_loop_end_accept = cycle;
        end
        if (ft_retry_wait && (d_serial == ft_retry_serial)) begin
          earliest_cut = cycle + ft_retry_gap;
          ft_retry_wait = 0;
        end
        if (d_restart) loop_restart();
      end

      wake(in.wake);

      // the fall-through's rows entered in its first X cycle
      if (ft_decision_pending && (cycle == ft_first_x)) begin
        ft_decision_pending = 0;
        ft_decided = 1;
        if (ft_retried) begin
          if (trace) $display("timing %0d: fall-through 0x%08h retried in its first X cycle", cycle, ft_pc);
          model.tcm_retry_enter(ft_rows);
          retries = retries + 1;
          if (model.ecc_unknown) out_of_scope = 1;
        end
      end

      // a retried bundle makes its entries and leaves X without moving on
      if (x_valid && x_retry) begin
        model.tcm_retry_enter(x_retry_rows);
        if (model.ecc_unknown) out_of_scope = 1;
        x_valid = 0;
        x_retry = 0;
      end

      // X to D
      if (x_valid && !d_valid) begin
        d_bundle = x_bundle;
        d_serial = x_serial;
        d_valid = 1;
        d_logged = 0;
        d_restart = x_restart;
        d_restart_target = x_restart_target;
        d_restart_stack = x_restart_stack;
        x_valid = 0;
        x_restart = 0;

        // presented in the next cycle, so taken as cut in the one before this
        if (x_fall_through && (cycle - 1 + x_fall_through_gap > earliest_cut)) begin
          earliest_cut = cycle - 1 + x_fall_through_gap;
        end
        x_fall_through = 0;
      end

      // cut into X
      if (!x_valid && fetch_on && !fetch_ended && !parked && (cycle >= earliest_cut)
          && (cycle >= tcm_ready_cycle)) begin
        cut();
      end

      cycle = cycle + 1;
    endfunction
  endclass

endpackage
