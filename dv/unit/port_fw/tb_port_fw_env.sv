// tb_port_fw_env: the firewall compare lanes of one configuration (elb_port_fw, one per port and
// direction, doc/units/port.rst, "Firewall") against the testbench's own decision function,
// written from that section: the highest-numbered enabled region whose [BASE, LIMIT] page range
// holds the granule's page decides (region 0, when enabled, holds every page; its BASE and LIMIT
// and the regions at or above CFG.fw_regions are not looked at); none: denied, region 0; the
// deciding region allows a read of port p by RD[p], a write by WR[p], and a non-secure access
// (AxPROT[1] = 1) only without SEC; bits below the page are not used.
// Stimulus: a new random table every PER_TABLE cycles: regions disabled, on random page ranges
// around a few anchor pages (so that they overlap), adjacent to or overlapping the region
// below, with LIMIT below BASE, BASE or LIMIT above the address space, covering the whole space
// or ending at its last page; region 0 disabled in some tables; random data in region 0's BASE
// and LIMIT and in the regions beyond the configuration. Each cycle every lane gets an address:
// the first and last granule of a region's first and last page, the pages just outside it, the
// first and last granule of the address space, or a random one, with random offset bits and
// AxPROT. Each lane's verdict and region are checked every cycle; at the end every case class
// (denial by permission, by the secure bit, by no region; region edges; overlaps; the space's
// end; the odd tables) must have been hit.
module tb_port_fw_env #(
    parameter elb_pkg::elb_cfg_t CFG         = elb_pkg::ELB_CFG_VISION_MAIN,
    parameter string             NAME        = "vision_main",
    parameter int unsigned       HALF_PERIOD = 1250,
    parameter int unsigned       TABLES      = 400,
    parameter int unsigned       PER_TABLE   = 32
) (
    output logic        done_o,
    output int unsigned n_check_o,
    output int unsigned n_fail_o
);
  localparam int unsigned NP = CFG.num_ports;
  localparam int unsigned AW = CFG.axi_addr_w;
  localparam int unsigned NR = CFG.fw_regions;
  localparam int unsigned MAXR = elb_pkg::ELB_MAX_FW_REGIONS;
  localparam int unsigned PW = AW - 12;  // page bits of the address space
  localparam int unsigned RW = elb_pkg::ELB_FW_REGION_W;
  localparam int unsigned TW = elb_pkg::ELB_FW_PAGE_W;  // page bits in the registers
  localparam int unsigned GB = elb_pkg::gran_bytes(CFG);
  localparam longint unsigned LAST_PAGE = (64'(1) << PW) - 1;

  // Case classes that must be hit
  typedef enum int unsigned {
    C_ALLOW,
    C_DENY_PERM,
    C_DENY_SEC,
    C_DENY_NONE,
    C_BASE_EDGE,
    C_LIMIT_EDGE,
    C_OUTSIDE_EDGE,
    C_OVERLAP,
    C_SPACE_END,
    C_INVERTED,
    C_BASE_ABOVE,
    C_LIMIT_ABOVE,
    C_REGION0,
    C_NUM
  } case_e;

  logic                                       clk = 1'b0;
  logic                                       rst_n = 1'b0;
  elb_pkg::elb_fw_cfg_t                       fw;
  logic                 [NP-1:0][1:0][AW-1:0] addr;
  logic                 [NP-1:0][1:0][   2:0] prot;
  logic                 [NP-1:0][1:0]         deny;
  logic                 [NP-1:0][1:0][RW-1:0] region;
  int unsigned                                n_case       [C_NUM];
  int unsigned                                n_check;
  int unsigned                                n_fail;
  longint unsigned                            anchor       [    3];

  always #(HALF_PERIOD * 1ps) clk = ~clk;

  for (genvar p = 0; p < NP; p++) begin : g_port
    for (genvar d = 0; d < 2; d++) begin : g_dir
      elb_port_fw #(
          .CFG     (CFG),
          .PORT_IDX(p),
          .WRITE   (d)
      ) u_fw (
          .clk     (clk),
          .rst_n   (rst_n),
          .fw_i    (fw),
          .addr_i  (addr[p][d]),
          .prot_i  (prot[p][d]),
          .deny_o  (deny[p][d]),
          .region_o(region[p][d])
      );
    end
  end

  // ---- Reference decision ----
  function automatic bit holds(int unsigned r, longint unsigned pg);
    return fw.region[r].en && pg >= 64'(fw.region[r].base) && pg <= 64'(fw.region[r].limit);
  endfunction

  function automatic void decide(input int unsigned p, input bit w, input logic [AW-1:0] a,
                                 input logic [2:0] pr, output bit dn, output int unsigned rg,
                                 output int unsigned n_hold);
    longint unsigned pg;
    bit found;
    pg = 64'(a) >> 12;
    rg = 0;
    found = 0;
    n_hold = 0;
    for (int r = int'(NR) - 1; r >= 1; r--) begin
      if (!holds(r, pg)) continue;
      n_hold++;
      if (!found) rg = r;
      found = 1;
    end
    if (!found) found = fw.region[0].en;
    if (!found) begin
      dn = 1;
      return;
    end
    dn = !(w ? fw.region[rg].wr[p] : fw.region[rg].rd[p]) || (fw.region[rg].sec && pr[1]);
  endfunction

  // ---- Stimulus ----
  function automatic longint unsigned rnd64();
    return {$urandom(), $urandom()};
  endfunction

  function automatic longint unsigned near(longint unsigned pg);
    longint unsigned v;
    v = pg + 64'($urandom_range(12));
    return (v > LAST_PAGE) ? LAST_PAGE : v;
  endfunction

  task automatic random_table();
    anchor[0] = 0;
    anchor[1] = rnd64() & LAST_PAGE;
    anchor[2] = LAST_PAGE - 15;
    for (int unsigned r = 0; r < MAXR; r++) begin
      int unsigned kind;
      longint unsigned lo, hi;
      fw.region[r].en = ($urandom_range(3) != 0);
      fw.region[r].sec = 1'($urandom_range(1));
      fw.region[r].lock = 1'($urandom_range(1));
      fw.region[r].rd = 8'($urandom());
      fw.region[r].wr = 8'($urandom());
      lo = near(anchor[$urandom_range(2)]);
      hi = lo + 64'($urandom_range(4));
      kind = $urandom_range(15);
      if (r >= 1 && r < NR) begin
        case (kind)
          0: begin  // adjacent above the region below
            lo = 64'(fw.region[r-1].limit) + 1;
            hi = lo + 64'($urandom_range(3));
          end
          1, 2: begin  // overlapping the region below
            lo = 64'(fw.region[r-1].base) + 64'($urandom_range(2));
            hi = 64'(fw.region[r-1].limit) + 64'($urandom_range(2));
          end
          3: begin  // LIMIT below BASE
            hi = lo;
            lo = lo + 1 + 64'($urandom_range(3));
          end
          4: lo = lo | (64'(1) << (PW + $urandom_range(TW - PW - 1)));  // base above the space
          5: hi = hi | (64'(1) << (PW + $urandom_range(TW - PW - 1)));  // limit above the space
          6: begin  // the whole space
            lo = 0;
            hi = LAST_PAGE;
          end
          7: hi = LAST_PAGE;  // up to the last page
          default: ;
        endcase
      end else begin
        lo = rnd64();  // region 0 and the regions beyond the configuration: not looked at
        hi = rnd64();
        if (r >= NR) fw.region[r].en = 1'($urandom_range(1));
      end
      fw.region[r].base  = TW'(lo);
      fw.region[r].limit = TW'(hi);
    end
    fw.region[0].en = ($urandom_range(5) != 0);
    fw.fault_ue = 1'($urandom_range(1));
    fw.log_clr = 1'b0;
    fw.lock_ign = 1'b0;
  endtask

  // An address for a lane: a region's edge pages, the pages beside them, the space's ends, or
  // random; offset bits random (inside the granule for the granule edges).
  function automatic logic [AW-1:0] pick_addr(output bit edge_kind);
    int unsigned r, k;
    longint unsigned pg, off;
    r = $urandom_range(NR - 1);
    k = $urandom_range(9);
    edge_kind = 0;
    off = 64'($urandom_range(GB - 1));
    case (k)
      0: pg = 64'(fw.region[r].base);
      1: begin
        pg  = 64'(fw.region[r].base);
        off = 4096 - 64'(GB) + off;
      end
      2: pg = 64'(fw.region[r].limit);
      3: begin
        pg  = 64'(fw.region[r].limit);
        off = 4096 - 64'(GB) + off;
      end
      4: begin
        pg  = 64'(fw.region[r].base) - 1;
        off = 4096 - 64'(GB) + off;
      end
      5: pg = 64'(fw.region[r].limit) + 1;
      6: begin
        pg  = LAST_PAGE;
        off = 4096 - 64'(GB) + off;
      end
      7: pg = near(anchor[$urandom_range(2)]);
      8: pg = 0;
      default: begin
        pg  = rnd64();
        off = 64'($urandom_range(4095));
      end
    endcase
    edge_kind = (k <= 5);
    return AW'((pg << 12) | off);
  endfunction

  // Which case classes a check hits.
  task automatic count(int unsigned p, bit w, logic [AW-1:0] a, logic [2:0] pr, bit dn,
                       int unsigned rg, int unsigned n_hold);
    longint unsigned pg;
    pg = 64'(a) >> 12;
    if (!dn) n_case[C_ALLOW]++;
    else if (rg == 0 && !fw.region[0].en && n_hold == 0) n_case[C_DENY_NONE]++;
    else if (fw.region[rg].sec && pr[1] && (w ? fw.region[rg].wr[p] : fw.region[rg].rd[p]))
      n_case[C_DENY_SEC]++;
    else n_case[C_DENY_PERM]++;
    if (rg != 0 && pg == 64'(fw.region[rg].base)) n_case[C_BASE_EDGE]++;
    if (rg != 0 && pg == 64'(fw.region[rg].limit)) n_case[C_LIMIT_EDGE]++;
    if (n_hold >= 2) n_case[C_OVERLAP]++;
    if (pg == LAST_PAGE) n_case[C_SPACE_END]++;
    if (rg == 0 && fw.region[0].en) n_case[C_REGION0]++;
    for (int unsigned r = 1; r < NR; r++) begin
      if (!fw.region[r].en) continue;
      if (pg + 1 == 64'(fw.region[r].base) || pg == 64'(fw.region[r].limit) + 1)
        n_case[C_OUTSIDE_EDGE]++;
      if (fw.region[r].limit < fw.region[r].base && pg >= 64'(fw.region[r].limit) &&
          pg <= 64'(fw.region[r].base))
        n_case[C_INVERTED]++;
      if (64'(fw.region[r].base) > LAST_PAGE) n_case[C_BASE_ABOVE]++;
      if (64'(fw.region[r].limit) > LAST_PAGE && pg >= 64'(fw.region[r].base))
        n_case[C_LIMIT_ABOVE]++;
    end
  endtask

  initial begin
    done_o  = 1'b0;
    n_check = 0;
    n_fail  = 0;
    foreach (n_case[i]) n_case[i] = 0;
    addr = '0;
    prot = '0;
    random_table();
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    for (int unsigned t = 0; t < TABLES; t++) begin
      random_table();
      for (int unsigned c = 0; c < PER_TABLE; c++) begin
        bit ek;
        for (int unsigned p = 0; p < NP; p++) begin
          for (int unsigned d = 0; d < 2; d++) begin
            addr[p][d] = pick_addr(ek);
            prot[p][d] = 3'($urandom());
          end
        end
        #(HALF_PERIOD * 1ps);
        for (int unsigned p = 0; p < NP; p++) begin
          for (int unsigned d = 0; d < 2; d++) begin
            bit dn;
            int unsigned rg, nh;
            decide(p, d[0], addr[p][d], prot[p][d], dn, rg, nh);
            count(p, d[0], addr[p][d], prot[p][d], dn, rg, nh);
            n_check++;
            if (deny[p][d] !== dn || (int'(region[p][d]) != rg)) begin
              n_fail++;
              if (n_fail <= 20)
                $display(
                    "port_fw %s: ERROR port %0d %s addr %0h prot %0d: %s %b region %0d, %s %0d %0d",
                    NAME,
                    p,
                    (d == 0) ? "read" : "write",
                    addr[p][d],
                    prot[p][d],
                    "deny",
                    deny[p][d],
                    region[p][d],
                    "expected",
                    dn,
                    rg
                );
            end
          end
        end
        @(posedge clk);
      end
    end
    for (int i = 0; i < C_NUM; i++) begin
      case_e c;
      c = case_e'(i);
      $display("port_fw %s: case %s hit %0d times", NAME, c.name(), n_case[i]);
      if (n_case[i] == 0) begin
        n_fail++;
        $display("port_fw %s: ERROR case %s never hit", NAME, c.name());
      end
    end
    $display("port_fw %s: %0d checks, %0d failures", NAME, n_check, n_fail);
    n_check_o = n_check;
    n_fail_o = n_fail;
    done_o = 1'b1;
  end
endmodule : tb_port_fw_env
