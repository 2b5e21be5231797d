# Row 32: pend_valid_q resets to 1 in sw_framer_ctrl
# file list: rtl/framer/sw_framer.f

# After reset the mutant holds a pending match of kind none at index 0. It resolves on
# the first word and does nothing, so only pend_valid_q differs until then. One clock
# of reset is simulated and written back as initial values, so both sides start where
# rst_ni leaves them.
[gold]
read_slang -D SYNTHESIS --top sw_framer -f gold.f
prep -top sw_framer
sim -clock clk_i -resetn rst_ni -rstlen 1 -n 1 -w sw_framer

[gate]
read_slang -D SYNTHESIS --top sw_framer -f gate.f
prep -top sw_framer
sim -clock clk_i -resetn rst_ni -rstlen 1 -n 1 -w sw_framer

# The mutated register stays inside one partition with the logic it feeds
[match sw_framer]
gold-nomatch u_ctrl.pend_valid_q
gate-nomatch u_ctrl.pend_valid_q

[strategy sat]
use sat
depth 4

[strategy pdr]
use sby
depth 4
engine abc pdr
