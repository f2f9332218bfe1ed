// Instruction cache line writer and data macros
// The data macros of both ways are read in A for the two packets of a block, one half of a line
// each, and the hit way is picked in L. The writer takes one complete, clean line buffer at a time
// and writes its two halves, with fresh check bits, in cycles that the fetch leaves the macros
// free. The line is installed after its second half and dropped if an invalidate, a zeroize or a
// fault has reached its buffer. Correction write-backs and the scrubber take a macro that neither
// the fetch nor the writer needs in that cycle, in that order.
module gsi_icache_writer
  import gsi_pkg::*;
  import gsi_ecc_pkg::*;
(
    input  logic                                                    i_clk,
    input  logic                                                    i_rst_n,
    input  logic       [         1:0]                               i_lookup,
    input  logic                                                    i_lookup_half,
    input  line_addr_t [         1:0]                               i_lane_line,
    input  logic       [  XREADS-1:0]                               i_fb_busy,
    input  logic       [  XREADS-1:0]                               i_fb_full,
    input  logic       [  XREADS-1:0]                               i_fb_clean,
    input  logic       [  XREADS-1:0]                               i_fb_cover_now,
    input  logic       [  XREADS-1:0]                               i_fb_kill_now,
    input  xread_t     [  XREADS-1:0]                               i_fb_read,
    input  beat_t      [  XREADS-1:0][LINE_BEATS-1:0]               i_fb_data,
    input  logic                                                    i_victim_ok,
    input  logic                                                    i_victim_way,
    output logic                                                    o_wr_active,
    output xid_t                                                    o_wr_id,
    output logic                                                    o_wr_way,
    output logic                                                    o_wr_start,
    output xid_t                                                    o_wr_start_id,
    output logic       [IC_SET_W-1:0]                               o_wr_start_set,
    output logic                                                    o_wr_abort,
    output logic                                                    o_wr_install,
    output line_addr_t                                              o_wr_line,
    output ecc_row_t   [ IC_WAYS-1:0][           1:0]               o_ram_rdata,
    input  logic                                                    i_cbuf_wb_valid,
    input  ecc_loc_t                                                i_cbuf_wb_loc,
    input  ecc_row_t                                                i_cbuf_wb_row,
    output logic                                                    o_cbuf_wb_grant,
    input  logic                                                    i_scrub_valid,
    input  logic                                                    i_scrub_write,
    input  ecc_loc_t                                                i_scrub_loc,
    input  ecc_row_t                                                i_scrub_row,
    output logic                                                    o_scrub_grant,
    output ecc_row_t                                                o_scrub_rdata,
    output logic       [ IC_WAYS-1:0][           1:0]               o_write_en,
    output logic       [ IC_WAYS-1:0][           1:0][IC_SET_W-1:0] o_write_set
);

  // data macros, way by packet parity
  logic       [ IC_WAYS-1:0][         1:0]               ram_en;
  logic       [ IC_WAYS-1:0][         1:0]               ram_we;
  logic       [ IC_WAYS-1:0][         1:0][IC_SET_W-1:0] ram_addr;
  ecc_row_t   [ IC_WAYS-1:0][         1:0]               ram_wdata;
  ecc_row_t   [ IC_WAYS-1:0][         1:0]               ram_rdata;
  logic       [         1:0]                             read_half;
  logic       [         1:0][IC_SET_W-1:0]               read_set;

  // line writer
  logic                                                  wr_active_r;
  logic                                                  wr_active_nxt;
  xid_t                                                  wr_id_r;
  xid_t                                                  wr_id_nxt;
  logic                                                  wr_way_r;
  logic                                                  wr_way_nxt;
  logic       [         1:0]                             wr_done_r;
  logic       [         1:0]                             wr_done_nxt;
  logic                                                  wr_start;
  xid_t                                                  wr_start_id;
  logic       [         1:0]                             wr_half;
  logic                                                  wr_abort;
  logic                                                  wr_install;
  logic       [IC_SET_W-1:0]                             start_set;
  line_addr_t                                            wr_line;
  ecc_row_t   [         1:0]                             fill_row;

  // correction write-back and scrubber
  logic       [ IC_WAYS-1:0][         1:0]               fill_owns;
  logic       [ IC_WAYS-1:0][         1:0]               fill_we;
  logic       [ IC_WAYS-1:0][         1:0]               cbuf_at;
  logic       [ IC_WAYS-1:0][         1:0]               scrub_at;
  logic       [ IC_WAYS-1:0][         1:0]               cbuf_grant;
  logic       [ IC_WAYS-1:0][         1:0]               scrub_grant;
  logic       [ IC_WAYS-1:0][         1:0]               scrub_read_r;
  logic       [ IC_WAYS-1:0][         1:0][IC_SET_W-1:0] write_set;

  // line writer: one line at a time, halves in cycles the fetch leaves the macro free
  always_comb begin
    wr_start    = 1'b0;
    wr_start_id = '0;
    for (int id = XREADS - 1; id >= 0; id--) begin
      if (i_fb_busy[id] && i_fb_full[id] && i_fb_clean[id]) begin
        wr_start    = !wr_active_r;
        wr_start_id = xid_t'(id);
      end
    end
  end

  assign read_half[0] = (i_lookup[0] && !i_lookup_half) || (i_lookup[1] && i_lookup_half);
  assign read_half[1] = (i_lookup[0] && i_lookup_half) || (i_lookup[1] && !i_lookup_half);
  assign read_set[0] = i_lookup_half ? i_lane_line[1][IC_SET_W-1:0] : i_lane_line[0][IC_SET_W-1:0];
  assign read_set[1] = i_lane_line[0][IC_SET_W-1:0];

  assign start_set = i_fb_read[wr_start_id].line[IC_SET_W-1:0];
  assign wr_line = i_fb_read[wr_id_r].line;

  assign wr_half = {2{wr_active_r}} & ~wr_done_r & ~read_half;
  assign wr_abort   = wr_active_r && (!i_fb_clean[wr_id_r] || i_fb_cover_now[wr_id_r] ||
                                      i_fb_kill_now[wr_id_r]);
  assign wr_install = wr_active_r && !wr_abort && (wr_done_r == 2'b11);

  always_comb begin
    wr_active_nxt = wr_active_r;
    wr_id_nxt     = wr_id_r;
    wr_way_nxt    = wr_way_r;
    wr_done_nxt   = wr_done_r | wr_half;
    if (wr_abort || wr_install) begin
      wr_active_nxt = 1'b0;
    end
    if (wr_start && i_victim_ok) begin
      wr_active_nxt = 1'b1;
      wr_id_nxt     = wr_start_id;
      wr_way_nxt    = i_victim_way;
      wr_done_nxt   = 2'b00;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_active_r <= 1'b0;
      wr_id_r     <= '0;
      wr_way_r    <= 1'b0;
      wr_done_r   <= '0;
    end else begin
      wr_active_r <= wr_active_nxt;
      wr_id_r     <= wr_id_nxt;
      wr_way_r    <= wr_way_nxt;
      wr_done_r   <= wr_done_nxt;
    end
  end

  // Maintenance requests come from registered state, and so do the write data and address
  // selects below. The fetch read reaches only the enables and the grants, because it is late.
  always_comb begin
    for (int way = 0; way < IC_WAYS; way++) begin
      for (int half = 0; half < 2; half++) begin
        fill_owns[way][half] = wr_active_r && !wr_done_r[half] && (wr_way_r == 1'(way));
        cbuf_at[way][half] = i_cbuf_wb_valid && i_cbuf_wb_loc.cache &&
            (i_cbuf_wb_loc.unit == 1'(way)) && (i_cbuf_wb_loc.half == 1'(half));
        scrub_at[way][half] = i_scrub_valid && (i_scrub_loc.unit == 1'(way)) &&
            (i_scrub_loc.half == 1'(half));
        cbuf_grant[way][half] = cbuf_at[way][half] && !read_half[half] && !fill_owns[way][half];
        scrub_grant[way][half] = scrub_at[way][half] && !read_half[half] && !fill_owns[way][half] &&
            !cbuf_at[way][half];
      end
    end
  end

  assign o_cbuf_wb_grant = |cbuf_grant;
  assign o_scrub_grant   = |scrub_grant;

  // fill rows, check bits per beat
  for (genvar half = 0; half < 2; half++) begin : g_fill_row
    assign fill_row[half].data  = {i_fb_data[wr_id_r][2*half+1], i_fb_data[wr_id_r][2*half]};
    assign fill_row[half].check = ecc_encode_row(fill_row[half].data);
  end

  // data macros
  always_comb begin
    for (int way = 0; way < IC_WAYS; way++) begin
      for (int half = 0; half < 2; half++) begin
        fill_we[way][half] = wr_half[half] && !wr_abort && (wr_way_r == 1'(way));
        if (fill_owns[way][half]) begin
          write_set[way][half] = wr_line[IC_SET_W-1:0];
          ram_wdata[way][half] = fill_row[half];
        end else if (cbuf_at[way][half]) begin
          write_set[way][half] = i_cbuf_wb_loc.row[IC_SET_W-1:0];
          ram_wdata[way][half] = i_cbuf_wb_row;
        end else begin
          write_set[way][half] = i_scrub_loc.row[IC_SET_W-1:0];
          ram_wdata[way][half] = i_scrub_row;
        end
        ram_we[way][half] = fill_we[way][half] || cbuf_grant[way][half] ||
                            (scrub_grant[way][half] && i_scrub_write);
        ram_en[way][half] = read_half[half] || ram_we[way][half] || scrub_grant[way][half];
        ram_addr[way][half] = read_half[half] ? read_set[half] : write_set[way][half];
      end
    end
  end

  for (genvar way = 0; way < IC_WAYS; way++) begin : g_way_ram
    for (genvar half = 0; half < 2; half++) begin : g_half_ram
      gsi_ram_ecc #(
          .DEPTH(IC_SETS)
      ) u_data (
          .i_clk  (i_clk),
          .i_en   (ram_en[way][half]),
          .i_we   (ram_we[way][half]),
          .i_addr (ram_addr[way][half]),
          .i_wdata(ram_wdata[way][half]),
          .o_rdata(ram_rdata[way][half])
      );
    end
  end

  // raw row of a scrub read, the cycle after its grant
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scrub_read_r <= '0;
    end else begin
      scrub_read_r <= scrub_grant & {(IC_WAYS * 2) {!i_scrub_write}};
    end
  end

  always_comb begin
    o_scrub_rdata = '0;
    for (int way = 0; way < IC_WAYS; way++) begin
      for (int half = 0; half < 2; half++) begin
        if (scrub_read_r[way][half]) o_scrub_rdata = o_scrub_rdata | ram_rdata[way][half];
      end
    end
  end

  // Row writes of the line writer and the scrubber. The correction buffer's own write-backs are
  // left out, because they carry what the buffer already holds.
  assign o_write_en     = fill_we | (scrub_grant & {(IC_WAYS * 2) {i_scrub_write}});
  assign o_write_set    = write_set;

  // writer state for the tag store, the line buffers and L
  assign o_wr_active    = wr_active_r;
  assign o_wr_id        = wr_id_r;
  assign o_wr_way       = wr_way_r;
  assign o_wr_start     = wr_start;
  assign o_wr_start_id  = wr_start_id;
  assign o_wr_start_set = start_set;
  assign o_wr_abort     = wr_abort;
  assign o_wr_install   = wr_install;
  assign o_wr_line      = wr_line;
  assign o_ram_rdata    = ram_rdata;

  // assertions
`ifndef SYNTHESIS
  a_writer_holds_full_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_active_r |-> (i_fb_busy[wr_id_r] && i_fb_full[wr_id_r]));
  a_write_never_meets_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(|(wr_half & read_half)));

  for (genvar half = 0; half < 2; half++) begin : g_half_checks
    a_macro_write_never_meets_read :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_half[half] |-> !(ram_we[0][half] || ram_we[1][half]));
  end

  a_one_macro_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(|(fill_we & (cbuf_grant | scrub_grant))) && !(|(cbuf_grant & scrub_grant)));
  a_cbuf_wb_in_set_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_cbuf_wb_valid && i_cbuf_wb_loc.cache) |-> (i_cbuf_wb_loc.row[ECC_ROW_W-1:IC_SET_W] == '0));
  a_scrub_is_a_cache_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_scrub_valid |-> (i_scrub_loc.cache && (i_scrub_loc.row[ECC_ROW_W-1:IC_SET_W] == '0)));
`endif

endmodule
