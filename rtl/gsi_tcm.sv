// TCM controller: banks, arbitration and initialization
// Each bank is split into an even-packet and an odd-packet half of 128-bit rows with 16 check
// bits, so fetch reads any two consecutive packets in one cycle, also across the bank boundary.
// Fetch always wins a half, the loader slave (gsi_tcm_loader) comes next with its row operation
// and then its read beat, and correction write-backs and the scrubber take what is left. After
// every reset and on request all rows are cleared to zero.
module gsi_tcm
  import gsi_pkg::*;
  import gsi_ecc_pkg::*;
#(
    parameter int unsigned        TCM_BANK_BYTES = 65536,
    parameter logic        [31:0] TCM_BASE       = 32'h0000_0000
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic                              i_fetch_en,
    input  pkt_addr_t                         i_fetch_pkt,
    input  logic                              i_fetch_two,
    output packet_t        [             1:0] o_fetch_data,
    output ecc_row_check_t [             1:0] o_fetch_check,
    input  logic           [AXI_SLV_ID_W-1:0] i_awid,
    input  logic           [            31:0] i_awaddr,
    input  logic           [             7:0] i_awlen,
    input  logic           [             2:0] i_awsize,
    input  logic           [             1:0] i_awburst,
    input  logic                              i_awvalid,
    output logic                              o_awready,
    input  logic           [            63:0] i_wdata,
    input  logic           [             7:0] i_wstrb,
    input  logic                              i_wlast,
    input  logic                              i_wvalid,
    output logic                              o_wready,
    output logic           [AXI_SLV_ID_W-1:0] o_bid,
    output logic           [             1:0] o_bresp,
    output logic                              o_bvalid,
    input  logic                              i_bready,
    input  logic           [AXI_SLV_ID_W-1:0] i_arid,
    input  logic           [            31:0] i_araddr,
    input  logic           [             7:0] i_arlen,
    input  logic           [             2:0] i_arsize,
    input  logic           [             1:0] i_arburst,
    input  logic                              i_arvalid,
    output logic                              o_arready,
    output logic           [AXI_SLV_ID_W-1:0] o_rid,
    output logic           [            63:0] o_rdata,
    output logic           [             1:0] o_rresp,
    output logic                              o_rlast,
    output logic                              o_rvalid,
    input  logic                              i_rready,
    input  logic                              i_ecc_check,
    input  logic                              i_init_start,
    output logic                              o_init_busy,
    input  logic                              i_inject_valid,
    input  ecc_row_check_t                    i_inject_mask,
    output logic                              o_inject_taken,
    output ecc_event_t                        o_event_write,
    output ecc_event_t                        o_event_read,
    input  logic                              i_cbuf_wb_valid,
    input  ecc_loc_t                          i_cbuf_wb_loc,
    input  ecc_row_t                          i_cbuf_wb_row,
    output logic                              o_cbuf_wb_grant,
    input  logic                              i_scrub_valid,
    input  logic                              i_scrub_write,
    input  ecc_loc_t                          i_scrub_loc,
    input  ecc_row_t                          i_scrub_row,
    output logic                              o_scrub_grant,
    output ecc_row_t                          o_scrub_rdata,
    output logic                              o_write_valid,
    output ecc_loc_t                          o_write_loc
);
  localparam int unsigned BANK_BIT = $clog2(TCM_BANK_BYTES);
  localparam int unsigned TCM_W = BANK_BIT + 1;
  localparam int unsigned ROWS = TCM_BANK_BYTES / (2 * PACKET_BYTES);
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned ROW_BYTES = PACKET_BYTES;

  typedef logic [ROW_W-1:0] row_t;

  // one row of one half
  typedef struct packed {
    logic bank;
    logic half;
    row_t row;
  } loc_t;

  function automatic ecc_loc_t loc_to(loc_t loc);
    ecc_loc_t result;
    result.cache = 1'b0;
    result.unit  = loc.bank;
    result.half  = loc.half;
    result.row   = ECC_ROW_W'(loc.row);
    return result;
  endfunction

  // SRAM halves, [bank][half]
  logic     [1:0][1:0] ram_en;
  logic     [1:0][1:0] ram_we;
  row_t     [1:0][1:0] ram_addr;
  ecc_row_t            ram_wdata;
  ecc_row_t [1:0][1:0] ram_rdata;

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    for (genvar half = 0; half < 2; half++) begin : g_half
      gsi_ram_ecc #(
          .DEPTH(ROWS)
      ) u_ram (
          .i_clk  (i_clk),
          .i_en   (ram_en[bank][half]),
          .i_we   (ram_we[bank][half]),
          .i_addr (ram_addr[bank][half]),
          .i_wdata(ram_wdata),
          .o_rdata(ram_rdata[bank][half])
      );
    end
  end

  // initialization state
  logic            init_busy_r;
  logic            init_busy_nxt;
  row_t            init_row_r;
  row_t            init_row_nxt;
  logic            init_write;
  logic            init_turn;

  // fetch side
  logic            fetch_odd;
  logic            fetch_bank;
  row_t            fetch_pkt_row;
  logic            next_bank;
  row_t            next_row;
  row_t [1:0]      fetch_row;
  logic [1:0][1:0] fetch_use;
  logic            fetch_odd_r;
  logic            fetch_bank_r;
  logic            next_bank_r;

  assign fetch_odd = i_fetch_pkt[0];
  assign fetch_pkt_row = i_fetch_pkt[ROW_W:1];
  assign fetch_bank = i_fetch_pkt[ROW_W+1];
  assign next_row = fetch_pkt_row + 1'b1;
  assign next_bank = fetch_bank ^ (&fetch_pkt_row);

  // The even half reads the row after the packet's own when the first packet is odd. The busy
  // flags below feed the loader grants, so they stay a few gates deep.
  assign fetch_row[0] = fetch_odd ? next_row : fetch_pkt_row;
  assign fetch_row[1] = fetch_pkt_row;

  for (genvar bank = 0; bank < 2; bank++) begin : g_fetch_use
    assign fetch_use[bank][0] = i_fetch_en &&
        (fetch_odd ? (i_fetch_two && (next_bank == 1'(bank))) : (fetch_bank == 1'(bank)));
    assign fetch_use[bank][1] = i_fetch_en && (fetch_bank == 1'(bank)) &&
        (fetch_odd || i_fetch_two);
  end

  always_ff @(posedge i_clk) begin
    if (i_fetch_en) begin
      fetch_odd_r  <= fetch_odd;
      fetch_bank_r <= fetch_bank;
      next_bank_r  <= next_bank;
    end
  end

  ecc_row_t [1:0] fetch_rows;

  assign fetch_rows[0] = fetch_odd_r ? ram_rdata[fetch_bank_r][1] : ram_rdata[fetch_bank_r][0];
  assign fetch_rows[1] = fetch_odd_r ? ram_rdata[next_bank_r][0] : ram_rdata[fetch_bank_r][1];

  for (genvar lane = 0; lane < 2; lane++) begin : g_fetch_out
    assign o_fetch_data[lane]  = fetch_rows[lane].data;
    assign o_fetch_check[lane] = fetch_rows[lane].check;
  end

  // loader slave
  logic     loader_pending;
  logic     op_wants;
  logic     op_write_wants;
  logic     op_write;
  ecc_loc_t loader_row_loc;
  ecc_row_t loader_row_wdata;
  logic     r_wants;
  ecc_loc_t loader_read_loc;
  loc_t     op_loc;
  loc_t     r_loc;

  gsi_tcm_loader #(
      .TCM_BANK_BYTES(TCM_BANK_BYTES),
      .TCM_BASE      (TCM_BASE)
  ) u_loader (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_awid           (i_awid),
      .i_awaddr         (i_awaddr),
      .i_awlen          (i_awlen),
      .i_awsize         (i_awsize),
      .i_awburst        (i_awburst),
      .i_awvalid        (i_awvalid),
      .o_awready        (o_awready),
      .i_wdata          (i_wdata),
      .i_wstrb          (i_wstrb),
      .i_wlast          (i_wlast),
      .i_wvalid         (i_wvalid),
      .o_wready         (o_wready),
      .o_bid            (o_bid),
      .o_bresp          (o_bresp),
      .o_bvalid         (o_bvalid),
      .i_bready         (i_bready),
      .i_arid           (i_arid),
      .i_araddr         (i_araddr),
      .i_arlen          (i_arlen),
      .i_arsize         (i_arsize),
      .i_arburst        (i_arburst),
      .i_arvalid        (i_arvalid),
      .o_arready        (o_arready),
      .o_rid            (o_rid),
      .o_rdata          (o_rdata),
      .o_rresp          (o_rresp),
      .o_rlast          (o_rlast),
      .o_rvalid         (o_rvalid),
      .i_rready         (i_rready),
      .i_ecc_check      (i_ecc_check),
      .i_init_busy      (init_busy_r),
      .i_fetch_use      (fetch_use),
      .i_ram_rdata      (ram_rdata),
      .i_inject_valid   (i_inject_valid),
      .i_inject_mask    (i_inject_mask),
      .o_inject_taken   (o_inject_taken),
      .o_event_write    (o_event_write),
      .o_event_read     (o_event_read),
      .o_row_pending    (loader_pending),
      .o_row_wants      (op_wants),
      .o_row_write_wants(op_write_wants),
      .o_row_write      (op_write),
      .o_row_loc        (loader_row_loc),
      .o_row_wdata      (loader_row_wdata),
      .o_read_wants     (r_wants),
      .o_read_loc       (loader_read_loc)
  );

  assign op_loc.bank = loader_row_loc.unit;
  assign op_loc.half = loader_row_loc.half;
  assign op_loc.row  = loader_row_loc.row[ROW_W-1:0];
  assign r_loc.bank  = loader_read_loc.unit;
  assign r_loc.half  = loader_read_loc.half;
  assign r_loc.row   = loader_read_loc.row[ROW_W-1:0];

  // initialization
  // Rows are cleared one a cycle in all four halves at once. A request waits for a pending row
  // operation, which therefore lands before the clear, and the loader takes no new transfer.
  // The reset input arrives late, so it gates only the enables. The data and address muxes take
  // the turn without it, which is safe because nothing else is granted while the TCM initializes.
  assign init_turn   = init_busy_r && !loader_pending;
  assign init_write  = i_rst_n && init_turn;
  assign o_init_busy = init_busy_r;

  always_comb begin
    init_busy_nxt = init_busy_r;
    init_row_nxt  = init_row_r;
    if (init_write) begin
      init_row_nxt = init_row_r + 1'b1;
      if (init_row_r == row_t'(ROWS - 1)) begin
        init_busy_nxt = 1'b0;
      end
    end else if (i_init_start && !init_busy_r) begin
      init_busy_nxt = 1'b1;
      init_row_nxt  = '0;
    end
  end

  // correction write-back and scrubber
  // Both take a half only when fetch and the loader leave it free. Their grants depend on the
  // late fetch enable, so the write data and the loader's claims come from registered requests.
  loc_t            cbuf_loc;
  loc_t            scrub_loc;
  logic            cbuf_ok;
  logic            scrub_ok;
  logic            scrub_bank_r;
  logic            scrub_half_r;
  logic [1:0][1:0] loader_claim;
  logic [1:0][1:0] cbuf_claim;

  assign cbuf_loc.bank  = i_cbuf_wb_loc.unit;
  assign cbuf_loc.half  = i_cbuf_wb_loc.half;
  assign cbuf_loc.row   = i_cbuf_wb_loc.row[ROW_W-1:0];
  assign scrub_loc.bank = i_scrub_loc.unit;
  assign scrub_loc.half = i_scrub_loc.half;
  assign scrub_loc.row  = i_scrub_loc.row[ROW_W-1:0];

  // Both requesters address the TCM only, and rows past the bank size are checked below. The
  // loader's places are in the TCM by construction.
  logic unused_loc;
  assign unused_loc = ^{i_cbuf_wb_loc, i_scrub_loc, loader_row_loc, loader_read_loc};

  for (genvar bank = 0; bank < 2; bank++) begin : g_claim_bank
    for (genvar half = 0; half < 2; half++) begin : g_claim_half
      assign loader_claim[bank][half] =
          (op_wants && (op_loc.bank == 1'(bank)) && (op_loc.half == 1'(half))) ||
          (r_wants && (r_loc.bank == 1'(bank)) && (r_loc.half == 1'(half)));
      assign cbuf_claim[bank][half] = i_cbuf_wb_valid &&
          (cbuf_loc.bank == 1'(bank)) && (cbuf_loc.half == 1'(half));
    end
  end

  assign cbuf_ok = i_cbuf_wb_valid && !init_busy_r && !op_write_wants &&
      !loader_claim[cbuf_loc.bank][cbuf_loc.half];
  assign o_cbuf_wb_grant = cbuf_ok && !fetch_use[cbuf_loc.bank][cbuf_loc.half];

  assign scrub_ok = i_scrub_valid && !init_busy_r &&
      !loader_claim[scrub_loc.bank][scrub_loc.half] &&
      !cbuf_claim[scrub_loc.bank][scrub_loc.half] &&
      !(i_scrub_write && (op_write_wants || i_cbuf_wb_valid));
  assign o_scrub_grant = scrub_ok && !fetch_use[scrub_loc.bank][scrub_loc.half];

  always_ff @(posedge i_clk) begin
    if (o_scrub_grant && !i_scrub_write) begin
      scrub_bank_r <= scrub_loc.bank;
      scrub_half_r <= scrub_loc.half;
    end
  end

  assign o_scrub_rdata = ram_rdata[scrub_bank_r][scrub_half_r];

  // row writes of the loader and the scrubber, at most one a cycle
  assign o_write_valid = op_write || (o_scrub_grant && i_scrub_write);
  assign o_write_loc   = loc_to(op_write_wants ? op_loc : scrub_loc);

  // SRAM ports: initialization, fetch, row operation, read burst, correction, scrubber
  always_comb begin
    if (init_turn) begin
      ram_wdata = '0;
    end else if (op_write_wants) begin
      ram_wdata = loader_row_wdata;
    end else if (i_cbuf_wb_valid) begin
      ram_wdata = i_cbuf_wb_row;
    end else begin
      ram_wdata = i_scrub_row;
    end
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_port_bank
    for (genvar half = 0; half < 2; half++) begin : g_port_half
      logic op_here;
      logic r_here;
      logic cbuf_here;
      logic scrub_here;
      assign op_here = (op_loc.bank == 1'(bank)) && (op_loc.half == 1'(half));
      assign r_here = (r_loc.bank == 1'(bank)) && (r_loc.half == 1'(half));
      assign cbuf_here = (cbuf_loc.bank == 1'(bank)) && (cbuf_loc.half == 1'(half));
      assign scrub_here = (scrub_loc.bank == 1'(bank)) && (scrub_loc.half == 1'(half));
      logic other_en;
      logic other_we;

      // Every grant is its request with this half left free by fetch, so the late fetch enable is
      // applied once, in the last gate before the macros, instead of inside each grant.
      assign other_en = init_write || (op_wants && op_here) ||
          (r_wants && r_here && !(op_wants && op_here)) || (cbuf_ok && cbuf_here) ||
          (scrub_ok && scrub_here);
      assign other_we = (op_write_wants && op_here) || (cbuf_ok && cbuf_here) ||
          (scrub_ok && scrub_here && i_scrub_write);
      assign ram_en[bank][half] = fetch_use[bank][half] || other_en;
      assign ram_we[bank][half] = init_write || (other_we && !fetch_use[bank][half]);
      assign ram_addr[bank][half] = fetch_use[bank][half] ? fetch_row[half] :
          init_turn ? init_row_r :
          (op_wants && op_here) ? op_loc.row :
          (r_wants && r_here) ? r_loc.row :
          cbuf_claim[bank][half] ? cbuf_loc.row : scrub_loc.row;
    end
  end

  // state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_busy_r <= 1'b1;
      init_row_r  <= '0;
    end else begin
      init_busy_r <= init_busy_nxt;
      init_row_r  <= init_row_nxt;
    end
  end

  // parameter checks
  if ((1 << BANK_BIT) != TCM_BANK_BYTES || TCM_BANK_BYTES < 2 * ROW_BYTES * 2) begin : g_bad_bank
    $error("gsi_tcm: TCM_BANK_BYTES must be a power of two of at least 64");
  end
  if (ROW_W > ECC_ROW_W) begin : g_bad_rows
    $error("gsi_tcm: more rows in a half than an ECC location holds");
  end
  if (TCM_BASE[TCM_W-1:0] != '0) begin : g_bad_base
    $error("gsi_tcm: TCM_BASE must be aligned to the TCM size");
  end

  // assertions
`ifndef SYNTHESIS
  logic [3:0] fetch_use_flat;
  assign fetch_use_flat = fetch_use;

  // loader accesses that reach the macros
  logic op_access;
  logic r_access;
  assign op_access = op_wants && !fetch_use[op_loc.bank][op_loc.half];
  assign r_access = r_wants && !fetch_use[r_loc.bank][r_loc.half] &&
      !(op_wants && (op_loc.bank == r_loc.bank) && (op_loc.half == r_loc.half));

  a_fetch_in_tcm :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fetch_en |-> (i_fetch_pkt[PKT_W-1:TCM_W-4] == TCM_BASE[31:TCM_W]))
  else $error("gsi_tcm: fetch outside the TCM");
  a_no_write_on_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (ram_we & fetch_use_flat) == '0)
  else $error("gsi_tcm: loader write on a half that fetch reads");
  a_one_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !init_write |-> $onehot0(ram_we))
  else $error("gsi_tcm: more than one row write in a cycle");
  a_init_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    init_write |-> (&ram_we) && (ram_wdata == '0) && !o_write_valid)
  else $error("gsi_tcm: initialization does not clear all four halves");
  a_no_fetch_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_init_busy |-> !i_fetch_en)
  else $error("gsi_tcm: fetch read while the TCM is being initialized");
  a_cbuf_yields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_cbuf_wb_grant |-> !fetch_use[cbuf_loc.bank][cbuf_loc.half] && !init_busy_r &&
      !(op_access && (op_loc == cbuf_loc)) && !op_write &&
      !(r_access && (r_loc.bank == cbuf_loc.bank) && (r_loc.half == cbuf_loc.half)))
  else $error("gsi_tcm: correction write-back took a half from fetch or the loader");
  a_scrub_yields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_scrub_grant |-> !fetch_use[scrub_loc.bank][scrub_loc.half] && !init_busy_r &&
      !(op_access && (op_loc.bank == scrub_loc.bank) && (op_loc.half == scrub_loc.half)) &&
      !(r_access && (r_loc.bank == scrub_loc.bank) && (r_loc.half == scrub_loc.half)) &&
      !(o_cbuf_wb_grant && (cbuf_loc.bank == scrub_loc.bank) && (cbuf_loc.half == scrub_loc.half)))
  else $error("gsi_tcm: scrubber took a half from a higher requester");
  a_cbuf_loc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cbuf_wb_valid |-> !i_cbuf_wb_loc.cache && (int'(i_cbuf_wb_loc.row) < ROWS))
  else $error("gsi_tcm: correction write-back outside the TCM");
  a_scrub_loc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_scrub_valid |-> !i_scrub_loc.cache && (int'(i_scrub_loc.row) < ROWS))
  else $error("gsi_tcm: scrub request outside the TCM");
`endif
endmodule
