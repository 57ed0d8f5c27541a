# The slot free register of okn_dm_to_host against the same unit with its hold condition
# widened. okn_data_mover ties the free ready of the Read path high, and with ready high both
# versions load the register in every cycle where it could change, so the data mover as a
# whole is unchanged.

[gold]
read_slang -G NUM_CMD_TAGS=16 -G NUM_DATA_READ_TAGS=8 -G NUM_GROUPS=4 --top okn_data_mover gold/rtl/common/okn_pkg.sv gold/rtl/common/okn_ram_1r1w.sv gold/rtl/common/okn_fifo.sv gold/rtl/common/okn_fifo_head.sv gold/rtl/units/okn_dm_write_sched.sv gold/rtl/units/okn_dm_land.sv gold/rtl/units/okn_dm_write_post.sv gold/rtl/units/okn_dm_to_dev.sv gold/rtl/units/okn_dm_to_host.sv gold/rtl/units/okn_data_mover.sv
prep -flatten -top okn_data_mover
memory_map
opt_clean

[gate]
read_slang -G NUM_CMD_TAGS=16 -G NUM_DATA_READ_TAGS=8 -G NUM_GROUPS=4 --top okn_data_mover gate/rtl/common/okn_pkg.sv gate/rtl/common/okn_ram_1r1w.sv gate/rtl/common/okn_fifo.sv gate/rtl/common/okn_fifo_head.sv gate/rtl/units/okn_dm_write_sched.sv gate/rtl/units/okn_dm_land.sv gate/rtl/units/okn_dm_write_post.sv gate/rtl/units/okn_dm_to_dev.sv gate/rtl/units/okn_dm_to_host.sv gate/rtl/units/okn_data_mover.sv
prep -flatten -top okn_data_mover
memory_map
opt_clean

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 5
engine smtbmc yices
