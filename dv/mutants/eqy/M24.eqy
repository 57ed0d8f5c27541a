# The queue count guard of okn_bar_regs against the same unit with its bound moved from 255
# to 254. The guard is an elaboration check that builds no logic, so at the shipped 129
# queues both versions are the same circuit. The mutant would only refuse NUM_QUEUES = 255.

[gold]
read_slang --top okn_bar_regs gold/rtl/common/okn_pkg.sv gold/rtl/units/okn_bar_regs.sv
prep -flatten -top okn_bar_regs
memory_map
opt_clean

[gate]
read_slang --top okn_bar_regs gate/rtl/common/okn_pkg.sv gate/rtl/units/okn_bar_regs.sv
prep -flatten -top okn_bar_regs
memory_map
opt_clean

[strategy sat]
use sat
depth 5
