// Instruction cache
//
// Two ways of 128 sets with 32-byte lines. Tags, valid bits, key slots and LRU bits are flops
// banked by set parity, so both lines of a block that crosses a line boundary are looked up in A
// while both ways' data macros are read, and the hit way picks the data in L. Every read ID owns a
// line buffer that collects its beats, forwards them to the fetch buffer and, once complete and
// clean, writes the line into the macros, one line at a time. A miss that finds both demand buffers
// busy waits in a deferred entry for the first one to free, so a read never has to be taken back.
// A prefetch ID can take its next read while its buffer still holds a complete line: the read
// waits in a next entry, and its beats are held in the external port until the line is gone.
module gsi_icache
  import gsi_pkg::*;
(
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    input  logic        [          1:0]                 i_lookup,
    input  pkt_addr_t                                   i_lookup_pkt,
    input  pkt_addr_t                                   i_lookup_next,
    input  pkt_attr_t   [          1:0]                 i_lookup_attr,
    input  parcel_idx_t [          1:0]                 i_lookup_entry,
    input  logic        [          1:0]                 i_lookup_drop,
    input  logic                                        i_restart,
    input  region_cfg_t [  REGIONS-1:0]                 i_region_cfg,
    input  logic        [KEY_SLOTS-1:0]                 i_key_loaded,
    output logic                                        o_lookup_ok,
    output packet_t     [          1:0]                 o_l_data,
    output logic        [          1:0][           1:0] o_l_beat_valid,
    output fault_e      [          1:0][           1:0] o_l_beat_fault,
    output xid_t        [          1:0]                 o_l_id,
    output logic        [          1:0]                 o_l_defer,
    output logic        [          1:0]                 o_defer_done,
    output xid_t        [          1:0]                 o_defer_id,
    output beat_t       [   XREADS-1:0][LINE_BEATS-1:0] o_fwd_data,
    output logic        [   XREADS-1:0][LINE_BEATS-1:0] o_fwd_valid,
    output fault_e      [   XREADS-1:0][LINE_BEATS-1:0] o_fwd_fault,
    input  logic                                        i_pf_valid,
    input  xread_t                                      i_pf,
    output logic                                        o_pf_done,
    input  logic        [  IC_WAYS-1:0]                 i_lock,
    input  logic                                        i_inv_valid,
    input  cache_inv_t                                  i_inv,
    output logic                                        o_inv_busy,
    input  logic        [KEY_SLOTS-1:0]                 i_zeroize,
    output logic        [   XREADS-1:0]                 o_req_valid,
    output xread_t      [   XREADS-1:0]                 o_req,
    input  logic        [   XREADS-1:0]                 i_req_issued,
    input  logic        [   XREADS-1:0]                 i_read_free,
    input  logic        [   XREADS-1:0]                 i_req_held,
    output logic        [   XREADS-1:0]                 o_beat_hold,
    input  logic                                        i_pf_stop,
    input  logic                                        i_beat_valid,
    input  xbeat_t                                      i_beat,
    input  logic                                        i_run,
    output logic                                        o_demand_waiting
);

  localparam int unsigned ROWS = IC_SETS / 2;
  localparam int unsigned DEMAND = 2;

  typedef logic [IC_TAG_W-1:0] tag_t;

  typedef enum logic [1:0] {
    LANE_HIT,
    LANE_FAULT,
    LANE_WAIT
  } lane_kind_e;

  // Invalidate and zeroize strobes come straight from the APB access phase, so they are
  // registered here and act one cycle after the write.
  logic                       inv_valid_r;
  cache_inv_t                 inv_r;
  logic       [KEY_SLOTS-1:0] zeroize_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inv_valid_r <= 1'b0;
      zeroize_r   <= '0;
    end else begin
      inv_valid_r <= i_inv_valid;
      zeroize_r   <= i_zeroize;
    end
  end

  always_ff @(posedge i_clk) begin
    inv_r <= i_inv;
  end

  // tag store, banked by set parity
  tag_t       [         1:0][      ROWS-1:0][ IC_WAYS-1:0] tag_r;
  logic       [         1:0][      ROWS-1:0][ IC_WAYS-1:0] valid_r;
  logic       [         1:0][      ROWS-1:0][ IC_WAYS-1:0] valid_nxt;
  logic       [         1:0][      ROWS-1:0][ IC_WAYS-1:0] enc_r;
  logic       [         1:0][      ROWS-1:0][ IC_WAYS-1:0] key_r;
  logic       [         1:0][      ROWS-1:0]               lru_r;
  logic       [         1:0][      ROWS-1:0]               lru_nxt;
  logic       [         1:0]                               lru_hit_r;
  logic       [         1:0][  IC_SET_W-2:0]               lru_row_r;
  logic       [         1:0]                               lru_way_r;

  // line buffers, one per read ID
  logic       [  XREADS-1:0]                               fb_busy_r;
  logic       [  XREADS-1:0]                               fb_busy_nxt;
  logic       [  XREADS-1:0]                               fb_id_busy_r;
  logic       [  XREADS-1:0]                               fb_id_busy_nxt;
  logic       [  XREADS-1:0]                               fb_req_r;
  logic       [  XREADS-1:0]                               fb_req_nxt;
  logic       [  XREADS-1:0]                               fb_covered_r;
  logic       [  XREADS-1:0]                               fb_covered_nxt;
  logic       [  XREADS-1:0]                               fb_killed_r;
  logic       [  XREADS-1:0]                               fb_killed_nxt;
  logic       [  XREADS-1:0]                               fb_inv_wait_r;
  logic       [  XREADS-1:0]                               fb_inv_wait_nxt;
  xread_t     [  XREADS-1:0]                               fb_read_r;
  logic       [  XREADS-1:0][LINE_BEATS-1:0]               fb_bvalid_r;
  logic       [  XREADS-1:0][LINE_BEATS-1:0]               fb_bvalid_nxt;
  fault_e     [  XREADS-1:0][LINE_BEATS-1:0]               fb_bfault_r;
  beat_t      [  XREADS-1:0][LINE_BEATS-1:0]               fb_data_r;
  logic       [  XREADS-1:0]                               fb_clean;
  logic       [  XREADS-1:0]                               fb_full;
  logic       [  XREADS-1:0]                               fb_live;
  logic       [  XREADS-1:0]                               fb_free;
  logic       [  XREADS-1:0]                               fb_cover_now;
  logic       [  XREADS-1:0]                               fb_kill_now;
  logic       [  XREADS-1:0]                               fb_alloc;
  logic       [  XREADS-1:0]                               fb_cancel;
  logic       [  XREADS-1:0]                               fb_cancel_own;
  logic       [  XREADS-1:0]                               fb_req_kept;
  logic       [  XREADS-1:0]                               fb_wanted_r;
  logic       [  XREADS-1:0]                               fb_wanted_nxt;
  xread_t     [  XREADS-1:0]                               load_read;
  beat_t      [  XREADS-1:0][LINE_BEATS-1:0]               fwd_data;
  logic       [  XREADS-1:0][LINE_BEATS-1:0]               fwd_valid;
  fault_e     [  XREADS-1:0][LINE_BEATS-1:0]               fwd_fault;

  // next read of a prefetch ID, queued behind the complete line still in its buffer
  logic       [  XREADS-1:0]                               nx_valid_r;
  logic       [  XREADS-1:0]                               nx_valid_nxt;
  xread_t                                                  nx_read_r         [XREADS];
  logic       [  XREADS-1:0]                               nx_covered_r;
  logic       [  XREADS-1:0]                               nx_covered_nxt;
  logic       [  XREADS-1:0]                               nx_killed_r;
  logic       [  XREADS-1:0]                               nx_killed_nxt;
  logic       [  XREADS-1:0]                               nx_wanted_r;
  logic       [  XREADS-1:0]                               nx_wanted_nxt;
  logic       [  XREADS-1:0]                               nx_inv_wait_r;
  logic       [  XREADS-1:0]                               nx_inv_wait_nxt;
  logic       [  XREADS-1:0]                               nx_live;
  logic       [  XREADS-1:0]                               nx_free;
  logic       [  XREADS-1:0]                               nx_alloc;
  logic       [  XREADS-1:0]                               nx_move;
  logic       [  XREADS-1:0]                               nx_cover_now;
  logic       [  XREADS-1:0]                               nx_kill_now;

  // the request of each ID belongs to its next read when it has one
  logic       [  XREADS-1:0]                               req_killed;
  logic       [  XREADS-1:0]                               req_wanted;
  logic       [  XREADS-1:0]                               req_join;
  logic       [  XREADS-1:0]                               req_gate;
  logic       [  XREADS-1:0]                               stop_drop;
  logic       [  XREADS-1:0]                               park_gone;
  logic       [  XREADS-1:0]                               late_drop_r;
  logic       [  XREADS-1:0]                               late_drop_nxt;

  // lookup in A
  line_addr_t [         1:0]                               lane_line;
  line_addr_t [         1:0]                               bank_line;
  logic       [         1:0][   IC_WAYS-1:0]               bank_hit;
  logic       [         1:0]                               lane_hit;
  logic       [         1:0]                               lane_way;
  logic       [         1:0]                               lane_fault;
  fault_e     [         1:0]                               lane_fault_code;
  logic       [         1:0]                               lane_join;
  xid_t       [         1:0]                               lane_join_id;
  logic       [         1:0]                               lane_join_next;
  logic       [         1:0]                               lane_miss;
  logic                                                    same_line;
  logic       [         1:0]                               lane_new;
  logic       [         1:0]                               lane_alloc;
  xid_t       [         1:0]                               lane_alloc_id;
  logic       [         1:0]                               lane_defer;
  logic       [         1:0]                               lane_deferred;
  xid_t       [         1:0]                               lane_id;
  xread_t     [         1:0]                               lane_read;

  // deferred misses, entry n for lane n
  logic       [         1:0]                               defer_valid_r;
  logic       [         1:0]                               defer_valid_nxt;
  xread_t     [         1:0]                               defer_read_r;
  logic       [         1:0]                               defer_covered_r;
  logic       [         1:0]                               defer_covered_nxt;
  logic       [         1:0]                               defer_killed_r;
  logic       [         1:0]                               defer_killed_nxt;
  logic       [         1:0]                               defer_covered_now;
  logic       [         1:0]                               defer_killed_now;
  logic       [         1:0]                               defer_grant;
  logic       [         1:0]                               defer_alloc;
  xid_t       [         1:0]                               defer_alloc_id;

  // lane results held for L
  lane_kind_e [         1:0]                               l_kind_r;
  logic       [         1:0]                               l_defer_r;
  logic       [         1:0]                               l_next_r;
  logic       [         1:0]                               l_way_r;
  logic       [         1:0]                               l_half_r;
  fault_e     [         1:0]                               l_fault_r;
  xid_t       [         1:0]                               l_id_r;

  // order of waiting requests, per kind: set when the odd ID holds the older one
  logic       [XREADS/2-1:0]                               older_r;
  logic       [XREADS/2-1:0]                               older_nxt;
  logic       [XREADS/2-1:0]                               even_kept;
  logic       [XREADS/2-1:0]                               odd_kept;

  // prefetch request
  logic       [ IC_WAYS-1:0]                               pf_hit;
  logic                                                    pf_present;
  logic                                                    pf_drop;
  logic                                                    pf_alloc;
  logic                                                    pf_next;
  xid_t                                                    pf_id;

  // data macros, way by packet parity
  logic       [ IC_WAYS-1:0][           1:0]               ram_en;
  logic       [ IC_WAYS-1:0][           1:0]               ram_we;
  logic       [ IC_WAYS-1:0][           1:0][IC_SET_W-1:0] ram_addr;
  packet_t    [ IC_WAYS-1:0][           1:0]               ram_wdata;
  packet_t    [ IC_WAYS-1:0][           1:0]               ram_rdata;
  logic       [         1:0]                               read_half;
  logic       [         1:0][  IC_SET_W-1:0]               read_set;

  // line writer
  logic                                                    wr_active_r;
  logic                                                    wr_active_nxt;
  xid_t                                                    wr_id_r;
  xid_t                                                    wr_id_nxt;
  logic                                                    wr_way_r;
  logic                                                    wr_way_nxt;
  logic       [         1:0]                               wr_done_r;
  logic       [         1:0]                               wr_done_nxt;
  logic                                                    wr_start;
  xid_t                                                    wr_start_id;
  logic       [         1:0]                               wr_half;
  logic                                                    wr_abort;
  logic                                                    wr_install;
  logic                                                    victim_ok;
  logic                                                    victim_way;
  logic       [IC_SET_W-1:0]                               start_set;
  line_addr_t                                              wr_line;

  // invalidate
  line_addr_t                                              inv_line;
  logic       [ IC_WAYS-1:0]                               inv_hit;

  // lookup lines: lane 1 is the packet after lane 0, which the queue already holds
  assign lane_line[0] = i_lookup_pkt[PKT_W-1:1];
  assign lane_line[1] = i_lookup_next[PKT_W-1:1];
  assign same_line    = !i_lookup_pkt[0];

  // lane 1's half is always the other one
  logic unused_next_half;
  assign unused_next_half = i_lookup_next[0];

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
        if (fb_live[id] && (fb_read_r[id].line == lane_line[lane])) begin
          lane_join[lane]      = 1'b1;
          lane_join_id[lane]   = xid_t'(id);
          lane_join_next[lane] = 1'b0;
        end
        if (nx_live[id] && (nx_read_r[id].line == lane_line[lane])) begin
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
      lane_alloc[0]    = fb_free[0] || fb_free[1];
      lane_alloc_id[0] = fb_free[0] ? xid_t'(0) : xid_t'(1);
      lane_defer[0]    = !lane_alloc[0] && !i_lookup_drop[0];
    end
    if (lane_new[1]) begin
      lane_alloc[1]    = i_lookup[0] ? (fb_free[0] && fb_free[1]) : (fb_free[0] || fb_free[1]);
      lane_alloc_id[1] = (i_lookup[0] || !fb_free[0]) ? xid_t'(1) : xid_t'(0);
      lane_defer[1]    = !lane_alloc[1] && !i_lookup_drop[1];
    end
  end

  // A free demand buffer loads the read of the lane it would serve before the lookup result is
  // known, which keeps the tag compare off its enables: the first free buffer serves lane 0 and
  // the second lane 1. Lane 1 therefore defers when lane 0 holds the only free one. Without a
  // lookup, the free buffers load the deferred entries in the same order.
  always_comb begin
    for (int id = 0; id < DEMAND; id++) begin
      logic first;
      first = (id == 0) || !fb_free[0];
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
    defer_alloc_id[0] = fb_free[0] ? xid_t'(0) : xid_t'(1);
    defer_alloc_id[1] = (defer_valid_r[0] || !fb_free[0]) ? xid_t'(1) : xid_t'(0);
    defer_grant[0] = defer_valid_r[0] && (fb_free[0] || fb_free[1]);
    defer_grant[1] = defer_valid_r[1] &&
        (defer_valid_r[0] ? (fb_free[0] && fb_free[1]) : (fb_free[0] || fb_free[1]));
    defer_alloc = defer_grant & {2{!i_restart}};
  end

  // A lookup only comes with both entries empty, so an entry that is granted a buffer never
  // reloads in that cycle. The grant side therefore takes the state without the lookup.
  always_comb begin
    defer_covered_now = defer_covered_r;
    defer_killed_now  = defer_killed_r;
    for (int entry = 0; entry < 2; entry++) begin
      if (inv_valid_r && (inv_r.inv_all ||
                          (inv_r.inv_line && (defer_read_r[entry].line == inv_r.line)))) begin
        defer_covered_now[entry] = 1'b1;
      end
      if (defer_read_r[entry].encrypted && zeroize_r[defer_read_r[entry].key_slot]) begin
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
      if (fb_live[id] && (fb_read_r[id].line == i_pf.line)) pf_present = 1'b1;
      if (nx_live[id] && (nx_read_r[id].line == i_pf.line)) pf_present = 1'b1;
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
  assign pf_next = !(fb_free[2] || fb_free[3]);
  assign pf_id = fb_free[2] ? xid_t'(2) : fb_free[3] ? xid_t'(3) : nx_free[2] ? xid_t'(2) : xid_t'(3);
  assign pf_alloc = i_pf_valid && !pf_present && !pf_drop &&
                    (fb_free[2] || fb_free[3] || nx_free[2] || nx_free[3]);
  assign o_pf_done = i_pf_valid && (pf_present || pf_alloc);

  // A latched wake releases a park in its first parked cycle, so the successor is looked up while
  // the stop still drops the prefetch reads not on AR. Those reads are hidden from the lookup,
  // which then misses, because a packet that joined one would wait for beats of the ID's next
  // read. The mask uses only registered state to stay off the tag compare.
  always_comb begin
    for (int id = 0; id < XREADS; id++) begin
      park_gone[id] = (id >= DEMAND) &&
                      ((i_pf_stop && fb_req_r[id] && !i_req_held[id]) || late_drop_r[id]);
    end
  end

  // line buffer state
  always_comb begin
    for (int id = 0; id < XREADS; id++) begin
      fb_full[id]  = &fb_bvalid_r[id];
      fb_clean[id] = !fb_covered_r[id] && !fb_killed_r[id];
      for (int beat = 0; beat < LINE_BEATS; beat++) begin
        if (fb_bfault_r[id][beat] != FAULT_NONE) fb_clean[id] = 1'b0;
      end
      fb_live[id] = fb_busy_r[id] && !fb_covered_r[id] && !fb_killed_r[id] &&
                    !(park_gone[id] && !nx_valid_r[id]);
      fb_free[id] = !fb_busy_r[id] && !fb_id_busy_r[id];
      fb_cover_now[id] = fb_busy_r[id] && inv_valid_r &&
                         (inv_r.inv_all || (inv_r.inv_line && (fb_read_r[id].line == inv_r.line)));
      fb_kill_now[id] = fb_busy_r[id] && fb_read_r[id].encrypted &&
                        zeroize_r[fb_read_r[id].key_slot];
      fb_alloc[id] = 1'b0;
    end
    for (int lane = 0; lane < 2; lane++) begin
      if (lane_alloc[lane]) fb_alloc[lane_alloc_id[lane]] = 1'b1;
    end
    for (int entry = 0; entry < 2; entry++) begin
      if (defer_alloc[entry]) fb_alloc[defer_alloc_id[entry]] = 1'b1;
    end
    if (pf_alloc && !pf_next) fb_alloc[pf_id] = 1'b1;
  end

  // next reads
  always_comb begin
    for (int id = 0; id < XREADS; id++) begin
      nx_live[id] = nx_valid_r[id] && !nx_covered_r[id] && !nx_killed_r[id] && !park_gone[id];
      nx_free[id] = (id >= DEMAND) && !fb_id_busy_r[id] && fb_busy_r[id] && fb_full[id] &&
                    !nx_valid_r[id];
      nx_alloc[id] = pf_alloc && pf_next && (pf_id == xid_t'(id));
      nx_move[id] = nx_valid_r[id] && !fb_busy_r[id];
      nx_cover_now[id] = nx_valid_r[id] && inv_valid_r &&
                         (inv_r.inv_all || (inv_r.inv_line && (nx_read_r[id].line == inv_r.line)));
      nx_kill_now[id] = nx_valid_r[id] && nx_read_r[id].encrypted &&
                        zeroize_r[nx_read_r[id].key_slot];
    end
  end

  // The beats of a next read stay in the port until the read has moved into its buffer.
  assign o_beat_hold = nx_valid_r;

  // Prefetch stops. A request that the port is holding on AR stays, a killed one takes the kill
  // path, and any other is dropped. A Q-Channel stop keeps a read that the fetch waits for, but a
  // park keeps none, and no lookup can join a read that it drops.
  always_comb begin
    for (int id = 0; id < XREADS; id++) begin
      req_killed[id] = nx_valid_r[id] ? (nx_killed_r[id] || nx_kill_now[id]) :
                                        (fb_killed_r[id] || fb_kill_now[id]);
      req_wanted[id] = nx_valid_r[id] ? nx_wanted_r[id] : fb_wanted_r[id];
      req_join[id] = 1'b0;
      for (int lane = 0; lane < 2; lane++) begin
        if (i_lookup[lane] && !i_lookup_drop[lane] && lane_join[lane] &&
            (lane_join_id[lane] == xid_t'(id)) &&
            (lane_join_next[lane] == nx_valid_r[id])) begin
          req_join[id] = 1'b1;
        end
      end
      req_gate[id] = (id >= DEMAND) && !i_req_held[id] &&
                     (i_pf_stop || late_drop_r[id] || req_killed[id] ||
                      (!i_run && !req_wanted[id]));
      // A read that moves into its buffer in this cycle is dropped in the next one instead, which
      // keeps the move off the lookup compare. That drop is kept when the stop ends in between.
      late_drop_nxt[id] = (id >= DEMAND) && i_pf_stop && fb_req_r[id] && !i_req_held[id] &&
                          !req_killed[id] && nx_move[id];
      stop_drop[id] = (id >= DEMAND) && fb_req_r[id] && !i_req_held[id] && !req_killed[id] &&
                      !nx_move[id] && (i_pf_stop || late_drop_r[id] ||
                                       (!i_run && !req_wanted[id] && !req_join[id]));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      late_drop_r <= '0;
    end else begin
      late_drop_r <= late_drop_nxt;
    end
  end

  // line writer: one line at a time, halves in cycles the fetch leaves the macro free
  always_comb begin
    wr_start    = 1'b0;
    wr_start_id = '0;
    for (int id = XREADS - 1; id >= 0; id--) begin
      if (fb_busy_r[id] && fb_full[id] && fb_clean[id]) begin
        wr_start    = !wr_active_r;
        wr_start_id = xid_t'(id);
      end
    end
  end

  assign read_half[0] = (i_lookup[0] && !i_lookup_pkt[0]) || (i_lookup[1] && i_lookup_pkt[0]);
  assign read_half[1] = (i_lookup[0] && i_lookup_pkt[0]) || (i_lookup[1] && !i_lookup_pkt[0]);
  assign read_set[0]  = i_lookup_pkt[0] ? lane_line[1][IC_SET_W-1:0] : lane_line[0][IC_SET_W-1:0];
  assign read_set[1]  = lane_line[0][IC_SET_W-1:0];

  assign start_set  = fb_read_r[wr_start_id].line[IC_SET_W-1:0];
  assign wr_line    = fb_read_r[wr_id_r].line;

  // The victim is an invalid unlocked way, else the LRU way, else the other one. It is chosen and
  // stops hitting when the writer starts, a cycle before its first data write, and the new line
  // becomes valid in the cycle after its last one. Both keep the fetch read of this cycle off the
  // tag store enables.
  always_comb begin
    victim_ok  = 1'b1;
    victim_way = lru_r[start_set[0]][start_set[IC_SET_W-1:1]];
    if (!valid_r[start_set[0]][start_set[IC_SET_W-1:1]][0] && !i_lock[0]) begin
      victim_way = 1'b0;
    end else if (!valid_r[start_set[0]][start_set[IC_SET_W-1:1]][1] && !i_lock[1]) begin
      victim_way = 1'b1;
    end else if (i_lock[victim_way]) begin
      victim_way = !victim_way;
      victim_ok  = !i_lock[victim_way];
    end
  end

  assign wr_half = {2{wr_active_r}} & ~wr_done_r & ~read_half;
  assign wr_abort   = wr_active_r && (!fb_clean[wr_id_r] || fb_cover_now[wr_id_r] ||
                                      fb_kill_now[wr_id_r]);
  assign wr_install = wr_active_r && !wr_abort && (wr_done_r == 2'b11);

  always_comb begin
    wr_active_nxt = wr_active_r;
    wr_id_nxt     = wr_id_r;
    wr_way_nxt    = wr_way_r;
    wr_done_nxt   = wr_done_r | wr_half;
    if (wr_abort || wr_install) begin
      wr_active_nxt = 1'b0;
    end
    if (wr_start && victim_ok) begin
      wr_active_nxt = 1'b1;
      wr_id_nxt     = wr_start_id;
      wr_way_nxt    = victim_way;
      wr_done_nxt   = 2'b00;
    end
  end

  // data macros
  always_comb begin
    for (int way = 0; way < IC_WAYS; way++) begin
      for (int half = 0; half < 2; half++) begin
        ram_we[way][half]    = wr_half[half] && !wr_abort && (wr_way_r == 1'(way));
        ram_en[way][half]    = read_half[half] || ram_we[way][half];
        ram_addr[way][half]  = read_half[half] ? read_set[half] : wr_line[IC_SET_W-1:0];
        ram_wdata[way][half] = {fb_data_r[wr_id_r][2*half+1], fb_data_r[wr_id_r][2*half]};
      end
    end
  end

  for (genvar way = 0; way < IC_WAYS; way++) begin : g_way_ram
    for (genvar half = 0; half < 2; half++) begin : g_half_ram
      gsi_ram_sp #(
          .DEPTH(IC_SETS),
          .WIDTH(PACKET_BITS)
      ) u_data (
          .i_clk  (i_clk),
          .i_en   (ram_en[way][half]),
          .i_we   (ram_we[way][half]),
          .i_addr (ram_addr[way][half]),
          .i_wdata(ram_wdata[way][half]),
          .o_rdata(ram_rdata[way][half])
      );
    end
  end

  // invalidate by line
  assign inv_line = inv_r.line;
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
    if (wr_start && victim_ok) begin
      valid_nxt[start_set[0]][start_set[IC_SET_W-1:1]][victim_way] = 1'b0;
    end
    if (wr_install) begin
      valid_nxt[wr_line[0]][wr_line[IC_SET_W-1:1]][wr_way_r] = 1'b1;
      lru_nxt[wr_line[0]][wr_line[IC_SET_W-1:1]] = !wr_way_r;
    end

    for (int bank = 0; bank < 2; bank++) begin
      for (int row = 0; row < ROWS; row++) begin
        for (int way = 0; way < IC_WAYS; way++) begin
          if (enc_r[bank][row][way] && zeroize_r[key_r[bank][row][way]]) begin
            valid_nxt[bank][row][way] = 1'b0;
          end
        end
      end
    end

    if (inv_valid_r && inv_r.inv_all) begin
      valid_nxt = '0;
    end else if (inv_valid_r && inv_r.inv_line) begin
      for (int way = 0; way < IC_WAYS; way++) begin
        if (inv_hit[way]) valid_nxt[inv_line[0]][inv_line[IC_SET_W-1:1]][way] = 1'b0;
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
    if (wr_install) begin
      tag_r[wr_line[0]][wr_line[IC_SET_W-1:1]][wr_way_r] <= wr_line[LINE_ADDR_W-1:IC_SET_W];
      enc_r[wr_line[0]][wr_line[IC_SET_W-1:1]][wr_way_r] <= fb_read_r[wr_id_r].encrypted;
      key_r[wr_line[0]][wr_line[IC_SET_W-1:1]][wr_way_r] <= fb_read_r[wr_id_r].key_slot;
    end
  end

  // line buffer control
  always_comb begin
    fb_busy_nxt    = fb_busy_r;
    fb_id_busy_nxt = fb_id_busy_r;
    fb_req_nxt     = fb_req_r & ~i_req_issued;
    fb_covered_nxt = fb_covered_r | fb_cover_now;
    fb_killed_nxt  = fb_killed_r | fb_kill_now;
    fb_bvalid_nxt  = fb_bvalid_r;

    for (int id = 0; id < XREADS; id++) begin
      if (i_read_free[id]) fb_id_busy_nxt[id] = 1'b0;
      if (i_beat_valid && (i_beat.id == xid_t'(id))) fb_bvalid_nxt[id][i_beat.beat] = 1'b1;

      // A line that may not be installed is released once all its beats are in.
      if (fb_busy_r[id] && fb_full[id] && !fb_clean[id]) fb_busy_nxt[id] = 1'b0;
      if (wr_active_r && (wr_id_r == xid_t'(id)) && (wr_abort || wr_install)) begin
        fb_busy_nxt[id] = 1'b0;
      end

      // With both ways locked the line is forwarded but never installed.
      if (wr_start && !victim_ok && (wr_start_id == xid_t'(id))) fb_busy_nxt[id] = 1'b0;

      // INV_BUSY waits only for covered reads already issued, because one still waiting for the
      // Q-Channel may not issue for a long time.
      fb_inv_wait_nxt[id] = (fb_inv_wait_r[id] || (fb_cover_now[id] && !fb_req_nxt[id])) &&
                            !(&fb_bvalid_nxt[id]);

      if (nx_alloc[id]) begin
        fb_id_busy_nxt[id] = 1'b1;
        fb_req_nxt[id]     = 1'b1;
      end

      // Nothing reads the cover and kill bits of a free buffer, so they clear while it is free
      // instead of at its allocation, which keeps the lookup result off them. A read allocated
      // after a zeroize issues with its slot cleared, so the external port kills its beats and the
      // line is never installed.
      if (fb_free[id]) begin
        fb_covered_nxt[id] = 1'b0;
        fb_killed_nxt[id]  = 1'b0;
      end

      if (fb_alloc[id]) begin
        fb_busy_nxt[id]     = 1'b1;
        fb_id_busy_nxt[id]  = 1'b1;
        fb_req_nxt[id]      = 1'b1;
        fb_inv_wait_nxt[id] = 1'b0;
        fb_bvalid_nxt[id]   = '0;
      end
    end

    // A next read moves into its buffer once the line ahead of it has gone.
    for (int id = 0; id < XREADS; id++) begin
      if (nx_move[id]) begin
        fb_busy_nxt[id]     = 1'b1;
        fb_covered_nxt[id]  = nx_covered_nxt[id];
        fb_killed_nxt[id]   = nx_killed_nxt[id];
        fb_inv_wait_nxt[id] = nx_inv_wait_nxt[id];
        fb_bvalid_nxt[id]   = '0;
      end
      if (stop_drop[id]) begin
        fb_req_nxt[id]     = 1'b0;
        fb_id_busy_nxt[id] = 1'b0;
        if (!nx_valid_r[id]) begin
          fb_busy_nxt[id]     = 1'b0;
          fb_inv_wait_nxt[id] = 1'b0;
        end
      end
    end

    // A deferred miss counts as allocated at its lookup, so what covered it carries over.
    for (int entry = 0; entry < 2; entry++) begin
      if (defer_alloc[entry]) begin
        fb_covered_nxt[defer_alloc_id[entry]] = defer_covered_now[entry];
        fb_killed_nxt[defer_alloc_id[entry]]  = defer_killed_now[entry];
      end
    end

    // A killed read that the external port cannot be presenting (a hidden request, or a deferred
    // miss just given its buffer) never goes on the bus. Its beats complete here with the key
    // fault, so the bundles waiting for it see the fault and no read appears under an empty slot.
    for (int id = 0; id < XREADS; id++) begin
      if (fb_cancel[id]) begin
        fb_req_nxt[id]     = 1'b0;
        fb_id_busy_nxt[id] = 1'b0;
        fb_killed_nxt[id]  = 1'b1;
        fb_bvalid_nxt[id]  = '1;
      end
    end
  end

  always_comb begin
    for (int id = 0; id < XREADS; id++) begin
      fb_cancel_own[id] = fb_req_r[id] && !o_req_valid[id] && !nx_valid_r[id] &&
                          (fb_killed_r[id] || fb_kill_now[id]);
      fb_req_kept[id] = fb_req_r[id] && !i_req_issued[id] && !fb_cancel_own[id];
      fb_cancel[id] = fb_cancel_own[id];
    end
    for (int entry = 0; entry < 2; entry++) begin
      // Taken without the restart, which is late. A buffer that a restart leaves free only gets
      // fault bits it never uses.
      if (defer_grant[entry] && defer_killed_now[entry]) fb_cancel[defer_alloc_id[entry]] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fb_busy_r     <= '0;
      fb_id_busy_r  <= '0;
      fb_req_r      <= '0;
      fb_covered_r  <= '0;
      fb_killed_r   <= '0;
      fb_inv_wait_r <= '0;
      fb_bvalid_r   <= '0;
      wr_active_r   <= 1'b0;
      wr_id_r       <= '0;
      wr_way_r      <= 1'b0;
      wr_done_r     <= '0;
    end else begin
      fb_busy_r     <= fb_busy_nxt;
      fb_id_busy_r  <= fb_id_busy_nxt;
      fb_req_r      <= fb_req_nxt;
      fb_covered_r  <= fb_covered_nxt;
      fb_killed_r   <= fb_killed_nxt;
      fb_inv_wait_r <= fb_inv_wait_nxt;
      fb_bvalid_r   <= fb_bvalid_nxt;
      wr_active_r   <= wr_active_nxt;
      wr_id_r       <= wr_id_nxt;
      wr_way_r      <= wr_way_nxt;
      wr_done_r     <= wr_done_nxt;
    end
  end

  always_comb begin
    nx_valid_nxt    = nx_valid_r;
    nx_covered_nxt  = nx_covered_r | nx_cover_now;
    nx_killed_nxt   = nx_killed_r | nx_kill_now;
    nx_inv_wait_nxt = nx_inv_wait_r | (nx_cover_now & ~(fb_req_r & ~i_req_issued));
    for (int id = 0; id < XREADS; id++) begin
      if (nx_move[id] || stop_drop[id]) begin
        nx_valid_nxt[id] = 1'b0;
      end
      if (stop_drop[id]) nx_inv_wait_nxt[id] = 1'b0;
      if (nx_alloc[id]) begin
        nx_valid_nxt[id]    = 1'b1;
        nx_covered_nxt[id]  = 1'b0;
        nx_killed_nxt[id]   = 1'b0;
        nx_inv_wait_nxt[id] = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      nx_valid_r    <= '0;
      nx_covered_r  <= '0;
      nx_killed_r   <= '0;
      nx_inv_wait_r <= '0;
    end else begin
      nx_valid_r    <= nx_valid_nxt;
      nx_covered_r  <= nx_covered_nxt;
      nx_killed_r   <= nx_killed_nxt;
      nx_inv_wait_r <= nx_inv_wait_nxt;
    end
  end

  // Demand IDs never queue a read.
  for (genvar id = 0; id < XREADS; id++) begin : g_next_read
    if (id < DEMAND) begin : g_demand
      assign nx_read_r[id] = '0;

      logic unused_free;
      assign unused_free = nx_free[id];
    end else begin : g_prefetch
      always_ff @(posedge i_clk) begin
        if (nx_free[id]) nx_read_r[id] <= load_read[id];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int id = 0; id < XREADS; id++) begin
      if (fb_free[id]) fb_read_r[id] <= load_read[id];
      if (nx_move[id]) fb_read_r[id] <= nx_read_r[id];
      if (i_beat_valid && (i_beat.id == xid_t'(id))) begin
        fb_data_r[id][i_beat.beat]   <= i_beat.data;
        fb_bfault_r[id][i_beat.beat] <= i_beat.fault;
      end
      if (fb_cancel[id]) fb_bfault_r[id] <= {LINE_BEATS{FAULT_KEY}};
    end
  end

  // forwarding: the registered buffers merged with this cycle's beat
  always_comb begin
    for (int id = 0; id < XREADS; id++) begin
      for (int beat = 0; beat < LINE_BEATS; beat++) begin
        fwd_valid[id][beat] = fb_bvalid_r[id][beat];
        fwd_fault[id][beat] = fb_bfault_r[id][beat];
        fwd_data[id][beat]  = fb_data_r[id][beat];
        if (i_beat_valid && (i_beat.id == xid_t'(id)) && (i_beat.beat == beat_idx_t'(beat))) begin
          fwd_valid[id][beat] = 1'b1;
          fwd_fault[id][beat] = i_beat.fault;
          fwd_data[id][beat]  = i_beat.data;
        end
      end
    end
  end

  // Packets waiting on an ID wait for its next read once there is one, not for the line ahead.
  always_comb begin
    for (int id = 0; id < XREADS; id++) begin
      o_fwd_valid[id] = fwd_valid[id] & {LINE_BEATS{!nx_valid_r[id]}};
    end
  end

  assign o_fwd_data  = fwd_data;
  assign o_fwd_fault = fwd_fault;

  // lane results for L
  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      l_kind_r[lane]  <= lane_fault[lane] ? LANE_FAULT : lane_hit[lane] ? LANE_HIT : LANE_WAIT;
      l_way_r[lane]   <= lane_way[lane];
      l_half_r[lane]  <= i_lookup_pkt[0] ^ 1'(lane);
      l_fault_r[lane] <= lane_fault_code[lane];
      l_id_r[lane]    <= lane_id[lane];
      l_defer_r[lane] <= lane_deferred[lane];
      l_next_r[lane]  <= lane_join[lane] && lane_join_next[lane];
    end
  end

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      o_l_id[lane] = l_id_r[lane];
      o_l_defer[lane] = (l_kind_r[lane] == LANE_WAIT) && l_defer_r[lane];
      o_l_data[lane] = ram_rdata[l_way_r[lane]][l_half_r[lane]];
      o_l_beat_valid[lane] = 2'b11;
      o_l_beat_fault[lane] = {FAULT_NONE, FAULT_NONE};
      if (l_kind_r[lane] == LANE_FAULT) begin
        o_l_data[lane]       = '0;
        o_l_beat_fault[lane] = {l_fault_r[lane], l_fault_r[lane]};
      end else if (l_defer_r[lane]) begin
        o_l_beat_valid[lane] = 2'b00;
      end else if (l_kind_r[lane] == LANE_WAIT) begin
        // A lane that joined the complete line ahead of a next read still takes that line.
        for (int beat = 0; beat < 2; beat++) begin
          o_l_data[lane][AXI_DATA_W*beat+:AXI_DATA_W] = fwd_data[l_id_r[lane]][{
            l_half_r[lane], 1'(beat)
          }];
          o_l_beat_valid[lane][beat] = fwd_valid[l_id_r[lane]][{l_half_r[lane], 1'(beat)}] &&
                                       !(l_next_r[lane] && nx_valid_r[l_id_r[lane]]);
          o_l_beat_fault[lane][beat] = fwd_fault[l_id_r[lane]][{l_half_r[lane], 1'(beat)}];
        end
      end
    end
  end

  // Requests to the external port. The port takes the lower ID first, so of two waiting reads of
  // one kind only the older one is shown, to keep the reads in fetch order.
  // The order bit follows the request kept alone, so a new request always lands behind it without
  // the lookup result, and two requests that start together leave the even ID first.
  always_comb begin
    for (int kind = 0; kind < XREADS / 2; kind++) begin
      even_kept[kind] = fb_req_r[2*kind] && !i_req_issued[2*kind];
      odd_kept[kind] = fb_req_r[2*kind+1] && !i_req_issued[2*kind+1];
      older_nxt[kind] = (even_kept[kind] && odd_kept[kind]) ? older_r[kind] : odd_kept[kind];
      o_req_valid[2*kind]   = fb_req_r[2*kind] && !(fb_req_r[2*kind+1] && older_r[kind]) &&
                              !req_gate[2*kind];
      o_req_valid[2*kind+1] = fb_req_r[2*kind+1] && !(fb_req_r[2*kind] && !older_r[kind]) &&
                              !req_gate[2*kind+1];
    end
    for (int id = 0; id < XREADS; id++) begin
      o_req[id] = nx_valid_r[id] ? nx_read_r[id] : fb_read_r[id];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      older_r <= '0;
    end else begin
      older_r <= older_nxt;
    end
  end

  // A prefetch that a lookup joined and a deferred miss hold up the fetch just like a demand read,
  // so they count as waiting too. A restart drops every packet that joined a prefetch, and a
  // lookup whose packet is dropped when it lands joins nothing, so a Q-Channel stop can still drop
  // that read and o_qactive does not wait for it.
  always_comb begin
    fb_wanted_nxt = fb_wanted_r;
    nx_wanted_nxt = nx_wanted_r;
    for (int id = DEMAND; id < XREADS; id++) begin
      if (i_restart) begin
        fb_wanted_nxt[id] = 1'b0;
        nx_wanted_nxt[id] = 1'b0;
      end
    end
    for (int id = 0; id < XREADS; id++) begin
      if (fb_alloc[id]) fb_wanted_nxt[id] = (id < DEMAND);
      if (nx_alloc[id]) nx_wanted_nxt[id] = 1'b0;
    end
    for (int lane = 0; lane < 2; lane++) begin
      if (i_lookup[lane] && !i_lookup_drop[lane] && lane_join[lane]) begin
        if (lane_join_next[lane]) nx_wanted_nxt[lane_join_id[lane]] = 1'b1;
        else fb_wanted_nxt[lane_join_id[lane]] = 1'b1;
      end
    end
    for (int id = 0; id < XREADS; id++) begin
      if (nx_move[id]) fb_wanted_nxt[id] = nx_wanted_nxt[id];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fb_wanted_r <= '0;
      nx_wanted_r <= '0;
    end else begin
      fb_wanted_r <= fb_wanted_nxt;
      nx_wanted_r <= nx_wanted_nxt;
    end
  end

  assign o_demand_waiting = (|(fb_req_r & req_wanted) || |defer_valid_r) && !i_run;

  // Only a busy buffer is covered, and a busy one is never allocated or given a deferred miss, so
  // its request bit needs no lookup result. This keeps the tag compare off the register read data.
  assign o_inv_busy = |fb_inv_wait_r || |nx_inv_wait_r ||
                      |(fb_cover_now & ~(fb_req_kept & ~nx_valid_r)) ||
                      |(nx_cover_now & ~fb_req_kept);

  // assertions
`ifndef SYNTHESIS
  for (genvar id = 0; id < XREADS; id++) begin : g_read_checks
    if (id < DEMAND) begin : g_demand
      a_req_held :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (o_req_valid[id] && !i_req_issued[id]) |=> (o_req_valid[id] && $stable(
          o_req[id]
      )));
    end else begin : g_prefetch
      a_presented_held :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_req_held[id] |-> (o_req_valid[id] && (o_req[id] == $past(
          o_req[id]
      ))));
      a_stop_presents_nothing_new :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_pf_stop && !i_req_held[id]) |-> !o_req_valid[id]);
      a_killed_presents_nothing_new :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (req_killed[id] && !i_req_held[id]) |-> !o_req_valid[id]);
      a_stop_drops_unpresented :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_pf_stop && fb_req_r[id] && !i_req_held[id] && !req_killed[id] && !nx_move[id]) |=>
        !fb_req_r[id]);
      // A read held on AR from before the stop goes on the bus, so a lookup in the release cycle
      // may join it.
      a_park_stop_has_no_join :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_pf_stop && fb_req_r[id] && !i_req_held[id]) |-> !req_join[id]);
      a_next_behind_full_line :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (nx_valid_r[id] && fb_busy_r[id]) |-> fb_full[id]);
      a_next_alloc_free :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) nx_alloc[id] |-> nx_free[id]);
      a_next_move_keeps_id :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) nx_move[id] |-> fb_id_busy_r[id]);
      a_restart_ends_join :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_restart |=> !(fb_wanted_r[id] || nx_wanted_r[id]));
      a_next_beats_held :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_beat_valid && (i_beat.id == xid_t'(id))) |-> !nx_valid_r[id]);
    end
    a_issue_requested :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req_issued[id] |-> o_req_valid[id]);
    a_alloc_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) fb_alloc[id] |-> fb_free[id]);
    a_read_kept_on_id :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (fb_id_busy_r[id] && fb_id_busy_nxt[id]) |=> $stable(
        o_req[id]
    ));
    a_beat_expected :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_beat_valid && (i_beat.id == xid_t'(id))) |->
      (fb_busy_r[id] && !fb_req_r[id] && !fb_bvalid_r[id][i_beat.beat]));
  end
  a_install_complete_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_install |-> (fb_full[wr_id_r] && fb_clean[wr_id_r] &&
                    !(fb_req_r[wr_id_r] && !nx_valid_r[wr_id_r]) &&
                    !fb_cover_now[wr_id_r] && !fb_kill_now[wr_id_r]));

  // Cycles in which a miss has waited deferred since the external port freed a demand read, or
  // the cache cancelled it, while that buffer was not allocated again. A restart drops the
  // deferred misses, so the count starts again. The bound covers a line write already under way,
  // the line of buffer 0 and then the line of the freed buffer.
  localparam int unsigned DEFER_BOUND = 10;

  logic                   defer_waiting;
  logic [DEMAND-1:0]      defer_released_r;
  logic [DEMAND-1:0][3:0] defer_age_r;

  assign defer_waiting = (defer_valid_r != '0) && !i_restart;

  always_ff @(posedge i_clk) begin
    for (int id = 0; id < DEMAND; id++) begin
      if (!i_rst_n || fb_alloc[id]) begin
        defer_released_r[id] <= 1'b0;
        defer_age_r[id]      <= '0;
      end else if (i_read_free[id] || fb_cancel[id]) begin
        defer_released_r[id] <= 1'b1;
        defer_age_r[id]      <= 4'(defer_waiting);
      end else if (!defer_waiting) begin
        defer_age_r[id] <= '0;
      end else if (defer_released_r[id] && (defer_age_r[id] != '1)) begin
        defer_age_r[id] <= defer_age_r[id] + 4'd1;
      end
    end
  end

  for (genvar id = 0; id < DEMAND; id++) begin : g_defer_checks
    a_deferred_miss_served :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      defer_released_r[id] |-> (defer_age_r[id] <= 4'(DEFER_BOUND)));
  end

  a_no_lookup_while_deferred :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_lookup != 2'b00) |-> o_lookup_ok);
  a_defer_only_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    lane_defer[0] |-> !(fb_free[0] || fb_free[1]));
  a_one_way_hits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(&bank_hit[0]) && !(&bank_hit[1]));
  a_last_beat_flagged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_beat_valid |-> (i_beat.last == ((fb_bvalid_r[i_beat.id] | (4'b1 << i_beat.beat)) == 4'hf)));
  a_writer_holds_full_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_active_r |-> (fb_busy_r[wr_id_r] && fb_full[wr_id_r]));
  a_write_never_meets_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(|(wr_half & read_half)));
  a_prefetch_dropped_for_miss :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_pf_valid && pf_drop && !pf_present) |->
    ((lane_miss[0] && (lane_line[0] == i_pf.line)) ||
     (lane_miss[1] && (lane_line[1] == i_pf.line))));
  a_granted_entry_not_reloaded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(|(defer_grant & lane_defer)));
  a_inv_busy_while_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (|fb_inv_wait_r || |nx_inv_wait_r) |-> o_inv_busy);
  a_demand_has_no_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) nx_valid_r[DEMAND-1:0] == '0);
`endif

endmodule
