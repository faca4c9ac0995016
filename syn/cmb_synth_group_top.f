-F ../rtl/cmb_top.f
cmb_synth_group_top.v
