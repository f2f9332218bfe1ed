# Equivalence of the register block with and without planted fault M68 (a deliberate test bug), as a
# miter of the two versions proved for every depth. scripts/mutants.py prove M68 fills in the two
# rtl folders. The fault changes the reset value of key_long_word_r, the flag that a transfer
# addresses a fourth key word. It is read only while the registered select is a key word, and the
# setup phase that sets the select loads the flag too, so its reset value never reaches an output.
# Both versions start from the same state, all zero.
#
# Every other register is cut into an input, which the two versions share, and an output, which the
# miter compares, so the engine only has to relate key_long_word_r, select_r and access_due_r. This
# is sound: the shared inputs may take the values that both versions hold, and their registers are
# proved equal in every cycle. The miter compares gold's zero bits too, because an unknown in gold
# becomes a zero in the proof.

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top gsi_regs -D SYNTHESIS @GOLD@/gsi_pkg.sv @GOLD@/gsi_ecc_pkg.sv @GOLD@/gsi_regs.sv
prep -top gsi_regs
expose -dff -cut w:* w:key_long_word_r %d w:select_r %d w:access_due_r %d
rename gsi_regs gold
design -stash gold
read_slang --top gsi_regs -D SYNTHESIS @GATE@/gsi_pkg.sv @GATE@/gsi_ecc_pkg.sv @GATE@/gsi_regs.sv
prep -top gsi_regs
expose -dff -cut w:* w:key_long_word_r %d w:select_r %d w:access_due_r %d
rename gsi_regs gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
memory_map
opt_clean
setundef -init -zero
async2sync
dffunmap
