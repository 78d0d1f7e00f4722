// Lane group rate tests

package sph_tests_lanes_pkg;
  import sph_pkg::*;
  import sph_ref_pkg::*;
  import sph_tb_pkg::*;

  // Test names
  function automatic sph_tb_test sph_tests_create(string name, virtual sph_tb_if vif);
    case (name)
      default: return null;
    endcase
  endfunction

endpackage
