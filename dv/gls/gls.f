// Testbenches without the RTL, for the synthesized netlist
+define+GSI_NETLIST
../../rtl/gsi_pkg.sv
../../rtl/gsi_lpred_pkg.sv
-F ../model/model.f
+incdir+../tests
+incdir+../tb
../tb/gen_pkg.sv
../bfm/apb_master.sv
../bfm/axi_loader.sv
../bfm/axi_mem_slave.sv
../bfm/qchannel_ctrl.sv
../bfm/decode_bfm.sv
../tb/tb_top.sv
gls_sram.sv
fakeram_256x128.sv
fakeram7_256x32.sv
fakeram7_64x256.sv
tb_gls_reset.sv
