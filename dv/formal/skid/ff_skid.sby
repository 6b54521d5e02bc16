[options]
mode prove

[engines]
abc pdr

[script]
read_slang ff_skid.sv formal_ff_skid.sv --top formal_ff_skid
prep -top formal_ff_skid

[files]
${FF_RTL}/ff_skid.sv
dv/formal/skid/formal_ff_skid.sv
