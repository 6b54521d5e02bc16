rtl/ff_pkg.sv
rtl/ff_cell_search.sv
