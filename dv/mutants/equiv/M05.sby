[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D EB_FORMAL -I . eb_pkg.sv eb_ram_pkg.sv eb_secded_enc.sv eb_secded_dec.sv eb_ram_1rw.sv eb_ckpt.sv eb_ckpt_mutant.sv eb_ckpt_miter.sv --top eb_ckpt_miter
prep -top eb_ckpt_miter
memory_map
opt_clean
zinit -all
async2sync

[files]
eb_assert.svh
eb_pkg.sv
eb_ram_pkg.sv
eb_secded_enc.sv
eb_secded_dec.sv
eb_ram_1rw.sv
eb_ckpt.sv
eb_ckpt_mutant.sv
eb_ckpt_miter.sv
