rtl/fulcrum_pkg.sv
tb/common/tb_util_pkg.sv
tb/common/tb_watchdog.sv
tb/common/tb_apb_bfm.sv
rtl/fulcrum_apb_regs.sv
tb/unit/apb_regs/tb_apb_regs_env.sv
tb/unit/apb_regs/tb_apb_regs.sv
