// TCM controller with the loader AXI4 slave
// Each bank is split into an even-packet and an odd-packet half of 128-bit rows, so fetch reads
// any two consecutive packets in one cycle, also across the bank boundary. The loader gathers the
// write beats of a burst that fall on one row. A row with all 16 byte strobes set is written once,
// and any other row is read, merged and written back. Fetch always wins a half, and a loader access
// waits only while fetch reads that same half.
module gsi_tcm
  import gsi_pkg::*;
#(
    parameter int unsigned        TCM_BANK_BYTES = 65536,
    parameter logic        [31:0] TCM_BASE       = 32'h0000_0000
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_fetch_en,
    input  pkt_addr_t                    i_fetch_pkt,
    input  logic                         i_fetch_two,
    output packet_t   [             1:0] o_fetch_data,
    input  logic      [AXI_SLV_ID_W-1:0] i_awid,
    input  logic      [            31:0] i_awaddr,
    input  logic      [             7:0] i_awlen,
    input  logic      [             2:0] i_awsize,
    input  logic      [             1:0] i_awburst,
    input  logic                         i_awvalid,
    output logic                         o_awready,
    input  logic      [            63:0] i_wdata,
    input  logic      [             7:0] i_wstrb,
    input  logic                         i_wlast,
    input  logic                         i_wvalid,
    output logic                         o_wready,
    output logic      [AXI_SLV_ID_W-1:0] o_bid,
    output logic      [             1:0] o_bresp,
    output logic                         o_bvalid,
    input  logic                         i_bready,
    input  logic      [AXI_SLV_ID_W-1:0] i_arid,
    input  logic      [            31:0] i_araddr,
    input  logic      [             7:0] i_arlen,
    input  logic      [             2:0] i_arsize,
    input  logic      [             1:0] i_arburst,
    input  logic                         i_arvalid,
    output logic                         o_arready,
    output logic      [AXI_SLV_ID_W-1:0] o_rid,
    output logic      [            63:0] o_rdata,
    output logic      [             1:0] o_rresp,
    output logic                         o_rlast,
    output logic                         o_rvalid,
    input  logic                         i_rready
);
  localparam int unsigned BANK_BIT = $clog2(TCM_BANK_BYTES);
  localparam int unsigned TCM_W = BANK_BIT + 1;
  localparam int unsigned ROWS = TCM_BANK_BYTES / (2 * PACKET_BYTES);
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned ROW_BYTES = PACKET_BYTES;
  localparam int unsigned R_DEPTH = 4;
  localparam int unsigned R_PTR_W = $clog2(R_DEPTH);

  localparam logic [1:0] BURST_FIXED = 2'b00;
  localparam logic [1:0] BURST_WRAP = 2'b10;
  localparam logic [1:0] BURST_RSVD = 2'b11;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  typedef logic [ROW_W-1:0] row_t;
  typedef logic [ROW_BYTES-1:0] row_mask_t;

  // one row of one half
  typedef struct packed {
    logic bank;
    logic half;
    row_t row;
  } loc_t;

  // burst in progress on the write or read side
  typedef struct packed {
    logic [AXI_SLV_ID_W-1:0] id;
    logic [31:0]             addr;       // current beat
    logic [2:0]              size;
    logic                    wrap;
    logic [6:0]              wrap_mask;  // wrap window bytes minus one
    logic [7:0]              count;      // beats after the current one
    logic                    bad;        // every beat gets SLVERR
  } burst_t;

  typedef enum logic [1:0] {
    OP_NONE,
    OP_READ,
    OP_MERGE,
    OP_WRITE
  } op_state_e;

  typedef struct packed {
    logic [AXI_SLV_ID_W-1:0] id;
    logic [AXI_DATA_W-1:0]   data;
    logic [1:0]              resp;
    logic                    last;
  } r_beat_t;

  // burst helpers
  function automatic logic [2:0] size_mask(logic [2:0] size);
    return {size >= 3'd3, size >= 3'd2, size >= 3'd1};
  endfunction

  function automatic burst_t burst_start(logic [AXI_SLV_ID_W-1:0] id, logic [31:0] addr,
                                         logic [7:0] len, logic [2:0] size, logic [1:0] kind);
    burst_t burst;
    logic   wrap_len_ok;
    logic   wrap_aligned;
    burst.id = id;
    burst.addr = addr;
    burst.size = size;
    burst.wrap = kind == BURST_WRAP;
    burst.wrap_mask = ({3'b000, len[3:0]} << size[1:0]) | {4'b0000, size_mask(size)};
    burst.count = len;
    wrap_len_ok = (len == 8'd1) || (len == 8'd3) || (len == 8'd7) || (len == 8'd15);
    wrap_aligned = (addr[2:0] & size_mask(size)) == 3'b000;
    burst.bad = (kind == BURST_FIXED) || (kind == BURST_RSVD) || (size > 3'd3) ||
        (burst.wrap && !(wrap_len_ok && wrap_aligned));
    return burst;
  endfunction

  function automatic logic [31:0] next_addr(logic [31:0] addr, logic [2:0] size, logic wrap,
                                            logic [6:0] wrap_mask);
    logic [31:0] aligned;
    logic [31:0] incr;
    logic [31:0] mask;
    aligned = {addr[31:3], addr[2:0] & ~size_mask(size)};
    incr = aligned + (32'd1 << size[1:0]);
    mask = {25'd0, wrap_mask};
    if (wrap) begin
      return (addr & ~mask) | (incr & mask);
    end
    return incr;
  endfunction

  // The next beat leaves the row when this beat reaches the row's top byte, unless a wrap window
  // of 16 bytes or less keeps the whole burst inside one row.
  function automatic logic row_end(logic [3:0] addr, logic [2:0] size, logic wrap,
                                   logic [2:0] wrap_rows, logic last);
    logic top;
    top = (addr | {1'b0, size_mask(size)}) == 4'hF;
    return last || (top && !(wrap && (wrap_rows == 3'd0)));
  endfunction

  function automatic logic in_tcm(logic [31:TCM_W] addr);
    return addr == TCM_BASE[31:TCM_W];
  endfunction

  function automatic loc_t loc_of(logic [31:0] addr);
    loc_t loc;
    loc.bank = addr[BANK_BIT];
    loc.half = addr[4];
    loc.row  = addr[BANK_BIT-1:5];
    return loc;
  endfunction

  // SRAM halves, [bank][half]
  logic    [1:0][1:0] ram_en;
  logic    [1:0][1:0] ram_we;
  row_t    [1:0][1:0] ram_addr;
  packet_t            ram_wdata;
  packet_t [1:0][1:0] ram_rdata;

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    for (genvar half = 0; half < 2; half++) begin : g_half
      gsi_ram_sp #(
          .DEPTH(ROWS),
          .WIDTH(PACKET_BITS)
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

  assign o_fetch_data[0] = fetch_odd_r ? ram_rdata[fetch_bank_r][1] : ram_rdata[fetch_bank_r][0];
  assign o_fetch_data[1] = fetch_odd_r ? ram_rdata[next_bank_r][0] : ram_rdata[fetch_bank_r][1];

  // write burst
  burst_t                       wb_r;
  burst_t                       wb_nxt;
  logic                         wb_active_r;
  logic                         wb_active_nxt;
  logic                         wb_err_r;
  logic                         wb_err_nxt;
  logic                         aw_fire;
  logic                         w_fire;
  logic                         w_ok;
  logic                         w_last;
  logic                         w_row_end;
  row_mask_t                    beat_mask;
  packet_t                      beat_data;

  // row gathering
  row_mask_t                    gather_mask_r;
  row_mask_t                    gather_mask_nxt;
  packet_t                      gather_data_r;
  packet_t                      gather_data_nxt;
  row_mask_t                    merged_mask;
  packet_t                      merged_data;

  // row operation
  logic                         op_valid_r;
  logic                         op_valid_nxt;
  op_state_e                    op_state_r;
  op_state_e                    op_state_nxt;
  loc_t                         op_loc_r;
  loc_t                         op_loc_nxt;
  packet_t                      op_data_r;
  packet_t                      op_data_nxt;
  row_mask_t                    op_mask_r;
  row_mask_t                    op_mask_nxt;
  logic                         op_last_r;
  logic                         op_last_nxt;
  logic                         op_err_r;
  logic                         op_err_nxt;
  logic      [AXI_SLV_ID_W-1:0] op_id_r;
  logic      [AXI_SLV_ID_W-1:0] op_id_nxt;
  logic                         op_b_free;
  logic                         op_wants;
  logic                         op_grant;
  logic                         op_done;
  packet_t                      op_rdata;

  // write response
  logic                         bvalid_r;
  logic                         bvalid_nxt;
  logic      [AXI_SLV_ID_W-1:0] bid_r;
  logic      [AXI_SLV_ID_W-1:0] bid_nxt;
  logic      [             1:0] bresp_r;
  logic      [             1:0] bresp_nxt;
  logic                         b_post;

  assign o_awready = i_rst_n && !wb_active_r;
  assign aw_fire = i_awvalid && o_awready;

  assign w_ok = !wb_r.bad && in_tcm(wb_r.addr[31:TCM_W]);
  assign w_last = wb_r.count == 8'd0;
  assign w_row_end = row_end(wb_r.addr[3:0], wb_r.size, wb_r.wrap, wb_r.wrap_mask[6:4], w_last);

  // A beat that closes its row needs the operation register, which is checked from registered
  // state only to keep the fetch address out of WREADY.
  assign o_wready = i_rst_n && wb_active_r && (!w_row_end || !op_valid_r);
  assign w_fire = i_wvalid && o_wready;

  // The burst ends on its own beat count, and WLAST is only checked.
  logic unused_wlast;
  assign unused_wlast = i_wlast;

  assign beat_mask = !w_ok ? '0 : wb_r.addr[3] ? {i_wstrb, 8'h00} : {8'h00, i_wstrb};
  assign beat_data = {i_wdata, i_wdata};

  always_comb begin
    merged_mask = gather_mask_r | beat_mask;
    for (int i = 0; i < ROW_BYTES; i++) begin
      merged_data[8*i+:8] = beat_mask[i] ? beat_data[8*i+:8] : gather_data_r[8*i+:8];
    end
  end

  always_comb begin
    wb_nxt = wb_r;
    wb_active_nxt = wb_active_r;
    wb_err_nxt = wb_err_r;
    gather_mask_nxt = gather_mask_r;
    gather_data_nxt = gather_data_r;

    if (aw_fire) begin
      wb_nxt = burst_start(i_awid, i_awaddr, i_awlen, i_awsize, i_awburst);
      wb_active_nxt = 1'b1;
      wb_err_nxt = 1'b0;
    end else if (w_fire) begin
      wb_nxt.addr  = next_addr(wb_r.addr, wb_r.size, wb_r.wrap, wb_r.wrap_mask);
      wb_nxt.count = wb_r.count - 8'd1;
      wb_err_nxt   = wb_err_r || !w_ok;
      if (w_last) begin
        wb_active_nxt = 1'b0;
      end
      gather_data_nxt = merged_data;
      gather_mask_nxt = w_row_end ? '0 : merged_mask;
    end
  end

  // The write of a burst's last row waits for a free B register, so B is raised in the cycle
  // after the row is written.
  assign op_b_free = !op_last_r || !bvalid_r;
  assign op_wants = op_valid_r &&
      ((op_state_r == OP_READ) || ((op_state_r == OP_WRITE) && op_b_free));
  assign op_grant = op_wants && !fetch_use[op_loc_r.bank][op_loc_r.half];
  assign op_done = op_valid_r &&
      (((op_state_r == OP_WRITE) && op_grant) || ((op_state_r == OP_NONE) && op_b_free));
  assign op_rdata = ram_rdata[op_loc_r.bank][op_loc_r.half];

  always_comb begin
    op_valid_nxt = op_valid_r;
    op_state_nxt = op_state_r;
    op_loc_nxt = op_loc_r;
    op_data_nxt = op_data_r;
    op_mask_nxt = op_mask_r;
    op_last_nxt = op_last_r;
    op_err_nxt = op_err_r;
    op_id_nxt = op_id_r;

    // advance
    case (op_state_r)
      OP_READ: begin
        if (op_grant) begin
          op_state_nxt = OP_MERGE;
        end
      end
      OP_MERGE: begin
        for (int i = 0; i < ROW_BYTES; i++) begin
          if (!op_mask_r[i]) begin
            op_data_nxt[8*i+:8] = op_rdata[8*i+:8];
          end
        end
        op_state_nxt = OP_WRITE;
      end
      default: begin
        if (op_done) begin
          op_valid_nxt = 1'b0;
        end
      end
    endcase

    // load a closed row
    if (w_fire && w_row_end) begin
      op_valid_nxt = 1'b1;
      op_loc_nxt = loc_of(wb_r.addr);
      op_data_nxt = merged_data;
      op_mask_nxt = merged_mask;
      op_last_nxt = w_last;
      op_err_nxt = wb_err_r || !w_ok;
      op_id_nxt = wb_r.id;
      if (merged_mask == '0) begin
        op_state_nxt = OP_NONE;
      end else if (&merged_mask) begin
        op_state_nxt = OP_WRITE;
      end else begin
        op_state_nxt = OP_READ;
      end
    end
  end

  assign b_post = op_done && op_last_r;

  always_comb begin
    bvalid_nxt = bvalid_r;
    bid_nxt = bid_r;
    bresp_nxt = bresp_r;
    if (b_post) begin
      bvalid_nxt = 1'b1;
      bid_nxt = op_id_r;
      bresp_nxt = op_err_r ? RESP_SLVERR : RESP_OKAY;
    end else if (o_bvalid && i_bready) begin
      bvalid_nxt = 1'b0;
    end
  end

  assign o_bvalid = i_rst_n && bvalid_r;
  assign o_bid = bid_r;
  assign o_bresp = bresp_r;

  // read burst
  burst_t                     ra_r;
  burst_t                     ra_nxt;
  logic                       ra_active_r;
  logic                       ra_active_nxt;
  logic                       ar_fire;
  logic                       r_ok;
  loc_t                       r_loc;
  logic                       r_credit;
  logic                       r_wants;
  logic                       r_grant;
  logic                       r_issue;

  // beat in the SRAM read cycle
  logic                       rq_valid_r;
  logic                       rq_ok_r;
  logic                       rq_bank_r;
  logic                       rq_half_r;
  logic                       rq_lane_r;
  logic                       rq_last_r;
  logic    [AXI_SLV_ID_W-1:0] rq_id_r;
  packet_t                    rq_row;

  // R beat queue
  logic    [     R_PTR_W-1:0] r_wptr_r;
  logic    [     R_PTR_W-1:0] r_rptr_r;
  logic    [       R_PTR_W:0] r_count_r;
  logic                       r_push;
  logic                       r_pop;
  r_beat_t                    r_push_beat;
  r_beat_t                    r_head;

  assign o_arready = i_rst_n && !ra_active_r;
  assign ar_fire = i_arvalid && o_arready;

  assign r_ok = !ra_r.bad && in_tcm(ra_r.addr[31:TCM_W]);
  assign r_loc = loc_of(ra_r.addr);

  // Issue only when the queue has room for every beat already in flight, so R backpressure
  // never holds an SRAM output.
  assign r_credit = (r_count_r + (R_PTR_W + 1)'(rq_valid_r)) < (R_PTR_W + 1)'(R_DEPTH);
  assign r_wants = ra_active_r && r_credit && r_ok;
  assign r_grant = r_wants && !fetch_use[r_loc.bank][r_loc.half] &&
      !(op_wants && (op_loc_r.bank == r_loc.bank) && (op_loc_r.half == r_loc.half));
  assign r_issue = ra_active_r && r_credit && (r_ok ? r_grant : 1'b1);

  always_comb begin
    ra_nxt = ra_r;
    ra_active_nxt = ra_active_r;
    if (ar_fire) begin
      ra_nxt = burst_start(i_arid, i_araddr, i_arlen, i_arsize, i_arburst);
      ra_active_nxt = 1'b1;
    end else if (r_issue) begin
      ra_nxt.addr  = next_addr(ra_r.addr, ra_r.size, ra_r.wrap, ra_r.wrap_mask);
      ra_nxt.count = ra_r.count - 8'd1;
      if (ra_r.count == 8'd0) begin
        ra_active_nxt = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (r_issue) begin
      rq_ok_r   <= r_ok;
      rq_bank_r <= r_loc.bank;
      rq_half_r <= r_loc.half;
      rq_lane_r <= ra_r.addr[3];
      rq_last_r <= ra_r.count == 8'd0;
      rq_id_r   <= ra_r.id;
    end
  end

  assign rq_row = ram_rdata[rq_bank_r][rq_half_r];
  assign r_push = rq_valid_r;
  assign r_push_beat.id = rq_id_r;
  assign r_push_beat.data = !rq_ok_r ? '0 : rq_lane_r ? rq_row[127:64] : rq_row[63:0];
  assign r_push_beat.resp = rq_ok_r ? RESP_OKAY : RESP_SLVERR;
  assign r_push_beat.last = rq_last_r;

  assign o_rvalid = i_rst_n && (r_count_r != '0);
  assign r_pop = o_rvalid && i_rready;

  gsi_ram_1r1w #(
      .DEPTH   (R_DEPTH),
      .WIDTH   ($bits(r_beat_t)),
      .REG_READ(1'b0)
  ) u_r_queue (
      .i_clk  (i_clk),
      .i_we   (r_push),
      .i_waddr(r_wptr_r),
      .i_wdata(r_push_beat),
      .i_re   (o_rvalid),
      .i_raddr(r_rptr_r),
      .o_rdata(r_head)
  );

  assign o_rid = r_head.id;
  assign o_rdata = r_head.data;
  assign o_rresp = r_head.resp;
  assign o_rlast = r_head.last;

  // SRAM ports, fetch first, then the row operation, then the read burst
  assign ram_wdata = op_data_r;

  for (genvar bank = 0; bank < 2; bank++) begin : g_port_bank
    for (genvar half = 0; half < 2; half++) begin : g_port_half
      logic op_here;
      logic r_here;
      assign op_here = (op_loc_r.bank == 1'(bank)) && (op_loc_r.half == 1'(half));
      assign r_here = (r_loc.bank == 1'(bank)) && (r_loc.half == 1'(half));
      assign ram_en[bank][half] = fetch_use[bank][half] || (op_grant && op_here) ||
          (r_grant && r_here);
      assign ram_we[bank][half] = op_grant && op_here && (op_state_r == OP_WRITE);
      assign ram_addr[bank][half] = fetch_use[bank][half] ? fetch_row[half] :
          (op_wants && op_here) ? op_loc_r.row : r_loc.row;
    end
  end

  // state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wb_active_r <= 1'b0;
      wb_err_r <= 1'b0;
      gather_mask_r <= '0;
      op_valid_r <= 1'b0;
      op_state_r <= OP_NONE;
      op_last_r <= 1'b0;
      bvalid_r <= 1'b0;
      ra_active_r <= 1'b0;
      rq_valid_r <= 1'b0;
      r_wptr_r <= '0;
      r_rptr_r <= '0;
      r_count_r <= '0;
    end else begin
      wb_active_r <= wb_active_nxt;
      wb_err_r <= wb_err_nxt;
      gather_mask_r <= gather_mask_nxt;
      op_valid_r <= op_valid_nxt;
      op_state_r <= op_state_nxt;
      op_last_r <= op_last_nxt;
      bvalid_r <= bvalid_nxt;
      ra_active_r <= ra_active_nxt;
      rq_valid_r <= r_issue;
      r_wptr_r <= r_wptr_r + R_PTR_W'(r_push);
      r_rptr_r <= r_rptr_r + R_PTR_W'(r_pop);
      r_count_r <= r_count_r + (R_PTR_W + 1)'(r_push) - (R_PTR_W + 1)'(r_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    wb_r <= wb_nxt;
    gather_data_r <= gather_data_nxt;
    op_loc_r <= op_loc_nxt;
    op_data_r <= op_data_nxt;
    op_mask_r <= op_mask_nxt;
    op_err_r <= op_err_nxt;
    op_id_r <= op_id_nxt;
    bid_r <= bid_nxt;
    bresp_r <= bresp_nxt;
    ra_r <= ra_nxt;
  end

  // parameter checks
  if ((1 << BANK_BIT) != TCM_BANK_BYTES || TCM_BANK_BYTES < 2 * ROW_BYTES * 2) begin : g_bad_bank
    $error("gsi_tcm: TCM_BANK_BYTES must be a power of two of at least 64");
  end
  if (TCM_BASE[TCM_W-1:0] != '0) begin : g_bad_base
    $error("gsi_tcm: TCM_BASE must be aligned to the TCM size");
  end

  // assertions
`ifndef SYNTHESIS
  logic [3:0] loader_use;
  logic [3:0] fetch_use_flat;
  assign fetch_use_flat = fetch_use;
  assign loader_use = ram_en & ~fetch_use_flat;

  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_awvalid && !o_awready |=> i_awvalid &&
      $stable(
      {i_awid, i_awaddr, i_awlen, i_awsize, i_awburst}
  ))
  else $error("gsi_tcm: AW changed before it was accepted");
  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wvalid && !o_wready |=> i_wvalid && $stable(
      {i_wdata, i_wstrb, i_wlast}
  ))
  else $error("gsi_tcm: W changed before it was accepted");
  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_arvalid && !o_arready |=> i_arvalid &&
      $stable(
      {i_arid, i_araddr, i_arlen, i_arsize, i_arburst}
  ))
  else $error("gsi_tcm: AR changed before it was accepted");
  a_b_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_bvalid && !i_bready |=> o_bvalid && $stable(
      {o_bid, o_bresp}
  ))
  else $error("gsi_tcm: B changed before it was accepted");
  a_r_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rvalid && !i_rready |=> o_rvalid && $stable(
      {o_rid, o_rdata, o_rresp, o_rlast}
  ))
  else $error("gsi_tcm: R changed before it was accepted");
  a_wlast :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_fire |-> (i_wlast == w_last))
  else $error("gsi_tcm: WLAST does not match AWLEN");
  a_fetch_in_tcm :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fetch_en |-> (i_fetch_pkt[PKT_W-1:TCM_W-4] == TCM_BASE[31:TCM_W]))
  else $error("gsi_tcm: fetch outside the TCM");
  a_no_write_on_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (ram_we & fetch_use_flat) == '0)
  else $error("gsi_tcm: loader write on a half that fetch reads");
  a_one_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(ram_we))
  else $error("gsi_tcm: more than one row write in a cycle");
  a_loader_one_half :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(op_grant && r_grant && (op_loc_r.bank == r_loc.bank) && (op_loc_r.half == r_loc.half)))
  else $error("gsi_tcm: row operation and read burst on one half");
  a_loader_yields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      loader_use
  ) == $countones(
      {op_grant, r_grant}
  ))
  else $error("gsi_tcm: loader access on a half that fetch reads");
  a_r_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_count_r <= (R_PTR_W + 1)'(R_DEPTH))
  else $error("gsi_tcm: R queue overflow");
  a_op_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (w_fire && w_row_end) |-> !op_valid_r)
  else $error("gsi_tcm: row closed while the operation register is busy");

  // loader progress against fetch
  // A closed row is written by the third cycle in which fetch leaves its half free (and, for the
  // last row of a burst, B is free). The proof is dv/formal/tcm_loader.sby.
  logic       op_half_free;
  logic [1:0] op_free_seen_r;

  assign op_half_free = !fetch_use[op_loc_r.bank][op_loc_r.half] && op_b_free;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !op_valid_r) begin
      op_free_seen_r <= '0;
    end else if (op_half_free && (op_free_seen_r != 2'd3)) begin
      op_free_seen_r <= op_free_seen_r + 1'b1;
    end
  end

  a_loader_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) op_valid_r |-> (op_free_seen_r <= 2'd2))
  else $error("gsi_tcm: loader row still pending after three free cycles of its half");
  a_w_waits_for_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_wvalid && wb_active_r && !o_wready) |-> op_valid_r)
  else $error("gsi_tcm: write beat held with no row pending");
`endif
endmodule
