# Timing report of tools/synth.tcl to a plain table
#
# Writes worst_slack, tns, one path row per failing endpoint
# (endpoint, startpoint, slack) and end. Exits 1 if a section is missing.

/^== / {
    section = substr($0, 4)
    seen[section] = 1
    next
}
section == "worst slack" && /^worst slack/ {
    print "worst_slack\t" $3
}
section == "total negative slack" && /^tns/ {
    print "tns\t" $2
}
section == "failing endpoints" && /^Endpoint / {
    line = $0
    sub(/^Endpoint /, "", line)
    split(line, part, /, slack |, from /)
    print "path\t" part[1] "\t" part[3] "\t" part[2]
}
END {
    missing = 0
    n = split("worst slack|total negative slack|failing endpoints|worst path|end", need, "|")
    for (i = 1; i <= n; i++) {
        if (!(need[i] in seen)) {
            print "timing report has no section '" need[i] "'" > "/dev/stderr"
            missing = 1
        }
    }
    if (!missing) {
        print "end"
    }
    exit missing
}
