// Issue queue shared by the three schedulers: entries, wakeup, age and per-port select.
module kv_sched_core
  import kv_pkg::*;
#(
    parameter int unsigned ENTRIES = 32,
    parameter int unsigned PORT_LO = PORT_ALU0,  // sel.uop[0] and wake_out[0]
    parameter int unsigned PORT_HI = PORT_MUL,  // sel.uop[1] and wake_out[1]
    parameter int unsigned LATE_WB = WB_LATE_INT,  // bus on which the divider returns
    parameter bit MEMORY = 1'b0,  // load and store ports, held entries
    parameter bit SAME_CYCLE_WAKE = 1'b0,  // one-cycle results wake from the pick
    parameter bit KEEP_PC = 1'b1,  // payload holds the PC and front-end tag
    parameter int unsigned PORTS = MEMORY ? 3 : 2,
    parameter int unsigned SRCS = MEMORY ? 2 : NUM_SRCS
) (
    input logic clk,
    input logic rst_n,
    kv_flush_if.unit flush,
    kv_iq_if.iq iq,
    kv_wake_if.sink wake,
    kv_wb_if.unit wbus,
    input shadow_t close_mask,
    input shadow_t cancel_mask,
    input logic [PORTS-1:0] issue_ok,  // veto after select
    input logic [ENTRIES-1:0] release_entry,  // held entry leaves
    input logic [ENTRIES-1:0] retry_entry,  // held entry returns to waiting
    output wakeup_t [PORTS-1:0] wake_out,
    output logic [PORTS-1:0][ENTRIES-1:0] pick_out,  // before the kill
    output logic [PORTS-1:0][$clog2(ENTRIES)-1:0] issue_index,
    output sel_uop_t [PORTS-1:0] issue_uop,
    output logic [ENTRIES-1:0][SRCS-1:0] int_read,  // source reads the integer file
    kv_sel_if.sched sel
);

  localparam int unsigned IDX_W = $clog2(ENTRIES);
  localparam int unsigned MAX_LAT = (LAT_I2F > LAT_FP) ? LAT_I2F : LAT_FP;
  localparam int unsigned OFFSETS = MAX_LAT + 2;  // a result is on its bus at select + latency + 1
  localparam int unsigned IMMEDIATE = 1 + LAT_ALU;  // offset woken in the select cycle

  typedef logic [OFFSETS-1:0] offset_t;

  typedef struct packed {
    logic    valid;
    rclass_e rclass;
    ptag_t   tag;
  } src_t;

  typedef struct packed {
    logic [FUNC_W-1:0] func;
    logic [IMM_W-1:0]  imm;
    logic              ckpt_valid;
    ckpt_id_t          ckpt;
    lq_id_t            lq_id;
    sq_id_t            sq_id;
  } payload_t;

  typedef struct packed {
    logic [XLEN-1:0]     pc;
    logic [FE_TAG_W-1:0] fe_tag;
  } pc_payload_t;

  function automatic offset_t result_offset(input uclass_e uclass);
    offset_t onehot;
    onehot = '0;
    unique case (uclass)
      UC_MUL: onehot[1+LAT_MUL] = 1'b1;
      UC_I2F: onehot[1+LAT_I2F] = 1'b1;
      UC_FP: onehot[1+LAT_FP] = 1'b1;
      UC_DIV, UC_FDIV: onehot = '0;
      default: onehot[1+LAT_ALU] = 1'b1;
    endcase
    return onehot;
  endfunction

  function automatic logic is_late(input uclass_e uclass);
    return (uclass == UC_DIV) || (uclass == UC_FDIV);
  endfunction

  // ENTRY STATE
  logic [ENTRIES-1:0] valid_q;
  logic [ENTRIES-1:0] issued_q;  // selected, held until its mask is empty
  shadow_t [ENTRIES-1:0] issued_mask_q;  // sources' masks at select, less closes
  logic [ENTRIES-1:0][SRCS-1:0] ready_q;
  shadow_t [ENTRIES-1:0][SRCS-1:0] mask_q;
  src_t [ENTRIES-1:0][SRCS-1:0] src_q;
  tid_t [ENTRIES-1:0] tid_q;
  rob_id_t [ENTRIES-1:0] rob_q;
  uclass_e [ENTRIES-1:0] uclass_q;
  logic [PORTS-1:0][ENTRIES-1:0] bound_q;
  offset_t [ENTRIES-1:0] offset_q;
  logic [ENTRIES-1:0] late_q;
  logic [ENTRIES-1:0] dst_valid_q;
  rclass_e [ENTRIES-1:0] dst_class_q;
  ptag_t [ENTRIES-1:0] dst_tag_q;

  // ENTRY MASKS, CANCEL AND KILL
  shadow_t [ENTRIES-1:0] entry_mask;
  logic [ENTRIES-1:0] cancel_hit;
  logic [ENTRIES-1:0] mask_clear;  // nothing left for a cancel after this cycle's close
  logic [ENTRIES-1:0] killed;
  logic [ENTRIES-1:0] all_ready;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      entry_mask[i] = '0;
      for (int s = 0; s < SRCS; s++) begin
        entry_mask[i] = entry_mask[i] | mask_q[i][s];
      end
      cancel_hit[i] = |(entry_mask[i] & cancel_mask);
      mask_clear[i] = !(|(entry_mask[i] & ~close_mask));
      killed[i] = valid_q[i] && is_killed(flush.kill[tid_q[i]], rob_q[i]);
      all_ready[i] = &ready_q[i];
    end
  end

  // REQUESTS
  // Dispatch binds divides and three-source micro-ops to one port each, so
  // no rule between the two ports enters select. The divide port drops its
  // divides while the divider is busy.
  logic    divider_busy_q;
  tid_t    divider_tid_q;
  rob_id_t divider_rob_q;
  shadow_t divider_mask_q;

  logic [ENTRIES-1:0] base_request;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      base_request[i] = valid_q[i] && !issued_q[i] && all_ready[i] && !cancel_hit[i] &&
          (MEMORY || !(late_q[i] && divider_busy_q));
    end
  end

  // AGE
  logic [ENTRIES-1:0][ENTRIES-1:0] older;
  // verilator lint_off UNUSEDSIGNAL
  logic [  WIDTH-1:0][ENTRIES-1:0] alloc;  // for the checkers
  // verilator lint_on UNUSEDSIGNAL
  logic [ENTRIES-1:0]              taken;

  kv_age_matrix #(
      .ENTRIES(ENTRIES)
  ) u_age (
      .clk    (clk),
      .rst_n  (rst_n),
      .written(taken),
      .older  (older)
  );

  // PORTS
  // The memory ports reserve no result slots, so the port sees no offsets
  // from them. Every queue takes its kill after the pick.
  logic    [  PORTS-1:0][ENTRIES-1:0] candidate;
  logic    [  PORTS-1:0][ENTRIES-1:0] pick;
  logic    [  PORTS-1:0][ENTRIES-1:0] grant;
  offset_t [  PORTS-1:0]              pick_offset;
  wakeup_t [  PORTS-1:0]              pick_wake;
  rob_id_t [  PORTS-1:0]              pick_rob;
  wakeup_t [  PORTS-1:0]              line_wake;
  logic    [ENTRIES-1:0]              immediate_wake;
  offset_t [ENTRIES-1:0]              offset_next;  // for the ports' request gating

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      immediate_wake[i] = dst_valid_q[i] && offset_q[i][IMMEDIATE];
    end
    for (int p = 0; p < PORTS; p++) begin
      candidate[p] = base_request & bound_q[p];
    end
  end

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    kv_sched_port #(
        .ENTRIES(ENTRIES),
        .OFFSETS(OFFSETS)
    ) u_port (
        .clk         (clk),
        .rst_n       (rst_n),
        .close_mask  (close_mask),
        .cancel_mask (cancel_mask),
        .kill        (flush.kill),
        .older       (older),
        .candidate   (candidate[p]),
        .offset      (MEMORY ? '0 : offset_q),
        .offset_next (MEMORY ? '0 : offset_next),
        .killed      (killed),
        .issue_offset(MEMORY ? '0 : pick_offset[p]),
        .issue_wake  (pick_wake[p]),
        .issue_rob   (pick_rob[p]),
        .pick        (pick[p]),
        .grant       (grant[p]),
        .line_wake   (line_wake[p])
    );
  end

  // SELECTED MICRO-OPS
  logic        [PORTS-1:0][IDX_W-1:0] pick_index;
  payload_t    [PORTS-1:0]            payload;
  pc_payload_t [PORTS-1:0]            pc_payload;
  shadow_t     [PORTS-1:0]            pick_shadow;
  sel_uop_t    [PORTS-1:0]            pick_uop;
  logic        [PORTS-1:0]            now_valid;
  wakeup_t     [PORTS-1:0]            now_wake;

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      pick_index[p] = '0;
      pick_offset[p] = '0;
      pick_rob[p] = '0;
      pick_shadow[p] = '0;
      pick_wake[p] = '0;
      pick_uop[p] = '0;
      now_valid[p] = 1'b0;
      for (int i = 0; i < ENTRIES; i++) begin
        if (pick[p][i]) begin
          pick_index[p] |= IDX_W'(i);
          pick_offset[p] |= offset_q[i];
          pick_rob[p] |= rob_q[i];
          pick_shadow[p] |= entry_mask[i];
          pick_wake[p].valid |= dst_valid_q[i];
          pick_wake[p].rclass = rclass_e'(pick_wake[p].rclass | dst_class_q[i]);
          pick_wake[p].tag |= dst_tag_q[i];
          pick_wake[p].tid |= tid_q[i];
          pick_uop[p].uclass = uclass_e'(pick_uop[p].uclass | uclass_q[i]);
          pick_uop[p].src1_valid |= src_q[i][0].valid;
          pick_uop[p].src1_class = rclass_e'(pick_uop[p].src1_class | src_q[i][0].rclass);
          pick_uop[p].src1_tag |= src_q[i][0].tag;
          pick_uop[p].src2_valid |= src_q[i][1].valid;
          pick_uop[p].src2_class = rclass_e'(pick_uop[p].src2_class | src_q[i][1].rclass);
          pick_uop[p].src2_tag |= src_q[i][1].tag;
          if (SRCS > 2) begin
            pick_uop[p].src3_valid |= src_q[i][SRCS-1].valid;
            pick_uop[p].src3_class = rclass_e'(pick_uop[p].src3_class | src_q[i][SRCS-1].rclass);
            pick_uop[p].src3_tag |= src_q[i][SRCS-1].tag;
          end
        end
        if (SAME_CYCLE_WAKE && pick[p][i] && immediate_wake[i]) begin
          now_valid[p] = 1'b1;
        end
      end
      pick_wake[p].shadow = pick_shadow[p];
    end
  end

  // A memory select passes on its mask less this cycle's close, because the
  // slot can be handed out again before the load's own wakeup.
  sel_uop_t [PORTS-1:0] uop;

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      uop[p] = pick_uop[p];
      uop[p].valid = |grant[p] && issue_ok[p];
      uop[p].tid = pick_wake[p].tid;
      uop[p].rob = pick_rob[p];
      uop[p].func = payload[p].func;
      uop[p].imm = payload[p].imm;
      uop[p].pc = pc_payload[p].pc;
      uop[p].fe_tag = pc_payload[p].fe_tag;
      uop[p].shadow = MEMORY ? (pick_shadow[p] & ~close_mask) : pick_shadow[p];
      uop[p].dst_valid = pick_wake[p].valid;
      uop[p].dst_class = pick_wake[p].rclass;
      uop[p].dst_tag = pick_wake[p].tag;
      uop[p].ckpt_valid = payload[p].ckpt_valid;
      uop[p].ckpt = payload[p].ckpt;
      uop[p].lq_id = payload[p].lq_id;
      uop[p].sq_id = payload[p].sq_id;
    end
  end

  assign sel.uop = uop;
  assign issue_uop = uop;
  assign pick_out = pick;
  assign issue_index = pick_index;

  // INTEGER READS
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      for (int s = 0; s < SRCS; s++) begin
        int_read[i][s] = src_q[i][s].valid && (src_q[i][s].rclass == RC_INT);
      end
    end
  end

  // WAKEUP OUT
  // The delay line never holds a wakeup for a cycle in which a same-cycle
  // ALU wakeup could go out, so the two are merged by OR.
  // The same-cycle wakeup is driven by the pick, not the grant, to keep the
  // kill compare out of the wakeup-select loop. A pick killed in this cycle
  // can therefore broadcast its tag once. Every consumer of that tag is
  // younger in the same thread and leaves with the same kill, and the tag
  // cannot have a new owner in a queue before the following cycle. Issue,
  // counts, delay lines and the divider take the grant.
  // Only the integer queues hold one-cycle results. The other queues are
  // built without the same-cycle wakeup, so their picks reach no ready bit
  // and they wake dependents from the delay lines alone.
  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      now_wake[p] = now_valid[p] ? pick_wake[p] : '0;
      wake_out[p] = now_wake[p] | line_wake[p];
    end
  end

  // ALLOCATION
  // The entry state takes three copies of alloc: ready bits, masks and
  // valid; sources; other fields. The payload takes one copy per slice.
  localparam int unsigned PAYLOAD_W = $bits(payload_t);
  localparam int unsigned PC_W = KEEP_PC ? $bits(pc_payload_t) : 0;
  localparam int unsigned STORE_W = PAYLOAD_W + PC_W;
  localparam int unsigned SLICE_W = 20;
  localparam int unsigned SLICES = (STORE_W + SLICE_W - 1) / SLICE_W;
  localparam int unsigned STATE_COPIES = 3;
  localparam int unsigned COPIES = STATE_COPIES + SLICES;

  logic [COPIES-1:0][WIDTH-1:0][ENTRIES-1:0] alloc_copy;
  logic [WIDTH-1:0] spill;

  kv_sched_alloc #(
      .ENTRIES(ENTRIES),
      .COPIES (COPIES)
  ) u_alloc (
      .free      (~valid_q),
      .wr_valid  (iq.wr_valid),
      .alloc     (alloc),
      .alloc_copy(alloc_copy),
      .spill     (spill),
      .taken     (taken)
  );

  // PAYLOAD
  payload_t    [WIDTH-1:0]              wr_payload;
  // verilator lint_off UNUSEDSIGNAL
  pc_payload_t [WIDTH-1:0]              wr_pc_payload;  // open without KEEP_PC
  // verilator lint_on UNUSEDSIGNAL
  logic        [WIDTH-1:0][STORE_W-1:0] wr_store;

  always_comb begin
    for (int s = 0; s < WIDTH; s++) begin
      wr_payload[s].func = iq.wr_entry[s].func;
      wr_payload[s].imm = iq.wr_entry[s].imm;
      wr_payload[s].ckpt_valid = iq.wr_entry[s].ckpt_valid;
      wr_payload[s].ckpt = iq.wr_entry[s].ckpt;
      wr_payload[s].lq_id = iq.wr_entry[s].lq_id;
      wr_payload[s].sq_id = iq.wr_entry[s].sq_id;
      wr_pc_payload[s].pc = iq.wr_entry[s].pc;
      wr_pc_payload[s].fe_tag = iq.wr_entry[s].fe_tag;
    end
  end

  // The memory queue never reads the PC or front-end tag, so it is built
  // without them.
  if (KEEP_PC) begin : g_pc
    always_comb begin
      for (int s = 0; s < WIDTH; s++) begin
        wr_store[s] = {wr_pc_payload[s], wr_payload[s]};
      end
    end
  end else begin : g_no_pc
    assign wr_store = wr_payload;
  end

  // Slice write selects
  // A valid slot that finds no free entry writes entry 0, and the highest
  // such slot wins. This keeps the array equal to a write by index, whose
  // index is zero when alloc is.
  (* keep = "true" *)
  logic                                         spill_any;
  (* keep = "true" *)
  logic [  WIDTH-1:0]                           spill_last;
  logic [ SLICES-1:0][  WIDTH-1:0][ENTRIES-1:0] store_select;
  (* keep = "true" *)
  logic [ENTRIES-1:0][ SLICES-1:0]              store_write;
  logic [ENTRIES-1:0][STORE_W-1:0]              store_data;

  always_comb begin
    spill_any = |spill;
    for (int s = 0; s < WIDTH; s++) begin
      spill_last[s] = spill[s];
      for (int t = s + 1; t < WIDTH; t++) begin
        spill_last[s] = spill_last[s] && !spill[t];
      end
    end
    for (int c = 0; c < SLICES; c++) begin
      store_select[c] = alloc_copy[STATE_COPIES+c];
      for (int s = 0; s < WIDTH; s++) begin
        store_select[c][s][0] = (alloc_copy[STATE_COPIES+c][s][0] && !spill_any) || spill_last[s];
      end
    end
    for (int i = 0; i < ENTRIES; i++) begin
      for (int c = 0; c < SLICES; c++) begin
        store_write[i][c] = 1'b0;
        for (int s = 0; s < WIDTH; s++) begin
          store_write[i][c] = store_write[i][c] | store_select[c][s][i];
        end
      end
      for (int b = 0; b < STORE_W; b++) begin
        store_data[i][b] = 1'b0;
        for (int s = 0; s < WIDTH; s++) begin
          store_data[i][b] = store_data[i][b] | (store_select[b/SLICE_W][s][i] && wr_store[s][b]);
        end
      end
    end
  end

  logic [STORE_W-1:0] store_q[ENTRIES];

  always_ff @(posedge clk) begin
    for (int i = 0; i < ENTRIES; i++) begin
      for (int b = 0; b < STORE_W; b++) begin
        if (store_write[i][b/SLICE_W]) begin
          store_q[i][b] <= store_data[i][b];
        end
      end
    end
  end

  // Read by index
  // Entries past the last one of a queue whose depth is no power of two
  // read zero, in the simulator and in a netlist alike.
  localparam int unsigned SPAN = 1 << IDX_W;

  logic [STORE_W-1:0] store_view[SPAN];
  logic [PORTS-1:0][STORE_W-1:0] store_read;

  for (genvar e = 0; e < SPAN; e++) begin : g_view
    if (e < ENTRIES) begin : g_real
      assign store_view[e] = store_q[e];
    end else begin : g_zero
      assign store_view[e] = '0;
    end
  end

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      store_read[p] = store_view[pick_index[p]];
      payload[p] = store_read[p][PAYLOAD_W-1:0];
    end
  end

  if (KEEP_PC) begin : g_pc_read
    always_comb begin
      for (int p = 0; p < PORTS; p++) begin
        pc_payload[p] = store_read[p][STORE_W-1:PAYLOAD_W];
      end
    end
  end else begin : g_no_pc_read
    assign pc_payload = '0;
  end

  // Written entry, one-hot over the slots
  // In the memory queue a write that this cycle's kill removes still takes
  // its entry, which is left free, so the kill compare stays out of the
  // allocation path.
  (* keep = "true" *)
  logic      [       WIDTH-1:0]              write_live;
  (* keep = "true" *)
  logic      [STATE_COPIES-1:0][ENTRIES-1:0] written_copy;
  logic      [     ENTRIES-1:0]              written;  // ready bits, masks and valid
  logic      [     ENTRIES-1:0]              written_source;
  logic      [     ENTRIES-1:0]              written_field;
  iq_entry_t [     ENTRIES-1:0]              write_source;
  iq_entry_t [     ENTRIES-1:0]              write_entry;

  always_comb begin
    for (int s = 0; s < WIDTH; s++) begin
      write_live[s] = iq.wr_valid[s];
      if (MEMORY) begin
        write_live[s] = iq.wr_valid[s] &&
            !is_killed(flush.kill[iq.wr_entry[s].tid], iq.wr_entry[s].rob);
      end
    end
    for (int c = 0; c < STATE_COPIES; c++) begin
      for (int i = 0; i < ENTRIES; i++) begin
        written_copy[c][i] = 1'b0;
        for (int s = 0; s < WIDTH; s++) begin
          written_copy[c][i] = written_copy[c][i] | (alloc_copy[c][s][i] && write_live[s]);
        end
      end
    end
    written = written_copy[0];
    written_source = written_copy[1];
    written_field = written_copy[2];
    for (int i = 0; i < ENTRIES; i++) begin
      write_source[i] = '0;
      write_entry[i]  = '0;
      for (int s = 0; s < WIDTH; s++) begin
        write_source[i] = write_source[i] | (alloc_copy[1][s][i] ? iq.wr_entry[s] : '0);
        write_entry[i]  = write_entry[i] | (alloc_copy[2][s][i] ? iq.wr_entry[s] : '0);
      end
    end
  end

  // SOURCE WAKEUP
  logic    [ ENTRIES-1:0][SRCS-1:0] ready_next;
  shadow_t [ ENTRIES-1:0][SRCS-1:0] mask_next;
  logic    [NUM_WAKE-1:0]           wake_live;
  shadow_t [NUM_WAKE-1:0]           wake_mask;  // bus mask less this cycle's close

  // No producer broadcasts a wakeup whose mask holds a bit of this cycle's
  // cancel. Selects, delay lines and load wakeups drop them from flopped
  // state, so the cancel stays out of the path behind every grant. The close
  // is taken off each bus mask and the kept masks are settled from flops
  // beside the compare, so only an AND-OR over the hits follows it.
  // A woken source replaces its kept mask with the wakeup's. A source can
  // be woken twice, and an OR would keep slot bits that a later cancel of
  // the reused slot would hit.
  always_comb begin
    for (int c = 0; c < NUM_WAKE; c++) begin
      wake_live[c] = wake.wake[c].valid;
      wake_mask[c] = wake.wake[c].shadow & ~close_mask;
    end
    for (int i = 0; i < ENTRIES; i++) begin
      for (int s = 0; s < SRCS; s++) begin
        logic    hit;
        logic    cancelled;
        shadow_t hit_mask;
        shadow_t kept_mask;
        hit = 1'b0;
        hit_mask = '0;
        for (int c = 0; c < NUM_WAKE; c++) begin
          if (wake_live[c] && src_q[i][s].valid && (wake.wake[c].rclass == src_q[i][s].rclass) &&
              (wake.wake[c].tag == src_q[i][s].tag)) begin
            hit = 1'b1;
            hit_mask |= wake_mask[c];
          end
        end
        cancelled = |(mask_q[i][s] & cancel_mask);
        kept_mask = cancelled ? '0 : (mask_q[i][s] & ~close_mask);
        ready_next[i][s] = hit || (ready_q[i][s] && !cancelled);
        mask_next[i][s] = hit_mask | (hit ? '0 : kept_mask);
      end
    end
  end

  // Ready bits and masks of the dispatch slots
  // A written source keeps its mask only while valid and ready, less this
  // cycle's close, and loses it to this cycle's cancel. The queue also
  // compares the slot's sources with the buses of its write cycle, as it
  // compares resident ones, so the write port stays out of every wakeup
  // path. The compare takes the slot before allocation, which leaves only
  // the slot-to-entry AND-OR behind a broadcast.
  logic    [WIDTH-1:0][SRCS-1:0]   slot_ready;
  shadow_t [WIDTH-1:0][SRCS-1:0]   slot_mask;
  logic    [ENTRIES-1:0][SRCS-1:0] write_ready;
  shadow_t [ENTRIES-1:0][SRCS-1:0] write_mask;

  always_comb begin
    for (int s = 0; s < WIDTH; s++) begin
      src_t [SRCS-1:0] src;
      logic [SRCS-1:0] src_ready;
      shadow_t [SRCS-1:0] src_shadow;
      src[0] = '{iq.wr_entry[s].src1_valid, iq.wr_entry[s].src1_class, iq.wr_entry[s].src1_tag};
      src_ready[0] = iq.wr_entry[s].src1_ready;
      src_shadow[0] = iq.wr_entry[s].src1_shadow;
      src[1] = '{iq.wr_entry[s].src2_valid, iq.wr_entry[s].src2_class, iq.wr_entry[s].src2_tag};
      src_ready[1] = iq.wr_entry[s].src2_ready;
      src_shadow[1] = iq.wr_entry[s].src2_shadow;
      if (SRCS > 2) begin
        src[SRCS-1] = '{
            iq.wr_entry[s].src3_valid,
            iq.wr_entry[s].src3_class,
            iq.wr_entry[s].src3_tag
        };
        src_ready[SRCS-1] = iq.wr_entry[s].src3_ready;
        src_shadow[SRCS-1] = iq.wr_entry[s].src3_shadow;
      end
      for (int k = 0; k < SRCS; k++) begin
        logic    usable;
        logic    hit;
        shadow_t hit_mask;
        hit = 1'b0;
        hit_mask = '0;
        for (int c = 0; c < NUM_WAKE; c++) begin
          if (wake_live[c] && src[k].valid && (wake.wake[c].rclass == src[k].rclass) &&
              (wake.wake[c].tag == src[k].tag)) begin
            hit = 1'b1;
            hit_mask |= wake_mask[c];
          end
        end
        usable = src[k].valid && src_ready[k] && !(|(src_shadow[k] & cancel_mask));
        slot_ready[s][k] = !src[k].valid || usable || hit;
        slot_mask[s][k] = hit_mask | (hit ? '0 : (usable ? (src_shadow[k] & ~close_mask) : '0));
      end
    end
    for (int i = 0; i < ENTRIES; i++) begin
      write_ready[i] = '0;
      write_mask[i]  = '0;
      for (int s = 0; s < WIDTH; s++) begin
        write_ready[i] = write_ready[i] | (alloc_copy[0][s][i] ? slot_ready[s] : '0);
        write_mask[i]  = write_mask[i] | (alloc_copy[0][s][i] ? slot_mask[s] : '0);
      end
    end
  end

  // Offsets of the next cycle
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      offset_next[i] = offset_q[i];
      if (written_field[i]) begin
        offset_next[i] = MEMORY ? '0 : result_offset(write_entry[i].uclass);
      end
    end
  end

  // ENTRY UPDATE
  // A non-speculative select frees its entry at once. A speculative one is
  // held, issued, until closes empty its mask, and a cancel returns it to
  // waiting with the cancelled sources not ready. The mask taken at select is
  // kept apart from the sources, because a later wakeup of a ready source
  // would otherwise replace a bit that the copy in register read still holds.
  // The memory queue holds every select for at least a cycle: a store until
  // its mask is empty, a load until its status frees it or returns it.
  logic    [ENTRIES-1:0] issue_now;
  logic    [ENTRIES-1:0] issued_cancel;
  logic    [ENTRIES-1:0] issued_clear;
  logic    [ENTRIES-1:0] released;
  logic    [ENTRIES-1:0] held;
  logic    [ENTRIES-1:0] valid_next;
  // verilator lint_off UNUSEDSIGNAL
  shadow_t [ENTRIES-1:0] held_mask;  // slots that keep the entry, for the checkers
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    issue_now = '0;
    for (int p = 0; p < PORTS; p++) begin
      issue_now = issue_now | (issue_ok[p] ? grant[p] : '0);
    end
    for (int i = 0; i < ENTRIES; i++) begin
      issued_cancel[i] = issued_q[i] && |(issued_mask_q[i] & cancel_mask);
      issued_clear[i]  = !(|(issued_mask_q[i] & ~close_mask));
    end
    released = issued_q & issued_clear & ~issued_cancel;
    if (MEMORY) begin
      released = (released & bound_q[PORTS-1]) | release_entry;
    end
    held = valid_q & ~killed & ~released;
    for (int i = 0; i < ENTRIES; i++) begin
      held_mask[i] = issued_q[i] ? issued_mask_q[i] : entry_mask[i];
    end
    if (MEMORY) begin
      valid_next = held | written;
    end else begin
      valid_next = (held & ~(issue_now & mask_clear)) | written;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q  <= '0;
      issued_q <= '0;
      ready_q  <= '0;
      mask_q   <= '0;
    end else begin
      valid_q <= valid_next;
      for (int i = 0; i < ENTRIES; i++) begin
        issued_q[i] <= (issued_q[i] && !issued_cancel[i] && !retry_entry[i]) || issue_now[i];
        ready_q[i]  <= ready_next[i];
        mask_q[i]   <= mask_next[i];
      end
      for (int i = 0; i < ENTRIES; i++) begin
        if (written[i]) begin
          issued_q[i] <= 1'b0;
          ready_q[i]  <= write_ready[i];
          mask_q[i]   <= write_mask[i];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < ENTRIES; i++) begin
      issued_mask_q[i] <= (issue_now[i] ? entry_mask[i] : issued_mask_q[i]) & ~close_mask;
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < ENTRIES; i++) begin
      if (written_source[i]) begin
        src_q[i][0] <= '{
            write_source[i].src1_valid,
            write_source[i].src1_class,
            write_source[i].src1_tag
        };
        src_q[i][1] <= '{
            write_source[i].src2_valid,
            write_source[i].src2_class,
            write_source[i].src2_tag
        };
        if (SRCS > 2) begin
          src_q[i][SRCS-1] <= '{
              write_source[i].src3_valid,
              write_source[i].src3_class,
              write_source[i].src3_tag
          };
        end
      end
      if (written_field[i]) begin
        tid_q[i] <= write_entry[i].tid;
        rob_q[i] <= write_entry[i].rob;
        uclass_q[i] <= write_entry[i].uclass;
        bound_q[0][i] <= (write_entry[i].port == 4'(PORT_LO));
        bound_q[1][i] <= (write_entry[i].port == 4'(PORT_HI));
        if (PORTS > 2) begin
          bound_q[PORTS-1][i] <= (write_entry[i].port != 4'(PORT_LO)) &&
              (write_entry[i].port != 4'(PORT_HI));
        end
        offset_q[i] <= offset_next[i];
        late_q[i] <= !MEMORY && is_late(write_entry[i].uclass);
        dst_valid_q[i] <= write_entry[i].dst_valid;
        dst_class_q[i] <= write_entry[i].dst_class;
        dst_tag_q[i] <= write_entry[i].dst_tag;
      end
    end
  end

  // DIVIDER
  logic late_issue;
  logic late_return;
  logic divider_free;

  always_comb begin
    late_issue = !MEMORY && |(issue_now & late_q);
    late_return = wbus.wb[LATE_WB].valid && (wbus.wb[LATE_WB].tid == divider_tid_q) &&
        (wbus.wb[LATE_WB].rob == divider_rob_q);
    divider_free = late_return || is_killed(flush.kill[divider_tid_q], divider_rob_q) ||
        |(divider_mask_q & cancel_mask);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      divider_busy_q <= 1'b0;
    end else if (late_issue) begin
      divider_busy_q <= 1'b1;
    end else if (divider_free) begin
      divider_busy_q <= 1'b0;
    end
  end

  // The owner of the divide is reset because the memory queue never loads
  // it, and synthesis would otherwise find its flops without a driver.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      divider_tid_q <= '0;
      divider_rob_q <= '0;
    end else if (late_issue) begin
      for (int p = 0; p < PORTS; p++) begin
        if (|(grant[p] & late_q)) begin
          divider_tid_q <= pick_wake[p].tid;
          divider_rob_q <= pick_rob[p];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (late_issue) begin
      for (int p = 0; p < PORTS; p++) begin
        if (|(grant[p] & late_q)) begin
          divider_mask_q <= pick_shadow[p] & ~close_mask;
        end
      end
    end else begin
      divider_mask_q <= divider_mask_q & ~close_mask;
    end
  end

  // OCCUPANCY
  logic [ENTRIES-1:0] leave;  // killed or released, never through a grant

  assign leave = killed | released;

  kv_sched_count #(
      .ENTRIES(ENTRIES),
      .PORT_LO(PORT_LO),
      .PORT_HI(PORT_HI),
      .MEMORY (MEMORY),
      .PORTS  (PORTS)
  ) u_count (
      .clk       (clk),
      .rst_n     (rst_n),
      .write_live(write_live),
      .wr_entry  (iq.wr_entry),
      .valid_q   (valid_q),
      .tid_q     (tid_q),
      .bound_q   (bound_q[1:0]),
      .leave     (leave),
      .killed    (killed),
      .grant     (grant),
      .mask_clear(mask_clear),
      .occ       (iq.occ),
      .free_count(iq.free_count),
      .port_occ  (iq.port_occ),
      .regain    (iq.regain)
  );

endmodule
