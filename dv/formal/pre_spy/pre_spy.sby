# Spy RAM port: one side per cycle, no read lost
[tasks]
port_prove prove
port_cover cover

[options]
prove: mode prove
prove: depth 16
cover: mode cover
cover: depth 200

[engines]
smtbmc bitwuzla

[script]
read_slang --top fv_pre_spy ery_pkg.sv ery_pre_pkg.sv ery_pre_beat_if.sv ery_pre_spy_if.sv narrow_ram.sv ery_ram_1p.sv ery_pre_spy.sv fv_pre_spy.sv
hierarchy -top fv_pre_spy
flatten
prep -top fv_pre_spy
opt -full
opt_clean

[files]
rtl/ery_pkg.sv
rtl/ery_pre_pkg.sv
rtl/ery_pre_beat_if.sv
rtl/ery_pre_spy_if.sv
rtl/ery_ram_1p.sv
rtl/ery_pre_spy.sv
dv/formal/pre_spy/narrow_ram.sv
dv/formal/pre_spy/fv_pre_spy.sv
