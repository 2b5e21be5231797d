# Row 14: dp_reset_prev_q resets to 1 in sw_regs
# file list: rtl/regs/sw_regs.f

# One clock of reset is simulated and written back as initial values, so both sides
# start where rst_ni leaves them.
[gold]
read_slang -D SYNTHESIS --top sw_regs -f gold.f
prep -top sw_regs
sim -clock clk_i -resetn rst_ni -rstlen 1 -n 1 -w sw_regs

[gate]
read_slang -D SYNTHESIS --top sw_regs -f gate.f
prep -top sw_regs
sim -clock clk_i -resetn rst_ni -rstlen 1 -n 1 -w sw_regs

# The mutated register and first_clock_q, which masks it, stay inside one partition
[match sw_regs]
gold-nomatch dp_reset_prev_q
gate-nomatch dp_reset_prev_q
gold-nomatch first_clock_q
gate-nomatch first_clock_q

# Induction depth 4, unbounded. The mode-table write partition is too large for sat
# (minutes and gigabytes), so it goes to abc pdr, which proves it in about 20 s.
[strategy sat]
use sat
depth 4
noapply sw_regs.entry_d

[strategy pdr]
use sby
depth 4
engine abc pdr
