# Synthesis script for gatesyn
#
# Called by tools/tools.mk as
#   gatesyn tools/synth.tcl TOP FILELIST SDC OUTDIR THREADS LIB...
# The first Liberty file sets the time unit, so macro libraries come last.

lassign $argv top filelist sdc outdir threads
set libs [lrange $argv 5 end]

# Read one file list, nested lists included
proc read_filelist {path} {
    set handle [open $path r]
    set text [read $handle]
    close $handle
    foreach line [split $text "\n"] {
        regsub {//.*$} $line {} line
        regsub {#.*$} $line {} line
        foreach word $line {
            if {[string match +incdir+* $word]} {
                foreach dir [split [string range $word 8 end] +] {
                    if {$dir ne ""} {
                        read_rtl -include $dir
                    }
                }
            } elseif {[string match +define+* $word]} {
                foreach define [split [string range $word 8 end] +] {
                    if {$define ne ""} {
                        read_rtl -define $define
                    }
                }
            } elseif {$word eq "-f" || $word eq "-F"} {
                set nested 1
            } elseif {[info exists nested]} {
                unset nested
                read_filelist $word
            } else {
                read_rtl $word
            }
        }
    }
}

# Set up
file mkdir $outdir
set_thread_count $threads
foreach lib $libs {
    read_liberty $lib
}
set_flatten_separator /
set_design_rules -same_polarity

# Read the design and constraints
read_rtl -top $top
read_filelist $filelist
link_design $top
read_sdc $sdc

# Build
# Build for speed, because the default goal trades spare time for area and
# rebuilt the parallel-prefix adders of the whole instance as ripple chains
synthesize -goal speed -stages $outdir/stages

# Write results
# The reports go to standard output, which the make rule keeps as the report
write_netlist $outdir/$top.v
foreach {section command} {
    "worst slack" {report_worst_slack -max -digits 1}
    "total negative slack" {report_tns -max -digits 1}
    "failing endpoints" {report_checks -path_count 100000 -slack_max 0 -format end -digits 1}
    "worst path" {report_checks -digits 1}
    "estimate" {report_estimate -path_count 4}
    "cell usage" {report_cell_usage}
} {
    puts "== $section"
    eval $command
}
puts "== end"
