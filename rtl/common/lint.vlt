`verilator_config

// The package serves every unit and software, so a build of part of the design leaves constants unused.
lint_off -rule UNUSEDPARAM -file "*rtl/pl_pkg.sv"

// The package's field helpers take a whole beat or message and read only some of its bits.
lint_off -rule UNUSEDSIGNAL -file "*rtl/pl_pkg.sv"

// The generated column lookup takes an int index, and its tables need only its low bits.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/pl_secded_pkg.sv" -match "*'index'*"
