# The ninth-urgent-queue flag of okn_queue_state against the same unit with its queue test
# inverted. The flag feeds only a bound checker, so okn_queue_arb is unchanged at every port.

[gold]
read_slang -G NUM_QUEUES=10 -G NUM_CMD_TAGS=128 -G NUM_GROUPS=4 --top okn_queue_arb gold/rtl/common/okn_pkg.sv gold/rtl/common/okn_fifo.sv gold/rtl/units/okn_arb_pick.sv gold/rtl/common/okn_ram_1r1w.sv gold/rtl/units/okn_queue_state_ram.sv gold/rtl/units/okn_queue_doorbell.sv gold/rtl/units/okn_queue_state.sv gold/rtl/units/okn_queue_arb_count.sv gold/rtl/units/okn_queue_arb.sv
prep -flatten -top okn_queue_arb
memory_map
opt_clean

[gate]
read_slang -G NUM_QUEUES=10 -G NUM_CMD_TAGS=128 -G NUM_GROUPS=4 --top okn_queue_arb gate/rtl/common/okn_pkg.sv gate/rtl/common/okn_fifo.sv gate/rtl/units/okn_arb_pick.sv gate/rtl/common/okn_ram_1r1w.sv gate/rtl/units/okn_queue_state_ram.sv gate/rtl/units/okn_queue_doorbell.sv gate/rtl/units/okn_queue_state.sv gate/rtl/units/okn_queue_arb_count.sv gate/rtl/units/okn_queue_arb.sv
prep -flatten -top okn_queue_arb
memory_map
opt_clean

[strategy sat]
use sat
depth 5
