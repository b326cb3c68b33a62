`verilator_config

// Shared include files declare every constant of the block, and each module uses only some
lint_off -rule UNUSEDPARAM -file "*/rtl/include/*.vh"
