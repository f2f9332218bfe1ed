# Wait records of the FTG, unbounded. The predictors are cut points, so their outputs are free in
# every cycle.

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top ftg_wake -D SYNTHESIS gsi_pkg.sv gsi_lpred_pkg.sv predictor_cut.sv gsi_ftg_region.sv gsi_ftg_park.sv gsi_ftg.sv ftg_wake.sv
hierarchy -top ftg_wake
cutpoint -blackbox
prep -top ftg_wake

[files]
../../rtl/gsi_pkg.sv
../../rtl/gsi_lpred_pkg.sv
../../rtl/gsi_ftg_region.sv
../../rtl/gsi_ftg_park.sv
../../rtl/gsi_ftg.sv
ftg_wake.sv

[file predictor_cut.sv]
(* blackbox *)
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
endmodule

(* blackbox *)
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
endmodule

(* blackbox *)
module gsi_lpred
  import gsi_pkg::*;
(
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  loop_stack_t       i_lpred,
    input  pkt_addr_t         i_first_pkt,
    input  pkt_addr_t         i_second_pkt,
    input  pkt_addr_t         i_third_pkt,
    input  parcel_idx_t       i_entry,
    output loop_stack_t       o_seq_after,
    input  logic              i_btb_valid,
    input  logic        [3:0] i_btb_pos,
    output logic              o_exit_valid,
    output logic              o_loop_wins,
    output logic              o_exit_second,
    output parcel_idx_t       o_exit_parcel,
    output pc_t               o_target,
    output loop_stack_t       o_after,
    input  logic              i_exe_restart_valid,
    input  loop_stack_t       i_exe_lpred,
    input  logic              i_x_move,
    input  raw_bundle_t       i_x_bundle,
    input  pc_t               i_x_seq_next,
    output loop_stack_t       o_x_lpred
);
endmodule

(* blackbox *)
module gsi_ras
  import gsi_pkg::*;
(
    input  logic     i_clk,
    input  logic     i_rst_n,
    input  ras_ptr_t i_look_ptr,
    output pc_t      o_look_below,
    input  ras_ptr_t i_restart_ptr,
    output pc_t      o_restart_below,
    input  logic     i_restore,
    input  ras_ptr_t i_restore_ptr,
    input  pc_t      i_restore_top,
    input  logic     i_push,
    input  ras_ptr_t i_push_ptr,
    input  pc_t      i_push_data,
    input  logic     i_resolve_valid,
    input  restart_t i_resolve,
    input  logic     i_copy_back,
    output ras_ptr_t o_resolved_ptr,
    output pc_t      o_resolved_top
);
endmodule
