[options]
mode prove
depth 20

[engines]
smtbmc bitwuzla

[script]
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
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make -make_assert -blacklist m027.blacklist gold gate equiv
hierarchy -top equiv
async2sync

[files]
gold
gate
m027.blacklist
