// Unit test of the SECDED package functions against the reference model's code

module tb_ecc;
  import gsi_pkg::*;
  import gsi_ecc_pkg::*;
  import gsi_model_pkg::*;

  localparam int RANDOM_WORDS = 100000;
  localparam int ERROR_WORDS = 16;
  localparam int MAX_REPORTS = 20;

  string test_name;
  int    errors;
  int    checks;
  int    seen_status[3];

  function automatic void report(string what);
    errors++;
    if (errors <= MAX_REPORTS) $display("ERROR: %s", what);
  endfunction

  // One stored word through the package and the model. Every output of the package functions
  // must match: the check bits of its data, the syndrome, the class and the corrected word.
  function automatic void compare(ecc_codeword_t word);
    ecc_result_t expected;
    ecc_word_t   seen;
    logic [7:0]  syndrome;
    logic [1:0]  classified;
    bit          expect_ce;
    bit          expect_ue;

    checks++;
    expected = ecc_decode(word);
    seen_status[expected.status]++;
    expect_ce = expected.status == ECC_CORRECTED;
    expect_ue = expected.status == ECC_UNCORRECTABLE;

    if (gsi_ecc_pkg::ecc_encode(word[63:0]) !== gsi_model_pkg::ecc_encode(word[63:0])) begin
      report($sformatf("ecc_encode(%016h) = %02h, model %02h", word[63:0], gsi_ecc_pkg::ecc_encode(word[63:0]),
                       gsi_model_pkg::ecc_encode(word[63:0])));
    end

    syndrome = gsi_ecc_pkg::ecc_syndrome(word[63:0], word[71:64]);
    if (syndrome !== gsi_model_pkg::ecc_syndrome(word[63:0], word[71:64])) begin
      report($sformatf("ecc_syndrome(%018h) = %02h, model %02h", word, syndrome,
                       gsi_model_pkg::ecc_syndrome(word[63:0], word[71:64])));
    end

    classified = ecc_classify(gsi_model_pkg::ecc_syndrome(word[63:0], word[71:64]));
    if (classified !== {expect_ce, expect_ue}) begin
      report($sformatf("ecc_classify of %018h = %b, model %b", word, classified, {expect_ce, expect_ue}));
    end

    seen = ecc_correct(word[63:0], word[71:64]);
    if (seen.ce !== expect_ce || seen.ue !== expect_ue || seen.data !== expected.data
        || seen.check !== expected.check) begin
      report($sformatf("ecc_correct(%018h) = ce %b ue %b %02h_%016h, model ce %b ue %b %02h_%016h", word,
                       seen.ce, seen.ue, seen.check, seen.data, expect_ce, expect_ue, expected.check, expected.data));
    end
  endfunction

  function automatic bit [63:0] random_word(int n);
    if (n == 0) return 64'd0;
    if (n == 1) return '1;
    return {$urandom(), $urandom()};
  endfunction

  // every single and double error of a few words, clean words included
  task automatic test_errors();
    ecc_codeword_t word;
    ecc_codeword_t bad;
    for (int n = 0; n < ERROR_WORDS; n++) begin
      word = ecc_codeword(random_word(n));
      compare(word);
      for (int a = 0; a < 72; a++) begin
        bad = word;
        bad[a] = !bad[a];
        compare(bad);
        for (int b = a + 1; b < 72; b++) begin
          bad[b] = !bad[b];
          compare(bad);
          bad[b] = !bad[b];
        end
      end
    end
    if (checks != ERROR_WORDS * (1 + 72 + 2556)) report($sformatf("%0d words compared", checks));
    if (seen_status[ECC_CORRECTED] != ERROR_WORDS * 72) begin
      report($sformatf("%0d correctable words, expected %0d", seen_status[ECC_CORRECTED], ERROR_WORDS * 72));
    end
    if (seen_status[ECC_UNCORRECTABLE] != ERROR_WORDS * 2556) begin
      report($sformatf("%0d uncorrectable words, expected %0d", seen_status[ECC_UNCORRECTABLE], ERROR_WORDS * 2556));
    end
  endtask

  // Random data with fresh check bits, and random data with random check bits, which reach
  // every syndrome.
  task automatic test_random();
    ecc_codeword_t word;
    packet_t       row;
    for (int n = 0; n < RANDOM_WORDS; n++) begin
      word = ecc_codeword(random_word(n));
      compare(word);
      word[71:64] = 8'($urandom());
      compare(word);
      if (n % 16 == 0) begin
        row = {random_word(n + 2), random_word(n + 3)};
        checks++;
        if (ecc_encode_row(row) !== {gsi_model_pkg::ecc_encode(row[127:64]), gsi_model_pkg::ecc_encode(row[63:0])}) begin
          report($sformatf("ecc_encode_row(%032h) = %04h", row, ecc_encode_row(row)));
        end
      end
    end
    if (seen_status[ECC_CLEAN] < RANDOM_WORDS || seen_status[ECC_CORRECTED] == 0
        || seen_status[ECC_UNCORRECTABLE] == 0) begin
      report($sformatf("random words: %0d clean, %0d correctable, %0d uncorrectable", seen_status[ECC_CLEAN],
                       seen_status[ECC_CORRECTED], seen_status[ECC_UNCORRECTABLE]));
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "errors";
    case (test_name)
      "errors": test_errors();
      "random": test_random();
      default: report($sformatf("unknown test %s", test_name));
    endcase
    $display("tb_ecc %s: %0d words compared, %0d clean, %0d correctable, %0d uncorrectable", test_name, checks,
             seen_status[ECC_CLEAN], seen_status[ECC_CORRECTED], seen_status[ECC_UNCORRECTABLE]);
    if (errors != 0) begin
      $display("ERROR: tb_ecc %s: %0d mismatches", test_name, errors);
      $fatal(1, "tb_ecc failed");
    end
    $display("TEST %s PASSED", test_name);
    $finish;
  end

endmodule
