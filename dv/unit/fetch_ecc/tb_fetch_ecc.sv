// Unit testbench of the fetch-side ECC decision: random packets, errors, row writes and cuts

module tb_fetch_ecc;
  import gsi_pkg::*;
  import gsi_ecc_pkg::*;

  localparam int HALF_PERIOD = 5;
  localparam int CASES = 20000;
  localparam int MAX_REPORTS = 20;

  string test_name;
  int    errors;
  int    cases;
  int    reached[string];
  int    four_words;  // retries that report all four words, too rare for the bound of 20

  logic  clk;
  logic  rst_n;

  initial begin
    clk = 1'b0;
    forever #HALF_PERIOD clk = ~clk;
  end

  // DUT ports
  logic                          flush;
  logic                          check_on;
  pkt_addr_t       [1:0]         a_pkt;
  ecc_loc_t        [1:0]         a_loc;
  packet_t         [1:0]         l_data;
  ecc_row_check_t  [1:0]         l_check;
  logic            [1:0]         l_macro;
  logic            [1:0]         l_cache;
  logic            [1:0]         l_way;
  pkt_addr_t       [1:0]         l_pkt;
  logic            [1:0]         head;
  logic            [2:0]         occ;
  logic            [1:0]         live;
  packet_t         [3:0]         slot_data;
  logic                          x_free;
  logic            [3:0]         cut_beats;
  logic                          cut_head_beat;
  parcel_idx_t                   cut_start;
  len_code_t                     cut_len_code;
  logic                          cut_next;
  logic            [3:0]         beat_faulted;
  logic                          x_first;
  pc_t                           x_pc;
  logic                          hand_on;
  logic                          retry;
  logic                          fault;
  logic            [1:0]         alloc_valid;
  ecc_loc_t        [1:0]         alloc_loc;
  ecc_row_t        [1:0]         alloc_row;
  logic                          inv_valid;
  logic                          inv_way;
  logic            [6:0]         inv_set;
  logic                          tcm_write_valid;
  ecc_loc_t                      tcm_write_loc;
  logic                          tcm_init;
  logic            [1:0][1:0]    cache_write_en;
  logic            [1:0][1:0][6:0] cache_write_set;
  logic            [2:0]         cache_clear_valid;
  logic            [2:0]         cache_clear_way;
  logic            [2:0][6:0]    cache_clear_set;
  logic                          cache_clear_all;
  ecc_event_t                    event_out;
  ecc_notice_t                   notice;

  always_comb begin
    notice.tcm_valid   = tcm_write_valid;
    notice.tcm_loc     = tcm_write_loc;
    notice.tcm_init    = tcm_init;
    notice.cache_en    = cache_write_en;
    notice.cache_set   = cache_write_set;
    notice.clear_valid = cache_clear_valid;
    notice.clear_way   = cache_clear_way;
    notice.clear_set   = cache_clear_set;
    notice.clear_all   = cache_clear_all;
  end

  gsi_fetch_ecc #(
      .TCM_BANK_BYTES(65536)
  ) u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_flush            (flush),
      .i_check            (check_on),
      .i_a_pkt            (a_pkt),
      .i_a_cache          (2'b00),
      .o_a_loc            (a_loc),
      .i_l_data           (l_data),
      .i_l_check          (l_check),
      .i_l_macro          (l_macro),
      .i_l_cache          (l_cache),
      .i_l_way            (l_way),
      .i_l_pkt            (l_pkt),
      .i_head             (head),
      .i_occ              (occ),
      .i_live             (live),
      .i_slot_data        (slot_data),
      .i_x_free           (x_free),
      .i_cut_beats        (cut_beats),
      .i_cut_start        (cut_start),
      .i_cut_len_code     (cut_len_code),
      .i_cut_next         (cut_next),
      .i_beat_faulted     (beat_faulted),
      .i_x_first          (x_first),
      .i_x_refetch        (1'b0),
      .i_x_pc             (x_pc),
      .i_hand_on          (hand_on),
      .o_retry            (retry),
      .o_fault            (fault),
      .o_alloc_valid      (alloc_valid),
      .o_alloc_loc        (alloc_loc),
      .o_alloc_row        (alloc_row),
      .o_inv_valid        (inv_valid),
      .o_inv_way          (inv_way),
      .o_inv_set          (inv_set),
      .i_notice           (notice),
      .o_event            (event_out)
  );

  // ---------------------------------------------------------------------------------------------
  // the two packets of one case, written from the storage layout

  typedef struct {
    packet_t         clean;
    ecc_row_check_t  clean_check;
    logic [1:0][71:0] flip;     // {check, data} mask of each word
    bit              cache;
    bit              way;
    bit              macro;
    pkt_addr_t       pkt;
    bit              stale;
  } packet_case_t;

  packet_case_t pkt_case[2];

  function automatic ecc_loc_t place(packet_case_t packet);
    ecc_loc_t loc;
    loc = '0;
    loc.cache = packet.cache;
    loc.half  = packet.pkt[0];
    if (packet.cache) begin
      loc.unit     = packet.way;
      loc.row[6:0] = packet.pkt[7:1];
    end else begin
      loc.unit = packet.pkt[12];
      loc.row  = packet.pkt[11:1];
    end
    return loc;
  endfunction

  // 0 clean, 1 correctable, 2 uncorrectable, as the checker sees the word
  function automatic int word_kind(int packet, int word);
    if (!check_on || !pkt_case[packet].macro) return 0;
    return $countones(pkt_case[packet].flip[word]);
  endfunction

  function automatic packet_t read_data(int packet);
    packet_t data;
    for (int word = 0; word < 2; word++) begin
      data[64*word+:64] = pkt_case[packet].clean[64*word+:64] ^ pkt_case[packet].flip[word][63:0];
    end
    return data;
  endfunction

  function automatic ecc_row_check_t read_check(int packet);
    ecc_row_check_t check;
    for (int word = 0; word < 2; word++) begin
      check[8*word+:8] = pkt_case[packet].clean_check[8*word+:8] ^
                         pkt_case[packet].flip[word][71:64];
    end
    return check;
  endfunction

  task automatic make_packet(int packet, bit force_cache);
    pkt_case[packet].clean = {$urandom(), $urandom(), $urandom(), $urandom()};
    for (int word = 0; word < 2; word++) begin
      int first_bit;
      int kind;
      pkt_case[packet].clean_check[8*word+:8] = ecc_encode(pkt_case[packet].clean[64*word+:64]);
      pkt_case[packet].flip[word] = '0;
      kind = $urandom_range(0, 9);
      first_bit = $urandom_range(71);
      if (kind < 3) begin
        pkt_case[packet].flip[word] = 72'd1 << first_bit;
      end else if (kind < 5) begin
        pkt_case[packet].flip[word] = (72'd1 << first_bit) |
                                      (72'd1 << ((first_bit + $urandom_range(1, 71)) % 72));
      end
    end
    pkt_case[packet].cache = force_cache || ($urandom_range(0, 2) == 0);
    pkt_case[packet].way   = 1'($urandom());
    pkt_case[packet].macro = ($urandom_range(0, 7) != 0);
    pkt_case[packet].stale = 1'b0;
  endtask

  // ---------------------------------------------------------------------------------------------
  // row writes and line clears

  task automatic quiet_notices();
    tcm_write_valid   = 1'b0;
    tcm_write_loc     = '0;
    tcm_init          = 1'b0;
    cache_write_en    = '0;
    cache_write_set   = '0;
    cache_clear_valid = '0;
    cache_clear_way   = '0;
    cache_clear_set   = '0;
    cache_clear_all   = 1'b0;
  endtask

  // A notice aimed at a packet's row, or near it: another row, half or way.
  task automatic aim_notice(int packet, bit exact);
    ecc_loc_t loc;
    int       pick;
    loc = place(pkt_case[packet]);
    if (!exact) begin
      case ($urandom_range(0, 2))
        0: loc.row = loc.row ^ ECC_ROW_W'(1 << $urandom_range(0, 6));
        1: loc.half = !loc.half;
        default: loc.unit = !loc.unit;
      endcase
    end
    pick = $urandom_range(0, 4);
    if (!loc.cache) begin
      if (exact && (pick == 0)) begin
        tcm_init = 1'b1;
      end else begin
        tcm_write_valid = 1'b1;
        tcm_write_loc   = loc;
      end
    end else begin
      case (pick)
        0, 1: begin
          cache_write_en[loc.unit][loc.half]  = 1'b1;
          cache_write_set[loc.unit][loc.half] = loc.row[6:0];
        end
        2, 3: begin
          cache_clear_valid[pick-1] = 1'b1;
          cache_clear_way[pick-1]   = loc.unit;
          cache_clear_set[pick-1]   = loc.row[6:0];
        end
        default: cache_clear_all = exact;
      endcase
    end
  endtask

  // the notices of this cycle that meet a packet, from the storage layout
  function automatic bit notice_hits(int packet);
    ecc_loc_t loc;
    loc = place(pkt_case[packet]);
    if (!loc.cache) return tcm_init || (tcm_write_valid && (tcm_write_loc == loc));
    if (cache_clear_all) return 1'b1;
    if (cache_write_en[loc.unit][loc.half] && (cache_write_set[loc.unit][loc.half] == loc.row[6:0]))
      return 1'b1;
    for (int clear = 0; clear < 3; clear++) begin
      if (cache_clear_valid[clear] && (cache_clear_way[clear] == loc.unit) &&
          (cache_clear_set[clear] == loc.row[6:0])) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic mark_stale();
    for (int packet = 0; packet < 2; packet++) begin
      if (notice_hits(packet)) pkt_case[packet].stale = 1'b1;
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // reference decision

  typedef struct {
    bit          retry;
    bit          fault;
    bit [1:0]    alloc;
    bit          inv;
    int          inv_packet;
    int          ue_beat;
    int          ce_words;
  } outcome_t;

  // A directed case sets the packets, the cut and the pc itself, with no notice or flush.
  bit         directed;
  logic [3:0] directed_beats;
  pc_t        directed_pc;
  bit         directed_next;
  outcome_t   last_expected;
  logic [1:0] last_alloc;

  // a retried bundle comes back as the next one in X
  bit        retry_pending;
  pc_t       retry_pc;

  // second uncorrectable error of one cache line on one bundle
  bit        ue_seen;
  bit        ue_known;  // a record was made, kept after a hand-on or flush ends it
  pc_t       ue_pc;
  bit        ue_way;
  bit [6:0]  ue_set;

  // beats of the two packets that hold the parcels of a bundle starting at pc
  function automatic logic [3:0] bundle_beats(pc_t pc, header_t header);
    logic [3:0] beats;
    int         stop;
    beats = '0;
    stop  = int'(pc[2:0]) + int'(bundle_len(header));
    for (int beat = pc[2]; beat <= (stop - 1) / 4; beat++) beats[beat] = 1'b1;
    return beats;
  endfunction

  function automatic outcome_t decide(logic [3:0] beats, logic head_beat, logic [3:0] faulted,
                                      pc_t pc, bit next_held);
    outcome_t   result;
    logic [3:0] used;
    logic [3:0] entry_used;
    int         entry_kind[4];
    int         head;
    bit         head_ue;
    bit         retry_ce;
    int         first_ue;
    int         kind[4];
    bit         stale[4];
    result = '{default: 0};
    used = beats;
    for (int beat = 0; beat < 4; beat++) begin
      if (beats[beat] && faulted[beat]) begin
        for (int later = beat; later < 4; later++) used[later] = 1'b0;
        break;
      end
    end
    for (int beat = 0; beat < 4; beat++) begin
      kind[beat]  = used[beat] ? word_kind(beat / 2, beat % 2) : 0;
      stale[beat] = pkt_case[beat/2].stale;
    end
    head = head_beat;
    head_ue = (kind[head] == 2) && !stale[head];
    retry_ce = 1'b0;
    first_ue = -1;
    for (int beat = 0; beat < 4; beat++) begin
      if ((kind[beat] == 1) || ((kind[beat] != 0) && stale[beat])) retry_ce = 1'b1;
      if ((kind[beat] == 2) && !stale[beat] && (first_ue < 0)) first_ue = beat;
    end
    if (head_ue) first_ue = head;

    // A correctable header is corrected before its length picks the rows for the entries. A
    // second packet that was not held at the cut, or does not follow the first, gets no entry.
    entry_used = used;
    if (kind[head] == 1) begin
      entry_used = bundle_beats(pc, header_t'(pkt_case[0].clean[64*head+16*pc[1:0]+:16]));
      if (!next_held) entry_used[3:2] = 2'b00;
      for (int beat = 0; beat < 4; beat++) begin
        if (entry_used[beat] && faulted[beat]) begin
          for (int later = beat; later < 4; later++) entry_used[later] = 1'b0;
          break;
        end
      end
    end
    for (int beat = 0; beat < 4; beat++) begin
      entry_kind[beat] = entry_used[beat] ? word_kind(beat / 2, beat % 2) : 0;
    end
    if ((kind[head] == 1) && (entry_used != used)) count("entries by a corrected length");
    result.ue_beat = (first_ue < 0) ? 0 : first_ue;
    if (head_ue || (!retry_ce && first_ue >= 0)) begin
      if (pkt_case[first_ue/2].cache && !(ue_seen && ue_pc == pc &&
                                         ue_way == pkt_case[first_ue/2].way &&
                                         ue_set == pkt_case[first_ue/2].pkt[7:1])) begin
        result.retry = 1'b1;
        result.inv = 1'b1;
        result.inv_packet = first_ue / 2;
      end else begin
        result.fault = 1'b1;
      end
    end else if (retry_ce) begin
      result.retry = 1'b1;
      for (int packet = 0; packet < 2; packet++) begin
        for (int word = 0; word < 2; word++) begin
          if ((entry_kind[2*packet+word] == 1) && !stale[2*packet+word]) result.alloc[packet] = 1'b1;
        end
        if (result.alloc[packet]) begin
          result.ce_words += (word_kind(packet, 0) == 1) + (word_kind(packet, 1) == 1);
        end
      end
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // one case: land two packets, wait, cut, decide

  task automatic quiet_inputs();
    flush         = 1'b0;
    a_pkt         = '0;
    l_data        = '0;
    l_check       = '0;
    l_macro       = '0;
    l_cache       = '0;
    l_way         = '0;
    l_pkt         = '0;
    occ           = '0;
    live          = '0;
    x_free        = 1'b0;
    cut_beats     = '0;
    cut_head_beat = 1'b0;
    cut_start     = '0;
    cut_len_code  = '0;
    cut_next      = 1'b0;
    beat_faulted  = '0;
    x_first       = 1'b0;
    x_pc          = '0;
    hand_on       = 1'b0;
    quiet_notices();
  endtask

  function automatic void report(string what, longint unsigned got, longint unsigned expected);
    errors++;
    if (errors <= MAX_REPORTS) $error("case %0d: %s %0h, expected %0h", cases, what, got, expected);
  endfunction

  function automatic void count(string path);
    if (reached.exists(path)) reached[path]++;
    else reached[path] = 1;
  endfunction

  task automatic run_case();
    int         wait_cycles;
    logic [1:0] slot_head;
    logic [3:0] beats;
    logic       head_beat;
    logic [3:0] faulted;
    pc_t        pc;
    header_t    read_header;
    bit         next_held;
    outcome_t   expected;
    bit         same_line;
    bit         case_flush;

    // packets, sometimes a retried bundle again to reach the second cache rule
    // The same line also comes back after a hand-on or a flush has ended the record, when it must
    // be retried again rather than faulted.
    same_line = !directed && ue_known && (!retry_pending || (retry_pc == ue_pc)) &&
                ($urandom_range(0, 1) == 0);
    if (!directed) begin
      make_packet(0, same_line);
      make_packet(1, 1'b0);
      pkt_case[0].pkt = pkt_addr_t'({$urandom(), $urandom()});
      pkt_case[1].pkt = pkt_case[0].pkt + 1'b1;
    end
    if (same_line) begin
      pkt_case[0].way = ue_way;
      pkt_case[0].pkt[7:1] = ue_set;
      pkt_case[0].macro = 1'b1;
      pkt_case[0].flip[0] = 72'h3;
      pkt_case[0].flip[1] = 72'h3 << 8;
    end
    check_on = ($urandom_range(0, 19) != 0);
    slot_head = 2'($urandom());
    wait_cycles = $urandom_range(0, 2);

    // cut: the aligner cuts by the header as read, and some beats carry a fetch fault
    // A retried bundle comes back at its own pc, whose packet this case makes up afresh.
    faulted = ($urandom_range(0, 3) == 0) ? 4'($urandom()) : 4'd0;
    pc = same_line ? ue_pc : retry_pending ? retry_pc : {pkt_case[0].pkt, 3'($urandom())};
    head_beat = pc[2];
    read_header = header_t'(read_data(0)[64*head_beat+16*pc[1:0]+:16]);
    beats = bundle_beats(pc, read_header);
    next_held = 1'b1;
    if (same_line) begin
      head_beat = 1'b0;
      beats = 4'b0001;
      faulted = '0;
    end
    if (directed) begin
      check_on = 1'b1;
      wait_cycles = 0;
      pc = directed_pc;
      head_beat = pc[2];
      read_header = header_t'(read_data(0)[64*head_beat+16*pc[1:0]+:16]);
      beats = directed_beats;
      faulted = '0;
      next_held = directed_next;
    end

    // The packet after the first has not arrived, or is of another path, only when the cut does
    // not reach it.
    if (!directed && (beats[3:2] == 2'b00) && ($urandom_range(0, 2) == 0)) next_held = 1'b0;

    // A notice in the cycle before the landing, which the lanes see as a read in A
    @(negedge clk);
    quiet_inputs();
    // Only a cache line clear can meet a packet in its A cycle, because fetch owns the macro.
    for (int packet = 0; packet < 2; packet++) begin
      if (!directed && pkt_case[packet].cache && ($urandom_range(0, 7) == 0)) begin
        aim_notice(packet, 1'($urandom()));
        cache_write_en = '0;
      end
    end
    mark_stale();

    // landing in L, and the cut in the same cycle when there is no wait
    @(negedge clk);
    quiet_notices();
    for (int packet = 0; packet < 2; packet++) begin
      l_data[packet]  = read_data(packet);
      l_check[packet] = read_check(packet);
      l_macro[packet] = pkt_case[packet].macro;
      l_cache[packet] = pkt_case[packet].cache;
      l_way[packet]   = pkt_case[packet].way;
      l_pkt[packet]   = pkt_case[packet].pkt;
      if (!directed && ($urandom_range(0, 5) == 0)) aim_notice(packet, 1'($urandom()));
    end
    mark_stale();
    head = slot_head;
    occ  = 3'd0;
    live = 2'd2;
    slot_data = 'x;
    for (int cycle = 0; cycle <= wait_cycles; cycle++) begin
      if (cycle == wait_cycles) begin
        x_free        = 1'b1;
        cut_beats     = beats;
        cut_head_beat = head_beat;
        cut_start     = {head_beat, pc[1:0]};
        cut_len_code  = len_code_t'(read_header);
        cut_next      = next_held;
        beat_faulted  = faulted;
      end
      @(negedge clk);
      l_data = 'x;
      l_check = 'x;
      live = 2'd0;
      occ = 3'd2;
      x_free = 1'b0;
      quiet_notices();
      slot_data[slot_head]       = read_data(0);
      slot_data[slot_head+2'd1]  = read_data(1);
      if (cycle < wait_cycles) begin
        for (int packet = 0; packet < 2; packet++) begin
          if ($urandom_range(0, 5) == 0) aim_notice(packet, 1'($urandom()));
        end
        mark_stale();
      end
    end

    // first X cycle, with a notice that must not change the decision
    x_first = 1'b1;
    x_pc = pc;
    flush = !directed && ($urandom_range(0, 49) == 0);
    if (!directed && ($urandom_range(0, 3) == 0)) aim_notice($urandom_range(0, 1), 1'b1);
    expected = decide(beats, head_beat, faulted, pc, next_held);
    #1;
    last_expected = expected;
    last_alloc = alloc_valid;
    cases++;
    if (retry !== expected.retry) report("retry", retry, expected.retry);
    if (fault !== expected.fault) report("fault", fault, expected.fault);
    if (inv_valid !== (expected.inv && !flush)) report("invalidate", inv_valid, expected.inv && !flush);
    if (expected.inv && !flush) begin
      if (inv_way !== pkt_case[expected.inv_packet].way) report("invalidate way", inv_way,
                                                                pkt_case[expected.inv_packet].way);
      if (inv_set !== pkt_case[expected.inv_packet].pkt[7:1])
        report("invalidate set", inv_set, pkt_case[expected.inv_packet].pkt[7:1]);
    end
    for (int packet = 0; packet < 2; packet++) begin
      bit want;
      want = expected.alloc[packet] && !flush;
      if (alloc_valid[packet] !== want) report($sformatf("entry %0d", packet), alloc_valid[packet], want);
      if (want) begin
        if (alloc_loc[packet] !== place(pkt_case[packet]))
          report($sformatf("entry %0d place", packet), alloc_loc[packet], place(pkt_case[packet]));
        for (int word = 0; word < 2; word++) begin
          logic [71:0] row_word;
          logic [71:0] want_word;
          row_word  = {alloc_row[packet].check[8*word+:8], alloc_row[packet].data[64*word+:64]};
          want_word = {pkt_case[packet].clean_check[8*word+:8], pkt_case[packet].clean[64*word+:64]};
          if (word_kind(packet, word) == 2) want_word = want_word ^ pkt_case[packet].flip[word];
          if (row_word !== want_word) report($sformatf("entry %0d word %0d", packet, word), row_word,
                                             want_word);
        end
      end
    end
    if (expected.retry && expected.alloc != 0) count("retry with entries");
    if (expected.retry && expected.alloc == 0 && !expected.inv) count("stale retry");
    if (expected.inv) count("cache invalidate");
    if (expected.fault && pkt_case[expected.ue_beat/2].cache) count("second cache error fault");
    if (expected.fault && !pkt_case[expected.ue_beat/2].cache) count("TCM fault");
    if (expected.alloc == 2'b11) count("two entries");
    if (expected.ce_words == 4) four_words++;
    if (!expected.retry && !expected.fault && (faulted & beats) != 0) count("error past a fetch fault ignored");

    // record of the second cache rule
    if (expected.inv && !flush) begin
      ue_seen = 1'b1;
      ue_known = 1'b1;
      ue_pc   = pc;
      ue_way  = pkt_case[expected.inv_packet].way;
      ue_set  = pkt_case[expected.inv_packet].pkt[7:1];
    end

    // events, one cycle later; the decision is held while the bundle waits
    case_flush = flush;
    if (case_flush) ue_seen = 1'b0;
    retry_pending = expected.retry && !case_flush;
    retry_pc = pc;
    @(negedge clk);
    x_first = 1'b0;
    flush = 1'b0;
    quiet_notices();
    #1;
    if (event_out.ce !== ECC_CE_W'(case_flush ? 0 : expected.ce_words))
      report("corrected words", event_out.ce, case_flush ? 0 : expected.ce_words);
    if (event_out.ue !== (expected.inv && !case_flush))
      report("cache error event", event_out.ue, expected.inv && !case_flush);
    if (event_out.ue && (event_out.word !== {pc[PC_W-1:3] + PKT_W'(expected.ue_beat / 2),
                                             1'(expected.ue_beat % 2)}))
      report("cache error word", event_out.word, {pc[PC_W-1:3] + PKT_W'(expected.ue_beat / 2),
                                                  1'(expected.ue_beat % 2)});
    if (!case_flush && (fault !== expected.fault)) report("held fault", fault, expected.fault);

    // a hand-on between bundles ends the record
    if (!retry_pending && ($urandom_range(0, 3) == 0)) begin
      hand_on = 1'b1;
      ue_seen = 1'b0;
      @(negedge clk);
      hand_on = 1'b0;
    end
  endtask

  // A TCM header at the start of the packet's second word, with one flipped length bit and a
  // correctable word at the start of the next packet. The aligner cuts by the header as read, and
  // the entries must follow the corrected header: its second row only when it really reaches it.
  task automatic header_case(string label, logic [15:0] header, int flip_bit, logic [3:0] cut,
                             bit next_held, logic [1:0] want_alloc, int want_words);
    directed = 1'b1;
    make_packet(0, 1'b0);
    make_packet(1, 1'b0);
    for (int packet = 0; packet < 2; packet++) begin
      pkt_case[packet].cache = 1'b0;
      pkt_case[packet].macro = 1'b1;
      pkt_case[packet].flip  = '0;
    end
    pkt_case[0].clean[64+:16] = header;
    pkt_case[0].clean_check[8+:8] = ecc_encode(pkt_case[0].clean[64+:64]);
    pkt_case[0].flip[1] = 72'd1 << flip_bit;
    pkt_case[1].flip[0] = 72'd1 << 40;
    pkt_case[0].pkt = pkt_addr_t'({$urandom(), $urandom()});
    pkt_case[1].pkt = pkt_case[0].pkt + 1'b1;
    directed_pc = {pkt_case[0].pkt, 3'd4};
    directed_beats = cut;
    directed_next = next_held;
    retry_pending = 1'b0;
    ue_known = 1'b0;
    run_case();
    if (!last_expected.retry || (last_expected.alloc != want_alloc) || (last_expected.ce_words != want_words)) begin
      report({label, ": reference entries"}, last_expected.alloc, want_alloc);
    end
    if (last_alloc !== want_alloc) report({label, ": entries"}, last_alloc, want_alloc);
    directed = 1'b0;

    // the next case is another bundle, as after a redirect
    @(negedge clk);
    flush = 1'b1;
    @(negedge clk);
    flush = 1'b0;
  endtask

  task automatic header_length_cases();
    // two parcels read as six, so the cut runs into the next packet
    header_case("longer as read", 16'h8404, 1, 4'b0110, 1'b1, 2'b01, 1);
    // six parcels read as two, so the cut stops in the first packet
    header_case("shorter as read", 16'h8406, 1, 4'b0010, 1'b1, 2'b11, 2);
    // the same with the next packet not yet held, whose row waits for a second retry
    header_case("shorter, next not held", 16'h8406, 1, 4'b0010, 1'b0, 2'b01, 1);
    // a flipped bit outside the length leaves the rows as cut
    header_case("length unchanged", 16'h8404, 12, 4'b0010, 1'b1, 2'b01, 1);
  endtask

  initial begin
    errors = 0;
    cases = 0;
    four_words = 0;
    ue_seen = 1'b0;
    ue_known = 1'b0;
    retry_pending = 1'b0;
    directed = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    quiet_inputs();
    check_on = 1'b1;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    if (test_name == "header_length") begin
      header_length_cases();
      $display("%0d cases, %0d errors", cases, errors);
      if (errors != 0) $fatal(1, "%s: FAILED with %0d errors", test_name, errors);
      $display("TEST %s PASSED", test_name);
      $finish;
    end
    for (int index = 0; index < CASES; index++) run_case();
    foreach (reached[path]) $display("%s: %0d", path, reached[path]);
    foreach (reached[path]) if (reached[path] < 20) begin
      $error("%s reached only %0d times", path, reached[path]);
      errors++;
    end
    $display("four corrected words: %0d", four_words);
    if (four_words == 0) begin
      $error("no retry reported four corrected words");
      errors++;
    end
    if (reached.num() < 7) begin
      $error("only %0d outcome kinds reached", reached.num());
      errors++;
    end
    $display("%0d cases, %0d errors", cases, errors);
    if (errors != 0) $fatal(1, "%s: FAILED with %0d errors", test_name, errors);
    $display("TEST %s PASSED", test_name);
    $finish;
  end

endmodule
