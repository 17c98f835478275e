# Peak finder of the preprocessor lane at the lane's filter width
# The harness feeds any sequence of filter outputs, with gaps, to the lane's peak compare. The
# bounded proof covers 24 cycles from reset, and the cover goals are searched to 16.
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 24
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
read_slang --top fv_pre_peak ery_pkg.sv ery_pre_pkg.sv ery_pre_peak.sv fv_pre_peak.sv
prep -top fv_pre_peak

[files]
rtl/ery_pkg.sv
rtl/ery_pre_pkg.sv
rtl/ery_pre_peak.sv
dv/formal/pre_peak/fv_pre_peak.sv
