// Per-port select, result slot reservation and wakeup delay line.
module kv_sched_port
  import kv_pkg::*;
#(
    parameter int unsigned ENTRIES = 32,
    parameter int unsigned OFFSETS = 6    // result offsets from select, one-hot
) (
    input logic clk,
    input logic rst_n,
    input shadow_t close_mask,
    input shadow_t cancel_mask,
    input kill_t [NUM_THREADS-1:0] kill,
    input logic [ENTRIES-1:0][ENTRIES-1:0] older,
    input logic [ENTRIES-1:0] candidate,  // ready and bound, before slot checks
    input logic [ENTRIES-1:0][OFFSETS-1:0] offset,
    input logic [ENTRIES-1:0][OFFSETS-1:0] offset_next,  // offsets the entries will hold
    input logic [ENTRIES-1:0] killed,
    input logic [OFFSETS-1:0] issue_offset,  // of the picked entry
    input wakeup_t issue_wake,  // of the picked entry, valid when it has a destination
    input rob_id_t issue_rob,
    output logic [ENTRIES-1:0] pick,
    output logic [ENTRIES-1:0] grant,
    output wakeup_t line_wake
);

  localparam int unsigned LINE_DEPTH = OFFSETS - 3;  // wakeups due one to three cycles ahead
  localparam int unsigned LINE_BASE = 3;  // offset whose wakeup is due the cycle after select

  typedef struct packed {
    wakeup_t wake;
    rob_id_t rob;
  } pending_t;

  // REQUESTS
  // Whether an entry's result slot is taken, or its latency held back, is
  // settled a cycle ahead from the next offsets and reservations, so the
  // gating enters select from one flop per entry.
  logic [OFFSETS-1:0] reserved_q;  // bit k: result bus taken k cycles from now
  logic [OFFSETS-1:0] skip_mask_q;  // offsets held back for a skipped micro-op
  logic [ENTRIES-1:0] slot_busy;  // registered, result slot of the entry taken
  logic [ENTRIES-1:0] held_back;  // registered, latency of the entry held back
  logic [ENTRIES-1:0] request;

  always_comb begin
    request = candidate & ~slot_busy & ~held_back;
  end

  // SELECT
  kv_age_pick #(
      .ENTRIES(ENTRIES)
  ) u_pick (
      .request(request),
      .older  (older),
      .grant  (pick)
  );

  assign grant = pick & ~killed;

  logic issue_valid;

  assign issue_valid = |grant;

  // RESULT SLOT RESERVATION
  logic [OFFSETS-1:0] reserved_next;

  always_comb begin
    for (int k = 0; k < OFFSETS; k++) begin
      reserved_next[k] = 1'b0;
      if (k + 1 < OFFSETS) begin
        reserved_next[k] = reserved_q[k+1] || (issue_valid && issue_offset[k+1]);
      end
    end
  end

  // OLDEST SKIPPED
  // The oldest candidate is found without the slot checks. When its slot is
  // taken, longer latencies are held back until it issues or stops asking,
  // so their new reservations cannot keep landing on its slot.
  logic [ENTRIES-1:0] oldest;
  logic               skip_q;
  logic [ENTRIES-1:0] skipped_q;
  logic               skip_hold;
  logic               skip_event;
  logic [OFFSETS-1:0] oldest_offset;
  logic [OFFSETS-1:0] longer;

  kv_age_pick #(
      .ENTRIES(ENTRIES)
  ) u_oldest (
      .request(candidate),
      .older  (older),
      .grant  (oldest)
  );

  always_comb begin
    oldest_offset = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      if (oldest[i]) begin
        oldest_offset |= offset[i];
      end
    end
    for (int k = 0; k < OFFSETS; k++) begin
      longer[k] = 1'b0;
      for (int j = 0; j < k; j++) begin
        longer[k] |= oldest_offset[j];
      end
    end
    skip_hold  = skip_q && |(skipped_q & candidate & ~grant & ~killed);
    skip_event = |(oldest & slot_busy & ~killed);
  end

  logic [OFFSETS-1:0] skip_mask_next;
  logic [ENTRIES-1:0] slot_busy_next;
  logic [ENTRIES-1:0] held_back_next;

  always_comb begin
    if (skip_hold) begin
      skip_mask_next = skip_mask_q;
    end else if (skip_event) begin
      skip_mask_next = longer;
    end else begin
      skip_mask_next = '0;
    end
    for (int i = 0; i < ENTRIES; i++) begin
      slot_busy_next[i] = |(offset_next[i] & reserved_next);
      held_back_next[i] = |(offset_next[i] & skip_mask_next);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserved_q <= '0;
      skip_q <= 1'b0;
      skip_mask_q <= '0;
      slot_busy <= '0;
      held_back <= '0;
    end else begin
      reserved_q <= reserved_next;
      skip_q <= skip_hold || skip_event;
      skip_mask_q <= skip_mask_next;
      slot_busy <= slot_busy_next;
      held_back <= held_back_next;
    end
  end

  always_ff @(posedge clk) begin
    if (!skip_hold && skip_event) begin
      skipped_q <= oldest;
    end
  end

  // WAKEUP DELAY LINE
  // Entry j is broadcast j cycles from now. Closes are applied as the line
  // moves. Cancels and kills drop an entry in the cycle they arrive, also
  // from the head that is on the bus.
  pending_t [LINE_DEPTH-1:0] line_q;
  pending_t [LINE_DEPTH-1:0] line_data_q;
  pending_t [LINE_DEPTH-1:0] line_next;
  logic     [LINE_DEPTH-1:0] line_drop;

  always_comb begin
    for (int j = 0; j < LINE_DEPTH; j++) begin
      line_drop[j] = |(line_q[j].wake.shadow & cancel_mask) ||
          is_killed(kill[line_q[j].wake.tid], line_q[j].rob);
    end
  end

  always_comb begin
    for (int j = 0; j < LINE_DEPTH; j++) begin
      line_next[j] = '0;
      if (j + 1 < LINE_DEPTH) begin
        line_next[j] = line_q[j+1];
        line_next[j].wake.valid = line_q[j+1].wake.valid && !line_drop[j+1];
      end
      if (issue_valid && issue_wake.valid && issue_offset[j+LINE_BASE]) begin
        line_next[j].wake = issue_wake;
        line_next[j].rob  = issue_rob;
      end
      line_next[j].wake.shadow = line_next[j].wake.shadow & ~close_mask;
    end
  end

  // Valid bits are reset, the rest of the line is not.
  logic [LINE_DEPTH-1:0] line_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line_valid_q <= '0;
    end else begin
      for (int j = 0; j < LINE_DEPTH; j++) begin
        line_valid_q[j] <= line_next[j].wake.valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    line_data_q <= line_next;
  end

  always_comb begin
    line_q = line_data_q;
    for (int j = 0; j < LINE_DEPTH; j++) begin
      line_q[j].wake.valid = line_valid_q[j];
    end
  end

  always_comb begin
    line_wake = line_q[0].wake;
    line_wake.valid = line_q[0].wake.valid && !line_drop[0];
  end

endmodule
