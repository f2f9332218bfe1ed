// Register block (APB4 slave)
//
// Every transfer completes in its access phase with no wait state. The address is decoded in the
// setup phase and the register it selects, its read data and its access type are registered, so
// the access phase only checks the strobes and the live write permissions. Region and dictionary
// writes need the stopped and held state, and key words are refused once their slot is locked.
// A slot's key size can change only until its first key word. The ECC status bits and counters
// take error events from the fetch side, the TCM and the scrubber, and an event always wins over a
// clearing write in the same cycle. An armed dictionary swap waits for the next execute redirect,
// which we register, and the banks are exchanged in the cycle after it.
module gsi_regs
  import gsi_pkg::*;
  import gsi_ecc_pkg::*;
#(
    parameter bit                 KEYSTREAM_EN   = 1'b1,
    parameter bit                 DECOMP_EN      = 1'b1,
    parameter bit                 XIP_EN         = 1'b1,
    parameter int unsigned        TCM_BANK_BYTES = 65536,
    parameter logic        [31:0] TCM_BASE       = 32'h0000_0000
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_psel,
    input  logic                            i_penable,
    input  logic                            i_pwrite,
    input  logic           [APB_ADDR_W-1:0] i_paddr,
    input  logic           [          31:0] i_pwdata,
    input  logic           [           3:0] i_pstrb,
    input  logic           [           2:0] i_pprot,
    output logic           [          31:0] o_prdata,
    output logic                            o_pready,
    output logic                            o_pslverr,
    output region_cfg_t    [   REGIONS-1:0] o_region_cfg,
    output logic                            o_static_all,
    output logic                            o_prefetch_en,
    output logic                            o_lbuf_en,
    output logic                            o_cfg_write,
    output logic                            o_dict_we,
    output logic                            o_dict_alt,
    output logic           [DICT_IDX_W-1:0] o_dict_addr,
    output logic           [          31:0] o_dict_wdata,
    input  logic           [          31:0] i_dict_rdata,
    output logic                            o_dict_swap,
    input  logic                            i_exe_redirect,
    output logic           [   IC_WAYS-1:0] o_cache_lock,
    output logic                            o_cache_inv_valid,
    output cache_inv_t                      o_cache_inv,
    input  logic                            i_inv_busy,
    output logic                            o_key_write_valid,
    output key_write_t                      o_key_write,
    output logic           [ KEY_SLOTS-1:0] o_zeroize,
    output logic           [ KEY_SLOTS-1:0] o_key_size,
    input  logic           [ KEY_SLOTS-1:0] i_key_started,
    input  logic           [ KEY_SLOTS-1:0] i_key_loaded,
    input  logic           [ KEY_SLOTS-1:0] i_key_zeroized,
    input  logic                            i_cfg_write_ok,
    input  logic                            i_held,
    input  logic                            i_parked,
    input  logic                            i_qstopped,
    input  logic                            i_fault_valid,
    input  pc_t                             i_fault_pc,
    input  fault_e                          i_fault_code,
    output logic                            o_ecc_check,
    output logic                            o_scrub_en,
    output logic           [           3:0] o_scrub_interval,
    output logic                            o_init_start,
    input  logic                            i_init_busy,
    output logic                            o_inject_valid,
    output ecc_row_check_t                  o_inject_mask,
    input  logic                            i_inject_taken,
    input  ecc_event_t                      i_fetch_event,
    input  ecc_event_t                      i_tcm_write_event,
    input  ecc_event_t                      i_tcm_read_event,
    input  ecc_event_t                      i_scrub_event,
    input  logic                            i_scrub_pass_done,
    output logic                            o_irq
);

  // register offsets
  localparam logic [APB_ADDR_W-1:0] ID_OFFSET = 12'h000;
  localparam logic [APB_ADDR_W-1:0] BUILD_OFFSET = 12'h004;
  localparam logic [APB_ADDR_W-1:0] CTRL_OFFSET = 12'h008;
  localparam logic [APB_ADDR_W-1:0] STATUS_OFFSET = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] FAULT_ADDR_OFFSET = 12'h010;
  localparam logic [APB_ADDR_W-1:0] FAULT_INFO_OFFSET = 12'h014;
  localparam logic [APB_ADDR_W-1:0] CACHE_LOCK_OFFSET = 12'h060;
  localparam logic [APB_ADDR_W-1:0] CACHE_INV_OFFSET = 12'h064;
  localparam logic [APB_ADDR_W-1:0] CACHE_STATUS_OFFSET = 12'h068;
  localparam logic [APB_ADDR_W-1:0] KEY_STATUS_OFFSET = 12'h070;
  localparam logic [APB_ADDR_W-1:0] KEY_ZEROIZE_OFFSET = 12'h074;
  localparam logic [APB_ADDR_W-1:0] KEY_SIZE_OFFSET = 12'h078;
  localparam logic [APB_ADDR_W-1:0] KEY0_W0_OFFSET = 12'h080;
  localparam logic [APB_ADDR_W-1:0] KEY0_W1_OFFSET = 12'h084;
  localparam logic [APB_ADDR_W-1:0] KEY0_W2_OFFSET = 12'h088;
  localparam logic [APB_ADDR_W-1:0] KEY0_W3_OFFSET = 12'h08C;
  localparam logic [APB_ADDR_W-1:0] KEY1_W0_OFFSET = 12'h090;
  localparam logic [APB_ADDR_W-1:0] KEY1_W1_OFFSET = 12'h094;
  localparam logic [APB_ADDR_W-1:0] KEY1_W2_OFFSET = 12'h098;
  localparam logic [APB_ADDR_W-1:0] KEY1_W3_OFFSET = 12'h09C;
  localparam logic [APB_ADDR_W-1:0] ECC_CTRL_OFFSET = 12'h0B0;
  localparam logic [APB_ADDR_W-1:0] ECC_STATUS_OFFSET = 12'h0B4;
  localparam logic [APB_ADDR_W-1:0] ECC_CE_COUNT_OFFSET = 12'h0B8;
  localparam logic [APB_ADDR_W-1:0] ECC_UE_ADDR_OFFSET = 12'h0BC;
  localparam logic [APB_ADDR_W-1:0] ECC_INJECT_OFFSET = 12'h0C0;
  localparam logic [APB_ADDR_W-1:0] IRQ_ENABLE_OFFSET = 12'h0C4;
  localparam logic [APB_ADDR_W-1:0] DICT_CTRL_OFFSET = 12'h0C8;
  localparam logic [APB_ADDR_W-1:0] DICT_STATUS_OFFSET = 12'h0CC;

  // region block 0x020..0x05F and dictionary windows 0x400..0x7FC and 0x800..0xBFC
  localparam logic [1:0] REGION_FIRST_ROW = 2'd2;
  localparam logic [1:0] DICT_WINDOW = 2'b01;
  localparam logic [1:0] DICT_ALT_WINDOW = 2'b10;

  // register fields
  localparam logic [31:0] ID_VALUE = 32'h4753_4901;
  localparam int unsigned TCM_BANK_KIB = TCM_BANK_BYTES / 1024;
  localparam logic [31:0] BUILD_VALUE = {16'(TCM_BANK_KIB), 13'd0, XIP_EN, DECOMP_EN, KEYSTREAM_EN};
  localparam int unsigned FAULT_VALID_BIT = 31;
  localparam int unsigned KEY_ZEROIZED_LSB = 4;
  localparam logic [1:0] KEY_SHORT_LAST_WORD = 2'd2;
  localparam logic [1:0] KEY_LONG_LAST_WORD = 2'd3;
  localparam int unsigned KEY_SHORT_LAST_BITS = 16;

  typedef struct packed {
    logic lbuf_en;
    logic prefetch_en;
    logic static_all;
  } ctrl_t;

  localparam ctrl_t CTRL_RESET = '{lbuf_en: 1'b1, prefetch_en: 1'b1, static_all: 1'b0};

  // ECC_CTRL without INIT, which is a strobe and reads zero
  typedef struct packed {
    logic [3:0] interval;
    logic       scrub;
    logic       check;
  } ecc_ctrl_t;

  localparam ecc_ctrl_t ECC_CTRL_RESET = '{interval: 4'd9, scrub: 1'b1, check: 1'b1};
  localparam int unsigned ECC_INIT_BIT = 2;
  localparam int unsigned ECC_INTERVAL_LSB = 8;

  // sticky ECC_STATUS bits, also the IRQ_ENABLE bits
  localparam int unsigned ECC_FLAGS = 5;
  localparam int unsigned FLAG_TCM_CE = 0;
  localparam int unsigned FLAG_TCM_UE = 1;
  localparam int unsigned FLAG_CACHE_CE = 2;
  localparam int unsigned FLAG_CACHE_UE = 3;
  localparam int unsigned FLAG_SCRUB_PASS = 4;
  localparam int unsigned ECC_INIT_BUSY_BIT = 8;
  localparam int unsigned ECC_PASSES_W = 16;

  // event sources in the order in which they load ECC_UE_ADDR
  localparam int unsigned ECC_SOURCES = 5;
  localparam int unsigned ECC_COUNT_W = 32;
  localparam int unsigned ECC_WORDS_W = $clog2(ECC_SOURCES * ECC_EVENT_WORDS + 1);
  localparam int unsigned ECC_LOW_W = ECC_WORDS_W + 1;
  localparam int unsigned TCM_LSB = $clog2(2 * TCM_BANK_BYTES);

  typedef enum logic [1:0] {
    REGION_BASE  = 2'd0,
    REGION_LIMIT = 2'd1,
    REGION_ATTR  = 2'd2,
    REGION_NONCE = 2'd3
  } region_field_e;

  // register selected by the address, decided in the setup phase
  typedef enum logic [4:0] {
    SEL_NONE,
    SEL_READ_ONLY,
    SEL_CTRL,
    SEL_FAULT_INFO,
    SEL_REGION,
    SEL_DICT,
    SEL_CACHE_LOCK,
    SEL_CACHE_INV,
    SEL_KEY_ZEROIZE,
    SEL_KEY_SIZE,
    SEL_KEY_WORD,
    SEL_ECC_CTRL,
    SEL_ECC_STATUS,
    SEL_ECC_COUNT,
    SEL_ECC_INJECT,
    SEL_IRQ_ENABLE,
    SEL_DICT_CTRL
  } select_e;

  // decode
  logic                              access;
  logic                              setup;
  logic                              aligned;
  logic                              region_sel;
  logic                              dict_sel;
  logic                              alt_sel;
  logic           [REGION_IDX_W-1:0] region_index;
  region_field_e                     region_field;
  logic                              key_slot;
  logic           [             1:0] key_word;
  logic           [   KEY_SLOTS-1:0] key_locked;
  select_e                           select;
  logic                              removed;
  logic           [            31:0] read_data;
  select_e                           select_r;
  logic                              removed_r;
  logic                              key_slot_r;
  logic                              key_long_word_r;
  logic           [   KEY_SLOTS-1:0] key_size_change_r;
  logic                              write_r;
  logic                              full_strobe_r;
  logic                              config_write_r;
  logic                              access_due_r;
  logic                              dict_write_r;
  logic                              alt_write_r;
  logic                              swap_request_r;
  logic                              inv_request_r;
  logic           [            31:0] read_data_r;

  // response
  logic                              write_error;
  logic                              error;
  logic                              write_en;
  logic                              key_size_refused;
  logic                              dict_refused;
  logic                              swap_refused;

  // state
  ctrl_t                             ctrl_r;
  ctrl_t                             ctrl_nxt;
  region_cfg_t    [     REGIONS-1:0] region_r;
  region_cfg_t    [     REGIONS-1:0] region_nxt;
  logic           [     IC_WAYS-1:0] cache_lock_r;
  logic           [     IC_WAYS-1:0] cache_lock_nxt;
  logic                              fault_valid_r;
  logic                              fault_valid_nxt;
  pc_t                               fault_pc_r;
  pc_t                               fault_pc_nxt;
  fault_e                            fault_code_r;
  fault_e                            fault_code_nxt;
  logic           [   KEY_SLOTS-1:0] key_size_r;
  logic           [   KEY_SLOTS-1:0] key_size_nxt;

  // dictionary swap
  logic                              swap_arm;
  logic                              swap_pending_r;
  logic                              swap_pending_nxt;
  logic                              redirect_r;

  // ECC state
  ecc_ctrl_t                         ecc_ctrl_r;
  ecc_ctrl_t                         ecc_ctrl_nxt;
  logic           [   ECC_FLAGS-1:0] ecc_flags_r;
  logic           [   ECC_FLAGS-1:0] ecc_flags_nxt;
  logic           [   ECC_FLAGS-1:0] ecc_flags_set;
  logic           [   ECC_FLAGS-1:0] ecc_flags_kept;
  logic           [ECC_PASSES_W-1:0] passes_r;
  logic           [ECC_PASSES_W-1:0] passes_nxt;
  logic           [ ECC_COUNT_W-1:0] ce_count_r;
  logic           [ ECC_COUNT_W-1:0] ce_count_nxt;
  logic           [ ECC_COUNT_W-1:0] ce_count_base;
  logic           [   ECC_COUNT_W:0] ce_count_sum;
  logic           [     ECC_LOW_W:0] ce_low_sum;
  logic [ECC_COUNT_W-ECC_LOW_W-1:0] ce_high;
  logic [ECC_COUNT_W-ECC_LOW_W-1:0] ce_high_next;
  logic           [ ECC_WORDS_W-1:0] ce_words;
  logic                              ue_addr_cache_r;
  logic                              ue_addr_scrub_r;
  logic           [            28:0] ue_addr_word_r;
  logic                              ue_addr_load;
  ecc_event_t                        ue_first;
  ecc_row_check_t                    inject_r;
  ecc_row_check_t                    inject_nxt;
  logic           [   ECC_FLAGS-1:0] irq_enable_r;
  logic           [   ECC_FLAGS-1:0] irq_enable_nxt;
  logic                              irq_r;
  ecc_event_t     [ ECC_SOURCES-1:0] ecc_event;
  logic                              fault_in_tcm;

  // PREADY follows the reset input directly, so that no transfer completes during reset and the
  // first cycle after reset already has no wait state.
  assign o_pready     = i_rst_n;
  assign access       = i_psel && i_penable && i_rst_n;
  assign setup        = i_psel && !i_penable;

  assign aligned      = (i_paddr[1:0] == 2'b00);
  assign region_sel   = (i_paddr[11:7] == 5'd0) && (i_paddr[6:4] >= 3'd2) && (i_paddr[6:4] <= 3'd5);
  assign region_index = i_paddr[5:4] - REGION_FIRST_ROW;
  assign region_field = region_field_e'(i_paddr[3:2]);
  assign dict_sel     = (i_paddr[11:10] == DICT_WINDOW);
  assign alt_sel      = (i_paddr[11:10] == DICT_ALT_WINDOW);
  assign key_slot     = i_paddr[4];
  assign key_word     = i_paddr[3:2];
  assign key_locked   = i_key_loaded | i_key_zeroized;

  // address decode and read data
  always_comb begin
    read_data = '0;
    select    = SEL_NONE;

    if (!aligned) begin
      select = SEL_NONE;
    end else if (region_sel) begin
      select = SEL_REGION;
      unique case (region_field)
        REGION_BASE:  read_data = {region_r[region_index].base, 12'd0};
        REGION_LIMIT: read_data = {region_r[region_index].limit, 12'd0};
        REGION_ATTR: begin
          read_data = {
            28'd0,
            region_r[region_index].key_slot,
            region_r[region_index].encrypted,
            region_r[region_index].static_mode,
            region_r[region_index].enable
          };
        end
        REGION_NONCE: read_data = region_r[region_index].nonce;
      endcase
    end else if (dict_sel || alt_sel) begin
      select    = SEL_DICT;
      read_data = i_dict_rdata;
    end else begin
      case (i_paddr)
        ID_OFFSET: begin
          select    = SEL_READ_ONLY;
          read_data = ID_VALUE;
        end
        BUILD_OFFSET: begin
          select    = SEL_READ_ONLY;
          read_data = BUILD_VALUE;
        end
        CTRL_OFFSET: begin
          select    = SEL_CTRL;
          read_data = {29'd0, ctrl_r};
        end
        STATUS_OFFSET: begin
          select    = SEL_READ_ONLY;
          read_data = {29'd0, i_parked, i_qstopped, i_held};
        end
        FAULT_ADDR_OFFSET: begin
          select    = SEL_READ_ONLY;
          read_data = {fault_pc_r, 1'b0};
        end
        FAULT_INFO_OFFSET: begin
          select    = SEL_FAULT_INFO;
          read_data = {fault_valid_r, 28'd0, fault_code_r};
        end

        // cache
        CACHE_LOCK_OFFSET: begin
          select    = SEL_CACHE_LOCK;
          read_data = 32'(cache_lock_r);
        end
        CACHE_INV_OFFSET: select = SEL_CACHE_INV;
        CACHE_STATUS_OFFSET: begin
          select    = SEL_READ_ONLY;
          read_data = 32'(i_inv_busy);
        end

        // key slots
        KEY_STATUS_OFFSET: begin
          select = SEL_READ_ONLY;
          read_data[KEY_SLOTS-1:0] = i_key_loaded;
          read_data[KEY_ZEROIZED_LSB+:KEY_SLOTS] = i_key_zeroized;
        end
        KEY_ZEROIZE_OFFSET: select = SEL_KEY_ZEROIZE;
        KEY_SIZE_OFFSET: begin
          select = SEL_KEY_SIZE;
          read_data[KEY_SLOTS-1:0] = key_size_r;
        end
        KEY0_W0_OFFSET, KEY0_W1_OFFSET, KEY0_W2_OFFSET, KEY0_W3_OFFSET, KEY1_W0_OFFSET,
            KEY1_W1_OFFSET, KEY1_W2_OFFSET, KEY1_W3_OFFSET:
        select = SEL_KEY_WORD;

        // ECC and interrupt
        ECC_CTRL_OFFSET: begin
          select = SEL_ECC_CTRL;
          read_data[ECC_INTERVAL_LSB+:4] = ecc_ctrl_r.interval;
          read_data[1:0] = {ecc_ctrl_r.scrub, ecc_ctrl_r.check};
        end
        ECC_STATUS_OFFSET: begin
          select = SEL_ECC_STATUS;
          read_data[ECC_FLAGS-1:0] = ecc_flags_r;
          read_data[ECC_INIT_BUSY_BIT] = i_init_busy;
          read_data[31-:ECC_PASSES_W] = passes_r;
        end
        ECC_CE_COUNT_OFFSET: begin
          select    = SEL_ECC_COUNT;
          read_data = ce_count_r;
        end
        ECC_UE_ADDR_OFFSET: begin
          select    = SEL_READ_ONLY;
          read_data = {ue_addr_word_r, 1'b0, ue_addr_scrub_r, ue_addr_cache_r};
        end
        ECC_INJECT_OFFSET: begin
          select    = SEL_ECC_INJECT;
          read_data = 32'(inject_r);
        end
        IRQ_ENABLE_OFFSET: begin
          select    = SEL_IRQ_ENABLE;
          read_data = 32'(irq_enable_r);
        end

        // dictionary swap
        DICT_CTRL_OFFSET: select = SEL_DICT_CTRL;
        DICT_STATUS_OFFSET: begin
          select    = SEL_READ_ONLY;
          read_data = 32'(swap_pending_r);
        end

        default: select = SEL_NONE;
      endcase
    end

    // A removed unit's registers keep their access type but read zero and change nothing.
    removed = (!DECOMP_EN && (dict_sel || alt_sel || (i_paddr == DICT_CTRL_OFFSET)
        || (i_paddr == DICT_STATUS_OFFSET)))
        || (!XIP_EN && (i_paddr >= CACHE_LOCK_OFFSET) && (i_paddr <= CACHE_STATUS_OFFSET))
        || (!KEYSTREAM_EN && (i_paddr >= KEY_STATUS_OFFSET) && (i_paddr <= KEY1_W3_OFFSET));
    if (removed) begin
      read_data = '0;
    end
  end

  // The address, direction, strobes and write data are stable from the setup phase, so we decode
  // them there and register the result. This keeps the address decode and the dictionary read mux
  // off the PRDATA output path, and leaves the strobes a few gates from PENABLE. The configuration
  // strobe in particular restarts the front end in the same cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      select_r          <= SEL_NONE;
      removed_r         <= 1'b0;
      key_slot_r        <= 1'b0;
      key_long_word_r   <= 1'b0;
      key_size_change_r <= '0;
      write_r           <= 1'b0;
      full_strobe_r     <= 1'b0;
      config_write_r    <= 1'b0;
      dict_write_r      <= 1'b0;
      alt_write_r       <= 1'b0;
      swap_request_r    <= 1'b0;
      inv_request_r     <= 1'b0;
    end else if (setup) begin
      select_r <= select;
      removed_r <= removed;
      key_slot_r <= key_slot;
      key_long_word_r <= (key_word == KEY_LONG_LAST_WORD);
      key_size_change_r <= i_pwdata[KEY_SLOTS-1:0] ^ key_size_r;
      write_r <= i_pwrite;
      full_strobe_r <= (i_pstrb == 4'hF);
      config_write_r <= i_pwrite && (i_pstrb == 4'hF) && !removed
          && ((select == SEL_REGION) || ((select == SEL_DICT) && !alt_sel));
      dict_write_r <= i_pwrite && (i_pstrb == 4'hF) && !removed && (select == SEL_DICT) && !alt_sel;
      alt_write_r <= i_pwrite && (i_pstrb == 4'hF) && !removed && (select == SEL_DICT) && alt_sel;
      swap_request_r <= i_pwdata[0];
      inv_request_r <= (i_pwdata[1:0] != 2'b00);
    end
  end

  always_ff @(posedge i_clk) begin
    if (setup) read_data_r <= read_data;
  end

  // error response
  // The write permissions are sampled in the access phase, so a slot that locks or a park that
  // ends between setup and access is already seen. A removed unit has neither permission.
  assign key_size_refused = |(key_size_change_r & (i_key_started | i_key_zeroized));
  assign dict_refused     = swap_pending_r || (!alt_write_r && !i_cfg_write_ok);
  assign swap_refused     = swap_request_r && swap_pending_r;

  always_comb begin
    write_error = 1'b0;
    case (select_r)
      SEL_NONE:      write_error = 1'b1;
      SEL_READ_ONLY: write_error = 1'b1;
      SEL_REGION:    write_error = !full_strobe_r || !i_cfg_write_ok;
      SEL_DICT:      write_error = !full_strobe_r || (!removed_r && dict_refused);
      SEL_DICT_CTRL: write_error = !full_strobe_r || (!removed_r && swap_refused);
      SEL_KEY_SIZE:  write_error = !full_strobe_r || (!removed_r && key_size_refused);
      SEL_KEY_WORD: begin
        write_error = !full_strobe_r || (!removed_r && (key_locked[key_slot_r]
            || (key_long_word_r && !key_size_r[key_slot_r])));
      end
      default:       write_error = !full_strobe_r;
    endcase
  end

  assign error    = write_r ? write_error : (select_r == SEL_NONE);
  assign write_en = access && access_due_r && write_r && !write_error && !removed_r;

  assign o_prdata  = access ? read_data_r : '0;
  assign o_pslverr = access && error;

  // CTRL, cache locks and key sizes
  always_comb begin
    ctrl_nxt       = ctrl_r;
    cache_lock_nxt = cache_lock_r;
    key_size_nxt   = key_size_r;
    if (write_en && (select_r == SEL_CTRL)) begin
      ctrl_nxt = ctrl_t'(i_pwdata[$bits(ctrl_t)-1:0]);
    end
    if (write_en && (select_r == SEL_CACHE_LOCK)) begin
      cache_lock_nxt = i_pwdata[IC_WAYS-1:0];
    end
    if (write_en && (select_r == SEL_KEY_SIZE)) begin
      key_size_nxt = i_pwdata[KEY_SLOTS-1:0];
    end
  end

  // fault capture
  // A fault delivered in the cycle of a clearing write wins, so it is never lost.
  always_comb begin
    fault_valid_nxt = fault_valid_r;
    fault_pc_nxt    = fault_pc_r;
    fault_code_nxt  = fault_code_r;
    if (write_en && (select_r == SEL_FAULT_INFO) && i_pwdata[FAULT_VALID_BIT]) begin
      fault_valid_nxt = 1'b0;
    end
    if (i_fault_valid) begin
      fault_valid_nxt = 1'b1;
      fault_pc_nxt    = i_fault_pc;
      fault_code_nxt  = i_fault_code;
    end
  end

  // regions
  always_comb begin
    region_nxt = region_r;
    if (write_en && (select_r == SEL_REGION)) begin
      unique case (region_field)
        REGION_BASE:  region_nxt[region_index].base = i_pwdata[31:12];
        REGION_LIMIT: region_nxt[region_index].limit = i_pwdata[31:12];
        REGION_ATTR: begin
          region_nxt[region_index].enable      = i_pwdata[0];
          region_nxt[region_index].static_mode = i_pwdata[1];
          region_nxt[region_index].encrypted   = i_pwdata[2];
          region_nxt[region_index].key_slot    = i_pwdata[3];
        end
        REGION_NONCE: region_nxt[region_index].nonce = i_pwdata;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctrl_r        <= CTRL_RESET;
      region_r      <= '0;
      cache_lock_r  <= '0;
      fault_valid_r <= 1'b0;
      fault_pc_r    <= '0;
      fault_code_r  <= FAULT_NONE;
      key_size_r    <= '0;
    end else begin
      ctrl_r        <= ctrl_nxt;
      region_r      <= region_nxt;
      cache_lock_r  <= cache_lock_nxt;
      fault_valid_r <= fault_valid_nxt;
      fault_pc_r    <= fault_pc_nxt;
      fault_code_r  <= fault_code_nxt;
      key_size_r    <= key_size_nxt;
    end
  end

  // dictionary port
  // The bank select follows the live address, which the read samples in the setup phase.
  assign o_dict_we = access && access_due_r && !swap_pending_r
      && ((dict_write_r && i_cfg_write_ok) || alt_write_r);
  assign o_dict_alt = alt_sel;
  assign o_dict_addr = i_paddr[DICT_IDX_W+1:2];
  assign o_dict_wdata = i_pwdata;

  // dictionary swap
  // Only the redirect flop sees i_exe_redirect, and the exchange strobe is two flops and the reset
  // input, so no late input reaches the dictionary's enables. A pending swap refuses the write
  // that would arm it again, so arming and the exchange never meet.
  assign swap_arm = write_en && (select_r == SEL_DICT_CTRL) && swap_request_r;
  assign o_dict_swap = redirect_r && swap_pending_r && i_rst_n;

  always_comb begin
    swap_pending_nxt = swap_pending_r;
    if (o_dict_swap) swap_pending_nxt = 1'b0;
    if (swap_arm) swap_pending_nxt = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      swap_pending_r <= 1'b0;
      redirect_r     <= 1'b0;
    end else begin
      swap_pending_r <= swap_pending_nxt;
      redirect_r     <= i_exe_redirect;
    end
  end

  // cache maintenance
  assign o_cache_inv_valid = write_en && (select_r == SEL_CACHE_INV) && inv_request_r;
  assign o_cache_inv = '{inv_line: i_pwdata[0], inv_all: i_pwdata[1], line: i_pwdata[31:5]};

  // key slots
  // A zeroize of a slot that is already zeroized is not passed on, because it changes nothing.
  assign o_key_write_valid = write_en && (select_r == SEL_KEY_WORD);
  assign o_key_write.slot = key_slot;
  assign o_key_write.word = key_word;
  assign o_key_write.data = ((key_word == KEY_SHORT_LAST_WORD) && !key_size_r[key_slot]) ?
      32'(i_pwdata[KEY_SHORT_LAST_BITS-1:0]) : i_pwdata;
  assign o_zeroize = (write_en && (select_r == SEL_KEY_ZEROIZE)) ?
      (i_pwdata[KEY_SLOTS-1:0] & ~i_key_zeroized) : '0;
  assign o_key_size = key_size_r;

  // The configuration strobe restarts the front end in the cycle of the write, so it comes from
  // flops alone. APB puts the access phase in the cycle after the setup phase, and PREADY is high
  // outside reset, so a transfer completes exactly when access_due_r is set. In a reset cycle the
  // strobe can still rise, which is harmless because every state it restarts is being reset.
  assign o_cfg_write = access_due_r && config_write_r && i_cfg_write_ok
      && !(dict_write_r && swap_pending_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      access_due_r <= 1'b0;
    end else begin
      access_due_r <= setup;
    end
  end

  // ECC control
  // INIT is a strobe of the accepted write and is not stored. The TCM ignores it while an
  // initialization is pending or running.
  always_comb begin
    ecc_ctrl_nxt   = ecc_ctrl_r;
    irq_enable_nxt = irq_enable_r;
    if (write_en && (select_r == SEL_ECC_CTRL)) begin
      ecc_ctrl_nxt.check    = i_pwdata[0];
      ecc_ctrl_nxt.scrub    = i_pwdata[1];
      ecc_ctrl_nxt.interval = i_pwdata[ECC_INTERVAL_LSB+:4];
    end
    if (write_en && (select_r == SEL_IRQ_ENABLE)) begin
      irq_enable_nxt = i_pwdata[ECC_FLAGS-1:0];
    end
  end

  assign o_init_start = write_en && (select_r == SEL_ECC_CTRL) && i_pwdata[ECC_INIT_BIT];

  // error events
  // A delivered bundle with the ECC fault is the fetch side's record of an uncorrectable TCM
  // word. A cache line that is uncorrectable again on the retry also delivers it, so the array
  // is taken from the bundle's address. It comes first in the capture order, then the fetch,
  // loader write, loader read and scrub events.
  assign fault_in_tcm = (i_fault_pc[PC_W-1:TCM_LSB-1] == TCM_BASE[31:TCM_LSB]);
  assign ecc_event[0] = '{
          ce: '0,
          ue: i_fault_valid && (i_fault_code == FAULT_ECC),
          cache: !fault_in_tcm,
          scrub: 1'b0,
          word: i_fault_pc[PC_W-1:2]
      };
  assign ecc_event[1] = i_fetch_event;
  assign ecc_event[2] = i_tcm_write_event;
  assign ecc_event[3] = i_tcm_read_event;
  assign ecc_event[4] = i_scrub_event;

  always_comb begin
    ecc_flags_set = '0;
    ecc_flags_set[FLAG_SCRUB_PASS] = i_scrub_pass_done;
    ce_words = '0;
    ue_first = '0;
    for (int source = ECC_SOURCES - 1; source >= 0; source--) begin
      ce_words = ce_words + ECC_WORDS_W'(ecc_event[source].ce);
      if (ecc_event[source].ce != '0) begin
        if (ecc_event[source].cache) ecc_flags_set[FLAG_CACHE_CE] = 1'b1;
        else ecc_flags_set[FLAG_TCM_CE] = 1'b1;
      end
      if (ecc_event[source].ue) begin
        if (ecc_event[source].cache) ecc_flags_set[FLAG_CACHE_UE] = 1'b1;
        else ecc_flags_set[FLAG_TCM_UE] = 1'b1;
        ue_first = ecc_event[source];
      end
    end
  end

  // ECC_STATUS, write 1 to clear
  // An event sets its bit even in the cycle of a clearing write. The address of an uncorrectable
  // error is taken when both UE bits are clear after this cycle's write, so an error in the cycle
  // that clears them is recorded as the first one.
  always_comb begin
    ecc_flags_kept = ecc_flags_r;
    if (write_en && (select_r == SEL_ECC_STATUS)) begin
      ecc_flags_kept = ecc_flags_r & ~i_pwdata[ECC_FLAGS-1:0];
    end
    ecc_flags_nxt = ecc_flags_kept | ecc_flags_set;
    passes_nxt = passes_r + ECC_PASSES_W'(i_scrub_pass_done);
  end

  assign ue_addr_load = ue_first.ue && !ecc_flags_kept[FLAG_TCM_UE]
      && !ecc_flags_kept[FLAG_CACHE_UE];

  // corrected words, saturating
  // A clearing write starts the count again from this cycle's words. The events arrive late, so
  // they go through a short adder on the low bits alone, and its carry picks the high bits or
  // their increment, which are worked out from registers.
  assign ce_count_base = (write_en && (select_r == SEL_ECC_COUNT)) ? '0 : ce_count_r;
  assign ce_low_sum    = {1'b0, ce_count_base[ECC_LOW_W-1:0]} + (ECC_LOW_W + 1)'(ce_words);
  assign ce_high       = ce_count_base[ECC_COUNT_W-1:ECC_LOW_W];
  assign ce_high_next  = ce_high + 1'b1;
  assign ce_count_sum  = ce_low_sum[ECC_LOW_W] ? {(&ce_high), ce_high_next, ce_low_sum[ECC_LOW_W-1:0]}
                                               : {1'b0, ce_high, ce_low_sum[ECC_LOW_W-1:0]};
  assign ce_count_nxt  = ce_count_sum[ECC_COUNT_W] ? '1 : ce_count_sum[ECC_COUNT_W-1:0];

  // injection mask
  // A write in the cycle the TCM takes the old mask keeps the new one pending.
  always_comb begin
    inject_nxt = inject_r;
    if (i_inject_taken) inject_nxt = '0;
    if (write_en && (select_r == SEL_ECC_INJECT)) begin
      inject_nxt = i_pwdata[ECC_ROW_CHECK_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ecc_ctrl_r      <= ECC_CTRL_RESET;
      ecc_flags_r     <= '0;
      passes_r        <= '0;
      ce_count_r      <= '0;
      ue_addr_cache_r <= 1'b0;
      ue_addr_scrub_r <= 1'b0;
      ue_addr_word_r  <= '0;
      inject_r        <= '0;
      irq_enable_r    <= '0;
      irq_r           <= 1'b0;
    end else begin
      ecc_ctrl_r   <= ecc_ctrl_nxt;
      ecc_flags_r  <= ecc_flags_nxt;
      passes_r     <= passes_nxt;
      ce_count_r   <= ce_count_nxt;
      inject_r     <= inject_nxt;
      irq_enable_r <= irq_enable_nxt;
      irq_r        <= |(ecc_flags_nxt & irq_enable_nxt);
      if (ue_addr_load) begin
        ue_addr_cache_r <= ue_first.cache;
        ue_addr_scrub_r <= ue_first.scrub;
        ue_addr_word_r  <= ue_first.word;
      end
    end
  end

  assign o_ecc_check      = ecc_ctrl_r.check;
  assign o_scrub_en       = ecc_ctrl_r.scrub;
  assign o_scrub_interval = ecc_ctrl_r.interval;
  assign o_inject_valid   = (inject_r != '0);
  assign o_inject_mask    = inject_r;
  assign o_irq            = irq_r;

  // configuration outputs
  assign o_region_cfg     = region_r;
  assign o_static_all     = ctrl_r.static_all;
  assign o_prefetch_en    = ctrl_r.prefetch_en;
  assign o_lbuf_en        = ctrl_r.lbuf_en;
  assign o_cache_lock     = cache_lock_r;

  logic unused_inputs;
  assign unused_inputs = ^{i_pprot, TCM_BASE[TCM_LSB-1:0], ue_first.ce};

  // assertions
`ifndef SYNTHESIS
  logic [APB_ADDR_W+39:0] request;
  logic [1:0] response;
  logic [4:0] strobes;
  assign request  = {i_paddr, i_pwrite, i_pwdata, i_pstrb, i_pprot};
  assign response = {o_pready, o_pslverr};
  assign strobes  = {o_dict_we, o_cache_inv_valid, o_key_write_valid, |o_zeroize, o_init_start};

  // verilog_format: off
  a_no_ready_in_reset : assert property (@(posedge i_clk)
    !i_rst_n |-> !o_pready);

  a_setup_then_access : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_rst_n && i_psel && !i_penable) |=> (i_psel && i_penable && $stable(request)));

  a_no_strobe_in_reset : assert property (@(posedge i_clk)
    !i_rst_n |-> (strobes == '0));

  a_strobe_needs_access : assert property (@(posedge i_clk)
    (strobes != '0) |-> (access && i_pwrite && !o_pslverr));

  a_error_in_access : assert property (@(posedge i_clk)
    o_pslverr |-> (i_psel && i_penable && o_pready));

  a_response_known : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_psel && i_penable) |-> !$isunknown(response));

  a_config_write_allowed : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_cfg_write |-> i_cfg_write_ok);

  a_dict_write_is_config : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_dict_we && !o_dict_alt) |-> o_cfg_write);

  a_alt_write_no_config : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_dict_we && o_dict_alt) |-> !o_cfg_write);

  a_config_write_decoded : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_rst_n && access_due_r) |->
    (o_cfg_write == (write_en && ((select_r == SEL_REGION)
                                  || ((select_r == SEL_DICT) && !alt_sel)))));

  a_config_write_in_access : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_cfg_write |-> (i_psel && i_penable));

  a_region_write_allowed : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_rst_n && !i_cfg_write_ok) |=> $stable(region_r));

  a_key_write_unlocked : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_key_write_valid |-> !key_locked[o_key_write.slot]);

  a_key_word_of_size : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_key_write_valid && (o_key_write.word == KEY_LONG_LAST_WORD))
    |-> o_key_size[o_key_write.slot]);

  a_dict_write_not_pending : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_dict_we |-> !swap_pending_r);

  a_swap_when_armed : assert property (@(posedge i_clk)
    o_dict_swap |-> (i_rst_n && swap_pending_r && redirect_r));

  a_swap_no_write : assert property (@(posedge i_clk)
    o_dict_swap |-> !o_dict_we);

  a_arm_not_pending : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    swap_arm |-> !swap_pending_r);

  a_pending_set_by_arm : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_rst_n && !swap_pending_r && !swap_arm) |=> !swap_pending_r);

  a_pending_until_swap : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_rst_n && swap_pending_r && !o_dict_swap) |=> swap_pending_r);

  a_swap_clears_pending : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_dict_swap |=> !swap_pending_r);

  a_irq_follows_flags : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_irq == |(ecc_flags_r & irq_enable_r));

  a_event_sets_flag : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_rst_n && (ecc_flags_set != '0)) |=> ((ecc_flags_r & $past(ecc_flags_set)) == $past(ecc_flags_set)));

  a_count_saturates : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_rst_n && (ce_count_r == '1) && !(write_en && (select_r == SEL_ECC_COUNT))) |=> (ce_count_r == '1));

  a_count_never_falls : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_rst_n && !(write_en && (select_r == SEL_ECC_COUNT))) |=> (ce_count_r >= $past(ce_count_r)));

  a_ue_addr_held : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_rst_n && !ue_addr_load) |=> $stable({ue_addr_word_r, ue_addr_scrub_r, ue_addr_cache_r}));

  a_ue_addr_with_flag : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ue_addr_load |=> (ecc_flags_r[FLAG_TCM_UE] || ecc_flags_r[FLAG_CACHE_UE]));

  for (genvar slot = 0; slot < KEY_SLOTS; slot++) begin : g_key_size_assert
    a_started_size_kept : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_rst_n && (i_key_started[slot] || i_key_zeroized[slot])) |=> $stable(o_key_size[slot]));
  end

  if (!KEYSTREAM_EN) begin : g_no_keystream
    a_no_key_strobe : assert property (@(posedge i_clk)
      !o_key_write_valid && (o_zeroize == '0));

    a_no_key_size : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_key_size == '0);
  end

  if (!XIP_EN) begin : g_no_cache
    a_no_cache_strobe : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_cache_inv_valid && (o_cache_lock == '0));
  end

  if (!DECOMP_EN) begin : g_no_dict
    a_no_dict_write : assert property (@(posedge i_clk)
      !o_dict_we);

    a_no_swap : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_dict_swap && !swap_pending_r);
  end
  // verilog_format: on
`endif

endmodule
