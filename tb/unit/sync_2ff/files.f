--timescale 1ns/1ps
rtl/fulcrum_pkg.sv
tb/common/tb_util_pkg.sv
tb/common/tb_watchdog.sv
rtl/fulcrum_sync_2ff.sv
tb/unit/sync_2ff/tb_sync_2ff_env.sv
tb/unit/sync_2ff/tb_sync_2ff.sv
