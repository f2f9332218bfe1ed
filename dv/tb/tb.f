-F ../../rtl/gsi_ifu.f
-F ../model/model.f
+incdir+../tests
+incdir+.
gen_pkg.sv
../bfm/apb_master.sv
../bfm/axi_loader.sv
../bfm/axi_mem_slave.sv
../bfm/qchannel_ctrl.sv
../bfm/decode_bfm.sv
tb_top.sv
