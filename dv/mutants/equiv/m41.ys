# M41: the drop line mux starts from all ones instead of zero. The default
# shows only on drop_line while drop_valid is low, and br_icache reads
# drop_line only together with drop_valid (the wake of a parked miss and its
# access fault). The proof shows every register and every other output equal.

# Original and mutant
read_slang -I ../../../rtl gold.v --top br_icache_mshr
rename br_icache_mshr gold
design -stash gold
read_slang -I ../../../rtl gate.v --top br_icache_mshr
rename br_icache_mshr gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
proc
opt_clean

# Match by name, all but the mux and its port
equiv_make -blacklist ../../../dv/mutants/equiv/m41_unmatched.txt gold gate equiv
hierarchy -top equiv

# Proof
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
