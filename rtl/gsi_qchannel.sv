// Q-Channel of the external fetch master
//
// The request passes the synchronizer, and from then on no new read may be presented. Accept
// follows once nothing is outstanding, and the exit is taken as soon as the request rises again.
// The channel never denies, and it leaves reset stopped.
module gsi_qchannel (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_qreq_n,
    input  logic i_outstanding,
    input  logic i_demand_waiting,
    output logic o_qaccept_n,
    output logic o_qdeny,
    output logic o_qactive,
    output logic o_run,
    output logic o_stopped
);

  logic qreq_n;
  logic qaccept_n_r;
  logic qaccept_n_nxt;

  gsi_sync #(
      .RESET_VALUE(1'b0)
  ) u_qreq_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (i_qreq_n),
      .o_q    (qreq_n)
  );

  assign qaccept_n_nxt = qreq_n || (qaccept_n_r && i_outstanding);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      qaccept_n_r <= 1'b0;
    end else begin
      qaccept_n_r <= qaccept_n_nxt;
    end
  end

  assign o_run       = qreq_n && qaccept_n_r;
  assign o_stopped   = !qaccept_n_r;
  assign o_qaccept_n = qaccept_n_r;
  assign o_qdeny     = 1'b0;
  assign o_qactive   = i_demand_waiting && i_rst_n;

  // assertions
`ifndef SYNTHESIS
  a_no_read_while_stopped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !qaccept_n_r |-> !i_outstanding);
  a_accept_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!i_qreq_n [* 3] ##0 !i_outstanding) |=> !o_qaccept_n);
`endif

endmodule
