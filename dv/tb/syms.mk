# Verilator writes the symbol table in pieces of --output-split-cfuncs statements, about 90 in
# the whole block, and each piece alone loads the full precompiled header. They are compiled as
# one file instead, in place of the list of dv/tb/run.sh's VM_SUPPORT_SLOW override. The list
# comes from this build's class list, because Verilator leaves the pieces of an earlier build.
syms_pieces := $(shell sed -n -E 's/^ +($(VM_PREFIX)__Syms[A-Za-z0-9_]*__Slow) *\\?$$/\1.cpp/p' \
  $(VM_PREFIX)_classes.mk)

$(VM_PREFIX)_syms__Slow.cpp: $(syms_pieces)
	$(VERILATOR_INCLUDER) -DVL_INCLUDE_OPT=include $^ > $@
