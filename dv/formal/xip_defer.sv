// Cache line buffers: a deferred miss gets a demand buffer within a few cycles of its release
module xip_defer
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

  // Cycles in which a miss has waited deferred since the port freed a demand read, or the cache
  // cancelled it, while that buffer was not allocated again. A restart drops the deferred misses,
  // so the count starts again. While a miss is deferred the fetch looks up nothing, so the line
  // writer is never held off.
  localparam int unsigned BOUND = 10;

  typedef logic [3:0] age_t;

  logic [1:0] released_r;
  age_t [1:0] age_r;
  logic       waiting;

  assign waiting = (u_icache.u_lookup.defer_valid_r != 2'b00) && !i_restart;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      released_r <= '0;
      age_r      <= '0;
    end else begin
      for (int id = 0; id < 2; id++) begin
        if (u_icache.u_fill.fb_alloc[id]) begin
          released_r[id] <= 1'b0;
          age_r[id]      <= '0;
        end else if (read_free[id] || u_icache.u_fill.fb_cancel[id]) begin
          released_r[id] <= 1'b1;
          age_r[id]      <= age_t'(waiting);
        end else if (!waiting) begin
          age_r[id] <= '0;
        end else if (released_r[id] && (age_r[id] != '1)) begin
          age_r[id] <= age_r[id] + age_t'(1);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n && !init_r) begin
      for (int id = 0; id < 2; id++) begin
        if (released_r[id]) begin
          assert (age_r[id] <= age_t'(BOUND));
        end
      end
    end
  end

endmodule
