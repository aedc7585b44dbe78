# Sequential equivalence of mutant m027

# Read both copies, with every unit but the output and register blocks as a black box
read_verilog -sv -I gold gold/stubs.v
read_verilog -sv -I gold gold/sfj_tx_sums.v gold/sfj_tx.v gold/sfj_ram_sp.v gold/sfj_csr_spy_mem.v gold/sfj_csr_spy.v gold/sfj_csr.v gold/sfj_top.v
hierarchy -check -top sfj_top
proc; flatten; memory_map; opt_clean
expose -evert sfj_top/t:sfj_* sfj_top/t:fakeram7_128x64
setundef -zero -init
rename sfj_top gold
design -stash gold
read_verilog -sv -I gate gate/stubs.v
read_verilog -sv -I gate gate/sfj_tx_sums.v gate/sfj_tx.v gate/sfj_ram_sp.v gate/sfj_csr_spy_mem.v gate/sfj_csr_spy.v gate/sfj_csr.v gate/sfj_top.v
hierarchy -check -top sfj_top
proc; flatten; memory_map; opt_clean
expose -evert sfj_top/t:sfj_* sfj_top/t:fakeram7_128x64
setundef -zero -init
rename sfj_top gate
design -stash gate

# Match both copies and prove every matched net by induction
# The masked frame token of m027.probe carries the invariant that the two
# tokens agree while a frame is sent, so one step of induction closes.
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make -blacklist m027.blacklist gold gate equiv
hierarchy -top equiv
async2sync
equiv_simple -seq 1
equiv_induct -seq 1
equiv_status -assert
