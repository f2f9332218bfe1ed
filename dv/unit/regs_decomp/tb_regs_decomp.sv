// Unit testbench of the register block and the decompressor

module tb_regs_decomp;
  import gsi_pkg::*;
  import gsi_ecc_pkg::*;

  // The four shipped builds side by side. The TCM-only one takes the small TCM banks.
  localparam int BUILDS = 4;
  localparam bit KEYSTREAM[BUILDS] = '{1'b1, 1'b0, 1'b1, 1'b0};
  localparam bit DECOMP[BUILDS] = '{1'b1, 1'b1, 1'b0, 1'b1};
  localparam bit XIP[BUILDS] = '{1'b1, 1'b1, 1'b1, 1'b0};
  localparam int BANK_BYTES[BUILDS] = '{65536, 65536, 65536, 8192};
  localparam logic [31:0] BUILD_VALUE[BUILDS] = '{
      32'h0040_0007,
      32'h0040_0006,
      32'h0040_0005,
      32'h0008_0002
  };

  localparam int HALF_PERIOD = 5;
  localparam int WATCHDOG_CYCLES = 300000;
  localparam int RANDOM_ACCESSES = 4000;
  localparam int STREAM_CYCLES = 6000;

  localparam logic [31:0] ID_VALUE = 32'h4753_4901;
  localparam logic [2:0] CTRL_RESET = 3'b110;

  // offsets
  localparam logic [APB_ADDR_W-1:0] ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] BUILD = 12'h004;
  localparam logic [APB_ADDR_W-1:0] CTRL = 12'h008;
  localparam logic [APB_ADDR_W-1:0] STATUS = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] FAULT_ADDR = 12'h010;
  localparam logic [APB_ADDR_W-1:0] FAULT_INFO = 12'h014;
  localparam logic [APB_ADDR_W-1:0] CACHE_LOCK = 12'h060;
  localparam logic [APB_ADDR_W-1:0] CACHE_INV = 12'h064;
  localparam logic [APB_ADDR_W-1:0] CACHE_STATUS = 12'h068;
  localparam logic [APB_ADDR_W-1:0] KEY_STATUS = 12'h070;
  localparam logic [APB_ADDR_W-1:0] KEY_ZEROIZE = 12'h074;
  localparam logic [APB_ADDR_W-1:0] KEY_SIZE = 12'h078;
  localparam logic [APB_ADDR_W-1:0] KEY0_W0 = 12'h080;
  localparam logic [APB_ADDR_W-1:0] KEY1_W0 = 12'h090;
  localparam logic [APB_ADDR_W-1:0] ECC_CTRL = 12'h0B0;
  localparam logic [APB_ADDR_W-1:0] ECC_STATUS = 12'h0B4;
  localparam logic [APB_ADDR_W-1:0] ECC_CE_COUNT = 12'h0B8;
  localparam logic [APB_ADDR_W-1:0] ECC_UE_ADDR = 12'h0BC;
  localparam logic [APB_ADDR_W-1:0] ECC_INJECT = 12'h0C0;
  localparam logic [APB_ADDR_W-1:0] IRQ_ENABLE = 12'h0C4;
  localparam logic [APB_ADDR_W-1:0] DICT_CTRL = 12'h0C8;
  localparam logic [APB_ADDR_W-1:0] DICT_STATUS = 12'h0CC;
  localparam logic [31:0] ECC_CTRL_RESET = 32'h0000_0903;
  localparam logic [31:0] ECC_CTRL_FIELDS = 32'h0000_0F03;

  // what happens in the access phase of a transfer besides the transfer itself
  localparam int EVENT_NONE = 0;
  localparam int EVENT_FAULT = 1;
  localparam int EVENT_LOCK = 2;
  localparam int EVENT_CFG_OFF = 3;
  localparam int EVENT_KEY_START = 4;
  localparam int EVENT_ECC = 5;

  // clock, reset and watchdog
  logic clk;
  logic rst_n;
  int   cycle;
  int   errors;

  initial begin
    clk = 1'b0;
    forever #HALF_PERIOD clk = ~clk;
  end

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: no end after %0d cycles", cycle);
    end
  end

  // APB and status inputs
  logic                         psel;
  logic                         penable;
  logic                         pwrite;
  logic        [APB_ADDR_W-1:0] paddr;
  logic        [          31:0] pwdata;
  logic        [           3:0] pstrb;
  logic        [           2:0] pprot;
  logic                         cfg_write_ok;
  logic                         held;
  logic                         parked;
  logic                         qstopped;
  logic                         inv_busy;
  logic        [ KEY_SLOTS-1:0] key_started;
  logic        [ KEY_SLOTS-1:0] key_loaded;
  logic        [ KEY_SLOTS-1:0] key_zeroized;
  logic                         fault_valid;
  pc_t                          fault_pc;
  fault_e                       fault_code;

  // ECC inputs, one event a source and cycle
  logic                         init_busy;
  logic                         inject_taken;
  ecc_event_t                   fetch_event;
  ecc_event_t                   tcm_write_event;
  ecc_event_t                   tcm_read_event;
  ecc_event_t                   scrub_event;
  logic                         pass_done;

  // The swap tests are in their own testbench. Here the redirect only clears a pending swap.
  logic                         exe_redirect;

  // per build outputs
  logic        [          31:0] prdata         [BUILDS];
  logic                         pready         [BUILDS];
  logic                         pslverr        [BUILDS];
  region_cfg_t [   REGIONS-1:0] region_cfg     [BUILDS];
  logic                         static_all     [BUILDS];
  logic                         prefetch_en    [BUILDS];
  logic                         lbuf_en        [BUILDS];
  logic                         cfg_write      [BUILDS];
  logic                         dict_we        [BUILDS];
  logic                         dict_alt       [BUILDS];
  logic                         dict_swap      [BUILDS];
  logic        [DICT_IDX_W-1:0] dict_addr      [BUILDS];
  logic        [          31:0] dict_wdata     [BUILDS];
  logic        [          31:0] dict_rdata     [BUILDS];
  logic        [   IC_WAYS-1:0] cache_lock     [BUILDS];
  logic                         cache_inv_valid[BUILDS];
  cache_inv_t                   cache_inv      [BUILDS];
  logic                         key_write_valid[BUILDS];
  key_write_t                   key_write      [BUILDS];
  logic        [ KEY_SLOTS-1:0] zeroize        [BUILDS];
  logic        [ KEY_SLOTS-1:0] key_size       [BUILDS];
  logic                         ecc_check      [BUILDS];
  logic                         scrub_en       [BUILDS];
  logic        [           3:0] scrub_interval [BUILDS];
  logic                         init_start     [BUILDS];
  logic                         inject_valid   [BUILDS];
  ecc_row_check_t               inject_mask    [BUILDS];
  logic                         irq            [BUILDS];

  // bundle stream
  logic                         flush;
  logic                         raw_valid;
  raw_bundle_t                  raw            [BUILDS];
  logic                         raw_ready      [BUILDS];
  logic                         out_valid      [BUILDS];
  bundle_t                      out_bundle     [BUILDS];
  logic                         ready;
  logic                         hold;
  logic                         load           [BUILDS];
  bundle_t                      load_bundle    [BUILDS];

  for (genvar b = 0; b < BUILDS; b++) begin : g_build
    gsi_regs #(
        .KEYSTREAM_EN  (KEYSTREAM[b]),
        .DECOMP_EN     (DECOMP[b]),
        .XIP_EN        (XIP[b]),
        .TCM_BANK_BYTES(BANK_BYTES[b])
    ) u_regs (
        .i_clk            (clk),
        .i_rst_n          (rst_n),
        .i_psel           (psel),
        .i_penable        (penable),
        .i_pwrite         (pwrite),
        .i_paddr          (paddr),
        .i_pwdata         (pwdata),
        .i_pstrb          (pstrb),
        .i_pprot          (pprot),
        .o_prdata         (prdata[b]),
        .o_pready         (pready[b]),
        .o_pslverr        (pslverr[b]),
        .o_region_cfg     (region_cfg[b]),
        .o_static_all     (static_all[b]),
        .o_prefetch_en    (prefetch_en[b]),
        .o_lbuf_en        (lbuf_en[b]),
        .o_cfg_write      (cfg_write[b]),
        .o_dict_we        (dict_we[b]),
        .o_dict_alt       (dict_alt[b]),
        .o_dict_addr      (dict_addr[b]),
        .o_dict_wdata     (dict_wdata[b]),
        .i_dict_rdata     (dict_rdata[b]),
        .o_dict_swap      (dict_swap[b]),
        .i_exe_redirect   (exe_redirect),
        .o_cache_lock     (cache_lock[b]),
        .o_cache_inv_valid(cache_inv_valid[b]),
        .o_cache_inv      (cache_inv[b]),
        .i_inv_busy       (inv_busy),
        .o_key_write_valid(key_write_valid[b]),
        .o_key_write      (key_write[b]),
        .o_zeroize        (zeroize[b]),
        .o_key_size       (key_size[b]),
        .i_key_started    (key_started),
        .i_key_loaded     (key_loaded),
        .i_key_zeroized   (key_zeroized),
        .i_cfg_write_ok   (cfg_write_ok),
        .i_held           (held),
        .i_parked         (parked),
        .i_qstopped       (qstopped),
        .i_fault_valid    (fault_valid),
        .i_fault_pc       (fault_pc),
        .i_fault_code     (fault_code),
        .o_ecc_check      (ecc_check[b]),
        .o_scrub_en       (scrub_en[b]),
        .o_scrub_interval (scrub_interval[b]),
        .o_init_start     (init_start[b]),
        .i_init_busy      (init_busy),
        .o_inject_valid   (inject_valid[b]),
        .o_inject_mask    (inject_mask[b]),
        .i_inject_taken   (inject_taken),
        .i_fetch_event    (fetch_event),
        .i_tcm_write_event(tcm_write_event),
        .i_tcm_read_event (tcm_read_event),
        .i_scrub_event    (scrub_event),
        .i_scrub_pass_done(pass_done),
        .o_irq            (irq[b])
    );

    gsi_decomp #(
        .DECOMP_EN(DECOMP[b])
    ) u_decomp (
        .i_clk        (clk),
        .i_rst_n      (rst_n),
        .i_flush      (flush),
        .i_raw_valid  (raw_valid),
        .i_raw        (raw[b]),
        .o_raw_ready  (raw_ready[b]),
        .o_valid      (out_valid[b]),
        .o_bundle     (out_bundle[b]),
        .i_ready      (ready),
        .i_hold       (hold),
        .o_load       (load[b]),
        .o_load_bundle(load_bundle[b]),
        .i_dict_we    (dict_we[b]),
        .i_dict_alt   (dict_alt[b]),
        .i_dict_addr  (dict_addr[b]),
        .i_dict_wdata (dict_wdata[b]),
        .o_dict_rdata (dict_rdata[b]),
        .i_dict_swap  (dict_swap[b])
    );
  end

  // register model, written from the register map

  typedef enum {
    KIND_NONE,
    KIND_READ_ONLY,
    KIND_READ_WRITE,
    KIND_WRITE_ONLY,
    KIND_REGION,
    KIND_DICT,
    KIND_DICT_ALT,
    KIND_DICT_CTRL,
    KIND_KEY_WORD,
    KIND_KEY_SIZE
  } kind_e;

  // strobes that one accepted write gives
  typedef struct packed {
    bit                   cfg_write;
    bit                   dict_we;
    bit                   dict_alt;
    bit                   cache_inv_valid;
    cache_inv_t           cache_inv;
    bit                   key_write_valid;
    key_write_t           key_write;
    logic [KEY_SLOTS-1:0] zeroize;
    bit                   init_start;
  } strobes_t;

  // ECC inputs of one cycle
  typedef struct {
    ecc_event_t source[4];  // fetch, loader write, loader read, scrub
    bit         pass_done;
    bit         inject_taken;
    bit         fault;
    fault_e     fault_code;
    pc_t        fault_pc;
  } ecc_stim_t;

  logic        [        2:0] m_ctrl;
  logic        [KEY_SLOTS-1:0] m_key_size;
  region_cfg_t [REGIONS-1:0] m_region;
  logic        [IC_WAYS-1:0] m_cache_lock  [      BUILDS];
  logic                      m_fault_valid;
  pc_t                       m_fault_pc;
  fault_e                    m_fault_code;
  logic        [       31:0] m_dict        [DICT_ENTRIES];
  bit                        m_dict_known  [DICT_ENTRIES];
  logic        [       31:0] m_dict_alt    [DICT_ENTRIES];
  bit                        m_dict_alt_known[DICT_ENTRIES];
  bit                        m_pending;
  logic        [       31:0] m_ecc_ctrl;
  logic        [        4:0] m_ecc_flags;
  logic        [       15:0] m_passes;
  longint unsigned           m_ce_count;
  logic        [       31:0] m_ue_addr;
  logic        [       15:0] m_inject;
  logic        [        4:0] m_irq_enable;
  ecc_stim_t                 ecc_planned;
  int                        ue_loads;

  // side effects seen, for the end-of-test check
  int                        strobe_count  [string];

  function automatic void model_reset();
    m_ctrl        = CTRL_RESET;
    m_key_size    = '0;
    m_region      = '0;
    m_fault_valid = 1'b0;
    m_fault_pc    = '0;
    m_fault_code  = FAULT_NONE;
    for (int b = 0; b < BUILDS; b++) m_cache_lock[b] = '0;
    // The dictionary keeps no defined value across a reset.
    for (int i = 0; i < DICT_ENTRIES; i++) m_dict_known[i] = 1'b0;
    for (int i = 0; i < DICT_ENTRIES; i++) m_dict_alt_known[i] = 1'b0;
    m_pending = 1'b0;
    m_ecc_ctrl   = ECC_CTRL_RESET;
    m_ecc_flags  = '0;
    m_passes     = '0;
    m_ce_count   = 0;
    m_ue_addr    = '0;
    m_inject     = '0;
    m_irq_enable = '0;
  endfunction

  function automatic bit is_region(logic [APB_ADDR_W-1:0] addr);
    /* verilator no_inline_task */
    return (addr >= 12'h020) && (addr <= 12'h05F);
  endfunction

  function automatic bit is_dict(logic [APB_ADDR_W-1:0] addr);
    /* verilator no_inline_task */
    return (addr >= 12'h400) && (addr <= 12'h7FF);
  endfunction

  function automatic bit is_dict_alt(logic [APB_ADDR_W-1:0] addr);
    /* verilator no_inline_task */
    return (addr >= 12'h800) && (addr <= 12'hBFF);
  endfunction

  function automatic kind_e offset_kind(logic [APB_ADDR_W-1:0] addr);
    /* verilator no_inline_task */
    if (addr[1:0] != 2'b00) return KIND_NONE;
    if (is_dict(addr)) return KIND_DICT;
    if (is_dict_alt(addr)) return KIND_DICT_ALT;
    if (addr == DICT_CTRL) return KIND_DICT_CTRL;
    if (is_region(addr)) return KIND_REGION;
    case (addr)
      12'h000, 12'h004, 12'h00C, 12'h010, 12'h068, 12'h070, 12'h0BC, 12'h0CC: return KIND_READ_ONLY;
      12'h008, 12'h014, 12'h060, 12'h0B0, 12'h0B4, 12'h0B8, 12'h0C0, 12'h0C4: return KIND_READ_WRITE;
      12'h064, 12'h074: return KIND_WRITE_ONLY;
      12'h078: return KIND_KEY_SIZE;
      12'h080, 12'h084, 12'h088, 12'h08C, 12'h090, 12'h094, 12'h098, 12'h09C: return KIND_KEY_WORD;
      default: return KIND_NONE;
    endcase
  endfunction

  // a mapped register of a unit that the build removes
  function automatic bit is_removed(int build, logic [APB_ADDR_W-1:0] addr);
    /* verilator no_inline_task */
    if (offset_kind(addr) == KIND_NONE) return 1'b0;
    if (is_dict(addr) || is_dict_alt(addr) || addr == DICT_CTRL || addr == DICT_STATUS) return !DECOMP[build];
    if (addr >= 12'h060 && addr <= 12'h068) return !XIP[build];
    if (addr >= 12'h070 && addr <= 12'h09C) return !KEYSTREAM[build];
    return 1'b0;
  endfunction

  // expected read: data, error, and whether the data is defined
  function automatic void model_read(input int build, input logic [APB_ADDR_W-1:0] addr,
                                     output logic [31:0] data, output bit error,
                                     output bit defined);
    int n;
    kind_e kind;
    data    = '0;
    error   = 1'b0;
    defined = 1'b1;
    kind    = offset_kind(addr);
    if (kind == KIND_NONE) begin
      error = 1'b1;
    end else if (is_removed(build, addr) || kind == KIND_WRITE_ONLY || kind == KIND_KEY_WORD
                 || kind == KIND_DICT_CTRL) begin
      data = '0;
    end else if (kind == KIND_DICT) begin
      data    = m_dict[addr[9:2]];
      defined = m_dict_known[addr[9:2]];
    end else if (kind == KIND_DICT_ALT) begin
      data    = m_dict_alt[addr[9:2]];
      defined = m_dict_alt_known[addr[9:2]];
    end else if (kind == KIND_REGION) begin
      n = (int'(addr) - 'h20) / 'h10;
      case (addr[3:2])
        2'd0: data = {m_region[n].base, 12'h000};
        2'd1: data = {m_region[n].limit, 12'h000};
        2'd2:
        data = {
          28'h0,
          m_region[n].key_slot,
          m_region[n].encrypted,
          m_region[n].static_mode,
          m_region[n].enable
        };
        default: data = m_region[n].nonce;
      endcase
    end else begin
      case (addr)
        12'h000: data = ID_VALUE;
        12'h004: data = BUILD_VALUE[build];
        12'h008: data = {29'h0, m_ctrl};
        12'h00C: data = {29'h0, parked, qstopped, held};
        12'h010: data = {m_fault_pc, 1'b0};
        12'h014: data = {m_fault_valid, 28'h0, m_fault_code};
        12'h060: data = {30'h0, m_cache_lock[build]};
        12'h068: data = {31'h0, inv_busy};
        12'h070: data = {26'h0, key_zeroized, 2'b00, key_loaded};
        12'h078: data = {30'h0, m_key_size};
        12'h0B0: data = m_ecc_ctrl;
        12'h0B4: data = {m_passes, 7'h0, init_busy, 3'h0, m_ecc_flags};
        12'h0B8: data = 32'(m_ce_count);
        12'h0BC: data = m_ue_addr;
        12'h0C0: data = {16'h0, m_inject};
        12'h0C4: data = {27'h0, m_irq_enable};
        12'h0CC: data = {31'h0, m_pending};
        default: error = 1'b1;
      endcase
    end
  endfunction

  // The access rules hold for a removed unit's registers too, but the write permissions do not,
  // because a removed unit has no state that could refuse a write.
  function automatic bit model_write_error(input int build, input logic [APB_ADDR_W-1:0] addr,
                                           input logic [31:0] data, input logic [3:0] strb);
    bit removed;
    bit size_locked;
    removed = is_removed(build, addr);
    size_locked = 1'b0;
    for (int n = 0; n < KEY_SLOTS; n++) begin
      if (data[n] != m_key_size[n] && (key_started[n] || key_zeroized[n])) size_locked = 1'b1;
    end
    case (offset_kind(
        addr
    ))
      KIND_NONE, KIND_READ_ONLY: return 1'b1;
      KIND_REGION: return (strb != 4'hF) || !cfg_write_ok;
      KIND_DICT: return (strb != 4'hF) || (!removed && (!cfg_write_ok || m_pending));
      KIND_DICT_ALT: return (strb != 4'hF) || (!removed && m_pending);
      KIND_DICT_CTRL: return (strb != 4'hF) || (!removed && data[0] && m_pending);
      KIND_KEY_WORD:
      return (strb != 4'hF) || (!removed && (key_loaded[addr[4]] || key_zeroized[addr[4]]
                                             || (addr[3:2] == 2'd3 && !m_key_size[addr[4]])));
      KIND_KEY_SIZE: return (strb != 4'hF) || (!removed && size_locked);
      default: return strb != 4'hF;
    endcase
  endfunction

  function automatic strobes_t model_strobes(input int build, input bit write,
                                             input logic [APB_ADDR_W-1:0] addr,
                                             input logic [31:0] data, input logic [3:0] strb);
    strobes_t s;
    kind_e kind;
    s = '{default: '0};
    kind = offset_kind(addr);
    if (!write || is_removed(build, addr) || model_write_error(build, addr, data, strb)) return s;
    case (kind)
      KIND_REGION: s.cfg_write = 1'b1;
      KIND_DICT: begin
        s.cfg_write = 1'b1;
        s.dict_we   = 1'b1;
      end
      KIND_DICT_ALT: begin
        s.dict_we  = 1'b1;
        s.dict_alt = 1'b1;
      end
      KIND_KEY_WORD: begin
        s.key_write_valid = 1'b1;
        s.key_write.slot  = addr[4];
        s.key_write.word  = addr[3:2];
        s.key_write.data  = data;
      end
      default: begin
        if (addr == CACHE_INV && data[1:0] != 2'b00) begin
          s.cache_inv_valid = 1'b1;
          s.cache_inv = '{inv_line: data[0], inv_all: data[1], line: data[31:5]};
        end
        if (addr == KEY_ZEROIZE) s.zeroize = data[1:0] & ~key_zeroized;
        if (addr == ECC_CTRL) s.init_start = data[2];
      end
    endcase
    return s;
  endfunction

  // applies an accepted write to the model, build by build
  function automatic void model_apply(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] data,
                                      input logic [3:0] strb);
    int n;
    for (int b = 0; b < BUILDS; b++) begin
      kind_e kind;
      kind = offset_kind(addr);
      if (is_removed(b, addr) || model_write_error(b, addr, data, strb)) continue;
      if (kind == KIND_DICT) begin
        m_dict[addr[9:2]]       = data;
        m_dict_known[addr[9:2]] = 1'b1;
      end else if (kind == KIND_DICT_ALT) begin
        m_dict_alt[addr[9:2]]       = data;
        m_dict_alt_known[addr[9:2]] = 1'b1;
      end else if (kind == KIND_DICT_CTRL) begin
        if (data[0]) m_pending = 1'b1;
      end else if (kind == KIND_REGION) begin
        n = (int'(addr) - 'h20) / 'h10;
        case (addr[3:2])
          2'd0:    m_region[n].base = data[31:12];
          2'd1:    m_region[n].limit = data[31:12];
          2'd2: begin
            m_region[n].enable      = data[0];
            m_region[n].static_mode = data[1];
            m_region[n].encrypted   = data[2];
            m_region[n].key_slot    = data[3];
          end
          default: m_region[n].nonce = data;
        endcase
      end else if (addr == CTRL) begin
        m_ctrl = data[2:0];
      end else if (addr == FAULT_INFO && data[31]) begin
        m_fault_valid = 1'b0;
      end else if (addr == CACHE_LOCK) begin
        m_cache_lock[b] = data[1:0];
      end else if (addr == KEY_SIZE) begin
        m_key_size = data[KEY_SLOTS-1:0];
      end else if (addr == ECC_CTRL) begin
        m_ecc_ctrl = data & ECC_CTRL_FIELDS;
      end else if (addr == ECC_STATUS) begin
        m_ecc_flags &= ~data[4:0];
      end else if (addr == ECC_CE_COUNT) begin
        m_ce_count = 0;
      end else if (addr == ECC_INJECT) begin
        m_inject = data[15:0];
      end else if (addr == IRQ_ENABLE) begin
        m_irq_enable = data[4:0];
      end
    end
  endfunction

  // The array of a bundle delivered with fault 6 follows from its address.
  function automatic bit in_tcm(int build, pc_t pc);
    return ({pc, 1'b0} < 2 * BANK_BYTES[build]);
  endfunction

  // A fault address in the TCM of every build, or outside it in every build, so that one model
  // of the ECC registers serves all four.
  function automatic pc_t random_fault_pc();
    logic [31:0] addr;
    addr = $urandom;
    if ($urandom_range(0, 1) == 0) addr[31:14] = '0;
    else addr[31] = 1'b1;
    return pc_t'(addr >> 1);
  endfunction

  // The TCM takes the mask before a write in the same cycle replaces it.
  function automatic void model_inject_taken(ecc_stim_t stim);
    if (stim.inject_taken) m_inject = '0;
  endfunction

  // ECC events of one cycle, after that cycle's write. The address of an uncorrectable error is
  // taken in the order: delivered ECC fault, fetch, loader write, loader read, scrub, and only
  // while both UE bits are clear after the write.
  function automatic void model_ecc_events(ecc_stim_t stim);
    ecc_event_t ordered[5];
    bit         record;
    logic [4:0] set;
    record = !m_ecc_flags[1] && !m_ecc_flags[3];
    set = '0;
    for (int b = 1; b < BUILDS; b++) begin
      if (stim.fault && in_tcm(b, stim.fault_pc) != in_tcm(0, stim.fault_pc)) begin
        $fatal(1, "fault address %h is in the TCM of only some builds", {stim.fault_pc, 1'b0});
      end
    end
    ordered[0] = '{ce: '0, ue: stim.fault && (stim.fault_code == FAULT_ECC),
                   cache: !in_tcm(0, stim.fault_pc), scrub: 1'b0, word: stim.fault_pc[30:2]};
    for (int i = 0; i < 4; i++) ordered[i+1] = stim.source[i];
    foreach (ordered[i]) begin
      m_ce_count += ordered[i].ce;
      if (ordered[i].ce != '0) set[ordered[i].cache ? 2 : 0] = 1'b1;
      if (ordered[i].ue) begin
        set[ordered[i].cache ? 3 : 1] = 1'b1;
        if (record) begin
          m_ue_addr = {ordered[i].word, 1'b0, ordered[i].scrub, ordered[i].cache};
          record = 1'b0;
          ue_loads++;
        end
      end
    end
    if (m_ce_count > 64'hFFFF_FFFF) m_ce_count = 64'hFFFF_FFFF;
    if (stim.pass_done) begin
      set[4] = 1'b1;
      m_passes++;
    end
    m_ecc_flags |= set;
  endfunction

  function automatic void model_capture();
    m_fault_valid = 1'b1;
    m_fault_pc    = fault_pc;
    m_fault_code  = fault_code;
  endfunction

  // configuration outputs against the model, at any stable point of a cycle
  task automatic check_config_outputs(string where);
    for (int b = 0; b < BUILDS; b++) begin
      if (region_cfg[b] !== m_region) begin
        $error("%s: build %0d region outputs differ from the programmed regions", where, b);
        errors++;
      end
      if ({lbuf_en[b], prefetch_en[b], static_all[b]} !== m_ctrl) begin
        $error("%s: build %0d CTRL outputs %b%b%b, expected %b", where, b, lbuf_en[b],
               prefetch_en[b], static_all[b], m_ctrl);
        errors++;
      end
      if (KEYSTREAM[b] && key_size[b] !== m_key_size) begin
        $error("%s: build %0d key size output %b, expected %b", where, b, key_size[b], m_key_size);
        errors++;
      end
      if (cache_lock[b] !== m_cache_lock[b]) begin
        $error("%s: build %0d cache lock output %b, expected %b", where, b, cache_lock[b],
               m_cache_lock[b]);
        errors++;
      end
      if ({ecc_check[b], scrub_en[b], scrub_interval[b]} !==
          {m_ecc_ctrl[0], m_ecc_ctrl[1], m_ecc_ctrl[11:8]}) begin
        $error("%s: build %0d ECC control outputs %b %b %h, expected ECC_CTRL %h", where, b,
               ecc_check[b], scrub_en[b], scrub_interval[b], m_ecc_ctrl);
        errors++;
      end
      if (inject_valid[b] !== (m_inject != '0) || inject_mask[b] !== m_inject) begin
        $error("%s: build %0d inject outputs %b %h, expected mask %h", where, b, inject_valid[b],
               inject_mask[b], m_inject);
        errors++;
      end
      if (irq[b] !== |(m_ecc_flags & m_irq_enable)) begin
        $error("%s: build %0d o_irq %b with ECC_STATUS %b and IRQ_ENABLE %b", where, b, irq[b],
               m_ecc_flags, m_irq_enable);
        errors++;
      end
    end
  endtask

  task automatic check_strobes(string where, int build, strobes_t expected);
    strobes_t seen;
    seen.cfg_write       = cfg_write[build];
    seen.dict_we         = dict_we[build];
    seen.dict_alt        = dict_we[build] && dict_alt[build];
    seen.cache_inv_valid = cache_inv_valid[build];
    seen.cache_inv       = cache_inv_valid[build] ? cache_inv[build] : '0;
    seen.key_write_valid = key_write_valid[build];
    seen.key_write       = key_write_valid[build] ? key_write[build] : '0;
    seen.zeroize         = zeroize[build];
    seen.init_start      = init_start[build];

    // Bits 31:16 of W2 are ignored for an 80-bit slot, so either block may drop them.
    if (seen.key_write_valid && expected.key_write_valid && expected.key_write.word == 2'd2
        && !m_key_size[expected.key_write.slot]) begin
      seen.key_write.data[31:16]     = '0;
      expected.key_write.data[31:16] = '0;
    end
    if (seen != expected) begin
      $error("%s: build %0d strobes %p, expected %p", where, build, seen, expected);
      errors++;
    end
    if (expected.dict_we && (dict_addr[build] !== paddr[9:2] || dict_wdata[build] !== pwdata)) begin
      $error("%s: build %0d dictionary write to %0d of %h", where, build, dict_addr[build],
             dict_wdata[build]);
      errors++;
    end
    if (seen.cfg_write) strobe_count["cfg_write"]++;
    if (seen.dict_we) strobe_count["dict_we"]++;
    if (seen.cache_inv_valid) strobe_count["cache_inv"]++;
    if (seen.key_write_valid) strobe_count["key_write"]++;
    if (seen.zeroize != '0) strobe_count["zeroize"]++;
    if (seen.init_start) strobe_count["init_start"]++;
  endtask

  // Outside an access phase, and in every reset cycle, no build gives a strobe. The configuration
  // strobe is the exception: it may rise in the access phase of a transfer that a reset cuts off,
  // because what it restarts is reset in the same cycle.
  initial begin
    strobes_t none;
    none = '{default: '0};
    forever begin
      @(negedge clk);
      #2;
      if (!(psel && penable && rst_n)) begin
        for (int b = 0; b < BUILDS; b++) begin
          none.cfg_write = (psel && penable && !rst_n) ? cfg_write[b] : 1'b0;
          check_strobes("outside an access phase", b, none);
        end
      end
    end
  end

  // APB master

  task automatic apb_idle();
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
    pstrb   = '0;
    pprot   = '0;
  endtask

  // One transfer, started at a falling edge and left at the falling edge after its access phase,
  // so that transfers can follow back to back. The event is applied in the access phase.
  task automatic apb_access(input bit write, input logic [APB_ADDR_W-1:0] addr,
                            input logic [31:0] data, input logic [3:0] strb, input int access_event,
                            output logic [31:0] rdata[BUILDS]);
    logic [31:0] expected_data;
    bit          expected_error;
    bit          defined;

    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = data;
    pstrb   = write ? strb : 4'h0;
    pprot   = 3'($urandom);
    @(negedge clk);
    penable = 1'b1;
    case (access_event)
      EVENT_FAULT: begin
        fault_valid = 1'b1;
        fault_pc    = random_fault_pc();
        fault_code  = fault_e'($urandom_range(1, 6));
      end
      EVENT_LOCK: key_loaded = '1;
      EVENT_CFG_OFF: cfg_write_ok = 1'b0;
      EVENT_KEY_START: key_started = '1;
      EVENT_ECC: drive_ecc(ecc_planned);
      default: ;
    endcase
    #1;

    for (int b = 0; b < BUILDS; b++) begin
      rdata[b] = prdata[b];
      if (pready[b] !== 1'b1) begin
        $error("build %0d: PREADY %b in an access phase at 0x%03h", b, pready[b], addr);
        errors++;
      end
      if (write) begin
        expected_error = model_write_error(b, addr, data, strb);
        if (pslverr[b] !== expected_error) begin
          $error("build %0d: write 0x%03h strb %h ok %b: PSLVERR %b, expected %b", b, addr, strb,
                 cfg_write_ok, pslverr[b], expected_error);
          errors++;
        end
      end else begin
        model_read(b, addr, expected_data, expected_error, defined);
        if (pslverr[b] !== expected_error) begin
          $error("build %0d: read 0x%03h: PSLVERR %b, expected %b", b, addr, pslverr[b],
                 expected_error);
          errors++;
        end
        if (defined && (prdata[b] !== expected_data)) begin
          $error("build %0d: read 0x%03h: PRDATA %h, expected %h", b, addr, prdata[b],
                 expected_data);
          errors++;
        end
      end
      check_strobes($sformatf("%s 0x%03h", write ? "write" : "read", addr), b, model_strobes(
                    b, write, addr, data, strb));
    end

    if (access_event == EVENT_ECC) model_inject_taken(ecc_planned);
    if (write) model_apply(addr, data, strb);
    if (access_event == EVENT_ECC) model_ecc_events(ecc_planned);
    else if (fault_valid) model_ecc_events(fault_stim());
    if (fault_valid) model_capture();

    @(negedge clk);
    fault_valid = 1'b0;
    ecc_idle();
    apb_idle();
    check_config_outputs("after an APB transfer");
  endtask

  task automatic apb_write(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] data);
    logic [31:0] rdata[BUILDS];
    apb_access(1'b1, addr, data, 4'hF, EVENT_NONE, rdata);
  endtask

  task automatic apb_read(input logic [APB_ADDR_W-1:0] addr);
    logic [31:0] rdata[BUILDS];
    apb_access(1'b0, addr, '0, 4'h0, EVENT_NONE, rdata);
  endtask

  task automatic expect_read(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] value[BUILDS]);
    logic [31:0] rdata[BUILDS];
    apb_access(1'b0, addr, '0, 4'h0, EVENT_NONE, rdata);
    for (int b = 0; b < BUILDS; b++) begin
      if (rdata[b] !== value[b]) begin
        $error("build %0d: 0x%03h reads %h, expected %h", b, addr, rdata[b], value[b]);
        errors++;
      end
    end
  endtask

  // a fault delivered with no transfer in the same cycle
  task automatic fault_pulse();
    fault_valid = 1'b1;
    fault_pc    = random_fault_pc();
    fault_code  = fault_e'($urandom_range(1, 6));
    @(negedge clk);
    model_ecc_events(fault_stim());
    model_capture();
    fault_valid = 1'b0;
  endtask

  // ECC stimulus

  function automatic ecc_stim_t no_ecc();
    ecc_stim_t stim;
    foreach (stim.source[i]) stim.source[i] = '0;
    stim.pass_done    = 1'b0;
    stim.inject_taken = 1'b0;
    stim.fault        = 1'b0;
    stim.fault_code   = FAULT_NONE;
    stim.fault_pc     = '0;
    return stim;
  endfunction

  // the fault input of the current cycle as an ECC stimulus
  function automatic ecc_stim_t fault_stim();
    ecc_stim_t stim;
    stim            = no_ecc();
    stim.fault      = fault_valid;
    stim.fault_code = fault_code;
    stim.fault_pc   = fault_pc;
    return stim;
  endfunction

  // One source's event. The loader sources never see the cache, and only the scrubber marks its
  // own events.
  function automatic ecc_event_t random_event(int source, int percent);
    ecc_event_t e;
    e = '0;
    if ($urandom_range(0, 99) >= percent) return e;
    e.ce    = ECC_CE_W'($urandom_range(0, ECC_EVENT_WORDS));
    e.ue    = ($urandom_range(0, 3) == 0);
    e.cache = (source == 0 || source == 3) ? 1'($urandom) : 1'b0;
    e.scrub = (source == 3);
    e.word  = 29'({$urandom, $urandom});
    return e;
  endfunction

  function automatic ecc_stim_t random_ecc(int percent);
    ecc_stim_t stim;
    stim = no_ecc();
    for (int i = 0; i < 4; i++) stim.source[i] = random_event(i, percent);
    stim.pass_done = ($urandom_range(0, 99) < percent / 2);
    stim.inject_taken = (m_inject != '0) && ($urandom_range(0, 2) == 0);
    if ($urandom_range(0, 99) < percent / 2) begin
      stim.fault      = 1'b1;
      stim.fault_code = ($urandom_range(0, 1) == 0) ? FAULT_ECC : fault_e'($urandom_range(1, 5));
      stim.fault_pc   = random_fault_pc();
    end
    return stim;
  endfunction

  function automatic ecc_event_t ce_event(int words, bit cache);
    ecc_event_t e;
    e = '0;
    e.ce = ECC_CE_W'(words);
    e.cache = cache;
    return e;
  endfunction

  function automatic ecc_event_t ue_event(bit cache, bit scrub, logic [31:0] addr);
    ecc_event_t e;
    e = '0;
    e.ue = 1'b1;
    e.cache = cache;
    e.scrub = scrub;
    e.word = addr[31:3];
    return e;
  endfunction

  task automatic drive_ecc(ecc_stim_t stim);
    fetch_event     = stim.source[0];
    tcm_write_event = stim.source[1];
    tcm_read_event  = stim.source[2];
    scrub_event     = stim.source[3];
    pass_done       = stim.pass_done;
    inject_taken    = stim.inject_taken;
    if (stim.fault) begin
      fault_valid = 1'b1;
      fault_code  = stim.fault_code;
      fault_pc    = stim.fault_pc;
    end
  endtask

  task automatic ecc_idle();
    fetch_event     = '0;
    tcm_write_event = '0;
    tcm_read_event  = '0;
    scrub_event     = '0;
    pass_done       = 1'b0;
    inject_taken    = 1'b0;
  endtask

  // ECC inputs for one cycle with no transfer
  task automatic ecc_pulse(ecc_stim_t stim);
    drive_ecc(stim);
    @(negedge clk);
    model_inject_taken(stim);
    model_ecc_events(stim);
    if (stim.fault) model_capture();
    fault_valid = 1'b0;
    ecc_idle();
    check_config_outputs("after ECC events");
  endtask

  // a write with ECC inputs in its access phase
  task automatic write_with_ecc(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] data,
                                input ecc_stim_t stim);
    logic [31:0] rdata[BUILDS];
    ecc_planned = stim;
    apb_access(1'b1, addr, data, 4'hF, EVENT_ECC, rdata);
  endtask

  // The count register is loaded directly to reach saturation in a short test.
  logic [31:0] deposit_count;
  logic [15:0] deposit_passes;

  task automatic load_ce_count(logic [31:0] value);
    deposit_count = value;
    force g_build[0].u_regs.ce_count_r = deposit_count;
    force g_build[1].u_regs.ce_count_r = deposit_count;
    force g_build[2].u_regs.ce_count_r = deposit_count;
    force g_build[3].u_regs.ce_count_r = deposit_count;
    #1;
    release g_build[0].u_regs.ce_count_r;
    release g_build[1].u_regs.ce_count_r;
    release g_build[2].u_regs.ce_count_r;
    release g_build[3].u_regs.ce_count_r;
    m_ce_count = value;
  endtask

  task automatic load_passes(logic [15:0] value);
    deposit_passes = value;
    force g_build[0].u_regs.passes_r = deposit_passes;
    force g_build[1].u_regs.passes_r = deposit_passes;
    force g_build[2].u_regs.passes_r = deposit_passes;
    force g_build[3].u_regs.passes_r = deposit_passes;
    #1;
    release g_build[0].u_regs.passes_r;
    release g_build[1].u_regs.passes_r;
    release g_build[2].u_regs.passes_r;
    release g_build[3].u_regs.passes_r;
    m_passes = value;
  endtask

  task automatic reset_for(int cycles);
    rst_n = 1'b0;
    repeat (cycles) begin
      #1;
      for (int b = 0; b < BUILDS; b++) begin
        if (pready[b] !== 1'b0 || pslverr[b] !== 1'b0) begin
          $error("build %0d: PREADY %b PSLVERR %b during reset", b, pready[b], pslverr[b]);
          errors++;
        end
      end
      @(negedge clk);
    end
    rst_n = 1'b1;
    model_reset();
  endtask

  // state inputs as they are after reset: stopped and held, no key, no invalidate
  task automatic inputs_after_reset();
    cfg_write_ok = 1'b1;
    held         = 1'b1;
    qstopped     = 1'b1;
    parked       = 1'b0;
    inv_busy     = 1'b0;
    key_started  = '0;
    key_loaded   = '0;
    key_zeroized = '0;
    init_busy    = 1'b0;
    ecc_idle();
  endtask

  // Register tests

  logic [APB_ADDR_W-1:0] mapped_offsets[$];

  task automatic build_offset_list();
    logic [APB_ADDR_W-1:0] fixed[] = '{
        12'h000,
        12'h004,
        12'h008,
        12'h00C,
        12'h010,
        12'h014,
        12'h060,
        12'h064,
        12'h068,
        12'h070,
        12'h074,
        12'h078,
        12'h080,
        12'h084,
        12'h088,
        12'h08C,
        12'h090,
        12'h094,
        12'h098,
        12'h09C,
        12'h0B0,
        12'h0B4,
        12'h0B8,
        12'h0BC,
        12'h0C0,
        12'h0C4,
        12'h0C8,
        12'h0CC
    };
    foreach (fixed[i]) mapped_offsets.push_back(fixed[i]);
    for (int a = 'h20; a < 'h60; a += 4) mapped_offsets.push_back(APB_ADDR_W'(a));
  endtask

  // every word offset read after reset, every build
  task automatic test_reset_values();
    logic [31:0] zero [BUILDS];
    logic [31:0] value[BUILDS];
    inputs_after_reset();
    for (int a = 0; a < 'h1000; a += 4) begin
      if (is_dict(APB_ADDR_W'(a)) || is_dict_alt(APB_ADDR_W'(a))) continue;
      apb_read(APB_ADDR_W'(a));
    end
    check_config_outputs("after reset");

    // the reset values of the register map, spelled out
    zero  = '{default: '0};
    value = '{default: 32'h4753_4901};
    expect_read(ID, value);
    expect_read(BUILD, BUILD_VALUE);
    value = '{default: 32'h0000_0006};
    expect_read(CTRL, value);
    value = '{default: 32'h0000_0003};
    expect_read(STATUS, value);
    value = '{default: ECC_CTRL_RESET};
    expect_read(ECC_CTRL, value);
    init_busy = 1'b1;
    value = '{default: 32'h0000_0100};
    expect_read(ECC_STATUS, value);
    init_busy = 1'b0;
    foreach (mapped_offsets[i]) begin
      if (mapped_offsets[i] > STATUS && mapped_offsets[i] != ECC_CTRL) begin
        expect_read(mapped_offsets[i], zero);
      end
    end
  endtask

  // every offset type: write all ones, read back, write zero, read back
  task automatic test_access_types();
    inputs_after_reset();
    foreach (mapped_offsets[i]) begin
      apb_write(mapped_offsets[i], 32'hFFFF_FFFF);
      apb_read(mapped_offsets[i]);
      apb_write(mapped_offsets[i], 32'h0000_0000);
      apb_read(mapped_offsets[i]);
    end
    for (int a = 'h400; a < 'h800; a += 'h44) begin
      apb_write(APB_ADDR_W'(a), $urandom);
      apb_read(APB_ADDR_W'(a));
    end
    for (int a = 'h800; a < 'hC00; a += 'h44) begin
      apb_write(APB_ADDR_W'(a), $urandom);
      apb_read(APB_ADDR_W'(a));
    end
    clear_pending();
  endtask

  // A pending swap refuses every dictionary write, so it is exchanged by a redirect before the
  // tests that write the dictionary. The banks change places at the end of the cycle after it.
  task automatic clear_pending();
    logic [31:0] word;
    bit          known;
    if (!m_pending) return;
    exe_redirect = 1'b1;
    @(negedge clk);
    exe_redirect = 1'b0;
    @(negedge clk);
    for (int i = 0; i < DICT_ENTRIES; i++) begin
      word = m_dict[i];
      known = m_dict_known[i];
      m_dict[i] = m_dict_alt[i];
      m_dict_known[i] = m_dict_alt_known[i];
      m_dict_alt[i] = word;
      m_dict_alt_known[i] = known;
    end
    m_pending = 1'b0;
    apb_read(DICT_STATUS);
  endtask

  // error responses, one case each
  task automatic test_errors();
    logic [31:0] rdata[BUILDS];
    inputs_after_reset();

    // unaligned, unmapped and outside the map
    foreach (mapped_offsets[i]) begin
      apb_access(1'b0, mapped_offsets[i] | 12'h001, '0, 4'h0, EVENT_NONE, rdata);
      apb_access(1'b1, mapped_offsets[i] | 12'h002, 32'h1, 4'hF, EVENT_NONE, rdata);
    end
    apb_access(1'b0, 12'h7FE, '0, 4'h0, EVENT_NONE, rdata);
    apb_access(1'b1, 12'h018, 32'h1, 4'hF, EVENT_NONE, rdata);
    apb_access(1'b0, 12'h01C, '0, 4'h0, EVENT_NONE, rdata);
    apb_access(1'b0, 12'h06C, '0, 4'h0, EVENT_NONE, rdata);
    apb_access(1'b1, 12'h07C, 32'h1, 4'hF, EVENT_NONE, rdata);
    apb_access(1'b0, 12'h07C, '0, 4'h0, EVENT_NONE, rdata);
    apb_access(1'b0, 12'h0A0, '0, 4'h0, EVENT_NONE, rdata);
    apb_access(1'b1, 12'h0AC, 32'h1, 4'hF, EVENT_NONE, rdata);
    apb_access(1'b0, 12'h0C8, '0, 4'h0, EVENT_NONE, rdata);
    apb_access(1'b1, 12'h0C8, 32'h1, 4'hF, EVENT_NONE, rdata);
    apb_access(1'b1, 12'h3FC, 32'h1, 4'hF, EVENT_NONE, rdata);
    apb_access(1'b1, 12'h800, 32'h1, 4'hF, EVENT_NONE, rdata);
    apb_access(1'b0, 12'hFFC, '0, 4'h0, EVENT_NONE, rdata);

    // writes to read-only registers, also in a removed unit
    apb_write(ID, 32'h0);
    apb_write(BUILD, 32'h0);
    apb_write(STATUS, 32'h7);
    apb_write(FAULT_ADDR, 32'hFFFF_FFFF);
    apb_write(CACHE_STATUS, 32'h1);
    apb_write(KEY_STATUS, 32'h33);
    apb_write(ECC_UE_ADDR, 32'hFFFF_FFFF);
    apb_read(ID);

    // partial strobes, also on a removed unit's registers
    apb_access(1'b1, CTRL, 32'h1, 4'h1, EVENT_NONE, rdata);
    apb_access(1'b1, CTRL, 32'h1, 4'h0, EVENT_NONE, rdata);
    apb_access(1'b1, FAULT_INFO, 32'h8000_0000, 4'h8, EVENT_NONE, rdata);
    apb_access(1'b1, 12'h020, 32'hFFFF_F000, 4'hE, EVENT_NONE, rdata);
    apb_access(1'b1, 12'h404, 32'h1234_5678, 4'h7, EVENT_NONE, rdata);
    apb_access(1'b1, CACHE_LOCK, 32'h3, 4'h1, EVENT_NONE, rdata);
    apb_access(1'b1, CACHE_INV, 32'h2, 4'hE, EVENT_NONE, rdata);
    apb_access(1'b1, KEY_ZEROIZE, 32'h3, 4'h1, EVENT_NONE, rdata);
    apb_access(1'b1, KEY0_W0, 32'h3, 4'h3, EVENT_NONE, rdata);
    apb_access(1'b1, KEY1_W0 + 12'h8, 32'hFFFF, 4'h3, EVENT_NONE, rdata);
    apb_access(1'b1, KEY_SIZE, 32'h3, 4'h7, EVENT_NONE, rdata);
    apb_access(1'b1, KEY1_W0 + 12'hC, 32'h3, 4'h0, EVENT_NONE, rdata);
    apb_access(1'b1, ECC_CTRL, 32'h0000_0004, 4'h1, EVENT_NONE, rdata);
    apb_access(1'b1, ECC_CTRL, 32'h0000_0000, 4'hE, EVENT_NONE, rdata);
    apb_access(1'b1, ECC_STATUS, 32'h0000_001F, 4'h1, EVENT_NONE, rdata);
    apb_access(1'b1, ECC_CE_COUNT, 32'h0, 4'h7, EVENT_NONE, rdata);
    apb_access(1'b1, ECC_INJECT, 32'h0000_00FF, 4'h1, EVENT_NONE, rdata);
    apb_access(1'b1, IRQ_ENABLE, 32'h0000_001F, 4'h1, EVENT_NONE, rdata);
    apb_read(ECC_CTRL);
    apb_read(ECC_INJECT);
    apb_read(IRQ_ENABLE);
    apb_read(KEY_SIZE);
    apb_read(CTRL);
    apb_read(12'h020);
    apb_read(12'h404);
    apb_read(CACHE_LOCK);
  endtask

  // region and dictionary writes with and without the allowed state
  task automatic test_write_permission();
    logic [31:0] rdata[BUILDS];
    cfg_write_ok = 1'b1;
    apb_write(12'h030, 32'h0001_2000);
    apb_write(12'h408, 32'hCAFE_F00D);
    cfg_write_ok = 1'b0;
    apb_write(12'h030, 32'h0FFF_F000);
    apb_write(12'h034, 32'h0FFF_F000);
    apb_write(12'h038, 32'h0000_000F);
    apb_write(12'h03C, 32'hDEAD_BEEF);
    apb_write(12'h408, 32'h0BAD_0BAD);
    apb_read(12'h030);
    apb_read(12'h034);
    apb_read(12'h038);
    apb_read(12'h03C);
    apb_read(12'h408);

    // CTRL, FAULT_INFO and the cache and key registers do not depend on the state
    apb_write(CTRL, 32'h1);
    apb_read(CTRL);
    apb_write(CACHE_LOCK, 32'h2);
    apb_read(CACHE_LOCK);
    apb_write(KEY0_W0, 32'h0102_0304);
    cfg_write_ok = 1'b1;
    apb_write(12'h038, 32'h0000_0005);
    apb_read(12'h038);

    // The permission is taken in the access phase, so a state that ends after the setup phase
    // refuses the write.
    apb_access(1'b1, 12'h050, 32'h0123_4000, 4'hF, EVENT_CFG_OFF, rdata);
    apb_access(1'b1, 12'h40C, 32'h7777_7777, 4'hF, EVENT_CFG_OFF, rdata);
    apb_read(12'h050);
    cfg_write_ok = 1'b1;
    apb_write(12'h050, 32'h0123_4000);
    apb_read(12'h050);
    apb_write(CTRL, {29'h0, CTRL_RESET});
  endtask

  // cache lock, invalidate and status
  task automatic test_cache_registers();
    inputs_after_reset();
    apb_write(CACHE_LOCK, 32'hFFFF_FFFD);
    apb_read(CACHE_LOCK);
    apb_write(CACHE_LOCK, 32'h0000_0002);
    apb_read(CACHE_LOCK);

    // line only, all only, both, and neither bit, which invalidates nothing
    apb_write(CACHE_INV, 32'h8000_1234 | 32'h1);
    apb_write(CACHE_INV, 32'h0000_0002);
    apb_write(CACHE_INV, 32'hFFFF_FFE3);
    apb_write(CACHE_INV, 32'hFFFF_FFE0);
    apb_read(CACHE_INV);

    inv_busy = 1'b1;
    apb_read(CACHE_STATUS);
    apb_write(CACHE_INV, 32'h0000_4021);
    apb_write(CACHE_STATUS, 32'h0);
    inv_busy = 1'b0;
    apb_read(CACHE_STATUS);
    apb_write(CACHE_LOCK, 32'h0);
  endtask

  // key words, lock, zeroize and status
  task automatic test_key_registers();
    logic [31:0] rdata[BUILDS];
    inputs_after_reset();

    // words of both slots, W2 keeps bits 15:0 only
    for (int slot = 0; slot < KEY_SLOTS; slot++) begin
      for (int word = 0; word < 3; word++) begin
        apb_write(APB_ADDR_W'('h080 + 'h10 * slot + 4 * word), $urandom);
        apb_read(APB_ADDR_W'('h080 + 'h10 * slot + 4 * word));
      end
    end
    apb_write(KEY0_W0 + 12'h8, 32'hABCD_1234);

    // a loaded slot refuses its words, the other slot takes them
    key_loaded = 2'b01;
    apb_read(KEY_STATUS);
    apb_write(KEY0_W0, 32'h1111_1111);
    apb_write(KEY0_W0 + 12'h4, 32'h1111_1111);
    apb_write(KEY1_W0 + 12'h4, 32'h2222_2222);
    key_loaded = 2'b11;
    apb_write(KEY1_W0, 32'h2222_2222);
    apb_read(KEY_STATUS);

    // zeroize: both slots at once, and a slot already zeroized gets no strobe
    apb_write(KEY_ZEROIZE, 32'hFFFF_FFFF);
    key_loaded   = 2'b10;
    key_zeroized = 2'b01;
    apb_read(KEY_STATUS);
    apb_write(KEY_ZEROIZE, 32'h0000_0001);
    apb_write(KEY_ZEROIZE, 32'h0000_0003);
    apb_write(KEY_ZEROIZE, 32'h0000_0000);
    apb_write(KEY0_W0 + 12'h8, 32'h0000_5555);
    key_loaded   = 2'b00;
    key_zeroized = 2'b11;
    apb_read(KEY_STATUS);
    apb_write(KEY1_W0, 32'h3333_3333);
    apb_read(KEY_ZEROIZE);

    // a slot that locks between the setup and the access phase refuses the word
    inputs_after_reset();
    apb_access(1'b1, KEY1_W0 + 12'h4, 32'h4444_4444, 4'hF, EVENT_LOCK, rdata);
    apb_read(KEY_STATUS);
    inputs_after_reset();
  endtask

  // KEY_SIZE and the fourth key word: sizes fixed before the first word, W3 only for a 128-bit slot
  task automatic test_key_size_registers();
    logic [31:0] rdata[BUILDS];
    inputs_after_reset();

    // both sizes while nothing is started, reserved bits dropped
    apb_write(KEY_SIZE, 32'hFFFF_FFFE);
    apb_read(KEY_SIZE);
    apb_write(KEY_SIZE, 32'h0000_0001);
    apb_read(KEY_SIZE);

    // W3 and a full W2 for the 128-bit slot 0, W3 refused for the 80-bit slot 1
    apb_write(KEY0_W0 + 12'hC, 32'h8765_4321);
    apb_write(KEY0_W0 + 12'h8, 32'hFEDC_BA98);
    apb_write(KEY1_W0 + 12'hC, 32'h1111_2222);
    apb_write(KEY1_W0 + 12'h8, 32'hFFFF_3333);
    apb_read(KEY0_W0 + 12'hC);
    apb_read(KEY1_W0 + 12'hC);

    // slot 0 started: changing it is refused whole, also when slot 1 would change with it
    key_started = 2'b01;
    apb_write(KEY_SIZE, 32'h0000_0000);
    apb_write(KEY_SIZE, 32'h0000_0002);
    apb_read(KEY_SIZE);
    apb_write(KEY_SIZE, 32'h0000_0001);
    apb_write(KEY_SIZE, 32'h0000_0003);
    apb_read(KEY_SIZE);
    apb_write(KEY1_W0 + 12'hC, 32'h4444_5555);

    // slot 1 zeroized before any word: its size is fixed too
    key_zeroized = 2'b10;
    apb_write(KEY_SIZE, 32'h0000_0001);
    apb_write(KEY_SIZE, 32'h0000_0003);
    apb_read(KEY_SIZE);
    apb_write(KEY1_W0 + 12'hC, 32'h6666_7777);

    // a slot that starts between the setup and the access phase refuses the change
    reset_for(2);
    inputs_after_reset();
    apb_read(KEY_SIZE);
    apb_access(1'b1, KEY_SIZE, 32'h2, 4'hF, EVENT_KEY_START, rdata);
    apb_read(KEY_SIZE);
    inputs_after_reset();
    apb_write(KEY_SIZE, 32'h2);
    apb_write(KEY1_W0 + 12'hC, 32'h0F0F_0F0F);
    key_loaded = 2'b10;
    key_started = 2'b10;
    apb_write(KEY1_W0 + 12'hC, 32'h0F0F_0F0F);
    apb_write(KEY_SIZE, 32'h0);
    apb_read(KEY_STATUS);
    reset_for(2);
    inputs_after_reset();
    apb_read(KEY_SIZE);
  endtask

  // fault capture and write-one-to-clear
  task automatic test_fault_capture();
    logic [31:0] rdata[BUILDS];
    fault_pulse();
    apb_read(FAULT_ADDR);
    apb_read(FAULT_INFO);
    apb_write(FAULT_INFO, 32'h7FFF_FFFF);
    apb_read(FAULT_INFO);
    apb_write(FAULT_INFO, 32'h8000_0000);
    apb_read(FAULT_INFO);
    apb_read(FAULT_ADDR);
    fault_pulse();
    fault_pulse();
    apb_read(FAULT_ADDR);
    // a fault in the cycle of the clearing write stays
    apb_access(1'b1, FAULT_INFO, 32'h8000_0000, 4'hF, EVENT_FAULT, rdata);
    apb_read(FAULT_INFO);
    apb_read(FAULT_ADDR);
    // a fault in the cycle of a read is seen on the next read
    apb_access(1'b0, FAULT_ADDR, '0, 4'h0, EVENT_FAULT, rdata);
    apb_read(FAULT_ADDR);
    apb_read(FAULT_INFO);
  endtask

  // STATUS follows its inputs
  task automatic test_status();
    for (int value = 0; value < 8; value++) begin
      held     = value[0];
      qstopped = value[1];
      parked   = value[2];
      apb_read(STATUS);
    end
    inputs_after_reset();
  endtask

  // ECC registers, directed
  task automatic test_ecc_registers();
    ecc_stim_t   stim;
    logic [31:0] rdata[BUILDS];
    int          loads_before;
    inputs_after_reset();

    // ECC_CTRL fields, reserved bits dropped, INIT a strobe that reads zero
    apb_write(ECC_CTRL, 32'hFFFF_F0F8);
    apb_read(ECC_CTRL);
    apb_write(ECC_CTRL, 32'h0000_0F02);
    apb_read(ECC_CTRL);
    apb_write(ECC_CTRL, 32'h0000_0004);
    apb_read(ECC_CTRL);
    init_busy = 1'b1;
    apb_read(ECC_STATUS);
    apb_write(ECC_CTRL, 32'h0000_0907);
    apb_write(ECC_STATUS, 32'h0000_0100);
    apb_read(ECC_STATUS);
    init_busy = 1'b0;
    apb_write(ECC_CTRL, ECC_CTRL_RESET);
    apb_read(ECC_CTRL);

    // every sticky bit from its own source, then cleared one by one
    apb_write(ECC_CE_COUNT, 32'h0);
    stim = no_ecc();
    stim.source[0] = ce_event(1, 1'b1);
    ecc_pulse(stim);
    stim = no_ecc();
    stim.source[2] = ce_event(2, 1'b0);
    ecc_pulse(stim);
    stim = no_ecc();
    stim.pass_done = 1'b1;
    ecc_pulse(stim);
    apb_read(ECC_STATUS);
    apb_read(ECC_CE_COUNT);
    for (int flag = 0; flag < 5; flag++) begin
      apb_write(ECC_STATUS, 32'(1 << flag));
      apb_read(ECC_STATUS);
    end

    // an event wins over the clear of its own bit, and another bit still clears
    stim = no_ecc();
    stim.source[0] = ce_event(1, 1'b0);
    stim.source[3] = ce_event(1, 1'b1);
    ecc_pulse(stim);
    stim = no_ecc();
    stim.source[1] = ce_event(1, 1'b0);
    write_with_ecc(ECC_STATUS, 32'h0000_0005, stim);
    apb_read(ECC_STATUS);
    stim = no_ecc();
    stim.pass_done = 1'b1;
    write_with_ecc(ECC_STATUS, 32'hFFFF_FFFF, stim);
    apb_read(ECC_STATUS);
    apb_write(ECC_STATUS, 32'h0000_001F);
    apb_read(ECC_STATUS);

    // count: the most words of every source in one cycle, a clear followed by its own cycle's words
    apb_write(ECC_CE_COUNT, 32'h0);
    stim = no_ecc();
    stim.source[0] = ce_event(ECC_EVENT_WORDS, 1'b0);
    stim.source[1] = ce_event(2, 1'b1);
    stim.source[2] = ce_event(1, 1'b0);
    stim.source[3] = ce_event(2, 1'b1);
    ecc_pulse(stim);
    ecc_pulse(stim);
    apb_read(ECC_CE_COUNT);
    stim = no_ecc();
    stim.source[0] = ce_event(2, 1'b0);
    stim.source[3] = ce_event(1, 1'b1);
    write_with_ecc(ECC_CE_COUNT, 32'h1234_5678, stim);
    apb_read(ECC_CE_COUNT);

    // Saturation at all ones, kept by further words, cleared by a write. The count is loaded only
    // upward, because an assertion checks that it never falls without a clear.
    apb_write(ECC_CE_COUNT, 32'h0);
    load_ce_count(32'hFFFF_FFF9);
    apb_read(ECC_CE_COUNT);
    stim = no_ecc();
    for (int i = 0; i < 4; i++) stim.source[i] = ce_event(2, 1'b0);
    ecc_pulse(stim);
    apb_read(ECC_CE_COUNT);
    ecc_pulse(stim);
    apb_read(ECC_CE_COUNT);
    apb_write(ECC_CE_COUNT, 32'hFFFF_FFFF);
    apb_read(ECC_CE_COUNT);
    load_ce_count(32'hFFFF_FFFE);
    stim = no_ecc();
    stim.source[2] = ce_event(1, 1'b0);
    ecc_pulse(stim);
    apb_read(ECC_CE_COUNT);
    apb_write(ECC_CE_COUNT, 32'h0);
    apb_read(ECC_CE_COUNT);

    // UE address: every source at once gives the delivered fault's word
    apb_write(ECC_STATUS, 32'h0000_001F);
    loads_before = ue_loads;
    stim = no_ecc();
    stim.fault      = 1'b1;
    stim.fault_code = FAULT_ECC;
    stim.fault_pc   = pc_t'(32'h0000_2346 >> 1);
    stim.source[0]  = ue_event(1'b1, 1'b0, 32'h8000_0100);
    stim.source[1]  = ue_event(1'b0, 1'b0, 32'h0000_0200);
    stim.source[2]  = ue_event(1'b0, 1'b0, 32'h0000_0300);
    stim.source[3]  = ue_event(1'b1, 1'b1, 32'h8000_0400);
    ecc_pulse(stim);
    apb_read(ECC_UE_ADDR);
    apb_read(FAULT_INFO);

    // then fetch, loader write, loader read and scrub in turn, with each higher source removed
    for (int first = 0; first < 4; first++) begin
      apb_write(ECC_STATUS, 32'h0000_000A);
      stim.fault = 1'b0;
      if (first > 0) stim.source[first-1] = '0;
      ecc_pulse(stim);
      apb_read(ECC_UE_ADDR);
      apb_read(ECC_STATUS);
    end

    // a bundle from the cache delivered with fault 6 records a cache error
    apb_write(ECC_STATUS, 32'h0000_001F);
    stim = no_ecc();
    stim.fault      = 1'b1;
    stim.fault_code = FAULT_ECC;
    stim.fault_pc   = pc_t'(32'h8000_4566 >> 1);
    ecc_pulse(stim);
    apb_read(ECC_STATUS);
    apb_read(ECC_UE_ADDR);

    // a fault of another code records nothing
    apb_write(ECC_STATUS, 32'h0000_001F);
    stim = no_ecc();
    stim.fault      = 1'b1;
    stim.fault_code = FAULT_BUS;
    stim.fault_pc   = pc_t'(32'h0000_0444 >> 1);
    ecc_pulse(stim);
    apb_read(ECC_STATUS);
    apb_read(ECC_UE_ADDR);

    // the address stays until both UE bits are clear
    stim = no_ecc();
    stim.source[3] = ue_event(1'b0, 1'b1, 32'h0000_5000);
    ecc_pulse(stim);
    stim.source[3] = ue_event(1'b1, 1'b1, 32'h8000_6000);
    ecc_pulse(stim);
    apb_read(ECC_UE_ADDR);
    apb_write(ECC_STATUS, 32'h0000_0002);
    stim.source[3] = ue_event(1'b0, 1'b0, 32'h0000_7000);
    ecc_pulse(stim);
    apb_read(ECC_UE_ADDR);

    // an error in the cycle that clears the last UE bit is the first one after it
    stim = no_ecc();
    stim.source[0] = ue_event(1'b1, 1'b0, 32'h8000_8008);
    write_with_ecc(ECC_STATUS, 32'h0000_000A, stim);
    apb_read(ECC_UE_ADDR);
    apb_read(ECC_STATUS);
    // a clear of only one of two set UE bits loads nothing
    stim.source[0] = ue_event(1'b0, 1'b0, 32'h0000_9000);
    ecc_pulse(stim);
    stim.source[0] = ue_event(1'b0, 1'b0, 32'h0000_A000);
    write_with_ecc(ECC_STATUS, 32'h0000_0008, stim);
    apb_read(ECC_UE_ADDR);
    if (ue_loads - loads_before != 8) begin
      $error("ECC_UE_ADDR loaded %0d times, the directed cases give 8", ue_loads - loads_before);
      errors++;
    end
    apb_write(ECC_STATUS, 32'h0000_001F);

    // inject: one-shot mask, a write beats the use of the old mask, a zero write cancels
    apb_write(ECC_INJECT, 32'hFFFF_8001);
    apb_read(ECC_INJECT);
    stim = no_ecc();
    stim.inject_taken = 1'b1;
    ecc_pulse(stim);
    apb_read(ECC_INJECT);
    apb_write(ECC_INJECT, 32'h0000_0100);
    write_with_ecc(ECC_INJECT, 32'h0000_0042, stim);
    apb_read(ECC_INJECT);
    apb_write(ECC_INJECT, 32'h0);
    apb_read(ECC_INJECT);
    apb_write(ECC_INJECT, 32'h0000_0080);
    stim.inject_taken = 1'b1;
    ecc_planned = stim;
    apb_access(1'b0, ECC_INJECT, '0, 4'h0, EVENT_ECC, rdata);
    apb_read(ECC_INJECT);

    // interrupt: each enable alone against each flag
    for (int enable = 0; enable < 5; enable++) begin
      apb_write(IRQ_ENABLE, 32'(1 << enable));
      for (int flag = 0; flag < 5; flag++) begin
        stim = no_ecc();
        case (flag)
          0: stim.source[2] = ce_event(1, 1'b0);
          1: stim.source[1] = ue_event(1'b0, 1'b0, 32'h0000_0010);
          2: stim.source[0] = ce_event(1, 1'b1);
          3: stim.source[3] = ue_event(1'b1, 1'b1, 32'h8000_0020);
          default: stim.pass_done = 1'b1;
        endcase
        ecc_pulse(stim);
        apb_write(ECC_STATUS, 32'(1 << flag));
      end
    end
    // an enable written while its flag is set, and the flag kept by an event in the clear
    stim = no_ecc();
    stim.pass_done = 1'b1;
    ecc_pulse(stim);
    apb_write(IRQ_ENABLE, 32'hFFFF_FFF0);
    apb_read(IRQ_ENABLE);
    write_with_ecc(ECC_STATUS, 32'h0000_0010, stim);
    apb_write(ECC_STATUS, 32'h0000_0010);
    apb_write(IRQ_ENABLE, 32'h0);

    // PASSES counts completed passes and wraps
    load_passes(16'hFFFE);
    apb_read(ECC_STATUS);
    stim = no_ecc();
    stim.pass_done = 1'b1;
    ecc_pulse(stim);
    ecc_pulse(stim);
    apb_read(ECC_STATUS);
    apb_write(ECC_STATUS, 32'hFFFF_FFFF);
    apb_read(ECC_STATUS);
    inputs_after_reset();
  endtask

  // A reset in the access phase of a write: PREADY stays low, nothing is written, no strobe is
  // given, no error is answered, and the master gives up the transfer.
  task automatic reset_during_transfer(input bit write, input logic [APB_ADDR_W-1:0] addr,
                                       input logic [31:0] data);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = data;
    pstrb   = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    rst_n   = 1'b0;
    #1;
    for (int b = 0; b < BUILDS; b++) begin
      if (pready[b] !== 1'b0 || pslverr[b] !== 1'b0 || prdata[b] !== '0) begin
        $error("build %0d: reset in the access phase at 0x%03h: PREADY %b PSLVERR %b PRDATA %h", b,
               addr, pready[b], pslverr[b], prdata[b]);
        errors++;
      end
    end
    @(negedge clk);
    apb_idle();
    reset_for(2);
  endtask

  task automatic test_reset_in_transfer();
    inputs_after_reset();
    apb_write(12'h040, 32'h0005_5000);
    apb_write(CTRL, 32'h0000_0001);
    apb_write(CACHE_LOCK, 32'h3);
    reset_during_transfer(1'b1, 12'h044, 32'h0007_7000);
    inputs_after_reset();
    apb_read(12'h040);
    apb_read(12'h044);
    apb_read(CTRL);
    apb_read(CACHE_LOCK);
    reset_during_transfer(1'b1, ID, 32'h0);
    reset_during_transfer(1'b1, 12'h018, 32'h0);
    reset_during_transfer(1'b1, 12'h410, 32'h5555_AAAA);
    reset_during_transfer(1'b1, CACHE_INV, 32'h0000_0002);
    reset_during_transfer(1'b1, KEY_ZEROIZE, 32'h0000_0003);
    reset_during_transfer(1'b1, KEY0_W0, 32'h1234_5678);
    reset_during_transfer(1'b1, FAULT_INFO, 32'h8000_0000);
    reset_during_transfer(1'b0, ID, 32'h0);
    apb_read(ID);

    // ECC state is reset, and a reset cuts off an INIT write without its strobe
    inputs_after_reset();
    apb_write(ECC_CTRL, 32'h0000_0500);
    apb_write(ECC_INJECT, 32'h0000_0300);
    apb_write(IRQ_ENABLE, 32'h0000_0003);
    ecc_pulse(random_ecc(100));
    reset_during_transfer(1'b1, ECC_CTRL, 32'h0000_0004);
    inputs_after_reset();
    foreach (mapped_offsets[i]) begin
      if (mapped_offsets[i] >= ECC_CTRL) apb_read(mapped_offsets[i]);
    end
  endtask

  // A master that keeps a transfer through the reset breaks the reset rule of APB. The block
  // answers it in the first cycle after reset, because PREADY follows the reset, but takes no
  // write whose setup phase it did not see.
  task automatic write_through_reset(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] data);
    strobes_t none;
    none    = '{default: '0};
    rst_n   = 1'b0;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = addr;
    pwdata  = data;
    pstrb   = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    reset_for(2);
    inputs_after_reset();
    #1;
    for (int b = 0; b < BUILDS; b++) begin
      if (pready[b] !== 1'b1) begin
        $error("build %0d: first cycle after reset at 0x%03h: PREADY %b", b, addr, pready[b]);
        errors++;
      end
      check_strobes("transfer kept through reset", b, none);
    end
    @(negedge clk);
    apb_idle();
  endtask

  // A transfer whose setup phase is the first cycle after reset completes in the second.
  task automatic first_cycle_write(input int cycles, input logic [APB_ADDR_W-1:0] addr,
                                   input logic [31:0] data);
    reset_for(cycles);
    inputs_after_reset();
    apb_write(addr, data);
  endtask

  task automatic test_first_cycle_after_reset();
    write_through_reset(CTRL, 32'h0000_0005);
    apb_read(CTRL);
    write_through_reset(12'h024, 32'h0000_3000);
    apb_read(12'h024);

    first_cycle_write(1, CTRL, 32'h0000_0005);
    apb_read(CTRL);
    first_cycle_write(2, KEY1_W0, 32'h0BAD_CAFE);
    apb_read(KEY_STATUS);
    first_cycle_write(1, CACHE_INV, 32'h0000_0002);
    first_cycle_write(3, 12'h024, 32'h0000_3000);
    apb_read(12'h024);
    first_cycle_write(1, 12'h420, 32'h1357_9BDF);
    apb_read(12'h420);
    first_cycle_write(1, KEY_ZEROIZE, 32'h0000_0002);
    first_cycle_write(1, CACHE_LOCK, 32'h0000_0001);
    apb_read(CACHE_LOCK);
    first_cycle_write(1, ECC_CTRL, 32'h0000_0F04);
    apb_read(ECC_CTRL);

    // events in the first cycle after reset are recorded
    reset_for(2);
    inputs_after_reset();
    ecc_planned = no_ecc();
    ecc_planned.source[1] = ue_event(1'b0, 1'b0, 32'h0000_1238);
    ecc_planned.source[2] = ce_event(2, 1'b0);
    ecc_pulse(ecc_planned);
    apb_read(ECC_STATUS);
    apb_read(ECC_UE_ADDR);
    apb_read(ECC_CE_COUNT);
    reset_for(3);
    apb_read(BUILD);
  endtask

  // random transfers against the model
  task automatic test_random_registers(int count);
    logic [31:0] rdata[BUILDS];
    logic [APB_ADDR_W-1:0] addr;
    logic [31:0] data;
    logic [3:0] strb;
    for (int i = 0; i < count; i++) begin
      case ($urandom_range(
          0, 9
      ))
        0: addr = APB_ADDR_W'($urandom);
        1, 2: addr = APB_ADDR_W'('h400 + 4 * $urandom_range(0, 255));
        default: addr = mapped_offsets[$urandom_range(0, mapped_offsets.size()-1)];
      endcase
      data = $urandom;
      if ($urandom_range(0, 3) == 0) data[31] = 1'b1;
      strb = ($urandom_range(0, 4) == 0) ? 4'($urandom) : 4'hF;
      cfg_write_ok = 1'($urandom);
      held = 1'($urandom);
      parked = 1'($urandom);
      qstopped = 1'($urandom);
      inv_busy = 1'($urandom);
      key_loaded = 2'($urandom);
      key_zeroized = 2'($urandom);
      // a loaded slot has had its words written
      key_started = 2'($urandom) | key_loaded;

      init_busy = ($urandom_range(0, 3) == 0);

      if ($urandom_range(0, 19) == 0) fault_pulse();
      if ($urandom_range(0, 9) == 0) ecc_pulse(random_ecc(50));
      if ($urandom_range(0, 2) == 0) begin
        ecc_planned = random_ecc(40);
        apb_access(1'($urandom), addr, data, strb, EVENT_ECC, rdata);
      end else begin
        apb_access(1'($urandom), addr, data, strb, ($urandom_range(0, 15
                   ) == 0) ? EVENT_FAULT : EVENT_NONE, rdata);
      end
    end
    inputs_after_reset();
  endtask

  task automatic check_register_coverage();
    string names[] = '{"cfg_write", "dict_we", "cache_inv", "key_write", "zeroize", "init_start"};
    foreach (names[i]) begin
      if (!strobe_count.exists(names[i])) begin
        $error("no %s strobe was seen", names[i]);
        errors++;
      end
    end
  endtask

  // Bundle stream

  int seen[4][16];
  int compressed_slots;
  int stalled_cycles;
  int flushes_with_bundle;
  int delivered;

  function automatic bundle_len_t expected_len(header_t h);
    int parcels;
    parcels = 1;
    for (int s = 0; s <= int'(h.slots_m1); s++) parcels += h.cmask[s] ? 1 : 2;
    return bundle_len_t'(parcels);
  endfunction

  function automatic raw_bundle_t random_raw();
    logic [$bits(raw_bundle_t)-1:0] bits;
    raw_bundle_t r;
    header_t h;
    logic [3:0] present;
    for (int i = 0; i < $bits(raw_bundle_t); i++) bits[i] = 1'($urandom);
    r = raw_bundle_t'(bits);
    h = header_t'(r.parcels[0]);
    h.slots_m1 = 2'($urandom);
    present = 4'b0001;
    for (int s = 1; s <= int'(h.slots_m1); s++) present[s] = 1'b1;
    case ($urandom_range(
        0, 3
    ))
      0: h.cmask = 4'h0;
      1: h.cmask = present;
      default: h.cmask = 4'($urandom) & present;
    endcase
    r.parcels[0] = h;
    r.len = expected_len(h);
    r.fault = ($urandom_range(0, 9) == 0) ? fault_e'($urandom_range(1, 5)) : FAULT_NONE;
    return r;
  endfunction

  // a build without the decompressor sees the same bundle, faulted by the aligner when a slot is
  // compressed
  function automatic raw_bundle_t reduced_raw(raw_bundle_t r);
    header_t h;
    h = header_t'(r.parcels[0]);
    if ((h.cmask != 4'h0) && (r.fault == FAULT_NONE)) r.fault = FAULT_ILLEGAL;
    return r;
  endfunction

  function automatic bundle_t expand(raw_bundle_t r);
    bundle_t e;
    header_t h;
    int position;
    logic [15:0] parcel;
    e = '0;
    h = header_t'(r.parcels[0]);
    e.pc = r.pc;
    e.len = r.len;
    e.header = h;
    e.fault = r.fault;
    e.pred_next = r.pred_next;
    e.pred_taken = r.pred_taken;
    e.static_mode = r.static_mode;
    e.lbuf_en = r.lbuf_en;
    e.btb_hit = r.btb_hit;
    e.btb_way = r.btb_way;
    e.ckpt = r.ckpt;
    position = 1;
    for (int s = 0; s <= int'(h.slots_m1); s++) begin
      e.slot_valid[s] = 1'b1;
      if (h.cmask[s]) begin
        parcel = r.parcels[position];
        e.slot[s] = m_dict[parcel[15:8]] ^ {24'h0, parcel[7:0]};
        position += 1;
      end else begin
        e.slot[s] = {r.parcels[position+1], r.parcels[position]};
        position += 2;
      end
    end
    return e;
  endfunction

  // only the address and the fault code of a faulted bundle are defined
  function automatic bit bundle_matches(bundle_t seen_bundle, bundle_t expected);
    if (expected.fault != FAULT_NONE) begin
      return (seen_bundle.pc === expected.pc) && (seen_bundle.fault === expected.fault);
    end
    return seen_bundle === expected;
  endfunction

  task automatic load_dictionary();
    logic [31:0] rdata[BUILDS];
    clear_pending();
    cfg_write_ok = 1'b1;
    held = 1'b1;
    parked = 1'b0;
    qstopped = 1'b1;
    for (int i = 0; i < DICT_ENTRIES; i++) begin
      apb_write(APB_ADDR_W'('h400 + 4 * i), $urandom);
    end
    for (int i = 0; i < DICT_ENTRIES; i += 37) begin
      apb_access(1'b0, APB_ADDR_W'('h400 + 4 * i), '0, 4'h0, EVENT_NONE, rdata);
    end
    cfg_write_ok = 1'b0;
  endtask

  // Random bundles with random backpressure and flushes. Every cycle the D register's valid is
  // checked against the bundles the model holds, and every bundle taken against its expansion.
  task automatic run_stream(int cycles);
    bundle_t expected[BUILDS][$];
    raw_bundle_t offer;
    bit offering;
    bit taken;
    bit accepted;
    int ready_percent;
    int flush_percent;
    int hold_percent;

    offering = 1'b0;
    ready_percent = 100;
    flush_percent = 2;
    hold_percent = 0;
    for (int c = 0; c < cycles; c++) begin
      if (c % 200 == 0) begin
        case ($urandom_range(
            0, 4
        ))
          0: ready_percent = 100;
          1: ready_percent = 75;
          2: ready_percent = 40;
          3: ready_percent = 10;
          default: ready_percent = 0;
        endcase
        flush_percent = ($urandom_range(0, 2) == 0) ? 0 : 3;
        hold_percent  = ($urandom_range(0, 2) == 0) ? 30 : 0;
      end
      ready = ($urandom_range(0, 99) < ready_percent);
      hold  = ($urandom_range(0, 99) < hold_percent);
      flush = ($urandom_range(0, 99) < flush_percent);
      if (!offering && ($urandom_range(0, 99) < 80)) begin
        offer = random_raw();
        offering = 1'b1;
      end
      raw_valid = offering;
      for (int b = 0; b < BUILDS; b++) raw[b] = DECOMP[b] ? offer : reduced_raw(offer);
      #1;

      for (int b = 0; b < BUILDS; b++) begin
        if (out_valid[b] !== (expected[b].size() != 0)) begin
          $error("build %0d: D valid %b with %0d bundles expected", b, out_valid[b],
                 expected[b].size());
          errors++;
        end
        if (raw_ready[b] !== (!hold && (!out_valid[b] || ready))) begin
          $error("build %0d: raw ready %b with D valid %b, ready %b and hold %b", b, raw_ready[b],
                 out_valid[b], ready, hold);
          errors++;
        end
        if (load[b] !== (raw_valid && raw_ready[b] && !flush)) begin
          $error("build %0d: load %b with X valid %b, X ready %b and flush %b", b, load[b],
                 raw_valid, raw_ready[b], flush);
          errors++;
        end
        if (load[b] && !bundle_matches(load_bundle[b], expand(raw[b]))) begin
          $error("build %0d: loaded bundle at 0x%08h differs from its expansion", b, {raw[b].pc,
                                                                                      1'b0});
          errors++;
        end
        if (out_valid[b] && ready && !flush && (expected[b].size() != 0)) begin
          if (!bundle_matches(out_bundle[b], expected[b][0])) begin
            $error("build %0d: bundle at 0x%08h: seen %p, expected %p", b, {expected[b][0].pc, 1'b0
                   }, out_bundle[b], expected[b][0]);
            errors++;
          end
        end
      end

      if (out_valid[0] && !ready) stalled_cycles++;
      if (flush && (out_valid[0] || offering)) flushes_with_bundle++;
      taken = out_valid[0] && ready && !flush;
      accepted = offering && raw_ready[0] && !flush;
      @(posedge clk);

      if (flush) begin
        // the bundle in D and the one offered from X are both dropped
        for (int b = 0; b < BUILDS; b++) expected[b].delete();
        offering = 1'b0;
      end else begin
        if (taken) begin
          for (int b = 0; b < BUILDS; b++) void'(expected[b].pop_front());
          delivered++;
        end
        if (accepted) begin
          header_t h;
          h = header_t'(offer.parcels[0]);
          for (int b = 0; b < BUILDS; b++) expected[b].push_back(expand(raw[b]));
          if (offer.fault == FAULT_NONE) begin
            seen[h.slots_m1][h.cmask]++;
            for (int s = 0; s < MAX_SLOTS; s++) compressed_slots += h.cmask[s];
          end
          offering = 1'b0;
        end
      end
      @(negedge clk);
    end
    raw_valid = 1'b0;
    flush = 1'b0;
    hold = 1'b0;
  endtask

  // a reset while D holds a bundle that decode does not take
  task automatic test_reset_in_stream();
    ready = 1'b0;
    flush = 1'b0;
    raw_valid = 1'b1;
    raw[0] = random_raw();
    raw[0].fault = FAULT_NONE;
    for (int b = 1; b < BUILDS; b++) raw[b] = DECOMP[b] ? raw[0] : reduced_raw(raw[0]);
    @(negedge clk);
    raw_valid = 1'b0;
    for (int b = 0; b < BUILDS; b++) begin
      if (out_valid[b] !== 1'b1) begin
        $error("build %0d: D not loaded before the reset test", b);
        errors++;
      end
    end
    reset_for(2);
    #1;
    for (int b = 0; b < BUILDS; b++) begin
      if (out_valid[b] !== 1'b0) begin
        $error("build %0d: D valid after reset", b);
        errors++;
      end
    end
    @(negedge clk);
  endtask

  task automatic check_stream_coverage();
    int missing;
    missing = 0;
    for (int m = 0; m < 4; m++) begin
      for (int mask = 0; mask < (2 << m); mask++) begin
        if (seen[m][mask] == 0) begin
          $error("no bundle of %0d slots with compressed mask %b was delivered", m + 1, 4'(mask));
          missing++;
        end
      end
    end
    if (stalled_cycles == 0 || flushes_with_bundle == 0) begin
      $error("stream saw %0d stalled cycles and %0d flushes with a bundle", stalled_cycles,
             flushes_with_bundle);
      missing++;
    end
    errors += missing;
  endtask



  initial begin
    errors = 0;
    delivered = 0;
    compressed_slots = 0;
    stalled_cycles = 0;
    flushes_with_bundle = 0;
    apb_idle();
    inputs_after_reset();
    cfg_write_ok = 1'b0;
    fault_valid = 1'b0;
    fault_pc = '0;
    fault_code = FAULT_NONE;
    flush = 1'b0;
    exe_redirect = 1'b0;
    raw_valid = 1'b0;
    for (int b = 0; b < BUILDS; b++) raw[b] = '0;
    ready = 1'b1;
    hold  = 1'b0;
    rst_n = 1'b0;
    build_offset_list();

    @(negedge clk);
    reset_for(4);

    test_reset_values();
    test_access_types();
    test_errors();
    test_write_permission();
    test_cache_registers();
    test_key_registers();
    test_key_size_registers();
    test_fault_capture();
    test_status();
    test_ecc_registers();
    test_reset_in_transfer();
    test_first_cycle_after_reset();
    test_random_registers(RANDOM_ACCESSES);
    check_register_coverage();

    load_dictionary();
    run_stream(STREAM_CYCLES);
    test_reset_in_stream();
    load_dictionary();
    run_stream(STREAM_CYCLES);
    check_stream_coverage();

    $display("tb_regs_decomp: %0d bundles delivered, %0d compressed slots, %0d stalled cycles",
             delivered, compressed_slots, stalled_cycles);
    if (errors != 0) begin
      $fatal(1, "tb_regs_decomp: FAIL with %0d errors", errors);
    end
    $display("PASSED");
    $finish;
  end

endmodule
