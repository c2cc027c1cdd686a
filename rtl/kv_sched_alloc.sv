// Free-entry allocation of an issue queue for the dispatch slots of a cycle.
module kv_sched_alloc
  import kv_pkg::*;
#(
    parameter int unsigned ENTRIES = 32,
    parameter int unsigned COPIES  = 1    // separate builds of alloc for the write fan-out
) (
    input logic [ENTRIES-1:0] free,
    input logic [WIDTH-1:0] wr_valid,
    output logic [WIDTH-1:0][ENTRIES-1:0] alloc,  // one-hot entry per write slot
    output logic [COPIES-1:0][WIDTH-1:0][ENTRIES-1:0] alloc_copy,
    output logic [WIDTH-1:0] spill,  // valid slot left without an entry
    output logic [ENTRIES-1:0] taken  // entry written by any slot
);

  // Each free entry learns how many free entries lie below it, up to WIDTH,
  // as a thermometer code from a parallel prefix. Write slot s takes the free
  // entry whose count equals the number of valid slots below s. Thermometer
  // codes add with an AND-OR per bit, which is shorter than a saturating
  // adder at every level of the prefix.
  localparam int unsigned LEVELS = $clog2(ENTRIES);

  typedef logic [WIDTH:1] therm_t;  // bit m: at least m free entries

  function automatic therm_t therm_add(input therm_t a, input therm_t b);
    therm_t sum;
    for (int m = 1; m <= WIDTH; m++) begin
      sum[m] = a[m] | b[m];
      for (int j = 1; j < m; j++) begin
        sum[m] = sum[m] | (a[j] & b[m-j]);
      end
    end
    return sum;
  endfunction

  // PREFIX COUNT
  for (genvar l = 0; l <= LEVELS; l++) begin : g_level
    therm_t [ENTRIES-1:0] count;  // free entries in the 2^l entries up to each one

    if (l == 0) begin : g_leaf
      always_comb begin
        for (int i = 0; i < ENTRIES; i++) begin
          count[i] = therm_t'(free[i]);
        end
      end
    end else begin : g_node
      always_comb begin
        for (int i = 0; i < ENTRIES; i++) begin
          count[i] = g_level[l-1].count[i];
          if (i >= (1 << (l - 1))) begin
            count[i] = therm_add(g_level[l-1].count[i], g_level[l-1].count[i-(1<<(l-1))]);
          end
        end
      end
    end
  end

  // SLOT TO ENTRY
  therm_t [ENTRIES-1:0] free_below;
  (* keep = "true" *)
  logic [ENTRIES-1:0][WIDTH-1:0] entry_rank;  // one-hot for a free entry, zero past WIDTH - 1
  logic [WIDTH-1:0] slot_valid;
  (* keep = "true" *)
  logic [WIDTH-1:0][WIDTH-1:0] slot_rank;  // one-hot, zero for an idle slot
  therm_t free_total;

  assign slot_valid = wr_valid;

  function automatic logic [WIDTH-1:0] rank_of(input logic [WIDTH-1:0] valid, input int slot);
    int below;
    below = 0;
    for (int k = 0; k < slot; k++) begin
      below = below + int'(valid[k]);
    end
    return valid[slot] ? (WIDTH'(1) << below) : '0;
  endfunction

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      free_below[i] = (i == 0) ? '0 : g_level[LEVELS].count[i-1];
      for (int r = 0; r < WIDTH; r++) begin
        entry_rank[i][r] = free[i] && ((r == 0) || free_below[i][(r==0)?1 : r])
                           && !free_below[i][r+1];
      end
    end
    free_total = g_level[LEVELS].count[ENTRIES-1];
    for (int s = 0; s < WIDTH; s++) begin
      slot_rank[s] = rank_of(slot_valid, s);
      spill[s] = slot_valid[s] && !(|(slot_rank[s] & free_total));
      for (int i = 0; i < ENTRIES; i++) begin
        alloc[s][i] = |(entry_rank[i] & slot_rank[s]);
      end
    end
  end

  // WRITE COPIES
  // Each copy of alloc drives one part of the queue's write, so no select
  // net carries the whole entry. Synthesis would join equal nets, so the
  // copies are marked dont_touch, and the entry and slot ranks are kept to
  // end each copy at one gate.
  (* dont_touch = "true" *)
  logic [COPIES-1:0][WIDTH-1:0][ENTRIES-1:0] copy_alloc;

  always_comb begin
    for (int c = 0; c < COPIES; c++) begin
      for (int s = 0; s < WIDTH; s++) begin
        for (int i = 0; i < ENTRIES; i++) begin
          copy_alloc[c][s][i] = |(entry_rank[i] & slot_rank[s]);
        end
      end
    end
  end

  assign alloc_copy = copy_alloc;

  // ENTRIES TAKEN
  // The valid slots take the free entries of the lowest ranks, so an entry
  // is taken when fewer free entries lie below it than there are valid
  // slots. This needs no slot mapping.
  therm_t slots_valid;

  always_comb begin
    slots_valid = '0;
    for (int s = 0; s < WIDTH; s++) begin
      slots_valid = therm_add(slots_valid, therm_t'(wr_valid[s]));
    end
    for (int i = 0; i < ENTRIES; i++) begin
      taken[i] = free[i] && |(slots_valid & ~free_below[i]);
    end
  end

endmodule
