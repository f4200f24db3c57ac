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
      bins firewall = {12};
    }
    cp_out: coverpoint out {bins ce = {2'b01}; bins ue = {2'b10}; bins both = {2'b11};}
    cp_irq: coverpoint irq {bins off = {0}; bins on = {1};}
    x_cls_out: cross cp_cls, cp_out;
    x_cls_irq: cross cp_cls, cp_irq;
  endgroup

  // ---- Fault detectors: the detector that raised a fault, sampled by the fault-detector test
  // after its class output rose within the detector's bound, with {fault_ue, fault_ce} (det_e:
  // the DFI handshake watchdogs of the safety monitor, the refresh deadline, RAM parity of the
  // write data SRAM, the return buffers, the replay buffer and each AXI async FIFO channel, the
  // init timeout, the lost read's uncorrectable stop).
  typedef enum int unsigned {
    DET_WDOG_INIT = 0,
    DET_WDOG_CTRLUPD = 1,
    DET_WDOG_PHYUPD = 2,
    DET_WDOG_LP = 3,
    DET_WDOG_RDDATA = 4,
    DET_WDOG_PHYUPD_HOLD = 5,
    DET_REF_DEADLINE = 6,
    DET_PAR_RBUF = 7,
    DET_PAR_AFIFO_AW = 8,
    DET_PAR_AFIFO_W = 9,
    DET_PAR_AFIFO_AR = 10,
    DET_PAR_AFIFO_B = 11,
    DET_PAR_AFIFO_R = 12,
    DET_INIT_TIMEOUT = 13,
    DET_LOST_READ = 14,
    DET_PAR_WSRAM = 15,
    DET_PAR_ROB = 16
  } det_e;
  int unsigned det;

  covergroup cg_det;
    cp_det: coverpoint det {
      bins wdog_init = {DET_WDOG_INIT};
      bins wdog_ctrlupd = {DET_WDOG_CTRLUPD};
      bins wdog_phyupd = {DET_WDOG_PHYUPD};
      bins wdog_lp = {DET_WDOG_LP};
      bins wdog_rddata = {DET_WDOG_RDDATA};
      bins wdog_phyupd_hold = {DET_WDOG_PHYUPD_HOLD};
      bins ref_deadline = {DET_REF_DEADLINE};
      bins par_rbuf = {DET_PAR_RBUF};
      bins par_afifo_aw = {DET_PAR_AFIFO_AW};
      bins par_afifo_w = {DET_PAR_AFIFO_W};
      bins par_afifo_ar = {DET_PAR_AFIFO_AR};
      bins par_afifo_b = {DET_PAR_AFIFO_B};
      bins par_afifo_r = {DET_PAR_AFIFO_R};
      bins init_timeout = {DET_INIT_TIMEOUT};
      bins lost_read = {DET_LOST_READ};
      bins par_wsram = {DET_PAR_WSRAM};
      bins par_rob = {DET_PAR_ROB};
    }
    // Every detector here is of an uncorrectable class: fault_ue alone is its output.
    cp_det_out: coverpoint out {
      bins ue = {2'b10};
    }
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
