# Line installs of the cache, unbounded. The tag compares, the victim choice and the data macros
# are cut points, so every lookup can hit or miss and every victim is possible.

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top xip_install -D SYNTHESIS gsi_pkg.sv gsi_ecc_pkg.sv ram_cut.sv gsi_icache_lookup.sv gsi_icache_fill.sv gsi_icache_writer.sv gsi_icache.sv xip_install.sv
hierarchy -top xip_install
cutpoint -blackbox
cutpoint w:u_icache.u_lookup.bank_hit w:u_icache.u_lookup.pf_hit w:u_icache.u_lookup.inv_hit w:u_icache.u_lookup.victim_ok w:u_icache.u_lookup.victim_way
prep -top xip_install

[files]
../../rtl/gsi_pkg.sv
../../rtl/gsi_ecc_pkg.sv
../../rtl/gsi_icache_lookup.sv
../../rtl/gsi_icache_fill.sv
../../rtl/gsi_icache_writer.sv
../../rtl/gsi_icache.sv
xip_env.svh
xip_install.sv

[file ram_cut.sv]
(* blackbox *)
module gsi_ram_ecc
  import gsi_ecc_pkg::*;
#(
    parameter int unsigned DEPTH = 256,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  ecc_row_t          i_wdata,
    output ecc_row_t          o_rdata
);
endmodule
