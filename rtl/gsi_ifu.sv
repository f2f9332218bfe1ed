// Greipstad-IFU top level.
// The FTG predicts 32-byte blocks into the fetch side, which reads them from the TCM, cuts bundles
// and hands them to the decompressor, whose output register drives the bundle port. The in-flight
// queue tracks delivered bundles until execute resolves them and restores the predictors on a
// redirect.
module gsi_ifu
  import gsi_pkg::*;
#(
  parameter bit          KEYSTREAM_EN   = 1'b1,
  parameter bit          DECOMP_EN      = 1'b1,
  parameter bit          XIP_EN         = 1'b1,
  parameter int unsigned TCM_BANK_BYTES = 65536,
  parameter logic [31:0] TCM_BASE       = 32'h0000_0000
) (
  input  logic                    i_clk,
  input  logic                    i_rst_n,

  // bundle port to decode
  output logic                    o_bundle_valid,
  input  logic                    i_bundle_ready,
  output logic [31:0]             o_bundle_addr,
  output logic [3:0]              o_bundle_len,
  output logic [15:0]             o_bundle_header,
  output logic [3:0][31:0]        o_bundle_slot,
  output logic [3:0]              o_bundle_slot_valid,
  output logic [31:0]             o_bundle_pred_next,
  output logic [2:0]              o_bundle_fault,

  // execute port
  input  logic                    i_exe_valid,
  input  logic                    i_exe_redirect,
  input  logic [31:0]             i_exe_target,
  input  logic                    i_exe_taken,
  input  logic                    i_exe_train,
  input  logic                    i_exe_again,
  input  logic                    i_exe_loop_save,
  input  logic                    i_exe_loop_restore,
  input  loop_stack_t             i_exe_loop_stack,
  output loop_stack_t             o_loop_stack,
  input  logic                    i_wake,

  // loader AXI4 slave
  input  logic [AXI_SLV_ID_W-1:0] i_s_awid,
  input  logic [31:0]             i_s_awaddr,
  input  logic [7:0]              i_s_awlen,
  input  logic [2:0]              i_s_awsize,
  input  logic [1:0]              i_s_awburst,
  input  logic                    i_s_awvalid,
  output logic                    o_s_awready,
  input  logic [63:0]             i_s_wdata,
  input  logic [7:0]              i_s_wstrb,
  input  logic                    i_s_wlast,
  input  logic                    i_s_wvalid,
  output logic                    o_s_wready,
  output logic [AXI_SLV_ID_W-1:0] o_s_bid,
  output logic [1:0]              o_s_bresp,
  output logic                    o_s_bvalid,
  input  logic                    i_s_bready,
  input  logic [AXI_SLV_ID_W-1:0] i_s_arid,
  input  logic [31:0]             i_s_araddr,
  input  logic [7:0]              i_s_arlen,
  input  logic [2:0]              i_s_arsize,
  input  logic [1:0]              i_s_arburst,
  input  logic                    i_s_arvalid,
  output logic                    o_s_arready,
  output logic [AXI_SLV_ID_W-1:0] o_s_rid,
  output logic [63:0]             o_s_rdata,
  output logic [1:0]              o_s_rresp,
  output logic                    o_s_rlast,
  output logic                    o_s_rvalid,
  input  logic                    i_s_rready,

  // external fetch AXI4 read master
  output logic [AXI_MST_ID_W-1:0] o_m_arid,
  output logic [31:0]             o_m_araddr,
  output logic [7:0]              o_m_arlen,
  output logic [2:0]              o_m_arsize,
  output logic [1:0]              o_m_arburst,
  output logic [3:0]              o_m_arcache,
  output logic [2:0]              o_m_arprot,
  output logic                    o_m_arvalid,
  input  logic                    i_m_arready,
  input  logic [AXI_MST_ID_W-1:0] i_m_rid,
  input  logic [63:0]             i_m_rdata,
  input  logic [1:0]              i_m_rresp,
  input  logic                    i_m_rlast,
  input  logic                    i_m_rvalid,
  output logic                    o_m_rready,

  // APB4 register slave
  input  logic                    i_psel,
  input  logic                    i_penable,
  input  logic                    i_pwrite,
  input  logic [APB_ADDR_W-1:0]   i_paddr,
  input  logic [31:0]             i_pwdata,
  input  logic [3:0]              i_pstrb,
  input  logic [2:0]              i_pprot,
  output logic [31:0]             o_prdata,
  output logic                    o_pready,
  output logic                    o_pslverr,

  // Q-Channel for the AXI master
  input  logic                    i_qreq_n,
  output logic                    o_qaccept_n,
  output logic                    o_qdeny,
  output logic                    o_qactive
);

  // configuration
  region_cfg_t [REGIONS-1:0] region_cfg;
  logic                      static_all;
  logic                      dict_we;
  logic [DICT_IDX_W-1:0]     dict_addr;
  logic [31:0]               dict_wdata;
  logic [31:0]               dict_rdata;
  logic                      cfg_write_ok;

  // FTG to fetch side
  logic                      t_valid;
  logic                      t_loaded;
  block_t                    t_block;
  logic                      t_kill;
  logic                      t_ready;
  logic                      pred_valid;
  block_pred_t               pred;
  logic                      held;
  logic                      parked;
  logic                      wait_resolved;

  // restarts and training
  logic                      exe_restart_valid;
  restart_t                  exe_restart;
  logic                      fix_restart_valid;
  restart_t                  fix_restart;
  logic                      train_valid;
  train_t                    train;
  logic                      btb_inval_valid;
  pkt_addr_t                 btb_inval_pkt;
  logic                      btb_inval_way;

  // TCM fetch
  logic                      tcm_en;
  pkt_addr_t                 tcm_pkt;
  logic                      tcm_two;
  packet_t [1:0]             tcm_data;

  // raw bundle to the decompressor
  logic                      raw_valid;
  raw_bundle_t               raw;
  logic                      raw_ready;

  // delivery
  logic                      out_valid;
  bundle_t                   out_bundle;
  logic                      inflight_full;
  logic                      deliver;
  logic                      flush;

  // Q-Channel
  logic                      qreq_sync_n;
  logic                      qaccept_n_r;

  assign flush = i_exe_redirect;

  // registers
  gsi_regs #(
    .KEYSTREAM_EN  (KEYSTREAM_EN),
    .DECOMP_EN     (DECOMP_EN),
    .XIP_EN        (XIP_EN),
    .TCM_BANK_BYTES(TCM_BANK_BYTES),
    .TCM_BASE      (TCM_BASE)
  ) u_regs (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_psel         (i_psel),
    .i_penable      (i_penable),
    .i_pwrite       (i_pwrite),
    .i_paddr        (i_paddr),
    .i_pwdata       (i_pwdata),
    .i_pstrb        (i_pstrb),
    .i_pprot        (i_pprot),
    .o_prdata       (o_prdata),
    .o_pready       (o_pready),
    .o_pslverr      (o_pslverr),
    .o_region_cfg   (region_cfg),
    .o_static_all   (static_all),
    .o_dict_we      (dict_we),
    .o_dict_addr    (dict_addr),
    .o_dict_wdata   (dict_wdata),
    .i_dict_rdata   (dict_rdata),
    .i_cfg_write_ok (cfg_write_ok),
    .i_held         (held),
    .i_parked       (parked),
    .i_qstopped     (~qaccept_n_r),
    .i_fault_valid  (deliver && (out_bundle.fault != FAULT_NONE)),
    .i_fault_pc     (out_bundle.pc),
    .i_fault_code   (out_bundle.fault)
  );

  // fetch target generator
  gsi_ftg #(
    .XIP_EN        (XIP_EN),
    .TCM_BANK_BYTES(TCM_BANK_BYTES),
    .TCM_BASE      (TCM_BASE)
  ) u_ftg (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_region_cfg       (region_cfg),
    .i_static_all       (static_all),
    .i_exe_restart_valid(exe_restart_valid),
    .i_exe_restart      (exe_restart),
    .i_fix_restart_valid(fix_restart_valid),
    .i_fix_restart      (fix_restart),
    .i_train_valid      (train_valid),
    .i_train            (train),
    .i_btb_inval_valid  (btb_inval_valid),
    .i_btb_inval_pkt    (btb_inval_pkt),
    .i_btb_inval_way    (btb_inval_way),
    .i_wake             (i_wake),
    .i_wait_resolved    (wait_resolved),
    .o_held             (held),
    .o_parked           (parked),
    .o_t_valid          (t_valid),
    .o_t_loaded         (t_loaded),
    .o_t_block          (t_block),
    .o_t_kill           (t_kill),
    .i_t_ready          (t_ready),
    .o_pred_valid       (pred_valid),
    .o_pred             (pred)
  );

  // fetch queue, fetch buffer and aligner
  gsi_fetch #(
    .DECOMP_EN     (DECOMP_EN),
    .XIP_EN        (XIP_EN),
    .TCM_BANK_BYTES(TCM_BANK_BYTES),
    .TCM_BASE      (TCM_BASE)
  ) u_fetch (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_flush          (flush),
    .i_t_valid        (t_valid),
    .i_t_loaded       (t_loaded),
    .i_t_block        (t_block),
    .i_t_kill         (t_kill),
    .o_t_ready        (t_ready),
    .i_pred_valid     (pred_valid),
    .i_pred           (pred),
    .o_fix_valid      (fix_restart_valid),
    .o_fix            (fix_restart),
    .o_btb_inval_valid(btb_inval_valid),
    .o_btb_inval_pkt  (btb_inval_pkt),
    .o_btb_inval_way  (btb_inval_way),
    .o_tcm_en         (tcm_en),
    .o_tcm_pkt        (tcm_pkt),
    .o_tcm_two        (tcm_two),
    .i_tcm_data       (tcm_data),
    .o_raw_valid      (raw_valid),
    .o_raw            (raw),
    .i_raw_ready      (raw_ready)
  );

  // tightly coupled memory and loader port
  gsi_tcm #(
    .TCM_BANK_BYTES(TCM_BANK_BYTES),
    .TCM_BASE      (TCM_BASE)
  ) u_tcm (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_fetch_en  (tcm_en),
    .i_fetch_pkt (tcm_pkt),
    .i_fetch_two (tcm_two),
    .o_fetch_data(tcm_data),
    .i_awid      (i_s_awid),
    .i_awaddr    (i_s_awaddr),
    .i_awlen     (i_s_awlen),
    .i_awsize    (i_s_awsize),
    .i_awburst   (i_s_awburst),
    .i_awvalid   (i_s_awvalid),
    .o_awready   (o_s_awready),
    .i_wdata     (i_s_wdata),
    .i_wstrb     (i_s_wstrb),
    .i_wlast     (i_s_wlast),
    .i_wvalid    (i_s_wvalid),
    .o_wready    (o_s_wready),
    .o_bid       (o_s_bid),
    .o_bresp     (o_s_bresp),
    .o_bvalid    (o_s_bvalid),
    .i_bready    (i_s_bready),
    .i_arid      (i_s_arid),
    .i_araddr    (i_s_araddr),
    .i_arlen     (i_s_arlen),
    .i_arsize    (i_s_arsize),
    .i_arburst   (i_s_arburst),
    .i_arvalid   (i_s_arvalid),
    .o_arready   (o_s_arready),
    .o_rid       (o_s_rid),
    .o_rdata     (o_s_rdata),
    .o_rresp     (o_s_rresp),
    .o_rlast     (o_s_rlast),
    .o_rvalid    (o_s_rvalid),
    .i_rready    (i_s_rready)
  );

  // decompressor and output register
  gsi_decomp #(
    .DECOMP_EN(DECOMP_EN)
  ) u_decomp (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_flush     (flush),
    .i_raw_valid (raw_valid),
    .i_raw       (raw),
    .o_raw_ready (raw_ready),
    .o_valid     (out_valid),
    .o_bundle    (out_bundle),
    .i_ready     (i_bundle_ready && !inflight_full),
    .i_dict_we   (dict_we),
    .i_dict_addr (dict_addr),
    .i_dict_wdata(dict_wdata),
    .o_dict_rdata(dict_rdata)
  );

  // in-flight queue
  gsi_inflight u_inflight (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_deliver          (deliver),
    .i_deliver_bundle   (out_bundle),
    .i_deliver_lstack   ('0),
    .o_full             (inflight_full),
    .i_exe_valid        (i_exe_valid),
    .i_exe_redirect     (i_exe_redirect),
    .i_exe_target       (i_exe_target),
    .i_exe_taken        (i_exe_taken),
    .i_exe_train        (i_exe_train),
    .i_exe_again        (i_exe_again),
    .o_restart_valid    (exe_restart_valid),
    .o_restart          (exe_restart),
    .o_train_valid      (train_valid),
    .o_train            (train),
    .o_wait_resolved    (wait_resolved)
  );

  // bundle port
  // Valid and ready outputs are gated with the reset so that no transfer is offered in any reset cycle
  assign o_bundle_valid      = out_valid && !inflight_full && i_rst_n;
  assign deliver             = o_bundle_valid && i_bundle_ready && !i_exe_redirect;
  assign o_bundle_addr       = {out_bundle.pc, 1'b0};
  assign o_bundle_len        = out_bundle.len;
  assign o_bundle_header     = out_bundle.header;
  assign o_bundle_slot       = out_bundle.slot;
  assign o_bundle_slot_valid = out_bundle.slot_valid;
  assign o_bundle_pred_next  = {out_bundle.pred_next, 1'b0};
  assign o_bundle_fault      = out_bundle.fault;

  // Loop control is not part of this build yet, so the saved stack reads as empty.
  assign o_loop_stack = '0;

  // The external fetch port is not built yet, so the master stays idle.
  assign o_m_arid    = '0;
  assign o_m_araddr  = '0;
  assign o_m_arlen   = '0;
  assign o_m_arsize  = '0;
  assign o_m_arburst = '0;
  assign o_m_arcache = '0;
  assign o_m_arprot  = '0;
  assign o_m_arvalid = 1'b0;
  assign o_m_rready  = i_rst_n;

  // Q-Channel: with no read ever outstanding, accept follows the request
  gsi_sync u_qreq_sync (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_d    (i_qreq_n),
    .o_q    (qreq_sync_n)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      qaccept_n_r <= 1'b0;
    end else begin
      qaccept_n_r <= qreq_sync_n;
    end
  end

  assign o_qaccept_n  = qaccept_n_r;
  assign o_qdeny      = 1'b0;
  assign o_qactive    = 1'b0;
  assign cfg_write_ok = !qaccept_n_r && held;

  // inputs of units not built yet
  logic unused_inputs;
  assign unused_inputs = ^{i_exe_loop_save, i_exe_loop_restore, i_exe_loop_stack, i_m_arready,
                           i_m_rid, i_m_rdata, i_m_rresp, i_m_rlast, i_m_rvalid,
                           KEYSTREAM_EN};

  // assertions
`ifndef SYNTHESIS
  a_deliver_needs_valid : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    deliver |-> out_valid);
  a_bundle_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_bundle_valid && !i_bundle_ready && !i_exe_redirect) |=> (o_bundle_valid || inflight_full));
`endif

endmodule
