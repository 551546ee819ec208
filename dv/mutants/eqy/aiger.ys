proc
flatten

# Instances left after flatten are modules read with -lib, the same on both
# sides. Each is cut into ports: its inputs become outputs that dsec compares,
# and its outputs become inputs shared by both sides.
expose -evert t:ooe_*
opt_clean

# AIG with every flop at zero; undefined constants are zero on both sides
memory -nomap
memory_map
techmap
opt -fast
dffunmap
setundef -undriven -zero
setundef -zero
setundef -init -zero
aigmap
