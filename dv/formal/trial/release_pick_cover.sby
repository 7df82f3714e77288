[options]
mode cover
depth 16
timeout 1800

[engines]
smtbmc bitwuzla

[script]
read_slang -D CHECK_BOUND -D CHECK_COVER --top yl2_release_pick_formal yl2_release_pick_formal.sv -f rtl/yl2.f
prep -top yl2_release_pick_formal
memory_map
opt -full

[files]
../yl2_release_pick_formal.sv
rtl ../../../rtl
