[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 17
cover: mode cover
cover: depth 18
timeout 1800

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top okn_formal_cpl_order okn_pkg.sv okn_fifo.sv okn_fifo_ram.sv okn_ram_1r1w.sv okn_cpl_cq.sv okn_cpl.sv okn_axi_wr_mux.sv okn_formal_cpl_order.sv
prep -top okn_formal_cpl_order

[files]
../../../rtl/common/okn_pkg.sv
../../../rtl/common/okn_fifo.sv
../../../rtl/common/okn_fifo_ram.sv
../../../rtl/common/okn_ram_1r1w.sv
../../../rtl/units/okn_cpl_cq.sv
../../../rtl/units/okn_cpl.sv
../../../rtl/units/okn_axi_wr_mux.sv
okn_formal_cpl_order.sv
