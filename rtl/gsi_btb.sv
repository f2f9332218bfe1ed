// Branch target buffer
// Two banks by packet parity, each 64 sets of two ways, so the two packets of a fetch block are
// read together in one cycle. Lookup is combinational from flops and returns the tag-matching
// entries of both packets in block order. Training allocates or updates the entry of a taken
// transfer and invalidates stale entries, with a per-set bit naming the way to replace next.
module gsi_btb
  import gsi_pkg::*;
#(
    parameter  int unsigned SETS  = BTB_SETS,
    localparam int unsigned SET_W = $clog2(SETS)
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  pkt_addr_t                       i_first_pkt,
    input  pkt_addr_t                       i_second_pkt,
    output logic        [1:0][BTB_WAYS-1:0] o_hit,
    output parcel_idx_t [1:0][BTB_WAYS-1:0] o_exit,
    output ctrl_kind_e  [1:0][BTB_WAYS-1:0] o_kind,
    output pc_t         [1:0][BTB_WAYS-1:0] o_target,
    output logic        [1:0][BTB_WAYS-1:0] o_two_packets,
    input  logic                            i_train_valid,
    input  train_t                          i_train,
    input  logic                            i_inval_valid,
    input  pkt_addr_t                       i_inval_pkt,
    input  logic                            i_inval_way
);

  localparam int unsigned BANKS = 2;
  localparam int unsigned TAG_LSB = BTB_SET_W + 1;

  typedef logic [SET_W-1:0] set_t;
  typedef logic [BTB_TAG_W-1:0] tag_t;

  // storage
  logic        [BANKS-1:0][SETS-1:0][BTB_WAYS-1:0] valid_r;
  logic        [BANKS-1:0][SETS-1:0]               victim_r;
  tag_t        [BANKS-1:0][SETS-1:0][BTB_WAYS-1:0] tag_r;
  parcel_idx_t [BANKS-1:0][SETS-1:0][BTB_WAYS-1:0] exit_r;
  ctrl_kind_e  [BANKS-1:0][SETS-1:0][BTB_WAYS-1:0] kind_r;
  pc_t         [BANKS-1:0][SETS-1:0][BTB_WAYS-1:0] target_r;
  logic        [BANKS-1:0][SETS-1:0][BTB_WAYS-1:0] two_packets_r;

  // lookup of both packets
  logic        [      1:0]                         look_bank;
  set_t        [      1:0]                         look_set;
  tag_t        [      1:0]                         look_tag;

  assign look_bank[0] = i_first_pkt[0];
  assign look_set[0]  = i_first_pkt[SET_W:1];
  assign look_tag[0]  = i_first_pkt[TAG_LSB+BTB_TAG_W-1:TAG_LSB];
  assign look_bank[1] = i_second_pkt[0];
  assign look_set[1]  = i_second_pkt[SET_W:1];
  assign look_tag[1]  = i_second_pkt[TAG_LSB+BTB_TAG_W-1:TAG_LSB];

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      for (int w = 0; w < BTB_WAYS; w++) begin
        o_hit[p][w] = valid_r[look_bank[p]][look_set[p]][w] &&
            (tag_r[look_bank[p]][look_set[p]][w] == look_tag[p]);
        o_exit[p][w] = exit_r[look_bank[p]][look_set[p]][w];
        o_kind[p][w] = kind_r[look_bank[p]][look_set[p]][w];
        o_target[p][w] = target_r[look_bank[p]][look_set[p]][w];
        o_two_packets[p][w] = two_packets_r[look_bank[p]][look_set[p]][w];
      end
    end
  end

  // training lookup
  // Training is looked up in one cycle and written in the next, to keep the set compare off the
  // write enables of every entry. The pending write is forwarded to a lookup of its own set, so
  // back-to-back training of one set sees it.
  pkt_addr_t                  train_pkt;
  logic                       train_bank;
  set_t                       train_set;
  tag_t                       train_tag;
  logic                       train_pending;
  logic        [BTB_WAYS-1:0] train_valid;
  tag_t        [BTB_WAYS-1:0] train_tags;
  parcel_idx_t [BTB_WAYS-1:0] train_exits;
  logic                       train_victim;
  logic        [BTB_WAYS-1:0] train_match;
  logic                       train_any_match;
  logic                       train_match_way;
  logic                       train_alloc;
  logic                       train_drop;
  logic                       train_way;
  logic                       inval_bank;
  set_t                       inval_set;

  // registered training write
  logic                       write_alloc_r;
  logic                       write_drop_r;
  logic                       write_bank_r;
  set_t                       write_set_r;
  logic                       write_way_r;
  tag_t                       write_tag_r;
  parcel_idx_t                write_exit_r;
  ctrl_kind_e                 write_kind_r;
  pc_t                        write_target_r;
  logic                       write_two_packets_r;

  assign train_pkt = i_train.exit_pc[PC_W-1:3];
  assign train_bank = train_pkt[0];
  assign train_set = train_pkt[SET_W:1];
  assign train_tag = train_pkt[TAG_LSB+BTB_TAG_W-1:TAG_LSB];

  assign train_pending = (write_alloc_r || write_drop_r) && (write_bank_r == train_bank) &&
      (write_set_r == train_set);

  always_comb begin
    for (int w = 0; w < BTB_WAYS; w++) begin
      train_valid[w] = valid_r[train_bank][train_set][w];
      train_tags[w]  = tag_r[train_bank][train_set][w];
      train_exits[w] = exit_r[train_bank][train_set][w];
    end
    train_victim = victim_r[train_bank][train_set];
    if (train_pending) begin
      train_valid[write_way_r] = write_alloc_r;
      if (write_alloc_r) begin
        train_tags[write_way_r]  = write_tag_r;
        train_exits[write_way_r] = write_exit_r;
        train_victim             = !write_way_r;
      end
    end
  end

  always_comb begin
    for (int w = 0; w < BTB_WAYS; w++) begin
      train_match[w] = train_valid[w] && (train_tags[w] == train_tag) &&
          (train_exits[w] == i_train.exit_pc[2:0]);
    end
  end

  assign train_any_match = |train_match;
  assign train_match_way = !train_match[0];

  // A taken transfer lands in its own entry if there is one, else an empty way, else the victim.
  assign train_alloc = i_train_valid && i_train.taken && is_transfer(i_train.kind);
  assign train_drop = i_train_valid && !i_train.taken && i_train.btb_hit &&
      (i_train.kind != CTRL_BRANCH) && train_any_match;

  always_comb begin
    if (train_any_match) begin
      train_way = train_match_way;
    end else if (!train_valid[0]) begin
      train_way = 1'b0;
    end else if (!train_valid[1]) begin
      train_way = 1'b1;
    end else begin
      train_way = train_victim;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_alloc_r <= 1'b0;
      write_drop_r  <= 1'b0;
      write_bank_r  <= 1'b0;
      write_set_r   <= '0;
      write_way_r   <= 1'b0;
    end else begin
      write_alloc_r <= train_alloc;
      write_drop_r  <= train_drop;
      write_bank_r  <= train_bank;
      write_set_r   <= train_set;
      write_way_r   <= train_alloc ? train_way : train_match_way;
    end
  end

  always_ff @(posedge i_clk) begin
    write_tag_r         <= train_tag;
    write_exit_r        <= i_train.exit_pc[2:0];
    write_kind_r        <= i_train.kind;
    write_target_r      <= i_train.target;
    write_two_packets_r <= i_train.two_packets;
  end

  assign inval_bank = i_inval_pkt[0];
  assign inval_set  = i_inval_pkt[SET_W:1];

  // valid and replacement bits; training is applied after the fetch-side invalidate
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r  <= '0;
      victim_r <= '0;
    end else begin
      if (i_inval_valid) begin
        valid_r[inval_bank][inval_set][i_inval_way] <= 1'b0;
      end
      if (write_drop_r) begin
        valid_r[write_bank_r][write_set_r][write_way_r] <= 1'b0;
      end
      if (write_alloc_r) begin
        valid_r[write_bank_r][write_set_r][write_way_r] <= 1'b1;
        victim_r[write_bank_r][write_set_r]             <= !write_way_r;
      end
    end
  end

  // entry payload
  always_ff @(posedge i_clk) begin
    if (write_alloc_r) begin
      tag_r[write_bank_r][write_set_r][write_way_r]         <= write_tag_r;
      exit_r[write_bank_r][write_set_r][write_way_r]        <= write_exit_r;
      kind_r[write_bank_r][write_set_r][write_way_r]        <= write_kind_r;
      target_r[write_bank_r][write_set_r][write_way_r]      <= write_target_r;
      two_packets_r[write_bank_r][write_set_r][write_way_r] <= write_two_packets_r;
    end
  end

  logic unused_train;
  assign unused_train = ^{i_train.ghr, i_train.btb_way, train_pkt[PKT_W-1:TAG_LSB+BTB_TAG_W],
                          i_inval_pkt[PKT_W-1:BTB_SET_W+1]};

`ifndef SYNTHESIS
  a_lookup_packets_adjacent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_second_pkt == i_first_pkt + 1'b1);
  a_single_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_train_valid |-> $onehot0(train_match));
`endif

endmodule
