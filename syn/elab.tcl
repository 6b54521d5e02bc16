# assertions use $stable and $isunknown, which read_slang cannot elaborate, and are checked in simulation
set flist $::env(FLIST)
set report $::env(REPORT)
yosys read_slang -f $flist --top ff_cell_search --ignore-assertions
yosys hierarchy -top ff_cell_search
yosys proc
yosys opt_clean
yosys tee -q -o $report check
yosys tee -q -a $report select -count t:*
yosys tee -q -a $report dump t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
