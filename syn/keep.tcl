# Modules that synthesis keeps whole, run on the elaborated design

# Arithmetic bit cells and rows, which the speed-oriented mapper would
# otherwise rebuild into carry lookahead
setattr -mod -set keep_hierarchy 1 tic_full_adder* tic_majority* tic_csa* tic_booth_row*

# With TIC_KEEP_UNITS=1 the units are kept too, so cells can be counted by unit
if { [info exists ::env(TIC_KEEP_UNITS)] && $::env(TIC_KEEP_UNITS) == 1 } {
  foreach unit {input lane skew_diff skew_mac coef_bank regs seq qualifier capture lane_sums
    stats loop monitor} {
    setattr -mod -set keep_hierarchy 1 "tic_$unit\$*"
  }
}
