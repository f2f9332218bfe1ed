# Q-Channel with the external fetch port, unbounded

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top qchannel_quiesce -D SYNTHESIS gsi_pkg.sv gsi_sync.sv gsi_xfetch.sv gsi_qchannel.sv qchannel_quiesce.sv
prep -top qchannel_quiesce

[files]
../../rtl/gsi_pkg.sv
../../rtl/gsi_sync.sv
../../rtl/gsi_xfetch.sv
../../rtl/gsi_qchannel.sv
qchannel_quiesce.sv
