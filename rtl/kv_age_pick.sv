// Oldest-first pick over an age matrix.
module kv_age_pick #(
    parameter int unsigned ENTRIES = 32
) (
    input  logic [ENTRIES-1:0]              request,
    input  logic [ENTRIES-1:0][ENTRIES-1:0] older,    // [i][j]: j is older than i
    output logic [ENTRIES-1:0]              grant
);

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      grant[i] = request[i] && !(|(request & older[i]));
    end
  end

endmodule
