# Read IDs of the external port against the blocks in the keystream engine, bounded at 24 cycles

[options]
mode bmc
depth 24

[engines]
abc bmc3

[script]
read_slang --top keystream_reuse -D SYNTHESIS gsi_pkg.sv gsi_xfetch.sv gsi_keystream.sv keystream_reuse.sv
prep -top keystream_reuse

[files]
../../rtl/gsi_pkg.sv
../../rtl/gsi_xfetch.sv
../../rtl/gsi_keystream.sv
keystream_env.svh
keystream_reuse.sv
