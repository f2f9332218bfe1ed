// Cover points seen at the ports of gsi_ifu

module gsi_ifu_port_cover (
    input logic        i_clk,
    input logic        i_rst_n,
    input logic        i_bundle_valid,
    input logic        i_bundle_ready,
    input logic [31:0] i_bundle_addr,
    input logic [ 3:0] i_bundle_len,
    input logic [15:0] i_bundle_header,
    input logic [ 2:0] i_bundle_fault,
    input logic        i_exe_redirect,
    input logic [ 1:0] i_m_arid,
    input logic [31:0] i_m_araddr,
    input logic        i_m_arvalid,
    input logic        i_m_arready,
    input logic [ 1:0] i_m_rid,
    input logic [ 1:0] i_m_rresp,
    input logic        i_m_rlast,
    input logic        i_m_rvalid,
    input logic        i_psel,
    input logic        i_penable,
    input logic        i_pwrite,
    input logic [11:0] i_paddr,
    input logic [31:0] i_pwdata,
    input logic        i_pready,
    input logic        i_qreq_n,
    input logic        i_qaccept_n,
    input logic        i_qactive,
    input logic        i_replay
);

  localparam logic [11:0] REG_KEY_ZEROIZE = 12'h074;
  localparam logic [11:0] REG_DICT = 12'h400;

  // delivered bundles
  logic       deliver;
  logic [2:0] start_parcel;
  logic [2:0] compressed;

  assign deliver      = i_rst_n && i_bundle_valid && i_bundle_ready && !i_exe_redirect;
  assign start_parcel = i_bundle_addr[3:1];

  always_comb begin
    compressed = '0;
    for (int slot = 0; slot < 4; slot++) begin
      if (slot <= int'(i_bundle_header[1:0]) && i_bundle_header[2+slot]) compressed++;
    end
  end

  // Covergroups are sampled from always_ff blocks. In the top-level build, Verilator sampled a
  // covergroup with a clocking event after the edge's register updates.
  covergroup cg_bundle with function sample (logic [3:0] length, logic [2:0] parcel,
                                             logic [2:0] count);
    cp_length: coverpoint length {
      bins len2 = {2}; bins len3 = {3}; bins len4 = {4}; bins len5 = {5};
      bins len6 = {6}; bins len7 = {7}; bins len8 = {8}; bins len9 = {9};
    }
    cp_parcel: coverpoint parcel {
      bins p0 = {0}; bins p1 = {1}; bins p2 = {2}; bins p3 = {3};
      bins p4 = {4}; bins p5 = {5}; bins p6 = {6}; bins p7 = {7};
    }
    x_length_parcel: cross cp_length, cp_parcel;
    cp_compressed: coverpoint count {
      bins none = {0}; bins one = {1}; bins two = {2}; bins three = {3}; bins four = {4};
    }
  endgroup

  covergroup cg_fault with function sample (logic [2:0] fault);
    cp_fault: coverpoint fault {
      bins bus = {1}; bins key = {2}; bins region = {3}; bins loop = {4}; bins illegal = {5};
      bins ecc = {6};
    }
  endgroup

  cg_bundle bundle_cover = new();
  cg_fault  fault_cover = new();

  always_ff @(posedge i_clk) begin
    if (deliver && i_bundle_fault == 3'd0) begin
      bundle_cover.sample(i_bundle_len, start_parcel, compressed);
    end
    if (deliver && i_bundle_fault != 3'd0) fault_cover.sample(i_bundle_fault);
  end

  // external reads: order of issue per ID, and how many are outstanding
  logic [3:0]      busy_r;
  logic [3:0][3:0] older_r;
  logic [3:0][26:0] line_r;
  logic            ar_done;
  logic            r_done;
  logic [2:0]      outstanding;
  logic [3:0]      reordered;

  assign ar_done = i_rst_n && i_m_arvalid && i_m_arready;
  assign r_done  = i_rst_n && i_m_rvalid && i_m_rlast;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r  <= '0;
      older_r <= '0;
    end else begin
      if (r_done) begin
        busy_r[i_m_rid] <= 1'b0;
        for (int id = 0; id < 4; id++) older_r[id][i_m_rid] <= 1'b0;
      end
      if (ar_done) begin
        busy_r[i_m_arid]  <= 1'b1;
        older_r[i_m_arid] <= busy_r & ~(r_done ? (4'b1 << i_m_rid) : 4'b0);
        line_r[i_m_arid]  <= i_m_araddr[31:5];
      end
    end
  end

  always_comb begin
    outstanding = '0;
    for (int id = 0; id < 4; id++) outstanding += 3'(busy_r[id]);
  end

  // A beat is reordered when a read issued before its own is still open.
  always_comb begin
    reordered = '0;
    for (int id = 0; id < 4; id++) begin
      reordered[id] = i_rst_n && i_m_rvalid && (i_m_rid == 2'(id)) && busy_r[id] &&
          ((older_r[id] & busy_r) != '0);
    end
  end

  covergroup cg_read with function sample (logic [1:0] id);
    cp_issue_id: coverpoint id {
      bins demand0 = {0}; bins demand1 = {1}; bins prefetch2 = {2}; bins prefetch3 = {3};
    }
  endgroup

  covergroup cg_in_flight with function sample (logic [2:0] count);
    cp_in_flight: coverpoint count {bins one = {1}; bins two = {2}; bins three = {3}; bins four = {4};}
  endgroup

  cg_read      read_cover = new();
  cg_in_flight in_flight_cover = new();

  always_ff @(posedge i_clk) begin
    if (ar_done) read_cover.sample(i_m_arid);
    if (i_rst_n) in_flight_cover.sample(outstanding);
  end

  c_reordered_id0 : cover property (@(posedge i_clk) reordered[0]);
  c_reordered_id1 : cover property (@(posedge i_clk) reordered[1]);
  c_reordered_id2 : cover property (@(posedge i_clk) reordered[2]);
  c_reordered_id3 : cover property (@(posedge i_clk) reordered[3]);

  // Bus errors. A prefetched line with an error counts as used once a bundle that touches the line
  // is delivered with the bus fault, and as unused when the line is read again or the run ends
  // without one.
  bit          error_line[int unsigned];
  bit          error_used[int unsigned];
  int unsigned first_line;
  int unsigned last_line;

  c_bus_error_demand : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_m_rvalid && i_m_rresp[1] && !i_m_rid[1]);
  c_bus_error_prefetch : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_m_rvalid && i_m_rresp[1] && i_m_rid[1]);

  covergroup cg_prefetch_error with function sample (bit used);
    cp_use: coverpoint used {bins unused = {0}; bins used = {1};}
  endgroup

  cg_prefetch_error prefetch_error_cover = new();

  int unsigned read_line;

  always_ff @(posedge i_clk) begin
    read_line = int'(i_m_araddr[31:5]);
    if (ar_done && error_line.exists(read_line)) begin
      prefetch_error_cover.sample(error_used.exists(read_line));
      error_line.delete(read_line);
      error_used.delete(read_line);
    end
    if (i_rst_n && i_m_rvalid && i_m_rresp[1] && i_m_rid[1]) begin
      error_line[int'(line_r[i_m_rid])] = 1'b1;
    end
    if (deliver && i_bundle_fault == 3'd1) begin
      first_line = int'(i_bundle_addr[31:5]);
      last_line  = int'((i_bundle_addr + 32'(2 * i_bundle_len) - 32'd1) >> 5);
      if (error_line.exists(first_line)) error_used[first_line] = 1'b1;
      if (error_line.exists(last_line)) error_used[last_line] = 1'b1;
    end
  end

  final begin
    foreach (error_line[line]) prefetch_error_cover.sample(error_used.exists(line));
  end

  // register writes
  logic apb_write;

  assign apb_write = i_rst_n && i_psel && i_penable && i_pready && i_pwrite;

  covergroup cg_register_write with function sample (logic [11:0] offset);
    cp_offset: coverpoint offset {
      bins id = {12'h000};
      bins build = {12'h004};
      bins ctrl = {12'h008};
      bins status = {12'h00C};
      bins fault_addr = {12'h010};
      bins fault_info = {12'h014};
      bins region0_base = {12'h020}; bins region0_limit = {12'h024};
      bins region0_attr = {12'h028}; bins region0_nonce = {12'h02C};
      bins region1_base = {12'h030}; bins region1_limit = {12'h034};
      bins region1_attr = {12'h038}; bins region1_nonce = {12'h03C};
      bins region2_base = {12'h040}; bins region2_limit = {12'h044};
      bins region2_attr = {12'h048}; bins region2_nonce = {12'h04C};
      bins region3_base = {12'h050}; bins region3_limit = {12'h054};
      bins region3_attr = {12'h058}; bins region3_nonce = {12'h05C};
      bins cache_lock = {12'h060};
      bins cache_inv = {12'h064};
      bins cache_status = {12'h068};
      bins key_status = {12'h070};
      bins key_zeroize = {12'h074};
      bins key_size = {12'h078};
      bins key0_w0 = {12'h080}; bins key0_w1 = {12'h084}; bins key0_w2 = {12'h088};
      bins key0_w3 = {12'h08C};
      bins key1_w0 = {12'h090}; bins key1_w1 = {12'h094}; bins key1_w2 = {12'h098};
      bins key1_w3 = {12'h09C};
      bins ecc_ctrl = {12'h0B0};
      bins ecc_status = {12'h0B4};
      bins ecc_ce_count = {12'h0B8};
      bins ecc_ue_addr = {12'h0BC};
      bins ecc_inject = {12'h0C0};
      bins irq_enable = {12'h0C4};
      bins dict = {[12'h400 : 12'h7FC]};
    }
  endgroup

  cg_register_write register_write_cover = new();

  always_ff @(posedge i_clk) begin
    if (apb_write) register_write_cover.sample(i_paddr);
  end

  c_zeroize_fill_in_flight : cover property (@(posedge i_clk)
      apb_write && (i_paddr == REG_KEY_ZEROIZE) && (i_pwdata[1:0] != 2'b00) && (busy_r != '0));

  // Q-Channel request against the state of the read port and while the loop buffer replays, a
  // demand miss while requested and while stopped, and the exit
  logic qreq_r;
  logic qreq_fall;

  always_ff @(posedge i_clk) begin
    qreq_r <= i_qreq_n;
  end

  assign qreq_fall = i_rst_n && qreq_r && !i_qreq_n;

  c_qreq_idle : cover property (@(posedge i_clk)
      qreq_fall && (busy_r == '0) && !i_m_arvalid);
  c_qreq_address_waiting : cover property (@(posedge i_clk)
      qreq_fall && i_m_arvalid && !i_m_arready);
  c_qreq_reads_outstanding : cover property (@(posedge i_clk) qreq_fall && (busy_r != '0));
  c_qactive_requested : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_qactive && !i_qreq_n && i_qaccept_n);
  c_qexit : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      !qreq_r && i_qreq_n && !i_qaccept_n);
  c_qactive_stopped : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_qactive && !i_qaccept_n);
  c_qreq_replay : cover property (@(posedge i_clk) qreq_fall && i_replay);
  c_qaccept_replay : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_qaccept_n && i_replay);

endmodule
