// Unit testbench of the keystream engine

module tb_keystream;
  import gsi_pkg::*;
  import gsi_model_pkg::present80_encrypt;
  import gsi_model_pkg::present128_encrypt;
  import gsi_model_pkg::ctr_keystream;

  localparam int HALF_PERIOD = 5;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int LATENCY = KS_STAGES;

  // clock, reset and watchdog
  logic clk;
  logic rst_n;
  int   cycle;
  int   errors;

  initial begin
    clk = 1'b0;
    forever #HALF_PERIOD clk = ~clk;
  end


  // DUT
  logic                                       key_write_valid;
  key_write_t                                 key_write;
  logic       [KEY_SLOTS-1:0]                 zeroize;
  logic       [KEY_SLOTS-1:0]                 key_size;
  logic       [KEY_SLOTS-1:0]                 key_started;
  logic       [KEY_SLOTS-1:0]                 key_loaded;
  logic       [KEY_SLOTS-1:0]                 key_zeroized;
  logic                                       issue_valid;
  xread_t                                     issue;
  logic       [   XREADS-1:0][LINE_BEATS-1:0] entry_done;
  logic       [   XREADS-1:0][LINE_BEATS-1:0] entry_killed;
  beat_t      [   XREADS-1:0][LINE_BEATS-1:0] entry_data;

  gsi_keystream u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_key_write_valid(key_write_valid),
      .i_key_write      (key_write),
      .i_zeroize        (zeroize),
      .i_key_size       (key_size),
      .o_key_started    (key_started),
      .o_key_loaded     (key_loaded),
      .o_key_zeroized   (key_zeroized),
      .i_issue_valid    (issue_valid),
      .i_issue          (issue),
      .o_entry_done     (entry_done),
      .o_entry_killed   (entry_killed),
      .o_entry_data     (entry_data)
  );

  task automatic expect_true(bit condition, string message);
    if (!condition) begin
      errors++;
      if (errors < 20) $display("ERROR cycle %0d: %s", cycle, message);
    end
  endtask

  // key slots as the interface document gives them
  bit [127:0] model_key     [KEY_SLOTS];
  bit [  3:0] model_words   [KEY_SLOTS];
  bit         model_zeroized[KEY_SLOTS];
  bit         model_loaded  [KEY_SLOTS];
  bit         model_started [KEY_SLOTS];

  // reads in the engine, one per ID
  typedef struct {
    bit        active;
    int        issued;
    bit [31:0] nonce;
    bit [31:0] addr;
    bit        slot;
    bit [127:0] key;
    bit        wide;
    bit        killed;
    bit        cleared;  // killed by a zeroize while in flight, so it holds no keystream
    bit        after_clear;  // issued on an ID whose last read was cleared
  } read_t;

  read_t reads[XREADS];
  int    last_encrypted;
  int    blocks_done;
  int    killed_done;
  int    per_cycle_max;
  int    busy_cycles;
  int    wide_blocks;
  int    size_changes;  // blocks whose size differs from the block of the cycle before
  int    last_block_size;
  int    last_block_cycle;

  function automatic void model_reset();
    for (int slot = 0; slot < KEY_SLOTS; slot++) begin
      model_key[slot]      = '0;
      model_words[slot]    = '0;
      model_zeroized[slot] = 1'b0;
      model_loaded[slot]   = 1'b0;
      model_started[slot]  = 1'b0;
    end
    foreach (reads[id]) begin
      reads[id].active  = 1'b0;
      reads[id].cleared = 1'b0;
    end
    last_encrypted = -100;
    last_block_cycle = -100;
  endfunction

  // Checks and model update at every clock edge, from the values of the cycle that ends. The
  // cycle count moves on after them, so stimulus driven after an edge sees the new cycle.
  bit        untracked;
  bit [63:0] forced_block;

  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: no end after %0d cycles", cycle);
    if (rst_n) begin
      int new_done;
      new_done = 0;
      for (int slot = 0; slot < KEY_SLOTS; slot++) begin
        expect_true(key_loaded[slot] == model_loaded[slot], $sformatf(
                    "slot %0d loaded %0b, expected %0b", slot, key_loaded[slot], model_loaded[slot]
                    ));
        expect_true(
            key_zeroized[slot] == model_zeroized[slot], $sformatf(
            "slot %0d zeroized %0b, expected %0b", slot, key_zeroized[slot], model_zeroized[slot]));
        // The register block refuses a size change once a word has been written. A zeroized slot
        // refuses it anyway, so started is free there.
        if (!model_zeroized[slot]) begin
          expect_true(key_started[slot] == model_started[slot], $sformatf(
                      "slot %0d started %0b, expected %0b", slot, key_started[slot], model_started[slot]));
        end
      end

      // entries of the reads in flight
      for (int id = 0; id < XREADS; id++) begin
        if (reads[id].active) begin
          for (int pos = 0; pos < LINE_BEATS; pos++) begin
            int        ready_at;
            bit [31:0] addr;
            ready_at = reads[id].issued + LATENCY + pos;
            addr = {reads[id].addr[31:5], 2'(reads[id].addr[4:3] + pos), 3'b000};
            expect_true(entry_killed[id][pos] == reads[id].killed, $sformatf(
                        "id %0d position %0d killed %0b, expected %0b",
                        id,
                        pos,
                        entry_killed[id][pos],
                        reads[id].killed
                        ));
            // no keystream of a zeroized key stays in an entry, done or not, also after the
            // entry is issued again and before its new block is done
            if (reads[id].cleared || (reads[id].after_clear && !entry_done[id][pos])) begin
              expect_true(entry_data[id][pos] == '0, $sformatf(
                          "id %0d position %0d keeps keystream after a zeroize", id, pos));
            end
            if (cycle < ready_at) begin
              expect_true(!entry_done[id][pos], $sformatf(
                          "id %0d position %0d done before cycle %0d", id, pos, ready_at));
            end else begin
              expect_true(entry_done[id][pos], $sformatf(
                          "id %0d position %0d not done in cycle %0d", id, pos, ready_at));
              if (reads[id].killed) begin
                expect_true(entry_data[id][pos] == '0, $sformatf(
                            "id %0d position %0d killed with data", id, pos));
              end else begin
                bit [63:0] expected;
                expected = ctr_keystream(reads[id].nonce, addr, reads[id].key, reads[id].wide);
                expect_true(entry_data[id][pos] == expected, $sformatf(
                            "id %0d position %0d keystream %016h, expected %016h",
                            id,
                            pos,
                            entry_data[id][pos],
                            expected
                            ));
              end
              if (cycle == ready_at) begin
                new_done++;
                blocks_done++;
                if (reads[id].killed) killed_done++;
                if (reads[id].wide) wide_blocks++;
                if (cycle == last_block_cycle + 1 && int'(reads[id].wide) != last_block_size) size_changes++;
                last_block_cycle = cycle;
                last_block_size  = int'(reads[id].wide);
              end
            end
          end
          if (cycle >= reads[id].issued + LATENCY + LINE_BEATS - 1) reads[id].active = 1'b0;
        end
      end
      expect_true(new_done <= 1, "more than one block finished in a cycle");
      if (new_done == 1) busy_cycles++;


      // a zeroize kills every read of its slot from the next cycle
      for (int slot = 0; slot < KEY_SLOTS; slot++) begin
        if (zeroize[slot]) begin
          foreach (reads[id]) begin
            if (reads[id].active && reads[id].slot == slot) begin
              reads[id].killed  = 1;
              reads[id].cleared = 1;
            end
          end
        end
      end

      // new read
      if (issue_valid && issue.encrypted && !untracked) begin
        reads[issue.id].active = 1'b1;
        reads[issue.id].issued = cycle;
        reads[issue.id].nonce  = issue.nonce;
        reads[issue.id].addr   = {issue.line, issue.beat, 3'b000};
        reads[issue.id].slot   = issue.key_slot;
        reads[issue.id].key    = model_key[issue.key_slot];
        reads[issue.id].wide   = key_size[issue.key_slot];
        reads[issue.id].killed = !model_loaded[issue.key_slot] || zeroize[issue.key_slot];
        reads[issue.id].after_clear = reads[issue.id].cleared;
        reads[issue.id].cleared = 1'b0;
      end

      // key slots
      for (int slot = 0; slot < KEY_SLOTS; slot++) begin
        bit locked;
        bit [3:0] needed;
        locked = model_loaded[slot] || model_zeroized[slot];
        needed = key_size[slot] ? 4'b1111 : 4'b0111;
        if (key_write_valid && key_write.slot == slot && !locked && needed[key_write.word]) begin
          case (key_write.word)
            2'd0: model_key[slot][31:0] = key_write.data;
            2'd1: model_key[slot][63:32] = key_write.data;
            2'd2: model_key[slot][95:64] = key_size[slot] ? key_write.data : {16'h0, key_write.data[15:0]};
            default: model_key[slot][127:96] = key_write.data;
          endcase
          model_words[slot][key_write.word] = 1'b1;
          model_started[slot] = 1'b1;
        end
        if (zeroize[slot]) begin
          model_key[slot]      = '0;
          model_words[slot]    = '0;
          model_zeroized[slot] = 1'b1;
        end
        model_loaded[slot] = ((model_words[slot] & needed) == needed) && !model_zeroized[slot];
      end
    end
    cycle++;
  end

  // stimulus, driven away from the clock edge
  task automatic idle();
    key_write_valid = 1'b0;
    key_write       = '0;
    zeroize         = '0;
    issue_valid     = 1'b0;
    issue           = '0;
  endtask

  task automatic step(int cycles = 1);
    repeat (cycles) begin
      @(posedge clk);
      #1;
      idle();
    end
  endtask

  // The register block fixes a slot's size before its first word and keeps it until reset, so the
  // size changes only here.
  task automatic do_reset(int cycles, bit [KEY_SLOTS-1:0] sizes = '0);
    @(negedge clk);
    rst_n = 1'b0;
    idle();
    repeat (cycles) @(posedge clk);
    #1;
    model_reset();
    key_size = sizes;
    rst_n = 1'b1;
  endtask

  // W2 of an 80-bit slot carries k79..k64 in bits 15:0 and zeros above, as the register block
  // hands it on
  task automatic write_word(bit slot, bit [1:0] word, bit [31:0] data);
    key_write_valid = 1'b1;
    key_write.slot  = slot;
    key_write.word  = word;
    key_write.data  = (word == 2'd2 && !key_size[slot]) ? {16'h0, data[15:0]} : data;
    step();
  endtask

  function automatic bit [31:0] key_word(bit [127:0] key, int word);
    return key[32*word+:32];
  endfunction

  task automatic load_key(bit slot, bit [127:0] key);
    write_word(slot, 2'd0, key[31:0]);
    write_word(slot, 2'd1, key[63:32]);
    write_word(slot, 2'd2, key_size[slot] ? key[95:64] : {16'h0, key[79:64]});
    if (key_size[slot]) write_word(slot, 2'd3, key[127:96]);
  endtask

  function automatic bit [127:0] random_key();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  task automatic start_read(xid_t id, bit [31:0] nonce, bit [31:0] addr, bit slot,
                            bit encrypted = 1'b1);
    issue_valid     = 1'b1;
    issue.id        = id;
    issue.line      = addr[31:5];
    issue.beat      = addr[4:3];
    issue.encrypted = encrypted;
    issue.key_slot  = slot;
    issue.nonce     = nonce;
  endtask

  function automatic bit id_free(int id);
    return !reads[id].active;
  endfunction

  // Paper vectors. Plaintext zero is counter block zero. The all-ones plaintext cannot be a counter
  // block, so it is forced onto the pipeline input for one cycle.
  task automatic test_vectors();
    bit [63:0] ciphertexts[4];
    bit [79:0] keys[2];
    bit [63:0] plaintext;
    ciphertexts = '{
        64'h5579_C138_7B22_8445,
        64'hE72C_46C0_F594_5049,
        64'hA112_FFC7_2F68_417B,
        64'h3333_DCD3_2132_10D2
    };
    keys = '{80'h0, {80{1'b1}}};

    load_key(0, keys[0]);
    load_key(1, keys[1]);
    step();
    for (int vector = 0; vector < 4; vector++) begin
      bit [63:0] expected;
      plaintext = (vector < 2) ? 64'h0 : {64{1'b1}};
      expected  = present80_encrypt(plaintext, keys[vector%2]);
      expect_true(expected == ciphertexts[vector], $sformatf(
                  "model vector %0d gives %016h", vector, expected));
      start_read(xid_t'(vector), 32'h0, 32'h0, vector[0]);
      if (vector >= 2) begin
        // The forced block is not a counter block, so the monitor has no model for it.
        untracked = 1'b1;
        step();
        forced_block = plaintext;
        force u_dut.counter_block = forced_block;
        @(posedge clk);
        #1;
        release u_dut.counter_block;
        untracked = 1'b0;
        step(LATENCY + LINE_BEATS);
        expect_true(
            entry_data[vector][0] == ciphertexts[vector], $sformatf(
            "vector %0d: %016h, expected %016h", vector, entry_data[vector][0], ciphertexts[vector]
            ));
      end else begin
        step();
        step(LATENCY + LINE_BEATS);
        expect_true(
            entry_data[vector][0] == ciphertexts[vector], $sformatf(
            "vector %0d: %016h, expected %016h", vector, entry_data[vector][0], ciphertexts[vector]
            ));
      end
    end
  endtask

  // Writes, lock, zeroize and reset of the key slots.
  task automatic test_keylock();
    bit [79:0] first_key;
    bit [79:0] second_key;
    first_key  = {$urandom, $urandom, $urandom};
    second_key = {$urandom, $urandom, $urandom};

    // two words, a rewrite that counts, then the third word
    write_word(0, 2'd1, 32'hDEAD_BEEF);
    write_word(0, 2'd0, first_key[31:0]);
    expect_true(!key_loaded[0], "loaded after two words");
    write_word(0, 2'd1, first_key[63:32]);
    expect_true(!key_loaded[0], "loaded after a rewrite");
    key_write_valid = 1'b1;
    key_write       = '{slot: 1'b0, word: 2'd2, data: {16'h0, first_key[79:64]}};
    #1;
    expect_true(!key_loaded[0], "loaded in the cycle of the third word");
    step();
    expect_true(key_loaded[0], "not loaded in the cycle after the third word");

    // locked: later writes change nothing
    write_word(0, 2'd0, second_key[31:0]);
    write_word(0, 2'd2, {16'h0, second_key[79:64]});
    start_read(0, $urandom, {$urandom} & 32'hFFFF_FFF8, 1'b0);
    step();
    step(LATENCY + LINE_BEATS + 2);

    // a zeroize clears the slot and keeps it locked, a second one changes nothing
    zeroize = 2'b01;
    step();
    expect_true(key_zeroized[0] && !key_loaded[0], "slot 0 not zeroized");
    load_key(0, second_key);
    expect_true(!key_loaded[0], "zeroized slot loaded again");
    zeroize = 2'b01;
    step();
    start_read(1, $urandom, {$urandom} & 32'hFFFF_FFF8, 1'b0);
    step();
    step(LATENCY + LINE_BEATS + 2);

    // the other slot is untouched, and a reset unlocks both
    load_key(1, second_key);
    expect_true(key_loaded[1] && !key_zeroized[1], "slot 1 not loaded");
    do_reset(2);
    expect_true(!key_loaded[0] && !key_zeroized[0] && !key_loaded[1], "slots not cleared by reset");
    load_key(0, second_key);
    step();
    expect_true(key_loaded[0], "slot 0 not loaded after reset");
    start_read(2, $urandom, {$urandom} & 32'hFFFF_FFF8, 1'b0);
    step();
    step(LATENCY + LINE_BEATS + 2);
  endtask

  // at least one 128-bit slot, drawn after each reset of a mixed run
  function automatic bit [KEY_SLOTS-1:0] draw_sizes();
    return KEY_SLOTS'($urandom_range(1, 3));
  endfunction

  // Random traffic: encrypted reads at the closest legal spacing, plaintext reads between them,
  // and, when asked for, zeroizes, key reloads after reset and resets in mid-traffic. With
  // alternate set the encrypted reads take the two slots in turn, so the last block of one read and
  // the first block of the next come from different slots in adjacent cycles. With mixed set each
  // reset draws new slot sizes, one of them 128 bits at least.
  task automatic test_random(int cycles, int zeroize_weight, int reset_weight, int plain_weight,
                             bit alternate = 1'b0, bit mixed = 1'b0);
    int next_id;
    int next_slot;
    next_id   = 0;
    next_slot = 0;
    if (mixed) do_reset(2, draw_sizes());
    for (int slot = 0; slot < KEY_SLOTS; slot++) load_key(slot, random_key());
    step();
    for (int count = 0; count < cycles; count++) begin
      int id;
      id = (cycle - last_encrypted >= 4) ? next_id : $urandom_range(0, XREADS - 1);
      if (cycle - last_encrypted >= 4 && id_free(id)) begin
        if ($urandom_range(0, 99) >= plain_weight) begin
          start_read(xid_t'(id), $urandom, {$urandom} & 32'hFFFF_FFF8,
                     alternate ? next_slot[0] : 1'($urandom_range(0, 1)));
          last_encrypted = cycle;
          next_id = (next_id + 1) % XREADS;
          next_slot = 1 - next_slot;
        end
      end else if ($urandom_range(0, 99) < plain_weight) begin
        start_read(xid_t'(id), $urandom, {$urandom} & 32'hFFFF_FFF8, 1'b0, 1'b0);
      end
      if ($urandom_range(0, 999) < zeroize_weight) zeroize = 2'($urandom_range(1, 3));
      step();
      if ($urandom_range(0, 999) < reset_weight) begin
        do_reset($urandom_range(1, 3), mixed ? draw_sizes() : '0);
        for (int slot = 0; slot < KEY_SLOTS; slot++) load_key(slot, random_key());
        step();
      end
    end
    step(LATENCY + LINE_BEATS + 2);
  endtask

  // The 128-bit known answer that the ports can reach (plaintext and key zero, counter block zero),
  // and one key in both sizes. The two all-ones plaintexts are not counter blocks, because bits
  // 31:29 of a block index are zero, so tb_model checks those against the model alone.
  task automatic test_vectors128();
    bit [63:0] answer80;
    bit [63:0] answer128;
    answer80  = 64'h5579_C138_7B22_8445;
    answer128 = 64'h96DB_702A_2E69_00AF;
    expect_true(present128_encrypt(64'h0, 128'h0) == answer128, "model misses the 128-bit answer");

    do_reset(2, 2'b11);
    load_key(0, 128'h0);
    load_key(1, {128{1'b1}});
    step();
    start_read(0, 32'h0, 32'h0, 1'b0);
    step();
    step(3);
    start_read(1, 32'h0, 32'h0, 1'b1);
    step();
    step(LATENCY + LINE_BEATS);
    expect_true(entry_data[0][0] == answer128, $sformatf(
                "128-bit zero key: %016h, expected %016h", entry_data[0][0], answer128));

    // the zero key as an 80-bit key in slot 0 and a 128-bit key in slot 1, blocks back to back
    do_reset(2, 2'b10);
    load_key(0, 128'h0);
    load_key(1, 128'h0);
    step();
    start_read(2, 32'h0, 32'h0, 1'b0);
    step();
    step(3);
    start_read(3, 32'h0, 32'h0, 1'b1);
    step();
    step(LATENCY + LINE_BEATS);
    expect_true(entry_data[2][0] == answer80, $sformatf(
                "80-bit zero key: %016h, expected %016h", entry_data[2][0], answer80));
    expect_true(entry_data[3][0] == answer128, $sformatf(
                "128-bit zero key after an 80-bit read: %016h, expected %016h", entry_data[3][0],
                answer128));
  endtask

  // One slot's key words in random order, with some words written first with a value that a later
  // write replaces. Each entry is a word and whether its value is the final one.
  function automatic void word_order(bit wide, output int words[$], output bit final_value[$]);
    int order[$];
    int last;
    words.delete();
    final_value.delete();
    last = wide ? 3 : 2;
    for (int word = 0; word <= last; word++) order.push_back(word);
    order.shuffle();
    foreach (order[i]) begin
      words.push_back(order[i]);
      final_value.push_back(1'b1);
    end
    repeat ($urandom_range(0, 3)) begin
      int index;
      int at;
      index = $urandom_range(0, words.size() - 1);
      while (!final_value[index]) index = $urandom_range(0, words.size() - 1);
      at = $urandom_range(0, index);
      words.insert(at, words[index]);
      final_value.insert(at, 1'b0);
    end
  endfunction

  // Keys of both sizes loaded with their words in any order and the two slots interleaved. The
  // monitor checks loaded and started in every cycle, so a slot must load in exactly the cycle
  // after its last word. Writes to a loaded slot change nothing, and a read under each slot checks
  // the key.
  task automatic test_keyload(int rounds);
    for (int round = 0; round < rounds; round++) begin
      bit [KEY_SLOTS-1:0] sizes;
      bit [127:0] keys[KEY_SLOTS];
      int words[KEY_SLOTS][$];
      bit final_value[KEY_SLOTS][$];
      sizes = KEY_SLOTS'(round);
      if (round >= 4) sizes = KEY_SLOTS'($urandom);
      do_reset($urandom_range(1, 3), sizes);
      for (int slot = 0; slot < KEY_SLOTS; slot++) begin
        keys[slot] = random_key();
        word_order(sizes[slot], words[slot], final_value[slot]);
      end

      while (words[0].size() != 0 || words[1].size() != 0) begin
        int slot;
        int word;
        bit [31:0] data;
        slot = $urandom_range(0, 1);
        if (words[slot].size() == 0) slot = 1 - slot;
        word = words[slot].pop_front();
        data = final_value[slot].pop_front() ? key_word(keys[slot], word) : $urandom;
        if (word == 2 && !sizes[slot]) data = {16'h0, keys[slot][79:64]};
        write_word(1'(slot), 2'(word), data);
        repeat ($urandom_range(0, 2)) step();
      end
      step();
      expect_true(key_loaded == 2'b11, $sformatf("round %0d: slots not loaded", round));

      // locked: words of either slot change nothing
      repeat (4) begin
        bit slot;
        slot = 1'($urandom);
        write_word(slot, sizes[slot] ? 2'($urandom_range(0, 3)) : 2'($urandom_range(0, 2)), $urandom);
      end
      start_read(0, $urandom, {$urandom} & 32'hFFFF_FFF8, 1'b0);
      step();
      step(3);
      start_read(1, $urandom, {$urandom} & 32'hFFFF_FFF8, 1'b1);
      step();
      step(LATENCY + LINE_BEATS + 2);
    end
  endtask

  // A 128-bit slot zeroized at every cycle offset from one of its read issues, while reads of the
  // two slots alternate at the closest spacing. The other slot's blocks must go on unchanged.
  task automatic test_zeroize_wide();
    int in_flight;
    int offsets;
    offsets = 0;
    for (int wide_slot = 0; wide_slot < KEY_SLOTS; wide_slot++) begin
      for (int offset = 0; offset < LATENCY + LINE_BEATS + 2; offset++) begin
        int next_id;
        int zeroize_at;
        do_reset($urandom_range(1, 3), KEY_SLOTS'(1 << wide_slot) | KEY_SLOTS'($urandom_range(0, 1) << (1 - wide_slot)));
        for (int slot = 0; slot < KEY_SLOTS; slot++) load_key(slot, random_key());
        step();
        next_id = 0;
        zeroize_at = -1;
        for (int count = 0; count < 80; count++) begin
          if (count % 4 == 0 && id_free(next_id)) begin
            bit slot;
            slot = 1'((count / 4) % 2);
            start_read(xid_t'(next_id), $urandom, {$urandom} & 32'hFFFF_FFF8, slot);
            next_id = (next_id + 1) % XREADS;
            if (count >= 16 && slot == wide_slot && zeroize_at < 0) zeroize_at = cycle + offset;
          end
          if (cycle == zeroize_at) begin
            zeroize[wide_slot] = 1'b1;
            in_flight = 0;
            foreach (reads[id]) if (reads[id].active && reads[id].slot == wide_slot) in_flight++;
            if (issue_valid && issue.key_slot == wide_slot) in_flight++;
            if (in_flight != 0) offsets++;
          end
          step();
        end
        step(LATENCY + LINE_BEATS + 2);
        expect_true(key_zeroized[wide_slot] && !key_loaded[wide_slot] && key_loaded[1-wide_slot],
                    $sformatf("slot %0d offset %0d: slot state after the zeroize", wide_slot, offset));
      end
    end
    expect_true(offsets >= 2 * (LATENCY + LINE_BEATS), $sformatf(
                "only %0d zeroizes met blocks of their slot in flight", offsets));
  endtask

  // test sequence
  string test_name;

  initial begin
    errors = 0;
    cycle = 0;
    untracked = 1'b0;
    blocks_done = 0;
    killed_done = 0;
    busy_cycles = 0;
    wide_blocks = 0;
    size_changes = 0;
    last_block_size = 0;
    rst_n = 1'b0;
    key_size = '0;
    idle();
    model_reset();
    if (!$value$plusargs("test=%s", test_name)) test_name = "vectors";
    do_reset(3);

    case (test_name)
      "vectors": test_vectors();
      "keylock": test_keylock();
      "throughput": begin
        test_random(20000, 0, 0, 0);
        expect_true(busy_cycles > 19000, $sformatf("only %0d busy cycles", busy_cycles));
      end
      "zeroize": begin
        test_random(20000, 3, 2, 30);
        expect_true(killed_done > 200, $sformatf("only %0d killed blocks", killed_done));
      end
      "vectors128": test_vectors128();
      "keyload": test_keyload(24);
      "mixed": begin
        test_random(20000, 0, 1, 0, 1'b1, 1'b1);
        expect_true(busy_cycles > 18500, $sformatf("only %0d busy cycles", busy_cycles));
        expect_true(wide_blocks > 5000, $sformatf("only %0d blocks of 128-bit slots", wide_blocks));
        expect_true(size_changes > 1000, $sformatf(
                    "only %0d blocks follow a block of the other size", size_changes));
      end
      "mixed_zeroize": begin
        test_random(20000, 3, 2, 30, 1'($urandom), 1'b1);
        expect_true(killed_done > 200, $sformatf("only %0d killed blocks", killed_done));
        expect_true(wide_blocks > 2000, $sformatf("only %0d blocks of 128-bit slots", wide_blocks));
      end
      "zeroize128": test_zeroize_wide();
      default:   expect_true(0, $sformatf("unknown test %s", test_name));
    endcase

    $display("blocks %0d, of 128-bit slots %0d, after a block of the other size %0d, killed %0d, cycles with a block out %0d",
             blocks_done, wide_blocks, size_changes, killed_done, busy_cycles);
    if (errors == 0) $display("PASSED");
    else $display("FAILED with %0d errors", errors);
    $finish;
  end

endmodule
