# Prescale counters of the condition unit at a 4-bit factor
# The unit's pass vector is cut free, so the proof holds for any sequence of passes, enables and
# restarts. run.sh proves each condition on its own with PDR, which needs no depth bound, and
# searches the cover goals to a depth of 40 cycles.
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --top fv_gl_prescale -G CHECKED=0 ery_pkg.sv ery_gl_pkg.sv ery_gl_regs_pkg.sv ery_gl_menu_if.sv ery_gl_list_if.sv ery_gl_sum_if.sv ery_gl_trig_if.sv ery_gl_cos_rom.sv ery_gl_mass.sv ery_gl_decide.sv fv_gl_prescale.sv
cutpoint w:dut.pass_now
prep -top fv_gl_prescale

[files]
rtl/ery_pkg.sv
rtl/ery_gl_pkg.sv
rtl/ery_gl_regs_pkg.sv
rtl/ery_gl_menu_if.sv
rtl/ery_gl_list_if.sv
rtl/ery_gl_sum_if.sv
rtl/ery_gl_trig_if.sv
rtl/ery_gl_cos_rom.sv
rtl/ery_gl_mass.sv
rtl/ery_gl_decide.sv
dv/formal/gl_prescale/fv_gl_prescale.sv
