# M115: reset value of the registers' copy of the phase lock, at the ports of the registers and
# the crossing timer that drives the lock

# Registers without a reset start at zero in both designs, so they start equal.
[gold]
read_slang --top ery_pre_regs_timer_ports --unroll-limit 1000000 rtl/ery_pkg.sv rtl/ery_pre_pkg.sv rtl/ery_pre_regs_pkg.sv rtl/ery_pre_ctrl_if.sv rtl/ery_pre_set_if.sv rtl/ery_pre_count_if.sv rtl/ery_pre_spy_if.sv rtl/ery_apb_req_if.sv rtl/ery_link_timer.sv rtl/ery_ro_counter.sv rtl/ery_apb_port.sv rtl/ery_pre_regs.sv dv/mutants/proofs/ery_pre_regs_timer_ports.sv
prep -flatten -top ery_pre_regs_timer_ports
memory_map
opt_clean
setundef -init -zero

[gate]
read_slang --top ery_pre_regs_timer_ports --unroll-limit 1000000 rtl/ery_pkg.sv rtl/ery_pre_pkg.sv rtl/ery_pre_regs_pkg.sv rtl/ery_pre_ctrl_if.sv rtl/ery_pre_set_if.sv rtl/ery_pre_count_if.sv rtl/ery_pre_spy_if.sv rtl/ery_apb_req_if.sv rtl/ery_link_timer.sv rtl/ery_ro_counter.sv rtl/ery_apb_port.sv build/mutants/M115/rtl/ery_pre_regs.sv dv/mutants/proofs/ery_pre_regs_timer_ports.sv
prep -flatten -top ery_pre_regs_timer_ports
memory_map
opt_clean
setundef -init -zero

# Leave out the copy of the lock, the lock itself, the status word that carries it and the timer
# behind it, so that the delay of the lock falls into one partition with the timer's reset
[match ery_pre_regs_timer_ports]
gold-nomatch /u_regs\.(phase_locked_q|locked_delay|status)$/
gold-nomatch /u_timer\.\w+/
gold-nomatch /ctrl\.phase_locked/

# Prove each matched net in one partition
[collect *]
join /.*/

# Stop a partition after 300 s, so an undecided one fails the proof
[strategy pdr]
use sby
engine abc pdr
xprop off
timeout 300
