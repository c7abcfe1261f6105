rtl/fulcrum_pkg.sv
tb/common/tb_util_pkg.sv
tb/common/tb_watchdog.sv
rtl/fulcrum_tck_gen.sv
tb/unit/tck_gen/tb_tck_gen.sv
