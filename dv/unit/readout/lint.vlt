`verilator_config

// The packages serve every unit, and this build uses only some of their constants
lint_off -rule UNUSEDPARAM -file "*rtl/ery_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/ery_regs_pkg.sv"

// Interface members read only by other units
lint_off -rule UNUSEDSIGNAL -file "*rtl/ery_ctrl_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ery_raw_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ery_olr_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ery_lrjet_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ery_sorted_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ery_sums_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ery_score_if.sv"

// The sums interface names its member after itself
lint_off -rule VARHIDDEN -file "*rtl/ery_sums_if.sv"
