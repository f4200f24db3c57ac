// elb_cov_firewall: functional coverage of the address firewall's decisions, sampled by the
// scoreboard for every granule of every burst at its address handshake (the reference model's
// decision): deciding region, port, secure or non-secure, read or write, allowed or denied, and
// where in its region the granule lies (first 4 KB page, last page, inside); per burst, how
// many regions decide its granules. Regions are on 4 KB boundaries and no legal AXI burst
// crosses a 4 KB boundary, so every legal burst is decided by one region: the bins of several
// regions per burst and of a burst with allowed and denied granules cannot be hit (they stay
// as checks that the model's per-granule decision agrees). Plain crosses only.
class elb_cov_firewall;
  int unsigned region;
  int unsigned port;
  bit nonsec;
  bit write;
  bit ok;
  int unsigned where;  // 0 inside its region, 1 first page, 2 last page, 3 a one-page region
  int unsigned n_regions;  // regions deciding one burst
  bit mixed;  // a burst with allowed and denied granules

  covergroup cg_fw_gran;
    cp_region: coverpoint region {bins r[] = {[0 : 15]};}
    cp_port: coverpoint port {bins p[] = {[0 : 7]};}
    cp_sec: coverpoint nonsec {bins secure = {0}; bins nonsecure = {1};}
    cp_dir: coverpoint write {bins rd = {0}; bins wr = {1};}
    cp_ok: coverpoint ok {bins denied = {0}; bins allowed = {1};}
    cp_edge: coverpoint where {
      bins interior = {0}; bins first_page = {1}; bins last_page = {2}; bins one_page = {3};
    }
    x_region_ok: cross cp_region, cp_ok;
    x_region_dir: cross cp_region, cp_dir;
    x_port_ok: cross cp_port, cp_ok;
    x_sec_ok: cross cp_sec, cp_ok;
    x_dir_ok: cross cp_dir, cp_ok;
    x_dir_sec_ok: cross cp_dir, cp_sec, cp_ok;
    x_edge_ok: cross cp_edge, cp_ok;
  endgroup

  covergroup cg_fw_burst;
    cp_span: coverpoint n_regions {bins one = {1}; bins several = {[2 : 16]};}
    cp_mixed: coverpoint mixed {bins uniform = {0}; bins mixed = {1};}
  endgroup

  function new();
    cg_fw_gran  = new;
    cg_fw_burst = new;
  endfunction

  function void sample_burst(elb_axi_txn t, elb_ref_firewall m);
    int unsigned seen[int unsigned];
    bit any_ok, any_denied;
    any_ok = 0;
    any_denied = 0;
    foreach (t.fw_gran[i]) begin
      bit [63:0] pg;
      region = t.fw_region[i];
      port = t.port;
      nonsec = t.nonsecure();
      write = t.write;
      ok = t.fw_ok[i];
      pg = t.fw_gran[i] >> m.PAGE_SHIFT;
      where = 0;
      if (region != 0) begin
        if (pg == m.base_pg[region]) where |= 1;
        if (pg == m.limit_pg[region]) where |= 2;
      end
      cg_fw_gran.sample();
      seen[region] = 1;
      if (ok) any_ok = 1;
      else any_denied = 1;
    end
    n_regions = seen.num();
    mixed = any_ok && any_denied;
    cg_fw_burst.sample();
  endfunction
endclass
