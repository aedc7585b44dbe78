`verilator_config
// Lint waivers for Verilator -Wall. Each waiver has a reason on the line above it.

// Token buses carry every field along the pipeline, and these units read only the fields they need
lint_off -rule UNUSEDSIGNAL -file "*rtl/csr/sfj_csr_spy.v" -match "*'s_tok'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pu/sfj_pu.v" -match "*'pile_tok_reg'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/tx/sfj_tx.v" -match "*'s_cal_tok'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mht/sfj_mht.v" -match "*'*_tok_reg'*"

// The crossing number of the missing HT reaches tx for its bound checker, which matches it with the frame
lint_off -rule UNUSEDSIGNAL -file "*rtl/tx/sfj_tx.v" -match "*'s_mht_xnum'*"

// The windows of the smaller sizes never reach the outer columns of their selected rows
lint_off -rule UNUSEDSIGNAL -file "*rtl/win/sfj_win.v" -match "Bits of signal are not used: 's_*_*'*"

// Address bits 1:0 select a byte within the word and are ignored, and PPROT is ignored
lint_off -rule UNUSEDSIGNAL -file "*rtl/csr/sfj_csr.v" -match "*s_apb_paddr*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/csr/sfj_csr.v" -match "*s_apb_pprot*"

// The density is the floor of the product, so its twelve lowest bits are dropped
lint_off -rule UNUSEDSIGNAL -file "*rtl/pu/sfj_pu_row.v" -match "*'product'*"

// The merge comparisons read only the valid bit and the calibrated ET of each jet
lint_off -rule UNUSEDSIGNAL -file "*rtl/sort/sfj_sort_merge.v" -match "*function variable*'jet'*"

// The sums read only the valid bit and the calibrated ET of each jet
lint_off -rule UNUSEDSIGNAL -file "*rtl/tx/sfj_tx_sums.v" -match "*'jet'*"

// The missing HT reads only the valid and saturated bits, the column and the calibrated ET of each jet
lint_off -rule UNUSEDSIGNAL -file "*rtl/mht/sfj_mht.v" -match "*'jet'*"

// The column sums take the low bits of the prefix adder of the vector sums
lint_off -rule UNUSEDSIGNAL -file "*rtl/mht/sfj_mht.v" -match "*'total'*"
