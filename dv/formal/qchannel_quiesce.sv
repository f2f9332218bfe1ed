// Q-Channel of the external fetch master: no read outstanding while accepted, and accept on time
module qchannel_quiesce
  import gsi_pkg::*;
(
    input logic                                i_clk,
    input logic                                i_rst_n,
    input logic                                i_qreq_n,
    input logic                                i_demand_waiting,
    input logic   [XREADS-1:0]                 i_req_valid,
    input xread_t [XREADS-1:0]                 i_req,
    input logic   [XREADS-1:0][LINE_BEATS-1:0] i_ks_done,
    input logic   [XREADS-1:0][LINE_BEATS-1:0] i_ks_killed,
    input beat_t  [XREADS-1:0][LINE_BEATS-1:0] i_ks_data,
    input logic                                i_m_arready,
    input xid_t                                i_m_rid,
    input beat_t                               i_m_rdata,
    input logic   [       1:0]                 i_m_rresp,
    input logic                                i_m_rlast,
    input logic                                i_m_rvalid
);

  typedef logic [2:0] count_t;

  logic   [    XREADS-1:0] req_issued;
  logic   [    XREADS-1:0] read_free;
  logic                    outstanding;
  logic                    ks_issue_valid;
  xread_t                  ks_issue;
  xid_t                    arid;
  logic   [AXI_ADDR_W-1:0] araddr;
  logic   [           7:0] arlen;
  logic   [           2:0] arsize;
  logic   [           1:0] arburst;
  logic   [           3:0] arcache;
  logic   [           2:0] arprot;
  logic                    arvalid;
  logic                    rready;
  logic                    beat_valid;
  xbeat_t                  beat;
  logic                    qaccept_n;
  logic                    qdeny;
  logic                    qactive;
  logic                    run;
  logic                    stopped;

  gsi_xfetch u_xfetch (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_req_valid     (i_req_valid),
      .i_req           (i_req),
      .o_req_issued    (req_issued),
      .o_read_free     (read_free),
      .i_run           (run),
      .o_outstanding   (outstanding),
      .o_ks_issue_valid(ks_issue_valid),
      .o_ks_issue      (ks_issue),
      .i_ks_done       (i_ks_done),
      .i_ks_killed     (i_ks_killed),
      .i_ks_data       (i_ks_data),
      .o_m_arid        (arid),
      .o_m_araddr      (araddr),
      .o_m_arlen       (arlen),
      .o_m_arsize      (arsize),
      .o_m_arburst     (arburst),
      .o_m_arcache     (arcache),
      .o_m_arprot      (arprot),
      .o_m_arvalid     (arvalid),
      .i_m_arready     (i_m_arready),
      .i_m_rid         (i_m_rid),
      .i_m_rdata       (i_m_rdata),
      .i_m_rresp       (i_m_rresp),
      .i_m_rlast       (i_m_rlast),
      .i_m_rvalid      (i_m_rvalid),
      .o_m_rready      (rready),
      .o_beat_valid    (beat_valid),
      .o_beat          (beat)
  );

  gsi_qchannel u_qchannel (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_qreq_n        (i_qreq_n),
      .i_outstanding   (outstanding),
      .i_demand_waiting(i_demand_waiting),
      .o_qaccept_n     (qaccept_n),
      .o_qdeny         (qdeny),
      .o_qactive       (qactive),
      .o_run           (run),
      .o_stopped       (stopped)
  );

  // reset in the first cycle
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  // reads as the bus sees them: presented, then open until the fourth beat
  logic   [XREADS-1:0] open_r;
  count_t [XREADS-1:0] beats_r;
  logic   [XREADS-1:0] owned_r;
  logic                ar_done;
  logic                bus_busy;

  assign ar_done  = arvalid && i_m_arready;
  assign bus_busy = arvalid || (open_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r  <= '0;
      beats_r <= '0;
      owned_r <= '0;
    end else begin
      if (i_m_rvalid) begin
        beats_r[i_m_rid] <= beats_r[i_m_rid] + count_t'(1);
        if (beats_r[i_m_rid] == count_t'(LINE_BEATS - 1)) open_r[i_m_rid] <= 1'b0;
      end
      for (int id = 0; id < XREADS; id++) begin
        if (read_free[id]) owned_r[id] <= 1'b0;
      end
      if (ar_done) begin
        open_r[arid]  <= 1'b1;
        beats_r[arid] <= '0;
        owned_r[arid] <= 1'b1;
      end
    end
  end

  // Q-Channel controller: the request changes only while the handshake is settled
  logic qreq_n_r;
  logic qaccept_n_r;

  always_ff @(posedge i_clk) begin
    qreq_n_r    <= i_qreq_n;
    qaccept_n_r <= qaccept_n;
  end

  // AXI slave, and the cache's requests: a request waits on a free ID and is held until issued
  logic   [XREADS-1:0] req_valid_r;
  xread_t [XREADS-1:0] req_r;
  logic   [XREADS-1:0] issued_r;

  always_ff @(posedge i_clk) begin
    req_valid_r <= i_req_valid;
    req_r       <= i_req;
    issued_r    <= req_issued;
  end

  always_comb begin
    if (init_r) assume (!i_rst_n);
    if (!init_r && (i_qreq_n != qreq_n_r)) assume (qreq_n_r == qaccept_n_r);
    if (!i_rst_n) assume (!i_m_rvalid);
    if (i_m_rvalid) begin
      assume (open_r[i_m_rid]);
      assume (i_m_rlast == (beats_r[i_m_rid] == count_t'(LINE_BEATS - 1)));
    end
    for (int id = 0; id < XREADS; id++) begin
      if (i_req_valid[id]) begin
        assume (!owned_r[id]);
        assume (i_req[id].id == xid_t'(id));
      end
      if (i_rst_n && !init_r && req_valid_r[id] && !issued_r[id]) begin
        assume (i_req_valid[id]);
        assume (i_req[id] == req_r[id]);
      end
    end
  end

  // how long the request has been low and the bus quiet
  count_t req_age_r;
  logic   bus_busy_r;
  logic   run_r;

  always_ff @(posedge i_clk) begin
    run_r      <= i_rst_n;
    bus_busy_r <= bus_busy;
    if (!i_rst_n || i_qreq_n) begin
      req_age_r <= '0;
    end else if (req_age_r != count_t'(3)) begin
      req_age_r <= req_age_r + count_t'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n && !init_r) begin
      assert (outstanding == bus_busy);
      if (!qaccept_n) begin
        assert (!bus_busy);
      end
      if (run_r && (req_age_r == count_t'(3)) && !bus_busy_r) begin
        assert (!qaccept_n);
      end
    end
  end

endmodule
