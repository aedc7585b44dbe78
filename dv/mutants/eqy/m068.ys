# Equivalence of mutant m068

# Read both copies of the register block on the abstract spy macro
# The configuration and counter blocks are black boxes, whose inputs are
# compared and whose outputs both copies share. The macro model replaces
# the black box of the macro in stubs.v.
read_verilog -sv -I gold gold/stubs.v
read_verilog -sv m068.ram.v
read_verilog -sv -I gold gold/sfj_ram_sp.v gold/sfj_csr_spy_mem.v gold/sfj_csr_spy.v gold/sfj_csr.v
hierarchy -check -top sfj_csr
proc; flatten; opt_clean
expose -evert sfj_csr/t:sfj_* sfj_csr/t:m068_read_data
setundef -zero -init
rename sfj_csr gold
design -stash gold
read_verilog -sv -I gate gate/stubs.v
read_verilog -sv m068.ram.v
read_verilog -sv -I gate gate/sfj_ram_sp.v gate/sfj_csr_spy_mem.v gate/sfj_csr_spy.v gate/sfj_csr.v
hierarchy -check -top sfj_csr
proc; flatten; opt_clean
expose -evert sfj_csr/t:sfj_* sfj_csr/t:m068_read_data
setundef -zero -init
rename sfj_csr gate
design -stash gate

# Leave the input macro read path unmatched
# The mutant enables the input macros in idle clocks as well, so their read
# ports and the words selected from them differ between the copies outside
# the clocks that use them. Every output of the block stays matched.
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
rename -hide w:u_spy.u_mem.in_ce_* w:*u_in_ram*s_ce w:*u_in_ram*ce_in w:*u_in_ram*rd_out w:*u_in_ram*m_rdata
rename -hide w:u_spy.u_mem.in_rdata w:u_spy.u_mem.in_word w:u_spy.u_mem.old_word w:u_spy.u_mem.new_word
rename -hide w:u_spy.u_mem.in_merged w:u_spy.u_mem.m_mem_rdata w:u_spy.m_mem_rdata w:spy_mem_rdata

# Prove every matched net by induction under the APB protocol
# m068.probe assumes that no setup phase comes while a transfer is open, as
# the bus protocol requires. A word is used two clocks after the clock that
# enables its read in both copies, and that clock follows the setup phase by
# one, so the induction needs more than one clock. It closes at three.
equiv_make gold gate equiv
hierarchy -top equiv
async2sync
equiv_simple -seq 1
equiv_induct -set-assumes -seq 5
equiv_status -assert
