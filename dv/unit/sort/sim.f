rtl/ery_pkg.sv
rtl/ery_cand_if.sv
rtl/ery_sorted_if.sv
rtl/ery_sort_rank.sv
rtl/ery_sort_merge.sv
rtl/ery_sort_core.sv
rtl/ery_sort.sv
rtl/chk/ery_sort_chk.sv
dv/tb/tb_watchdog.sv
dv/unit/sort/tb_sort.sv
dv/unit/sort/tb_sort_jet.sv
dv/unit/sort/tb_sort_eg.sv
