// Unit testbench of predecode: restart targets and the packets after them

module tb_predecode;
  import gsi_pkg::*;

  localparam int RANDOM_BUNDLES = 40000;
  localparam int RANDOM_PATH_BUNDLES = 20000;
  localparam int MAX_REPORTS = 20;

  // every restart path below must be taken at least this often in its test
  localparam int REACH_MIN = 1000;

  localparam int unsigned PACKET_BYTES = 16;
  localparam int unsigned TCM_BYTES = 32'h0002_0000;
  localparam int unsigned PAGE_BYTES = 4096;

  string                         test_name;
  int                            errors;
  int                            checks;
  int                            errors_by_field   [string];

  // stimulus classes seen, so that a sweep that misses its corners fails
  int                            seen_kind         [8];
  int                            seen_alignment    [8];
  int                            seen_wide_ones;
  int                            seen_cross_packet;
  int                            seen_cross_block;
  int                            seen_cross_2k;
  int                            seen_cross_page;
  int                            seen_cross_tcm;
  int                            seen_cross_bit22;
  int                            seen_wrap;
  int                            seen_negative;
  int                            seen_positive;

  // restart paths taken, by name
  int                            reached           [string];

  // DUT ports
  logic                          first;
  pc_t                           pc;
  bundle_len_t                   len;
  pc_t                           seq_next;
  parcel_t     [MAX_PARCELS-1:0] parcels;
  logic                          static_mode;
  pred_ckpt_t                    ckpt;
  logic        [            3:0] last;
  logic                          contig;
  logic                          known;
  logic        [            3:0] known_pos;
  logic                          exit_valid;
  logic                          exit_second;
  parcel_idx_t                   exit_parcel;
  ctrl_kind_e                    exit_kind;
  logic                          exit_loop;
  pc_t                           exit_target;
  pkt_addr_t                     exit_pkt;
  loop_stack_t                   lpred;
  logic                          lbuf_en;
  logic                          ecc_retry;
  logic                          ecc_fault;
  fault_e                        fetch_fault;
  fault_e                        fault;
  pc_t                           next;
  logic                          taken;
  logic                          corrected;
  logic                          btb_hit;
  logic                          fix_valid;
  restart_t                      fix;
  logic                          btb_inval_valid;
  pkt_addr_t                     btb_inval_pkt;
  logic                          relocate;
  logic                          kill_cut;
  logic                          stop;
  logic                          drop;
  logic                          wait_parked;

  gsi_predecode #(
      .DECOMP_EN(1'b1)
  ) u_dut (
      .i_first          (first),
      .i_pc             (pc),
      .i_len            (len),
      .i_seq_next       (seq_next),
      .i_parcels        (parcels),
      .i_fetch_fault    (fetch_fault),
      .i_static_mode    (static_mode),
      .i_ckpt           (ckpt),
      .i_last           (last),
      .i_contig         (contig),
      .i_head_fault     (1'b0),
      .i_known          (known),
      .i_known_pos      (known_pos),
      .i_late           (1'b0),
      .i_late_high      (1'b0),
      .i_exit_valid     (exit_valid),
      .i_exit_second    (exit_second),
      .i_exit_parcel    (exit_parcel),
      .i_exit_kind      (exit_kind),
      .i_exit_loop      (exit_loop),
      .i_exit_target    (exit_target),
      .i_exit_pkt       (exit_pkt),
      .i_lpred          (lpred),
      .i_lbuf_en        (lbuf_en),
      .i_ecc_retry      (ecc_retry),
      .i_ecc_fault      (ecc_fault),
      .o_fault          (fault),
      .o_next           (next),
      .o_taken          (taken),
      .o_corrected      (corrected),
      .o_btb_hit        (btb_hit),
      .o_fix_valid      (fix_valid),
      .o_fix            (fix),
      .o_btb_inval_valid(btb_inval_valid),
      .o_btb_inval_pkt  (btb_inval_pkt),
      .o_relocate       (relocate),
      .o_kill_cut       (kill_cut),
      .o_stop           (stop),
      .o_drop           (drop),
      .o_refetch        (),
      .o_wait_parked    (wait_parked)
  );

  // expected values, from byte addresses in 32-bit arithmetic
  function automatic pc_t parcel_of(int unsigned byte_address);
    return pc_t'(byte_address >> 1);
  endfunction

  function automatic pkt_addr_t packet_after(int unsigned byte_address, int unsigned packets);
    return pkt_addr_t'((byte_address >> 4) + packets);
  endfunction

  function automatic bit crosses(int unsigned from_byte, int unsigned to_byte, int unsigned span);
    return (from_byte / span) != (to_byte / span);
  endfunction

  function automatic void report(string what, longint unsigned got, longint unsigned expected,
                                 int unsigned pc_byte, int ctrl, logic [31:0] slot);
    errors++;
    if (errors_by_field.exists(what)) errors_by_field[what]++;
    else errors_by_field[what] = 1;
    if (errors <= MAX_REPORTS) begin
      $error("bundle at %08h ctrl %0d slot %08h len %0d: %s %0h, expected %0h", pc_byte, ctrl,
             slot, len, what, got, expected);
    end
  endfunction

  // no prediction, no loop levels, contiguous parcels
  task automatic quiet_inputs();
    ckpt        = '0;
    contig      = 1'b1;
    known       = 1'b0;
    known_pos   = 4'd0;
    exit_valid  = 1'b0;
    exit_second = 1'b0;
    exit_parcel = '0;
    exit_kind   = CTRL_NONE;
    exit_loop   = 1'b0;
    exit_target = '0;
    exit_pkt    = '0;
    lpred       = '0;
    lbuf_en     = 1'b0;
    static_mode = 1'b0;
    ecc_retry   = 1'b0;
    ecc_fault   = 1'b0;
    fetch_fault = FAULT_NONE;
  endtask

  // One bundle in its first X cycle. A direct transfer or a loop setup sits in a full last slot,
  // and the slots before it are full or compressed at random.
  task automatic check_bundle(int unsigned pc_byte, int ctrl, int wait_kind, logic [31:0] slot);
    logic [15:0] header;
    int slots;
    logic [3:0] cmask;
    int parcel_count;
    int place;
    int unsigned seq_byte;
    int unsigned target_byte;
    int unsigned end_byte;
    int offset;

    quiet_inputs();

    // header
    slots = $urandom_range(1, 4);
    cmask = 4'($urandom()) & (4'b1111 >> (4 - slots));
    cmask[slots-1] = 1'b0;
    static_mode = (ctrl == CTRL_BRANCH) ? 1'b1 : 1'($urandom());
    header = 16'($urandom());
    header[1:0] = 2'(slots - 1);
    header[5:2] = cmask;
    header[8:6] = 3'(ctrl);
    header[9] = (ctrl >= 1 && ctrl <= 3) ? (static_mode ? 1'b1 : 1'($urandom())) : 1'b0;
    header[11:10] = 2'(wait_kind);
    header[13:12] = (ctrl >= 1 && ctrl <= 3) ? 2'($urandom()) : 2'd0;

    // parcels
    for (int index = 0; index < MAX_PARCELS; index++) parcels[index] = parcel_t'($urandom());
    parcels[0] = header;
    place = 1;
    for (int index = 0; index < slots; index++) begin
      if (cmask[index]) begin
        place += 1;
      end else begin
        if (index == slots - 1) begin
          parcels[place]   = slot[15:0];
          parcels[place+1] = slot[31:16];
        end
        place += 2;
      end
    end
    parcel_count = place;

    pc_byte = pc_byte & ~32'd1;
    seq_byte = pc_byte + 2 * parcel_count;
    first = 1'b1;
    pc = parcel_of(pc_byte);
    len = bundle_len_t'(parcel_count);
    seq_next = parcel_of(seq_byte);
    last = 4'(parcel_count - 1);
    lbuf_en = 1'b0;
    #1;

    // expected restart
    offset = int'({{8{slot[23]}}, slot[23:0]});
    target_byte = (ctrl >= 1 && ctrl <= 3) ? pc_byte + 32'(2 * offset) : seq_byte;
    checks++;
    seen_kind[ctrl]++;
    seen_alignment[pc_byte[3:1]]++;
    if (ctrl >= 1 && ctrl <= 3) begin
      if (offset < 0) seen_negative++;
      else seen_positive++;
      if ((pc[21:11] == '1) && (slot[21:11] == '1)) seen_wide_ones++;
      if (target_byte > 32'hFFFF_FFDF) seen_wrap++;
    end
    if (crosses(pc_byte, target_byte, PACKET_BYTES)) seen_cross_packet++;
    if (crosses(pc_byte, target_byte, 2 * PACKET_BYTES)) seen_cross_block++;
    if (crosses(target_byte, target_byte + 2 * PACKET_BYTES, 2048)) seen_cross_2k++;
    if (crosses(target_byte, target_byte + 2 * PACKET_BYTES, PAGE_BYTES)) seen_cross_page++;
    if (crosses(target_byte, target_byte + 2 * PACKET_BYTES, TCM_BYTES)) seen_cross_tcm++;
    if (crosses(target_byte, target_byte + 2 * PACKET_BYTES, 32'h0040_0000)) seen_cross_bit22++;

    if (fix_valid !== 1'b1) report("fix_valid", fix_valid, 1, pc_byte, ctrl, slot);
    if (fault !== FAULT_NONE) report("fault", fault, FAULT_NONE, pc_byte, ctrl, slot);
    if (fix.target !== parcel_of(target_byte)) begin
      report("target", fix.target, parcel_of(target_byte), pc_byte, ctrl, slot);
    end
    if (fix.target_second !== packet_after(target_byte, 1)) begin
      report("target_second", fix.target_second, packet_after(target_byte, 1), pc_byte, ctrl, slot);
    end
    if (fix.target_third !== packet_after(target_byte, 2)) begin
      report("target_third", fix.target_third, packet_after(target_byte, 2), pc_byte, ctrl, slot);
    end
    if (next !== parcel_of(target_byte))
      report("next", next, parcel_of(target_byte), pc_byte, ctrl, slot);
    if (fix.pc !== pc) report("pc", fix.pc, pc, pc_byte, ctrl, slot);
    if (fix.seq_next !== parcel_of(seq_byte)) begin
      report("seq_next", fix.seq_next, parcel_of(seq_byte), pc_byte, ctrl, slot);
    end
    if (fix.taken !== (ctrl >= 1 && ctrl <= 3)) begin
      report("taken", fix.taken, ctrl >= 1 && ctrl <= 3, pc_byte, ctrl, slot);
    end
    if (fix.park !== (wait_kind != 0))
      report("park", fix.park, wait_kind != 0, pc_byte, ctrl, slot);

    // new loop level of a setup
    if (ctrl == CTRL_LOOP) begin
      end_byte = seq_byte + 2 * int'(slot[25:16]);
      if (fix.ckpt.lpred[0].valid !== 1'b1)
        report("loop valid", fix.ckpt.lpred[0].valid, 1, pc_byte, ctrl, slot);
      if (fix.ckpt.lpred[0].start !== parcel_of(seq_byte)) begin
        report("loop start", fix.ckpt.lpred[0].start, parcel_of(seq_byte), pc_byte, ctrl, slot);
      end
      if (fix.ckpt.lpred[0].loop_end !== parcel_of(end_byte)) begin
        report("loop end", fix.ckpt.lpred[0].loop_end, parcel_of(end_byte), pc_byte, ctrl, slot);
      end
    end
  endtask

  function automatic int direct_kind();
    return $urandom_range(1, 3);
  endfunction

  function automatic logic [31:0] transfer_slot(logic [23:0] offset);
    return {8'($urandom()), offset};
  endfunction

  // count 2 to 65,535 and a body of at least one parcel, so every setup restarts the FTG
  function automatic logic [31:0] loop_slot(int body);
    logic [15:0] count;
    count = 16'($urandom_range(2, 65535));
    return {5'd0, 1'b0, 10'(body), count};
  endfunction

  // A run of ones or zeros between two random bit positions, over random bits.
  function automatic logic [31:0] runs(int width);
    logic [31:0] value;
    logic [31:0] mask;
    int low;
    int high;
    value = $urandom();
    low   = $urandom_range(0, width - 1);
    high  = $urandom_range(low, width - 1);
    mask  = ((32'd1 << (high - low + 1)) - 1) << low;
    case ($urandom_range(
        3
    ))
      0: value = value | mask;
      1: value = value & ~mask;
      2: value = mask;
      default: value = '1 ^ (32'd1 << low);
    endcase
    return value;
  endfunction

  // parcel addresses with bits 21:11 all ones or nearly so, and others next to 2 KiB, page and
  // packet boundaries
  task automatic corner_addresses(ref int unsigned list[$]);
    int unsigned uppers[4];
    uppers = '{32'h0, 32'h1FF, 32'h155, 32'($urandom())};
    foreach (uppers[index]) begin
      logic [30:0] high;
      high = 31'(uppers[index]) << 22;
      list.push_back(32'(high | 31'h3F_FFFF) << 1);
      list.push_back(32'(high | 31'h3F_F800) << 1);
      list.push_back(32'(high | 31'h3F_FC00) << 1);
      list.push_back(32'(high | 31'h3F_F9FF) << 1);
      list.push_back(32'(high | 31'h3F_FFF0) << 1);
      for (int bit_index = 0; bit_index < 22; bit_index++) begin
        list.push_back(32'(high | (31'h3F_FFFF & ~(31'd1 << bit_index))) << 1);
      end
    end
    list.push_back(32'h0000_0000);
    list.push_back(32'hFFFF_FFF0);
    list.push_back(32'h0000_07F0);
    list.push_back(32'h0000_0FF0);
    list.push_back(32'h0001_FFF0);
    list.push_back(32'h003F_FFF0);
    list.push_back(32'h8000_0000);
    list.push_back(32'h7FFF_FFF0);
  endtask

  // offsets with long runs of ones, both signs
  task automatic corner_offsets(ref logic [23:0] list[$]);
    for (int bit_index = 0; bit_index < 24; bit_index++) begin
      list.push_back(24'((32'd1 << bit_index) - 1));
      list.push_back(24'hFF_FFFF << bit_index);
      list.push_back(24'hFF_FFFF & ~(24'd1 << bit_index));
    end
    for (int bit_index = 11; bit_index < 22; bit_index++) begin
      list.push_back(24'h3F_FFFF & ~(24'd1 << bit_index));
    end
    for (int step = 0; step <= 34; step++) begin
      list.push_back(24'(step));
      list.push_back(24'(-step));
    end
    list.push_back(24'h80_0000);
    list.push_back(24'h7F_FFFF);
    list.push_back(24'h3F_F800);
    list.push_back(24'hFF_F800);
    list.push_back(24'hC0_07FF);
  endtask

  task automatic run_target_sums();
    int unsigned addresses[$];
    logic [23:0] offsets[$];
    int unsigned boundaries[9];
    int bodies[$];
    logic [23:0] near_offsets[8];

    corner_addresses(addresses);
    corner_offsets(offsets);

    // every start parcel of every corner address, with every corner offset
    foreach (addresses[index]) begin
      for (int parcel = 0; parcel < 8; parcel++) begin
        int unsigned pc_byte;
        pc_byte = (addresses[index] & ~32'hF) | (parcel * 2);
        foreach (offsets[choice]) begin
          check_bundle(pc_byte, direct_kind(), 0, transfer_slot(offsets[choice]));
        end
      end
    end

    // loop setups and wait bundles at the same addresses
    for (int body = 1; body <= 18; body++) begin
      bodies.push_back(body);
      bodies.push_back(1024 - body);
    end
    bodies.push_back(511);
    bodies.push_back(512);
    bodies.push_back(255);
    foreach (addresses[index]) begin
      for (int parcel = 0; parcel < 8; parcel++) begin
        int unsigned pc_byte;
        pc_byte = (addresses[index] & ~32'hF) | (parcel * 2);
        foreach (bodies[choice]) check_bundle(pc_byte, CTRL_LOOP, 0, loop_slot(bodies[choice]));
        for (int repeat_index = 0; repeat_index < 8; repeat_index++) begin
          check_bundle(pc_byte, CTRL_NONE, $urandom_range(1, 2), 32'($urandom()));
        end
      end
    end

    // targets just before 16-byte, 32-byte, 2 KiB, page, TCM and wider boundaries
    boundaries = '{
        32'h10,
        32'h20,
        32'h800,
        32'h1000,
        TCM_BYTES,
        32'h40_0000,
        32'h80_0000,
        32'h100_0000,
        32'h8000_0000
    };
    near_offsets = '{
        24'hFF_FFFF,
        24'hFF_FFF8,
        24'hFF_F800,
        24'h80_0000,
        24'h7F_FFFF,
        24'h00_0001,
        24'h3F_FFFF,
        24'h00_0008
    };
    foreach (boundaries[index]) begin
      for (int multiple = 1; multiple <= 3; multiple++) begin
        for (int distance = 2; distance <= 36; distance += 2) begin
          int unsigned target_byte;
          target_byte = boundaries[index] * multiple - distance;
          foreach (near_offsets[choice]) begin
            int offset;
            offset = int'({{8{near_offsets[choice][23]}}, near_offsets[choice]});
            check_bundle(target_byte - 32'(2 * offset), direct_kind(), 0, transfer_slot(
                         near_offsets[choice]));
          end
          check_bundle(target_byte - 2 * $urandom_range(2, 9), CTRL_LOOP, 0, loop_slot(
                       $urandom_range(1, 1023)));
          check_bundle(target_byte - 2 * $urandom_range(2, 9), CTRL_NONE, 1, 32'($urandom()));
        end
      end
    end

    // random sweep over runs of ones and zeros
    for (int count = 0; count < RANDOM_BUNDLES; count++) begin
      int unsigned pc_byte;
      int choice;
      pc_byte = runs(32);
      choice  = $urandom_range(9);
      if (choice < 7) begin
        check_bundle(pc_byte, direct_kind(), 0, transfer_slot(24'(runs(24))));
      end else if (choice < 9) begin
        check_bundle(pc_byte, CTRL_LOOP, 0, loop_slot($urandom_range(1, 1023)));
      end else begin
        check_bundle(pc_byte, CTRL_NONE, $urandom_range(1, 2), 32'($urandom()));
      end
    end
  endtask

  // The four restart paths below are not in target_sums. Predecode's block inputs are driven as
  // the aligner would for a prediction found at the cut: i_known with the exit's parcel position in
  // the bundle, and i_exit_* describing that exit.

  // header of a legal bundle with a full last slot, and its length in parcels
  function automatic logic [15:0] plan_header(int ctrl, bit full_only, logic [1:0] loop_pop);
    logic [15:0] header;
    int slots;
    logic [3:0] cmask;
    slots = full_only ? 4 : $urandom_range(1, 4);
    cmask = full_only ? 4'd0 : 4'($urandom()) & (4'b1111 >> (4 - slots));
    cmask[slots-1] = 1'b0;
    header = 16'($urandom());
    header[1:0] = 2'(slots - 1);
    header[5:2] = cmask;
    header[8:6] = 3'(ctrl);
    header[9] = (ctrl >= 1 && ctrl <= 3) ? 1'($urandom()) : 1'b0;
    header[11:10] = 2'd0;
    header[13:12] = loop_pop;
    return header;
  endfunction

  function automatic int header_parcels(logic [15:0] header);
    int count;
    count = 1;
    for (int index = 0; index <= int'(header[1:0]); index++) count += header[2+index] ? 1 : 2;
    return count;
  endfunction

  task automatic load_bundle(int unsigned pc_byte, logic [15:0] header, logic [31:0] slot);
    int parcel_count;
    parcel_count = header_parcels(header);
    for (int index = 0; index < MAX_PARCELS; index++) parcels[index] = parcel_t'($urandom());
    parcels[0] = header;
    parcels[parcel_count-2] = slot[15:0];
    parcels[parcel_count-1] = slot[31:16];
    first = 1'b1;
    pc = parcel_of(pc_byte);
    len = bundle_len_t'(parcel_count);
    seq_next = parcel_of(pc_byte + 2 * parcel_count);
    last = 4'(parcel_count - 1);
  endtask

  // a taken exit predicted for the block, ending at parcel exit_parcel_address
  task automatic predict_exit(pc_t exit_parcel_address, ctrl_kind_e kind, logic from_loop,
                              pc_t target);
    known       = 1'b1;
    known_pos   = 4'(exit_parcel_address - pc);
    exit_valid  = 1'b1;
    exit_parcel = exit_parcel_address[2:0];
    exit_second = (exit_parcel_address[PC_W-1:3] != pc[PC_W-1:3]);
    exit_kind   = kind;
    exit_loop   = from_loop;
    exit_target = target;
    exit_pkt    = pkt_addr_t'(exit_parcel_address >> 3);
  endtask

  function automatic void count_reached(string path);
    if (reached.exists(path)) reached[path]++;
    else reached[path] = 1;
  endfunction

  function automatic void check_sums(string path, pc_t expected);
    int unsigned target_byte;
    target_byte = {expected, 1'b0};
    if (fix.target !== expected) begin
      report({path, " target"}, fix.target, expected, {pc, 1'b0}, header_kind(), 0);
    end
    if (fix.target_second !== packet_after(target_byte, 1)) begin
      report({path, " target_second"}, fix.target_second, packet_after(target_byte, 1), {pc, 1'b0},
             header_kind(), 0);
    end
    if (fix.target_third !== packet_after(target_byte, 2)) begin
      report({path, " target_third"}, fix.target_third, packet_after(target_byte, 2), {pc, 1'b0},
             header_kind(), 0);
    end
  endfunction

  function automatic int header_kind();
    return int'(parcels[0][8:6]);
  endfunction

  function automatic void check_bit(string what, logic got, logic expected);
    if (got !== expected) report(what, got, expected, {pc, 1'b0}, header_kind(), 0);
  endfunction

  function automatic void check_levels(string what, loop_stack_t got, loop_stack_t expected);
    for (int level = 0; level < LOOP_LEVELS; level++) begin
      if (got[level].valid !== expected[level].valid || (expected[level].valid && (
          got[level].buffered !== expected[level].buffered ||
          got[level].start !== expected[level].start ||
          got[level].loop_end !== expected[level].loop_end ||
          got[level].count !== expected[level].count))) begin
        report($sformatf("%s level %0d", what, level), got[level], expected[level], {pc, 1'b0},
               header_kind(), 0);
      end
    end
  endfunction

  // loop levels whose ends avoid the given parcel, so no level ends at the bundle
  function automatic loop_stack_t idle_levels(int depth, pc_t avoid);
    loop_stack_t stack;
    stack = '0;
    for (int level = 0; level < depth; level++) begin
      stack[level].valid = 1'b1;
      stack[level].buffered = 1'b0;
      stack[level].start = pc_t'(runs(31));
      stack[level].loop_end = pc_t'(runs(31));
      if (stack[level].loop_end == avoid) stack[level].loop_end ^= pc_t'(2);
      stack[level].count = 16'($urandom_range(1, 65535));
    end
    return stack;
  endfunction

  // Loop-end rule: from the innermost level, levels ending here on their last run pop (a buffered
  // level counts as on its last run), and the first one ending here with runs left loops back.
  typedef struct packed {
    logic        back;
    pc_t         start;
    loop_stack_t after;
  } loop_outcome_t;

  function automatic loop_stack_t levels_popped(loop_stack_t stack, int count);
    loop_stack_t result;
    result = '0;
    for (int level = 0; level + count < LOOP_LEVELS; level++) result[level] = stack[level+count];
    return result;
  endfunction

  function automatic loop_stack_t level_pushed(loop_stack_t stack, loop_level_t level);
    loop_stack_t result;
    result[0] = level;
    for (int index = 1; index < LOOP_LEVELS; index++) result[index] = stack[index-1];
    return result;
  endfunction

  function automatic loop_outcome_t loop_end_reference(loop_stack_t stack, pc_t end_parcel);
    loop_outcome_t outcome;
    int pops;
    int back_level;
    outcome = '0;
    pops = 0;
    back_level = -1;
    for (int level = 0; level < LOOP_LEVELS; level++) begin
      if (back_level < 0 && pops == level && stack[level].valid &&
          stack[level].loop_end == end_parcel) begin
        if (stack[level].buffered || stack[level].count == 16'd1) pops++;
        else back_level = level;
      end
    end
    outcome.after = levels_popped(stack, pops);
    if (back_level >= 0) begin
      outcome.back = 1'b1;
      outcome.start = stack[back_level].start;
      outcome.after[back_level-pops].count = stack[back_level].count - 16'd1;
    end
    return outcome;
  endfunction

  // Refetch. A false BTB exit inside a bundle whose parcels are not contiguous: the parcels past
  // the exit came from the predicted target, so fetch restarts at the bundle itself with the state
  // before it. Predecode takes this path for nine-parcel bundles only, and a shorter bundle with
  // the same inputs gets a correction to its successor, so we drive nine parcels.
  task automatic check_refetch(int unsigned pc_byte, int position);
    int ctrl;
    logic [15:0] header;
    quiet_inputs();
    ctrl   = $urandom_range(0, 5);
    header = plan_header(ctrl, 1'b1, 2'd0);
    load_bundle(pc_byte & ~32'd1, header, $urandom());
    contig = 1'b0;
    predict_exit(pc + pc_t'(position), ctrl_kind_e'($urandom_range(1, 3)), 1'b0, pc_t'($urandom()));
    #1;

    checks++;
    seen_alignment[pc[2:0]]++;
    if (fix_valid && !fix.apply) count_reached("refetch");
    check_bit("refetch fix_valid", fix_valid, 1'b1);
    check_bit("refetch apply", fix.apply, 1'b0);
    check_sums("refetch", pc);
  endtask

  // A transfer the BTB predicted taken at its own last parcel. With no loop level to leave, fetch
  // moves on to the target without a correction. Leaving loop levels raises a correction to the
  // same target with those levels popped.
  task automatic check_btb_exit(int unsigned pc_byte, int ctrl, logic [23:0] offset,
                                int unsigned other_target_byte);
    logic [15:0] header;
    logic [31:0] slot;
    int depth;
    logic [1:0] pops;
    pc_t target;
    quiet_inputs();
    depth  = $urandom_range(0, 3);
    pops   = 2'($urandom_range(0, depth));
    header = plan_header(ctrl, 1'b0, pops);
    slot   = {8'($urandom()), offset};
    load_bundle(pc_byte & ~32'd1, header, slot);
    target = (ctrl <= CTRL_CALL) ? pc + pc_t'({{7{offset[23]}}, offset}) :
        parcel_of(other_target_byte);
    lpred = idle_levels(depth, seq_next);
    ckpt.lpred = lpred;
    predict_exit(seq_next - 1'b1, ctrl_kind_e'(ctrl), 1'b0, target);
    #1;

    checks++;
    seen_kind[ctrl]++;
    seen_alignment[pc[2:0]]++;
    if (relocate && !fix_valid) count_reached("BTB exit, no correction");
    if (fix_valid && fix.taken) count_reached("BTB exit leaving loop levels");
    if (fault !== FAULT_NONE) report("BTB exit fault", fault, FAULT_NONE, {pc, 1'b0}, ctrl, slot);
    if (next !== target) report("BTB exit next", next, target, {pc, 1'b0}, ctrl, slot);
    check_bit("BTB exit taken", taken, 1'b1);
    check_bit("BTB exit fix_valid", fix_valid, pops != 0);
    check_bit("BTB exit relocate or fix", relocate || fix_valid, 1'b1);
    check_sums("BTB exit", target);
    if (pops != 0)
      check_levels("BTB exit levels after", fix.ckpt.lpred, levels_popped(lpred, pops));
  endtask

  // A plain bundle at the end of loaded loop levels, unpredicted (a correction to the loop start)
  // or predicted by the FTG loop predictor (no correction). Outer levels can share the end.
  task automatic check_loop_back(int unsigned start_byte, bit predicted);
    logic [15:0] header;
    int parcel_count;
    pc_t start;
    pc_t end_parcel;
    loop_stack_t stack;
    loop_outcome_t outcome;
    bit shared;
    int count_choice;
    quiet_inputs();
    header = plan_header(CTRL_NONE, 1'b0, 2'd0);
    parcel_count = header_parcels(header);
    start = parcel_of(start_byte);
    end_parcel = start + pc_t'($urandom_range(parcel_count, 1023));

    stack = idle_levels($urandom_range(1, 3), end_parcel);
    shared = 1'b1;
    for (int level = 0; level < LOOP_LEVELS; level++) begin
      if (stack[level].valid && shared) begin
        stack[level].loop_end = end_parcel;
        stack[level].start = (level == 0) ? start : start - pc_t'($urandom_range(0, 40));
        stack[level].buffered = ($urandom_range(0, 3) == 0);
        count_choice = $urandom_range(0, 3);
        case (count_choice)
          0: stack[level].count = 16'd1;
          1: stack[level].count = 16'd2;
          default: stack[level].count = 16'($urandom_range(3, 65535));
        endcase
        shared = ($urandom_range(0, 2) != 0);
      end
    end
    load_bundle({end_parcel - pc_t'(parcel_count), 1'b0}, header, $urandom());
    lpred = stack;
    ckpt.lpred = stack;
    outcome = loop_end_reference(stack, end_parcel);
    if (predicted && outcome.back) predict_exit(end_parcel - 1'b1, CTRL_NONE, 1'b1, outcome.start);
    #1;

    checks++;
    seen_alignment[pc[2:0]]++;
    if (!outcome.back) begin
      if (!fix_valid && !relocate && next === end_parcel) count_reached("loop end, fall-through");
      check_bit("loop fall-through fix_valid", fix_valid, 1'b0);
      if (next !== end_parcel) report("loop fall-through next", next, end_parcel, {pc, 1'b0}, 0, 0);
    end else begin
      if (predicted && relocate && !fix_valid) count_reached("loop-back, predicted");
      if (!predicted && fix_valid && fix.taken) count_reached("loop-back, corrected");
      if (fault !== FAULT_NONE) report("loop-back fault", fault, FAULT_NONE, {pc, 1'b0}, 0, 0);
      if (next !== outcome.start) report("loop-back next", next, outcome.start, {pc, 1'b0}, 0, 0);
      check_bit("loop-back taken", taken, 1'b1);
      check_bit("loop-back fix_valid", fix_valid, !predicted);
      check_bit("loop-back relocate or fix", relocate || fix_valid, 1'b1);
      check_sums("loop-back", outcome.start);
      if (!predicted) check_levels("loop-back levels after", fix.ckpt.lpred, outcome.after);
    end
  endtask

  // A buffered setup cut while LBUF_EN is set goes to the loop buffer and needs no correction. A
  // stale BTB hit at its last parcel still raises one, to the loop start, which carries the new
  // buffered level.
  task automatic check_lbuf_setup(int unsigned pc_byte, int body, bit stale_hit);
    logic [15:0] header;
    logic [31:0] slot;
    logic [15:0] count;
    loop_stack_t stack;
    loop_level_t level;
    quiet_inputs();
    count  = ($urandom_range(0, 7) == 0) ? 16'd1 : 16'($urandom_range(2, 65535));
    slot   = {5'd0, 1'b1, 10'(body), count};
    header = plan_header(CTRL_LOOP, 1'b0, 2'd0);
    load_bundle(pc_byte & ~32'd1, header, slot);
    lbuf_en = 1'b1;
    stack = idle_levels($urandom_range(0, 2), seq_next);
    lpred = stack;
    ckpt.lpred = stack;
    if (stale_hit) begin
      predict_exit(seq_next - 1'b1, ctrl_kind_e'($urandom_range(1, 3)), 1'b0, pc_t'(runs(31)));
    end
    #1;

    level.valid = 1'b1;
    level.buffered = 1'b1;
    level.start = seq_next;
    level.loop_end = seq_next + pc_t'(body);
    level.count = count;
    checks++;
    seen_kind[CTRL_LOOP]++;
    seen_alignment[pc[2:0]]++;
    if (!stale_hit && !fix_valid && next === seq_next)
      count_reached("buffered setup, no correction");
    if (stale_hit && fix_valid && !fix.taken) count_reached("buffered setup, stale BTB hit");
    if (fault !== FAULT_NONE)
      report("buffered setup fault", fault, FAULT_NONE, {pc, 1'b0}, 6, slot);
    if (next !== seq_next) report("buffered setup next", next, seq_next, {pc, 1'b0}, 6, slot);
    check_bit("buffered setup taken", taken, 1'b0);
    check_bit("buffered setup fix_valid", fix_valid, stale_hit);
    if (stale_hit) begin
      check_sums("buffered setup", seq_next);
      check_levels("buffered setup levels after", fix.ckpt.lpred, level_pushed(stack, level));
    end
  endtask

  // ECC outcomes of the first X cycle, on bundles of every kind with and without a predicted exit
  // and a fetch fault. A retry restarts at the bundle itself with the state before it, whatever
  // the bundle holds, and an ECC fault wins over every other fault and stops delivery.
  task automatic check_ecc(int unsigned pc_byte, bit retry);
    int ctrl;
    logic [15:0] header;
    logic [31:0] slot;
    loop_stack_t stack;
    quiet_inputs();
    ctrl = $urandom_range(0, 6);
    header = plan_header(ctrl, 1'($urandom()), 2'd0);
    if ((ctrl == CTRL_NONE) && ($urandom_range(0, 3) == 0)) header[11:10] = 2'($urandom_range(1, 2));
    if ($urandom_range(0, 9) == 0) header = 16'($urandom());
    slot = (ctrl == CTRL_LOOP) ? loop_slot($urandom_range(1, 1023)) : transfer_slot(24'(runs(24)));
    load_bundle(pc_byte & ~32'd1, header, slot);
    static_mode = 1'($urandom());
    // A false hit into a packet that does not follow is fetched again anyway, so the fault case
    // keeps the parcels contiguous.
    contig = retry ? 1'($urandom()) : 1'b1;
    stack = idle_levels($urandom_range(0, 3), seq_next);
    lpred = stack;
    ckpt.lpred = stack;
    ckpt.ghr = ghr_t'($urandom());
    case ($urandom_range(0, 2))
      0: predict_exit(seq_next - 1'b1, ctrl_kind_e'($urandom_range(1, 5)), 1'b0, pc_t'(runs(31)));
      1: predict_exit(pc + pc_t'($urandom_range(0, 7)), ctrl_kind_e'($urandom_range(1, 3)), 1'b0,
                      pc_t'(runs(31)));
      default: ;
    endcase
    if ($urandom_range(0, 3) == 0) fetch_fault = fault_e'($urandom_range(FAULT_BUS, FAULT_REGION));
    ecc_retry = retry;
    ecc_fault = !retry;
    #1;

    checks++;
    seen_alignment[pc[2:0]]++;
    if (retry) begin
      count_reached("ECC retry");
      if (fault !== FAULT_NONE) report("ECC retry fault", fault, FAULT_NONE, {pc, 1'b0}, ctrl, slot);
      check_bit("ECC retry fix_valid", fix_valid, 1'b1);
      check_bit("ECC retry drop", drop, 1'b1);
      check_bit("ECC retry kill_cut", kill_cut, 1'b1);
      check_bit("ECC retry stop", stop, 1'b0);
      check_bit("ECC retry relocate", relocate, 1'b0);
      check_bit("ECC retry BTB invalidation", btb_inval_valid, 1'b0);
      check_bit("ECC retry apply", fix.apply, 1'b0);
      check_bit("ECC retry park", fix.park, 1'b0);
      check_bit("ECC retry taken", fix.taken, 1'b0);
      if (fix.kind !== CTRL_NONE) report("ECC retry kind", fix.kind, CTRL_NONE, {pc, 1'b0}, ctrl, slot);
      check_sums("ECC retry", pc);
      check_levels("ECC retry levels", fix.ckpt.lpred, stack);
      if (fix.ckpt.ghr !== ckpt.ghr) report("ECC retry history", fix.ckpt.ghr, ckpt.ghr, {pc, 1'b0}, ctrl, slot);
    end else begin
      count_reached("ECC fault");
      if (fault !== FAULT_ECC) report("ECC fault code", fault, FAULT_ECC, {pc, 1'b0}, ctrl, slot);
      check_bit("ECC fault fix_valid", fix_valid, 1'b0);
      check_bit("ECC fault drop", drop, 1'b0);
      check_bit("ECC fault kill_cut", kill_cut, 1'b1);
      check_bit("ECC fault stop", stop, 1'b1);
      check_bit("ECC fault relocate", relocate, 1'b0);
      check_bit("ECC fault BTB invalidation", btb_inval_valid, 1'b0);
      first = 1'b0;
      #1;
      if (fault !== FAULT_ECC) report("ECC fault code, held", fault, FAULT_ECC, {pc, 1'b0}, ctrl, slot);
      check_bit("ECC fault held, wait parked", wait_parked, 1'b0);
    end
  endtask

  task automatic run_ecc();
    int unsigned addresses[$];
    corner_addresses(addresses);
    foreach (addresses[index]) begin
      for (int parcel = 0; parcel < 8; parcel++) begin
        for (int repeat_index = 0; repeat_index < 8; repeat_index++) begin
          check_ecc((addresses[index] & ~32'hF) | (parcel * 2), repeat_index[0]);
        end
      end
    end
    for (int count = 0; count < RANDOM_PATH_BUNDLES; count++) begin
      check_ecc(runs(32), 1'($urandom()));
    end
  endtask

  task automatic run_refetch();
    int unsigned addresses[$];
    corner_addresses(addresses);
    foreach (addresses[index]) begin
      for (int parcel = 0; parcel < 8; parcel++) begin
        for (int position = 0; position < 8; position++) begin
          check_refetch((addresses[index] & ~32'hF) | (parcel * 2), position);
        end
      end
    end
    for (int count = 0; count < RANDOM_PATH_BUNDLES; count++) begin
      check_refetch(runs(32), $urandom_range(0, 7));
    end
  endtask

  task automatic run_btb_exit();
    int unsigned addresses[$];
    logic [23:0] offsets[$];
    corner_addresses(addresses);
    corner_offsets(offsets);

    // direct transfers onto corner targets, returns and indirect transfers to them
    foreach (addresses[index]) begin
      for (int parcel = 0; parcel < 8; parcel++) begin
        int unsigned target_byte;
        target_byte = (addresses[index] & ~32'hF) | (parcel * 2);
        foreach (offsets[choice]) begin
          int offset;
          int ctrl;
          offset = int'({{8{offsets[choice][23]}}, offsets[choice]});
          ctrl   = (choice % 3 == 0) ? $urandom_range(4, 5) : direct_kind();
          check_btb_exit(target_byte - 32'(2 * offset), ctrl, offsets[choice], target_byte);
        end
      end
    end
    for (int count = 0; count < RANDOM_PATH_BUNDLES; count++) begin
      check_btb_exit(runs(32), $urandom_range(1, 5), 24'(runs(24)), runs(32));
    end
  endtask

  task automatic run_loop_back();
    int unsigned addresses[$];
    corner_addresses(addresses);
    foreach (addresses[index]) begin
      for (int parcel = 0; parcel < 8; parcel++) begin
        for (int repeat_index = 0; repeat_index < 16; repeat_index++) begin
          check_loop_back((addresses[index] & ~32'hF) | (parcel * 2), repeat_index[0]);
        end
      end
    end
    for (int count = 0; count < RANDOM_PATH_BUNDLES; count++) begin
      check_loop_back(runs(32), 1'($urandom()));
    end
  endtask

  task automatic run_lbuf_setup();
    int unsigned addresses[$];
    int bodies[$];
    corner_addresses(addresses);
    for (int body = 1; body <= 18; body++) begin
      bodies.push_back(body);
      bodies.push_back(1024 - body);
    end
    foreach (addresses[index]) begin
      for (int parcel = 0; parcel < 8; parcel++) begin
        foreach (bodies[choice]) begin
          check_lbuf_setup((addresses[index] & ~32'hF) | (parcel * 2), bodies[choice], choice[0]);
        end
      end
    end
    for (int count = 0; count < RANDOM_PATH_BUNDLES; count++) begin
      check_lbuf_setup(runs(32), $urandom_range(1, 1023), 1'($urandom()));
    end
  endtask

  task automatic require_reached(string path);
    int count;
    count = reached.exists(path) ? reached[path] : 0;
    $display("path %s: %0d bundles (at least %0d required)", path, count, REACH_MIN);
    if (count < REACH_MIN) begin
      errors++;
      $error("path %s taken %0d times, fewer than %0d", path, count, REACH_MIN);
    end
  endtask

  task automatic require_seen(string what, int count);
    $display("bundles %s: %0d", what, count);
    if (count == 0) begin
      errors++;
      $error("no bundle %s", what);
    end
  endtask

  initial begin
    errors = 0;
    checks = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "target_sums";
    case (test_name)
      "target_sums": run_target_sums();
      "refetch": run_refetch();
      "btb_exit": run_btb_exit();
      "loop_back": run_loop_back();
      "lbuf_setup": run_lbuf_setup();
      "ecc": run_ecc();
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    case (test_name)
      "target_sums": begin
        require_seen("of a branch", seen_kind[CTRL_BRANCH]);
        require_seen("of a jump", seen_kind[CTRL_JUMP]);
        require_seen("of a call", seen_kind[CTRL_CALL]);
        require_seen("of a loop setup", seen_kind[CTRL_LOOP]);
        require_seen("of a wait kind", seen_kind[CTRL_NONE]);
        require_seen("with address and offset bits 21:11 set", seen_wide_ones);
        require_seen("with a negative offset", seen_negative);
        require_seen("with a positive offset", seen_positive);
        require_seen("jumping to another packet", seen_cross_packet);
        require_seen("jumping to another 32-byte block", seen_cross_block);
        require_seen("restarting within two packets of 2 KiB", seen_cross_2k);
        require_seen("restarting within two packets of a page", seen_cross_page);
        require_seen("restarting within two packets of the TCM size", seen_cross_tcm);
        require_seen("restarting within two packets of address bit 22", seen_cross_bit22);
        require_seen("restarting within two packets of the top of memory", seen_wrap);
      end
      "refetch": require_reached("refetch");
      "ecc": begin
        require_reached("ECC retry");
        require_reached("ECC fault");
      end
      "btb_exit": begin
        require_reached("BTB exit, no correction");
        require_reached("BTB exit leaving loop levels");
        require_seen("of a branch", seen_kind[CTRL_BRANCH]);
        require_seen("of a jump", seen_kind[CTRL_JUMP]);
        require_seen("of a call", seen_kind[CTRL_CALL]);
        require_seen("of a return", seen_kind[CTRL_RETURN]);
        require_seen("of an indirect transfer", seen_kind[CTRL_INDIRECT]);
      end
      "loop_back": begin
        require_reached("loop-back, corrected");
        require_reached("loop-back, predicted");
        require_reached("loop end, fall-through");
      end
      "lbuf_setup": begin
        require_reached("buffered setup, no correction");
        require_reached("buffered setup, stale BTB hit");
      end
      default:   ;
    endcase
    for (int parcel = 0; parcel < 8; parcel++) begin
      require_seen($sformatf("at start parcel %0d", parcel), seen_alignment[parcel]);
    end
    foreach (errors_by_field[what]) $display("errors in %s: %0d", what, errors_by_field[what]);
    $display("%0d bundles checked, %0d errors", checks, errors);

    if (errors != 0) $fatal(1, "%s: FAILED with %0d errors", test_name, errors);
    $display("TEST %s PASSED", test_name);
    $finish;
  end

endmodule
