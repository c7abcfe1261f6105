rtl/fulcrum_pkg.sv
tb/common/tb_util_pkg.sv
tb/common/tb_watchdog.sv
rtl/fulcrum_bsr_store.sv
tb/unit/bsr_store/tb_bsr_store_env.sv
tb/unit/bsr_store/tb_bsr_store.sv
