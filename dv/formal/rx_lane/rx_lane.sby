[tasks]
bmc

[options]
mode bmc
depth 40

[engines]
smtbmc yices

[script]
read_slang --top rx_lane_fv -I . sfj_ttc.v sfj_rx_crc.v sfj_rx_lane.v sfj_rx.v rx_lane_fv.sv
prep -top rx_lane_fv

[files]
rtl/sfj_defs.vh
rtl/ttc/sfj_ttc.v
rtl/rx/sfj_rx_crc.v
rtl/rx/sfj_rx_lane.v
rtl/rx/sfj_rx.v
dv/formal/rx_lane/rx_lane_fv.sv
