[tasks]
prf prove
cvr cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 10

[engines]
smtbmc yices

[script]
read_slang -DFORMAL --top fj_skid_fv fj_skid.sv fj_skid_fv.sv
prep -top fj_skid_fv

[files]
../../rtl/common/fj_skid.sv
fj_skid_fv.sv
