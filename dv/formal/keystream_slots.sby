# Key slots of both sizes and the key size rule of the register block, unbounded

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top keystream_slots -D SYNTHESIS gsi_pkg.sv gsi_ecc_pkg.sv gsi_keystream.sv gsi_regs.sv keystream_slots.sv
prep -top keystream_slots

[files]
../../rtl/gsi_pkg.sv
../../rtl/gsi_ecc_pkg.sv
../../rtl/gsi_keystream.sv
../../rtl/gsi_regs.sv
keystream_slots.sv
