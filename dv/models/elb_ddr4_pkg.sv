// elb_ddr4_pkg: classes of the DDR4 device model used by elb_tb_mem (testbench only): the rule
// table and reporting, the write CRC, the column burst, the shared data bus, the per-rank timing
// checker and the per-rank device, and the PHY's per-lane delay model. The class files are
// included from dv/models/ (+incdir+dv/models).
package elb_ddr4_pkg;
  `include "elb_ddr4_types.svh"
  `include "elb_ddr4_crc.svh"
  `include "elb_ddr4_report.svh"
  `include "elb_ddr4_burst.svh"
  `include "elb_ddr4_bus.svh"
  `include "elb_ddr4_timing.svh"
  `include "elb_ddr4_hammer.svh"
  `include "elb_ddr4_rank.svh"
  `include "elb_phy_lanes.svh"
endpackage : elb_ddr4_pkg
