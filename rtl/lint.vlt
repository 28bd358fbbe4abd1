`verilator_config
// Waivers for the whole design, each with its reason

// The RAM wrapper's macro branch pads the write data to whole tiles
lint_off -rule UNUSEDSIGNAL -file "*/rtl/common/pud_ram_1r*.v" -match "*row_data*"
