// Gshare direction counters
// The 1,024 two-bit counters are held as 128 rows of eight, so one row read gives the counters of
// every parcel of one packet for the current history. Training moves one counter per resolved
// conditional branch, indexed by its exit parcel address XOR the history before it.
module gsi_gshare
  import gsi_pkg::*;
(
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic   [1:0][         GHR_W-4:0]      i_row,
    output logic   [1:0][PACKET_PARCELS-1:0][1:0] o_row,
    input  logic                                  i_train_valid,
    input  train_t                                i_train
);

  localparam int unsigned ROW_CTRS = PACKET_PARCELS;
  localparam int unsigned ROWS = GSHARE_ENTRIES / ROW_CTRS;

  // Counters start weakly taken, so a branch that has just been allocated in the BTB is
  // predicted taken on its next visit whatever the history has become.
  localparam logic [1:0] CTR_INIT = 2'b10;

  logic [ROWS-1:0][ROW_CTRS-1:0][1:0] ctr_r;

  // row reads
  always_comb begin
    for (int p = 0; p < 2; p++) begin
      o_row[p] = ctr_r[i_row[p]];
    end
  end

  // training
  logic [GHR_W-1:0] train_index;
  logic [      1:0] train_ctr;
  logic [      1:0] train_ctr_nxt;
  logic             train_en;

  assign train_en    = i_train_valid && (i_train.kind == CTRL_BRANCH);
  assign train_index = i_train.exit_pc[GHR_W-1:0] ^ i_train.ghr;
  assign train_ctr   = ctr_r[train_index[GHR_W-1:3]][train_index[2:0]];

  always_comb begin
    train_ctr_nxt = train_ctr;
    if (i_train.taken && (train_ctr != 2'b11)) begin
      train_ctr_nxt = train_ctr + 2'b01;
    end else if (!i_train.taken && (train_ctr != 2'b00)) begin
      train_ctr_nxt = train_ctr - 2'b01;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctr_r <= {(ROWS * ROW_CTRS) {CTR_INIT}};
    end else if (train_en) begin
      ctr_r[train_index[GHR_W-1:3]][train_index[2:0]] <= train_ctr_nxt;
    end
  end

  logic unused_train;
  assign unused_train = ^{i_train.exit_pc[PC_W-1:GHR_W], i_train.target, i_train.btb_hit,
                          i_train.btb_way, i_train.two_packets};

`ifndef SYNTHESIS
  a_train_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) train_en |-> !$isunknown(train_index));
`endif

endmodule
