// Loader WRAP bursts and unused prefetch errors

// loader WRAP bursts

// byte lanes of one beat of a burst of size 1 << size at addr
function automatic logic [7:0] cover_lanes(input logic [31:0] addr, input logic [2:0] size);
  /* verilator no_inline_task */
  return 8'(((16'd1 << (1 << size)) - 16'd1) << addr[2:0]);
endfunction

// address of beat n of a WRAP burst
function automatic logic [31:0] cover_wrap_beat(input logic [31:0] start, input int beats,
                                                input logic [2:0] size, input int n);
  /* verilator no_inline_task */
  logic [31:0] window;
  logic [31:0] low;
  window = 32'(beats) << size;
  low = start & ~(window - 1);
  return low + ((start - low + (32'(n) << size)) & (window - 1));
endfunction

// one WRAP write and its read back from another beat of the same window
task automatic cover_wrap_burst(input logic [31:0] window_base, input int beats, input logic [2:0] size,
                                output int unsigned mismatches);
  logic [63:0] data[$];
  logic [7:0]  strb[$];
  logic [63:0] read_data[$];
  logic [1:0]  resp;
  logic [31:0] start;
  logic [31:0] beat;
  logic [7:0]  lanes;
  int unsigned bytes;

  mismatches = 0;
  bytes = 1 << size;
  start = window_base + bytes * rng_range(1, beats - 1);
  for (int n = 0; n < beats; n++) begin
    beat = cover_wrap_beat(start, beats, size, n);
    lanes = cover_lanes(beat, size);
    data.push_back({rng32(), rng32()});
    strb.push_back(lanes);
    for (int b = 0; b < 8; b++) begin
      if (lanes[b]) loader_shadow[{beat[31:3], 3'b000} + b] = data[n][8*b +: 8];
    end
  end
  u_loader.write_burst_ext(start, size, 2'b10, data, strb, resp);
  if (resp !== 2'b00) begin
    tb_fail($sformatf("WRAP write of %0d x %0d bytes at 0x%08h: BRESP %0d", beats, bytes, start, resp));
  end

  // the read starts at its own beat, so it also wraps and crosses the write's order
  start = window_base + bytes * rng_range(1, beats - 1);
  u_loader.read_burst_ext(start, beats, size, 2'b10, read_data, resp);
  if (resp !== 2'b00 || read_data.size() != beats) begin
    tb_fail($sformatf("WRAP read of %0d x %0d bytes at 0x%08h: RRESP %0d, %0d beats", beats, bytes, start, resp,
                      read_data.size()));
  end
  foreach (read_data[n]) begin
    beat = cover_wrap_beat(start, beats, size, n);
    lanes = cover_lanes(beat, size);
    for (int b = 0; b < 8; b++) begin
      if (!lanes[b]) continue;
      if (read_data[n][8*b +: 8] !== loader_shadow[{beat[31:3], 3'b000} + b]) begin
        mismatches++;
        if (mismatches < 5) begin
          $display("WRAP read %0d x %0d bytes from 0x%08h, beat %0d byte 0x%08h: 0x%02h, expected 0x%02h", beats,
                   bytes, start, n, {beat[31:3], 3'b000} + b, read_data[n][8*b +: 8],
                   loader_shadow[{beat[31:3], 3'b000} + b]);
        end
      end
    end
  end
endtask

task automatic test_loader_wrap();
  gen_cfg          cfg;
  logic [31:0]     fetch_bank;
  logic [31:0]     write_bank;
  logic [31:0]     scratch;
  logic [31:0]     window_base;
  int              lengths[4];
  int unsigned     mismatches;
  int unsigned     total_mismatches;
  int unsigned     bursts;
  longint unsigned started;
  longint unsigned ended;
  int              pairs;
  longint unsigned cycles;
  int unsigned     worst;
  int              from;
  int              to;
  int unsigned     checked_before;

  lengths = '{2, 4, 8, 16};
  for (int side = 0; side < 2; side++) begin
    fetch_bank = (side == 0) ? TCM_BASE : BANK1;
    write_bank = (side == 0) ? BANK1 : TCM_BASE;

    // straight code that loops in one bank
    cfg = default_cfg();
    prog = new();
    prog.build_straight(cfg, fetch_bank + 32'h200 + 2 * rng_range(0, 7), 120);
    use_core_defaults();
    bring_up(prog);
    run_until_checked(50);

    // every length and size, twice each, in the upper half of the other bank
    scratch = write_bank + TCM_BANK_BYTES / 2;
    loader_shadow.delete();
    total_mismatches = 0;
    bursts = 0;
    checked_before = u_core.checked;
    started = u_core.cycle;
    for (int round = 0; round < 2; round++) begin
      foreach (lengths[l]) begin
        for (int size = 0; size < 4; size++) begin
          window_base = scratch + 32'(128 * rng_range(0, 15));
          window_base = window_base + 32'((lengths[l] << size) * rng_range(0, 128 / (lengths[l] << size) - 1));
          u_loader.gap_percent = (round == 0) ? 0 : 20;
          u_loader.stall_percent = (round == 0) ? 0 : 20;
          cover_wrap_burst(window_base, lengths[l], 3'(size), mismatches);
          total_mismatches += mismatches;
          bursts++;
        end
      end
    end
    u_loader.gap_percent = 0;
    u_loader.stall_percent = 0;
    ended = u_core.cycle;
    from = deliver_at_or_after(started);
    to = deliver_at_or_after(ended);
    if (to < 0) to = u_core.deliver_log.size() - 1;
    sequential_rate(from, to, pairs, cycles, worst);
    stop_core();

    tb_measure($sformatf("loader_wrap_bank%0d_bursts", side == 0 ? 1 : 0), $sformatf("%0d", bursts));
    tb_measure($sformatf("loader_wrap_bank%0d_mismatches", side == 0 ? 1 : 0), $sformatf("%0d", total_mismatches));
    tb_measure($sformatf("loader_wrap_bank%0d_fetch_bundles_per_cycle", side == 0 ? 1 : 0), ratio(pairs, cycles));
    if (total_mismatches != 0) tb_fail($sformatf("%0d bytes read back wrong after WRAP writes", total_mismatches));
    if (u_core.checked - checked_before < 100) tb_fail("fetch stopped while the loader ran");
    if (cycles != longint'(pairs)) begin
      tb_fail($sformatf("fetch lost %0d cycles while the loader used the other bank", cycles - longint'(pairs)));
    end

    // the same bytes through full-width reads
    loader_check_shadow(scratch, scratch + TCM_BANK_BYTES / 2 - 1);
  end
endtask

// a bus error on a prefetched line that is never used

task automatic test_prefetch_error_unused();
  code_image   p;
  logic [31:0] start;
  logic [31:0] jump_line;
  logic [31:0] error_line;
  logic [31:0] error_beat;
  logic [31:0] later;
  logic [31:0] tcm_code;
  int          index;
  int          error_reads;
  int unsigned faults;
  int unsigned reads;
  bit          accepted;
  bit          done;

  // Straight code over five lines ends in a hinted jump to TCM code, placed in the first packet of
  // its line so that the fetch looks up nothing past that line. Two lines on, a second segment is
  // only ever reached by the later redirects.
  p = new();
  start = XIP_BASE + 32'h100 + 2 * rng_range(0, 7);
  jump_line = XIP_BASE + 32'h1A0;
  error_line = jump_line + 64;
  tcm_code = TCM_BASE + 32'h1000;
  void'(xip_segment(p, start, jump_line, tcm_code, 4));
  later = error_line + 2 * rng_range(0, 3);
  void'(xip_segment(p, later, error_line + 96, XIP_PARK));
  void'(xip_segment(p, tcm_code, tcm_code + 40, XIP_PARK));
  p.entry = start;
  p.main_count = p.bundles.size();
  foreach (p.bundles[i]) begin
    if (p.bundles[i].addr < jump_line + 32 && p.bundles[i].addr + 2 * p.bundles[i].len() > jump_line + 16) begin
      tb_fail("prefetch_error_unused: the jump is not in the first packet of its line");
    end
  end

  xip_clear_env();
  xip_set_region(0, XIP_BASE, XIP_BASE + XIP_PAGE - 1, 1'b1, 1'b0, KEYSTREAM_EN && rng_chance(50), 1'b0, rng32());
  xip_set_key(0, xip_random_key());
  xip_ext_images = {p};
  use_core_defaults();
  u_core.watchdog_limit = 1000;
  u_core.fault_target = XIP_PARK;
  u_xmem.latency_min = 4;
  u_xmem.latency_max = 10;
  xip_setup(p, 32'd0);
  u_core.prog = p;
  u_core.fault_target = XIP_PARK;

  // A first pass trains the BTB on the jump and warms the lines before it. The three lines after
  // the jump are then invalidated, so the second pass prefetches them from hits.
  xip_redirect(p.entry);
  wait_delivered_count(tcm_code, 1);
  xip_park();
  for (int n = 1; n <= 3; n++) xip_invalidate_line(jump_line + 32 * n);
  error_beat = error_line + 8 * rng_range(0, 3);
  u_xmem.inject_error(error_beat, rng_chance(50) ? 2'b10 : 2'b11);
  model.set_bus_error(error_beat, 1'b1);

  // second pass: the errored line is prefetched and never used
  u_xmem.clear_stats();
  faults = u_core.faults;
  xip_redirect(p.entry);
  wait_delivered_count(tcm_code, 1);
  xip_park();
  error_reads = 0;
  foreach (u_xmem.log[i]) begin
    if (xip_line(u_xmem.log[i].addr) != error_line) continue;
    if (u_xmem.log[i].id < 2) tb_fail($sformatf("demand read of the unused line 0x%08h", error_line));
    if (!u_xmem.log[i].done) tb_fail("the errored prefetch read did not complete");
    if (u_xmem.log[i].errors != 0) error_reads++;
  end
  tb_measure("prefetch_error_unused_error_reads", $sformatf("%0d", error_reads));
  tb_measure("prefetch_error_unused_faults", $sformatf("%0d", u_core.faults - faults));
  if (xip_reads_expected(error_line) && error_reads != 1) begin
    tb_fail($sformatf("%0d prefetch reads of the line two ahead ended with the error, expected 1", error_reads));
  end
  if (u_core.faults != faults) tb_fail("a fault from a prefetched line that is never used");

  // quiesce is accepted with nothing outstanding while the TCM spin goes on, then the channel runs again
  u_q.request(accepted);
  if (!accepted) tb_fail("quiesce not accepted after the errored prefetch");
  if (xip_outstanding != 0 || u_xmem.outstanding != 0) tb_fail("a read outstanding at the quiesce");
  repeat (4) @(posedge clk);
  u_q.exit(done);
  if (!done) tb_fail("Q-Channel exit not acknowledged");

  // later use with the error still there: read again, delivered with the fault
  index = -1;
  foreach (p.bundles[i]) begin
    if (index < 0 && p.bundles[i].addr >= error_line && p.bundles[i].addr + 2 * p.bundles[i].len() > error_beat
        && p.bundles[i].addr < error_beat + 8) begin
      index = i;
    end
  end
  if (index < 0) tb_fail("no bundle uses the errored beat");
  u_xmem.clear_stats();
  faults = u_core.faults;
  xip_redirect(p.bundles[index].addr);
  wait_delivered_count(XIP_PARK, 1);
  xip_park();
  reads = u_xmem.reads_of_line(error_line);
  tb_measure("prefetch_error_unused_later_error_reads", $sformatf("%0d", reads));
  tb_measure("prefetch_error_unused_later_error_faults", $sformatf("%0d", u_core.faults - faults));
  if (xip_reads_expected(error_line)) begin
    if (reads == 0) tb_fail("the errored line was not read again, so it was installed");
    if (u_core.faults == faults) tb_fail("no bus-error fault from the read that erred again");
  end

  // later use with a clean bus: read again and delivered without a fault
  u_xmem.clear_errors();
  model.set_bus_error(error_beat, 1'b0);
  u_xmem.clear_stats();
  faults = u_core.faults;
  xip_redirect(later);
  wait_delivered_count(XIP_PARK, 1);
  xip_park();
  reads = u_xmem.reads_of_line(error_line);
  tb_measure("prefetch_error_unused_later_clean_reads", $sformatf("%0d", reads));
  tb_measure("prefetch_error_unused_later_clean_faults", $sformatf("%0d", u_core.faults - faults));
  if (xip_reads_expected(error_line) && reads == 0) tb_fail("the errored line was not read again");
  if (u_core.faults != faults) tb_fail("a fault from a clean read of the line");
  stop_core();
endtask

// dispatch
task automatic run_cover_test(input string test, output bit found);
  found = 1'b1;
  case (test)
    "loader_wrap":           fork test_loader_wrap(); join
    "prefetch_error_unused": fork test_prefetch_error_unused(); join
    default: found = 1'b0;
  endcase
endtask
