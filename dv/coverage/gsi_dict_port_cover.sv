// Cover points of the dictionary swap seen at the ports of gsi_ifu

module gsi_dict_port_cover (
    input logic        i_clk,
    input logic        i_rst_n,
    input logic        i_psel,
    input logic        i_penable,
    input logic        i_pwrite,
    input logic [11:0] i_paddr,
    input logic [31:0] i_pwdata,
    input logic        i_pready,
    input logic        i_pslverr,
    input logic        i_exe_redirect,
    input logic        i_bundle_valid,
    input logic        i_bundle_ready,
    input logic        i_qreq_n,
    input logic        i_qaccept_n,
    input logic        i_replay
);

  localparam logic [11:0] REG_DICT_CTRL = 12'h0C8;
  localparam logic [11:0] REG_DICT = 12'h400;
  localparam logic [11:0] REG_DICT_ALT = 12'h800;
  localparam logic [11:0] REG_DICT_ALT_END = 12'hC00;

  logic write_done;
  logic to_dict;
  logic to_alt;
  logic to_swap;
  logic arm;

  assign write_done = i_rst_n && i_psel && i_penable && i_pready && i_pwrite;
  assign to_dict = (i_paddr >= REG_DICT) && (i_paddr < REG_DICT_ALT);
  assign to_alt = (i_paddr >= REG_DICT_ALT) && (i_paddr < REG_DICT_ALT_END);
  assign to_swap = (i_paddr == REG_DICT_CTRL) && i_pwdata[0];
  assign arm = write_done && to_swap && !i_pslverr;

  // The swap as the ports show it: armed by a write that completes without an error, exchanged
  // at the end of the cycle after the first redirect from the arming cycle on.
  logic armed_r;
  logic exchange_r;
  logic redirect_swaps;

  assign redirect_swaps = i_rst_n && i_exe_redirect && (armed_r || arm);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      armed_r    <= 1'b0;
      exchange_r <= 1'b0;
    end else begin
      armed_r    <= (armed_r || arm) && !redirect_swaps;
      exchange_r <= redirect_swaps;
    end
  end

  logic pending;
  logic stopped;
  logic rst_r;

  assign pending = armed_r || exchange_r;
  assign stopped = !i_qreq_n && !i_qaccept_n;

  always_ff @(posedge i_clk) rst_r <= i_rst_n;

  // arming and exchange
  c_swap_armed : cover property (@(posedge i_clk) arm);
  c_swap_exchange : cover property (@(posedge i_clk) i_rst_n && exchange_r);
  c_swap_redirect_in_arm_cycle : cover property (@(posedge i_clk) arm && i_exe_redirect);
  c_swap_redirect_before_arm : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      $past(i_exe_redirect) && !$past(pending) && arm);
  c_swap_redirect_d_stalled : cover property (@(posedge i_clk)
      redirect_swaps && i_bundle_valid && !i_bundle_ready);

  // writes refused while pending
  c_swap_refused_dict : cover property (@(posedge i_clk) write_done && pending && to_dict && i_pslverr);
  c_swap_refused_dict_alt : cover property (@(posedge i_clk) write_done && pending && to_alt && i_pslverr);
  c_swap_refused_swap : cover property (@(posedge i_clk) write_done && pending && to_swap && i_pslverr);
  c_swap_refused_in_exchange_cycle : cover property (@(posedge i_clk)
      write_done && exchange_r && (to_alt || to_swap) && i_pslverr);

  // alternate bank written while the loop buffer replays and while stopped
  c_dict_alt_write_replay : cover property (@(posedge i_clk) write_done && to_alt && !i_pslverr && i_replay);
  c_dict_alt_write_stopped : cover property (@(posedge i_clk) write_done && to_alt && !i_pslverr && stopped);

  // reset with a swap pending and in the exchange cycle
  c_swap_reset_pending : cover property (@(posedge i_clk) rst_r && !i_rst_n && armed_r);
  c_swap_reset_exchange_cycle : cover property (@(posedge i_clk) rst_r && !i_rst_n && exchange_r);

endmodule
