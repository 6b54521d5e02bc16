`verilator_config

// package constants and types serve a subset of the units each, and a
// package of a unit not yet instantiated at the top level serves none
lint_off -rule UNUSEDPARAM -file "*_pkg.sv"

// the field name follows the register specification, and Verilator renames it in its generated C++
lint_off -rule SYMRSVDWORD -file "*/ff_pkg.sv" -match "*abort*"

// assertions use the reset in disable iff, which Verilator counts as a synchronous use of an asynchronous net
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_ni*"

// the top level's assertions use the internal reset in disable iff as the units do with theirs
lint_off -rule SYNCASYNCNET -file "*/ff_cell_search.sv"

// the FFT engine, the measurement engine and the candidate manager send no pulse to other units, so their bits of unit_clocked_q are not read
lint_off -rule UNUSEDSIGNAL -file "*/ff_cell_search.sv" -match "*unit_clocked_q*"
