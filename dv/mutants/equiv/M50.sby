[tasks]
large
small

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
large: read_slang -D EB_NO_SVA -I . eb_pkg.sv eb_sbuf_pkg.sv eb_sbuf_atom.sv eb_sbuf_atom_mutant.sv eb_sbuf_atom_miter.sv --top eb_sbuf_atom_miter
small: read_slang -D EB_NO_SVA -D EB_SMALL -I . eb_pkg.sv eb_sbuf_pkg.sv eb_sbuf_atom.sv eb_sbuf_atom_mutant.sv eb_sbuf_atom_miter.sv --top eb_sbuf_atom_miter
prep -top eb_sbuf_atom_miter
opt_clean
zinit -all
async2sync

[files]
eb_assert.svh
eb_pkg.sv
eb_sbuf_pkg.sv
eb_sbuf_atom.sv
eb_sbuf_atom_mutant.sv
eb_sbuf_atom_miter.sv
