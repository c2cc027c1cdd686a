// Age matrix of the memory queue with an oldest-first pick per port.
module kv_mem_sched_age #(
    parameter int unsigned ENTRIES = 40,
    parameter int unsigned WRITES = 6,
    parameter int unsigned PORTS = 3,
    localparam int unsigned WSLOT_W = (WRITES > 1) ? $clog2(WRITES) : 1
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic [ENTRIES-1:0]                alloc,  // written this cycle
    input  logic [ENTRIES-1:0][WSLOT_W-1:0]   alloc_slot,  // write slot, program order
    input  logic [PORTS-1:0][ENTRIES-1:0]     req,
    output logic [PORTS-1:0][ENTRIES-1:0]     grant
);

  logic [ENTRIES-1:0][ENTRIES-1:0] older_q;  // [i][j]: entry i is older than entry j
  logic [ENTRIES-1:0][ENTRIES-1:0] older_d;

  // UPDATE
  // A new entry is younger than every entry already held and than the writes
  // of lower slots in its own cycle.
  always_comb begin
    older_d = older_q;
    for (int i = 0; i < ENTRIES; i++) begin
      for (int j = 0; j < ENTRIES; j++) begin
        if (alloc[i]) begin
          older_d[i][j] = alloc[j] && (alloc_slot[j] > alloc_slot[i]);
        end else if (alloc[j]) begin
          older_d[i][j] = 1'b1;
        end
      end
    end
  end

  // The matrix resets to a total order by index, so it is consistent even
  // before every entry has been written once.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < ENTRIES; i++) begin
        for (int j = 0; j < ENTRIES; j++) begin
          older_q[i][j] <= (i < j);
        end
      end
    end else begin
      older_q <= older_d;
    end
  end

  // PICK
  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      for (int i = 0; i < ENTRIES; i++) begin
        grant[p][i] = req[p][i];
        for (int j = 0; j < ENTRIES; j++) begin
          if (j != i && req[p][j] && older_q[j][i]) begin
            grant[p][i] = 1'b0;
          end
        end
      end
    end
  end

endmodule
