// Random bundle programs and the testbench's own random source
package gen_pkg;
  import gsi_pkg::*;

  // run report
  string test_name = "none";
  bit    test_failed;

  function automatic void tb_fail(string reason);
    if (!test_failed) $display("TEST %s FAILED: %s", test_name, reason);
    test_failed = 1'b1;
    $fatal(1, "test failed");
  endfunction

  function automatic void tb_measure(string name, string value);
    $display("MEASURE %s %s", name, value);
  endfunction

  // random source
  // We use our own xorshift64* rather than $urandom, so a seed gives the same sequence in every
  // simulator. The bus models and the decode model draw from it at the same clock edge, in the
  // order the simulator runs their blocks, so their stimulus for one seed can still differ
  // between simulators.
  longint unsigned rng_state = 64'h9E37_79B9_7F4A_7C15;

  function automatic int unsigned rng32();
    longint unsigned product;
    rng_state = rng_state ^ (rng_state >> 12);
    rng_state = rng_state ^ (rng_state << 25);
    rng_state = rng_state ^ (rng_state >> 27);
    product = rng_state * 64'h2545_F491_4F6C_DD1D;
    return product[63:32];
  endfunction

  function automatic void rng_seed(int unsigned seed);
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ ({32'd0, seed} * 64'hD1B5_4A32_D192_ED03);
    if (rng_state == 64'd0) rng_state = 64'd1;
    repeat (4) void'(rng32());
  endfunction

  // uniform in lo..hi, both included
  function automatic int rng_range(int lo, int hi);
    if (hi <= lo) return lo;
    return lo + int'(rng32() % ($unsigned(hi - lo) + 1));
  endfunction

  function automatic bit rng_chance(int percent);
    return int'(rng32() % 100) < percent;
  endfunction

  // branch behaviour seen by the core
  typedef enum int {
    BEH_ALWAYS,
    BEH_NEVER,
    BEH_PATTERN
  } behaviour_e;

  function automatic logic [15:0] make_header(int slots, logic [3:0] cmask, ctrl_kind_e ctrl,
                                               wait_kind_e wait_kind, logic hint,
                                               logic [1:0] loop_pop, logic [1:0] decode);
    header_t header;
    header.slots_m1  = 2'(slots - 1);
    header.cmask     = cmask;
    header.ctrl      = ctrl;
    header.hint      = hint;
    header.wait_kind = wait_kind;
    header.loop_pop  = loop_pop;
    header.decode    = decode;
    return header;
  endfunction

  // one bundle of a program
  class bundle_desc;
    int unsigned addr;
    int          index;
    int          slots = 1;
    logic [3:0]  cmask = 4'd0;
    ctrl_kind_e  ctrl = CTRL_NONE;
    wait_kind_e  wait_kind = WAIT_NONE;
    logic        hint = 1'b0;
    logic [1:0]  decode = 2'd0;
    int          target_index = -1;
    int          alt_index = -1;
    int unsigned target_addr;  // direct target when target_index < 0
    behaviour_e  behaviour = BEH_ALWAYS;
    logic [7:0]  pattern = 8'd0;
    int          pattern_len = 1;

    // loop setup fields, used only when loops are switched on
    logic [15:0] loop_count = 16'd1;
    logic [9:0]  loop_length = 10'd2;
    logic        loop_buffered = 1'b0;
    // a nonzero body in bundles sets loop_length from the placed addresses
    int          loop_body = 0;
    logic [1:0]  loop_pop = 2'd0;

    // a raw header replaces the encoded one (illegal encodings)
    bit          raw_header_valid;
    logic [15:0] raw_header = 16'd0;
    bit          raw_last_valid;
    logic [31:0] raw_last = 32'd0;

    function int len();
      int parcels;
      parcels = 1;
      for (int i = 0; i < slots; i++) parcels += cmask[i] ? 1 : 2;
      return parcels;
    endfunction

    function logic [15:0] header();
      if (raw_header_valid) return raw_header;
      return make_header(slots, cmask, ctrl, wait_kind, hint, loop_pop, decode);
    endfunction
  endclass

  // generator settings
  class gen_cfg;
    int main_bundles = 200;
    int functions = 4;
    int function_bundles = 6;
    int pct_compress = 30;
    int pct_branch = 12;
    int pct_backward = 30;
    int pct_jump = 3;
    int pct_call = 4;
    int pct_indirect = 3;
    int pct_wait = 0;
    int pct_loop = 0;
    int pct_illegal = 0;
    int pct_hint_wrong = 10;
    int min_slots = 1;
    int max_slots = 4;
    bit decomp_en = 1'b1;
    bit all_18_byte = 1'b0;
    bit loops_en = 1'b0;

    // loops
    int loop_max_depth = 3;
    int loop_max_count = 4;
    int loop_max_items = 8;        // items of a body, a nested loop being one item
    int pct_loop_unbuffered = 25;  // loops that run from fetch although they would fit
    int pct_loop_exit = 4;         // taken branch out of the innermost loop
    int pct_loop_long_count = 5;   // a count up to 300
  endclass

  class code_image;
    int unsigned       base;
    int unsigned       entry;
    int unsigned       limit;  // first byte after the image
    logic [7:0]        image[int unsigned];
    logic [31:0]       dict[DICT_ENTRIES];
    bundle_desc        bundles[$];
    bundle_desc        at[int unsigned];
    int                main_count;
    int                function_start[$];
    int unsigned       exec_count[int unsigned];

    function new();
      for (int i = 0; i < DICT_ENTRIES; i++) dict[i] = rng32();
    endfunction

    // shapes
    function automatic bundle_desc new_bundle(gen_cfg cfg, bit transfer);
      bundle_desc b;
      b = new();
      b.index = bundles.size();
      b.decode = 2'(rng32());
      if (cfg.all_18_byte) begin
        b.slots = 4;
      end else begin
        b.slots = rng_range(cfg.min_slots, cfg.max_slots);
      end
      b.cmask = 4'd0;
      if (cfg.decomp_en && !cfg.all_18_byte) begin
        for (int i = 0; i < b.slots; i++) b.cmask[i] = rng_chance(cfg.pct_compress);
      end

      // a transfer lives in a full last slot
      if (transfer) b.cmask[b.slots-1] = 1'b0;
      bundles.push_back(b);
      return b;
    endfunction

    function automatic void set_branch(bundle_desc b, gen_cfg cfg, bit backward);
      b.ctrl = CTRL_BRANCH;
      if (backward) begin
        b.behaviour = BEH_PATTERN;
        b.pattern_len = rng_range(2, 8);
        b.pattern = 8'(rng32());
        b.pattern[rng_range(0, b.pattern_len - 1)] = 1'b0;
      end else begin
        case (rng_range(0, 2))
          0: b.behaviour = BEH_ALWAYS;
          1: b.behaviour = BEH_NEVER;
          default: begin
            b.behaviour = BEH_PATTERN;
            b.pattern_len = rng_range(1, 8);
            b.pattern = 8'(rng32());
          end
        endcase
      end
      b.hint = likely_taken(b);
      if (rng_chance(cfg.pct_hint_wrong)) b.hint = !b.hint;
    endfunction

    function automatic bit likely_taken(bundle_desc b);
      int ones;
      if (b.behaviour == BEH_ALWAYS) return 1'b1;
      if (b.behaviour == BEH_NEVER) return 1'b0;
      ones = 0;
      for (int i = 0; i < b.pattern_len; i++) ones += int'(b.pattern[i]);
      return 2 * ones > b.pattern_len;
    endfunction

    // random program: a main body that ends in a jump back to its start, then the functions
    function automatic void build(gen_cfg cfg, int unsigned start);
      bundle_desc b;
      int choice;
      int jump_end;
      int call_end;
      int indirect_end;
      int wait_end;
      int loop_end;
      int illegal_end;

      jump_end = cfg.pct_branch + cfg.pct_jump;
      call_end = jump_end + cfg.pct_call;
      indirect_end = call_end + cfg.pct_indirect;
      wait_end = indirect_end + cfg.pct_wait;
      loop_end = wait_end + cfg.pct_loop;
      illegal_end = loop_end + cfg.pct_illegal;

      bundles.delete();
      function_start.delete();
      main_count = cfg.main_bundles;
      if (cfg.loops_en) begin
        build_loops(cfg, start);
        return;
      end

      for (int i = 0; i < cfg.main_bundles; i++) begin
        choice = rng_range(0, 99);
        if (i == cfg.main_bundles - 1) begin
          b = new_bundle(cfg, 1'b1);
          b.ctrl = CTRL_JUMP;
          b.hint = 1'b1;
          b.target_index = 0;
        end else if (choice < cfg.pct_branch && i < cfg.main_bundles - 2) begin
          b = new_bundle(cfg, 1'b1);
          if (i > 2 && rng_chance(cfg.pct_backward)) begin
            set_branch(b, cfg, 1'b1);
            b.target_index = rng_range((i > 8) ? i - 8 : 0, i - 1);
          end else begin
            set_branch(b, cfg, 1'b0);
            b.target_index = rng_range(i + 1, (i + 12 < cfg.main_bundles - 1) ? i + 12 : cfg.main_bundles - 1);
          end
        end else if (choice < jump_end && choice >= cfg.pct_branch && i < cfg.main_bundles - 2) begin
          b = new_bundle(cfg, 1'b1);
          b.ctrl = CTRL_JUMP;
          b.hint = !rng_chance(cfg.pct_hint_wrong);
          b.target_index = rng_range(i + 1, (i + 12 < cfg.main_bundles - 1) ? i + 12 : cfg.main_bundles - 1);
        end else if (choice < call_end && choice >= jump_end && cfg.functions > 0) begin
          b = new_bundle(cfg, 1'b1);
          b.ctrl = CTRL_CALL;
          b.hint = !rng_chance(cfg.pct_hint_wrong);
          b.target_index = -2 - rng_range(0, cfg.functions - 1);
        end else if (choice < indirect_end && choice >= call_end && i < cfg.main_bundles - 3) begin
          b = new_bundle(cfg, 1'b1);
          b.ctrl = CTRL_INDIRECT;
          b.target_index = rng_range(i + 1, (i + 20 < cfg.main_bundles - 1) ? i + 20 : cfg.main_bundles - 1);
          b.alt_index = rng_range(i + 1, (i + 20 < cfg.main_bundles - 1) ? i + 20 : cfg.main_bundles - 1);
        end else if (choice < wait_end && choice >= indirect_end) begin
          b = new_bundle(cfg, 1'b0);
          b.wait_kind = rng_chance(50) ? WAIT_SLEEP : WAIT_FRAME;
        end else if (choice < illegal_end && choice >= loop_end && i > 0 && i < cfg.main_bundles - 2) begin
          // an illegal header on a bundle that is otherwise plain
          b = new_bundle(cfg, 1'b0);
          b.raw_header_valid = 1'b1;
          case (rng_range(0, 3))
            0: b.raw_header = make_header(b.slots, b.cmask, CTRL_RSVD, WAIT_NONE, 1'b0, 2'd0, b.decode);
            1: b.raw_header = make_header(b.slots, b.cmask, CTRL_NONE, WAIT_RSVD, 1'b0, 2'd0, b.decode);
            2: b.raw_header = make_header(b.slots, b.cmask, CTRL_NONE, WAIT_NONE, 1'b1, 2'd0, b.decode);
            default: b.raw_header = make_header(b.slots, b.cmask, CTRL_NONE, WAIT_NONE, 1'b0, 2'd3, b.decode);
          endcase
        end else begin
          b = new_bundle(cfg, 1'b0);
        end
      end

      emit_functions(cfg, 1'b1);
      place(start);
    endfunction

    // Functions after the main body. With nested calls a function calls only higher-numbered
    // functions, so there is no recursion.
    function automatic void emit_functions(gen_cfg cfg, bit nested_calls);
      bundle_desc b;
      int first;
      int count;
      int choice;
      for (int f = 0; f < cfg.functions; f++) begin
        first = bundles.size();
        function_start.push_back(first);
        count = (cfg.function_bundles < 2) ? 2 : cfg.function_bundles;
        for (int j = 0; j < count; j++) begin
          choice = rng_range(0, 99);
          if (j == count - 1) begin
            b = new_bundle(cfg, 1'b1);
            b.ctrl = CTRL_RETURN;
          end else if (choice < cfg.pct_branch && j < count - 2) begin
            b = new_bundle(cfg, 1'b1);
            set_branch(b, cfg, 1'b0);
            b.target_index = first + rng_range(j + 1, count - 1);
          end else if (nested_calls && choice < cfg.pct_branch + cfg.pct_call && f < cfg.functions - 1) begin
            b = new_bundle(cfg, 1'b1);
            b.ctrl = CTRL_CALL;
            b.hint = !rng_chance(cfg.pct_hint_wrong);
            b.target_index = -2 - rng_range(f + 1, cfg.functions - 1);
          end else begin
            b = new_bundle(cfg, 1'b0);
          end
        end
      end

      // call targets hold a function number until the functions are placed
      foreach (bundles[i]) begin
        if (bundles[i].target_index <= -2) begin
          bundles[i].target_index = function_start[-2 - bundles[i].target_index];
        end
      end
    endfunction

    // straight-line code only, ending in a jump to the first bundle
    function automatic void build_straight(gen_cfg cfg, int unsigned start, int count);
      bundle_desc b;
      bundles.delete();
      function_start.delete();
      main_count = count;
      for (int i = 0; i < count; i++) begin
        if (i == count - 1) begin
          b = new_bundle(cfg, 1'b1);
          b.ctrl = CTRL_JUMP;
          b.hint = 1'b1;
          b.target_index = 0;
        end else begin
          b = new_bundle(cfg, 1'b0);
        end
      end
      place(start);
    endfunction

    // addresses, then the image
    function automatic void place(int unsigned start);
      int unsigned addr;
      base = start;
      entry = start;
      addr = start;
      at.delete();
      foreach (bundles[i]) begin
        bundles[i].addr = addr;
        at[addr] = bundles[i];
        addr += 2 * bundles[i].len();
      end
      limit = addr;
      set_loop_lengths();
      encode_all();
    endfunction

    // loop programs

    function automatic void set_loop_lengths();
      int last;
      foreach (bundles[i]) begin
        if (bundles[i].ctrl != CTRL_LOOP || bundles[i].loop_body <= 0) continue;
        last = i + bundles[i].loop_body;
        if (last >= bundles.size()) continue;
        bundles[i].loop_length = 10'((bundles[last].addr + 2 * bundles[last].len() - bundles[i+1].addr) / 2);
      end
    endfunction

    function automatic bundle_desc plain_bundle(gen_cfg cfg);
      return new_bundle(cfg, 1'b0);
    endfunction

    function automatic bundle_desc loop_setup(gen_cfg cfg, int count, bit buffered);
      bundle_desc b;
      b = new_bundle(cfg, 1'b1);
      b.ctrl = CTRL_LOOP;
      b.loop_count = 16'(count);
      b.loop_buffered = buffered;
      return b;
    endfunction

    // Items of one body at nesting depth (0 is main). Forward and backward branches stay among
    // this body's own items, and every body ends in a plain bundle, so no transfer ends at a loop
    // end. Returns whether the body holds a transfer or a loop that runs from fetch, either of
    // which keeps the enclosing loops from fetch too, as the assembler would.
    function automatic bit emit_body(gen_cfg cfg, int items, int depth, ref int exit_index_slot[$]);
      int          own[$];
      int          branches[$];
      bit          backward[$];
      bit          transfer;
      bit          inner_transfer;
      int          setup;
      int          first;
      int          choice;
      bundle_desc  b;
      transfer = 1'b0;
      for (int n = 0; n < items; n++) begin
        choice = rng_range(0, 99);
        if (choice < cfg.pct_loop && depth < cfg.loop_max_depth) begin
          int count;
          int exits[$];
          count = rng_chance(cfg.pct_loop_long_count) ? rng_range(5, 300) : rng_range(1, cfg.loop_max_count);
          own.push_back(bundles.size());
          b = loop_setup(cfg, count, 1'b0);
          setup = b.index;
          first = bundles.size();
          inner_transfer = emit_body(cfg, rng_range(1, cfg.loop_max_items), depth + 1, exits);
          b.loop_body = bundles.size() - first;
          b.loop_buffered = !inner_transfer && b.loop_body <= 64 && !rng_chance(cfg.pct_loop_unbuffered);
          inner_transfer |= !b.loop_buffered;
          // exits from the inner body go to its fall-through, the next bundle emitted here
          foreach (exits[k]) bundles[exits[k]].target_index = bundles.size();
          b = plain_bundle(cfg);
          own.push_back(b.index);
          transfer |= inner_transfer;
        end else if (choice < cfg.pct_loop + cfg.pct_branch && n < items - 1) begin
          b = new_bundle(cfg, 1'b1);
          own.push_back(b.index);
          if (depth > 0 && rng_chance(cfg.pct_loop_exit * 100 / (cfg.pct_branch + 1))) begin
            set_branch(b, cfg, 1'b0);
            b.loop_pop = 2'd1;
            exit_index_slot.push_back(b.index);
          end else begin
            backward.push_back(own.size() > 2 && rng_chance(cfg.pct_backward));
            set_branch(b, cfg, backward[backward.size()-1]);
            branches.push_back(b.index);
          end
          transfer = 1'b1;
        end else if (choice < cfg.pct_loop + cfg.pct_branch + cfg.pct_call && cfg.functions > 0
                     && depth < 2 && n < items - 1) begin
          b = new_bundle(cfg, 1'b1);
          b.ctrl = CTRL_CALL;
          b.hint = !rng_chance(cfg.pct_hint_wrong);
          b.target_index = -2 - rng_range(0, cfg.functions - 1);
          own.push_back(b.index);
          transfer = 1'b1;
        end else if (choice < cfg.pct_loop + cfg.pct_branch + cfg.pct_call + cfg.pct_wait) begin
          b = plain_bundle(cfg);
          b.wait_kind = rng_chance(50) ? WAIT_SLEEP : WAIT_FRAME;
          own.push_back(b.index);
        end else begin
          b = plain_bundle(cfg);
          own.push_back(b.index);
        end
      end

      // a body ends in a plain bundle
      if (depth > 0) begin
        b = plain_bundle(cfg);
        own.push_back(b.index);
      end

      // branch targets among this body's own items: backward to an earlier one, forward to a
      // later one up to the last
      foreach (branches[k]) begin
        int position;
        position = -1;
        foreach (own[m]) if (own[m] == branches[k]) position = m;
        if (backward[k] && position > 0) begin
          bundles[branches[k]].target_index = own[rng_range(0, position - 1)];
        end else if (position + 1 < own.size()) begin
          bundles[branches[k]].target_index = own[rng_range(position + 1, own.size() - 1)];
        end else begin
          bundles[branches[k]].target_index = own[position];
        end
      end
      return transfer;
    endfunction

    // Random program with nested loops: a main body of loops, branches, calls and wait bundles
    // that ends in a jump to its start, then loop-free functions.
    function automatic void build_loops(gen_cfg cfg, int unsigned start);
      bundle_desc b;
      int         exits[$];
      void'(emit_body(cfg, cfg.main_bundles, 0, exits));
      b = new_bundle(cfg, 1'b1);
      b.ctrl = CTRL_JUMP;
      b.hint = 1'b1;
      b.target_index = 0;
      main_count = bundles.size();
      emit_functions(cfg, 1'b0);
      place(start);
    endfunction

    function automatic void encode_all();
      image.delete();
      foreach (bundles[i]) encode(bundles[i]);
    endfunction

    // bundles placed by hand keep their own addresses
    function automatic void add_placed(bundle_desc b);
      b.index = bundles.size();
      bundles.push_back(b);
      at[b.addr] = b;
      if (b.addr + 2 * b.len() > limit) limit = b.addr + 2 * b.len();
      encode(b);
    endfunction

    function automatic int unsigned target_of(bundle_desc b);
      if (b.target_index >= 0) return bundles[b.target_index].addr;
      return b.target_addr;
    endfunction

    function automatic void put_parcel(int unsigned addr, logic [15:0] parcel);
      image[addr] = parcel[7:0];
      image[addr+1] = parcel[15:8];
    endfunction

    function automatic void encode(bundle_desc b);
      int unsigned addr;
      int          offset;
      logic [31:0] word;
      addr = b.addr;
      put_parcel(addr, b.header());
      addr += 2;
      for (int i = 0; i < b.slots; i++) begin
        if (b.cmask[i]) begin
          put_parcel(addr, 16'(rng32()));
          addr += 2;
        end else begin
          word = rng32();
          if (i == b.slots - 1) begin
            if (b.raw_last_valid) begin
              word = b.raw_last;
            end else if (is_direct(b.ctrl)) begin
              offset = (int'(target_of(b)) - int'(b.addr)) / 2;
              word[23:0] = 24'(offset);
            end else if (b.ctrl == CTRL_LOOP) begin
              word = {5'd0, b.loop_buffered, b.loop_length, b.loop_count};
            end
          end
          put_parcel(addr, word[15:0]);
          put_parcel(addr + 2, word[31:16]);
          addr += 4;
        end
      end
    endfunction

    // architectural outcome of one execution, before the count moves on
    function automatic bit direction(bundle_desc b);
      int unsigned count;
      count = exec_count.exists(b.addr) ? exec_count[b.addr] : 0;
      case (b.behaviour)
        BEH_ALWAYS: return 1'b1;
        BEH_NEVER:  return 1'b0;
        default:    return b.pattern[count % b.pattern_len];
      endcase
    endfunction

    function automatic int unsigned indirect_target(bundle_desc b);
      int unsigned count;
      count = exec_count.exists(b.addr) ? exec_count[b.addr] : 0;
      if (b.alt_index >= 0 && count[1]) return bundles[b.alt_index].addr;
      return bundles[b.target_index].addr;
    endfunction

    function automatic int unsigned get_count(int unsigned addr);
      return exec_count.exists(addr) ? exec_count[addr] : 0;
    endfunction

    function automatic void set_count(int unsigned addr, int unsigned count);
      exec_count[addr] = count;
    endfunction

    // slot count and compressed mask for a bundle of len parcels; 0 when none fits
    function automatic bit shape(bundle_desc b, int len, bit transfer, bit decomp_en);
      int rest;
      int others;
      rest = len - 1 - (transfer ? 2 : 0);
      others = transfer ? 3 : 4;
      for (int k = (transfer ? 0 : 1); k <= others; k++) begin
        if (rest < k || rest > 2 * k) continue;
        if (!decomp_en && rest != 2 * k) continue;
        b.slots = k + (transfer ? 1 : 0);
        b.cmask = 4'd0;
        // rest = 2k - compressed count
        for (int i = 0; i < 2 * k - rest; i++) b.cmask[i] = 1'b1;
        return 1'b1;
      end
      return 1'b0;
    endfunction

    // bundle starts at a given parcel offset within a packet
    function automatic int find_offset(int offset, int from_index);
      for (int i = from_index; i < main_count; i++) begin
        if (((bundles[i].addr >> 1) & 7) == offset && bundles[i].ctrl == CTRL_NONE) return i;
      end
      return -1;
    endfunction
  endclass

endpackage
