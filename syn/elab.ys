# Elaboration checks of the pin-fed build
read_slang -D SYNTHESIS --keep-hierarchy -f rtl/ctm_top_pin.f --top ctm_top_pin
hierarchy -check -top ctm_top_pin
proc
opt_clean

# Allow only the clock gate's latch
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr %u %u A:src=*ctm_clock_gate.sv* %d

# Fail on combinational loops, undriven and multiply driven nets
check -assert

# Elaboration checks of the memory-fed build. Its network core is the one elaborated above at
# full size, so two hops per branch keep the run short while every unit of the host is read.
design -reset
read_slang -D SYNTHESIS --keep-hierarchy -f rtl/ctm_top_mem.f --top ctm_top_mem -G NUM_BRANCHES=8 -G HOPS=2
hierarchy -check -top ctm_top_mem
proc
opt_clean
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr %u %u A:src=*ctm_clock_gate.sv* %d
check -assert

# Elaboration checks of the core wrapper with plain cells, which has no latch at all
design -reset
read_slang -D SYNTHESIS --keep-hierarchy -f rtl/ctm_wrapper.f --top ctm_wrapper
hierarchy -check -top ctm_wrapper
proc
opt_clean
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr
check -assert

# Elaboration checks of the core wrapper with a clock pin, whose only latch is in its clock gate
design -reset
read_slang -D SYNTHESIS --keep-hierarchy -f rtl/ctm_wrapper.f --top ctm_wrapper -G CLOCK_CELL2=1
hierarchy -check -top ctm_wrapper
proc
opt_clean
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr %u %u A:src=*ctm_clock_gate.sv* %d
check -assert
