# Global merge proofs at small sizes
[tasks]
lanes_bmc lanes bmc
group_bmc group bmc
lanes_cover lanes cover
group_cover group cover

[options]
bmc: mode bmc
cover: mode cover
lanes: depth 24
group: depth 20

[engines]
smtbmc yices

[script]
lanes: read_slang --top fv_gl_merge -G N=3 -G S=3 -G K=4 -G LANES=1 -G ET_W=3 -G DEPTH=4 -G GAP=2 ery_gl_rank.sv fv_gl_merge.sv
group: read_slang --top fv_gl_merge -G N=3 -G S=3 -G K=4 -G LANES=3 -G ET_W=3 -G DEPTH=4 -G GAP=2 ery_gl_rank.sv fv_gl_merge.sv
prep -top fv_gl_merge

[files]
rtl/ery_gl_rank.sv
dv/formal/gl_merge/fv_gl_merge.sv
