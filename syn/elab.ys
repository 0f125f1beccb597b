# Elaboration check of the synthesis build
read_slang --compat=vcs --ignore-assertions --keep-hierarchy -f rtl/tic_rtl.f --top tic_top
hierarchy -check -top tic_top
proc
select -assert-any t:*

# slang drives an unassigned variable or bit with x through a buffer, which
# check cannot see, so we turn those drivers into $anyseq cells and look for them
setundef -anyseq t:$buf
select -assert-none t:$anyseq %co3 w:* %i w:$* %d
select -assert-none t:$anyseq

# Latches other than the enable latch of each clock gate, and asynchronous flops
select -assert-none t:$dlatch tic_clock_gate*/w:enable_latched %ci1:+$dlatch[Q] %d
select -assert-none t:$adlatch t:$dlatchsr t:$sr t:$adff t:$adffe t:$aldff t:$aldffe t:$dffsr t:$dffsre

# Logic loops, undriven and multiply driven nets across the hierarchy
flatten
scc -select
select -assert-none %
select -clear
check -assert
