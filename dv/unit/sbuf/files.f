+incdir+rtl/include
+incdir+dv/unit/sbuf
rtl/eb_pkg.sv
rtl/lib/eb_ram_pkg.sv
rtl/lib/eb_find_first.sv
rtl/lib/eb_popcount.sv
rtl/lib/eb_secded_enc.sv
rtl/lib/eb_secded_dec.sv
rtl/lib/eb_ram_1rw.sv
rtl/lib/eb_ram_1r1w.sv
rtl/macros/fakeram7_128x64.sv
rtl/macros/fakeram7_2048x39.sv
rtl/macros/fakeram7_256x256.sv
rtl/macros/fakeram7_256x32.sv
rtl/macros/fakeram7_256x34.sv
rtl/macros/fakeram7_64x21.sv
rtl/macros/fakeram7_64x25.sv
rtl/macros/fakeram7_64x256.sv
rtl/macros/fakeram7_64x28.sv
rtl/macros/fakeram_256x128.sv
rtl/macros/fakeram_256x64.sv
rtl/macros/fakeram_32x46.sv
rtl/macros/fakeram_512x8.sv
rtl/macros/fakeram_64x20.sv
rtl/macros/fakeram_64x22.sv
rtl/macros/fakeregfile_128x64.sv
rtl/macros/fakeregfile_32x46.sv
rtl/macros/fakeregfile_64x64.sv
rtl/eb_sbuf_pkg.sv
rtl/eb_sbuf_lines.sv
rtl/eb_sbuf_order.sv
rtl/eb_sbuf_atom.sv
rtl/eb_sbuf_bank.sv
rtl/eb_sbuf_gather.sv
rtl/eb_sbuf_lookup.sv
rtl/eb_sbuf_lookup_view.sv
rtl/eb_sbuf_lookup_held.sv
rtl/eb_sbuf_lookup_refuse.sv
rtl/eb_sbuf_fwd.sv
rtl/eb_sbuf_tag_dec.sv
rtl/eb_sbuf_tags.sv
rtl/eb_sbuf.sv
rtl/eb_sbuf_ecc.sv
dv/unit/sbuf/tb_sbuf.sv
