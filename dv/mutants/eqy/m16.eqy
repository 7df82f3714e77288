[gold]
read_slang -I gold/rtl/include --top yl2_mshr -G SETS=32 gold/rtl/bank/yl2_mshr_ctl.v gold/rtl/bank/yl2_mshr_line.v gold/rtl/bank/yl2_mshr_cam.v gold/rtl/bank/yl2_mshr_gnt.v gold/rtl/bank/yl2_mshr.v gold/rtl/lib/yl2_rr_arb.v
prep -top yl2_mshr
memory_map
opt_clean

[gate]
read_slang -I gate/rtl/include --top yl2_mshr -G SETS=32 gate/rtl/bank/yl2_mshr_ctl.v gate/rtl/bank/yl2_mshr_line.v gate/rtl/bank/yl2_mshr_cam.v gate/rtl/bank/yl2_mshr_gnt.v gate/rtl/bank/yl2_mshr.v gate/rtl/lib/yl2_rr_arb.v
prep -top yl2_mshr
memory_map
opt_clean

[script]
flatten

# The release pick is compared as a whole. Its default index and the flag and loop index it
# computes along the way are left unmatched, so no partition takes them as free inputs.
[match yl2_mshr]
gold-nomatch rls_gidx
gold-nomatch rls_any
gold-nomatch u_ctl.rls_gidx
gold-nomatch u_ctl.rls_any
gold-nomatch u_gnt.rls_gidx
gold-nomatch u_gnt.rls_any
gold-nomatch u_ctl.release_and_retire.e

# The CAM partitions are too wide for the SAT solver of Yosys, so they go to abc pdr after 120 s,
# which merges the identical logic of gold and gate before it searches.
[strategy sat]
use sat
depth 5
timeout 120

[strategy pdr]
use sby
engine abc pdr
