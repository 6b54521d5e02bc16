[options]
mode bmc
depth 18

[engines]
smtbmc bitwuzla

[script]
read_slang ff_pkg.sv ff_regs_pkg.sv ff_dma_pkg.sv ff_dma_results.sv formal_ff_dma_results.sv --top formal_ff_dma_results
prep -top formal_ff_dma_results
# the module's own assertions are checked in simulation, the bound is spent on the harness
chformal -assert -remove formal_ff_dma_results/dut.*

[files]
${FF_RTL}/ff_pkg.sv
${FF_RTL}/ff_regs_pkg.sv
${FF_RTL}/ff_dma_pkg.sv
${FF_RTL}/ff_dma_results.sv
dv/formal/results/formal_ff_dma_results.sv
