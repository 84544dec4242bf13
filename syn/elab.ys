# run from the repository root by make elab, which writes the flattened file list
read_slang -f build/elab/itc_top.f --top itc_top
hierarchy -check -top itc_top
proc
flatten

# loops, conflicting drivers, undriven nets and any latch are errors
check -assert -nolatches
