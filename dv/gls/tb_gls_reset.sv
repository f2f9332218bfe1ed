// Reset of the synthesized netlist from an unknown start

module tb_gls_reset;
  import gsi_pkg::*;

  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned RUN_CYCLES = 64;

  // control outputs and their idle values in reset
  localparam int CONTROLS = 14;
  localparam string CONTROL_NAMES[CONTROLS] = '{
      "o_bundle_valid",
      "o_s_awready",
      "o_s_wready",
      "o_s_bvalid",
      "o_s_arready",
      "o_s_rvalid",
      "o_m_arvalid",
      "o_m_rready",
      "o_pready",
      "o_pslverr",
      "o_qaccept_n",
      "o_qdeny",
      "o_qactive",
      "o_irq"
  };

  logic                                 clk;
  logic                                 rst_n;
  int unsigned                          errors;

  // outputs
  logic                                 bundle_valid;
  logic        [            31:0]       bundle_addr;
  logic        [             3:0]       bundle_len;
  logic        [            15:0]       bundle_header;
  logic        [             3:0][31:0] bundle_slot;
  logic        [             3:0]       bundle_slot_valid;
  logic        [            31:0]       bundle_pred_next;
  logic        [             2:0]       bundle_fault;
  loop_stack_t                          loop_stack;
  logic                                 s_awready;
  logic                                 s_wready;
  logic        [AXI_SLV_ID_W-1:0]       s_bid;
  logic        [             1:0]       s_bresp;
  logic                                 s_bvalid;
  logic                                 s_arready;
  logic        [AXI_SLV_ID_W-1:0]       s_rid;
  logic        [            63:0]       s_rdata;
  logic        [             1:0]       s_rresp;
  logic                                 s_rlast;
  logic                                 s_rvalid;
  logic        [AXI_MST_ID_W-1:0]       m_arid;
  logic        [            31:0]       m_araddr;
  logic        [             7:0]       m_arlen;
  logic        [             2:0]       m_arsize;
  logic        [             1:0]       m_arburst;
  logic        [             3:0]       m_arcache;
  logic        [             2:0]       m_arprot;
  logic                                 m_arvalid;
  logic                                 m_rready;
  logic        [            31:0]       prdata;
  logic                                 pready;
  logic                                 pslverr;
  logic                                 irq;
  logic                                 qaccept_n;
  logic                                 qdeny;
  logic                                 qactive;

  logic        [    CONTROLS-1:0]       controls;
  logic        [    CONTROLS-1:0]       control_idle;

  // Index 0 is the leftmost name.
  assign controls = {
    bundle_valid,
    s_awready,
    s_wready,
    s_bvalid,
    s_arready,
    s_rvalid,
    m_arvalid,
    m_rready,
    pready,
    pslverr,
    qaccept_n,
    qdeny,
    qactive,
    irq
  };
  assign control_idle = '0;

  // Every input is idle, and the Q-Channel request is low because the device leaves reset
  // stopped.
  gsi_ifu u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .o_bundle_valid     (bundle_valid),
      .i_bundle_ready     (1'b1),
      .o_bundle_addr      (bundle_addr),
      .o_bundle_len       (bundle_len),
      .o_bundle_header    (bundle_header),
      .o_bundle_slot      (bundle_slot),
      .o_bundle_slot_valid(bundle_slot_valid),
      .o_bundle_pred_next (bundle_pred_next),
      .o_bundle_fault     (bundle_fault),
      .i_exe_valid        (1'b0),
      .i_exe_redirect     (1'b0),
      .i_exe_target       (32'd0),
      .i_exe_taken        (1'b0),
      .i_exe_train        (1'b0),
      .i_exe_again        (1'b0),
      .i_exe_loop_save    (1'b0),
      .i_exe_loop_restore (1'b0),
      .i_exe_loop_stack   ('0),
      .o_loop_stack       (loop_stack),
      .i_wake             (1'b0),
      .i_s_awid           ('0),
      .i_s_awaddr         (32'd0),
      .i_s_awlen          (8'd0),
      .i_s_awsize         (3'd0),
      .i_s_awburst        (2'd0),
      .i_s_awvalid        (1'b0),
      .o_s_awready        (s_awready),
      .i_s_wdata          (64'd0),
      .i_s_wstrb          (8'd0),
      .i_s_wlast          (1'b0),
      .i_s_wvalid         (1'b0),
      .o_s_wready         (s_wready),
      .o_s_bid            (s_bid),
      .o_s_bresp          (s_bresp),
      .o_s_bvalid         (s_bvalid),
      .i_s_bready         (1'b0),
      .i_s_arid           ('0),
      .i_s_araddr         (32'd0),
      .i_s_arlen          (8'd0),
      .i_s_arsize         (3'd0),
      .i_s_arburst        (2'd0),
      .i_s_arvalid        (1'b0),
      .o_s_arready        (s_arready),
      .o_s_rid            (s_rid),
      .o_s_rdata          (s_rdata),
      .o_s_rresp          (s_rresp),
      .o_s_rlast          (s_rlast),
      .o_s_rvalid         (s_rvalid),
      .i_s_rready         (1'b0),
      .o_m_arid           (m_arid),
      .o_m_araddr         (m_araddr),
      .o_m_arlen          (m_arlen),
      .o_m_arsize         (m_arsize),
      .o_m_arburst        (m_arburst),
      .o_m_arcache        (m_arcache),
      .o_m_arprot         (m_arprot),
      .o_m_arvalid        (m_arvalid),
      .i_m_arready        (1'b0),
      .i_m_rid            ('0),
      .i_m_rdata          (64'd0),
      .i_m_rresp          (2'd0),
      .i_m_rlast          (1'b0),
      .i_m_rvalid         (1'b0),
      .o_m_rready         (m_rready),
      .i_psel             (1'b0),
      .i_penable          (1'b0),
      .i_pwrite           (1'b0),
      .i_paddr            ('0),
      .i_pwdata           (32'd0),
      .i_pstrb            (4'd0),
      .i_pprot            (3'd0),
      .o_prdata           (prdata),
      .o_pready           (pready),
      .o_pslverr          (pslverr),
      .o_irq              (irq),
      .i_qreq_n           (1'b0),
      .o_qaccept_n        (qaccept_n),
      .o_qdeny            (qdeny),
      .o_qactive          (qactive)
  );

  // data outputs, for the report only
  function automatic int unsigned unknown_data_bits();
    return $countbits(
        {
          bundle_addr,
          bundle_len,
          bundle_header,
          bundle_slot,
          bundle_slot_valid,
          bundle_pred_next,
          bundle_fault,
          s_bid,
          s_bresp,
          s_rid,
          s_rdata,
          s_rresp,
          s_rlast,
          m_arid,
          m_araddr,
          m_arlen,
          m_arsize,
          m_arburst,
          m_arcache,
          m_arprot,
          prdata
        },
        1'bx,
        1'bz
    );
  endfunction

  function automatic void report_unknown(input string port, input int unsigned count);
    if (count != 0) $display("  %s: %0d unknown bits, qualified by a low valid", port, count);
  endfunction

  // clock and reset, as the top-level testbench applies them
  initial clk = 1'b0;
  always #5 clk = ~clk;

  initial begin
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
  end

  // Outputs are sampled at the falling edge, half a cycle after the design's edge.
  always @(negedge clk) begin
    for (int i = 0; i < CONTROLS; i++) begin
      if ($isunknown(controls[CONTROLS-1-i])) begin
        errors++;
        $error("%s is %b %s", CONTROL_NAMES[i], controls[CONTROLS-1-i],
               rst_n ? "after reset" : "in reset");
      end else if (!rst_n && controls[CONTROLS-1-i] !== control_idle[CONTROLS-1-i]) begin
        errors++;
        $error("%s is %b in reset, idle is %b", CONTROL_NAMES[i], controls[CONTROLS-1-i],
               control_idle[CONTROLS-1-i]);
      end
    end

    // The saved loop stack has an idle value of zero too.
    if (!rst_n && loop_stack !== '0) begin
      errors++;
      $error("o_loop_stack is %h in reset, idle is zero", loop_stack);
    end
  end

  initial begin
    int unsigned start_unknown;

    // The first sample comes before any clock edge, so it shows that the netlist starts unknown.
    #1;
    start_unknown = $countbits(controls, 1'bx, 1'bz) + unknown_data_bits();
    $display("unknown output bits before the first edge: %0d", start_unknown);
    if (start_unknown == 0) begin
      errors++;
      $error("every output is known before the first clock edge, so the start was not unknown");
    end

    wait (rst_n === 1'b1);
    $display("unknown output bits at the end of reset: controls %0d, o_loop_stack %0d, data %0d",
             $countbits(controls, 1'bx, 1'bz), $countbits(loop_stack, 1'bx, 1'bz),
             unknown_data_bits());
    repeat (RUN_CYCLES) @(posedge clk);
    @(negedge clk);
    $display("unknown output bits %0d cycles after reset: controls %0d, o_loop_stack %0d, data %0d",
             RUN_CYCLES, $countbits(controls, 1'bx, 1'bz), $countbits(loop_stack, 1'bx, 1'bz),
             unknown_data_bits());
    $display("control outputs %0d cycles after reset: %b", RUN_CYCLES, controls);
    report_unknown("o_bundle_addr", $countbits(bundle_addr, 1'bx, 1'bz));
    report_unknown("o_bundle_len", $countbits(bundle_len, 1'bx, 1'bz));
    report_unknown("o_bundle_header", $countbits(bundle_header, 1'bx, 1'bz));
    report_unknown("o_bundle_slot", $countbits(bundle_slot, 1'bx, 1'bz));
    report_unknown("o_bundle_slot_valid", $countbits(bundle_slot_valid, 1'bx, 1'bz));
    report_unknown("o_bundle_pred_next", $countbits(bundle_pred_next, 1'bx, 1'bz));
    report_unknown("o_bundle_fault", $countbits(bundle_fault, 1'bx, 1'bz));
    report_unknown("o_s_bid", $countbits(s_bid, 1'bx, 1'bz));
    report_unknown("o_s_bresp", $countbits(s_bresp, 1'bx, 1'bz));
    report_unknown("o_s_rid", $countbits(s_rid, 1'bx, 1'bz));
    report_unknown("o_s_rdata", $countbits(s_rdata, 1'bx, 1'bz));
    report_unknown("o_s_rresp", $countbits(s_rresp, 1'bx, 1'bz));
    report_unknown("o_s_rlast", $countbits(s_rlast, 1'bx, 1'bz));
    report_unknown("o_m_arid", $countbits(m_arid, 1'bx, 1'bz));
    report_unknown("o_m_araddr", $countbits(m_araddr, 1'bx, 1'bz));
    report_unknown("o_m_arlen", $countbits(m_arlen, 1'bx, 1'bz));
    report_unknown("o_m_arsize", $countbits(m_arsize, 1'bx, 1'bz));
    report_unknown("o_m_arburst", $countbits(m_arburst, 1'bx, 1'bz));
    report_unknown("o_m_arcache", $countbits(m_arcache, 1'bx, 1'bz));
    report_unknown("o_m_arprot", $countbits(m_arprot, 1'bx, 1'bz));
    report_unknown("o_prdata", $countbits(prdata, 1'bx, 1'bz));
    if (errors == 0) $display("TEST gls_reset PASSED");
    else $display("TEST gls_reset FAILED, %0d errors", errors);
    $finish;
  end

endmodule
