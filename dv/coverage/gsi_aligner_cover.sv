// Cover points of the fetch buffer and aligner

module gsi_aligner_cover (
    input logic            i_clk,
    input logic            i_rst_n,
    input logic            i_cut,
    input logic            i_straddle,
    input logic      [1:0] i_head,
    input logic      [2:0] i_occupancy,
    input logic      [1:0] i_live,
    input logic      [1:0] i_req_in_tcm,
    input logic [1:0][1:0] i_l_beat_valid,
    input logic      [1:0] i_l_defer,
    input logic            i_drop,
    input logic            i_stop
);

  typedef enum logic [1:0] {
    SOURCE_TCM      = 2'd0,
    SOURCE_HIT      = 2'd1,
    SOURCE_FILL     = 2'd2,
    SOURCE_DEFERRED = 2'd3
  } source_e;

  // The source of a packet is fixed when it arrives: the TCM, an external packet with both beats
  // present (a cache hit), one that waits for a line buffer, or a deferred miss with no buffer yet.
  function automatic source_e source_of(logic in_tcm, logic [1:0] beat_valid, logic defer);
    if (in_tcm) return SOURCE_TCM;
    if (defer) return SOURCE_DEFERRED;
    if (&beat_valid) return SOURCE_HIT;
    return SOURCE_FILL;
  endfunction

  logic    [1:0] in_tcm_r;
  source_e [3:0] slot_source_r;
  source_e [1:0] arriving;
  source_e       second;

  always_comb begin
    for (int packet = 0; packet < 2; packet++) begin
      arriving[packet] = source_of(in_tcm_r[packet], i_l_beat_valid[packet], i_l_defer[packet]);
    end
  end

  // mirrors the buffer writes of the aligner
  always_ff @(posedge i_clk) begin
    in_tcm_r <= i_req_in_tcm;
    for (int packet = 0; packet < 2; packet++) begin
      if (packet < int'(i_live)) begin
        slot_source_r[i_head+i_occupancy[1:0]+2'(packet)] <= arriving[packet];
      end
    end
  end

  // second packet of the window, buffered or still arriving
  always_comb begin
    if (i_occupancy >= 3'd2) second = slot_source_r[i_head+2'd1];
    else if (i_occupancy == 3'd1) second = arriving[0];
    else second = arriving[1];
  end

  c_straddle_tcm : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cut && i_straddle && (second == SOURCE_TCM));
  c_straddle_cache_hit : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cut && i_straddle && (second == SOURCE_HIT));
  c_straddle_line_buffer : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cut && i_straddle && (second == SOURCE_FILL));
  c_straddle_deferred_miss : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cut && i_straddle && (second == SOURCE_DEFERRED));

  // refetch of a bundle whose straddle beat faulted
  c_refetch_drop_stopped : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_drop && i_stop);

endmodule
