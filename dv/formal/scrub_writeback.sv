// Scrubber: no write-back or invalidate after another unit's write of the row, the corrected row
// written back, nothing in replay
module scrub_writeback
  import gsi_pkg::*;
  import gsi_ecc_pkg::*;
(
    input logic                      i_clk,
    input logic                      i_rst_n,
    input logic                      i_enable,
    input logic                      i_check,
    input logic     [3:0]            i_interval,
    input logic                      i_replay_hold,
    input logic                      i_init_busy,
    input logic                      i_tcm_grant,
    input ecc_row_t                  i_tcm_rdata,
    input logic                      i_cache_grant,
    input ecc_row_t                  i_cache_rdata,
    input logic     [1:0]            i_line_valid,
    input logic     [1:0][26:0]      i_line_addr,
    input logic                      i_tcm_write_valid,
    input ecc_loc_t                  i_tcm_write_loc,
    input logic     [1:0][ 1:0]      i_cache_write_en,
    input logic     [1:0][ 1:0][6:0] i_cache_write_set,
    input logic     [2:0]            i_cache_clear_valid,
    input logic     [2:0]            i_cache_clear_way,
    input logic     [2:0][ 6:0]      i_cache_clear_set,
    input logic                      i_cache_clear_all,
    input logic                      i_probe_hit,
    input ecc_loc_t                  i_tracked
);

  // two rows a half
  localparam int unsigned BANK_BYTES = 64;

  logic             tcm_valid;
  logic             tcm_write;
  ecc_loc_t         loc;
  ecc_row_t         row;
  logic             cache_valid;
  logic             cache_write;
  logic       [6:0] query_set;
  logic             inv_valid;
  logic             inv_way;
  logic       [6:0] inv_set;
  ecc_loc_t         probe_loc;
  ecc_event_t       scrub_event;
  logic             pass_done;

  gsi_scrub #(
      .TCM_BANK_BYTES(BANK_BYTES),
      .XIP_EN        (1'b1)
  ) u_dut (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_enable           (i_enable),
      .i_check            (i_check),
      .i_interval         (i_interval),
      .i_replay_hold      (i_replay_hold),
      .i_init_busy        (i_init_busy),
      .o_tcm_valid        (tcm_valid),
      .o_tcm_write        (tcm_write),
      .o_loc              (loc),
      .o_row              (row),
      .i_tcm_grant        (i_tcm_grant),
      .i_tcm_rdata        (i_tcm_rdata),
      .o_cache_valid      (cache_valid),
      .o_cache_write      (cache_write),
      .i_cache_grant      (i_cache_grant),
      .i_cache_rdata      (i_cache_rdata),
      .o_query_set        (query_set),
      .i_line_valid       (i_line_valid),
      .i_line_addr        (i_line_addr),
      .o_cache_inv_valid  (inv_valid),
      .o_cache_inv_way    (inv_way),
      .o_cache_inv_set    (inv_set),
      .i_tcm_write_valid  (i_tcm_write_valid),
      .i_tcm_write_loc    (i_tcm_write_loc),
      .i_cache_write_en   (i_cache_write_en),
      .i_cache_write_set  (i_cache_write_set),
      .i_cache_clear_valid(i_cache_clear_valid),
      .i_cache_clear_way  (i_cache_clear_way),
      .i_cache_clear_set  (i_cache_clear_set),
      .i_cache_clear_all  (i_cache_clear_all),
      .o_probe_loc        (probe_loc),
      .i_probe_hit        (i_probe_hit),
      .o_event            (scrub_event),
      .o_pass_done        (pass_done)
  );

  // reset in the first cycle, and one tracked row throughout
  logic     init_r = 1'b1;
  ecc_loc_t tracked_r;
  ecc_loc_t tracked_past_r;

  assign tracked_r = i_tracked;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    tracked_past_r <= i_tracked;
  end

  always_comb begin
    if (!init_r) assume (i_tracked == tracked_past_r);
  end

  // grants
  logic tcm_granted;
  logic cache_granted;
  logic granted;
  logic tracked_read;
  logic tracked_write;

  assign tcm_granted   = tcm_valid && i_tcm_grant;
  assign cache_granted = cache_valid && i_cache_grant;
  assign granted       = tcm_granted || cache_granted;
  assign tracked_read  = granted && !(tcm_granted ? tcm_write : cache_write) && (loc == tracked_r);
  assign tracked_write = granted && (tcm_granted ? tcm_write : cache_write) && (loc == tracked_r);

  // The arrays grant only a request, and no other unit writes a half in the cycle the scrubber
  // has it. Initialization holds every TCM half.
  always_comb begin
    if (init_r) assume (!i_rst_n);
    assume (!(i_tcm_grant && !tcm_valid));
    assume (!(i_cache_grant && !cache_valid));
    assume (!(i_tcm_write_valid && i_tcm_write_loc.cache));
    if (tcm_granted) begin
      assume (!i_init_busy);
      assume (!(i_tcm_write_valid && (i_tcm_write_loc.unit == loc.unit) &&
                (i_tcm_write_loc.half == loc.half)));
    end
    if (cache_granted) assume (!i_cache_write_en[loc.unit][loc.half]);
  end

  // other units' writes and clears of the tracked row
  logic tracked_written;

  always_comb begin
    tracked_written = 1'b0;
    if (!tracked_r.cache) begin
      tracked_written = i_init_busy || (i_tcm_write_valid && (i_tcm_write_loc == tracked_r));
    end else begin
      tracked_written = i_cache_clear_all ||
          (i_cache_write_en[tracked_r.unit][tracked_r.half] &&
           (i_cache_write_set[tracked_r.unit][tracked_r.half] == tracked_r.row[6:0]));
      for (int port = 0; port < 3; port++) begin
        if (i_cache_clear_valid[port] && (i_cache_clear_way[port] == tracked_r.unit) &&
            (i_cache_clear_set[port] == tracked_r.row[6:0])) begin
          tracked_written = 1'b1;
        end
      end
    end
  end

  // Stale from another unit's write of the row up to the next scrub read of it. The last read
  // names the row that the scrubber holds.
  logic stale_r;
  logic read_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stale_r     <= 1'b1;
      read_last_r <= 1'b0;
    end else begin
      if (tracked_read) stale_r <= tracked_written;
      else stale_r <= stale_r || tracked_written;
      if (granted && !(tcm_granted ? tcm_write : cache_write)) read_last_r <= tracked_read;
    end
  end

  // The row read for the tracked position, corrected word by word, is what a write-back carries.
  logic     read_next_r;
  logic     read_cache_r;
  ecc_row_t fixed_r;
  ecc_row_t read_row;
  ecc_row_t fixed_row;

  assign read_row = read_cache_r ? i_cache_rdata : i_tcm_rdata;

  for (genvar half = 0; half < 2; half++) begin : g_fix
    ecc_word_t word;
    assign word = ecc_correct(read_row.data[64*half+:64], read_row.check[8*half+:8]);
    assign fixed_row.data[64*half+:64] = word.data;
    assign fixed_row.check[8*half+:8] = word.check;
  end

  always_ff @(posedge i_clk) begin
    read_next_r  <= tracked_read;
    read_cache_r <= cache_granted;
    if (read_next_r) fixed_r <= fixed_row;
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n && !init_r) begin
      if (tracked_write) assert (row == fixed_r);
      if (i_replay_hold || i_init_busy) assert (!tcm_valid && !cache_valid);
      if (tracked_write) begin
        assert (read_last_r);
        assert (!stale_r);
        assert (!i_probe_hit);
      end
      if (inv_valid && read_last_r && tracked_r.cache && (inv_way == tracked_r.unit) &&
          (inv_set == tracked_r.row[6:0])) begin
        assert (!stale_r);
      end
      assert (!(tcm_valid && cache_valid));

      // The row in flight is the last one read, which makes the checks above inductive.
      if (u_dut.state_r != 2'd0) begin
        assert (read_last_r == (loc == tracked_r));
        if (loc == tracked_r) assert (stale_r == u_dut.row_hit_r);
      end
      if (u_dut.state_r == 2'd1) begin
        assert (read_next_r == (loc == tracked_r));
        assert (read_cache_r == loc.cache);
      end
      if ((u_dut.state_r == 2'd2) && (loc == tracked_r)) assert (u_dut.wb_row_r == fixed_r);
    end
  end

endmodule
