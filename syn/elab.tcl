# Elaboration checks for make elab

set filelist $::env(ELAB_F)
set top $::env(ELAB_TOP)

yosys read_slang -F $filelist --top $top
yosys hierarchy -check -top $top
yosys proc

# Asynchronous flops outside the reset synchronizer and the TAP state, which
# 1149.1 requires to reset from trst_n without TCK
yosys select -assert-none \
  t:\$adff t:\$adffe t:\$aldff t:\$aldffe t:\$dffsr t:\$dffsre %u %u %u %u %u \
  a:src=*cmb_reset_sync.v:* %d a:src=*cmb_tap.v:* %d

yosys flatten
yosys opt_clean

# Latches and set-reset cells
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr

# Initial values, which synthesis drops without a warning
yosys select -assert-none a:init t:\$meminit t:\$meminit_v2

# Loops, undriven and multiply driven nets
yosys check -assert
