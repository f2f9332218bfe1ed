# Key slots lock until reset, unbounded

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top keystream_slots -D SYNTHESIS gsi_pkg.sv gsi_keystream.sv keystream_slots.sv
prep -top keystream_slots

[files]
../../rtl/gsi_pkg.sv
../../rtl/gsi_keystream.sv
keystream_slots.sv
