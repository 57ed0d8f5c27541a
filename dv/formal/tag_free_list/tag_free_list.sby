[tasks]
prove
bmc

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 16
timeout 1800

[engines]
prove: abc pdr
bmc: abc bmc3

[script]
prove: read_slang -G NUM_CMD_TAGS=4 -D FORMAL --top okn_formal_tag_free_list okn_pkg.sv okn_fifo.sv okn_ram_1r1w.sv okn_cmd_tag_free_list.sv okn_formal_tag_free_list.sv
bmc: read_slang -D FORMAL --top okn_formal_tag_free_list okn_pkg.sv okn_fifo.sv okn_ram_1r1w.sv okn_cmd_tag_free_list.sv okn_formal_tag_free_list.sv
prep -top okn_formal_tag_free_list
memory_map

[files]
../../../rtl/common/okn_pkg.sv
../../../rtl/common/okn_fifo.sv
../../../rtl/common/okn_ram_1r1w.sv
../../../rtl/units/okn_cmd_tag_free_list.sv
okn_formal_tag_free_list.sv
