// Unit testbench of the register block and the decompressor

module tb_regs_decomp;
  import gsi_pkg::*;

  // Build 0 is the full build. Build 1 has no decompressor, keystream or external path and uses
  // the small TCM banks.
  localparam int BUILDS = 2;
  localparam int HALF_PERIOD = 5;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam int RANDOM_ACCESSES = 3000;
  localparam int STREAM_CYCLES = 6000;

  localparam logic [31:0] ID_VALUE = 32'h4753_4901;
  localparam logic [31:0] BUILD_VALUE[BUILDS] = '{32'h0040_0007, 32'h0008_0000};
  localparam logic [2:0] CTRL_RESET = 3'b110;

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
  logic                         fault_valid;
  pc_t                          fault_pc;
  fault_e                       fault_code;

  // per build outputs
  logic        [          31:0] prdata       [BUILDS];
  logic                         pready       [BUILDS];
  logic                         pslverr      [BUILDS];
  region_cfg_t [   REGIONS-1:0] region_cfg   [BUILDS];
  logic                         static_all   [BUILDS];
  logic                         dict_we      [BUILDS];
  logic        [DICT_IDX_W-1:0] dict_addr    [BUILDS];
  logic        [          31:0] dict_wdata   [BUILDS];
  logic        [          31:0] dict_rdata   [BUILDS];

  // bundle stream
  logic                         flush;
  logic                         raw_valid;
  raw_bundle_t                  raw          [BUILDS];
  logic                         raw_ready    [BUILDS];
  logic                         out_valid    [BUILDS];
  bundle_t                      out_bundle   [BUILDS];
  logic                         ready;

  // full build
  gsi_regs #(
      .KEYSTREAM_EN  (1'b1),
      .DECOMP_EN     (1'b1),
      .XIP_EN        (1'b1),
      .TCM_BANK_BYTES(65536)
  ) u_regs (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_psel        (psel),
      .i_penable     (penable),
      .i_pwrite      (pwrite),
      .i_paddr       (paddr),
      .i_pwdata      (pwdata),
      .i_pstrb       (pstrb),
      .i_pprot       (pprot),
      .o_prdata      (prdata[0]),
      .o_pready      (pready[0]),
      .o_pslverr     (pslverr[0]),
      .o_region_cfg  (region_cfg[0]),
      .o_static_all  (static_all[0]),
      .o_dict_we     (dict_we[0]),
      .o_dict_addr   (dict_addr[0]),
      .o_dict_wdata  (dict_wdata[0]),
      .i_dict_rdata  (dict_rdata[0]),
      .i_cfg_write_ok(cfg_write_ok),
      .i_held        (held),
      .i_parked      (parked),
      .i_qstopped    (qstopped),
      .i_fault_valid (fault_valid),
      .i_fault_pc    (fault_pc),
      .i_fault_code  (fault_code)
  );

  gsi_decomp #(
      .DECOMP_EN(1'b1)
  ) u_decomp (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_flush     (flush),
      .i_raw_valid (raw_valid),
      .i_raw       (raw[0]),
      .o_raw_ready (raw_ready[0]),
      .o_valid     (out_valid[0]),
      .o_bundle    (out_bundle[0]),
      .i_ready     (ready),
      .i_dict_we   (dict_we[0]),
      .i_dict_addr (dict_addr[0]),
      .i_dict_wdata(dict_wdata[0]),
      .o_dict_rdata(dict_rdata[0])
  );

  // reduced build
  gsi_regs #(
      .KEYSTREAM_EN  (1'b0),
      .DECOMP_EN     (1'b0),
      .XIP_EN        (1'b0),
      .TCM_BANK_BYTES(8192)
  ) u_regs_reduced (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_psel        (psel),
      .i_penable     (penable),
      .i_pwrite      (pwrite),
      .i_paddr       (paddr),
      .i_pwdata      (pwdata),
      .i_pstrb       (pstrb),
      .i_pprot       (pprot),
      .o_prdata      (prdata[1]),
      .o_pready      (pready[1]),
      .o_pslverr     (pslverr[1]),
      .o_region_cfg  (region_cfg[1]),
      .o_static_all  (static_all[1]),
      .o_dict_we     (dict_we[1]),
      .o_dict_addr   (dict_addr[1]),
      .o_dict_wdata  (dict_wdata[1]),
      .i_dict_rdata  (dict_rdata[1]),
      .i_cfg_write_ok(cfg_write_ok),
      .i_held        (held),
      .i_parked      (parked),
      .i_qstopped    (qstopped),
      .i_fault_valid (fault_valid),
      .i_fault_pc    (fault_pc),
      .i_fault_code  (fault_code)
  );

  gsi_decomp #(
      .DECOMP_EN(1'b0)
  ) u_decomp_reduced (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_flush     (flush),
      .i_raw_valid (raw_valid),
      .i_raw       (raw[1]),
      .o_raw_ready (raw_ready[1]),
      .o_valid     (out_valid[1]),
      .o_bundle    (out_bundle[1]),
      .i_ready     (ready),
      .i_dict_we   (dict_we[1]),
      .i_dict_addr (dict_addr[1]),
      .i_dict_wdata(dict_wdata[1]),
      .o_dict_rdata(dict_rdata[1])
  );

  // register model, written from the register map

  logic        [        2:0] m_ctrl;
  region_cfg_t [REGIONS-1:0] m_region;
  logic                      m_fault_valid;
  pc_t                       m_fault_pc;
  fault_e                    m_fault_code;
  logic        [       31:0] m_dict        [DICT_ENTRIES];
  bit                        m_dict_known  [DICT_ENTRIES];

  function automatic void model_reset();
    m_ctrl        = CTRL_RESET;
    m_region      = '0;
    m_fault_valid = 1'b0;
    m_fault_pc    = '0;
    m_fault_code  = FAULT_NONE;
    // The dictionary keeps no defined value across a reset.
    for (int i = 0; i < DICT_ENTRIES; i++) m_dict_known[i] = 1'b0;
  endfunction

  function automatic bit is_removed(logic [APB_ADDR_W-1:0] addr);
    case (addr)
      12'h060, 12'h064, 12'h068, 12'h070, 12'h074, 12'h080, 12'h084, 12'h088, 12'h090, 12'h094,
          12'h098:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function automatic bit is_region(logic [APB_ADDR_W-1:0] addr);
    return (addr >= 12'h020) && (addr <= 12'h05F);
  endfunction

  function automatic bit is_dict(logic [APB_ADDR_W-1:0] addr);
    return (addr >= 12'h400) && (addr <= 12'h7FF);
  endfunction

  // expected read: data, error, and whether the data is defined
  function automatic void model_read(input int build, input logic [APB_ADDR_W-1:0] addr,
                                     output logic [31:0] data, output bit error,
                                     output bit defined);
    int n;
    data    = '0;
    error   = 1'b0;
    defined = 1'b1;
    if (addr[1:0] != 2'b00) begin
      error = 1'b1;
    end else if (is_dict(addr)) begin
      if (build == 0) begin
        data    = m_dict[addr[9:2]];
        defined = m_dict_known[addr[9:2]];
      end
    end else if (is_region(addr)) begin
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
    end else if (is_removed(addr)) begin
      data = '0;
    end else begin
      case (addr)
        12'h000: data = ID_VALUE;
        12'h004: data = BUILD_VALUE[build];
        12'h008: data = {29'h0, m_ctrl};
        // PARKED has no input at this level and reads 0
        12'h00C: data = {29'h0, parked, qstopped, held};
        12'h010: data = {m_fault_pc, 1'b0};
        12'h014: data = {m_fault_valid, 28'h0, m_fault_code};
        default: error = 1'b1;
      endcase
    end
  endfunction

  // expected write error; with apply set the write is applied to the model
  function automatic bit model_write(input int build, input logic [APB_ADDR_W-1:0] addr,
                                     input logic [31:0] data, input logic [3:0] strb,
                                     input bit apply);
    int n;
    bit mapped;
    bit removed;
    bit writable;
    bit guarded;
    mapped   = 1'b1;
    removed  = 1'b0;
    writable = 1'b0;
    guarded  = 1'b0;
    if (addr[1:0] != 2'b00) begin
      mapped = 1'b0;
    end else if (is_dict(addr)) begin
      removed  = (build != 0);
      writable = 1'b1;
      guarded  = 1'b1;
    end else if (is_region(addr)) begin
      writable = 1'b1;
      guarded  = 1'b1;
    end else if (is_removed(addr)) begin
      removed = 1'b1;
    end else begin
      case (addr)
        12'h000, 12'h004, 12'h00C, 12'h010: writable = 1'b0;
        12'h008, 12'h014: writable = 1'b1;
        default: mapped = 1'b0;
      endcase
    end

    if (!mapped) return 1'b1;
    if (removed) return 1'b0;
    if (!writable || (strb != 4'hF) || (guarded && !cfg_write_ok)) return 1'b1;
    if (!apply) return 1'b0;

    if (is_dict(addr)) begin
      m_dict[addr[9:2]]       = data;
      m_dict_known[addr[9:2]] = 1'b1;
    end else if (is_region(addr)) begin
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
    end else if (addr == 12'h008) begin
      m_ctrl = data[2:0];
    end else if ((addr == 12'h014) && data[31]) begin
      m_fault_valid = 1'b0;
    end
    return 1'b0;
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
      if (static_all[b] !== m_ctrl[0]) begin
        $error("%s: build %0d STATIC_ALL output %b, expected %b", where, b, static_all[b],
               m_ctrl[0]);
        errors++;
      end
    end
  endtask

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
  // so that transfers can follow back to back. With fault_in_access a fault is delivered in the
  // cycle of the access phase.
  task automatic apb_access(input bit write, input logic [APB_ADDR_W-1:0] addr,
                            input logic [31:0] data, input logic [3:0] strb,
                            input bit fault_in_access, output logic [31:0] rdata[BUILDS]);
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
    if (fault_in_access) begin
      fault_valid = 1'b1;
      fault_pc    = pc_t'({$urandom, $urandom});
      fault_code  = fault_e'($urandom_range(1, 5));
    end
    #1;

    for (int b = 0; b < BUILDS; b++) begin
      rdata[b] = prdata[b];
      if (pready[b] !== 1'b1) begin
        $error("build %0d: PREADY %b in an access phase at 0x%03h", b, pready[b], addr);
        errors++;
      end
      if (write) begin
        expected_error = model_write(b, addr, data, strb, 1'b0);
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
    end

    // both builds agree on everything but the dictionary
    if (write) void'(model_write(0, addr, data, strb, 1'b1));
    if (fault_valid) model_capture();

    @(negedge clk);
    fault_valid = 1'b0;
    apb_idle();
    check_config_outputs("after an APB transfer");
  endtask

  task automatic apb_write(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] data);
    logic [31:0] rdata[BUILDS];
    apb_access(1'b1, addr, data, 4'hF, 1'b0, rdata);
  endtask

  task automatic apb_read(input logic [APB_ADDR_W-1:0] addr);
    logic [31:0] rdata[BUILDS];
    apb_access(1'b0, addr, '0, 4'h0, 1'b0, rdata);
  endtask

  // a fault delivered with no transfer in the same cycle
  task automatic fault_pulse();
    fault_valid = 1'b1;
    fault_pc    = pc_t'({$urandom, $urandom});
    fault_code  = fault_e'($urandom_range(1, 5));
    @(negedge clk);
    model_capture();
    fault_valid = 1'b0;
  endtask

  task automatic reset_for(int cycles);
    rst_n = 1'b0;
    repeat (cycles) begin
      #1;
      for (int b = 0; b < BUILDS; b++) begin
        if (pready[b] !== 1'b0) begin
          $error("build %0d: PREADY %b during reset", b, pready[b]);
          errors++;
        end
      end
      @(negedge clk);
    end
    rst_n = 1'b1;
    model_reset();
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
        12'h080,
        12'h084,
        12'h088,
        12'h090,
        12'h094,
        12'h098
    };
    foreach (fixed[i]) mapped_offsets.push_back(fixed[i]);
    for (int a = 'h20; a < 'h60; a += 4) mapped_offsets.push_back(APB_ADDR_W'(a));
  endtask

  // every word offset read after reset, both builds
  task automatic test_reset_values();
    logic [31:0] rdata[BUILDS];
    for (int a = 0; a < 'h1000; a += 4) begin
      if (is_dict(APB_ADDR_W'(a))) continue;
      apb_access(1'b0, APB_ADDR_W'(a), '0, 4'h0, 1'b0, rdata);
    end
    // the reset values once more, spelled out
    apb_access(1'b0, 12'h000, '0, 4'h0, 1'b0, rdata);
    if (rdata[0] !== 32'h4753_4901 || rdata[1] !== 32'h4753_4901) begin
      $error("ID reads %h / %h", rdata[0], rdata[1]);
      errors++;
    end
    apb_access(1'b0, 12'h004, '0, 4'h0, 1'b0, rdata);
    if (rdata[0] !== 32'h0040_0007 || rdata[1] !== 32'h0008_0000) begin
      $error("BUILD reads %h / %h", rdata[0], rdata[1]);
      errors++;
    end
    apb_access(1'b0, 12'h008, '0, 4'h0, 1'b0, rdata);
    if (rdata[0] !== 32'h0000_0006 || rdata[1] !== 32'h0000_0006) begin
      $error("CTRL reads %h / %h after reset", rdata[0], rdata[1]);
      errors++;
    end
  endtask

  // every offset type: write all ones, read back, write zero, read back
  task automatic test_access_types();
    cfg_write_ok = 1'b1;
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
  endtask

  // error responses, one case each
  task automatic test_errors();
    logic [31:0] rdata[BUILDS];

    // unaligned, unmapped and outside the map
    foreach (mapped_offsets[i]) begin
      apb_access(1'b0, mapped_offsets[i] | 12'h001, '0, 4'h0, 1'b0, rdata);
      apb_access(1'b1, mapped_offsets[i] | 12'h002, 32'h1, 4'hF, 1'b0, rdata);
    end
    apb_access(1'b0, 12'h7FE, '0, 4'h0, 1'b0, rdata);
    apb_access(1'b1, 12'h018, 32'h1, 4'hF, 1'b0, rdata);
    apb_access(1'b0, 12'h01C, '0, 4'h0, 1'b0, rdata);
    apb_access(1'b1, 12'h08C, 32'h1, 4'hF, 1'b0, rdata);
    apb_access(1'b1, 12'h3FC, 32'h1, 4'hF, 1'b0, rdata);
    apb_access(1'b1, 12'h800, 32'h1, 4'hF, 1'b0, rdata);
    apb_access(1'b0, 12'hFFC, '0, 4'h0, 1'b0, rdata);

    // writes to read-only registers
    apb_write(12'h000, 32'h0);
    apb_write(12'h004, 32'h0);
    apb_write(12'h00C, 32'h7);
    apb_write(12'h010, 32'hFFFF_FFFF);
    apb_read(12'h000);

    // partial strobes, including removed registers, which never answer with an error
    cfg_write_ok = 1'b1;
    apb_access(1'b1, 12'h008, 32'h1, 4'h1, 1'b0, rdata);
    apb_access(1'b1, 12'h008, 32'h1, 4'h0, 1'b0, rdata);
    apb_access(1'b1, 12'h014, 32'h8000_0000, 4'h8, 1'b0, rdata);
    apb_access(1'b1, 12'h020, 32'hFFFF_F000, 4'hE, 1'b0, rdata);
    apb_access(1'b1, 12'h404, 32'h1234_5678, 4'h7, 1'b0, rdata);
    apb_access(1'b1, 12'h060, 32'h3, 4'h1, 1'b0, rdata);
    apb_access(1'b1, 12'h080, 32'h3, 4'h3, 1'b0, rdata);
    apb_read(12'h008);
    apb_read(12'h020);
    apb_read(12'h404);
  endtask

  // region and dictionary writes with and without the allowed state
  task automatic test_write_permission();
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
    // CTRL and FAULT_INFO do not depend on the state
    apb_write(12'h008, 32'h1);
    apb_read(12'h008);
    cfg_write_ok = 1'b1;
    apb_write(12'h038, 32'h0000_0005);
    apb_read(12'h038);
  endtask

  // fault capture and write-one-to-clear
  task automatic test_fault_capture();
    logic [31:0] rdata[BUILDS];
    fault_pulse();
    apb_read(12'h010);
    apb_read(12'h014);
    apb_write(12'h014, 32'h7FFF_FFFF);
    apb_read(12'h014);
    apb_write(12'h014, 32'h8000_0000);
    apb_read(12'h014);
    apb_read(12'h010);
    fault_pulse();
    fault_pulse();
    apb_read(12'h010);
    // a fault in the cycle of the clearing write stays
    apb_access(1'b1, 12'h014, 32'h8000_0000, 4'hF, 1'b1, rdata);
    apb_read(12'h014);
    apb_read(12'h010);
    // a fault in the cycle of a read is seen on the next read
    apb_access(1'b0, 12'h010, '0, 4'h0, 1'b1, rdata);
    apb_read(12'h010);
    apb_read(12'h014);
  endtask

  // A reset in the access phase of a write: PREADY stays low, nothing is written, no error is
  // answered, and the master gives up the transfer.
  task automatic reset_during_write(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] data);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = addr;
    pwdata  = data;
    pstrb   = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    rst_n   = 1'b0;
    #1;
    for (int b = 0; b < BUILDS; b++) begin
      if (pready[b] !== 1'b0 || pslverr[b] !== 1'b0 || dict_we[b] !== 1'b0) begin
        $error("build %0d: reset in the access phase at 0x%03h: PREADY %b PSLVERR %b dict write %b",
               b, addr, pready[b], pslverr[b], dict_we[b]);
        errors++;
      end
    end
    @(negedge clk);
    apb_idle();
    reset_for(2);
  endtask

  task automatic test_reset_in_transfer();
    cfg_write_ok = 1'b1;
    apb_write(12'h040, 32'h0005_5000);
    apb_write(12'h008, 32'h0000_0001);
    reset_during_write(12'h044, 32'h0007_7000);
    apb_read(12'h040);
    apb_read(12'h044);
    apb_read(12'h008);
    cfg_write_ok = 1'b1;
    reset_during_write(12'h000, 32'h0);
    reset_during_write(12'h018, 32'h0);
    reset_during_write(12'h410, 32'h5555_AAAA);
    apb_read(12'h000);
  endtask

  // A transfer whose access phase waits through the end of reset completes in the first cycle
  // after it, and a transfer started in that cycle completes in the next.
  task automatic test_first_cycle_after_reset();
    logic [31:0] rdata[BUILDS];
    rst_n   = 1'b0;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = 12'h008;
    pwdata  = 32'h0000_0005;
    pstrb   = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    reset_for(2);
    #1;
    for (int b = 0; b < BUILDS; b++) begin
      if (pready[b] !== 1'b1 || pslverr[b] !== 1'b0) begin
        $error("build %0d: first cycle after reset: PREADY %b PSLVERR %b", b, pready[b],
               pslverr[b]);
        errors++;
      end
    end
    void'(model_write(0, 12'h008, 32'h5, 4'hF, 1'b1));
    @(negedge clk);
    apb_idle();
    apb_read(12'h008);

    reset_for(3);
    apb_access(1'b0, 12'h004, '0, 4'h0, 1'b0, rdata);
    reset_for(1);
    cfg_write_ok = 1'b1;
    apb_write(12'h020, 32'h0000_1000);
    apb_read(12'h020);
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
      if ($urandom_range(0, 19) == 0) fault_pulse();
      apb_access(1'($urandom), addr, data, strb, $urandom_range(0, 15) == 0, rdata);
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

  // the reduced build sees the same bundle, faulted by the aligner when a slot is compressed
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
    cfg_write_ok = 1'b1;
    held = 1'b1;
    parked = 1'b0;
    qstopped = 1'b1;
    for (int i = 0; i < DICT_ENTRIES; i++) begin
      apb_write(APB_ADDR_W'('h400 + 4 * i), $urandom);
    end
    for (int i = 0; i < DICT_ENTRIES; i += 37) begin
      apb_access(1'b0, APB_ADDR_W'('h400 + 4 * i), '0, 4'h0, 1'b0, rdata);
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

    offering = 1'b0;
    ready_percent = 100;
    flush_percent = 2;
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
      end
      ready = ($urandom_range(0, 99) < ready_percent);
      flush = ($urandom_range(0, 99) < flush_percent);
      if (!offering && ($urandom_range(0, 99) < 80)) begin
        offer = random_raw();
        offering = 1'b1;
      end
      raw_valid = offering;
      raw[0] = offer;
      raw[1] = reduced_raw(offer);
      #1;

      for (int b = 0; b < BUILDS; b++) begin
        if (out_valid[b] !== (expected[b].size() != 0)) begin
          $error("build %0d: D valid %b with %0d bundles expected", b, out_valid[b],
                 expected[b].size());
          errors++;
        end
        if (raw_ready[b] !== (!out_valid[b] || ready)) begin
          $error("build %0d: raw ready %b with D valid %b and ready %b", b, raw_ready[b],
                 out_valid[b], ready);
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
          expected[0].push_back(expand(offer));
          expected[1].push_back(expand(reduced_raw(offer)));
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
  endtask

  // a reset while D holds a bundle that decode does not take
  task automatic test_reset_in_stream();
    ready = 1'b0;
    flush = 1'b0;
    raw_valid = 1'b1;
    raw[0] = random_raw();
    raw[0].fault = FAULT_NONE;
    raw[1] = reduced_raw(raw[0]);
    @(negedge clk);
    raw_valid = 1'b0;
    if (out_valid[0] !== 1'b1 || out_valid[1] !== 1'b1) begin
      $error("D not loaded before the reset test");
      errors++;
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
    cfg_write_ok = 1'b0;
    held = 1'b0;
    parked = 1'b0;
    qstopped = 1'b0;
    fault_valid = 1'b0;
    fault_pc = '0;
    fault_code = FAULT_NONE;
    flush = 1'b0;
    raw_valid = 1'b0;
    raw[0] = '0;
    raw[1] = '0;
    ready = 1'b1;
    rst_n = 1'b0;
    build_offset_list();

    @(negedge clk);
    reset_for(4);

    test_reset_values();
    test_access_types();
    test_errors();
    test_write_permission();
    test_fault_capture();
    test_reset_in_transfer();
    test_first_cycle_after_reset();
    test_random_registers(RANDOM_ACCESSES);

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
