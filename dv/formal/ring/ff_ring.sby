[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang ff_pkg.sv ff_ring_pkg.sv ff_fifo.sv ff_ram_pkg.sv ff_ram_1p.sv ff_ring_read.sv ff_ring_windows.sv ff_ring.sv formal_ff_ring.sv --top formal_ff_ring
prep -top formal_ff_ring

[files]
${FF_FORMAL_SRC}/ff_pkg.sv
${FF_RTL}/ff_ring_pkg.sv
${FF_RTL}/ff_fifo.sv
${FF_RTL}/ff_ram_pkg.sv
${FF_RTL}/ff_ram_1p.sv
${FF_FORMAL_SRC}/ff_ring_read.sv
${FF_RTL}/ff_ring_windows.sv
${FF_RTL}/ff_ring.sv
dv/formal/ring/formal_ff_ring.sv
