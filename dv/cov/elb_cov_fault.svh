// elb_cov_fault: functional coverage of the fault classes at the fault outputs. The testbench top
// samples each class whose FAULT_STATUS bit has just been set, in the cycle the fault outputs
// show it, with the levels of fault_ce, fault_ue and irq: every class seen, each with the output
// of its kind (correctable classes with fault_ce, uncorrectable with fault_ue), with and without
// its interrupt; and the detector that raised each fault in the fault-detector tests (cg_det).
// Plain crosses only.
class elb_cov_fault;
  int unsigned cls;
  bit [1:0] out;  // {fault_ue, fault_ce}
  bit irq;

  covergroup cg_fault;
    cp_cls: coverpoint cls {
      bins ecc_ce = {0};
      bins ecc_ue = {1};
      bins ram_parity = {2};
      bins rd_timeout = {3};
      bins wr_timeout = {4};
      bins ca_par_ce = {5};
      bins ca_par_ue = {6};
      bins dfi_timeout = {7};
      bins ref_deadline = {8};
      bins bist = {9};
      bins decerr = {10};
      bins init = {11};
    }
    cp_out: coverpoint out {bins ce = {2'b01}; bins ue = {2'b10}; bins both = {2'b11};}
    cp_irq: coverpoint irq {bins off = {0}; bins on = {1};}
    x_cls_out: cross cp_cls, cp_out;
    x_cls_irq: cross cp_cls, cp_irq;
  endgroup

  // ---- Fault detectors: the detector that raised a fault, sampled by the fault-detector tests
  // in the cycle its class output rose within the detector's bound, with {fault_ue, fault_ce}
  // (det_e: DFI watchdogs of the safety monitor, handshake timeouts of the refresh and power
  // units, refresh deadline, self-test, RAM parity per RAM kind, init timeout, lost read).
  typedef enum int unsigned {
    DET_WDOG_INIT = 0,
    DET_WDOG_CTRLUPD = 1,
    DET_WDOG_PHYUPD = 2,
    DET_WDOG_LP = 3,
    DET_WDOG_RDDATA = 4,
    DET_CTRLUPD_MAX = 5,
    DET_PHYUPD_RESP = 6,
    DET_PHYUPD_MAX = 7,
    DET_LP_WAKE = 8,
    DET_REF_DEADLINE = 9,
    DET_BIST = 10,
    DET_PAR_WSRAM = 11,
    DET_PAR_ROB = 12,
    DET_PAR_RBUF = 13,
    DET_PAR_AFIFO = 14,
    DET_INIT_TIMEOUT = 15,
    DET_LOST_READ = 16
  } det_e;
  int unsigned det;

  covergroup cg_det;
    cp_det: coverpoint det {
      bins wdog_init = {DET_WDOG_INIT};
      bins wdog_ctrlupd = {DET_WDOG_CTRLUPD};
      bins wdog_phyupd = {DET_WDOG_PHYUPD};
      bins wdog_lp = {DET_WDOG_LP};
      bins wdog_rddata = {DET_WDOG_RDDATA};
      bins ctrlupd_max = {DET_CTRLUPD_MAX};
      bins phyupd_resp = {DET_PHYUPD_RESP};
      bins phyupd_max = {DET_PHYUPD_MAX};
      bins lp_wake = {DET_LP_WAKE};
      bins ref_deadline = {DET_REF_DEADLINE};
      bins bist = {DET_BIST};
      bins par_wsram = {DET_PAR_WSRAM};
      bins par_rob = {DET_PAR_ROB};
      bins par_rbuf = {DET_PAR_RBUF};
      bins par_afifo = {DET_PAR_AFIFO};
      bins init_timeout = {DET_INIT_TIMEOUT};
      bins lost_read = {DET_LOST_READ};
    }
    cp_det_out: coverpoint out {bins ce = {2'b01}; bins ue = {2'b10}; bins both = {2'b11};}
    x_det_out: cross cp_det, cp_det_out;
  endgroup

  function new();
    cg_fault = new;
    cg_det   = new;
  endfunction

  function void sample_det(det_e d, bit ce, bit ue);
    det = d;
    out = {ue, ce};
    cg_det.sample();
  endfunction

  function void sample (int unsigned c, bit ce, bit ue, bit irq_on);
    cls = c;
    out = {ue, ce};
    irq = irq_on;
    cg_fault.sample();
  endfunction
endclass
