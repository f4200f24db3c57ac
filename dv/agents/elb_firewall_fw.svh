// elb_firewall_fw: firmware helpers of the address firewall, with the register layout of the
// register map's firewall rows typed in from the specification (so that the tests do not read
// it from the design's generated tables). Every region write goes over APB and into the
// reference model's mirror (elb_ref_firewall) the way the specification says the register
// takes it: at once, or not at all while the region or the whole table is locked (the write is
// then counted by the controller, and by the mirror). Also reads the violation log.
class elb_firewall_fw;
  // ---- Register layout (register map, "Address firewall", offsets 0xE00 to 0xF3F) ----
  localparam bit [11:0] REG_REGION = 12'hE00;  // region r at REG_REGION + r * REGION_STRIDE
  localparam int unsigned REGION_STRIDE = 16;
  localparam int unsigned OFS_BASE = 0;  // FW_BASE[r].PAGE[27:0]: first 4 KB page
  localparam int unsigned OFS_LIMIT = 4;  // FW_LIMIT[r].PAGE[27:0]: last 4 KB page, inclusive
  localparam int unsigned OFS_ATTR = 8;  // FW_ATTR[r]
  localparam int unsigned ATTR_EN = 0;
  localparam int unsigned ATTR_SEC = 1;
  localparam int unsigned ATTR_LOCK = 7;
  localparam int unsigned ATTR_RD = 16;  // 8 bits, one per port
  localparam int unsigned ATTR_WR = 24;  // 8 bits, one per port
  localparam int unsigned PAGE_W = 28;
  localparam bit [11:0] REG_CTRL = 12'hF00;  // FW_CTRL
  localparam int unsigned CTRL_LOCK = 0;
  localparam int unsigned CTRL_FAULT_UE = 8;
  localparam int unsigned CTRL_REGIONS = 16;  // 5 bits, read only
  localparam bit [11:0] REG_LOG_STATUS = 12'hF04;  // FW_LOG_STATUS.VALID[0], W1C
  localparam bit [11:0] REG_CNT = 12'hF08;  // FW_CNT
  localparam bit [11:0] REG_LOCK_CNT = 12'hF0C;  // FW_LOCK_CNT
  localparam bit [11:0] REG_FIRST = 12'hF10;  // ADDR_LO, ADDR_HI[7:0], INFO
  localparam bit [11:0] REG_LAST = 12'hF20;
  localparam int unsigned INFO_PORT = 0;  // 3 bits
  localparam int unsigned INFO_WRITE = 3;
  localparam int unsigned INFO_PROT = 4;  // 3 bits
  localparam int unsigned INFO_REGION = 8;  // 4 bits
  localparam int unsigned INFO_ID = 16;  // 16 bits
  localparam int unsigned LOG_ADDR_W = 40;
  // ---- Fault class FIREWALL (safety monitor fault table), kind FW_CTRL.FAULT_UE ----
  localparam int unsigned FLT_FIREWALL = 12;
  // Detection bound on an otherwise idle port: a read at most 7 cycles after the AR handshake,
  // a write at most 7 cycles after the last W handshake of the denied granule.
  localparam int unsigned DETECT_RD = 7;
  localparam int unsigned DETECT_WR = 7;

  elb_dv_cfg cfg;
  elb_fw fw;
  elb_ref_firewall m;
  int unsigned n_lock_writes;  // register writes the mirror expects the controller to ignore
  bit fault_ue;  // FW_CTRL.FAULT_UE as programmed

  function new(elb_dv_cfg c, elb_fw f, elb_ref_firewall model);
    cfg = c;
    fw = f;
    m = model;
    n_lock_writes = 0;
    fault_ue = 0;
  endfunction

  // Regions of a configuration (16 in vision_main, 8 in dashcam_lite).
  static function int unsigned regions_of(elb_dv_cfg c);
    return (c.num_ports > 2) ? 16 : 8;
  endfunction

  function bit [11:0] reg_of(int unsigned r, int unsigned ofs);
    return 12'(REG_REGION + r * REGION_STRIDE + ofs);
  endfunction

  // One register write of region r: into the mirror when the region takes writes (region 0 has
  // no base and limit: they read 0 and ignore writes).
  task wr_region(int unsigned r, int unsigned ofs, bit [31:0] v);
    fw.wr(reg_of(r, ofs), v);
    if (!m.writable(r)) begin
      n_lock_writes++;
      m.n_ignored++;
      return;
    end
    case (ofs)
      OFS_BASE:  if (r != 0) m.base_pg[r] = 64'(v[PAGE_W-1:0]);
      OFS_LIMIT: if (r != 0) m.limit_pg[r] = 64'(v[PAGE_W-1:0]);
      default: begin
        m.en[r] = v[ATTR_EN];
        m.sec_only[r] = v[ATTR_SEC];
        m.lock[r] = v[ATTR_LOCK];
        m.rd_perm[r] = v[ATTR_RD+:8];
        m.wr_perm[r] = v[ATTR_WR+:8];
      end
    endcase
  endtask

  // FW_ATTR value (RD and WR hold 8 bits whatever the port count).
  function bit [31:0] attr(bit en, bit [7:0] rd, bit [7:0] wr, bit sec_only, bit lock);
    return (32'(en) << ATTR_EN) | (32'(sec_only) << ATTR_SEC) | (32'(lock) << ATTR_LOCK) |
        (32'(rd) << ATTR_RD) | (32'(wr) << ATTR_WR);
  endfunction

  // Programs region r in the specification's order: base, limit, then the attributes with EN
  // (pages are 4 KB page numbers, permissions one bit per port). Region 0: attributes only.
  task set_region(int unsigned r, bit en, bit [63:0] base_pg, bit [63:0] limit_pg, bit [7:0] rd,
                  bit [7:0] wr, bit sec_only);
    if (r != 0) begin
      wr_region(r, OFS_BASE, 32'(base_pg));
      wr_region(r, OFS_LIMIT, 32'(limit_pg));
    end
    wr_region(r, OFS_ATTR, attr(en, rd, wr, sec_only, 0));
  endtask

  // Sets region r's lock bit with its present attributes.
  task lock_region(int unsigned r);
    wr_region(r, OFS_ATTR, attr(m.en[r], m.rd_perm[r], m.wr_perm[r], m.sec_only[r], 1));
  endtask

  // One write of FW_CTRL: ignored and counted under the global lock.
  task wr_ctrl(bit lock, bit ue);
    fw.wr(REG_CTRL, (32'(lock) << CTRL_LOCK) | (32'(ue) << CTRL_FAULT_UE));
    if (m.glock) begin
      n_lock_writes++;
      m.n_ignored++;
      return;
    end
    m.glock  = lock;
    fault_ue = ue;
  endtask

  task lock_all();
    wr_ctrl(1, fault_ue);
  endtask

  task set_fault_ue(bit ue);
    wr_ctrl(m.glock, ue);
  endtask

  // Reads region r back: every field against the mirror (an error per mismatch); region 0's
  // base and limit read 0.
  task check_region(int unsigned r, string what);
    bit [31:0] v  [3];
    bit [31:0] exp[3];
    fw.rd(reg_of(r, OFS_BASE), v[0]);
    fw.rd(reg_of(r, OFS_LIMIT), v[1]);
    fw.rd(reg_of(r, OFS_ATTR), v[2]);
    exp[0] = (r == 0) ? 0 : 32'(m.base_pg[r]);
    exp[1] = (r == 0) ? 0 : 32'(m.limit_pg[r]);
    exp[2] = attr(m.en[r], m.rd_perm[r], m.wr_perm[r], m.sec_only[r], m.lock[r]);
    if (v[0] != exp[0] || v[1] != exp[1] || v[2] != exp[2])
      fw.error($sformatf(
               "%s: region %0d reads base %08h limit %08h attr %08h, expected %08h %08h %08h",
               what,
               r,
               v[0],
               v[1],
               v[2],
               exp[0],
               exp[1],
               exp[2]
               ));
  endtask

  // FW_CTRL against the mirror: lock, fault kind, region count; FAULT_CLASS bit 12.
  task check_ctrl(string what);
    bit [31:0] v, c;
    fw.rd(REG_CTRL, v);
    fw.rd(elb_reg_pkg::ELB_REG_FAULT_CLASS_OFFSET, c);
    if (v[CTRL_LOCK] != m.glock || v[CTRL_FAULT_UE] != fault_ue ||
        int'(v[CTRL_REGIONS+:5]) != m.n_regions || c[FLT_FIREWALL] != fault_ue)
      fw.error($sformatf(
               "%s: FW_CTRL %08h, FAULT_CLASS %08h; expected lock %0d, fault kind %0d, %0d regions",
               what,
               v,
               c,
               m.glock,
               fault_ue,
               m.n_regions
               ));
  endtask

  // Reset state: every region against the mirror's reset state, the log empty.
  task check_reset_state();
    elb_firewall_rec f, l;
    int unsigned n;
    for (int unsigned r = 0; r < m.n_regions; r++) check_region(r, "reset state");
    check_ctrl("reset state");
    read_log(f, l, n);
    if (n != 0 || f.valid || l.valid)
      fw.error($sformatf("reset state: violation log holds %0d, first %s", n, f.sprint()));
  endtask

  task read_rec(bit [11:0] a, bit valid, output elb_firewall_rec rec);
    bit [31:0] lo, hi, info;
    rec = new();
    fw.rd(a, lo);
    fw.rd(a + 12'd4, hi);
    fw.rd(a + 12'd8, info);
    rec.valid = valid;
    rec.write = info[INFO_WRITE];
    rec.port = int'(info[INFO_PORT+:3]);
    rec.prot = info[INFO_PROT+:3];
    rec.region = int'(info[INFO_REGION+:4]);
    rec.id = info[INFO_ID+:16];
    rec.addr = {24'h0, hi[7:0], lo};
  endtask

  // FW_LOG_STATUS.VALID, the first and last records and FW_CNT.
  task read_log(output elb_firewall_rec first, output elb_firewall_rec last,
                output int unsigned cnt);
    bit [31:0] v;
    fw.rd(REG_LOG_STATUS, v);
    read_rec(REG_FIRST, v[0], first);
    read_rec(REG_LAST, v[0], last);
    fw.rd(REG_CNT, v);
    cnt = v;
  endtask

  task clear_log();
    fw.wr(REG_LOG_STATUS, 32'h1);
    m.clear_log();
  endtask

  task lock_count(output int unsigned n);
    bit [31:0] v;
    fw.rd(REG_LOCK_CNT, v);
    n = v;
  endtask

  // Violations FW_CNT adds for burst t: one per denied granule access of the split.
  function int unsigned log_count_of(elb_axi_txn t);
    int unsigned n;
    n = 0;
    foreach (t.fw_ok[i]) if (!t.fw_ok[i]) n++;
    return n;
  endfunction

  // The record describes the denied granule access i of burst t.
  function bit rec_is_piece(elb_firewall_rec rec, elb_axi_txn t, int unsigned i);
    bit [63:0] amask;
    amask = (64'(1) << LOG_ADDR_W) - 1;
    return rec.valid && rec.port == t.port && rec.id == 16'(t.id) && rec.write == t.write &&
        rec.prot == t.prot && rec.region == t.fw_region[i] && rec.addr == (t.fw_addr[i] & amask);
  endfunction

  // The record is burst t's first (last = 0) or last (last = 1) denied granule access.
  function bit rec_is(elb_firewall_rec rec, elb_axi_txn t, bit last);
    int k;
    k = -1;
    foreach (t.fw_ok[i]) begin
      if (t.fw_ok[i]) continue;
      k = i;
      if (!last) break;
    end
    if (k < 0) return 0;
    return rec_is_piece(rec, t, k);
  endfunction

  // Core cycle of the cause of t's first denial, the first core-clock edge after the AR
  // handshake of a read, or after the last W handshake of the first denied access of a write
  // (its W beats come before the later accesses' beats), and the detection bound from it.
  function longint unsigned cause_cycle(elb_axi_txn t);
    longint unsigned ps;
    int unsigned n;
    n = 0;
    foreach (t.fw_ok[i]) begin
      n += t.fw_beats[i];
      if (!t.fw_ok[i]) break;
    end
    ps = t.t_addr;
    if (t.write) ps = (n > 0 && n <= t.t_wbeat.size()) ? t.t_wbeat[n-1] : t.t_done;
    return (ps + cfg.core_ps / 2 - 1) / cfg.core_ps;
  endfunction

  function int unsigned detect_bound(elb_axi_txn t);
    return t.write ? DETECT_WR : DETECT_RD;
  endfunction
endclass
