# Equivalence of mutant m048

# Read both copies of the register block
read_verilog -sv -I gold gold/sfj_merge_csr.v
hierarchy -check -top sfj_merge_csr
proc; opt_clean
setundef -zero -init
rename sfj_merge_csr gold
design -stash gold
read_verilog -sv -I gate gate/sfj_merge_csr.v
hierarchy -check -top sfj_merge_csr
proc; opt_clean
setundef -zero -init
rename sfj_merge_csr gate
design -stash gate

# Match both copies and prove every matched net
# The default of bad_count_word is overwritten for every value of the 2-bit
# setup port, so a single combinational step is expected to close.
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
async2sync
equiv_simple -seq 1
equiv_induct -seq 1
equiv_status -assert
