// External fetch port
//
// AXI4 read master with one read in flight per ID: IDs 0 and 1 take the demand fills and 2 and 3
// the prefetches. The address channel is driven straight from the cache's request registers, and
// every beat is written into its read's ciphertext buffer as it arrives, since RREADY never drops.
// Each cycle one beat leaves, taken from the head of a read whose keystream entry is ready, killed
// or not needed, and a beat whose keystream is already there leaves in the cycle after it arrived.
// A prefetch read issued while the cache still holds the previous line of its ID keeps its beats
// here until the cache lets them go.
module gsi_xfetch
  import gsi_pkg::*;
#(
    parameter bit KEYSTREAM_EN = 1'b1
) (
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  logic   [    XREADS-1:0]                 i_req_valid,
    input  xread_t [    XREADS-1:0]                 i_req,
    output logic   [    XREADS-1:0]                 o_req_issued,
    output logic   [    XREADS-1:0]                 o_read_free,
    output logic   [    XREADS-1:0]                 o_req_held,
    input  logic   [    XREADS-1:0]                 i_beat_hold,
    input  logic                                    i_run,
    output logic                                    o_outstanding,
    output logic                                    o_ks_issue_valid,
    output xread_t                                  o_ks_issue,
    input  logic   [    XREADS-1:0][LINE_BEATS-1:0] i_ks_done,
    input  logic   [    XREADS-1:0][LINE_BEATS-1:0] i_ks_killed,
    input  beat_t  [    XREADS-1:0][LINE_BEATS-1:0] i_ks_data,
    output xid_t                                    o_m_arid,
    output logic   [AXI_ADDR_W-1:0]                 o_m_araddr,
    output logic   [           7:0]                 o_m_arlen,
    output logic   [           2:0]                 o_m_arsize,
    output logic   [           1:0]                 o_m_arburst,
    output logic   [           3:0]                 o_m_arcache,
    output logic   [           2:0]                 o_m_arprot,
    output logic                                    o_m_arvalid,
    input  logic                                    i_m_arready,
    input  xid_t                                    i_m_rid,
    input  beat_t                                   i_m_rdata,
    input  logic   [           1:0]                 i_m_rresp,
    input  logic                                    i_m_rlast,
    input  logic                                    i_m_rvalid,
    output logic                                    o_m_rready,
    output logic                                    o_beat_valid,
    output xbeat_t                                  o_beat
);

  localparam int unsigned COUNT_W = $clog2(LINE_BEATS) + 1;
  localparam int unsigned ENC_GAP = 4;
  localparam logic [7:0] AXI_LEN = 8'(LINE_BEATS - 1);
  localparam logic [2:0] AXI_SIZE = 3'($clog2(BEAT_BYTES));
  localparam logic [1:0] AXI_BURST_WRAP = 2'b10;
  localparam logic [3:0] AXI_CACHE = 4'b0010;
  localparam logic [2:0] AXI_PROT = 3'b100;

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [$clog2(LINE_BEATS)-1:0] pos_t;

  // read state per ID
  logic      [XREADS-1:0]                 busy_r;
  logic      [XREADS-1:0]                 busy_nxt;
  logic      [XREADS-1:0]                 open_r;
  logic      [XREADS-1:0]                 open_nxt;
  logic      [XREADS-1:0]                 encrypted_r;
  beat_idx_t [XREADS-1:0]                 first_beat_r;
  count_t    [XREADS-1:0]                 received_r;
  count_t    [XREADS-1:0]                 received_nxt;
  count_t    [XREADS-1:0]                 sent_r;
  count_t    [XREADS-1:0]                 sent_nxt;

  // ciphertext buffers
  beat_t     [XREADS-1:0][LINE_BEATS-1:0] cipher_r;
  logic      [XREADS-1:0][LINE_BEATS-1:0] error_r;

  // address channel
  logic                                   hold_r;
  xid_t                                   hold_id_r;
  logic      [       1:0]                 enc_wait_r;
  logic      [XREADS-1:0]                 eligible;
  logic                                   pick_valid;
  xid_t                                   pick_id;
  logic                                   ar_valid;
  xid_t                                   ar_id;
  xread_t                                 ar_req;
  logic                                   issue;

  // A request is presented only on a free ID in the run state, and an encrypted one only once
  // the keystream sequencer has finished the previous encrypted read.
  always_comb begin
    for (int id = 0; id < XREADS; id++) begin
      eligible[id] = i_req_valid[id] && !busy_r[id] && i_run
                     && (!i_req[id].encrypted || (enc_wait_r == '0));
    end
    pick_valid = 1'b0;
    pick_id    = '0;
    for (int id = XREADS - 1; id >= 0; id--) begin
      if (eligible[id]) begin
        pick_valid = 1'b1;
        pick_id    = xid_t'(id);
      end
    end
  end

  assign ar_valid = hold_r || pick_valid;
  assign ar_id    = hold_r ? hold_id_r : pick_id;
  assign ar_req   = i_req[ar_id];
  assign issue    = ar_valid && i_m_arready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r     <= 1'b0;
      hold_id_r  <= '0;
      enc_wait_r <= '0;
    end else begin
      hold_r    <= ar_valid && !i_m_arready;
      hold_id_r <= ar_id;
      if (issue && ar_req.encrypted) begin
        enc_wait_r <= 2'(ENC_GAP - 1);
      end else if (enc_wait_r != '0) begin
        enc_wait_r <= enc_wait_r - 2'd1;
      end
    end
  end

  assign o_m_arvalid   = ar_valid && i_rst_n;
  assign o_m_arid      = ar_id;
  assign o_m_araddr    = {ar_req.line, ar_req.beat, 3'b000};
  assign o_m_arlen     = AXI_LEN;
  assign o_m_arsize    = AXI_SIZE;
  assign o_m_arburst   = AXI_BURST_WRAP;
  assign o_m_arcache   = AXI_CACHE;
  assign o_m_arprot    = AXI_PROT;
  assign o_m_rready    = i_rst_n;
  assign o_outstanding = ar_valid || (open_r != '0);

  always_comb begin
    o_req_issued = '0;
    o_req_issued[ar_id] = issue;
    o_req_held = '0;
    o_req_held[hold_id_r] = hold_r;
  end

  assign o_ks_issue_valid = issue;
  assign o_ks_issue       = ar_req;

  // data channel
  logic beat_in;
  pos_t beat_in_pos;

  // RREADY is low only in reset, when every register here is reset anyway, so the reset stays off
  // this path.
  assign beat_in     = i_m_rvalid;
  assign beat_in_pos = pos_t'(received_r[i_m_rid]);

  always_ff @(posedge i_clk) begin
    if (beat_in) begin
      cipher_r[i_m_rid][beat_in_pos] <= i_m_rdata;
      error_r[i_m_rid][beat_in_pos]  <= i_m_rresp[1];
    end
  end

  // Head of each read. The head is the next beat in burst order, from the buffer or, when the
  // buffer is empty, straight from the bus.
  logic   [XREADS-1:0] head_valid;
  logic   [XREADS-1:0] head_ready;
  xbeat_t [XREADS-1:0] head_beat;

  always_comb begin
    for (int id = 0; id < XREADS; id++) begin
      pos_t  pos;
      logic  buffered;
      logic  direct;
      beat_t cipher;
      logic  error;
      logic  killed;
      logic  key_done;

      pos                 = pos_t'(sent_r[id]);
      buffered            = sent_r[id] != received_r[id];
      direct              = !buffered && beat_in && (i_m_rid == xid_t'(id)) && busy_r[id];
      cipher              = buffered ? cipher_r[id][pos] : i_m_rdata;
      error               = buffered ? error_r[id][pos] : i_m_rresp[1];
      killed              = encrypted_r[id] && (!KEYSTREAM_EN || i_ks_killed[id][pos]);
      key_done            = !encrypted_r[id] || i_ks_done[id][pos];

      head_valid[id]      = (buffered || direct) && (sent_r[id] != count_t'(LINE_BEATS));
      head_ready[id]      = (killed || error || key_done) && !i_beat_hold[id];
      head_beat[id].id    = xid_t'(id);
      head_beat[id].beat  = first_beat_r[id] + beat_idx_t'(pos);
      head_beat[id].last  = pos == pos_t'(LINE_BEATS - 1);
      head_beat[id].data  = '0;
      head_beat[id].fault = FAULT_NONE;
      if (killed) begin
        head_beat[id].fault = FAULT_KEY;
      end else if (error) begin
        head_beat[id].fault = FAULT_BUS;
      end else if (encrypted_r[id]) begin
        head_beat[id].data = cipher ^ i_ks_data[id][pos];
      end else begin
        head_beat[id].data = cipher;
      end
    end
  end

  // Send one beat a cycle, lowest ID first, so demand reads go ahead of prefetches.
  logic   send_valid;
  xid_t   send_id;
  logic   beat_valid_r;
  xbeat_t beat_r;

  always_comb begin
    send_valid = 1'b0;
    send_id    = '0;
    for (int id = XREADS - 1; id >= 0; id--) begin
      if (head_valid[id] && head_ready[id]) begin
        send_valid = 1'b1;
        send_id    = xid_t'(id);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_valid_r <= 1'b0;
    end else begin
      beat_valid_r <= send_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (send_valid) begin
      beat_r <= head_beat[send_id];
    end
  end

  assign o_beat_valid = beat_valid_r;
  assign o_beat       = beat_r;

  // Release. An ID is free once its four beats have left and, for an encrypted read, its last
  // keystream block has left the engine, even if every beat was killed or in error.
  logic [XREADS-1:0] finished;

  always_comb begin
    for (int id = 0; id < XREADS; id++) begin
      finished[id] = busy_r[id] && (sent_r[id] == count_t'(LINE_BEATS))
                     && (!encrypted_r[id] || !KEYSTREAM_EN || (&i_ks_done[id]));
    end
  end

  assign o_read_free = finished;

  always_comb begin
    busy_nxt     = busy_r & ~finished;
    open_nxt     = open_r;
    received_nxt = received_r;
    sent_nxt     = sent_r;
    for (int id = 0; id < XREADS; id++) begin
      if (finished[id]) begin
        received_nxt[id] = '0;
        sent_nxt[id]     = '0;
      end
    end
    if (beat_in) begin
      received_nxt[i_m_rid] = received_r[i_m_rid] + count_t'(1);
      if (beat_in_pos == pos_t'(LINE_BEATS - 1)) open_nxt[i_m_rid] = 1'b0;
    end
    if (send_valid) begin
      sent_nxt[send_id] = sent_r[send_id] + count_t'(1);
    end
    if (issue) begin
      busy_nxt[ar_id] = 1'b1;
      open_nxt[ar_id] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r     <= '0;
      open_r     <= '0;
      received_r <= '0;
      sent_r     <= '0;
    end else begin
      busy_r     <= busy_nxt;
      open_r     <= open_nxt;
      received_r <= received_nxt;
      sent_r     <= sent_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      encrypted_r  <= '0;
      first_beat_r <= '0;
    end else if (issue) begin
      encrypted_r[ar_id]  <= ar_req.encrypted;
      first_beat_r[ar_id] <= ar_req.beat;
    end
  end

  // Only bit 1 of the response matters, and the last flag is only checked.
  logic unused_response;
  assign unused_response = ^{i_m_rresp[0], i_m_rlast};

  // assertions
`ifndef SYNTHESIS
  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_m_arvalid && !i_m_arready) |=> (o_m_arvalid && $stable(
      o_m_arid
  ) && $stable(
      o_m_araddr
  )));
  a_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    hold_r |-> (i_req_valid[hold_id_r] && !busy_r[hold_id_r] && (i_req[hold_id_r] == $past(
      ar_req
  ))));
  a_request_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_m_arvalid |-> (ar_req.id == ar_id));
  a_request_on_free_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_req_valid & busy_r) == '0);
  a_beat_on_open_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_in |-> open_r[i_m_rid]);
  a_rlast_on_fourth :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    beat_in |-> (i_m_rlast == (beat_in_pos == pos_t'(LINE_BEATS - 1))));
  a_encrypted_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (issue && ar_req.encrypted) |=> !(issue && ar_req.encrypted) [*ENC_GAP-1]);
  a_no_new_read_stopped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_m_arvalid && !hold_r) |-> i_run);
  a_held_beats_stay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) send_valid |-> !i_beat_hold[send_id]);
  a_held_request_shown :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_req_held & ~i_req_valid) == '0);
  a_sent_after_received :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    send_valid |-> (sent_r[send_id] < received_r[send_id]
                    || (beat_in && i_m_rid == send_id)));
`endif

endmodule
