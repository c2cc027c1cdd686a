// Widths of the packed elements that the boundary exceptions name.
module kv_boundary_widths
  import kv_pkg::*;
(
    output logic [$bits(sel_uop_t)-1:0] sel_uop
);
  assign sel_uop = '0;
endmodule
