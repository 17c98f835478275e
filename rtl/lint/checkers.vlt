`verilator_config

// Checkers compare a unit's output with its input a fixed pipeline depth earlier on purpose
lint_off -rule TICKCOUNT -file "*rtl/chk/*"

// Checkers take whole interfaces and menus and read only the fields they check
lint_off -rule UNUSEDSIGNAL -file "*rtl/chk/*"

// Reference sums inside a checker accumulate in blocking variables within a clocked process
lint_off -rule BLKSEQ -file "*rtl/chk/ery_sums_chk.sv"
lint_off -rule BLKSEQ -file "*rtl/chk/ery_gl_sums_chk.sv"
