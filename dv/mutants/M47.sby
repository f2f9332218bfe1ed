# Equivalence of the FTG loop predictor with and without planted fault M47 (a deliberate test bug),
# as a miter of the two versions proved for every depth. scripts/mutants.py prove M47 fills in the
# two rtl folders. The fault changes a chain position that is only read while its chain bit is set,
# and that bit is only set together with the position, which takes an unbounded engine. Both
# versions start from the same state, all zero. The miter compares gold's zero bits too, because an
# unknown in gold becomes a zero in the proof.

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top gsi_lpred -D SYNTHESIS @GOLD@/gsi_pkg.sv @GOLD@/gsi_lpred_pkg.sv @GOLD@/gsi_lpred.sv
prep -top gsi_lpred
rename gsi_lpred gold
design -stash gold
read_slang --top gsi_lpred -D SYNTHESIS @GATE@/gsi_pkg.sv @GATE@/gsi_lpred_pkg.sv @GATE@/gsi_lpred.sv
prep -top gsi_lpred
rename gsi_lpred gate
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
