# the lag engine, the window loss and the RAM are unchanged, so they are kept as black boxes
# and the proof holds for any behaviour of theirs
[gold]
read_slang tree/ff_pkg.sv tree/ff_pss_pkg.sv tree/ff_fifo.sv tree/ff_ram_pkg.sv tree/ff_ram_1r1w.sv tree/ff_ram_readout.sv tree/macros/ff_fakeregfile_model.sv tree/macros/fakeregfile_128x64.sv tree/macros/fakeregfile_64x64.sv tree/macros/fakeregfile_32x46.sv tree/ff_pss_lag.sv tree/ff_pss_window_loss.sv tree/ff_pss_result.sv --top ff_pss_result --blackboxed-module ff_pss_lag --blackboxed-module ff_pss_window_loss --blackboxed-module ff_ram_1r1w --ignore-assertions
prep -top ff_pss_result
memory_map
opt_clean

[gate]
read_slang mutant/ff_pkg.sv mutant/ff_pss_pkg.sv mutant/ff_fifo.sv mutant/ff_ram_pkg.sv mutant/ff_ram_1r1w.sv mutant/ff_ram_readout.sv mutant/macros/ff_fakeregfile_model.sv mutant/macros/fakeregfile_128x64.sv mutant/macros/fakeregfile_64x64.sv mutant/macros/fakeregfile_32x46.sv mutant/ff_pss_lag.sv mutant/ff_pss_window_loss.sv mutant/ff_pss_result.sv --top ff_pss_result --blackboxed-module ff_pss_lag --blackboxed-module ff_pss_window_loss --blackboxed-module ff_ram_1r1w --ignore-assertions
prep -top ff_pss_result
memory_map
opt_clean

[strategy sat]
use sat
depth 1
timeout 20

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
