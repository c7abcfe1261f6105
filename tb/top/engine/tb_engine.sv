// tb_engine: top of the scan-engine top-level tests (+test=NAME +seed=N). Three harness
// configurations; the one that owns the named test runs it, the others stay parked.
module tb_engine;
  timeunit 1ns; timeprecision 1ps;
  import fulcrum_pkg::*;
  import tb_engine_pkg::*;

  localparam cfg_t CfgBypass = bypass_cfg();
  localparam cfg_t CfgNoIdcode = no_idcode_cfg();

  tb_engine_bench #(.Variant(VariantSingle)) single_bench ();

  tb_engine_bench #(
      .Cfg(CfgBypass),
      .NumDevices(BypassDevices),
      .TargetIndex(BypassTarget),
      .IrLen(BypassIrLen),
      .Idcode(BypassIdcode),
      .HasIdcode(BypassHasIdcode),
      .Variant(VariantBypass)
  ) bypass_bench ();

  tb_engine_bench #(
      .Cfg(CfgNoIdcode),
      .HasIdcode(NoIdcode),
      .Variant(VariantNoIdcode)
  ) no_idcode_bench ();

endmodule
