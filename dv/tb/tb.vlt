`verilator_config
// the checker compares part-selects of its count buses with integer depths
lint_off -rule WIDTHEXPAND -file "*dv/sva/yl2_data_sva.sv"
// the models keep one copy of their code for all instances
no_inline -module "tb_l1"
no_inline -module "tb_axi_mem"
