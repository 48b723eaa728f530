# M013: the reset value of the last-read flag of the map assembly
# The flag is written by every map RAM read grant and is read only with the read data one
# cycle later, so its reset value never reaches an output. The proof covers the map RAM and
# the assembly together, so that read data follows a grant, with four allocs and four ONUs.

[gold]
read_slang -D SYNTHESIS --top gd_burst_asm_map -I @GOLD@/rtl/lib @GOLD@/rtl/gd_pkg.sv @GOLD@/rtl/lib/gd_macro_pkg.sv @GOLD@/rtl/lib/gd_ram_1rw.sv @GOLD@/rtl/lib/gd_ram_1rw_macro.sv @GOLD@/rtl/lib/gd_ram_1r1w.sv @GOLD@/rtl/lib/gd_ram_1r1w_macro.sv @GOLD@/rtl/lib/gd_fifo.sv @GOLD@/rtl/burst/gd_burst_pkg.sv @GOLD@/rtl/burst/gd_burst_map.sv @GOLD@/rtl/burst/gd_burst_asm.sv @GOLD@/dv/mutants/gd_burst_asm_map.sv
prep -top gd_burst_asm_map
memory_map
opt_clean

[gate]
read_slang -D SYNTHESIS --top gd_burst_asm_map -I @GATE@/rtl/lib @GATE@/rtl/gd_pkg.sv @GATE@/rtl/lib/gd_macro_pkg.sv @GATE@/rtl/lib/gd_ram_1rw.sv @GATE@/rtl/lib/gd_ram_1rw_macro.sv @GATE@/rtl/lib/gd_ram_1r1w.sv @GATE@/rtl/lib/gd_ram_1r1w_macro.sv @GATE@/rtl/lib/gd_fifo.sv @GATE@/rtl/burst/gd_burst_pkg.sv @GATE@/rtl/burst/gd_burst_map.sv @GATE@/rtl/burst/gd_burst_asm.sv @GOLD@/dv/mutants/gd_burst_asm_map.sv
prep -top gd_burst_asm_map
memory_map
opt_clean

# Leave the flag and the read handshake unmatched, so that one partition holds both
[match gd_burst_asm_map]
gold-nomatch u_asm.last_read_*
gate-nomatch u_asm.last_read_*
gold-nomatch u_asm.map_read*
gate-nomatch u_asm.map_read*
gold-nomatch u_map.read_[giv]*
gate-nomatch u_map.read_[giv]*
gold-nomatch map_read*
gate-nomatch map_read*

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 5
engine smtbmc bitwuzla
