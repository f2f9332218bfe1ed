// Loader AXI4 slave of the TCM
// Write beats that fall on one row are gathered, and each closed row becomes a row operation. A
// row with all 16 byte strobes set is written once with fresh check bits, and any other row is
// read, corrected, merged and written back word by word. A read burst reads one row a beat and
// corrects the beat in the cycle its row arrives, on its way into a four-beat R queue. Every bank
// access is a request to gsi_tcm, which grants it on a half that fetch leaves free.
module gsi_tcm_loader
  import gsi_pkg::*;
  import gsi_ecc_pkg::*;
#(
    parameter int unsigned        TCM_BANK_BYTES = 65536,
    parameter logic        [31:0] TCM_BASE       = 32'h0000_0000
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  logic           [AXI_SLV_ID_W-1:0]      i_awid,
    input  logic           [  AXI_ADDR_W-1:0]      i_awaddr,
    input  logic           [             7:0]      i_awlen,
    input  logic           [             2:0]      i_awsize,
    input  logic           [             1:0]      i_awburst,
    input  logic                                   i_awvalid,
    output logic                                   o_awready,
    input  logic           [  AXI_DATA_W-1:0]      i_wdata,
    input  logic           [  AXI_STRB_W-1:0]      i_wstrb,
    input  logic                                   i_wlast,
    input  logic                                   i_wvalid,
    output logic                                   o_wready,
    output logic           [AXI_SLV_ID_W-1:0]      o_bid,
    output logic           [             1:0]      o_bresp,
    output logic                                   o_bvalid,
    input  logic                                   i_bready,
    input  logic           [AXI_SLV_ID_W-1:0]      i_arid,
    input  logic           [  AXI_ADDR_W-1:0]      i_araddr,
    input  logic           [             7:0]      i_arlen,
    input  logic           [             2:0]      i_arsize,
    input  logic           [             1:0]      i_arburst,
    input  logic                                   i_arvalid,
    output logic                                   o_arready,
    output logic           [AXI_SLV_ID_W-1:0]      o_rid,
    output logic           [  AXI_DATA_W-1:0]      o_rdata,
    output logic           [             1:0]      o_rresp,
    output logic                                   o_rlast,
    output logic                                   o_rvalid,
    input  logic                                   i_rready,
    input  logic                                   i_ecc_check,
    input  logic                                   i_init_busy,
    input  logic           [             1:0][1:0] i_fetch_use,
    input  ecc_row_t       [             1:0][1:0] i_ram_rdata,
    input  logic                                   i_inject_valid,
    input  ecc_row_check_t                         i_inject_mask,
    output logic                                   o_inject_taken,
    output ecc_event_t                             o_event_write,
    output ecc_event_t                             o_event_read,
    output logic                                   o_row_pending,
    output logic                                   o_row_wants,
    output logic                                   o_row_write_wants,
    output logic                                   o_row_write,
    output ecc_loc_t                               o_row_loc,
    output ecc_row_t                               o_row_wdata,
    output logic                                   o_read_wants,
    output ecc_loc_t                               o_read_loc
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

  // The count field of an event may be wider than two bits, so counts are cast to its own type.
  typedef logic [$bits(o_event_write.ce)-1:0] event_count_t;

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

  function automatic ecc_loc_t loc_to(loc_t loc);
    ecc_loc_t result;
    result.cache = 1'b0;
    result.unit  = loc.bank;
    result.half  = loc.half;
    result.row   = ECC_ROW_W'(loc.row);
    return result;
  endfunction

  // byte address bits 31:3 of one word of a row
  function automatic logic [28:0] word_of(loc_t loc, logic word);
    return {TCM_BASE[31:TCM_W], loc.bank, loc.row, loc.half, word};
  endfunction

  // write burst
  burst_t                            wb_r;
  burst_t                            wb_nxt;
  logic                              wb_active_r;
  logic                              wb_active_nxt;
  logic                              wb_err_r;
  logic                              wb_err_nxt;
  logic                              aw_fire;
  logic                              w_fire;
  logic                              w_ok;
  logic                              w_last;
  logic                              w_row_end;
  row_mask_t                         beat_mask;
  packet_t                           beat_data;

  // row gathering
  row_mask_t                         gather_mask_r;
  row_mask_t                         gather_mask_nxt;
  packet_t                           gather_data_r;
  packet_t                           gather_data_nxt;
  row_mask_t                         merged_mask;
  packet_t                           merged_data;

  // row operation
  logic                              op_valid_r;
  logic                              op_valid_nxt;
  op_state_e                         op_state_r;
  op_state_e                         op_state_nxt;
  loc_t                              op_loc_r;
  loc_t                              op_loc_nxt;
  packet_t                           op_data_r;
  packet_t                           op_data_nxt;
  row_mask_t                         op_mask_r;
  row_mask_t                         op_mask_nxt;
  logic           [             1:0] op_fresh_r;
  logic           [             1:0] op_fresh_nxt;
  ecc_row_check_t                    op_check_r;
  ecc_row_check_t                    op_check_nxt;
  logic                              op_last_r;
  logic                              op_last_nxt;
  logic                              op_err_r;
  logic                              op_err_nxt;
  logic           [AXI_SLV_ID_W-1:0] op_id_r;
  logic           [AXI_SLV_ID_W-1:0] op_id_nxt;
  logic                              op_b_free;
  logic                              op_wants;
  logic                              op_write_wants;
  logic                              op_grant;
  logic                              op_done;
  ecc_row_t                          op_rdata;
  ecc_row_check_t                    op_wcheck;

  // merge of a read-modify-write, per word
  ecc_word_t      [             1:0] merge_word;
  logic           [             1:0] merge_partial;
  logic           [             1:0] merge_keep;
  logic           [             1:0] merge_ce;
  logic           [             1:0] merge_ue;
  logic                              merge_refused;
  ecc_event_t                        event_write_r;
  ecc_event_t                        event_write_nxt;

  // write response
  logic                              bvalid_r;
  logic                              bvalid_nxt;
  logic           [AXI_SLV_ID_W-1:0] bid_r;
  logic           [AXI_SLV_ID_W-1:0] bid_nxt;
  logic           [             1:0] bresp_r;
  logic           [             1:0] bresp_nxt;
  logic                              b_post;

  assign o_awready = i_rst_n && !wb_active_r && !i_init_busy;
  assign aw_fire = i_awvalid && o_awready;

  assign w_ok = !wb_r.bad && in_tcm(wb_r.addr[31:TCM_W]);
  assign w_last = wb_r.count == 8'd0;
  assign w_row_end = row_end(wb_r.addr[3:0], wb_r.size, wb_r.wrap, wb_r.wrap_mask[6:4], w_last);

  // A beat that closes its row needs the operation register, which is checked from registered
  // state only to keep the fetch address out of WREADY.
  assign o_wready = i_rst_n && wb_active_r && !i_init_busy && (!w_row_end || !op_valid_r);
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

    // A refused word of an earlier row fails the burst. The burst is still open then, because
    // its last beat needs the operation register.
    if (merge_refused && !op_last_r) begin
      wb_err_nxt = 1'b1;
    end
  end

  // The write of a burst's last row waits for a free B register, so B is raised in the cycle
  // after the row is written.
  assign op_b_free = !op_last_r || !bvalid_r;
  assign op_wants = op_valid_r &&
      ((op_state_r == OP_READ) || ((op_state_r == OP_WRITE) && op_b_free));
  assign op_write_wants = op_wants && (op_state_r == OP_WRITE);
  assign op_grant = op_wants && !i_fetch_use[op_loc_r.bank][op_loc_r.half];
  assign op_done = op_valid_r &&
      (((op_state_r == OP_WRITE) && op_grant) || ((op_state_r == OP_NONE) && op_b_free));
  assign op_rdata = i_ram_rdata[op_loc_r.bank][op_loc_r.half];

  // Each word of the row read is either written in full (fresh check bits), untouched (copied
  // with its stored check bits, so a latent error stays visible), or partly written. A partial
  // word is corrected and merged, unless it is uncorrectable, in which case it stays as read and
  // the burst gets SLVERR.
  for (genvar word = 0; word < 2; word++) begin : g_merge
    logic [7:0] strobes;
    assign strobes = op_mask_r[8*word+:8];
    assign merge_word[word] = ecc_correct(op_rdata.data[64*word+:64], op_rdata.check[8*word+:8]);
    assign merge_partial[word] = (strobes != 8'h00) && (strobes != 8'hFF);
    assign merge_ce[word] = i_ecc_check && merge_partial[word] && merge_word[word].ce;
    assign merge_ue[word] = i_ecc_check && merge_partial[word] && merge_word[word].ue;
    assign merge_keep[word] = (strobes == 8'h00) || merge_ue[word];
  end

  assign merge_refused = op_valid_r && (op_state_r == OP_MERGE) && (merge_ue != 2'b00);

  always_comb begin
    op_valid_nxt = op_valid_r;
    op_state_nxt = op_state_r;
    op_loc_nxt = op_loc_r;
    op_data_nxt = op_data_r;
    op_mask_nxt = op_mask_r;
    op_fresh_nxt = op_fresh_r;
    op_check_nxt = op_check_r;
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
        for (int word = 0; word < 2; word++) begin
          logic [63:0] read_word;
          read_word = i_ecc_check ? merge_word[word].data : op_rdata.data[64*word+:64];
          if (merge_keep[word]) begin
            op_data_nxt[64*word+:64] = op_rdata.data[64*word+:64];
            op_check_nxt[8*word+:8] = op_rdata.check[8*word+:8];
            op_fresh_nxt[word] = 1'b0;
          end else begin
            for (int i = 0; i < 8; i++) begin
              if (!op_mask_r[8*word+i]) begin
                op_data_nxt[64*word+8*i+:8] = read_word[8*i+:8];
              end
            end
            op_fresh_nxt[word] = 1'b1;
          end
        end
        if (merge_ue != 2'b00) begin
          op_err_nxt = 1'b1;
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
      op_fresh_nxt = {&merged_mask[15:8], &merged_mask[7:0]};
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

  // write-side check bits, with a pending injection mask on top
  for (genvar word = 0; word < 2; word++) begin : g_wcheck
    ecc_check_t check;
    assign check = op_fresh_r[word] ? ecc_encode(op_data_r[64*word+:64]) : op_check_r[8*word+:8];
    assign op_wcheck[8*word+:8] = check ^ (i_inject_valid ? i_inject_mask[8*word+:8] : 8'h00);
  end

  assign o_inject_taken = op_grant && (op_state_r == OP_WRITE) && i_inject_valid;

  // row requests towards the banks
  assign o_row_pending = op_valid_r;
  assign o_row_wants = op_wants;
  assign o_row_write_wants = op_write_wants;
  assign o_row_write = op_grant && (op_state_r == OP_WRITE);
  assign o_row_loc = loc_to(op_loc_r);
  assign o_row_wdata.data = op_data_r;
  assign o_row_wdata.check = op_wcheck;

  // merge errors, counted once in the merge cycle
  always_comb begin
    event_write_nxt = '0;
    if (op_valid_r && (op_state_r == OP_MERGE)) begin
      event_write_nxt.ce   = event_count_t'(merge_ce[0]) + event_count_t'(merge_ce[1]);
      event_write_nxt.ue   = merge_ue != 2'b00;
      event_write_nxt.word = word_of(op_loc_r, !merge_ue[0]);
    end
  end

  assign o_event_write = event_write_r;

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
  burst_t                        ra_r;
  burst_t                        ra_nxt;
  logic                          ra_active_r;
  logic                          ra_active_nxt;
  logic                          ar_fire;
  logic                          r_ok;
  loc_t                          r_loc;
  logic                          r_credit;
  logic                          r_wants;
  logic                          r_grant;
  logic                          r_issue;

  // beat in the SRAM read cycle
  logic                          rq_valid_r;
  logic                          rq_ok_r;
  logic                          rq_bank_r;
  logic                          rq_half_r;
  logic                          rq_lane_r;
  logic                          rq_last_r;
  logic       [AXI_SLV_ID_W-1:0] rq_id_r;
  logic       [            28:0] rq_word_r;
  ecc_row_t                      rq_row;
  logic       [            63:0] rq_raw;
  ecc_word_t                     rq_decoded;
  logic                          rq_ce;
  logic                          rq_ue;
  ecc_event_t                    event_read_r;
  ecc_event_t                    event_read_nxt;

  // R beat queue
  logic       [     R_PTR_W-1:0] r_wptr_r;
  logic       [     R_PTR_W-1:0] r_rptr_r;
  logic       [       R_PTR_W:0] r_count_r;
  logic                          r_push;
  logic                          r_pop;
  r_beat_t                       r_push_beat;
  r_beat_t                       r_head;

  assign o_arready = i_rst_n && !ra_active_r && !i_init_busy;
  assign ar_fire = i_arvalid && o_arready;

  assign r_ok = !ra_r.bad && in_tcm(ra_r.addr[31:TCM_W]);
  assign r_loc = loc_of(ra_r.addr);

  // Issue only when the queue has room for every beat already in flight, so R backpressure
  // never holds an SRAM output.
  assign r_credit = (r_count_r + (R_PTR_W + 1)'(rq_valid_r)) < (R_PTR_W + 1)'(R_DEPTH);
  assign r_wants = ra_active_r && r_credit && r_ok && !i_init_busy;
  assign r_grant = r_wants && !i_fetch_use[r_loc.bank][r_loc.half] &&
      !(op_wants && (op_loc_r.bank == r_loc.bank) && (op_loc_r.half == r_loc.half));
  assign r_issue = ra_active_r && r_credit && !i_init_busy && (r_ok ? r_grant : 1'b1);

  assign o_read_wants = r_wants;
  assign o_read_loc = loc_to(r_loc);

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
      rq_word_r <= ra_r.addr[31:3];
    end
  end

  // beat correction, in the cycle the row arrives
  assign rq_row = i_ram_rdata[rq_bank_r][rq_half_r];
  assign rq_raw = rq_lane_r ? rq_row.data[127:64] : rq_row.data[63:0];
  assign rq_decoded = ecc_correct(rq_raw, rq_lane_r ? rq_row.check[15:8] : rq_row.check[7:0]);
  assign rq_ce = rq_valid_r && rq_ok_r && i_ecc_check && rq_decoded.ce;
  assign rq_ue = rq_valid_r && rq_ok_r && i_ecc_check && rq_decoded.ue;

  assign r_push = rq_valid_r;
  assign r_push_beat.id = rq_id_r;
  assign r_push_beat.data = (!rq_ok_r || rq_ue) ? '0 : i_ecc_check ? rq_decoded.data : rq_raw;
  assign r_push_beat.resp = (rq_ok_r && !rq_ue) ? RESP_OKAY : RESP_SLVERR;
  assign r_push_beat.last = rq_last_r;

  always_comb begin
    event_read_nxt = '0;
    event_read_nxt.ce = event_count_t'(rq_ce);
    event_read_nxt.ue = rq_ue;
    event_read_nxt.word = rq_word_r;
  end

  assign o_event_read = event_read_r;

  // A corrected beat has no use for its check bits.
  logic unused_rq_check;
  assign unused_rq_check = ^rq_decoded.check;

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

  assign o_rid   = r_head.id;
  assign o_rdata = r_head.data;
  assign o_rresp = r_head.resp;
  assign o_rlast = r_head.last;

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
      event_write_r <= '0;
      event_read_r <= '0;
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
      event_write_r <= event_write_nxt;
      event_read_r <= event_read_nxt;
    end
  end

  // The burst registers (wb_r, ra_r), the gathered row, the row operation's location and data and
  // the B fields have no reset on purpose. Every use is qualified by a flag or mask that is reset
  // (wb_active_r, ra_active_r, gather_mask_r, op_valid_r, bvalid_r).
  always_ff @(posedge i_clk) begin
    wb_r <= wb_nxt;
    gather_data_r <= gather_data_nxt;
    op_loc_r <= op_loc_nxt;
    op_data_r <= op_data_nxt;
    op_mask_r <= op_mask_nxt;
    op_fresh_r <= op_fresh_nxt;
    op_check_r <= op_check_nxt;
    op_err_r <= op_err_nxt;
    op_id_r <= op_id_nxt;
    bid_r <= bid_nxt;
    bresp_r <= bresp_nxt;
    ra_r <= ra_nxt;
  end

  // assertions
`ifndef SYNTHESIS
  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_awvalid && !o_awready |=> i_awvalid &&
      $stable(
      {i_awid, i_awaddr, i_awlen, i_awsize, i_awburst}
  ))
  else $error("gsi_tcm_loader: AW changed before it was accepted");
  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wvalid && !o_wready |=> i_wvalid && $stable(
      {i_wdata, i_wstrb, i_wlast}
  ))
  else $error("gsi_tcm_loader: W changed before it was accepted");
  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_arvalid && !o_arready |=> i_arvalid &&
      $stable(
      {i_arid, i_araddr, i_arlen, i_arsize, i_arburst}
  ))
  else $error("gsi_tcm_loader: AR changed before it was accepted");
  a_b_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_bvalid && !i_bready |=> o_bvalid && $stable(
      {o_bid, o_bresp}
  ))
  else $error("gsi_tcm_loader: B changed before it was accepted");
  a_r_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rvalid && !i_rready |=> o_rvalid && $stable(
      {o_rid, o_rdata, o_rresp, o_rlast}
  ))
  else $error("gsi_tcm_loader: R changed before it was accepted");
  a_wlast :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_fire |-> (i_wlast == w_last))
  else $error("gsi_tcm_loader: WLAST does not match AWLEN");
  a_loader_one_half :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(op_grant && r_grant && (op_loc_r.bank == r_loc.bank) && (op_loc_r.half == r_loc.half)))
  else $error("gsi_tcm_loader: row operation and read burst on one half");
  a_loader_yields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(op_grant && i_fetch_use[op_loc_r.bank][op_loc_r.half]) &&
    !(r_grant && i_fetch_use[r_loc.bank][r_loc.half]))
  else $error("gsi_tcm_loader: loader access on a half that fetch reads");
  a_merge_fresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (op_valid_r && (op_state_r == OP_MERGE)) |->
      (!merge_word[0].ce || (merge_word[0].check == ecc_encode(
      merge_word[0].data
  ))) && (!merge_word[1].ce || (merge_word[1].check == ecc_encode(
      merge_word[1].data
  ))))
  else $error("gsi_tcm_loader: corrected word whose check bits are not fresh");
  a_r_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_count_r <= (R_PTR_W + 1)'(R_DEPTH))
  else $error("gsi_tcm_loader: R queue overflow");
  a_op_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (w_fire && w_row_end) |-> !op_valid_r)
  else $error("gsi_tcm_loader: row closed while the operation register is busy");

  // loader progress against fetch
  // A closed row is written by the third cycle in which fetch leaves its half free (and, for the
  // last row of a burst, B is free). The proof is dv/formal/tcm_loader.sby.
  logic       op_half_free;
  logic [1:0] op_free_seen_r;

  assign op_half_free = !i_fetch_use[op_loc_r.bank][op_loc_r.half] && op_b_free;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !op_valid_r) begin
      op_free_seen_r <= '0;
    end else if (op_half_free && (op_free_seen_r != 2'd3)) begin
      op_free_seen_r <= op_free_seen_r + 1'b1;
    end
  end

  a_loader_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) op_valid_r |-> (op_free_seen_r <= 2'd2))
  else $error("gsi_tcm_loader: loader row still pending after three free cycles of its half");
  a_w_waits_for_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_wvalid && wb_active_r && !o_wready) |-> op_valid_r || i_init_busy)
  else $error("gsi_tcm_loader: write beat held with no row pending and no initialization");
`endif
endmodule
