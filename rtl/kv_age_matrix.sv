// Relative age of every pair of queue entries.
module kv_age_matrix #(
    parameter int unsigned ENTRIES = 32
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic [ENTRIES-1:0]              written,  // entries taken this cycle
    output logic [ENTRIES-1:0][ENTRIES-1:0] older     // [i][j]: j is older than i
);

  logic [ENTRIES-1:0][ENTRIES-1:0] older_q;
  logic [ENTRIES-1:0][ENTRIES-1:0] older_next;

  // ROW AND COLUMN UPDATE
  // A new entry is younger than everything already held. Allocation hands
  // the free entries to the write slots in index order, so of two entries
  // written in one cycle the lower index is the older, and the slot of each
  // write is not needed here. Bits for free entries are don't-care and are
  // rewritten as a column when that entry is allocated.
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      for (int j = 0; j < ENTRIES; j++) begin
        if (written[i]) begin
          older_next[i][j] = !written[j] || (j < i);
        end else begin
          older_next[i][j] = older_q[i][j] && !written[j];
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
