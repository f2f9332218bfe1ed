// Key slots of both sizes: a slot loads after its three or four words, a loaded or zeroized slot
// stays locked until reset with its key unchanged, and the register block fixes a slot's size
// from its first word
module keystream_slots
  import gsi_pkg::*;
(
    input logic                        i_clk,
    input logic                        i_rst_n,
    input logic                        i_key_write_valid,
    input key_write_t                  i_key_write,
    input logic       [ KEY_SLOTS-1:0] i_zeroize,
    input logic                        i_issue_valid,
    input xread_t                      i_issue,
    input logic                        i_psel,
    input logic                        i_penable,
    input logic                        i_pwrite,
    input logic       [APB_ADDR_W-1:0] i_paddr,
    input logic       [          31:0] i_pwdata,
    input logic       [           3:0] i_pstrb
);

  // The engine takes free key writes and zeroizes, and its key sizes from the register block,
  // which sees the engine's slot state. The register block's own key writes are only checked. Key
  // writes and zeroizes are APB writes too, so none comes in the access phase of another transfer.
  logic        [ KEY_SLOTS-1:0]                 key_size;
  logic        [ KEY_SLOTS-1:0]                 key_started;
  logic        [ KEY_SLOTS-1:0]                 key_loaded;
  logic        [ KEY_SLOTS-1:0]                 key_zeroized;
  logic        [    XREADS-1:0][LINE_BEATS-1:0] entry_done;
  logic        [    XREADS-1:0][LINE_BEATS-1:0] entry_killed;
  beat_t       [    XREADS-1:0][LINE_BEATS-1:0] entry_data;
  logic        [          31:0]                 prdata;
  logic                                         pready;
  logic                                         pslverr;
  region_cfg_t [   REGIONS-1:0]                 region_cfg;
  logic                                         static_all;
  logic                                         prefetch_en;
  logic                                         lbuf_en;
  logic                                         cfg_write;
  logic                                         dict_we;
  logic        [DICT_IDX_W-1:0]                 dict_addr;
  logic        [          31:0]                 dict_wdata;
  logic        [   IC_WAYS-1:0]                 cache_lock;
  logic                                         cache_inv_valid;
  cache_inv_t                                   cache_inv;
  logic                                         regs_key_write_valid;
  key_write_t                                   regs_key_write;
  logic        [ KEY_SLOTS-1:0]                 regs_zeroize;

  gsi_keystream u_dut (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_key_write_valid(i_key_write_valid),
      .i_key_write      (i_key_write),
      .i_zeroize        (i_zeroize),
      .i_key_size       (key_size),
      .o_key_started    (key_started),
      .o_key_loaded     (key_loaded),
      .o_key_zeroized   (key_zeroized),
      .i_issue_valid    (i_issue_valid),
      .i_issue          (i_issue),
      .o_entry_done     (entry_done),
      .o_entry_killed   (entry_killed),
      .o_entry_data     (entry_data)
  );

  gsi_regs u_regs (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_psel           (i_psel),
      .i_penable        (i_penable),
      .i_pwrite         (i_pwrite),
      .i_paddr          (i_paddr),
      .i_pwdata         (i_pwdata),
      .i_pstrb          (i_pstrb),
      .i_pprot          (3'd0),
      .o_prdata         (prdata),
      .o_pready         (pready),
      .o_pslverr        (pslverr),
      .o_region_cfg     (region_cfg),
      .o_static_all     (static_all),
      .o_prefetch_en    (prefetch_en),
      .o_lbuf_en        (lbuf_en),
      .o_cfg_write      (cfg_write),
      .o_dict_we        (dict_we),
      .o_dict_alt       (),
      .o_dict_addr      (dict_addr),
      .o_dict_wdata     (dict_wdata),
      .i_dict_rdata     (32'd0),
      .o_dict_swap      (),
      .i_exe_redirect   (1'b0),
      .o_cache_lock     (cache_lock),
      .o_cache_inv_valid(cache_inv_valid),
      .o_cache_inv      (cache_inv),
      .i_inv_busy       (1'b0),
      .o_key_write_valid(regs_key_write_valid),
      .o_key_write      (regs_key_write),
      .o_zeroize        (regs_zeroize),
      .o_key_size       (key_size),
      .i_key_started    (key_started),
      .i_key_loaded     (key_loaded),
      .i_key_zeroized   (key_zeroized),
      .i_cfg_write_ok   (1'b0),
      .i_held           (1'b0),
      .i_parked         (1'b0),
      .i_qstopped       (1'b0),
      .i_fault_valid    (1'b0),
      .i_fault_pc       ('0),
      .i_fault_code     (FAULT_NONE),
      .o_ecc_check      (),
      .o_scrub_en       (),
      .o_scrub_interval (),
      .o_init_start     (),
      .i_init_busy      (1'b0),
      .o_inject_valid   (),
      .o_inject_mask    (),
      .i_inject_taken   (1'b0),
      .i_fetch_event    ('0),
      .i_tcm_write_event('0),
      .i_tcm_read_event ('0),
      .i_scrub_event    ('0),
      .i_scrub_pass_done(1'b0),
      .o_irq            ()
  );

  // reset in the first cycle
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  // APB: the access phase follows the setup phase with the same request
  logic                  setup_r;
  logic [APB_ADDR_W-1:0] paddr_r;
  logic                  pwrite_r;
  logic [          31:0] pwdata_r;
  logic [           3:0] pstrb_r;

  always_ff @(posedge i_clk) begin
    setup_r  <= i_rst_n && i_psel && !i_penable;
    paddr_r  <= i_paddr;
    pwrite_r <= i_pwrite;
    pwdata_r <= i_pwdata;
    pstrb_r  <= i_pstrb;
  end

  always_comb begin
    if (init_r) assume (!i_rst_n);
    if (i_psel && i_penable) assume (!i_key_write_valid && (i_zeroize == '0));
    if (!init_r && setup_r) begin
      assume (i_psel && i_penable);
      assume ((i_paddr == paddr_r) && (i_pwrite == pwrite_r) && (i_pwdata == pwdata_r)
              && (i_pstrb == pstrb_r));
    end
  end

  // key slots as the interface describes them, k127..k0 or k79..k0
  logic [KEY_SLOTS-1:0][127:0] model_key_r;
  logic [KEY_SLOTS-1:0][  3:0] model_words_r;
  logic [KEY_SLOTS-1:0]        model_zeroized_r;
  logic [KEY_SLOTS-1:0]        model_loaded;
  logic                        word_of_size;

  always_comb begin
    for (int slot = 0; slot < KEY_SLOTS; slot++) begin
      model_loaded[slot] = !model_zeroized_r[slot] && (key_size[slot] ?
          (model_words_r[slot] == 4'b1111) : (model_words_r[slot][2:0] == 3'b111));
    end
  end

  assign word_of_size = key_size[i_key_write.slot] || (i_key_write.word != 2'd3);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      model_key_r      <= '0;
      model_words_r    <= '0;
      model_zeroized_r <= '0;
    end else begin
      if (i_key_write_valid && !model_loaded[i_key_write.slot]
          && !model_zeroized_r[i_key_write.slot] && word_of_size) begin
        case (i_key_write.word)
          2'd0: model_key_r[i_key_write.slot][31:0] <= i_key_write.data;
          2'd1: model_key_r[i_key_write.slot][63:32] <= i_key_write.data;
          2'd2: begin
            if (key_size[i_key_write.slot]) begin
              model_key_r[i_key_write.slot][95:64] <= i_key_write.data;
            end else begin
              model_key_r[i_key_write.slot][79:64] <= i_key_write.data[15:0];
            end
          end
          default: model_key_r[i_key_write.slot][127:96] <= i_key_write.data;
        endcase
        model_words_r[i_key_write.slot][i_key_write.word] <= 1'b1;
      end
      for (int slot = 0; slot < KEY_SLOTS; slot++) begin
        if (i_zeroize[slot]) begin
          model_key_r[slot]      <= '0;
          model_words_r[slot]    <= '0;
          model_zeroized_r[slot] <= 1'b1;
        end
      end
    end
  end

  // the engine holds an 80-bit key in its top 80 bits
  function automatic key_t engine_key(logic [127:0] key, logic size);
    return size ? key : {key[79:0], 48'd0};
  endfunction

  // the previous cycle as seen at the ports
  logic                 run_r;
  logic [KEY_SLOTS-1:0] locked_r;
  logic [KEY_SLOTS-1:0] loaded_r;
  logic [KEY_SLOTS-1:0] zeroize_r;
  logic [KEY_SLOTS-1:0] fixed_r;
  logic [KEY_SLOTS-1:0] size_r;
  key_t [KEY_SLOTS-1:0] key_r;

  always_ff @(posedge i_clk) begin
    run_r     <= i_rst_n;
    locked_r  <= key_loaded | key_zeroized;
    loaded_r  <= key_loaded;
    zeroize_r <= i_zeroize;
    fixed_r   <= key_started | key_zeroized;
    size_r    <= key_size;
    key_r     <= u_dut.key_r;
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n && !init_r) begin
      for (int slot = 0; slot < KEY_SLOTS; slot++) begin
        // loaded after the words of the slot's size, as the model says
        assert (key_loaded[slot] == model_loaded[slot]);
        assert (key_zeroized[slot] == model_zeroized_r[slot]);
        assert (key_started[slot] == (model_words_r[slot] != '0));
        if (key_loaded[slot]) begin
          assert (u_dut.key_r[slot] == engine_key(model_key_r[slot], key_size[slot]));
        end

        // locked until reset, key kept, zeroized key cleared
        if (run_r && locked_r[slot]) begin
          assert (key_loaded[slot] || key_zeroized[slot]);
        end
        if (run_r && loaded_r[slot] && !zeroize_r[slot]) begin
          assert (u_dut.key_r[slot] == key_r[slot]);
        end
        if (key_zeroized[slot]) begin
          assert (!key_loaded[slot]);
          assert (u_dut.key_r[slot] == '0);
        end

        // the size of a started or zeroized slot never changes
        if (run_r && fixed_r[slot]) begin
          assert (key_size[slot] == size_r[slot]);
        end
      end

      // the register block passes no word to a locked slot and no fourth word to an 80-bit slot
      if (regs_key_write_valid) begin
        assert (!key_loaded[regs_key_write.slot] && !key_zeroized[regs_key_write.slot]);
        assert ((regs_key_write.word != 2'd3) || key_size[regs_key_write.slot]);
      end
    end
  end

endmodule
