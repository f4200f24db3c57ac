// elb_ref_firewall: the reference model's mirror of the per-region address firewall of the port
// front ends (architecture, "Per-region address firewalls"). The test programs the regions
// through the firmware model (elb_firewall_fw), which updates this mirror as the specification
// says the registers take the write (at once; ignored while the region or the table is locked).
// decide() takes every granule a burst touches: the highest-numbered enabled region containing
// the granule decides (region 0 covers everything), by the read or write permission of the
// port and, for a secure-only region, by AxPROT[1] (a non-secure access is denied). Addresses
// are compared in 4 KB pages. The mirror also keeps the violation log the controller should
// show: the count of denied granule accesses and bursts and the denied bursts in handshake
// order. A granule at or above the capacity is a decode error, never a firewall violation.
class elb_ref_firewall;
  localparam int unsigned MAX_REGIONS = 16;
  localparam int unsigned PAGE_SHIFT = 12;

  int unsigned n_regions;
  int unsigned n_ports;
  bit en[MAX_REGIONS];
  bit [63:0] base_pg[MAX_REGIONS];  // first 4 KB page of the region
  bit [63:0] limit_pg[MAX_REGIONS];  // last 4 KB page of the region (inclusive)
  bit [7:0] rd_perm[MAX_REGIONS];  // read permission per port
  bit [7:0] wr_perm[MAX_REGIONS];  // write permission per port
  bit sec_only[MAX_REGIONS];  // secure-only: non-secure accesses denied
  bit lock[MAX_REGIONS];  // region locked until reset
  bit glock;  // whole table locked until reset
  int unsigned n_ignored;  // register writes ignored because of a lock

  // Denials the scoreboard saw, in address-handshake order
  elb_axi_txn denied_q[$];
  int unsigned n_denied_gran;
  int unsigned n_denied_burst;
  int unsigned n_allowed_gran;

  function new(int unsigned regions, int unsigned ports);
    n_regions = regions;
    n_ports   = ports;
    if (regions > MAX_REGIONS || regions == 0)
      $fatal(1, "ELB_TB_ERROR: firewall model: %0d regions (1 to %0d)", regions, MAX_REGIONS);
    reset();
  endfunction

  // Reset state: region 0 enabled and allowing every access of every port, the others
  // disabled; nothing locked; the violation log empty.
  function void reset();
    for (int unsigned r = 0; r < MAX_REGIONS; r++) begin
      en[r] = 0;
      base_pg[r] = '0;
      limit_pg[r] = '0;
      rd_perm[r] = '0;
      wr_perm[r] = '0;
      sec_only[r] = 0;
      lock[r] = 0;
    end
    en[0] = 1;
    rd_perm[0] = '1;
    wr_perm[0] = '1;
    glock = 0;
    n_ignored = 0;
    clear_log();
  endfunction

  function void clear_log();
    denied_q.delete();
    n_denied_gran  = 0;
    n_denied_burst = 0;
    n_allowed_gran = 0;
  endfunction

  // Region r's registers take a write (not locked, by region or globally).
  function bit writable(int unsigned r);
    return !glock && !lock[r];
  endfunction

  // Region r contains the page of byte address a (region 0: every address).
  function bit contains(int unsigned r, bit [63:0] a);
    bit [63:0] pg;
    if (r == 0) return 1;
    pg = a >> PAGE_SHIFT;
    return en[r] && pg >= base_pg[r] && pg <= limit_pg[r];
  endfunction

  // The region that decides byte address a: the highest-numbered enabled region containing it.
  function int unsigned region_of(bit [63:0] a);
    for (int r = int'(n_regions) - 1; r > 0; r--) if (contains(r, a)) return r;
    return 0;
  endfunction

  // Decision of one granule (any byte address in it) for an access of port p.
  function bit allowed(int unsigned p, bit write, bit nonsec, bit [63:0] a,
                       output int unsigned region);
    region = region_of(a);
    if (!en[region]) return 0;
    if (sec_only[region] && nonsec) return 0;
    return write ? wr_perm[region][p] : rd_perm[region][p];
  endfunction

  // The granule accesses of burst t in the split's order (port specification, "Burst split",
  // "Walk"): runs of consecutive beats in one granule, at most gran_bytes beats each (a WRAP
  // burst from an address inside a granule visits that granule twice, first and last); the
  // address of each access's first beat (AxADDR for the first).
  static function void accesses(elb_axi_txn t, int unsigned gran_bytes, ref bit [63:0] first[$],
                                ref int unsigned nbeats[$]);
    bit [63:0] g_prev;
    int unsigned run;
    first.delete();
    nbeats.delete();
    run = 0;
    g_prev = '0;
    for (int unsigned n = 0; n < t.beats(); n++) begin
      bit [63:0] a, g;
      a = elb_axi_burst::beat_addr(t, n);
      g = (a / 64'(gran_bytes)) * 64'(gran_bytes);
      if (n == 0 || g != g_prev || run == gran_bytes) begin
        first.push_back(a);
        nbeats.push_back(0);
        run = 0;
      end
      run++;
      nbeats[$]++;
      g_prev = g;
    end
  endfunction

  // Decides every granule access of burst t (fills t.fw_*) and logs a denied burst. A granule at
  // or above the capacity is a decode error and never a firewall violation.
  function void decide(elb_axi_txn t, elb_dv_cfg cfg);
    bit [63:0] fa[$];
    accesses(t, cfg.gran_bytes, fa, t.fw_beats);
    t.fw_gran.delete();
    t.fw_addr.delete();
    t.fw_region.delete();
    t.fw_ok.delete();
    foreach (fa[i]) begin
      int unsigned r;
      bit ok;
      bit [63:0] ga;
      ga = (fa[i] / 64'(cfg.gran_bytes)) * 64'(cfg.gran_bytes);
      ok = allowed(t.port, t.write, t.nonsecure(), ga, r);
      if (cfg.is_decerr(ga)) ok = 1;
      t.fw_gran.push_back(ga);
      t.fw_addr.push_back(fa[i]);
      t.fw_region.push_back(r);
      t.fw_ok.push_back(ok);
      if (ok) n_allowed_gran++;
      else n_denied_gran++;
    end
    if (t.fw_any_denied()) begin
      n_denied_burst++;
      denied_q.push_back(t);
    end
  endfunction

  function string sprint_region(int unsigned r);
    return $sformatf(
        "region %0d: en %0d pages %0h..%0h rd %02h wr %02h secure-only %0d lock %0d",
        r,
        en[r],
        base_pg[r],
        limit_pg[r],
        rd_perm[r],
        wr_perm[r],
        sec_only[r],
        lock[r]
    );
  endfunction
endclass
