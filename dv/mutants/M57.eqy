# Equivalence for planted fault M57 (a deliberate test bug), which ties the keystream engine's done
# inputs of the external port to ones instead of zeros in the build without the engine. Without
# the engine every encrypted beat is killed, and a killed beat or a plaintext beat never waits for
# its keystream, so the port must not depend on those inputs. The proof compares the port with the
# inputs tied the one way and the other, exactly as the two versions of gsi_xip tie them; the
# faulty copy's gsi_xip is therefore not read (scripts/mutants.py prove M57 still builds it).

[gold]
read_slang --top gsi_xfetch -G KEYSTREAM_EN=0 -D SYNTHESIS @GOLD@/gsi_pkg.sv @GOLD@/gsi_xfetch.sv
prep -top gsi_xfetch
delete -port gsi_xfetch/i_ks_done
connect -set i_ks_done 16'h0000
memory_map
splitcells
opt_clean -purge

[gate]
read_slang --top gsi_xfetch -G KEYSTREAM_EN=0 -D SYNTHESIS @GATE@/gsi_pkg.sv @GATE@/gsi_xfetch.sv
prep -top gsi_xfetch
delete -port gsi_xfetch/i_ks_done
connect -set i_ks_done 16'hffff
memory_map
splitcells
opt_clean -purge

[strategy sby]
use sby
depth 2
engine smtbmc yices
