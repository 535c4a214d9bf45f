[options]
mode bmc
depth 14

[engines]
smtbmc yices

[script]
read_slang -D EB_FORMAL -I . eb_pkg.sv eb_ram_pkg.sv eb_sbuf_pkg.sv eb_find_first.sv eb_popcount.sv eb_secded_enc.sv eb_secded_dec.sv eb_ram_1rw.sv eb_ram_1r1w.sv eb_sbuf_tag_dec.sv eb_sbuf_tags.sv eb_sbuf_lines.sv eb_sbuf_atom.sv eb_sbuf_gather.sv eb_sbuf_lookup.sv eb_sbuf_lookup_view.sv eb_sbuf_lookup_held.sv eb_sbuf_lookup_refuse.sv eb_sbuf_order.sv eb_sbuf_fwd.sv eb_sbuf_bank.sv eb_sbuf.sv eb_sbuf_ecc.sv eb_drain_once_props.sv --top eb_sbuf
prep -top eb_sbuf
cutpoint eb_sbuf/w:alloc_req eb_sbuf/w:bank_wr eb_sbuf/w:alloc_o eb_sbuf/w:front eb_sbuf/w:pin eb_sbuf/w:release_ways eb_sbuf/w:drain_free_pinned eb_sbuf/w:drain_gnt eb_sbuf/w:bank_rd
flatten
memory_map
delete -output eb_sbuf
opt_clean
async2sync

[files]
src/eb_assert.svh
src/eb_pkg.sv
src/eb_ram_pkg.sv
src/eb_sbuf_pkg.sv
src/eb_find_first.sv
src/eb_popcount.sv
src/eb_secded_enc.sv
src/eb_secded_dec.sv
src/eb_ram_1rw.sv
src/eb_ram_1r1w.sv
src/eb_sbuf_tag_dec.sv
src/eb_sbuf_tags.sv
src/eb_sbuf_lines.sv
src/eb_sbuf_atom.sv
src/eb_sbuf_gather.sv
src/eb_sbuf_lookup.sv
src/eb_sbuf_lookup_view.sv
src/eb_sbuf_lookup_held.sv
src/eb_sbuf_lookup_refuse.sv
src/eb_sbuf_order.sv
src/eb_sbuf_fwd.sv
src/eb_sbuf_bank.sv
src/eb_sbuf.sv
src/eb_sbuf_ecc.sv
src/eb_drain_once_props.sv
