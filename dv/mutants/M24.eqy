# Equivalence of the aligner with and without planted fault M24 (a deliberate test bug).
# scripts/mutants.py prove M24 fills in the two rtl folders. Registers are split into bits so
# that a bit nothing reads is removed before the partitions are matched.

[gold]
read_slang --top gsi_aligner -D SYNTHESIS @GOLD@/gsi_pkg.sv @GOLD@/gsi_lpred_pkg.sv @GOLD@/gsi_predecode.sv @GOLD@/gsi_aligner.sv
prep -top gsi_aligner
memory_map
splitcells
opt_clean -purge

[gate]
read_slang --top gsi_aligner -D SYNTHESIS @GATE@/gsi_pkg.sv @GATE@/gsi_lpred_pkg.sv @GATE@/gsi_predecode.sv @GATE@/gsi_aligner.sv
prep -top gsi_aligner
memory_map
splitcells
opt_clean -purge

[strategy sby]
use sby
depth 2
engine smtbmc yices
