// Unit testbench of the scrubber with array models, other writers and its own SECDED check

module tb_scrub;
  import gsi_pkg::*;
  import gsi_ecc_pkg::*;

  localparam int unsigned BANK_BYTES = 256;
  localparam logic [31:0] TCM_BASE = 32'h1000_0000;
  localparam int ROWS = BANK_BYTES / 32;
  localparam int SETS = 128;
  localparam int TCM_POSITIONS = 4 * ROWS;
  localparam int CACHE_POSITIONS = 4 * SETS;
  localparam int MAX_REPORTS = 20;
  localparam int REACH_MIN = 5;

  string test_name;
  int    errors;
  int    checks;
  int    cycle;
  int    reached  [string];

  logic i_clk = 1'b0;
  logic i_rst_n;

  always #5 i_clk = ~i_clk;

  function automatic void report(string what);
    errors++;
    if (errors <= MAX_REPORTS) $display("ERROR cycle %0d: %s", cycle, what);
  endfunction

  function automatic void reach(string what);
    if (reached.exists(what)) reached[what]++;
    else reached[what] = 1;
  endfunction

  // SECDED from the specification's column rule
  logic [7:0] columns[64];

  function automatic void make_columns();
    int index = 0;
    for (int value = 0; value < 256; value++) begin
      if ($countones(value) == 3) begin
        columns[index] = 8'(value);
        index++;
      end
    end
    for (int turn = 0; turn < 8; turn++)
    columns[56+turn] = 8'((16'h1F << turn) | (16'h1F >> (8 - turn)));
  endfunction

  function automatic logic [7:0] encode(logic [63:0] data);
    logic [7:0] check = '0;
    for (int bit_idx = 0; bit_idx < 64; bit_idx++) if (data[bit_idx]) check ^= columns[bit_idx];
    return check;
  endfunction

  // outcome of one word: 0 clean, 1 corrected, 2 uncorrectable
  function automatic int fix_word(inout logic [63:0] data, inout logic [7:0] check);
    logic [7:0] syndrome = encode(data) ^ check;
    if (syndrome == 0) return 0;
    for (int bit_idx = 0; bit_idx < 64; bit_idx++) begin
      if (columns[bit_idx] == syndrome) begin
        data[bit_idx] = ~data[bit_idx];
        return 1;
      end
    end
    for (int bit_idx = 0; bit_idx < 8; bit_idx++) begin
      if (syndrome == 8'(1 << bit_idx)) begin
        check[bit_idx] = ~check[bit_idx];
        return 1;
      end
    end
    return 2;
  endfunction

  function automatic ecc_row_t fresh_row();
    ecc_row_t row;
    row.data  = {$urandom, $urandom, $urandom, $urandom};
    row.check = {encode(row.data[127:64]), encode(row.data[63:0])};
    return row;
  endfunction

  // a row with one or two flips in each word, as the test asks
  int ce_pct;
  int ue_pct;

  function automatic ecc_row_t planted_row();
    ecc_row_t row = fresh_row();
    logic [143:0] bits;
    for (int half = 0; half < 2; half++) begin
      int roll = $urandom % 100;
      int flips = (roll < ue_pct) ? 2 : (roll < ue_pct + ce_pct) ? 1 : 0;
      int first = $urandom % 72;
      for (int flip = 0; flip < flips; flip++) begin
        int position = (first + flip * (1 + $urandom % 70)) % 72;
        if (position < 64) row.data[64*half+position] = ~row.data[64*half+position];
        else row.check[8*half+position-64] = ~row.check[8*half+position-64];
      end
    end
    return row;
  endfunction

  // arrays
  ecc_row_t                     tcm               [2][   2] [ROWS];
  ecc_row_t                     cache             [2][   2] [SETS];
  logic                         line_ok           [2][SETS];
  logic       [26:0]            line_tag          [2][SETS];

  // DUT ports
  logic                         enable;
  logic                         check_en;
  logic       [ 3:0]            interval;
  logic                         replay_hold;
  logic                         init_busy;
  logic                         tcm_valid;
  logic                         tcm_write;
  ecc_loc_t                     loc;
  ecc_row_t                     row;
  logic                         tcm_grant;
  ecc_row_t                     tcm_rdata;
  logic                         cache_valid;
  logic                         cache_write;
  logic                         cache_grant;
  ecc_row_t                     cache_rdata;
  logic       [ 6:0]            query_set;
  logic       [ 1:0]            line_valid;
  logic       [ 1:0][26:0]      line_addr;
  logic                         inv_valid;
  logic                         inv_way;
  logic       [ 6:0]            inv_set;
  logic                         tcm_write_valid;
  ecc_loc_t                     tcm_write_loc;
  logic       [ 1:0][ 1:0]      cache_write_en;
  logic       [ 1:0][ 1:0][6:0] cache_write_set;
  logic       [ 2:0]            cache_clear_valid;
  logic       [ 2:0]            cache_clear_way;
  logic       [ 2:0][ 6:0]      cache_clear_set;
  logic                         cache_clear_all;
  ecc_loc_t                     probe_loc;
  logic                         probe_hit;
  ecc_event_t                   scrub_event;
  logic                         pass_done;

  gsi_scrub #(
      .TCM_BANK_BYTES(BANK_BYTES),
      .TCM_BASE      (TCM_BASE),
      .XIP_EN        (1'b1)
  ) u_dut (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_enable           (enable),
      .i_check            (check_en),
      .i_interval         (interval),
      .i_replay_hold      (replay_hold),
      .i_init_busy        (init_busy),
      .o_tcm_valid        (tcm_valid),
      .o_tcm_write        (tcm_write),
      .o_loc              (loc),
      .o_row              (row),
      .i_tcm_grant        (tcm_grant),
      .i_tcm_rdata        (tcm_rdata),
      .o_cache_valid      (cache_valid),
      .o_cache_write      (cache_write),
      .i_cache_grant      (cache_grant),
      .i_cache_rdata      (cache_rdata),
      .o_query_set        (query_set),
      .i_line_valid       (line_valid),
      .i_line_addr        (line_addr),
      .o_cache_inv_valid  (inv_valid),
      .o_cache_inv_way    (inv_way),
      .o_cache_inv_set    (inv_set),
      .i_tcm_write_valid  (tcm_write_valid),
      .i_tcm_write_loc    (tcm_write_loc),
      .i_cache_write_en   (cache_write_en),
      .i_cache_write_set  (cache_write_set),
      .i_cache_clear_valid(cache_clear_valid),
      .i_cache_clear_way  (cache_clear_way),
      .i_cache_clear_set  (cache_clear_set),
      .i_cache_clear_all  (cache_clear_all),
      .o_probe_loc        (probe_loc),
      .i_probe_hit        (probe_hit),
      .o_event            (scrub_event),
      .o_pass_done        (pass_done)
  );

  // The TCM-only build runs beside it on the same TCM side and must never leave the TCM walk.
  logic             tcm_only_valid;
  logic             tcm_only_write;
  ecc_loc_t         tcm_only_loc;
  ecc_row_t         tcm_only_row;
  logic             tcm_only_cache_valid;
  logic             tcm_only_cache_write;
  logic       [6:0] tcm_only_query;
  logic             tcm_only_inv_valid;
  logic             tcm_only_inv_way;
  logic       [6:0] tcm_only_inv_set;
  ecc_loc_t         tcm_only_probe_loc;
  ecc_event_t       tcm_only_event;
  logic             tcm_only_pass_done;

  gsi_scrub #(
      .TCM_BANK_BYTES(BANK_BYTES),
      .TCM_BASE      (TCM_BASE),
      .XIP_EN        (1'b0)
  ) u_tcm_only (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_enable           (enable),
      .i_check            (check_en),
      .i_interval         (interval),
      .i_replay_hold      (replay_hold),
      .i_init_busy        (init_busy),
      .o_tcm_valid        (tcm_only_valid),
      .o_tcm_write        (tcm_only_write),
      .o_loc              (tcm_only_loc),
      .o_row              (tcm_only_row),
      .i_tcm_grant        (tcm_only_valid),
      .i_tcm_rdata        ('0),
      .o_cache_valid      (tcm_only_cache_valid),
      .o_cache_write      (tcm_only_cache_write),
      .i_cache_grant      (1'b0),
      .i_cache_rdata      ('0),
      .o_query_set        (tcm_only_query),
      .i_line_valid       ('0),
      .i_line_addr        ('0),
      .o_cache_inv_valid  (tcm_only_inv_valid),
      .o_cache_inv_way    (tcm_only_inv_way),
      .o_cache_inv_set    (tcm_only_inv_set),
      .i_tcm_write_valid  (1'b0),
      .i_tcm_write_loc    ('0),
      .i_cache_write_en   ('0),
      .i_cache_write_set  ('0),
      .i_cache_clear_valid('0),
      .i_cache_clear_way  ('0),
      .i_cache_clear_set  ('0),
      .i_cache_clear_all  (1'b0),
      .o_probe_loc        (tcm_only_probe_loc),
      .i_probe_hit        (1'b0),
      .o_event            (tcm_only_event),
      .o_pass_done        (tcm_only_pass_done)
  );

  // line query and probe answer at once, as the cache and the correction buffer do
  ecc_loc_t held_rows[$];

  for (genvar way = 0; way < 2; way++) begin : g_query
    assign line_valid[way] = line_ok[way][query_set];
    assign line_addr[way]  = line_tag[way][query_set];
  end

  always_comb begin
    probe_hit = 1'b0;
    foreach (held_rows[index]) if (held_rows[index] == probe_loc) probe_hit = 1'b1;
  end

  // scoreboard of the row in flight
  typedef struct {
    bit          valid;
    ecc_loc_t    where;
    int          read_cycle;
    ecc_row_t    raw;
    ecc_row_t    fixed;
    int          ce;
    bit          ue;
    bit          hit;         // another write or clear of the row since the read
    bit          probed;      // the correction buffer held the row after the check
    bit          written;
    bit          counted;
    logic [28:0] word;
  } flight_t;

  flight_t flight;

  // stimulus knobs
  int busy_pct;
  int init_left;
  int write_pct;
  int clear_pct;
  int hold_pct;
  int probe_pct;

  // One half or way of each array is busy in a cycle with busy_pct, and only a busy one takes
  // another unit's write, as the array priorities allow.
  logic busy_tcm   [2][2];
  logic busy_cache [2][2];

  function automatic int position_of(ecc_loc_t where);
    if (!where.cache) return int'({where.row[$clog2(ROWS)-1:0], where.unit, where.half});
    return TCM_POSITIONS + int'({where.row[6:0], where.unit, where.half});
  endfunction

  function automatic logic [28:0] word_of(ecc_loc_t where, logic [26:0] tag, logic second);
    logic [31:0] address;
    if (where.cache) return {tag, where.half, second};
    address = TCM_BASE + where.unit * BANK_BYTES + where.row * 32 + where.half * 16 + second * 8;
    return address[31:3];
  endfunction

  function automatic ecc_row_t array_row(ecc_loc_t where);
    if (where.cache) return cache[where.unit][where.half][where.row[6:0]];
    return tcm[where.unit][where.half][where.row[$clog2(ROWS)-1:0]];
  endfunction

  task automatic drive();
    replay_hold = ($urandom % 100) < hold_pct;
    // an initialization writes one row of every half a cycle, so it lasts ROWS cycles
    if (init_left > 0) init_left--;
    if (hold_pct != 0 && ($urandom % 500) == 0) init_left = ROWS;
    // an initialization that starts while a corrected TCM row waits for its write-back
    if (hold_pct != 0 && flight.valid && !flight.where.cache && flight.ce != 0 && !flight.hit &&
        !flight.written && cycle <= flight.read_cycle + 2 && ($urandom % 4) == 0) begin
      init_left = ROWS;
      reach("initialization meets a write-back");
    end
    init_busy = init_left > 0;
    for (int unit = 0; unit < 2; unit++) begin
      for (int half = 0; half < 2; half++) begin
        busy_tcm[unit][half]   = ($urandom % 100) < busy_pct;
        busy_cache[unit][half] = ($urandom % 100) < busy_pct;
      end
    end

    tcm_write_valid = 1'b0;
    tcm_write_loc   = '0;
    if (($urandom % 100) < write_pct) begin
      tcm_write_loc.unit = ($urandom % 2) != 0;
      tcm_write_loc.half = ($urandom % 2) != 0;
      tcm_write_loc.row  = ECC_ROW_W'($urandom % ROWS);
      tcm_write_valid    = busy_tcm[tcm_write_loc.unit][tcm_write_loc.half];
    end
    for (int way = 0; way < 2; way++) begin
      for (int half = 0; half < 2; half++) begin
        cache_write_en[way][half]  = busy_cache[way][half] && (($urandom % 100) < write_pct);
        cache_write_set[way][half] = 7'($urandom % SETS);
      end
    end
    for (int port = 0; port < 3; port++) begin
      cache_clear_valid[port] = ($urandom % 100) < clear_pct;
      cache_clear_way[port]   = ($urandom % 2) != 0;
      cache_clear_set[port]   = 7'($urandom % SETS);
    end
    cache_clear_all = (clear_pct != 0) && (($urandom % 4000) == 0);
    // a clear of the line that the scrubber may read in this very cycle
    if (clear_pct != 0 && loc.cache && ($urandom % 100) < 5) begin
      cache_clear_valid[0] = 1'b1;
      cache_clear_way[0]   = loc.unit;
      cache_clear_set[0]   = loc.row[6:0];
      reach("clear at the position");
    end

    // now and then another unit meets the row in flight
    if (flight.valid && write_pct != 0 && ($urandom % 100) < 3) begin
      if (!flight.where.cache) begin
        busy_tcm[flight.where.unit][flight.where.half] = 1'b1;
        tcm_write_valid = 1'b1;
        tcm_write_loc = flight.where;
      end else begin
        busy_cache[flight.where.unit][flight.where.half] = 1'b1;
        cache_write_en[flight.where.unit][flight.where.half] = 1'b1;
        cache_write_set[flight.where.unit][flight.where.half] = flight.where.row[6:0];
      end
    end

    if (probe_pct != 0 && ($urandom % 100) < probe_pct) begin
      ecc_loc_t entry = '0;
      if (flight.valid && ($urandom % 2) != 0) held_rows.push_back(flight.where);
      else begin
        entry.cache = ($urandom % 2) != 0;
        entry.unit  = ($urandom % 2) != 0;
        entry.half  = ($urandom % 2) != 0;
        entry.row   = ECC_ROW_W'($urandom % (entry.cache ? SETS : ROWS));
        held_rows.push_back(entry);
      end
      if (held_rows.size() > 4) void'(held_rows.pop_front());
    end
  endtask

  task automatic grant();
    #1;
    tcm_grant   = tcm_valid && !busy_tcm[loc.unit][loc.half];
    cache_grant = cache_valid && !busy_cache[loc.unit][loc.half];
    #1;
  endtask

  int last_read_cycle;
  int last_position;
  int read_count          [TCM_POSITIONS + CACHE_POSITIONS];
  int passes;
  int pass_cycle;
  int tcm_only_passes;
  int tcm_only_pass_cycle;

  function automatic bit row_hit_now(ecc_loc_t where);
    if (!where.cache) return init_busy || (tcm_write_valid && tcm_write_loc == where);
    if (cache_clear_all) return 1'b1;
    if (cache_write_en[where.unit][where.half] &&
        cache_write_set[where.unit][where.half] == where.row[6:0])
      return 1'b1;
    for (int port = 0; port < 3; port++) begin
      if (cache_clear_valid[port] && cache_clear_way[port] == where.unit &&
          cache_clear_set[port] == where.row[6:0])
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // Checks of the cycle, taken before the clock edge
  task automatic check_cycle();
    int limit = 1 << (interval + 1);
    int position;

    if ((replay_hold || init_busy) && (tcm_valid || cache_valid)) report("request in a hold");
    if (tcm_valid && cache_valid) report("requests to both arrays");
    if (tcm_only_cache_valid || tcm_only_inv_valid) report("TCM-only scrubber left the TCM");

    // pass
    if (pass_done) begin
      passes++;
      for (int index = 0; index < TCM_POSITIONS; index++) begin
        if (read_count[index] != 1)
          report($sformatf("TCM position %0d read %0d times in the pass", index, read_count[index]
                 ));
      end
      for (int index = TCM_POSITIONS; index < TCM_POSITIONS + CACHE_POSITIONS; index++) begin
        if (read_count[index] > 1) report($sformatf("cache position %0d read twice", index));
      end
      read_count = '{default: 0};
      last_position = -1;
      pass_cycle = cycle;
      reach("pass");
    end
    if (tcm_only_pass_done) begin
      tcm_only_passes++;
      tcm_only_pass_cycle = cycle;
    end

    // event and invalidate, the second cycle after the read
    if (flight.valid && cycle == flight.read_cycle + 2) begin
      checks++;
      if (flight.ce != 0 || flight.ue) begin
        if (scrub_event.ce !== 2'(flight.ce) || scrub_event.ue !== flight.ue ||
            scrub_event.cache !== flight.where.cache || !scrub_event.scrub) begin
          report($sformatf("event %p for %0d corrected, ue %0b", scrub_event, flight.ce, flight.ue
                 ));
        end
        if (scrub_event.word !== flight.word) report("word address of the event");
      end else if (scrub_event !== '0) begin
        report("event for a clean row");
      end
      if (inv_valid !== (flight.where.cache && flight.ue && !flight.hit)) begin
        report(
            $sformatf(
            "invalidate %0b for a cache row with ue %0b, hit %0b", inv_valid, flight.ue, flight.hit
            ));
      end
      if (inv_valid && (inv_way != flight.where.unit || inv_set != flight.where.row[6:0])) begin
        report("invalidate of the wrong line");
      end
      if (inv_valid) reach("invalidate");
      if (flight.where.cache && flight.ue && flight.hit) reach("invalidate dropped");
    end else if (scrub_event !== '0) begin
      report("event out of place");
    end else if (inv_valid) begin
      report("invalidate out of place");
    end

    // write-back
    if ((tcm_grant || cache_grant) && tcm_write) begin
      checks++;
      if (!flight.valid || flight.where != loc) report("write-back of a row not read last");
      else if (flight.hit) report("write-back after another write of the row");
      else if (probe_hit) report("write-back of a row the correction buffer holds");
      else if (flight.written) report("second write-back");
      else if (row !== flight.fixed) report("write-back row is not the corrected read");
      else if (flight.ce == 0) report("write-back of a clean row");
      flight.written = 1'b1;
      reach("write-back");
    end

    // read
    if ((tcm_grant || cache_grant) && !tcm_write) begin
      position = position_of(loc);
      checks++;
      if (cycle - last_read_cycle < limit && last_read_cycle >= 0) begin
        report($sformatf("reads %0d cycles apart, interval %0d", cycle - last_read_cycle, limit));
      end
      if (flight.valid && !flight.written && flight.ce != 0 && !flight.ue && !flight.hit &&
          !flight.probed) begin
        report("correctable row left without its write-back");
      end
      if (position < TCM_POSITIONS && last_position < TCM_POSITIONS && last_position >= 0 &&
          position != (last_position + 1) % TCM_POSITIONS) begin
        report($sformatf("TCM position %0d after %0d", position, last_position));
      end
      if (position >= TCM_POSITIONS && last_position >= TCM_POSITIONS &&
          position <= last_position) begin
        report($sformatf("cache position %0d after %0d", position, last_position));
      end
      if (loc.cache && !line_valid[loc.unit]) report("read of an invalid line");
      read_count[position]++;
      last_position     = position;
      last_read_cycle   = cycle;

      flight            = '{default: 0};
      flight.valid      = 1'b1;
      flight.where      = loc;
      flight.read_cycle = cycle;
      flight.raw        = array_row(loc);
      flight.fixed      = flight.raw;
      for (int half = 0; half < 2; half++) begin
        logic [63:0] data = flight.raw.data[64*half+:64];
        logic [7:0] check_bits = flight.raw.check[8*half+:8];
        int outcome = fix_word(data, check_bits);
        if (outcome == 1) begin
          flight.ce++;
          flight.fixed.data[64*half+:64] = data;
          flight.fixed.check[8*half+:8]  = check_bits;
        end
        if (outcome == 2 && !flight.ue) begin
          flight.ue   = 1'b1;
          flight.word = word_of(loc, line_addr[loc.unit], half[0]);
        end
      end
      // without an uncorrectable word the event names the first corrected one
      if (flight.ce != 0 && !flight.ue) begin
        flight.word = word_of(loc, line_addr[loc.unit],
                              flight.raw.check[7:0] == encode(flight.raw.data[63:0]));
      end
      if (flight.ce != 0) reach(loc.cache ? "cache corrected" : "TCM corrected");
      if (flight.ue) reach(loc.cache ? "cache uncorrectable" : "TCM uncorrectable");
    end

    if (flight.valid && cycle >= flight.read_cycle + 2 && probe_hit &&
        probe_loc == flight.where) begin
      flight.probed = 1'b1;
    end
    if (flight.valid && row_hit_now(flight.where)) flight.hit = 1'b1;
    if (flight.valid && flight.ce != 0 && !flight.written && !flight.counted) begin
      if (flight.hit) reach("write-back dropped");
      else if (flight.probed) reach("write-back dropped for an entry");
      flight.counted = flight.hit || flight.probed;
    end

  endtask

  // Array updates of a cycle, applied just after its clock edge so that the scrubber samples the
  // old state. The scrubber's own outputs are taken before the edge.
  logic           scrub_inv_valid;
  logic           scrub_inv_way;
  logic     [6:0] scrub_inv_set;
  logic           scrub_tcm_write;
  logic           scrub_cache_write;
  ecc_loc_t       scrub_loc;
  ecc_row_t       scrub_row;

  task automatic update_arrays();
    if (tcm_write_valid) begin
      tcm[tcm_write_loc.unit][tcm_write_loc.half][tcm_write_loc.row[$clog2(ROWS)-1:0]] =
          planted_row();
    end
    for (int way = 0; way < 2; way++) begin
      for (int half = 0; half < 2; half++) begin
        if (cache_write_en[way][half]) begin
          cache[way][half][cache_write_set[way][half]] = planted_row();
          line_ok[way][cache_write_set[way][half]] = 1'b1;
        end
      end
    end
    for (int port = 0; port < 3; port++) begin
      if (cache_clear_valid[port]) line_ok[cache_clear_way[port]][cache_clear_set[port]] = 1'b0;
    end
    if (cache_clear_all) line_ok = '{default: '{default: 1'b0}};
    if (scrub_inv_valid) line_ok[scrub_inv_way][scrub_inv_set] = 1'b0;
    if (init_busy) tcm = '{default: '{default: '{default: '0}}};

    if (scrub_tcm_write)
      tcm[scrub_loc.unit][scrub_loc.half][scrub_loc.row[$clog2(ROWS)-1:0]] = scrub_row;
    if (scrub_cache_write) cache[scrub_loc.unit][scrub_loc.half][scrub_loc.row[6:0]] = scrub_row;
  endtask

  task automatic run(int cycles);
    logic     read_tcm;
    logic     read_cache;
    ecc_row_t read_data;
    for (int step = 0; step < cycles; step++) begin
      drive();
      grant();
      check_cycle();
      read_tcm          = tcm_grant && !tcm_write;
      read_cache        = cache_grant && !cache_write;
      read_data         = array_row(loc);
      scrub_inv_valid   = inv_valid;
      scrub_inv_way     = inv_way;
      scrub_inv_set     = inv_set;
      scrub_tcm_write   = tcm_grant && tcm_write;
      scrub_cache_write = cache_grant && cache_write;
      scrub_loc         = loc;
      scrub_row         = row;
      @(posedge i_clk);
      cycle++;
      #1;
      update_arrays();
      // read data of the granted row in the next cycle, as the arrays give it
      tcm_rdata   = read_tcm ? read_data : 'x;
      cache_rdata = read_cache ? read_data : 'x;
    end
  endtask

  task automatic fill_arrays(int valid_pct);
    for (int unit = 0; unit < 2; unit++) begin
      for (int half = 0; half < 2; half++) begin
        for (int index = 0; index < ROWS; index++) tcm[unit][half][index] = planted_row();
        for (int set = 0; set < SETS; set++) cache[unit][half][set] = planted_row();
      end
      for (int set = 0; set < SETS; set++) begin
        line_ok[unit][set]  = ($urandom % 100) < valid_pct;
        line_tag[unit][set] = {20'($urandom), 7'(set)};
      end
    end
  endtask

  task automatic reset_dut();
    i_rst_n           = 1'b0;
    enable            = 1'b1;
    check_en          = 1'b1;
    replay_hold       = 1'b0;
    init_busy         = 1'b0;
    init_left         = 0;
    tcm_grant         = 1'b0;
    cache_grant       = 1'b0;
    tcm_write_valid   = 1'b0;
    tcm_write_loc     = '0;
    cache_write_en    = '0;
    cache_write_set   = '0;
    cache_clear_valid = '0;
    cache_clear_way   = '0;
    cache_clear_set   = '0;
    cache_clear_all   = 1'b0;
    busy_tcm          = '{default: '{default: 1'b0}};
    busy_cache        = '{default: '{default: 1'b0}};
    repeat (2) @(posedge i_clk);
    #1;
    i_rst_n             = 1'b1;
    flight              = '{default: 0};
    last_read_cycle     = -1;
    last_position       = -1;
    read_count          = '{default: 0};
    pass_cycle          = -1;
    tcm_only_pass_cycle = -1;
  endtask

  string random_cases[] = '{
      "TCM corrected",
      "TCM uncorrectable",
      "cache corrected",
      "cache uncorrectable",
      "write-back",
      "write-back dropped",
      "write-back dropped for an entry",
      "invalidate",
      "invalidate dropped",
      "initialization meets a write-back",
      "clear at the position"
  };

  function automatic bit all_reached(string cases[]);
    foreach (cases[index]) begin
      if (!reached.exists(cases[index]) || reached[cases[index]] < REACH_MIN) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic require_reached(string what);
    if (!reached.exists(what) || reached[what] < REACH_MIN) begin
      report($sformatf(
             "%s reached %0d times, fewer than %0d",
             what,
             reached.exists(
                 what
             ) ? reached[what] : 0,
             REACH_MIN
             ));
    end
  endtask

  // The shortest pass with no other traffic takes 8 cycles a TCM row, 4 a valid line and 2 an
  // invalid one, counted between two pass pulses.
  task automatic pass_length();
    int valid_lines = 0;
    int first;
    int expected;
    interval = 4'd0;
    ce_pct   = 0;
    ue_pct   = 0;
    fill_arrays(60);
    reset_dut();
    for (int way = 0; way < 2; way++) begin
      for (int set = 0; set < SETS; set++) valid_lines += int'(line_ok[way][set]);
    end
    expected = 8 * ROWS + 4 * valid_lines + 2 * (2 * SETS - valid_lines);
    while (passes == 0) run(1);
    first = pass_cycle;
    while (passes == 1) run(1);
    checks++;
    if (pass_cycle - first != expected) begin
      report($sformatf("pass took %0d cycles, expected %0d", pass_cycle - first, expected));
    end
    checks++;
    first = tcm_only_pass_cycle;
    run(8 * ROWS);
    if (tcm_only_pass_cycle - first != 8 * ROWS) begin
      report($sformatf(
             "TCM-only pass took %0d cycles, expected %0d", tcm_only_pass_cycle - first, 8 * ROWS));
    end
  endtask

  // After a quiet pass every correctable row is clean, a TCM row with an uncorrectable word is
  // left with only its correctable word fixed, and a cache line with one is invalid.
  task automatic find_all();
    ecc_row_t before_tcm  [2][   2] [ROWS];
    ecc_row_t before_cache[2][   2] [SETS];
    logic     before_ok   [2][SETS];
    interval = 4'd1;
    ce_pct   = 30;
    ue_pct   = 10;
    fill_arrays(70);
    before_tcm   = tcm;
    before_cache = cache;
    before_ok    = line_ok;
    reset_dut();
    while (passes == 0) run(1);
    for (int unit = 0; unit < 2; unit++) begin
      for (int half = 0; half < 2; half++) begin
        for (int index = 0; index < ROWS; index++) begin
          ecc_row_t expected = before_tcm[unit][half][index];
          for (int word = 0; word < 2; word++) begin
            logic [63:0] data = expected.data[64*word+:64];
            logic [ 7:0] check_bits = expected.check[8*word+:8];
            if (fix_word(data, check_bits) == 1) begin
              expected.data[64*word+:64] = data;
              expected.check[8*word+:8]  = check_bits;
            end
          end
          checks++;
          if (tcm[unit][half][index] !== expected) begin
            report($sformatf("TCM bank %0d half %0d row %0d after the pass", unit, half, index));
          end
        end
        for (int set = 0; set < SETS; set++) begin
          int outcome[2];
          ecc_row_t expected = before_cache[unit][half][set];
          if (!before_ok[unit][set]) continue;
          for (int word = 0; word < 2; word++) begin
            logic [63:0] data = expected.data[64*word+:64];
            logic [ 7:0] check_bits = expected.check[8*word+:8];
            outcome[word] = fix_word(data, check_bits);
            expected.data[64*word+:64] = data;
            expected.check[8*word+:8] = check_bits;
          end
          checks++;
          if (outcome[0] == 2 || outcome[1] == 2) begin
            if (line_ok[unit][set])
              report($sformatf("cache way %0d set %0d left valid", unit, set));
          end else if (line_ok[unit][set] && cache[unit][half][set] !== expected) begin
            report($sformatf("cache way %0d half %0d set %0d after the pass", unit, half, set));
          end
        end
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    make_columns();
    busy_pct        = 0;
    write_pct       = 0;
    clear_pct       = 0;
    hold_pct        = 0;
    probe_pct       = 0;
    interval        = 4'd0;
    ce_pct          = 10;
    ue_pct          = 3;
    cycle           = 0;
    passes          = 0;
    tcm_only_passes = 0;
    tcm_rdata       = 'x;
    cache_rdata     = 'x;

    case (test_name)
      "pass_length": pass_length();
      "find": find_all();
      "random": begin
        // busy arrays, other writers, clears, holds and correction-buffer entries
        busy_pct = 40;
        write_pct = 8;
        clear_pct = 1;
        hold_pct = 5;
        probe_pct = 2;
        interval = 4'($urandom % 3);
        ue_pct = 6;
        fill_arrays(70);
        reset_dut();
        // at least six passes, and more until every case is reached, at most forty
        while (passes < 6 || (passes < 40 && !all_reached(random_cases))) run(1);
        foreach (random_cases[index]) require_reached(random_cases[index]);
      end
      "reset": begin
        // resets in mid-pass, each followed by a request in the first cycle after it
        busy_pct  = 20;
        write_pct = 4;
        fill_arrays(70);
        for (int round = 0; round < 20; round++) begin
          reset_dut();
          checks++;
          #1;
          if (!tcm_valid || loc != '0) report("no read of the first row right after reset");
          run(50 + $urandom % 400);
        end
      end
      default: report($sformatf("unknown test %s", test_name));
    endcase

    foreach (reached[what]) $display("%s: %0d", what, reached[what]);
    $display("%0d passes, %0d checks, %0d errors", passes, checks, errors);
    if (errors != 0) $fatal(1, "%s: FAILED with %0d errors", test_name, errors);
    $display("TEST %s PASSED", test_name);
    $finish;
  end

endmodule
