rtl/fulcrum_pkg.sv
tb/common/tb_util_pkg.sv
tb/common/tb_watchdog.sv
rtl/fulcrum_safe_landing.sv
tb/unit/landing/tb_landing_env.sv
tb/unit/landing/tb_landing.sv
