// Load delay line, shadow slots, close and cancel for the two load ports.
module kv_replay_ctrl
  import kv_pkg::*;
#(
    parameter int unsigned ENTRY_W = 6
) (
    input logic clk,
    input logic rst_n,
    input kill_t [NUM_THREADS-1:0] kill,
    input logic [NUM_LOAD_PORTS-1:0] ld_valid,  // select of the cycle, after every gate
    input sel_uop_t [NUM_LOAD_PORTS-1:0] ld_uop,
    input logic [NUM_LOAD_PORTS-1:0][ENTRY_W-1:0] ld_entry,
    input ld_status_t [NUM_LOAD_PORTS-1:0] ld_status,
    output wakeup_t [NUM_LOAD_PORTS-1:0] wake_out,
    output shadow_t close_mask,
    output shadow_t cancel_mask,
    output logic [NUM_LOAD_PORTS-1:0] resolve_valid,
    output logic [NUM_LOAD_PORTS-1:0][ENTRY_W-1:0] resolve_entry,
    output ld_status_e [NUM_LOAD_PORTS-1:0] resolve_status,
    output logic [NUM_THREADS-1:0][LOAD_COUNT_W-1:0] replay_miss,
    output logic [NUM_THREADS-1:0][LOAD_COUNT_W-1:0] replay_bank
);

  localparam int unsigned STAGES = 5;  // S+1 to S+5
  localparam int unsigned SLOT_IDX_W = $clog2(SHADOW_SLOTS);

  typedef struct packed {
    logic                  valid;
    tid_t                  tid;
    rob_id_t               rob;
    logic [ENTRY_W-1:0]    entry;
    logic                  dst_valid;
    rclass_e               dst_class;
    ptag_t                 dst_tag;
    shadow_t               shadow;     // sources only
    logic [SLOT_IDX_W-1:0] slot;
    ld_status_e            status;
  } stage_t;

  stage_t  [NUM_LOAD_PORTS-1:0][STAGES:1] stage_q;
  stage_t  [NUM_LOAD_PORTS-1:0][STAGES:1] stage_d;
  logic    [               1:0]           phase_q;
  shadow_t                                close_q;
  shadow_t                                cancel_q;

  // SLOT PHASE
  // Slots are handed out by a fixed rotation: a load entering S+3 takes
  // slot 2 x phase + port, and the same slot comes round again three cycles
  // later, which is exactly its release at S+6.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_q <= '0;
    end else begin
      phase_q <= (phase_q == 2'd2) ? 2'd0 : phase_q + 2'd1;
    end
  end

  // DELAY LINE
  always_comb begin
    for (int p = 0; p < NUM_LOAD_PORTS; p++) begin
      stage_d[p][1] = '0;
      stage_d[p][1].valid = ld_valid[p];
      stage_d[p][1].tid = ld_uop[p].tid;
      stage_d[p][1].rob = ld_uop[p].rob;
      stage_d[p][1].entry = ld_entry[p];
      stage_d[p][1].dst_valid = ld_uop[p].dst_valid;
      stage_d[p][1].dst_class = ld_uop[p].dst_class;
      stage_d[p][1].dst_tag = ld_uop[p].dst_tag;
      stage_d[p][1].shadow = ld_uop[p].shadow;
      stage_d[p][1].status = LD_HIT;
      for (int n = 2; n <= STAGES; n++) begin
        stage_d[p][n] = stage_q[p][n-1];
        stage_d[p][n].shadow = stage_q[p][n-1].shadow & ~close_q;
        if (is_killed(
                kill[stage_q[p][n-1].tid], stage_q[p][n-1].rob
            ) || (stage_q[p][n-1].shadow & cancel_q) != '0) begin
          stage_d[p][n].valid = 1'b0;
        end
      end
      stage_d[p][3].slot   = SLOT_IDX_W'(2 * phase_q + p);
      // A load whose status never came is replayed, which is safe whatever
      // the LSU did with it.
      stage_d[p][5].status = ld_status[p].valid ? ld_status[p].status : LD_BANK;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < NUM_LOAD_PORTS; p++) begin
        for (int n = 1; n <= STAGES; n++) begin
          stage_q[p][n] <= '0;
        end
      end
    end else begin
      stage_q <= stage_d;
    end
  end

  // WAKEUP AT S+3
  always_comb begin
    for (int p = 0; p < NUM_LOAD_PORTS; p++) begin
      wake_out[p] = '0;
      wake_out[p].valid = stage_q[p][3].valid && stage_q[p][3].dst_valid && !is_killed(
          kill[stage_q[p][3].tid], stage_q[p][3].rob) && (stage_q[p][3].shadow & cancel_q) == '0;
      wake_out[p].rclass = stage_q[p][3].dst_class;
      wake_out[p].tag = stage_q[p][3].dst_tag;
      wake_out[p].tid = stage_q[p][3].tid;
      wake_out[p].shadow = (stage_q[p][3].shadow & ~close_q) | shadow_t'(1 << stage_q[p][3].slot);
    end
  end

  // CLOSE AND CANCEL AT S+5
  // They are decoded a cycle early and driven from flops. A kill in the S+5
  // cycle does not gate them, because every holder of the slot is younger
  // than the load and goes with the same kill.
  shadow_t                                     close_d;
  shadow_t                                     cancel_d;
  logic    [NUM_THREADS-1:0][LOAD_COUNT_W-1:0] miss_d;  // statuses per thread
  logic    [NUM_THREADS-1:0][LOAD_COUNT_W-1:0] bank_d;
  logic    [NUM_THREADS-1:0][LOAD_COUNT_W-1:0] miss_q;
  logic    [NUM_THREADS-1:0][LOAD_COUNT_W-1:0] bank_q;

  always_comb begin
    close_d  = '0;
    cancel_d = '0;
    miss_d   = '0;
    bank_d   = '0;
    for (int p = 0; p < NUM_LOAD_PORTS; p++) begin
      if (stage_d[p][5].valid) begin
        if (stage_d[p][5].status == LD_HIT) begin
          close_d[stage_d[p][5].slot] = 1'b1;
        end else begin
          cancel_d[stage_d[p][5].slot] = 1'b1;
        end
        if (stage_d[p][5].status == LD_MISS) begin
          miss_d[stage_d[p][5].tid] = miss_d[stage_d[p][5].tid] + 1'b1;
        end
        if (stage_d[p][5].status == LD_BANK) begin
          bank_d[stage_d[p][5].tid] = bank_d[stage_d[p][5].tid] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      close_q  <= '0;
      cancel_q <= '0;
      miss_q   <= '0;
      bank_q   <= '0;
    end else begin
      close_q  <= close_d;
      cancel_q <= cancel_d;
      miss_q   <= miss_d;
      bank_q   <= bank_d;
    end
  end

  assign close_mask  = close_q;
  assign cancel_mask = cancel_q;
  assign replay_miss = miss_q;
  assign replay_bank = bank_q;

  // ENTRY RESOLUTION
  always_comb begin
    for (int p = 0; p < NUM_LOAD_PORTS; p++) begin
      resolve_valid[p]  = stage_q[p][5].valid;
      resolve_entry[p]  = stage_q[p][5].entry;
      resolve_status[p] = stage_q[p][5].status;
    end
  end

endmodule
