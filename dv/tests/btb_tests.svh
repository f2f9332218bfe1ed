// BTB false hits on a bundle that runs past the exit packet into the predicted target

// Every case has its own 128-byte window of TCM code in the bank the park does not fetch from, so
// the loader rewrites it while the front end spins. Targets in the external window sit at parcel
// 0 to 7 of the first packet of their own line, so the target block is one demand read.
localparam logic [31:0] FALSE_HIT_CODE = BANK1 + 32'h100;
localparam logic [31:0] FALSE_HIT_TCM_TARGET = BANK1 + 32'h1000;
localparam logic [31:0] FALSE_HIT_EXT_TARGET = XIP_BASE + 32'h100;
localparam logic [31:0] FALSE_HIT_KEY_TARGET = XIP_BASE + XIP_PAGE + 32'h100;
localparam logic [31:0] FALSE_HIT_FREE_TARGET = XIP_BASE + 3 * XIP_PAGE + 32'h100;

typedef enum int {
  FALSE_HIT_TCM,     // target in the TCM
  FALSE_HIT_HIT,     // target line valid in the cache
  FALSE_HIT_MISS,    // target line invalidated, read clean
  FALSE_HIT_BUS,     // target line invalidated, every beat answers with a bus error
  FALSE_HIT_REGION,  // target in no region
  FALSE_HIT_KEY      // target in an encrypted region whose key slot is empty
} false_hit_kind_e;

function automatic string false_hit_name(input false_hit_kind_e kind);
  /* verilator no_inline_task */
  case (kind)
    FALSE_HIT_TCM:    return "tcm";
    FALSE_HIT_HIT:    return "hit";
    FALSE_HIT_MISS:   return "miss";
    FALSE_HIT_BUS:    return "bus_error";
    FALSE_HIT_REGION: return "region";
    default:          return "key";
  endcase
endfunction

class false_hit_case;
  int unsigned window;       // first packet of the block
  int unsigned entry;        // redirect target, in the first packet
  int unsigned exit_addr;    // trained transfer, ending in the second packet
  int unsigned exit_parcel;  // its last parcel, where the BTB entry lives
  int unsigned bundle;       // the bundle that covers the exit parcel after the rewrite
  int          length;       // its parcels
  int          leading;      // bundles from the entry up to it
  code_image   old_code;
  code_image   new_code;
endclass

// accept cycle of every beat of one watched line, counted as the decode model counts cycles
longint unsigned false_hit_cycle;
logic [31:0]     false_hit_watch;
longint unsigned false_hit_beat_at[logic [31:0]];
logic [31:0]     false_hit_read_addr[4];
int unsigned     false_hit_read_beats[4];

always @(posedge clk) begin
  logic [31:0] beat;
  false_hit_cycle++;
  if (rst_n) begin
    if (m_rvalid === 1'b1 && m_rready === 1'b1) begin
      beat = {false_hit_read_addr[m_rid][31:5],
              5'((false_hit_read_addr[m_rid][4:0] + 5'(8 * false_hit_read_beats[m_rid])) & 5'h18)};
      if (xip_line(beat) == false_hit_watch && !false_hit_beat_at.exists(beat)) begin
        false_hit_beat_at[beat] = false_hit_cycle;
      end
      false_hit_read_beats[m_rid]++;
    end
    if (m_arvalid === 1'b1 && m_arready === 1'b1) begin
      false_hit_read_addr[m_arid] = m_araddr;
      false_hit_read_beats[m_arid] = 0;
    end
  end
end

function automatic bit false_hit_usable(input int parcels, input bit transfer);
  /* verilator no_inline_task */
  if (parcels < (transfer ? 3 : 2) || parcels > 9) return 1'b0;
  return DECOMP_EN || parcels % 2 == 1;
endfunction

// lengths of plain bundles that fill exactly the given parcels, or 0 when none do
function automatic bit false_hit_fill(input int parcels, output int lengths[$]);
  bit reach[32];
  int choices[$];
  if (parcels < 0 || parcels >= 32) return 1'b0;
  reach[0] = 1'b1;
  for (int n = 1; n <= parcels; n++) begin
    reach[n] = 1'b0;
    for (int len = 2; len <= 9 && len <= n; len++) begin
      if (false_hit_usable(len, 1'b0) && reach[n - len]) reach[n] = 1'b1;
    end
  end
  lengths.delete();
  if (!reach[parcels]) return 1'b0;
  while (parcels > 0) begin
    choices.delete();
    for (int len = 2; len <= 9 && len <= parcels; len++) begin
      if (false_hit_usable(len, 1'b0) && reach[parcels - len]) choices.push_back(len);
    end
    lengths.push_back(choices[rng_range(0, choices.size() - 1)]);
    parcels -= lengths[lengths.size() - 1];
  end
  return 1'b1;
endfunction

function automatic int unsigned false_hit_plain(input code_image p, input int unsigned addr, input int len);
  bundle_desc b;
  b = new();
  if (!p.shape(b, len, 1'b0, DECOMP_EN)) tb_fail($sformatf("no plain bundle of %0d parcels", len));
  b.addr = addr;
  b.decode = 2'(rng32());
  p.add_placed(b);
  return addr + 2 * len;
endfunction

// The old code is plain bundles from the entry and a taken transfer whose last parcel lies in the
// second packet. The new code has plain bundles only, and one of them starts at or before that
// parcel in the second packet and ends in the packet after it, which the block does not read.
function automatic false_hit_case false_hit_build(input int index, input int length, input int unsigned target);
  false_hit_case c;
  bundle_desc    b;
  int            lead_old[$];
  int            lead_new[$];
  int            first;
  int            start;
  int            last;
  int            exit_length;
  int unsigned   addr;
  bit            found;

  c = new();
  c.window = FALSE_HIT_CODE + 32'h80 * index;
  c.length = length;
  found = 1'b0;
  for (int tries = 0; tries < 400 && !found; tries++) begin
    start = 8 + rng_range((9 - length > 0) ? 9 - length : 0, 7);
    last = rng_range(start, 15);
    first = rng_range(0, 7);
    exit_length = rng_range(3, 9);
    found = false_hit_usable(exit_length, 1'b1) && last - exit_length + 1 >= first
            && false_hit_fill(last - exit_length + 1 - first, lead_old)
            && false_hit_fill(start - first, lead_new);
  end
  if (!found) tb_fail($sformatf("no block shape for a %0d-parcel bundle", length));

  // old code and its training target
  c.entry = c.window + 2 * first;
  c.old_code = new();
  addr = c.entry;
  foreach (lead_old[i]) addr = false_hit_plain(c.old_code, addr, lead_old[i]);
  b = new();
  void'(c.old_code.shape(b, exit_length, 1'b1, DECOMP_EN));
  b.addr = addr;
  b.decode = 2'(rng32());
  b.ctrl = rng_chance(50) ? CTRL_BRANCH : CTRL_JUMP;
  b.behaviour = BEH_ALWAYS;
  b.hint = 1'b1;
  b.target_addr = target;
  c.old_code.add_placed(b);
  c.exit_addr = addr;
  c.exit_parcel = c.window + 2 * last;
  c.old_code.entry = c.entry;
  c.old_code.base = c.entry;
  c.old_code.main_count = c.old_code.bundles.size();

  // new code, a short run after the long bundle, and back to the park
  c.new_code = new();
  addr = c.entry;
  foreach (lead_new[i]) addr = false_hit_plain(c.new_code, addr, lead_new[i]);
  c.leading = lead_new.size();
  c.bundle = addr;
  addr = false_hit_plain(c.new_code, addr, length);
  void'(xip_segment(c.new_code, addr, addr + 2 * rng_range(2, 10), XIP_PARK));
  c.new_code.entry = c.entry;
  c.new_code.base = c.entry;
  c.new_code.main_count = c.new_code.bundles.size();
  return c;
endfunction

// a few plain bundles at the target and a jump to the park
function automatic code_image false_hit_target_code(input int unsigned target);
  code_image p;
  p = new();
  void'(xip_segment(p, target, target + 2 * rng_range(2, 6), XIP_PARK));
  p.entry = target;
  p.main_count = p.bundles.size();
  return p;
endfunction

// the target of one case and kind, on a line of its own
function automatic int unsigned false_hit_target(input false_hit_kind_e kind, input int line);
  int unsigned offset;
  offset = 32'h40 * line + 2 * rng_range(0, 7);
  case (kind)
    FALSE_HIT_TCM:    return FALSE_HIT_TCM_TARGET + offset;
    FALSE_HIT_REGION: return FALSE_HIT_FREE_TARGET + offset;
    FALSE_HIT_KEY:    return FALSE_HIT_KEY_TARGET + offset;
    default:          return FALSE_HIT_EXT_TARGET + offset;
  endcase
endfunction

// TCM code through the loader, into the model as well
task automatic false_hit_write(input code_image p);
  logic [7:0]  bytes[int unsigned];
  int unsigned first;
  int unsigned last;
  first = '1;
  last = 0;
  foreach (p.image[a]) begin
    bytes[a] = p.image[a];
    if (a < first) first = a;
    if (a > last) last = a;
  end
  loader_write_bytes(first, last, bytes, 1'b1);
endtask

// the next delivery after a given address, from a given cycle on, or 0
function automatic int unsigned false_hit_after(input int unsigned addr, input longint unsigned from);
  for (int i = deliver_at_or_after(from); i >= 0 && i + 1 < u_core.deliver_log.size(); i++) begin
    if (u_core.deliver_log[i].addr == addr) return u_core.deliver_log[i + 1].addr;
  end
  return 0;
endfunction

// first presentation of an address after a cycle, or 0
function automatic longint unsigned false_hit_presented(input int unsigned addr, input longint unsigned after);
  foreach (u_core.present_log[i]) begin
    if (u_core.present_log[i].cycle > after && u_core.present_log[i].addr == addr) return u_core.present_log[i].cycle;
  end
  return 0;
endfunction

// One case: train the transfer, rewrite the block, set up the target line, redirect to the
// entry. Returns the cycles from that redirect to the long bundle's presentation.
task automatic false_hit_round(input string label, input false_hit_case c, input false_hit_kind_e kind,
                               input int unsigned target, output int unsigned cycles);
  longint unsigned at;
  longint unsigned presented;
  longint unsigned last_beat;
  logic [31:0]     packet;
  int              tail;
  int unsigned     faults;
  int unsigned     next;

  // Training, while the target is clean. The delivery log holds wrong-path bundles too, so only
  // the second pass, which the BTB predicts, must go on to the target.
  false_hit_write(c.old_code);
  u_core.prog = c.old_code;
  for (int pass = 0; pass < 2; pass++) begin
    xip_redirect(c.entry);
    at = u_core.last_redirect;
    wait_delivered_count(XIP_PARK, 1);
  end
  next = false_hit_after(c.exit_addr, at);
  if (next != target) begin
    tb_fail($sformatf("%s: transfer 0x%08h followed by 0x%08h after training, expected 0x%08h", label,
                      c.exit_addr, next, target));
  end
  xip_park();

  // the block rewritten, with the entry of the old transfer still in the BTB
  false_hit_write(c.new_code);
  u_core.prog = c.new_code;
  packet = target & ~32'hF;
  if (kind == FALSE_HIT_BUS) begin
    for (int n = 0; n < 4; n++) begin
      u_xmem.inject_error(xip_line(target) + 8 * n, rng_chance(50) ? 2'b10 : 2'b11);
      model.set_bus_error(xip_line(target) + 8 * n, 1'b1);
    end
  end
  if (kind == FALSE_HIT_MISS || kind == FALSE_HIT_BUS) xip_invalidate_line(target);

  // the false hit
  false_hit_watch = xip_line(target);
  false_hit_beat_at.delete();
  u_xmem.clear_stats();
  faults = u_core.faults;
  xip_redirect(c.entry);
  at = u_core.last_redirect;
  wait_delivered_count(XIP_PARK, 1);
  presented = false_hit_presented(c.bundle, at);
  if (presented == 0) tb_fail($sformatf("%s: bundle 0x%08h not presented", label, c.bundle));
  if (u_core.faults != faults) tb_fail($sformatf("%s: %0d faults delivered", label, u_core.faults - faults));
  cycles = 32'(presented - at);

  // A read of the target line shows that the BTB predicted the exit. The cut from the wrong bytes
  // waits for the last target beat that the parcels past the second packet fall on. That beat
  // reaches the cache a cycle after it is accepted and the cut follows a cycle later. The bundle is
  // in X in the next cycle, its correction to its own address cuts it again two cycles after that,
  // and it is presented two cycles after the new cut, seven cycles after the beat in all.
  if (kind == FALSE_HIT_MISS || kind == FALSE_HIT_BUS) begin
    if (u_xmem.reads_of_line(target) == 0) tb_fail($sformatf("%s: target line 0x%08h not read", label, xip_line(target)));
    tail = int'((c.bundle - c.window - 16) / 2) + c.length - 8;
    last_beat = 0;
    for (int n = 0; n < ((tail > 4) ? 2 : 1); n++) begin
      if (!false_hit_beat_at.exists(packet + 8 * n)) begin
        tb_fail($sformatf("%s: beat 0x%08h of the target not accepted", label, packet + 8 * n));
      end
      if (false_hit_beat_at[packet + 8 * n] > last_beat) last_beat = false_hit_beat_at[packet + 8 * n];
    end
    if (presented != last_beat + 7) begin
      tb_fail($sformatf("%s: bundle 0x%08h presented in cycle %0d, expected %0d (target beat accepted in %0d)",
                        label, c.bundle, presented, last_beat + 7, last_beat));
    end
  end
  xip_park();
  if (kind == FALSE_HIT_BUS) begin
    u_xmem.clear_errors();
    for (int n = 0; n < 4; n++) model.set_bus_error(xip_line(target) + 8 * n, 1'b0);
  end

  // The correction removed the entry, so the block now runs straight: the first bundle four
  // cycles after the redirect, one a cycle after it.
  xip_redirect(c.entry);
  at = u_core.last_redirect;
  wait_delivered_count(XIP_PARK, 1);
  presented = false_hit_presented(c.bundle, at);
  if (presented != at + 4 + c.leading) begin
    tb_fail($sformatf("%s: second run presents bundle 0x%08h %0d cycles after the redirect, expected %0d",
                      label, c.bundle, presented - at, 4 + c.leading));
  end
  xip_park();
endtask

// Lengths of the long bundle, longest first, two cases each. Shorter bundles need a later start
// in the second packet to reach the next one.
function automatic void false_hit_lengths(output int lengths[$]);
  /* verilator no_inline_task */
  lengths.delete();
  for (int len = 9; len >= 2; len--) begin
    if (false_hit_usable(len, 1'b0)) lengths = {lengths, len, len};
  end
endfunction

// the trained transfer of a case pointed at another target
function automatic void false_hit_retarget(input false_hit_case c, input int unsigned target);
  bundle_desc b;
  b = c.old_code.at[c.exit_addr];
  b.target_addr = target;
  c.old_code.encode(b);
endfunction

// one test over every length with the given target kinds in turn, each case trained afresh
task automatic false_hit_run(input string test, input false_hit_kind_e kinds[$]);
  false_hit_case   cases[$];
  code_image       targets[$];
  code_image       boot;
  int              lengths[$];
  int unsigned     target[int][int];
  int unsigned     cycles[int][int];
  int unsigned     measured;
  int unsigned     best[int];
  int unsigned     worst[int];
  string           label;
  false_hit_kind_e kind;

  // every case gets a target of each kind, at a random parcel of its own line
  false_hit_lengths(lengths);
  foreach (lengths[i]) begin
    foreach (kinds[k]) begin
      target[i][k] = false_hit_target(kinds[k], kinds.size() * i + k);
      targets.push_back(false_hit_target_code(target[i][k]));
    end
    // the case's transfer is rebuilt for each target below, the shape stays
    cases.push_back(false_hit_build(i, lengths[i], target[i][0]));
  end

  xip_clear_env();
  xip_set_region(0, XIP_BASE, XIP_BASE + XIP_PAGE - 1, 1'b1, 1'b0, 1'b0, 1'b0, rng32());
  xip_set_region(1, XIP_BASE + XIP_PAGE, XIP_BASE + 2 * XIP_PAGE - 1, 1'b1, 1'b0, 1'b1, 1'b1, rng32());
  xip_set_key(0, xip_random_key());
  foreach (targets[i]) begin
    if (targets[i].entry - TCM_BASE < TCM_BYTES) xip_tcm_images.push_back(targets[i]);
    else xip_ext_images.push_back(targets[i]);
  end
  use_core_defaults();
  u_xmem.latency_min = 4;
  u_xmem.latency_max = 12;
  boot = new();
  xip_setup(boot, 32'd0);
  u_core.fault_target = XIP_PARK;

  foreach (kinds[k]) begin
    best[k] = '1;
    worst[k] = 0;
  end
  foreach (cases[i]) begin
    foreach (kinds[k]) begin
      kind = kinds[k];
      if (k != 0) false_hit_retarget(cases[i], target[i][k]);
      label = $sformatf("case %0d, %0d parcels at 0x%08h, exit parcel 0x%08h, %s target 0x%08h", i,
                        cases[i].length, cases[i].bundle, cases[i].exit_parcel, false_hit_name(kind), target[i][k]);
      if (u_core.trace) $display("%s: %s", test, label);
      false_hit_round(label, cases[i], kind, target[i][k], measured);
      cycles[i][k] = measured;
      if (cycles[i][k] < best[k]) best[k] = cycles[i][k];
      if (cycles[i][k] > worst[k]) worst[k] = cycles[i][k];
    end
  end
  stop_core();

  foreach (kinds[k]) begin
    kind = kinds[k];
    tb_measure($sformatf("%s_%s_bundle_cycles", test, false_hit_name(kind)), $sformatf("%0d..%0d", best[k], worst[k]));
  end
  tb_measure($sformatf("%s_cases", test), $sformatf("%0d", cases.size()));

  // a cache hit follows the cycle rules of a TCM read
  foreach (cases[i]) begin
    foreach (kinds[k]) begin
      foreach (kinds[m]) begin
        if (kinds[k] == FALSE_HIT_TCM && kinds[m] == FALSE_HIT_HIT && cycles[i][k] != cycles[i][m]) begin
          tb_fail($sformatf("case %0d: bundle presented %0d cycles after the redirect with the target in the TCM and %0d with a cache hit",
                            i, cycles[i][k], cycles[i][m]));
        end
      end
    end
  end
endtask

task automatic test_false_hit_plain();
  false_hit_kind_e kinds[$];
  kinds.push_back(FALSE_HIT_TCM);
  if (XIP_EN) begin
    kinds.push_back(FALSE_HIT_HIT);
    kinds.push_back(FALSE_HIT_MISS);
  end
  false_hit_run("false_hit_plain", kinds);
endtask

task automatic test_false_hit_fault();
  false_hit_kind_e kinds[$];
  kinds.push_back(FALSE_HIT_BUS);
  false_hit_run("false_hit_fault", kinds);
endtask

task automatic test_false_hit_region();
  false_hit_kind_e kinds[$];
  kinds.push_back(FALSE_HIT_REGION);
  false_hit_run("false_hit_region", kinds);
endtask

task automatic test_false_hit_key();
  false_hit_kind_e kinds[$];
  kinds.push_back(FALSE_HIT_KEY);
  false_hit_run("false_hit_key", kinds);
endtask

// dispatch
task automatic run_btb_test(input string test, output bit found);
  found = 1'b1;
  case (test)
    "false_hit_plain":  fork test_false_hit_plain(); join
    "false_hit_fault":  fork test_false_hit_fault(); join
    "false_hit_region": fork test_false_hit_region(); join
    "false_hit_key":    fork test_false_hit_key(); join
    default: found = 1'b0;
  endcase
endtask
