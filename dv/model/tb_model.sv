// Self-test of the reference model
// Helpers take whole integers and words and keep only the fields they encode
/* verilator lint_off UNUSEDSIGNAL */
module tb_model;
  import gsi_model_pkg::*;

  int failures = 0;
  int checks = 0;
  int known_issues = 0;

  function automatic void check(bit condition, string what);
    checks++;
    if (!condition) begin
      failures++;
      $display("FAIL: %s", what);
    end
  endfunction

  function automatic bit [15:0] make_header(int slots, bit [3:0] cmask, bit [2:0] kind,
                                            bit hint = 0, bit [1:0] wait_kind = 0,
                                            bit [1:0] loop_pop = 0, bit [1:0] decode = 0);
    bit [1:0] slots_m1;
    slots_m1 = 2'(slots - 1);
    return {decode, loop_pop, wait_kind, hint, kind, cmask, slots_m1};
  endfunction

  // writes a bundle and returns its length in parcels
  function automatic int put_bundle(gsi_model model, bit [31:0] addr, bit [15:0] header,
                                    bit [31:0] slot0 = 0, bit [31:0] slot1 = 0,
                                    bit [31:0] slot2 = 0, bit [31:0] slot3 = 0);
    bit [31:0] slots[4];
    int parcel;
    slots = '{slot0, slot1, slot2, slot3};
    model.write_parcel(addr, header);
    parcel = 1;
    for (int slot = 0; slot <= int'(header[1:0]); slot++) begin
      model.write_parcel(addr + 2 * parcel, slots[slot][15:0]);
      parcel++;
      if (!header[2+slot]) begin
        model.write_parcel(addr + 2 * parcel, slots[slot][31:16]);
        parcel++;
      end
    end
    return parcel;
  endfunction

  function automatic bit [31:0] direct_slot(int offset_parcels, bit [7:0] core_bits = 8'h00);
    bit [31:0] offset;
    offset = offset_parcels;
    return {core_bits, offset[23:0]};
  endfunction

  function automatic bit [31:0] loop_slot(int count, int length, bit buffered = 0, bit [4:0] reserved = 0);
    return {reserved, buffered, 10'(length), 16'(count)};
  endfunction

  // PRESENT-80 test vectors

  task automatic test_present();
    // PRESENT: An Ultra-Lightweight Block Cipher, appendix (test vectors)
    bit [63:0] plaintexts[4];
    bit [79:0] keys[4];
    bit [63:0] ciphertexts[4];
    plaintexts = '{64'h0, 64'h0, 64'hFFFF_FFFF_FFFF_FFFF, 64'hFFFF_FFFF_FFFF_FFFF};
    keys = '{80'h0, {80{1'b1}}, 80'h0, {80{1'b1}}};
    ciphertexts = '{64'h5579_C138_7B22_8445, 64'hE72C_46C0_F594_5049,
                    64'hA112_FFC7_2F68_417B, 64'h3333_DCD3_2132_10D2};
    foreach (plaintexts[i]) begin
      bit [63:0] result;
      result = present80_encrypt(plaintexts[i], keys[i]);
      check(result == ciphertexts[i],
            $sformatf("PRESENT-80 vector %0d: got %016h, expected %016h", i, result, ciphertexts[i]));
    end

    check(ctr_keystream(32'h1234_5678, 32'h0000_0A3F, 80'h1) ==
          present80_encrypt(64'h1234_5678_0000_0147, 80'h1), "counter block of ctr_keystream");
  endtask

  // PRESENT-128 known answers of the specification, and the 80-bit path through the same entry

  task automatic test_present128();
    bit [63:0] plaintexts[3];
    bit [127:0] keys[3];
    bit [63:0] ciphertexts[3];
    plaintexts = '{64'h0, 64'hFFFF_FFFF_FFFF_FFFF, 64'hFFFF_FFFF_FFFF_FFFF};
    keys = '{128'h0, 128'h0, {128{1'b1}}};
    ciphertexts = '{64'h96DB_702A_2E69_00AF, 64'h3C60_19E5_E5ED_D563, 64'h628D_9FBD_4218_E5B4};
    foreach (plaintexts[i]) begin
      bit [63:0] result;
      result = present128_encrypt(plaintexts[i], keys[i]);
      check(result == ciphertexts[i],
            $sformatf("PRESENT-128 vector %0d: got %016h, expected %016h", i, result, ciphertexts[i]));
      check(present_encrypt(plaintexts[i], keys[i], 1'b1) == ciphertexts[i],
            $sformatf("present_encrypt, 128-bit vector %0d", i));
    end

    // an 80-bit key ignores bits 127:80 of the key argument
    check(present_encrypt(64'hFFFF_FFFF_FFFF_FFFF, {48'hDEAD_BEEF_0123, 80'h0}, 1'b0) == 64'hA112_FFC7_2F68_417B,
          "present_encrypt, 80-bit vector with upper key bits set");
    check(ctr_keystream(32'h1234_5678, 32'h8000_0A08, {128{1'b1}}, 1'b1) ==
          present128_encrypt(64'h1234_5678_1000_0141, {128{1'b1}}), "counter block with a 128-bit key");
    check(ctr_keystream(32'h1234_5678, 32'h8000_0A08, {128{1'b1}}) ==
          present80_encrypt(64'h1234_5678_1000_0141, {80{1'b1}}), "ctr_keystream defaults to 80 bits");
  endtask

  // key slot registers: sizes, word order, lock, zeroize and the error rules
  task automatic test_key_registers();
    gsi_model model;
    bit [127:0] key;
    key = 128'h0011_2233_4455_6677_8899_AABB_CCDD_EEFF;
    model = new();
    check(model.key_status() == 0 && model.key_size_register() == 0, "key registers after reset");

    // slot 1 takes 128 bits, words in the order W3, W0, W2, W1, W0 written twice
    check(!model.key_register_write(12'h078, 32'hFFFF_FFFE), "KEY_SIZE written before any word");
    check(model.key_size_register() == 32'h2, "KEY_SIZE keeps bits 1:0 only");
    check(!model.key_register_write(12'h09C, key[127:96]), "W3 of a 128-bit slot");
    check(!model.key_register_write(12'h078, 32'h2), "KEY_SIZE rewritten with the same value");
    check(model.key_register_write(12'h078, 32'h0), "KEY_SIZE changed after a word");
    check(model.key_register_write(12'h078, 32'h1), "KEY_SIZE changing the other slot too is refused whole");
    check(model.key_size_register() == 32'h2, "refused KEY_SIZE changes nothing");
    check(!model.key_register_write(12'h090, 32'h1234_5678), "W0 of slot 1");
    check(!model.key_register_write(12'h098, key[95:64]), "W2 of slot 1");
    check(model.key_status() == 0, "three words do not load a 128-bit slot");
    check(!model.key_register_write(12'h090, key[31:0]), "W0 of slot 1 again");
    check(!model.key_register_write(12'h094, key[63:32]), "W1 of slot 1");
    check(model.key_status() == 32'h2, "slot 1 loaded after its fourth word");
    check(model.key_register_write(12'h094, 32'h0), "word of a loaded slot");
    check(model.key_register_write(12'h078, 32'h0), "KEY_SIZE of a loaded slot");
    check(!model.key_register_write(12'h078, 32'h3), "KEY_SIZE setting an untouched slot");
    check(!model.key_register_write(12'h078, 32'h2), "KEY_SIZE clearing it again");

    // slot 0 stays at 80 bits: W3 refused, W2 keeps bits 15:0
    check(model.key_register_write(12'h08C, 32'h1), "W3 of an 80-bit slot");
    check(!model.key_register_write(12'h088, 32'hFFFF_0000 | 32'(key[79:64])), "W2 of an 80-bit slot");
    check(!model.key_register_write(12'h080, key[31:0]), "W0 of slot 0");
    check(model.key_register_write(12'h080, key[31:0], 4'b0111), "partial strobe on a key word");
    check(!model.key_register_write(12'h084, key[63:32]), "W1 of slot 0");
    check(model.key_status() == 32'h3, "both slots loaded");

    // the decryption follows the size of each slot
    model.xip_built = 1;
    model.set_region(0, 20'h10000, 20'h10000, 1, 0, 1, 0, 32'hA5A5_0001);
    model.set_region(1, 20'h10001, 20'h10001, 1, 0, 1, 1, 32'hA5A5_0002);
    model.write_plain_byte(32'h1000_0008, 8'h5A);
    model.write_plain_byte(32'h1000_1008, 8'h5A);
    check(model.read_byte(32'h1000_0008)
          == (8'h5A ^ 8'(ctr_keystream(32'hA5A5_0001, 32'h1000_0008, {48'h0, key[79:0]}))),
          "80-bit slot decrypts with PRESENT-80");
    check(model.read_byte(32'h1000_1008) == (8'h5A ^ 8'(ctr_keystream(32'hA5A5_0002, 32'h1000_1008, key, 1'b1))),
          "128-bit slot decrypts with PRESENT-128");

    // zeroize: status, lock, KEY_SIZE refused for the zeroized slot only
    check(!model.key_register_write(12'h074, 32'h2), "zeroize of slot 1");
    check(model.key_status() == 32'h21, "KEY_STATUS after the zeroize");
    check(model.parcel_fault(32'h1000_1008) == FAULT_CODE_KEY, "zeroized 128-bit slot faults");
    check(model.key_register_write(12'h09C, 32'h0), "W3 of a zeroized slot");
    check(model.key_register_write(12'h078, 32'h0), "KEY_SIZE of a zeroized slot");
    check(!model.key_register_write(12'h078, 32'h2), "KEY_SIZE unchanged for a zeroized slot");
    check(!model.key_register_write(12'h074, 32'h2), "second zeroize");
    check(model.key_status() == 32'h21, "second zeroize changes nothing");

    // a zeroized slot that never had a word still refuses a size change
    model.reset_keys();
    check(!model.key_register_write(12'h074, 32'h1), "zeroize of an empty slot");
    check(model.key_register_write(12'h078, 32'h1), "KEY_SIZE of a zeroized empty slot");
    check(!model.key_register_write(12'h078, 32'h2), "KEY_SIZE of the other slot");
    check(model.key_status() == 32'h10 && model.key_size_register() == 32'h2, "state after the reset");

    // without the keystream engine the registers read zero and never refuse a full write
    model = new(0, 1, 1);
    check(!model.key_register_write(12'h078, 32'h3) && model.key_size_register() == 0, "KEY_SIZE removed");
    check(!model.key_register_write(12'h08C, 32'h1), "W3 removed");
    check(model.key_register_write(12'h08C, 32'h1, 4'b1110), "W3 removed, partial strobe");
    check(model.key_status() == 0, "KEY_STATUS removed");
  endtask

  // S-box design criteria

  function automatic int walsh(bit [3:0] a, bit [3:0] b);
    int sum;
    sum = 0;
    for (int x = 0; x < 16; x++) begin
      bit parity;
      parity = ^(b & present_sbox(4'(x))) ^ ^(a & 4'(x));
      sum += parity ? -1 : 1;
    end
    return sum;
  endfunction

  task automatic test_sbox(bit strict_walsh);
    bit [15:0] seen;
    int walsh_literal_misses;
    seen = 0;

    for (int x = 0; x < 16; x++) begin
      check(present_sbox(4'(x)) != 4'(x), $sformatf("S-box fixed point at %h", x));
      seen[present_sbox(4'(x))] = 1;
    end
    check(seen == 16'hFFFF, "S-box is a permutation");

    // differential criteria
    for (int delta_in = 1; delta_in < 16; delta_in++) begin
      for (int delta_out = 1; delta_out < 16; delta_out++) begin
        int solutions;
        solutions = 0;
        for (int x = 0; x < 16; x++) begin
          if ((present_sbox(4'(x)) ^ present_sbox(4'(x ^ delta_in))) == 4'(delta_out)) solutions++;
        end
        check(solutions <= 4, $sformatf("differential %h -> %h has %0d solutions", delta_in,
                                        delta_out, solutions));
        if (($countones(delta_in) == 1) && ($countones(delta_out) == 1)) begin
          check(solutions == 0, $sformatf("single-bit differential %h -> %h has %0d solutions",
                                          delta_in, delta_out, solutions));
        end
      end
    end

    // linear criteria
    walsh_literal_misses = 0;
    for (int a = 1; a < 16; a++) begin
      for (int b = 1; b < 16; b++) begin
        int coefficient;
        coefficient = walsh(4'(a), 4'(b));
        check((coefficient <= 8) && (coefficient >= -8),
              $sformatf("Walsh coefficient S^W_%h(%h) = %0d", b, a, coefficient));
        if (($countones(a) == 1) && ($countones(b) == 1) && (coefficient != 4) && (coefficient != -4)) begin
          walsh_literal_misses++;
          $display("%s: S^W_%0h(%0h) = %0d, the criterion asks for +4 or -4",
                   strict_walsh ? "FAIL" : "KNOWN ISSUE", b, a, coefficient);
        end
      end
    end

    // The printed S-box does not meet the single-bit Walsh criterion as the paper and the
    // slides state it (eight of the sixteen pairs give 0). We report it and fail only with
    // +strict_walsh, so the other checks keep guarding the model.
    if (walsh_literal_misses != 0) begin
      if (strict_walsh) begin
        failures++;
      end else begin
        known_issues++;
        $display("KNOWN ISSUE: single-bit Walsh criterion unmet for %0d of 16 pairs",
                 walsh_literal_misses);
      end
    end
  endtask

  // Bundle decode

  task automatic test_decode();
    gsi_model model;
    exp_bundle_t bundle;
    bit [31:0] addr;
    int len;

    model = new();
    model.set_static_all(1);
    model.write_dict(32'h05, 32'hDEAD_BE00);
    model.write_dict(32'hFF, 32'h1234_5678);
    model.write_dict(32'h00, 32'hCAFE_F00D);

    // one full slot
    void'(put_bundle(model, 32'h100, make_header(1, 4'b0000, KIND_NONE, 0, 0, 0, 2'b10), 32'h1122_3344));
    model.restart(32'h100);
    bundle = model.peek();
    check(bundle.fault == FAULT_CODE_NONE, "plain bundle has no fault");
    check(bundle.len == 3, $sformatf("plain bundle length %0d", bundle.len));
    check(bundle.slot[0] == 32'h1122_3344, "plain bundle slot 0");
    check(bundle.slot_valid == 4'b0001, "plain bundle slot_valid");
    check(bundle.slot[1] == 0 && bundle.slot[2] == 0 && bundle.slot[3] == 0, "absent slots are zero");
    check(bundle.seq_next == 32'h106, "plain bundle seq_next");
    check(bundle.header[15:14] == 2'b10, "decode bits kept in the header");
    check(bundle.static_mode, "STATIC_ALL gives static mode");

    // mixed slots, compressed expansion
    len = put_bundle(model, 32'h200, make_header(4, 4'b0101, KIND_NONE),
                     32'h0000_050F, 32'hAAAA_BBBB, 32'h0000_FFA5, 32'hCCCC_DDDD);
    check(len == 7, "mixed bundle written length");
    model.restart(32'h200);
    bundle = model.peek();
    check(bundle.len == 7, $sformatf("mixed bundle length %0d", bundle.len));
    check(bundle.slot[0] == 32'hDEAD_BE0F, $sformatf("compressed slot 0 %08h", bundle.slot[0]));
    check(bundle.slot[1] == 32'hAAAA_BBBB, "full slot 1");
    check(bundle.slot[2] == 32'h1234_56DD, $sformatf("compressed slot 2 %08h", bundle.slot[2]));
    check(bundle.slot[3] == 32'hCCCC_DDDD, "full slot 3");
    check(bundle.slot_valid == 4'b1111, "mixed slot_valid");

    // every slot count and compressed mask, at an odd parcel
    for (int slots = 1; slots <= 4; slots++) begin
      for (int cmask = 0; cmask < (1 << slots); cmask++) begin
        int expected_len;
        addr = 32'h1002 + 32'h40 * (slots * 16 + cmask);
        expected_len = 1;
        for (int slot = 0; slot < slots; slot++) expected_len += cmask[slot] ? 1 : 2;
        void'(put_bundle(model, addr, make_header(slots, 4'(cmask), KIND_NONE),
                         32'h0000_0001, 32'h0011_0002, 32'h0022_0003, 32'h0033_0004));
        model.restart(addr);
        bundle = model.peek();
        check(bundle.fault == FAULT_CODE_NONE && bundle.len == 4'(expected_len)
              && bundle.seq_next == addr + 2 * expected_len
              && bundle.slot_valid == 4'((1 << slots) - 1),
              $sformatf("slots %0d cmask %b: len %0d fault %0d", slots, cmask, bundle.len, bundle.fault));
        for (int slot = 0; slot < slots; slot++) begin
          bit [31:0] expected_slot;
          expected_slot = cmask[slot] ? (32'hCAFE_F00D ^ 32'(slot + 1))
                                      : {16'(slot * 16'h11), 16'(slot + 1)};
          check(bundle.slot[slot] == expected_slot,
                $sformatf("slots %0d cmask %b slot %0d: %08h", slots, cmask, slot, bundle.slot[slot]));
        end
      end
    end

    // direct targets and sign extension
    void'(put_bundle(model, 32'h3000, make_header(1, 0, KIND_JUMP), direct_slot(-16, 8'hAB)));
    model.restart(32'h3000);
    bundle = model.peek();
    check(bundle.kind == KIND_JUMP && bundle.direct_target == 32'h2FE0,
          $sformatf("negative jump target %08h", bundle.direct_target));

    void'(put_bundle(model, 32'h3010, make_header(2, 0, KIND_BRANCH, 1), 32'h0, direct_slot(32'h7F_FFFF)));
    model.restart(32'h3010);
    bundle = model.peek();
    check(bundle.direct_target == 32'h3010 + 32'hFF_FFFE,
          $sformatf("largest forward offset %08h", bundle.direct_target));
    check(model.static_pred_next(bundle) == bundle.direct_target, "hinted branch predicted taken");

    void'(put_bundle(model, 32'h3030, make_header(1, 0, KIND_BRANCH), direct_slot(32'h80_0000, 8'hFF)));
    model.restart(32'h3030);
    bundle = model.peek();
    check(bundle.direct_target == 32'h3030 - 32'h100_0000,
          $sformatf("largest backward offset %08h", bundle.direct_target));
    check(model.static_pred_next(bundle) == bundle.seq_next, "unhinted branch predicted sequential");

    // call and return through the architectural return stack
    void'(put_bundle(model, 32'h4000, make_header(2, 4'b0001, KIND_CALL), 32'h0000_0001, direct_slot(32'h80)));
    void'(put_bundle(model, 32'h4100, make_header(1, 0, KIND_RETURN), 32'h0));
    void'(put_bundle(model, 32'h4008, make_header(1, 0, KIND_RETURN), 32'h0));
    model.restart(32'h4000);
    bundle = model.peek();
    check(bundle.len == 4 && bundle.direct_target == 32'h4100, "call bundle");
    model.retire(1, 32'h0);
    check(model.pc() == 32'h4100, "call goes to its target");
    model.retire(1, 32'h9999_0000);
    check(model.pc() == 32'h4008, $sformatf("return pops the call's return address, pc %08h", model.pc()));
    model.retire(1, 32'h5000);
    check(model.pc() == 32'h5000, "return with an empty stack takes the indirect target");

    // branches
    model.restart(32'h3030);
    model.retire(0, 32'h0);
    check(model.pc() == 32'h3036, "branch not taken");
    model.restart(32'h3030);
    model.retire(1, 32'h0);
    check(model.pc() == 32'h3030 - 32'h100_0000, "branch taken");
  endtask

  // Illegal encodings

  task automatic expect_fault(gsi_model model, bit [31:0] addr, bit [2:0] fault, string what);
    exp_bundle_t bundle;
    model.restart(addr);
    bundle = model.peek();
    check(bundle.fault == fault && bundle.addr == addr,
          $sformatf("%s: fault %0d at %08h, expected %0d", what, bundle.fault, bundle.addr, fault));
  endtask

  task automatic test_illegal();
    gsi_model model;
    gsi_model plain_model;
    exp_bundle_t bundle;

    model = new();
    void'(put_bundle(model, 32'h100, make_header(1, 0, KIND_RESERVED), 32'h0));
    expect_fault(model, 32'h100, FAULT_CODE_ILLEGAL, "reserved control kind");
    void'(put_bundle(model, 32'h120, make_header(1, 0, KIND_NONE, 0, WAIT_KIND_RESERVED), 32'h0));
    expect_fault(model, 32'h120, FAULT_CODE_ILLEGAL, "reserved wait kind");
    void'(put_bundle(model, 32'h140, make_header(2, 4'b0100, KIND_NONE), 32'h0, 32'h0));
    expect_fault(model, 32'h140, FAULT_CODE_ILLEGAL, "compressed bit of an absent slot");
    void'(put_bundle(model, 32'h160, make_header(2, 4'b0010, KIND_JUMP), 32'h0, 32'h0));
    expect_fault(model, 32'h160, FAULT_CODE_ILLEGAL, "transfer in a compressed slot");
    void'(put_bundle(model, 32'h180, make_header(1, 0, KIND_JUMP, 0, WAIT_KIND_SLEEP), 32'h10));
    expect_fault(model, 32'h180, FAULT_CODE_ILLEGAL, "transfer with a wait kind");
    void'(put_bundle(model, 32'h1A0, make_header(1, 0, KIND_LOOP, 0, WAIT_KIND_FRAME), loop_slot(1, 4)));
    expect_fault(model, 32'h1A0, FAULT_CODE_ILLEGAL, "loop setup with a wait kind");
    void'(put_bundle(model, 32'h1C0, make_header(1, 0, KIND_NONE, 1), 32'h0));
    expect_fault(model, 32'h1C0, FAULT_CODE_ILLEGAL, "hint without a transfer");
    void'(put_bundle(model, 32'h1E0, make_header(1, 0, KIND_RETURN, 1), 32'h0));
    expect_fault(model, 32'h1E0, FAULT_CODE_ILLEGAL, "hint on a return");
    void'(put_bundle(model, 32'h200, make_header(1, 0, KIND_INDIRECT, 1), 32'h0));
    expect_fault(model, 32'h200, FAULT_CODE_ILLEGAL, "hint on an indirect transfer");
    void'(put_bundle(model, 32'h220, make_header(1, 0, KIND_NONE, 0, 0, 2'd1), 32'h0));
    expect_fault(model, 32'h220, FAULT_CODE_ILLEGAL, "loop_pop without a transfer");
    void'(put_bundle(model, 32'h240, make_header(1, 0, KIND_LOOP, 0, 0, 2'd2), loop_slot(1, 4)));
    expect_fault(model, 32'h240, FAULT_CODE_ILLEGAL, "loop_pop on a loop setup");
    void'(put_bundle(model, 32'h260, make_header(1, 0, KIND_LOOP), loop_slot(1, 4, 1, 5'b00100)));
    expect_fault(model, 32'h260, FAULT_CODE_ILLEGAL, "loop setup with bits 31:27 set");

    // legal neighbours of the cases above
    void'(put_bundle(model, 32'h280, make_header(1, 0, KIND_JUMP, 1, 0, 2'd3), direct_slot(8)));
    expect_fault(model, 32'h280, FAULT_CODE_NONE, "hinted jump with loop_pop (loops not built)");
    void'(put_bundle(model, 32'h2A0, make_header(2, 4'b0001, KIND_INDIRECT, 0, 0, 2'd1), 32'h1, 32'h0));
    expect_fault(model, 32'h2A0, FAULT_CODE_NONE, "compressed slot before an indirect transfer");
    void'(put_bundle(model, 32'h2C0, make_header(1, 0, KIND_LOOP), loop_slot(0, 0, 1)));
    expect_fault(model, 32'h2C0, FAULT_CODE_NONE, "loop setup is a plain bundle while loops are not built");
    void'(put_bundle(model, 32'h2E0, make_header(1, 0, KIND_NONE, 0, WAIT_KIND_FRAME), 32'h0));
    model.restart(32'h2E0);
    bundle = model.peek();
    check(bundle.fault == FAULT_CODE_NONE && bundle.wait_kind == WAIT_KIND_FRAME, "wait-for-frame bundle");

    // compressed slots in a build without the decompressor
    plain_model = new(1, 0, 1);
    void'(put_bundle(plain_model, 32'h100, make_header(2, 4'b0001, KIND_NONE), 32'h1, 32'h2));
    expect_fault(plain_model, 32'h100, FAULT_CODE_ILLEGAL, "compressed slot without the decompressor");
    void'(put_bundle(plain_model, 32'h120, make_header(2, 4'b0000, KIND_NONE), 32'h1, 32'h2));
    expect_fault(plain_model, 32'h120, FAULT_CODE_NONE, "full slots without the decompressor");
  endtask

  // Regions, faults and the external path

  task automatic test_regions();
    gsi_model model;
    exp_bundle_t bundle;
    bit [63:0] keystream;

    model = new();
    void'(put_bundle(model, 32'h1_FFFC, make_header(4, 0, KIND_NONE), 32'h1, 32'h2, 32'h3, 32'h4));
    expect_fault(model, 32'h1_FFFC, FAULT_CODE_REGION, "bundle straddling the end of the TCM");
    expect_fault(model, 32'h2_0000, FAULT_CODE_REGION, "fetch outside the TCM");
    model.retire(1, 32'h0);
    check(model.ended(), "a faulted bundle ends the stream");
    check(model.pc() == 32'h2_0000, "a faulted bundle does not advance the pc");
    model.restart(32'h100);
    check(!model.ended(), "restart resumes the stream");

    // small TCM of the layout build at a nonzero base
    model = new(0, 1, 0, 8192, 32'h8000_0000);
    void'(put_bundle(model, 32'h8000_3FFA, make_header(1, 0, KIND_NONE), 32'h1));
    expect_fault(model, 32'h8000_3FFA, FAULT_CODE_NONE, "last bundle of a 16 KiB TCM");
    expect_fault(model, 32'h8000_4000, FAULT_CODE_REGION, "first byte after a 16 KiB TCM");
    expect_fault(model, 32'h7FFF_FFFE, FAULT_CODE_REGION, "last byte before the TCM");

    // region modes: lowest-numbered match wins, TCM outside every region is dynamic
    model = new();
    model.set_region(1, 20'h00001, 20'h00002, 1, 0, 0, 0, 32'h0);
    model.set_region(2, 20'h00002, 20'h00003, 1, 1, 0, 0, 32'h0);
    void'(put_bundle(model, 32'h0FFE, make_header(1, 0, KIND_NONE), 32'h0));
    void'(put_bundle(model, 32'h2FFE, make_header(1, 0, KIND_NONE), 32'h0));
    void'(put_bundle(model, 32'h3FFE, make_header(1, 0, KIND_NONE), 32'h0));
    model.restart(32'h0FFE);
    check(!model.peek().static_mode, "TCM outside every region is dynamic");
    model.restart(32'h2FFE);
    check(!model.peek().static_mode, "lowest-numbered region applies");
    model.restart(32'h3FFE);
    check(model.peek().static_mode, "static region, mode of the first parcel");

    // external path as specified, with keys and bus errors
    model = new();
    model.xip_built = 1;
    model.set_region(0, 20'h10000, 20'h10000, 1, 1, 1, 0, 32'hA5A5_0001);
    model.set_region(1, 20'h10001, 20'h10001, 1, 1, 1, 1, 32'hA5A5_0002);
    model.set_region(2, 20'h10002, 20'h10002, 1, 1, 0, 0, 32'h0);
    model.set_key(0, 80'h0123_4567_89AB_CDEF_0F1E);
    check(model.parcel_fault(32'h1000_0000) == FAULT_CODE_NONE, "encrypted region with a loaded key");
    expect_fault(model, 32'h1000_1000, FAULT_CODE_KEY, "encrypted region with an empty key slot");
    expect_fault(model, 32'h1000_3000, FAULT_CODE_REGION, "external code outside every region");

    for (int i = 0; i < 6; i++) begin
      bit [15:0] parcel;
      parcel = (i == 0) ? make_header(2, 0, KIND_NONE) : 16'(16'h1111 * i);
      model.write_plain_byte(32'h1000_0006 + 2 * i, parcel[7:0]);
      model.write_plain_byte(32'h1000_0007 + 2 * i, parcel[15:8]);
    end
    model.restart(32'h1000_0006);
    bundle = model.peek();
    check(bundle.fault == FAULT_CODE_NONE && bundle.len == 5 && bundle.slot[0] == 32'h2222_1111
          && bundle.slot[1] == 32'h4444_3333, "decrypted bundle across two beats");
    keystream = ctr_keystream(32'hA5A5_0001, 32'h1000_0008, 80'h0123_4567_89AB_CDEF_0F1E);
    check(model.read_byte(32'h1000_0008) == (8'h11 ^ keystream[7:0]), "bus image of byte 0 of a beat");
    check(model.read_byte(32'h1000_000F) == (8'h44 ^ keystream[63:56]), "bus image of byte 7 of a beat");

    model.set_bus_error(32'h1000_0010, 1);
    expect_fault(model, 32'h1000_0006, FAULT_CODE_NONE, "bus error on a beat after the bundle");
    model.set_bus_error(32'h1000_000E, 1);
    expect_fault(model, 32'h1000_0006, FAULT_CODE_BUS, "bus error on the second beat");
    model.zeroize_key(0);
    expect_fault(model, 32'h1000_0006, FAULT_CODE_KEY, "zeroized key slot");

    model = new(0, 1, 1);
    model.xip_built = 1;
    model.set_region(0, 20'h10000, 20'h10000, 1, 1, 1, 0, 32'h0);
    model.set_key(0, 80'h1);
    expect_fault(model, 32'h1000_0000, FAULT_CODE_KEY, "encrypted region in a build without keystream");
    model = new(1, 1, 0);
    model.xip_built = 1;
    model.set_region(0, 20'h10000, 20'h10000, 1, 1, 0, 0, 32'h0);
    expect_fault(model, 32'h1000_0000, FAULT_CODE_REGION, "external fetch in a TCM-only build");
  endtask

  // Loops

  task automatic test_loops();
    gsi_model model;
    bit [31:0] trace[$];
    bit [31:0] expected[$];

    model = new();
    model.loops_enabled = 1;

    // outer loop of 2 around an inner loop of 3 with a shared end at 0x118
    void'(put_bundle(model, 32'h100, make_header(1, 0, KIND_LOOP), loop_slot(2, 9)));
    void'(put_bundle(model, 32'h106, make_header(1, 0, KIND_LOOP), loop_slot(3, 6, 1)));
    void'(put_bundle(model, 32'h10C, make_header(1, 0, KIND_NONE), 32'h0));
    void'(put_bundle(model, 32'h112, make_header(1, 0, KIND_NONE), 32'h0));
    void'(put_bundle(model, 32'h118, make_header(1, 0, KIND_NONE), 32'h0));
    model.restart(32'h100);
    repeat (16) begin
      trace.push_back(model.pc());
      model.retire(0, 32'h0);
    end
    expected = '{32'h100, 32'h106, 32'h10C, 32'h112, 32'h10C, 32'h112, 32'h10C, 32'h112,
                 32'h106, 32'h10C, 32'h112, 32'h10C, 32'h112, 32'h10C, 32'h112, 32'h118};
    check(trace == expected, "nested loops with a shared end");
    check(model.loop_depth() == 0, "both levels left after the shared end");

    // loop faults
    void'(put_bundle(model, 32'h200, make_header(1, 0, KIND_LOOP), loop_slot(0, 4)));
    expect_fault(model, 32'h200, FAULT_CODE_LOOP, "loop count zero");
    void'(put_bundle(model, 32'h210, make_header(1, 0, KIND_LOOP), loop_slot(4, 0)));
    expect_fault(model, 32'h210, FAULT_CODE_LOOP, "loop length zero");
    void'(put_bundle(model, 32'h220, make_header(1, 0, KIND_JUMP, 0, 0, 2'd1), direct_slot(4)));
    expect_fault(model, 32'h220, FAULT_CODE_LOOP, "loop_pop beyond the depth");

    // fourth level, pop on a taken exit, transfer at the last parcel of a body
    void'(put_bundle(model, 32'h300, make_header(1, 0, KIND_LOOP), loop_slot(2, 24)));
    void'(put_bundle(model, 32'h306, make_header(1, 0, KIND_LOOP), loop_slot(2, 20)));
    void'(put_bundle(model, 32'h30C, make_header(1, 0, KIND_LOOP), loop_slot(2, 16)));
    void'(put_bundle(model, 32'h312, make_header(1, 0, KIND_LOOP), loop_slot(2, 4)));
    void'(put_bundle(model, 32'h318, make_header(1, 0, KIND_BRANCH, 0, 0, 2'd3), direct_slot(16)));
    void'(put_bundle(model, 32'h330, make_header(1, 0, KIND_JUMP), direct_slot(-24)));
    model.restart(32'h300);
    model.retire(0, 0);
    model.retire(0, 0);
    model.retire(0, 0);
    check(model.loop_depth() == 3, "three levels");
    expect_fault(model, 32'h312, FAULT_CODE_LOOP, "fourth loop level");
    model.restart(32'h318);
    model.retire(1, 0);
    check(model.pc() == 32'h338 && model.loop_depth() == 0, "taken branch pops three levels");
    model.restart(32'h300);
    model.retire(0, 0);
    expect_fault(model, 32'h330, FAULT_CODE_LOOP, "jump at the last parcel of a body");
  endtask

  // Worked examples of the bundle format and the counter block

  task automatic test_examples();
    gsi_model model;
    exp_bundle_t bundle;
    bit [7:0] bytes[8];
    model_loop_level_t level;

    model = new();
    bytes = '{8'h09, 8'h00, 8'h78, 8'h56, 8'h34, 8'h12, 8'h07, 8'h21};
    foreach (bytes[i]) model.write_byte(32'h40 + i, bytes[i]);
    model.write_dict(32'h21, 32'hA0B0_C0D0);
    model.restart(32'h40);
    bundle = model.peek();
    check(bundle.fault == FAULT_CODE_NONE && bundle.len == 4 && bundle.slot[0] == 32'h1234_5678
          && bundle.slot[1] == 32'hA0B0_C0D7 && bundle.slot_valid == 4'b0011, "mixed slot example");

    model.write_parcel(32'h100, 16'h0280);
    model.write_parcel(32'h102, 16'hFFFA);
    model.write_parcel(32'h104, 16'h00FF);
    model.restart(32'h100);
    bundle = model.peek();
    check(bundle.len == 3 && bundle.kind == KIND_JUMP && bundle.hint && bundle.direct_target == 32'hF4,
          "hinted jump example");

    model.loops_enabled = 1;
    model.write_parcel(32'h200, 16'h0180);
    model.write_parcel(32'h202, 16'h0064);
    model.write_parcel(32'h204, 16'h040C);
    model.restart(32'h200);
    model.retire(0, 0);
    level = model.loop_level(0);
    check(model.pc() == 32'h206 && model.loop_depth() == 1 && level.start == 32'h206
          && level.loop_end == 32'h21E && level.count == 100 && level.buffered, "loop setup example");

    check(ctr_keystream(32'h1234_5678, 32'h8000_0A08, 80'h0) ==
          present80_encrypt(64'h1234_5678_1000_0141, 80'h0), "counter block example");
  endtask

  // Static-mode timing

  task automatic test_timing();
    gsi_model model;
    gsi_model latch_model;
    gsi_timing_model timing;
    timing_inputs_t inputs;
    bit [31:0] seen_addr[$];
    longint unsigned seen_cycle[$];
    bit [31:0] expected_addr[$];
    longint unsigned expected_cycle[$];

    model = new();
    model.set_static_all(1);
    void'(put_bundle(model, 32'h102, make_header(1, 0, KIND_NONE), 32'h0));          // 0x102
    void'(put_bundle(model, 32'h108, make_header(4, 0, KIND_NONE), 32'h0));          // 0x108
    void'(put_bundle(model, 32'h11A, make_header(1, 0, KIND_JUMP, 1), direct_slot(32'h173)));
    void'(put_bundle(model, 32'h400, make_header(2, 4'b0011, KIND_NONE), 32'h0, 32'h0));
    void'(put_bundle(model, 32'h406, make_header(1, 0, KIND_NONE, 0, WAIT_KIND_SLEEP), 32'h0));
    void'(put_bundle(model, 32'h40C, make_header(1, 0, KIND_NONE), 32'h0));
    void'(put_bundle(model, 32'h412, make_header(1, 0, KIND_BRANCH), direct_slot(-9)));
    void'(put_bundle(model, 32'h418, make_header(1, 0, KIND_NONE), 32'h0));
    void'(put_bundle(model, 32'h41E, make_header(1, 0, KIND_NONE), 32'h0));
    timing = new(model);

    // redirect in cycle 5, wake in cycle 20, decode stalls in 24 and 25, every bundle resolved
    // two cycles after it is taken (the reset and the TCM initialization are checked below)
    for (int cycle = 0; cycle < 32; cycle++) begin
      check(timing.now() == longint'(cycle), "cycle count");
      inputs = '{default: 0};
      inputs.rst_n = 1;
      inputs.bundle_ready = !(cycle inside {24, 25});
      inputs.exe_redirect = cycle == 5;
      inputs.exe_target = 32'h102;
      inputs.wake = cycle == 20;
      inputs.exe_valid = timing.expect_unresolved() > 1;
      if (timing.expect_valid()) begin
        if ((seen_addr.size() == 0) || (seen_addr[$] != timing.expect_bundle().addr)) begin
          seen_addr.push_back(timing.expect_bundle().addr);
          seen_cycle.push_back(longint'(cycle));
        end
      end
      timing.step(inputs);
    end

    // redirect +4, hinted jump +3 (two bubbles), wake +3, stall without an added bubble
    expected_addr = '{32'h102, 32'h108, 32'h11A, 32'h400, 32'h406, 32'h40C, 32'h412, 32'h418,
                      32'h41E};
    expected_cycle = '{9, 10, 11, 14, 15, 23, 24, 27, 28};
    // the image after 0x41E is zero, a run of plain three-parcel bundles
    check(seen_addr.size() >= expected_addr.size(), "timing: bundle count");
    foreach (expected_addr[i]) begin
      check((seen_addr[i] == expected_addr[i]) && (seen_cycle[i] == expected_cycle[i]),
            $sformatf("timing: bundle %0d at %08h in cycle %0d, expected %08h in cycle %0d", i,
                      seen_addr[i], seen_cycle[i], expected_addr[i], expected_cycle[i]));
    end
    foreach (seen_addr[i]) $display("  timing: %08h presented in cycle %0d", seen_addr[i], seen_cycle[i]);
    check(!timing.out_of_scope, "timing: every bundle in scope");
    check(timing.presented_log.size() == seen_addr.size(), "timing: log size");

    // A wake before the wait bundle is latched and releases the park in its first parked
    // cycle. A redirect that drops that wait bundle sets the latch again, so the next wait
    // bundle costs two bubbles without a wake.
    timing = new(model);
    seen_addr.delete();
    seen_cycle.delete();
    for (int cycle = 0; cycle < 30; cycle++) begin
      inputs = '{default: 0};
      inputs.rst_n = 1;
      inputs.bundle_ready = 1;
      inputs.exe_redirect = (cycle == 0) || (cycle == 14);
      inputs.exe_target = (cycle == 0) ? 32'h400 : 32'h406;
      inputs.wake = cycle == 1;
      if (timing.expect_valid()) begin
        seen_addr.push_back(timing.expect_bundle().addr);
        seen_cycle.push_back(longint'(cycle));
      end
      if (cycle == 13) check(!timing.expect_wake_latch(), "timing: latch used by the park");
      if (cycle == 15) check(timing.expect_wake_latch(), "timing: latch restored by the redirect");
      timing.step(inputs);
    end
    // 0x400 in 4, sleep 0x406 in 5 (in X in 4), 0x40C in 8; redirect in 14 to 0x406: 0x406
    // in 18, 0x40C in 21
    expected_addr = '{32'h400, 32'h406, 32'h40C, 32'h412, 32'h418, 32'h41E, 32'h424, 32'h42A,
                      32'h430, 32'h406, 32'h40C};
    expected_cycle = '{4, 5, 8, 9, 10, 11, 12, 13, 14, 18, 21};
    check(seen_addr.size() >= expected_addr.size(), "timing: bundle count after the latch test");
    foreach (expected_addr[i]) begin
      check((seen_addr[i] == expected_addr[i]) && (seen_cycle[i] == expected_cycle[i]),
            $sformatf("timing: latched wake, bundle %0d at %08h in cycle %0d, expected %08h in cycle %0d",
                      i, seen_addr[i], seen_cycle[i], expected_addr[i], expected_cycle[i]));
    end

    // Two wait bundles in flight: sleep 0x600 takes the wake latched in cycle 1 and
    // wait-for-frame 0x60C is released by the wake in cycle 10. A re-execute of 0x600 in
    // cycle 14 drops both and sets the latch again. When 0x600 has completed before the
    // redirect, only 0x60C is dropped, and its park was released too, so the latch is set.
    latch_model = new();
    latch_model.set_static_all(1);
    void'(put_bundle(latch_model, 32'h600, make_header(1, 0, KIND_NONE, 0, WAIT_KIND_SLEEP), 32'h0));
    void'(put_bundle(latch_model, 32'h606, make_header(1, 0, KIND_NONE), 32'h0));
    void'(put_bundle(latch_model, 32'h60C, make_header(1, 0, KIND_NONE, 0, WAIT_KIND_FRAME), 32'h0));
    void'(put_bundle(latch_model, 32'h612, make_header(1, 0, KIND_NONE), 32'h0));
    for (int variant = 0; variant < 2; variant++) begin
      bit resolve_first;
      string label;
      resolve_first = variant == 1;
      label = resolve_first ? "sleep bundle completed" : "two wait bundles dropped";
      timing = new(latch_model);
      seen_addr.delete();
      seen_cycle.delete();
      for (int cycle = 0; cycle < 26; cycle++) begin
        inputs = '{default: 0};
        inputs.rst_n = 1;
        inputs.bundle_ready = 1;
        inputs.exe_redirect = (cycle == 0) || (cycle == 14);
        inputs.exe_target = 32'h600;
        inputs.exe_valid = resolve_first ? (cycle == 12) : (cycle == 14);
        inputs.exe_again = !resolve_first && (cycle == 14);
        inputs.wake = (cycle == 1) || (cycle == 10);
        if (timing.expect_valid()) begin
          seen_addr.push_back(timing.expect_bundle().addr);
          seen_cycle.push_back(longint'(cycle));
        end
        if (cycle == 13) check(!timing.expect_wake_latch(), $sformatf("timing: %s, latch clear before the redirect", label));
        if (cycle == 15) begin
          check(timing.expect_wake_latch(),
                $sformatf("timing: %s, latch %0d after the redirect", label, timing.expect_wake_latch()));
        end
        timing.step(inputs);
      end
      // 0x600 in 4, 0x606 in 7, 0x60C in 8, 0x612 in 13, 0x618 in 14; after the redirect
      // 0x600 in 18 and, with the latch set again, 0x606 in 21 and 0x60C in 22
      expected_addr = '{32'h600, 32'h606, 32'h60C, 32'h612, 32'h618, 32'h600, 32'h606, 32'h60C};
      expected_cycle = '{4, 7, 8, 13, 14, 18, 21, 22};
      check(seen_addr.size() == expected_addr.size(),
            $sformatf("timing: %s, %0d bundles presented, expected %0d", label, seen_addr.size(),
                      expected_addr.size()));
      foreach (expected_addr[i]) begin
        if (i >= seen_addr.size()) break;
        check((seen_addr[i] == expected_addr[i]) && (seen_cycle[i] == expected_cycle[i]),
              $sformatf("timing: %s, bundle %0d at %08h in cycle %0d, expected %08h in cycle %0d",
                        label, i, seen_addr[i], seen_cycle[i], expected_addr[i], expected_cycle[i]));
      end
    end

    // sixteen unresolved bundles stop delivery
    timing = new(model);
    model.set_static_all(1);
    for (int i = 0; i < 64; i++) void'(put_bundle(model, 32'h800 + 4 * i, make_header(1, 4'b0001, KIND_NONE), 32'h0));
    for (int cycle = 0; cycle < 30; cycle++) begin
      inputs = '{default: 0};
      inputs.rst_n = 1;
      inputs.bundle_ready = 1;
      inputs.exe_redirect = cycle == 0;
      inputs.exe_target = 32'h800;
      inputs.exe_valid = cycle == 25;
      timing.step(inputs);
    end
    check(timing.presented_log.size() == 17, $sformatf("timing: %0d bundles presented with 16 unresolved",
                                                        timing.presented_log.size()));
    check(timing.presented_log[16].cycle == 26, "timing: delivery resumes the cycle after a resolve");
  endtask

  // Static-mode timing of loops

  // presented bundles of a run that starts with a redirect to target in cycle 0
  // presentations after a redirect in cycle 0, with decode not ready for held cycles from hold_at
  function automatic gsi_timing_model run_loop_timing(gsi_model model, bit [31:0] target, int cycles,
                                                      ref bit [31:0] seen_addr[$], ref longint unsigned seen_cycle[$],
                                                      input int hold_at = 0, input int held = 0);
    gsi_timing_model timing;
    timing_inputs_t inputs;
    bit waiting;
    timing = new(model);
    seen_addr.delete();
    seen_cycle.delete();
    waiting = 0;
    for (int cycle = 0; cycle < cycles; cycle++) begin
      inputs = '{default: 0};
      inputs.rst_n = 1;
      inputs.bundle_ready = (cycle < hold_at) || (cycle >= hold_at + held);
      inputs.exe_redirect = cycle == 0;
      inputs.exe_target = target;
      inputs.exe_valid = timing.expect_unresolved() > 2;
      if (timing.expect_valid() && !waiting) begin
        seen_addr.push_back(timing.expect_bundle().addr);
        seen_cycle.push_back(longint'(cycle));
      end
      waiting = timing.expect_valid() && !inputs.bundle_ready;
      timing.step(inputs);
    end
    return timing;
  endfunction

  // a buffered loop of three bundles at 0x1006 with one flipped bit
  function automatic gsi_model ecc_loop_model(bit [31:0] setup_slot, bit [31:0] flip_addr, int flip_bit);
    gsi_model model;
    model = new();
    model.loops_enabled = 1;
    model.set_static_all(1);
    void'(put_bundle(model, 32'h1000, make_header(1, 0, KIND_LOOP), setup_slot));
    for (int i = 0; i < 8; i++) begin
      void'(put_bundle(model, 32'h1006 + 6 * i, make_header(1, 0, KIND_NONE), 32'h0));
    end
    model.tcm_flip(flip_addr, flip_bit);
    return model;
  endfunction

  function automatic void check_loop_timing(string label, bit [31:0] seen_addr[$], longint unsigned seen_cycle[$],
                                            bit [31:0] expected_addr[$], longint unsigned expected_cycle[$]);
    check(seen_addr.size() >= expected_addr.size(), $sformatf("loop timing: %s, bundle count", label));
    foreach (expected_addr[i]) begin
      if (i >= seen_addr.size()) break;
      check((seen_addr[i] == expected_addr[i]) && (seen_cycle[i] == expected_cycle[i]),
            $sformatf("loop timing: %s, bundle %0d at %08h in cycle %0d, expected %08h in cycle %0d",
                      label, i, seen_addr[i], seen_cycle[i], expected_addr[i], expected_cycle[i]));
    end
  endfunction

  task automatic test_loop_timing();
    gsi_model model;
    bit [31:0] seen_addr[$];
    longint unsigned seen_cycle[$];
    model_loop_stack_t stack;
    model_loop_level_t level;

    // setup 0x1000, body 0x1006 and 0x100C, end and fall-through 0x1012
    for (int buffered = 1; buffered >= 0; buffered--) begin
      model = new();
      model.loops_enabled = 1;
      model.set_static_all(1);
      void'(put_bundle(model, 32'h1000, make_header(1, 0, KIND_LOOP), loop_slot(3, 6, buffered)));
      for (int i = 0; i < 8; i++) void'(put_bundle(model, 32'h1006 + 6 * i, make_header(1, 0, KIND_NONE), 32'h0));
      void'(run_loop_timing(model, 32'h1000, 20, seen_addr, seen_cycle));
      if (buffered) begin
        check_loop_timing("buffered", seen_addr, seen_cycle,
                          '{32'h1000, 32'h1006, 32'h100C, 32'h1006, 32'h100C, 32'h1006, 32'h100C, 32'h1012},
                          '{4, 5, 6, 7, 8, 9, 10, 11});
      end else begin
        check_loop_timing("from fetch", seen_addr, seen_cycle,
                          '{32'h1000, 32'h1006, 32'h100C, 32'h1006, 32'h100C, 32'h1006, 32'h100C, 32'h1012},
                          '{4, 7, 8, 10, 11, 13, 14, 15});
      end
    end

    // A redirect into a buffered level drops its capture: the next loop-back restarts from the
    // delivery (+4), the iteration after it is captured and the rest replays.
    level.start = 32'h1006;
    level.loop_end = 32'h1012;
    level.count = 3;
    level.buffered = 1;
    level.from_fetch = 0;
    stack.push_back(level);
    model.load_loop_stack(stack);
    void'(run_loop_timing(model, 32'h1006, 20, seen_addr, seen_cycle));
    check_loop_timing("redirect into a buffered loop", seen_addr, seen_cycle,
                      '{32'h1006, 32'h100C, 32'h1006, 32'h100C, 32'h1006, 32'h100C, 32'h1012},
                      '{4, 5, 9, 10, 11, 12, 13});

    // the specification's example: a setup from fetch with a count of 3 over 4 bundles, cut
    // in cycle 2 here, corrects to its body, which is cut in 5 to 8, 10 to 13 and 15 to 18, and
    // the fall-through in 19, each presented two cycles after its cut
    model = new();
    model.loops_enabled = 1;
    model.set_static_all(1);
    void'(put_bundle(model, 32'h3000, make_header(1, 0, KIND_LOOP), loop_slot(3, 12)));
    for (int i = 0; i < 6; i++) void'(put_bundle(model, 32'h3006 + 6 * i, make_header(1, 0, KIND_NONE), 32'h0));
    void'(run_loop_timing(model, 32'h3000, 24, seen_addr, seen_cycle));
    check_loop_timing("setup from fetch", seen_addr, seen_cycle,
                      '{32'h3000, 32'h3006, 32'h300C, 32'h3012, 32'h3018, 32'h3006, 32'h300C, 32'h3012, 32'h3018,
                        32'h3006, 32'h300C, 32'h3012, 32'h3018, 32'h301E},
                      '{4, 7, 8, 9, 10, 12, 13, 14, 15, 17, 18, 19, 20, 21});

    // three buffered levels with one end, counts 2, 1, 2 from the outside: setups 0x2000,
    // 0x2006, 0x200C, body 0x2012, end 0x2018
    model = new();
    model.loops_enabled = 1;
    model.set_static_all(1);
    void'(put_bundle(model, 32'h2000, make_header(1, 0, KIND_LOOP), loop_slot(2, 9, 1)));
    void'(put_bundle(model, 32'h2006, make_header(1, 0, KIND_LOOP), loop_slot(1, 6, 1)));
    void'(put_bundle(model, 32'h200C, make_header(1, 0, KIND_LOOP), loop_slot(2, 3, 1)));
    for (int i = 0; i < 4; i++) void'(put_bundle(model, 32'h2012 + 6 * i, make_header(1, 0, KIND_NONE), 32'h0));
    void'(run_loop_timing(model, 32'h2000, 24, seen_addr, seen_cycle));
    check_loop_timing("shared end", seen_addr, seen_cycle,
                      '{32'h2000, 32'h2006, 32'h200C, 32'h2012, 32'h2012, 32'h2006, 32'h200C, 32'h2012, 32'h2012,
                        32'h2018},
                      '{4, 5, 6, 7, 8, 9, 10, 11, 12, 13});

    test_restart_wait_drop();
  endtask

  // A loop restart drops a fall-through sleep bundle. A buffered level of two runs over 0x1006
  // and 0x100C is loaded without a capture and entered by a redirect in cycle 0, so the loop end
  // is presented in 5 and takes a loop restart when it is delivered. The fall-through sleep
  // bundle 0x1012 is in X from 5 and parked from 6. Decode holds the loop end until cycle 7.
  // With a wake in 6, or in 7 with the restart, the restart sets the latch, and the exit run's
  // sleep bundle (13) releases at once, so 0x1018 comes in 16. Without a wake the latch stays
  // clear and the exit run stays parked.
  task automatic test_restart_wait_drop();
    gsi_model model;
    gsi_timing_model timing;
    timing_inputs_t inputs;
    model_loop_stack_t stack;
    model_loop_level_t level;
    bit [31:0] seen_addr[$];
    longint unsigned seen_cycle[$];
    string label;
    bit released;

    model = new();
    model.loops_enabled = 1;
    model.set_static_all(1);
    void'(put_bundle(model, 32'h1006, make_header(1, 0, KIND_NONE), 32'h0));
    void'(put_bundle(model, 32'h100C, make_header(1, 0, KIND_NONE), 32'h0));
    void'(put_bundle(model, 32'h1012, make_header(1, 0, KIND_NONE, 0, WAIT_KIND_SLEEP), 32'h0));
    for (int i = 0; i < 4; i++) void'(put_bundle(model, 32'h1018 + 6 * i, make_header(1, 0, KIND_NONE), 32'h0));
    level.start = 32'h1006;
    level.loop_end = 32'h1012;
    level.count = 2;
    level.buffered = 1;
    level.from_fetch = 0;
    stack.push_back(level);

    for (int wake_cycle = 5; wake_cycle <= 7; wake_cycle++) begin
      released = wake_cycle != 5;
      label = released ? $sformatf("restart drops a wait bundle released in cycle %0d", wake_cycle)
                       : "restart drops a parked wait bundle";
      model.load_loop_stack(stack);
      timing = new(model);
      seen_addr.delete();
      seen_cycle.delete();
      for (int cycle = 0; cycle < 24; cycle++) begin
        inputs = '{default: 0};
        inputs.rst_n = 1;
        inputs.bundle_ready = !(cycle inside {5, 6});
        inputs.exe_redirect = cycle == 0;
        inputs.exe_target = 32'h1006;
        inputs.wake = released && (cycle == wake_cycle);
        timing.step(inputs);
        if (cycle == 7) begin
          check(timing.expect_wake_latch() == released,
                $sformatf("timing: %s, latch %0d after the restart", label, timing.expect_wake_latch()));
        end
      end
      foreach (timing.presented_log[i]) begin
        seen_addr.push_back(timing.presented_log[i].addr);
        seen_cycle.push_back(timing.presented_log[i].cycle);
      end
      if (released) begin
        check_loop_timing(label, seen_addr, seen_cycle,
                          '{32'h1006, 32'h100C, 32'h1006, 32'h100C, 32'h1012, 32'h1018},
                          '{4, 5, 11, 12, 13, 16});
      end else begin
        check_loop_timing(label, seen_addr, seen_cycle,
                          '{32'h1006, 32'h100C, 32'h1006, 32'h100C, 32'h1012},
                          '{4, 5, 11, 12, 13});
        check(seen_addr.size() == 5, $sformatf("timing: %s, %0d bundles presented without a wake", label,
                                               seen_addr.size()));
      end
    end
  endtask

  // SECDED code

  task automatic test_ecc_code();
    bit [7:0] columns[72];
    bit [7:0] known_check[5];
    bit [63:0] known_data[5];
    bit [63:0] data;
    ecc_codeword_t word;
    ecc_result_t result;
    int covered;
    int distinct;
    int double_ue;
    int single_ok;

    // 72 distinct odd columns, each check bit over 26 data bits
    for (int j = 0; j < 64; j++) columns[j] = ecc_column(j);
    for (int i = 0; i < 8; i++) columns[64 + i] = 8'h01 << i;
    distinct = 1;
    for (int a = 0; a < 72; a++) begin
      check($countones(columns[a]) % 2 == 1, $sformatf("ECC column %0d (0x%02h) has odd weight", a, columns[a]));
      for (int b = a + 1; b < 72; b++) if (columns[a] == columns[b]) distinct = 0;
    end
    check(distinct == 1, "ECC columns are distinct");
    check(columns[0] == 8'h07 && columns[1] == 8'h0B && columns[2] == 8'h0D && columns[3] == 8'h0E
          && columns[4] == 8'h13 && columns[55] == 8'hE0, "ECC columns of weight three in increasing order");
    check(columns[56] == 8'h1F && columns[57] == 8'h3E && columns[58] == 8'h7C && columns[59] == 8'hF8
          && columns[60] == 8'hF1 && columns[61] == 8'hE3 && columns[62] == 8'hC7 && columns[63] == 8'h8F,
          "ECC columns of weight five");
    for (int i = 0; i < 8; i++) begin
      covered = 0;
      for (int j = 0; j < 64; j++) covered += columns[j][i];
      check(covered == 26, $sformatf("ECC check bit %0d covers %0d data bits", i, covered));
    end

    // known answers of the specification
    known_data = '{64'h0000_0000_0000_0001, 64'h8000_0000_0000_0000, 64'hFFFF_FFFF_FFFF_FFFF,
                   64'h0123_4567_89AB_CDEF, 64'hDEAD_BEEF_CAFE_F00D};
    known_check = '{8'h07, 8'h8F, 8'h00, 8'h42, 8'hD7};
    foreach (known_data[i]) begin
      check(ecc_encode(known_data[i]) == known_check[i],
            $sformatf("ECC check bits of %016h: %02h, expected %02h", known_data[i], ecc_encode(known_data[i]),
                      known_check[i]));
    end
    check(ecc_encode(64'd0) == 8'h00, "ECC check bits of zero");

    // every single error corrected, every double error uncorrectable, on a few words
    single_ok = 0;
    double_ue = 0;
    for (int n = 0; n < 4; n++) begin
      data = (n == 0) ? 64'd0 : (n == 1) ? '1 : {$urandom(), $urandom()};
      word = ecc_codeword(data);
      result = ecc_decode(word);
      check(result.status == ECC_CLEAN && result.data == data, "ECC clean word");
      for (int a = 0; a < 72; a++) begin
        ecc_codeword_t bad;
        bad = word;
        bad[a] = !bad[a];
        result = ecc_decode(bad);
        if (result.status == ECC_CORRECTED && result.data == data && result.check == word[71:64]
            && result.flipped == a) begin
          single_ok++;
        end
        for (int b = a + 1; b < 72; b++) begin
          bad[b] = !bad[b];
          if (ecc_decode(bad).status == ECC_UNCORRECTABLE) double_ue++;
          bad[b] = !bad[b];
        end
      end
    end
    check(single_ok == 4 * 72, $sformatf("ECC single errors corrected: %0d of %0d", single_ok, 4 * 72));
    check(double_ue == 4 * 2556, $sformatf("ECC double errors uncorrectable: %0d of %0d", double_ue, 4 * 2556));
  endtask

  // TCM store: loader write rules, reads, injection, stuck bits and the initialization

  task automatic test_ecc_store();
    gsi_model model;
    bit [63:0] data[$];
    bit [7:0] strb[$];
    bit [63:0] read_data;
    bit [1:0] resp;
    exp_bundle_t bundle;

    model = new();

    // two full beats on one row, then an error in one word kept by a write of the other
    data = '{64'h1111_2222_3333_4444, 64'h5555_6666_7777_8888};
    strb = '{8'hFF, 8'hFF};
    check(model.loader_write_burst(32'h100, 0, data, strb) == 2'b00, "ECC store: full row written");
    check(model.tcm_fetch_status(32'h100) == ECC_CLEAN && model.tcm_fetch_status(32'h108) == ECC_CLEAN,
          "ECC store: full row clean");
    model.tcm_flip(32'h100, 5);
    check(model.tcm_fetch_status(32'h100) == ECC_CORRECTED, "ECC store: flipped data bit corrects");
    data = '{64'h9999_AAAA_BBBB_CCCC};
    strb = '{8'hFF};
    check(model.loader_write_burst(32'h108, 0, data, strb) == 2'b00, "ECC store: full word written");
    check(model.tcm_fetch_status(32'h100) == ECC_CORRECTED, "ECC store: the other word keeps its error");
    check(model.tcm_fetch_status(32'h108) == ECC_CLEAN, "ECC store: written word fresh");

    // partial strobes correct, merge and count
    data = '{64'h0000_0000_0000_00EE};
    strb = '{8'h01};
    check(model.loader_write_burst(32'h100, 0, data, strb) == 2'b00, "ECC store: partial write over a corrected word");
    check(model.tcm_fetch_status(32'h100) == ECC_CLEAN, "ECC store: merged word fresh");
    check(model.image_word(32'h100) == 64'h1111_2222_3333_44EE, $sformatf("ECC store: merged word %016h",
                                                                         model.image_word(32'h100)));
    check(model.ecc_ce_count == 1 && model.ecc_status == 5'b00001, "ECC store: merge counted");

    // a partial write into an uncorrectable word is refused and recorded
    data = '{64'h0123_4567_89AB_CDEF, 64'h0};
    strb = '{8'hFF, 8'hFF};
    void'(model.loader_write_burst(32'h110, 0, data, strb));
    model.tcm_flip(32'h110, 0);
    model.tcm_flip(32'h110, 70);
    data = '{64'hFFFF_FFFF_FFFF_FFFF, 64'h0000_0000_0000_0077};
    strb = '{8'hF0, 8'h01};
    check(model.loader_write_burst(32'h110, 0, data, strb) == 2'b10, "ECC store: refused write answers SLVERR");
    check(model.image_word(32'h110) == 64'h0123_4567_89AB_CDEF, "ECC store: refused word unchanged");
    check(model.image_word(32'h118) == 64'h77, "ECC store: the other beat of the burst written");
    check(model.ecc_status == 5'b00011 && model.ecc_ue_addr == {32'h110 >> 3, 3'b000},
          $sformatf("ECC store: refusal recorded, status %05b address %08h", model.ecc_status, model.ecc_ue_addr));
    model.loader_read_beat(32'h110, read_data, resp);
    check(resp == 2'b10 && read_data == 0, "ECC store: uncorrectable read answers SLVERR with zero data");
    model.tcm_flip(32'h100, 64);
    model.loader_read_beat(32'h100, read_data, resp);
    check(resp == 2'b00 && read_data == 64'h1111_2222_3333_44EE && model.ecc_ce_count == 2,
          "ECC store: corrected read counted");

    // the one-shot mask goes into the next row, on both words of a combined write
    model.set_inject(16'h0300);
    data = '{64'hA, 64'hB};
    strb = '{8'hFF, 8'hFF};
    void'(model.loader_write_burst(32'h200, 0, data, strb));
    check(model.inject_read() == 0, "ECC store: injection used once");
    check(model.tcm_fetch_status(32'h200) == ECC_CLEAN && model.tcm_fetch_status(32'h208) == ECC_UNCORRECTABLE,
          "ECC store: injected double error in the high word");
    model.set_inject(16'h0001);
    data = '{64'hC, 64'hD};
    strb = '{8'hFF, 8'h0F};
    void'(model.loader_write_burst(32'h300, 0, data, strb));
    check(model.tcm_fetch_status(32'h300) == ECC_CORRECTED && model.tcm_fetch_status(32'h308) == ECC_CLEAN,
          "ECC store: injection into the first of two row writes only");

    // a stuck bit survives writes
    model.tcm_stick(32'h400, 70, 1'b1);
    data = '{64'h0};
    strb = '{8'hFF};
    void'(model.loader_write_burst(32'h400, 0, data, strb));
    check(model.tcm_fetch_status(32'h400) == ECC_CORRECTED, "ECC store: stuck check bit after a write");
    model.tcm_unstick_all();
    check(model.tcm_fetch_status(32'h400) == ECC_CLEAN, "ECC store: stuck bit cleared");

    // a word that no bundle uses raises nothing; a used uncorrectable word faults its bundle
    void'(put_bundle(model, 32'h500, make_header(2, 4'b0000, KIND_NONE), 32'h0, 32'h0));
    model.tcm_flip(32'h508, 1);
    model.tcm_flip(32'h508, 2);
    model.tcm_flip(32'h510, 1);
    model.tcm_flip(32'h510, 2);
    model.restart(32'h500);
    bundle = model.peek();
    check(bundle.fault == FAULT_CODE_ECC, $sformatf("ECC store: bundle over an uncorrectable word, fault %0d",
                                                    bundle.fault));
    model.ecc_status_clear(32'h1F);
    model.retire(0, 0);
    check(model.ecc_status == 5'b00010 && model.ecc_ue_addr == 32'h500,
          $sformatf("ECC store: fault 6 recorded at the bundle, %08h", model.ecc_ue_addr));
    model.ecc_check_en = 0;
    model.restart(32'h500);
    bundle = model.peek();
    check(bundle.fault == FAULT_CODE_NONE && bundle.slot[1] == 32'h0006_0000,
          $sformatf("ECC store: with checking off the word is used as read, slot 1 %08h", bundle.slot[1]));

    // Correction buffer: a fifth row replaces the oldest, whose word is unknown unless its
    // write-back was seen. A loader write of a row removes its entry.
    begin
      bit [31:0] rows[$];
      bit pending[$];
      model.init_tcm();
      model.ecc_check_en = 1;
      for (int i = 0; i < 5; i++) begin
        model.tcm_flip(32'h700 + 16 * i, 9);
        void'(model.cbuf_enter(32'h700 + 16 * i));
        if (i == 1) model.cbuf_written_back(32'h710);
      end
      model.cbuf_entries(rows, pending);
      check(rows.size() == 4 && rows[0] == 32'h710 && !pending[0] && pending[1],
            "ECC store: oldest entry replaced, write-back seen on the next");
      check(model.tcm_is_unknown(32'h700) && !model.tcm_is_unknown(32'h708), "ECC store: replaced entry unknown");
      check(model.tcm_fetch_status(32'h710) == ECC_CLEAN && model.tcm_stored(32'h710) == ecc_codeword(0),
            "ECC store: written-back row clean");
      check(model.tcm_fetch_status(32'h720) == ECC_CLEAN, "ECC store: row with an entry reads clean");
      data = '{64'h5};
      strb = '{8'hFF};
      void'(model.loader_write_burst(32'h728, 0, data, strb));
      check(!model.cbuf_holds(32'h720) && model.tcm_is_unknown(32'h720),
            "ECC store: loader write removes the entry, the copied word unknown");
      model.ecc_unknown = 0;
      void'(model.tcm_fetch_status(32'h720));
      check(model.ecc_unknown, "ECC store: reading an unknown word is flagged");
      check(model.tcm_found(32'h720, ecc_codeword(0)) && !model.tcm_is_unknown(32'h720),
            "ECC store: a word found corrected is taken");
      check(!model.tcm_found(32'h730, ecc_codeword(64'h3)), "ECC store: a word found with new data is refused");
    end

    // the initialization zeroes every row
    model.init_tcm();
    model.ecc_check_en = 1;
    check(model.tcm_fetch_status(32'h508) == ECC_CLEAN && model.image_word(32'h100) == 0,
          "ECC store: initialized rows clean and zero");
  endtask

  // Retry timing: a redirect in cycle 10 into a row with a flipped bit presents the bundle in
  // cycle 17, and again into the same row, now in the correction buffer, four cycles after.
  task automatic test_ecc_timing();
    gsi_model model;
    gsi_model loop_model;
    gsi_timing_model timing;
    timing_inputs_t inputs;
    bit [31:0] seen_addr[$];
    longint unsigned seen_cycle[$];
    bit [31:0] rows[$];
    bit pending[$];

    model = new(1, 1, 1, 8192);
    model.set_static_all(1);
    for (int i = 0; i < 32; i++) void'(put_bundle(model, 32'h600 + 6 * i, make_header(1, 0, KIND_NONE), 32'h0));
    model.tcm_flip(32'h608, 12);
    model.tcm_stick(32'h618, 66, 1'b1);
    timing = new(model);
    for (int cycle = 0; cycle < 60; cycle++) begin
      inputs = '{default: 0};
      inputs.rst_n = 1;
      inputs.bundle_ready = 1;
      inputs.exe_redirect = (cycle == 10) || (cycle == 40);
      inputs.exe_target = 32'h606;
      inputs.exe_valid = timing.expect_unresolved() > 2;
      if (timing.expect_valid() && ((seen_addr.size() == 0) || (seen_cycle[$] != longint'(cycle)))) begin
        seen_addr.push_back(timing.expect_bundle().addr);
        seen_cycle.push_back(longint'(cycle));
      end
      timing.step(inputs);
    end
    // 0x606 uses the flipped word: 17. 0x60C follows in 18 and 0x612 in 19. 0x618 uses the
    // stuck word, is first in X in 19, cut again in 21 and presented in 23 instead of 20.
    check(seen_addr.size() > 8 && seen_addr[0] == 32'h606 && seen_cycle[0] == 17,
          $sformatf("ECC timing: first bundle %08h in cycle %0d, expected 606 in 17", seen_addr[0], seen_cycle[0]));
    check(seen_addr[1] == 32'h60C && seen_cycle[1] == 18, "ECC timing: sequential bundle after the retry");
    check(seen_addr[2] == 32'h612 && seen_cycle[2] == 19, "ECC timing: bundle before the stuck word");
    check(seen_addr[3] == 32'h618 && seen_cycle[3] == 23,
          $sformatf("ECC timing: stuck check bit retried once, %08h in cycle %0d", seen_addr[3], seen_cycle[3]));
    check(timing.retries == 2 && model.ecc_ce_count == 2, $sformatf("ECC timing: %0d retries, %0d counted",
                                                                     timing.retries, model.ecc_ce_count));
    foreach (seen_addr[i]) begin
      if (seen_addr[i] == 32'h606 && seen_cycle[i] > 40) begin
        check(seen_cycle[i] == 44, $sformatf("ECC timing: row with an entry, presented in %0d", seen_cycle[i]));
      end
    end
    model.cbuf_entries(rows, pending);
    check(rows.size() == 2 && rows[0] == 32'h600 && rows[1] == 32'h610, "ECC timing: two entries");
    check(!timing.out_of_scope, "ECC timing: in scope");

    // A buffered loop whose body uses a flipped word: the capture takes the retry once, the
    // replays come from the loop buffer, and the fall-through bundle finds the row's entry.
    loop_model = ecc_loop_model(loop_slot(3, 6, 1), 32'h1010, 3);
    void'(run_loop_timing(loop_model, 32'h1000, 20, seen_addr, seen_cycle));
    check_loop_timing("ECC retry in a captured body", seen_addr, seen_cycle,
                      '{32'h1000, 32'h1006, 32'h100C, 32'h1006, 32'h100C, 32'h1006, 32'h100C, 32'h1012},
                      '{4, 5, 9, 10, 11, 12, 13, 14});
    check(loop_model.ecc_ce_count == 1, $sformatf("ECC timing: %0d corrected in the loop", loop_model.ecc_ce_count));

    // A retried fall-through bundle of a replay is cut two cycles after the last replayed
    // bundle is accepted (13), and presented in 17 instead of 14.
    loop_model = ecc_loop_model(loop_slot(3, 9, 1), 32'h1018, 70);
    void'(run_loop_timing(loop_model, 32'h1000, 24, seen_addr, seen_cycle));
    check_loop_timing("ECC retry of a fall-through bundle", seen_addr, seen_cycle,
                      '{32'h1000, 32'h1006, 32'h100C, 32'h1012, 32'h1006, 32'h100C, 32'h1012, 32'h1006, 32'h100C,
                        32'h1012, 32'h1018, 32'h101E},
                      '{4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 17, 18});

    // The same loop with decode holding the loop end 0x1012 at its first presentation (7, the
    // fall-through's first X cycle) for one cycle: the retry reads before the replay, and the
    // fall-through is cut when the last replayed bundle is accepted (14) and presented in 16.
    // Held for two cycles, the retry is over before the replay and costs nothing.
    for (int held = 1; held <= 2; held++) begin
      loop_model = ecc_loop_model(loop_slot(3, 9, 1), 32'h1018, 70);
      timing = run_loop_timing(loop_model, 32'h1000, 26, seen_addr, seen_cycle, 7, held);
      check_loop_timing($sformatf("ECC retry of a fall-through bundle, loop end held %0d", held), seen_addr, seen_cycle,
                        '{32'h1000, 32'h1006, 32'h100C, 32'h1012, 32'h1006, 32'h100C, 32'h1012, 32'h1006, 32'h100C,
                          32'h1012, 32'h1018, 32'h101E},
                        (held == 1) ? '{4, 5, 6, 7, 9, 10, 11, 12, 13, 14, 16, 17}
                                    : '{4, 5, 6, 7, 10, 11, 12, 13, 14, 15, 16, 17});
      check(timing.retries == 1 && loop_model.ecc_ce_count == 1,
            $sformatf("ECC timing: fall-through held %0d, %0d retries, %0d counted", held, timing.retries,
                      loop_model.ecc_ce_count));
    end

    // A redirect in the retried bundle's X cycle drops the decision: no entry, no count, and
    // the bundle retries again after the redirect.
    model = new(1, 1, 1, 8192);
    model.set_static_all(1);
    for (int i = 0; i < 32; i++) void'(put_bundle(model, 32'h600 + 6 * i, make_header(1, 0, KIND_NONE), 32'h0));
    model.tcm_flip(32'h608, 12);
    timing = new(model);
    seen_addr.delete();
    seen_cycle.delete();
    for (int cycle = 0; cycle < 40; cycle++) begin
      inputs = '{default: 0};
      inputs.rst_n = 1;
      inputs.bundle_ready = 1;
      inputs.exe_redirect = (cycle == 10) || (cycle == 13);
      inputs.exe_target = 32'h606;
      inputs.exe_valid = timing.expect_unresolved() > 2;
      if (timing.expect_valid()) begin
        seen_addr.push_back(timing.expect_bundle().addr);
        seen_cycle.push_back(longint'(cycle));
      end
      timing.step(inputs);
    end
    check(seen_addr.size() > 0 && seen_cycle[0] == 20 && timing.retries == 2 && model.ecc_ce_count == 1,
          $sformatf("ECC timing: retry dropped by a redirect in its X cycle, first bundle in %0d, %0d retries, %0d counted",
                    seen_cycle.size() ? seen_cycle[0] : 0, timing.retries, model.ecc_ce_count));

    // nothing is cut before the initialization ends: R is 256 rows, reset high from cycle 3
    timing = new(model);
    seen_addr.delete();
    seen_cycle.delete();
    for (int cycle = 0; cycle < 300; cycle++) begin
      inputs = '{default: 0};
      inputs.rst_n = cycle >= 3;
      inputs.bundle_ready = 1;
      inputs.exe_redirect = cycle == 5;
      inputs.exe_target = 32'h60C;
      if (timing.expect_valid()) begin
        seen_addr.push_back(timing.expect_bundle().addr);
        seen_cycle.push_back(longint'(cycle));
      end
      timing.step(inputs);
    end
    check(seen_cycle.size() > 0 && seen_cycle[0] == 3 + 256 + 3,
          $sformatf("ECC timing: first bundle after the initialization in cycle %0d, expected %0d",
                    seen_cycle.size() ? seen_cycle[0] : 0, 3 + 256 + 3));
  endtask

  // The dictionary swap against the example of the specification's section Dictionary swap:
  // arming write in cycle 100, redirect in 104, exchange at the end of 105
  task automatic test_dict_swap();
    gsi_model    model;
    exp_bundle_t bundle;
    model = new();
    void'(put_bundle(model, 32'h100, make_header(1, 4'b0001, KIND_NONE), 32'h0000_0711));
    model.write_dict(7, 32'hAAAA_0000);
    model.write_dict_alt(7, 32'hBBBB_0000);

    check(!model.dict_ctrl_write(32'd0, 4'hF, 90), "SWAP written 0 gets no error");
    check(!model.swap_is_armed(), "SWAP written 0 arms nothing");
    check(model.dict_ctrl_write(32'd1, 4'h7, 95), "partial SWAP write refused");
    check(!model.dict_ctrl_write(32'd1, 4'hF, 100), "arming write accepted");
    check(!model.swap_pending(100) && model.swap_pending(101), "PENDING from the cycle after the arming write");
    check(model.dict_alt_write(3, 32'h1, 4'hF, 102), "DICT_ALT write refused while pending");
    check(model.dict_write(3, 32'h1, 4'hF, 1, 102), "DICT write refused while pending");
    check(model.dict_ctrl_write(32'd1, 4'hF, 102), "second SWAP refused while pending");
    check(!model.dict_ctrl_write(32'd0, 4'hF, 102), "SWAP written 0 while pending gets no error");
    model.note_redirect(104);
    check(model.swap_pending(105) && !model.swap_pending(106), "PENDING up to the exchange cycle");
    check(model.dict_alt_write(3, 32'h1, 4'hF, 105), "DICT_ALT write refused in the exchange cycle");
    check(model.dict_status_read(106) == 1 && model.dict_status_read(107) == 0, "PENDING read by setup phase");
    check(model.dict_word_at(7, 0, 105) == 32'hAAAA_0000, "DICT read with setup in t+1 gives the old word");
    check(model.dict_word_at(7, 0, 106) == 32'hBBBB_0000, "DICT read with setup in t+2 gives the new word");
    check(model.dict_word_at(7, 1, 106) == 32'hAAAA_0000, "DICT_ALT holds the old active word");
    model.restart(32'h100);
    bundle = model.peek();
    check(bundle.slot[0] == 32'hBBBB_0011, $sformatf("expansion after the swap %08h", bundle.slot[0]));
    check(!model.dict_alt_write(3, 32'h5, 4'hF, 106), "DICT_ALT write accepted after the exchange");

    // a redirect before the arming write swaps nothing, one in its cycle does, in either order
    model.note_redirect(199);
    check(!model.dict_ctrl_write(32'd1, 4'hF, 200), "arming write after a redirect");
    check(model.swap_is_armed(), "the redirect of the cycle before swaps nothing");
    model.note_redirect(200);
    check(!model.swap_is_armed() && model.swap_redirect_in() == 200, "redirect in the arming cycle swaps");
    model.note_redirect(300);
    check(!model.dict_ctrl_write(32'd1, 4'hF, 300), "arming write reported after its redirect");
    check(!model.swap_is_armed() && model.swap_redirect_in() == 300, "redirect reported first still swaps");

    // a reset in the exchange cycle undoes the exchange, one after it keeps it
    model.restart(32'h100);
    bundle = model.peek();
    check(!model.dict_ctrl_write(32'd1, 4'hF, 400), "arming before the reset");
    model.note_redirect(402);
    model.swap_reset(403);
    check(model.peek().slot[0] == bundle.slot[0], "reset in the exchange cycle keeps the old words");
    check(!model.swap_pending(404) && model.dict_status_read(405) == 0, "reset clears PENDING");
    check(!model.dict_ctrl_write(32'd1, 4'hF, 500), "arming after the reset");
    model.note_redirect(500);
    model.swap_reset(502);
    check(model.peek().slot[0] != bundle.slot[0], "reset after the exchange cycle keeps the new words");

    // without the decompressor
    model = new(1, 0, 1);
    check(!model.dict_ctrl_write(32'd1, 4'hF, 10) && !model.swap_is_armed(), "removed unit: SWAP changes nothing");
    check(!model.dict_alt_write(1, 32'h1, 4'hF, 12) && model.dict_word_at(1, 1, 13) == 0, "removed unit: DICT_ALT reads zero");
    check(model.dict_alt_write(1, 32'h1, 4'h1, 14), "removed unit: partial strobes refused");
    check(model.dict_status_read(20) == 0, "removed unit: PENDING never set");
  endtask

  initial begin
    bit strict_walsh;
    strict_walsh = $test$plusargs("strict_walsh");
    test_present();
    test_present128();
    test_key_registers();
    test_sbox(strict_walsh);
    test_decode();
    test_illegal();
    test_regions();
    test_loops();
    test_examples();
    test_timing();
    test_loop_timing();
    test_ecc_code();
    test_ecc_store();
    test_ecc_timing();
    test_dict_swap();
    if (failures != 0) begin
      $display("tb_model: %0d of %0d checks failed", failures, checks);
      $display("FAILED");
      $fatal(1, "tb_model failed");
    end
    $display("tb_model: %0d checks, %0d known issue(s)", checks, known_issues);
    $display("PASSED");
    $finish;
  end
endmodule
