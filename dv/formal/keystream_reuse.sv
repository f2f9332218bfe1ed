// External port and keystream engine: an ID takes a new read only once the blocks of its previous
// read have left the engine, so a beat only uses keystream computed for its own read
module keystream_reuse
  import gsi_pkg::*;
(
    input logic                       i_clk,
    input logic                       i_rst_n,
    input logic       [   XREADS-1:0] i_req_valid,
    input xread_t     [   XREADS-1:0] i_req,
    input logic                       i_run,
    input logic                       i_key_write_valid,
    input key_write_t                 i_key_write,
    input logic       [KEY_SLOTS-1:0] i_zeroize,
    input logic       [KEY_SLOTS-1:0] i_key_size,
    input logic                       i_m_arready,
    input xid_t                       i_m_rid,
    input beat_t                      i_m_rdata,
    input logic       [          1:0] i_m_rresp,
    input logic                       i_m_rlast,
    input logic                       i_m_rvalid,
    input xid_t                       i_track_id,
    input logic       [          1:0] i_track_pos
);

  localparam int unsigned GHOST_STAGES = KS_STAGES - 1;

  `include "keystream_env.svh"

  always_ff @(posedge i_clk) begin
    if (i_rst_n && !init_r) begin
      if (ar_done && (arid == i_track_id)) begin
        assert (!in_engine);
      end
      if (expect_valid_r && expect_enc_r && (beat.fault == FAULT_NONE)) begin
        assert (expect_new_r);
      end
    end
  end

endmodule
