# make elab writes the flattened file list and puts its path in place of @LIST@
read_slang -f @LIST@ --top itc_top
hierarchy -check -top itc_top
proc
flatten

# loops, conflicting drivers, undriven nets and any latch are errors
check -assert -nolatches
