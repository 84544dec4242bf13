`verilator_config

// the sequence and payload limits serve itc_sts and itc_dem, which are not in the build yet
lint_off -rule UNUSEDPARAM -file "*/rtl/itc_pkg.sv" -match "*'STS_BLOCKS_*'"
lint_off -rule UNUSEDPARAM -file "*/rtl/itc_pkg.sv" -match "*'PAY_BYTES_*'"
lint_off -rule UNUSEDPARAM -file "*/rtl/itc_pkg.sv" -match "*'BURST_*'"

// the command field is named as in the register map, and Verilator renames it only in its C++ model
lint_off -rule SYMRSVDWORD -file "*/rtl/itc_pkg.sv" -match "*'abort'*"
