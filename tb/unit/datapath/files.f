--timescale 1ns/1ps
rtl/fulcrum_pkg.sv
tb/common/tb_util_pkg.sv
tb/common/tb_watchdog.sv
rtl/fulcrum_datapath.sv
tb/unit/datapath/tb_datapath_env.sv
tb/unit/datapath/tb_datapath.sv
