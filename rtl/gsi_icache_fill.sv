// Instruction cache line buffers
// Every read ID owns a buffer that collects the beats of its read, forwards them to the fetch
// buffer and hands a complete, clean line to the line writer. A prefetch ID can take its next read
// while its buffer still holds a complete line: the read waits in a next entry, and its beats are
// held in the external port until the line is gone. The buffers present their reads to the port in
// fetch order and drop prefetch reads that a stop or a park leaves unwanted.
module gsi_icache_fill
  import gsi_pkg::*;
(
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  logic       [          1:0]                 i_lookup,
    input  logic       [          1:0]                 i_lookup_drop,
    input  logic                                       i_restart,
    input  logic                                       i_inv_valid,
    input  cache_inv_t                                 i_inv,
    input  logic       [KEY_SLOTS-1:0]                 i_zeroize,
    input  logic       [          1:0]                 i_lane_join,
    input  xid_t       [          1:0]                 i_lane_join_id,
    input  logic       [          1:0]                 i_lane_join_next,
    input  logic       [          1:0]                 i_lane_alloc,
    input  xid_t       [          1:0]                 i_lane_alloc_id,
    input  xread_t     [   XREADS-1:0]                 i_load_read,
    input  logic       [          1:0]                 i_defer_grant,
    input  logic       [          1:0]                 i_defer_alloc,
    input  xid_t       [          1:0]                 i_defer_alloc_id,
    input  logic       [          1:0]                 i_defer_covered_now,
    input  logic       [          1:0]                 i_defer_killed_now,
    input  logic                                       i_pf_alloc,
    input  logic                                       i_pf_next,
    input  xid_t                                       i_pf_id,
    input  logic                                       i_wr_active,
    input  xid_t                                       i_wr_id,
    input  logic                                       i_wr_abort,
    input  logic                                       i_wr_install,
    input  logic                                       i_wr_start,
    input  xid_t                                       i_wr_start_id,
    input  logic                                       i_victim_ok,
    output beat_t      [   XREADS-1:0][LINE_BEATS-1:0] o_fwd_data,
    output logic       [   XREADS-1:0][LINE_BEATS-1:0] o_fwd_valid,
    output fault_e     [   XREADS-1:0][LINE_BEATS-1:0] o_fwd_fault,
    output logic       [   XREADS-1:0][LINE_BEATS-1:0] o_line_valid,
    output logic                                       o_inv_busy,
    output logic       [   XREADS-1:0]                 o_req_valid,
    output xread_t     [   XREADS-1:0]                 o_req,
    input  logic       [   XREADS-1:0]                 i_req_issued,
    input  logic       [   XREADS-1:0]                 i_read_free,
    input  logic       [   XREADS-1:0]                 i_req_held,
    output logic       [   XREADS-1:0]                 o_beat_hold,
    input  logic                                       i_pf_stop,
    input  logic                                       i_beat_valid,
    input  xbeat_t                                     i_beat,
    input  logic                                       i_run,
    output logic       [   XREADS-1:0]                 o_fb_busy,
    output logic       [   XREADS-1:0]                 o_fb_req,
    output xread_t     [   XREADS-1:0]                 o_fb_read,
    output beat_t      [   XREADS-1:0][LINE_BEATS-1:0] o_fb_data,
    output logic       [   XREADS-1:0]                 o_fb_full,
    output logic       [   XREADS-1:0]                 o_fb_clean,
    output logic       [   XREADS-1:0]                 o_fb_live,
    output logic       [   XREADS-1:0]                 o_fb_free,
    output logic       [   XREADS-1:0]                 o_fb_cover_now,
    output logic       [   XREADS-1:0]                 o_fb_kill_now,
    output logic       [   XREADS-1:0]                 o_fb_alloc,
    output logic       [   XREADS-1:0]                 o_fb_cancel,
    output logic       [   XREADS-1:0]                 o_nx_valid,
    output xread_t                                     o_nx_read          [XREADS],
    output logic       [   XREADS-1:0]                 o_nx_live,
    output logic       [   XREADS-1:0]                 o_nx_free,
    output logic       [   XREADS-1:0]                 o_req_wanted
);

  localparam int unsigned DEMAND = 2;

  // line buffers, one per read ID
  logic   [  XREADS-1:0]                 fb_busy_r;
  logic   [  XREADS-1:0]                 fb_busy_nxt;
  logic   [  XREADS-1:0]                 fb_id_busy_r;
  logic   [  XREADS-1:0]                 fb_id_busy_nxt;
  logic   [  XREADS-1:0]                 fb_req_r;
  logic   [  XREADS-1:0]                 fb_req_nxt;
  logic   [  XREADS-1:0]                 fb_covered_r;
  logic   [  XREADS-1:0]                 fb_covered_nxt;
  logic   [  XREADS-1:0]                 fb_killed_r;
  logic   [  XREADS-1:0]                 fb_killed_nxt;
  logic   [  XREADS-1:0]                 fb_inv_wait_r;
  logic   [  XREADS-1:0]                 fb_inv_wait_nxt;
  xread_t [  XREADS-1:0]                 fb_read_r;
  logic   [  XREADS-1:0][LINE_BEATS-1:0] fb_bvalid_r;
  logic   [  XREADS-1:0][LINE_BEATS-1:0] fb_bvalid_nxt;
  fault_e [  XREADS-1:0][LINE_BEATS-1:0] fb_bfault_r;
  beat_t  [  XREADS-1:0][LINE_BEATS-1:0] fb_data_r;
  logic   [  XREADS-1:0]                 fb_clean;
  logic   [  XREADS-1:0]                 fb_full;
  logic   [  XREADS-1:0]                 fb_live;
  logic   [  XREADS-1:0]                 fb_free;
  logic   [  XREADS-1:0]                 fb_cover_now;
  logic   [  XREADS-1:0]                 fb_kill_now;
  logic   [  XREADS-1:0]                 fb_alloc;
  logic   [  XREADS-1:0]                 fb_cancel;
  logic   [  XREADS-1:0]                 fb_cancel_own;
  logic   [  XREADS-1:0]                 fb_req_kept;
  logic   [  XREADS-1:0]                 fb_wanted_r;
  logic   [  XREADS-1:0]                 fb_wanted_nxt;
  beat_t  [  XREADS-1:0][LINE_BEATS-1:0] fwd_data;
  logic   [  XREADS-1:0][LINE_BEATS-1:0] fwd_valid;
  fault_e [  XREADS-1:0][LINE_BEATS-1:0] fwd_fault;

  // next read of a prefetch ID, queued behind the complete line still in its buffer
  logic   [  XREADS-1:0]                 nx_valid_r;
  logic   [  XREADS-1:0]                 nx_valid_nxt;
  xread_t                                nx_read_r       [XREADS];
  logic   [  XREADS-1:0]                 nx_covered_r;
  logic   [  XREADS-1:0]                 nx_covered_nxt;
  logic   [  XREADS-1:0]                 nx_killed_r;
  logic   [  XREADS-1:0]                 nx_killed_nxt;
  logic   [  XREADS-1:0]                 nx_wanted_r;
  logic   [  XREADS-1:0]                 nx_wanted_nxt;
  logic   [  XREADS-1:0]                 nx_inv_wait_r;
  logic   [  XREADS-1:0]                 nx_inv_wait_nxt;
  logic   [  XREADS-1:0]                 nx_live;
  logic   [  XREADS-1:0]                 nx_free;
  logic   [  XREADS-1:0]                 nx_alloc;
  logic   [  XREADS-1:0]                 nx_move;
  logic   [  XREADS-1:0]                 nx_cover_now;
  logic   [  XREADS-1:0]                 nx_kill_now;

  // the request of each ID belongs to its next read when it has one
  logic   [  XREADS-1:0]                 req_killed;
  logic   [  XREADS-1:0]                 req_wanted;
  logic   [  XREADS-1:0]                 req_join;
  logic   [  XREADS-1:0]                 req_gate;
  logic   [  XREADS-1:0]                 stop_drop;
  logic   [  XREADS-1:0]                 park_gone;
  logic   [  XREADS-1:0]                 late_drop_r;
  logic   [  XREADS-1:0]                 late_drop_nxt;

  // order of waiting requests, per kind: set when the odd ID holds the older one
  logic   [XREADS/2-1:0]                 older_r;
  logic   [XREADS/2-1:0]                 older_nxt;
  logic   [XREADS/2-1:0]                 even_kept;
  logic   [XREADS/2-1:0]                 odd_kept;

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
      fb_cover_now[id] = fb_busy_r[id] && i_inv_valid &&
                         (i_inv.inv_all || (i_inv.inv_line && (fb_read_r[id].line == i_inv.line)));
      fb_kill_now[id] = fb_busy_r[id] && fb_read_r[id].encrypted &&
                        i_zeroize[fb_read_r[id].key_slot];
      fb_alloc[id] = 1'b0;
    end
    for (int lane = 0; lane < 2; lane++) begin
      if (i_lane_alloc[lane]) fb_alloc[i_lane_alloc_id[lane]] = 1'b1;
    end
    for (int entry = 0; entry < 2; entry++) begin
      if (i_defer_alloc[entry]) fb_alloc[i_defer_alloc_id[entry]] = 1'b1;
    end
    if (i_pf_alloc && !i_pf_next) fb_alloc[i_pf_id] = 1'b1;
  end

  // next reads
  always_comb begin
    for (int id = 0; id < XREADS; id++) begin
      nx_live[id] = nx_valid_r[id] && !nx_covered_r[id] && !nx_killed_r[id] && !park_gone[id];
      nx_free[id] = (id >= DEMAND) && !fb_id_busy_r[id] && fb_busy_r[id] && fb_full[id] &&
                    !nx_valid_r[id];
      nx_alloc[id] = i_pf_alloc && i_pf_next && (i_pf_id == xid_t'(id));
      nx_move[id] = nx_valid_r[id] && !fb_busy_r[id];
      nx_cover_now[id] = nx_valid_r[id] && i_inv_valid &&
                         (i_inv.inv_all || (i_inv.inv_line && (nx_read_r[id].line == i_inv.line)));
      nx_kill_now[id] = nx_valid_r[id] && nx_read_r[id].encrypted &&
                        i_zeroize[nx_read_r[id].key_slot];
    end
  end

  // The beats of a next read stay in the port until the read has moved into its buffer.
  assign o_beat_hold = nx_valid_r;

  // Prefetch stops and kills. A request that the port is holding on AR stays. A killed request of
  // either kind leaves the port and takes the kill path, because the port can hold a shown read
  // back for the spacing of encrypted reads and would then issue it under an empty slot. Any other
  // prefetch request is dropped. A Q-Channel stop keeps a read that the fetch waits for, but a
  // park keeps none, and no lookup can join a read that it drops.
  always_comb begin
    for (int id = 0; id < XREADS; id++) begin
      req_killed[id] = nx_valid_r[id] ? (nx_killed_r[id] || nx_kill_now[id]) :
                                        (fb_killed_r[id] || fb_kill_now[id]);
      req_wanted[id] = nx_valid_r[id] ? nx_wanted_r[id] : fb_wanted_r[id];
      req_join[id] = 1'b0;
      for (int lane = 0; lane < 2; lane++) begin
        if (i_lookup[lane] && !i_lookup_drop[lane] && i_lane_join[lane] &&
            (i_lane_join_id[lane] == xid_t'(id)) &&
            (i_lane_join_next[lane] == nx_valid_r[id])) begin
          req_join[id] = 1'b1;
        end
      end
      req_gate[id] = !i_req_held[id] &&
                     (req_killed[id] || ((id >= DEMAND) &&
                                         (i_pf_stop || late_drop_r[id] ||
                                          (!i_run && !req_wanted[id]))));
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
      if (i_wr_active && (i_wr_id == xid_t'(id)) && (i_wr_abort || i_wr_install)) begin
        fb_busy_nxt[id] = 1'b0;
      end

      // With both ways locked the line is forwarded but never installed.
      if (i_wr_start && !i_victim_ok && (i_wr_start_id == xid_t'(id))) fb_busy_nxt[id] = 1'b0;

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
        fb_inv_wait_nxt[id] = nx_inv_wait_r[id] || (nx_cover_now[id] && !fb_req_kept[id]);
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
      if (i_defer_alloc[entry]) begin
        fb_covered_nxt[i_defer_alloc_id[entry]] = i_defer_covered_now[entry];
        fb_killed_nxt[i_defer_alloc_id[entry]]  = i_defer_killed_now[entry];
      end
    end

    // A killed read that the external port is not holding on AR (a request taken off the port, or
    // a deferred miss just given its buffer) never goes on the bus. Its beats complete here with
    // the key fault, so the bundles waiting for it see the fault and no read appears under an empty
    // slot.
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
      if (i_defer_grant[entry] && i_defer_killed_now[entry])
        fb_cancel[i_defer_alloc_id[entry]] = 1'b1;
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
    end else begin
      fb_busy_r     <= fb_busy_nxt;
      fb_id_busy_r  <= fb_id_busy_nxt;
      fb_req_r      <= fb_req_nxt;
      fb_covered_r  <= fb_covered_nxt;
      fb_killed_r   <= fb_killed_nxt;
      fb_inv_wait_r <= fb_inv_wait_nxt;
      fb_bvalid_r   <= fb_bvalid_nxt;
    end
  end

  always_comb begin
    nx_valid_nxt    = nx_valid_r;
    nx_covered_nxt  = nx_covered_r | nx_cover_now;
    nx_killed_nxt   = nx_killed_r | nx_kill_now;
    nx_inv_wait_nxt = nx_inv_wait_r | (nx_cover_now & ~fb_req_kept);
    for (int id = 0; id < XREADS; id++) begin
      if (nx_move[id] || stop_drop[id]) begin
        nx_valid_nxt[id]    = 1'b0;
        nx_inv_wait_nxt[id] = 1'b0;
      end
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
        if (nx_free[id]) nx_read_r[id] <= i_load_read[id];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int id = 0; id < XREADS; id++) begin
      if (fb_free[id]) fb_read_r[id] <= i_load_read[id];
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
      if (i_lookup[lane] && !i_lookup_drop[lane] && i_lane_join[lane]) begin
        if (i_lane_join_next[lane]) nx_wanted_nxt[i_lane_join_id[lane]] = 1'b1;
        else fb_wanted_nxt[i_lane_join_id[lane]] = 1'b1;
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

  // Only a busy buffer is covered, and a busy one is never allocated or given a deferred miss, so
  // its request bit needs no lookup result. This keeps the tag compare off the register read data.
  assign o_inv_busy = |fb_inv_wait_r || |nx_inv_wait_r ||
                      |(fb_cover_now & ~(fb_req_kept & ~nx_valid_r)) ||
                      |(nx_cover_now & ~fb_req_kept);


  // buffer state for the lookup, the line writer and L
  assign o_line_valid = fwd_valid;
  assign o_fb_busy = fb_busy_r;
  assign o_fb_req = fb_req_r;
  assign o_fb_read = fb_read_r;
  assign o_fb_data = fb_data_r;
  assign o_fb_full = fb_full;
  assign o_fb_clean = fb_clean;
  assign o_fb_live = fb_live;
  assign o_fb_free = fb_free;
  assign o_fb_cover_now = fb_cover_now;
  assign o_fb_kill_now = fb_kill_now;
  assign o_fb_alloc = fb_alloc;
  assign o_fb_cancel = fb_cancel;
  assign o_nx_valid = nx_valid_r;
  assign o_nx_read = nx_read_r;
  assign o_nx_live = nx_live;
  assign o_nx_free = nx_free;
  assign o_req_wanted = req_wanted;

  // assertions
`ifndef SYNTHESIS
  for (genvar id = 0; id < XREADS; id++) begin : g_read_checks
    if (id < DEMAND) begin : g_demand
      // A shown request stays until it issues unless a kill takes it off the port.
      a_req_held :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (o_req_valid[id] && !i_req_issued[id]) |=>
        ((o_req_valid[id] && $stable(
          o_req[id]
      )) || (req_killed[id] && !i_req_held[id])));
      a_killed_cancelled :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (fb_req_r[id] && req_killed[id] && !i_req_held[id]) |=>
        (!o_req_valid[id] && !fb_req_r[id] && fb_killed_r[id] && fb_full[id] &&
         (fb_bfault_r[id] == {LINE_BEATS{FAULT_KEY}})));
    end else begin : g_prefetch
      a_presented_held :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_req_held[id] |-> (o_req_valid[id] && (o_req[id] == $past(
          o_req[id]
      ))));
      a_stop_presents_nothing_new :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_pf_stop && !i_req_held[id]) |-> !o_req_valid[id]);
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
    a_killed_presents_nothing_new :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (req_killed[id] && !i_req_held[id]) |-> !o_req_valid[id]);
    a_issue_requested :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req_issued[id] |-> o_req_valid[id]);
    a_alloc_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) fb_alloc[id] |-> fb_free[id]);
    a_inv_wait_has_next :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) nx_inv_wait_r[id] |-> nx_valid_r[id]);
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
  a_last_beat_flagged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_beat_valid |-> (i_beat.last == ((fb_bvalid_r[i_beat.id] | (4'b1 << i_beat.beat)) == 4'hf)));
  a_inv_busy_while_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (|fb_inv_wait_r || |nx_inv_wait_r) |-> o_inv_busy);
  a_demand_has_no_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) nx_valid_r[DEMAND-1:0] == '0);
`endif

endmodule
