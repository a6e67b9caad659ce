// Transaction-level reference model of the tick-to-trade path
package ut_ref_pkg;
  import ut_pkg::*;

  `include "ut_ref_types.svh"
  `include "ut_ref_est.svh"
  `include "ut_ref_arb.svh"
  `include "ut_ref_parse.svh"
  `include "ut_ref_model.svh"
endpackage
