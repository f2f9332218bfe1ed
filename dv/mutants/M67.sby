# Equivalence of the register block with and without planted fault M67 (a deliberate test bug), as a
# miter of the two versions proved for every depth. scripts/mutants.py prove M67 fills in the two
# rtl folders. The fault changes the reset value of key_size_change_r, the KEY_SIZE change mask of a
# transfer. It is read only while the registered select is KEY_SIZE, and the setup phase that sets
# the select loads the mask too, so its reset value never reaches an output. Both versions start
# from the same state, all zero.

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top gsi_regs -D SYNTHESIS @GOLD@/gsi_pkg.sv @GOLD@/gsi_ecc_pkg.sv @GOLD@/gsi_regs.sv
prep -top gsi_regs
rename gsi_regs gold
design -stash gold
read_slang --top gsi_regs -D SYNTHESIS @GATE@/gsi_pkg.sv @GATE@/gsi_ecc_pkg.sv @GATE@/gsi_regs.sv
prep -top gsi_regs
rename gsi_regs gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert -ignore_gold_x gold gate miter
hierarchy -top miter
memory_map
opt_clean
setundef -init -zero
async2sync
dffunmap
