// elb_dv_pkg: classes of the Elbe-DDRC top-level testbench (one class per included file):
// configuration, AXI and APB agents, firmware model, traffic profiles, reference model,
// scoreboard, performance monitor, coverage, environment and tests. The pin-level masters
// (modules) reach their agents through the registry at the end (g_axi_agent, g_apb_agent).
package elb_dv_pkg;
  localparam int unsigned DV_MAX_PORTS = 8;
  localparam int unsigned DV_DW_MAX = 256;
  localparam int unsigned DV_SW_MAX = DV_DW_MAX / 8;
  localparam longint unsigned T_INF = 64'hFFFF_FFFF_FFFF_FFFF;

  typedef bit [DV_DW_MAX-1:0] dv_data_t;
  typedef bit [DV_SW_MAX-1:0] dv_strb_t;

  // AXI response codes
  localparam bit [1:0] RESP_OKAY = 2'b00;
  localparam bit [1:0] RESP_EXOKAY = 2'b01;
  localparam bit [1:0] RESP_SLVERR = 2'b10;
  localparam bit [1:0] RESP_DECERR = 2'b11;

  // ECC state of a granule in the reference model (bit set)
  localparam int unsigned ST_VALID = 1;
  localparam int unsigned ST_POISON = 2;
  localparam int unsigned ST_UNKNOWN = 4;

  // Simulation time in ps, whatever the time unit of the caller.
  function automatic longint unsigned now_ps();
    return longint'($realtime / 1ps);
  endfunction

  // String choice (a conditional operator on string literals would pad them as bit vectors).
  function automatic string str_if(bit c, string a, string b);
    if (c) return a;
    return b;
  endfunction

  typedef class elb_scoreboard;
  typedef class elb_perf_mon;
  typedef class elb_cov_axi;

  `include "elb_dv_cfg.svh"
  `include "elb_mem_cmd.svh"
  `include "elb_dfi_ev.svh"
  `include "elb_axi_txn.svh"
  `include "elb_axi_burst.svh"
  `include "elb_ref_wrec.svh"
  `include "elb_ref_gran.svh"
  `include "elb_ref_model.svh"
  `include "elb_ref_secded.svh"
  `include "elb_ref_firewall.svh"
  `include "elb_ref_mg.svh"
  `include "elb_cov_axi.svh"
  `include "elb_cov_dfi.svh"
  `include "elb_cov_fault.svh"
  `include "elb_cov_ctl.svh"
  `include "elb_cov_ecc.svh"
  `include "elb_cov_firewall.svh"
  `include "elb_cov_race.svh"
  `include "elb_cov_crc.svh"
  `include "elb_cov_rhm.svh"
  `include "elb_perf_mon.svh"
  `include "elb_excl_resv.svh"
  `include "elb_scoreboard.svh"
  `include "elb_maint_log.svh"
  `include "elb_axi_agent.svh"
  `include "elb_apb_req.svh"
  `include "elb_apb_agent.svh"
  `include "elb_mr_calc.svh"
  `include "elb_fw.svh"
  `include "elb_firewall_rec.svh"
  `include "elb_firewall_fw.svh"
  `include "elb_traffic.svh"
  `include "elb_traffic_random.svh"
  `include "elb_traffic_raster.svh"
  `include "elb_traffic_block.svh"
  `include "elb_traffic_cpu.svh"
  `include "elb_traffic_mixw.svh"
  `include "elb_traffic_same_bank.svh"

  // Registry of the agents for the pin-level modules
  elb_axi_agent g_axi_agent[DV_MAX_PORTS];
  elb_apb_agent g_apb_agent;
  elb_cov_dfi g_env_cov_dfi;
  elb_cov_fault g_env_cov_fault;
  elb_cov_race g_env_cov_race;

  `include "elb_tb_env.svh"
  `include "elb_test_base.svh"
  `include "elb_test_smoke.svh"
  `include "elb_test_single_port_random.svh"
  `include "elb_test_all_ports_random.svh"
  `include "elb_test_reset_traffic.svh"
  `include "elb_test_random_init.svh"
  `include "elb_test_stream_rd.svh"
  `include "elb_test_idle_read_latency.svh"
  `include "elb_test_cam_mix.svh"
  `include "elb_test_partial_write.svh"
  `include "elb_test_raw_cross_port.svh"
  `include "elb_test_ecc_error.svh"
  `include "elb_test_display_latency.svh"

  `include "elb_test_excl_access.svh"
  `include "elb_test_decode_error.svh"
  `include "elb_test_read_timeout.svh"
  `include "elb_test_port_reset_async.svh"
  `include "elb_test_port_reset_parity.svh"
  `include "elb_test_stat_bytes.svh"
  `include "elb_test_display_latency_pw.svh"
  `include "elb_test_display_latency_bank.svh"
  `include "elb_test_apb_regs.svh"
  `include "elb_test_apply_restart.svh"
  `include "elb_test_init_mr.svh"
  `include "elb_test_init_paths.svh"
  // Scheduler datapath
  `include "elb_test_grouping.svh"
  `include "elb_test_closed_mix.svh"
  `include "elb_test_drain_read_wait.svh"
  `include "elb_test_col_rate.svh"
  // Refresh, ZQ, DFI update
  `include "elb_test_refresh.svh"
  `include "elb_test_dfi_update.svh"
  `include "elb_test_refresh_rmw.svh"
  // Power states and quiesce
  `include "elb_test_pwr_base.svh"
  `include "elb_test_power_down.svh"
  `include "elb_test_quiesce.svh"
  `include "elb_test_sr_r_backpressure.svh"
  `include "elb_test_power_corner.svh"
  // Port arbiter QoS
  `include "elb_test_min_bw.svh"
  `include "elb_test_interference.svh"
  // Safety monitor tests
  `include "elb_test_safety_base.svh"
  `include "elb_test_ca_parity_replay.svh"
  `include "elb_test_alert_b2b.svh"
  `include "elb_test_safety_corner.svh"
  `include "elb_test_recovery_start.svh"
  `include "elb_test_recovery_rmw.svh"
  `include "elb_test_recovery_rmw_pool.svh"
  `include "elb_test_alert_rd_lost.svh"
  `include "elb_test_recovery_scrub.svh"
  `include "elb_test_replay_no_bank_issue.svh"
  `include "elb_test_crc_no_bank_issue.svh"
  `include "elb_test_ref_alert_base.svh"
  `include "elb_test_ref_deadline_alerts.svh"
  `include "elb_test_ref_deadline_restarts.svh"
  `include "elb_test_ref_urgent_alerts.svh"
  `include "elb_test_ref_limit_rank1.svh"
  `include "elb_test_ref_trc.svh"
  `include "elb_test_wr_recovery.svh"
  `include "elb_test_ap_lockout_maint.svh"
  `include "elb_test_fault_inject.svh"
  `include "elb_test_fault_inject_data.svh"
  `include "elb_test_counters.svh"
  `include "elb_test_odt.svh"
  // ECC read-modify-write and scrubber
  `include "elb_test_ecc_base.svh"
  `include "elb_test_ecc_writeback.svh"
  `include "elb_test_rmw_ue.svh"
  `include "elb_test_rmw_mix.svh"
  `include "elb_test_scrub.svh"
  `include "elb_test_wb_newer_write.svh"
  `include "elb_test_replay_ecc_once.svh"
  // Training
  `include "elb_test_training.svh"
  // Fault detectors
  `include "elb_test_fault_detect.svh"
  // Self-test failure
  `include "elb_test_bist_fail.svh"
  // Address firewall
  `include "elb_test_firewall.svh"
  `include "elb_test_firewall_lock.svh"
  // One detector per DFI handshake, faults of both kinds, refresh paths (helpers of
  // fault_detect), CA parity alert during training, init grant timeout; write CRC
  `include "elb_test_dfi_tmo_once.svh"
  `include "elb_test_fault_both.svh"
  `include "elb_test_refresh_corner.svh"
  `include "elb_test_train_alert.svh"
  `include "elb_test_init_grant_timeout.svh"
  `include "elb_test_wr_crc_rate.svh"
  `include "elb_test_wr_crc_inject.svh"
  // Write CRC retry
  `include "elb_test_wr_crc_base.svh"
  `include "elb_test_wr_crc.svh"
  `include "elb_test_wr_crc_persist.svh"
  `include "elb_test_wr_crc_rd_hold.svh"
  `include "elb_test_wr_crc_race.svh"
  `include "elb_test_alert_power_down.svh"
  // Activation counting against row hammer
  `include "elb_test_rh_base.svh"
  `include "elb_test_row_hammer.svh"
  `include "elb_test_row_hammer_many.svh"
  `include "elb_test_row_hammer_race.svh"
  // Test selection by name (+TEST=<name>); null for an unknown name.
  function automatic elb_test_base create_test(string name, elb_tb_env env);
    elb_test_smoke t_smoke;
    elb_test_single_port_random t_spr;
    elb_test_all_ports_random t_apr;
    elb_test_reset_traffic t_rst;
    elb_test_random_init t_rin;
    elb_test_stream_rd t_str;
    elb_test_idle_read_latency t_irl;
    elb_test_cam_mix t_cam;
    elb_test_partial_write t_pw;
    elb_test_raw_cross_port t_raw;
    elb_test_ecc_error t_ecc;
    elb_test_display_latency t_dl;
    elb_test_excl_access t_exa;
    elb_test_decode_error t_dec;
    elb_test_read_timeout t_rto;
    elb_test_port_reset_async t_pra;
    elb_test_port_reset_parity t_prp;
    elb_test_stat_bytes t_sbytes;
    elb_test_display_latency_pw t_dlpw;
    elb_test_display_latency_bank t_dlbk;
    elb_test_apb_regs t_apb;
    elb_test_apply_restart t_aprs;
    elb_test_init_mr t_imr;
    elb_test_init_paths t_ipa;
    // Scheduler datapath
    elb_test_grouping t_grp;
    elb_test_closed_mix t_cmix;
    elb_test_drain_read_wait t_drw;
    elb_test_col_rate t_colr;
    elb_test_refresh t_ref;
    elb_test_dfi_update t_dfu;
    elb_test_refresh_rmw t_rrm;
    elb_test_power_down t_pd;
    elb_test_quiesce t_q;
    elb_test_sr_r_backpressure t_srb;
    elb_test_power_corner t_pwc;
    elb_test_ca_parity_replay t_cpr;
    elb_test_alert_b2b t_ab2b;
    elb_test_safety_corner t_sco;
    elb_test_recovery_start t_rcs;
    elb_test_recovery_rmw t_rcr;
    elb_test_recovery_rmw_pool t_rcrp;
    elb_test_alert_rd_lost t_ardl;
    elb_test_recovery_scrub t_rcsc;
    elb_test_replay_no_bank_issue t_rnbi;
    elb_test_crc_no_bank_issue t_cnbi;
    elb_test_ref_deadline_alerts t_rda;
    elb_test_ref_deadline_restarts t_rdr;
    elb_test_ref_urgent_alerts t_rua;
    elb_test_ref_limit_rank1 t_rlr;
    elb_test_ref_trc t_rtrc;
    elb_test_wr_recovery t_wrr;
    elb_test_ap_lockout_maint t_aplm;
    elb_test_fault_inject t_fi;
    elb_test_fault_inject_data t_fid;
    elb_test_counters t_cnt;
    elb_test_odt t_odt;
    // Port arbiter QoS
    elb_test_min_bw t_mbw;
    elb_test_interference t_intf;
    // ECC read-modify-write and scrubber
    elb_test_ecc_writeback t_ewb;
    elb_test_rmw_ue t_rue;
    elb_test_rmw_mix t_rmx;
    elb_test_scrub t_scr;
    elb_test_wb_newer_write t_wbn;
    elb_test_replay_ecc_once t_reo;
    // Training
    elb_test_training t_trn;
    // Fault detectors
    elb_test_fault_detect t_fd;
    // Self-test failure
    elb_test_bist_fail t_bf;
    // Address firewall
    elb_test_firewall t_fwl;
    elb_test_firewall_lock t_fwk;
    // One detector per DFI handshake, faults of both kinds, refresh paths, alert during training,
    // init grant timeout; write CRC
    elb_test_dfi_tmo_once t_dto;
    elb_test_fault_both t_fboth;
    elb_test_refresh_corner t_rco;
    elb_test_train_alert t_tal;
    elb_test_init_grant_timeout t_igt;
    elb_test_wr_crc_rate t_crcr;
    elb_test_wr_crc_inject t_crci;
    elb_test_wr_crc t_crc;
    elb_test_wr_crc_persist t_crcp;
    elb_test_wr_crc_rd_hold t_crch;
    elb_test_wr_crc_race t_crcx;
    elb_test_alert_power_down t_apd;
    // Activation counting against row hammer
    elb_test_row_hammer t_rh;
    elb_test_row_hammer_many t_rhm;
    elb_test_row_hammer_race t_rhr;
    case (name)
      "refresh": begin
        t_ref = new(env);
        return t_ref;
      end
      "dfi_update": begin
        t_dfu = new(env);
        return t_dfu;
      end
      "refresh_rmw": begin
        t_rrm = new(env);
        return t_rrm;
      end
      "smoke": begin
        t_smoke = new(env);
        return t_smoke;
      end
      "single_port_random": begin
        t_spr = new(env);
        return t_spr;
      end
      "all_ports_random": begin
        t_apr = new(env);
        return t_apr;
      end
      "reset_traffic": begin
        t_rst = new(env);
        return t_rst;
      end
      "random_init": begin
        t_rin = new(env);
        return t_rin;
      end
      "col_rate": begin
        t_colr = new(env);
        return t_colr;
      end
      "stream_rd": begin
        t_str = new(env);
        return t_str;
      end
      "idle_read_latency": begin
        t_irl = new(env);
        return t_irl;
      end
      "cam_mix": begin
        t_cam = new(env);
        return t_cam;
      end
      "partial_write": begin
        t_pw = new(env);
        return t_pw;
      end
      "raw_cross_port": begin
        t_raw = new(env);
        return t_raw;
      end
      "ecc_error": begin
        t_ecc = new(env);
        return t_ecc;
      end
      "display_latency": begin
        t_dl = new(env);
        return t_dl;
      end
      "excl_access": begin
        t_exa = new(env);
        return t_exa;
      end
      "decode_error": begin
        t_dec = new(env);
        return t_dec;
      end
      "read_timeout": begin
        t_rto = new(env);
        return t_rto;
      end
      "port_reset_async": begin
        t_pra = new(env);
        return t_pra;
      end
      "port_reset_parity": begin
        t_prp = new(env);
        return t_prp;
      end
      "stat_bytes": begin
        t_sbytes = new(env);
        return t_sbytes;
      end
      "display_latency_pw": begin
        t_dlpw = new(env);
        return t_dlpw;
      end
      "display_latency_bank": begin
        t_dlbk = new(env);
        return t_dlbk;
      end
      "apb_regs": begin
        t_apb = new(env);
        return t_apb;
      end
      "apply_restart": begin
        t_aprs = new(env);
        return t_aprs;
      end
      "init_mr": begin
        t_imr = new(env);
        return t_imr;
      end
      "init_paths": begin
        t_ipa = new(env);
        return t_ipa;
      end
      // Scheduler datapath
      "grouping": begin
        t_grp = new(env);
        return t_grp;
      end
      "closed_mix": begin
        t_cmix = new(env);
        return t_cmix;
      end
      "drain_read_wait": begin
        t_drw = new(env);
        return t_drw;
      end
      "power_down": begin
        t_pd = new(env);
        return t_pd;
      end
      "quiesce": begin
        t_q = new(env);
        return t_q;
      end
      "sr_r_backpressure": begin
        t_srb = new(env);
        return t_srb;
      end
      "power_corner": begin
        t_pwc = new(env);
        return t_pwc;
      end
      // Safety monitor tests
      "ca_parity_replay": begin
        t_cpr = new(env);
        return t_cpr;
      end
      "alert_b2b": begin
        t_ab2b = new(env);
        return t_ab2b;
      end
      "safety_corner": begin
        t_sco = new(env);
        return t_sco;
      end
      "recovery_start": begin
        t_rcs = new(env);
        return t_rcs;
      end
      "recovery_rmw": begin
        t_rcr = new(env);
        return t_rcr;
      end
      "recovery_rmw_pool": begin
        t_rcrp = new(env);
        return t_rcrp;
      end
      "alert_rd_lost": begin
        t_ardl = new(env);
        return t_ardl;
      end
      "recovery_scrub": begin
        t_rcsc = new(env);
        return t_rcsc;
      end
      "replay_no_bank_issue": begin
        t_rnbi = new(env);
        return t_rnbi;
      end
      "crc_no_bank_issue": begin
        t_cnbi = new(env);
        return t_cnbi;
      end
      "ref_deadline_alerts": begin
        t_rda = new(env);
        return t_rda;
      end
      "ref_deadline_restarts": begin
        t_rdr = new(env);
        return t_rdr;
      end
      "ref_urgent_alerts": begin
        t_rua = new(env);
        return t_rua;
      end
      "ref_limit_rank1": begin
        t_rlr = new(env);
        return t_rlr;
      end
      "ref_trc": begin
        t_rtrc = new(env);
        return t_rtrc;
      end
      "wr_recovery": begin
        t_wrr = new(env);
        return t_wrr;
      end
      "ap_lockout_maint": begin
        t_aplm = new(env);
        return t_aplm;
      end
      "fault_inject": begin
        t_fi = new(env);
        return t_fi;
      end
      "fault_inject_data": begin
        t_fid = new(env);
        return t_fid;
      end
      "counters": begin
        t_cnt = new(env);
        return t_cnt;
      end
      "odt": begin
        t_odt = new(env);
        return t_odt;
      end
      // Port arbiter QoS
      "min_bw": begin
        t_mbw = new(env);
        return t_mbw;
      end
      "interference": begin
        t_intf = new(env);
        return t_intf;
      end
      // ECC read-modify-write and scrubber
      "ecc_writeback": begin
        t_ewb = new(env);
        return t_ewb;
      end
      "rmw_ue": begin
        t_rue = new(env);
        return t_rue;
      end
      "rmw_mix": begin
        t_rmx = new(env);
        return t_rmx;
      end
      "scrub": begin
        t_scr = new(env);
        return t_scr;
      end
      "wb_newer_write": begin
        t_wbn = new(env);
        return t_wbn;
      end
      "replay_ecc_once": begin
        t_reo = new(env);
        return t_reo;
      end
      // Training
      "training": begin
        t_trn = new(env);
        return t_trn;
      end
      // Fault detectors
      "fault_detect": begin
        t_fd = new(env);
        return t_fd;
      end
      // Self-test failure
      "bist_fail": begin
        t_bf = new(env);
        return t_bf;
      end
      // Address firewall
      "firewall": begin
        t_fwl = new(env);
        return t_fwl;
      end
      "firewall_lock": begin
        t_fwk = new(env);
        return t_fwk;
      end
      // One detector per DFI handshake, faults of both kinds, refresh paths, alert during training,
      // init grant timeout
      "dfi_tmo_once": begin
        t_dto = new(env);
        return t_dto;
      end
      "fault_both": begin
        t_fboth = new(env);
        return t_fboth;
      end
      "refresh_corner": begin
        t_rco = new(env);
        return t_rco;
      end
      "train_alert": begin
        t_tal = new(env);
        return t_tal;
      end
      "init_grant_timeout": begin
        t_igt = new(env);
        return t_igt;
      end
      // Write CRC
      "wr_crc_rate": begin
        t_crcr = new(env);
        return t_crcr;
      end
      "wr_crc_inject": begin
        t_crci = new(env);
        return t_crci;
      end
      "wr_crc": begin
        t_crc = new(env);
        return t_crc;
      end
      "wr_crc_persist": begin
        t_crcp = new(env);
        return t_crcp;
      end
      "wr_crc_rd_hold": begin
        t_crch = new(env);
        return t_crch;
      end
      "wr_crc_race": begin
        t_crcx = new(env);
        return t_crcx;
      end
      "alert_power_down": begin
        t_apd = new(env);
        return t_apd;
      end
      "row_hammer": begin
        t_rh = new(env);
        return t_rh;
      end
      "row_hammer_many": begin
        t_rhm = new(env);
        return t_rhm;
      end
      "row_hammer_race": begin
        t_rhr = new(env);
        return t_rhr;
      end
      default: return null;
    endcase
  endfunction
endpackage : elb_dv_pkg
