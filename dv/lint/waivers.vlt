`verilator_config

// every unit includes the shared constants and uses only some of them
lint_off -rule UNUSEDPARAM -file "*yl2_defs.vh" -match "*"

// credited buffers never fill, so the fabric leaves the library's ready, count and index outputs open
lint_off -rule PINCONNECTEMPTY -file "*rtl/fabric/*" -match "*"

// the synchronizer's last flop is meant to drive the asynchronous resets
lint_off -rule SYNCASYNCNET -file "*rtl/lib/yl2_rst_sync.v" -match "*"

// the register map ignores the protection type of an access
lint_off -rule UNUSEDSIGNAL -file "*rtl/yl2_top.v" -match "*'apb_pprot'*"

// with IOP_EN = 0 the slave answers every transaction with DECERR, so addresses, data and the
// idle I/O lane of the crossbar are not read
lint_off -rule UNUSEDSIGNAL -file "*rtl/yl2_top.v" -match "*'s_axi_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/yl2_top.v" -match "*'io_*"

// with PREF_EN = 0 no prefetcher reads the miss entry occupancy of the banks
lint_off -rule UNUSEDSIGNAL -file "*rtl/yl2_top.v" -match "*'bk_mshr_busy'*"
