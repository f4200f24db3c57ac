// elb_port_fw: address firewall compare of one direction of one port (doc/units/port.rst,
// "Firewall").
// Function: decides a granule from the 4 KB page of its system address and the burst's AxPROT.
//   Region 0 contains every page; region r >= 1 contains page P when BASE <= P <= LIMIT. The
//   highest-numbered enabled region that contains the page decides: the granule is allowed when
//   that region gives port PORT_IDX the permission of this direction (WRITE) and, for a
//   secure-only region, AxPROT[1] is 0. No enabled region contains the page: denied, region 0.
// Latency: combinational; the caller registers deny_o and region_o together with the granule
//   (in the address map's output register), so the check adds no cycle.
// Depth: per region two PW-bit magnitude compares in parallel; then a highest-index select over
//   the NR hits (a reduction OR of the hits above each region) and the OR of the selected
//   permission. Register bits above the address width are reduced from the registers alone.
// Handshakes: none (clk and rst_n serve the assertions only).
module elb_port_fw #(
    parameter elb_pkg::elb_cfg_t CFG = elb_pkg::ELB_CFG_VISION_MAIN,
    parameter int unsigned PORT_IDX = 0,
    parameter bit WRITE = 1'b0,
    localparam int unsigned AW = CFG.axi_addr_w,
    localparam int unsigned RW = elb_pkg::ELB_FW_REGION_W
) (
    // Core clock and reset (assertions only)
    input  logic                          clk,
    input  logic                          rst_n,
    // Region table (register block)
    input  elb_pkg::elb_fw_cfg_t          fw_i,
    // Granule: system address (bits below the page are not used) and the burst's AxPROT
    input  logic                 [AW-1:0] addr_i,
    input  logic                 [   2:0] prot_i,
    // Verdict and deciding region (0 when none)
    output logic                          deny_o,
    output logic                 [RW-1:0] region_o
);

  localparam int unsigned NR = CFG.fw_regions;
  localparam int unsigned PL = elb_pkg::ELB_FW_PAGE_LOG;
  localparam int unsigned PW = AW - PL;  // page bits of a system address
  localparam int unsigned FPW = elb_pkg::ELB_FW_PAGE_W;  // page bits of the registers
  localparam int unsigned PROT_NS = 1;  // AxPROT[1]: 1 = non-secure access

  // ------------------------------------------------------------------------------------------
  // Elaboration checks
  // ------------------------------------------------------------------------------------------
  if (!elb_pkg::elb_cfg_ok(CFG)) begin : g_chk_cfg
    $error("elb_port_fw: configuration outside the supported bounds");
  end
  if ((NR < 1) || (NR > elb_pkg::ELB_MAX_FW_REGIONS)) begin : g_chk_nr
    $error("elb_port_fw: fw_regions %0d outside 1 to %0d", NR, elb_pkg::ELB_MAX_FW_REGIONS);
  end
  if ((AW <= PL) || (AW > elb_pkg::ELB_FW_ADDR_W)) begin : g_chk_aw
    $error("elb_port_fw: address width %0d outside the firewall's page range", AW);
  end
  if (PORT_IDX >= CFG.num_ports) begin : g_chk_idx
    $error("elb_port_fw: PORT_IDX %0d outside the configured ports", PORT_IDX);
  end

  // ------------------------------------------------------------------------------------------
  // Per region: hit (enabled and containing the page) and permission
  // ------------------------------------------------------------------------------------------
  logic [PW-1:0] page;
  logic [NR-1:0] hit;
  logic [NR-1:0] allow;

  assign page = addr_i[AW-1:PL];

  for (genvar r = 0; r < NR; r++) begin : g_region
    elb_pkg::elb_fw_region_t reg_r;
    logic perm;

    logic unused_r;  // lock bit, other ports' permissions, region 0's bounds

    assign reg_r = fw_i.region[r];
    assign unused_r = ^reg_r;
    assign perm = WRITE ? reg_r.wr[PORT_IDX] : reg_r.rd[PORT_IDX];
    assign allow[r] = perm && !(reg_r.sec && prot_i[PROT_NS]);

    if (r == 0) begin : g_background
      assign hit[r] = reg_r.en;
    end else begin : g_range
      logic base_out;  // base above the address space: the region contains nothing
      logic limit_open;  // limit above the address space: no upper bound
      logic ge_base;
      logic le_limit;

      if (FPW > PW) begin : g_hi
        assign base_out   = |reg_r.base[FPW-1:PW];
        assign limit_open = |reg_r.limit[FPW-1:PW];
      end else begin : g_no_hi
        assign base_out   = 1'b0;
        assign limit_open = 1'b0;
      end
      assign ge_base  = (page >= reg_r.base[PW-1:0]);
      assign le_limit = (page <= reg_r.limit[PW-1:0]);
      assign hit[r]   = reg_r.en && !base_out && ge_base && (limit_open || le_limit);
    end
  end

  // ------------------------------------------------------------------------------------------
  // Highest-index select: region r decides when it hits and no region above it hits
  // ------------------------------------------------------------------------------------------
  logic [NR-1:0] decide;

  for (genvar r = 0; r < NR; r++) begin : g_decide
    if (r == NR - 1) begin : g_top
      assign decide[r] = hit[r];
    end else begin : g_below
      assign decide[r] = hit[r] && !(|hit[NR-1:r+1]);
    end
  end

  assign deny_o = !(|(decide & allow));

  // One-hot (or zero) decide to the region index: each index bit is the OR of its regions.
  always_comb begin
    region_o = '0;
    for (int unsigned r = 0; r < NR; r++) begin
      region_o = region_o | (decide[r] ? RW'(r) : RW'(0));
    end
  end

  // Fields of the table not used by this lane: other ports' permissions, the lock bits and pulses,
  // regions above the configuration, region 0's bounds, AxPROT[0] and [2].
  logic unused_fw;
  assign unused_fw = ^{fw_i, prot_i, addr_i[PL-1:0]};

`ifndef SYNTHESIS
  // The select is one-hot or empty; it names the highest hit.
  a_decide_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(decide))
  else $error("elb_port_fw: more than one deciding region");
  a_decide_highest :
  assert property (@(posedge clk) disable iff (!rst_n)
    (hit != '0) |-> ((decide == (NR'(1) << region_o)) && ((hit >> region_o) == NR'(1))))
  else $error("elb_port_fw: the deciding region is not the highest hit");
  // A granule with no enabled containing region is denied and shows region 0.
  a_none_denied :
  assert property (@(posedge clk) disable iff (!rst_n) (hit == '0) |-> (deny_o && (region_o == '0)))
  else $error("elb_port_fw: no enabled containing region, but not denied");
  // The deciding region is a configured one.
  a_region_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(region_o) < NR)
  else $error("elb_port_fw: deciding region outside the configuration");
`endif

endmodule : elb_port_fw
