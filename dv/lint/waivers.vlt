`verilator_config

// every unit includes the shared constants and uses only some of them
lint_off -rule UNUSEDPARAM -file "*yl2_defs.vh" -match "*"

// credited buffers never fill, so the fabric leaves the library's ready, count and index outputs open
lint_off -rule PINCONNECTEMPTY -file "*rtl/fabric/*" -match "*"

// the synchronizer's last flop is meant to drive the asynchronous resets
lint_off -rule SYNCASYNCNET -file "*rtl/lib/yl2_rst_sync.v" -match "*"

// the prefetchers and the I/O port unit are not yet in the design
lint_off -rule UNUSEDPARAM -file "*rtl/yl2_top.v" -match "*'PREF_EN'*"
lint_off -rule UNUSEDPARAM -file "*rtl/yl2_top.v" -match "*'IOP_EN'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/yl2_top.v" -match "*'io_*"

// the DECERR and APB error responders ignore addresses and data
lint_off -rule UNUSEDSIGNAL -file "*rtl/yl2_top.v" -match "*'s_axi_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/yl2_top.v" -match "*'apb_*"

// occupancy and error events feed the prefetchers and the register unit, not yet in the design
lint_off -rule UNUSEDSIGNAL -file "*rtl/yl2_top.v" -match "*'bk_mshr_busy'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/yl2_top.v" -match "*'bk_err_*"
