// Prefetch stop, wake after replay, live loop buffer enable, prefetch distance and invalidate
// status tests

// AR and R monitor
// Every read presented on the external port, with the first cycle it was presented and the cycle of
// its handshake, and the cycle in which each read's last beat is accepted. The count runs on the
// same edges as the decode model's, so the numbers compare with its logs.
typedef struct {
  int unsigned     id;
  logic [31:0]     addr;
  longint unsigned presented;
  longint unsigned issued;
} stop_ar_t;

typedef struct {
  int unsigned     id;
  longint unsigned cycle;
} stop_rlast_t;

longint unsigned stop_cycle;
stop_ar_t        stop_ar_log[$];
stop_rlast_t     stop_rlast_log[$];
stop_rlast_t     stop_cache_last_log[$];
bit              stop_ar_open;

// The last beat of each read as the external port hands it to the cache, which the invalidate
// status waits for. The netlist has no such point to watch.
logic        stop_cache_last;
int unsigned stop_cache_id;

`ifndef GSI_NETLIST
if (XIP_EN) begin : g_stop_cache_beat
  assign stop_cache_last = u_dut.g_xip.u_xip.beat_valid && u_dut.g_xip.u_xip.beat.last;
  assign stop_cache_id   = 32'(u_dut.g_xip.u_xip.beat.id);
end else begin : g_stop_no_cache_beat
  assign stop_cache_last = 1'b0;
  assign stop_cache_id   = 0;
end
`else
assign stop_cache_last = 1'b0;
assign stop_cache_id   = 0;
`endif

// CACHE_STATUS reads by the cycle of their setup phase, which is the cycle whose value a read
// returns, and the access cycle of the last CACHE_INV write
typedef struct {
  longint unsigned setup;
  bit              busy;
} inv_poll_t;

inv_poll_t       inv_polls[$];
longint unsigned inv_status_setup;
longint unsigned inv_write_cycle;

// Both channels are sampled in the block that advances the count. A second block at the same edge
// would read the count before or after this one's increment, as the simulator happens to order
// them, and its cycles would be one off in one simulator.
always @(posedge clk) begin
  stop_cycle++;
  if (!rst_n) begin
    stop_ar_open = 1'b0;
  end else begin
    if (m_arvalid === 1'b1) begin
      if (!stop_ar_open) begin
        stop_ar_log.push_back('{id: 32'(m_arid), addr: m_araddr, presented: stop_cycle, issued: 0});
        stop_ar_open = 1'b1;
      end
      if (m_arready === 1'b1) begin
        stop_ar_log[stop_ar_log.size() - 1].issued = stop_cycle;
        stop_ar_open = 1'b0;
      end
    end
    if (m_rvalid === 1'b1 && m_rready === 1'b1 && m_rlast === 1'b1) begin
      stop_rlast_log.push_back('{id: 32'(m_rid), cycle: stop_cycle});
    end
    if (stop_cache_last === 1'b1) stop_cache_last_log.push_back('{id: stop_cache_id, cycle: stop_cycle});

    // APB status reads and invalidate writes
    if (psel === 1'b1 && pwrite === 1'b0 && paddr == REG_CACHE_STATUS) begin
      if (penable !== 1'b1) inv_status_setup = stop_cycle;
      else if (pready === 1'b1) inv_polls.push_back('{setup: inv_status_setup, busy: prdata[0] === 1'b1});
    end
    if (psel === 1'b1 && penable === 1'b1 && pready === 1'b1 && pwrite === 1'b1 && paddr == REG_CACHE_INV) begin
      inv_write_cycle = stop_cycle;
    end
  end
end

function automatic bit stop_is_prefetch(input stop_ar_t read);
  /* verilator no_inline_task */
  return read.id >= 2;
endfunction

// prefetch stop

// the state a trial sets up for the prefetch reads of the lines after the stop
typedef enum int {
  STOP_ALLOCATED,  // a demand read of an unrelated line holds AR, so prefetches wait behind it
  STOP_PRESENTED,  // ARREADY low, so the first prefetch stays presented and the next waits
  STOP_ISSUED      // ARREADY high, beats held, so the prefetch reads are on the bus
} stop_state_e;

// The first stopped cycle s of each stop. For a park it is the cycle after the wait bundle is
// first in X, which with decode ready is the cycle it is first presented. For a Q-Channel request
// it is two cycles after the cycle at whose end i_qreq_n is first sampled low. A prefetch read
// presented before s is held until ARREADY as AXI requires, and no other may be presented from s.
localparam int STOP_QREQ_OFFSET = 2;

int unsigned stop_reached[3];
int unsigned stop_held_reads;
int unsigned stop_violations;
int unsigned stop_trials;

function automatic string stop_state_name(input stop_state_e state);
  /* verilator no_inline_task */
  case (state)
    STOP_ALLOCATED: return "allocated";
    STOP_PRESENTED: return "presented";
    default:        return "issued";
  endcase
endfunction

// Prefetch reads presented from cycle first_forbidden to cycle last are violations. A read
// presented earlier and accepted later is counted as held. Only reads from low to high count.
function automatic void stop_check(input string label, input int from, input longint unsigned first_forbidden,
                                   input longint unsigned last, input logic [31:0] low = 32'h0,
                                   input logic [31:0] high = 32'hFFFF_FFFF);
  for (int i = from; i < stop_ar_log.size(); i++) begin
    if (!stop_is_prefetch(stop_ar_log[i])) continue;
    if (stop_ar_log[i].addr < low || stop_ar_log[i].addr > high) continue;
    if (stop_ar_log[i].presented < first_forbidden) begin
      if (stop_ar_log[i].issued == 0 || stop_ar_log[i].issued >= first_forbidden) stop_held_reads++;
      continue;
    end
    if (stop_ar_log[i].presented > last) continue;
    stop_violations++;
    $display("%s: prefetch read ID %0d at 0x%08h presented in cycle %0d, issued in cycle %0d, stop from cycle %0d",
             label, stop_ar_log[i].id, stop_ar_log[i].addr, stop_ar_log[i].presented, stop_ar_log[i].issued,
             first_forbidden);
  end
endfunction

// Whether the prefetch reads were in the trial's state in the cycle before the stop
function automatic bit stop_state_seen(input stop_state_e state, input int from, input longint unsigned stop);
  bit prefetch_presented;
  bit prefetch_waiting;
  bit prefetch_in_flight;
  bit demand_waiting;
  prefetch_presented = 1'b0;
  prefetch_waiting = 1'b0;
  prefetch_in_flight = 1'b0;
  demand_waiting = 1'b0;
  for (int i = from; i < stop_ar_log.size(); i++) begin
    if (stop_ar_log[i].presented >= stop) continue;
    if (stop_is_prefetch(stop_ar_log[i])) begin
      prefetch_presented = 1'b1;
      if (stop_ar_log[i].issued == 0 || stop_ar_log[i].issued >= stop) prefetch_waiting = 1'b1;
    end else if (stop_ar_log[i].issued == 0 || stop_ar_log[i].issued >= stop) begin
      demand_waiting = 1'b1;
    end
  end
  foreach (u_xmem.log[i]) begin
    if (u_xmem.log[i].id >= 2 && u_xmem.log[i].issued < stop && (!u_xmem.log[i].done || u_xmem.log[i].last_beat >= stop)) begin
      prefetch_in_flight = 1'b1;
    end
  end
  case (state)
    STOP_ALLOCATED: return demand_waiting && !prefetch_presented;
    STOP_PRESENTED: return prefetch_waiting;
    default:        return prefetch_in_flight;
  endcase
endfunction

// Runs the given number of cycles, or for the presented and issued states until a prefetch read is
// presented or issued, at most 60 cycles
task automatic stop_run(input stop_state_e state, input int from, input int cycles);
  bit reached;
  for (int n = 0; n < 60; n++) begin
    @(posedge clk);
    reached = 1'b0;
    for (int i = from; i < stop_ar_log.size(); i++) begin
      if (!stop_is_prefetch(stop_ar_log[i])) continue;
      if (state == STOP_PRESENTED && stop_ar_log[i].issued == 0) reached = 1'b1;
      if (state == STOP_ISSUED && stop_ar_log[i].issued != 0) reached = 1'b1;
    end
    if (state == STOP_ALLOCATED ? n + 1 >= cycles : (reached || n + 1 >= 60)) break;
  end
endtask

// straight external code with one wait bundle near the end of a line, every line cached
function automatic code_image stop_program(input logic [31:0] start, input wait_kind_e kind,
                                           output int wait_index);
  gen_cfg    cfg;
  code_image p;
  cfg = default_cfg();
  p = new();
  p.build_straight(cfg, start + 2 * rng_range(0, 15), 160);
  wait_index = -1;
  if (kind != WAIT_NONE) begin
    for (int i = 40; i < p.bundles.size() - 40 && wait_index < 0; i++) begin
      if ((p.bundles[i].addr & 32'h1F) >= 16 && !xip_straddles(p.bundles[i])
          && (p.bundles[i].addr + 2 * p.bundles[i].len()) % 32 >= 24) begin
        wait_index = i;
      end
    end
    if (wait_index < 0) tb_fail("prefetch stop: no bundle near the end of a line for the wait bundle");
    p.bundles[wait_index].wait_kind = kind;
    p.encode_all();
  end
  return p;
endfunction

// Clears the lines after the stop and sets up the trial's state. For the allocated state a demand
// miss on a cold line that no one needs is left presented with ARREADY low. For the presented state
// the first lines after the stop line stay cached, so that a prefetch is presented before the
// fetch looks its line up.
task automatic stop_prepare(input stop_state_e state, input logic [31:0] stop_line, input logic [31:0] cold_line,
                            input int cached = 1);
  int first;
  first = (state == STOP_PRESENTED) ? cached + 1 : 1;
  u_xmem.clear_stats();
  for (int n = first; n < first + 4; n++) xip_invalidate_line(stop_line + 32 * n);
  case (state)
    STOP_ALLOCATED: begin
      xip_invalidate_line(cold_line);
      u_xmem.arready_block = 1'b1;
      xip_redirect(cold_line);
      for (int n = 0; n < 20 && m_arvalid !== 1'b1; n++) @(posedge clk);
      if (XIP_EN && m_arvalid !== 1'b1) tb_fail("prefetch stop: the cold miss was not presented");
    end
    STOP_PRESENTED: u_xmem.arready_block = 1'b1;
    default: for (int n = first; n < first + 4; n++) u_xmem.gate_line(stop_line + 32 * n, 0);
  endcase
endtask

// Park on the wait bundle with the prefetch reads of the next lines in the given state, release
// the bus while parked, and check that no prefetch read is presented until the wake
task automatic stop_park_trial(input string label, input code_image p, input int wait_index, input int lead,
                               input stop_state_e state, input int hold);
  logic [31:0]     wait_addr;
  logic [31:0]     cold_line;
  int              from_ar;
  int              from_present;
  int              seen;
  longint unsigned stop;
  longint unsigned park_end;

  wait_addr = p.bundles[wait_index].addr;
  cold_line = xip_line(p.limit) + 32'h400;
  u_core.prog = p;
  stop_prepare(state, xip_line(wait_addr), cold_line);
  from_ar = stop_ar_log.size();
  from_present = u_core.present_log.size();
  xip_redirect(p.bundles[wait_index - lead].addr);

  // stop: the cycle the wait bundle is first presented, decode being ready
  seen = -1;
  for (int n = 0; n < 200 && seen < 0; n++) begin
    @(posedge clk);
    for (int i = from_present; i < u_core.present_log.size(); i++) begin
      if (u_core.present_log[i].addr == wait_addr) seen = i;
    end
  end
  if (seen < 0) tb_fail({label, ": the wait bundle was not presented"});
  stop = u_core.present_log[seen].cycle;
  if (stop_state_seen(state, from_ar, stop)) stop_reached[state]++;

  // release the bus while parked, then let any read that is left go
  repeat (hold) @(posedge clk);
  u_xmem.release_all();
  repeat (40) @(posedge clk);
  park_end = stop_cycle;
  if (present_after(u_core.present_log[seen].cycle) >= 0) tb_fail({label, ": a bundle presented while parked"});
  stop_check(label, from_ar, stop, park_end);
  stop_trials++;

  // the wake resumes at the successor, through the lines whose prefetches were dropped
  u_core.pulse_wake();
  xip_run(40);
  xip_park();
endtask

task automatic stop_report(input string name);
  foreach (stop_reached[s]) begin
    tb_measure($sformatf("%s_trials_in_state_%s", name, stop_state_name(stop_state_e'(s))),
               $sformatf("%0d", stop_reached[s]));
  end
  tb_measure({name, "_trials"}, $sformatf("%0d", stop_trials));
  tb_measure({name, "_held_prefetch_reads"}, $sformatf("%0d", stop_held_reads));
  tb_measure({name, "_late_prefetch_reads"}, $sformatf("%0d", stop_violations));
  if (!XIP_EN) return;
  foreach (stop_reached[s]) begin
    if (stop_reached[s] == 0) begin
      tb_fail($sformatf("%s: no trial had its prefetch reads %s at the stop", name, stop_state_name(stop_state_e'(s))));
    end
  end
  if (stop_violations != 0) tb_fail($sformatf("%s: %0d prefetch reads presented after the stop", name, stop_violations));
endtask

// Plaintext and encrypted copies, the three states, and the wait bundle 2 to 9 bundles after the
// redirect target
task automatic stop_park_test(input string name, input wait_kind_e kind);
  code_image plain;
  code_image encrypted;
  code_image images[2];
  int        wait_index;

  plain = stop_program(XIP_BASE + 32'h100, kind, wait_index);
  encrypted = xip_clone(plain, XIP_PAGE);
  images = '{plain, encrypted};
  xip_clear_env();
  xip_set_region(0, XIP_BASE, XIP_BASE + XIP_PAGE - 1, 1'b1, 1'b0, 1'b0, 1'b0, rng32());
  xip_set_region(1, XIP_BASE + XIP_PAGE, XIP_BASE + 2 * XIP_PAGE - 1, 1'b1, 1'b0, 1'b1, 1'b0, rng32());
  xip_set_key(0, xip_random_key());
  xip_ext_images = {plain, encrypted};
  use_core_defaults();
  u_core.watchdog_limit = 1000;
  u_xmem.latency_min = 6;
  u_xmem.latency_max = 6;
  xip_setup(plain, 32'd0);

  // a warm lap of each copy caches every line
  foreach (images[k]) begin
    u_core.prog = images[k];
    xip_redirect(images[k].entry);
    xip_run(images[k].bundles.size() + 2);
    xip_park();
  end
  u_core.auto_wake = 1'b0;
  stop_reached = '{0, 0, 0};
  stop_held_reads = 0;
  stop_violations = 0;
  stop_trials = 0;
  foreach (images[k]) begin
    for (int s = 0; s < 3; s++) begin
      for (int lead = 2; lead <= 9; lead++) begin
        stop_park_trial($sformatf("%s %s %s lead %0d", name, (k == 0) ? "plain" : "encrypted",
                                  stop_state_name(stop_state_e'(s)), lead),
                        images[k], wait_index, lead, stop_state_e'(s), rng_range(4, 16));
      end
    end
  end
  stop_core();
  stop_report(name);
endtask

task automatic test_prefetch_stop_sleep();
  stop_park_test("prefetch_stop_sleep", WAIT_SLEEP);
endtask

task automatic test_prefetch_stop_wait();
  stop_park_test("prefetch_stop_wait", WAIT_FRAME);
endtask

// o_qaccept_n falls three cycles after the request, or two after the last beat, whichever is later
task automatic stop_check_accept(input string label);
  longint unsigned expected;
  @(negedge clk);
  expected = xip_qreq_low_cycle + 3;
  if (xip_last_beat_cycle > xip_qreq_low_cycle && xip_last_beat_cycle + 2 > expected) expected = xip_last_beat_cycle + 2;
  if (xip_qaccept_fall_cycle != expected) begin
    tb_fail($sformatf("%s: o_qaccept_n fell in cycle %0d, expected %0d (request %0d, last beat %0d)", label,
                      xip_qaccept_fall_cycle, expected, xip_qreq_low_cycle, xip_last_beat_cycle));
  end
endtask

// A probe of two bundles at the start of a line jumps back to the TCM spin loop. Once the BTB
// predicts the jump, the probe's block is the only lookup outside the TCM, so the prefetches of the
// next lines are never joined by a lookup and none may go on the bus from the stop to the end of
// the trial, after the exit.
localparam logic [31:0] STOP_PROBE = XIP_BASE + 32'hE00;

function automatic code_image stop_probe(input logic [31:0] line);
  code_image p;
  p = new();
  p.entry = line;
  void'(xip_segment(p, line, line + 2, XIP_PARK, 3));
  p.main_count = p.bundles.size();
  if (p.limit > line + 16) tb_fail("prefetch_stop_qchannel: the probe leaves the first packet of its line");
  return p;
endfunction

task automatic stop_qchannel_trial(input string label, input code_image probe, input stop_state_e state,
                                   input int hold);
  logic [31:0]     line;
  logic [31:0]     cold_line;
  int              from_ar;
  bit              done;
  longint unsigned stop;

  line = xip_line(probe.entry);
  cold_line = line - 32'h200;
  stop_prepare(state, line, cold_line);
  from_ar = stop_ar_log.size();
  u_core.prog = probe;
  xip_redirect(probe.entry);
  stop_run(state, from_ar, 6);
  fork
    u_q.request(done);
    begin
      repeat (hold) @(posedge clk);
      u_xmem.release_all();
    end
  join
  if (!done) tb_fail({label, ": request not accepted"});
  stop_check_accept(label);
  stop = xip_qreq_low_cycle + STOP_QREQ_OFFSET;
  if (stop_state_seen(state, from_ar, stop)) stop_reached[state]++;
  repeat (10) @(posedge clk);
  xip_exit(label);
  repeat (40) @(posedge clk);
  stop_check(label, from_ar, stop, stop_cycle);
  stop_trials++;
  xip_park();
endtask

// The fetch waits on prefetch reads held behind ARREADY when the channel is requested. A read
// that a lookup has joined is kept, holds o_qactive high while stopped, and is presented after the
// exit, so the code goes on.
int unsigned stop_joined_active;

task automatic stop_joined_trial(input string label, input code_image p, input int index);
  logic [31:0] line;
  int          from_ar;
  int unsigned delivered;
  bit          done;
  bit          active;

  line = xip_line(p.bundles[index].addr);
  u_core.prog = p;
  stop_prepare(STOP_PRESENTED, line, 32'd0, 2);
  from_ar = stop_ar_log.size();
  xip_redirect(p.bundles[index].addr);
  stop_run(STOP_PRESENTED, from_ar, 0);

  // the fetch has run into the lines that the prefetches read and waits for them
  delivered = u_core.checked;
  repeat (10) @(posedge clk);
  while (u_core.checked != delivered) begin
    delivered = u_core.checked;
    repeat (10) @(posedge clk);
  end
  fork
    u_q.request(done);
    begin
      repeat (rng_range(4, 16)) @(posedge clk);
      u_xmem.release_all();
    end
  join
  if (!done) tb_fail({label, ": request not accepted"});
  stop_check_accept(label);
  active = 1'b0;
  repeat (10) begin
    @(posedge clk);
    if (qactive === 1'b1) active = 1'b1;
  end
  if (active) stop_joined_active++;
  xip_exit(label);
  xip_run(40);
  xip_park();
endtask

task automatic test_prefetch_stop_qchannel();
  code_image plain;
  code_image encrypted;
  code_image images[2];
  code_image probes[2];
  int        unused;
  int        index;

  plain = stop_program(XIP_BASE + 32'h100, WAIT_NONE, unused);
  encrypted = xip_clone(plain, XIP_PAGE);
  images = '{plain, encrypted};
  probes = '{stop_probe(STOP_PROBE), stop_probe(STOP_PROBE + XIP_PAGE)};
  xip_clear_env();
  xip_set_region(0, XIP_BASE, XIP_BASE + XIP_PAGE - 1, 1'b1, 1'b0, 1'b0, 1'b0, rng32());
  xip_set_region(1, XIP_BASE + XIP_PAGE, XIP_BASE + 2 * XIP_PAGE - 1, 1'b1, 1'b0, 1'b1, 1'b0, rng32());
  xip_set_key(0, xip_random_key());
  xip_ext_images = {plain, encrypted, probes[0], probes[1]};
  use_core_defaults();
  u_core.watchdog_limit = 1000;
  u_xmem.latency_min = 6;
  u_xmem.latency_max = 6;
  xip_setup(plain, 32'd0);

  // warm laps, and the probes run until the BTB predicts their jumps
  foreach (images[k]) begin
    u_core.prog = images[k];
    xip_redirect(images[k].entry);
    xip_run(images[k].bundles.size() + 2);
    xip_park();
    u_core.prog = probes[k];
    repeat (3) begin
      xip_redirect(probes[k].entry);
      xip_run(2);
      xip_park();
    end
  end
  stop_reached = '{0, 0, 0};
  stop_held_reads = 0;
  stop_violations = 0;
  stop_trials = 0;
  stop_joined_active = 0;
  foreach (images[k]) begin
    for (int s = 0; s < 3; s++) begin
      for (int trial = 0; trial < 8; trial++) begin
        stop_qchannel_trial($sformatf("prefetch_stop_qchannel %s %s trial %0d", (k == 0) ? "plain" : "encrypted",
                                      stop_state_name(stop_state_e'(s)), trial),
                            probes[k], stop_state_e'(s), rng_range(4, 16));
      end
    end
    for (int trial = 0; trial < 4; trial++) begin
      index = 40 + rng_range(0, 60);
      while ((images[k].bundles[index].addr & 32'h1F) >= 16) index++;
      stop_joined_trial($sformatf("prefetch_stop_qchannel %s joined %0d", (k == 0) ? "plain" : "encrypted", trial),
                        images[k], index);
    end
  end
  stop_core();
  tb_measure("prefetch_stop_qchannel_joined_trials_with_qactive", $sformatf("%0d", stop_joined_active));
  stop_report("prefetch_stop_qchannel");
  if (XIP_EN && stop_joined_active == 0) tb_fail("prefetch_stop_qchannel: o_qactive never high for a joined prefetch read");
endtask

// A zeroize stops the prefetches of its own slot from the cycle after the KEY_ZEROIZE write. The
// slot stays zeroized until reset, so each state gets its own bring-up, and both slots are
// zeroized in turn, each over its own copy of the code.
task automatic test_prefetch_stop_zeroize();
  code_image   copies[2];
  int          unused;
  int          index;
  int          from_ar;
  logic [31:0] line;
  logic [31:0] cold_line;
  longint unsigned stop;
  int unsigned faults;

  copies[0] = stop_program(XIP_BASE + 32'h100, WAIT_NONE, unused);
  copies[1] = xip_clone(copies[0], XIP_PAGE);
  stop_reached = '{0, 0, 0};
  stop_held_reads = 0;
  stop_violations = 0;
  stop_trials = 0;
  // A zeroized slot stays locked until reset, so a state that no trial reached is tried again
  // from a new setup, at most three times.
  for (int s = 0; s < 3; s++)
  for (int round = 0; round < 3 && (round == 0 || stop_reached[s] == 0); round++) begin
    xip_clear_env();
    xip_set_region(0, XIP_BASE, XIP_BASE + XIP_PAGE - 1, 1'b1, 1'b0, 1'b1, 1'b0, rng32());
    xip_set_region(1, XIP_BASE + XIP_PAGE, XIP_BASE + 2 * XIP_PAGE - 1, 1'b1, 1'b0, 1'b1, 1'b1, rng32());
    xip_set_key(0, xip_random_key());
    xip_set_key(1, xip_random_key());
    xip_ext_images = {copies[0], copies[1]};
    use_core_defaults();
    u_core.watchdog_limit = 1000;
    u_xmem.latency_min = 6;
    u_xmem.latency_max = 6;
    xip_setup(copies[0], 32'd0);
    foreach (copies[k]) begin
      u_core.prog = copies[k];
      xip_redirect(copies[k].entry);
      xip_run(copies[k].bundles.size() + 2);
      xip_park();
    end

    foreach (copies[k]) begin
      string label;
      label = $sformatf("prefetch_stop_zeroize slot %0d %s", k, stop_state_name(stop_state_e'(s)));
      index = 40 + rng_range(0, 60);
      while ((copies[k].bundles[index].addr & 32'h1F) >= 16) index++;
      line = xip_line(copies[k].bundles[index].addr);
      cold_line = xip_line(copies[k].limit) + 32'h400;
      u_core.prog = copies[k];
      stop_prepare(stop_state_e'(s), line, cold_line, 2);
      from_ar = stop_ar_log.size();
      xip_redirect(copies[k].bundles[index].addr);
      stop_run(stop_state_e'(s), from_ar, rng_range(3, 10));
      xip_redirect(XIP_PARK);
      repeat (2) @(posedge clk);

      // the first stopped cycle is the one after the access phase of the write
      u_apb.write_expect(REG_KEY_ZEROIZE, 32'(1 << k), 1'b0);
      model.zeroize_key(k);
      @(negedge clk);
      stop = xip_zeroize_cycle + 1;
      if (stop_state_seen(stop_state_e'(s), from_ar, stop)) stop_reached[s]++;
      repeat (rng_range(4, 16)) @(posedge clk);
      u_xmem.release_all();
      xip_wait_quiet(40);
      stop_check(label, from_ar, stop, stop_cycle, xip_line(copies[k].base), copies[k].limit + 32'h800);
      stop_trials++;

      // the zeroized copy faults and reads nothing
      u_xmem.clear_stats();
      faults = u_core.faults;
      xip_redirect(copies[k].bundles[index].addr);
      repeat (40) @(posedge clk);
      if (XIP_EN && KEYSTREAM_EN && u_core.faults == faults) tb_fail({label, ": no key fault after the zeroize"});
      if (u_xmem.reads != 0) tb_fail({label, ": read issued under a zeroized slot"});
      xip_park();
    end
  end
  stop_core();
  stop_report("prefetch_stop_zeroize");
endtask

// prefetch distance

// Reads of one pass by kind, over the lines from first to last
function automatic void ahead_reads(input logic [31:0] first, input logic [31:0] last, input int from,
                                    output int lines, output int demand, output int prefetch);
  bit seen[logic [31:0]];
  lines = 0;
  demand = 0;
  prefetch = 0;
  for (int i = from; i < stop_ar_log.size(); i++) begin
    if (stop_ar_log[i].issued == 0) continue;
    if (xip_line(stop_ar_log[i].addr) < first || xip_line(stop_ar_log[i].addr) > last) continue;
    if (stop_is_prefetch(stop_ar_log[i])) prefetch++;
    else demand++;
    seen[xip_line(stop_ar_log[i].addr)] = 1'b1;
  end
  lines = 32'((last - first) / 32 + 1);
  if (seen.size() != lines) begin
    tb_fail($sformatf("prefetch_ahead: %0d of %0d lines read", seen.size(), lines));
  end
endfunction

// Cycle in which the port frees the ID of a read, as seen at the ports: the cycle after its last
// beat is accepted, or for an encrypted read issued in cycle i, cycle i+11 if that is later. A beat
// held behind the previous line of its ID leaves later than this, so the value is a lower bound.
// Zero when the last beat has not been accepted.
function automatic longint unsigned ahead_freed(input stop_ar_t read, input bit encrypted);
  longint unsigned freed;
  freed = 0;
  foreach (stop_rlast_log[i]) begin
    if (stop_rlast_log[i].id == read.id && stop_rlast_log[i].cycle >= read.issued) begin
      freed = stop_rlast_log[i].cycle + 1;
      break;
    end
  end
  if (freed != 0 && encrypted && freed < read.issued + 11) freed = read.issued + 11;
  return freed;
endfunction

// A demand read of a line from first to last presented in cycle d needs both prefetch IDs busy
// until cycle d-2: the latest read of each ID presented before d is freed in d-2 or later, or not
// freed by then. An ID freed in d-3 or earlier could have taken the line before its lookup.
function automatic int ahead_early_demands(input string label, input logic [31:0] first, input logic [31:0] last,
                                           input int from, input bit encrypted, output int checked,
                                           output int closest);
  int              early;
  int              latest;
  longint unsigned d;
  longint unsigned freed;
  early = 0;
  checked = 0;
  closest = 1000;
  for (int i = from; i < stop_ar_log.size(); i++) begin
    if (stop_is_prefetch(stop_ar_log[i]) || stop_ar_log[i].issued == 0) continue;
    if (xip_line(stop_ar_log[i].addr) < first || xip_line(stop_ar_log[i].addr) > last) continue;
    d = stop_ar_log[i].presented;
    for (int id = 2; id < 4; id++) begin
      latest = -1;
      for (int k = from; k < stop_ar_log.size(); k++) begin
        if (stop_ar_log[k].id == id && stop_ar_log[k].presented < d && stop_ar_log[k].issued != 0) latest = k;
      end
      if (latest < 0) continue;
      checked++;
      freed = ahead_freed(stop_ar_log[latest], encrypted);
      if (freed == 0 || freed >= d) continue;
      if (int'(freed) - int'(d) < closest) closest = int'(freed) - int'(d);
      if (freed + 2 >= d) continue;
      early++;
      $display("%s: demand read of 0x%08h presented in cycle %0d, but prefetch ID %0d (0x%08h, issued in cycle %0d) was freed in cycle %0d",
               label, stop_ar_log[i].addr, d, id, stop_ar_log[latest].addr, stop_ar_log[latest].issued, freed);
    end
  end
  return early;
endfunction

// One cold pass through straight code. The steady state leaves out the first four and the last
// four lines, where the pass starts with demand misses and the prefetcher runs into the end.
task automatic ahead_pass(input string label, input code_image p, input bit encrypted,
                          output real bundles_per_cycle, output real demand_per_line, output int early);
  int              from_read;
  int              from_log;
  int              first;
  int              last;
  logic [31:0]     first_line;
  logic [31:0]     last_line;
  longint unsigned bytes;
  longint unsigned cycles;
  int              lines;
  int              demand;
  int              prefetch;
  int              checked;
  int              closest;
  real             bus_limit;

  xip_invalidate_all();
  u_core.prog = p;
  from_read = stop_ar_log.size();
  from_log = u_core.deliver_log.size();
  xip_redirect(p.entry);
  xip_run(p.bundles.size());
  xip_park();

  first_line = xip_line(p.base) + 4 * 32;
  last_line = xip_line(p.limit - 1) - 4 * 32;
  first = -1;
  last = -1;
  for (int i = from_log; i < u_core.deliver_log.size(); i++) begin
    if (u_core.deliver_log[i].addr < first_line || u_core.deliver_log[i].addr >= last_line + 32) continue;
    if (first < 0) first = i;
    last = i;
  end
  if (first < 0 || last <= first) tb_fail({label, ": no steady state in the pass"});
  bytes = 0;
  for (int i = first; i < last; i++) bytes += 2 * p.at[u_core.deliver_log[i].addr].len();
  cycles = u_core.deliver_log[last].cycle - u_core.deliver_log[first].cycle;
  bundles_per_cycle = real'(last - first) / real'(cycles);
  bus_limit = 8.0 * real'(last - first) / real'(bytes);
  if (bus_limit > 1.0) bus_limit = 1.0;

  ahead_reads(first_line, last_line, from_read, lines, demand, prefetch);
  demand_per_line = real'(demand) / real'(lines);
  tb_measure({label, "_lines"}, $sformatf("%0d", lines));
  tb_measure({label, "_demand_reads"}, $sformatf("%0d", demand));
  tb_measure({label, "_prefetch_reads"}, $sformatf("%0d", prefetch));
  tb_measure({label, "_demand_misses_per_line"}, $sformatf("%0.3f", demand_per_line));
  tb_measure({label, "_bundles_per_cycle"}, $sformatf("%0.3f", bundles_per_cycle));
  tb_measure({label, "_bytes_per_cycle"}, $sformatf("%0.3f", real'(bytes) / real'(cycles)));
  tb_measure({label, "_bus_limit_bundles_per_cycle"}, $sformatf("%0.3f", bus_limit));
  early = ahead_early_demands(label, first_line, last_line, from_read, encrypted, checked, closest);
  tb_measure({label, "_early_demand_reads"}, $sformatf("%0d", early));
  tb_measure({label, "_prefetch_ids_checked"}, $sformatf("%0d", checked));
  tb_measure({label, "_closest_free_before_demand_cycles"}, $sformatf("%0d", closest));
  if (XIP_EN && checked == 0) tb_fail({label, ": no demand read with a prefetch ID before it"});
endtask

// Straight plaintext and encrypted code from a cold cache at first-beat latencies of 8 and 16
// cycles, prefetch on, ARREADY high. Demand misses are expected. The check is the port-level rule
// for a demand read, applied to the plaintext passes, where the freed cycle of an ID is seen on R.
task automatic test_prefetch_ahead();
  gen_cfg      cfg;
  code_image   plain;
  code_image   encrypted;
  code_image   images[2];
  int unsigned latencies[2];
  real         rate;
  real         demand;
  string       kind;
  string       label;
  int          early;
  int          missed;

  cfg = default_cfg();
  plain = new();
  plain.build_straight(cfg, XIP_BASE + 32'h40 + 2 * rng_range(0, 15), 1000);
  if (plain.limit > XIP_BASE + 4 * XIP_PAGE) tb_fail("prefetch_ahead: the program does not fit its region");
  encrypted = xip_clone(plain, 4 * XIP_PAGE);
  images = '{plain, encrypted};
  xip_clear_env();
  xip_set_region(0, XIP_BASE, XIP_BASE + 4 * XIP_PAGE - 1, 1'b1, 1'b0, 1'b0, 1'b0, rng32());
  xip_set_region(1, XIP_BASE + 4 * XIP_PAGE, XIP_BASE + 8 * XIP_PAGE - 1, 1'b1, 1'b0, 1'b1, 1'b0, rng32());
  xip_set_key(0, xip_random_key());
  xip_ext_images = {plain, encrypted};
  use_core_defaults();
  u_core.watchdog_limit = 1000;
  xip_setup(plain, 32'd0);

  latencies = '{8, 16};
  missed = 0;
  foreach (latencies[l]) begin
    u_xmem.latency_min = latencies[l];
    u_xmem.latency_max = latencies[l];
    foreach (images[k]) begin
      kind = "plain";
      if (k == 1) kind = "encrypted";
      label = $sformatf("prefetch_ahead_%s_L%0d", kind, latencies[l]);
      ahead_pass(label, images[k], k == 1, rate, demand, early);
      if (k == 0 && early != 0) missed++;
    end
  end
  stop_core();
  if (XIP_EN && missed != 0) begin
    tb_fail($sformatf("prefetch_ahead: demand reads with a prefetch ID free since d-3 or earlier in %0d plaintext passes", missed));
  end
endtask

// prefetch in the last page

localparam logic [31:0] TOP_PAGE = 32'hFFFF_F000;
localparam logic [31:0] TOP_LAST_LINE = 32'hFFFF_FFE0;

// Straight code from near 0xFFFF_FE00 up to a hinted jump back that ends within the last two
// lines of the page, run for several laps with prefetch on. With L at 0xFFFF_FFC0 the prefetcher
// may offer 0xFFFF_FFE0 only, because the line after it wraps to 0x0000_0000, which is in the
// TCM. Every read must stay in the page. Line loops count lines, since a line address would wrap.
task automatic page_top_trial(input bit encrypted);
  code_image   p;
  logic [31:0] start;
  logic [31:0] line;
  int unsigned reads;
  int unsigned code_lines;
  int unsigned prefetches;
  int          from;
  string       label;
  string       name;

  label = encrypted ? "prefetch_page_top encrypted" : "prefetch_page_top plaintext";
  name = encrypted ? "prefetch_page_top_encrypted" : "prefetch_page_top_plaintext";
  p = new();
  start = TOP_PAGE + 32'hE00 + 2 * rng_range(0, 15);
  void'(xip_segment(p, start, TOP_PAGE + 32'hFC8 + 2 * rng_range(0, 11), start));
  p.base = start;
  p.entry = start;
  if (p.limit < TOP_LAST_LINE - 32'h20 || p.limit > 32'hFFFF_FFFE) begin
    tb_fail($sformatf("%s: the code ends at 0x%08h, not in the last two lines", label, p.limit));
  end

  xip_clear_env();
  xip_set_region(0, TOP_PAGE, 32'hFFFF_FFFF, 1'b1, 1'b0, encrypted, 1'b0, rng32());
  if (encrypted) xip_set_key(0, xip_random_key());
  xip_ext_images = {p};
  use_core_defaults();
  u_core.watchdog_limit = 1000;
  u_xmem.latency_min = 4;
  u_xmem.latency_max = 12;
  xip_setup(p, 32'd0);
  u_core.prog = p;
  repeat (20) @(posedge clk);

  u_xmem.clear_stats();
  from = stop_ar_log.size();
  xip_redirect(p.entry);
  xip_run(6 * p.bundles.size());
  xip_park();

  // every read in the page
  for (int i = from; i < stop_ar_log.size(); i++) begin
    if (stop_ar_log[i].addr[31:12] != TOP_PAGE[31:12]) begin
      tb_fail($sformatf("%s: read ID %0d at 0x%08h presented in cycle %0d, outside the region", label,
                        stop_ar_log[i].id, stop_ar_log[i].addr, stop_ar_log[i].presented));
    end
  end

  // each line of the code read once, the lines after it at most once, the last one read
  code_lines = (xip_line(p.limit - 1) - xip_line(start)) / 32 + 1;
  line = xip_line(start);
  for (int n = 0; n < int'((TOP_LAST_LINE - xip_line(start)) / 32) + 1; n++) begin
    reads = u_xmem.reads_of_line(line);
    if (n < int'(code_lines) ? reads != 1 : reads > 1) begin
      tb_fail($sformatf("%s: line 0x%08h read %0d times", label, line, reads));
    end
    line += 32;
  end
  if (u_xmem.reads_of_line(TOP_LAST_LINE) == 0) tb_fail({label, ": the last line of the page was never read"});
  prefetches = u_xmem.id_reads[2] + u_xmem.id_reads[3];
  foreach (u_xmem.log[i]) begin
    if (xip_line(u_xmem.log[i].addr) == TOP_LAST_LINE) begin
      $display("%s: last line read by ID %0d at 0x%08h", label, u_xmem.log[i].id, u_xmem.log[i].addr);
    end
  end
  tb_measure({name, "_prefetch_reads"}, $sformatf("%0d", prefetches));
  if (prefetches == 0) tb_fail({label, ": no prefetch read"});
  stop_core();
endtask

task automatic test_prefetch_page_top();
  page_top_trial(1'b0);
  page_top_trial(1'b1);
endtask

// wake after replay

// A buffered loop whose fall-through is a wait bundle, in static TCM code, so the timing model
// checks every bundle's cycle. Each lap of the program runs the loop once from its setup.
int unsigned replay_setup_addr;
int unsigned replay_wait_addr;
int unsigned replay_last_addr;
int          replay_last_offset;  // presentation of the last replayed bundle after the setup's
int          replay_laps;
int          replay_redirects;
int          replay_latched_laps;
int          replay_extra_wakes;
int          replay_again_laps;

function automatic bit replay_delivered(input int unsigned addr, input int from);
  for (int i = from; i < u_core.deliver_log.size(); i++) if (u_core.deliver_log[i].addr == addr) return 1'b1;
  return 1'b0;
endfunction

// presentation of the next loop setup from log index from on
task automatic replay_next_setup(inout int from, output longint unsigned presented);
  forever begin
    for (int i = from; i < u_core.present_log.size(); i++) begin
      if (u_core.present_log[i].addr == replay_setup_addr) begin
        from = i + 1;
        presented = u_core.present_log[i].cycle;
        return;
      end
    end
    @(posedge clk);
  end
endtask

// The wait bundle of this lap leaves its park on its own or with a wake given once the timing
// model has it parked, so no wake is left latched after it.
task automatic replay_drain_lap(inout int from);
  longint unsigned setup_at;
  int              delivered;
  replay_next_setup(from, setup_at);
  delivered = u_core.deliver_log.size();
  wait_delivered_since(replay_wait_addr, delivered);
  repeat (8) @(posedge clk);
  if (timing.expect_parked()) u_core.pulse_wake();
  repeat (8) @(posedge clk);
  if (timing.expect_wake_latch()) tb_fail("wake_after_replay: a wake is still latched after the drain lap");
endtask

// One lap: a wake at the given offset from the replay's last cycle, with a wake latched before
// the park or not, and an interrupt that resumes at the oldest unresolved bundle at the given
// offset from the wake (none when negative)
task automatic replay_lap(input string label, inout int from, input int wake_offset, input bit latched,
                          input int redirect_offset);
  longint unsigned setup_at;
  longint unsigned wake_cycle;
  int              delivered;
  int              presented;
  int              parked_cycles;
  int              waits;
  int              last_wait;
  replay_next_setup(from, setup_at);
  delivered = u_core.deliver_log.size();
  presented = u_core.present_log.size();
  if (timing.expect_wake_latch()) tb_fail({label, ": a wake is latched at the start of the lap"});
  wake_cycle = setup_at + longint'(replay_last_offset + wake_offset);
  if (latched) u_core.wake_at.push_back(setup_at + 2);
  u_core.wake_at.push_back(wake_cycle);
  if (redirect_offset >= 0) begin
    u_core.resume_at.push_back(wake_cycle + longint'(redirect_offset));
    replay_redirects++;
  end
  replay_laps++;
  if (latched) replay_latched_laps++;
  if (u_core.trace) $display("%s: setup presented in cycle %0d, wake in cycle %0d", label, setup_at, wake_cycle);

  // The lap ends when the wait bundle's successor is delivered. Every wake of the lap comes before
  // any redirect, and a redirect that drops the wait bundle sets the latch again or leaves it set,
  // so the wait bundle runs again without a second wake. A wait bundle left parked for 20 cycles
  // with nothing latched gets one anyway, so that the lap ends, and the test fails.
  parked_cycles = 0;
  while (!replay_delivered(prog.bundles[prog.at[replay_wait_addr].index + 1].addr, delivered)) begin
    @(posedge clk);
    parked_cycles = (timing.expect_parked() && !timing.expect_wake_latch()) ? parked_cycles + 1 : 0;
    if (parked_cycles == 20) begin
      $display("%s: wait bundle still parked 20 cycles after its last wake, wake given again", label);
      u_core.pulse_wake();
      replay_extra_wakes++;
    end
  end

  // re-executed wait bundle, released by the latch: successor 3 cycles after it with decode ready
  waits = 0;
  last_wait = -1;
  for (int i = presented; i < u_core.present_log.size(); i++) begin
    if (u_core.present_log[i].addr == replay_wait_addr) begin
      waits++;
      last_wait = i;
    end
  end
  if (waits > 1) begin
    replay_again_laps++;
    if (u_core.ready_percent == 100) begin
      if (last_wait + 1 >= u_core.present_log.size()) begin
        tb_fail({label, ": successor of the re-executed wait bundle not presented"});
      end else if (u_core.present_log[last_wait + 1].cycle - u_core.present_log[last_wait].cycle != 3) begin
        tb_fail($sformatf("%s: re-executed wait bundle presented in cycle %0d, successor in cycle %0d, expected %0d",
                          label, u_core.present_log[last_wait].cycle, u_core.present_log[last_wait + 1].cycle,
                          u_core.present_log[last_wait].cycle + 3));
      end
    end
  end
endtask

task automatic test_wake_after_replay();
  gen_cfg          cfg;
  loop_shape       shapes[$];
  loop_shape       loop;
  int              from;
  int              last;
  int              wait_index;
  longint unsigned setup_at;
  int              wait_present;

  cfg = default_cfg();
  loop = make_loop(4, rng_range(3, 6));
  shapes.push_back(loop);
  build_loop_program(cfg, shapes, TCM_BASE + 32'h2400 + 2 * rng_range(0, 7));
  wait_index = loop.last_index + 1;
  prog.bundles[wait_index].wait_kind = rng_chance(50) ? WAIT_SLEEP : WAIT_FRAME;
  prog.place(prog.base);
  replay_setup_addr = prog.bundles[loop.setup_index].addr;
  replay_wait_addr = prog.bundles[wait_index].addr;
  replay_last_addr = prog.bundles[loop.last_index].addr;
  use_core_defaults();
  u_core.auto_wake = 1'b0;
  u_core.resolve_min = 3;
  u_core.resolve_max = 3;
  u_core.watchdog_limit = 300;
  loop_bring_up(1'b1);

  // first lap: where the replay ends, with the wake well after the park
  from = 0;
  replay_next_setup(from, setup_at);
  wait_delivered_since(replay_wait_addr, 0);
  wait_present = present_index(replay_wait_addr, from);
  last = wait_present - 1;
  if (u_core.present_log[last].addr != replay_last_addr) tb_fail("wake_after_replay: the loop's last bundle is not before the wait bundle");
  replay_last_offset = int'(u_core.present_log[last].cycle - setup_at);
  tb_measure("wake_after_replay_last_replay_cycle_after_setup", $sformatf("%0d", replay_last_offset));
  tb_measure("wake_after_replay_wait_bundle_after_last_replay_cycles",
             $sformatf("%0d", u_core.present_log[wait_present].cycle - u_core.present_log[last].cycle));
  repeat (6) @(posedge clk);
  u_core.pulse_wake();

  // wakes in the replay's last three cycles and when the wait bundle is presented, with and
  // without a latched wake, and interrupts from the wake until the wait bundle is resolved
  replay_laps = 0;
  replay_redirects = 0;
  replay_latched_laps = 0;
  replay_extra_wakes = 0;
  replay_again_laps = 0;
  for (int wake_offset = -2; wake_offset <= 1; wake_offset++) begin
    for (int redirect_offset = -1; redirect_offset <= 5 - wake_offset; redirect_offset++) begin
      for (int latched = 0; latched < 2; latched++) begin
        replay_lap($sformatf("wake_after_replay wake %0d redirect %0d latched %0d", wake_offset, redirect_offset, latched),
                   from, wake_offset, latched, redirect_offset);
        if (latched) replay_drain_lap(from);
      end
    end
  end
  // the same with decode backpressure, at random offsets
  u_core.ready_percent = 60;
  for (int lap = 0; lap < 30; lap++) begin
    int wake_offset;
    int redirect_offset;
    bit latched;
    wake_offset = rng_range(-6, 4);
    redirect_offset = rng_chance(50) ? -1 : rng_range(0, 8);
    latched = rng_chance(40);
    replay_lap($sformatf("wake_after_replay backpressure lap %0d", lap), from, wake_offset, latched, redirect_offset);
    if (latched) replay_drain_lap(from);
  end
  u_core.ready_percent = 100;
  u_core.auto_wake = 1'b1;
  run_until_checked(u_core.checked + 20);
  stop_core();
  repeat (4) @(posedge clk);
  u_core.timing_check = 1'b0;
  tb_measure("wake_after_replay_laps", $sformatf("%0d", replay_laps));
  tb_measure("wake_after_replay_latched_laps", $sformatf("%0d", replay_latched_laps));
  tb_measure("wake_after_replay_interrupts", $sformatf("%0d", replay_redirects));
  tb_measure("wake_after_replay_wakes_given_again", $sformatf("%0d", replay_extra_wakes));
  tb_measure("wake_after_replay_wait_bundles_run_again", $sformatf("%0d", replay_again_laps));
  tb_measure("wake_after_replay_loop_restarts", $sformatf("%0d", timing.loop_restarts));
  tb_measure("wake_after_replay_replay_loop_backs", $sformatf("%0d", timing.replay_loop_backs));
  check_loop_predictions("wake_after_replay");
  if (replay_again_laps == 0) tb_fail("wake_after_replay: no lap ran the wait bundle again after a redirect");
  if (replay_extra_wakes != 0) begin
    tb_fail($sformatf("wake_after_replay: %0d laps needed a second wake after a redirect", replay_extra_wakes));
  end
endtask

// live loop buffer enable

// The models follow every accepted write of CTRL.LBUF_EN from the cycle after its access phase.
// The write is seen at the clock edge that ends the access phase and applied at the falling edge
// after it, so a bundle delivered in the access phase still sees the old value.
bit lbuf_track;
bit lbuf_written;
bit lbuf_value;
int unsigned lbuf_writes;

always @(posedge clk) begin
  lbuf_written = 1'b0;
  if (rst_n && lbuf_track && psel && penable && pwrite && pready && !pslverr && paddr == REG_CTRL) begin
    lbuf_written = 1'b1;
    lbuf_value = pwdata[2];
  end
end

always @(negedge clk) begin
  if (lbuf_written) begin
    if (u_core.trace) $display("lbuf %0d: CTRL.LBUF_EN %0d from cycle %0d", stop_cycle, lbuf_value, stop_cycle + 1);
    model.set_lbuf_en(lbuf_value);
    lbuf_writes++;
    lbuf_written = 1'b0;
  end
end

// CTRL with the loop buffer enable as given and static mode on, its access phase in the given
// cycle. The call is made just after the clock edge two cycles before, so the APB master marks
// itself busy ahead of the falling edge.
task automatic lbuf_write_at(input longint unsigned access, input bit value);
  if (stop_cycle + 2 > access) tb_fail($sformatf("lbuf_en_live: write for cycle %0d asked in cycle %0d", access, stop_cycle));
  do begin
    @(posedge clk);
    #1;
  end while (stop_cycle + 2 < access);
  u_apb.write_expect(REG_CTRL, {29'd0, value, 1'b1, 1'b1}, 1'b0);
endtask

// A lap: an outer buffered loop around a nested buffered loop, a buffered loop as its
// fall-through with a wait bundle in its body, and a loop that runs from fetch
function automatic void lbuf_program(output loop_shape outer, output loop_shape follow);
  gen_cfg     cfg;
  loop_shape  plain;
  bundle_desc b;
  cfg = default_cfg();
  outer = wrap_loop(3, make_loop(3, rng_range(2, 4)), 2, 1);
  follow = make_loop(3, rng_range(3, 5));
  follow.wait_item = 1;
  plain = make_loop(3, rng_range(2, 4), 1'b0);

  // The second loop directly after the first, so its setup is the fall-through of the replay. The
  // lead bundles leave room for a write before the first setup is cut.
  prog = new();
  for (int i = 0; i < 8; i++) void'(prog.plain_bundle(cfg));
  emit_loop(cfg, outer);
  emit_loop(cfg, follow);
  void'(prog.plain_bundle(cfg));
  emit_loop(cfg, plain);
  void'(prog.plain_bundle(cfg));
  b = prog.new_bundle(cfg, 1'b1);
  b.ctrl = CTRL_JUMP;
  b.hint = 1'b1;
  b.target_index = 0;
  prog.main_count = prog.bundles.size();
  prog.place(TCM_BASE + 32'h2C00 + 2 * rng_range(0, 7));
endfunction

// One write of CTRL.LBUF_EN in every cycle of a lap, clearing and setting, then a clear in each
// cycle around the cuts of the outer and nested setups followed by a set in each later cycle. The
// code is static TCM code, so the timing model checks the cycle of every bundle. The backpressure
// run starts with the second sweep under decode backpressure.
task automatic test_lbuf_en_live(input bit backpressure);
  loop_shape       outer;
  loop_shape       follow;
  int unsigned     lap_addr;
  longint unsigned lap_at;
  longint unsigned lap_cycles;
  bit              value;

  lbuf_program(outer, follow);
  lap_addr = prog.bundles[0].addr;
  use_core_defaults();
  u_core.watchdog_limit = 1000;
  lbuf_track = 1'b0;
  loop_bring_up(1'b1);
  lbuf_track = 1'b1;
  lbuf_writes = 0;

  // length of a lap with the loop buffer on
  wait_delivered_count(lap_addr, 1);
  lap_at = u_core.deliver_log[u_core.deliver_log.size() - 1].cycle;
  wait_delivered_count(lap_addr, 1);
  lap_cycles = u_core.deliver_log[u_core.deliver_log.size() - 1].cycle - lap_at;
  tb_measure("lbuf_en_live_lap_cycles", $sformatf("%0d", lap_cycles));

  // the clear-then-set sweep again with decode backpressure
  if (backpressure) begin
    u_core.ready_percent = 70;
    for (longint unsigned clear = 5; clear <= 12; clear++) begin
      for (longint unsigned offset = clear + 3; offset < lap_cycles + 5; offset += 2) begin
        wait_delivered_count(lap_addr, 1);
        lap_at = u_core.deliver_log[u_core.deliver_log.size() - 1].cycle;
        lbuf_write_at(lap_at + clear, 1'b0);
        lbuf_write_at(lap_at + offset, 1'b1);
      end
    end
    u_core.ready_percent = 100;
  end

  // one write in each cycle of the lap, from five cycles after its first bundle is delivered
  value = 1'b1;
  for (longint unsigned offset = 5; offset < lap_cycles + 5; offset++) begin
    for (int direction = 0; direction < 2; direction++) begin
      wait_delivered_count(lap_addr, 1);
      lap_at = u_core.deliver_log[u_core.deliver_log.size() - 1].cycle;
      value = !value;
      lbuf_write_at(lap_at + offset, value);
    end
  end

  // a clear around the cuts of the two setups of the outer loop, then a set in each later cycle
  for (longint unsigned clear = 5; clear <= 12; clear++) begin
    for (longint unsigned offset = clear + 3; offset < lap_cycles + 5; offset++) begin
      wait_delivered_count(lap_addr, 1);
      lap_at = u_core.deliver_log[u_core.deliver_log.size() - 1].cycle;
      lbuf_write_at(lap_at + clear, 1'b0);
      lbuf_write_at(lap_at + offset, 1'b1);
    end
  end
  wait_delivered_count(lap_addr, 1);
  run_until_checked(u_core.checked + 20);
  stop_core();
  repeat (4) @(posedge clk);
  u_core.timing_check = 1'b0;
  lbuf_track = 1'b0;
  check_apb("CTRL.LBUF_EN writes");
  tb_measure("lbuf_en_live_writes", $sformatf("%0d", lbuf_writes));
  tb_measure("lbuf_en_live_bundles", $sformatf("%0d", u_core.checked));
  tb_measure("lbuf_en_live_loop_restarts", $sformatf("%0d", timing.loop_restarts));
  tb_measure("lbuf_en_live_captures_dropped", $sformatf("%0d", timing.captures_dropped));
  tb_measure("lbuf_en_live_replay_loop_backs", $sformatf("%0d", timing.replay_loop_backs));
  tb_measure("lbuf_en_live_fetch_loop_backs", $sformatf("%0d", timing.fetch_loop_backs));
  check_loop_predictions("lbuf_en_live");
endtask

// random loop programs in static mode with CTRL.LBUF_EN written at random times, backpressure,
// interrupts with loop-stack saves, re-executes and completed redirects
bit lbuf_random_stop;

task automatic lbuf_random_writes();
  while (!lbuf_random_stop) begin
    repeat (rng_range(2, 60)) @(posedge clk);
    if (lbuf_random_stop) break;
    u_apb.write_expect(REG_CTRL, {29'd0, rng_chance(50) ? 1'b1 : 1'b0, 1'b1, 1'b1}, 1'b0);
  end
endtask

task automatic test_lbuf_en_live_random();
  gen_cfg cfg;
  int     handler_first;
  int     handler_last;
  for (int phase = 0; phase < 3; phase++) begin
    cfg = loop_random_cfg(phase != 0);
    cfg.pct_wait = 2;
    prog = new();
    prog.build(cfg, TCM_BASE + 32'h800 + 2 * rng_range(0, 7));
    if (phase == 2) begin
      add_loop_handler(cfg, handler_first, handler_last);
      prog.place(prog.base);
    end
    use_core_defaults();
    loop_core_random(30, (phase == 0) ? 0 : 3);
    if (phase == 2) begin
      u_core.loop_interrupt_permille = 2;
      u_core.loop_handler = prog.bundles[handler_first].addr;
      u_core.loop_handler_end = prog.bundles[handler_last].addr;
    end
    lbuf_track = 1'b0;
    loop_bring_up(1'b1, 1'b1, 1'b0);
    lbuf_track = 1'b1;
    lbuf_writes = 0;
    lbuf_random_stop = 1'b0;
    boot_at(prog.entry);
    fork
      lbuf_random_writes();
      begin
        run_until_checked(3000);
        lbuf_random_stop = 1'b1;
      end
    join
    stop_core();
    repeat (4) @(posedge clk);
    u_core.timing_check = 1'b0;
    lbuf_track = 1'b0;
    check_apb("CTRL.LBUF_EN writes");
    loop_run_measures($sformatf("lbuf_en_live_random_phase%0d", phase));
    tb_measure($sformatf("lbuf_en_live_random_phase%0d_writes", phase), $sformatf("%0d", lbuf_writes));
    tb_measure($sformatf("lbuf_en_live_random_phase%0d_loop_restarts", phase), $sformatf("%0d", timing.loop_restarts));
    tb_measure($sformatf("lbuf_en_live_random_phase%0d_replay_loop_backs", phase), $sformatf("%0d", timing.replay_loop_backs));
    tb_measure($sformatf("lbuf_en_live_random_phase%0d_fetch_loop_backs", phase), $sformatf("%0d", timing.fetch_loop_backs));
    check_loop_predictions($sformatf("lbuf_en_live_random_phase%0d", phase));
  end
endtask

// invalidate status

// A trial writes CACHE_INV INV_LEAD cycles plus its offset after the first read of a cold pass, so
// the sweep of offsets meets every phase of the steady state of straight code.
localparam int INV_LEAD = 40;
localparam int INV_OFFSETS = 64;
localparam int INV_POLL_CYCLES = 100;

// With the write in cycle w and c the cycle in which the last of the covered reads issued by w+1
// hands its last beat to the cache, INV_BUSY must be set in every cycle from w+1 to c and clear
// from c+1, or from w+2 when there is no such read.

typedef enum int {
  INV_ALLOCATED,  // presented in the cycle after the write, so allocated by the write
  INV_PRESENTED,  // presented by the write and held there by ARREADY low
  INV_ISSUED,     // issued by the write with beats still to come
  INV_QUEUED      // a prefetch read issued while its buffer still held the line before it
} inv_state_e;

typedef struct {
  int unsigned latency;  // first-beat latency
  int unsigned ready;    // chance of ARREADY high in a cycle, in percent
  bit          park;     // send the fetch to the TCM at the write
  bit          reorder;  // answer any ready read, and pick again after every beat
} inv_setting_t;

int unsigned inv_trials[2];
int unsigned inv_violations[2];
int unsigned inv_reached[2][4];
int unsigned inv_queued_at_write[2];
int          inv_latest_fall[2];
int          inv_latest_hand_over[2];
string       inv_first_case;
bit          inv_parked;

function automatic string inv_kind_name(input bit all);
  /* verilator no_inline_task */
  return all ? "all" : "line";
endfunction

function automatic string inv_state_name(input inv_state_e state);
  /* verilator no_inline_task */
  case (state)
    INV_ALLOCATED: return "allocated";
    INV_PRESENTED: return "presented";
    INV_ISSUED:    return "issued";
    default:       return "queued";
  endcase
endfunction

function automatic bit inv_covers(input bit all, input logic [31:0] line, input stop_ar_t read);
  /* verilator no_inline_task */
  return all || xip_line(read.addr) == line;
endfunction

// Cycle of the last beat of read i of the AR log, or zero while it is outstanding. Reads of one ID
// follow each other, so the first last beat of the ID after the handshake is this read's.
function automatic longint unsigned inv_last_beat(input int i, input int from_r);
  if (stop_ar_log[i].issued == 0) return 0;
  for (int k = from_r; k < stop_rlast_log.size(); k++) begin
    if (stop_rlast_log[k].id == stop_ar_log[i].id && stop_rlast_log[k].cycle > stop_ar_log[i].issued) begin
      return stop_rlast_log[k].cycle;
    end
  end
  return 0;
endfunction

// Cycle in which read i hands its last beat to the cache, or zero while it has not. A prefetch read
// queued behind a full line buffer is issued only once the line before it is complete in the
// cache, so the first last beat of the ID after the handshake is again this read's.
function automatic longint unsigned inv_cache_beat(input int i, input int from_c);
  if (stop_ar_log[i].issued == 0) return 0;
  for (int k = from_c; k < stop_cache_last_log.size(); k++) begin
    if (stop_cache_last_log[k].id == stop_ar_log[i].id && stop_cache_last_log[k].cycle > stop_ar_log[i].issued) begin
      return stop_cache_last_log[k].cycle;
    end
  end
  return 0;
endfunction

// last beat of the read before read i on its ID in this pass, or zero
function automatic longint unsigned inv_previous_beat(input int i, input int from, input int from_r);
  for (int k = i - 1; k >= from; k--) begin
    if (stop_ar_log[k].id == stop_ar_log[i].id && stop_ar_log[k].issued != 0) return inv_last_beat(k, from_r);
  end
  return 0;
endfunction

// A line is installed three cycles after its last beat at the earliest, so a prefetch read issued by
// then was issued while its buffer still held the line of the read before it. No read of the pass
// is covered before the trial's write, so that line is not dropped early.
function automatic bit inv_issued_full(input int i, input int from, input int from_r);
  longint unsigned previous;
  if (!stop_is_prefetch(stop_ar_log[i]) || stop_ar_log[i].issued == 0) return 1'b0;
  previous = inv_previous_beat(i, from, from_r);
  return previous != 0 && stop_ar_log[i].issued <= previous + 3;
endfunction

// Bound for a write in cycle w over the covered reads issued by w+1: the latest cycle in which one
// of them hands its last beat to the cache (zero for none), the first cycle INV_BUSY must be clear,
// whether any of them has still not handed it over, and the latest last beat on R
function automatic void inv_bound(input bit all, input logic [31:0] line, input longint unsigned write,
                                  input int from, input int from_r, input int from_c,
                                  output longint unsigned deadline, output longint unsigned cache_last,
                                  output bit pending, output longint unsigned latest);
  longint unsigned last;
  cache_last = 0;
  latest = 0;
  pending = 1'b0;
  for (int i = from; i < stop_ar_log.size(); i++) begin
    if (!inv_covers(all, line, stop_ar_log[i])) continue;
    if (stop_ar_log[i].issued == 0 || stop_ar_log[i].issued > write + 1) continue;
    last = inv_cache_beat(i, from_c);
    if (last == 0) pending = 1'b1;
    else if (last > cache_last) cache_last = last;
    last = inv_last_beat(i, from_r);
    if (last > latest) latest = last;
  end
  deadline = write + 2;
  if (cache_last + 1 > deadline) deadline = cache_last + 1;
endfunction

// states of the covered reads at the write
function automatic void inv_states(input bit all, input logic [31:0] line, input longint unsigned write,
                                   input int from, input int from_r, output bit reached[4],
                                   output bit queued_at_write);
  longint unsigned last;
  reached = '{4{1'b0}};
  queued_at_write = 1'b0;
  for (int i = from; i < stop_ar_log.size(); i++) begin
    if (!inv_covers(all, line, stop_ar_log[i])) continue;
    if (stop_ar_log[i].presented == write + 1) reached[INV_ALLOCATED] = 1'b1;
    if (stop_ar_log[i].presented > write) continue;
    if (stop_ar_log[i].issued == 0 || stop_ar_log[i].issued > write) begin
      reached[INV_PRESENTED] = 1'b1;
      continue;
    end
    last = inv_last_beat(i, from_r);
    if (last == 0 || last > write) reached[INV_ISSUED] = 1'b1;
    if (inv_issued_full(i, from, from_r)) begin
      reached[INV_QUEUED] = 1'b1;
      if (write <= inv_previous_beat(i, from, from_r) + 3) queued_at_write = 1'b1;
    end
  end
endfunction

// the covered reads still in flight a few cycles before the write, one line each
function automatic string inv_describe(input bit all, input logic [31:0] line, input longint unsigned write,
                                       input int from, input int from_r);
  string           text;
  longint unsigned last;
  text = "";
  for (int i = from; i < stop_ar_log.size(); i++) begin
    if (!inv_covers(all, line, stop_ar_log[i]) || stop_ar_log[i].presented > write + 1) continue;
    last = inv_last_beat(i, from_r);
    if (last != 0 && last + 8 < write) continue;
    text = {text, $sformatf("\n    read ID %0d at 0x%08h presented %0d issued %0d last beat %0d%s",
                            stop_ar_log[i].id, stop_ar_log[i].addr, stop_ar_log[i].presented,
                            stop_ar_log[i].issued, last,
                            stop_ar_log[i].issued <= write && inv_issued_full(i, from, from_r)
                            ? $sformatf(" (issued with its buffer full, previous last beat %0d)",
                                        inv_previous_beat(i, from, from_r)) : "")};
  end
  return text;
endfunction

// Reset and the registers again, after a trial that may have left INV_BUSY set. The TCM, the
// dictionary and the memory model keep their contents.
task automatic inv_recover();
  bit done;
  stop_core();
  u_q.set_request(1'b0);
  u_xmem.release_all();
  reset_dut(8);
  xip_write_ctrl();
  foreach (xip_region_used[n]) if (xip_region_used[n]) xip_write_region(n);
  check_apb("configuration after a reset");
  u_q.exit(done);
  if (!done) tb_fail("Q-Channel exit not acknowledged");
  boot_at(XIP_PARK);
endtask

task automatic inv_trial(input bit all, input int offset, input inv_setting_t setting);
  string           label;
  int              from;
  int              from_r;
  int              from_c;
  int              from_poll;
  int              polls;
  longint unsigned write;
  longint unsigned deadline;
  longint unsigned last;
  longint unsigned newest;
  longint unsigned fall;
  longint unsigned latest;
  longint unsigned cache_last;
  logic [31:0]     line;
  logic [31:0]     data;
  bit              slverr;
  bit              pending;
  bit              reached[4];
  bit              queued_at_write;
  string           problem;
  int              resume;

  label = $sformatf("inv_busy_clears %s offset %0d latency %0d ARREADY %0d%%%s%s", inv_kind_name(all), offset,
                    setting.latency, setting.ready, setting.park ? " parked" : "",
                    setting.reorder ? " reordered" : "");
  u_xmem.latency_min = setting.latency;
  u_xmem.latency_max = setting.latency;
  u_xmem.arready_percent = setting.ready;
  u_xmem.reorder = setting.reorder;
  u_xmem.interleave = setting.reorder;
  xip_invalidate_all();
  u_core.prog = xip_ext_images[0];
  from = stop_ar_log.size();
  from_r = stop_rlast_log.size();
  from_c = stop_cache_last_log.size();
  xip_redirect(xip_ext_images[0].entry);
  do @(negedge clk); while (stop_ar_log.size() == from);
  write = stop_ar_log[from].presented + INV_LEAD + offset;

  // A transfer started at a falling edge has its access phase two cycles on. A line ahead of the
  // fetch is the newest line on AR, or one or two lines after it.
  while (stop_cycle + 3 < write) @(negedge clk);
  newest = 0;
  for (int i = from; i < stop_ar_log.size(); i++) begin
    if (xip_line(stop_ar_log[i].addr) > newest) newest = xip_line(stop_ar_log[i].addr);
  end
  line = 32'(newest) + 32'(32 * (offset % 3));
  from_poll = inv_polls.size();
  u_apb.write_expect(REG_CACHE_INV, all ? 32'h2 : {line[31:5], 5'b00001}, 1'b0);
  inv_parked = 1'b0;
  if (setting.park) begin
    fork
      begin
        xip_redirect(XIP_PARK);
        inv_parked = 1'b1;
      end
    join_none
  end

  // poll until low, or past the bound once every covered read is done
  polls = 0;
  do begin
    u_apb.read(REG_CACHE_STATUS, data, slverr);
    polls++;
    inv_bound(all, line, write, from, from_r, from_c, deadline, cache_last, pending, latest);
  end while (data[0] === 1'b1 && (pending || stop_cycle < deadline + INV_POLL_CYCLES) && polls < 1000);
  if (inv_write_cycle != write) begin
    tb_fail($sformatf("%s: CACHE_INV written in cycle %0d, not %0d", label, inv_write_cycle, write));
  end

  // The stream goes on through the invalidated lines, or after a park resumes at the first bundle
  // from the line ahead of the fetch on.
  if (setting.park) begin
    wait (inv_parked);
    xip_park();
    resume = 0;
    while (resume + 1 < xip_ext_images[0].bundles.size() && xip_ext_images[0].bundles[resume].addr < line) resume++;
    xip_redirect(xip_ext_images[0].bundles[resume].addr);
  end
  xip_run(24);
  xip_park();
  inv_bound(all, line, write, from, from_r, from_c, deadline, cache_last, pending, latest);
  if (pending) tb_fail({label, ": a covered read has not handed its last beat to the cache after the park"});

  // INV_BUSY is set until every covered read issued by w+1 has handed its last beat to the cache,
  // and clear from the bound on
  problem = "";
  fall = 0;
  for (int k = from_poll; k < inv_polls.size(); k++) begin
    if (inv_polls[k].setup <= write) continue;
    if (!inv_polls[k].busy && fall == 0) fall = inv_polls[k].setup;
    if (inv_polls[k].busy && inv_polls[k].setup >= deadline && problem == "") begin
      problem = $sformatf("INV_BUSY still set in cycle %0d, bound %0d", inv_polls[k].setup, deadline);
    end
    if (inv_polls[k].busy) continue;
    for (int i = from; i < stop_ar_log.size(); i++) begin
      if (!inv_covers(all, line, stop_ar_log[i]) || stop_ar_log[i].issued == 0 || stop_ar_log[i].issued > write + 1) begin
        continue;
      end
      last = inv_cache_beat(i, from_c);
      if (last >= inv_polls[k].setup && problem == "") begin
        problem = $sformatf("INV_BUSY low in cycle %0d, before the read at 0x%08h hands its last beat to the cache in cycle %0d",
                            inv_polls[k].setup, stop_ar_log[i].addr, last);
      end
    end
  end
  if (fall == 0 && problem == "") problem = "INV_BUSY never read low";

  inv_states(all, line, write, from, from_r, reached, queued_at_write);
  inv_trials[all]++;
  foreach (reached[s]) if (reached[s]) inv_reached[all][s]++;
  if (queued_at_write) inv_queued_at_write[all]++;
  if (problem == "" && latest != 0 && int'(fall) - int'(latest) > inv_latest_fall[all]) begin
    inv_latest_fall[all] = int'(fall) - int'(latest);
  end
  if (cache_last != 0 && latest != 0 && int'(cache_last) - int'(latest) > inv_latest_hand_over[all]) begin
    inv_latest_hand_over[all] = int'(cache_last) - int'(latest);
  end

  if (problem != "") begin
    inv_violations[all]++;
    if (u_core.trace || inv_violations[0] + inv_violations[1] <= 4) begin
      $display("%s: CACHE_INV 0x%08h written in cycle %0d: %s; %s%s", label,
               all ? 32'h2 : {line[31:5], 5'b00001}, write, problem,
               (fall != 0) ? $sformatf("first low read in cycle %0d", fall)
                           : $sformatf("still set in the last read, setup in cycle %0d", inv_polls[$].setup),
               inv_describe(all, line, write, from, from_r));
    end
    else begin
      $display("%s: %s", label, problem);
    end
    if (inv_first_case == "") begin
      inv_first_case = $sformatf("%s, CACHE_INV written in cycle %0d: %s", label, write, problem);
    end
    inv_recover();
  end
endtask

// Straight plaintext code from a cold cache, prefetch on. Each trial writes CACHE_INV at its own
// offset into the pass, by line for a line ahead of the fetch or all, and polls CACHE_STATUS. The
// fetch either runs on or is sent to the TCM spin loop at the write, so that no later read of the
// pass can clear INV_BUSY on the way. The decode model checks the stream.
task automatic test_inv_busy_clears();
  gen_cfg       cfg;
  code_image    p;
  inv_setting_t settings[6];
  int unsigned  reached[4];

  if (!XIP_EN) tb_fail("inv_busy_clears needs the external path");
`ifdef GSI_NETLIST
  tb_fail("inv_busy_clears needs the beats handed to the cache, which the netlist does not show");
`endif
  cfg = default_cfg();
  p = new();
  p.build_straight(cfg, XIP_BASE + 32'h100 + 2 * rng_range(0, 15), 400);
  xip_clear_env();
  xip_set_region(0, XIP_BASE, XIP_BASE + 2 * XIP_PAGE - 1, 1'b1, 1'b0, 1'b0, 1'b0, 32'd0);
  xip_ext_images = {p};
  use_core_defaults();
  u_core.watchdog_limit = 2000;
  xip_setup(p, 32'd0);

  inv_trials = '{0, 0};
  inv_violations = '{0, 0};
  inv_queued_at_write = '{0, 0};
  inv_latest_fall = '{-1000, -1000};
  inv_latest_hand_over = '{-1000, -1000};
  inv_first_case = "";
  foreach (inv_reached[k, s]) inv_reached[k][s] = 0;
  settings = '{'{latency: 16, ready: 100, park: 1'b0, reorder: 1'b0},
               '{latency: 16, ready: 100, park: 1'b1, reorder: 1'b0},
               '{latency: 16, ready: 40, park: 1'b1, reorder: 1'b0},
               '{latency: 8, ready: 100, park: 1'b1, reorder: 1'b0},
               '{latency: 2, ready: 100, park: 1'b1, reorder: 1'b0},
               '{latency: 3, ready: 100, park: 1'b0, reorder: 1'b1}};
  for (int all = 0; all < 2; all++) begin
    foreach (settings[k]) begin
      for (int offset = 0; offset < INV_OFFSETS; offset++) inv_trial(all[0], offset, settings[k]);
    end
  end
  u_xmem.arready_percent = 100;
  u_xmem.reorder = 1'b0;
  u_xmem.interleave = 1'b0;
  stop_core();

  reached = '{0, 0, 0, 0};
  for (int all = 0; all < 2; all++) begin
    tb_measure($sformatf("inv_busy_clears_%s_trials", inv_kind_name(all[0])), $sformatf("%0d", inv_trials[all]));
    for (int s = 0; s < 4; s++) begin
      tb_measure($sformatf("inv_busy_clears_%s_%s", inv_kind_name(all[0]), inv_state_name(inv_state_e'(s))),
                 $sformatf("%0d", inv_reached[all][s]));
    end
    tb_measure($sformatf("inv_busy_clears_%s_queued_at_write", inv_kind_name(all[0])),
               $sformatf("%0d", inv_queued_at_write[all]));
    tb_measure($sformatf("inv_busy_clears_%s_latest_low_after_last_beat", inv_kind_name(all[0])),
               $sformatf("%0d", inv_latest_fall[all]));
    tb_measure($sformatf("inv_busy_clears_%s_latest_hand_over_after_last_beat", inv_kind_name(all[0])),
               $sformatf("%0d", inv_latest_hand_over[all]));
    tb_measure($sformatf("inv_busy_clears_%s_violations", inv_kind_name(all[0])),
               $sformatf("%0d", inv_violations[all]));
    foreach (reached[s]) reached[s] += inv_reached[all][s];
  end
  if (inv_violations[0] + inv_violations[1] != 0) begin
    tb_fail($sformatf("%0d of %0d trials broke the INV_BUSY rule, the first: %s",
                      inv_violations[0] + inv_violations[1], inv_trials[0] + inv_trials[1], inv_first_case));
  end
  if (reached[INV_QUEUED] == 0) tb_fail("no trial met a covered prefetch read issued while its buffer was full");
  foreach (reached[s]) begin
    if (reached[s] == 0) tb_fail($sformatf("no trial met a covered read in the %s state", inv_state_name(inv_state_e'(s))));
  end
endtask

// dispatch
task automatic run_stop_test(input string test, output bit found);
  found = 1'b1;
  case (test)
    "prefetch_stop_sleep":    fork test_prefetch_stop_sleep(); join
    "prefetch_stop_wait":     fork test_prefetch_stop_wait(); join
    "prefetch_stop_qchannel": fork test_prefetch_stop_qchannel(); join
    "prefetch_stop_zeroize":  fork test_prefetch_stop_zeroize(); join
    "prefetch_ahead":         fork test_prefetch_ahead(); join
    "prefetch_page_top":      fork test_prefetch_page_top(); join
    "wake_after_replay":      fork test_wake_after_replay(); join
    "lbuf_en_live":           fork test_lbuf_en_live(1'b0); join
    "lbuf_en_live_backpressure": fork test_lbuf_en_live(1'b1); join
    "lbuf_en_live_random":    fork test_lbuf_en_live_random(); join
    "inv_busy_clears":        fork test_inv_busy_clears(); join
    default: found = 1'b0;
  endcase
endtask
