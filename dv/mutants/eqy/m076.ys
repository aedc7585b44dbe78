# Equivalence of mutant m076

# Read both copies of the cluster output unit
read_verilog -sv -I gold gold/sfj_clu_tx.v
hierarchy -check -top sfj_clu_tx
proc; memory_map; opt_clean
setundef -zero -init
rename sfj_clu_tx gold
design -stash gold
read_verilog -sv -I gate gate/sfj_clu_tx.v
hierarchy -check -top sfj_clu_tx
proc; memory_map; opt_clean
setundef -zero -init
rename sfj_clu_tx gate
design -stash gate

# Match both copies and prove every matched net
# Each of the 64 leaves of the count tree gains 126, and 64 times 126 is a
# multiple of 128, so the 7-bit counts agree in one combinational step.
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
async2sync
equiv_simple -seq 1
equiv_induct -seq 1
equiv_status -assert
