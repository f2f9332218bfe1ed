// Unit testbench of predecode: restart targets of direct transfers, loop setups and wait bundles

module tb_predecode;
  import gsi_pkg::*;

  localparam int RANDOM_BUNDLES = 40000;
  localparam int MAX_REPORTS = 20;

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

  // DUT ports
  logic                          first;
  pc_t                           pc;
  bundle_len_t                   len;
  pc_t                           seq_next;
  parcel_t     [MAX_PARCELS-1:0] parcels;
  logic                          static_mode;
  logic        [            3:0] last;
  logic                          lbuf_en;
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
      .i_fetch_fault    (FAULT_NONE),
      .i_static_mode    (static_mode),
      .i_ckpt           ('0),
      .i_last           (last),
      .i_contig         (1'b1),
      .i_head_fault     (1'b0),
      .i_known          (1'b0),
      .i_known_pos      (4'd0),
      .i_late           (1'b0),
      .i_late_high      (1'b0),
      .i_exit_valid     (1'b0),
      .i_exit_second    (1'b0),
      .i_exit_parcel    ('0),
      .i_exit_kind      (CTRL_NONE),
      .i_exit_loop      (1'b0),
      .i_exit_target    ('0),
      .i_exit_pkt       ('0),
      .i_lpred          ('0),
      .i_lbuf_en        (lbuf_en),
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
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    require_seen("of a branch", seen_kind[CTRL_BRANCH]);
    require_seen("of a jump", seen_kind[CTRL_JUMP]);
    require_seen("of a call", seen_kind[CTRL_CALL]);
    require_seen("of a loop setup", seen_kind[CTRL_LOOP]);
    require_seen("of a wait kind", seen_kind[CTRL_NONE]);
    for (int parcel = 0; parcel < 8; parcel++) begin
      require_seen($sformatf("at start parcel %0d", parcel), seen_alignment[parcel]);
    end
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
    foreach (errors_by_field[what]) $display("errors in %s: %0d", what, errors_by_field[what]);
    $display("%0d bundles checked, %0d errors", checks, errors);

    if (errors != 0) $fatal(1, "%s: FAILED with %0d errors", test_name, errors);
    $display("TEST %s PASSED", test_name);
    $finish;
  end

endmodule
