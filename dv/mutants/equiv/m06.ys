# M06: done_reg is set rather than cleared by reset and retirement. Every
# reader of done also needs valid, which the same branch clears, and an
# allocation clears done again, so no output can tell the two apart.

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

# Match by name
# done_reg and done stay unmatched. The matched fill_cand and drop_cand
# carry valid & done, which is what makes the induction close.
equiv_make -blacklist ../../../dv/mutants/equiv/m06_unmatched.txt gold gate equiv
hierarchy -top equiv

# Proof
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
