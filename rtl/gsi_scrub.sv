// ECC scrubber of the TCM and the cache data array
// We walk every TCM row of both banks and halves and then every row of a valid cache line, and read
// one row at the lowest priority of its macro once the interval has run out. The row is checked in
// the cycle after its read. A correctable row is written back in full unless another unit wrote or
// cleared it since the read or the correction buffer holds it, and a cache line with an
// uncorrectable word is invalidated.
module gsi_scrub
  import gsi_pkg::*;
  import gsi_ecc_pkg::*;
#(
    parameter int unsigned        TCM_BANK_BYTES = 65536,
    parameter logic        [31:0] TCM_BASE       = 32'h0000_0000,
    parameter bit                 XIP_EN         = 1'b1
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_enable,
    input  logic                        i_check,
    input  logic       [3:0]            i_interval,
    input  logic                        i_replay_hold,
    input  logic                        i_init_busy,
    output logic                        o_tcm_valid,
    output logic                        o_tcm_write,
    output ecc_loc_t                    o_loc,
    output ecc_row_t                    o_row,
    input  logic                        i_tcm_grant,
    input  ecc_row_t                    i_tcm_rdata,
    output logic                        o_cache_valid,
    output logic                        o_cache_write,
    input  logic                        i_cache_grant,
    input  ecc_row_t                    i_cache_rdata,
    output logic       [6:0]            o_query_set,
    input  logic       [1:0]            i_line_valid,
    input  logic       [1:0][26:0]      i_line_addr,
    output logic                        o_cache_inv_valid,
    output logic                        o_cache_inv_way,
    output logic       [6:0]            o_cache_inv_set,
    input  logic                        i_tcm_write_valid,
    input  ecc_loc_t                    i_tcm_write_loc,
    input  logic       [1:0][ 1:0]      i_cache_write_en,
    input  logic       [1:0][ 1:0][6:0] i_cache_write_set,
    input  logic       [2:0]            i_cache_clear_valid,
    input  logic       [2:0]            i_cache_clear_way,
    input  logic       [2:0][ 6:0]      i_cache_clear_set,
    input  logic                        i_cache_clear_all,
    output ecc_loc_t                    o_probe_loc,
    input  logic                        i_probe_hit,
    output ecc_event_t                  o_event,
    output logic                        o_pass_done
);

  localparam int unsigned BANK_BIT = $clog2(TCM_BANK_BYTES);
  localparam int unsigned TCM_W = BANK_BIT + 1;
  localparam int unsigned ROWS = TCM_BANK_BYTES / (2 * PACKET_BYTES);
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned SET_W = 7;
  localparam int unsigned LINE_W = 27;
  localparam int unsigned TCM_POS_W = ROW_W + 2;
  localparam int unsigned CACHE_POS_W = SET_W + 2;
  localparam int unsigned POS_W = (TCM_POS_W > CACHE_POS_W) ? TCM_POS_W : CACHE_POS_W;
  localparam int unsigned COUNT_W = 16;

  typedef enum logic [1:0] {
    S_WALK,
    S_CHECK,
    S_WRITE,
    S_INVALIDATE
  } state_e;

  state_e                   state_r;
  logic                     cache_phase_r;
  logic       [  POS_W-1:0] pos_r;
  logic       [COUNT_W-1:0] count_r;
  logic                     row_hit_r;
  logic       [ LINE_W-1:0] line_r;
  ecc_row_t                 wb_row_r;
  logic                     pass_done_r;
  ecc_event_t               event_r;

  // position
  // TCM position p is half p[0], bank p[1] and row p[ROW_W+1:2]. Cache position q is half q[0],
  // way q[1] and set q[8:2].
  ecc_loc_t                 loc;
  logic                     last_pos;
  logic                     line_valid;

  always_comb begin
    loc = '0;
    if (cache_phase_r) begin
      loc.cache = 1'b1;
      loc.half  = pos_r[0];
      loc.unit  = pos_r[1];
      loc.row   = ECC_ROW_W'(pos_r[CACHE_POS_W-1:2]);
    end else begin
      loc.half = pos_r[0];
      loc.unit = pos_r[1];
      loc.row  = ECC_ROW_W'(pos_r[TCM_POS_W-1:2]);
    end
  end

  assign last_pos    = cache_phase_r ? (pos_r == POS_W'((1 << CACHE_POS_W) - 1)) :
      (pos_r == POS_W'((1 << TCM_POS_W) - 1));
  assign o_query_set = pos_r[CACHE_POS_W-1:2];
  assign line_valid = i_line_valid[pos_r[1]];
  assign o_loc = loc;
  assign o_probe_loc = loc;
  assign o_row = wb_row_r;

  // interval
  // The counter saturates, so a read is due at once after a reset or a long hold.
  logic [COUNT_W-1:0] interval_limit;
  logic               due;
  logic               run;
  logic               read_request;
  logic               read_granted;
  logic               skip;

  assign interval_limit = COUNT_W'((17'(1) << (5'(i_interval) + 5'd1)) - 17'd1);
  assign due = (count_r >= interval_limit);
  assign run = i_enable && i_check && !i_replay_hold && !i_init_busy;
  assign skip = (state_r == S_WALK) && run && cache_phase_r && !line_valid;
  assign read_request = (state_r == S_WALK) && run && due && (!cache_phase_r || line_valid);
  assign read_granted = read_request && (cache_phase_r ? i_cache_grant : i_tcm_grant);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '1;
    end else if (read_granted) begin
      count_r <= '0;
    end else if (count_r != '1) begin
      count_r <= count_r + 1'b1;
    end
  end

  // check
  // Both words are corrected in the cycle after the read. An uncorrectable word goes into the
  // write-back row as read, so it stays visible.
  ecc_row_t        rdata;
  ecc_word_t [1:0] word;
  logic      [1:0] word_ce;
  logic      [1:0] word_ue;
  ecc_row_t        fixed_row;
  logic            any_ce;
  logic            any_ue;

  assign rdata = cache_phase_r ? i_cache_rdata : i_tcm_rdata;

  for (genvar half = 0; half < 2; half++) begin : g_word
    assign word[half] = ecc_correct(rdata.data[64*half+:64], rdata.check[8*half+:8]);
    assign word_ce[half] = word[half].ce;
    assign word_ue[half] = word[half].ue;
    assign fixed_row.data[64*half+:64] = word[half].data;
    assign fixed_row.check[8*half+:8] = word[half].check;
  end

  assign any_ce = |word_ce;
  assign any_ue = |word_ue;

  // rows written or cleared by other units since the read
  // The scrubber has no TCM init notice of its own, so its init busy input stands in for it.
  ecc_notice_t notice;
  logic        row_written;

  always_comb begin
    notice.tcm_valid   = i_tcm_write_valid;
    notice.tcm_loc     = i_tcm_write_loc;
    notice.tcm_init    = i_init_busy;
    notice.cache_en    = i_cache_write_en;
    notice.cache_set   = i_cache_write_set;
    notice.clear_valid = i_cache_clear_valid;
    notice.clear_way   = i_cache_clear_way;
    notice.clear_set   = i_cache_clear_set;
    notice.clear_all   = i_cache_clear_all;
  end

  assign row_written = ecc_row_written(loc, notice);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_hit_r <= 1'b0;
    end else if (read_granted) begin
      row_hit_r <= row_written;
    end else begin
      row_hit_r <= row_hit_r || row_written;
    end
  end

  // walk
  logic write_request;
  logic write_granted;
  logic row_done;
  logic write_drop;

  assign write_drop = row_hit_r || i_probe_hit;
  assign write_request = (state_r == S_WRITE) && !write_drop && !i_replay_hold && !i_init_busy;
  assign write_granted = write_request && (cache_phase_r ? i_cache_grant : i_tcm_grant);

  always_comb begin
    row_done = skip;
    case (state_r)
      S_CHECK: row_done = !any_ce && !(cache_phase_r && any_ue);
      S_WRITE: row_done = write_drop || write_granted;
      S_INVALIDATE: row_done = 1'b1;
      default: ;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r       <= S_WALK;
      cache_phase_r <= 1'b0;
      pos_r         <= '0;
      pass_done_r   <= 1'b0;
    end else begin
      pass_done_r <= 1'b0;
      case (state_r)
        S_WALK:  if (read_granted) state_r <= S_CHECK;
        S_CHECK: begin
          if (cache_phase_r && any_ue) state_r <= S_INVALIDATE;
          else if (any_ce) state_r <= S_WRITE;
          else state_r <= S_WALK;
        end
        S_WRITE: if (row_done) state_r <= S_WALK;
        default: state_r <= S_WALK;
      endcase

      if (row_done) begin
        pos_r <= pos_r + 1'b1;
        if (last_pos) begin
          pos_r <= '0;
          if (cache_phase_r || !XIP_EN) begin
            cache_phase_r <= 1'b0;
            pass_done_r   <= 1'b1;
          end else begin
            cache_phase_r <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_granted) line_r <= i_line_addr[pos_r[1]];
    if (state_r == S_CHECK) wb_row_r <= fixed_row;
  end

  // requests
  assign o_tcm_valid = !cache_phase_r && (read_request || write_request);
  assign o_cache_valid = cache_phase_r && (read_request || write_request);
  assign o_tcm_write = (state_r == S_WRITE);
  assign o_cache_write = (state_r == S_WRITE);

  // A line clear since the read drops the invalidate too, because a fill may own the line by now.
  assign o_cache_inv_valid = (state_r == S_INVALIDATE) && !row_hit_r;
  assign o_cache_inv_way = loc.unit;
  assign o_cache_inv_set = loc.row[SET_W-1:0];

  // report
  // The address is that of the first uncorrectable word, or of the first corrected one.
  logic [28:0] row_word;
  logic        report_word;

  assign report_word = any_ue ? !word_ue[0] : !word_ce[0];

  always_comb begin
    if (cache_phase_r) begin
      row_word = {line_r, loc.half, report_word};
    end else begin
      row_word = {TCM_BASE[31:TCM_W], loc.unit, loc.row[ROW_W-1:0], loc.half, report_word};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      event_r <= '0;
    end else begin
      event_r <= '0;
      if ((state_r == S_CHECK) && (any_ce || any_ue)) begin
        event_r.ce    <= 2'(word_ce[0]) + 2'(word_ce[1]);
        event_r.ue    <= any_ue;
        event_r.cache <= cache_phase_r;
        event_r.scrub <= 1'b1;
        event_r.word  <= row_word;
      end
    end
  end

  assign o_event     = event_r;
  assign o_pass_done = pass_done_r;

  logic unused_inputs;
  assign unused_inputs = ^{i_line_addr[~pos_r[1]], loc.row};

  if (!XIP_EN) begin : g_no_cache
    logic unused_cache;
    assign unused_cache = ^{i_cache_rdata, i_cache_grant, i_line_valid};
  end

  // assertions
`ifndef SYNTHESIS
  a_scrub_idle_in_replay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_replay_hold |-> !o_tcm_valid && !o_cache_valid);
  a_scrub_idle_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_init_busy |-> !o_tcm_valid && !o_cache_valid);
  a_scrub_no_stale_writeback :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_tcm_valid || o_cache_valid) && o_tcm_write |-> !row_hit_r && !i_probe_hit);
  a_scrub_one_side :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_tcm_valid && o_cache_valid));
  a_scrub_tcm_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tcm_grant |-> o_tcm_valid);
  a_scrub_cache_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cache_grant |-> o_cache_valid);
  if (!XIP_EN) begin : g_no_cache_walk
    a_scrub_cache_walk :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !cache_phase_r);
  end
  a_scrub_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_tcm_valid, o_cache_valid, o_cache_inv_valid, o_pass_done}
  ));
`endif

endmodule
