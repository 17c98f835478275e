rtl/ery_pkg.sv
rtl/ery_cand_if.sv
rtl/ery_sorted_if.sv
rtl/ery_sort_rank.sv
rtl/ery_sort_merge.sv
rtl/ery_sort_core.sv
rtl/ery_sort.sv
syn/top/ery_sort_tau.sv
