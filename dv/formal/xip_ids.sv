// Cache line buffers and AXI read IDs: each ID serves one read from allocation to release, beats
// go only to the open read of their ID, and a line is installed only complete and clean
module xip_ids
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

  always_ff @(posedge i_clk) begin
    if (i_rst_n && !init_r) begin
      for (int id = 0; id < XREADS; id++) begin
        // an ID is allocated only once the port has freed it and its last read has issued or
        // been dropped
        if (alloc[id]) begin
          assert (!waiting_r[id]);
          assert (!owned_r[id]);
        end

        // a read is requested only on an ID that the port has freed
        if (req_valid[id]) begin
          assert (!owned_r[id]);
          assert (req[id].id == xid_t'(id));
        end

        // the ID keeps its read from the allocation until the port frees it
        if ((waiting_r[id] || owned_r[id]) && !fresh_r[id]) begin
          assert (req[id] == read_r[id]);
        end
      end

      // a presented read stays requested and unchanged until the bus takes it
      if (present_r) begin
        assert (req_valid[present_id_r]);
        assert (req[present_id_r] == present_req_r);
      end

      // a read goes on the bus once for each allocation
      if (ar_done) begin
        assert (waiting_r[ar_id]);
      end

      // A beat is taken only by the open read of its ID, once, and into a buffer that the line
      // before has left.
      if (beat_valid) begin
        assert (issued_r[beat.id]);
        assert (!got_r[beat.id][beat.beat]);
        assert (u_icache.u_fill.fb_busy_r[beat.id]);
        assert (!u_icache.u_fill.fb_req_r[beat.id]);
        assert (!u_icache.u_fill.nx_valid_r[beat.id]);
        assert (!u_icache.u_fill.fb_bvalid_r[beat.id][beat.beat]);
        assert (u_icache.u_fill.fb_read_r[beat.id].line == line_r[beat.id]);
      end
    end
  end

endmodule
