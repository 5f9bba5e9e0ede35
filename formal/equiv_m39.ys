# =============================================================================
# equiv_m39.ys: mutant M39 of the core time logic against the design
# =============================================================================

# Design
read_slang -D SYNTHESIS -I @ROOT@/rtl/common @ROOT@/rtl/common/sl_pkg.sv @ROOT@/rtl/time/sl_time_pkg.sv @ROOT@/rtl/time/sl_time_rate.sv @ROOT@/rtl/time/sl_time_core.sv --top sl_time_core
prep -flatten -top sl_time_core
async2sync
rename sl_time_core gold
design -stash gold

# Mutant
read_slang -D SYNTHESIS -I @ROOT@/rtl/common @ROOT@/rtl/common/sl_pkg.sv @ROOT@/rtl/time/sl_time_pkg.sv @ROOT@/rtl/time/sl_time_rate.sv @GATE@ --top sl_time_core
prep -flatten -top sl_time_core
async2sync
rename sl_time_core gate
design -stash gate

# Equivalence of every output and register
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_induct
equiv_status -assert
