[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 14

[engines]
smtbmc yices

[script]
read_slang -D EB_FORMAL -D EB_FORMAL_PAIRS=2 -I . eb_pkg.sv eb_drain_dwrr.sv eb_grant_turn_props.sv --top eb_drain_dwrr
prep -top eb_drain_dwrr
flatten
memory_map
delete -output eb_drain_dwrr
opt_clean
async2sync

[files]
src/eb_assert.svh
src/eb_pkg.sv
src/eb_drain_dwrr.sv
src/eb_grant_turn_props.sv
