// Reference model and helpers of the root-of-trust testbench, shared with the DPU testbench
package msl_rot_tb_pkg;
  import msl_pkg::*;

  `include "msl_ossl_point.svh"
  `include "msl_tb_base.svh"
  `include "msl_tb_ref.svh"
  `include "msl_tb_model.svh"
endpackage
