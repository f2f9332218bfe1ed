// Unit testbench of the instruction cache

module tb_icache;
  import gsi_pkg::*;
  import gsi_ecc_pkg::*;

  localparam int HALF_PERIOD = 5;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int WAIT_LIMIT = 400;
  localparam line_addr_t BASE_LINE = line_addr_t'(32'h0800_0000 >> 5);
  localparam int POOL_SETS = 4;
  localparam int POOL_TAGS = 3;

  // clock, reset and watchdog
  logic clk;
  logic rst_n;
  int cycle;
  int errors;
  string test_name;

  initial begin
    clk = 1'b0;
    forever #HALF_PERIOD clk = ~clk;
  end

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: no end after %0d cycles", cycle);
    end
  end

  // DUT ports
  logic        [          1:0]                 lookup;
  pkt_addr_t                                   lookup_pkt;
  pkt_attr_t   [          1:0]                 lookup_attr;
  parcel_idx_t [          1:0]                 lookup_entry;
  region_cfg_t [  REGIONS-1:0]                 region_cfg;
  logic        [KEY_SLOTS-1:0]                 key_loaded;
  logic        [          1:0]                 lookup_drop;
  logic                                        restart;
  logic                                        lookup_ok;
  packet_t     [          1:0]                 l_data;
  logic        [          1:0][           1:0] l_beat_valid;
  fault_e      [          1:0][           1:0] l_beat_fault;
  xid_t        [          1:0]                 l_id;
  logic        [          1:0]                 l_defer;
  logic        [          1:0]                 defer_done;
  xid_t        [          1:0]                 defer_id;
  beat_t       [   XREADS-1:0][LINE_BEATS-1:0] fwd_data;
  logic        [   XREADS-1:0][LINE_BEATS-1:0] fwd_valid;
  fault_e      [   XREADS-1:0][LINE_BEATS-1:0] fwd_fault;
  logic                                        pf_valid;
  xread_t                                      pf;
  logic                                        pf_done;
  logic        [  IC_WAYS-1:0]                 lock;
  logic                                        inv_valid;
  cache_inv_t                                  inv;
  logic                                        inv_busy;
  logic        [KEY_SLOTS-1:0]                 zeroize;
  logic        [   XREADS-1:0]                 req_valid;
  xread_t      [   XREADS-1:0]                 req;
  logic        [   XREADS-1:0]                 req_issued;
  logic        [   XREADS-1:0]                 read_free;
  logic                                        beat_valid;
  xbeat_t                                      beat;
  logic                                        run;
  logic                                        demand_waiting;
  logic        [   XREADS-1:0]                 req_held;
  logic        [   XREADS-1:0]                 beat_hold;
  logic                                        pf_stop;

  // ECC ports, and random traffic on them
  logic                                        ecc_traffic;
  ecc_row_check_t [        1:0]                 l_check;
  logic        [          1:0]                 l_macro;
  logic        [          1:0]                 l_way;
  logic                                        fetch_inv_valid;
  logic                                        fetch_inv_way;
  logic        [ IC_SET_W-1:0]                 fetch_inv_set;
  logic                                        scrub_inv_valid;
  logic                                        scrub_inv_way;
  logic        [ IC_SET_W-1:0]                 scrub_inv_set;
  logic                                        cbuf_wb_valid;
  ecc_loc_t                                    cbuf_wb_loc;
  ecc_row_t                                    cbuf_wb_row;
  logic                                        cbuf_wb_grant;
  logic                                        scrub_valid;
  logic                                        scrub_write;
  ecc_loc_t                                    scrub_loc;
  ecc_row_t                                    scrub_row;
  logic                                        scrub_grant;
  ecc_row_t                                    scrub_rdata;
  logic        [ IC_SET_W-1:0]                 scrub_set;
  logic        [  IC_WAYS-1:0]                 scrub_line_valid;
  line_addr_t  [  IC_WAYS-1:0]                 scrub_line_addr;
  logic        [  IC_WAYS-1:0][           1:0] write_en;
  logic        [  IC_WAYS-1:0][1:0][IC_SET_W-1:0] write_set;
  logic        [          2:0]                 clear_valid;
  logic        [          2:0]                 clear_way;
  logic        [          2:0][IC_SET_W-1:0]   clear_set;
  logic                                        clear_all;

  gsi_icache u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_lookup        (lookup),
      .i_lookup_pkt    (lookup_pkt),
      .i_lookup_next   (lookup_pkt + 1'b1),
      .i_lookup_attr   (lookup_attr),
      .i_lookup_entry  (lookup_entry),
      .i_lookup_drop   (lookup_drop),
      .i_restart       (restart),
      .i_region_cfg    (region_cfg),
      .i_key_loaded    (key_loaded),
      .o_lookup_ok     (lookup_ok),
      .o_l_data        (l_data),
      .o_l_beat_valid  (l_beat_valid),
      .o_l_beat_fault  (l_beat_fault),
      .o_l_id          (l_id),
      .o_l_defer       (l_defer),
      .o_defer_done    (defer_done),
      .o_defer_id      (defer_id),
      .o_fwd_data      (fwd_data),
      .o_fwd_valid     (fwd_valid),
      .o_fwd_fault     (fwd_fault),
      .i_pf_valid      (pf_valid),
      .i_pf            (pf),
      .o_pf_done       (pf_done),
      .i_lock          (lock),
      .i_inv_valid     (inv_valid),
      .i_inv           (inv),
      .o_inv_busy      (inv_busy),
      .i_zeroize       (zeroize),
      .o_req_valid     (req_valid),
      .o_req           (req),
      .i_req_issued    (req_issued),
      .i_read_free     (read_free),
      .i_req_held      (req_held),
      .o_beat_hold     (beat_hold),
      .i_pf_stop       (pf_stop),
      .i_beat_valid    (beat_valid),
      .i_beat          (beat),
      .i_run           (run),
      .o_demand_waiting(demand_waiting),
      .o_l_check         (l_check),
      .o_l_macro         (l_macro),
      .o_l_way           (l_way),
      .i_fetch_inv_valid (fetch_inv_valid),
      .i_fetch_inv_way   (fetch_inv_way),
      .i_fetch_inv_set   (fetch_inv_set),
      .i_scrub_inv_valid (scrub_inv_valid),
      .i_scrub_inv_way   (scrub_inv_way),
      .i_scrub_inv_set   (scrub_inv_set),
      .i_cbuf_wb_valid   (cbuf_wb_valid),
      .i_cbuf_wb_loc     (cbuf_wb_loc),
      .i_cbuf_wb_row     (cbuf_wb_row),
      .o_cbuf_wb_grant   (cbuf_wb_grant),
      .i_scrub_valid     (scrub_valid),
      .i_scrub_write     (scrub_write),
      .i_scrub_loc       (scrub_loc),
      .i_scrub_row       (scrub_row),
      .o_scrub_grant     (scrub_grant),
      .o_scrub_rdata     (scrub_rdata),
      .i_scrub_set       (scrub_set),
      .o_scrub_line_valid(scrub_line_valid),
      .o_scrub_line_addr (scrub_line_addr),
      .o_write_en        (write_en),
      .o_write_set       (write_set),
      .o_clear_valid     (clear_valid),
      .o_clear_way       (clear_way),
      .o_clear_set       (clear_set),
      .o_clear_all       (clear_all)
  );

  // ---------------------------------------------------------------------------------------------
  // memory: a fixed pattern, and beats that always answer with an error

  logic [LINE_BEATS-1:0] bad_beats[line_addr_t];

  function automatic beat_t mem_beat(line_addr_t line, int index);
    logic [63:0] value;
    value = {5'd0, line, 32'(index)} * 64'h9E37_79B9_7F4A_7C15;
    return value ^ (value >> 29);
  endfunction

  function automatic logic is_bad(line_addr_t line, int index);
    if (!bad_beats.exists(line)) return 1'b0;
    return bad_beats[line][index];
  endfunction

  function automatic line_addr_t pool_line(int set, int tag);
    return BASE_LINE + line_addr_t'(set) + line_addr_t'(tag * IC_SETS);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // external port: issue at random, beats in wrap order after a latency, interleaved across IDs

  typedef enum {
    READ_IDLE,
    READ_REQUESTED,
    READ_ISSUED,
    READ_DRAINED
  } read_state_e;

  typedef struct {
    read_state_e state;
    xread_t      read;
    int          requested;
    int          due;
    int          sent;
    int          free_at;
    logic        killed;
    logic        covered;
  } read_model_t;

  read_model_t reads             [     XREADS];
  int          latency_min;
  int          latency_max;
  int          issue_percent;
  int          read_count        [line_addr_t];
  int          total_reads;
  int          dropped_reads;
  int          last_beat_cycle;
  int          last_inv_cycle;
  int          last_zeroize_cycle[  KEY_SLOTS];
  int          defer_start       [          2];
  logic        cover_on_sight    [     XREADS];
  logic        kill_on_sight     [     XREADS];

  task automatic reset_reads();
    for (int id = 0; id < XREADS; id++) begin
      reads[id].state = READ_IDLE;
      reads[id].killed = 1'b0;
      reads[id].covered = 1'b0;
      cover_on_sight[id] = 1'b0;
      kill_on_sight[id] = 1'b0;
    end
    last_beat_cycle = 0;
    last_inv_cycle = -1;
    last_zeroize_cycle[0] = -1;
    last_zeroize_cycle[1] = -1;
    read_count.delete();
    total_reads = 0;
    dropped_reads = 0;
  endtask

  // inputs change half a cycle after the edge, the model's bookkeeping with them
  always @(negedge clk) begin
    int candidates[$];
    req_issued <= '0;
    read_free  <= '0;
    beat_valid <= 1'b0;
    if (rst_n) begin
      // A prefetch request taken back before its handshake was dropped or killed in the cache.
      for (int id = 0; id < XREADS; id++) begin
        if ((reads[id].state == READ_REQUESTED) && !req_valid[id]) begin
          reads[id].state = READ_IDLE;
          read_count[reads[id].read.line]--;
          total_reads--;
          dropped_reads++;
        end
      end

      // requests seen for the first time
      for (int id = 0; id < XREADS; id++) begin
        if (req_valid[id] && (reads[id].state == READ_IDLE)) begin
          check_request(id);
          reads[id].state     = READ_REQUESTED;
          reads[id].read      = req[id];
          reads[id].requested = cycle;
          reads[id].sent      = 0;
          reads[id].killed    = kill_on_sight[id];
          reads[id].covered   = cover_on_sight[id];
          kill_on_sight[id]   = 1'b0;
          cover_on_sight[id]  = 1'b0;
          if (read_count.exists(req[id].line)) read_count[req[id].line]++;
          else read_count[req[id].line] = 1;
          total_reads++;
        end
      end

      // one address handshake a cycle, demand first
      for (int id = 0; id < XREADS; id++) begin
        if ((reads[id].state == READ_REQUESTED) && run && ($urandom_range(
                99
            ) < issue_percent)) begin
          req_issued[id] <= 1'b1;
          reads[id].state = READ_ISSUED;
          reads[id].due   = cycle + $urandom_range(latency_max, latency_min);
          break;
        end
      end

      // one beat a cycle from any read that is due
      candidates = {};
      for (int id = 0; id < XREADS; id++) begin
        if ((reads[id].state == READ_ISSUED) && (cycle >= reads[id].due) && !beat_hold[id]) begin
          candidates.push_back(id);
        end
      end
      if (candidates.size() != 0) begin
        int id;
        int index;
        id = candidates[$urandom_range(candidates.size()-1)];
        index = (int'(reads[id].read.beat) + reads[id].sent) % LINE_BEATS;
        beat_valid <= 1'b1;
        beat.id    <= xid_t'(id);
        beat.beat  <= beat_idx_t'(index);
        beat.last  <= reads[id].sent == LINE_BEATS - 1;
        if (reads[id].killed) begin
          beat.data  <= '0;
          beat.fault <= FAULT_KEY;
        end else begin
          beat.data  <= mem_beat(reads[id].read.line, index);
          beat.fault <= is_bad(reads[id].read.line, index) ? FAULT_BUS : FAULT_NONE;
        end
        reads[id].sent++;
        reads[id].due = cycle + $urandom_range(2);
        if (reads[id].sent == LINE_BEATS) begin
          last_beat_cycle = cycle;
          if ($urandom_range(2) == 0) begin
            read_free[id] <= 1'b1;
            reads[id].state = READ_IDLE;
          end else begin
            reads[id].state   = READ_DRAINED;
            reads[id].free_at = cycle + 1 + $urandom_range(2);
          end
        end
      end

      // the ID is given back no earlier than its last beat
      for (int id = 0; id < XREADS; id++) begin
        if ((reads[id].state == READ_DRAINED) && (cycle >= reads[id].free_at)) begin
          read_free[id] <= 1'b1;
          reads[id].state = READ_IDLE;
        end
      end
    end
  end

  // The cache acts on an invalidate or zeroize one cycle after the write. It covers the reads
  // allocated before that cycle, including those whose request the model has not seen yet.
  logic                       inv_valid_q;
  cache_inv_t                 inv_q;
  logic       [KEY_SLOTS-1:0] zeroize_q;

  always @(posedge clk) begin
    if (rst_n && inv_valid_q) last_inv_cycle = cycle;
    for (int slot = 0; slot < KEY_SLOTS; slot++) begin
      if (rst_n && zeroize_q[slot]) last_zeroize_cycle[slot] = cycle;
    end

    // A deferred miss counts as allocated at its lookup, so an invalidate or zeroize since then
    // covers the read it gets.
    for (int entry = 0; entry < 2; entry++) begin
      if (rst_n && defer_done[entry]) begin
        xid_t id;
        int   start;
        id = defer_id[entry];
        start = defer_start[entry];
        // a miss deferred in the cycle before is still in L here
        for (int lane = 0; lane < 2; lane++) begin
          if (in_l_valid[lane] && l_defer[lane] && (l_id[lane][0] == entry[0])) start = cycle - 1;
        end
        // A deferred miss killed by a zeroize never reaches the bus, so only the cover carries.
        if (last_inv_cycle >= start) cover_on_sight[id] = 1'b1;
      end
    end

    if (rst_n && (inv_valid_q || (zeroize_q != '0))) begin
      for (int id = 0; id < XREADS; id++) begin
        xread_t read;
        logic   active;
        logic   held_back;
        logic   killed;
        logic   hit;
        active = reads[id].state inside {READ_REQUESTED, READ_ISSUED};
        // Of two waiting reads of one kind the cache shows only the older one, and an invalidate
        // covers the one held back too. A killed one held back never issues, so it takes neither.
        held_back = !active && !req_valid[id] && u_dut.u_fill.fb_req_r[id];
        read   = active ? reads[id].read : req[id];
        if (active || req_valid[id] || held_back) begin
          hit = inv_valid_q && (inv_q.inv_all || (read.line == inv_q.line));
          killed = read.encrypted && zeroize_q[read.key_slot];
          if (killed && !held_back) begin
            if (active) reads[id].killed = 1'b1;
            else kill_on_sight[id] = 1'b1;
          end
          if (hit && !(killed && held_back)) begin
            if (active) reads[id].covered = 1'b1;
            else cover_on_sight[id] = 1'b1;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    inv_valid_q <= rst_n && inv_valid;
    inv_q       <= inv;
    zeroize_q   <= rst_n ? zeroize : '0;
  end

  // a new read never duplicates a live one of the same line
  task automatic check_request(int id);
    if (req[id].id != xid_t'(id)) begin
      errors++;
      $error("cycle %0d: request on slot %0d carries ID %0d", cycle, id, req[id].id);
    end
    if ((id >= 2) && (req[id].beat != '0)) begin
      errors++;
      $error("cycle %0d: prefetch read starts at beat %0d", cycle, req[id].beat);
    end
    for (int other = 0; other < XREADS; other++) begin
      if ((other != id) && (reads[other].state inside {READ_REQUESTED, READ_ISSUED}) &&
          (reads[other].read.line == req[id].line) && !reads[other].covered &&
          !reads[other].killed) begin
        errors++;
        $error("cycle %0d: line %h read on ID %0d while ID %0d still reads it", cycle,
               req[id].line, id, other);
      end
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // fetch side: every looked-up packet must come back with the memory's bytes or its fault

  typedef struct {
    pkt_addr_t  pkt;
    fault_e     expect_fault;  // REGION or KEY decided at the lookup, else NONE
    logic       encrypted;
    logic       key_slot;
    logic [1:0] got;
    logic       deferred;      // id holds the deferred entry until a buffer is allocated
    xid_t       id;
    int         issued;
  } packet_check_t;

  int                  macro_hits;
  logic                planted;
  packet_check_t       waiting         [        $];
  packet_check_t       in_l            [        2];
  logic          [1:0] in_l_valid;
  logic                loose_slot      [KEY_SLOTS];
  int                  packets_checked;
  int                  hits_seen;
  int                  deferred_seen;

  function automatic void check_beat(packet_check_t check, int half_beat, beat_t data,
                                     fault_e fault);
    line_addr_t line;
    int index;
    fault_e expected;
    line = check.pkt[PKT_W-1:1];
    index = 2 * int'(check.pkt[0]) + half_beat;
    expected = check.expect_fault;
    if ((expected == FAULT_NONE) && is_bad(line, index)) expected = FAULT_BUS;
    // After a zeroize of its slot the read may have been killed.
    if (check.encrypted && loose_slot[check.key_slot] && (fault == FAULT_KEY) &&
        (expected != FAULT_REGION)) begin
      return;
    end
    if (fault != expected) begin
      errors++;
      $error("cycle %0d: packet %h beat %0d fault %s, expected %s", cycle, check.pkt, half_beat,
             fault.name(), expected.name());
    end else if ((fault == FAULT_NONE) && (data != mem_beat(line, index))) begin
      errors++;
      $error("cycle %0d: packet %h beat %0d data %h, expected %h", cycle, check.pkt, half_beat,
             data, mem_beat(line, index));
    end
  endfunction

  // L results and forwarded beats, sampled at the clock edge
  always @(posedge clk) begin
    if (!rst_n) begin
      waiting.delete();
      in_l_valid <= '0;
    end else if (restart) begin
      // a restart drops every packet in the fetch buffer and every one landing next
      waiting.delete();
      in_l_valid <= '0;
    end else begin
      for (int index = waiting.size() - 1; index >= 0; index--) begin
        if (waiting[index].deferred) begin
          if (defer_done[waiting[index].id[0]]) begin
            waiting[index].id = defer_id[waiting[index].id[0]];
            waiting[index].deferred = 1'b0;
          end
          continue;
        end
        for (int half_beat = 0; half_beat < 2; half_beat++) begin
          if (!waiting[index].got[half_beat] &&
              fwd_valid[waiting[index].id][{waiting[index].pkt[0], 1'(half_beat)}]) begin
            check_beat(waiting[index], half_beat, fwd_data[waiting[index].id][{
                       waiting[index].pkt[0], 1'(half_beat)}], fwd_fault[waiting[index].id][{
                       waiting[index].pkt[0], 1'(half_beat)}]);
            waiting[index].got[half_beat] = 1'b1;
          end
        end
        if (waiting[index].got == 2'b11) begin
          packets_checked++;
          waiting.delete(index);
        end else if (cycle - waiting[index].issued > WAIT_LIMIT) begin
          errors++;
          $error("cycle %0d: packet %h never completed", cycle, waiting[index].pkt);
          waiting.delete(index);
        end
      end

      for (int lane = 0; lane < 2; lane++) begin
        if (in_l_valid[lane]) begin
          packet_check_t check;
          check = in_l[lane];
          check.id = l_id[lane];
          check.deferred = l_defer[lane];
          if (l_defer[lane]) deferred_seen++;
          if (l_defer[lane] && (lane == 0 || !l_defer[0] || l_id[0] != l_id[1])) begin
            defer_start[l_id[lane][0]] = cycle - 1;
          end
          check.got = l_defer[lane] ? 2'b00 : l_beat_valid[lane];
          if (l_defer[lane] && defer_done[l_id[lane][0]]) begin
            check.id = defer_id[l_id[lane][0]];
            check.deferred = 1'b0;
          end
          for (int half_beat = 0; half_beat < 2; half_beat++) begin
            if (l_beat_valid[lane][half_beat]) begin
              if (!l_defer[lane]) begin
                check_beat(check, half_beat, l_data[lane][64*half_beat+:64],
                           l_beat_fault[lane][half_beat]);
              end
            end
          end
          // A hit carries the check bits stored with its words, which fills and write-backs
          // encode from the memory's bytes unless a test has planted an error.
          if (l_macro[lane]) begin
            macro_hits++;
            if ((l_beat_valid[lane] != 2'b11) || (check.expect_fault != FAULT_NONE)) begin
              errors++;
              $error("cycle %0d: packet %h marked as a macro read but not a complete hit", cycle,
                     check.pkt);
            end else if (!planted && (l_check[lane] != ecc_encode_row(l_data[lane]))) begin
              errors++;
              $error("cycle %0d: packet %h check bits %h, expected %h", cycle, check.pkt,
                     l_check[lane], ecc_encode_row(l_data[lane]));
            end
          end
          if (check.got == 2'b11) begin
            packets_checked++;
            if (check.expect_fault == FAULT_NONE) hits_seen++;
          end else begin
            waiting.push_back(check);
          end
        end
      end

      for (int lane = 0; lane < 2; lane++) begin
        in_l_valid[lane] <= lookup[lane] && !lookup_drop[lane];
        in_l[lane].pkt <= lookup_pkt + pkt_addr_t'(lane);
        in_l[lane].got <= '0;
        in_l[lane].issued <= cycle;
        in_l[lane].encrypted <= lookup_attr[lane].encrypted;
        in_l[lane].key_slot <= lookup_attr[lane].key_slot;
        in_l[lane].expect_fault <= !lookup_attr[lane].hit ? FAULT_REGION :
            (lookup_attr[lane].encrypted && !key_loaded[lookup_attr[lane].key_slot]) ? FAULT_KEY :
            FAULT_NONE;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // stimulus helpers, all driven half a cycle after the edge

  task automatic idle(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // region -1 is the external window outside every region
  function automatic pkt_attr_t plain_attr(int region);
    pkt_attr_t attr;
    attr = '0;
    if (region < 0) return attr;
    attr.hit = 1'b1;
    attr.region = REGION_IDX_W'(region);
    attr.encrypted = region_cfg[region].encrypted;
    attr.key_slot = region_cfg[region].key_slot;
    return attr;
  endfunction

  // one lookup, one or two packets, waiting for room as the fetch side does
  task automatic do_lookup(pkt_addr_t pkt, logic two, int region = 0, parcel_idx_t entry = '0);
    while (!lookup_ok) @(negedge clk);
    lookup          = two ? 2'b11 : 2'b01;
    lookup_pkt      = pkt;
    lookup_attr[0]  = plain_attr(region);
    lookup_attr[1]  = plain_attr(region);
    lookup_entry[0] = entry;
    lookup_entry[1] = '0;
    @(negedge clk);
    lookup = '0;
  endtask

  task automatic wait_quiet();
    int quiet;
    quiet = 0;
    while (quiet < 30) begin
      @(negedge clk);
      quiet++;
      for (int id = 0; id < XREADS; id++) begin
        if (reads[id].state != READ_IDLE) quiet = 0;
      end
      if (waiting.size() != 0) quiet = 0;
    end
  endtask

  function automatic int reads_of(line_addr_t line);
    return read_count.exists(line) ? read_count[line] : 0;
  endfunction

  task automatic expect_reads(line_addr_t line, int count, string what);
    if (reads_of(line) != count) begin
      errors++;
      $error("%s: line %h read %0d times, expected %0d", what, line, reads_of(line), count);
    end
  endtask

  // fill a line and return once it is installed, or dropped
  task automatic fill(line_addr_t line, int region = 0);
    do_lookup({line, 1'b0}, 1'b1, region);
    wait_quiet();
  endtask

  task automatic invalidate(logic all, line_addr_t line);
    inv_valid    = 1'b1;
    inv.inv_all  = all;
    inv.inv_line = !all;
    inv.line     = line;
    @(negedge clk);
    inv_valid = 1'b0;
    // a lookup in the cycle after the write can still hit
    @(negedge clk);
  endtask

  task automatic zeroize_slot(int slot);
    zeroize[slot] = 1'b1;
    loose_slot[slot] = 1'b1;
    @(negedge clk);
    zeroize[slot] = 1'b0;
  endtask

  task automatic start_reset();
    rst_n = 1'b0;
    lookup = '0;
    lookup_pkt = '0;
    lookup_attr = '0;
    lookup_entry = '0;
    lookup_drop = '0;
    restart = 1'b0;
    pf_valid = 1'b0;
    pf = '0;
    lock = '0;
    inv_valid = 1'b0;
    inv = '0;
    zeroize = '0;
    run = 1'b1;
    req_held = '0;
    pf_stop = 1'b0;
    key_loaded = 2'b11;
    loose_slot[0] = 1'b0;
    loose_slot[1] = 1'b0;
    ecc_traffic = 1'b0;
    planted = 1'b0;
    reset_reads();
    repeat (3) @(negedge clk);
    // after the random maintenance model has seen its traffic stop
    fetch_inv_valid = 1'b0;
    fetch_inv_way = 1'b0;
    fetch_inv_set = '0;
    scrub_inv_valid = 1'b0;
    scrub_inv_way = 1'b0;
    scrub_inv_set = '0;
    cbuf_wb_valid = 1'b0;
    cbuf_wb_loc = '0;
    cbuf_wb_row = '0;
    scrub_valid = 1'b0;
    scrub_write = 1'b0;
    scrub_loc = '0;
    scrub_row = '0;
    scrub_set = '0;
    rst_n = 1'b1;
  endtask

  // ---------------------------------------------------------------------------------------------
  // directed cases

  // miss, critical beat first, then a hit with TCM timing and no read
  task automatic test_basic();
    line_addr_t line;
    line = pool_line(5, 0);
    do_lookup({line, 1'b1}, 1'b0, 0, 3'd6);
    @(posedge clk);
    if (!(reads[0].state != READ_IDLE && reads[0].read.beat == 2'd3)) begin
      errors++;
      $error("basic: demand read not on ID 0 from beat 3 (beat %0d)", reads[0].read.beat);
    end
    wait_quiet();
    do_lookup({line, 1'b0}, 1'b1);
    @(posedge clk);
    if (l_beat_valid != 4'b1111) begin
      errors++;
      $error("basic: hit not complete in L (%b)", l_beat_valid);
    end
    wait_quiet();
    expect_reads(line, 1, "basic");
  endtask

  // a block across two lines misses in both and gets two demand reads
  task automatic test_two_lines();
    line_addr_t line;
    line = pool_line(6, 1);
    do_lookup({line, 1'b1}, 1'b1, 0, 3'd2);
    wait_quiet();
    expect_reads(line, 1, "two lines");
    expect_reads(line + 1'b1, 1, "two lines");
    do_lookup({line, 1'b1}, 1'b1);
    wait_quiet();
    expect_reads(line, 1, "two lines, again");
    expect_reads(line + 1'b1, 1, "two lines, again");
  endtask

  // xfetch_3: a prefetch of the line the lookup misses in the same cycle is dropped
  task automatic test_same_cycle_prefetch();
    line_addr_t line;
    line         = pool_line(8, 0);
    pf_valid     = 1'b1;
    pf.line      = line;
    pf.encrypted = 1'b0;
    do_lookup({line, 1'b0}, 1'b0);
    pf_valid = 1'b0;
    wait_quiet();
    expect_reads(line, 1, "same-cycle prefetch");
    do_lookup({line, 1'b1}, 1'b0);
    wait_quiet();
    expect_reads(line, 1, "same-cycle prefetch, installed once");
  endtask

  // xfetch_4: lookups of the victim around the new line's first write never see the new bytes
  task automatic test_victim_write(int offset);
    line_addr_t old_line;
    line_addr_t other_line;
    line_addr_t new_line;
    int start;
    old_line   = pool_line(10, 0);
    other_line = pool_line(10, 1);
    new_line   = pool_line(10, 2);
    fill(old_line);
    fill(other_line);
    latency_min = 6;
    latency_max = 6;
    start = cycle;
    do_lookup({new_line, 1'b0}, 1'b1);
    while (last_beat_cycle <= start) @(negedge clk);
    idle(offset);
    do_lookup({old_line, 1'b0}, 1'b0);
    do_lookup({old_line, 1'b1}, 1'b0);
    do_lookup({old_line, 1'b0}, 1'b1);
    wait_quiet();
    latency_min = 2;
    latency_max = 12;
  endtask

  // xfetch_5: two fills into one set a cycle apart go to different ways
  task automatic test_two_fills();
    line_addr_t keep_line;
    line_addr_t line_x;
    line_addr_t line_w;
    keep_line = pool_line(12, 0);
    line_x    = pool_line(12, 1);
    line_w    = pool_line(12, 2);
    fill(keep_line);
    latency_min    = 5;
    latency_max    = 5;
    issue_percent  = 100;
    lookup         = 2'b01;
    lookup_pkt     = {line_x, 1'b0};
    lookup_attr[0] = plain_attr(0);
    lookup_entry   = '0;
    @(negedge clk);
    lookup_pkt = {line_w, 1'b0};
    @(negedge clk);
    lookup = '0;
    wait_quiet();
    do_lookup({line_x, 1'b0}, 1'b1);
    do_lookup({line_w, 1'b0}, 1'b1);
    wait_quiet();
    expect_reads(line_x, 1, "two fills");
    expect_reads(line_w, 1, "two fills");
    latency_min   = 2;
    latency_max   = 12;
    issue_percent = 60;
  endtask

  // locks: both ways locked serve but install nothing, one lock keeps its line
  task automatic test_lock();
    line_addr_t line_a;
    line_addr_t line_b;
    line_addr_t line_c;
    line_a = pool_line(20, 0);
    line_b = pool_line(20, 1);
    line_c = pool_line(20, 2);
    lock   = 2'b11;
    fill(line_a);
    fill(line_a);
    expect_reads(line_a, 2, "both ways locked");
    lock = 2'b00;
    fill(line_a);
    lock = 2'b01;
    fill(line_b);
    fill(line_c);
    fill(line_a);
    expect_reads(line_a, 3, "way 0 locked keeps its line");
    fill(line_b);
    expect_reads(line_b, 2, "the unlocked way is the only victim");
    lock = 2'b00;
  endtask

  // invalidate by line and all, and a covered fill that serves its lookup but is not installed
  task automatic test_invalidate();
    line_addr_t line_a;
    line_addr_t line_b;
    line_a = pool_line(24, 0);
    line_b = pool_line(25, 0);
    fill(line_a);
    fill(line_b);
    invalidate(1'b0, line_a);
    fill(line_a);
    fill(line_b);
    expect_reads(line_a, 2, "invalidate line");
    expect_reads(line_b, 1, "invalidate line leaves others");
    invalidate(1'b1, '0);
    fill(line_b);
    expect_reads(line_b, 2, "invalidate all");

    latency_min = 20;
    latency_max = 20;
    do_lookup({line_a, 1'b0}, 1'b1);
    idle(3);
    invalidate(1'b1, '0);
    @(posedge clk);
    if (!inv_busy) begin
      errors++;
      $error("invalidate: INV_BUSY low with a covered fill in flight");
    end
    do_lookup({line_a, 1'b1}, 1'b0);
    wait_quiet();
    if (inv_busy) begin
      errors++;
      $error("invalidate: INV_BUSY still high after the fill completed");
    end
    expect_reads(line_a, 4, "covered fill and the new miss");
    fill(line_a);
    expect_reads(line_a, 4, "new miss installed");
    latency_min = 2;
    latency_max = 12;
  endtask

  // beats with errors are forwarded with their fault, and the line is not installed
  task automatic test_bus_error();
    line_addr_t line;
    line = pool_line(30, 0);
    bad_beats[line] = 4'b0100;
    fill(line);
    fill(line);
    expect_reads(line, 2, "line with an error");
    bad_beats.delete(line);
  endtask

  // region and key faults issue nothing
  task automatic test_faults();
    line_addr_t line;
    line = pool_line(32, 0);
    key_loaded = 2'b01;
    do_lookup({line, 1'b0}, 1'b1, 2);
    lookup         = 2'b11;
    lookup_pkt     = {line, 1'b1};
    lookup_attr[0] = '0;
    lookup_attr[1] = '0;
    @(negedge clk);
    lookup = '0;
    wait_quiet();
    key_loaded = 2'b11;
    expect_reads(line, 0, "faulted lookups");
    expect_reads(line + 1'b1, 0, "faulted lookups");
  endtask

  // a zeroize invalidates the lines filled under its slot and kills its reads in flight
  task automatic test_zeroize();
    line_addr_t line_plain;
    line_addr_t line_slot0;
    line_addr_t line_slot1;
    line_plain = pool_line(40, 0);
    line_slot0 = pool_line(44, 0);
    line_slot1 = pool_line(48, 0);
    fill(line_plain, 0);
    fill(line_slot0, 3);
    fill(line_slot1, 2);
    zeroize_slot(1);
    fill(line_plain, 0);
    fill(line_slot0, 3);
    fill(line_slot1, 2);
    expect_reads(line_plain, 1, "zeroize keeps plaintext lines");
    expect_reads(line_slot0, 1, "zeroize keeps the other slot");
    expect_reads(line_slot1, 2, "zeroize invalidates its slot");

    // killed in flight: never installed
    latency_min = 15;
    latency_max = 15;
    do_lookup({line_slot0, 1'b0}, 1'b1, 3);
    invalidate(1'b0, line_slot0);
    fill(line_slot0 + 1'b1, 3);
    do_lookup({line_slot0 + 2'd2, 1'b0}, 1'b1, 3);
    idle(2);
    zeroize_slot(0);
    wait_quiet();
    fill(line_slot0 + 2'd2, 3);
    fill(line_slot0 + 1'b1, 3);
    expect_reads(line_slot0 + 2'd2, 2, "fill killed by a zeroize");
    expect_reads(line_slot0 + 1'b1, 2, "line of the zeroized slot");
    latency_min = 2;
    latency_max = 12;
  endtask

  // A killed request of this ID must stay off the port from now on, and the beats of its buffer
  // must all carry the key fault once they are complete.
  task automatic expect_killed_off_port(int id, string what);
    logic shown;
    logic complete;
    shown    = 1'b0;
    complete = 1'b0;
    fork
      begin
        forever begin
          @(posedge clk);
          if (req_valid[id]) shown = 1'b1;
          if ((fwd_valid[id] == '1) && !complete) begin
            complete = 1'b1;
            for (int index = 0; index < LINE_BEATS; index++) begin
              if (fwd_fault[id][index] != FAULT_KEY) begin
                errors++;
                $error("cycle %0d: %s: beat %0d of ID %0d has fault %s, expected KEY", cycle,
                       what, index, id, fwd_fault[id][index].name());
              end
            end
          end
        end
      end
      wait_quiet();
    join_any
    disable fork;
    if (shown) begin
      errors++;
      $error("cycle %0d: %s: killed request on ID %0d shown to the port again", cycle, what, id);
    end
    if (!complete) begin
      errors++;
      $error("cycle %0d: %s: beats of ID %0d never completed", cycle, what, id);
    end
  endtask

  // The last packet of one encrypted line and the first of the next miss together. The port takes
  // the first read at once and shows the second one without taking it, as the spacing of
  // encrypted reads does, and the slot is zeroized one to three cycles after the first read
  // issued. The second read must leave the port in the cycle after the write and never issue.
  task automatic test_zeroize_shown(int gap);
    line_addr_t line;
    line          = pool_line(52, 0);
    latency_min   = 20;
    latency_max   = 20;
    issue_percent = 100;
    do_lookup({line, 1'b1}, 1'b1, 2, 3'd5);
    #1;
    issue_percent = 0;
    if (!((reads[0].state == READ_ISSUED) && (reads[0].read.beat == 2'd3))) begin
      errors++;
      $error("cycle %0d: zeroize shown: first read not issued on ID 0 from beat 3", cycle);
    end
    @(negedge clk);
    expect_shown(1, 1'b1, "second read waiting on the port");
    idle(gap);
    zeroize_slot(1);
    key_loaded[1] = 1'b0;
    expect_shown(1, 1'b0, "cycle after the zeroize");
    issue_percent = 100;
    expect_killed_off_port(1, "zeroize shown");
    expect_reads(line, 1, "zeroize shown, read ahead");
    expect_reads(line + 1'b1, 0, "zeroize shown, read never issued");
  endtask

  // A miss looked up in the cycle of the zeroize write gets a buffer, but its read would be shown
  // only after the slot is empty, so it never goes on the bus.
  task automatic test_zeroize_alloc();
    line_addr_t line;
    line          = pool_line(54, 0);
    issue_percent = 100;
    while (!lookup_ok) @(negedge clk);
    lookup           = 2'b01;
    lookup_pkt       = {line, 1'b0};
    lookup_attr[0]   = plain_attr(2);
    lookup_entry     = '0;
    zeroize[1]       = 1'b1;
    loose_slot[1]    = 1'b1;
    @(negedge clk);
    lookup        = '0;
    zeroize[1]    = 1'b0;
    key_loaded[1] = 1'b0;
    expect_shown(0, 1'b0, "miss in the cycle of the zeroize");
    expect_killed_off_port(0, "zeroize alloc");
    expect_reads(line, 0, "zeroize alloc, read never issued");
  endtask

  // The same two reads, with the second one presented and held on AR when the zeroize comes. It
  // stays on AR and issues, and its beats come back killed.
  task automatic test_zeroize_held();
    line_addr_t line;
    line          = pool_line(56, 0);
    latency_min   = 20;
    latency_max   = 20;
    issue_percent = 100;
    do_lookup({line, 1'b1}, 1'b1, 2, 3'd5);
    #1;
    issue_percent = 0;
    idle(5);
    req_held[1] = 1'b1;
    zeroize_slot(1);
    key_loaded[1] = 1'b0;
    expect_shown(1, 1'b1, "held read in the cycle after the zeroize");
    issue_held(1);
    issue_percent = 100;
    wait_quiet();
    expect_reads(line, 1, "zeroize held, read ahead");
    expect_reads(line + 1'b1, 1, "zeroize held, held read issued");
  endtask

  // a miss waits while the Q-Channel is not in run
  task automatic test_quiesce();
    line_addr_t line;
    line = pool_line(50, 0);
    run  = 1'b0;
    do_lookup({line, 1'b0}, 1'b1);
    idle(1);
    if (!demand_waiting) begin
      errors++;
      $error("quiesce: no demand_waiting with a miss held");
    end
    idle(10);
    if (reads[0].state == READ_ISSUED || reads[1].state == READ_ISSUED) begin
      errors++;
      $error("quiesce: read issued while not in run");
    end
    run = 1'b1;
    wait_quiet();
    if (demand_waiting) begin
      errors++;
      $error("quiesce: demand_waiting still high");
    end
    expect_reads(line, 1, "quiesce");
  endtask

  // misses beyond the two demand buffers are deferred, a restart drops them, and hits still go
  task automatic test_defer();
    line_addr_t line_a;
    line_addr_t line_b;
    line_addr_t line_c;
    line_addr_t line_d;
    line_a = pool_line(60, 0);
    line_b = pool_line(62, 0);
    line_c = pool_line(64, 0);
    line_d = pool_line(66, 0);
    latency_min = 30;
    latency_max = 30;
    issue_percent = 100;
    do_lookup({line_a, 1'b0}, 1'b1);
    do_lookup({line_b, 1'b0}, 1'b1);
    do_lookup({line_c, 1'b0}, 1'b1);
    @(posedge clk);
    if (lookup_ok) begin
      errors++;
      $error("defer: lookup_ok high with a deferred miss");
    end
    wait_quiet();
    expect_reads(line_a, 1, "defer");
    expect_reads(line_b, 1, "defer");
    expect_reads(line_c, 1, "deferred miss");

    // a restart drops the deferred miss, so its line is never read
    do_lookup({line_a + 1'b1, 1'b0}, 1'b1);
    do_lookup({line_b + 1'b1, 1'b0}, 1'b1);
    do_lookup({line_d, 1'b0}, 1'b1);
    restart = 1'b1;
    @(negedge clk);
    restart = 1'b0;
    if (!lookup_ok) begin
      errors++;
      $error("defer: lookup_ok low after the restart");
    end

    // a hit while both demand buffers are busy completes in L
    do_lookup({line_a, 1'b0}, 1'b1);
    @(posedge clk);
    if (l_beat_valid != 4'b1111) begin
      errors++;
      $error("defer: hit behind busy buffers not complete in L (%b)", l_beat_valid);
    end
    wait_quiet();
    expect_reads(line_d, 0, "deferred miss dropped by a restart");
    expect_reads(line_a, 1, "hit behind busy buffers");
    latency_min   = 2;
    latency_max   = 12;
    issue_percent = 60;
  endtask

  // ---------------------------------------------------------------------------------------------
  // random traffic over a few sets, with prefetches, invalidates, locks and error lines

  task automatic test_random(int cycles, int restart_percent = 0);
    int pf_hold;
    for (int set = 0; set < POOL_SETS; set++) begin
      if ($urandom_range(2) == 0) bad_beats[pool_line(set, 2)] = 4'($urandom_range(15, 1));
    end
    pf_hold = 0;
    repeat (cycles) begin
      // lookup
      if ($urandom_range(99) < 60) begin
        pkt_addr_t pkt;
        logic two;
        int region;
        int tag;
        tag = $urandom_range(POOL_TAGS - 1);
        pkt = {pool_line($urandom_range(POOL_SETS - 1), tag), 1'($urandom_range(1))};
        two = $urandom_range(1);
        // A line keeps its region, as in the design, where regions are fixed while fetching. The
        // lines of the last tag are encrypted.
        region = ($urandom_range(19) == 0) ? -1 : (tag == POOL_TAGS - 1) ? 2 : 0;
        if (lookup_ok) begin
          lookup          = two ? 2'b11 : 2'b01;
          lookup_pkt      = pkt;
          lookup_attr[0]  = plain_attr(region);
          lookup_attr[1]  = plain_attr(region);
          lookup_entry[0] = parcel_idx_t'($urandom_range(7));
          lookup_entry[1] = '0;
        end else begin
          lookup = '0;
        end
      end else begin
        lookup = '0;
      end

      // prefetch offer, held for a while
      if (pf_valid && (pf_done || pf_hold == 0)) pf_valid = 1'b0;
      if (!pf_valid && ($urandom_range(99) < 30)) begin
        int tag;
        tag          = $urandom_range(POOL_TAGS - 1);
        pf_valid     = 1'b1;
        pf.line      = pool_line($urandom_range(POOL_SETS - 1), tag);
        pf.encrypted = tag == POOL_TAGS - 1;
        pf.key_slot  = pf.encrypted;
        pf_hold      = $urandom_range(4);
      end
      if (pf_hold != 0) pf_hold--;

      // maintenance
      inv_valid = $urandom_range(999) < 4;
      inv.inv_all = $urandom_range(3) == 0;
      inv.inv_line = $urandom_range(7) != 0;
      inv.line = pool_line($urandom_range(POOL_SETS - 1), $urandom_range(POOL_TAGS - 1));
      if ($urandom_range(999) < 3) lock = 2'($urandom_range(3));
      restart = $urandom_range(99) < restart_percent;
      lookup_drop = {2{restart}};
      // With restarts, slot 1 is zeroized now and then as well. The model keeps it loaded, so the
      // cache keeps missing and filling under it.
      zeroize[1] = (restart_percent != 0) && ($urandom_range(1999) == 0);
      if (zeroize[1]) loose_slot[1] = 1'b1;
      @(negedge clk);
      inv_valid = 1'b0;
      restart = 1'b0;
      lookup_drop = '0;
      zeroize = '0;
    end
    lookup   = '0;
    pf_valid = 1'b0;
    lock     = '0;
    wait_quiet();
    bad_beats.delete();
  endtask

  // ---------------------------------------------------------------------------------------------
  // prefetcher, on its own: what it offers after a lookup, and when it offers nothing

  localparam logic [31:0] PF_TCM_BASE = 32'h0800_4000;

  logic        pf_enable;
  logic        pf_run;
  logic [1:0]  pf_key_loaded;
  logic        pf_flush;
  logic        pf_park;
  logic        pf_parked;
  logic        pf_wake;
  logic [1:0]  pf_lookup;
  pkt_addr_t   pf_lookup_pkt;
  pkt_attr_t [1:0] pf_lookup_attr;
  logic        pf_offer_valid;
  logic        pf_stopped;
  xread_t      pf_offer;
  logic        pf_accept;
  region_cfg_t [REGIONS-1:0] pf_region_cfg;

  gsi_prefetch #(
      .TCM_BANK_BYTES(8192),
      .TCM_BASE      (PF_TCM_BASE)
  ) u_prefetch (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_region_cfg (pf_region_cfg),
      .i_enable     (pf_enable),
      .i_run        (pf_run),
      .i_key_loaded (pf_key_loaded),
      .i_flush      (pf_flush),
      .i_park       (pf_park),
      .i_parked     (pf_parked),
      .i_wake       (pf_wake),
      .i_lookup     (pf_lookup),
      .i_lookup_pkt (pf_lookup_pkt),
      .i_lookup_next(pf_lookup_pkt + 1'b1),
      .i_lookup_attr(pf_lookup_attr),
      .o_pf_valid   (pf_offer_valid),
      .o_pf         (pf_offer),
      .i_pf_done    (pf_accept),
      .o_stop       (pf_stopped)
  );

  // offers taken at once, and every offer recorded
  line_addr_t pf_offered[$];

  assign pf_accept = pf_offer_valid;

  always @(posedge clk) begin
    if (pf_offer_valid) begin
      pf_offered.push_back(pf_offer.line);
      if ((pf_offer.line[LINE_ADDR_W-1:7] == 20'h08002) !=
          (pf_offer.encrypted && pf_offer.key_slot && (pf_offer.nonce == 32'hCAFE_0001))) begin
        errors++;
        $error("prefetch: line %h offered with attributes %p", pf_offer.line, pf_offer);
      end
    end
  end

  // regions: 0 plaintext over pages 0x08000-0x08001, 1 encrypted under slot 1 over page 0x08002,
  // 2 over page 0x08003 and the TCM that starts at 0x0800_4000
  task automatic pf_setup();
    pf_region_cfg = '0;
    pf_region_cfg[0].enable = 1'b1;
    pf_region_cfg[0].base   = 20'h08000;
    pf_region_cfg[0].limit  = 20'h08001;
    pf_region_cfg[1].enable = 1'b1;
    pf_region_cfg[1].base   = 20'h08002;
    pf_region_cfg[1].limit  = 20'h08002;
    pf_region_cfg[1].encrypted = 1'b1;
    pf_region_cfg[1].key_slot  = 1'b1;
    pf_region_cfg[1].nonce  = 32'hCAFE_0001;
    pf_region_cfg[2].enable = 1'b1;
    pf_region_cfg[2].base   = 20'h08003;
    pf_region_cfg[2].limit  = 20'h08005;
    pf_enable     = 1'b1;
    pf_run        = 1'b1;
    pf_key_loaded = 2'b11;
    pf_flush      = 1'b0;
    pf_park       = 1'b0;
    pf_parked     = 1'b0;
    pf_wake       = 1'b0;
    pf_lookup     = '0;
    pf_lookup_pkt = '0;
    pf_lookup_attr = '0;
  endtask

  function automatic line_addr_t line_at(logic [31:0] addr);
    return addr[31:5];
  endfunction

  // one lookup of the packet at addr in region, then the offers seen within a few cycles
  task automatic pf_look(logic [31:0] addr, int region, int wait_cycles = 8);
    pf_offered.delete();
    pf_lookup = 2'b01;
    pf_lookup_pkt = addr[31:4];
    pf_lookup_attr[0] = '0;
    pf_lookup_attr[0].hit = 1'b1;
    pf_lookup_attr[0].region = REGION_IDX_W'(region);
    pf_lookup_attr[0].encrypted = pf_region_cfg[region].encrypted;
    pf_lookup_attr[0].key_slot = pf_region_cfg[region].key_slot;
    @(negedge clk);
    pf_lookup = '0;
    repeat (wait_cycles) @(negedge clk);
  endtask

  task automatic pf_expect(string what, line_addr_t expected[$]);
    if (pf_offered != expected) begin
      errors++;
      $error("prefetch %s: offered %p, expected %p", what, pf_offered, expected);
    end
  endtask

  task automatic test_prefetch();
    line_addr_t none[$];
    pf_setup();
    @(negedge clk);

    // L+1 then L+2, each once
    pf_look(32'h0800_0100, 0);
    pf_expect("in a region", '{line_at(32'h0800_0120), line_at(32'h0800_0140)});
    pf_look(32'h0800_0110, 0);
    pf_expect("same line again", none);

    // region ends: the last line of region 0, then the line before it
    pf_look(32'h0800_1FE0, 0);
    pf_expect("at the region end", none);
    pf_look(32'h0800_1FC0, 0);
    pf_expect("one line before the region end", '{line_at(32'h0800_1FE0)});

    // encrypted region: nothing while its slot is empty, then L+1 and L+2 with its attributes
    pf_key_loaded = 2'b01;
    pf_look(32'h0800_2000, 1);
    pf_expect("empty key slot", none);
    pf_key_loaded = 2'b11;
    repeat (4) @(negedge clk);
    pf_expect("slot loaded", '{line_at(32'h0800_2020), line_at(32'h0800_2040)});
    pf_look(32'h0800_2100, 1);
    pf_expect("encrypted region", '{line_at(32'h0800_2120), line_at(32'h0800_2140)});

    // the lines before the TCM are offered, the TCM itself never
    pf_look(32'h0800_3FC0, 2);
    pf_expect("before the TCM", '{line_at(32'h0800_3FE0)});

    // nothing while disabled or out of run; out of run L is forgotten, and the next lookup of the
    // same line offers again
    pf_enable = 1'b0;
    pf_look(32'h0800_0400, 0);
    pf_expect("disabled", none);
    pf_enable = 1'b1;
    repeat (4) @(negedge clk);
    pf_expect("enabled again", '{line_at(32'h0800_0420), line_at(32'h0800_0440)});
    pf_run = 1'b0;
    pf_look(32'h0800_0600, 0);
    pf_expect("not in run", none);
    pf_run = 1'b1;
    repeat (4) @(negedge clk);
    pf_expect("in run again", none);
    pf_look(32'h0800_0600, 0);
    pf_expect("looked up in run again", '{line_at(32'h0800_0620), line_at(32'h0800_0640)});

    // park correction: stopped until the wake releases the park, and L is forgotten
    pf_park = 1'b1;
    @(negedge clk);
    pf_park = 1'b0;
    pf_parked = 1'b1;
    pf_look(32'h0800_0800, 0, 10);
    pf_expect("parked", none);
    pf_wake = 1'b1;
    @(negedge clk);
    pf_wake = 1'b0;
    pf_parked = 1'b0;
    repeat (4) @(negedge clk);
    pf_expect("after the wake", none);
    pf_look(32'h0800_0810, 0);
    pf_expect("looked up after the wake", '{line_at(32'h0800_0820), line_at(32'h0800_0840)});

    // park correction, then a redirect instead of a wake
    pf_park = 1'b1;
    @(negedge clk);
    pf_park = 1'b0;
    pf_parked = 1'b1;
    pf_look(32'h0800_0A00, 0);
    pf_expect("parked again", none);
    pf_flush = 1'b1;
    pf_parked = 1'b0;
    @(negedge clk);
    pf_flush = 1'b0;
    repeat (4) @(negedge clk);
    pf_expect("after the redirect", none);
    pf_look(32'h0800_0A00, 0);
    pf_expect("looked up after the redirect", '{line_at(32'h0800_0A20), line_at(32'h0800_0A40)});

    // a park whose release comes from a latched wake: the front end leaves the park by itself
    pf_park = 1'b1;
    @(negedge clk);
    pf_park = 1'b0;
    pf_parked = 1'b1;
    @(negedge clk);
    pf_parked = 1'b0;
    pf_look(32'h0800_0C00, 0);
    pf_expect("after a latched wake", '{line_at(32'h0800_0C20), line_at(32'h0800_0C40)});
    packets_checked++;
  endtask

  // The last page of the address space as region 0 and page 0 as region 3. L+2 of the line before
  // the last one wraps to line 0, which is in another region and must not be offered.
  task automatic test_prefetch_top();
    line_addr_t none[$];
    pf_setup();
    pf_region_cfg[0].base   = 20'hFFFFF;
    pf_region_cfg[0].limit  = 20'hFFFFF;
    pf_region_cfg[3].enable = 1'b1;
    pf_region_cfg[3].base   = 20'h00000;
    pf_region_cfg[3].limit  = 20'h00000;
    @(negedge clk);

    pf_look(32'hFFFF_FF80, 0);
    pf_expect("three lines before the top", '{line_at(32'hFFFF_FFA0), line_at(32'hFFFF_FFC0)});
    pf_look(32'hFFFF_FFA0, 0);
    pf_expect("two lines before the top", '{line_at(32'hFFFF_FFC0), line_at(32'hFFFF_FFE0)});
    pf_look(32'hFFFF_FFC0, 0);
    pf_expect("one line before the top", '{line_at(32'hFFFF_FFE0)});
    pf_look(32'hFFFF_FFE0, 0);
    pf_expect("last line", none);

    // a two-packet lookup whose second packet wraps to line 0
    pf_offered.delete();
    pf_lookup = 2'b11;
    pf_lookup_pkt = 28'hFFF_FFFF;
    pf_lookup_attr = '0;
    pf_lookup_attr[0].hit = 1'b1;
    pf_lookup_attr[1].hit = 1'b1;
    pf_lookup_attr[1].region = REGION_IDX_W'(3);
    @(negedge clk);
    pf_lookup = '0;
    repeat (8) @(negedge clk);
    pf_expect("second packet in line 0", '{line_at(32'h0000_0020), line_at(32'h0000_0040)});

    // back to the line before the top from line 0
    pf_look(32'hFFFF_FFC0, 0);
    pf_expect("one line before the top again", '{line_at(32'hFFFF_FFE0)});
    packets_checked++;
  endtask

  // ---------------------------------------------------------------------------------------------
  // prefetch stops and prefetch reads queued behind a complete line

  // offer a line until the cache takes it
  task automatic offer(line_addr_t line, logic encrypted = 1'b0);
    logic taken;
    pf_valid     = 1'b1;
    pf           = '0;
    pf.line      = line;
    pf.encrypted = encrypted;
    pf.key_slot  = encrypted;
    taken        = 1'b0;
    for (int wait_cycles = 0; (wait_cycles < 50) && !taken; wait_cycles++) begin
      @(posedge clk);
      taken = pf_done;
      @(negedge clk);
    end
    pf_valid = 1'b0;
    if (!taken) begin
      errors++;
      $error("cycle %0d: prefetch of line %h not taken", cycle, line);
    end
  endtask

  task automatic expect_shown(int id, logic shown, string what);
    #1;
    if (req_valid[id] !== shown) begin
      errors++;
      $error("cycle %0d: %s: request on ID %0d is %b, expected %b", cycle, what, id, req_valid[id],
             shown);
    end
  endtask

  // the port takes a held prefetch request, and the hold ends with the handshake
  task automatic issue_held(int id);
    issue_percent = 100;
    @(negedge clk);
    #1;
    while (reads[id].state != READ_ISSUED) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    req_held[id] = 1'b0;
    issue_percent = 0;
  endtask

  task automatic test_prefetch_stop();
    line_addr_t line;

    // park: an allocated read that was never presented is dropped and never issued
    issue_percent = 0;
    line = pool_line(40, 0);
    offer(line);
    idle(2);
    expect_shown(2, 1'b1, "before the park");
    pf_stop = 1'b1;
    @(negedge clk);
    expect_shown(2, 1'b0, "first stopped cycle");
    idle(4);
    pf_stop = 1'b0;
    issue_percent = 100;
    idle(20);
    expect_reads(line, 0, "dropped on a park");
    offer(line);
    wait_quiet();
    expect_reads(line, 1, "offered again after the park");

    // park: a presented read held by ARREADY stays until its handshake, in the stop
    issue_percent = 0;
    line = pool_line(41, 0);
    offer(line);
    idle(1);
    req_held[2] = 1'b1;
    pf_stop = 1'b1;
    repeat (5) begin
      @(negedge clk);
      expect_shown(2, 1'b1, "held through the park");
    end
    // The handshake comes while the request is held, and the hold ends with it.
    issue_held(2);
    idle(4);
    pf_stop = 1'b0;
    issue_percent = 100;
    wait_quiet();
    expect_reads(line, 1, "held read issued in the park");

    // Q-Channel: a read no lookup joined is dropped, a joined one waits for run
    issue_percent = 0;
    line = pool_line(42, 0);
    offer(line);
    idle(2);
    run = 1'b0;
    @(negedge clk);
    expect_shown(2, 1'b0, "Q-Channel stop");
    if (demand_waiting) begin
      errors++;
      $error("cycle %0d: a dropped prefetch raises demand_waiting", cycle);
    end
    run = 1'b1;
    line = pool_line(43, 0);
    offer(line);
    do_lookup({line, 1'b0}, 1'b1);
    run = 1'b0;
    idle(4);
    expect_shown(2, 1'b1, "joined prefetch in the Q-Channel stop");
    if (!demand_waiting) begin
      errors++;
      $error("cycle %0d: a joined prefetch does not raise demand_waiting", cycle);
    end
    issue_percent = 100;
    idle(4);
    if (reads[2].state != READ_REQUESTED) begin
      errors++;
      $error("cycle %0d: joined prefetch issued before run", cycle);
    end
    run = 1'b1;
    wait_quiet();
    expect_reads(pool_line(42, 0), 0, "dropped on a Q-Channel request");
    expect_reads(line, 1, "joined prefetch after run");

    // Q-Channel: a restart drops the packets that joined a prefetch read, before the request and
    // while stopped, so the read is dropped and nothing waits for it
    issue_percent = 0;
    line = pool_line(45, 0);
    offer(line);
    do_lookup({line, 1'b0}, 1'b1);
    restart = 1'b1;
    @(negedge clk);
    restart = 1'b0;
    run = 1'b0;
    @(negedge clk);
    expect_shown(2, 1'b0, "Q-Channel stop after a restart");
    if (demand_waiting) begin
      errors++;
      $error("cycle %0d: a prefetch joined before a restart raises demand_waiting", cycle);
    end
    run = 1'b1;
    line = pool_line(46, 0);
    offer(line);
    do_lookup({line, 1'b0}, 1'b1);
    run = 1'b0;
    idle(3);
    if (!demand_waiting) begin
      errors++;
      $error("cycle %0d: a joined prefetch does not raise demand_waiting", cycle);
    end
    restart = 1'b1;
    @(negedge clk);
    restart = 1'b0;
    @(negedge clk);
    expect_shown(2, 1'b0, "restart while stopped");
    if (demand_waiting) begin
      errors++;
      $error("cycle %0d: demand_waiting stays high after a restart", cycle);
    end
    issue_percent = 100;
    run = 1'b1;
    wait_quiet();
    expect_reads(pool_line(45, 0), 0, "joined, restarted, then stopped");
    expect_reads(line, 0, "joined, stopped, then restarted");

    // zeroize: a killed read that was not presented never issues, and the packet waiting for it
    // gets the key fault
    issue_percent = 0;
    line = pool_line(44, 2);
    offer(line, 1'b1);
    do_lookup({line, 1'b1}, 1'b0, 2);
    idle(2);
    zeroize_slot(1);
    @(negedge clk);
    expect_shown(2, 1'b0, "after the zeroize");
    issue_percent = 100;
    wait_quiet();
    expect_reads(line, 0, "killed before it was presented");
    issue_percent = 60;
  endtask

  // A latched wake releases a park in its first stopped cycle, and the successor is looked up in
  // that cycle while the stop drops the prefetch read not yet on AR. The lookup must miss and read
  // the line itself, because the dropped read never brings its beats.
  task automatic test_park_release();
    line_addr_t line;
    issue_percent = 0;
    line = pool_line(47, 0);
    offer(line);
    idle(2);
    expect_shown(2, 1'b1, "before the park");
    pf_stop = 1'b1;
    do_lookup({line, 1'b0}, 1'b1);
    pf_stop = 1'b0;
    issue_percent = 100;
    wait_quiet();
    expect_reads(line, 1, "looked up in the first stopped cycle");
    do_lookup({line, 1'b0}, 1'b1);
    wait_quiet();
    expect_reads(line, 1, "installed by the demand read");
  endtask

  // The same release with the prefetch read still held on AR from before the stop. The read stays,
  // and the lookup of its line joins it.
  task automatic test_park_release_held();
    line_addr_t line;
    issue_percent = 0;
    line = pool_line(48, 0);
    offer(line);
    idle(1);
    req_held[2] = 1'b1;
    pf_stop = 1'b1;
    do_lookup({line, 1'b0}, 1'b1);
    idle(2);
    #1;
    issue_held(2);
    idle(2);
    pf_stop = 1'b0;
    issue_percent = 100;
    wait_quiet();
    expect_reads(line, 1, "held read joined in the first stopped cycle");
  endtask

  // Two complete prefetched lines wait for the line writer, which the fetch keeps busy. A third
  // prefetch still gets an ID, its beats wait in the port, and lookups of the old line and of the
  // new one both get their own bytes.
  logic blocker_on;
  pkt_addr_t blocker_pkt;
  int blocker_region;

  task automatic blocker();
    while (blocker_on) begin
      lookup          = 2'b11;
      lookup_pkt      = blocker_pkt;
      lookup_attr[0]  = plain_attr(blocker_region);
      lookup_attr[1]  = plain_attr(blocker_region);
      lookup_entry    = '0;
      @(negedge clk);
    end
    lookup = '0;
  endtask

  // Two prefetched lines fill IDs 2 and 3 and wait while the blocker keeps the line writer busy.
  task automatic prefetch_two_held(line_addr_t first, line_addr_t second);
    blocker_on = 1'b1;
    blocker_pkt = {pool_line(70, 0), 1'b0};
    blocker_region = -1;
    fork
      blocker();
    join_none
    offer(first);
    offer(second);
    while ((reads[2].state != READ_IDLE) || (reads[3].state != READ_IDLE)) @(negedge clk);
    idle(3);
    if (u_dut.u_fill.fb_busy_r[3:2] != 2'b11) begin
      errors++;
      $error("cycle %0d: prefetched lines not held by the busy writer", cycle);
    end
  endtask

  task automatic test_prefetch_next();
    line_addr_t first;
    line_addr_t second;
    line_addr_t third;
    int         held_cycles;
    first  = pool_line(60, 0);
    second = pool_line(61, 0);
    third  = pool_line(62, 0);
    issue_percent = 100;
    prefetch_two_held(first, second);
    offer(third);
    held_cycles = 0;
    repeat (12) begin
      @(negedge clk);
      if (beat_hold != '0) held_cycles++;
    end
    if (held_cycles == 0) begin
      errors++;
      $error("cycle %0d: no beat was held for the queued read", cycle);
    end

    // the old line and the queued one, while the queued read's beats are held
    blocker_pkt = {first, 1'b0};
    blocker_region = 0;
    @(negedge clk);
    blocker_pkt = {third, 1'b0};
    @(negedge clk);
    blocker_pkt = {pool_line(70, 0), 1'b0};
    blocker_region = -1;
    idle(4);
    blocker_on = 1'b0;
    wait_quiet();
    expect_reads(first, 1, "first prefetch");
    expect_reads(second, 1, "second prefetch");
    expect_reads(third, 1, "prefetch queued behind a line");

    // all three installed: hits, no new read
    do_lookup({first, 1'b0}, 1'b1);
    do_lookup({second, 1'b0}, 1'b1);
    do_lookup({third, 1'b0}, 1'b1);
    wait_quiet();
    expect_reads(third, 1, "queued prefetch installed");
  endtask

  // An invalidate covers the queued read after it has issued. INV_BUSY holds while its beats wait
  // in the port and drops once the read has moved into its buffer and taken its last beat.
  task automatic test_inv_next(logic all, int tag);
    line_addr_t first;
    line_addr_t second;
    line_addr_t third;
    logic       issued;
    first  = pool_line(60, tag);
    second = pool_line(61, tag);
    third  = pool_line(62, tag);
    issue_percent = 100;
    latency_min = 30;
    latency_max = 30;
    prefetch_two_held(first, second);
    offer(third);
    idle(4);
    issued = 1'b0;
    for (int id = 2; id < XREADS; id++) begin
      if ((reads[id].state == READ_ISSUED) && (reads[id].read.line == third) &&
          u_dut.u_fill.nx_valid_r[id]) begin
        issued = 1'b1;
      end
    end
    if (!issued) begin
      errors++;
      $error("cycle %0d: line %h not issued as a queued read", cycle, third);
    end

    invalidate(all, third);
    #1;
    if (!inv_busy) begin
      errors++;
      $error("cycle %0d: INV_BUSY low while the covered queued read is on the bus", cycle);
    end

    // the line ahead installs, the read moves and completes
    blocker_on = 1'b0;
    wait_quiet();
    idle(50);
    #1;
    if (inv_busy) begin
      errors++;
      $error("cycle %0d: INV_BUSY still set after the covered read completed", cycle);
    end
    expect_reads(third, 1, "covered queued prefetch");

    // never installed, so a lookup reads it again
    do_lookup({third, 1'b0}, 1'b1);
    wait_quiet();
    expect_reads(third, 2, "lookup after the invalidate");
  endtask

  // ---------------------------------------------------------------------------------------------
  // ECC: data macros through the backdoor, broadcasts, and the correction and scrub ports

  localparam int ROW_BITS = $bits(ecc_row_t);

  function automatic ecc_row_t expected_row(line_addr_t line, int half);
    ecc_row_t row;
    row.data  = {mem_beat(line, 2 * half + 1), mem_beat(line, 2 * half)};
    row.check = ecc_encode_row(row.data);
    return row;
  endfunction

  function automatic ecc_row_t macro_row(int way, int half, int set);
    case ({way[0], half[0]})
      2'b00: return u_dut.u_writer.g_way_ram[0].g_half_ram[0].u_data.g_model.mem[set];
      2'b01: return u_dut.u_writer.g_way_ram[0].g_half_ram[1].u_data.g_model.mem[set];
      2'b10: return u_dut.u_writer.g_way_ram[1].g_half_ram[0].u_data.g_model.mem[set];
      default: return u_dut.u_writer.g_way_ram[1].g_half_ram[1].u_data.g_model.mem[set];
    endcase
  endfunction

  // The model forces a stuck bit on every read while writes still store.
  task automatic macro_stick(int way, int half, int set, int bit_index, logic stuck);
    ecc_row_t mask;
    ecc_row_t value;
    mask  = stuck ? ecc_row_t'(1) << bit_index : '0;
    value = ~macro_row(way, half, set) & mask;
    case ({way[0], half[0]})
      2'b00: begin
        u_dut.u_writer.g_way_ram[0].g_half_ram[0].u_data.g_model.stuck_mask[set]  = mask;
        u_dut.u_writer.g_way_ram[0].g_half_ram[0].u_data.g_model.stuck_value[set] = value;
      end
      2'b01: begin
        u_dut.u_writer.g_way_ram[0].g_half_ram[1].u_data.g_model.stuck_mask[set]  = mask;
        u_dut.u_writer.g_way_ram[0].g_half_ram[1].u_data.g_model.stuck_value[set] = value;
      end
      2'b10: begin
        u_dut.u_writer.g_way_ram[1].g_half_ram[0].u_data.g_model.stuck_mask[set]  = mask;
        u_dut.u_writer.g_way_ram[1].g_half_ram[0].u_data.g_model.stuck_value[set] = value;
      end
      default: begin
        u_dut.u_writer.g_way_ram[1].g_half_ram[1].u_data.g_model.stuck_mask[set]  = mask;
        u_dut.u_writer.g_way_ram[1].g_half_ram[1].u_data.g_model.stuck_value[set] = value;
      end
    endcase
  endtask

  function automatic ecc_loc_t cache_loc(int way, int half, int set);
    ecc_loc_t loc;
    loc       = '0;
    loc.cache = 1'b1;
    loc.unit  = way[0];
    loc.half  = half[0];
    loc.row   = ECC_ROW_W'(set);
    return loc;
  endfunction

  function automatic int set_of(line_addr_t line);
    return int'(line[IC_SET_W-1:0]);
  endfunction

  // A broadcast in this cycle that reaches the row: a write of the row or a clear of its line.
  function automatic logic row_touched(ecc_loc_t loc);
    if (clear_all) return 1'b1;
    for (int slot = 0; slot < 3; slot++) begin
      if (clear_valid[slot] && (clear_way[slot] == loc.unit) &&
          (clear_set[slot] == loc.row[IC_SET_W-1:0])) begin
        return 1'b1;
      end
    end
    return write_en[loc.unit][loc.half] && (write_set[loc.unit][loc.half] == loc.row[IC_SET_W-1:0]);
  endfunction

  // one lookup of a packet, and the way that L reports, -1 for anything but a hit
  task automatic probe(line_addr_t line, int half, output int way);
    do_lookup({line, 1'(half)}, 1'b0);
    way = l_macro[0] ? int'(l_way[0]) : -1;
  endtask

  task automatic expect_way(line_addr_t line, int way, string what);
    int seen;
    probe(line, 0, seen);
    if (seen != way) begin
      errors++;
      $error("cycle %0d: %s: line %h found in way %0d, expected %0d", cycle, what, line, seen, way);
    end
    wait_quiet();
  endtask

  task automatic ecc_invalidate(int port, int way, int set);
    if (port == 0) begin
      fetch_inv_valid = 1'b1;
      fetch_inv_way   = way[0];
      fetch_inv_set   = IC_SET_W'(set);
    end else begin
      scrub_inv_valid = 1'b1;
      scrub_inv_way   = way[0];
      scrub_inv_set   = IC_SET_W'(set);
    end
    @(posedge clk);
    if (!clear_valid[port+1] || (clear_way[port+1] != way[0]) ||
        (clear_set[port+1] != IC_SET_W'(set))) begin
      errors++;
      $error("cycle %0d: ECC invalidate on port %0d not broadcast in clear slot %0d", cycle, port,
             port + 1);
    end
    @(negedge clk);
    fetch_inv_valid = 1'b0;
    scrub_inv_valid = 1'b0;
  endtask

  // fills encode each beat, and hits carry the check bits of their own words
  task automatic test_ecc_fill();
    line_addr_t lines[4];
    int         way;
    int         other;
    lines[0] = pool_line(80, 0);
    lines[1] = pool_line(80, 1);
    lines[2] = pool_line(81, 0);
    lines[3] = pool_line(81, 1);
    for (int index = 0; index < 4; index++) fill(lines[index]);
    for (int index = 0; index < 4; index++) begin
      probe(lines[index], index % 2, way);
      wait_quiet();
      if (way < 0) begin
        errors++;
        $error("ecc fill: line %h not a hit", lines[index]);
        continue;
      end
      for (int half = 0; half < 2; half++) begin
        if (macro_row(way, half, set_of(lines[index])) != expected_row(lines[index], half)) begin
          errors++;
          $error("ecc fill: line %h half %0d holds %h, expected %h", lines[index], half,
                 macro_row(way, half, set_of(lines[index])), expected_row(lines[index], half));
        end
      end
    end

    // a block across two lines hits in both, each lane with its own way and check bits
    probe(lines[0], 0, way);
    probe(lines[1], 0, other);
    do_lookup({lines[0], 1'b1}, 1'b1);
    if ((l_macro != 2'b11) || (l_way[0] != way[0])) begin
      errors++;
      $error("ecc fill: block across lines not two hits (macro %b, way %0d)", l_macro, l_way[0]);
    end
    if ((l_check[0] != expected_row(lines[0], 1).check) ||
        (l_check[1] != expected_row(lines[2], 0).check)) begin
      errors++;
      $error("ecc fill: L check bits %h %h", l_check[0], l_check[1]);
    end
    wait_quiet();

    // words from a line buffer or a faulted lane have no check bits
    do_lookup({pool_line(82, 0), 1'b0}, 1'b1);
    if (l_macro != 2'b00) begin
      errors++;
      $error("ecc fill: a miss is marked as a macro read (%b)", l_macro);
    end
    wait_quiet();
    do_lookup({lines[0], 1'b0}, 1'b1, -1);
    if (l_macro != 2'b00) begin
      errors++;
      $error("ecc fill: a region fault is marked as a macro read (%b)", l_macro);
    end
    wait_quiet();
  endtask

  // An ECC invalidate clears the line at the end of its cycle, on either port, and the line is
  // read again on its next lookup.
  task automatic test_ecc_inv();
    line_addr_t line;
    int         way;
    line = pool_line(84, 0);
    for (int port = 0; port < 2; port++) begin
      fill(line);
      probe(line, 0, way);
      wait_quiet();
      expect_reads(line, 2 * port + 1, "ecc invalidate, filled");

      // a lookup in the cycle of the invalidate still hits, the next one misses
      lookup         = 2'b01;
      lookup_pkt     = {line, 1'b1};
      lookup_attr[0] = plain_attr(0);
      lookup_entry   = '0;
      ecc_invalidate(port, way, 84);
      @(posedge clk);
      if (l_macro[0] !== 1'b1) begin
        errors++;
        $error("ecc invalidate: lookup in the cycle of the invalidate missed");
      end
      @(negedge clk);
      lookup = '0;
      @(posedge clk);
      if (l_macro[0] !== 1'b0) begin
        errors++;
        $error("ecc invalidate: lookup after the invalidate hit");
      end
      wait_quiet();
      expect_reads(line, 2 * port + 2, "ecc invalidate, read again");
      invalidate(1'b1, '0);
    end
  endtask

  // A locked line that ECC invalidates is refilled into its own way.
  task automatic test_ecc_pin();
    line_addr_t line_a;
    line_addr_t line_b;
    line_addr_t line_c;
    line_addr_t line_d;
    line_a = pool_line(88, 0);
    line_b = pool_line(88, 1);
    line_c = pool_line(89, 0);
    line_d = pool_line(90, 0);

    // way 0 locked: the line comes back into way 0 and the line in way 1 stays
    fill(line_a);
    fill(line_b);
    expect_way(line_a, 0, "pin setup");
    expect_way(line_b, 1, "pin setup");
    lock = 2'b01;
    ecc_invalidate(0, 0, 88);
    fill(line_a);
    expect_way(line_a, 0, "fetch pin, way 0 locked");
    expect_way(line_b, 1, "fetch pin, other way kept");
    expect_reads(line_a, 2, "fetch pin");
    expect_reads(line_b, 1, "fetch pin");

    // both ways locked, from the scrubber's port: refilled although no way takes new lines
    lock = 2'b11;
    ecc_invalidate(1, 1, 88);
    fill(line_b);
    expect_way(line_b, 1, "scrub pin, both ways locked");
    fill(line_b);
    expect_reads(line_b, 2, "scrub pin, installed once");

    // without the pin the locked way stays empty: a software invalidate ends it
    lock = 2'b01;
    ecc_invalidate(0, 0, 88);
    invalidate(1'b0, line_a);
    fill(line_a);
    expect_way(line_a, 1, "pin ended by an invalidate of the line");
    expect_reads(line_a, 3, "pin ended by an invalidate of the line");

    // an unlock ends the pin
    invalidate(1'b1, '0);
    lock = 2'b00;
    fill(line_a);
    fill(line_b);
    lock = 2'b01;
    ecc_invalidate(0, 0, 88);
    lock = 2'b00;
    @(negedge clk);
    lock = 2'b01;
    fill(line_a);
    expect_way(line_a, 1, "pin ended by an unlock");

    // no pin in the cycle a register invalidate of another line acts
    invalidate(1'b1, '0);
    lock = 2'b00;
    fill(line_a);
    fill(line_b);
    lock = 2'b01;
    inv_valid    = 1'b1;
    inv.inv_all  = 1'b0;
    inv.inv_line = 1'b1;
    inv.line     = pool_line(95, 0);
    @(negedge clk);
    inv_valid = 1'b0;
    ecc_invalidate(0, 0, 88);
    fill(line_a);
    expect_way(line_a, 1, "no pin beside a register invalidate");

    // two pins in one cycle, one from each port, then a third that takes the older one's place
    invalidate(1'b1, '0);
    lock = 2'b00;
    fill(line_a);
    fill(line_c);
    fill(line_d);
    fill(pool_line(89, 1));
    fill(pool_line(90, 1));
    lock = 2'b01;
    fetch_inv_valid = 1'b1;
    fetch_inv_way   = 1'b0;
    fetch_inv_set   = 7'd88;
    scrub_inv_valid = 1'b1;
    scrub_inv_way   = 1'b0;
    scrub_inv_set   = 7'd89;
    @(negedge clk);
    fetch_inv_valid = 1'b0;
    scrub_inv_valid = 1'b0;
    ecc_invalidate(0, 0, 90);
    fill(line_a);
    fill(line_c);
    fill(line_d);
    expect_way(line_a, 1, "pin replaced by a third one");
    expect_way(line_c, 0, "second pin kept");
    expect_way(line_d, 0, "third pin");
    lock = 2'b00;
    invalidate(1'b1, '0);
  endtask

  // Correction write-backs and scrub accesses take a macro only when the fetch and the line writer
  // leave it free, and only the scrubber's writes are broadcast.
  logic [1:0] stream_halves;
  logic       stream_on;
  line_addr_t stream_line;

  // lookups that read the given halves in every cycle
  task automatic stream();
    while (stream_on) begin
      lookup          = stream_halves == 2'b11 ? 2'b11 : 2'b01;
      lookup_pkt      = {stream_line, stream_halves == 2'b10};
      lookup_attr[0]  = plain_attr(-1);
      lookup_attr[1]  = plain_attr(-1);
      lookup_entry    = '0;
      @(negedge clk);
    end
    lookup = '0;
  endtask

  task automatic expect_grants(logic cbuf_expected, logic scrub_expected, string what);
    @(posedge clk);
    if ((cbuf_wb_grant !== cbuf_expected) || (scrub_grant !== scrub_expected)) begin
      errors++;
      $error("cycle %0d: %s: grants %b %b, expected %b %b", cycle, what, cbuf_wb_grant,
             scrub_grant, cbuf_expected, scrub_expected);
    end
  endtask

  task automatic test_ecc_grant();
    line_addr_t line;
    line_addr_t fill_line;
    int         way;
    int         fill_way;
    ecc_row_t   row;
    line = pool_line(92, 0);
    stream_line = pool_line(70, 0);
    fill(line);
    probe(line, 0, way);
    wait_quiet();

    // a planted check-bit error shows in L as check bits that do not match the data
    planted = 1'b1;
    macro_stick(way, 0, 92, PACKET_BITS + 3, 1'b1);
    probe(line, 0, way);
    if (l_check[0] == ecc_encode_row(l_data[0])) begin
      errors++;
      $error("ecc grant: planted error not seen in L");
    end
    wait_quiet();

    // the fetch reads half 0 in every cycle, so the write-back to half 0 waits
    stream_halves = 2'b01;
    stream_on     = 1'b1;
    fork
      stream();
    join_none
    @(negedge clk);
    cbuf_wb_valid = 1'b1;
    cbuf_wb_loc   = cache_loc(way, 0, 92);
    cbuf_wb_row   = expected_row(line, 0);
    repeat (4) expect_grants(1'b0, 1'b0, "write-back behind the fetch of its half");
    // The stream takes a change at the negedge after it, so the cycles below are exact.
    @(negedge clk);
    #1;
    stream_halves = 2'b10;
    @(negedge clk);
    expect_grants(1'b1, 1'b0, "write-back beside the fetch of the other half");
    if (write_en != '0) begin
      errors++;
      $error("cycle %0d: a correction write-back is broadcast (%b)", cycle, write_en);
    end
    @(negedge clk);
    cbuf_wb_valid = 1'b0;
    #1;
    stream_on = 1'b0;
    @(negedge clk);
    if (macro_row(way, 0, 92) != expected_row(line, 0)) begin
      errors++;
      $error("ecc grant: row after the write-back %h", macro_row(way, 0, 92));
    end
    macro_stick(way, 0, 92, 0, 1'b0);
    planted = 1'b0;

    // scrub read: the raw row the cycle after the grant, blocked by a write-back to its macro and
    // granted beside one to another macro
    cbuf_wb_valid = 1'b1;
    cbuf_wb_loc   = cache_loc(way, 0, 92);
    scrub_valid   = 1'b1;
    scrub_write   = 1'b0;
    scrub_loc     = cache_loc(way, 0, 92);
    expect_grants(1'b1, 1'b0, "scrub read behind a write-back to its macro");
    @(negedge clk);
    cbuf_wb_loc = cache_loc(way, 1, 92);
    cbuf_wb_row = expected_row(line, 1);
    expect_grants(1'b1, 1'b1, "scrub read beside a write-back to another macro");
    @(negedge clk);
    cbuf_wb_valid = 1'b0;
    scrub_valid   = 1'b0;
    @(posedge clk);
    if (scrub_rdata != expected_row(line, 0)) begin
      errors++;
      $error("cycle %0d: scrub read data %h, expected %h", cycle, scrub_rdata,
             expected_row(line, 0));
    end

    // scrub write-back: a full row, broadcast with its set
    @(negedge clk);
    row = expected_row(line, 1);
    scrub_valid = 1'b1;
    scrub_write = 1'b1;
    scrub_loc   = cache_loc(way, 1, 92);
    scrub_row   = row;
    @(posedge clk);
    if (!scrub_grant || (write_en != (4'b0001 << (2 * way + 1))) || (write_set[way][1] != 7'd92)) begin
      errors++;
      $error("cycle %0d: scrub write-back grant %b, broadcast %b set %0d", cycle, scrub_grant,
             write_en, write_set[way][1]);
    end
    @(negedge clk);
    scrub_valid = 1'b0;
    scrub_write = 1'b0;

    // The line writer holds a line while the fetch reads both halves. In the first free cycle it
    // writes both halves, so a write-back to its way waits a cycle and one to the other way goes.
    fill_line = pool_line(93, 0);
    stream_halves = 2'b11;
    stream_on     = 1'b1;
    fork
      stream();
    join_none
    offer(fill_line);
    fill_way = -1;
    while (fill_way < 0) begin
      @(posedge clk);
      if (clear_valid[0]) begin
        fill_way = int'(clear_way[0]);
        if (clear_set[0] != 7'd93) begin
          errors++;
          $error("cycle %0d: victim broadcast for set %0d, expected 93", cycle, clear_set[0]);
        end
      end
    end
    idle(3);
    cbuf_wb_valid = 1'b1;
    cbuf_wb_loc   = cache_loc(fill_way, 0, 94);
    cbuf_wb_row   = '0;
    scrub_valid   = 1'b1;
    scrub_write   = 1'b0;
    scrub_loc     = cache_loc(1 - fill_way, 0, 93);
    expect_grants(1'b0, 1'b0, "maintenance behind the fetch");
    @(negedge clk);
    #1;
    stream_on = 1'b0;
    @(negedge clk);
    @(posedge clk);
    if (cbuf_wb_grant || !scrub_grant) begin
      errors++;
      $error("cycle %0d: against the line writer: grants %b %b, expected 0 1", cycle,
             cbuf_wb_grant, scrub_grant);
    end
    if ((write_en[fill_way] != 2'b11) || (write_en[1-fill_way] != 2'b00) ||
        (write_set[fill_way][0] != 7'd93) || (write_set[fill_way][1] != 7'd93)) begin
      errors++;
      $error("cycle %0d: line write broadcast %b sets %0d %0d", cycle, write_en,
             write_set[fill_way][0], write_set[fill_way][1]);
    end
    @(negedge clk);
    scrub_valid = 1'b0;
    expect_grants(1'b1, 1'b0, "write-back after the line writer");
    @(negedge clk);
    cbuf_wb_valid = 1'b0;
    wait_quiet();
    for (int half = 0; half < 2; half++) begin
      if (macro_row(fill_way, half, 93) != expected_row(fill_line, half)) begin
        errors++;
        $error("ecc grant: line written beside maintenance holds %h", macro_row(fill_way, half, 93));
      end
    end
    invalidate(1'b1, '0);
  endtask

  // Register writes and zeroizes are broadcast as a clear of every line.
  task automatic test_ecc_clear_all();
    inv_valid = 1'b1;
    inv.inv_all = 1'b0;
    inv.inv_line = 1'b1;
    inv.line = pool_line(95, 0);
    @(negedge clk);
    inv_valid = 1'b0;
    @(posedge clk);
    if (!clear_all) begin
      errors++;
      $error("cycle %0d: invalidate by line not broadcast", cycle);
    end
    @(negedge clk);
    zeroize[0] = 1'b1;
    @(negedge clk);
    zeroize[0] = 1'b0;
    @(posedge clk);
    if (!clear_all) begin
      errors++;
      $error("cycle %0d: zeroize not broadcast", cycle);
    end
    @(negedge clk);
  endtask

  // Random correction write-backs and scrub accesses beside the random traffic. The models act as
  // the real units do: a write-back entry is made from a hit in L unless a broadcast reached its
  // row since the lookup, and it is dropped when one does before its grant. A scrub read is
  // checked against the memory and written back unchanged under the same rule. A stale write-back
  // that the broadcasts let through shows up as wrong bytes in a later hit.
  int         ecc_inv_percent;
  logic       cb_valid;
  int         cb_wait;
  ecc_loc_t   cb_loc;
  ecc_row_t   cb_row;
  int         cb_done;
  int         cb_dropped;

  typedef enum {
    SCRUB_IDLE,
    SCRUB_QUERY,
    SCRUB_READ,
    SCRUB_DATA,
    SCRUB_WRITE
  } scrub_state_e;

  scrub_state_e sc_state;
  ecc_loc_t     sc_loc;
  line_addr_t   sc_line;
  logic         sc_stale;
  ecc_row_t     sc_row;
  int           sc_wait;
  int           sc_checked;
  int           sc_written;
  logic [1:0]   l_touched_r;
  logic [2:0]   clear_valid_r;
  logic [2:0]   clear_way_r;
  logic [2:0][IC_SET_W-1:0] clear_set_r;
  logic         clear_all_r;
  logic [1:0][1:0] write_en_r;
  logic [1:0][1:0][IC_SET_W-1:0] write_set_r;

  // the same rule for the broadcasts of the cycle before
  function automatic logic row_touched_before(ecc_loc_t loc);
    if (clear_all_r) return 1'b1;
    for (int slot = 0; slot < 3; slot++) begin
      if (clear_valid_r[slot] && (clear_way_r[slot] == loc.unit) &&
          (clear_set_r[slot] == loc.row[IC_SET_W-1:0])) begin
        return 1'b1;
      end
    end
    return write_en_r[loc.unit][loc.half] &&
        (write_set_r[loc.unit][loc.half] == loc.row[IC_SET_W-1:0]);
  endfunction

  always @(posedge clk) begin
    if (!rst_n || !ecc_traffic) begin
      cb_valid = 1'b0;
      cb_wait  = 0;
      sc_wait  = 0;
      sc_state = SCRUB_IDLE;
    end else begin
      // correction write-back, presented after a wait that lets broadcasts meet it
      if (cb_wait != 0) cb_wait--;
      if (sc_wait != 0) sc_wait--;
      if (cb_valid && cbuf_wb_valid && cbuf_wb_grant) begin
        cb_valid = 1'b0;
        cb_done++;
      end else if (cb_valid && row_touched(cb_loc)) begin
        cb_valid = 1'b0;
        cb_dropped++;
      end
      if (!cb_valid && ($urandom_range(3) == 0)) begin
        for (int lane = 0; lane < 2; lane++) begin
          ecc_loc_t loc;
          loc = cache_loc(l_way[lane], in_l[lane].pkt[0], set_of(in_l[lane].pkt[PKT_W-1:1]));
          // The lookup was in A in the cycle before, so a broadcast then makes it stale too.
          if (!cb_valid && in_l_valid[lane] && l_macro[lane] && !row_touched(loc) &&
              !row_touched_before(loc)) begin
            cb_valid = 1'b1;
            cb_wait  = $urandom_range(24);
            cb_loc   = loc;
            cb_row   = expected_row(in_l[lane].pkt[PKT_W-1:1], in_l[lane].pkt[0]);
          end
        end
      end

      // scrubber
      case (sc_state)
        SCRUB_IDLE: begin
          if ($urandom_range(3) == 0) begin
            sc_loc   = cache_loc($urandom_range(1), $urandom_range(1), $urandom_range(POOL_SETS - 1));
            sc_state = SCRUB_QUERY;
          end
        end
        SCRUB_QUERY: begin
          sc_stale = row_touched(sc_loc);
          sc_line  = scrub_line_addr[sc_loc.unit];
          if (sc_line[IC_SET_W-1:0] != sc_loc.row[IC_SET_W-1:0]) begin
            errors++;
            $error("cycle %0d: scrub query of set %0d answers line %h", cycle,
                   sc_loc.row[IC_SET_W-1:0], sc_line);
          end
          sc_state = scrub_line_valid[sc_loc.unit] ? SCRUB_READ : SCRUB_IDLE;
        end
        SCRUB_READ: begin
          if (scrub_valid && scrub_grant) sc_state = SCRUB_DATA;
          else if (row_touched(sc_loc)) sc_stale = 1'b1;
        end
        SCRUB_DATA: begin
          if (!sc_stale) begin
            sc_checked++;
            if (scrub_rdata != expected_row(sc_line, sc_loc.half)) begin
              errors++;
              $error("cycle %0d: scrub read of line %h half %0d gave %h, expected %h", cycle,
                     sc_line, sc_loc.half, scrub_rdata, expected_row(sc_line, sc_loc.half));
            end
          end
          sc_row   = scrub_rdata;
          sc_wait  = $urandom_range(24);
          sc_state = row_touched(sc_loc) ? SCRUB_IDLE : SCRUB_WRITE;
        end
        SCRUB_WRITE: begin
          if (scrub_valid && scrub_grant) begin
            sc_written++;
            sc_state = SCRUB_IDLE;
          end else if (row_touched(sc_loc)) begin
            sc_state = SCRUB_IDLE;
          end
        end
        default: sc_state = SCRUB_IDLE;
      endcase
    end

    clear_valid_r <= clear_valid;
    clear_way_r   <= clear_way;
    clear_set_r   <= clear_set;
    clear_all_r   <= clear_all;
    write_en_r    <= write_en;
    write_set_r   <= write_set;
  end

  // requests and ECC invalidates of valid lines, driven half a cycle after the edge
  always @(negedge clk) begin
    if (ecc_traffic) begin
      cbuf_wb_valid <= cb_valid && (cb_wait == 0);
      cbuf_wb_loc   <= cb_loc;
      cbuf_wb_row   <= cb_row;
      scrub_valid   <= (sc_state == SCRUB_READ) || ((sc_state == SCRUB_WRITE) && (sc_wait == 0));
      scrub_write   <= sc_state == SCRUB_WRITE;
      scrub_loc     <= sc_loc;
      scrub_row     <= sc_row;
      scrub_set     <= sc_loc.row[IC_SET_W-1:0];
      fetch_inv_valid <= 1'b0;
      scrub_inv_valid <= 1'b0;
      for (int port = 0; port < 2; port++) begin
        if ($urandom_range(999) < ecc_inv_percent) begin
          int set;
          int way;
          set = $urandom_range(POOL_SETS - 1);
          way = $urandom_range(1);
          if (u_dut.u_lookup.valid_r[set%2][set/2][way]) begin
            if (port == 0) begin
              fetch_inv_valid <= 1'b1;
              fetch_inv_way   <= way[0];
              fetch_inv_set   <= IC_SET_W'(set);
            end else begin
              scrub_inv_valid <= 1'b1;
              scrub_inv_way   <= way[0];
              scrub_inv_set   <= IC_SET_W'(set);
            end
          end
        end
      end
    end
  end

  // every valid line holds its memory bytes with matching check bits
  task automatic check_macros(string what);
    for (int set = 0; set < IC_SETS; set++) begin
      for (int way = 0; way < IC_WAYS; way++) begin
        if (u_dut.u_lookup.valid_r[set%2][set/2][way]) begin
          line_addr_t line;
          line = {u_dut.u_lookup.tag_r[set%2][set/2][way], IC_SET_W'(set)};
          for (int half = 0; half < 2; half++) begin
            if (macro_row(way, half, set) != expected_row(line, half)) begin
              errors++;
              $error("%s: line %h in way %0d half %0d holds %h, expected %h", what, line, way,
                     half, macro_row(way, half, set), expected_row(line, half));
            end
          end
        end
      end
    end
  endtask

  task automatic test_random_ecc(int cycles);
    cb_done         = 0;
    cb_dropped      = 0;
    sc_checked      = 0;
    sc_written      = 0;
    ecc_inv_percent = 5;
    ecc_traffic     = 1'b1;
    test_random(cycles);
    ecc_traffic = 1'b0;
    @(negedge clk);
    cbuf_wb_valid   = 1'b0;
    scrub_valid     = 1'b0;
    fetch_inv_valid = 1'b0;
    scrub_inv_valid = 1'b0;
    wait_quiet();
    check_macros("random ecc");
    $display("%0d write-backs, %0d dropped, %0d scrub reads checked, %0d scrub write-backs",
             cb_done, cb_dropped, sc_checked, sc_written);
    if ((cb_done == 0) || (cb_dropped == 0) || (sc_checked == 0) || (sc_written == 0)) begin
      errors++;
      $error("random ecc: some maintenance traffic never happened");
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // test sequence

  initial begin
    errors = 0;
    packets_checked = 0;
    macro_hits = 0;
    hits_seen = 0;
    deferred_seen = 0;
    latency_min = 2;
    latency_max = 12;
    issue_percent = 60;
    region_cfg = '0;
    for (int region = 0; region < REGIONS; region++) begin
      region_cfg[region].enable = 1'b1;
      region_cfg[region].nonce  = 32'h1000_0000 + 32'(region);
    end
    region_cfg[2].encrypted = 1'b1;
    region_cfg[2].key_slot  = 1'b1;
    region_cfg[3].encrypted = 1'b1;
    region_cfg[3].key_slot  = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "directed";
    start_reset();

    case (test_name)
      "directed": begin
        test_basic();
        test_two_lines();
        test_same_cycle_prefetch();
        test_two_fills();
        test_lock();
        test_invalidate();
        test_bus_error();
        test_faults();
        test_quiesce();
      end
      "victim": begin
        for (int offset = 0; offset < 8; offset++) begin
          start_reset();
          test_victim_write(offset);
        end
      end
      "zeroize": test_zeroize();
      "zeroize_shown": begin
        for (int gap = 0; gap < 3; gap++) begin
          start_reset();
          test_zeroize_shown(gap);
        end
        start_reset();
        test_zeroize_alloc();
        start_reset();
        test_zeroize_held();
      end
      "defer": test_defer();
      "prefetch": test_prefetch();
      "prefetch_top": test_prefetch_top();
      "prefetch_stop": test_prefetch_stop();
      "park_release": test_park_release();
      "park_release_held": test_park_release_held();
      "prefetch_next": test_prefetch_next();
      "inv_next": begin
        test_inv_next(1'b0, 0);
        start_reset();
        test_inv_next(1'b1, 1);
      end
      "ecc_fill": test_ecc_fill();
      "ecc_inv": test_ecc_inv();
      "ecc_pin": test_ecc_pin();
      "ecc_grant": begin
        test_ecc_grant();
        test_ecc_clear_all();
      end
      "random_ecc": test_random_ecc(20000);
      "random": test_random(20000);
      "random_restart": test_random(20000, 3);
      "reset": begin
        // reset in mid-traffic, then a lookup in the first cycle after it
        repeat (5) begin
          fork
            test_random(300 + $urandom_range(300));
          join_none
          repeat ($urandom_range(250, 50)) @(negedge clk);
          disable fork;
          start_reset();
          test_basic();
        end
      end
      "reset_ecc": begin
        // reset in mid-traffic with maintenance, then a write-back and a lookup in the first
        // cycle after it
        repeat (5) begin
          fork
            begin
              ecc_inv_percent = 5;
              ecc_traffic = 1'b1;
              test_random(300 + $urandom_range(300));
            end
          join_none
          repeat ($urandom_range(250, 50)) @(negedge clk);
          disable fork;
          start_reset();
          cbuf_wb_valid = 1'b1;
          cbuf_wb_loc   = cache_loc(0, 0, 0);
          cbuf_wb_row   = '0;
          expect_grants(1'b1, 1'b0, "write-back in the first cycle after reset");
          @(negedge clk);
          cbuf_wb_valid = 1'b0;
          test_basic();
        end
      end
      default: begin
        errors++;
        $error("unknown test %s", test_name);
      end
    endcase

    idle(5);
    if (packets_checked == 0) begin
      errors++;
      $error("no packet checked");
    end
    $display("%0d packets checked, %0d complete in L, %0d from the macros, %0d deferred, %0d reads",
             packets_checked, hits_seen, macro_hits, deferred_seen, total_reads);
    if (errors == 0) $display("PASSED");
    else $display("FAILED with %0d errors", errors);
    $finish;
  end

endmodule
