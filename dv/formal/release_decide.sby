[options]
mode prove
depth 1
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang --top yl2_release_decide_formal yl2_release_decide_formal.sv -f rtl/yl2.f
prep -top yl2_release_decide_formal
opt -full

[files]
yl2_release_decide_formal.sv
rtl ../../rtl
