// Register block (APB4 slave)
//
// Every transfer completes in its access phase with no wait state: read data and the error
// response are decoded combinationally from the address, and writes take effect at the end of
// the access phase. Region and dictionary writes are refused with an error unless the front end
// is stopped and held. Registers of units that are not part of the build read 0 and ignore writes.
module gsi_regs
  import gsi_pkg::*;
#(
    parameter bit                 KEYSTREAM_EN   = 1'b1,
    parameter bit                 DECOMP_EN      = 1'b1,
    parameter bit                 XIP_EN         = 1'b1,
    parameter int unsigned        TCM_BANK_BYTES = 65536,
    parameter logic        [31:0] TCM_BASE       = 32'h0000_0000
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_psel,
    input  logic                         i_penable,
    input  logic                         i_pwrite,
    input  logic        [APB_ADDR_W-1:0] i_paddr,
    input  logic        [          31:0] i_pwdata,
    input  logic        [           3:0] i_pstrb,
    input  logic        [           2:0] i_pprot,
    output logic        [          31:0] o_prdata,
    output logic                         o_pready,
    output logic                         o_pslverr,
    output region_cfg_t [   REGIONS-1:0] o_region_cfg,
    output logic                         o_static_all,
    output logic                         o_dict_we,
    output logic        [DICT_IDX_W-1:0] o_dict_addr,
    output logic        [          31:0] o_dict_wdata,
    input  logic        [          31:0] i_dict_rdata,
    input  logic                         i_cfg_write_ok,
    input  logic                         i_held,
    input  logic                         i_parked,
    input  logic                         i_qstopped,
    input  logic                         i_fault_valid,
    input  pc_t                          i_fault_pc,
    input  fault_e                       i_fault_code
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
  localparam logic [APB_ADDR_W-1:0] KEY0_W0_OFFSET = 12'h080;
  localparam logic [APB_ADDR_W-1:0] KEY0_W1_OFFSET = 12'h084;
  localparam logic [APB_ADDR_W-1:0] KEY0_W2_OFFSET = 12'h088;
  localparam logic [APB_ADDR_W-1:0] KEY1_W0_OFFSET = 12'h090;
  localparam logic [APB_ADDR_W-1:0] KEY1_W1_OFFSET = 12'h094;
  localparam logic [APB_ADDR_W-1:0] KEY1_W2_OFFSET = 12'h098;

  // region block 0x020..0x05F and dictionary window 0x400..0x7FC
  localparam logic [1:0] REGION_FIRST_ROW = 2'd2;
  localparam logic [1:0] DICT_WINDOW = 2'b01;

  // register fields
  localparam logic [31:0] ID_VALUE = 32'h4753_4901;
  localparam int unsigned TCM_BANK_KIB = TCM_BANK_BYTES / 1024;
  localparam logic [31:0] BUILD_VALUE = {16'(TCM_BANK_KIB), 13'd0, XIP_EN, DECOMP_EN, KEYSTREAM_EN};
  localparam int unsigned FAULT_VALID_BIT = 31;

  typedef struct packed {
    logic lbuf_en;
    logic prefetch_en;
    logic static_all;
  } ctrl_t;

  localparam ctrl_t CTRL_RESET = '{lbuf_en: 1'b1, prefetch_en: 1'b1, static_all: 1'b0};

  typedef enum logic [1:0] {
    REGION_BASE  = 2'd0,
    REGION_LIMIT = 2'd1,
    REGION_ATTR  = 2'd2,
    REGION_NONCE = 2'd3
  } region_field_e;

  // decode results
  logic                             access;
  logic                             aligned;
  logic                             mapped;
  logic                             writable;
  logic                             removed;
  logic                             guarded;
  logic                             write_error;
  logic                             error;
  logic                             write_en;
  logic                             region_sel;
  logic                             dict_sel;
  logic          [REGION_IDX_W-1:0] region_index;
  region_field_e                    region_field;
  logic          [            31:0] read_data;
  logic                             setup;

  // decode registered in the setup phase
  logic          [            31:0] read_data_r;
  logic                             mapped_r;
  logic                             writable_r;
  logic                             removed_r;
  logic                             guarded_r;

  // state
  ctrl_t                            ctrl_r;
  ctrl_t                            ctrl_nxt;
  region_cfg_t   [     REGIONS-1:0] region_r;
  region_cfg_t   [     REGIONS-1:0] region_nxt;
  logic                             fault_valid_r;
  logic                             fault_valid_nxt;
  pc_t                              fault_pc_r;
  pc_t                              fault_pc_nxt;
  fault_e                           fault_code_r;
  fault_e                           fault_code_nxt;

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

  // address decode and read data
  always_comb begin
    read_data = '0;
    mapped    = 1'b0;
    writable  = 1'b0;
    removed   = 1'b0;
    guarded   = 1'b0;

    if (!aligned) begin
      mapped = 1'b0;
    end else if (region_sel) begin
      mapped   = 1'b1;
      writable = 1'b1;
      guarded  = 1'b1;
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
    end else if (dict_sel) begin
      mapped = 1'b1;
      if (DECOMP_EN) begin
        writable  = 1'b1;
        guarded   = 1'b1;
        read_data = i_dict_rdata;
      end else begin
        removed = 1'b1;
      end
    end else begin
      case (i_paddr)
        ID_OFFSET: begin
          mapped    = 1'b1;
          read_data = ID_VALUE;
        end
        BUILD_OFFSET: begin
          mapped    = 1'b1;
          read_data = BUILD_VALUE;
        end
        CTRL_OFFSET: begin
          mapped    = 1'b1;
          writable  = 1'b1;
          read_data = {29'd0, ctrl_r};
        end
        STATUS_OFFSET: begin
          mapped = 1'b1;
          // PARKED (bit 2) has no source yet and reads 0
          read_data = {29'd0, i_parked, i_qstopped, i_held};
        end
        FAULT_ADDR_OFFSET: begin
          mapped    = 1'b1;
          read_data = {fault_pc_r, 1'b0};
        end
        FAULT_INFO_OFFSET: begin
          mapped    = 1'b1;
          writable  = 1'b1;
          read_data = {fault_valid_r, 28'd0, fault_code_r};
        end

        // cache and key slots are not built, so they read 0 and ignore writes
        CACHE_LOCK_OFFSET, CACHE_INV_OFFSET, CACHE_STATUS_OFFSET, KEY_STATUS_OFFSET,
            KEY_ZEROIZE_OFFSET, KEY0_W0_OFFSET, KEY0_W1_OFFSET, KEY0_W2_OFFSET, KEY1_W0_OFFSET,
            KEY1_W1_OFFSET, KEY1_W2_OFFSET: begin
          mapped  = 1'b1;
          removed = 1'b1;
        end

        default: mapped = 1'b0;
      endcase
    end
  end

  // The address is stable from the setup phase, so we decode it there and register the result.
  // This keeps the address decode and the dictionary read mux off the PRDATA output path.
  always_ff @(posedge i_clk) begin
    if (setup) begin
      read_data_r <= read_data;
      mapped_r    <= mapped;
      writable_r  <= writable;
      removed_r   <= removed;
      guarded_r   <= guarded;
    end
  end

  // error response
  always_comb begin
    if (!mapped_r) begin
      write_error = 1'b1;
    end else if (removed_r) begin
      write_error = 1'b0;
    end else begin
      write_error = !writable_r || (i_pstrb != 4'hF) || (guarded_r && !i_cfg_write_ok);
    end
  end

  assign error    = i_pwrite ? write_error : !mapped_r;
  assign write_en = access && i_pwrite && !write_error && !removed_r;

  assign o_prdata  = access ? read_data_r : '0;
  assign o_pslverr = access && error;

  // CTRL
  always_comb begin
    ctrl_nxt = ctrl_r;
    if (write_en && (i_paddr == CTRL_OFFSET)) begin
      ctrl_nxt = ctrl_t'(i_pwdata[2:0]);
    end
  end

  // fault capture
  // A fault delivered in the cycle of a clearing write wins, so it is never lost.
  always_comb begin
    fault_valid_nxt = fault_valid_r;
    fault_pc_nxt    = fault_pc_r;
    fault_code_nxt  = fault_code_r;
    if (write_en && (i_paddr == FAULT_INFO_OFFSET) && i_pwdata[FAULT_VALID_BIT]) begin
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
    if (write_en && region_sel) begin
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
      fault_valid_r <= 1'b0;
      fault_pc_r    <= '0;
      fault_code_r  <= FAULT_NONE;
    end else begin
      ctrl_r        <= ctrl_nxt;
      region_r      <= region_nxt;
      fault_valid_r <= fault_valid_nxt;
      fault_pc_r    <= fault_pc_nxt;
      fault_code_r  <= fault_code_nxt;
    end
  end

  // dictionary port
  assign o_dict_we    = write_en && dict_sel;
  assign o_dict_addr  = i_paddr[DICT_IDX_W+1:2];
  assign o_dict_wdata = i_pwdata;

  // configuration outputs
  assign o_region_cfg = region_r;
  assign o_static_all = ctrl_r.static_all;

  logic unused_inputs;
  assign unused_inputs = ^{i_pprot, TCM_BASE};

  // assertions
`ifndef SYNTHESIS
  logic [APB_ADDR_W+39:0] request;
  logic [1:0] response;
  assign request  = {i_paddr, i_pwrite, i_pwdata, i_pstrb, i_pprot};
  assign response = {o_pready, o_pslverr};

  // verilog_format: off
  a_no_ready_in_reset : assert property (@(posedge i_clk)
    !i_rst_n |-> !o_pready);

  a_setup_then_access : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_psel && !i_penable) |=> (i_psel && i_penable && $stable(request)));

  a_no_dict_write_in_reset : assert property (@(posedge i_clk)
    !i_rst_n |-> !o_dict_we);

  a_error_in_access : assert property (@(posedge i_clk)
    o_pslverr |-> (i_psel && i_penable && o_pready));

  a_response_known : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_psel && i_penable) |-> !$isunknown(response));

  a_dict_write_allowed : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_dict_we |-> i_cfg_write_ok);

  a_region_write_allowed : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_cfg_write_ok |=> $stable(region_r));
  // verilog_format: on
`endif

endmodule
