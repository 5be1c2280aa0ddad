`verilator_config

// the package holds constants for every unit and for software, and no single build uses all of them
lint_off -rule UNUSEDPARAM -file "*/rh_pkg.sv"

// the width functions take the whole configuration struct and read one field each
lint_off -rule UNUSEDSIGNAL -file "*/rh_pkg.sv"

// the synchronized reset is also read by the assertions of every unit, which counts as a synchronous use
lint_off -rule SYNCASYNCNET -file "*/rh_reset_sync.sv"

// the types that follow the configuration sit in a class inside the unit package, named apart from it
lint_off -rule DECLFILENAME -file "*/rh_fetch_pkg.sv" -match "*CLASS name*"
lint_off -rule DECLFILENAME -file "*/rh_rungen_pkg.sv" -match "*CLASS name*"
