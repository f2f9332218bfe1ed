// Top-level testbench of gsi_ifu

module tb_top
  import gsi_pkg::*;
  import gsi_model_pkg::*;
  import gen_pkg::*;
#(
  parameter bit          KEYSTREAM_EN   = 1'b1,
  parameter bit          DECOMP_EN      = 1'b1,
  parameter bit          XIP_EN         = 1'b1,
  parameter int unsigned TCM_BANK_BYTES = 65536,
  parameter logic [31:0] TCM_BASE       = 32'h0000_0000
);

  localparam int unsigned TCM_BYTES = 2 * TCM_BANK_BYTES;
  localparam int unsigned BANK1 = TCM_BASE + TCM_BANK_BYTES;
  localparam longint unsigned CYCLE_LIMIT = 2_000_000;

  // register offsets
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_BUILD = 12'h004;
  localparam logic [11:0] REG_CTRL = 12'h008;
  localparam logic [11:0] REG_STATUS = 12'h00C;
  localparam logic [11:0] REG_FAULT_ADDR = 12'h010;
  localparam logic [11:0] REG_FAULT_INFO = 12'h014;
  localparam logic [11:0] REG_REGION = 12'h020;
  localparam logic [11:0] REG_CACHE_LOCK = 12'h060;
  localparam logic [11:0] REG_CACHE_INV = 12'h064;
  localparam logic [11:0] REG_CACHE_STATUS = 12'h068;
  localparam logic [11:0] REG_KEY_STATUS = 12'h070;
  localparam logic [11:0] REG_KEY_ZEROIZE = 12'h074;
  localparam logic [11:0] REG_KEY_SIZE = 12'h078;
  localparam logic [11:0] REG_KEY0 = 12'h080;
  localparam logic [11:0] REG_KEY1 = 12'h090;
  localparam logic [11:0] REG_ECC_CTRL = 12'h0B0;
  localparam logic [11:0] REG_ECC_STATUS = 12'h0B4;
  localparam logic [11:0] REG_ECC_CE_COUNT = 12'h0B8;
  localparam logic [11:0] REG_ECC_UE_ADDR = 12'h0BC;
  localparam logic [11:0] REG_ECC_INJECT = 12'h0C0;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h0C4;
  localparam logic [11:0] REG_DICT_CTRL = 12'h0C8;
  localparam logic [11:0] REG_DICT_STATUS = 12'h0CC;
  localparam logic [11:0] REG_DICT = 12'h400;
  localparam logic [11:0] REG_DICT_ALT = 12'h800;

  // ECC control values: after reset, and the scrubber at its shortest interval
  localparam logic [31:0] ECC_CTRL_RESET = 32'h0000_0903;
  localparam logic [31:0] ECC_CTRL_FAST = 32'h0000_0003;

  // TCM initialization after reset, one row of every half a cycle
  localparam int unsigned INIT_ROWS = TCM_BANK_BYTES / 32;
  localparam int unsigned ECC_STATUS_INIT_BUSY = 8;

  // test environment
  gsi_model        model;
  gsi_timing_model timing;
  code_image       prog;
  bit              reset_check_first;
  bit              fill_en = 1'b1;
  bit              loader_fill;  // bring_up fills the TCM through the loader, not the backdoor
  bit              scramble_at_reset;  // random data and check bits in the TCM during each reset
  bit              xip_traffic_expected;
  bit              scrub_fast;
  logic [7:0]      loader_shadow[int unsigned];
  int unsigned     seed;
  string           name;

  // clock and reset
  logic            clk;
  logic            rst_n;
  longint unsigned cycle;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  initial rst_n = 1'b0;

  always @(posedge clk) begin
    cycle++;
    if (cycle > CYCLE_LIMIT) tb_fail($sformatf("cycle limit of %0d reached", CYCLE_LIMIT));
  end

  // bundle and execute ports
  logic                    bundle_valid;
  logic                    bundle_ready;
  logic [31:0]             bundle_addr;
  logic [3:0]              bundle_len;
  logic [15:0]             bundle_header;
  logic [3:0][31:0]        bundle_slot;
  logic [3:0]              bundle_slot_valid;
  logic [31:0]             bundle_pred_next;
  logic [2:0]              bundle_fault;
  logic                    exe_valid;
  logic                    exe_redirect;
  logic [31:0]             exe_target;
  logic                    exe_taken;
  logic                    exe_train;
  logic                    exe_again;
  logic                    exe_loop_save;
  logic                    exe_loop_restore;
  loop_stack_t             exe_loop_stack;
  loop_stack_t             loop_stack;
  logic                    wake;

  // loader port
  logic [AXI_SLV_ID_W-1:0] s_awid;
  logic [31:0]             s_awaddr;
  logic [7:0]              s_awlen;
  logic [2:0]              s_awsize;
  logic [1:0]              s_awburst;
  logic                    s_awvalid;
  logic                    s_awready;
  logic [63:0]             s_wdata;
  logic [7:0]              s_wstrb;
  logic                    s_wlast;
  logic                    s_wvalid;
  logic                    s_wready;
  logic [AXI_SLV_ID_W-1:0] s_bid;
  logic [1:0]              s_bresp;
  logic                    s_bvalid;
  logic                    s_bready;
  logic [AXI_SLV_ID_W-1:0] s_arid;
  logic [31:0]             s_araddr;
  logic [7:0]              s_arlen;
  logic [2:0]              s_arsize;
  logic [1:0]              s_arburst;
  logic                    s_arvalid;
  logic                    s_arready;
  logic [AXI_SLV_ID_W-1:0] s_rid;
  logic [63:0]             s_rdata;
  logic [1:0]              s_rresp;
  logic                    s_rlast;
  logic                    s_rvalid;
  logic                    s_rready;

  // external fetch port
  logic [AXI_MST_ID_W-1:0] m_arid;
  logic [31:0]             m_araddr;
  logic [7:0]              m_arlen;
  logic [2:0]              m_arsize;
  logic [1:0]              m_arburst;
  logic [3:0]              m_arcache;
  logic [2:0]              m_arprot;
  logic                    m_arvalid;
  logic                    m_arready;
  logic [AXI_MST_ID_W-1:0] m_rid;
  logic [63:0]             m_rdata;
  logic [1:0]              m_rresp;
  logic                    m_rlast;
  logic                    m_rvalid;
  logic                    m_rready;

  // APB and Q-Channel
  logic                    psel;
  logic                    penable;
  logic                    pwrite;
  logic [11:0]             paddr;
  logic [31:0]             pwdata;
  logic [3:0]              pstrb;
  logic [2:0]              pprot;
  logic [31:0]             prdata;
  logic                    pready;
  logic                    pslverr;
  logic                    irq;
  logic                    qreq_n;
  logic                    qaccept_n;
  logic                    qdeny;
  logic                    qactive;

  // The synthesized netlist has no parameters, and the build list it was synthesized from sets
  // this testbench's parameters to match.
  gsi_ifu #(
`ifndef GSI_NETLIST
    .KEYSTREAM_EN  (KEYSTREAM_EN),
    .DECOMP_EN     (DECOMP_EN),
    .XIP_EN        (XIP_EN),
    .TCM_BANK_BYTES(TCM_BANK_BYTES),
    .TCM_BASE      (TCM_BASE)
`endif
  ) u_dut (
    .i_clk              (clk),
    .i_rst_n            (rst_n),
    .o_bundle_valid     (bundle_valid),
    .i_bundle_ready     (bundle_ready),
    .o_bundle_addr      (bundle_addr),
    .o_bundle_len       (bundle_len),
    .o_bundle_header    (bundle_header),
    .o_bundle_slot      (bundle_slot),
    .o_bundle_slot_valid(bundle_slot_valid),
    .o_bundle_pred_next (bundle_pred_next),
    .o_bundle_fault     (bundle_fault),
    .i_exe_valid        (exe_valid),
    .i_exe_redirect     (exe_redirect),
    .i_exe_target       (exe_target),
    .i_exe_taken        (exe_taken),
    .i_exe_train        (exe_train),
    .i_exe_again        (exe_again),
    .i_exe_loop_save    (exe_loop_save),
    .i_exe_loop_restore (exe_loop_restore),
    .i_exe_loop_stack   (exe_loop_stack),
    .o_loop_stack       (loop_stack),
    .i_wake             (wake),
    .i_s_awid           (s_awid),
    .i_s_awaddr         (s_awaddr),
    .i_s_awlen          (s_awlen),
    .i_s_awsize         (s_awsize),
    .i_s_awburst        (s_awburst),
    .i_s_awvalid        (s_awvalid),
    .o_s_awready        (s_awready),
    .i_s_wdata          (s_wdata),
    .i_s_wstrb          (s_wstrb),
    .i_s_wlast          (s_wlast),
    .i_s_wvalid         (s_wvalid),
    .o_s_wready         (s_wready),
    .o_s_bid            (s_bid),
    .o_s_bresp          (s_bresp),
    .o_s_bvalid         (s_bvalid),
    .i_s_bready         (s_bready),
    .i_s_arid           (s_arid),
    .i_s_araddr         (s_araddr),
    .i_s_arlen          (s_arlen),
    .i_s_arsize         (s_arsize),
    .i_s_arburst        (s_arburst),
    .i_s_arvalid        (s_arvalid),
    .o_s_arready        (s_arready),
    .o_s_rid            (s_rid),
    .o_s_rdata          (s_rdata),
    .o_s_rresp          (s_rresp),
    .o_s_rlast          (s_rlast),
    .o_s_rvalid         (s_rvalid),
    .i_s_rready         (s_rready),
    .o_m_arid           (m_arid),
    .o_m_araddr         (m_araddr),
    .o_m_arlen          (m_arlen),
    .o_m_arsize         (m_arsize),
    .o_m_arburst        (m_arburst),
    .o_m_arcache        (m_arcache),
    .o_m_arprot         (m_arprot),
    .o_m_arvalid        (m_arvalid),
    .i_m_arready        (m_arready),
    .i_m_rid            (m_rid),
    .i_m_rdata          (m_rdata),
    .i_m_rresp          (m_rresp),
    .i_m_rlast          (m_rlast),
    .i_m_rvalid         (m_rvalid),
    .o_m_rready         (m_rready),
    .i_psel             (psel),
    .i_penable          (penable),
    .i_pwrite           (pwrite),
    .i_paddr            (paddr),
    .i_pwdata           (pwdata),
    .i_pstrb            (pstrb),
    .i_pprot            (pprot),
    .o_prdata           (prdata),
    .o_pready           (pready),
    .o_pslverr          (pslverr),
    .o_irq              (irq),
    .i_qreq_n           (qreq_n),
    .o_qaccept_n        (qaccept_n),
    .o_qdeny            (qdeny),
    .o_qactive          (qactive)
  );

  decode_bfm u_core (
    .i_clk              (clk),
    .i_rst_n            (rst_n),
    .i_bundle_valid     (bundle_valid),
    .o_bundle_ready     (bundle_ready),
    .i_bundle_addr      (bundle_addr),
    .i_bundle_len       (bundle_len),
    .i_bundle_header    (bundle_header),
    .i_bundle_slot      (bundle_slot),
    .i_bundle_slot_valid(bundle_slot_valid),
    .i_bundle_pred_next (bundle_pred_next),
    .i_bundle_fault     (bundle_fault),
    .o_exe_valid        (exe_valid),
    .o_exe_redirect     (exe_redirect),
    .o_exe_target       (exe_target),
    .o_exe_taken        (exe_taken),
    .o_exe_train        (exe_train),
    .o_exe_again        (exe_again),
    .o_exe_loop_save    (exe_loop_save),
    .o_exe_loop_restore (exe_loop_restore),
    .o_exe_loop_stack   (exe_loop_stack),
    .i_loop_stack       (loop_stack),
    .o_wake             (wake)
  );

  axi_loader u_loader (
    .i_clk    (clk),
    .i_rst_n  (rst_n),
    .o_awid   (s_awid),
    .o_awaddr (s_awaddr),
    .o_awlen  (s_awlen),
    .o_awsize (s_awsize),
    .o_awburst(s_awburst),
    .o_awvalid(s_awvalid),
    .i_awready(s_awready),
    .o_wdata  (s_wdata),
    .o_wstrb  (s_wstrb),
    .o_wlast  (s_wlast),
    .o_wvalid (s_wvalid),
    .i_wready (s_wready),
    .i_bid    (s_bid),
    .i_bresp  (s_bresp),
    .i_bvalid (s_bvalid),
    .o_bready (s_bready),
    .o_arid   (s_arid),
    .o_araddr (s_araddr),
    .o_arlen  (s_arlen),
    .o_arsize (s_arsize),
    .o_arburst(s_arburst),
    .o_arvalid(s_arvalid),
    .i_arready(s_arready),
    .i_rid    (s_rid),
    .i_rdata  (s_rdata),
    .i_rresp  (s_rresp),
    .i_rlast  (s_rlast),
    .i_rvalid (s_rvalid),
    .o_rready (s_rready)
  );

  axi_mem_slave #(
    .ID_W(AXI_MST_ID_W)
  ) u_xmem (
    .i_clk    (clk),
    .i_rst_n  (rst_n),
    .i_arid   (m_arid),
    .i_araddr (m_araddr),
    .i_arlen  (m_arlen),
    .i_arsize (m_arsize),
    .i_arburst(m_arburst),
    .i_arcache(m_arcache),
    .i_arprot (m_arprot),
    .i_arvalid(m_arvalid),
    .o_arready(m_arready),
    .o_rid    (m_rid),
    .o_rdata  (m_rdata),
    .o_rresp  (m_rresp),
    .o_rlast  (m_rlast),
    .o_rvalid (m_rvalid),
    .i_rready (m_rready)
  );

  apb_master u_apb (
    .i_clk    (clk),
    .i_rst_n  (rst_n),
    .o_psel   (psel),
    .o_penable(penable),
    .o_pwrite (pwrite),
    .o_paddr  (paddr),
    .o_pwdata (pwdata),
    .o_pstrb  (pstrb),
    .o_pprot  (pprot),
    .i_prdata (prdata),
    .i_pready (pready),
    .i_pslverr(pslverr)
  );

  qchannel_ctrl u_q (
    .i_clk      (clk),
    .i_rst_n    (rst_n),
    .o_qreq_n   (qreq_n),
    .i_qaccept_n(qaccept_n),
    .i_qdeny    (qdeny),
    .i_qactive  (qactive)
  );

  // No port takes a transfer while in reset, and the idle values hold. Only the reset test checks
  // valid and ready in the first cycle of a reset, where they are gated by the reset input alone.
  int unsigned reset_cycles;

  always @(posedge clk) begin
    reset_cycles = rst_n ? 0 : reset_cycles + 1;
    if (!rst_n && (reset_check_first || reset_cycles > 1)) begin
      if (bundle_valid !== 1'b0) tb_fail("o_bundle_valid not low in reset");
      if (s_awready !== 1'b0 || s_wready !== 1'b0 || s_arready !== 1'b0) begin
        tb_fail("loader port ready in reset");
      end
      if (s_bvalid !== 1'b0 || s_rvalid !== 1'b0) tb_fail("loader response valid in reset");
      if (m_arvalid !== 1'b0) tb_fail("o_m_arvalid not low in reset");
      if (pready !== 1'b0) tb_fail("o_pready not low in reset");
    end

    // other outputs are idle from the first edge of a reset on
    if (!rst_n && reset_cycles > 1) begin
      if (qaccept_n !== 1'b0 || qdeny !== 1'b0 || qactive !== 1'b0) begin
        tb_fail("Q-Channel outputs not idle in reset");
      end
      if (irq !== 1'b0) tb_fail("o_irq not low in reset");
    end
  end

  // external port idle while the external path is not built
  always @(posedge clk) begin
    if (rst_n && m_arvalid === 1'b1 && !xip_traffic_expected) begin
      tb_fail($sformatf("external read at 0x%08h with no external path", m_araddr));
    end
  end

  // Cycles since the reset ended. At a clock edge it still holds the number of the cycle that
  // ends there, counted from 0 for the first cycle with the reset high.
  longint unsigned release_cycles;

  always @(posedge clk) release_cycles <= rst_n ? release_cycles + 1 : 0;

  // Cycle numbers as the decode model counts them: cycle n ends at the clock edge where the
  // decode model's counter becomes n. cycle_now changes at the falling edge only, so a task that
  // returns from an APB transfer at a rising edge reads the number of its access cycle there.
  longint unsigned cycle_now;
  longint unsigned reset_first_cycle;
  bit              reset_seen_high;

  always @(negedge clk) cycle_now = u_core.cycle + 1;

  always @(posedge clk) begin
    if (!rst_n && reset_seen_high) reset_first_cycle = cycle_now;
    reset_seen_high = rst_n;
  end

  // the loader slave takes no address while the TCM is initialized after a reset
  always @(posedge clk) begin
    if (rst_n && release_cycles < INIT_ROWS
        && ((s_awvalid === 1'b1 && s_awready === 1'b1) || (s_arvalid === 1'b1 && s_arready === 1'b1))) begin
      tb_fail($sformatf("loader address accepted in cycle %0d of the TCM initialization", release_cycles));
    end
  end

  // ECC_STATUS.INIT_BUSY must read 1 in cycles 0 to R-1 after the reset and 0 from cycle R. The
  // poll reads it back to back across that boundary, in cycles R-1 and R+1 or in R-2 and R, by
  // seed and reset count, so that runs cover both cycles next to the boundary. A read returns
  // the value of its setup phase, which for a read started just after a clock edge is the next
  // cycle.
  int unsigned init_polls;

  task automatic wait_init();
    logic [31:0]     status;
    bit              slverr;
    longint unsigned sampled;
    longint unsigned first;
    first = INIT_ROWS - 1 - ((seed + init_polls) % 2);
    init_polls++;
    while (release_cycles + 1 < first) @(posedge clk);
    do begin
      u_apb.read(REG_ECC_STATUS, status, slverr);
      sampled = release_cycles - 1;
      if (slverr) tb_fail("ECC_STATUS read after reset got an error response");
      if (status[ECC_STATUS_INIT_BUSY] !== (sampled < INIT_ROWS)) begin
        tb_fail($sformatf("ECC_STATUS.INIT_BUSY %b in cycle %0d after reset, the initialization takes %0d cycles",
                          status[ECC_STATUS_INIT_BUSY], sampled, INIT_ROWS));
      end
    end while (status[ECC_STATUS_INIT_BUSY] === 1'b1);
  endtask

  task automatic reset_dut(input int unsigned cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    if (scramble_at_reset) bd_tcm_scramble();
    rst_n <= 1'b1;
    @(posedge clk);
    if (model != null) begin
      model.ecc_reset();
      model.swap_reset(reset_first_cycle);
    end
    wait_init();
  endtask

  function automatic void new_model();
    model = new(KEYSTREAM_EN, DECOMP_EN, XIP_EN, TCM_BANK_BYTES, TCM_BASE);
    timing = new(model);
    u_core.model = model;
    u_core.timing = timing;
  endfunction

  function automatic gen_cfg default_cfg();
    /* verilator no_inline_task */
    gen_cfg cfg;
    cfg = new();
    cfg.decomp_en = DECOMP_EN;
    return cfg;
  endfunction

  // loader writes of a byte range, in bursts of up to 16 beats within 4 KiB pages
  task automatic loader_write_bytes(input int unsigned first, input int unsigned last,
                                    input logic [7:0] bytes[int unsigned], input bit to_model);
    int unsigned addr;
    int unsigned beats;
    logic [63:0] data[$];
    logic [7:0]  strb[$];
    bit   [63:0] model_data[$];
    bit   [7:0]  model_strb[$];
    logic [63:0] word;
    logic [7:0]  mask;
    logic [1:0]  resp;
    bit   [1:0]  expected;
    addr = first & ~32'd7;
    while (addr <= last) begin
      beats = ((32'h1000 - (addr & 32'hFFF)) >> 3);
      if (beats > 16) beats = 16;
      if (addr + 8 * beats > last + 1) beats = ((last + 1 - addr) + 7) >> 3;
      data.delete();
      strb.delete();
      model_data.delete();
      model_strb.delete();
      for (int n = 0; n < int'(beats); n++) begin
        word = '0;
        mask = '0;
        for (int b = 0; b < 8; b++) begin
          if (bytes.exists(addr + 8 * n + b)) begin
            word[8*b +: 8] = bytes[addr + 8 * n + b];
            mask[b] = 1'b1;
            loader_shadow[addr + 8 * n + b] = bytes[addr + 8 * n + b];
          end
        end
        data.push_back(word);
        strb.push_back(mask);
        model_data.push_back(word);
        model_strb.push_back(mask);
      end
      expected = to_model ? model.loader_write_burst(addr, 1'b0, model_data, model_strb) : 2'b00;
      u_loader.write_burst(addr, 1'b0, data, strb, resp);
      if (resp != 2'b00 || expected != 2'b00) begin
        tb_fail($sformatf("loader write at 0x%08h got response %0d, the model gives %0d", addr, resp, expected));
      end
      addr += 8 * beats;
    end
  endtask

  // The program goes in with zero padding around it. Wrong-path fetch can run up to 16 bundles past
  // the end before the redirect, and it must read the same bytes in the TCM as in the model.
  task automatic load_program(input code_image p);
    logic [7:0]  bytes[int unsigned];
    int unsigned first;
    int unsigned last;
    first = (p.base & ~32'h1F) - 32;
    if (p.base < TCM_BASE + 32) first = TCM_BASE;
    last = ((p.limit + 32'h1F) & ~32'h1F) + 511;
    if (last >= TCM_BASE + TCM_BYTES) last = TCM_BASE + TCM_BYTES - 1;
    for (int unsigned a = first; a <= last; a++) bytes[a] = p.image.exists(a) ? p.image[a] : 8'h00;
    loader_write_bytes(first, last, bytes, 1'b1);
  endtask

  // Random bytes in every TCM location, the same in the model, so wrong-path fetch anywhere reads
  // defined data and the timing model sees what the design sees.
  task automatic fill_tcm();
    logic [63:0] data[$];
    logic [7:0]  strb[$];
    logic [1:0]  resp;
    logic [63:0] word;
    for (int unsigned addr = TCM_BASE; addr < TCM_BASE + TCM_BYTES; addr += 128) begin
      data.delete();
      strb.delete();
      for (int n = 0; n < 16; n++) begin
        word = {rng32(), rng32()};
        data.push_back(word);
        strb.push_back(8'hFF);
        for (int b = 0; b < 8; b++) model.write_byte(addr + 8 * n + b, word[8*b +: 8]);
      end
      u_loader.write_burst(addr, 1'b0, data, strb, resp);
      if (resp != 2'b00) tb_fail($sformatf("loader fill at 0x%08h got response %0d", addr, resp));
    end
  endtask

  // The same random words as fill_tcm, put into the RAM models directly, which saves 16,384
  // loader beats a bring-up. The gate-level run and tests that set loader_fill use the loader.
  task automatic fill_tcm_random();
`ifdef GSI_NETLIST
    fill_tcm();
`else
    if (loader_fill) fill_tcm();
    else bd_tcm_fill_random();
`endif
  endtask

  // With dict_alt_fill set the alternate bank gets random words too, so a swap in the test brings
  // in known words.
  bit dict_alt_fill;

  task automatic write_dictionary(input code_image p);
    logic [31:0] word;
    for (int i = 0; i < int'(DICT_ENTRIES); i++) begin
      model.write_dict(i, p.dict[i]);
      if (DECOMP_EN) u_apb.write_expect(REG_DICT + 12'(4 * i), p.dict[i], 1'b0);
    end
    for (int i = 0; i < int'(DICT_ENTRIES) && dict_alt_fill && DECOMP_EN; i++) begin
      word = rng32();
      model.write_dict_alt(i, word);
      u_apb.write_expect(REG_DICT_ALT + 12'(4 * i), word, 1'b0);
    end
  endtask

  task automatic write_region(input int n, input int unsigned first_addr, input int unsigned last_addr,
                              input bit enable, input bit static_mode, input bit expect_error = 1'b0);
    logic [11:0] offset;
    offset = REG_REGION + 12'(16 * n);
    u_apb.write_expect(offset, first_addr & 32'hFFFF_F000, expect_error);
    u_apb.write_expect(offset + 12'h4, last_addr & 32'hFFFF_F000, expect_error);
    u_apb.write_expect(offset + 12'h8, {30'd0, static_mode, enable}, expect_error);
    u_apb.write_expect(offset + 12'hC, 32'd0, expect_error);
    if (!expect_error) model.set_region(n, first_addr[31:12], last_addr[31:12], enable, static_mode, 1'b0, 1'b0, 32'd0);
  endtask

  task automatic set_static_all(input bit value);
    u_apb.write_expect(REG_CTRL, {29'd0, 1'b1, 1'b1, value}, 1'b0);
    model.set_static_all(value);
  endtask

  // ECC_CTRL and ECC_INJECT written, and the model told. INIT zeroes the model's TCM at once,
  // so the test waits for INIT_BUSY before it fetches or loads.
  task automatic ecc_write_ctrl(input logic [31:0] value);
    u_apb.write_expect(REG_ECC_CTRL, value, 1'b0);
    model.ecc_check_en = value[0];
    if (value[2]) model.init_tcm();
  endtask

  task automatic ecc_write_inject(input logic [15:0] mask);
    u_apb.write_expect(REG_ECC_INJECT, {16'd0, mask}, 1'b0);
    model.set_inject(mask);
  endtask

  task automatic check_apb(input string where);
    if (u_apb.errors != 0) tb_fail($sformatf("%0d APB mismatches (%s)", u_apb.errors, where));
  endtask

  // Set while background dictionary traffic has an APB transfer under way. It starts transfers only
  // while the core is active, so a bring-up waits for the last one before it resets. The core can
  // still take a bundle in those cycles, after the test cleared its counts, so they are cleared
  // again.
  bit dict_traffic_busy;

  // reset, load, configure while stopped and held, leave the stopped state, boot
  task automatic bring_up(input code_image p, input bit static_all = 1'b0, input bit boot = 1'b1);
    bit done;
    u_core.active = 1'b0;
    if (dict_traffic_busy) begin
      while (dict_traffic_busy) @(posedge clk);
      u_core.clear_counts();
      u_core.clear_logs();
    end
    u_core.watchdog_en = 1'b0;
    u_q.set_request(1'b0);
    reset_dut(8);
    new_model();
    u_core.prog = p;
    u_core.fault_target = p.entry;
    if (fill_en) fill_tcm_random();
    load_program(p);
    write_dictionary(p);
    set_static_all(static_all);
    if (scrub_fast) u_apb.write_expect(REG_ECC_CTRL, ECC_CTRL_FAST, 1'b0);
    check_apb("configuration");
    u_q.exit(done);
    if (!done) tb_fail("Q-Channel exit not acknowledged");
    if (boot) boot_at(p.entry);
  endtask

  task automatic boot_at(input int unsigned target);
    u_core.active = 1'b1;
    u_core.last_delivery = u_core.cycle;
    u_core.redirect(target);
    u_core.watchdog_en = 1'b1;
  endtask

  task automatic stop_core();
    u_core.watchdog_en = 1'b0;
    u_core.active = 1'b0;
  endtask

  // sequential pairs in the delivery log and the cycles they took
  function automatic void sequential_rate(input int first, input int last, output int pairs,
                                          output longint unsigned cycles, output int unsigned worst);
    int unsigned addr;
    int unsigned next;
    longint unsigned gap;
    pairs = 0;
    cycles = 0;
    worst = 0;
    for (int i = first; i < last && i + 1 < u_core.deliver_log.size(); i++) begin
      addr = u_core.deliver_log[i].addr;
      if (!prog.at.exists(addr)) continue;
      if (prog.at[addr].ctrl != CTRL_NONE || prog.at[addr].wait_kind != WAIT_NONE) continue;
      next = addr + 2 * prog.at[addr].len();
      if (u_core.deliver_log[i+1].addr != next) continue;
      gap = u_core.deliver_log[i+1].cycle - u_core.deliver_log[i].cycle;
      pairs++;
      cycles += gap;
      if (32'(gap) > worst) worst = 32'(gap);
    end
  endfunction

  function automatic string ratio(int bundles, longint unsigned cycles);
    /* verilator no_inline_task */
    if (cycles == 0) return "0";
    return $sformatf("%0.4f", real'(bundles) / real'(cycles));
  endfunction

  `include "ram_backdoor.svh"
  `include "xip_tests.svh"
  `include "loop_tests.svh"
  `include "reg_tests.svh"
  `include "top_tests.svh"
  `include "cover_tests.svh"
  `include "stop_tests.svh"
  `include "wake_tests.svh"
  `include "key_tests.svh"
  `include "btb_tests.svh"
  `include "backdoor_tests.svh"
  `include "scrub_tests.svh"
  `include "ecc_tests.svh"
  `include "dict_tests.svh"

  initial begin
    if (!$value$plusargs("TEST=%s", name) && !$value$plusargs("test=%s", name)) name = "smoke";
    if (!$value$plusargs("SEED=%d", seed) && !$value$plusargs("seed=%d", seed)) seed = $urandom();
    test_name = name;
    rng_seed(seed);
    $display("TESTBENCH test %s seed %0d build KEYSTREAM_EN=%0d DECOMP_EN=%0d XIP_EN=%0d TCM_BANK_BYTES=%0d",
             name, seed, KEYSTREAM_EN, DECOMP_EN, XIP_EN, TCM_BANK_BYTES);
    run_test(name);
    check_apb("end of test");
    if (u_loader.errors != 0) tb_fail($sformatf("%0d loader protocol errors", u_loader.errors));
    if (u_xmem.protocol_errors != 0) tb_fail("external read protocol errors");
    $display("TEST %s PASSED", name);
    $finish;
  end

endmodule
