// Point multiplication by any point, imported through DPI-C
`ifndef MSL_OSSL_POINT_SVH
`define MSL_OSSL_POINT_SVH

// (rx, ry) = d*(px, py) on a curve code of the block. Returns 0 done, 1 at
// infinity, -2 when P has a coordinate not below p or is not on the curve,
// -1 error. Arrays follow the rules of msl_ossl_dpi.svh.
import "DPI-C" function int msl_ec_point_mul(
  input int curve,
  input byte unsigned d[],
  input byte unsigned px[],
  input byte unsigned py[],
  output byte unsigned rx[],
  output byte unsigned ry[]
);

`endif
