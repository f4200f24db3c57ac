// elb_firewall_fw: firmware helpers of the address firewall, with the register layout of the
// register map's firewall rows typed in from the specification (so that the tests do not read
// it from the design's generated tables). Every region write goes over APB and into the
// reference model's mirror (elb_ref_firewall) the way the specification says the register
// takes it: at once, or not at all while the region or the whole table is locked (the write is
// then counted by the controller, and by the mirror). Also reads the violation log.
class elb_firewall_fw;
  // ---- Register layout (register map, firewall rows) ----
  localparam bit [11:0] REG_REGION = 12'hE00;  // region r at REG_REGION + r * REGION_STRIDE
  localparam int unsigned REGION_STRIDE = 16;
  localparam int unsigned OFS_BASE = 0;  // BASE: first 4 KB page
  localparam int unsigned OFS_LIMIT = 4;  // LIMIT: last 4 KB page
  localparam int unsigned OFS_PERM = 8;  // PERM: RD[7:0], WR[15:8] per port
  localparam int unsigned OFS_CTRL = 12;  // CTRL: EN[0], SECURE[1], LOCK[2]
  localparam int unsigned CTRL_EN = 0;
  localparam int unsigned CTRL_SECURE = 1;
  localparam int unsigned CTRL_LOCK = 2;
  localparam bit [11:0] REG_CTRL = 12'hF00;  // LOCK_ALL[0]
  localparam bit [11:0] REG_VIOL_CNT = 12'hF04;
  localparam bit [11:0] REG_LOCK_CNT = 12'hF08;  // writes ignored under a lock
  localparam bit [11:0] REG_LOG_CLEAR = 12'hF0C;
  localparam bit [11:0] REG_FIRST = 12'hF10;  // ADDR_LO, ADDR_HI, INFO
  localparam bit [11:0] REG_LAST = 12'hF20;
  localparam int unsigned INFO_VALID = 31;
  localparam int unsigned INFO_WRITE = 30;
  localparam int unsigned INFO_PORT = 24;  // 3 bits
  localparam int unsigned INFO_REGION = 16;  // 4 bits
  localparam int unsigned INFO_ID = 0;  // 8 bits
  localparam int unsigned CNT_W = 32;
  // ---- Fault class (safety monitor fault table) ----
  localparam int unsigned FLT_FIREWALL = 12;
  localparam bit FLT_FIREWALL_UE = 0;
  // Detection bound (core cycles from the address handshake for a read, from the last W
  // handshake of the denied granule for a write) on an otherwise idle port.
  localparam int unsigned DETECT_RD = 6;
  localparam int unsigned DETECT_WR = 6;

  elb_dv_cfg cfg;
  elb_fw fw;
  elb_ref_firewall m;
  int unsigned n_lock_writes;  // register writes the mirror expects the controller to ignore

  function new(elb_dv_cfg c, elb_fw f, elb_ref_firewall model);
    cfg = c;
    fw = f;
    m = model;
    n_lock_writes = 0;
  endfunction

  // Regions of a configuration (16 in vision_main, 8 in dashcam_lite).
  static function int unsigned regions_of(elb_dv_cfg c);
    return (c.num_ports > 2) ? 16 : 8;
  endfunction

  function bit [11:0] reg_of(int unsigned r, int unsigned ofs);
    return 12'(REG_REGION + r * REGION_STRIDE + ofs);
  endfunction

  // One register write of region r: into the mirror when the region takes writes.
  task wr_region(int unsigned r, int unsigned ofs, bit [31:0] v);
    fw.wr(reg_of(r, ofs), v);
    if (!m.writable(r)) begin
      n_lock_writes++;
      m.n_ignored++;
      return;
    end
    case (ofs)
      OFS_BASE:  m.base_pg[r] = 64'(v);
      OFS_LIMIT: m.limit_pg[r] = 64'(v);
      OFS_PERM: begin
        m.rd_perm[r] = v[7:0];
        m.wr_perm[r] = v[15:8];
      end
      default: begin
        m.en[r] = v[CTRL_EN];
        m.sec_only[r] = v[CTRL_SECURE];
        if (v[CTRL_LOCK]) m.lock[r] = 1;
      end
    endcase
  endtask

  // Programs every field of region r (pages are 4 KB page numbers; permissions per port).
  task set_region(int unsigned r, bit en, bit [63:0] base_pg, bit [63:0] limit_pg, bit [7:0] rd,
                  bit [7:0] wr, bit sec_only);
    bit [7:0] pmask;
    pmask = 8'((1 << cfg.num_ports) - 1);
    wr_region(r, OFS_BASE, 32'(base_pg));
    wr_region(r, OFS_LIMIT, 32'(limit_pg));
    wr_region(r, OFS_PERM, {16'h0, wr & pmask, rd & pmask});
    wr_region(r, OFS_CTRL, (32'(en) << CTRL_EN) | (32'(sec_only) << CTRL_SECURE));
  endtask

  task lock_region(int unsigned r);
    wr_region(
        r, OFS_CTRL,
        (32'(m.en[r]) << CTRL_EN) | (32'(m.sec_only[r]) << CTRL_SECURE) | (32'(1) << CTRL_LOCK));
  endtask

  task lock_all();
    fw.wr(REG_CTRL, 32'h1);
    m.glock = 1;
  endtask

  // Reads region r back: every field against the mirror (an error per mismatch).
  task check_region(int unsigned r, string what);
    bit [31:0] v[4];
    bit [7:0] pmask;
    pmask = 8'((1 << cfg.num_ports) - 1);
    fw.rd(reg_of(r, OFS_BASE), v[0]);
    fw.rd(reg_of(r, OFS_LIMIT), v[1]);
    fw.rd(reg_of(r, OFS_PERM), v[2]);
    fw.rd(reg_of(r, OFS_CTRL), v[3]);
    if (64'(v[0]) != m.base_pg[r] || 64'(v[1]) != m.limit_pg[r] ||
        v[2][7:0] != (m.rd_perm[r] & pmask) || v[2][15:8] != (m.wr_perm[r] & pmask) ||
        v[3][CTRL_EN] != m.en[r] || v[3][CTRL_SECURE] != m.sec_only[r] ||
        v[3][CTRL_LOCK] != m.lock[r])
      fw.error($sformatf(
               "%s: region %0d reads %08h %08h %08h %08h, expected %s",
               what,
               r,
               v[0],
               v[1],
               v[2],
               v[3],
               m.sprint_region(
                   r
               )
               ));
  endtask

  // Reset state: every region against the mirror's reset state, the log empty.
  task check_reset_state();
    elb_firewall_rec f, l;
    int unsigned n;
    for (int unsigned r = 0; r < m.n_regions; r++) check_region(r, "reset state");
    read_log(f, l, n);
    if (n != 0 || f.valid || l.valid)
      fw.error($sformatf("reset state: violation log holds %0d, first %s", n, f.sprint()));
  endtask

  task read_rec(bit [11:0] a, output elb_firewall_rec rec);
    bit [31:0] lo, hi, info;
    rec = new();
    fw.rd(a, lo);
    fw.rd(a + 12'd4, hi);
    fw.rd(a + 12'd8, info);
    rec.valid = info[INFO_VALID];
    rec.write = info[INFO_WRITE];
    rec.port = int'(info[INFO_PORT+:3]);
    rec.region = int'(info[INFO_REGION+:4]);
    rec.id = info[INFO_ID+:8];
    rec.addr = {hi, lo};
  endtask

  task read_log(output elb_firewall_rec first, output elb_firewall_rec last,
                output int unsigned cnt);
    bit [31:0] v;
    read_rec(REG_FIRST, first);
    read_rec(REG_LAST, last);
    fw.rd(REG_VIOL_CNT, v);
    cnt = v;
  endtask

  task clear_log();
    fw.wr(REG_LOG_CLEAR, 32'h1);
    m.clear_log();
  endtask

  task lock_count(output int unsigned n);
    bit [31:0] v;
    fw.rd(REG_LOCK_CNT, v);
    n = v;
  endtask

  // The address a record keeps for burst t whose first denied granule is ga.
  function bit rec_addr_match(elb_firewall_rec rec, elb_axi_txn t, bit [63:0] ga);
    return rec.addr == ga;
  endfunction

  // Violations the count adds for burst t (one per denied granule).
  function int unsigned log_count_of(elb_axi_txn t);
    int unsigned n;
    n = 0;
    foreach (t.fw_ok[i]) if (!t.fw_ok[i]) n++;
    return n;
  endfunction

  function int unsigned sat_count(int unsigned n);
    if (CNT_W < 32 && n >= (1 << CNT_W)) return (1 << CNT_W) - 1;
    return n;
  endfunction

  // Core cycle of the cause of t's denial and the detection bound from it.
  function longint unsigned cause_cycle(elb_axi_txn t);
    longint unsigned ps;
    ps = t.write ? t.t_issue : t.t_addr;
    return (ps + cfg.core_ps / 2 - 1) / cfg.core_ps;
  endfunction

  function int unsigned detect_bound(elb_axi_txn t);
    return t.write ? DETECT_WR : DETECT_RD;
  endfunction
endclass
