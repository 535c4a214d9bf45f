[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -D EB_FORMAL -D EB_FORMAL_PAIRS=2 -I . eb_pkg.sv eb_ram_pkg.sv eb_find_first.sv eb_popcount.sv eb_secded_enc.sv eb_secded_dec.sv eb_ram_1rw.sv eb_ram_1r1w.sv eb_sbuf_pkg.sv eb_sbuf_lines.sv eb_sbuf_order.sv eb_sbuf_atom.sv eb_sbuf_bank.sv eb_sbuf_gather.sv eb_sbuf_lookup.sv eb_sbuf_lookup_view.sv eb_sbuf_lookup_held.sv eb_sbuf_lookup_refuse.sv eb_sbuf_fwd.sv eb_sbuf_tag_dec.sv eb_sbuf_tags.sv eb_sbuf_ecc.sv eb_sbuf.sv eb_sbuf_mutant.sv eb_sbuf_miter.sv --top eb_sbuf_miter
prep -top eb_sbuf_miter -flatten
memory_map
async2sync
opt -fast
opt_clean

[files]
eb_assert.svh
eb_pkg.sv
eb_ram_pkg.sv
eb_find_first.sv
eb_popcount.sv
eb_secded_enc.sv
eb_secded_dec.sv
eb_ram_1rw.sv
eb_ram_1r1w.sv
eb_sbuf_pkg.sv
eb_sbuf_lines.sv
eb_sbuf_order.sv
eb_sbuf_atom.sv
eb_sbuf_bank.sv
eb_sbuf_gather.sv
eb_sbuf_lookup.sv
eb_sbuf_lookup_view.sv
eb_sbuf_lookup_held.sv
eb_sbuf_lookup_refuse.sv
eb_sbuf_fwd.sv
eb_sbuf_tag_dec.sv
eb_sbuf_tags.sv
eb_sbuf_ecc.sv
eb_sbuf.sv
eb_sbuf_mutant.sv
eb_sbuf_miter.sv
