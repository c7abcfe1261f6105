--timescale 1ns/1ps
tb/common/tb_util_pkg.sv
tb/common/tb_watchdog.sv
tb/common/tb_trace_recorder.sv
tb/models/trace_selftest/tb_trace_selftest.sv
