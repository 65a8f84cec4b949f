# Mutant M11 equivalence proof

# The settle count is three bits wide and starts at 4, so counting up (4, 5, 6, 7, 0) ends in as
# many cycles as counting down (4, 3, 2, 1, 0). Its register holds other values in the mutant,
# so it is left unmatched and proved with the state logic that reads it.

[gold]
read_slang -D SYNTHESIS --top pb_maint --blackboxed-module pb_fifo gold/rtl/pb_pkg.sv gold/rtl/common/pb_fifo.sv gold/rtl/top/pb_maint.sv
prep -top pb_maint

[gate]
read_slang -D SYNTHESIS --top pb_maint --blackboxed-module pb_fifo gate/rtl/pb_pkg.sv gate/rtl/common/pb_fifo.sv gate/rtl/top/pb_maint.sv
prep -top pb_maint

[match pb_maint]
gold-nomatch settle_*
gate-nomatch settle_*

# Prove most partitions combinationally, and the settle logic by property-directed reachability
[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 10
engine abc pdr
