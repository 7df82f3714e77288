`verilator_config
lint_off -rule WIDTHEXPAND -file "*tb_axi_mem.sv"
lint_off -rule WIDTHEXPAND -file "*dv/sva/yl2_data_sva.sv"
lint_off -rule WIDTHEXPAND -file "*dv/sva/yl2_xbar_sva.sv"
lint_off -rule WIDTHEXPAND -file "*dv/sva/yl2_cport_sva.sv"
lint_off -rule WIDTHEXPAND -file "*dv/sva/yl2_iop_sva.sv"
lint_off -rule WIDTHEXPAND -file "*dv/sva/yl2_bank_perf.sv"
lint_off -rule WIDTHEXPAND -file "*dv/tests/csr_tests.svh"
