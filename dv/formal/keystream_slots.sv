// Key slots: a loaded or zeroized slot stays locked until reset and its key does not change
module keystream_slots
  import gsi_pkg::*;
(
    input logic                       i_clk,
    input logic                       i_rst_n,
    input logic                       i_key_write_valid,
    input key_write_t                 i_key_write,
    input logic       [KEY_SLOTS-1:0] i_zeroize,
    input logic                       i_issue_valid,
    input xread_t                     i_issue
);

  logic  [KEY_SLOTS-1:0]                 key_loaded;
  logic  [KEY_SLOTS-1:0]                 key_zeroized;
  logic  [   XREADS-1:0][LINE_BEATS-1:0] entry_done;
  logic  [   XREADS-1:0][LINE_BEATS-1:0] entry_killed;
  beat_t [   XREADS-1:0][LINE_BEATS-1:0] entry_data;

  gsi_keystream u_dut (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_key_write_valid(i_key_write_valid),
      .i_key_write      (i_key_write),
      .i_zeroize        (i_zeroize),
      .o_key_loaded     (key_loaded),
      .o_key_zeroized   (key_zeroized),
      .i_issue_valid    (i_issue_valid),
      .i_issue          (i_issue),
      .o_entry_done     (entry_done),
      .o_entry_killed   (entry_killed),
      .o_entry_data     (entry_data)
  );

  // reset in the first cycle
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    if (init_r) assume (!i_rst_n);
  end

  // the previous cycle as seen at the ports
  logic                 run_r;
  logic [KEY_SLOTS-1:0] locked_r;
  logic [KEY_SLOTS-1:0] loaded_r;
  logic [KEY_SLOTS-1:0] zeroize_r;
  key_t [KEY_SLOTS-1:0] key_r;

  always_ff @(posedge i_clk) begin
    run_r     <= i_rst_n;
    locked_r  <= key_loaded | key_zeroized;
    loaded_r  <= key_loaded;
    zeroize_r <= i_zeroize;
    key_r     <= u_dut.key_r;
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n && !init_r) begin
      for (int slot = 0; slot < KEY_SLOTS; slot++) begin
        if (run_r && locked_r[slot]) begin
          assert (key_loaded[slot] || key_zeroized[slot]);
        end
        if (run_r && loaded_r[slot] && !zeroize_r[slot]) begin
          assert (u_dut.key_r[slot] == key_r[slot]);
        end
        if (key_zeroized[slot]) begin
          assert (!key_loaded[slot]);
          assert (u_dut.key_r[slot] == '0);
        end
      end
    end
  end

endmodule
