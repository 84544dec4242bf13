`verilator_config

// the cell models' specify blocks carry only zero delays and timing checks
lint_off -rule SPECIFYIGN
