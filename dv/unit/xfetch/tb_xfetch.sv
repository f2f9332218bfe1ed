// Unit testbench of the external fetch port, the keystream engine and the Q-Channel

module tb_xfetch;
  import gsi_pkg::*;
  import gsi_model_pkg::ctr_keystream;

  localparam int HALF_PERIOD = 5;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int KS_LATENCY = KS_STAGES;

  // clock, reset and watchdog
  logic clk;
  logic rst_n;
  int   cycle;
  int   errors;

  initial begin
    rst_n = 1'b0;
    clk   = 1'b0;
    forever #HALF_PERIOD clk = ~clk;
  end

  // DUT
  logic       [   XREADS-1:0]                 req_valid;
  xread_t     [   XREADS-1:0]                 req;
  logic       [   XREADS-1:0]                 req_issued;
  logic       [   XREADS-1:0]                 read_free;
  logic                                       run;
  logic                                       outstanding;
  logic                                       ks_issue_valid;
  xread_t                                     ks_issue;
  logic       [   XREADS-1:0][LINE_BEATS-1:0] ks_done;
  logic       [   XREADS-1:0][LINE_BEATS-1:0] ks_killed;
  beat_t      [   XREADS-1:0][LINE_BEATS-1:0] ks_data;
  logic                                       key_write_valid;
  key_write_t                                 key_write;
  logic       [KEY_SLOTS-1:0]                 zeroize;
  logic       [KEY_SLOTS-1:0]                 key_loaded;
  logic       [KEY_SLOTS-1:0]                 key_zeroized;
  xid_t                                       arid;
  logic       [         31:0]                 araddr;
  logic       [          7:0]                 arlen;
  logic       [          2:0]                 arsize;
  logic       [          1:0]                 arburst;
  logic       [          3:0]                 arcache;
  logic       [          2:0]                 arprot;
  logic                                       arvalid;
  logic                                       arready;
  xid_t                                       rid;
  beat_t                                      rdata;
  logic       [          1:0]                 rresp;
  logic                                       rlast;
  logic                                       rvalid;
  logic                                       rready;
  logic                                       beat_valid;
  xbeat_t                                     beat;
  logic                                       qreq_n;
  logic                                       qaccept_n;
  logic                                       qdeny;
  logic                                       qactive;
  logic                                       stopped;
  logic                                       demand_waiting;

  logic [XREADS-1:0] req_held;
  logic [XREADS-1:0] beat_hold;
  logic [XREADS-1:0] hold_before;  // beat_hold in the cycle before the one that ends

  always @(posedge clk) hold_before <= beat_hold;

  gsi_xfetch #(
      .KEYSTREAM_EN(1'b1)
  ) u_xfetch (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_req_valid     (req_valid),
      .i_req           (req),
      .o_req_issued    (req_issued),
      .o_read_free     (read_free),
      .o_req_held      (req_held),
      .i_beat_hold     (beat_hold),
      .i_run           (run),
      .o_outstanding   (outstanding),
      .o_ks_issue_valid(ks_issue_valid),
      .o_ks_issue      (ks_issue),
      .i_ks_done       (ks_done),
      .i_ks_killed     (ks_killed),
      .i_ks_data       (ks_data),
      .o_m_arid        (arid),
      .o_m_araddr      (araddr),
      .o_m_arlen       (arlen),
      .o_m_arsize      (arsize),
      .o_m_arburst     (arburst),
      .o_m_arcache     (arcache),
      .o_m_arprot      (arprot),
      .o_m_arvalid     (arvalid),
      .i_m_arready     (arready),
      .i_m_rid         (rid),
      .i_m_rdata       (rdata),
      .i_m_rresp       (rresp),
      .i_m_rlast       (rlast),
      .i_m_rvalid      (rvalid),
      .o_m_rready      (rready),
      .o_beat_valid    (beat_valid),
      .o_beat          (beat)
  );

  gsi_keystream u_keystream (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_key_write_valid(key_write_valid),
      .i_key_write      (key_write),
      .i_zeroize        (zeroize),
      .i_key_size       ('0),
      .o_key_started    (),
      .o_key_loaded     (key_loaded),
      .o_key_zeroized   (key_zeroized),
      .i_issue_valid    (ks_issue_valid),
      .i_issue          (ks_issue),
      .o_entry_done     (ks_done),
      .o_entry_killed   (ks_killed),
      .o_entry_data     (ks_data)
  );

  gsi_qchannel u_qchannel (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_qreq_n        (qreq_n),
      .i_outstanding   (outstanding),
      .i_demand_waiting(demand_waiting),
      .o_qaccept_n     (qaccept_n),
      .o_qdeny         (qdeny),
      .o_qactive       (qactive),
      .o_run           (run),
      .o_stopped       (stopped)
  );

  task automatic expect_true(bit condition, string message);
    if (!condition) begin
      errors++;
      if (errors < 30) $display("ERROR cycle %0d: %s", cycle, message);
    end
  endtask

  // memory contents, a function of the address
  function automatic bit [63:0] memory_beat(bit [31:0] addr);
    return {addr ^ 32'h5A3C_96E1, ~addr + 32'h0101_0101};
  endfunction

  // knobs
  int request_weight;  // per free ID and cycle, in percent
  int encrypt_weight;
  int arready_weight;
  int latency_min;
  int latency_max;
  int gap_weight;  // chance of an idle cycle between beats of one read
  int error_weight;  // per beat, in thousandths
  int zeroize_weight;  // per cycle, in hundred-thousandths
  bit zeroize_in_fill;  // zeroize a loaded slot once a read under it has its first beat in
  int qreq_weight;  // per cycle, in thousandths
  int hold_weight;  // per prefetch ID and cycle, in percent
  int pick_mode;  // responder: 0 any due read, 1 issue order, 2 lowest ID first
  bit scripted;  // directed tests drive requests themselves

  // key slots, from the key writes of the testbench
  bit [KEY_SLOTS-1:0][79:0] keys;
  bit [KEY_SLOTS-1:0] keys_dead;

  // Reads as seen on the bus. The checker keeps the expected beats, the responder the beats
  // still to send.
  typedef struct {
    bit        active;
    int        issued;
    bit [31:0] addr;             // critical beat
    bit        encrypted;
    bit        slot;
    bit [31:0] nonce;
    bit [79:0] key;
    bit        killed_at_issue;
    int        received;
    int        sent;
    bit [3:0]  error;
    int        next_time;
  } read_t;

  read_t reads[XREADS];
  logic  qaccept_n_d;
  bit    reset_seen;
  logic [XREADS-1:0] issued_seen;
  logic [XREADS-1:0] freed_seen;
  int    zeroize_cycle[KEY_SLOTS];
  int    order[$];

  // Q-Channel bookkeeping
  int qreq_fell;
  int qreq_rose;
  int last_rlast;
  int accepts;
  int exits;

  // statistics
  int beats_out;
  int beats_killed;
  int beats_error;
  int beats_reordered;
  int last_beat_id;

  // latency probe: cycles from the issue of the demand read on ID 0 to each of its beats
  int probe_issue;
  int probe_times[$];
  bit probe_on;

  function automatic void model_reset();
    foreach (reads[id]) reads[id].active = 1'b0;
    order.delete();
    for (int slot = 0; slot < KEY_SLOTS; slot++) zeroize_cycle[slot] = -1;
    last_rlast = -100;
    qreq_fell  = -100;
    qreq_rose  = -100;
  endfunction

  // Is a beat on o_beat in cycle now killed? A zeroize in cycle z kills the entries from cycle
  // z+1, and the beat left its buffer a cycle before it shows.
  function automatic bit beat_killed(int id, int now);
    int z;
    if (!reads[id].encrypted) return 1'b0;
    if (reads[id].killed_at_issue) return 1'b1;
    z = zeroize_cycle[reads[id].slot];
    return z >= reads[id].issued && z <= now - 2;
  endfunction

  // Could the next beat of a read leave in cycle now? Counts are those before the current edge.
  function automatic bit head_ready(int id, int now);
    int pos;
    pos = reads[id].sent;
    // called at the edge for the cycle before the one that ends
    if (hold_before[id]) return 1'b0;
    if (!reads[id].active || pos >= 4 || reads[id].received <= pos) return 1'b0;
    if (!reads[id].encrypted || reads[id].error[pos] || beat_killed(id, now + 1)) return 1'b1;
    return now >= reads[id].issued + KS_LATENCY + pos;
  endfunction

  // requester, checker and responder, all sampled at the clock edge
  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: no end after %0d cycles", cycle);
    if (!rst_n) begin
      // The beat output is internal and only reset by the first edge of the reset.
      expect_true(!arvalid && !rready, "ARVALID or RREADY high in reset");
      expect_true(!beat_valid || !reset_seen, "beat out after the first reset edge");
      reset_seen = 1'b1;
    end else begin
      // address channel
      expect_true(rready, "RREADY low out of reset");
      if (arvalid) begin
        expect_true(
            arlen == 8'd3 && arsize == 3'd3 && arburst == 2'b10 && arcache == 4'b0010
                    && arprot == 3'b100,
            "AR attributes");
        expect_true(araddr == {req[arid].line, req[arid].beat, 3'b000}, "AR address");
        expect_true(req_valid[arid], "AR without a request");
        expect_true(!reads[arid].active, "AR on an ID in use");
      end
      if (arvalid && arready) begin
        xread_t r;
        r = req[arid];
        expect_true(req_issued == (4'b1 << arid), "issued pulse");
        issued_seen[arid] = 1'b1;
        reads[arid].active = 1'b1;
        reads[arid].issued = cycle;
        reads[arid].addr = araddr;
        reads[arid].encrypted = r.encrypted;
        reads[arid].slot = r.key_slot;
        reads[arid].nonce = r.nonce;
        reads[arid].key = keys[r.key_slot];
        reads[arid].killed_at_issue = r.encrypted && (keys_dead[r.key_slot] || zeroize[r.key_slot]);
        reads[arid].received = 0;
        reads[arid].sent = 0;
        reads[arid].error = '0;
        reads[arid].next_time = cycle + $urandom_range(latency_min, latency_max);
        order.push_back(int'(arid));
        if (probe_on) probe_issue = cycle;
      end else begin
        expect_true(req_issued == '0, "issued pulse without a transfer");
      end

      // One beat leaves whenever a read had its next beat ready in the cycle before, from the
      // lowest such ID.
      begin
        int expected_id;
        expected_id = -1;
        for (int id = XREADS - 1; id >= 0; id--) if (head_ready(id, cycle - 1)) expected_id = id;
        if (expected_id < 0) begin
          expect_true(!beat_valid, "beat out with none ready");
        end else begin
          expect_true(
              beat_valid && int'(beat.id) == expected_id, $sformatf(
              "beat of ID %0d expected, seen valid %0b ID %0d", expected_id, beat_valid, beat.id));
        end
      end

      // data channel
      if (rvalid) begin
        reads[rid].received++;
        if (rresp[1]) reads[rid].error[reads[rid].received-1] = 1'b1;
        if (rlast) last_rlast = cycle;
      end

      // beats out
      if (beat_valid) begin
        int        id;
        int        pos;
        bit [31:0] addr;
        bit [63:0] expected;
        id   = int'(beat.id);
        pos  = reads[id].sent;
        addr = {reads[id].addr[31:5], 2'(reads[id].addr[4:3] + pos), 3'b000};
        expect_true(reads[id].active && pos < 4, $sformatf("beat on idle ID %0d", id));
        expect_true(pos < reads[id].received, "beat out before it came in");
        expect_true(beat.beat == addr[4:3], $sformatf(
                    "ID %0d beat index %0d, expected %0d", id, beat.beat, addr[4:3]));
        expect_true(beat.last == (pos == 3), "last flag");
        if (beat_killed(id, cycle)) begin
          expect_true(beat.fault == FAULT_KEY && beat.data == '0, $sformatf(
                      "ID %0d position %0d: fault %0d, expected key", id, pos, beat.fault));
          beats_killed++;
        end else if (reads[id].error[pos]) begin
          expect_true(beat.fault == FAULT_BUS, $sformatf(
                      "ID %0d position %0d: fault %0d, expected bus error", id, pos, beat.fault));
          beats_error++;
        end else begin
          expected = memory_beat(addr);
          if (reads[id].encrypted) begin
            expect_true(cycle - 1 >= reads[id].issued + KS_LATENCY + pos,
                        "beat out before its keystream");
          end
          expect_true(beat.fault == FAULT_NONE && beat.data == expected, $sformatf(
                      "ID %0d position %0d at %08h: %016h fault %0d, expected %016h",
                      id,
                      pos,
                      addr,
                      beat.data,
                      beat.fault,
                      expected
                      ));
        end
        if (id != last_beat_id) beats_reordered++;
        last_beat_id = id;
        reads[id].sent++;
        beats_out++;
        if (probe_on && id == 0) probe_times.push_back(cycle - probe_issue);
      end

      // release: not before the last beat is out and the last keystream block is done
      for (int id = 0; id < XREADS; id++) begin
        if (read_free[id]) begin
          expect_true(reads[id].active && reads[id].sent == 4, $sformatf(
                      "ID %0d freed with %0d beats out", id, reads[id].sent));
          if (reads[id].encrypted) begin
            expect_true(cycle >= reads[id].issued + KS_LATENCY + 3, $sformatf(
                        "ID %0d freed before its keystream", id));
          end
          reads[id].active = 1'b0;
          freed_seen[id]   = 1'b1;
        end
      end

      // zeroize
      for (int slot = 0; slot < KEY_SLOTS; slot++) begin
        if (zeroize[slot]) begin
          if (zeroize_cycle[slot] < 0) zeroize_cycle[slot] = cycle;
          keys_dead[slot] = 1'b1;
        end
      end

      // Q-Channel
      expect_true(!qdeny, "QDENY high");
      expect_true(qactive == demand_waiting, "QACTIVE");
      expect_true(stopped == !qaccept_n, "stopped flag");
      if (!qaccept_n) begin
        expect_true(!outstanding && !arvalid, "read outstanding while stopped");
        foreach (reads[id]) begin
          expect_true(!reads[id].active || reads[id].received == 4, $sformatf(
                      "ID %0d has beats to come while stopped", id));
        end
      end
      if (arvalid && !u_xfetch.hold_r) expect_true(run, "new read outside the run state");

      // handshake timing at the edges of QACCEPTn
      if (qaccept_n_d !== qaccept_n) begin
        if (!qaccept_n) begin
          int expected;
          expected = (qreq_fell + 3 > last_rlast + 2) ? qreq_fell + 3 : last_rlast + 2;
          expect_true(cycle == expected, $sformatf(
                      "QACCEPTn fell in cycle %0d, expected %0d (request %0d, last beat %0d)",
                      cycle,
                      expected,
                      qreq_fell,
                      last_rlast
                      ));
          accepts++;
        end else if (qreq_rose >= 0) begin
          expect_true(cycle == qreq_rose + 3, $sformatf(
                      "QACCEPTn rose in cycle %0d, expected %0d", cycle, qreq_rose + 3));
          exits++;
        end
      end
    end
    qaccept_n_d = rst_n ? qaccept_n : 1'b0;
    if (rst_n) reset_seen = 1'b0;
    cycle++;
  end

  // stimulus, driven one time step after the edge
  task automatic step(int cycles = 1);
    repeat (cycles) begin
      @(posedge clk);
      #1;
      drive();
    end
  endtask

  // Requests. A request stays until it is issued, and an ID takes a new one only in the cycle
  // after it was freed.
  logic [XREADS-1:0] free_for_request;

  task automatic requester();
    for (int id = 0; id < XREADS; id++) begin
      if (issued_seen[id]) begin
        req_valid[id]        = 1'b0;
        free_for_request[id] = 1'b0;
      end
      if (freed_seen[id]) free_for_request[id] = 1'b1;
    end
    issued_seen = '0;
    freed_seen  = '0;
    if (scripted) return;
    for (int id = 0; id < XREADS; id++) begin
      if (!req_valid[id] && free_for_request[id] && $urandom_range(0, 99) < request_weight) begin
        bit slot;
        bit encrypted;
        slot = $urandom_range(0, 1);
        encrypted = ($urandom_range(0, 99) < encrypt_weight) && !keys_dead[slot];
        new_request(xid_t'(id), {$urandom} & 32'hFFFF_FFF8, encrypted, slot, $urandom);
      end
    end
  endtask

  task automatic new_request(xid_t id, bit [31:0] addr, bit encrypted, bit slot, bit [31:0] nonce);
    req_valid[id]     = 1'b1;
    req[id].id        = id;
    req[id].line      = addr[31:5];
    req[id].beat      = (id >= 2) ? 2'd0 : addr[4:3];
    req[id].encrypted = encrypted;
    req[id].key_slot  = slot;
    req[id].nonce     = nonce;
  endtask

  // Responder. One beat a cycle from any read whose next beat is due, so beats of different IDs
  // interleave and overtake each other unless in_order is set.
  int responder_sent[XREADS];

  task automatic responder();
    int candidates[$];
    rvalid  = 1'b0;
    rid     = '0;
    rdata   = '0;
    rresp   = 2'b00;
    rlast   = 1'b0;
    arready = $urandom_range(0, 99) < arready_weight;
    foreach (order[index]) begin
      int id;
      id = order[index];
      if (reads[id].active && reads[id].received < 4 && cycle >= reads[id].next_time) begin
        candidates.push_back(id);
        if (pick_mode == 1) break;
      end
    end
    if (candidates.size() > 0) begin
      int        id;
      bit [31:0] addr;
      id = candidates[$urandom_range(0, candidates.size()-1)];
      if (pick_mode == 2) begin
        id = candidates.min() [0];
      end
      addr = {reads[id].addr[31:5], 2'(reads[id].addr[4:3] + reads[id].received), 3'b000};
      rvalid = 1'b1;
      rid    = xid_t'(id);
      rlast  = reads[id].received == 3;
      rdata  = memory_beat(addr);
      if (reads[id].encrypted) rdata ^= ctr_keystream(reads[id].nonce, addr, reads[id].key);
      if ($urandom_range(0, 999) < error_weight) rresp = $urandom_range(0, 1) ? 2'b10 : 2'b11;
      reads[id].next_time = cycle + 1 + (($urandom_range(0, 99) < gap_weight) ? 1 : 0);
      if (rlast) begin
        foreach (order[index])
        if (order[index] == id) begin
          order.delete(index);
          break;
        end
      end
    end
  endtask

  // Loaded slots with an encrypted read that has some beats in and some to come
  function automatic logic [KEY_SLOTS-1:0] slots_in_fill();
    logic [KEY_SLOTS-1:0] slots;
    slots = '0;
    foreach (reads[id]) begin
      if (reads[id].active && reads[id].encrypted && !keys_dead[reads[id].slot]
          && reads[id].received > 0 && reads[id].received < 4) begin
        slots[reads[id].slot] = 1'b1;
      end
    end
    return slots;
  endfunction

  // Q-Channel controller: the request falls only while accept is high and rises only once the
  // request is accepted.
  task automatic power_controller();
    if (qreq_weight == 0) return;
    if (qreq_n && qaccept_n && $urandom_range(0, 999) < qreq_weight) begin
      qreq_n    = 1'b0;
      qreq_fell = cycle;
    end else if (!qreq_n && !qaccept_n && $urandom_range(0, 99) < 20) begin
      qreq_n    = 1'b1;
      qreq_rose = cycle;
    end
  endtask

  task automatic drive();
    key_write_valid = 1'b0;
    zeroize         = '0;
    demand_waiting  = 1'b0;
    beat_hold       = '0;
    if (!rst_n) return;
    // drawn only in the hold test, so the other tests keep their random streams
    if (hold_weight != 0) begin
      for (int id = XREADS / 2; id < XREADS; id++) beat_hold[id] = $urandom_range(0, 99) < hold_weight;
    end
    requester();
    responder();
    power_controller();
    if ($urandom_range(0, 99999) < zeroize_weight) zeroize = 2'($urandom_range(1, 3));
    if (zeroize_in_fill) zeroize |= slots_in_fill();
    demand_waiting = (req_valid[0] || req_valid[1]) && !run;
  endtask

  task automatic write_word(bit slot, bit [1:0] word, bit [31:0] data);
    key_write_valid = 1'b1;
    key_write.slot  = slot;
    key_write.word  = word;
    key_write.data  = data;
    @(posedge clk);
    #1;
    key_write_valid = 1'b0;
  endtask

  task automatic load_keys();
    for (int slot = 0; slot < KEY_SLOTS; slot++) begin
      keys[slot] = {$urandom, $urandom, $urandom};
      keys_dead[slot] = 1'b0;
      write_word(slot, 2'd0, keys[slot][31:0]);
      write_word(slot, 2'd1, keys[slot][63:32]);
      write_word(slot, 2'd2, {16'h0, keys[slot][79:64]});
    end
  endtask

  // Reset of the IFU and the models around it. The request starts released, so the channel
  // leaves its stopped reset state three cycles after reset ends.
  task automatic do_reset(int cycles);
    @(negedge clk);
    rst_n            = 1'b0;
    req_valid        = '0;
    req              = '0;
    free_for_request = '1;
    issued_seen      = '0;
    freed_seen       = '0;
    arready          = 1'b0;
    rvalid           = 1'b0;
    key_write_valid  = 1'b0;
    key_write        = '0;
    zeroize          = '0;
    demand_waiting   = 1'b0;
    qreq_n           = 1'b1;
    repeat (cycles) @(posedge clk);
    #1;
    model_reset();
    rst_n = 1'b1;

    // The channel leaves reset stopped and exits three cycles later, and a demand request made in
    // the first cycle waits for that.
    expect_true(!qaccept_n && !run, "Q-Channel not stopped after reset");
    qreq_rose = cycle;
    if (!scripted) new_request(0, {$urandom} & 32'hFFFF_FFF8, 1'b0, 1'b0, 32'h0);
    load_keys();
    while (!run) step();
  endtask

  // wait until every read is done
  task automatic drain();
    int limit;
    limit = cycle + 2000;
    request_weight = 0;
    zeroize_weight = 0;
    zeroize_in_fill = 1'b0;
    qreq_weight = 0;
    while (cycle < limit && (req_valid != '0 || reads[0].active || reads[1].active
                            || reads[2].active || reads[3].active || !qreq_n || !run)) begin
      if (!qreq_n && !qaccept_n) begin
        qreq_n    = 1'b1;
        qreq_rose = cycle;
      end
      step();
    end
    expect_true(cycle < limit, "reads did not drain");
  endtask

  task automatic set_knobs(int request, int encrypt, int ready, int lat_min, int lat_max, int gap,
                           int error, int zero, int qreq, int pick);
    request_weight = request;
    encrypt_weight = encrypt;
    arready_weight = ready;
    latency_min    = lat_min;
    latency_max    = lat_max;
    gap_weight     = gap;
    error_weight   = error;
    zeroize_weight = zero;
    qreq_weight    = qreq;
    pick_mode      = pick;
  endtask

  // Random traffic in phases, with a reset in mid-traffic between phases. A slot stays zeroized
  // until the next reset, so a random zeroize kills beats only when it happens to meet a fill.
  // With in_fill set, each slot is also zeroized at the first fill under it after a reset.
  task automatic test_random(int phases, int cycles, int zero, int qreq, int error,
                             bit in_fill = 1'b0);
    for (int phase = 0; phase < phases; phase++) begin
      set_knobs($urandom_range(5, 60), $urandom_range(0, 100), $urandom_range(20, 100), 1,
                $urandom_range(1, 24), $urandom_range(0, 40), error, zero, qreq, ($urandom_range(
                0, 3) == 0) ? 1 : 0);
      zeroize_in_fill = in_fill;
      step(cycles);
      if (phase % 2 == 1) begin
        drain();
      end else begin
        do_reset($urandom_range(1, 3));
      end
    end
    drain();
  endtask

  // Rule 1 of the external path: every beat of an encrypted read comes back at once with an
  // error, and the next read on the same ID must still use its own keystream.
  task automatic test_reuse();
    set_knobs(0, 0, 100, 1, 1, 0, 1000, 0, 0, 1);
    scripted = 1'b1;
    new_request(0, 32'h8000_0100, 1'b1, 1'b0, 32'h1234_5678);
    while (!read_free[0]) step();
    expect_true(cycle >= reads[0].issued + KS_LATENCY + 3, "ID freed before the keystream");
    error_weight = 0;
    latency_min  = 10;
    latency_max  = 10;
    step();
    new_request(0, 32'h8000_0A08, 1'b1, 1'b0, 32'h1234_5678);
    step();
    drain();
    expect_true(beats_error == 4 && beats_out == 8, $sformatf(
                "%0d errors, %0d beats", beats_error, beats_out));
  endtask

  // Rule 2: a zeroize while the read waits for ARREADY kills it.
  task automatic test_zeroize_waiting();
    set_knobs(0, 0, 0, 3, 3, 0, 0, 0, 0, 1);
    scripted = 1'b1;
    new_request(1, 32'h8000_0200, 1'b1, 1'b0, 32'h0000_0042);
    step();
    zeroize = 2'b01;
    step(2);
    expect_true(arvalid, "read not waiting");
    arready_weight = 100;
    drain();
    expect_true(beats_killed == 4, $sformatf("%0d killed beats", beats_killed));
  endtask

  // DR-2: a zeroize in every cycle around a read in flight, with a second read under the other
  // slot that must not be touched.
  task automatic test_zeroize_positions();
    for (int offset = -2; offset < 20; offset++) begin
      do_reset(2);
      set_knobs(0, 0, 100, $urandom_range(1, 12), 12, 30, 100, 0, 0, 0);
      scripted = 1'b1;
      new_request(0, {$urandom} & 32'hFFFF_FFF8, 1'b1, 1'b0, $urandom);
      new_request(2, {$urandom} & 32'hFFFF_FFF8, 1'b1, 1'b1, $urandom);
      for (int count = -2; count < 40; count++) begin
        if (count == offset) zeroize = 2'b01;
        step();
      end
      drain();
    end
    expect_true(beats_killed > 40, $sformatf("only %0d killed beats", beats_killed));
  endtask

  function automatic string join_times(int times[$]);
    string text;
    text = "";
    foreach (times[index]) text = {text, (index == 0) ? "" : " ", $sformatf("%0d", times[index])};
    return text;
  endfunction

  // Decryption adds no cycle: the same read, plaintext and encrypted, with the first beat
  // returning 8 to 12 cycles after issue and a reordered prefetch in flight beside it.
  task automatic test_latency();
    int plain_times[$];
    for (int latency = 4; latency <= 12; latency++) begin
      for (int encrypted = 0; encrypted < 2; encrypted++) begin
        do_reset(2);
        set_knobs(0, 0, 100, latency, latency, 0, 0, 0, 0, 2);
        scripted = 1'b1;
        new_request(2, 32'h8000_1000, 1'b0, 1'b0, 32'h0);
        step(2);
        probe_on = 1'b1;
        probe_times.delete();
        new_request(0, 32'h8000_0A18, encrypted[0], 1'b0, 32'h1234_5678);
        step();
        drain();
        probe_on = 1'b0;
        if (encrypted == 0) begin
          plain_times = probe_times;
        end else begin
          $display(
              "bus latency %0d: demand beats leave %s cycles after issue in plaintext, %s encrypted",
              latency, join_times(plain_times), join_times(probe_times));
          if (latency >= KS_LATENCY) begin
            expect_true(probe_times == plain_times, $sformatf(
                        "latency %0d: decryption added cycles", latency));
          end
        end
      end
    end
  endtask

  // test sequence
  string test_name;

  initial begin
    errors          = 0;
    cycle           = 0;
    scripted        = 1'b0;
    probe_on        = 1'b0;
    beats_out       = 0;
    beats_killed    = 0;
    beats_error     = 0;
    beats_reordered = 0;
    accepts         = 0;
    exits           = 0;
    last_beat_id    = 0;
    set_knobs(0, 0, 100, 1, 1, 0, 0, 0, 0, 1);
    zeroize_in_fill = 1'b0;
    hold_weight = 0;
    beat_hold = '0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    scripted = !(test_name inside {"random", "zeroize", "quiesce", "zeroize_quiesce", "hold"});
    do_reset(3);

    case (test_name)
      "random": begin
        test_random(8, 3000, 0, 0, 20);
        expect_true(beats_reordered > 1000, "too few reordered beats");
      end
      "zeroize": begin
        test_random(24, 1000, 300, 0, 20, 1'b1);
        expect_true(beats_killed > 40, $sformatf("only %0d killed beats", beats_killed));
      end
      "quiesce": begin
        test_random(8, 3000, 0, 10, 20);
        expect_true(accepts > 20 && exits > 20, $sformatf("%0d accepts, %0d exits", accepts, exits
                    ));
      end
      "zeroize_quiesce": begin
        test_random(16, 1500, 300, 10, 20);
        expect_true(beats_killed > 20 && accepts > 20, $sformatf(
                    "%0d killed beats, %0d accepts", beats_killed, accepts));
      end
      "hold": begin
        // the cache holds the beats of a prefetch read queued behind a line
        hold_weight = 50;
        test_random(8, 3000, 100, 5, 20);
        hold_weight = 0;
        drain();
      end
      "reuse": test_reuse();
      "zeroize_waiting": test_zeroize_waiting();
      "zeroize_positions": test_zeroize_positions();
      "latency": test_latency();
      default: expect_true(0, $sformatf("unknown test %s", test_name));
    endcase

    $display("beats %0d (killed %0d, bus error %0d, ID changes %0d), accepts %0d, exits %0d",
             beats_out, beats_killed, beats_error, beats_reordered, accepts, exits);
    if (errors == 0) $display("PASSED");
    else $display("FAILED with %0d errors", errors);
    $finish;
  end

endmodule
