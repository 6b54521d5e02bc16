[tasks]
depth2
depth3
depth4

[options]
mode prove

[engines]
abc pdr

[script]
depth2: read_slang -G Depth=2 ff_fifo.sv formal_ff_fifo.sv --top formal_ff_fifo
depth3: read_slang -G Depth=3 ff_fifo.sv formal_ff_fifo.sv --top formal_ff_fifo
depth4: read_slang -G Depth=4 ff_fifo.sv formal_ff_fifo.sv --top formal_ff_fifo
prep -top formal_ff_fifo

[files]
${FF_RTL}/ff_fifo.sv
dv/formal/fifo/formal_ff_fifo.sv
