[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
read_slang -D EB_FORMAL -D EB_FORMAL_PAIRS=2 -I . eb_pkg.sv eb_quota.sv eb_resv_return_props.sv --top eb_quota
prep -top eb_quota
flatten
memory_map
delete -output eb_quota
opt_clean
async2sync

[files]
src/eb_assert.svh
src/eb_pkg.sv
src/eb_quota.sv
src/eb_resv_return_props.sv
