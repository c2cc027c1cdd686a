// Rename map pipeline: RN1 lookup and tag take, RN2 bypass and map write.
module kv_rename
  import kv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    kv_cfg_if.unit cfg,
    kv_flush_if.unit flush,
    kv_ts_if.rn ts_in,
    kv_fl_if.rn int_fl,
    kv_fl_if.rn fp_fl,
    kv_ckpt_if.rn ckpt,
    kv_map_if.map map,
    kv_ds_if.rn ds_out
);

  localparam int unsigned REFS = NUM_SRCS + 1;  // three sources and the old destination
  localparam int unsigned REF_DST = NUM_SRCS;
  localparam int unsigned INT_SRCS = 2;  // sources with an integer lookup port
  localparam int unsigned INT_LOOKUPS = (INT_SRCS + 1) * WIDTH;
  localparam int unsigned FP_LOOKUPS = (NUM_SRCS + 1) * WIDTH;
  localparam int unsigned INT_DST_BASE = INT_SRCS * WIDTH;
  localparam int unsigned FP_DST_BASE = NUM_SRCS * WIDTH;

  typedef areg_ref_t [REFS-1:0] slot_refs_t;
  typedef ptag_t [REFS-1:0] slot_tags_t;

  typedef struct packed {
    logic       valid;
    tid_t       tid;
    uop_t       uop;
    rob_id_t    rob;
    lq_id_t     lq_id;
    sq_id_t     sq_id;
    logic [1:0] iq;
    logic       ckpt_valid;
    ckpt_id_t   ckpt;
  } group_slot_t;

  // Clears a register reference that takes no register.
  function automatic areg_ref_t used_ref(input areg_ref_t ref_in, input logic no_regs);
    areg_ref_t ref_out;
    ref_out = ref_in;
    ref_out.valid = ref_in.valid && !no_regs && !((ref_in.rclass == RC_INT) && (ref_in.areg == '0));
    return ref_out;
  endfunction

  // RN1 IDS
  // Thread select sends each thread's first ids and the slot's counts of
  // earlier slots, loads and stores. An id is needed by the slot's own
  // class only.
  rob_id_t [WIDTH-1:0] rn1_rob;
  lq_id_t  [WIDTH-1:0] rn1_lq_id;
  sq_id_t  [WIDTH-1:0] rn1_sq_id;

  always_comb begin
    for (int i = 0; i < WIDTH; i++) begin
      tid_t thread;
      logic executes;
      thread = ts_in.slot[i].tid;
      executes = !ts_in.slot[i].uop.exc_valid;
      rn1_rob[i] =
          rob_advance(ts_in.rob_base[thread], cfg.part, thread, TAKE_W'(ts_in.slot[i].index));
      rn1_lq_id[i] = '0;
      rn1_sq_id[i] = '0;
      if (executes && (ts_in.slot[i].uop.uclass == UC_LOAD)) begin
        rn1_lq_id[i] = lq_advance(ts_in.lq_base[thread], cfg.part, thread, ts_in.slot[i].loads);
      end
      if (executes && (ts_in.slot[i].uop.uclass == UC_STORE)) begin
        rn1_sq_id[i] = sq_advance(ts_in.sq_base[thread], cfg.part, thread, ts_in.slot[i].stores);
      end
    end
  end

  // RN1 SLOT DECODE
  group_slot_t [WIDTH-1:0] rn1_slot;
  slot_refs_t  [WIDTH-1:0] rn1_ref;
  logic        [WIDTH-1:0] rn1_no_regs;
  logic        [WIDTH-1:0] rn1_keep;
  logic        [WIDTH-1:0] rn1_int_alloc;
  logic        [WIDTH-1:0] rn1_fp_alloc;

  always_comb begin
    for (int i = 0; i < WIDTH; i++) begin
      rn1_no_regs[i] = ts_in.slot[i].uop.exc_valid || (ts_in.slot[i].uop.uclass == UC_NONE);

      rn1_slot[i].valid = ts_in.slot[i].valid;
      rn1_slot[i].tid = ts_in.slot[i].tid;
      rn1_slot[i].uop = ts_in.slot[i].uop;
      rn1_slot[i].iq = ts_in.slot[i].iq;
      rn1_slot[i].ckpt_valid = ts_in.slot[i].ckpt_valid;
      rn1_slot[i].ckpt = ts_in.slot[i].ckpt;
      rn1_slot[i].rob = rn1_rob[i];
      rn1_slot[i].lq_id = rn1_lq_id[i];
      rn1_slot[i].sq_id = rn1_sq_id[i];
      rn1_slot[i].uop.src1 = used_ref(ts_in.slot[i].uop.src1, rn1_no_regs[i]);
      rn1_slot[i].uop.src2 = used_ref(ts_in.slot[i].uop.src2, rn1_no_regs[i]);
      rn1_slot[i].uop.src3 = used_ref(ts_in.slot[i].uop.src3, rn1_no_regs[i]);
      rn1_slot[i].uop.dst = used_ref(ts_in.slot[i].uop.dst, rn1_no_regs[i]);

      rn1_ref[i][0] = rn1_slot[i].uop.src1;
      rn1_ref[i][1] = rn1_slot[i].uop.src2;
      rn1_ref[i][2] = rn1_slot[i].uop.src3;
      rn1_ref[i][REF_DST] = rn1_slot[i].uop.dst;

      rn1_keep[i] = ts_in.slot[i].valid && !flush.kill[ts_in.slot[i].tid].valid;
      rn1_int_alloc[i] = rn1_keep[i] && rn1_slot[i].uop.dst.valid
          && (rn1_slot[i].uop.dst.rclass == RC_INT);
      rn1_fp_alloc[i] = rn1_keep[i] && rn1_slot[i].uop.dst.valid
          && (rn1_slot[i].uop.dst.rclass == RC_FP);
    end
  end

  // RN1 CAM KEYS
  // Integer ports: src1 and src2 of every slot, then the destinations.
  // FP ports: src1 to src3 of every slot, then the destinations.
  logic  [INT_LOOKUPS-1:0] int_lookup_valid;
  tid_t  [INT_LOOKUPS-1:0] int_lookup_tid;
  areg_t [INT_LOOKUPS-1:0] int_lookup_areg;
  ptag_t [INT_LOOKUPS-1:0] int_lookup_tag;
  logic  [ FP_LOOKUPS-1:0] fp_lookup_valid;
  tid_t  [ FP_LOOKUPS-1:0] fp_lookup_tid;
  areg_t [ FP_LOOKUPS-1:0] fp_lookup_areg;
  ptag_t [ FP_LOOKUPS-1:0] fp_lookup_tag;

  always_comb begin
    for (int i = 0; i < WIDTH; i++) begin
      for (int r = 0; r < INT_SRCS; r++) begin
        int_lookup_valid[INT_SRCS*i+r] = ts_in.slot[i].valid && rn1_ref[i][r].valid
            && (rn1_ref[i][r].rclass == RC_INT);
        int_lookup_tid[INT_SRCS*i+r] = ts_in.slot[i].tid;
        int_lookup_areg[INT_SRCS*i+r] = rn1_ref[i][r].areg;
      end
      int_lookup_valid[INT_DST_BASE+i] = ts_in.slot[i].valid && rn1_ref[i][REF_DST].valid
          && (rn1_ref[i][REF_DST].rclass == RC_INT);
      int_lookup_tid[INT_DST_BASE+i] = ts_in.slot[i].tid;
      int_lookup_areg[INT_DST_BASE+i] = rn1_ref[i][REF_DST].areg;

      for (int r = 0; r < NUM_SRCS; r++) begin
        fp_lookup_valid[NUM_SRCS*i+r] = ts_in.slot[i].valid && rn1_ref[i][r].valid
            && (rn1_ref[i][r].rclass == RC_FP);
        fp_lookup_tid[NUM_SRCS*i+r] = ts_in.slot[i].tid;
        fp_lookup_areg[NUM_SRCS*i+r] = rn1_ref[i][r].areg;
      end
      fp_lookup_valid[FP_DST_BASE+i] = ts_in.slot[i].valid && rn1_ref[i][REF_DST].valid
          && (rn1_ref[i][REF_DST].rclass == RC_FP);
      fp_lookup_tid[FP_DST_BASE+i] = ts_in.slot[i].tid;
      fp_lookup_areg[FP_DST_BASE+i] = rn1_ref[i][REF_DST].areg;
    end
  end

  // RN1 TAG TAKE
  // The k-th allocating slot of a class takes pre-picked tag k.
  logic    [ WIDTH-1:0][TAKE_W-1:0] int_rank;
  logic    [ WIDTH-1:0][TAKE_W-1:0] fp_rank;
  logic    [TAKE_W-1:0]             int_take;
  logic    [TAKE_W-1:0]             fp_take;
  ptag_t   [ WIDTH-1:0]             rn1_new_tag;
  tid_t    [ WIDTH-1:0]             int_pop_tid;
  rob_id_t [ WIDTH-1:0]             int_pop_rob;
  tid_t    [ WIDTH-1:0]             fp_pop_tid;
  rob_id_t [ WIDTH-1:0]             fp_pop_rob;

  always_comb begin
    int_take = '0;
    fp_take  = '0;
    for (int i = 0; i < WIDTH; i++) begin
      int_rank[i] = int_take;
      fp_rank[i] = fp_take;
      int_take = int_take + TAKE_W'(rn1_int_alloc[i]);
      fp_take = fp_take + TAKE_W'(rn1_fp_alloc[i]);
    end
  end

  always_comb begin
    for (int k = 0; k < WIDTH; k++) begin
      int_pop_tid[k] = '0;
      int_pop_rob[k] = '0;
      fp_pop_tid[k]  = '0;
      fp_pop_rob[k]  = '0;
    end
    for (int i = 0; i < WIDTH; i++) begin
      rn1_new_tag[i] = '0;
      for (int k = 0; k <= i; k++) begin
        if (rn1_int_alloc[i] && (int_rank[i] == TAKE_W'(k))) begin
          rn1_new_tag[i] = rn1_new_tag[i] | int_fl.prepick_tag[k];
          int_pop_tid[k] = int_pop_tid[k] | ts_in.slot[i].tid;
          int_pop_rob[k] = int_pop_rob[k] | rn1_rob[i];
        end
        if (rn1_fp_alloc[i] && (fp_rank[i] == TAKE_W'(k))) begin
          rn1_new_tag[i] = rn1_new_tag[i] | fp_fl.prepick_tag[k];
          fp_pop_tid[k]  = fp_pop_tid[k] | ts_in.slot[i].tid;
          fp_pop_rob[k]  = fp_pop_rob[k] | rn1_rob[i];
        end
      end
    end
  end

  // TAKEN TAG OWNERS
  // The free lists count the take themselves from thread select's flopped
  // grants. The owner and id of each taken tag reach them from these flops,
  // in time for their owner write a cycle after the take.
  tid_t    [WIDTH-1:0] int_taken_tid_q;
  rob_id_t [WIDTH-1:0] int_taken_rob_q;
  tid_t    [WIDTH-1:0] fp_taken_tid_q;
  rob_id_t [WIDTH-1:0] fp_taken_rob_q;

  always_ff @(posedge clk) begin
    int_taken_tid_q <= int_pop_tid;
    int_taken_rob_q <= int_pop_rob;
    fp_taken_tid_q  <= fp_pop_tid;
    fp_taken_rob_q  <= fp_pop_rob;
  end

  assign int_fl.taken_tid = int_taken_tid_q;
  assign int_fl.taken_rob = int_taken_rob_q;
  assign fp_fl.taken_tid  = fp_taken_tid_q;
  assign fp_fl.taken_rob  = fp_taken_rob_q;

  // RN2 REGISTERS
  group_slot_t [      WIDTH-1:0] rn2_slot;
  logic        [      WIDTH-1:0] rn2_alloc;
  ptag_t       [      WIDTH-1:0] rn2_new_tag;
  ptag_t       [INT_LOOKUPS-1:0] rn2_int_tag;
  ptag_t       [ FP_LOOKUPS-1:0] rn2_fp_tag;

  // Only the slot valids are reset.
  always_ff @(posedge clk) begin
    for (int i = 0; i < WIDTH; i++) begin
      rn2_slot[i] <= rn1_slot[i];
      rn2_slot[i].valid <= rn1_keep[i];
      if (!rst_n) begin
        rn2_slot[i].valid <= 1'b0;
      end
    end
    rn2_alloc   <= rn1_int_alloc | rn1_fp_alloc;
    rn2_new_tag <= rn1_new_tag;
    rn2_int_tag <= int_lookup_tag;
    rn2_fp_tag  <= fp_lookup_tag;
  end

  // PREVIOUS GROUP
  // The group that left RN2 last cycle wrote the map after this group's
  // lookup, so its destinations are kept for one cycle and bypassed.
  logic    [WIDTH-1:0] prev_alloc;
  tid_t    [WIDTH-1:0] prev_tid;
  rclass_e [WIDTH-1:0] prev_class;
  areg_t   [WIDTH-1:0] prev_areg;
  ptag_t   [WIDTH-1:0] prev_tag;

  // RN2 KILL
  logic [WIDTH-1:0] rn2_keep;

  always_comb begin
    for (int i = 0; i < WIDTH; i++) begin
      rn2_keep[i] = rn2_slot[i].valid && !flush.kill[rn2_slot[i].tid].valid;
    end
  end

  // RN2 BYPASS
  // A reference takes the youngest older writer in the group, else the
  // youngest writer of the previous group, else its RN1 lookup.
  slot_refs_t [WIDTH-1:0] rn2_ref;
  slot_tags_t [WIDTH-1:0] rn2_lookup;
  slot_tags_t [WIDTH-1:0] rn2_tag;

  always_comb begin
    for (int j = 0; j < WIDTH; j++) begin
      rn2_ref[j][0] = rn2_slot[j].uop.src1;
      rn2_ref[j][1] = rn2_slot[j].uop.src2;
      rn2_ref[j][2] = rn2_slot[j].uop.src3;
      rn2_ref[j][REF_DST] = rn2_slot[j].uop.dst;

      for (int r = 0; r < INT_SRCS; r++) begin
        rn2_lookup[j][r] = rn2_int_tag[INT_SRCS*j+r] | rn2_fp_tag[NUM_SRCS*j+r];
      end
      rn2_lookup[j][2] = rn2_fp_tag[NUM_SRCS*j+2];
      rn2_lookup[j][REF_DST] = rn2_int_tag[INT_DST_BASE+j] | rn2_fp_tag[FP_DST_BASE+j];
    end
  end

  always_comb begin
    logic  seen;
    logic  hit;
    ptag_t tag;
    for (int j = 0; j < WIDTH; j++) begin
      for (int r = 0; r < REFS; r++) begin
        seen = 1'b0;
        tag  = '0;

        for (int i = WIDTH - 1; i >= 0; i--) begin
          if (i < j) begin
            hit = rn2_alloc[i]
                && (rn2_slot[i].tid == rn2_slot[j].tid)
                && (rn2_slot[i].uop.dst.rclass == rn2_ref[j][r].rclass)
                && (rn2_slot[i].uop.dst.areg == rn2_ref[j][r].areg);
            if (hit && !seen) begin
              tag = rn2_new_tag[i];
            end
            seen = seen || hit;
          end
        end

        for (int k = WIDTH - 1; k >= 0; k--) begin
          hit = prev_alloc[k]
              && (prev_tid[k] == rn2_slot[j].tid)
              && (prev_class[k] == rn2_ref[j][r].rclass)
              && (prev_areg[k] == rn2_ref[j][r].areg);
          if (hit && !seen) begin
            tag = prev_tag[k];
          end
          seen = seen || hit;
        end

        if (!seen) begin
          tag = rn2_lookup[j][r];
        end
        rn2_tag[j][r] = rn2_ref[j][r].valid ? tag : '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prev_alloc <= '0;
    end else begin
      prev_alloc <= rn2_keep & rn2_alloc;
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < WIDTH; i++) begin
      prev_tid[i]   <= rn2_slot[i].tid;
      prev_class[i] <= rn2_slot[i].uop.dst.rclass;
      prev_areg[i]  <= rn2_slot[i].uop.dst.areg;
      prev_tag[i]   <= rn2_new_tag[i];
    end
  end

  // RN2 MAP WRITE
  logic  [WIDTH-1:0] int_set_valid;
  logic  [WIDTH-1:0] fp_set_valid;
  ptag_t [WIDTH-1:0] set_tag;
  tid_t  [WIDTH-1:0] set_tid;
  areg_t [WIDTH-1:0] set_areg;
  ptag_t [WIDTH-1:0] clear_tag;

  always_comb begin
    for (int i = 0; i < WIDTH; i++) begin
      int_set_valid[i] = rn2_keep[i] && rn2_alloc[i] && (rn2_slot[i].uop.dst.rclass == RC_INT);
      fp_set_valid[i] = rn2_keep[i] && rn2_alloc[i] && (rn2_slot[i].uop.dst.rclass == RC_FP);
      set_tag[i] = rn2_new_tag[i];
      set_tid[i] = rn2_slot[i].tid;
      set_areg[i] = rn2_slot[i].uop.dst.areg;
      clear_tag[i] = rn2_tag[i][REF_DST];
    end
  end

  // MAP CAMS
  kv_map_cam #(
      .NUM_REGS(INT_PREGS),
      .LOOKUPS (INT_LOOKUPS)
  ) u_int_cam (
      .clk(clk),
      .rst_n(rst_n),
      .lookup_valid(int_lookup_valid),
      .lookup_tid(int_lookup_tid),
      .lookup_areg(int_lookup_areg),
      .lookup_tag(int_lookup_tag),
      .set_valid(int_set_valid),
      .set_tag(set_tag),
      .set_tid(set_tid),
      .set_areg(set_areg),
      .clear_valid(int_set_valid),
      .clear_tag(clear_tag),
      .restore_mask(map.int_restore_mask),
      .restore_value(map.int_restore_value),
      .entry_valid(map.int_valid),
      .entry_owner(map.int_owner)
  );

  kv_map_cam #(
      .NUM_REGS(FP_PREGS),
      .LOOKUPS (FP_LOOKUPS)
  ) u_fp_cam (
      .clk(clk),
      .rst_n(rst_n),
      .lookup_valid(fp_lookup_valid),
      .lookup_tid(fp_lookup_tid),
      .lookup_areg(fp_lookup_areg),
      .lookup_tag(fp_lookup_tag),
      .set_valid(fp_set_valid),
      .set_tag(set_tag),
      .set_tid(set_tid),
      .set_areg(set_areg),
      .clear_valid(fp_set_valid),
      .clear_tag(clear_tag),
      .restore_mask(map.fp_restore_mask),
      .restore_value(map.fp_restore_value),
      .entry_valid(map.fp_valid),
      .entry_owner(map.fp_owner)
  );

  // SNAPSHOT COMMAND
  // TS ends at most two thread groups at a branch, so two ports suffice.
  logic     [1:0] snap_valid;
  ckpt_id_t [1:0] snap_id;
  tid_t     [1:0] snap_tid;

  always_comb begin
    snap_valid = '0;
    snap_id = '0;
    snap_tid = '0;
    for (int i = 0; i < WIDTH; i++) begin
      if (rn2_keep[i] && rn2_slot[i].ckpt_valid) begin
        if (!snap_valid[0]) begin
          snap_valid[0] = 1'b1;
          snap_id[0] = rn2_slot[i].ckpt;
          snap_tid[0] = rn2_slot[i].tid;
        end else begin
          snap_valid[1] = 1'b1;
          snap_id[1] = rn2_slot[i].ckpt;
          snap_tid[1] = rn2_slot[i].tid;
        end
      end
    end
  end

  assign ckpt.snap_valid = snap_valid;
  assign ckpt.snap_id = snap_id;
  assign ckpt.snap_tid = snap_tid;

  // DS REGISTERS
  rn_slot_t [WIDTH-1:0] rn2_out;
  rn_slot_t [WIDTH-1:0] ds_slot;

  always_comb begin
    for (int i = 0; i < WIDTH; i++) begin
      rn2_out[i].valid = rn2_keep[i];
      rn2_out[i].tid = rn2_slot[i].tid;
      rn2_out[i].uop = rn2_slot[i].uop;
      rn2_out[i].rob = rn2_slot[i].rob;
      rn2_out[i].lq_id = rn2_slot[i].lq_id;
      rn2_out[i].sq_id = rn2_slot[i].sq_id;
      rn2_out[i].iq = rn2_slot[i].iq;
      rn2_out[i].ckpt_valid = rn2_slot[i].ckpt_valid;
      rn2_out[i].ckpt = rn2_slot[i].ckpt;
      rn2_out[i].psrc1 = rn2_tag[i][0];
      rn2_out[i].psrc2 = rn2_tag[i][1];
      rn2_out[i].psrc3 = rn2_tag[i][2];
      rn2_out[i].pdst = rn2_alloc[i] ? rn2_new_tag[i] : '0;
      rn2_out[i].pdst_old = rn2_tag[i][REF_DST];
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < WIDTH; i++) begin
      ds_slot[i] <= rn2_out[i];
      if (!rst_n) begin
        ds_slot[i].valid <= 1'b0;
      end
    end
  end

  assign ds_out.slot = ds_slot;

endmodule
