[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D EB_FORMAL -D EB_FORMAL_PAIRS=2 -I . eb_pkg.sv eb_find_first.sv eb_popcount.sv eb_fifo.sv eb_drain_fw.sv eb_drain_rd.sv eb_drain_dwrr.sv eb_drain_wdata.sv eb_drain.sv eb_formal_pkg.sv eb_fw_props.sv --top eb_drain
prep -top eb_drain
flatten
memory_map
delete -output eb_drain
opt_clean
async2sync

[files]
src/eb_assert.svh
src/eb_pkg.sv
src/eb_find_first.sv
src/eb_popcount.sv
src/eb_fifo.sv
src/eb_drain_fw.sv
src/eb_drain_rd.sv
src/eb_drain_dwrr.sv
src/eb_drain_wdata.sv
src/eb_drain.sv
src/eb_formal_pkg.sv
src/eb_fw_props.sv
