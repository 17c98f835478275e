# Readout path proofs at small sizes: a latency buffer of 8 crossings of 2 lines, 2 events
[tasks]
bmc
steady
cover
steady_cover
accept

[options]
bmc: mode bmc
bmc: depth 24
steady: mode bmc
steady: depth 52
cover: mode cover
cover: depth 24
steady_cover: mode cover
steady_cover: depth 52
accept: mode bmc
accept: depth 12

[engines]
bmc: abc bmc3
steady: abc bmc3
accept: abc bmc3
cover: smtbmc yices
steady_cover: smtbmc yices

[script]
bmc: read_slang -DFORMAL ery_pkg.sv narrow_ram.sv ery_ram_1p.sv ery_ro_latbuf.sv ery_ram_1r1w.sv ery_ro_derand.sv readout_formal.sv --top readout_formal
cover: read_slang -DFORMAL ery_pkg.sv narrow_ram.sv ery_ram_1p.sv ery_ro_latbuf.sv ery_ram_1r1w.sv ery_ro_derand.sv readout_formal.sv --top readout_formal
steady: read_slang -DFORMAL -DSTEADY ery_pkg.sv narrow_ram.sv ery_ram_1p.sv ery_ro_latbuf.sv ery_ram_1r1w.sv ery_ro_derand.sv readout_formal.sv --top readout_formal
steady_cover: read_slang -DFORMAL -DSTEADY ery_pkg.sv narrow_ram.sv ery_ram_1p.sv ery_ro_latbuf.sv ery_ram_1r1w.sv ery_ro_derand.sv readout_formal.sv --top readout_formal
accept: read_slang -DFORMAL -DACCEPT_RULE ery_pkg.sv narrow_ram.sv ery_ram_1p.sv ery_ro_latbuf.sv ery_ram_1r1w.sv ery_ro_derand.sv readout_formal.sv --top readout_formal
prep -top readout_formal

[files]
rtl/ery_pkg.sv
rtl/ery_ram_1p.sv
rtl/ery_ro_latbuf.sv
rtl/ery_ram_1r1w.sv
rtl/ery_ro_derand.sv
dv/formal/readout/narrow_ram.sv
dv/formal/readout/readout_formal.sv
