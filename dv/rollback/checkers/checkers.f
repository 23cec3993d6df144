dv/rollback/checkers/pdl_rb_axi_checker.sv
dv/rollback/checkers/pdl_rb_checker.sv
dv/rollback/checkers/pdl_rb_epoch_checker.sv
dv/rollback/checkers/pdl_rb_regs_checker.sv
