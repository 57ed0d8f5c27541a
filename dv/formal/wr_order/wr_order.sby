[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 11
cover: mode cover
cover: depth 12
timeout 1800

[engines]
smtbmc bitwuzla

[script]
read_slang -G ID_DEPTH=16 -D FORMAL --top okn_formal_wr_order okn_pkg.sv okn_fifo.sv okn_ram_1r1w.sv okn_axi_wr_mux.sv okn_formal_wr_order.sv
prep -top okn_formal_wr_order

[files]
../../../rtl/common/okn_pkg.sv
../../../rtl/common/okn_fifo.sv
../../../rtl/common/okn_ram_1r1w.sv
../../../rtl/units/okn_axi_wr_mux.sv
okn_formal_wr_order.sv
