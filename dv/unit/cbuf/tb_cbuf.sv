// Unit testbench of the correction buffer against a list model of its entries

module tb_cbuf;
  import gsi_pkg::*;
  import gsi_ecc_pkg::*;

  localparam int ENTRIES = 4;
  localparam int CYCLES = 40000;
  localparam int MAX_REPORTS = 20;
  localparam int REACH_MIN = 20;

  // every write-back waits at most this long when every offer is granted
  localparam int DRAIN_CYCLES = 2 * ENTRIES + 2;

  string test_name;
  int    errors;
  int    checks;
  int    reached  [string];

  logic i_clk = 1'b0;
  logic i_rst_n;

  always #5 i_clk = ~i_clk;

  // DUT ports
  logic     [1:0]           alloc_valid;
  ecc_loc_t [1:0]           alloc_loc;
  ecc_row_t [1:0]           alloc_row;
  logic     [1:0]           lookup_valid;
  ecc_loc_t [1:0]           lookup_loc;
  logic     [1:0]           l_way;
  logic     [1:0]           l_hit;
  ecc_row_t [1:0]           l_row;
  logic                     hold;
  logic                     wb_valid;
  ecc_loc_t                 wb_loc;
  ecc_row_t                 wb_row;
  logic                     wb_grant;
  logic                     tcm_write_valid;
  ecc_loc_t                 tcm_write_loc;
  logic                     tcm_init;
  logic     [1:0][1:0]      cache_write_en;
  logic     [1:0][1:0][6:0] cache_write_set;
  logic     [2:0]           cache_clear_valid;
  logic     [2:0]           cache_clear_way;
  logic     [2:0][6:0]      cache_clear_set;
  logic                     cache_clear_all;
  ecc_loc_t                 probe_loc;
  logic                     probe_hit;
  ecc_notice_t              notice;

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

  gsi_correction_buffer u_dut (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_alloc_valid      (alloc_valid),
      .i_alloc_loc        (alloc_loc),
      .i_alloc_row        (alloc_row),
      .i_lookup_valid     (lookup_valid),
      .i_lookup_loc       (lookup_loc),
      .i_l_way            (l_way),
      .o_l_hit            (l_hit),
      .o_l_row            (l_row),
      .i_hold             (hold),
      .o_wb_valid         (wb_valid),
      .o_wb_loc           (wb_loc),
      .o_wb_row           (wb_row),
      .i_wb_grant         (wb_grant),
      .i_notice           (notice),
      .i_probe_loc        (probe_loc),
      .o_probe_hit        (probe_hit)
  );

  // model
  // The list holds the entries in creation order, oldest first. An entry that leaves stays in the
  // list as a gone entry until the next cycle, so that lookup indices stay put.
  typedef struct {
    bit       live;
    bit       pending;
    ecc_loc_t loc;
    ecc_row_t row;
    int       born;
    bit       offered;
  } entry_t;

  entry_t list  [$];
  int     cycle;

  function automatic void report(string what);
    errors++;
    if (errors <= MAX_REPORTS) $display("ERROR cycle %0d: %s", cycle, what);
  endfunction

  function automatic void reach(string what);
    if (reached.exists(what)) reached[what]++;
    else reached[what] = 1;
  endfunction

  function automatic bit written(ecc_loc_t loc);
    if (!loc.cache) return tcm_init || (tcm_write_valid && tcm_write_loc == loc);
    if (cache_clear_all) return 1'b1;
    if (cache_write_en[loc.unit][loc.half] && cache_write_set[loc.unit][loc.half] == loc.row[6:0])
      return 1'b1;
    for (int port = 0; port < 3; port++) begin
      if (cache_clear_valid[port] && cache_clear_way[port] == loc.unit &&
          cache_clear_set[port] == loc.row[6:0])
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int find(ecc_loc_t loc);
    foreach (list[index]) if (list[index].live && list[index].loc == loc) return index;
    return -1;
  endfunction

  // stimulus
  int unsigned seed;
  int          alloc_pct;
  int          write_pct;
  int          hold_pct;
  int          grant_pct;
  bit          grant_all;

  function automatic ecc_loc_t random_loc();
    ecc_loc_t loc;
    loc       = '0;
    loc.cache = ($urandom % 2) != 0;
    loc.unit  = ($urandom % 2) != 0;
    loc.half  = ($urandom % 2) != 0;
    loc.row   = ECC_ROW_W'($urandom % 3);
    return loc;
  endfunction

  function automatic ecc_row_t random_row();
    ecc_row_t row;
    row.data  = {$urandom, $urandom, $urandom, $urandom};
    row.check = 16'($urandom);
    return row;
  endfunction

  task automatic drive();
    alloc_valid = '0;
    if (($urandom % 100) < alloc_pct) begin
      alloc_valid[0] = 1'b1;
      alloc_valid[1] = ($urandom % 3) == 0;
      alloc_loc[0]   = random_loc();
      do alloc_loc[1] = random_loc(); while (alloc_loc[1] == alloc_loc[0]);
      alloc_row[0] = random_row();
      alloc_row[1] = random_row();
      if (($urandom % 2) != 0) alloc_valid = {alloc_valid[0], alloc_valid[1]};
    end
    for (int lane = 0; lane < 2; lane++) begin
      lookup_valid[lane] = ($urandom % 4) != 0;
      lookup_loc[lane]   = random_loc();
      l_way[lane]        = ($urandom % 2) != 0;
    end
    hold = ($urandom % 100) < hold_pct;

    tcm_write_valid = ($urandom % 100) < write_pct;
    tcm_write_loc = random_loc();
    tcm_write_loc.cache = 1'b0;
    tcm_init = ($urandom % 400) == 0;
    for (int way = 0; way < 2; way++) begin
      for (int half = 0; half < 2; half++) begin
        cache_write_en[way][half]  = ($urandom % 100) < write_pct / 2;
        cache_write_set[way][half] = 7'($urandom % 3);
      end
    end
    for (int port = 0; port < 3; port++) begin
      cache_clear_valid[port] = ($urandom % 100) < write_pct / 3;
      cache_clear_way[port]   = ($urandom % 2) != 0;
      cache_clear_set[port]   = 7'($urandom % 3);
    end
    cache_clear_all = ($urandom % 500) == 0;
    probe_loc = random_loc();
  endtask

  // Grants follow the offer, which is visible once the inputs of the cycle settle. A grant never
  // meets another write of the same row, as in the arrays.
  task automatic grant();
    #1;
    wb_grant = wb_valid && (grant_all || (($urandom % 100) < grant_pct));
    if (wb_grant && !wb_loc.cache && tcm_write_valid && tcm_write_loc == wb_loc) begin
      tcm_write_valid = 1'b0;
    end
    if (wb_grant && wb_loc.cache) cache_write_en[wb_loc.unit][wb_loc.half] = 1'b0;
    #1;
  endtask

  // checks before the clock edge, model update at it
  // A cache lookup in A does not know the way, so it keeps the entries of both ways, and the way
  // of the hit in L picks one.
  int lookup_index_r[2][$];


  task automatic check_cycle();
    int index;

    // L stage
    for (int lane = 0; lane < 2; lane++) begin
      int expected = -1;
      for (int pick = 0; pick < lookup_index_r[lane].size(); pick++) begin
        int candidate = lookup_index_r[lane][pick];
        if (!list[candidate].loc.cache || list[candidate].loc.unit == l_way[lane])
          expected = candidate;
      end
      checks++;
      if (l_hit[lane] !== (expected >= 0)) begin
        report($sformatf("lane %0d hit %b, expected %0b", lane, l_hit[lane], expected >= 0));
      end else if (l_hit[lane] && l_row[lane] !== list[expected].row) begin
        report($sformatf("lane %0d row differs from its entry", lane));
      end
      if (l_hit[lane]) reach(list[expected].loc.cache ? "cache hit" : "TCM hit");
      if (lookup_index_r[lane].size() > 1) reach("lookup of both ways");
    end

    // write-back offer, made whenever an entry is pending
    if (hold && wb_valid) report("write-back offered in hold");
    if (!hold && !wb_valid) begin
      foreach (list[index])
      if (list[index].live && list[index].pending) begin
        report("an entry is pending and nothing is offered");
        break;
      end
    end
    if (wb_valid) begin
      index = find(wb_loc);
      checks++;
      if (index < 0) report("write-back of a row without an entry");
      else if (!list[index].pending) report("write-back of an entry written back already");
      else if (wb_row !== list[index].row) report("write-back row differs from its entry");
      else list[index].offered = 1'b1;
    end

    // probe
    checks++;
    if (probe_hit !== (find(probe_loc) >= 0)) report("probe differs");
    if (probe_hit) reach("probe hit");

    // drain bound
    if (grant_all && !hold) begin
      foreach (list[index]) begin
        if (list[index].live && list[index].pending && cycle - list[index].born > DRAIN_CYCLES)
          report($sformatf("entry pending for %0d cycles", cycle - list[index].born));
      end
    end
  endtask

  task automatic update_model();
    int index;
    int live_count;
    bit held_before[2];
    bit occupying[$];
    int next_lookup[2] [$];

    for (int entry = list.size() - 1; entry >= 0; entry--)
      if (!list[entry].live) list.delete(entry);

    // lookups see the entries before this cycle's events
    for (int lane = 0; lane < 2; lane++) begin
      next_lookup[lane] = {};
      if (!lookup_valid[lane] || alloc_valid != '0) continue;
      foreach (list[entry]) begin
        if (list[entry].live && list[entry].loc.cache == lookup_loc[lane].cache &&
            list[entry].loc.half == lookup_loc[lane].half &&
            list[entry].loc.row == lookup_loc[lane].row &&
            (list[entry].loc.cache || list[entry].loc.unit == lookup_loc[lane].unit)) begin
          next_lookup[lane].push_back(entry);
        end
      end
    end

    // Rows held when the cycle starts keep their entries, even one that lane 0 replaces or a
    // write removes.
    for (int lane = 0; lane < 2; lane++) held_before[lane] = find(alloc_loc[lane]) >= 0;

    // Places are chosen as if the cache's writes and clears of this cycle had not come, so an
    // entry that they remove still holds its place until the next cycle.
    foreach (list[index_var]) begin
      occupying.push_back(list[index_var].live &&
                          !(!list[index_var].loc.cache && written(list[index_var].loc)));
    end

    foreach (list[index_var]) begin
      if (list[index_var].live && written(list[index_var].loc)) begin
        list[index_var].live = 1'b0;
        reach(list[index_var].pending ? "removed pending" : "removed after write-back");
      end
    end
    if (wb_valid && wb_grant) begin
      index = find(wb_loc);
      if (index >= 0) list[index].pending = 1'b0;
      reach("write-back");
    end


    for (int lane = 0; lane < 2; lane++) begin
      if (!alloc_valid[lane]) continue;
      if (!alloc_loc[lane].cache && written(alloc_loc[lane])) begin
        reach("allocation dropped");
        continue;
      end
      // a row that has an entry keeps it
      if (held_before[lane]) begin
        reach("allocation of a held row");
        continue;
      end
      // a full buffer gives up the place of its oldest entry
      live_count = 0;
      foreach (occupying[entry]) live_count += occupying[entry];
      if (live_count == ENTRIES) begin
        foreach (list[entry]) begin
          if (occupying[entry]) begin
            occupying[entry] = 1'b0;
            if (list[entry].live) begin
              list[entry].live = 1'b0;
              reach(list[entry].pending ? "replaced pending" : "replaced");
            end
            break;
          end
        end
      end else if (live_count > 0 && list.size() > live_count) begin
        reach("allocation into a freed slot");
      end
      // A row that the cache writes in this cycle takes its place and leaves it empty.
      if (written(alloc_loc[lane])) begin
        reach("allocation dropped");
        list.push_back('{1'b0, 1'b0, alloc_loc[lane], alloc_row[lane], cycle, 1'b0});
        occupying.push_back(1'b1);
        continue;
      end
      list.push_back('{1'b1, 1'b1, alloc_loc[lane], alloc_row[lane], cycle, 1'b0});
      occupying.push_back(1'b1);
    end

    // A lookup hit survives to L only if its entry does.
    for (int lane = 0; lane < 2; lane++) begin
      lookup_index_r[lane] = {};
      for (int pick = 0; pick < next_lookup[lane].size(); pick++) begin
        if (list[next_lookup[lane][pick]].live)
          lookup_index_r[lane].push_back(next_lookup[lane][pick]);
      end
    end
  endtask

  task automatic run(int cycles);
    for (int step = 0; step < cycles; step++) begin
      drive();
      grant();
      check_cycle();
      @(posedge i_clk);
      update_model();
      cycle++;
      #1;
    end
  endtask

  task automatic idle_inputs();
    alloc_valid       = '0;
    alloc_loc         = '0;
    alloc_row         = '0;
    lookup_valid      = '0;
    lookup_loc        = '0;
    l_way             = '0;
    hold              = 1'b0;
    wb_grant          = 1'b0;
    tcm_write_valid   = 1'b0;
    tcm_write_loc     = '0;
    tcm_init          = 1'b0;
    cache_write_en    = '0;
    cache_write_set   = '0;
    cache_clear_valid = '0;
    cache_clear_way   = '0;
    cache_clear_set   = '0;
    cache_clear_all   = 1'b0;
    probe_loc         = '0;
  endtask

  task automatic reset_dut();
    idle_inputs();
    i_rst_n = 1'b0;
    repeat (3) @(posedge i_clk);
    #1;
    i_rst_n = 1'b1;
    list.delete();
    lookup_index_r[0] = {};
    lookup_index_r[1] = {};
  endtask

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

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    alloc_pct = 10;
    write_pct = 6;
    hold_pct  = 10;
    grant_pct = 30;
    grant_all = 1'b0;
    cycle     = 0;

    reset_dut();
    case (test_name)
      "random": run(CYCLES);
      "writeback": begin
        // every offer granted, so each entry drains within the bound
        grant_all = 1'b1;
        hold_pct  = 0;
        write_pct = 2;
        run(CYCLES / 2);
      end
      "reset": begin
        // a reset in mid-traffic empties the buffer, and the first cycle after it is checked
        for (int round = 0; round < 20; round++) begin
          run(500 + $urandom % 500);
          reset_dut();
          checks++;
          if (wb_valid || probe_hit || l_hit != '0) report("state left after reset");
          run(1);
        end
      end
      default:  report($sformatf("unknown test %s", test_name));
    endcase

    case (test_name)
      "random": begin
        require_reached("TCM hit");
        require_reached("cache hit");
        require_reached("lookup of both ways");
        require_reached("probe hit");
        require_reached("write-back");
        require_reached("removed pending");
        require_reached("removed after write-back");
        require_reached("allocation dropped");
        require_reached("allocation of a held row");
        require_reached("replaced pending");
        require_reached("replaced");
        require_reached("allocation into a freed slot");
      end
      "writeback": require_reached("write-back");
      default: ;
    endcase
    foreach (reached[what]) $display("%s: %0d", what, reached[what]);
    $display("%0d checks, %0d errors", checks, errors);
    if (errors != 0) $fatal(1, "%s: FAILED with %0d errors", test_name, errors);
    $display("TEST %s PASSED", test_name);
    $finish;
  end

endmodule
