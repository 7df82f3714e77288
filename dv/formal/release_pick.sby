[tasks]
order
lowest
bound

[options]
mode prove
depth 1
timeout 1500

[engines]
smtbmc bitwuzla

[script]
order: read_slang -D CHECK_ORDER --top yl2_release_pick_formal yl2_release_pick_formal.sv -f rtl/yl2.f
lowest: read_slang -D CHECK_LOWEST --top yl2_release_pick_formal yl2_release_pick_formal.sv -f rtl/yl2.f
bound: read_slang -D CHECK_BOUND --top yl2_release_pick_formal yl2_release_pick_formal.sv -f rtl/yl2.f
prep -top yl2_release_pick_formal
memory_map
opt -full

[files]
yl2_release_pick_formal.sv
rtl ../../rtl
