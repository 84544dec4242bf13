`verilator_config

// cocotb reaches the testbench modules only, so the design itself stays private and optimized
public_flat_rw -module "itc_tb*" -var "*"

// the nets between the units of itc_top can be read, for tests that observe a hand-off
public_flat_rd -module "itc_top" -var "*"
