# External port: ciphertext XOR keystream entry per read ID and burst position, unbounded

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top keystream_xor -D SYNTHESIS gsi_pkg.sv gsi_xfetch.sv keystream_xor.sv
prep -top keystream_xor

[files]
../../rtl/gsi_pkg.sv
../../rtl/gsi_xfetch.sv
keystream_xor.sv
