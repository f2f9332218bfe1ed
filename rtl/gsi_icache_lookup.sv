// Instruction cache lookup and tag store
// The tags, valid bits, key slots and LRU bits are flops banked by set parity, so both lines of a
// block that crosses a line boundary are compared in A. Each lane faults, hits, joins a read of its
// line or misses, and a miss takes a free demand buffer or waits in the deferred entry of its lane
// until one frees. The prefetch line is checked against the same tags and reads, and the tag store
// also picks the victim for the line writer and takes its installs, the invalidates and zeroizes.
// A locked line that ECC invalidates is pinned, so its refill goes back into its own way.
module gsi_icache_lookup
  import gsi_pkg::*;
(
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    input  logic        [          1:0]               i_lookup,
    input  pkt_addr_t                                 i_lookup_pkt,
    input  pkt_addr_t                                 i_lookup_next,
    input  pkt_attr_t   [          1:0]               i_lookup_attr,
    input  parcel_idx_t [          1:0]               i_lookup_entry,
    input  logic        [          1:0]               i_lookup_drop,
    input  logic                                      i_restart,
    input  region_cfg_t [  REGIONS-1:0]               i_region_cfg,
    input  logic        [KEY_SLOTS-1:0]               i_key_loaded,
    output logic                                      o_lookup_ok,
    output logic        [          1:0]               o_defer_done,
    output xid_t        [          1:0]               o_defer_id,
    input  logic                                      i_pf_valid,
    input  xread_t                                    i_pf,
    output logic                                      o_pf_done,
    input  logic        [  IC_WAYS-1:0]               i_lock,
    input  logic                                      i_inv_valid,
    input  cache_inv_t                                i_inv,
    input  logic        [KEY_SLOTS-1:0]               i_zeroize,
    input  logic        [   XREADS-1:0]               i_fb_live,
    input  logic        [   XREADS-1:0]               i_fb_free,
    input  xread_t      [   XREADS-1:0]               i_fb_read,
    input  logic        [   XREADS-1:0]               i_nx_live,
    input  logic        [   XREADS-1:0]               i_nx_free,
    input  xread_t                                    i_nx_read          [XREADS],
    input  logic                                      i_wr_start,
    input  xid_t                                      i_wr_start_id,
    input  logic        [ IC_SET_W-1:0]               i_wr_start_set,
    input  logic                                      i_wr_install,
    input  line_addr_t                                i_wr_line,
    input  logic                                      i_wr_way,
    input  xid_t                                      i_wr_id,
    output logic                                      o_victim_ok,
    output logic                                      o_victim_way,
    output line_addr_t  [          1:0]               o_lane_line,
    output logic        [          1:0]               o_lane_hit,
    output logic        [          1:0]               o_lane_way,
    output logic        [          1:0]               o_lane_fault,
    output fault_e      [          1:0]               o_lane_fault_code,
    output logic        [          1:0]               o_lane_join,
    output xid_t        [          1:0]               o_lane_join_id,
    output logic        [          1:0]               o_lane_join_next,
    output xid_t        [          1:0]               o_lane_id,
    output logic        [          1:0]               o_lane_deferred,
    output logic        [          1:0]               o_lane_alloc,
    output xid_t        [          1:0]               o_lane_alloc_id,
    output xread_t      [   XREADS-1:0]               o_load_read,
    output logic        [          1:0]               o_defer_valid,
    output logic        [          1:0]               o_defer_grant,
    output logic        [          1:0]               o_defer_covered_now,
    output logic        [          1:0]               o_defer_killed_now,
    output logic                                      o_pf_alloc,
    output logic                                      o_pf_next,
    output xid_t                                      o_pf_id,
    input  logic        [          1:0]               i_ecc_inv_valid,
    input  logic        [          1:0]               i_ecc_inv_way,
    input  logic        [          1:0][IC_SET_W-1:0] i_ecc_inv_set,
    input  logic        [ IC_SET_W-1:0]               i_query_set,
    output logic        [  IC_WAYS-1:0]               o_query_valid,
    output line_addr_t  [  IC_WAYS-1:0]               o_query_line,
    output logic        [          2:0]               o_clear_valid,
    output logic        [          2:0]               o_clear_way,
    output logic        [          2:0][IC_SET_W-1:0] o_clear_set,
    output logic                                      o_clear_all
);

  localparam int unsigned ROWS = IC_SETS / 2;
  localparam int unsigned DEMAND = 2;
  localparam int unsigned PINS = 2;

  typedef logic [IC_TAG_W-1:0] tag_t;

  // tag store, banked by set parity
  tag_t       [        1:0][    ROWS-1:0][IC_WAYS-1:0] tag_r;
  logic       [        1:0][    ROWS-1:0][IC_WAYS-1:0] valid_r;
  logic       [        1:0][    ROWS-1:0][IC_WAYS-1:0] valid_nxt;
  logic       [        1:0][    ROWS-1:0][IC_WAYS-1:0] enc_r;
  logic       [        1:0][    ROWS-1:0][IC_WAYS-1:0] key_r;
  logic       [        1:0][    ROWS-1:0]              lru_r;
  logic       [        1:0][    ROWS-1:0]              lru_nxt;
  logic       [        1:0]                            lru_hit_r;
  logic       [        1:0][IC_SET_W-2:0]              lru_row_r;
  logic       [        1:0]                            lru_way_r;

  // lookup in A
  line_addr_t [        1:0]                            lane_line;
  line_addr_t [        1:0]                            bank_line;
  logic       [        1:0][ IC_WAYS-1:0]              bank_hit;
  logic       [        1:0]                            lane_hit;
  logic       [        1:0]                            lane_way;
  logic       [        1:0]                            lane_fault;
  fault_e     [        1:0]                            lane_fault_code;
  logic       [        1:0]                            lane_join;
  xid_t       [        1:0]                            lane_join_id;
  logic       [        1:0]                            lane_join_next;
  logic       [        1:0]                            lane_miss;
  logic                                                same_line;
  logic       [        1:0]                            lane_new;
  logic       [        1:0]                            lane_alloc;
  xid_t       [        1:0]                            lane_alloc_id;
  logic       [        1:0]                            lane_defer;
  logic       [        1:0]                            lane_deferred;
  xid_t       [        1:0]                            lane_id;
  xread_t     [        1:0]                            lane_read;
  xread_t     [ XREADS-1:0]                            load_read;

  // deferred misses, entry n for lane n
  logic       [        1:0]                            defer_valid_r;
  logic       [        1:0]                            defer_valid_nxt;
  xread_t     [        1:0]                            defer_read_r;
  logic       [        1:0]                            defer_covered_r;
  logic       [        1:0]                            defer_covered_nxt;
  logic       [        1:0]                            defer_killed_r;
  logic       [        1:0]                            defer_killed_nxt;
  logic       [        1:0]                            defer_covered_now;
  logic       [        1:0]                            defer_killed_now;
  logic       [        1:0]                            defer_grant;
  logic       [        1:0]                            defer_alloc;
  xid_t       [        1:0]                            defer_alloc_id;

  // prefetch request
  logic       [IC_WAYS-1:0]                            pf_hit;
  logic                                                pf_present;
  logic                                                pf_drop;
  logic                                                pf_alloc;
  logic                                                pf_next;
  xid_t                                                pf_id;

  // victim and invalidate
  logic                                                victim_ok;
  logic                                                victim_way;
  line_addr_t                                          inv_line;
  logic       [IC_WAYS-1:0]                            inv_hit;

  // ECC invalidates, port 0 from the fetch and port 1 from the scrubber, and the pins
  logic       [        1:0]                            ecc_was_valid;
  line_addr_t [        1:0]                            ecc_line;
  logic       [        1:0]                            ecc_pin;
  logic       [   PINS-1:0]                            pin_valid_r;
  logic       [   PINS-1:0]                            pin_valid_nxt;
  line_addr_t [   PINS-1:0]                            pin_line_r;
  line_addr_t [   PINS-1:0]                            pin_line_nxt;
  logic       [   PINS-1:0]                            pin_way_r;
  logic       [   PINS-1:0]                            pin_way_nxt;
  logic                                                pin_old_r;
  logic                                                pin_old_nxt;
  logic       [   PINS-1:0]                            pin_load;
  logic       [        1:0]                            pin_slot;
  logic       [ XREADS-1:0][    PINS-1:0]              pin_match_r;
  logic       [   PINS-1:0]                            pin_start;

  // lookup lines: lane 1 is the packet after lane 0, which the queue already holds
  assign lane_line[0] = i_lookup_pkt[PKT_W-1:1];
  assign lane_line[1] = i_lookup_next[PKT_W-1:1];
  assign same_line    = !i_lookup_pkt[0];

  // lane 1's half is always the other one
  logic unused_next_half;
  assign unused_next_half = i_lookup_next[0];

  // demand IDs never queue a read
  logic unused_demand_next;
  assign unused_demand_next = ^i_nx_free[DEMAND-1:0];

  // Each bank sees exactly one of the two lines, the one whose set has its parity.
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank_lookup
    assign bank_line[bank] = (lane_line[0][0] == 1'(bank)) ? lane_line[0] : lane_line[1];
    logic [IC_SET_W-2:0] row;
    tag_t                tag;
    assign row = bank_line[bank][IC_SET_W-1:1];
    assign tag = bank_line[bank][LINE_ADDR_W-1:IC_SET_W];
    for (genvar way = 0; way < IC_WAYS; way++) begin : g_way
      assign bank_hit[bank][way] = valid_r[bank][row][way] && (tag_r[bank][row][way] == tag);
    end
  end

  // lane outcome: fault, hit, join a read of the line, or miss
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      lane_hit[lane] = |bank_hit[lane_line[lane][0]];
      lane_way[lane] = bank_hit[lane_line[lane][0]][1];
      lane_fault[lane] = 1'b1;
      lane_fault_code[lane] = FAULT_REGION;
      if (i_lookup_attr[lane].hit) begin
        lane_fault_code[lane] = FAULT_KEY;
        lane_fault[lane] = i_lookup_attr[lane].encrypted &&
                           !i_key_loaded[i_lookup_attr[lane].key_slot];
      end
      lane_join[lane]      = 1'b0;
      lane_join_id[lane]   = '0;
      lane_join_next[lane] = 1'b0;
      for (int id = XREADS - 1; id >= 0; id--) begin
        if (i_fb_live[id] && (i_fb_read[id].line == lane_line[lane])) begin
          lane_join[lane]      = 1'b1;
          lane_join_id[lane]   = xid_t'(id);
          lane_join_next[lane] = 1'b0;
        end
        if (i_nx_live[id] && (i_nx_read[id].line == lane_line[lane])) begin
          lane_join[lane]      = 1'b1;
          lane_join_id[lane]   = xid_t'(id);
          lane_join_next[lane] = 1'b1;
        end
      end
      lane_miss[lane] = i_lookup[lane] && !lane_fault[lane] && !lane_hit[lane] && !lane_join[lane];
    end
  end

  // Demand allocation, one buffer per missing line. A line with no free buffer is deferred, unless
  // its packet is dropped anyway.
  assign lane_new[0] = lane_miss[0];
  assign lane_new[1] = lane_miss[1] && !(lane_miss[0] && same_line);

  always_comb begin
    lane_alloc    = 2'b00;
    lane_defer    = 2'b00;
    lane_alloc_id = '0;
    if (lane_new[0]) begin
      lane_alloc[0]    = i_fb_free[0] || i_fb_free[1];
      lane_alloc_id[0] = i_fb_free[0] ? xid_t'(0) : xid_t'(1);
      lane_defer[0]    = !lane_alloc[0] && !i_lookup_drop[0];
    end
    if (lane_new[1]) begin
      lane_alloc[1] = i_lookup[0] ? (i_fb_free[0] && i_fb_free[1]) : (i_fb_free[0] || i_fb_free[1]);
      lane_alloc_id[1] = (i_lookup[0] || !i_fb_free[0]) ? xid_t'(1) : xid_t'(0);
      lane_defer[1] = !lane_alloc[1] && !i_lookup_drop[1];
    end
  end

  // A free demand buffer loads the read of the lane it would serve before the lookup result is
  // known, which keeps the tag compare off its enables: the first free buffer serves lane 0 and
  // the second lane 1. Lane 1 therefore defers when lane 0 holds the only free one. Without a
  // lookup, the free buffers load the deferred entries in the same order.
  always_comb begin
    for (int id = 0; id < DEMAND; id++) begin
      logic first;
      first = (id == 0) || !i_fb_free[0];
      load_read[id] = i_lookup[0] && first ? lane_read[0] : lane_read[1];
      if (i_lookup == 2'b00) begin
        load_read[id] = (defer_valid_r[0] && first) ? defer_read_r[0] : defer_read_r[1];
      end
      load_read[id].id = xid_t'(id);
    end
    for (int id = DEMAND; id < XREADS; id++) begin
      load_read[id]      = i_pf;
      load_read[id].id   = xid_t'(id);
      load_read[id].beat = '0;
    end
  end

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      lane_id[lane] = lane_join[lane] ? lane_join_id[lane] :
                      lane_defer[lane] ? xid_t'(lane) : lane_alloc_id[lane];
      lane_read[lane].id = lane_alloc_id[lane];
      lane_read[lane].line = lane_line[lane];
      lane_read[lane].beat = (lane == 0) ? {i_lookup_pkt[0], i_lookup_entry[0][2]} :
                                           {!i_lookup_pkt[0], i_lookup_entry[1][2]};
      lane_read[lane].encrypted = i_lookup_attr[lane].encrypted;
      lane_read[lane].key_slot = i_lookup_attr[lane].key_slot;
      lane_read[lane].nonce = i_region_cfg[i_lookup_attr[lane].region].nonce;
    end
    lane_deferred = lane_defer;
    if (lane_miss[1] && lane_miss[0] && same_line) begin
      lane_id[1]       = lane_id[0];
      lane_deferred[1] = lane_defer[0];
    end
  end

  // Deferred entries take the first demand buffers that free. A redirect or a correction drops
  // them together with their packets.
  always_comb begin
    defer_alloc_id[0] = i_fb_free[0] ? xid_t'(0) : xid_t'(1);
    defer_alloc_id[1] = (defer_valid_r[0] || !i_fb_free[0]) ? xid_t'(1) : xid_t'(0);
    defer_grant[0] = defer_valid_r[0] && (i_fb_free[0] || i_fb_free[1]);
    defer_grant[1] = defer_valid_r[1] &&
        (defer_valid_r[0] ? (i_fb_free[0] && i_fb_free[1]) : (i_fb_free[0] || i_fb_free[1]));
    defer_alloc = defer_grant & {2{!i_restart}};
  end

  // A lookup only comes with both entries empty, so an entry that is granted a buffer never
  // reloads in that cycle. The grant side therefore takes the state without the lookup.
  always_comb begin
    defer_covered_now = defer_covered_r;
    defer_killed_now  = defer_killed_r;
    for (int entry = 0; entry < 2; entry++) begin
      if (i_inv_valid && (i_inv.inv_all ||
                          (i_inv.inv_line && (defer_read_r[entry].line == i_inv.line)))) begin
        defer_covered_now[entry] = 1'b1;
      end
      if (defer_read_r[entry].encrypted && i_zeroize[defer_read_r[entry].key_slot]) begin
        defer_killed_now[entry] = 1'b1;
      end
    end
  end

  always_comb begin
    defer_valid_nxt   = (defer_valid_r & ~defer_alloc) & {2{!i_restart}};
    defer_covered_nxt = defer_covered_now;
    defer_killed_nxt  = defer_killed_now;
    for (int entry = 0; entry < 2; entry++) begin
      if (lane_defer[entry]) begin
        defer_valid_nxt[entry]   = 1'b1;
        defer_covered_nxt[entry] = 1'b0;
        defer_killed_nxt[entry]  = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      defer_valid_r   <= '0;
      defer_covered_r <= '0;
      defer_killed_r  <= '0;
    end else begin
      defer_valid_r   <= defer_valid_nxt;
      defer_covered_r <= defer_covered_nxt;
      defer_killed_r  <= defer_killed_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int entry = 0; entry < 2; entry++) begin
      if (i_lookup[entry]) defer_read_r[entry] <= lane_read[entry];
    end
  end

  assign o_lookup_ok  = defer_valid_r == 2'b00;
  assign o_defer_done = defer_alloc;
  assign o_defer_id   = defer_alloc_id;

  // prefetch: present, dropped for a same-cycle miss, or allocated
  for (genvar way = 0; way < IC_WAYS; way++) begin : g_pf_way
    assign pf_hit[way] =
        valid_r[i_pf.line[0]][i_pf.line[IC_SET_W-1:1]][way] &&
        (tag_r[i_pf.line[0]][i_pf.line[IC_SET_W-1:1]][way] == i_pf.line[LINE_ADDR_W-1:IC_SET_W]);
  end

  always_comb begin
    pf_present = |pf_hit;
    for (int id = 0; id < XREADS; id++) begin
      if (i_fb_live[id] && (i_fb_read[id].line == i_pf.line)) pf_present = 1'b1;
      if (i_nx_live[id] && (i_nx_read[id].line == i_pf.line)) pf_present = 1'b1;
    end
    for (int entry = 0; entry < 2; entry++) begin
      if (defer_valid_r[entry] && (defer_read_r[entry].line == i_pf.line)) pf_present = 1'b1;
    end
  end

  // A lookup of the prefetch line that hits or joins a read also makes it present, so the drop
  // needs no tag compare and only a miss can be what it acts on.
  assign pf_drop = (i_lookup[0] && !lane_fault[0] && (lane_line[0] == i_pf.line)) ||
                   (i_lookup[1] && !lane_fault[1] && (lane_line[1] == i_pf.line));
  // A free buffer goes first. Otherwise an ID the port has freed queues the read behind its line.
  assign pf_next = !(i_fb_free[2] || i_fb_free[3]);
  assign pf_id = i_fb_free[2] ? xid_t'(2) : i_fb_free[3] ? xid_t'(3) :
                 i_nx_free[2] ? xid_t'(2) : xid_t'(3);
  assign pf_alloc = i_pf_valid && !pf_present && !pf_drop &&
                    (i_fb_free[2] || i_fb_free[3] || i_nx_free[2] || i_nx_free[3]);
  assign o_pf_done = i_pf_valid && (pf_present || pf_alloc);

  // The victim is an invalid unlocked way, else the LRU way, else the other one. It is chosen and
  // stops hitting when the writer starts, a cycle before its first data write, and the new line
  // becomes valid in the cycle after its last one. Both keep the fetch read of this cycle off the
  // tag store enables. A pinned line goes back into its own way, locked or not.
  always_comb begin
    victim_ok  = 1'b1;
    victim_way = lru_r[i_wr_start_set[0]][i_wr_start_set[IC_SET_W-1:1]];
    if (!valid_r[i_wr_start_set[0]][i_wr_start_set[IC_SET_W-1:1]][0] && !i_lock[0]) begin
      victim_way = 1'b0;
    end else if (!valid_r[i_wr_start_set[0]][i_wr_start_set[IC_SET_W-1:1]][1] && !i_lock[1]) begin
      victim_way = 1'b1;
    end else if (i_lock[victim_way]) begin
      victim_way = !victim_way;
      victim_ok  = !i_lock[victim_way];
    end
    if (pin_start != '0) begin
      victim_ok  = 1'b1;
      victim_way = pin_way_r[pin_start[1]];
    end
  end

  // invalidate by line
  assign inv_line = i_inv.line;
  for (genvar way = 0; way < IC_WAYS; way++) begin : g_inv
    assign inv_hit[way] =
        tag_r[inv_line[0]][inv_line[IC_SET_W-1:1]][way] == inv_line[LINE_ADDR_W-1:IC_SET_W];
  end

  // tag store update
  always_comb begin
    valid_nxt = valid_r;
    lru_nxt   = lru_r;

    // Hits update the LRU bit a cycle later, off the tag compare path.
    for (int bank = 0; bank < 2; bank++) begin
      if (lru_hit_r[bank]) lru_nxt[bank][lru_row_r[bank]] = !lru_way_r[bank];
    end

    // The victim stops hitting before its first data write, so no lookup sees half a new line.
    if (i_wr_start && victim_ok) begin
      valid_nxt[i_wr_start_set[0]][i_wr_start_set[IC_SET_W-1:1]][victim_way] = 1'b0;
    end
    if (i_wr_install) begin
      valid_nxt[i_wr_line[0]][i_wr_line[IC_SET_W-1:1]][i_wr_way] = 1'b1;
      lru_nxt[i_wr_line[0]][i_wr_line[IC_SET_W-1:1]] = !i_wr_way;
    end

    for (int bank = 0; bank < 2; bank++) begin
      for (int row = 0; row < ROWS; row++) begin
        for (int way = 0; way < IC_WAYS; way++) begin
          if (enc_r[bank][row][way] && i_zeroize[key_r[bank][row][way]]) begin
            valid_nxt[bank][row][way] = 1'b0;
          end
        end
      end
    end

    if (i_inv_valid && i_inv.inv_all) begin
      valid_nxt = '0;
    end else if (i_inv_valid && i_inv.inv_line) begin
      for (int way = 0; way < IC_WAYS; way++) begin
        if (inv_hit[way]) valid_nxt[inv_line[0]][inv_line[IC_SET_W-1:1]][way] = 1'b0;
      end
    end

    for (int port = 0; port < 2; port++) begin
      if (i_ecc_inv_valid[port]) begin
        valid_nxt[i_ecc_inv_set[port][0]][i_ecc_inv_set[port][IC_SET_W-1:1]][i_ecc_inv_way[port]] =
            1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r   <= '0;
      lru_r     <= '0;
      lru_hit_r <= '0;
    end else begin
      valid_r <= valid_nxt;
      lru_r   <= lru_nxt;
      for (int bank = 0; bank < 2; bank++) begin
        lru_hit_r[bank] <= |bank_hit[bank] &&
                           ((i_lookup[0] && (lane_line[0][0] == 1'(bank))) ||
                            (i_lookup[1] && (lane_line[1][0] == 1'(bank))));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int bank = 0; bank < 2; bank++) begin
      lru_row_r[bank] <= bank_line[bank][IC_SET_W-1:1];
      lru_way_r[bank] <= bank_hit[bank][1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_wr_install) begin
      tag_r[i_wr_line[0]][i_wr_line[IC_SET_W-1:1]][i_wr_way] <= i_wr_line[LINE_ADDR_W-1:IC_SET_W];
      enc_r[i_wr_line[0]][i_wr_line[IC_SET_W-1:1]][i_wr_way] <= i_fb_read[i_wr_id].encrypted;
      key_r[i_wr_line[0]][i_wr_line[IC_SET_W-1:1]][i_wr_way] <= i_fb_read[i_wr_id].key_slot;
    end
  end

  // A locked line that an ECC invalidate clears is pinned with its way. The tag stays in the tag
  // store, so the line address is known, and no other line can be installed into a locked way.
  // Two pins cover a bundle across two lines. A third takes the place of the older pin, whose line
  // is then refilled like any other. No pin is taken while a register invalidate acts, which keeps
  // its line compare off this path.
  always_comb begin
    for (int port = 0; port < 2; port++) begin
      ecc_was_valid[port] = valid_r[i_ecc_inv_set[port][0]][i_ecc_inv_set[port][IC_SET_W-1:1]][
          i_ecc_inv_way[port]];
      ecc_line[port] = {
        tag_r[i_ecc_inv_set[port][0]][i_ecc_inv_set[port][IC_SET_W-1:1]][i_ecc_inv_way[port]],
        i_ecc_inv_set[port]
      };
      ecc_pin[port] = i_ecc_inv_valid[port] && i_lock[i_ecc_inv_way[port]] && ecc_was_valid[port] &&
          !i_inv_valid;
    end
    // both ports on one line
    if (ecc_pin[0] && (i_ecc_inv_way[1] == i_ecc_inv_way[0]) &&
        (i_ecc_inv_set[1] == i_ecc_inv_set[0])) begin
      ecc_pin[1] = 1'b0;
    end
  end

  always_comb begin
    pin_valid_nxt = pin_valid_r;
    pin_line_nxt  = pin_line_r;
    pin_way_nxt   = pin_way_r;
    pin_old_nxt   = pin_old_r;
    pin_load      = '0;
    pin_slot      = '0;

    // A pin ends with the install of its line, an invalidate of it, or the unlock of its way.
    for (int pin = 0; pin < PINS; pin++) begin
      logic inv_hit_pin;
      inv_hit_pin = i_inv_valid &&
          (i_inv.inv_all || (i_inv.inv_line && (i_inv.line == pin_line_r[pin])));
      if (!i_lock[pin_way_r[pin]] || (i_wr_install && (i_wr_line == pin_line_r[pin])) ||
          inv_hit_pin) begin
        pin_valid_nxt[pin] = 1'b0;
      end
    end

    for (int port = 0; port < 2; port++) begin
      if (ecc_pin[port]) begin
        pin_slot[port] = !pin_valid_nxt[0] ? 1'b0 : !pin_valid_nxt[1] ? 1'b1 : pin_old_nxt;
        pin_valid_nxt[pin_slot[port]] = 1'b1;
        pin_line_nxt[pin_slot[port]] = ecc_line[port];
        pin_way_nxt[pin_slot[port]] = i_ecc_inv_way[port];
        pin_load[pin_slot[port]] = 1'b1;
        pin_old_nxt = !pin_slot[port];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pin_valid_r <= '0;
      pin_old_r   <= 1'b0;
    end else begin
      pin_valid_r <= pin_valid_nxt;
      pin_old_r   <= pin_old_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    pin_line_r <= pin_line_nxt;
    pin_way_r  <= pin_way_nxt;
  end

  // The pins are compared with the line of every buffer a cycle ahead, which keeps the compare off
  // the victim path. A buffer is never full in the cycle after it takes a new read, and a pin that
  // changes drops its matches for a cycle, so the registered match is the current one.
  always_ff @(posedge i_clk) begin
    for (int id = 0; id < XREADS; id++) begin
      for (int pin = 0; pin < PINS; pin++) begin
        pin_match_r[id][pin] <= (i_fb_read[id].line == pin_line_r[pin]) && !pin_load[pin];
      end
    end
  end

  assign pin_start = pin_match_r[i_wr_start_id] & pin_valid_r & {PINS{i_wr_start}};

  // scrubber line query
  for (genvar way = 0; way < IC_WAYS; way++) begin : g_query
    assign o_query_valid[way] = valid_r[i_query_set[0]][i_query_set[IC_SET_W-1:1]][way];
    assign o_query_line[way] = {tag_r[i_query_set[0]][i_query_set[IC_SET_W-1:1]][way], i_query_set};
  end

  // Valid clears for the correction buffer and the scrubber. Slot 0 is the victim, slot 1 the
  // fetch's ECC invalidate and slot 2 the scrubber's. An invalidate through the registers and a
  // zeroize are sent as a clear of every line, because they can reach many lines at once.
  assign o_clear_valid[0] = i_wr_start && victim_ok;
  assign o_clear_way[0]   = victim_way;
  assign o_clear_set[0]   = i_wr_start_set;
  for (genvar port = 0; port < 2; port++) begin : g_clear_ecc
    assign o_clear_valid[port+1] = i_ecc_inv_valid[port];
    assign o_clear_way[port+1]   = i_ecc_inv_way[port];
    assign o_clear_set[port+1]   = i_ecc_inv_set[port];
  end
  assign o_clear_all         = i_inv_valid || (i_zeroize != '0);

  // results for the line buffers, the line writer and L
  assign o_victim_ok         = victim_ok;
  assign o_victim_way        = victim_way;
  assign o_lane_line         = lane_line;
  assign o_lane_hit          = lane_hit;
  assign o_lane_way          = lane_way;
  assign o_lane_fault        = lane_fault;
  assign o_lane_fault_code   = lane_fault_code;
  assign o_lane_join         = lane_join;
  assign o_lane_join_id      = lane_join_id;
  assign o_lane_join_next    = lane_join_next;
  assign o_lane_id           = lane_id;
  assign o_lane_deferred     = lane_deferred;
  assign o_lane_alloc        = lane_alloc;
  assign o_lane_alloc_id     = lane_alloc_id;
  assign o_load_read         = load_read;
  assign o_defer_valid       = defer_valid_r;
  assign o_defer_grant       = defer_grant;
  assign o_defer_covered_now = defer_covered_now;
  assign o_defer_killed_now  = defer_killed_now;
  assign o_pf_alloc          = pf_alloc;
  assign o_pf_next           = pf_next;
  assign o_pf_id             = pf_id;

  // assertions
`ifndef SYNTHESIS
  a_no_lookup_while_deferred :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_lookup != 2'b00) |-> o_lookup_ok);
  a_defer_only_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    lane_defer[0] |-> !(i_fb_free[0] || i_fb_free[1]));
  a_one_way_hits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(&bank_hit[0]) && !(&bank_hit[1]));
  a_prefetch_dropped_for_miss :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_pf_valid && pf_drop && !pf_present) |->
    ((lane_miss[0] && (lane_line[0] == i_pf.line)) ||
     (lane_miss[1] && (lane_line[1] == i_pf.line))));
  a_granted_entry_not_reloaded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(|(defer_grant & lane_defer)));

  // An ECC invalidate comes only for a line that nothing has written since its read, so it never
  // meets the install of that line.
  for (genvar port = 0; port < 2; port++) begin : g_ecc_checks
    a_ecc_inv_not_install :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_ecc_inv_valid[port] && i_wr_install) |->
      !((i_wr_line[IC_SET_W-1:0] == i_ecc_inv_set[port]) && (i_wr_way == i_ecc_inv_way[port])));
  end

  // A pinned line stays out of the cache with its tag kept until its install ends the pin.
  for (genvar pin = 0; pin < PINS; pin++) begin : g_pin_checks
    a_pinned_line_invalid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pin_valid_r[pin] |->
      (!valid_r[pin_line_r[pin][0]][pin_line_r[pin][IC_SET_W-1:1]][pin_way_r[pin]] &&
       (tag_r[pin_line_r[pin][0]][pin_line_r[pin][IC_SET_W-1:1]][pin_way_r[pin]] ==
        pin_line_r[pin][LINE_ADDR_W-1:IC_SET_W])));
    a_pin_match_current :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_wr_start && pin_valid_r[pin]) |->
      (pin_match_r[i_wr_start_id][pin] == (i_fb_read[i_wr_start_id].line == pin_line_r[pin])));
  end

  a_one_pin_starts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(pin_start));
`endif

endmodule
