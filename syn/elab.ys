# Elaboration checks of the pin-fed build
read_slang -D SYNTHESIS --keep-hierarchy -f rtl/ctm_top_pin.f --top ctm_top_pin
hierarchy -check -top ctm_top_pin
proc
opt_clean

# Allow only the clock gate's latch
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr %u %u A:src=*ctm_clock_gate.sv* %d

# Fail on combinational loops, undriven and multiply driven nets
check -assert
