[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 16
cover: mode cover
cover: depth 18
timeout 1800

[engines]
bmc: abc bmc3
cover: smtbmc bitwuzla

[script]
read_slang -D FORMAL --top okn_formal_cq_room okn_pkg.sv okn_fifo.sv okn_ram_1r1w.sv okn_arb_pick.sv okn_queue_state_ram.sv okn_queue_doorbell.sv okn_queue_state.sv okn_queue_arb_count.sv okn_queue_arb.sv okn_formal_cq_room.sv
prep -top okn_formal_cq_room
memory_map

[files]
../../../rtl/common/okn_pkg.sv
../../../rtl/common/okn_fifo.sv
../../../rtl/common/okn_ram_1r1w.sv
../../../rtl/units/okn_arb_pick.sv
../../../rtl/units/okn_queue_state_ram.sv
../../../rtl/units/okn_queue_doorbell.sv
../../../rtl/units/okn_queue_state.sv
../../../rtl/units/okn_queue_arb_count.sv
../../../rtl/units/okn_queue_arb.sv
okn_formal_cq_room.sv
