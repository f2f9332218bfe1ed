// Cover points of the rows read from and written to one ECC data array

module gsi_ecc_row_cover
  import gsi_ecc_pkg::*;
#(
    parameter int unsigned ADDR_W = 8
) (
    input logic              i_clk,
    input logic              i_en,
    input logic              i_we,
    input logic [ADDR_W-1:0] i_addr,
    input ecc_row_t          i_wdata,
    input ecc_row_t          i_rdata
);

  // The read data is valid in the cycle after the enable.
  logic              read_r;
  logic [ADDR_W-1:0] read_addr_r;
  logic [1:0][7:0]   syndrome;
  logic [1:0]        ce_data;
  logic [1:0]        ce_check;
  logic [1:0]        ue;
  logic              error_row_valid_r;
  logic [ADDR_W-1:0] error_row_r;
  logic              clean_write;

  always_ff @(posedge i_clk) begin
    read_r <= i_en && !i_we;
    read_addr_r <= i_addr;
  end

  always_comb begin
    for (int word = 0; word < 2; word++) begin
      syndrome[word] = ecc_encode(i_rdata.data[64*word+:64]) ^ i_rdata.check[8*word+:8];
      ce_check[word] = read_r && $countones(syndrome[word]) == 1;
      ce_data[word] = read_r && $countones(syndrome[word]) > 1 && ^syndrome[word];
      ue[word] = read_r && syndrome[word] != '0 && !ce_check[word] && !ce_data[word];
    end
  end

  // the last row read with an error, until a write of it
  assign clean_write = i_en && i_we && i_wdata.check == ecc_encode_row(i_wdata.data);

  always_ff @(posedge i_clk) begin
    if ((ce_data | ce_check | ue) != '0) begin
      error_row_valid_r <= 1'b1;
      error_row_r <= read_addr_r;
    end else if (i_en && i_we && i_addr == error_row_r) begin
      error_row_valid_r <= 1'b0;
    end
  end

  // error kinds in each word of a row
  c_read_ce_data_word0 : cover property (@(posedge i_clk) ce_data[0]);
  c_read_ce_data_word1 : cover property (@(posedge i_clk) ce_data[1]);
  c_read_ce_check_word0 : cover property (@(posedge i_clk) ce_check[0]);
  c_read_ce_check_word1 : cover property (@(posedge i_clk) ce_check[1]);
  c_read_ue_word0 : cover property (@(posedge i_clk) ue[0]);
  c_read_ue_word1 : cover property (@(posedge i_clk) ue[1]);

  // a row read with an error and then written with valid check bits in both words, by a
  // write-back or by the loader
  c_error_row_written_clean : cover property (@(posedge i_clk)
      error_row_valid_r && clean_write && i_addr == error_row_r);

endmodule
