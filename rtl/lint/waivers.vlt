`verilator_config

// The register map package serves software and the testbench as well, so some addresses are unused in RTL
lint_off -rule UNUSEDPARAM -file "*rtl/ery_regs_pkg.sv"

// The shared package defines constants for every unit and the testbench, and each build uses only some of them
lint_off -rule UNUSEDPARAM -file "*rtl/ery_pkg.sv"

// A stream carries fields that not every consumer reads (sideband parts, sort keys, crossing ID)
lint_off -rule UNUSEDSIGNAL -file "*rtl/ery_*_if.sv"

// The global stage's packages also serve the testbench, the model's tests and software
lint_off -rule UNUSEDPARAM -file "*rtl/ery_gl_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/ery_gl_regs_pkg.sv"
