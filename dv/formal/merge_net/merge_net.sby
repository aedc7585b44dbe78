[tasks]
list4
list3
list6
schedule

[options]
~schedule: mode prove
schedule: mode cover
list4: depth 8
list3: depth 8
list6: depth 10
schedule: depth 18

[engines]
list4: smtbmc yices
list3: smtbmc yices
list6: smtbmc bitwuzla
schedule: smtbmc yices

[script]
list4: read_slang --top merge_net_fv -G LIST=4 -G ET_BITS=2 sfj_merge_net_below.v sfj_merge_net_level.v sfj_merge_net_merge.v sfj_merge_net.v merge_net_fv.sv
list3: read_slang --top merge_net_fv -G LIST=3 -G ET_BITS=2 sfj_merge_net_below.v sfj_merge_net_level.v sfj_merge_net_merge.v sfj_merge_net.v merge_net_fv.sv
list6: read_slang --top merge_net_fv -G LIST=6 -G ET_BITS=2 sfj_merge_net_below.v sfj_merge_net_level.v sfj_merge_net_merge.v sfj_merge_net.v merge_net_fv.sv
schedule: read_slang --top merge_net_fv -G LIST=6 -G ET_BITS=2 sfj_merge_net_below.v sfj_merge_net_level.v sfj_merge_net_merge.v sfj_merge_net.v merge_net_fv.sv
prep -top merge_net_fv

[files]
rtl/merge/sfj_merge_net_below.v
rtl/merge/sfj_merge_net_level.v
rtl/merge/sfj_merge_net_merge.v
rtl/merge/sfj_merge_net.v
dv/formal/merge_net/merge_net_fv.sv
