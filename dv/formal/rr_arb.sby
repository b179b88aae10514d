[tasks]
n4 prove
n3 prove
n4c cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
n4:  read_slang -DFORMAL -G N=4 --top fj_rr_arb_fv fj_rr_arb.sv fj_rr_arb_fv.sv
n4c: read_slang -DFORMAL -G N=4 --top fj_rr_arb_fv fj_rr_arb.sv fj_rr_arb_fv.sv
n3:  read_slang -DFORMAL -G N=3 --top fj_rr_arb_fv fj_rr_arb.sv fj_rr_arb_fv.sv
prep -top fj_rr_arb_fv

[files]
../../rtl/common/fj_rr_arb.sv
fj_rr_arb_fv.sv
