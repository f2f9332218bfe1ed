// Unit testbench of the keystream engine

module tb_keystream;
  import gsi_pkg::*;
  import gsi_model_pkg::present80_encrypt;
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
  bit [79:0] model_key     [KEY_SLOTS];
  bit [ 2:0] model_words   [KEY_SLOTS];
  bit        model_zeroized[KEY_SLOTS];
  bit        model_loaded  [KEY_SLOTS];

  // reads in the engine, one per ID
  typedef struct {
    bit        active;
    int        issued;
    bit [31:0] nonce;
    bit [31:0] addr;
    bit        slot;
    bit [79:0] key;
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

  function automatic void model_reset();
    for (int slot = 0; slot < KEY_SLOTS; slot++) begin
      model_key[slot]      = '0;
      model_words[slot]    = '0;
      model_zeroized[slot] = 1'b0;
      model_loaded[slot]   = 1'b0;
    end
    foreach (reads[id]) begin
      reads[id].active  = 1'b0;
      reads[id].cleared = 1'b0;
    end
    last_encrypted = -100;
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
                expected = ctr_keystream(reads[id].nonce, addr, reads[id].key);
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
        reads[issue.id].killed = !model_loaded[issue.key_slot] || zeroize[issue.key_slot];
        reads[issue.id].after_clear = reads[issue.id].cleared;
        reads[issue.id].cleared = 1'b0;
      end

      // key slots
      for (int slot = 0; slot < KEY_SLOTS; slot++) begin
        bit locked;
        locked = model_loaded[slot] || model_zeroized[slot];
        if (key_write_valid && key_write.slot == slot && !locked && key_write.word != 2'd3) begin
          case (key_write.word)
            2'd0: model_key[slot][31:0] = key_write.data;
            2'd1: model_key[slot][63:32] = key_write.data;
            default: model_key[slot][79:64] = key_write.data[15:0];
          endcase
          model_words[slot][key_write.word] = 1'b1;
        end
        if (zeroize[slot]) begin
          model_key[slot]      = '0;
          model_words[slot]    = '0;
          model_zeroized[slot] = 1'b1;
        end
        model_loaded[slot] = (&model_words[slot]) && !model_zeroized[slot];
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

  task automatic do_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    idle();
    repeat (cycles) @(posedge clk);
    #1;
    model_reset();
    rst_n = 1'b1;
  endtask

  task automatic write_word(bit slot, bit [1:0] word, bit [31:0] data);
    key_write_valid = 1'b1;
    key_write.slot  = slot;
    key_write.word  = word;
    key_write.data  = (word == 2'd2) ? {16'h0, data[15:0]} : data;
    step();
  endtask

  task automatic load_key(bit slot, bit [79:0] key);
    write_word(slot, 2'd0, key[31:0]);
    write_word(slot, 2'd1, key[63:32]);
    write_word(slot, 2'd2, {16'h0, key[79:64]});
  endtask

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

  // Random traffic: encrypted reads at the closest legal spacing, plaintext reads between them,
  // and, when asked for, zeroizes, key reloads after reset and resets in mid-traffic.
  task automatic test_random(int cycles, int zeroize_weight, int reset_weight, int plain_weight);
    int next_id;
    next_id = 0;
    for (int slot = 0; slot < KEY_SLOTS; slot++) load_key(slot, {$urandom, $urandom, $urandom});
    step();
    for (int count = 0; count < cycles; count++) begin
      int id;
      id = (cycle - last_encrypted >= 4) ? next_id : $urandom_range(0, XREADS - 1);
      if (cycle - last_encrypted >= 4 && id_free(id)) begin
        if ($urandom_range(0, 99) >= plain_weight) begin
          start_read(xid_t'(id), $urandom, {$urandom} & 32'hFFFF_FFF8, $urandom_range(0, 1));
          last_encrypted = cycle;
          next_id = (next_id + 1) % XREADS;
        end
      end else if ($urandom_range(0, 99) < plain_weight) begin
        start_read(xid_t'(id), $urandom, {$urandom} & 32'hFFFF_FFF8, 1'b0, 1'b0);
      end
      if ($urandom_range(0, 999) < zeroize_weight) zeroize = 2'($urandom_range(1, 3));
      step();
      if ($urandom_range(0, 999) < reset_weight) begin
        do_reset($urandom_range(1, 3));
        for (int slot = 0; slot < KEY_SLOTS; slot++) begin
          load_key(slot, {$urandom, $urandom, $urandom});
        end
        step();
      end
    end
    step(LATENCY + LINE_BEATS + 2);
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
    rst_n = 1'b0;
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
      default:   expect_true(0, $sformatf("unknown test %s", test_name));
    endcase

    $display("blocks %0d, killed %0d, cycles with a block out %0d", blocks_done, killed_done,
             busy_cycles);
    if (errors == 0) $display("PASSED");
    else $display("FAILED with %0d errors", errors);
    $finish;
  end

endmodule
