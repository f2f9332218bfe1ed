// Cover points of the TCM initialization, ECC registers and scrubber seen at the ports of gsi_ifu

module gsi_scrub_port_cover #(
    parameter int unsigned ROWS = 2048
) (
    input logic        i_clk,
    input logic        i_rst_n,
    input logic        i_s_awvalid,
    input logic        i_s_awready,
    input logic        i_s_arvalid,
    input logic        i_s_arready,
    input logic        i_s_rvalid,
    input logic        i_s_rready,
    input logic [ 1:0] i_s_rresp,
    input logic        i_s_rlast,
    input logic        i_s_bvalid,
    input logic [ 1:0] i_s_bresp,
    input logic        i_psel,
    input logic        i_penable,
    input logic        i_pwrite,
    input logic [11:0] i_paddr,
    input logic [31:0] i_pwdata,
    input logic        i_pready,
    input logic        i_irq,
    input logic        i_replay
);

  localparam logic [11:0] REG_ECC_CTRL = 12'h0B0;
  localparam logic [11:0] REG_ECC_INJECT = 12'h0C0;
  localparam logic [31:0] ECC_CTRL_RESET = 32'h0000_0903;

  // cycles since the reset ended, saturating past the initialization
  logic [31:0] since_release;
  logic        rst_r;
  logic        irq_r;

  always_ff @(posedge i_clk) begin
    rst_r <= i_rst_n;
    irq_r <= i_irq;
    if (!i_rst_n) since_release <= '0;
    else if (since_release <= ROWS) since_release <= since_release + 1;
  end

  logic initializing;

  assign initializing = i_rst_n && (since_release < ROWS);

  // ECC_CTRL enables and interval as written, and the cycles since the last INIT write
  logic        apb_write;
  logic [ 1:0] enables_r;
  logic [ 3:0] interval_r;
  logic [31:0] since_init;
  logic        fast;

  assign apb_write = i_rst_n && i_psel && i_penable && i_pready && i_pwrite;
  assign fast = (enables_r == 2'b11) && (interval_r == 4'd0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enables_r  <= ECC_CTRL_RESET[1:0];
      interval_r <= ECC_CTRL_RESET[11:8];
      since_init <= '1;
    end else begin
      if (apb_write && (i_paddr == REG_ECC_CTRL)) begin
        enables_r  <= i_pwdata[1:0];
        interval_r <= i_pwdata[11:8];
      end
      if (apb_write && (i_paddr == REG_ECC_CTRL) && i_pwdata[2]) since_init <= '0;
      else if (since_init != '1) since_init <= since_init + 1;
    end
  end

  // a read burst whose beats answer differently
  logic read_okay_seen;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) read_okay_seen <= 1'b0;
    else if (i_s_rvalid && i_s_rready) read_okay_seen <= !i_s_rlast && ((i_s_rresp == 2'b00) || read_okay_seen);
  end

  // initialization after reset and on demand
  c_init_aw_waits : cover property (@(posedge i_clk) initializing && i_s_awvalid && !i_s_awready);
  c_init_ar_waits : cover property (@(posedge i_clk) initializing && i_s_arvalid && !i_s_arready);
  c_init_reset_mid_init : cover property (@(posedge i_clk) rst_r && !i_rst_n && (since_release < ROWS));
  c_init_demand : cover property (@(posedge i_clk) apb_write && (i_paddr == REG_ECC_CTRL) && i_pwdata[2]);
  c_init_demand_again : cover property (@(posedge i_clk)
      apb_write && (i_paddr == REG_ECC_CTRL) && i_pwdata[2] && (since_init < ROWS));
  c_init_demand_aw_waits : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      (since_init < ROWS) && i_s_awvalid && !i_s_awready);

  // loader responses of the ECC rules
  c_loader_read_slverr_after_okay : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_s_rvalid && i_s_rready && (i_s_rresp == 2'b10) && read_okay_seen);
  c_loader_write_slverr : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_s_bvalid && (i_s_bresp == 2'b10));
  c_inject_write : cover property (@(posedge i_clk)
      apb_write && (i_paddr == REG_ECC_INJECT) && (i_pwdata[15:0] != '0));

  // interrupt
  c_irq_rise : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_irq && !irq_r);
  c_irq_fall : cover property (@(posedge i_clk) disable iff (!i_rst_n) !i_irq && irq_r);

  // the scrubber at its shortest interval
  c_scrub_fast_replay : cover property (@(posedge i_clk) disable iff (!i_rst_n) fast && i_replay);
  c_scrub_reset_mid_scrub : cover property (@(posedge i_clk) rst_r && !i_rst_n && fast && (since_release > ROWS));

endmodule
