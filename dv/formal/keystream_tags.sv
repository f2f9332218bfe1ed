// External port and keystream engine: every beat leaves with the keystream of its own read,
// burst position, key slot and key size, or with the key fault
module keystream_tags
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
      // the engine's pipeline carries the labels of its blocks
      assert (u_keystream.last.valid == label_last.valid);
      if (label_last.valid) begin
        assert (u_keystream.last.id == label_last.id);
        assert (u_keystream.last.pos == label_last.pos);
        assert (u_keystream.last.size == label_last.size);
      end
      if (u_keystream.in_block.valid) begin
        assert (u_keystream.in_block.state == counter);
        assert (u_keystream.in_block.slot == in_read.key_slot);
        assert (u_keystream.in_block.size == i_key_size[in_read.key_slot]);
        if (!u_keystream.in_block.killed) begin
          assert (u_keystream.in_block.key ==
                  engine_key(key_r[in_read.key_slot], i_key_size[in_read.key_slot]));
        end
      end

      // a live block leaves with the size its slot still has
      if (u_keystream.last.valid && !u_keystream.last.killed) begin
        assert (u_keystream.last.size == i_key_size[u_keystream.last.slot]);
      end

      // a dead read's entry holds no keystream while the read is on its ID
      if (owned_r[i_track_id] && dead_r[i_track_id] && read_r[i_track_id].encrypted) begin
        assert (ks_killed[i_track_id][i_track_pos]);
      end

      // the tracked beat as it leaves for the cache
      if (expect_valid_r) begin
        assert (beat_valid);
        assert (beat.id == i_track_id);
        assert (beat.beat == expect_beat_r);
        assert (beat.last == (i_track_pos == pos_t'(LINE_BEATS - 1)));
        if (expect_enc_r && expect_dead_r) begin
          assert (beat.fault == FAULT_KEY);
        end
      end
    end
  end

endmodule
