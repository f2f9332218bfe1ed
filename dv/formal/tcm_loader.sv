// TCM loader writes: a closed row is written by the third cycle in which fetch leaves its half free,
// and correction write-backs and scrub accesses take only free halves
module tcm_loader
  import gsi_pkg::*;
  import gsi_ecc_pkg::*;
(
    input logic                         i_clk,
    input logic                         i_rst_n,
    input logic                         i_fetch_en,
    input pkt_addr_t                    i_fetch_pkt,
    input logic                         i_fetch_two,
    input logic      [AXI_SLV_ID_W-1:0] i_awid,
    input logic      [            31:0] i_awaddr,
    input logic      [             7:0] i_awlen,
    input logic      [             2:0] i_awsize,
    input logic      [             1:0] i_awburst,
    input logic                         i_awvalid,
    input logic      [            63:0] i_wdata,
    input logic      [             7:0] i_wstrb,
    input logic                         i_wlast,
    input logic                         i_wvalid,
    input logic                         i_bready,
    input logic      [AXI_SLV_ID_W-1:0] i_arid,
    input logic      [            31:0] i_araddr,
    input logic      [             7:0] i_arlen,
    input logic      [             2:0] i_arsize,
    input logic      [             1:0] i_arburst,
    input logic                         i_arvalid,
    input logic                         i_rready,
    input logic                         i_ecc_check,
    input logic                         i_init_start,
    input logic                         i_inject_valid,
    input ecc_row_check_t               i_inject_mask,
    input logic                         i_cbuf_wb_valid,
    input ecc_loc_t                     i_cbuf_wb_loc,
    input ecc_row_t                     i_cbuf_wb_row,
    input logic                         i_scrub_valid,
    input logic                         i_scrub_write,
    input ecc_loc_t                     i_scrub_loc,
    input ecc_row_t                     i_scrub_row
);

  // two rows a half
  localparam int unsigned BANK_BYTES = 64;
  localparam int unsigned TCM_W = $clog2(BANK_BYTES) + 1;

  packet_t   [1:0]              fetch_data;
  logic                         awready;
  logic                         wready;
  logic      [AXI_SLV_ID_W-1:0] bid;
  logic      [             1:0] bresp;
  logic                         bvalid;
  logic                         arready;
  logic      [AXI_SLV_ID_W-1:0] rid;
  logic      [            63:0] rdata;
  logic      [             1:0] rresp;
  logic                         rlast;
  logic                         rvalid;
  ecc_row_check_t [1:0]         fetch_check;
  logic                         init_busy;
  logic                         inject_taken;
  ecc_event_t                   event_write;
  ecc_event_t                   event_read;
  logic                         cbuf_grant;
  logic                         scrub_grant;
  ecc_row_t                     scrub_rdata;
  logic                         write_valid;
  ecc_loc_t                     write_loc;

  gsi_tcm #(
      .TCM_BANK_BYTES(BANK_BYTES),
      .TCM_BASE      (32'h0000_0000)
  ) u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_fetch_en  (i_fetch_en),
      .i_fetch_pkt (i_fetch_pkt),
      .i_fetch_two (i_fetch_two),
      .o_fetch_data(fetch_data),
      .i_awid      (i_awid),
      .i_awaddr    (i_awaddr),
      .i_awlen     (i_awlen),
      .i_awsize    (i_awsize),
      .i_awburst   (i_awburst),
      .i_awvalid   (i_awvalid),
      .o_awready   (awready),
      .i_wdata     (i_wdata),
      .i_wstrb     (i_wstrb),
      .i_wlast     (i_wlast),
      .i_wvalid    (i_wvalid),
      .o_wready    (wready),
      .o_bid       (bid),
      .o_bresp     (bresp),
      .o_bvalid    (bvalid),
      .i_bready    (i_bready),
      .i_arid      (i_arid),
      .i_araddr    (i_araddr),
      .i_arlen     (i_arlen),
      .i_arsize    (i_arsize),
      .i_arburst   (i_arburst),
      .i_arvalid   (i_arvalid),
      .o_arready   (arready),
      .o_rid       (rid),
      .o_rdata     (rdata),
      .o_rresp     (rresp),
      .o_rlast     (rlast),
      .o_rvalid    (rvalid),
      .i_rready    (i_rready),
      .o_fetch_check(fetch_check),
      .i_ecc_check (i_ecc_check),
      .i_init_start(i_init_start),
      .o_init_busy (init_busy),
      .i_inject_valid(i_inject_valid),
      .i_inject_mask(i_inject_mask),
      .o_inject_taken(inject_taken),
      .o_event_write(event_write),
      .o_event_read(event_read),
      .i_cbuf_wb_valid(i_cbuf_wb_valid),
      .i_cbuf_wb_loc(i_cbuf_wb_loc),
      .i_cbuf_wb_row(i_cbuf_wb_row),
      .o_cbuf_wb_grant(cbuf_grant),
      .i_scrub_valid(i_scrub_valid),
      .i_scrub_write(i_scrub_write),
      .i_scrub_loc(i_scrub_loc),
      .i_scrub_row(i_scrub_row),
      .o_scrub_grant(scrub_grant),
      .o_scrub_rdata(scrub_rdata),
      .o_write_valid(write_valid),
      .o_write_loc (write_loc)
  );

  // reset in the first cycle
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  // AXI masters hold a request until it is taken
  logic aw_wait_r;
  logic w_wait_r;
  logic ar_wait_r;
  logic [AXI_SLV_ID_W+32+8+3+2-1:0] aw_r;
  logic [64+8+1-1:0] w_r;
  logic [AXI_SLV_ID_W+32+8+3+2-1:0] ar_r;

  always_ff @(posedge i_clk) begin
    aw_wait_r <= i_rst_n && i_awvalid && !awready;
    w_wait_r  <= i_rst_n && i_wvalid && !wready;
    ar_wait_r <= i_rst_n && i_arvalid && !arready;
    aw_r      <= {i_awid, i_awaddr, i_awlen, i_awsize, i_awburst};
    w_r       <= {i_wdata, i_wstrb, i_wlast};
    ar_r      <= {i_arid, i_araddr, i_arlen, i_arsize, i_arburst};
  end

  always_comb begin
    if (init_r) assume (!i_rst_n);
    if (aw_wait_r) assume (i_awvalid && (aw_r == {i_awid, i_awaddr, i_awlen, i_awsize, i_awburst}));
    if (w_wait_r) assume (i_wvalid && (w_r == {i_wdata, i_wstrb, i_wlast}));
    if (ar_wait_r) assume (i_arvalid && (ar_r == {i_arid, i_araddr, i_arlen, i_arsize, i_arburst}));
    // fetch reads the TCM only, and not while it is being initialized
    if (i_fetch_en) assume (i_fetch_pkt[PKT_W-1:TCM_W-4] == '0);
    if (init_busy) assume (!i_fetch_en);
    // Correction write-backs and scrub requests are otherwise free, so the bound below also
    // shows that they never delay the loader.
    if (i_cbuf_wb_valid) assume (!i_cbuf_wb_loc.cache && (i_cbuf_wb_loc.row[ECC_ROW_W-1:1] == '0));
    if (i_scrub_valid) assume (!i_scrub_loc.cache && (i_scrub_loc.row[ECC_ROW_W-1:1] == '0));
  end

  // Free cycles of the half that the pending row needs: fetch does not read it, and the burst's
  // last row also finds the write response register free.
  logic       pending;
  logic       half_free;
  logic [1:0] free_seen_r;

  assign pending   = u_dut.u_loader.op_valid_r;
  assign half_free =
      !u_dut.fetch_use[u_dut.u_loader.op_loc_r.bank][u_dut.u_loader.op_loc_r.half] &&
      (!u_dut.u_loader.op_last_r || !bvalid);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !pending) begin
      free_seen_r <= '0;
    end else if (half_free && (free_seen_r != 2'd3)) begin
      free_seen_r <= free_seen_r + 1'b1;
    end
  end

  // halves taken by the loader in this cycle, [bank][half]
  logic [1:0][1:0] loader_use;
  logic [3:0]      row_writes;

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    for (genvar half = 0; half < 2; half++) begin : g_half
      assign loader_use[bank][half] =
          (u_dut.u_loader.op_grant && (u_dut.u_loader.op_loc_r.bank == 1'(bank)) &&
           (u_dut.u_loader.op_loc_r.half == 1'(half))) ||
          (u_dut.u_loader.r_grant && (u_dut.u_loader.r_loc.bank == 1'(bank)) &&
           (u_dut.u_loader.r_loc.half == 1'(half)));
    end
  end

  assign row_writes = u_dut.ram_we;

  always_ff @(posedge i_clk) begin
    if (i_rst_n && !init_r) begin
      // write-backs and scrub accesses take only halves that nothing above them uses
      if (cbuf_grant) begin
        assert (!u_dut.fetch_use[i_cbuf_wb_loc.unit][i_cbuf_wb_loc.half]);
        assert (!loader_use[i_cbuf_wb_loc.unit][i_cbuf_wb_loc.half]);
      end
      if (scrub_grant) begin
        assert (!u_dut.fetch_use[i_scrub_loc.unit][i_scrub_loc.half]);
        assert (!loader_use[i_scrub_loc.unit][i_scrub_loc.half]);
        assert (!(cbuf_grant && (i_cbuf_wb_loc.unit == i_scrub_loc.unit) &&
                  (i_cbuf_wb_loc.half == i_scrub_loc.half)));
      end
      // one row write a cycle outside initialization
      if (!init_busy) assert ((row_writes & (row_writes - 4'd1)) == 4'd0);
      // the row is gone by its third free cycle
      assert (!pending || (free_seen_r <= 2'd2));
      // a write beat waits only for the row before it or for the initialization
      if (i_wvalid && u_dut.u_loader.wb_active_r && !wready) assert (pending || init_busy);
    end
  end

endmodule
