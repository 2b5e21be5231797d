# Row 43: the lower clamp of the baseline removal in sw_asym takes a difference of exactly -512 too
# file list: rtl/asym/sw_asym.f

# A difference of -512 clamps to -512, which it already is, so only the comparison moves
[gold]
read_slang -D SYNTHESIS --top sw_asym -f gold.f
prep -top sw_asym

[gate]
read_slang -D SYNTHESIS --top sw_asym -f gate.f
prep -top sw_asym

[strategy sat]
use sat
depth 2
