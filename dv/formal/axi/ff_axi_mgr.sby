[options]
mode bmc
depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang ff_pkg.sv ff_dma_pkg.sv ff_fifo.sv ff_axi_mgr.sv formal_ff_axi_mgr.sv --top formal_ff_axi_mgr
prep -top formal_ff_axi_mgr

[files]
${FF_RTL}/ff_pkg.sv
${FF_RTL}/ff_dma_pkg.sv
${FF_RTL}/ff_fifo.sv
${FF_RTL}/ff_axi_mgr.sv
dv/formal/axi/formal_ff_axi_mgr.sv
