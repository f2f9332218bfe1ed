// SECDED code of the TCM and cache data arrays
package gsi_ecc_pkg;
  import gsi_pkg::*;

  // (72,64) Hsiao code. Check bit i has the column 1 << i. Data bits 0 to 55 take the 56
  // bytes of weight three in increasing order, and data bits 56 to 63 take 0x1F rotated
  // left by 0 to 7. Every check bit is then the parity of 26 data bits, and zero data has
  // zero check bits, so an initialized row is all zeros.
  localparam logic [63:0][7:0] ECC_COLUMNS = {
      8'h8F, 8'hC7, 8'hE3, 8'hF1, 8'hF8, 8'h7C, 8'h3E, 8'h1F,
      8'hE0, 8'hD0, 8'hC8, 8'hC4, 8'hC2, 8'hC1, 8'hB0, 8'hA8,
      8'hA4, 8'hA2, 8'hA1, 8'h98, 8'h94, 8'h92, 8'h91, 8'h8C,
      8'h8A, 8'h89, 8'h86, 8'h85, 8'h83, 8'h70, 8'h68, 8'h64,
      8'h62, 8'h61, 8'h58, 8'h54, 8'h52, 8'h51, 8'h4C, 8'h4A,
      8'h49, 8'h46, 8'h45, 8'h43, 8'h38, 8'h34, 8'h32, 8'h31,
      8'h2C, 8'h2A, 8'h29, 8'h26, 8'h25, 8'h23, 8'h1C, 8'h1A,
      8'h19, 8'h16, 8'h15, 8'h13, 8'h0E, 8'h0D, 8'h0B, 8'h07
  };

  localparam int unsigned ECC_ROW_CHECK_W = 16;
  localparam int unsigned ECC_ROW_W = 11;  // TCM row index of a 64 KiB bank, cache set below

  typedef logic [7:0] ecc_check_t;
  typedef logic [ECC_ROW_CHECK_W-1:0] ecc_row_check_t;

  // one 128-bit row with its check bits, check[7:0] for data[63:0]
  typedef struct packed {
    ecc_row_check_t check;
    packet_t        data;
  } ecc_row_t;

  // a decoded word: data and check bits corrected where correctable, as read otherwise
  typedef struct packed {
    logic        ce;
    logic        ue;
    ecc_check_t  check;
    logic [63:0] data;
  } ecc_word_t;

  // Place of one row. For the TCM, unit is the bank and row the row within the half. For the
  // cache data array, unit is the way and row[6:0] the set.
  typedef struct packed {
    logic                 cache;
    logic                 unit;
    logic                 half;
    logic [ECC_ROW_W-1:0] row;
  } ecc_loc_t;

  localparam int unsigned ECC_CLEAR_PORTS = 3;

  // Row writes and line clears of other units in one cycle: the TCM row write and TCM
  // initialization, the line writer's writes of each way and half, the line clears and
  // invalidate-all.
  typedef struct packed {
    logic                                     tcm_valid;
    ecc_loc_t                                 tcm_loc;
    logic                                     tcm_init;
    logic [IC_WAYS-1:0][1:0]                  cache_en;
    logic [IC_WAYS-1:0][1:0][IC_SET_W-1:0]    cache_set;
    logic [ECC_CLEAR_PORTS-1:0]               clear_valid;
    logic [ECC_CLEAR_PORTS-1:0]               clear_way;
    logic [ECC_CLEAR_PORTS-1:0][IC_SET_W-1:0] clear_set;
    logic                                     clear_all;
  } ecc_notice_t;

  // A fetch retry enters at most two rows, so a source corrects at most four words in a cycle.
  localparam int unsigned ECC_EVENT_WORDS = 4;
  localparam int unsigned ECC_CE_W = $clog2(ECC_EVENT_WORDS + 1);

  // errors seen by one source in one cycle, towards the registers
  typedef struct packed {
    logic [ECC_CE_W-1:0] ce;     // number of words corrected
    logic                ue;
    logic                cache;
    logic                scrub;
    logic [28:0]         word;   // byte address bits 31:3 of the first uncorrectable word
  } ecc_event_t;

  function automatic ecc_check_t ecc_encode(logic [63:0] data);
    ecc_check_t check;
    check = '0;
    for (int bit_idx = 0; bit_idx < 64; bit_idx++) begin
      if (data[bit_idx]) check ^= ECC_COLUMNS[bit_idx];
    end
    return check;
  endfunction

  function automatic ecc_row_check_t ecc_encode_row(packet_t data);
    return {ecc_encode(data[127:64]), ecc_encode(data[63:0])};
  endfunction

  function automatic logic [7:0] ecc_syndrome(logic [63:0] data, ecc_check_t check);
    return ecc_encode(data) ^ check;
  endfunction

  // classification of a syndrome alone, {ce, ue}
  function automatic logic [1:0] ecc_classify(logic [7:0] syndrome);
    logic found;
    found = 1'b0;
    for (int bit_idx = 0; bit_idx < 64; bit_idx++) begin
      if (syndrome == ECC_COLUMNS[bit_idx]) found = 1'b1;
    end
    for (int bit_idx = 0; bit_idx < 8; bit_idx++) begin
      if (syndrome == 8'(1 << bit_idx)) found = 1'b1;
    end
    if (syndrome == 8'd0) return 2'b00;
    return found ? 2'b10 : 2'b01;
  endfunction

  // A syndrome equal to a column names the flipped bit, in the data or in the check bits, which
  // are returned as {check, data}. Any other syndrome leaves the word as read. Because the code is
  // linear, the corrected word's check bits are those of a fresh encode.
  function automatic logic [71:0] ecc_correct_syndrome(logic [63:0] data, ecc_check_t check,
                                                       logic [7:0] syndrome);
    logic [63:0] data_fix;
    ecc_check_t  check_fix;
    data_fix  = data;
    check_fix = check;
    for (int bit_idx = 0; bit_idx < 64; bit_idx++) begin
      if (syndrome == ECC_COLUMNS[bit_idx]) data_fix[bit_idx] = !data[bit_idx];
    end
    for (int bit_idx = 0; bit_idx < 8; bit_idx++) begin
      if (syndrome == 8'(1 << bit_idx)) check_fix[bit_idx] = !check[bit_idx];
    end
    return {check_fix, data_fix};
  endfunction

  function automatic ecc_word_t ecc_correct(logic [63:0] data, ecc_check_t check);
    ecc_word_t  word;
    logic [7:0] syndrome;
    syndrome = ecc_syndrome(data, check);
    {word.check, word.data} = ecc_correct_syndrome(data, check, syndrome);
    {word.ce, word.ue} = ecc_classify(syndrome);
    return word;
  endfunction

  // 1 when the notice writes the row at loc or clears its line
  function automatic logic ecc_row_written(ecc_loc_t loc, ecc_notice_t writes);
    logic written;
    written = 1'b0;
    if (!loc.cache) begin
      written = writes.tcm_init || (writes.tcm_valid && (writes.tcm_loc == loc));
    end else begin
      written = writes.clear_all;
      for (int way = 0; way < IC_WAYS; way++) begin
        for (int half = 0; half < 2; half++) begin
          if (writes.cache_en[way][half] && (loc.unit == 1'(way)) && (loc.half == 1'(half)) &&
              (loc.row[IC_SET_W-1:0] == writes.cache_set[way][half])) begin
            written = 1'b1;
          end
        end
      end
      for (int port = 0; port < ECC_CLEAR_PORTS; port++) begin
        if (writes.clear_valid[port] && (loc.unit == writes.clear_way[port]) &&
            (loc.row[IC_SET_W-1:0] == writes.clear_set[port])) begin
          written = 1'b1;
        end
      end
    end
    return written;
  endfunction

endpackage
