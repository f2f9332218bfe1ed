// Cache line buffers: a line is installed once, complete and clean, at the line its read fetched
module xip_install
  import gsi_pkg::*;
(
    input logic                        i_clk,
    input logic                        i_rst_n,
    input logic        [          1:0] i_lookup,
    input pkt_addr_t                   i_lookup_pkt,
    input pkt_attr_t   [          1:0] i_lookup_attr,
    input parcel_idx_t [          1:0] i_lookup_entry,
    input logic        [          1:0] i_lookup_drop,
    input logic                        i_restart,
    input region_cfg_t [  REGIONS-1:0] i_region_cfg,
    input logic        [KEY_SLOTS-1:0] i_key_loaded,
    input logic                        i_pf_valid,
    input xread_t                      i_pf,
    input logic        [  IC_WAYS-1:0] i_lock,
    input logic                        i_inv_valid,
    input cache_inv_t                  i_inv,
    input logic        [KEY_SLOTS-1:0] i_zeroize,
    input logic                        i_run,
    input logic                        i_pf_stop,
    input logic                        i_present,
    input xid_t                        i_present_id,
    input logic                        i_issue,
    input logic                        i_beat,
    input xid_t                        i_beat_id,
    input fault_e                      i_beat_fault,
    input beat_t                       i_beat_data,
    input logic        [   XREADS-1:0] i_free
);

  `include "xip_env.svh"

  // A line is installed once for each allocation, complete and clean, at the line its read
  // fetched. While a next read waits, the line in the buffer is that of the allocation before.
  xid_t writer;

  assign writer = u_icache.u_writer.wr_id_r;

  always_ff @(posedge i_clk) begin
    if (i_rst_n && !init_r && u_icache.u_writer.wr_install) begin
      if (prev_valid_r[writer]) begin
        assert (!prev_installed_r[writer]);
        assert (prev_got_r[writer] == '1);
        assert (!prev_dirty_now[writer]);
        assert (u_icache.u_writer.wr_line == prev_line_r[writer]);
      end else begin
        assert (issued_r[writer]);
        assert (!installed_r[writer]);
        assert (got_r[writer] == '1);
        assert (!dirty_kept[writer]);
        assert (u_icache.u_writer.wr_line == line_r[writer]);
      end
    end
  end

endmodule
