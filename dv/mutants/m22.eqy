[gold]
read_slang tree/ff_ram_pkg.sv tree/ff_ram_1r1w.sv tree/ff_fine_sync_power.sv --top ff_fine_sync_power --ignore-assertions
prep -top ff_fine_sync_power
memory_map
opt_clean

[gate]
read_slang mutant/ff_ram_pkg.sv mutant/ff_ram_1r1w.sv mutant/ff_fine_sync_power.sv --top ff_fine_sync_power --ignore-assertions
prep -top ff_fine_sync_power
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
