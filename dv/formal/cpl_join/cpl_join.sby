[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 16
cover: mode cover
cover: depth 17
timeout 1800

[engines]
bmc: abc bmc3
cover: smtbmc bitwuzla

[script]
read_slang -D FORMAL --top okn_formal_cpl_join okn_pkg.sv okn_fifo.sv okn_fifo_ram.sv okn_ram_1r1w.sv okn_cpl_cq.sv okn_cpl.sv okn_formal_cpl_join.sv
prep -top okn_formal_cpl_join
bmc: memory_map

[files]
../../../rtl/common/okn_pkg.sv
../../../rtl/common/okn_fifo.sv
../../../rtl/common/okn_fifo_ram.sv
../../../rtl/common/okn_ram_1r1w.sv
../../../rtl/units/okn_cpl_cq.sv
../../../rtl/units/okn_cpl.sv
okn_formal_cpl_join.sv
