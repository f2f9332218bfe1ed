// Unit testbench of the fetch side: queue, fetch buffer, aligner and predecode

module tb_aligner;
  import gsi_pkg::*;
  import gsi_ecc_pkg::*;

  parameter bit DECOMP_EN = 1'b1;

  localparam int HALF_PERIOD = 5;
  localparam int TCM_PARCELS = 8192;
  localparam int TCM_PACKETS = TCM_PARCELS / 8;
  localparam int WATCHDOG_IDLE = 400;

  // parcel addresses are byte address bits 31:1, so sums wrap at 2^31
  localparam int PARCEL_MASK = 32'h7fff_ffff;

  // cycles a bundle is presented later when an ECC error makes it fetch itself again
  localparam int RETRY_CYCLES = 3;

  // refetch of a false hit that straddles into a faulted packet
  localparam int REFETCH_BLOCK = 312;
  localparam int REFETCH_PC = 325;
  localparam int REFETCH_EXIT = 326;
  localparam int REFETCH_TARGET = TCM_PARCELS + 800;
  localparam int REFETCH_BOUND = 24;

  // The ECC variant sends the false exit to a bundle inside the TCM and puts single-bit errors in
  // the target's first word, which the wrong cut uses, and in the word after the refetch bundle's
  // first packet, which only the refetch reads.
  localparam int ECC_REFETCH_TARGET = REFETCH_PC + 5 + 3 * 26;
  localparam int ECC_REFETCH_CUT_WORD = ECC_REFETCH_TARGET / 4;
  localparam int ECC_REFETCH_OWN_WORD = (REFETCH_PC + 3) / 4;

  // test knobs, set from +test=NAME
  string test_name;
  int    target_bundles;
  bit    only_long;  // every bundle is 18 bytes
  bit    straight;  // no control transfers or wait bundles
  int    transfer_percent;
  int    wait_percent;
  int    illegal_percent;
  int    true_entry_percent;
  int    false_entry_percent;
  int    ready_percent;
  int    flush_per_mille;
  int    static_percent;
  int    reset_per_10k;
  bit    check_timing;
  bit    directed;  // fixed program from first_pc, no alignment sweep
  int    first_pc;
  int    ce_per_mille;  // 8-byte words with a single-bit error
  int    ue_per_mille;  // 8-byte words with a double-bit error
  int    stuck_percent;  // errors that a row write does not remove
  int    init_percent;  // cycles of TCM initialization, in bursts
  int    write_percent;  // cycles with a row write near the fetch address

  // clock, reset, cycle count
  logic  clk;
  logic  rst_n;
  int    cycle;
  int    errors;

  initial begin
    clk = 1'b0;
    forever #HALF_PERIOD clk = ~clk;
  end

  // DUT ports
  logic              flush;
  logic              t_valid;
  logic              t_loaded;
  block_t            t_block;
  logic              t_kill;
  logic              t_ready;
  logic              pred_valid;
  block_pred_t       pred;
  logic              fix_valid;
  restart_t          fix;
  logic              btb_inval_valid;
  pkt_addr_t         btb_inval_pkt;
  logic              btb_inval_way;
  logic              tcm_en;
  pkt_addr_t         tcm_pkt;
  logic              tcm_two;
  packet_t     [1:0] tcm_data;
  logic              raw_valid;
  raw_bundle_t       raw;
  logic              raw_ready;
  logic              ecc_check;
  logic              tcm_init_busy;
  ecc_row_check_t [1:0] tcm_check;
  logic              tcm_write_valid;
  ecc_loc_t          tcm_write_loc;
  logic              wb_valid;
  ecc_loc_t          wb_loc;
  ecc_row_t          wb_row;
  logic              wb_grant;
  ecc_event_t        ecc_event;

  gsi_fetch #(
      .DECOMP_EN     (DECOMP_EN),
      .XIP_EN        (1'b0),
      .TCM_BANK_BYTES(8192),
      .TCM_BASE      (32'h0000_0000)
  ) u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_flush          (flush),
      .i_hold           (1'b0),
      .i_cut_hold       (1'b0),
      .i_lpred          ('0),
      .i_lbuf_en        (1'b1),
      .o_front_valid    (),
      .o_front_ckpt     (),
      .o_x_held         (),
      .i_t_valid        (t_valid),
      .i_t_loaded       (t_loaded),
      .i_t_block        (t_block),
      .i_t_kill         (t_kill),
      .o_t_ready        (t_ready),
      .i_pred_valid     (pred_valid),
      .i_pred           (pred),
      .o_fix_valid      (fix_valid),
      .o_fix            (fix),
      .o_btb_inval_valid(btb_inval_valid),
      .o_btb_inval_pkt  (btb_inval_pkt),
      .o_btb_inval_way  (btb_inval_way),
      .o_tcm_en         (tcm_en),
      .o_tcm_pkt        (tcm_pkt),
      .o_tcm_two        (tcm_two),
      .i_tcm_data       (tcm_data),
      .o_xip_lookup     (),
      .o_xip_pkt        (),
      .o_xip_next       (),
      .o_xip_attr       (),
      .o_xip_entry      (),
      .o_xip_drop       (),
      .o_xip_restart    (),
      .i_xip_ok         (1'b0),
      .i_xip_data       ('0),
      .i_xip_beat_valid ('0),
      .i_xip_beat_fault ({4{FAULT_NONE}}),
      .i_xip_id         ('0),
      .i_xip_defer      (2'b00),
      .i_defer_done     (2'b00),
      .i_defer_id       ('0),
      .i_fwd_data       ('0),
      .i_fwd_valid      ('0),
      .i_fwd_fault      ({16{FAULT_NONE}}),
      .o_raw_valid      (raw_valid),
      .o_raw            (raw),
      .i_raw_ready      (raw_ready),
      .i_ecc_check        (ecc_check),
      .i_tcm_check        (tcm_check),
      .i_tcm_init_busy    (tcm_init_busy),
      .i_l_check          ('0),
      .i_l_macro          (2'b00),
      .i_l_way            (2'b00),
      .i_tcm_write_valid  (tcm_write_valid),
      .i_tcm_write_loc    (tcm_write_loc),
      .i_cache_write_en   ('0),
      .i_cache_write_set  ('0),
      .i_cache_clear_valid('0),
      .i_cache_clear_way  ('0),
      .i_cache_clear_set  ('0),
      .i_cache_clear_all  (1'b0),
      .o_cbuf_wb_valid    (wb_valid),
      .o_cbuf_wb_loc      (wb_loc),
      .o_cbuf_wb_row      (wb_row),
      .i_cbuf_wb_grant    (wb_grant),
      .o_fetch_inv_valid  (),
      .o_fetch_inv_way    (),
      .o_fetch_inv_set    (),
      .i_probe_loc        ('0),
      .o_probe_hit        (),
      .o_event            (ecc_event)
  );

  // ---------------------------------------------------------------------------------------------
  // program image

  logic [15:0] mem       [TCM_PARCELS];
  bit          starts    [TCM_PARCELS];
  int          start_list[          $];

  typedef struct {
    int kind;
    int target;
    bit way;
    bit is_false;
  } entry_t;

  entry_t btb[int];

  function automatic int pick_start();
    return start_list[$urandom_range(start_list.size()-1)];
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  // layout of one bundle: header and length, slots filled in a second pass
  function automatic int plan_header(output logic [15:0] header);
    int slots;
    int len;
    int ctrl;
    logic [3:0] cmask;
    header = $urandom();
    if (chance(illegal_percent)) begin
      slots = header[1:0] + 1;
    end else begin
      slots = only_long ? 4 : $urandom_range(1, 4);
      cmask = (DECOMP_EN && !only_long) ? 4'($urandom()) : 4'd0;
      cmask = cmask & (4'b1111 >> (4 - slots));
      ctrl  = 0;
      if (!straight && chance(transfer_percent)) ctrl = $urandom_range(1, 6);
      if (ctrl != 0) cmask[slots-1] = 1'b0;
      header[1:0] = 2'(slots - 1);
      header[5:2] = cmask;
      header[8:6] = 3'(ctrl);
      header[9] = (ctrl >= 1 && ctrl <= 3) ? 1'($urandom()) : 1'b0;
      header[11:10] = (ctrl == 0 && !straight && chance(wait_percent)) ? 2'($urandom_range(1, 2)) :
          2'd0;
      // Loops run from fetch are the FTG's, so no transfer leaves a loop level here.
      header[13:12] = 2'd0;
    end
    len = 1;
    for (int slot = 0; slot < slots; slot++) len += header[2+slot] ? 1 : 2;
    return len;
  endfunction

  task automatic build_program();
    int pc;
    int lens[int];
    for (int parcel = 0; parcel < TCM_PARCELS; parcel++) begin
      mem[parcel]    = 16'($urandom());
      starts[parcel] = 1'b0;
    end
    start_list.delete();
    btb.delete();

    // headers
    pc = $urandom_range(7);
    while (pc < TCM_PARCELS) begin
      logic [15:0] header;
      int len;
      len = plan_header(header);
      mem[pc] = header;
      starts[pc] = 1'b1;
      start_list.push_back(pc);
      lens[pc] = len;
      pc += len;
    end

    // slots of transfers and loop setups, and BTB entries
    foreach (start_list[index]) begin
      int start;
      int len;
      int ctrl;
      int last;
      logic [31:0] slot;
      start = start_list[index];
      len   = lens[start];
      last  = start + len - 1;
      ctrl  = mem[start][8:6];
      if (last >= TCM_PARCELS) continue;
      slot = {mem[last], mem[last-1]};
      if (ctrl >= 1 && ctrl <= 3) begin
        slot[23:0] = 24'(pick_start() - start);
      end else if (ctrl == 6) begin
        slot[31:27] = chance(illegal_percent) ? 5'($urandom()) : 5'd0;
        slot[26] = 1'b1;
      end
      if (len >= 2 && ctrl != 0 && !mem[start][2+mem[start][1:0]]) begin
        mem[last]   = slot[31:16];
        mem[last-1] = slot[15:0];
      end

      if (ctrl >= 1 && ctrl <= 5 && chance(true_entry_percent)) begin
        entry_t entry;
        entry.kind = ctrl;
        entry.target = (ctrl <= 3) ? start + $signed(slot[23:0]) : pick_start();
        entry.way = 1'($urandom());
        entry.is_false = 1'b0;
        btb[last] = entry;
      end else if (chance(false_entry_percent)) begin
        entry_t entry;
        entry.kind = $urandom_range(1, 5);
        entry.target = pick_start();
        entry.way = 1'($urandom());
        entry.is_false = 1'b1;
        if (chance(50) || entry.kind == ctrl) begin
          btb[$urandom_range(start, last-1)] = entry;
        end else begin
          btb[last] = entry;
        end
      end
    end
  endtask

  // bundle of full slots and no transfer
  function automatic int put_bundle(int pc, int slots);
    logic [15:0] header;
    header = 16'($urandom());
    header[13:0] = 14'(slots - 1);
    mem[pc] = header;
    starts[pc] = 1'b1;
    start_list.push_back(pc);
    return 1 + 2 * slots;
  endfunction

  // The block starts a packet before the bundle, so the false exit lies in the block's second
  // packet and the next packet fetched is the target's, outside the TCM.
  task automatic build_refetch_program();
    int pc;
    for (int parcel = 0; parcel < TCM_PARCELS; parcel++) begin
      mem[parcel]    = 16'($urandom());
      starts[parcel] = 1'b0;
    end
    start_list.delete();
    btb.delete();

    pc = REFETCH_BLOCK;
    pc += put_bundle(pc, 1);
    pc += put_bundle(pc, 2);
    pc += put_bundle(pc, 2);
    if (pc != REFETCH_PC) $fatal(1, "refetch bundle placed at %0d", pc);
    pc += put_bundle(pc, 2);
    while (pc < REFETCH_BLOCK + 200) pc += put_bundle(pc, 1);

    btb[REFETCH_EXIT] = '{kind: 2, target: REFETCH_TARGET, way: 1'b0, is_false: 1'b1};
    first_pc = REFETCH_BLOCK;
    if (test_name == "ecc_refetch") begin
      if (!starts[ECC_REFETCH_TARGET]) $fatal(1, "no bundle at %0d", ECC_REFETCH_TARGET);
      btb[REFETCH_EXIT].target = ECC_REFETCH_TARGET;
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // TCM with a one-cycle read, check bits and injected errors

  // Errors are bit masks over {check, data} of an 8-byte word. A row write removes an error
  // unless it is stuck.
  logic [71:0] word_flip [int];
  bit          word_stuck[int];

  // Rows held in the correction buffer, oldest first, as seen at its allocation port. A new
  // entry takes a free place and replaces the oldest only when all four are taken.
  localparam int ENTRIES = 4;
  int          entry_pkts[$];

  function automatic logic [63:0] clean_word(int word);
    logic [63:0] data;
    for (int parcel = 0; parcel < 4; parcel++) data[16*parcel+:16] = mem[4*word+parcel];
    return data;
  endfunction

  function automatic logic [71:0] flip_of(int word);
    return word_flip.exists(word) ? word_flip[word] : 72'd0;
  endfunction

  function automatic bit has_entry(int packet);
    foreach (entry_pkts[index]) if ((packet >= 0) && (entry_pkts[index] == packet)) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void remove_entry(int packet);
    foreach (entry_pkts[index]) begin
      if (entry_pkts[index] == packet) begin
        entry_pkts.delete(index);
        return;
      end
    end
  endfunction

  function automatic bit word_ue(int word);
    return $countones(flip_of(word)) == 2;
  endfunction

  // a single-bit error that a fetch of the word sees, because its row has no entry
  function automatic bit word_ce(int word);
    return ($countones(flip_of(word)) == 1) && !has_entry(word >> 1);
  endfunction

  function automatic packet_t read_packet(int packet);
    packet_t data;
    for (int word = 0; word < 2; word++) begin
      data[64*word+:64] = clean_word(2 * packet + word) ^ flip_of(2 * packet + word)[63:0];
    end
    return data;
  endfunction

  function automatic ecc_row_check_t read_check(int packet);
    ecc_row_check_t check;
    for (int word = 0; word < 2; word++) begin
      check[8*word+:8] = ecc_encode(clean_word(2 * packet + word)) ^
                         flip_of(2 * packet + word)[71:64];
    end
    return check;
  endfunction

  always @(posedge clk) begin
    if (tcm_en) begin
      tcm_data[0]  <= read_packet(int'(tcm_pkt) % TCM_PACKETS);
      tcm_check[0] <= read_check(int'(tcm_pkt) % TCM_PACKETS);
      tcm_data[1]  <= tcm_two ? read_packet((int'(tcm_pkt) + 1) % TCM_PACKETS) : 'x;
      tcm_check[1] <= tcm_two ? read_check((int'(tcm_pkt) + 1) % TCM_PACKETS) : 'x;
    end else begin
      tcm_data  <= 'x;
      tcm_check <= 'x;
    end
  end

  task automatic inject_errors();
    word_flip.delete();
    word_stuck.delete();
    for (int word = 0; word < TCM_PARCELS / 4; word++) begin
      int first_bit;
      int second_bit;
      first_bit = $urandom_range(71);
      if ($urandom_range(999) < ce_per_mille) begin
        word_flip[word] = 72'd1 << first_bit;
      end else if ($urandom_range(999) < ue_per_mille) begin
        second_bit = (first_bit + $urandom_range(1, 71)) % 72;
        word_flip[word] = (72'd1 << first_bit) | (72'd1 << second_bit);
      end
      if (word_flip.exists(word)) word_stuck[word] = chance(stuck_percent);
    end
  endtask

  // packet of a TCM row place, with 8 KiB banks
  function automatic int loc_packet(ecc_loc_t loc);
    return (int'(loc.unit) << 9) | (int'(loc.row[7:0]) << 1) | int'(loc.half);
  endfunction

  // An entry holds each word corrected where correctable and as read otherwise, with check bits
  // to match.
  task automatic check_row(string what, int packet, ecc_row_t row);
    for (int word = 0; word < 2; word++) begin
      logic [63:0] data;
      logic [ 7:0] check;
      data  = clean_word(2 * packet + word);
      check = ecc_encode(data);
      if (word_ue(2 * packet + word)) begin
        data  = data ^ flip_of(2 * packet + word)[63:0];
        check = check ^ flip_of(2 * packet + word)[71:64];
      end
      if (row.data[64*word+:64] !== data || row.check[8*word+:8] !== check) begin
        $error("cycle %0d: %s of packet %0h word %0d is %h/%h, expected %h/%h", cycle, what,
               packet, word, row.data[64*word+:64], row.check[8*word+:8], data, check);
        errors++;
      end
    end
  endtask

  // write-backs are granted in cycles without a fetch read
  logic wb_grant_r;
  int   cover_writeback;
  int   cover_alloc;

  // Row writes stand for loader writes of the same code. They land in cycles without a fetch
  // read, remove every error that is not stuck and remove the row's entry.
  logic write_r;
  int   write_pkt_r;
  int   cover_writes;

  function automatic ecc_loc_t packet_loc(int packet);
    ecc_loc_t loc;
    loc = '0;
    loc.unit = 1'(packet >> 9);
    loc.half = 1'(packet);
    loc.row  = ECC_ROW_W'((packet >> 1) & 255);
    return loc;
  endfunction

  assign tcm_write_valid = write_r && !tcm_en;
  assign tcm_write_loc   = packet_loc(write_pkt_r);
  assign wb_grant        = wb_grant_r && !tcm_en && wb_valid && !tcm_write_valid;

  always @(posedge clk) begin
    wb_grant_r  <= chance(50);
    write_r     <= chance(write_percent);
    write_pkt_r <= (int'(tcm_pkt) + $urandom_range(0, 6) + TCM_PACKETS - 3) % TCM_PACKETS;
  end

  // No TCM read is issued while the TCM is initialized.
  int cover_init_cycles;

  always @(posedge clk) begin
    if (!rst_n) begin
      tcm_init_busy <= 1'b0;
    end else begin
      if (tcm_init_busy) cover_init_cycles++;
      if (tcm_init_busy && tcm_en) begin
        $error("cycle %0d: TCM read while the TCM is initialized", cycle);
        errors++;
      end
      if (tcm_init_busy ? chance(10) : ($urandom_range(999) < init_percent)) begin
        tcm_init_busy <= !tcm_init_busy;
      end
    end
  end

  // The model's rows and entries follow the write-backs and allocations of the cycle. It runs
  // from the checker below, after the checks that read it.
  task automatic ecc_model_step();
    if (wb_valid && wb_grant) begin
      int packet;
      packet = loc_packet(wb_loc);
      check_row("write-back", packet, wb_row);
      if (!has_entry(packet)) begin
        $error("cycle %0d: write-back of packet %0h, which has no entry", cycle, packet);
        errors++;
      end
      for (int word = 2 * packet; word < 2 * packet + 2; word++) begin
        if (word_flip.exists(word) && !word_stuck[word] && !word_ue(word)) word_flip.delete(word);
      end
      cover_writeback++;
    end
    // A row write frees its entry's place before the entries of the same cycle are placed.
    if (tcm_write_valid) remove_entry(write_pkt_r);

    // A row written in this cycle gets no entry, and a row with an entry keeps it as it is.
    for (int lane = 0; lane < 2; lane++) begin
      if (u_dut.alloc_valid[lane]) begin
        int packet;
        packet = loc_packet(u_dut.alloc_loc[lane]);
        check_row("new entry", packet, u_dut.alloc_row[lane]);
        if (!(tcm_write_valid && (write_pkt_r == packet)) && !has_entry(packet)) begin
          if (entry_pkts.size() == ENTRIES) void'(entry_pkts.pop_front());
          entry_pkts.push_back(packet);
        end
        cover_alloc++;
      end
    end

    if (tcm_write_valid) begin
      for (int word = 2 * write_pkt_r; word < 2 * write_pkt_r + 2; word++) begin
        if (word_flip.exists(word) && !word_stuck[word]) word_flip.delete(word);
      end
      cover_writes++;
    end
  endtask

  // A bundle is retried when a word it uses has a single-bit error in a row without an entry,
  // unless its header word is uncorrectable.
  // A false hit that runs into a packet that does not follow its first one was cut from the wrong
  // bytes and is fetched again. Only the words of its first packet are its own, so only they
  // decide. The packets of the cut are the one thing taken from the aligner here.
  function automatic bit expect_retry(int pc);
    int len;
    int last;
    if (pc < 0 || pc >= TCM_PARCELS) return 1'b0;
    if (word_ue(pc >> 2)) return 1'b0;
    len = 1;
    for (int slot = 0; slot <= mem[pc][1:0]; slot++) len += mem[pc][2+slot] ? 1 : 2;
    last = pc + len - 1;
    if (((last >> 3) != (pc >> 3)) && !u_dut.u_aligner.x_contig_r) last = (pc | 7);
    if (last >= TCM_PARCELS) last = TCM_PARCELS - 1;
    for (int word = pc >> 2; word <= last >> 2; word++) if (word_ce(word)) return 1'b1;
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // fetch target generator stand-in: sequential blocks, BTB lookup from the table

  logic t_valid_r;
  int   t_parcel_r;
  logic parked_r;
  int   wake_cycle;
  logic prev_valid_r;
  int   prev_parcel_r;
  logic static_r;
  int   redirect_target;
  logic redirect_static;

  function automatic pkt_attr_t packet_attr(int packet, logic static_mode);
    pkt_attr_t attr;
    attr = '0;
    attr.in_tcm = packet >= 0 && packet < TCM_PACKETS;
    attr.static_mode = static_mode;
    return attr;
  endfunction

  function automatic block_t make_block(int parcel, logic static_mode);
    block_t block;
    block = '0;
    block.pkt = pkt_addr_t'(parcel >> 3);
    block.entry = parcel_idx_t'(parcel);
    block.attr[0] = packet_attr(parcel >> 3, static_mode);
    block.attr[1] = packet_attr((parcel >> 3) + 1, static_mode);
    block.ckpt.ras_top = pc_t'(parcel >> 3);
    return block;
  endfunction

  function automatic block_pred_t lookup(int parcel);
    block_pred_t result;
    int base;
    result = '0;
    if (static_r) return result;
    base = (parcel >> 3) << 3;
    for (int address = parcel; address < base + 16; address++) begin
      if (btb.exists(address)) begin
        result.exit_valid = 1'b1;
        result.exit_second = address >= base + 8;
        result.exit_parcel = parcel_idx_t'(address);
        result.exit_kind = ctrl_kind_e'(btb[address].kind);
        result.btb_way = btb[address].way;
        result.target = pc_t'(btb[address].target);
        return result;
      end
    end
    return result;
  endfunction

  assign t_valid    = t_valid_r || (parked_r && cycle == wake_cycle);
  assign t_loaded   = t_valid_r || parked_r;
  assign t_block    = make_block(t_parcel_r, static_r);
  assign pred_valid = prev_valid_r;
  assign pred       = prev_valid_r ? lookup(prev_parcel_r) : '0;
  assign t_kill     = prev_valid_r && pred.exit_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      t_valid_r    <= 1'b0;
      parked_r     <= 1'b0;
      prev_valid_r <= 1'b0;
      static_r     <= 1'b0;
    end else if (flush) begin
      t_valid_r    <= 1'b1;
      t_parcel_r   <= redirect_target;
      parked_r     <= 1'b0;
      prev_valid_r <= 1'b0;
      static_r     <= redirect_static;
    end else if (fix_valid) begin
      t_valid_r    <= !fix.park;
      t_parcel_r   <= int'(fix.target);
      parked_r     <= fix.park;
      wake_cycle   <= cycle + 1 + (check_timing ? $urandom_range(0, 4) : $urandom_range(0, 12));
      prev_valid_r <= 1'b0;
    end else if (t_kill) begin
      t_valid_r    <= 1'b1;
      t_parcel_r   <= int'(pred.target);
      prev_valid_r <= 1'b0;
    end else if (t_valid && t_ready) begin
      t_valid_r     <= 1'b1;
      parked_r      <= 1'b0;
      prev_valid_r  <= 1'b1;
      prev_parcel_r <= t_parcel_r;
      t_parcel_r    <= ((t_parcel_r >> 3) + 2) << 3;
    end else begin
      prev_valid_r <= 1'b0;
      if (t_valid) begin
        t_valid_r <= 1'b1;
        parked_r  <= 1'b0;
      end
    end
  end

  // A redirect near the TCM's end can cut a bundle at a parcel where the program starts none. Such
  // a bundle is decoded from other bytes, so a true entry that lies inside it, or at its end with
  // another kind, is a false hit for it and is removed like a false entry.
  function automatic bit false_for_bundle(int parcel, int pc);
    int len;
    int last;
    if (pc < 0 || pc >= TCM_PARCELS || starts[pc]) return 1'b0;
    len = 1;
    for (int slot = 0; slot <= mem[pc][1:0]; slot++) len += mem[pc][2+slot] ? 1 : 2;
    last = pc + len - 1;
    if (parcel < pc || parcel > last) return 1'b0;
    return (parcel != last) || (btb[parcel].kind != int'(mem[pc][8:6]));
  endfunction

  // BTB invalidation hits a false entry of that packet and way
  always @(posedge clk) begin
    if (rst_n && btb_inval_valid) begin
      int victim;
      victim = -1;
      for (
          int parcel = 8 * int'(btb_inval_pkt); parcel < 8 * int'(btb_inval_pkt) + 8; parcel++
      ) begin
        if (btb.exists(
                parcel
            ) && btb[parcel].way == btb_inval_way && btb[parcel].is_false && victim < 0) begin
          victim = parcel;
        end
      end
      for (
          int parcel = 8 * int'(btb_inval_pkt); parcel < 8 * int'(btb_inval_pkt) + 8; parcel++
      ) begin
        if (btb.exists(parcel) && btb[parcel].way == btb_inval_way && victim < 0 &&
            false_for_bundle(parcel, int'(raw.pc))) begin
          victim = parcel;
        end
      end
      if (victim < 0) begin
        $error("cycle %0d: BTB invalidation of packet %0h way %0d hits no false entry", cycle,
               btb_inval_pkt, btb_inval_way);
        errors++;
      end else begin
        btb.delete(victim);
      end
    end
  end

  // cycle trace
  bit trace;
  always @(posedge clk) begin
    if (trace && rst_n) begin
      $display(
          "%0d: fl %0d T %0d %0h k %0d r %0d | pred %0d %0d:%0d:%0d | tcm %0d %0h %0d | x %0d %0h len %0d rdy %0d | fix %0d %0h p %0d",
          cycle, flush, t_valid, t_parcel_r, t_kill, t_ready, pred_valid, pred.exit_valid,
          pred.exit_second, pred.exit_parcel, tcm_en, tcm_pkt, tcm_two, raw_valid, raw.pc, raw.len,
          raw_ready, fix_valid, fix.target, fix.park);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // reference: bundle decoder written from the bundle format

  typedef struct {
    int len;
    int fault;
    int next;
    bit taken;
    bit btb_hit;
    int gap;      // idle X cycles before the next bundle, -1 after a fault or a park
    bit parks;
  } expect_t;

  function automatic bit is_illegal(logic [15:0] header, logic [31:0] last_slot);
    int slots;
    int ctrl;
    slots = header[1:0] + 1;
    ctrl  = header[8:6];
    if (ctrl == 7) return 1'b1;
    if (header[11:10] == 2'd3) return 1'b1;
    for (int slot = slots; slot < 4; slot++) if (header[2+slot]) return 1'b1;
    if (!DECOMP_EN && header[5:2] != 4'd0) return 1'b1;
    if (ctrl != 0 && header[2+slots-1]) return 1'b1;
    if (ctrl != 0 && header[11:10] != 2'd0) return 1'b1;
    if (header[9] && !(ctrl >= 1 && ctrl <= 3)) return 1'b1;
    if (header[13:12] != 2'd0 && (ctrl == 0 || ctrl == 6)) return 1'b1;
    if (ctrl == 6 && last_slot[31:27] != 5'd0) return 1'b1;
    return 1'b0;
  endfunction

  function automatic expect_t reference(int pc, bit static_mode);
    expect_t result;
    logic [15:0] header;
    logic [31:0] last_slot;
    int ctrl;
    int last;
    int target;
    result = '{default: 0};
    result.gap = 0;
    if (pc < 0 || pc >= TCM_PARCELS) begin
      result.fault = FAULT_REGION;
      result.gap   = -1;
      return result;
    end
    header = mem[pc];
    result.len = 1;
    for (int slot = 0; slot <= header[1:0]; slot++) result.len += header[2+slot] ? 1 : 2;
    last = pc + result.len - 1;
    for (int word = pc >> 2; word <= ((last < TCM_PARCELS) ? last : TCM_PARCELS - 1) >> 2; word++) begin
      if (word_ue(word) || word_ue(pc >> 2)) begin
        result.fault = FAULT_ECC;
        result.gap   = -1;
        return result;
      end
    end
    if (last >= TCM_PARCELS) begin
      result.fault = FAULT_REGION;
      result.gap   = -1;
      return result;
    end
    last_slot = {mem[last], mem[last-1]};
    if (is_illegal(header, last_slot)) begin
      result.fault = FAULT_ILLEGAL;
      result.gap   = -1;
      return result;
    end
    ctrl = header[8:6];
    target = (pc + $signed(last_slot[23:0])) & PARCEL_MASK;
    result.next = pc + result.len;
    if (!static_mode && btb.exists(last) && !btb[last].is_false && btb[last].kind == ctrl) begin
      result.next = btb[last].target;
      result.taken = 1'b1;
      result.btb_hit = 1'b1;
      result.gap = 1;
    end else if (static_mode ? (header[9] && ctrl >= 1 && ctrl <= 3) : (ctrl == 2 || ctrl == 3)) begin
      result.next  = target;
      result.taken = 1'b1;
      result.gap   = 2;
    end
    if (header[11:10] != 2'd0) begin
      result.parks = 1'b1;
      result.gap   = -1;
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // stimulus: redirects and decode backpressure

  int ref_pc;
  bit ref_static;
  bit ref_stopped;
  int expect_cycle;
  bit expect_wake;
  int idle_cycles;
  int bundles;
  int stopped_cycles;
  int reset_cycles;
  bit reset_seen;
  int cover_reset;
  int cover_refetch;
  int cover_late_exit;
  int cover_known_exit;
  int cover_retry;
  int cover_stale_retry;

  // coverage counters
  int cover_alignment[8];
  int cover_straddle;
  int cover_exit;
  int cover_fix;
  int cover_park;
  int cover_fault[8];
  int cover_false_hit;
  int cover_stall;
  int cover_exit_alignment[8];

  task automatic redirect(int target, bit static_mode);
    redirect_target <= target;
    redirect_static <= static_mode;
    flush <= 1'b1;
    ref_pc = target;
    ref_static = static_mode;
    ref_stopped = 1'b0;
    expect_cycle = cycle + 4;
    expect_wake = 1'b0;
  endtask

  function automatic int redirect_pick();
    if (!straight && chance(3)) return TCM_PARCELS - $urandom_range(0, 6);
    if (!straight && chance(2)) return -8 * $urandom_range(1, 3);
    return pick_start();
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      if (btb_inval_valid) cover_false_hit++;
      if (raw_valid && !raw_ready) cover_stall++;
      if (fix_valid && !fix.apply) cover_refetch++;
      if (u_dut.u_aligner.x_relocate && u_dut.u_aligner.x_late_r) cover_late_exit++;
      if (u_dut.u_aligner.x_relocate && u_dut.u_aligner.x_known_r) cover_known_exit++;
    end
  end

  task automatic check_bundle();
    expect_t expected;
    if (ref_stopped) begin
      $error("cycle %0d: bundle at %0h after a fault", cycle, raw.pc);
      errors++;
      return;
    end
    expected = reference(ref_pc, ref_static);
    if (int'(raw.pc) != (ref_pc & PARCEL_MASK)) begin
      $error("cycle %0d: bundle at %0h, expected %0h", cycle, raw.pc, ref_pc);
      errors++;
    end
    if (int'(raw.fault) != expected.fault) begin
      $error("cycle %0d: bundle %0h fault %0d, expected %0d", cycle, raw.pc, raw.fault,
             expected.fault);
      errors++;
    end
    if (expected.fault == FAULT_NONE) begin
      if (int'(raw.len) != expected.len) begin
        $error("cycle %0d: bundle %0h length %0d, expected %0d", cycle, raw.pc, raw.len,
               expected.len);
        errors++;
      end
      for (int parcel = 0; parcel < expected.len; parcel++) begin
        if (raw.parcels[parcel] !== mem[ref_pc+parcel]) begin
          $error("cycle %0d: bundle %0h parcel %0d is %0h, expected %0h", cycle, raw.pc, parcel,
                 raw.parcels[parcel], mem[ref_pc+parcel]);
          errors++;
        end
      end
      if (int'(raw.pred_next) != expected.next || raw.pred_taken !== expected.taken ||
          raw.btb_hit !== expected.btb_hit) begin
        $error("cycle %0d: bundle %0h next %0h taken %0d hit %0d, expected %0h %0d %0d", cycle,
               raw.pc, raw.pred_next, raw.pred_taken, raw.btb_hit, expected.next, expected.taken,
               expected.btb_hit);
        errors++;
      end
      if (raw.static_mode !== ref_static) begin
        $error("cycle %0d: bundle %0h static mode %0d", cycle, raw.pc, raw.static_mode);
        errors++;
      end
      // the checkpoint is that of the block holding the header
      if (!((int'(raw.ckpt.ras_top) == (ref_pc >> 3)) || (int'(raw.ckpt.ras_top) == (ref_pc >> 3) - 1))) begin
        $error("cycle %0d: bundle %0h carries the checkpoint of block %0h", cycle, raw.pc,
               raw.ckpt.ras_top);
        errors++;
      end
    end
    if (check_timing && expect_cycle >= 0 && cycle != expect_cycle) begin
      $error("cycle %0d: bundle %0h came in cycle %0d, expected %0d", cycle, raw.pc, cycle,
             expect_cycle);
      errors++;
    end

    // coverage
    bundles++;
    cover_alignment[ref_pc&7]++;
    cover_fault[expected.fault]++;
    if (expected.fault == FAULT_NONE && ((ref_pc & 7) + expected.len > 8)) cover_straddle++;
    if (expected.btb_hit) begin
      cover_exit++;
      cover_exit_alignment[(ref_pc+expected.len-1)&7]++;
    end
    if (expected.gap == 2) cover_fix++;
    if (expected.parks) cover_park++;

    // next bundle
    expect_cycle = (expected.gap >= 0) ? cycle + 1 + expected.gap : -1;
    if (expected.parks) begin
      expect_wake  = 1'b1;
      expect_cycle = -1;
    end
    if (expected.fault != FAULT_NONE) begin
      ref_stopped = 1'b1;
    end else begin
      ref_pc = expected.next;
    end
  endtask

  // checker at the X register, then the stimulus for the next cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      // every output idle from the second cycle of a reset
      if (reset_seen && (raw_valid || fix_valid || btb_inval_valid || tcm_en)) begin
        $error("cycle %0d: fetch side active during reset", cycle);
        errors++;
      end
      reset_seen = 1'b1;
      entry_pkts.delete();
      ref_stopped = 1'b0;
      expect_cycle = -1;
      expect_wake = 1'b0;
      idle_cycles = 0;
      stopped_cycles = 0;
      if (reset_cycles > 0) reset_cycles--;
      if (reset_cycles == 0) begin
        // released with a redirect in the first cycle after the reset
        rst_n <= 1'b1;
        reset_seen = 1'b0;
        redirect((first_pc >= 0) ? first_pc : pick_start(), chance(static_percent));
      end
    end else begin
      if (!flush && u_dut.x_first) begin
        int x_pc;
        x_pc = int'(u_dut.u_aligner.raw_r.pc);
        // With row writes a word can change between its read and its decision, so only the
        // stream and the entries are checked then.
        if ((write_percent == 0) && (u_dut.ecc_retry !== expect_retry(x_pc))) begin
          $error("cycle %0d: bundle %0h retry %0d, expected %0d", cycle, x_pc, u_dut.ecc_retry,
                 expect_retry(x_pc));
          errors++;
        end
        if (u_dut.ecc_retry) begin
          cover_retry++;
          if (u_dut.alloc_valid == 2'b00) cover_stale_retry++;
          if (expect_cycle >= 0) expect_cycle += RETRY_CYCLES;
        end
      end
      if (!flush) begin
        if (raw_valid && raw_ready) begin
          check_bundle();
          idle_cycles = 0;
        end else begin
          idle_cycles++;
          if (check_timing && expect_cycle >= 0 && cycle >= expect_cycle) begin
            $error("cycle %0d: no bundle at %0h, expected in cycle %0d", cycle, ref_pc,
                   expect_cycle);
            errors++;
            expect_cycle = -1;
          end
        end
        if (expect_wake && parked_r && cycle == wake_cycle) begin
          expect_cycle = wake_cycle + 2;
          expect_wake  = 1'b0;
        end
      end

      flush <= 1'b0;
      raw_ready <= chance(ready_percent);
      if (ref_stopped) stopped_cycles++;
      else stopped_cycles = 0;
      if (stopped_cycles > 6 || ($urandom_range(999) < flush_per_mille)) begin
        redirect(redirect_pick(), chance(static_percent));
        stopped_cycles = 0;
      end
      if ($urandom_range(9999) < reset_per_10k) begin
        rst_n <= 1'b0;
        flush <= 1'b0;
        reset_cycles = $urandom_range(1, 4);
        cover_reset++;
      end
      ecc_model_step();
      if (idle_cycles > WATCHDOG_IDLE) begin
        $fatal(1, "cycle %0d: no bundle for %0d cycles, at %0h", cycle, idle_cycles, ref_pc);
      end
    end
  end

  // The false hit is dropped with its straddle fault, refetched from its own address, and then
  // handed on clean within the bound.
  int refetch_cycle;
  bit refetch_done;

  always @(posedge clk) begin
    if (rst_n && !flush && (test_name == "refetch_fault")) begin
      if (fix_valid) begin
        if (refetch_cycle >= 0 || int'(fix.target) != REFETCH_PC || fix.apply || raw_valid ||
            u_dut.u_aligner.raw_r.fault == FAULT_NONE) begin
          $error("cycle %0d: fix to %0h apply %0d, bundle valid %0d fault %0d", cycle, fix.target,
                 fix.apply, raw_valid, u_dut.u_aligner.raw_r.fault);
          errors++;
        end
        refetch_cycle = cycle;
      end
      if (raw_valid && raw_ready && (int'(raw.pc) == REFETCH_PC)) begin
        if (refetch_cycle < 0) begin
          $error("cycle %0d: bundle %0h handed on without a refetch", cycle, raw.pc);
          errors++;
        end
        refetch_done = 1'b1;
      end
      if (refetch_cycle >= 0 && !refetch_done && (cycle > refetch_cycle + REFETCH_BOUND)) begin
        $fatal(1, "cycle %0d: bundle %0h not handed on within %0d cycles of its refetch", cycle,
               REFETCH_PC, REFETCH_BOUND);
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // tests

  task automatic set_test();
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    target_bundles      = 20000;
    only_long           = 1'b0;
    straight            = 1'b0;
    transfer_percent    = 30;
    wait_percent        = 3;
    illegal_percent     = 1;
    true_entry_percent  = 50;
    false_entry_percent = 6;
    ready_percent       = 70;
    flush_per_mille     = 8;
    static_percent      = 30;
    check_timing        = 1'b0;
    reset_per_10k       = 0;
    directed            = 1'b0;
    ce_per_mille        = 0;
    ue_per_mille        = 0;
    init_percent        = 0;
    write_percent       = 0;
    stuck_percent       = 0;
    ecc_check           = 1'b1;
    case (test_name)
      "random": reset_per_10k = 5;
      "reset": begin
        // resets in mid-traffic, each followed by a redirect in its first cycle
        reset_per_10k = 60;
        ready_percent = 80;
      end
      "stream18": begin
        // 18-byte bundles back to back, every alignment, decode always ready
        only_long = 1'b1;
        straight = 1'b1;
        illegal_percent = 0;
        true_entry_percent = 0;
        false_entry_percent = 0;
        ready_percent = 100;
        flush_per_mille = 2;
        check_timing = 1'b1;
      end
      "mix": begin
        straight = 1'b1;
        illegal_percent = 0;
        true_entry_percent = 0;
        false_entry_percent = 0;
        ready_percent = 100;
        flush_per_mille = 2;
        check_timing = 1'b1;
      end
      "timing": begin
        // taken exits, corrections, parks and redirects with their fixed costs
        illegal_percent = 0;
        false_entry_percent = 0;
        ready_percent = 100;
        flush_per_mille = 5;
        check_timing = 1'b1;
      end
      "backpressure": begin
        ready_percent   = 40;
        flush_per_mille = 4;
      end
      "refetch_fault": begin
        directed = 1'b1;
        target_bundles = 12;
        ready_percent = 100;
        flush_per_mille = 0;
        static_percent = 0;
      end
      "ecc_refetch": begin
        // the refetch above into a target in the TCM, with errors placed after the program
        directed = 1'b1;
        target_bundles = 12;
        ready_percent = 100;
        flush_per_mille = 0;
        static_percent = 0;
      end
      "ecc_timing": begin
        // single-bit errors, some stuck, with the fixed costs checked, retries included
        illegal_percent = 0;
        false_entry_percent = 0;
        ready_percent = 100;
        flush_per_mille = 5;
        check_timing = 1'b1;
        ce_per_mille = 30;
        stuck_percent = 30;
      end
      "ecc_stale": begin
        // single-bit errors, some stuck, while rows near the fetch address are written
        ce_per_mille = 60;
        stuck_percent = 40;
        write_percent = 20;
        flush_per_mille = 4;
      end
      "init_hold": begin
        // TCM initialization in bursts of about ten cycles
        init_percent = 10;
        flush_per_mille = 4;
      end
      "ecc_random": begin
        // single and double-bit errors under backpressure, redirects and resets
        reset_per_10k = 5;
        ce_per_mille = 40;
        ue_per_mille = 4;
        stuck_percent = 30;
      end
      default:  $fatal(1, "unknown test %s", test_name);
    endcase
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    bundles = 0;
    idle_cycles = 0;
    stopped_cycles = 0;
    expect_cycle = -1;
    expect_wake = 1'b0;
    ref_stopped = 1'b0;
    cover_reset = 0;
    cover_refetch = 0;
    cover_late_exit = 0;
    cover_known_exit = 0;
    cover_retry = 0;
    cover_init_cycles = 0;
    cover_writes = 0;
    cover_stale_retry = 0;
    cover_writeback = 0;
    cover_alloc = 0;
    reset_seen = 1'b0;
    cover_straddle = 0;
    cover_exit = 0;
    cover_fix = 0;
    cover_park = 0;
    cover_false_hit = 0;
    cover_stall = 0;
    foreach (cover_alignment[index]) cover_alignment[index] = 0;
    foreach (cover_fault[index]) cover_fault[index] = 0;
    foreach (cover_exit_alignment[index]) cover_exit_alignment[index] = 0;
    refetch_cycle = -1;
    refetch_done = 1'b0;
    first_pc = -1;
    trace = $test$plusargs("trace");
    set_test();
    if ((test_name == "refetch_fault") || (test_name == "ecc_refetch")) build_refetch_program();
    else build_program();
    inject_errors();
    if (test_name == "ecc_refetch") begin
      word_flip[ECC_REFETCH_CUT_WORD]  = 72'd1 << 17;
      word_flip[ECC_REFETCH_OWN_WORD]  = 72'd1 << 40;
      word_stuck[ECC_REFETCH_CUT_WORD] = 1'b0;
      word_stuck[ECC_REFETCH_OWN_WORD] = 1'b0;
    end
    flush = 1'b0;
    raw_ready = 1'b0;
    reset_cycles = 3;
    rst_n = 1'b0;
    wait (bundles >= target_bundles);
    @(posedge clk);
    $display("%s: %0d bundles in %0d cycles", test_name, bundles, cycle);
    $display("  start alignment %p, straddling %0d", cover_alignment, cover_straddle);
    $display("  taken exits %0d at exit alignment %p", cover_exit, cover_exit_alignment);
    $display("  corrections %0d, parks %0d, BTB invalidations %0d, stalled cycles %0d", cover_fix,
             cover_park, cover_false_hit, cover_stall);
    $display("  faults %p", cover_fault);
    $display("  exits found late %0d, found at the cut %0d, refetches %0d, resets %0d",
             cover_late_exit, cover_known_exit, cover_refetch, cover_reset);
    $display("  ECC retries %0d (%0d stale), entries %0d, write-backs %0d, row writes %0d",
             cover_retry, cover_stale_retry, cover_alloc, cover_writeback, cover_writes);
    if ((write_percent != 0) && (cover_stale_retry == 0)) begin
      $error("no retry of a stale packet");
      errors++;
    end
    if ((ce_per_mille != 0) && (cover_retry == 0 || cover_alloc == 0 || cover_writeback == 0)) begin
      $error("no ECC retry, entry or write-back");
      errors++;
    end
    if ((init_percent != 0) && (cover_init_cycles == 0)) begin
      $error("no cycle of TCM initialization");
      errors++;
    end
    if ((ue_per_mille != 0) && (cover_fault[FAULT_ECC] == 0)) begin
      $error("no ECC fault delivered");
      errors++;
    end
    foreach (cover_alignment[index]) begin
      if (!directed && cover_alignment[index] == 0) begin
        $error("no bundle started at parcel %0d of a packet", index);
        errors++;
      end
    end
    if ((test_name == "ecc_refetch") && (cover_retry != 1 || cover_alloc != 1)) begin
      $error("%0d retries and %0d entries, expected one of each for bundle %0h", cover_retry,
             cover_alloc, REFETCH_PC);
      errors++;
    end
    if (test_name == "refetch_fault" && !refetch_done) begin
      $error("bundle %0h never refetched and handed on", REFETCH_PC);
      errors++;
    end
    if (errors != 0) $fatal(1, "%s: FAILED with %0d errors", test_name, errors);
    $display("TEST %s PASSED", test_name);
    $finish;
  end

endmodule
