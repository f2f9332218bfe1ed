# Wake gate of the loop control, unbounded. The loop buffer macro is a cut point, so its read
# data is free in every cycle.

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top loop_wake -D SYNTHESIS gsi_pkg.sv gsi_loop_pkg.sv ram_cut.sv gsi_loop_stack.sv gsi_loop_capture.sv gsi_loop_replay.sv gsi_loop_wake.sv gsi_loop.sv loop_wake.sv
hierarchy -top loop_wake
cutpoint -blackbox
prep -top loop_wake

[files]
../../rtl/gsi_pkg.sv
../../rtl/gsi_loop_pkg.sv
../../rtl/gsi_loop_stack.sv
../../rtl/gsi_loop_capture.sv
../../rtl/gsi_loop_replay.sv
../../rtl/gsi_loop_wake.sv
../../rtl/gsi_loop.sv
loop_wake.sv

[file ram_cut.sv]
(* blackbox *)
module gsi_ram_sp #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 128,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);
endmodule
