// Dispatch writes into one issue queue, and the queue's occupancy.
interface kv_iq_if;
  import kv_pkg::*;

  logic [WIDTH-1:0] wr_valid;
  iq_entry_t [WIDTH-1:0] wr_entry;
  logic [NUM_THREADS-1:0][IQ_COUNT_W-1:0] occ;  // valid entries per thread, registered
  logic [IQ_COUNT_W-1:0] free_count;  // registered
  logic [1:0][IQ_COUNT_W-1:0] port_occ;  // entries bound to each port of an integer queue
  logic [NUM_THREADS-1:0][TAKE_W-1:0] regain;  // entries killed by a recovery, seen at R+2

  modport ds(output wr_valid, output wr_entry, input occ, input free_count, input port_occ);

  modport iq(
      input wr_valid,
      input wr_entry,
      output occ,
      output free_count,
      output port_occ,
      output regain
  );

  modport counts(output occ, output free_count, output regain);

  modport ts(input occ, input free_count, input regain);

endinterface
