[tasks]
bmc
cvr

[options]
bmc: mode bmc
bmc: depth 10
cvr: mode cover
cvr: depth 10

[engines]
smtbmc boolector

[script]
read_slang -DFORMAL --top fj_mem_port_fv fj_cpr_pkg.sv fj_fifo.sv fj_mem_port_wr.sv fj_mem_port_rd.sv fj_mem_port.sv fj_mem_port_fv.sv
prep -top fj_mem_port_fv

[files]
../../rtl/common/fj_cpr_pkg.sv
../../rtl/common/fj_fifo.sv
../../rtl/core/fj_mem_port_wr.sv
../../rtl/core/fj_mem_port_rd.sv
../../rtl/core/fj_mem_port.sv
fj_mem_port_fv.sv
