`verilator_config
// Coverage counters left out of the build

// The index functions of the local maxima take only generate constants. With
// counters in their bodies the simulator calls them in every evaluation
// instead of folding them, which made a run about twice as slow.
coverage_off -file "rtl/lmax/sfj_lmax_size.v" -lines 65-164

// The pair functions of the cluster maxima (is_core to pair_index) are used
// the same way, in the index expressions of continuous assignments, and
// pair_index loops over every pair of the span, so they are left out for
// the same reason.
coverage_off -file "rtl/clu/sfj_clu_max.v" -lines 66-130

// The bound checkers, the macro models and the testbench are not measured
// coverage_off removes only the line, branch and toggle counters. The cover
// properties of the checkers in rtl/chk/sfj_cov.f are still counted by
// --coverage-user, as seen in Verilator 5.052, and make coverage fails if
// any of them is missing from the data.
coverage_off -file "rtl/chk/*"
coverage_off -file "dv/*"
