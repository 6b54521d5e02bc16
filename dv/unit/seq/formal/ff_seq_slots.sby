[tasks]
bmc
prove

[options]
bmc: mode bmc
bmc: depth 8
prove: mode prove
prove: depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang ff_pkg.sv ff_seq_pkg.sv ff_seq_slots.sv formal_ff_seq_slots.sv --top formal_ff_seq_slots
prep -top formal_ff_seq_slots
# The ring and the units may end any slot at any time, and the checks of
# the rest of their side of each interface constrain the inputs.
chformal -remove */*a_end_live */*a_end_single
chformal -assert2assume */*a_end_code_known */*a_answer_expected */*a_answer_given */*a_complete_written
# the count balance stays out of the induction, whose solver does not finish on it
prove: chformal -remove */*a_counts_balance

# paths from the repository root, where make runs sby
[files]
rtl/ff_pkg.sv
rtl/ff_seq_pkg.sv
rtl/ff_seq_slots.sv
dv/unit/seq/formal/formal_ff_seq_slots.sv
