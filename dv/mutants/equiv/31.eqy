# Row 31: the cast of PhaseTop narrowed by two bits in sw_interp_nco
# file list: rtl/interp/sw_interp.f

# PhaseTop is 24 bits of ones and the sum is taken at the width of top_d, so a 25-bit
# cast loses nothing. Every register matches by name and only the adder cone differs.
[gold]
read_slang -D SYNTHESIS --top sw_interp_nco -f gold.f
prep -top sw_interp_nco

[gate]
read_slang -D SYNTHESIS --top sw_interp_nco -f gate.f
prep -top sw_interp_nco

[strategy sat]
use sat
depth 1
