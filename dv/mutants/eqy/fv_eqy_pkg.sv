// fv_eqy_pkg: the dashcam_lite configuration and its structs, for the equivalence harnesses of
// dv/mutants/eqy (the planted faults shown equivalent by eqy): a harness's ports take these types.
`include "elb_typedefs.svh"

package fv_eqy_pkg;
  localparam elb_pkg::elb_cfg_t CFG = elb_pkg::ELB_CFG_DASHCAM_LITE;
  `ELB_TYPEDEFS(CFG)
endpackage : fv_eqy_pkg
