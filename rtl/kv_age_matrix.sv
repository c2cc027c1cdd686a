// Relative age of every pair of queue entries.
module kv_age_matrix #(
    parameter int unsigned ENTRIES = 32,
    parameter int unsigned WRITES  = 6
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic [ WRITES-1:0][ENTRIES-1:0] alloc,  // one-hot entry per write slot, slot 0 oldest
    output logic [ENTRIES-1:0][ENTRIES-1:0] older   // [i][j]: j is older than i
);

  logic [ENTRIES-1:0][ENTRIES-1:0] older_q;
  logic [ENTRIES-1:0][ENTRIES-1:0] older_next;
  logic [ WRITES-1:0][ENTRIES-1:0] written_from;  // written by this slot or a later one
  logic [ENTRIES-1:0]              written;

  // SAME-CYCLE ORDER
  always_comb begin
    for (int s = WRITES - 1; s >= 0; s--) begin
      written_from[s] = alloc[s];
      if (s < WRITES - 1) begin
        written_from[s] = alloc[s] | written_from[s+1];
      end
    end
    written = written_from[0];
  end

  // ROW AND COLUMN UPDATE
  // A new entry is younger than everything already held and than the writes
  // of lower slots. Bits for free entries are don't-care and are rewritten as
  // a column when that entry is allocated.
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      older_next[i] = older_q[i] & ~written;
      for (int s = 0; s < WRITES; s++) begin
        if (alloc[s][i]) begin
          older_next[i] = ~written_from[s];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      older_q <= '0;
    end else begin
      older_q <= older_next;
    end
  end

  assign older = older_q;

endmodule
