# Structural checks on the design that read_slang has loaded.
# The RAM wrappers stay as memory cells because no memory pass runs, so nothing is bit-blasted.

hierarchy -check
proc
flatten

# Cells that drive nothing go first. They include the latches and extra drivers that loop
# indices leave behind, which never reach logic.
opt_clean

# Fails on latches, logic loops, used wires without a driver, conflicting drivers and initial values
check -assert -nolatches -noinit
stat
