`verilator_config

// a 7-bit byte count cannot exceed PAY_BYTES_MAX, so no logic compares against it
lint_off -rule UNUSEDPARAM -file "*/rtl/itc_pkg.sv" -match "*'PAY_BYTES_MAX'*"

// the command field is named as in the register map, and Verilator renames it only in its C++ model
lint_off -rule SYMRSVDWORD -file "*/rtl/itc_pkg.sv" -match "*'abort'*"
