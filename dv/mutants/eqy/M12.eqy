# The half-SQE RAM of okn_sqe_fetch against the same unit with its read enable widened.
# Its read register is only looked at in the cycle after a read of a second beat, which both
# versions make alike. The read enable, the register, its output and pair_valid_s1 are left
# unmatched, so the proof runs through them by induction. The proof starts from the reset
# value of pair_valid_s1, because the read register has no reset in either version.

[gold]
read_slang -G NUM_QUEUES=3 -G NUM_CMD_TAGS=16 -G NUM_FETCH_TAGS=4 --top okn_sqe_fetch gold/rtl/common/okn_pkg.sv gold/rtl/common/okn_ram_1r1w.sv gold/rtl/common/okn_fifo.sv gold/rtl/units/okn_fetch_queue_list.sv gold/rtl/units/okn_cmd_tag_free_list.sv gold/rtl/units/okn_sqe_fetch.sv
prep -flatten -top okn_sqe_fetch
memory_map
opt_clean
setattr -set init 1'b0 w:pair_valid_s1

[gate]
read_slang -G NUM_QUEUES=3 -G NUM_CMD_TAGS=16 -G NUM_FETCH_TAGS=4 --top okn_sqe_fetch gate/rtl/common/okn_pkg.sv gate/rtl/common/okn_ram_1r1w.sv gate/rtl/common/okn_fifo.sv gate/rtl/units/okn_fetch_queue_list.sv gate/rtl/units/okn_cmd_tag_free_list.sv gate/rtl/units/okn_sqe_fetch.sv
prep -flatten -top okn_sqe_fetch
memory_map
opt_clean
setattr -set init 1'b0 w:pair_valid_s1

[match okn_sqe_fetch]
gold-nomatch u_half_ram.g_flops.rd_data_q
gate-nomatch u_half_ram.g_flops.rd_data_q
gold-nomatch u_half_ram.rd_data
gate-nomatch u_half_ram.rd_data
gold-nomatch u_half_ram.rd_en
gate-nomatch u_half_ram.rd_en
gold-nomatch half_rd_data
gate-nomatch half_rd_data
gold-nomatch pair_valid_s1
gate-nomatch pair_valid_s1

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 5
engine smtbmc yices
