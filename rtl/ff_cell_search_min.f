+define+FF_BUILD_MIN
rtl/ff_pkg.sv
rtl/ff_cell_search.sv
