# External port and keystream engine with labels beside the pipeline, unbounded

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top keystream_tags -D SYNTHESIS gsi_pkg.sv gsi_xfetch.sv gsi_keystream.sv keystream_tags.sv
prep -top keystream_tags

[files]
../../rtl/gsi_pkg.sv
../../rtl/gsi_xfetch.sv
../../rtl/gsi_keystream.sv
keystream_env.svh
keystream_tags.sv
