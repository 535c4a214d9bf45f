[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D EB_FORMAL -I . eb_pkg.sv eb_epoch_marks.sv eb_epoch_next.sv eb_epoch_retire.sv eb_epoch.sv eb_commit_gate_props.sv --top eb_epoch
prep -top eb_epoch
flatten
memory_map
delete -output eb_epoch
opt_clean
async2sync

[files]
src/eb_assert.svh
src/eb_pkg.sv
src/eb_epoch_marks.sv
src/eb_epoch_next.sv
src/eb_epoch_retire.sv
src/eb_epoch.sv
src/eb_commit_gate_props.sv
