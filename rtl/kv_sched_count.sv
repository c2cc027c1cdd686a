// Occupancy, free and per-port counts of an issue queue.
module kv_sched_count
  import kv_pkg::*;
#(
    parameter int unsigned ENTRIES = 32,
    parameter int unsigned PORT_LO = PORT_ALU0,
    parameter int unsigned PORT_HI = PORT_MUL,
    parameter bit          MEMORY  = 1'b0,
    parameter int unsigned PORTS   = MEMORY ? 3 : 2
) (
    input logic clk,
    input logic rst_n,
    input logic [WIDTH-1:0] write_live,  // slot takes an entry and stays
    input iq_entry_t [WIDTH-1:0] wr_entry,
    input logic [ENTRIES-1:0] valid_q,
    input tid_t [ENTRIES-1:0] tid_q,
    input logic [1:0][ENTRIES-1:0] bound_q,
    input logic [ENTRIES-1:0] leave,  // killed or released
    input logic [ENTRIES-1:0] killed,  // reached by this cycle's kill
    input logic [PORTS-1:0][ENTRIES-1:0] grant,  // pick less the kill
    input logic [ENTRIES-1:0] mask_clear,
    output logic [NUM_THREADS-1:0][IQ_COUNT_W-1:0] occ,
    output logic [IQ_COUNT_W-1:0] free_count,
    output logic [1:0][IQ_COUNT_W-1:0] port_occ,
    output logic [NUM_THREADS-1:0][TAKE_W-1:0] regain
);

  // Counts are registers moved by the events of the cycle. Writes come from
  // the dispatch group and leaves from flopped entry state, the flopped kill
  // and the close and cancel masks. An entry that a kill and a release both
  // reach leaves once, so leaves are counted over their OR. A select that
  // frees its entry is the only event behind the grant, and it is subtracted
  // last as a decrement of at most one per port. The grant already excludes
  // a killed pick, so such an entry leaves through the kill alone.
  typedef logic [IQ_COUNT_W-1:0] count_t;

  count_t [NUM_THREADS-1:0] occ_q;
  count_t                   free_count_q;
  count_t [            1:0] port_occ_q;

  function automatic count_t count_ones(input logic [ENTRIES-1:0] bits);
    count_t sum;
    sum = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      sum = sum + count_t'(bits[i]);
    end
    return sum;
  endfunction

  function automatic count_t count_slots(input logic [WIDTH-1:0] bits);
    count_t sum;
    sum = '0;
    for (int s = 0; s < WIDTH; s++) begin
      sum = sum + count_t'(bits[s]);
    end
    return sum;
  endfunction

  // EVENTS
  logic [NUM_THREADS-1:0][    ENTRIES-1:0] entry_of_thread;
  logic [NUM_THREADS-1:0][      WIDTH-1:0] write_of_thread;
  logic [            1:0][      WIDTH-1:0] write_of_port;
  logic [      PORTS-1:0][NUM_THREADS-1:0] select_free;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int i = 0; i < ENTRIES; i++) begin
        entry_of_thread[t][i] = (tid_q[i] == tid_t'(t));
      end
      for (int s = 0; s < WIDTH; s++) begin
        write_of_thread[t][s] = write_live[s] && (wr_entry[s].tid == tid_t'(t));
      end
    end
    for (int s = 0; s < WIDTH; s++) begin
      write_of_port[0][s] = write_live[s] && (wr_entry[s].port == 4'(PORT_LO));
      write_of_port[1][s] = write_live[s] && (wr_entry[s].port == 4'(PORT_HI));
    end
    for (int p = 0; p < PORTS; p++) begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        select_free[p][t] = !MEMORY && |(grant[p] & mask_clear & entry_of_thread[t]);
      end
    end
  end

  // PARTIAL SUMS FROM FLOPS AND DISPATCH
  count_t [NUM_THREADS-1:0] occ_base;
  count_t                   free_base;
  count_t [            1:0] port_occ_base;
  logic   [    ENTRIES-1:0] leave_valid;

  always_comb begin
    leave_valid = valid_q & leave;
    free_base   = free_count_q + count_ones(leave_valid) - count_slots(write_live);
    for (int t = 0; t < NUM_THREADS; t++) begin
      occ_base[t] = occ_q[t] + count_slots(write_of_thread[t]) -
          count_ones(leave_valid & entry_of_thread[t]);
    end
    for (int p = 0; p < 2; p++) begin
      port_occ_base[p] = port_occ_q[p] + count_slots(write_of_port[p]) -
          count_ones(leave_valid & bound_q[p]);
    end
  end

  // SELECT CORRECTIONS
  count_t [NUM_THREADS-1:0] occ_next;
  count_t                   free_next;
  count_t [            1:0] port_occ_next;
  logic   [            1:0] port_select_free;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      port_select_free[p] = |select_free[p];
      port_occ_next[p] = port_occ_base[p] - count_t'(port_select_free[p]);
    end
    free_next = free_base + count_t'(port_select_free[0]) + count_t'(port_select_free[1]);
    for (int t = 0; t < NUM_THREADS; t++) begin
      occ_next[t] = occ_base[t] - count_t'(select_free[0][t]) - count_t'(select_free[1][t]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      occ_q <= '0;
      free_count_q <= count_t'(ENTRIES);
      port_occ_q <= '0;
    end else begin
      occ_q <= occ_next;
      free_count_q <= free_next;
      port_occ_q <= port_occ_next;
    end
  end

  // RECOVERY REGAIN
  // Entries a kill clears leave the counts a cycle later, so for the cycle
  // after the kill the thread's cleared entries are shown apart, clamped to
  // what thread select can take in a cycle.
  logic [NUM_THREADS-1:0][TAKE_W-1:0] regain_q;
  logic [NUM_THREADS-1:0][TAKE_W-1:0] regain_next;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      count_t cleared;
      cleared = count_ones(valid_q & killed & entry_of_thread[t]);
      regain_next[t] = (cleared > count_t'(WIDTH)) ? TAKE_W'(WIDTH) : TAKE_W'(cleared);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      regain_q <= '0;
    end else begin
      regain_q <= regain_next;
    end
  end

  assign regain = regain_q;

  assign occ = occ_q;
  assign free_count = free_count_q;
  assign port_occ = port_occ_q;

endmodule
