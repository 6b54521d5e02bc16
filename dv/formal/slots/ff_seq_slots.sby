[tasks]
order
counts
kill

[options]
mode prove
counts: depth 3

[engines]
order: abc pdr
counts: smtbmc bitwuzla
kill: abc pdr

[script]
read_slang ff_pkg.sv ff_seq_pkg.sv ff_seq_slots.sv formal_ff_seq_slots.sv --top formal_ff_seq_slots
prep -top formal_ff_seq_slots
# the counters take k-induction with the slot invariants, everything else pdr
order: chformal -assert -remove formal_ff_seq_slots/*counts* formal_ff_seq_slots/totals_balance formal_ff_seq_slots/*data* formal_ff_seq_slots/issue_not_killed
counts: chformal -assert -remove formal_ff_seq_slots/* formal_ff_seq_slots/*counts* %d formal_ff_seq_slots/totals_balance %d formal_ff_seq_slots/*data* %d formal_ff_seq_slots/*_matches %d formal_ff_seq_slots/*_only_* %d formal_ff_seq_slots/dut.a_* %d
kill: chformal -assert -remove formal_ff_seq_slots/* formal_ff_seq_slots/issue_not_killed %d

[files]
${FF_RTL}/ff_pkg.sv
${FF_RTL}/ff_seq_pkg.sv
${FF_RTL}/ff_seq_slots.sv
dv/formal/slots/formal_ff_seq_slots.sv
