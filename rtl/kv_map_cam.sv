// Map CAM of one register class, one entry per physical register.
module kv_map_cam
  import kv_pkg::*;
#(
    parameter int unsigned NUM_REGS = kv_pkg::INT_PREGS,
    parameter int unsigned LOOKUPS  = 18
) (
    input logic clk,
    input logic rst_n,

    // LOOKUP
    input  logic  [LOOKUPS-1:0] lookup_valid,
    input  tid_t  [LOOKUPS-1:0] lookup_tid,
    input  areg_t [LOOKUPS-1:0] lookup_areg,
    output ptag_t [LOOKUPS-1:0] lookup_tag,    // zero when the lookup is not valid

    // MAP WRITE
    input logic  [WIDTH-1:0] set_valid,
    input ptag_t [WIDTH-1:0] set_tag,
    input tid_t  [WIDTH-1:0] set_tid,
    input areg_t [WIDTH-1:0] set_areg,
    input logic  [WIDTH-1:0] clear_valid,
    input ptag_t [WIDTH-1:0] clear_tag,

    // RESTORE
    input logic [NUM_REGS-1:0] restore_mask,
    input logic [NUM_REGS-1:0] restore_value,

    // STATE
    output logic [NUM_REGS-1:0] entry_valid,
    output tid_t [NUM_REGS-1:0] entry_owner
);

  areg_t [NUM_REGS-1:0] entry_name;

  logic [LOOKUPS-1:0][NUM_REGS-1:0] match;
  logic [NUM_REGS-1:0] set_hit;
  logic [NUM_REGS-1:0] clear_hit;
  tid_t [NUM_REGS-1:0] set_owner;
  areg_t [NUM_REGS-1:0] set_name;

  // MATCH
  always_comb begin
    for (int l = 0; l < LOOKUPS; l++) begin
      for (int e = 0; e < NUM_REGS; e++) begin
        match[l][e] = entry_valid[e]
            && (entry_owner[e] == lookup_tid[l])
            && (entry_name[e] == lookup_areg[l]);
      end
    end
  end

  // ENCODE
  // The match is one-hot, so the tag is the OR of the indices that match.
  always_comb begin
    for (int l = 0; l < LOOKUPS; l++) begin
      lookup_tag[l] = '0;
      for (int e = 0; e < NUM_REGS; e++) begin
        lookup_tag[l] = lookup_tag[l] | ({PTAG_W{match[l][e]}} & ptag_t'(e));
      end
      lookup_tag[l] = lookup_tag[l] & {PTAG_W{lookup_valid[l]}};
    end
  end

  // WRITE DECODE
  // No two slots set one entry in a cycle, so the payload is an AND-OR mux.
  always_comb begin
    for (int e = 0; e < NUM_REGS; e++) begin
      set_hit[e]   = 1'b0;
      clear_hit[e] = 1'b0;
      set_owner[e] = '0;
      set_name[e]  = '0;
      for (int s = 0; s < WIDTH; s++) begin
        if (set_valid[s] && (set_tag[s] == ptag_t'(e))) begin
          set_hit[e]   = 1'b1;
          set_owner[e] = set_owner[e] | set_tid[s];
          set_name[e]  = set_name[e] | set_areg[s];
        end
        if (clear_valid[s] && (clear_tag[s] == ptag_t'(e))) begin
          clear_hit[e] = 1'b1;
        end
      end
    end
  end

  // ENTRY STATE
  // A clear beats a set of the same entry in one group, and both beat a
  // restore, which only ever targets entries of a thread being recovered.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int e = 0; e < NUM_REGS; e++) begin
        entry_valid[e] <= reset_mapped(e);
        entry_owner[e] <= tid_t'((e / ARCH_REGS) % NUM_THREADS);
        entry_name[e]  <= areg_t'(e % ARCH_REGS);
      end
    end else begin
      for (int e = 0; e < NUM_REGS; e++) begin
        if (clear_hit[e]) begin
          entry_valid[e] <= 1'b0;
        end else if (set_hit[e]) begin
          entry_valid[e] <= 1'b1;
        end else if (restore_mask[e]) begin
          entry_valid[e] <= restore_value[e];
        end
        if (set_hit[e]) begin
          entry_owner[e] <= set_owner[e];
          entry_name[e]  <= set_name[e];
        end
      end
    end
  end

endmodule
