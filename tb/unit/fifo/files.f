--timescale 1ns/1ps
rtl/fulcrum_pkg.sv
tb/common/tb_util_pkg.sv
tb/common/tb_watchdog.sv
rtl/fulcrum_ram_1r1w.sv
rtl/fulcrum_fifo.sv
tb/unit/fifo/tb_fifo_env.sv
tb/unit/fifo/tb_fifo.sv
