# Row 55: the upper saturation of the baseline accumulator in sw_asym_baseline also takes a sum of exactly ACC_MAX
# file list: rtl/asym/sw_asym.f

# A sum of exactly ACC_MAX saturates to ACC_MAX, which it already is, so only the comparison moves
[gold]
read_slang -D SYNTHESIS --top sw_asym -f gold.f
prep -top sw_asym

[gate]
read_slang -D SYNTHESIS --top sw_asym -f gate.f
prep -top sw_asym

[strategy sat]
use sat
depth 2
