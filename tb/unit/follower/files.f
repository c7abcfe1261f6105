--timescale 1ns/1ps
+incdir+tb/unit/follower
rtl/fulcrum_pkg.sv
tb/unit/follower/tb_follower_plan_pkg.sv
tb/common/tb_util_pkg.sv
tb/common/tb_watchdog.sv
rtl/fulcrum_tap_follower.sv
tb/unit/follower/tb_follower_ref.sv
tb/unit/follower/tb_follower_env.sv
tb/unit/follower/tb_follower.sv
