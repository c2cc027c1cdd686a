// Micro-ops selected by one scheduler, into register read.
interface kv_sel_if #(
    parameter int unsigned PORTS = 2
);
  import kv_pkg::*;

  sel_uop_t [PORTS-1:0] uop;  // combinational in the select cycle

  modport sched(output uop);
  modport rr(input uop);

endinterface
